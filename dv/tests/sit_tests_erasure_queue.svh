// ============================================================================
// sit_tests_erasure_queue.svh : K-best vectors behind waiting erasures
// ============================================================================

// ============================================================================
// Common steps
// ============================================================================

virtual class sit_erasure_queue_test extends sit_kbest_test;
  localparam int TAIL_CYCLES = 40;
  // Beat transfer to rotation accept, rotation accept to the first decision
  localparam int TO_ROTATION = 3;
  localparam int ROTATION_TO_DECISION = 21;
  localparam int ROTATION_INTERVAL = 4;

  int unsigned epoch;
  // Transfer cycle of every data beat, by epoch, symbol and vector
  int unsigned arrived[longint];
  int          input_symbol = -1;

  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  function void show_build();
    $display("build: %0d engines of %0d contexts, queue %0d, ROB %0d with slack %0d, %0d lanes",
             env.cfg.NUM_ENGINES, env.cfg.NUM_CONTEXTS, env.cfg.QUEUE_DEPTH, env.cfg.ROB_DEPTH,
             env.cfg.ROB_SLACK, env.cfg.NUM_LANES);
  endfunction

  // ==========================================================================
  // Input watcher
  // ==========================================================================

  // Every start here is admitted, so the symbol index counts the starts
  task watch_input();
    forever begin
      @(posedge env.ctl.clk);
      if (!env.ctl.live()) continue;
      if (env.in_vif.tvalid && env.in_vif.tready && !env.in_vif.tuser[0]) begin
        if (env.in_vif.tuser[1]) input_symbol++;
        arrived[beat_key(env.sb.epoch, input_symbol, int'(env.in_vif.tuser[15:6]))] =
            env.ctl.cycle;
      end
    end
  endtask

  task start_watchers();
    epoch = env.sb.epoch;
    start_watch();
    fork
      watch_input();
    join_none
  endtask

  // ==========================================================================
  // Times
  // ==========================================================================

  function int unsigned t_slot(sit_symbol sym, int n);
    return sym.t0 + sym.desc.latency_d + n * sym.desc.cadence_c;
  endfunction

  function int unsigned t_kb(sit_symbol sym, int n);
    return t_slot(sym, n) - TAIL_CYCLES - KBEST_LATENCY;
  endfunction

  function int unsigned t_disp(sit_symbol sym, int n);
    return t_slot(sym, n) - TAIL_CYCLES - 16 - 8 * int'(sym.desc.n_streams);
  endfunction

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  // Beats from..to of a symbol, one every `spacing` cycles after the first
  function void push_range(sit_symbol sym, int from, int to, int spacing, int first_gap = 0);
    for (int n = from; n <= to; n++)
      env.push_vector(sym, n, (n == from) ? first_gap : spacing - 1, n == 0);
  endfunction

  function sit_symbol paced(sit_desc desc, int spacing, real noise = 0.0, bit check_tx = 1'b0,
                            int first_gap = 0);
    sit_symbol sym = env.build_symbol(desc, noise, check_tx);
    push_range(sym, 0, int'(desc.n_vec) - 1, spacing, first_gap);
    return sym;
  endfunction

  // ==========================================================================
  // Checks
  // ==========================================================================

  // Ascending vector indices, with runs written as ranges
  function string vector_list(int vectors[$]);
    string text = "";
    int    first = 0;
    if (vectors.size() == 0) return "none";
    for (int i = 1; i <= vectors.size(); i++) begin
      if (i < vectors.size() && vectors[i] == vectors[i-1] + 1) continue;
      if (text != "") text = {text, ", "};
      if (i - 1 == first) text = {text, $sformatf("%0d", vectors[first])};
      else text = {text, $sformatf("%0d to %0d", vectors[first], vectors[i-1])};
      first = i;
    end
    return text;
  endfunction

  // Exactly the listed vectors erased, none missing and none stopped early
  function void check_erased(sit_symbol sym, int expected[$], string what);
    int seen[$];
    int flagged[$];
    int absent[$];
    for (int n = 0; n < int'(sym.desc.n_vec); n++) begin
      longint key = beat_key(epoch, sym.sym_idx, n);
      if (!seen_user.exists(key)) begin
        absent.push_back(n);
        continue;
      end
      if (seen_user[key][26]) seen.push_back(n);
      if (seen_user[key][27] || seen_user[key][28]) flagged.push_back(n);
    end
    $display("symbol %0d (%s): erased vectors %s, expected %s", sym.sym_idx, what,
             vector_list(seen), vector_list(expected));
    if (vector_list(seen) != vector_list(expected))
      env.sb.fail($sformatf("symbol %0d (%s): erased vectors %s, expected %s", sym.sym_idx, what,
                            vector_list(seen), vector_list(expected)));
    if (flagged.size() != 0)
      env.sb.fail($sformatf("symbol %0d: vectors %s missing or stopped early", sym.sym_idx,
                            vector_list(flagged)));
    if (absent.size() != 0)
      env.sb.fail($sformatf("symbol %0d: vectors %s never shown", sym.sym_idx,
                            vector_list(absent)));
  endfunction

  function int erased_count(sit_symbol sym);
    int count = 0;
    for (int n = 0; n < int'(sym.desc.n_vec); n++) begin
      longint key = beat_key(epoch, sym.sym_idx, n);
      if (seen_user.exists(key) && seen_user[key][26]) count++;
    end
    return count;
  endfunction

  task expect_clean_output();
    expect_counter(CNT_MISSING_IDX, 0);
    expect_counter(CNT_LATE_RES_IDX, 0);
    expect_counter(CNT_DROP_IDX, 0);
  endtask
endclass

// ============================================================================
// Channel erasure in a K-best symbol
// ============================================================================

// Subcarrier 17 is left out of the upload. The erasure of vector 17 of the
// second symbol is decided about 1,385 cycles before its slot, beyond the
// 48 slots of the reduced build's gate, and must wait in the erasure queue
// while vectors 18 to 63 are loaded at their t_kb.
class test_erasure_queue_channel extends sit_erasure_queue_test;
  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  task body();
    int        cadence = $urandom_range(19, 16);
    int        latency = $urandom_range(1703, KBEST_D_MIN);
    sit_desc   desc = kb_plain(2, 2, MOD_QPSK, latency, cadence, 64, 4);
    sit_matrix matrices[$];
    sit_symbol sent[2];

    show_build();
    start_watchers();
    $display("symbols 0 and 1: %s, one beat every %0d cycles", desc.describe(), cadence - 1);
    env.commit_ok(desc, 0, 1'b1);
    env.new_channel(64, 1, matrices);
    matrices.delete(17);
    env.upload(matrices);
    env.use_channel(matrices);
    foreach (sent[s]) sent[s] = paced(desc, cadence - 1, 0.0, 1'b1);
    env.drain();

    check_start(sent[0], sent[1]);
    foreach (sent[s]) check_erased(sent[s], '{17}, "subcarrier 17 not uploaded");
    expect_counter(CNT_CNR_IDX, 2);
    expect_counter(CNT_LATE_IDX, 0);
    expect_clean_output();
  endtask
endclass

// ============================================================================
// Late arrival in a K-best symbol
// ============================================================================

// The beat of vector 39 of the second symbol comes 8 cycles before its
// t_kb and the later beats follow back to back. Only the vectors first
// decided at or after their own t_kb are erased as late, and every later
// vector is loaded at its t_kb.
class test_erasure_queue_late extends sit_erasure_queue_test;
  localparam int LATE_VECTOR = 39;
  localparam int LEAD = 8;

  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  // First decision cycles after Input, section Latencies, and Dispatch,
  // section Queue and prepare timing. Rotation takes one vector every 4
  // cycles. A head that is not late leaves in the cycle before its t_kb,
  // so the next head is decided from its t_kb on. Heads beyond the first
  // four waiting ones are read later than this, but only after a head
  // ahead of them left, which is still before their own t_kb.
  function void late_vectors(sit_symbol sym, int from, ref int late[$]);
    int unsigned accept = 0;
    int unsigned decide = 0;
    for (int n = from; n < int'(sym.desc.n_vec); n++) begin
      int unsigned beat = arrived[beat_key(epoch, sym.sym_idx, n)];
      int unsigned first = beat + TO_ROTATION;
      if (n != from && int'(accept + ROTATION_INTERVAL - first) > 0)
        first = accept + ROTATION_INTERVAL;
      accept = first;
      first  = accept + ROTATION_TO_DECISION;
      if (n != from && int'(decide + 1 - first) > 0) first = decide + 1;
      $display("vector %0d: beat in cycle %0d, first decided in %0d, t_kb %0d", n, beat, first,
               t_kb(sym, n));
      if (int'(first - t_kb(sym, n)) >= 0) begin
        late.push_back(n);
        decide = first;
      end else begin
        decide = t_kb(sym, n) - 1;
      end
    end
  endfunction

  task body();
    int        cadence = $urandom_range(19, 16);
    int        latency = $urandom_range(1703, KBEST_D_MIN);
    sit_desc   desc = kb_plain(2, 2, MOD_QPSK, latency, cadence, 64, 4);
    sit_matrix matrices[$];
    sit_symbol sent[2];
    int        none[$];
    int        late[$];
    int unsigned planned;
    int        gap;

    show_build();
    start_watchers();
    $display("symbols 0 and 1: %s, one beat every %0d cycles", desc.describe(), cadence - 1);
    switch_channel(desc, 1, 0);
    sent[0] = paced(desc, cadence - 1, 0.0, 1'b1);
    sent[1] = env.build_symbol(desc, 0.0, 1'b1);
    push_range(sent[1], 0, LATE_VECTOR - 1, cadence - 1);

    env.wait_source_idle();
    planned = t_kb(sent[1], LATE_VECTOR) - LEAD;
    gap_to(planned, gap);
    env.push_vector(sent[1], LATE_VECTOR, gap);
    push_range(sent[1], LATE_VECTOR + 1, int'(desc.n_vec) - 1, 1, 0);
    env.drain();

    if (arrived[beat_key(epoch, sent[1].sym_idx, LATE_VECTOR)] != planned)
      env.sb.fail($sformatf("beat of vector %0d transferred in cycle %0d, planned for %0d",
                            LATE_VECTOR, arrived[beat_key(epoch, sent[1].sym_idx, LATE_VECTOR)],
                            planned));
    late_vectors(sent[1], LATE_VECTOR, late);
    if (late.size() == 0 || late[0] != LATE_VECTOR)
      env.sb.fail($sformatf("vector %0d is not late by the dispatch rules", LATE_VECTOR));
    check_start(sent[0], sent[1]);
    check_erased(sent[0], none, "every beat in time");
    check_erased(sent[1], late, "late at the dispatch unit");
    expect_counter(CNT_LATE_IDX, late.size());
    expect_counter(CNT_CNR_IDX, 0);
    expect_clean_output();
  endtask
endclass

// ============================================================================
// Shape erasures before a K-best symbol
// ============================================================================

// A one-stream symbol on the two-stream bank is erased whole, and the
// two-stream symbol after it must be detected whole. Each commit is made
// once the symbol before it has started and completes long before the next
// start is offered, so the rule descriptor ready never holds a start.
class test_erasure_queue_shape extends sit_erasure_queue_test;
  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  task body();
    int        cadence = $urandom_range(19, 16);
    // The third start waits for the last slot of the first symbol. Below
    // D = 1,384 + 16 C the last erasures of the second symbol are still
    // waiting for the gate at the first t_kb of the third.
    int        latency = $urandom_range(1360 + 16 * cadence, KBEST_D_MIN);
    sit_desc   bank = kb_plain(2, 2, MOD_QPSK, latency, cadence, 64, 4);
    sit_desc   narrow = kb_plain(1, 2, MOD_QPSK, latency, cadence, 64, 4);
    sit_desc   order[3];
    sit_symbol sent[3];
    int        none[$];
    int        all[$];

    order = '{bank, narrow, bank};
    for (int n = 0; n < 64; n++) all.push_back(n);
    show_build();
    start_watchers();
    switch_channel(bank, 1, 0);
    foreach (order[i]) begin
      if (i > 0) begin
        env.wait_started(sent[i-1]);
        env.commit_ok(order[i], env.next_sym, 1'b0);
      end
      $display("symbol %0d: %s, one beat every %0d cycles", env.next_sym, order[i].describe(),
               cadence - 1);
      sent[i] = paced(order[i], cadence - 1, 0.0, 1'b1);
    end
    env.drain();

    for (int i = 1; i < 3; i++) check_start(sent[i-1], sent[i], (i > 1) ? sent[i-2] : null);
    check_erased(sent[0], none, "bank shape");
    check_erased(sent[1], all, "one stream on a two-stream bank");
    check_erased(sent[2], none, "bank shape again");
    expect_counter(CNT_CNR_IDX, 64);
    expect_counter(CNT_LATE_IDX, 0);
    expect_clean_output();
  endtask
endclass

// ============================================================================
// K-best symbol after a congested depth-first symbol
// ============================================================================

// Soft 4x4 16-QAM searches with an unlimited budget at C = 4 hold every
// context, so the later vectors of each depth-first symbol leave as late
// erasures while older engine results hold the erasure port. The K-best
// symbol behind it is committed while the depth-first one streams in and
// starts where the K-best order row lets it, so its first t_kb is the last
// t_disp of the depth-first symbol plus 4. No K-best vector may be erased.
class test_erasure_queue_congested extends sit_erasure_queue_test;
  localparam int PAIRS = 3;
  localparam int SPACING = 4;
  localparam real NOISE = 0.1;

  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  task body();
    sit_desc     base = plain(4, 4, MOD_QAM16, 250, 4, 32);
    sit_symbol   depth_first[PAIRS];
    sit_symbol   kbest_sym[PAIRS];
    sit_matrix   matrices[$];
    int          none[$];
    int          late_total = 0;
    bit          slverr;

    base.soft_en = 1'b1;
    base.llr_scale = 1024;
    base.llr_clip = 127;
    set_noise(base, NOISE);
    show_build();
    start_watchers();

    for (int i = 0; i < PAIRS; i++) begin
      sit_desc df = base.copy();
      sit_desc kb;
      int      first_gap = 0;
      // D of the depth-first symbol is drawn high enough that the K-best
      // start, offered 128 cycles after the depth-first one, is held
      int      kb_latency = $urandom_range(1567, KBEST_D_MIN);
      int      df_low = (kb_latency - 1290 > 250) ? kb_latency - 1290 : 250;
      df.latency_d = $urandom_range(450, df_low);
      kb = kbest(base, $urandom_range(4, 1));
      kb.latency_d = kb_latency;
      kb.cadence_c = cadence_min();

      if (i == 0) begin
        env.commit_ok(df, 0, 1'b1);
        env.new_channel(32, 2, matrices);
        env.upload(matrices);
        env.use_channel(matrices);
      end else begin
        env.wait_started(kbest_sym[i-1]);
        env.commit_ok(df, env.next_sym, 1'b0);
      end

      // Shadow of the K-best descriptor now, so that only the commit
      // write falls inside the depth-first stream
      env.program_shadow(kb);
      if (i > 0) gap_to(kbest_sym[i-1].t_last() + 1, first_gap);
      $display("pair %0d, symbol %0d: %s", i, env.next_sym, df.describe());
      depth_first[i] = paced(df, SPACING, NOISE, 1'b0, first_gap);

      env.wait_started(depth_first[i]);
      env.commit(kb, env.next_sym, 1'b0, slverr, 1'b0);
      if (slverr) env.sb.fail($sformatf("commit for symbol %0d refused", env.next_sym));
      $display("pair %0d, symbol %0d: %s", i, env.next_sym, kb.describe());
      kbest_sym[i] = paced(kb, SPACING, NOISE);
    end
    env.drain();

    for (int i = 0; i < PAIRS; i++) begin
      int late = erased_count(depth_first[i]);
      int lead = int'(t_kb(kbest_sym[i], 0) - t_disp(depth_first[i], 31));
      late_total += late;
      $display("pair %0d: %0d depth-first vectors erased, first t_kb %0d cycles after the last t_disp",
               i, late, lead);
      check_start(depth_first[i], kbest_sym[i]);
      if (lead != int'(depth_first[i].desc.cadence_c))
        env.sb.fail($sformatf("pair %0d: first t_kb %0d cycles after the last t_disp, not C = %0d",
                              i, lead, depth_first[i].desc.cadence_c));
      if (late == 0)
        env.sb.fail($sformatf("pair %0d: no late erasure in the depth-first symbol", i));
      check_erased(kbest_sym[i], none, "K-best behind late erasures");
    end
    expect_counter(CNT_LATE_IDX, late_total);
    expect_counter(CNT_CNR_IDX, 0);
    expect_clean_output();
  endtask
endclass

// ============================================================================
// Channel erasures in a full-rate K-best symbol
// ============================================================================

// Subcarriers 300 to 499 are left out of a complete upload, and the input
// runs ahead of the cadence, so every K-best head waits for its t_kb and
// the 200 channel erasures leave the head within a few hundred cycles of
// each other. From their gates on they meet the results of the three lanes
// at the LLR unit, the longest wait for the port that the erasure queue is
// sized for. D = 3,000 (+RUN_LATENCY) moves the input further ahead.
class test_erasure_queue_run extends sit_erasure_queue_test;
  localparam int FIRST_LEFT_OUT = 300;
  localparam int LAST_LEFT_OUT = 499;
  localparam int VECTORS = 1024;
  localparam int CADENCE = 6;

  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  // Erased vectors whose first decision can come before their slot gate
  // opens, which is t_slot - (ROB_DEPTH - ROB_SLACK) C + 1
  function int ahead_of_gate(sit_symbol sym);
    int gate_lead = int'(env.cfg.ROB_DEPTH - env.cfg.ROB_SLACK) * int'(sym.desc.cadence_c) - 1;
    int count = 0;
    for (int n = FIRST_LEFT_OUT; n <= LAST_LEFT_OUT; n++) begin
      int unsigned first = arrived[beat_key(epoch, sym.sym_idx, n)] + TO_ROTATION +
          ROTATION_TO_DECISION;
      if (int'(t_slot(sym, n) - first) > gate_lead) count++;
    end
    return count;
  endfunction

  task body();
    int        latency = KBEST_D_MIN;
    sit_desc   desc;
    sit_matrix matrices[$];
    sit_symbol sym;
    int        left_out[$];
    int        early;

    void'($value$plusargs("RUN_LATENCY=%d", latency));
    desc = kb_plain(2, 2, MOD_QPSK, latency, CADENCE, VECTORS, 4);
    for (int n = FIRST_LEFT_OUT; n <= LAST_LEFT_OUT; n++) left_out.push_back(n);
    show_build();
    start_watchers();

    // Upload without subcarriers 300 to 499
    env.commit_ok(desc, 0, 1'b1);
    env.new_channel(VECTORS, 1, matrices);
    for (int n = LAST_LEFT_OUT; n >= FIRST_LEFT_OUT; n--) matrices.delete(n);
    env.upload(matrices);
    env.use_channel(matrices);

    $display("symbol 0: %s, input as fast as it is taken", desc.describe());
    sym = env.symbol(desc, 0.0, 0, 1'b1);
    env.drain();

    early = ahead_of_gate(sym);
    $display("%0d of %0d erasures can be decided before their gate opens", early,
             left_out.size());
    if (early == 0) env.sb.fail("no erasure can be decided before its gate opens");
    check_erased(sym, left_out, "subcarriers 300 to 499 not uploaded");
    expect_counter(CNT_CNR_IDX, left_out.size());
    expect_counter(CNT_LATE_IDX, 0);
    expect_counter(CNT_VEC_OUT_IDX, VECTORS);
    expect_clean_output();
  endtask
endclass

// ============================================================================
// Late depth-first erasure sent at its decision
// ============================================================================

// An erasure that finds the erasure queue empty, its gate open and the
// port free presents beat 0 in d + 1. The LLR unit, idle, takes beat 3 in
// d + 6 and writes the beat into the reorder buffer in d + 12, which takes
// it only up to t_slot - 6. With the first decision in t + 24 of the data
// beat, a late vector whose beat transfers in t_slot - 42 comes out as an
// erasure with a margin of 6, and one in t_slot - 41 comes out missing.
class test_erasure_queue_prompt extends sit_erasure_queue_test;
  localparam int VECTORS = 8;
  localparam int EDGE = VECTORS - 2;
  localparam int PAST_EDGE = VECTORS - 1;
  localparam int DECISION_TO_BEAT0 = 1;
  localparam int BEAT0_TO_BEAT3 = 5;
  localparam int LLR_TO_REORDER = 6;
  localparam int MIN_MARGIN = 6;

  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  function int lead();
    return TO_ROTATION + ROTATION_TO_DECISION + DECISION_TO_BEAT0 + BEAT0_TO_BEAT3 +
        LLR_TO_REORDER + MIN_MARGIN;
  endfunction

  task send_at(sit_symbol sym, int n, int unsigned planned);
    int gap;
    gap_to(planned, gap);
    env.push_vector(sym, n, gap);
    env.wait_source_idle();
    if (arrived[beat_key(epoch, sym.sym_idx, n)] != planned)
      env.sb.fail($sformatf("beat of vector %0d transferred in cycle %0d, planned for %0d", n,
                            arrived[beat_key(epoch, sym.sym_idx, n)], planned));
    $display("vector %0d: beat in cycle %0d, first decided in %0d, t_disp %0d, t_slot %0d", n,
             planned, planned + TO_ROTATION + ROTATION_TO_DECISION, t_disp(sym, n),
             t_slot(sym, n));
  endtask

  function bit [31:0] user_of(sit_symbol sym, int n);
    longint key = beat_key(epoch, sym.sym_idx, n);
    if (seen_user.exists(key)) return seen_user[key];
    env.sb.fail($sformatf("vector %0d never shown", n));
    return '0;
  endfunction

  task body();
    // C of 8 or more leaves the erasure port and the LLR unit idle again
    // before the second erasure is decided
    int        cadence = $urandom_range(24, 8);
    int        latency = $urandom_range(600, 300);
    sit_desc   desc = plain(2, 2, MOD_QPSK, latency, cadence, VECTORS);
    sit_symbol sym;
    bit [31:0] user;

    show_build();
    start_watchers();
    $display("symbol 0: %s, the last two beats late, lead of %0d cycles", desc.describe(),
             lead());
    switch_channel(desc, 1, 0);
    sym = env.build_symbol(desc, 0.0, 1'b1);
    push_range(sym, 0, EDGE - 1, 1);
    env.wait_source_idle();

    send_at(sym, EDGE, t_slot(sym, EDGE) - lead());
    send_at(sym, PAST_EDGE, t_slot(sym, PAST_EDGE) - lead() + 1);
    env.drain();

    // Flags of the two late beats
    user = user_of(sym, EDGE);
    $display("vector %0d: erasure %0d missing %0d early_stop %0d", EDGE, user[26], user[27],
             user[28]);
    if (!user[26] || user[27] || user[28])
      env.sb.fail($sformatf("vector %0d: flags erasure %0d missing %0d early_stop %0d, expected an erasure beat",
                            EDGE, user[26], user[27], user[28]));
    user = user_of(sym, PAST_EDGE);
    $display("vector %0d: erasure %0d missing %0d early_stop %0d", PAST_EDGE, user[26], user[27],
             user[28]);
    if (!user[26] || !user[27])
      env.sb.fail($sformatf("vector %0d: flags erasure %0d missing %0d, expected a missing beat",
                            PAST_EDGE, user[26], user[27]));

    for (int n = 0; n < EDGE; n++) begin
      user = user_of(sym, n);
      if (user[26] || user[27] || user[28])
        env.sb.fail($sformatf("vector %0d: flags 0x%0h, expected a detection result", n,
                              user[29:26]));
    end

    // Counters
    expect_counter(CNT_LATE_IDX, 2);
    expect_counter(CNT_LATE_RES_IDX, 1);
    expect_counter(CNT_MISSING_IDX, 1);
    expect_counter(CNT_MARGIN_IDX, MIN_MARGIN);
    expect_counter(CNT_CNR_IDX, 0);
    expect_counter(CNT_DROP_IDX, 0);
  endtask
endclass

// ============================================================================
// Selection
// ============================================================================

function automatic sit_test sit_make_erasure_queue_test(string name, sit_env env);
  case (name)
    "erasure_queue_channel": begin
      test_erasure_queue_channel t = new(env);
      return t;
    end
    "erasure_queue_late": begin
      test_erasure_queue_late t = new(env);
      return t;
    end
    "erasure_queue_shape": begin
      test_erasure_queue_shape t = new(env);
      return t;
    end
    "erasure_queue_congested": begin
      test_erasure_queue_congested t = new(env);
      return t;
    end
    "erasure_queue_run": begin
      test_erasure_queue_run t = new(env);
      return t;
    end
    "erasure_queue_prompt": begin
      test_erasure_queue_prompt t = new(env);
      return t;
    end
    default: return null;
  endcase
endfunction
