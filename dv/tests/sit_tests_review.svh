// ============================================================================
// sit_tests_review.svh : Directed cases from the design review
// ============================================================================

// ============================================================================
// Cap stops of many contexts at C = 4, every beat on time and valid
// ============================================================================

class test_rev2_cap_stop extends sit_test;
  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  task body();
    int        vectors = (env.cfg.NUM_SUBCARRIERS >= 256) ? 256 : int'(env.cfg.NUM_SUBCARRIERS);
    sit_desc   desc = plain(4, 4, MOD_QAM4096, 1000, 4, vectors);
    sit_symbol sym;
    desc.budget_policy = 1;
    desc.cap = 12;
    switch_channel(desc, 1, 0);
    for (int s = 0; s < 2; s++) begin
      sym = env.symbol(desc, 0.05, 3, 1'b0);
      sym.expect_valid = 1'b1;
    end
    env.drain();
    expect_counter(CNT_MISSING_IDX, 0);
    expect_counter(CNT_LATE_IDX, 0);
    expect_counter(CNT_BUDGET_IDX, 1, 1'b0);
  endtask
endclass

// ============================================================================
// Late input at D = 400, C = 4, a vector every 6.25 cycles
// ============================================================================

class test_rev3_late_input extends sit_test;
  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  task body();
    int        vectors = (env.cfg.NUM_SUBCARRIERS >= 512) ? 512 : int'(env.cfg.NUM_SUBCARRIERS);
    sit_desc   desc = plain(2, 2, MOD_QPSK, 400, 4, vectors);
    sit_symbol sym;
    switch_channel(desc, 1, 0);
    sym = env.build_symbol(desc, 0.0, 1'b1);
    for (int n = 0; n < vectors; n++)
      env.push_vector(sym, n, (n == 0) ? 0 : ((n % 4 == 0) ? 6 : 5), n == 0);
    // A symbol at full rate behind it reuses every reorder entry
    sym = env.symbol(desc, 0.0, 3, 1'b1);
    sym.expect_valid = 1'b1;
    env.drain();
    expect_counter(CNT_MISSING_IDX, 1, 1'b0);
  endtask
endclass

// Reset in mid-traffic, then a symbol with skipped indices over the same
// reorder entries
class test_rev3_reset_skip extends sit_test;
  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  task body();
    sit_desc   desc = plain(2, 2, MOD_QPSK, 300, 4, int'(env.cfg.NUM_SUBCARRIERS) / 2);
    sit_symbol sym;
    switch_channel(desc, 1, 0);
    for (int s = 0; s < 2; s++) sym = env.symbol(desc, 0.0, 0, 1'b1);
    env.wait_started(sym);
    env.cycles(int'(desc.latency_d) + 20);
    env.reset_async();
    env.program_labels();
    switch_channel(desc, 1, 0);
    sym = env.symbol(desc, 0.0, 0, 1'b1, 0, 10, 20);
    env.drain();
    expect_counter(CNT_MISSING_IDX, 11);
  endtask
endclass

// ============================================================================
// Commit one symbol ahead, symbol start during the derivation
// ============================================================================

class test_rev4_commit_ahead extends sit_test;
  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  task body();
    sit_desc   first_desc = plain(2, 2, MOD_QPSK, 200, 4, 4);
    sit_desc   second_desc = plain(2, 2, MOD_QPSK, 240, 4, 4);
    sit_symbol sym;
    sit_symbol middle;
    bit        slverr;
    switch_channel(first_desc, 1, 0);
    sym = env.symbol(first_desc, 0.0, 0, 1'b1);
    env.wait_started(sym);

    // Either descriptor may take symbol 1, so only the model checks it
    env.program_shadow(second_desc);
    fork
      env.apb.write(REG_COMMIT, 1, slverr);
      begin
        env.cycles(10);
        middle = env.build_symbol(first_desc, 0.0, 1'b0, 1'b0);
        for (int n = 0; n < 4; n++) env.push_vector(middle, n, 0, n == 0);
      end
    join
    if (slverr) env.sb.fail("commit one symbol ahead refused");
    for (int s = 0; s < 3; s++) sym = env.symbol(second_desc, 0.0, 0, 1'b1);
    env.drain();
  endtask
endclass

// Apply index 0 committed at symbol 65,534, across the wrap
class test_rev4_index_wrap extends sit_test;
  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  task body();
    sit_desc   first_desc = plain(1, 1, MOD_BPSK, 160, 4, 1);
    sit_desc   second_desc = plain(1, 1, MOD_BPSK, 160, 4, 1);
    sit_symbol sym;
    int        value;
    second_desc.llr_clip = 37;
    switch_channel(first_desc, 0, 0);
    for (int s = 0; s < 65534; s++) begin
      while (env.src.queue.size() > 4) env.cycles(8);
      sym = env.symbol(first_desc, 0.0, 0, 1'b1);
      if (s % 8192 == 8191) $display("symbol %0d queued", s);
    end
    env.wait_started(sym, 2000);
    env.read(REG_SYMBOL, value);
    if (value != 65534) env.sb.fail($sformatf("SYMBOL reads %0d after 65,534 symbols", value));
    env.commit_ok(second_desc, 0, 1'b0);
    for (int s = 0; s < 2; s++) sym = env.symbol(first_desc, 0.0, 0, 1'b1);
    for (int s = 0; s < 2; s++) sym = env.symbol(second_desc, 0.0, 0, 1'b1);
    env.drain();
  endtask
endclass

// ============================================================================
// Uploads against their apply symbols
// ============================================================================

// Upload followed directly by the first beat of its apply symbol
class test_rev5_upload_apply extends sit_test;
  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  task body();
    sit_desc   desc = plain(3, 4, MOD_QAM16, 260, 6, 16);
    sit_symbol sym;
    switch_channel(desc, 1, 0);
    sym = env.symbol(desc, 0.0, 0, 1'b1);
    for (int swap = 0; swap < 2; swap++) begin
      env.wait_started(sym);
      switch_channel(desc, 2 - swap, env.next_sym);
      sym = env.symbol(desc, 0.0, 0, 1'b1);
      sym.expect_valid = 1'b1;
    end
    env.drain();
    expect_counter(CNT_CNR_IDX, 0);
    expect_counter(CNT_BANK_IDX, 0);
  endtask
endclass

// Upload while the other bank is loaded: see err_bank_busy. Apply before
// the upload is complete: see err_chan_not_ready.

// ============================================================================
// Descriptor lowering D, and symbols offered too fast
// ============================================================================

class test_rev6_lower_d extends sit_test;
  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  task body();
    int        vectors = int'(env.cfg.NUM_SUBCARRIERS);
    sit_desc   long_desc = plain(2, 2, MOD_QPSK, 3000, 40, vectors);
    sit_desc   short_desc = plain(2, 2, MOD_QPSK, 1000, 40, vectors);
    sit_symbol sym;
    switch_channel(long_desc, 1, 0);
    sym = env.symbol(long_desc, 0.0, 0, 1'b1);
    env.wait_started(sym);
    env.commit_ok(short_desc, 1, 1'b0);
    for (int s = 0; s < 2; s++) sym = env.symbol(short_desc, 0.0, 0, 1'b1);
    env.drain(40000);
    expect_counter(CNT_HOLD_IDX, 1, 1'b0);
    expect_counter(CNT_MISSING_IDX, 0);
  endtask
endclass

// ============================================================================
// Every vector reaching its deadline at C = 4
// ============================================================================

class test_rev7_deadline_all extends sit_test;
  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  task body();
    int        vectors = (env.cfg.NUM_SUBCARRIERS >= 256) ? 256 : int'(env.cfg.NUM_SUBCARRIERS);
    sit_desc   desc = plain(4, 4, MOD_QAM4096, 160, 4, vectors);
    sit_symbol sym;
    desc.budget_policy = 1;
    desc.cap = 65535;
    switch_channel(desc, 2, 0);
    for (int s = 0; s < 2; s++) sym = env.symbol(desc, 0.5, 3, 1'b0);
    env.drain();
    expect_counter(CNT_DEADLINE_IDX, 1, 1'b0);

    // Every vector is dispatched in time, so every stopped result must reach
    // the reorder buffer before its slot
    expect_counter(CNT_LATE_IDX, 0);
    expect_counter(CNT_LATE_RES_IDX, 0);
    expect_counter(CNT_MISSING_IDX, 0);
  endtask
endclass

// ============================================================================
// Sink behaviour
// ============================================================================

class test_rev8_wait_valid extends sit_test;
  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  task body();
    sit_desc   desc = plain(2, 2, MOD_QAM16, 200, 8, 16);
    sit_symbol sym;
    switch_channel(desc, 1, 0);
    env.sink.set_mode(SINK_WAIT_VALID, 0, 0);
    for (int s = 0; s < 2; s++) sym = env.symbol(desc, 0.0, 0, 1'b1);
    env.wait_started(sym);
    env.cycles(300);
    env.sink.set_mode(SINK_WAIT_VALID, 0, 2);
    for (int s = 0; s < 2; s++) sym = env.symbol(desc, 0.0, 0, 1'b1);
    env.drain();
  endtask
endclass

// A drop while a beat is shown: the shown beat must stay until taken
class test_rev8_drop_shown extends sit_test;
  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  task body();
    sit_desc   desc = plain(2, 2, MOD_QPSK, 200, 4, 32);
    sit_symbol sym;
    switch_channel(desc, 1, 0);
    env.sink.set_mode(SINK_STALL);
    for (int s = 0; s < 2; s++) sym = env.symbol(desc, 0.0, 0, 1'b1);
    env.wait_started(sym);
    env.cycles(400);
    env.sink.set_mode(SINK_ALWAYS);
    sym = env.symbol(desc, 0.0, 0, 1'b1);
    sym.expect_valid = 1'b1;
    env.drain();
    expect_counter(CNT_DROP_IDX, 1, 1'b0);
  endtask
endclass

// Waiting beats that span two symbols when the drop comes
class test_drop_two_symbols extends sit_test;
  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  task body();
    sit_desc   desc = plain(2, 2, MOD_QPSK, 160, 4, 10);
    sit_symbol first;
    sit_symbol sym;
    switch_channel(desc, 1, 0);
    first = env.symbol(desc, 0.0, 0, 1'b1);
    for (int s = 0; s < 3; s++) sym = env.symbol(desc, 0.0, 0, 1'b1);
    env.wait_started(first);
    env.cycles(int'(desc.latency_d) - 10);
    env.sink.set_mode(SINK_STALL);
    env.cycles(300);
    env.sink.set_mode(SINK_RANDOM, 80);
    env.drain();
    expect_counter(CNT_DROP_IDX, 1, 1'b0);
  endtask
endclass

// ============================================================================
// Bank flip without an upload, malformed last matrix
// ============================================================================

class test_flip_no_upload extends sit_test;
  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  task body();
    sit_desc   desc = plain(2, 2, MOD_QPSK, 200, 4, 8);
    sit_symbol sym;
    switch_channel(desc, 1, 0);
    sym = env.symbol(desc, 0.0, 0, 1'b1);
    env.wait_started(sym);
    env.commit_ok(desc, 1, 1'b1);
    for (int s = 0; s < 2; s++) sym = env.symbol(desc, 0.0, 0, 1'b0);
    env.wait_started(sym);
    env.cycles(400);
    switch_channel(desc, 2, env.next_sym);
    sym = env.symbol(desc, 0.0, 0, 1'b1);
    sym.expect_valid = 1'b1;
    env.drain();
    expect_counter(CNT_CNR_IDX, 16);
  endtask
endclass

class test_upload_bad_last extends sit_test;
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
    env.drain();
    expect_counter(CNT_FRAMING_IDX, 1);
    expect_counter(CNT_CNR_IDX, 1);
  endtask
endclass

// ============================================================================
// Channel-written rule after a long upload
// ============================================================================

// A new-channel symbol offered right behind an upload of many matrices,
// first into a free bank, then into the bank freed by draining
class test_chan_written extends sit_test;
  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  task body();
    sit_desc   desc = plain(4, 8, MOD_QPSK, 600, 12, 15);
    sit_symbol sym;
    for (int swap = 0; swap < 3; swap++) begin
      if (sym != null) env.wait_started(sym);
      switch_channel(desc, 2, env.next_sym);
      sym = env.symbol(desc, 0.0, 0, 1'b0);
      sym.expect_valid = 1'b1;
    end
    env.drain();
    expect_counter(CNT_CNR_IDX, 0);
  endtask
endclass

// The shapes of a random run in which the input and the model disagreed on
// the channel-written rule: three one-vector symbols with a long D, then a
// 4x8 upload of 15 matrices and its symbol
class test_chan_written_replay extends sit_test;
  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  task body();
    sit_desc   first_desc = plain(2, 4, MOD_QAM256, 771, 23, 1);
    sit_desc   second_desc = plain(4, 8, MOD_QAM256, 904, 12, 15);
    sit_symbol sym;
    first_desc.modulation = '{MOD_QAM256, MOD_QAM16, MOD_QAM256, MOD_BPSK, 0, 0, 0, 0};
    first_desc.soft_en = 1'b1;
    first_desc.mmse_en = 1'b1;
    first_desc.llr_clip = 44;
    second_desc.llr_clip = 75;
    for (int round = 0; round < 3; round++) begin
      if (sym != null) env.wait_started(sym);
      switch_channel(first_desc, 2, env.next_sym);
      for (int s = 0; s < 3; s++) sym = env.symbol(first_desc, 0.02, 3, 1'b0);
      env.wait_started(sym);
      switch_channel(second_desc, 2, env.next_sym);
      for (int s = 0; s < 3; s++) begin
        sym = env.symbol(second_desc, 0.02, 3, 1'b0);
        sym.expect_valid = 1'b1;
      end
    end
    env.drain();
    expect_counter(CNT_CNR_IDX, 0);
  endtask
endclass
