// ============================================================================
// sit_tests_mutants.svh : Directed tests for surviving test bugs
// ============================================================================

// ============================================================================
// Symbol starts on consecutive beats
// ============================================================================

// One-vector symbols offered back to back, so that every start after the
// first meets the spacing rule while the previous window is still loading
class test_mut_admit_spacing extends sit_test;
  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  task body();
    sit_desc   desc = plain(2, 2, MOD_QPSK, 200, 4, 1);
    sit_symbol sym;
    switch_channel(desc, 1, 0);
    for (int s = 0; s < 6; s++) sym = env.symbol(desc, 0.0, 0, 1'b1);
    env.drain();
    expect_counter(CNT_HOLD_IDX, 1, 1'b0);
    expect_counter(CNT_SYMBOLS_IDX, 6);
  endtask
endclass

// ============================================================================
// End token followed by full uploads
// ============================================================================

// An upload whose last matrix is discarded leaves an end token. The uploads
// that follow carry the matrix sequence number past its wrap.
class test_mut_end_token extends sit_test;
  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  task body();
    sit_desc desc = plain(2, 2, MOD_QPSK, 200, 4, 8);
    sit_matrix matrices[$];
    sit_symbol sym;
    env.commit_ok(desc, 0, 1'b1);
    env.new_channel(8, 1, matrices);
    env.use_channel(matrices);
    for (int m = 0; m < 7; m++) begin
      for (int j = 0; j < 4; j++) env.src.push(env.column_beat(matrices[m], j, m == 0, 1'b0, 0));
    end
    env.src.push(env.column_beat(matrices[7], 0, 1'b0, 1'b1, 0));
    env.src.push(env.column_beat(matrices[7], 1, 1'b0, 1'b0, 0));
    env.src.push(env.column_beat(matrices[7], 3, 1'b0, 1'b0, 0));
    sym = env.symbol(desc, 0.0, 0, 1'b1);
    for (int swap = 0; swap < 4; swap++) begin
      env.wait_started(sym);
      env.cycles(400);
      switch_channel(desc, 1 + swap % 2, env.next_sym);
      sym = env.symbol(desc, 0.0, 0, 1'b1);
    end
    env.drain();
  endtask
endclass

// ============================================================================
// Output held for several slots
// ============================================================================

// The sink stalls for about eight slots, which fills the read-ahead buffer
// but stays below the drop threshold
class test_mut_short_stall extends sit_test;
  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  task body();
    sit_desc   desc = plain(2, 2, MOD_QPSK, 200, 4, 32);
    sit_symbol sym;
    switch_channel(desc, 1, 0);
    sym = env.symbol(desc, 0.0, 0, 1'b1);
    env.wait_started(sym);
    env.cycles(220);
    env.sink.set_mode(SINK_STALL);
    env.cycles(32);
    env.sink.set_mode(SINK_ALWAYS);
    env.drain();
    expect_counter(CNT_DROP_IDX, 0);
  endtask
endclass

// ============================================================================
// Test list
// ============================================================================

function automatic sit_test sit_make_mutant_test(string name, sit_env env);
  case (name)
    "mut_admit_spacing": begin
      test_mut_admit_spacing t = new(env);
      return t;
    end
    "mut_end_token": begin
      test_mut_end_token t = new(env);
      return t;
    end
    "mut_short_stall": begin
      test_mut_short_stall t = new(env);
      return t;
    end
    default: return null;
  endcase
endfunction
