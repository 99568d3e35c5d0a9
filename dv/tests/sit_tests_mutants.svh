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
// Noise variances on the rounding tie of sigma
// ============================================================================

// Each variance puts 2^16 sigma^2 exactly r^2 + r above a square, where the
// root rounds down. MMSE and soft output carry sigma into the LLRs, and weak
// channels with strong noise keep the LLRs below the clip.
class test_mut_sigma_tie extends sit_test;
  real noise[2];
  int latency;
  int cadence;
  int streams;
  int vectors;
  bit random_channel;

  function new(sit_env test_env, real first_noise, real second_noise, int d, int c,
               int stream_count, int vector_count = 16, bit random_kind = 1'b0);
    super.new(test_env);
    noise[0] = first_noise;
    noise[1] = second_noise;
    latency = d;
    cadence = c;
    streams = stream_count;
    vectors = vector_count;
    random_channel = random_kind;
  endfunction

  task body();
    int unsigned ties     [4] = '{65535, 262142, 1048572, 65537};
    int          gains    [4] = '{512, 3000, 4096, 2048};
    int          scales   [4] = '{64, 256, 1024, 4096};
    sit_symbol   last_sym;
    for (int seg = 0; seg < 8; seg++) begin
      sit_desc desc = plain(
          streams, 4, (seg < 4) ? MOD_QPSK : MOD_QAM16, latency, cadence, vectors
      );
      sit_matrix matrices[$];
      desc.mmse_en   = 1'b1;
      desc.soft_en   = 1'b1;
      desc.llr_clip  = 127;
      desc.llr_scale = scales[seg%4];
      foreach (desc.sigma2[k]) desc.sigma2[k] = ties[(k+seg)%4];
      if (last_sym != null) env.wait_started(last_sym);
      env.commit_ok(desc, env.next_sym, 1'b1);
      for (int sc = 0; sc < vectors; sc++) begin
        sit_matrix matrix = new();
        matrix.subcarrier = sc;
        if (random_channel) matrix.set_random(0.25);
        else matrix.set_identity(gains[(sc+seg)%4]);
        matrices.push_back(matrix);
      end
      env.upload(matrices);
      env.use_channel(matrices);
      for (int s = 0; s < 2; s++) last_sym = env.symbol(desc, noise[s], 0, 1'b0);
    end
    env.drain();
  endtask
endclass

// ============================================================================
// Sigma on its rounding tie at the largest LLR scale
// ============================================================================

// Sigma reaches the output only as the MMSE start of the QR diagonal, so one
// LSB of it moves the R and Q^H entries by a fraction of their LSB and an LLR
// by about a hundredth. The largest scale over a variance near one gives the
// multiplier 256, and weak channels under strong sample noise keep the metric
// differences within the clip radius, so that some of the LLRs cross their
// rounding point, which two to four beats in a hundred do.
class test_mut_sigma_scale extends sit_test;
  int  modulation;
  int  streams;
  int  antennas;
  real deviation;
  real noise;
  int  segments;
  int  latency;
  int  cadence;

  function new(sit_env test_env, int modulation_code, int stream_count, int antenna_count,
               real channel_deviation, real sample_noise, int segment_count, int d, int c);
    super.new(test_env);
    modulation = modulation_code;
    streams    = stream_count;
    antennas   = antenna_count;
    deviation  = channel_deviation;
    noise      = sample_noise;
    segments   = segment_count;
    latency    = d;
    cadence    = c;
  endfunction

  task body();
    int unsigned ties[2] = '{65535, 65537};
    sit_symbol last_sym;
    for (int seg = 0; seg < segments; seg++) begin
      sit_desc desc = plain(streams, antennas, modulation, latency, cadence, 64);
      sit_matrix matrices[$];
      desc.mmse_en   = 1'b1;
      desc.soft_en   = 1'b1;
      desc.llr_clip  = 127;
      desc.llr_scale = 65535;
      foreach (desc.sigma2[k]) desc.sigma2[k] = ties[(k+seg)%2];
      if (last_sym != null) env.wait_started(last_sym);
      env.commit_ok(desc, env.next_sym, 1'b1);
      for (int sc = 0; sc < 64; sc++) begin
        sit_matrix matrix = new();
        matrix.subcarrier = sc;
        matrix.set_random(deviation);
        matrices.push_back(matrix);
      end
      env.upload(matrices);
      env.use_channel(matrices);
      for (int s = 0; s < 2; s++) last_sym = env.symbol(desc, noise, 0, 1'b0);
    end
    env.drain();
  endtask
endclass

// ============================================================================
// Early stops kept with a zero LLR scale
// ============================================================================

// A zero scale gives a zero multiplier and an all-ones clip radius, so every
// magnitude is raised to one. Stopped searches with early_keep set leave
// bits without a counter-hypothesis, whose metric difference is beyond every
// radius and must still give one.
class test_mut_zero_scale extends sit_test;
  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  task body();
    sit_symbol sym;
    sit_desc   desc = plain(4, 4, MOD_QAM64, 600, 16, 16);
    desc.soft_en       = 1'b1;
    desc.early_keep    = 1'b1;
    desc.llr_scale     = 0;
    desc.budget_policy = 1;
    desc.cap           = 12;
    foreach (desc.sigma2[k]) desc.sigma2[k] = 1311;
    switch_channel(desc, 2, 0);
    for (int s = 0; s < 2; s++) sym = env.symbol(desc, 0.1, 0, 1'b0);
    env.drain();
    expect_counter(CNT_BUDGET_IDX, 1, 1'b0);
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
    "mut_sigma_tie": begin
      test_mut_sigma_tie t = new(env, 0.2, 0.4, 1000, 24, 2);
      return t;
    end
    "mut_sigma_random": begin
      test_mut_sigma_tie t = new(env, 0.3, 0.5, 1000, 24, 2, 64, 1'b1);
      return t;
    end
    "mut_sigma_low_snr": begin
      test_mut_sigma_tie t = new(env, 0.3, 0.8, 400, 8, 4);
      return t;
    end
    "mut_zero_scale": begin
      test_mut_zero_scale t = new(env);
      return t;
    end
    "mut_sigma_scale": begin
      test_mut_sigma_scale t = new(env, MOD_QPSK, 4, 4, 0.1, 3.0, 4, 1600, 24);
      return t;
    end
    default: return null;
  endcase
endfunction
