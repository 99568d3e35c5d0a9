// ============================================================================
// sit_tb_items.svh : Descriptors, beats, matrices and symbols
// ============================================================================

// ============================================================================
// Constellation helpers
// ============================================================================

function automatic int bits_i(int modulation);
  return (modulation <= 1) ? 1 : modulation;
endfunction

function automatic int bits_q(int modulation);
  return (modulation == 0) ? 0 : bits_i(modulation);
endfunction

function automatic real scale_k(int modulation);
  int k_table[7] = '{65536, 46341, 20724, 10112, 5026, 2510, 1254};
  return real'(k_table[modulation]) / 65536.0;
endfunction

// Gray label of point index i, as the bench programs the tables
function automatic int gray(int i);
  return i ^ (i >> 1);
endfunction

function automatic int label_offset_of(int bits);
  int offsets[7] = '{0, 0, 2, 10, 34, 98, 258};
  return offsets[bits];
endfunction

function automatic int sat16(real value);
  real rounded;
  rounded = (value >= 0.0) ? $floor(value + 0.5) : -$floor(-value + 0.5);
  if (rounded > 32767.0) return 32767;
  if (rounded < -32768.0) return -32768;
  return int'(rounded);
endfunction

function automatic real gauss();
  real u1;
  real u2;
  u1 = (real'($urandom) + 1.0) / 4294967297.0;
  u2 = real'($urandom) / 4294967296.0;
  return $sqrt(-2.0 * $ln(u1)) * $cos(6.283185307179586 * u2);
endfunction

// ============================================================================
// Descriptor
// ============================================================================

class sit_desc;
  rand int unsigned n_streams;
  rand int unsigned n_antennas;
  rand int unsigned mod_code;
  rand bit          mixed;
  rand bit          mmse_en;
  rand bit          soft_en;
  rand bit          early_keep;
  rand int unsigned budget_policy;
  rand int unsigned llr_scale;
  rand int unsigned llr_clip;
  rand int unsigned latency_d;
  rand int unsigned cadence_c;
  rand int unsigned n_vec;
  rand int unsigned cap;
  rand int unsigned pool;

  int unsigned      max_vec            = 64;
  // Survivors per level of the K-best policy, outside the random draw
  int unsigned      kbest_k            = KBEST_RESET;
  int unsigned      modulation    [STREAMS];
  int unsigned      sigma2        [STREAMS];

  constraint c_shape {
    n_streams inside {[1 : STREAMS]};
    n_antennas inside {[1 : 8]};
    n_antennas >= n_streams;
  }
  // Five to eight streams carry at most 64-QAM
  constraint c_mod {
    mod_code inside {[0 : 6]};
    n_streams > NARROW_STREAMS -> mod_code <= WIDE_TOP_MODULATION;
  }
  constraint c_modes {
    budget_policy inside {[0 : 2]};
    llr_scale inside {[1 : 65535]};
    llr_clip inside {[1 : 127]};
  }
  constraint c_timing {
    latency_d inside {[160 : 1200]};
    cadence_c inside {[4 : 24]};
    n_vec inside {[1 : max_vec]};
  }
  constraint c_budget {
    cap inside {[8 : 400]};
    pool inside {[0 : 20000]};
  }

  function void post_randomize();
    int top_code = (n_streams > NARROW_STREAMS) ? WIDE_TOP_MODULATION : 6;
    // Streams 4 to 7 are drawn after 0 to 3, so that a narrow descriptor
    // draws exactly as before
    for (int k = 0; k < STREAMS; k++) begin
      if (k >= NARROW_STREAMS && n_streams <= NARROW_STREAMS) begin
        modulation[k] = 0;
        sigma2[k] = 0;
        continue;
      end
      modulation[k] = mixed ? $urandom_range(top_code, 0) : mod_code;
      sigma2[k] = $urandom_range(65536 * 2, 64);
    end
    if (cap < 2 * n_streams) cap = 2 * n_streams;
    if (pool < 2 * n_streams * n_vec) pool = 2 * n_streams * n_vec + $urandom_range(400, 0);
  endfunction

  // Plain defaults for directed tests
  function void set_plain(int streams, int antennas, int modulation_code, int d, int c,
                          int vectors);
    n_streams = streams;
    n_antennas = antennas;
    mod_code = modulation_code;
    mixed = 0;
    foreach (modulation[k]) modulation[k] = modulation_code;
    foreach (sigma2[k]) sigma2[k] = 655;
    mmse_en = 0;
    soft_en = 0;
    early_keep = 0;
    budget_policy = 0;
    llr_scale = 256;
    llr_clip = 100;
    latency_d = d;
    cadence_c = c;
    n_vec = vectors;
    cap = 400;
    pool = 100000;
  endfunction

  function int unsigned levels();
    return 2 * n_streams;
  endfunction

  // Output bytes of one stream: 12 up to four streams, 6 beyond
  function int bytes_per_stream();
    return (n_streams > NARROW_STREAMS) ? BITS_PER_STR_WIDE : BITS_PER_STR;
  endfunction

  // Column beats of a matrix uploaded under this descriptor
  function int columns();
    return (n_streams > NARROW_STREAMS) ? STREAMS : NARROW_STREAMS;
  endfunction

  function sit_desc copy();
    sit_desc other = new();
    other.n_streams = n_streams;
    other.n_antennas = n_antennas;
    other.mod_code = mod_code;
    other.mixed = mixed;
    other.mmse_en = mmse_en;
    other.soft_en = soft_en;
    other.early_keep = early_keep;
    other.budget_policy = budget_policy;
    other.llr_scale = llr_scale;
    other.llr_clip = llr_clip;
    other.latency_d = latency_d;
    other.cadence_c = cadence_c;
    other.n_vec = n_vec;
    other.cap = cap;
    other.pool = pool;
    other.max_vec = max_vec;
    other.kbest_k = kbest_k;
    other.modulation = modulation;
    other.sigma2 = sigma2;
    return other;
  endfunction

  function string describe();
    string mods = $sformatf("%0d", modulation[0]);
    string text;
    for (int k = 1; k < ((n_streams > NARROW_STREAMS) ? STREAMS : NARROW_STREAMS); k++)
      mods = {mods, $sformatf("/%0d", modulation[k])};
    text = $sformatf(
        "Ns=%0d Nr=%0d mod=%s soft=%0d mmse=%0d budget=%0d cap=%0d pool=%0d D=%0d C=%0d N=%0d clip=%0d",
        n_streams,
        n_antennas,
        mods,
        soft_en,
        mmse_en,
        budget_policy,
        cap,
        pool,
        latency_d,
        cadence_c,
        n_vec,
        llr_clip
    );
    if (budget_policy == BUDGET_POLICY_KBEST) text = {text, $sformatf(" K=%0d", kbest_k)};
    return text;
  endfunction
endclass

// ============================================================================
// Input beat
// ============================================================================

typedef class sit_symbol;

class sit_beat;
  bit          [255:0] tdata;
  bit          [S_USER_W-1:0] tuser;
  int unsigned         gap;
  sit_symbol           symbol;
  int                  vec_idx = -1;

  function bit is_channel();
    return tuser[0];
  endfunction

  function bit is_sos();
    return !tuser[0] && tuser[1];
  endfunction

  function int index();
    return int'(tuser[15:6]);
  endfunction
endclass

// ============================================================================
// Channel matrix, one subcarrier
// ============================================================================

class sit_matrix;
  int subcarrier;
  int h_re[8][STREAMS];
  int h_im[8][STREAMS];

  // Columns past the ones drawn stay zero. Four columns are drawn unless
  // asked, so that narrow tests draw exactly as before.
  function void set_identity(int gain = 4096, int columns = NARROW_STREAMS);
    for (int i = 0; i < 8; i++) begin
      for (int j = 0; j < columns; j++) begin
        h_re[i][j] = (i == j) ? gain : 0;
        h_im[i][j] = 0;
      end
    end
  endfunction

  // Rayleigh entries scaled to stay clear of the Q3.12 range
  function void set_random(real deviation = 0.5, int columns = NARROW_STREAMS);
    for (int i = 0; i < 8; i++) begin
      for (int j = 0; j < columns; j++) begin
        h_re[i][j] = sat16(gauss() * deviation * 4096.0 * 0.7071);
        h_im[i][j] = sat16(gauss() * deviation * 4096.0 * 0.7071);
      end
    end
  endfunction

  // Strong diagonal with small coupling, decodable without noise
  function void set_dominant(int columns = NARROW_STREAMS);
    for (int i = 0; i < 8; i++) begin
      for (int j = 0; j < columns; j++) begin
        if (i == j) begin
          h_re[i][j] = 3000 + $urandom_range(1500, 0);
          h_im[i][j] = $urandom_range(600, 0) - 300;
        end else begin
          h_re[i][j] = $urandom_range(400, 0) - 200;
          h_im[i][j] = $urandom_range(400, 0) - 200;
        end
      end
    end
  endfunction

  function bit [255:0] column(int j);
    bit [255:0] data;
    for (int i = 0; i < 8; i++) begin
      data[32*i+:16]    = 16'(h_re[i][j]);
      data[32*i+16+:16] = 16'(h_im[i][j]);
    end
    return data;
  endfunction
endclass

// ============================================================================
// Data vector and the bits it was built from
// ============================================================================

class sit_vector;
  int         index;
  bit [255:0] tdata;
  // Expected hard bit per LLR byte, -1 where unknown or unused
  int         tx_bit[48];

  // y = H K s + n, with sample noise of the given deviation in input units
  function void build(sit_matrix h, sit_desc desc, real noise, bit junk_antennas);
    real x_re[STREAMS];
    real x_im[STREAMS];
    int  per_stream = desc.bytes_per_stream();
    foreach (tx_bit[b]) tx_bit[b] = -1;

    // Four streams are drawn for a narrow descriptor, as before
    for (int k = 0; k < desc.columns(); k++) begin
      int mod_k = desc.modulation[k];
      int p_i = bits_i(mod_k);
      int p_q = bits_q(mod_k);
      int m_i = 1 << p_i;
      int m_q = 1 << p_q;
      int idx_i = $urandom_range(m_i - 1, 0);
      int idx_q = (p_q == 0) ? 0 : $urandom_range(m_q - 1, 0);
      int s_i = 2 * idx_i - (m_i - 1);
      int s_q = (p_q == 0) ? 0 : 2 * idx_q - (m_q - 1);
      x_re[k] = 0.0;
      x_im[k] = 0.0;
      if (k < desc.n_streams) begin
        x_re[k] = scale_k(mod_k) * real'(s_i);
        x_im[k] = scale_k(mod_k) * real'(s_q);
        for (int b = 0; b < p_i; b++) tx_bit[per_stream*k+b] = (gray(idx_i) >> b) & 1;
        for (int b = 0; b < p_q; b++) tx_bit[per_stream*k+p_i+b] = (gray(idx_q) >> b) & 1;
      end
    end

    for (int i = 0; i < 8; i++) begin
      real y_re = 0.0;
      real y_im = 0.0;
      if (i < desc.n_antennas || !junk_antennas) begin
        for (int k = 0; k < desc.n_streams; k++) begin
          real a = real'(h.h_re[i][k]) / 4096.0;
          real b = real'(h.h_im[i][k]) / 4096.0;
          y_re += a * x_re[k] - b * x_im[k];
          y_im += a * x_im[k] + b * x_re[k];
        end
        if (noise > 0.0) begin
          y_re += noise * gauss();
          y_im += noise * gauss();
        end
        tdata[32*i+:16]    = 16'(sat16(y_re * 4096.0));
        tdata[32*i+16+:16] = 16'(sat16(y_im * 4096.0));
      end else begin
        tdata[32*i+:32] = $urandom;
      end
    end
  endfunction
endclass

// ============================================================================
// Symbol as the bench expects it to be detected
// ============================================================================

class sit_symbol;
  int          sym_idx;
  int unsigned epoch;
  sit_desc     desc;
  sit_vector   vectors      [$];
  bit          check_tx;
  bit          expect_valid;
  bit          started;
  int unsigned t0;
  int          beats_seen;

  // Slot time of the last vector
  function int unsigned t_last();
    return t0 + desc.latency_d + (desc.n_vec - 1) * desc.cadence_c;
  endfunction

  function new(int index, sit_desc descriptor);
    sym_idx = index;
    desc = descriptor;
  endfunction
endclass
