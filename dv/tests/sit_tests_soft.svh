// ============================================================================
// sit_tests_soft.svh : Soft-output detection tests
// ============================================================================

// ============================================================================
// Float max-log LLRs of small problems
// ============================================================================

function automatic real axis_energy(int modulation);
  int energy[7] = '{1, 2, 10, 42, 170, 682, 2730};
  return real'(energy[modulation]);
endfunction

// LLRs in LLR units, s (d1 - d0) / sigma2_k, from the quantized H and y and
// the programmed sigma2, by exhaustive search over every candidate
function automatic void float_llrs(sit_matrix h, bit [255:0] tdata, sit_desc desc,
                                   output real llr[48]);
  real d0[48];
  real d1[48];
  int  sizes[4];
  int  total = 1;
  real y_re[8];
  real y_im[8];

  for (int b = 0; b < 48; b++) begin
    llr[b] = 0.0;
    d0[b]  = 1.0e300;
    d1[b]  = 1.0e300;
  end
  for (int i = 0; i < 8; i++) begin
    y_re[i] = real'($signed(tdata[32*i+:16])) / 4096.0;
    y_im[i] = real'($signed(tdata[32*i+16+:16])) / 4096.0;
  end
  for (int k = 0; k < int'(desc.n_streams); k++) begin
    sizes[k] = 1 << (bits_i(desc.modulation[k]) + bits_q(desc.modulation[k]));
    total *= sizes[k];
  end

  for (int candidate = 0; candidate < total; candidate++) begin
    int  rest = candidate;
    int  label[4];
    real x_re[4];
    real x_im[4];
    real metric = 0.0;

    // Point of every stream
    for (int k = 0; k < int'(desc.n_streams); k++) begin
      int  mod_k = desc.modulation[k];
      int  p_i = bits_i(mod_k);
      int  p_q = bits_q(mod_k);
      int  point = rest % sizes[k];
      int  index_i = point >> p_q;
      int  index_q = point & ((1 << p_q) - 1);
      real scale = 1.0 / $sqrt(axis_energy(mod_k));
      rest /= sizes[k];
      x_re[k]  = scale * real'(2 * index_i - ((1 << p_i) - 1));
      x_im[k]  = (p_q == 0) ? 0.0 : scale * real'(2 * index_q - ((1 << p_q) - 1));
      label[k] = gray(index_i) | (((p_q == 0) ? 0 : gray(index_q)) << p_i);
      if (desc.mmse_en)
        metric += real'(desc.sigma2[k]) / 65536.0 * (x_re[k] * x_re[k] + x_im[k] * x_im[k]);
    end

    // Distance
    for (int i = 0; i < int'(desc.n_antennas); i++) begin
      real r_re = y_re[i];
      real r_im = y_im[i];
      for (int k = 0; k < int'(desc.n_streams); k++) begin
        real a = real'(h.h_re[i][k]) / 4096.0;
        real b = real'(h.h_im[i][k]) / 4096.0;
        r_re -= a * x_re[k] - b * x_im[k];
        r_im -= a * x_im[k] + b * x_re[k];
      end
      metric += r_re * r_re + r_im * r_im;
    end

    // Smallest metric per bit value
    for (int k = 0; k < int'(desc.n_streams); k++) begin
      int bits = bits_i(desc.modulation[k]) + bits_q(desc.modulation[k]);
      for (int b = 0; b < bits; b++) begin
        if ((label[k] >> b) & 1) begin
          if (metric < d1[12*k+b]) d1[12*k+b] = metric;
        end else if (metric < d0[12*k+b]) d0[12*k+b] = metric;
      end
    end
  end

  for (int k = 0; k < int'(desc.n_streams); k++) begin
    int  bits = bits_i(desc.modulation[k]) + bits_q(desc.modulation[k]);
    real unit = real'(desc.llr_scale) / 256.0 / (real'(desc.sigma2[k]) / 65536.0);
    for (int b = 0; b < bits; b++) llr[12*k+b] = unit * (d1[12*k+b] - d0[12*k+b]);
  end
endfunction

// ============================================================================
// Base of the soft tests
// ============================================================================

class test_soft extends sit_test;
  int unsigned watched;

  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  function sit_desc soft_plain(int streams, int antennas, int modulation, int d, int c,
                               int vectors);
    sit_desc desc = plain(streams, antennas, modulation, d, c, vectors);
    desc.soft_en = 1'b1;
    return desc;
  endfunction

  function void set_noise(sit_desc desc, real noise);
    int code = int'(2.0 * noise * noise * 65536.0 + 0.5);
    foreach (desc.sigma2[k]) desc.sigma2[k] = (code < 64) ? 64 : code;
  endfunction

  function int used_bits(sit_desc desc, int k);
    return (k < int'(desc.n_streams)) ? bits_i(desc.modulation[k]) + bits_q(desc.modulation[k]) : 0;
  endfunction

  function int magnitude(bit [383:0] tdata, int b);
    byte value = byte'(tdata[8*b+:8]);
    return (value < 0) ? -int'(value) : int'(value);
  endfunction

  // Non-erased beats of known symbols, as they transfer
  virtual function void take_beat(sit_symbol symbol, int vec, bit [31:0] tuser,
                                  bit [383:0] tdata);
  endfunction

  task watch();
    forever begin
      @(posedge env.ctl.clk);
      if (env.ctl.live() && env.out_vif.tvalid && env.out_vif.tready && !env.out_vif.tuser[26])
      begin
        longint key = env.sb.key(env.sb.epoch, int'(env.out_vif.tuser[15:0]));
        if (env.sb.symbols.exists(key)) begin
          sit_symbol symbol = env.sb.symbols[key];
          int vec = int'(env.out_vif.tuser[25:16]);
          if (vec < symbol.vectors.size()) begin
            watched++;
            take_beat(symbol, vec, env.out_vif.tuser, env.out_vif.tdata);
          end
        end
      end
    end
  endtask

  task start_watch();
    fork
      watch();
    join_none
  endtask

  task body();
  endtask
endclass

// ============================================================================
// Random soft descriptors over every modulation and stream count
// ============================================================================

class test_soft_random extends test_soft;
  int segments;
  int max_vec;

  function new(sit_env test_env, int segment_count, int vectors);
    super.new(test_env);
    segments = segment_count;
    max_vec  = vectors;
  endfunction

  task body();
    real       noise_levels[3] = '{0.01, 0.05, 0.15};
    sit_symbol last_sym;
    for (int seg = 0; seg < segments; seg++) begin
      sit_desc desc = random_desc(max_vec);
      real     noise = noise_levels[seg%3];
      desc.soft_en   = 1'b1;
      desc.n_streams = seg % 4 + 1;
      if (desc.n_antennas < desc.n_streams) desc.n_antennas = desc.n_streams;
      desc.mod_code = seg % 7;
      desc.mixed    = (seg % 3 == 2);
      desc.post_randomize();
      desc.llr_scale = $urandom_range(1024, 16);
      set_noise(desc, noise * (0.7 + 0.6 * real'($urandom_range(100, 0)) / 100.0));
      if (last_sym != null) env.wait_started(last_sym);
      $display("segment %0d from symbol %0d: %s keep=%0d scale=%0d", seg, env.next_sym,
               desc.describe(), desc.early_keep, desc.llr_scale);
      switch_channel(desc, $urandom_range(2, 1), env.next_sym);
      for (int s = 0; s < 2; s++) last_sym = env.symbol(desc, noise, $urandom_range(3, 0), 1'b0);
    end
    env.drain();
    if (env.sb.soft_beats == 0) env.sb.fail("no soft beat was checked");
  endtask
endclass

// ============================================================================
// BPSK beside 4096-QAM in soft mode
// ============================================================================

class test_soft_mixed extends test_soft;
  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  task body();
    sit_desc   desc = soft_plain(4, 6, MOD_BPSK, 500, 10, 16);
    sit_symbol sym;
    desc.modulation = '{MOD_BPSK, MOD_QAM4096, MOD_QAM4096, MOD_BPSK, 0, 0, 0, 0};
    switch_channel(desc, 1, 0);
    for (int s = 0; s < 2; s++) sym = env.symbol(desc, 0.0, 0, 1'b1);
    env.wait_started(sym);

    desc = desc.copy();
    desc.modulation = '{MOD_QAM4096, MOD_BPSK, MOD_QPSK, MOD_QAM1024, 0, 0, 0, 0};
    desc.budget_policy = 1;
    desc.cap = 60;
    desc.early_keep = 1'b1;
    env.commit_ok(desc, env.next_sym, 1'b0);
    for (int s = 0; s < 2; s++) sym = env.symbol(desc, 0.0, 0, 1'b1);
    env.drain();
  endtask
endclass

// ============================================================================
// Exact metric ties
// ============================================================================

// On an identity channel an axis received at 0 lies exactly between the
// points -1 and +1, whose labels differ in their top bit only. That bit has
// a counter-hypothesis of the ML metric, so its LLR must be +-1. Every tied
// axis doubles the leaves inside the bound, so a large LLR scale keeps the
// clip radius and the search short.
class test_soft_ties extends test_soft;
  bit [47:0]   tie_mask     [longint];
  int unsigned tie_bits;

  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  function int axis_sample(int modulation, int bits, bit tie);
    int size = 1 << bits;
    if (bits == 0 || tie) return 0;
    return sat16(scale_k(modulation) * real'(2 * int'($urandom_range(size - 1, 0)) - (size - 1)) * 4096.0);
  endfunction

  function void shape_symbol(sit_symbol sym);
    sit_desc desc = sym.desc;
    foreach (sym.vectors[n]) begin
      sit_vector vector = sym.vectors[n];
      bit [47:0] mask = '0;
      vector.tdata = '0;
      foreach (vector.tx_bit[b]) vector.tx_bit[b] = -1;
      for (int k = 0; k < int'(desc.n_streams); k++) begin
        int mod_k = desc.modulation[k];
        int p_i = bits_i(mod_k);
        int p_q = bits_q(mod_k);
        bit tie_i = $urandom_range(2, 0) == 0;
        bit tie_q = (p_q != 0) && ($urandom_range(2, 0) == 0);
        vector.tdata[32*k+:16]    = 16'(axis_sample(mod_k, p_i, tie_i));
        vector.tdata[32*k+16+:16] = 16'(axis_sample(mod_k, p_q, tie_q));
        if (tie_i) mask[12*k+p_i-1] = 1'b1;
        if (tie_q) mask[12*k+p_i+p_q-1] = 1'b1;
      end
      tie_mask[(longint'(sym.sym_idx) << 11) | n] = mask;
    end
  endfunction

  function void take_beat(sit_symbol symbol, int vec, bit [31:0] tuser, bit [383:0] tdata);
    longint key = (longint'(symbol.sym_idx) << 11) | vec;
    if (tuser[28] || !tie_mask.exists(key)) return;
    for (int b = 0; b < 48; b++) begin
      if (!tie_mask[key][b]) continue;
      tie_bits++;
      if (magnitude(tdata, b) != 1)
        env.sb.fail($sformatf(
                    "sym %0d vec %0d tied LLR byte %0d is %0d, expected +-1",
                    symbol.sym_idx,
                    vec,
                    b,
                    byte'(tdata[8*b+:8])
                    ));
    end
  endfunction

  task body();
    int        streams [4] = '{4, 3, 2, 4};
    int        codes   [4] = '{MOD_QPSK, MOD_QAM16, MOD_QAM64, MOD_BPSK};
    sit_symbol sym;
    start_watch();
    for (int seg = 0; seg < 4; seg++) begin
      sit_desc desc = soft_plain(streams[seg], streams[seg], codes[seg], 1500, 8, 8);
      if (seg == 3) desc.modulation = '{MOD_BPSK, MOD_QAM16, MOD_QPSK, MOD_QAM64, 0, 0, 0, 0};
      desc.llr_scale = 4096;
      desc.llr_clip = 120;
      if (sym != null) env.wait_started(sym);
      $display("segment %0d from symbol %0d: %s", seg, env.next_sym, desc.describe());
      switch_channel(desc, 0, env.next_sym);
      sym = env.build_symbol(desc);
      shape_symbol(sym);
      for (int n = 0; n < int'(desc.n_vec); n++) env.push_vector(sym, n, 0, n == 0);
    end
    env.drain();
    $display("ties: %0d tied bits seen at +-1", tie_bits);
    if (tie_bits == 0) env.sb.fail("no tied bit was seen");
  endtask
endclass

// ============================================================================
// Near-singular channels
// ============================================================================

class test_soft_near_singular extends test_soft;
  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  function int nudge();
    return $urandom_range(16, 0) - 8;
  endfunction

  function sit_matrix shaped(int subcarrier, int shape);
    sit_matrix matrix = new();
    matrix.subcarrier = subcarrier;
    matrix.set_random(0.5);
    for (int i = 0; i < 8; i++) begin
      case (shape)
        // Stream 1 reaches the antennas 54 dB below the others
        0: begin
          matrix.h_re[i][1] = matrix.h_re[i][1] / 512;
          matrix.h_im[i][1] = matrix.h_im[i][1] / 512;
        end
        // Stream 2 reaches the antennas almost as stream 0
        1: begin
          matrix.h_re[i][2] = matrix.h_re[i][0] + nudge();
          matrix.h_im[i][2] = matrix.h_im[i][0] + nudge();
        end
        // Stream 3 at half the gain of stream 1, almost parallel
        2: begin
          matrix.h_re[i][3] = matrix.h_re[i][1] / 2 + nudge();
          matrix.h_im[i][3] = matrix.h_im[i][1] / 2 + nudge();
        end
        // Stream 1 a quarter turn from stream 0
        default: begin
          matrix.h_re[i][1] = -matrix.h_im[i][0] + nudge();
          matrix.h_im[i][1] = matrix.h_re[i][0] + nudge();
        end
      endcase
    end
    return matrix;
  endfunction

  task body();
    int        streams [4] = '{4, 4, 4, 3};
    int        antennas[4] = '{4, 4, 8, 4};
    int        codes   [4] = '{MOD_QPSK, MOD_QAM16, MOD_QPSK, MOD_QAM16};
    sit_symbol sym;
    for (int seg = 0; seg < 4; seg++) begin
      sit_desc   desc = soft_plain(streams[seg], antennas[seg], codes[seg], 600, 10, 12);
      sit_matrix matrices[$];
      desc.mmse_en = (seg == 1);
      set_noise(desc, 0.05);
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
// Early stops at the deadline and at the cap, in both early-stop modes
// ============================================================================

class test_soft_early extends test_soft;
  bit          keep;
  int unsigned early_beats;
  int unsigned kept_beats;

  function new(sit_env test_env, bit early_keep);
    super.new(test_env);
    keep = early_keep;
  endfunction

  function void take_beat(sit_symbol symbol, int vec, bit [31:0] tuser, bit [383:0] tdata);
    bit below_clip = 1'b0;
    if (!tuser[28]) return;
    early_beats++;
    for (int k = 0; k < 4; k++) begin
      for (int b = 0; b < used_bits(symbol.desc, k); b++)
      if (magnitude(tdata, 12 * k + b) < int'(symbol.desc.llr_clip)) below_clip = 1'b1;
    end
    if (below_clip) kept_beats++;
  endfunction

  task body();
    sit_symbol sym;
    sit_desc   desc;
    start_watch();

    // Deadline stops
    desc = soft_plain(4, 4, MOD_QAM4096, 160, 24, 6);
    desc.early_keep = keep;
    set_noise(desc, 0.2);
    switch_channel(desc, 2, 0);
    for (int s = 0; s < 2; s++) sym = env.symbol(desc, 0.2, 0, 1'b0);
    env.wait_started(sym);
    desc = soft_plain(4, 4, MOD_QAM1024, 200, 16, 8);
    desc.early_keep = keep;
    set_noise(desc, 0.1);
    switch_channel(desc, 2, env.next_sym);
    for (int s = 0; s < 2; s++) sym = env.symbol(desc, 0.1, 0, 1'b0);
    env.wait_started(sym);

    // Cap stops
    desc = soft_plain(4, 4, MOD_QAM64, 600, 16, 16);
    desc.early_keep = keep;
    desc.budget_policy = 1;
    desc.cap = 12;
    set_noise(desc, 0.1);
    switch_channel(desc, 2, env.next_sym);
    for (int s = 0; s < 2; s++) sym = env.symbol(desc, 0.1, 0, 1'b0);
    env.drain();

    expect_counter(CNT_DEADLINE_IDX, 1, 1'b0);
    expect_counter(CNT_BUDGET_IDX, 1, 1'b0);
    $display("early stops with early_keep %0d: %0d beats, %0d with an LLR below the clip", keep,
             early_beats, kept_beats);
    if (early_beats == 0) env.sb.fail("no early-stop beat");
    if (keep && kept_beats == 0) env.sb.fail("no early-stop beat kept a metric below the clip");
  endtask
endclass

// ============================================================================
// Stopped at the first leaf, before any counter-hypothesis
// ============================================================================

// With the cap at 2 N_s the search stops right after its first leaf, which
// sets every counter-hypothesis metric to the leaf's PED plus the clip
// radius. Every LLR is then +-clip, also with early_keep set.
class test_soft_first_leaf extends test_soft;
  int unsigned stopped;
  int unsigned vectors;

  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  function void take_beat(sit_symbol symbol, int vec, bit [31:0] tuser, bit [383:0] tdata);
    if (!tuser[28]) begin
      env.sb.fail($sformatf("sym %0d vec %0d not stopped at a cap of %0d", symbol.sym_idx, vec,
                            symbol.desc.cap));
      return;
    end
    stopped++;
    for (int k = 0; k < 4; k++) begin
      for (int b = 0; b < used_bits(symbol.desc, k); b++)
      if (magnitude(tdata, 12 * k + b) != int'(symbol.desc.llr_clip))
        env.sb.fail($sformatf(
                    "sym %0d vec %0d LLR byte %0d is %0d with no counter-hypothesis, not +-%0d",
                    symbol.sym_idx,
                    vec,
                    12 * k + b,
                    byte'(tdata[8*(12*k+b)+:8]),
                    symbol.desc.llr_clip
                    ));
    end
  endfunction

  task body();
    int        streams [3] = '{4, 2, 1};
    int        codes   [3] = '{MOD_QAM16, MOD_QPSK, MOD_BPSK};
    sit_symbol sym;
    start_watch();
    for (int seg = 0; seg < 3; seg++) begin
      sit_desc desc = soft_plain(streams[seg], streams[seg], codes[seg], 400, 8, 16);
      desc.early_keep = 1'b1;
      desc.budget_policy = 1;
      desc.cap = 2 * streams[seg];
      desc.llr_clip = 90;
      set_noise(desc, 0.05);
      if (sym != null) env.wait_started(sym);
      $display("segment %0d from symbol %0d: %s", seg, env.next_sym, desc.describe());
      switch_channel(desc, 2, env.next_sym);
      sym = env.symbol(desc, 0.05, 0, 1'b0);
      vectors += desc.n_vec;
    end
    env.drain();
    expect_counter(CNT_BUDGET_IDX, vectors);
    $display("first-leaf stops: %0d of %0d vectors at +-clip", stopped, vectors);
    if (stopped != vectors) env.sb.fail($sformatf("%0d of %0d vectors seen stopped", stopped, vectors));
  endtask
endclass

// ============================================================================
// Magnitudes that round to zero are raised to one
// ============================================================================

// A small LLR scale puts most float LLRs below half an LSB, and makes the
// clip radius cover the whole tree, hence the long latency. Every bit whose
// float LLR is below 0.45 in magnitude must come out as +-1; the margin
// covers the fixed-point metric error. Bits between 0.55 and clip - 1 must
// lie within one LSB of the float LLR.
class test_soft_round_zero extends test_soft;
  sit_matrix   channel_of[int][int];
  int unsigned raised;
  int unsigned unclipped;
  int unsigned in_lsb;

  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  function void take_beat(sit_symbol symbol, int vec, bit [31:0] tuser, bit [383:0] tdata);
    real llr[48];
    if (tuser[28] || !channel_of.exists(symbol.sym_idx)) return;
    float_llrs(channel_of[symbol.sym_idx][vec], symbol.vectors[vec].tdata, symbol.desc, llr);
    for (int k = 0; k < 4; k++) begin
      for (int b = 0; b < used_bits(symbol.desc, k); b++) begin
        int  bit_index = 12 * k + b;
        real reference = llr[bit_index];
        real size = (reference < 0.0) ? -reference : reference;
        real seen = real'(byte'(tdata[8*bit_index+:8]));
        if (size < 0.45) begin
          raised++;
          if (magnitude(tdata, bit_index) != 1)
            env.sb.fail($sformatf(
                        "sym %0d vec %0d LLR byte %0d is %0d, float LLR %0.3f rounds to zero",
                        symbol.sym_idx,
                        vec,
                        bit_index,
                        byte'(tdata[8*bit_index+:8]),
                        reference
                        ));
        end else if (size > 0.55 && size < real'(symbol.desc.llr_clip) - 1.0) begin
          unclipped++;
          if (seen - reference <= 1.0 && reference - seen <= 1.0) in_lsb++;
          else
            env.sb.fail($sformatf(
                        "sym %0d vec %0d LLR byte %0d is %0d, float LLR %0.3f",
                        symbol.sym_idx,
                        vec,
                        bit_index,
                        byte'(tdata[8*bit_index+:8]),
                        reference
                        ));
        end
      end
    end
  endfunction

  task body();
    int        streams [3] = '{2, 2, 3};
    int        antennas[3] = '{2, 4, 4};
    int        codes   [3] = '{MOD_QAM16, MOD_QPSK, MOD_QPSK};
    int        scales  [3] = '{1, 2, 8};
    sit_symbol sym;
    start_watch();
    for (int seg = 0; seg < 3; seg++) begin
      sit_desc desc = soft_plain(streams[seg], antennas[seg], codes[seg], 3000, 10, 12);
      desc.llr_scale = scales[seg];
      desc.llr_clip  = 100;
      set_noise(desc, 0.1);
      if (sym != null) env.wait_started(sym);
      $display("segment %0d from symbol %0d: %s scale=%0d", seg, env.next_sym, desc.describe(),
               desc.llr_scale);
      switch_channel(desc, 2, env.next_sym);
      for (int s = 0; s < 2; s++) begin
        sym = env.symbol(desc, 0.1, 0, 1'b0);
        channel_of[sym.sym_idx] = env.channel;
      end
    end
    env.drain();
    $display(
        "round to zero: %0d bits with a float LLR below 0.45 raised to +-1, %0d of %0d other unclipped bits within one LSB",
        raised, in_lsb, unclipped);
    if (raised == 0) env.sb.fail("no LLR rounded to zero");
  endtask
endclass

// ============================================================================
// Test names
// ============================================================================

function automatic sit_test sit_make_soft_test(string name, sit_env env);
  bit full = env.cfg.NUM_ENGINES > 2;
  case (name)
    "soft_random": begin
      test_soft_random t = new(env, full ? 7 : 14, full ? 128 : 16);
      return t;
    end
    "soft_mixed": begin
      test_soft_mixed t = new(env);
      return t;
    end
    "soft_ties": begin
      test_soft_ties t = new(env);
      return t;
    end
    "soft_near_singular": begin
      test_soft_near_singular t = new(env);
      return t;
    end
    "soft_early_drop": begin
      test_soft_early t = new(env, 1'b0);
      return t;
    end
    "soft_early_keep": begin
      test_soft_early t = new(env, 1'b1);
      return t;
    end
    "soft_first_leaf": begin
      test_soft_first_leaf t = new(env);
      return t;
    end
    "soft_round_zero": begin
      test_soft_round_zero t = new(env);
      return t;
    end
    default: return null;
  endcase
endfunction
