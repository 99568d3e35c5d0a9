// ============================================================================
// sit_tests_basic.svh : Directed and random detection tests
// ============================================================================

// ============================================================================
// One symbol on identity channels, hard output
// ============================================================================

class test_identity_hard extends sit_test;
  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  task body();
    sit_desc   desc = plain(4, 4, MOD_QAM16, 400, 8, 16);
    sit_symbol sym;
    switch_channel(desc, 0, 0);
    sym = env.symbol(desc, 0.0, 0, 1'b1);
    env.drain();
  endtask
endclass

// ============================================================================
// Random descriptors, channels and modulations
// ============================================================================

// Style 0 plain random, 1 mixed modulations on random channels, 2 long
// random input gaps
class test_random extends sit_test;
  int segments;
  int symbols_per_segment;
  int style;
  int max_vec;
  int ready_percent;

  function new(sit_env test_env, int segment_count, int symbol_count, int kind, int vectors = 16,
               int percent = 100);
    super.new(test_env);
    segments = segment_count;
    symbols_per_segment = symbol_count;
    style = kind;
    max_vec = vectors;
    ready_percent = percent;
  endfunction

  // Further draws of a variant, after every draw of the plain test
  virtual function void redraw(sit_desc desc);
  endfunction

  task body();
    sit_symbol last_sym;
    if (ready_percent < 100) env.sink.set_mode(SINK_RANDOM, ready_percent);
    for (int seg = 0; seg < segments; seg++) begin
      sit_desc desc = random_desc(max_vec);
      int      kind = $urandom_range(2, 1);
      bit      clean = (kind == 1) && !desc.mmse_en && ($urandom_range(1, 0) == 1);
      if (style == 1) begin
        desc.mixed = 1'b1;
        desc.post_randomize();
      end
      redraw(desc);
      if (last_sym != null) env.wait_started(last_sym);
      $display("segment %0d from symbol %0d: %s", seg, env.next_sym, desc.describe());
      switch_channel(desc, kind, env.next_sym);
      for (int s = 0; s < symbols_per_segment; s++) begin
        int unsigned max_gap = (style == 2) ? 12 : $urandom_range(3, 0);
        last_sym = env.symbol(desc, clean ? 0.0 : 0.02, max_gap, clean);
      end
    end
    env.drain();
  endtask
endclass

// ============================================================================
// Backpressure: random ready, a sink that waits for tvalid, long stalls
// ============================================================================

class test_backpressure extends sit_test;
  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  task body();
    sit_desc   desc = plain(2, 4, MOD_QAM64, 300, 6, 32);
    sit_symbol sym;
    switch_channel(desc, 1, 0);
    env.sink.set_mode(SINK_RANDOM, 60);
    for (int s = 0; s < 3; s++) sym = env.symbol(desc, 0.0, 1, 1'b1);
    env.wait_started(sym);
    env.cycles(200);
    env.sink.set_mode(SINK_WAIT_VALID, 0, 3);
    for (int s = 0; s < 3; s++) sym = env.symbol(desc, 0.0, 1, 1'b1);
    env.wait_started(sym);
    env.cycles(300);
    env.sink.set_mode(SINK_RANDOM, 90);
    env.drain();
  endtask
endclass

// ============================================================================
// Stream counts 1 to 4 and antenna counts up to 8
// ============================================================================

class test_stream_counts extends sit_test;
  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  task body();
    sit_symbol last_sym;
    for (int streams = 1; streams <= 4; streams++) begin
      for (int antennas = streams; antennas <= 8; antennas += (streams == 1) ? 7 : 2) begin
        sit_desc desc = plain(streams, antennas, MOD_QAM16, 240, 5, 8);
        if (last_sym != null) env.wait_started(last_sym);
        $display("shape %0dx%0d from symbol %0d", streams, antennas, env.next_sym);
        switch_channel(desc, 1, env.next_sym);
        last_sym = env.symbol(desc, 0.0, 0, 1'b1);
      end
    end
    env.drain();
  endtask
endclass

// ============================================================================
// BPSK beside 4096-QAM
// ============================================================================

class test_mixed extends sit_test;
  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  task body();
    sit_desc   desc = plain(4, 6, MOD_BPSK, 500, 10, 16);
    sit_symbol sym;
    desc.modulation = '{MOD_BPSK, MOD_QAM4096, MOD_QAM4096, MOD_BPSK, 0, 0, 0, 0};
    switch_channel(desc, 1, 0);
    for (int s = 0; s < 2; s++) sym = env.symbol(desc, 0.0, 0, 1'b1);
    env.wait_started(sym);
    desc = desc.copy();
    desc.modulation = '{MOD_QAM4096, MOD_BPSK, MOD_QPSK, MOD_QAM1024, 0, 0, 0, 0};
    desc.budget_policy = 1;
    desc.cap = 60;
    env.commit_ok(desc, env.next_sym, 1'b0);
    for (int s = 0; s < 2; s++) sym = env.symbol(desc, 0.0, 0, 1'b1);
    env.drain();
  endtask
endclass

// ============================================================================
// Channel uploads and swaps
// ============================================================================

class test_channel_swap extends sit_test;
  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  task body();
    sit_desc   desc = plain(3, 4, MOD_QPSK, 260, 6, 12);
    sit_symbol sym;
    for (int swap = 0; swap < 5; swap++) begin
      if (sym != null) env.wait_started(sym);
      switch_channel(desc, (swap % 2) ? 0 : 1, env.next_sym);
      for (int s = 0; s < 2; s++) sym = env.symbol(desc, 0.0, 2, 1'b1);
    end
    env.drain();
  endtask
endclass

// ============================================================================
// Reset in mid-traffic
// ============================================================================

class test_reset_mid extends sit_test;
  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  task body();
    sit_desc   desc = plain(4, 4, MOD_QAM16, 300, 6, 24);
    sit_symbol sym;
    switch_channel(desc, 1, 0);
    for (int s = 0; s < 3; s++) sym = env.symbol(desc, 0.0, 1, 1'b1);
    env.wait_started(sym);
    env.cycles($urandom_range(150, 20));
    env.reset_async();

    // Everything must be set up again after a reset
    env.program_labels();
    switch_channel(desc, 2, 0);
    for (int s = 0; s < 2; s++) sym = env.symbol(desc, 0.01, 1, 1'b0);
    env.drain();
  endtask
endclass

// ============================================================================
// An access on every port in the first cycle after reset
// ============================================================================

class test_first_cycle extends sit_test;
  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  // A symbol start with no descriptor (a framing error) offered and an ID
  // read set up in the first cycle after the release, with tready high
  task first_cycle_accesses();
    int value;
    env.sink.set_mode(SINK_ALWAYS);
    fork
      env.reset();
      begin
        wait (!env.ctl.rst_n);
        #0.1;
        env.data_beat(0, 1'b1);
        env.read(REG_ID, value);
        if (value != ID_VALUE) env.sb.fail($sformatf("ID read 0x%08h in cycle 0", value));
      end
    join
    env.wait_source_idle();
    if (env.sb.first_in_cycle != 0)
      env.sb.fail($sformatf(
                  "input beat offered in cycle 0 transferred in cycle %0d", env.sb.first_in_cycle));
    if (env.sb.first_apb_cycle != 0)
      env.sb.fail($sformatf("APB setup in cycle %0d, not 0", env.sb.first_apb_cycle));
    env.read(REG_COUNTER_0 + 4 * CNT_FRAMING_IDX, value);
  endtask

  task body();
    sit_desc   desc = plain(2, 2, MOD_QPSK, 200, 4, 8);
    sit_symbol sym;
    first_cycle_accesses();
    env.wait_source_idle();
    env.drain(2000);

    // Again after a reset in mid-traffic
    env.program_labels();
    switch_channel(desc, 1, 0);
    sym = env.symbol(desc, 0.0, 0, 1'b1);
    env.wait_started(sym);
    env.cycles(100);
    first_cycle_accesses();
    env.program_labels();
    switch_channel(desc, 1, 0);
    sym = env.symbol(desc, 0.0, 0, 1'b1);
    env.drain();
  endtask
endclass

// ============================================================================
// Long idle input between symbols
// ============================================================================

class test_long_idle extends sit_test;
  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  task body();
    sit_desc   desc = plain(2, 2, MOD_QAM16, 200, 4, 8);
    sit_symbol sym;
    switch_channel(desc, 1, 0);
    sym = env.symbol(desc, 0.0, 0, 1'b1);
    env.drain();
    env.cycles(150000);
    for (int s = 0; s < 3; s++) sym = env.symbol(desc, 0.0, 0, 1'b1, (s == 1) ? 70000 : 0);
    env.drain(200000);
  endtask
endclass
