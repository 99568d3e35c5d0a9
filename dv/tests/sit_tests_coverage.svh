// ============================================================================
// sit_tests_coverage.svh : Directed tests for gaps in line and branch coverage
// ============================================================================

// ============================================================================
// Counter clear
// ============================================================================

// Framing errors counted, cleared through the register, then counted again
// from zero; every counter is read back against the model at the end
class test_cov_counter_clear extends sit_test;
  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  task body();
    sit_desc   desc = plain(2, 2, MOD_QPSK, 240, 5, 8);
    sit_symbol sym;
    int        value;
    env.data_beat(2, 1'b0);
    env.data_beat(5, 1'b0);
    env.wait_source_idle();
    switch_channel(desc, 1, 0);
    sym = env.symbol(desc, 0.0, 0, 1'b1);
    env.drain();
    expect_counter(CNT_FRAMING_IDX, 2);
    expect_counter(CNT_SYMBOLS_IDX, 1);

    env.write(REG_COUNTER_CLEAR, 1);
    env.cycles(4);
    for (int i = 0; i < CNT_MARGIN_IDX; i++) expect_counter(i, 0);
    env.read(REG_COUNTER_0 + 4 * CNT_MARGIN_IDX, value);
    if (value != -1) env.sb.fail($sformatf("minimum margin reads %0d after a clear", value));

    // A clear written with bit 0 low leaves the counters alone
    env.data_beat(1, 1'b0);
    sym = env.symbol(desc, 0.0, 0, 1'b1);
    env.drain();
    env.write(REG_COUNTER_CLEAR, 2);
    env.cycles(4);
    expect_counter(CNT_FRAMING_IDX, 1);
    expect_counter(CNT_SYMBOLS_IDX, 1);
  endtask
endclass

// ============================================================================
// Noisy vectors
// ============================================================================

// Noise of the order of the constellation spacing puts search centers
// outside the constellation, so the start points are clamped to its edge
class test_cov_noisy extends sit_test;
  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  task body();
    int        codes    [4] = '{MOD_BPSK, MOD_QPSK, MOD_QAM16, MOD_QAM64};
    real       noise    [4] = '{0.9, 0.6, 0.35, 0.2};
    int        streams  [8] = '{1, 2, 3, 4, 2, 1, 4, 3};
    sit_symbol last_sym;
    for (int seg = 0; seg < 8; seg++) begin
      sit_desc desc = plain(streams[seg], 4, codes[seg%4], 400, 8, 12);
      desc.soft_en  = 1'b1;
      desc.mmse_en  = seg >= 4;
      desc.llr_clip = 120;
      if (last_sym != null) env.wait_started(last_sym);
      $display("segment %0d from symbol %0d: %s", seg, env.next_sym, desc.describe());
      switch_channel(desc, 2, env.next_sym);
      for (int s = 0; s < 2; s++) last_sym = env.symbol(desc, noise[seg%4], 1, 1'b0);
    end
    env.drain();
  endtask
endclass

// ============================================================================
// Degenerate channels
// ============================================================================

// A zero column, two equal columns and entries at full scale, with and
// without MMSE regularization
class test_cov_degenerate extends sit_test;
  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  function sit_matrix shaped(int subcarrier, int shape);
    sit_matrix matrix = new();
    matrix.subcarrier = subcarrier;
    matrix.set_random(0.5);
    case (shape)
      // Stream 1 reaches no antenna
      0: begin
        for (int i = 0; i < 8; i++) begin
          matrix.h_re[i][1] = 0;
          matrix.h_im[i][1] = 0;
        end
      end
      // Streams 0 and 2 reach the antennas alike
      1: begin
        for (int i = 0; i < 8; i++) begin
          matrix.h_re[i][2] = matrix.h_re[i][0];
          matrix.h_im[i][2] = matrix.h_im[i][0];
        end
      end
      // Largest positive and negative entries
      2: begin
        for (int i = 0; i < 8; i++) begin
          for (int j = 0; j < 4; j++) begin
            matrix.h_re[i][j] = ((i + j) % 2 == 0) ? 32767 : -32768;
            matrix.h_im[i][j] = ((i * j) % 3 == 0) ? -32768 : 32767;
          end
        end
      end
      // Every entry at full scale with one sign
      default: begin
        for (int i = 0; i < 8; i++) begin
          for (int j = 0; j < 4; j++) begin
            matrix.h_re[i][j] = 32767;
            matrix.h_im[i][j] = 32767;
          end
        end
      end
    endcase
    return matrix;
  endfunction

  task body();
    sit_symbol last_sym;
    for (int seg = 0; seg < 4; seg++) begin
      sit_desc desc = plain(4, 8, (seg < 2) ? MOD_QPSK : MOD_QAM16, 500, 10, 12);
      sit_matrix matrices[$];
      desc.soft_en = 1'b1;
      desc.mmse_en = seg[0];
      if (last_sym != null) env.wait_started(last_sym);
      $display("segment %0d from symbol %0d: %s", seg, env.next_sym, desc.describe());
      env.commit_ok(desc, env.next_sym, 1'b1);
      for (int sc = 0; sc < 12; sc++) matrices.push_back(shaped(sc, sc % 4));
      env.upload(matrices);
      env.use_channel(matrices);
      for (int s = 0; s < 2; s++) last_sym = env.symbol(desc, 0.05, 1, 1'b0);
    end
    env.drain();
  endtask
endclass

// ============================================================================
// Upload open across two flips
// ============================================================================

// An upload becomes the active bank while still open, then starts to drain
// at the next flip; the rest of the upload is dropped, and a later upload
// works again
class test_cov_upload_drained extends sit_test;
  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  task push_matrices(sit_matrix matrices[$], int from, int to, bit last);
    for (int m = from; m <= to; m++) begin
      for (int j = 0; j < 4; j++)
      env.src.push(env.column_beat(matrices[m], j, m == 0, last && (m == to), 0));
    end
  endtask

  task body();
    sit_desc desc = plain(2, 2, MOD_QPSK, 300, 6, 8);
    sit_matrix matrices[$];
    sit_symbol sym;
    switch_channel(desc, 1, 0);
    sym = env.symbol(desc, 0.0, 0, 1'b1);
    env.wait_started(sym);

    // Symbol 1 flips onto the open upload
    env.commit_ok(desc, env.next_sym, 1'b1);
    env.new_channel(8, 1, matrices);
    push_matrices(matrices, 0, 2, 1'b0);
    sym = env.symbol(desc, 0.0, 0, 1'b0);
    env.wait_started(sym);

    // Symbol 2 flips away from it while it is still open
    env.commit_ok(desc, env.next_sym, 1'b1);
    push_matrices(matrices, 3, 4, 1'b0);
    sym = env.symbol(desc, 0.0, 0, 1'b0);
    push_matrices(matrices, 5, 7, 1'b1);
    env.wait_started(sym);
    env.wait_source_idle();
    env.cycles(600);

    // A complete upload afterwards is detected again
    switch_channel(desc, 2, env.next_sym);
    sym = env.symbol(desc, 0.0, 0, 1'b0);
    sym.expect_valid = 1'b1;
    env.drain();
  endtask
endclass

// ============================================================================
// Shape of a refused upload
// ============================================================================

// An upload refused with a bank error leaves the loaded bank with the shape
// of the upload before it. The refused upload's three streams are then a
// mismatch on the two-stream bank, and a change of antenna count is one too.
class test_cov_refused_shape extends sit_test;
  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  task body();
    sit_desc   held = plain(2, 4, MOD_QPSK, 300, 6, 8);
    sit_desc   more_streams = plain(3, 4, MOD_QPSK, 300, 6, 8);
    sit_desc   fewer_antennas = plain(2, 3, MOD_QPSK, 300, 6, 8);
    sit_matrix loaded[$];
    sit_matrix refused[$];
    sit_symbol sym;

    // Bank 0 active, bank 1 loaded, both with two streams
    switch_channel(held, 1, 0);
    sym = env.symbol(held, 0.0, 0, 1'b1);
    env.wait_started(sym);
    env.new_channel(8, 0, loaded);
    env.upload(loaded);
    env.wait_source_idle();

    // Three-stream upload refused, then its symbol flips onto bank 1
    env.commit_ok(more_streams, env.next_sym, 1'b1);
    env.new_channel(8, 2, refused);
    env.upload(refused);
    sym = env.symbol(more_streams, 0.0, 0, 1'b0);
    env.wait_started(sym);

    // Three antennas on the same bank
    env.commit_ok(fewer_antennas, env.next_sym, 1'b0);
    sym = env.symbol(fewer_antennas, 0.0, 0, 1'b0);
    env.wait_started(sym);

    // The bank's own shape detects again
    env.commit_ok(held, env.next_sym, 1'b0);
    env.use_channel(loaded);
    sym = env.symbol(held, 0.0, 0, 1'b1);
    sym.expect_valid = 1'b1;
    env.drain();
    expect_counter(CNT_BANK_IDX, 1);
    expect_counter(CNT_CNR_IDX, 16);
  endtask
endclass

// ============================================================================
// K-best start point at the top level
// ============================================================================

// The center of the top level is its residual times a rounded reciprocal of
// the PED scale, rounded to ten fraction bits, so within that error of a
// decision boundary the center and the residual lie on opposite sides, and
// the root's start point takes its one-step correction. Each subcarrier has
// a diagonal channel of its own gain, so that the reciprocals round both
// ways, and every symbol moves the residuals of all eight streams across
// the 16-QAM boundaries at -2 (odd vectors) and +2 (even vectors) in steps
// of two input codes.
class test_cov_kbest_root extends sit_test;
  localparam int SYMBOLS = 13;
  localparam int FIRST_OFFSET = -4;
  localparam int OFFSET_STEP = 2;

  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  function int gain_of(int subcarrier);
    return 30000 + 40 * subcarrier;
  endfunction

  // Received sample code on every antenna, around b * g with g = r K
  function int sample_of(int subcarrier, int offset);
    int  boundary = (subcarrier % 2 == 0) ? 2 : -2;
    real scale = real'(gain_of(subcarrier)) * scale_k(MOD_QAM16);
    return int'($floor(real'(boundary) * scale + 0.5)) + offset;
  endfunction

  task body();
    int        lanes = int'(env.cfg.NUM_LANES);
    int        vectors = (int'(env.cfg.NUM_SUBCARRIERS) < 64) ? int'(env.cfg.NUM_SUBCARRIERS) : 64;
    sit_desc   desc = plain(8, 8, MOD_QAM16, KBEST_D_MIN, (KBEST_FRAME + lanes - 1) / lanes,
                            vectors);
    sit_matrix matrices[$];
    desc.budget_policy = BUDGET_POLICY_KBEST;
    desc.kbest_k = 8;

    // Diagonal channel, one gain per subcarrier
    env.commit_ok(desc, 0, 1'b1);
    for (int sc = 0; sc < vectors; sc++) begin
      sit_matrix matrix = env.make_matrix(sc, 0, STREAMS);
      for (int i = 0; i < STREAMS; i++) matrix.h_re[i][i] = gain_of(sc);
      matrices.push_back(matrix);
    end
    env.upload(matrices);
    env.use_channel(matrices);

    // Residuals swept across the boundaries
    for (int s = 0; s < SYMBOLS; s++) begin
      int        offset = FIRST_OFFSET + OFFSET_STEP * s;
      sit_symbol sym = env.build_symbol(desc);
      foreach (sym.vectors[n]) begin
        int sample = sample_of(n, offset);
        for (int i = 0; i < ANTENNAS; i++) begin
          sym.vectors[n].tdata[32*i+:16]    = 16'(sample);
          sym.vectors[n].tdata[32*i+16+:16] = 16'(sample);
        end
      end
      for (int n = 0; n < vectors; n++) env.push_vector(sym, n, 0, n == 0);
    end
    env.drain();
    expect_counter(CNT_LATE_IDX, 0);
  endtask
endclass

// ============================================================================
// End token on an empty QR result queue
// ============================================================================

// An upload ends with an end token after every earlier matrix has left the
// QR unit, first because its last matrix is discarded, then because the
// first marker of another upload arrives while it is open. That second
// upload finds the bank loading and is refused.
class test_cov_token_head extends sit_test;
  localparam int QUIET = 600;

  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  task push_open(sit_matrix matrices[$], int count);
    for (int m = 0; m < count; m++) begin
      for (int j = 0; j < 4; j++) env.src.push(env.column_beat(matrices[m], j, m == 0, 1'b0, 0));
    end
  endtask

  task body();
    sit_desc   desc = plain(2, 2, MOD_QPSK, 200, 4, 8);
    sit_desc   kbest = plain(2, 2, MOD_QPSK, KBEST_D_MIN, KBEST_FRAME, 8);
    sit_matrix matrices[$];
    sit_matrix refused[$];
    sit_symbol sym;

    // Last matrix discarded after a quiet gap
    env.commit_ok(desc, 0, 1'b1);
    env.new_channel(8, 1, matrices);
    env.use_channel(matrices);
    push_open(matrices, 7);
    env.src.push(env.column_beat(matrices[7], 0, 1'b0, 1'b1, QUIET));
    env.src.push(env.column_beat(matrices[7], 1, 1'b0, 1'b0, 0));
    env.src.push(env.column_beat(matrices[7], 3, 1'b0, 1'b0, 0));
    sym = env.symbol(desc, 0.0, 0, 1'b1);
    env.drain();
    expect_counter(CNT_FRAMING_IDX, 1);
    expect_counter(CNT_CNR_IDX, 1);

    // Open upload ended by a new first marker after a quiet gap
    kbest.budget_policy = BUDGET_POLICY_KBEST;
    kbest.kbest_k = 4;
    env.commit_ok(kbest, env.next_sym, 1'b1);
    env.new_channel(8, 1, matrices);
    env.new_channel(8, 2, refused);
    push_open(matrices, 6);
    foreach (refused[m]) begin
      for (int j = 0; j < 4; j++)
      env.src.push(env.column_beat(refused[m], j, m == 0, m == 7, (m == 0 && j == 0) ? QUIET : 0));
    end
    env.use_channel(matrices);
    sym = env.symbol(kbest, 0.0, 0, 1'b1);
    env.drain();
    expect_counter(CNT_BANK_IDX, 1);
  endtask
endclass

// ============================================================================
// K-best lanes at the full rate
// ============================================================================

// Eight-stream 64-QAM and four-stream 16-QAM symbols at the shortest K-best
// cadence, so that each of the build's lanes takes vectors in turn
class test_cov_kbest_lanes extends sit_test;
  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  task body();
    int        lanes = int'(env.cfg.NUM_LANES);
    int        cadence = (KBEST_FRAME + lanes - 1) / lanes;
    int        streams[2] = '{8, 4};
    int        codes[2] = '{MOD_QAM64, MOD_QAM16};
    sit_symbol sym;
    for (int seg = 0; seg < 2; seg++) begin
      sit_desc desc = plain(streams[seg], streams[seg], codes[seg], KBEST_D_MIN, cadence, 48);
      desc.budget_policy = BUDGET_POLICY_KBEST;
      desc.kbest_k = (seg == 0) ? 16 : 6;
      desc.soft_en = (seg == 0);
      desc.llr_scale = 1024;
      if (sym != null) env.wait_started(sym);
      $display("segment %0d from symbol %0d: %s", seg, env.next_sym, desc.describe());
      switch_channel(desc, 2, env.next_sym);
      for (int s = 0; s < 2; s++) sym = env.symbol(desc, 0.02, 0, 1'b0);
    end
    env.drain();
    expect_counter(CNT_LATE_IDX, 0);
    expect_counter(CNT_MISSING_IDX, 0);
  endtask
endclass

// ============================================================================
// Test names
// ============================================================================

// The test names of the package select this function, so the later tests
// run as variants of a listed name with +COVER_CASE giving the case
function automatic sit_test sit_make_coverage_test(string name, sit_env env);
  string cover_case;
  if ($value$plusargs("COVER_CASE=%s", cover_case)) name = cover_case;
  case (name)
    "cov_counter_clear": begin
      test_cov_counter_clear t = new(env);
      return t;
    end
    "cov_noisy": begin
      test_cov_noisy t = new(env);
      return t;
    end
    "cov_degenerate": begin
      test_cov_degenerate t = new(env);
      return t;
    end
    "cov_upload_drained": begin
      test_cov_upload_drained t = new(env);
      return t;
    end
    "cov_refused_shape": begin
      test_cov_refused_shape t = new(env);
      return t;
    end
    "cov_kbest_root": begin
      test_cov_kbest_root t = new(env);
      return t;
    end
    "cov_token_head": begin
      test_cov_token_head t = new(env);
      return t;
    end
    "cov_kbest_lanes": begin
      test_cov_kbest_lanes t = new(env);
      return t;
    end
    default: return null;
  endcase
endfunction
