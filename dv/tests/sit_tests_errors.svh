// ============================================================================
// sit_tests_errors.svh : One test per row of the error table
// ============================================================================

// ============================================================================
// Data framing
// ============================================================================

// Data index not above the previous one, and a data beat with no open
// symbol; both beats are discarded with a framing error
class test_err_data_order extends sit_test;
  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  task body();
    sit_desc   desc = plain(2, 2, MOD_QAM16, 300, 6, 8);
    sit_symbol sym;
    env.data_beat(3, 1'b0);
    switch_channel(desc, 1, 0);
    sym = env.build_symbol(desc, 0.0, 1'b1);
    for (int n = 0; n < 4; n++) env.push_vector(sym, n, 0, n == 0);
    env.push_vector(sym, 3, 0, 1'b0);
    env.push_vector(sym, 1, 0, 1'b0);
    for (int n = 4; n < 8; n++) env.push_vector(sym, n, 1);
    env.drain();
    expect_counter(CNT_FRAMING_IDX, 3);
    expect_counter(CNT_MISSING_IDX, 0);
  endtask
endclass

// Skipped indices come out as missing beats at their slots
class test_err_index_skip extends sit_test;
  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  task body();
    sit_desc   desc = plain(2, 2, MOD_QAM16, 300, 6, 12);
    sit_symbol sym;
    switch_channel(desc, 1, 0);
    sym = env.symbol(desc, 0.0, 0, 1'b1, 0, 3, 5);
    sym = env.symbol(desc, 0.0, 0, 1'b1, 0, 11, 11);
    env.drain();
    expect_counter(CNT_MISSING_IDX, 4);
    expect_counter(CNT_FRAMING_IDX, 0);
  endtask
endclass

// A symbol start with no descriptor, an index at or above N with and
// without sos
class test_err_index_range extends sit_test;
  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  task body();
    sit_desc   desc = plain(2, 2, MOD_QAM16, 300, 6, 8);
    sit_symbol sym;
    env.data_beat(0, 1'b1);
    env.data_beat(1, 1'b0);
    env.wait_source_idle();
    switch_channel(desc, 1, 0);

    // Index 9 of 8 after vector 4, then the rest
    sym = env.build_symbol(desc, 0.0, 1'b1);
    for (int n = 0; n < 5; n++) env.push_vector(sym, n, 0, n == 0);
    env.push_vector(sym, 5, 0, 1'b0, 9);
    for (int n = 5; n < 8; n++) env.push_vector(sym, n, 0);

    // Start with index 8: admitted, its beat discarded, vector 0 missing
    sym = env.build_symbol(desc, 0.0, 1'b1);
    env.push_vector(sym, 0, 0, 1'b1, 8);
    for (int n = 1; n < 8; n++) env.push_vector(sym, n, 0);
    env.drain();
    expect_counter(CNT_FRAMING_IDX, 4);
    expect_counter(CNT_MISSING_IDX, 1);
    expect_counter(CNT_SYMBOLS_IDX, 2);
  endtask
endclass

// ============================================================================
// Channel framing
// ============================================================================

// Columns out of order and an incomplete matrix discard their matrices; the
// vectors of those subcarriers are erased as channel-not-ready
class test_err_chan_column extends sit_test;
  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  task body();
    sit_desc desc = plain(2, 2, MOD_QPSK, 300, 6, 8);
    sit_matrix matrices[$];
    sit_symbol sym;
    env.commit_ok(desc, 0, 1'b1);
    env.new_channel(8, 1, matrices);
    env.use_channel(matrices);
    for (int m = 0; m < 8; m++) begin
      case (m)
        // Column 3 after column 1
        2: begin
          env.src.push(env.column_beat(matrices[m], 0, 1'b0, 1'b0, 0));
          env.src.push(env.column_beat(matrices[m], 1, 1'b0, 1'b0, 0));
          env.src.push(env.column_beat(matrices[m], 3, 1'b0, 1'b0, 0));
        end
        // Interrupted by the next matrix's column 0
        5: begin
          env.src.push(env.column_beat(matrices[m], 0, 1'b0, 1'b0, 0));
          env.src.push(env.column_beat(matrices[m], 1, 1'b0, 1'b0, 0));
        end
        default: begin
          for (int j = 0; j < 4; j++)
          env.src.push(env.column_beat(matrices[m], j, m == 0, m == 7, 0));
        end
      endcase
    end
    sym = env.symbol(desc, 0.0, 0, 1'b1);
    env.drain();
    expect_counter(CNT_FRAMING_IDX, 2);
    expect_counter(CNT_CNR_IDX, 2);
  endtask
endclass

// Channel beats outside an open upload are discarded
class test_err_chan_outside extends sit_test;
  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  task body();
    sit_desc desc = plain(2, 2, MOD_QPSK, 300, 6, 4);
    sit_matrix matrices[$];
    sit_symbol sym;
    env.commit_ok(desc, 0, 1'b1);
    env.new_channel(4, 1, matrices);
    // Column 0 without the first marker, then a lone column 2
    env.src.push(env.column_beat(matrices[0], 0, 1'b0, 1'b0, 0));
    env.src.push(env.column_beat(matrices[1], 2, 1'b0, 1'b0, 0));
    env.upload(matrices);
    env.use_channel(matrices);
    sym = env.symbol(desc, 0.0, 0, 1'b1);
    env.drain();
    expect_counter(CNT_FRAMING_IDX, 2);
    expect_counter(CNT_CNR_IDX, 0);
  endtask
endclass

// An upload while the target bank is loaded is discarded with a bank
// error, and the loaded channel is the one used
class test_err_bank_busy extends sit_test;
  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  task body();
    sit_desc desc = plain(2, 4, MOD_QAM16, 300, 6, 8);
    sit_matrix first_upload[$];
    sit_matrix second_upload[$];
    sit_symbol sym;
    env.commit_ok(desc, 0, 1'b1);
    env.new_channel(8, 1, first_upload);
    env.new_channel(8, 2, second_upload);
    env.upload(first_upload);
    env.upload(second_upload);
    env.wait_source_idle();
    env.cycles(400);
    env.use_channel(first_upload);
    sym = env.symbol(desc, 0.0, 0, 1'b1);
    env.drain();
    expect_counter(CNT_BANK_IDX, 1);
    expect_counter(CNT_CNR_IDX, 0);
  endtask
endclass

// A symbol that starts on an incomplete active bank is erased whole; the
// rest of the upload is then written and the next symbol detected
class test_err_chan_not_ready extends sit_test;
  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  task body();
    sit_desc desc = plain(2, 2, MOD_QPSK, 300, 6, 8);
    sit_matrix matrices[$];
    sit_matrix head[$];
    sit_matrix tail[$];
    sit_symbol sym;
    env.commit_ok(desc, 0, 1'b1);
    env.new_channel(8, 1, matrices);
    env.use_channel(matrices);
    for (int m = 0; m < 8; m++) begin
      for (int j = 0; j < 4; j++) begin
        if (m < 4) env.src.push(env.column_beat(matrices[m], j, m == 0, 1'b0, 0));
      end
    end
    sym = env.symbol(desc, 0.0, 0, 1'b0);
    env.wait_started(sym);
    for (int m = 4; m < 8; m++) begin
      for (int j = 0; j < 4; j++) env.src.push(env.column_beat(matrices[m], j, 1'b0, m == 7, 0));
    end
    env.wait_source_idle();
    env.cycles(300);
    sym = env.symbol(desc, 0.0, 0, 1'b1);
    sym.expect_valid = 1'b1;
    env.drain();
    expect_counter(CNT_CNR_IDX, 8);
  endtask
endclass

// ============================================================================
// Admission and lateness
// ============================================================================

// Symbols offered back to back are held, and every held cycle counted
class test_err_admit_hold extends sit_test;
  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  task body();
    sit_desc   desc = plain(2, 2, MOD_QPSK, 200, 4, 16);
    sit_symbol sym;
    switch_channel(desc, 1, 0);
    for (int s = 0; s < 6; s++) sym = env.symbol(desc, 0.0, 0, 1'b1);
    env.drain();
    expect_counter(CNT_HOLD_IDX, 1, 1'b0);
    expect_counter(CNT_SYMBOLS_IDX, 6);
  endtask
endclass

// Vectors that arrive after their slot come out missing
class test_err_late_vector extends sit_test;
  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  task body();
    sit_desc   desc = plain(2, 2, MOD_QPSK, 160, 4, 8);
    sit_symbol sym;
    switch_channel(desc, 1, 0);
    sym = env.build_symbol(desc, 0.0, 1'b1);
    for (int n = 0; n < 4; n++) env.push_vector(sym, n, 0, n == 0);
    for (int n = 4; n < 8; n++) env.push_vector(sym, n, (n == 4) ? 190 : 0);
    env.drain();
    expect_counter(CNT_MISSING_IDX, 4);
  endtask
endclass

// More vectors than contexts can search by their dispatch times
class test_err_late_dispatch extends sit_test;
  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  task body();
    sit_desc   desc = plain(4, 4, MOD_QAM4096, 160, 4, 64);
    sit_symbol sym;
    switch_channel(desc, 2, 0);
    for (int s = 0; s < 2; s++) sym = env.symbol(desc, 0.05, 0, 1'b0);
    env.drain();
    expect_counter(CNT_LATE_IDX, 1, 1'b0);
  endtask
endclass

// A subcarrier left out of a complete upload is erased as channel-not-ready
class test_err_sc_invalid extends sit_test;
  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  task body();
    sit_desc desc = plain(2, 2, MOD_QPSK, 300, 6, 8);
    sit_matrix matrices[$];
    sit_matrix partial[$];
    sit_symbol sym;
    env.commit_ok(desc, 0, 1'b1);
    env.new_channel(8, 1, matrices);
    foreach (matrices[m]) if (m != 2 && m != 6) partial.push_back(matrices[m]);
    env.upload(partial);
    env.use_channel(matrices);
    sym = env.symbol(desc, 0.0, 0, 1'b1);
    env.drain();
    expect_counter(CNT_CNR_IDX, 2);
  endtask
endclass

// ============================================================================
// Budget and deadline
// ============================================================================

class test_err_budget extends sit_test;
  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  task body();
    sit_desc   desc = plain(4, 4, MOD_QAM64, 600, 16, 16);
    sit_symbol sym;
    desc.budget_policy = 1;
    desc.cap = 8;
    switch_channel(desc, 2, 0);
    for (int s = 0; s < 2; s++) sym = env.symbol(desc, 0.1, 0, 1'b0);
    env.drain();
    expect_counter(CNT_BUDGET_IDX, 1, 1'b0);
  endtask
endclass

class test_err_deadline extends sit_test;
  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  task body();
    sit_desc   desc = plain(4, 4, MOD_QAM4096, 160, 24, 6);
    sit_symbol sym;
    switch_channel(desc, 2, 0);
    for (int s = 0; s < 2; s++) sym = env.symbol(desc, 0.2, 0, 1'b0);
    env.drain();
    expect_counter(CNT_DEADLINE_IDX, 1, 1'b0);
  endtask
endclass

// A result with no leaf needs a stop before the first leaf, which the
// dispatch bound is meant to exclude; the test loads the engines hard and
// reports the count it saw
class test_err_no_leaf extends sit_test;
  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  task body();
    sit_desc   desc = plain(4, 8, MOD_QAM4096, 160, 4, 64);
    sit_symbol sym;
    int        value;
    desc.mmse_en = 1'b1;
    desc.sigma2  = '{65536, 65536, 65536, 65536, 0, 0, 0, 0};
    switch_channel(desc, 2, 0);
    for (int s = 0; s < 3; s++) sym = env.symbol(desc, 1.0, 0, 1'b0);
    env.drain();
    env.read(REG_COUNTER_0 + 4 * CNT_NO_LEAF_IDX, value);
    $display("no-leaf results: %0d", value);
  endtask
endclass

// Searches cut short at their deadlines still hold a leaf, because the
// dispatch bound leaves every search the passes to its first leaf
class test_err_no_leaf_bound extends sit_test;
  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  task body();
    sit_desc   tight = plain(4, 4, MOD_QAM4096, 160, 24, 6);
    sit_desc   dense = plain(4, 8, MOD_QAM4096, 160, 4, 64);
    sit_symbol sym;
    dense.mmse_en = 1'b1;
    dense.sigma2  = '{65536, 65536, 65536, 65536, 0, 0, 0, 0};
    switch_channel(tight, 2, 0);
    for (int s = 0; s < 2; s++) sym = env.symbol(tight, 0.2, 0, 1'b0);
    env.drain();
    switch_channel(dense, 2, env.next_sym);
    for (int s = 0; s < 3; s++) sym = env.symbol(dense, 1.0, 0, 1'b0);
    env.drain();
    expect_counter(CNT_DEADLINE_IDX, 1, 1'b0);
    expect_counter(CNT_NO_LEAF_IDX, 0);
  endtask
endclass

// ============================================================================
// Output drop
// ============================================================================

class test_err_drop extends sit_test;
  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  task body();
    sit_desc   desc = plain(2, 2, MOD_QPSK, 200, 4, 32);
    sit_symbol sym;
    switch_channel(desc, 1, 0);
    sym = env.symbol(desc, 0.0, 0, 1'b1);
    env.wait_started(sym);
    env.cycles(190);
    env.sink.set_mode(SINK_STALL);
    env.cycles(200);
    env.sink.set_mode(SINK_ALWAYS);
    sym = env.symbol(desc, 0.0, 0, 1'b1);
    env.drain();
    expect_counter(CNT_DROP_IDX, 1, 1'b0);
  endtask
endclass

// ============================================================================
// Commit checks and unmapped addresses
// ============================================================================

class test_err_commit extends sit_test;
  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  task try_commit(sit_desc desc, int apply_idx, int expected_code, int strb = 'hF);
    bit slverr;
    int code;
    env.program_shadow(desc);
    env.apb.write(REG_COMMIT, apply_idx & 'hFFFF, slverr, strb);
    env.read(REG_COMMIT_STATUS, code);
    if (slverr != (expected_code != COMMIT_OK) || code != expected_code)
      env.sb.fail($sformatf(
                  "commit gave pslverr %0d code %0d, expected code %0d: %s",
                  slverr,
                  code,
                  expected_code,
                  desc.describe()
                  ));
  endtask

  task body();
    sit_desc desc;
    sit_desc good = plain(2, 4, MOD_QAM16, 200, 4, 8);
    int      value;

    env.write(REG_IRQ_ENABLE, 'h31FC7);
    try_commit(good, 0, COMMIT_STROBE, 'h3);

    desc = good.copy();
    desc.n_streams = 0;
    try_commit(desc, 0, COMMIT_SHAPE);
    desc = good.copy();
    desc.n_streams = 5;
    try_commit(desc, 0, COMMIT_SHAPE);
    desc = good.copy();
    desc.n_antennas = 0;
    try_commit(desc, 0, COMMIT_SHAPE);
    desc = good.copy();
    desc.n_antennas = 9;
    try_commit(desc, 0, COMMIT_SHAPE);
    desc = good.copy();
    desc.n_streams = 4;
    desc.n_antennas = 3;
    try_commit(desc, 0, COMMIT_SHAPE);

    desc = good.copy();
    desc.modulation[1] = 7;
    try_commit(desc, 0, COMMIT_MODULATION);

    desc = good.copy();
    desc.soft_en = 1'b1;
    desc.sigma2[1] = 0;
    try_commit(desc, 0, COMMIT_NOISE);
    desc = good.copy();
    desc.mmse_en = 1'b1;
    desc.sigma2[0] = 0;
    try_commit(desc, 0, COMMIT_NOISE);

    desc = good.copy();
    desc.latency_d = 159;
    try_commit(desc, 0, COMMIT_TIMING);
    desc = good.copy();
    desc.cadence_c = 3;
    try_commit(desc, 0, COMMIT_TIMING);
    desc = good.copy();
    desc.n_vec = 0;
    try_commit(desc, 0, COMMIT_TIMING);
    desc = good.copy();
    desc.n_vec = env.cfg.NUM_SUBCARRIERS + 1;
    try_commit(desc, 0, COMMIT_TIMING);

    desc = good.copy();
    desc.llr_clip = 0;
    try_commit(desc, 0, COMMIT_CLIP);

    // Policy 3 is K-best, whose rate check refuses D = 200
    desc = good.copy();
    desc.budget_policy = 3;
    try_commit(desc, 0, COMMIT_KBEST_RATE);
    desc = good.copy();
    desc.budget_policy = 1;
    desc.cap = 3;
    try_commit(desc, 0, COMMIT_BUDGET);
    desc = good.copy();
    desc.budget_policy = 2;
    desc.cap = 4;
    desc.pool = 31;
    try_commit(desc, 0, COMMIT_BUDGET);

    try_commit(good, 'h8000, COMMIT_APPLY);

    // Checks that pass: modulation 7 and zero noise on unused streams,
    // the largest apply index of the future half
    desc = good.copy();
    desc.modulation[3] = 7;
    desc.soft_en = 1'b1;
    desc.sigma2[2] = 0;
    try_commit(desc, 'h7FFF, COMMIT_OK);
    try_commit(good, 0, COMMIT_PENDING);
    env.read(REG_STATUS, value);
    env.read(REG_IRQ_STATUS, value);
    if (env.apb_vif.irq !== 1'b1) env.sb.fail("irq low with commit-error enabled and raised");
    env.write(REG_IRQ_STATUS, value);
    env.cycles(2);
    if (env.apb_vif.irq !== 1'b0) env.sb.fail("irq still high after clearing every source");
  endtask
endclass

class test_err_apb extends sit_test;
  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  task body();
    int value;
    bit slverr;
    int unmapped[] = '{
        'h00C,
        'h038,
        'h03C,
        'h070,
        'h07C,
        'h0D4,
        'h0FC,
        'h154,
        'h1FC,
        'h240,
        'h400,
        'hFFC
    };
    int read_only[] = '{
        REG_ID,
        REG_VERSION,
        REG_PARAMS,
        REG_STATUS,
        REG_SYMBOL,
        REG_BANK,
        REG_COMMIT_STATUS,
        REG_COUNTER_0 + 8
    };
    foreach (unmapped[i]) begin
      env.apb.read(unmapped[i], value, slverr);
      if (!slverr || value != 0)
        env.sb.fail($sformatf(
                    "read of unmapped 0x%03h: pslverr %0d data 0x%08h", unmapped[i], slverr, value
                    ));
      env.apb.write(unmapped[i], $urandom, slverr);
      if (!slverr) env.sb.fail($sformatf("write of unmapped 0x%03h without pslverr", unmapped[i]));
    end

    // Read-only registers refuse writes, write-only ones read zero
    foreach (read_only[i]) begin
      env.apb.write(read_only[i], 'h5A5A5A5A, slverr);
      if (!slverr)
        env.sb.fail($sformatf("write of read-only 0x%03h without pslverr", read_only[i]));
    end
    env.apb.read(REG_COMMIT, value, slverr);
    if (slverr || value != 0) env.sb.fail("read of COMMIT not zero without error");
    env.apb.read(REG_COUNTER_CLEAR, value, slverr);
    if (slverr || value != 0) env.sb.fail("read of COUNTER_CLEAR not zero without error");

    // Byte strobes on a read-write register, and fixed values
    env.write(REG_LLR, 'h11223344);
    env.write(REG_LLR, 'h00FFFF00, 'h4);
    env.read(REG_LLR, value);
    if (value != 'h007F3344) env.sb.fail($sformatf("LLR after strobed write 0x%08h", value));
    env.read(REG_ID, value);
    if (value != ID_VALUE) env.sb.fail($sformatf("ID 0x%08h", value));
    env.read(REG_VERSION, value);
    if (value != VERSION_VALUE) env.sb.fail($sformatf("VERSION 0x%08h", value));
    env.read(REG_PARAMS, value);
    if (value != ((env.cfg.NUM_SUBCARRIERS << 16) | (env.cfg.NUM_CONTEXTS << 8) | env.cfg.NUM_ENGINES))
      env.sb.fail($sformatf("PARAMS 0x%08h", value));
    env.read(REG_BANK, value);
    if (value != 'h100) env.sb.fail($sformatf("BANK after reset 0x%08h", value));
    env.read(REG_COUNTER_0 + 4 * CNT_MARGIN_IDX, value);
    if (value != -1) env.sb.fail($sformatf("minimum margin after reset 0x%08h", value));
  endtask
endclass
