// ============================================================================
// sit_tests_eight.svh : Top-level tests of five to eight streams
// ============================================================================

// ============================================================================
// Identity channel, hard output
// ============================================================================

// Every stream count from 5 to 8 on an 8x8 identity channel without noise,
// each with a channel uploaded under its own descriptor
class test_eight_identity_hard extends sit_test;
  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  task body();
    int        streams[4] = '{8, 5, 6, 7};
    int        codes  [4] = '{MOD_QAM64, MOD_QPSK, MOD_QAM16, MOD_BPSK};
    sit_symbol sym;
    for (int seg = 0; seg < 4; seg++) begin
      sit_desc desc = plain(streams[seg], 8, codes[seg], 400, 8, 24);
      if (sym != null) env.wait_started(sym);
      $display("segment %0d from symbol %0d: %s", seg, env.next_sym, desc.describe());
      switch_channel(desc, 0, env.next_sym);
      for (int s = 0; s < 2; s++) sym = env.symbol(desc, 0.0, 1, 1'b1);
    end
    env.drain();
  endtask
endclass

// ============================================================================
// Mixed modulations
// ============================================================================

// BPSK beside 64-QAM among eight streams, in hard and soft mode, on
// dominant and Rayleigh channels, and six streams of drawn modulations
class test_eight_mixed_mod extends sit_test;
  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  task body();
    int unsigned orders[3][STREAMS] = '{
        '{MOD_BPSK, MOD_QAM64, MOD_QPSK, MOD_QAM16, MOD_QAM64, MOD_BPSK, MOD_QAM16, MOD_QPSK},
        '{MOD_QAM64, MOD_BPSK, MOD_QAM64, MOD_BPSK, MOD_QPSK, MOD_QAM16, MOD_QPSK, MOD_QAM16},
        '{MOD_QAM16, MOD_QPSK, MOD_BPSK, MOD_QAM64, MOD_BPSK, MOD_QAM64, MOD_QAM64, MOD_BPSK}
    };
    sit_symbol sym;
    for (int seg = 0; seg < 4; seg++) begin
      sit_desc desc = plain((seg == 3) ? 6 : 8, (seg == 3) ? 7 : 8, MOD_QPSK, 6000, 32, 16);
      if (seg < 3) desc.modulation = orders[seg];
      else foreach (desc.modulation[k]) desc.modulation[k] = $urandom_range(WIDE_TOP_MODULATION, 0);
      desc.soft_en = (seg != 0);
      desc.mmse_en = (seg == 3);
      desc.llr_scale = 1024;
      foreach (desc.sigma2[k]) desc.sigma2[k] = 400 + 60 * k;
      if (sym != null) env.wait_started(sym);
      $display("segment %0d from symbol %0d: %s", seg, env.next_sym, desc.describe());
      switch_channel(desc, (seg == 0) ? 1 : 2, env.next_sym);
      for (int s = 0; s < 2; s++) sym = env.symbol(desc, (seg == 0) ? 0.0 : 0.01, 1, seg == 0);
    end
    env.drain();
  endtask
endclass

// ============================================================================
// Near-singular channels
// ============================================================================

