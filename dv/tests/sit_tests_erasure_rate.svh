// ============================================================================
// sit_tests_erasure_rate.svh : Erasure results at the shortest cadences
// ============================================================================

// ============================================================================
// Channel-not-ready erasures
// ============================================================================

// Four symbols of an eight-stream descriptor on a bank decomposed for four
// streams, so every vector is erased by the bank shape. The erasures leave
// one per C cycles, and no slot may be missing or late.
class test_erasure_rate extends sit_test;
  int cadence;

  function new(sit_env test_env, int cadence_cycles);
    super.new(test_env);
    cadence = cadence_cycles;
  endfunction

  task body();
    sit_desc   base = plain(4, 8, MOD_QAM16, 160, cadence, 64);
    sit_desc   wide = plain(8, 8, MOD_QAM16, 160, cadence, 64);
    sit_symbol sym;

    switch_channel(base, 1, 0);
    sym = env.symbol(base, 0.0, 0, 1'b1);
    env.wait_started(sym);
    env.commit_ok(wide, env.next_sym, 1'b0);
    for (int s = 0; s < 4; s++) sym = env.symbol(wide, 0.0, 0, 1'b0);
    env.drain();
    env.cycles(2000);
    expect_counter(CNT_CNR_IDX, 4 * 64);
    expect_counter(CNT_LATE_RES_IDX, 0);
    expect_counter(CNT_MISSING_IDX, 0);
  endtask
endclass

// ============================================================================
// Late-dispatch erasures
// ============================================================================

// Soft 8x8 64-QAM searches at C = 4 hold every context past the dispatch
// times of the vectors behind them, which leave as late erasures between
// the results of the searches.
class test_erasure_rate_late extends sit_test;
  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  task body();
    sit_desc   desc = plain(8, 8, MOD_QAM64, 160, 4, 64);
    sit_symbol sym;

    desc.soft_en    = 1'b1;
    desc.early_keep = 1'b1;
    switch_channel(desc, 2, 0);
    for (int s = 0; s < 3; s++) sym = env.symbol(desc, 0.05, 0, 1'b0);
    env.drain();
    expect_counter(CNT_LATE_IDX, 1, 1'b0);
    expect_counter(CNT_LATE_RES_IDX, 0);
    expect_counter(CNT_MISSING_IDX, 0);
  endtask
endclass

// ============================================================================
// Test list
// ============================================================================

function automatic sit_test sit_make_erasure_test(string name, sit_env env);
  case (name)
    "erasure_rate_c4": begin
      test_erasure_rate t = new(env, 4);
      return t;
    end
    "erasure_rate_c5": begin
      test_erasure_rate t = new(env, 5);
      return t;
    end
    "erasure_rate_c6": begin
      test_erasure_rate t = new(env, 6);
      return t;
    end
    "erasure_rate_late": begin
      test_erasure_rate_late t = new(env);
      return t;
    end
    default: return null;
  endcase
endfunction