// Eight-column channels with a stream 54 dB down, streams almost parallel
// and a quarter turn apart, which give tiny R diagonals and saturated
// reciprocals, in hard and soft mode with MMSE off and on
class test_eight_near_singular extends sit_test;
  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  function int nudge();
    return $urandom_range(16, 0) - 8;
  endfunction

  function sit_matrix shaped(int subcarrier, int shape);
    sit_matrix matrix = new();
    matrix.subcarrier = subcarrier;
    matrix.set_random(0.5, STREAMS);
    for (int i = 0; i < 8; i++) begin
      case (shape)
        0: begin
          matrix.h_re[i][5] = matrix.h_re[i][5] / 512;
          matrix.h_im[i][5] = matrix.h_im[i][5] / 512;
        end
        1: begin
          matrix.h_re[i][6] = matrix.h_re[i][0] + nudge();
          matrix.h_im[i][6] = matrix.h_im[i][0] + nudge();
        end
        2: begin
          matrix.h_re[i][7] = matrix.h_re[i][4] / 2 + nudge();
          matrix.h_im[i][7] = matrix.h_im[i][4] / 2 + nudge();
        end
        default: begin
          matrix.h_re[i][4] = -matrix.h_im[i][3] + nudge();
          matrix.h_im[i][4] = matrix.h_re[i][3] + nudge();
        end
      endcase
    end
    return matrix;
  endfunction

  task body();
    int        codes[4] = '{MOD_QPSK, MOD_QAM16, MOD_QAM64, MOD_QPSK};
    sit_symbol sym;
    for (int seg = 0; seg < 4; seg++) begin
      sit_desc   desc = plain(8, 8, codes[seg], 8000, 32, 12);
      sit_matrix matrices[$];
      desc.soft_en = (seg != 2);
      desc.mmse_en = (seg == 1);
      desc.llr_scale = 1024;
      foreach (desc.sigma2[k]) desc.sigma2[k] = 328;
      if (sym != null) env.wait_started(sym);
      $display("segment %0d from symbol %0d: %s", seg, env.next_sym, desc.describe());
      env.commit_ok(desc, env.next_sym, 1'b1);
      for (int sc = 0; sc < 12; sc++) matrices.push_back(shaped(sc, sc % 4));
      env.upload(matrices);
      env.use_channel(matrices);
      for (int s = 0; s < 2; s++) sym = env.symbol(desc, 0.05, 1, 1'b0);
    end
    env.drain();
  endtask
endclass

// ============================================================================
// Exact metric ties
// ============================================================================

// Eight streams on the identity channel with some axes received exactly
// between the two middle points, so that both labels of the top bit give
// the same metric and the LLR of that bit must be +-1. An axis is tied
// with a probability of 1/8, because every tied axis doubles the leaves
// of equal metric that the search must visit.
class test_eight_ties extends test_soft_ties;
  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  function void shape_wide(sit_symbol sym);
    sit_desc desc = sym.desc;
    int      per_stream = desc.bytes_per_stream();
    foreach (sym.vectors[n]) begin
      sit_vector vector = sym.vectors[n];
      bit [47:0] mask = '0;
      vector.tdata = '0;
      foreach (vector.tx_bit[b]) vector.tx_bit[b] = -1;
      for (int k = 0; k < int'(desc.n_streams); k++) begin
        int mod_k = desc.modulation[k];
        int p_i = bits_i(mod_k);
        int p_q = bits_q(mod_k);
        bit tie_i = $urandom_range(7, 0) == 0;
        bit tie_q = (p_q != 0) && ($urandom_range(7, 0) == 0);
        vector.tdata[32*k+:16]    = 16'(axis_sample(mod_k, p_i, tie_i));
        vector.tdata[32*k+16+:16] = 16'(axis_sample(mod_k, p_q, tie_q));
        if (tie_i) mask[per_stream*k+p_i-1] = 1'b1;
        if (tie_q) mask[per_stream*k+p_i+p_q-1] = 1'b1;
      end
      tie_mask[(longint'(sym.sym_idx) << 11) | n] = mask;
    end
  endfunction

  task body();
    int        streams[4] = '{8, 5, 8, 7};
    int        codes  [4] = '{MOD_QPSK, MOD_QAM16, MOD_QAM64, MOD_BPSK};
    sit_symbol sym;
    start_watch();
    for (int seg = 0; seg < 4; seg++) begin
      sit_desc desc = soft_plain(streams[seg], 8, codes[seg], 20000, 64, 8);
      if (seg == 3)
        desc.modulation = '{MOD_BPSK, MOD_QAM16, MOD_QPSK, MOD_QAM64, MOD_QAM64, MOD_BPSK,
                            MOD_QAM16, 0};
      // A small clip keeps the soft searches of eight streams short
      desc.llr_scale = 4096;
      desc.llr_clip = 8;
      if (sym != null) env.wait_started(sym);
      $display("segment %0d from symbol %0d: %s", seg, env.next_sym, desc.describe());
      switch_channel(desc, 0, env.next_sym);
      sym = env.build_symbol(desc);
      shape_wide(sym);
      for (int n = 0; n < int'(desc.n_vec); n++) env.push_vector(sym, n, 0, n == 0);
    end
    env.drain();
    $display("ties: %0d tied bits seen at +-1", tie_bits);
    if (tie_bits == 0) env.sb.fail("no tied bit was seen");
  endtask
endclass

// ============================================================================
// Mode changes
// ============================================================================

// Four streams to eight at a programmed symbol and back. The eight-column
// upload is sent while the symbols of the four-stream bank are still in
// the engines, and the four-column upload back waits for the bank that the
// first four-stream symbols used to drain.
class test_eight_mode_switch extends sit_test;
  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  task wait_bank_free(int bank);
    int value;
    int waited = 0;
    do begin
      env.cycles(50);
      env.read(REG_BANK, value);
      waited += 50;
    end while (((value >> (4 * bank)) & 'hF) != 0 && waited < 200000);
    if (waited >= 200000) env.sb.fail($sformatf("bank %0d never free, BANK 0x%08h", bank, value));
  endtask

  task body();
    sit_desc   four = plain(4, 8, MOD_QAM16, 1500, 16, 32);
    sit_desc   eight = plain(8, 8, MOD_QAM16, 1500, 16, 32);
    sit_desc   back = plain(3, 6, MOD_QAM64, 700, 10, 32);
    sit_matrix matrices[$];
    sit_symbol sym;

    // Four streams on bank 0
    switch_channel(four, 1, 0);
    sym = env.symbol(four, 0.0, 1, 1'b1);
    env.wait_started(sym);

    // Eight streams from symbol 2, uploaded to bank 1 behind symbol 1
    env.commit_ok(eight, 2, 1'b1);
    sym = env.symbol(four, 0.0, 1, 1'b1);
    env.new_channel(int'(eight.n_vec), 1, matrices);
    env.wait_started(sym);
    env.upload(matrices);
    env.use_channel(matrices);
    for (int s = 0; s < 2; s++) sym = env.symbol(eight, 0.0, 1, 1'b1);
    env.wait_started(sym);

    // Back to four streams once bank 0 has drained
    env.commit_ok(back, env.next_sym, 1'b1);
    wait_bank_free(0);
    env.new_channel(int'(back.n_vec), 2, matrices);
    env.upload(matrices);
    env.use_channel(matrices);
    for (int s = 0; s < 2; s++) sym = env.symbol(back, 0.0, 1, 1'b0);
    env.drain();
    expect_counter(CNT_CNR_IDX, 0);
    expect_counter(CNT_BANK_IDX, 0);
    expect_counter(CNT_FRAMING_IDX, 0);
  endtask
endclass

// ============================================================================
// Shape mismatch
// ============================================================================

// Descriptors that change the stream or antenna count without a new
// channel: every vector of their symbols is erased with channel-not-ready,
// and a descriptor of the bank's own shape detects again
class test_eight_shape_mismatch extends sit_test;
  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  task body();
    sit_desc   base = plain(6, 8, MOD_QAM16, 400, 8, 16);
    sit_desc   more_streams = plain(7, 8, MOD_QAM16, 400, 8, 16);
    sit_desc   fewer_antennas = plain(6, 7, MOD_QAM16, 400, 8, 16);
    sit_desc   narrow = plain(4, 8, MOD_QAM16, 400, 8, 16);
    sit_desc   order[5];
    int        erased = 0;
    sit_symbol sym;
    order = '{more_streams, fewer_antennas, base, narrow, base};

    switch_channel(base, 1, 0);
    sym = env.symbol(base, 0.0, 0, 1'b1);
    foreach (order[i]) begin
      env.wait_started(sym);
      env.commit_ok(order[i], env.next_sym, 1'b0);
      sym = env.symbol(order[i], 0.0, 0, order[i] == base);
      if (order[i] != base) erased += int'(order[i].n_vec);
    end
    env.drain();
    expect_counter(CNT_CNR_IDX, erased);
  endtask
endclass

// ============================================================================
// Commit checks of five to eight streams
// ============================================================================

class test_eight_noise_refused extends test_err_commit;
  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  task body();
    sit_desc desc;
    sit_desc good = plain(8, 8, MOD_QAM64, 400, 4, 8);
    int      value;

    env.write(REG_IRQ_ENABLE, 'h31FC7);

    // A used stream of five to eight with no noise, soft or MMSE
    for (int streams = 5; streams <= 8; streams++) begin
      desc = good.copy();
      desc.n_streams = streams;
      desc.soft_en = 1'b1;
      desc.sigma2[streams - 1] = 0;
      try_commit(desc, 0, COMMIT_NOISE);
      desc = good.copy();
      desc.n_streams = streams;
      desc.mmse_en = 1'b1;
      desc.sigma2[$urandom_range(streams - 1, 4)] = 0;
      try_commit(desc, 0, COMMIT_NOISE);
    end

    // Hard mode without MMSE takes a zero noise variance
    desc = good.copy();
    desc.sigma2[6] = 0;
    try_commit(desc, 0, COMMIT_OK);
    env.cycles(4);
    env.read(REG_STATUS, value);

    // A stream above the count may have none
    env.reset();
    env.program_labels();
    desc = good.copy();
    desc.n_streams = 5;
    desc.soft_en = 1'b1;
    desc.sigma2[5] = 0;
    desc.sigma2[7] = 0;
    try_commit(desc, 0, COMMIT_OK);
    env.read(REG_IRQ_STATUS, value);
  endtask
endclass

class test_eight_commit_errors extends test_err_commit;
  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  task body();
    sit_desc desc;
    sit_desc good = plain(8, 8, MOD_QAM64, 400, 4, 8);
    int      value;

    env.write(REG_IRQ_ENABLE, 'h31FC7);

    // A used stream above 64-QAM
    for (int streams = 5; streams <= 8; streams++) begin
      for (int code = MOD_QAM256; code <= MOD_QAM4096; code++) begin
        desc = good.copy();
        desc.n_streams = streams;
        desc.modulation[$urandom_range(streams - 1, 0)] = code;
        try_commit(desc, 0, COMMIT_WIDE_MOD);
      end
    end

    // Code 7 is checked first, and unused streams are free
    desc = good.copy();
    desc.modulation[2] = 7;
    desc.modulation[6] = MOD_QAM4096;
    try_commit(desc, 0, COMMIT_MODULATION);

    // More than eight streams, and more streams than antennas
    for (int streams = 9; streams <= 15; streams += 3) begin
      desc = good.copy();
      desc.n_streams = streams;
      try_commit(desc, 0, COMMIT_SHAPE);
    end
    desc = good.copy();
    desc.n_antennas = 7;
    try_commit(desc, 0, COMMIT_SHAPE);

    // The budget checks use 2 N_s passes per vector
    desc = good.copy();
    desc.budget_policy = 1;
    desc.cap = 15;
    try_commit(desc, 0, COMMIT_BUDGET);

    // Passes: 4096-QAM on the streams above the count, and four streams of
    // 4096-QAM
    desc = good.copy();
    desc.n_streams = 5;
    desc.modulation[5] = MOD_QAM4096;
    desc.modulation[7] = 7;
    try_commit(desc, 'h10, COMMIT_OK);
    env.cycles(4);
    env.read(REG_STATUS, value);
    env.reset();
    env.program_labels();
    desc = plain(4, 4, MOD_QAM4096, 400, 4, 8);
    try_commit(desc, 0, COMMIT_OK);
    env.read(REG_IRQ_STATUS, value);
  endtask
endclass

// ============================================================================
// Framing errors of eight-column uploads
// ============================================================================

// An eight-column matrix without column 7, one with columns out of order
// and a four-column matrix with a column of 4 or more. Each is a framing
// error, and the vectors of its subcarrier are erased as channel-not-ready.
class test_eight_framing_errors extends sit_test;
  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  task body();
    sit_desc   wide = plain(8, 8, MOD_QPSK, 400, 8, 8);
    sit_desc   narrow = plain(4, 8, MOD_QPSK, 400, 8, 8);
    sit_matrix matrices[$];
    sit_symbol sym;

    env.commit_ok(wide, 0, 1'b1);
    env.new_channel(8, 1, matrices);
    env.use_channel(matrices);
    for (int m = 0; m < 8; m++) begin
      case (m)
        // Column 7 missing, the next matrix starts
        2: for (int j = 0; j < 7; j++) env.src.push(env.column_beat(matrices[m], j, 1'b0, 1'b0, 0));
        // Column 5 after column 3, then the stray column 4
        5: begin
          for (int j = 0; j < 4; j++) env.src.push(env.column_beat(matrices[m], j, 1'b0, 1'b0, 0));
          env.src.push(env.column_beat(matrices[m], 5, 1'b0, 1'b0, 0));
          env.src.push(env.column_beat(matrices[m], 4, 1'b0, 1'b0, 0));
        end
        default: begin
          for (int j = 0; j < STREAMS; j++)
          env.src.push(env.column_beat(matrices[m], j, m == 0, m == 7, 0));
        end
      endcase
    end
    sym = env.symbol(wide, 0.0, 0, 1'b1);
    env.wait_started(sym);

    // Four columns: column 4 in place of 3 and column 6 in place of 2
    env.commit_ok(narrow, env.next_sym, 1'b1);
    env.new_channel(8, 1, matrices);
    env.use_channel(matrices);
    for (int m = 0; m < 8; m++) begin
      case (m)
        1: begin
          for (int j = 0; j < 3; j++) env.src.push(env.column_beat(matrices[m], j, 1'b0, 1'b0, 0));
          env.src.push(env.column_beat(matrices[m], 4, 1'b0, 1'b0, 0));
        end
        6: begin
          env.src.push(env.column_beat(matrices[m], 0, 1'b0, 1'b0, 0));
          env.src.push(env.column_beat(matrices[m], 1, 1'b0, 1'b0, 0));
          env.src.push(env.column_beat(matrices[m], 6, 1'b0, 1'b0, 0));
        end
        default: begin
          for (int j = 0; j < NARROW_STREAMS; j++)
          env.src.push(env.column_beat(matrices[m], j, m == 0, m == 7, 0));
        end
      endcase
    end
    sym = env.symbol(narrow, 0.0, 0, 1'b1);
    env.drain();
    expect_counter(CNT_FRAMING_IDX, 5);
    expect_counter(CNT_CNR_IDX, 4);
  endtask
endclass

// ============================================================================
// Pooled budget at eight streams
// ============================================================================

// A pool of 16,384 passes, exactly the first-leaf reserve of eight streams
// and 1,024 vectors, is refused one pass below and accepted at the
// reserve. A symbol run on it ends every search at its first leaf, which
// the model predicts from the 15-bit reserve; a second symbol has a pool
// a little above the reserve.
class test_eight_pool_reserve extends sit_test;
  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  task body();
    int        vectors = int'(env.cfg.NUM_SUBCARRIERS);
    int        reserve = 2 * STREAMS * vectors;
    sit_desc   desc = plain(8, 8, MOD_QAM16, 600, 6, vectors);
    sit_symbol sym;
    bit        slverr;
    int        code;

    desc.budget_policy = 2;
    desc.cap = 65535;
    desc.soft_en = 1'b1;
    foreach (desc.sigma2[k]) desc.sigma2[k] = 1311;
    $display("pool reserve: %0d passes for %0d vectors of eight streams", reserve, vectors);

    desc.pool = reserve - 1;
    env.commit(desc, 0, 1'b1, slverr);
    env.read(REG_COMMIT_STATUS, code);
    if (!slverr || code != COMMIT_BUDGET)
      env.sb.fail($sformatf("pool of %0d passes: pslverr %0d code %0d", desc.pool, slverr, code));

    desc.pool = reserve;
    switch_channel(desc, 2, 0);
    sym = env.symbol(desc, 0.05, 0, 1'b0);
    env.wait_started(sym);
    desc = desc.copy();
    desc.pool = reserve + 3000;
    env.commit_ok(desc, env.next_sym, 1'b0);
    sym = env.symbol(desc, 0.05, 0, 1'b0);
    env.drain();
    expect_counter(CNT_NO_LEAF_IDX, 0);
    expect_counter(CNT_MISSING_IDX, 0);
  endtask
endclass

// ============================================================================
// Reset in mid-traffic of eight streams
// ============================================================================

class test_eight_reset_mid extends test_first_cycle;
  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  task body();
    sit_desc   desc = plain(8, 8, MOD_QAM16, 2000, 8, 32);
    sit_symbol sym;
    desc.soft_en = 1'b1;
    switch_channel(desc, 1, 0);
    for (int s = 0; s < 3; s++) sym = env.symbol(desc, 0.0, 1, 1'b1);
    env.wait_started(sym);
    env.cycles($urandom_range(200, 40));

    // An input beat and an APB read set up in the first cycle after it
    first_cycle_accesses();
    env.drain(2000);

    env.program_labels();
    switch_channel(desc, 2, 0);
    for (int s = 0; s < 2; s++) sym = env.symbol(desc, 0.01, 1, 1'b0);
    env.drain();
  endtask
endclass

// ============================================================================
// Registers of eight streams
// ============================================================================

class test_regs_eight_map extends sit_test;
  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  task check(int addr, int expected, string what);
    int value;
    bit slverr;
    env.apb.read(addr, value, slverr);
    if (slverr || value != expected)
      env.sb.fail($sformatf("%s at 0x%03h reads 0x%08h (pslverr %0d), expected 0x%08h", what,
                            addr, value, slverr, expected));
  endtask

  task body();
    int unmapped[] = '{'h00C, 'h038, 'h03C, 'h070, 'h07C, 'h0D4, 'h0FC};
    int value;
    bit slverr;

    // Build counts, read-only
    check(REG_PARAMS2, 'h88, "PARAMS2");
    env.apb.write(REG_PARAMS2, 'h5A5A5A5A, slverr);
    if (!slverr) env.sb.fail("write of PARAMS2 without pslverr");
    check(REG_PARAMS2, 'h88, "PARAMS2 after a write");

    // Reset values, then the writable bits of every field
    check(REG_MOD_HI, 0, "MOD_HI after reset");
    for (int k = 0; k < 4; k++) check(REG_SIGMA2_4 + 4 * k, 0, "SIGMA2 after reset");
    env.write(REG_MOD_HI, 'hFFFFFFFF);
    check(REG_MOD_HI, 'h7777, "MOD_HI");
    env.write(REG_MOD_HI, 'h12345678);
    check(REG_MOD_HI, 'h5678 & 'h7777, "MOD_HI");
    for (int k = 0; k < 4; k++) begin
      env.write(REG_SIGMA2_4 + 4 * k, 'hFFFFFFFF);
      check(REG_SIGMA2_4 + 4 * k, 'hFFFFF, "SIGMA2");
      env.write(REG_SIGMA2_4 + 4 * k, 'h00A00000 | (k * 'h1111), 'h3);
      check(REG_SIGMA2_4 + 4 * k, 'hF0000 | (k * 'h1111), "SIGMA2 after a strobed write");
    end

    // STREAMS takes bit 3 of CFG
    env.read(REG_CFG, value);
    env.write(REG_CFG, value | 'hF);
    check(REG_CFG, value | 'hF, "CFG");
    env.write(REG_CFG, value);

    // Offsets that stay unmapped
    foreach (unmapped[i]) begin
      env.apb.read(unmapped[i], value, slverr);
      if (!slverr || value != 0)
        env.sb.fail($sformatf(
                    "read of unmapped 0x%03h: pslverr %0d data 0x%08h", unmapped[i], slverr, value
                    ));
      env.apb.write(unmapped[i], $urandom, slverr);
      if (!slverr) env.sb.fail($sformatf("write of unmapped 0x%03h without pslverr", unmapped[i]));
    end

    // An eight-stream descriptor commits and reads back
    begin
      sit_desc desc = plain(8, 8, MOD_QAM64, 400, 4, 8);
      desc.modulation = '{0, 1, 2, 3, 3, 2, 1, 0};
      foreach (desc.sigma2[k]) desc.sigma2[k] = 1000 + k;
      desc.soft_en = 1'b1;
      env.commit_ok(desc, 0, 1'b0);
      check(REG_MOD_HI, 'h0123, "MOD_HI of the committed descriptor");
      check(REG_SIGMA2_4 + 12, 1007, "SIGMA2_7 of the committed descriptor");
      env.read(REG_STATUS, value);
      if ((value & 1) == 0) env.sb.fail($sformatf("STATUS 0x%08h, no descriptor pending", value));
    end
  endtask
endclass

// ============================================================================
// Throughput and bit errors of 8x8 64-QAM
// ============================================================================

// The throughput measurement at eight streams, with the bit error rate of
// the block's beats and of the model's search without any stop, both
// against the sent bits. Erased beats count every bit as an error.
class test_eight_ber extends test_throughput;
  int          bits;
  int          errors;
  int          reference_errors;
  int          unreferenced;
  int          disagree;

  function new(sit_env test_env, string name, int symbols, real snr);
    super.new(test_env, name, symbols, MOD_QAM64, 600, 6, 6400, 2, snr, 1'b1);
    streams = STREAMS;
    reset_budget = 1'b1;
  endfunction

  function void take_data(bit [31:0] tuser, bit [383:0] tdata);
    int        sym = int'(tuser[15:0]);
    int        vec = int'(tuser[25:16]);
    bit [47:0] unstopped;
    sit_vector vector;
    if (!index_of.exists(sym)) return;
    vector = sent[index_of[sym]].vectors[vec];
    if (sit_model_reference_bits(sym, vec, unstopped) == 0) begin
      unreferenced++;
      return;
    end
    for (int b = 0; b < 48; b++) begin
      byte value;
      if (vector.tx_bit[b] < 0) continue;
      value = byte'(tdata[8*b+:8]);
      bits++;
      if (tuser[26] || value == 0 || int'(value < 0) != vector.tx_bit[b]) errors++;
      if (int'(unstopped[b]) != vector.tx_bit[b]) reference_errors++;
      if (!tuser[26] && int'(value < 0) != int'(unstopped[b])) disagree++;
    end
  endfunction

  task body();
    // The model must keep its references from the reset on
    sit_model_keep_reference(1);
    env.reset();
    env.program_labels();
    super.body();
    $display(
        "ber (make test, %s): %0d bits, %0d errors, BER %0.3e; search without any stop %0d errors, BER %0.3e; %0d bits differ from it, %0d beats without a reference",
        target_name, bits, errors, (bits == 0) ? 0.0 : real'(errors) / real'(bits),
        reference_errors, (bits == 0) ? 0.0 : real'(reference_errors) / real'(bits), disagree,
        unreferenced);
    if (bits == 0) env.sb.fail("no bit was scored");
    if (unreferenced != 0) env.sb.fail($sformatf("%0d beats without a reference", unreferenced));
  endtask
endclass

// ============================================================================
// Selection
// ============================================================================

function automatic sit_test sit_make_eight_test(string name, sit_env env);
  case (name)
    "eight_identity_hard": begin
      test_eight_identity_hard t = new(env);
      return t;
    end
    "eight_qam64_throughput": begin
      test_throughput t = new(env, name, 3, MOD_QAM64, 600, 6, 6400, 2, 30.0, 1'b1);
      t.streams = STREAMS;
      t.reset_budget = 1'b1;
      return t;
    end
    "eight_qpsk_accuracy": begin
      test_accuracy t = new(env, name, 99.9, 99.0);
      return t;
    end
    "eight_mixed_mod": begin
      test_eight_mixed_mod t = new(env);
      return t;
    end
    "eight_near_singular": begin
      test_eight_near_singular t = new(env);
      return t;
    end
    "eight_ties": begin
      test_eight_ties t = new(env);
      return t;
    end
    "eight_mode_switch": begin
      test_eight_mode_switch t = new(env);
      return t;
    end
    "eight_shape_mismatch": begin
      test_eight_shape_mismatch t = new(env);
      return t;
    end
    "eight_commit_errors": begin
      test_eight_commit_errors t = new(env);
      return t;
    end
    "eight_framing_errors": begin
      test_eight_framing_errors t = new(env);
      return t;
    end
    "eight_noise_refused": begin
      test_eight_noise_refused t = new(env);
      return t;
    end
    "eight_pool_reserve": begin
      test_eight_pool_reserve t = new(env);
      return t;
    end
    "eight_reset_mid": begin
      test_eight_reset_mid t = new(env);
      return t;
    end
    "eight_ber_qam64": begin
      test_eight_ber t = new(env, name, 1, 30.0);
      return t;
    end
    "regs_eight_map": begin
      test_regs_eight_map t = new(env);
      return t;
    end
    default: return null;
  endcase
endfunction
