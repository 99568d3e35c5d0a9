// ============================================================================
// sit_tests_kbest.svh : Top-level tests of the K-best policy
// ============================================================================

// ============================================================================
// Common steps
// ============================================================================

virtual class sit_kbest_test extends sit_test;
  // Beats that transferred, by reset epoch, symbol and vector
  bit          [383:0] seen_data [longint];
  bit          [ 31:0] seen_user [longint];
  // Cycles in which the first beat of a symbol was held, by symbol index
  int unsigned         held      [int];

  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  function int lanes();
    return int'(env.cfg.NUM_LANES);
  endfunction

  // Shortest cadence of a K-best descriptor, the rate of all lanes together
  function int cadence_min();
    return (KBEST_FRAME + lanes() - 1) / lanes();
  endfunction

  function sit_desc kbest(sit_desc base, int k = KBEST_RESET);
    sit_desc desc = base.copy();
    desc.budget_policy = BUDGET_POLICY_KBEST;
    desc.kbest_k = k;
    return desc;
  endfunction

  function sit_desc kb_plain(int streams, int antennas, int modulation, int d, int c, int vectors,
                             int k = KBEST_RESET);
    return kbest(plain(streams, antennas, modulation, d, c, vectors), k);
  endfunction

  // Depth-first copy with the budget registers at their reset values
  function sit_desc default_budget(sit_desc base);
    sit_desc desc = base.copy();
    desc.budget_policy = 2;
    desc.cap = 65535;
    desc.pool = 102400;
    return desc;
  endfunction

  // Noise variance of every stream for a sample deviation in input units
  function void set_noise(sit_desc desc, real noise);
    int code = int'(2.0 * noise * noise * 65536.0 + 0.5);
    foreach (desc.sigma2[k]) desc.sigma2[k] = (code < 64) ? 64 : code;
  endfunction

  function longint beat_key(int unsigned epoch, int sym, int vec);
    return (longint'(epoch) << 26) | (longint'(vec & 'h3FF) << 16) | longint'(sym & 'hFFFF);
  endfunction

  // ==========================================================================
  // Port watchers
  // ==========================================================================

  task watch_ports();
    forever begin
      @(posedge env.ctl.clk);
      if (!env.ctl.live()) continue;
      if (env.out_vif.tvalid && env.out_vif.tready) begin
        longint key = beat_key(env.sb.epoch, int'(env.out_vif.tuser[15:0]),
                               int'(env.out_vif.tuser[25:16]));
        seen_data[key] = env.out_vif.tdata;
        seen_user[key] = env.out_vif.tuser;
        take_beat(env.out_vif.tuser, env.out_vif.tdata);
      end
      if (env.in_vif.tvalid && !env.in_vif.tready && !env.in_vif.tuser[0] && env.in_vif.tuser[1]
          && env.src.current != null && env.src.current.symbol != null) begin
        int sym = env.src.current.symbol.sym_idx;
        held[sym] = held.exists(sym) ? held[sym] + 1 : 1;
      end
    end
  endtask

  // Every beat that transfers, for a test that scores them
  virtual function void take_beat(bit [31:0] tuser, bit [383:0] tdata);
  endfunction

  task start_watch();
    fork
      watch_ports();
    join_none
  endtask

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  // The vectors of an earlier symbol, queued again under another descriptor
  function sit_symbol replay(sit_symbol original, sit_desc desc);
    sit_symbol sym = new(env.next_sym, desc);
    env.next_sym = (env.next_sym + 1) & 'hFFFF;
    env.sb.add_symbol(sym);
    foreach (original.vectors[n]) sym.vectors.push_back(original.vectors[n]);
    for (int n = 0; n < int'(desc.n_vec); n++) env.push_vector(sym, n, 0, n == 0);
    return sym;
  endfunction

  // Gap that makes a beat queued now transfer in the given cycle, when the
  // source is idle. A beat queued after the rising edge of cycle c
  // transfers in cycle c + 1 + gap.
  task gap_to(int unsigned cycle, output int gap);
    env.wait_source_idle();
    @(posedge env.ctl.clk);
    gap = int'(cycle - env.ctl.cycle) - 1;
    if (gap < 0) gap = 0;
  endtask

  // ==========================================================================
  // Admission rules, from the interface specification
  // ==========================================================================

  // Lead of the latest dispatch time before the stop deadline
  function int dispatch_lead(sit_desc desc);
    if (desc.budget_policy == BUDGET_POLICY_KBEST) return KBEST_LATENCY;
    return 16 + 8 * int'(desc.n_streams);
  endfunction

  // Earliest start of a symbol after the previous one, relative to the
  // previous start, by the windows and K-best order rules
  function int earliest_start(sit_symbol previous, sit_desc next);
    int last = int'(previous.desc.latency_d + (previous.desc.n_vec - 1) * previous.desc.cadence_c);
    int bound = last + int'(previous.desc.cadence_c) - int'(next.latency_d);
    if (previous.desc.budget_policy == BUDGET_POLICY_KBEST ||
        next.budget_policy == BUDGET_POLICY_KBEST) begin
      int order = last - dispatch_lead(previous.desc) + int'(previous.desc.cadence_c)
          - int'(next.latency_d) + dispatch_lead(next);
      if (order > bound) bound = order;
    end
    return bound;
  endfunction

  // A held start must come exactly at the bound, and a start that was not
  // held at or after it. With the symbol before the previous one given, the
  // start also waits for the cycle after its last slot.
  function void check_start(sit_symbol previous, sit_symbol next, sit_symbol older = null);
    int bound = earliest_start(previous, next.desc);
    int start = int'(next.t0 - previous.t0);
    int hold = held.exists(next.sym_idx) ? int'(held[next.sym_idx]) : 0;
    if (older != null && int'(older.t_last() + 1 - previous.t0) > bound)
      bound = int'(older.t_last() + 1 - previous.t0);
    $display("admission: symbol %0d started %0d cycles after symbol %0d, held %0d, rules allow %0d",
             next.sym_idx, start, previous.sym_idx, hold, bound);
    if (hold != 0 && start != bound)
      env.sb.fail($sformatf(
                  "symbol %0d held %0d cycles, started at +%0d, the rules allow +%0d",
                  next.sym_idx,
                  hold,
                  start,
                  bound
                  ));
    if (start < bound)
      env.sb.fail($sformatf(
                  "symbol %0d started at +%0d, before +%0d that the rules allow",
                  next.sym_idx,
                  start,
                  bound
                  ));
  endfunction

  // Beats of a symbol that transferred in an epoch, by flag
  function void count_beats(int unsigned epoch, sit_symbol sym, output int shown,
                            output int erased, output int missing);
    shown = 0;
    erased = 0;
    missing = 0;
    for (int n = 0; n < int'(sym.desc.n_vec); n++) begin
      longint key = beat_key(epoch, sym.sym_idx, n);
      if (!seen_user.exists(key)) continue;
      shown++;
      if (seen_user[key][26]) erased++;
      if (seen_user[key][27]) missing++;
    end
  endfunction
endclass

// ============================================================================
// Throughput at the product rate
// ============================================================================

// The shared throughput measurement under the K-best policy with K = 16.
// Every vector must be detected in its slot, and every beat shown exactly
// at T0 + D + nC.

// ============================================================================
// Equivalence with the depth-first search
// ============================================================================

// With K at least the leaf count the list holds every leaf, so every beat
// must equal that of the depth-first search with an unlimited budget. The
// same channels and vectors run twice, first under K-best and after a reset
// under the unlimited policy, and the beats of the two runs are compared.
class test_kbest_equiv extends sit_kbest_test;
  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  task body();
    int          streams [3] = '{2, 1, 3};
    int          antennas[3] = '{2, 2, 4};
    int          codes   [3] = '{MOD_QPSK, MOD_QAM16, MOD_BPSK};
    int          leaves  [3] = '{16, 16, 8};
    int          ks      [3] = '{16, 16, 8};
    sit_matrix   channels[3][$];
    sit_symbol   originals[$];
    int unsigned epochs[2];
    int          compared = 0;
    int          differ = 0;

    start_watch();
    for (int pass = 0; pass < 2; pass++) begin
      sit_symbol sym;
      int        index = 0;
      if (pass == 1) begin
        env.reset();
        env.program_labels();
      end
      epochs[pass] = env.sb.epoch;
      for (int c = 0; c < 3; c++) begin
        for (int mode = 0; mode < 2; mode++) begin
          sit_desc desc = plain(streams[c], antennas[c], codes[c], KBEST_D_MIN + 96,
                                cadence_min(), 16);
          desc.soft_en = mode;
          desc.llr_scale = 2048;
          desc.llr_clip = 60;
          set_noise(desc, 0.08);
          if (pass == 0) desc = kbest(desc, ks[c]);
          if (sym != null) env.wait_started(sym);
          $display("pass %0d, %0d leaves, symbol %0d: %s", pass, leaves[c], env.next_sym,
                   desc.describe());
          if (mode == 0) begin
            env.commit_ok(desc, env.next_sym, 1'b1);
            if (pass == 0) env.new_channel(16, 2, channels[c]);
            env.upload(channels[c]);
            env.use_channel(channels[c]);
          end else begin
            env.commit_ok(desc, env.next_sym, 1'b0);
          end
          if (pass == 0) begin
            sym = env.symbol(desc, 0.08, 0, 1'b0);
            originals.push_back(sym);
          end else begin
            sym = replay(originals[index], desc);
          end
          index++;
        end
      end
      env.drain();
      // The margin counter shows whether results came at K-best times
      dump_counters();
    end

    foreach (originals[s]) begin
      for (int n = 0; n < int'(originals[s].desc.n_vec); n++) begin
        longint kb = beat_key(epochs[0], s, n);
        longint df = beat_key(epochs[1], s, n);
        if (!seen_user.exists(kb) || !seen_user.exists(df)) begin
          env.sb.fail($sformatf("symbol %0d vector %0d not shown in both runs", s, n));
          continue;
        end
        compared++;
        if (seen_user[kb][29:26] != seen_user[df][29:26] || seen_data[kb] != seen_data[df]) begin
          differ++;
          env.sb.fail($sformatf(
                      "symbol %0d vector %0d: K-best flags 0x%0h LLRs %h, depth-first flags 0x%0h LLRs %h",
                      s,
                      n,
                      seen_user[kb][29:26],
                      seen_data[kb],
                      seen_user[df][29:26],
                      seen_data[df]
                      ));
        end
      end
    end
    $display("equivalence: %0d beats compared, %0d differ from the unlimited depth-first search",
             compared, differ);
    if (compared == 0) env.sb.fail("no beat compared");
  endtask
endclass

// ============================================================================
// Survivor counts
// ============================================================================

// K of 1, 2, 7 and 16 on one noisy channel, in soft and then hard mode.
// Each K applies from the next symbol, committed while the previous one
// is still in the lanes.
class test_kbest_k_values extends sit_kbest_test;
  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  task body();
    int        ks[4] = '{1, 2, 7, 16};
    sit_desc   base = kb_plain(4, 4, MOD_QAM16, KBEST_D_MIN + 200, cadence_min(), 32);
    sit_symbol sym;
    base.soft_en = 1'b1;
    base.llr_scale = 2048;
    set_noise(base, 0.1);
    for (int mode = 0; mode < 2; mode++) begin
      foreach (ks[i]) begin
        sit_desc desc = kbest(base, ks[i]);
        desc.soft_en = (mode == 0);
        if (sym == null) begin
          switch_channel(desc, 2, 0);
        end else begin
          env.wait_started(sym);
          env.commit_ok(desc, env.next_sym, 1'b0);
        end
        $display("symbol %0d: %s", env.next_sym, desc.describe());
        sym = env.symbol(desc, 0.1, 1, 1'b0);
      end
    end
    env.drain();
    expect_counter(CNT_LATE_IDX, 0);
    expect_counter(CNT_MISSING_IDX, 0);
  endtask
endclass

// K changed between consecutive symbols of eight streams, each started at
// the earliest cycle that the windows rule allows, so that vectors of two
// values of K are in the lanes at once
class test_kbest_k_change extends sit_kbest_test;
  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  task body();
    int        ks[6] = '{16, 3, 12, 1, 5, 16};
    sit_desc   base = kb_plain(8, 8, MOD_QPSK, KBEST_D_MIN, cadence_min(), 24);
    sit_symbol older;
    sit_symbol previous;
    sit_symbol sym;
    base.soft_en = 1'b1;
    base.llr_scale = 1024;
    set_noise(base, 0.12);
    start_watch();
    foreach (ks[i]) begin
      sit_desc desc = kbest(base, ks[i]);
      desc.latency_d = KBEST_D_MIN + 64 * (i % 3);
      if (sym == null) begin
        switch_channel(desc, 2, 0);
      end else begin
        env.wait_started(sym);
        env.commit_ok(desc, env.next_sym, 1'b0);
      end
      $display("symbol %0d: %s", env.next_sym, desc.describe());
      previous = sym;
      sym = env.symbol(desc, 0.12, 0, 1'b0);
      if (previous != null) begin
        env.wait_started(sym);
        check_start(previous, sym, older);
      end
      older = previous;
    end
    env.drain();
    expect_counter(CNT_LATE_IDX, 0);
  endtask
endclass

// ============================================================================
// Mixed modulations
// ============================================================================

// BPSK beside 64-QAM among eight streams and BPSK beside 4096-QAM among
// four, so that both byte layouts are formed from K-best results
class test_kbest_mixed extends sit_kbest_test;
  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  task body();
    int unsigned orders[4][STREAMS] = '{
        '{MOD_BPSK, MOD_QAM64, MOD_BPSK, MOD_QAM64, MOD_QAM64, MOD_BPSK, MOD_QAM64, MOD_BPSK},
        '{MOD_QAM64, MOD_BPSK, MOD_QAM64, MOD_QAM64, MOD_BPSK, MOD_BPSK, MOD_QAM64, MOD_QAM64},
        '{MOD_BPSK, MOD_QAM4096, MOD_QAM4096, MOD_BPSK, 0, 0, 0, 0},
        '{MOD_QAM4096, MOD_BPSK, MOD_BPSK, MOD_QAM4096, 0, 0, 0, 0}
    };
    int        streams [4] = '{8, 8, 4, 4};
    int        antennas[4] = '{8, 8, 6, 4};
    int        ks      [4] = '{16, 4, 16, 2};
    sit_symbol sym;
    for (int seg = 0; seg < 4; seg++) begin
      bit      clean = (seg % 2 == 0);
      sit_desc desc = kb_plain(streams[seg], antennas[seg], MOD_BPSK, KBEST_D_MIN + 100,
                               cadence_min(), 16, ks[seg]);
      desc.modulation = orders[seg];
      desc.soft_en = clean;
      desc.llr_scale = 1024;
      foreach (desc.sigma2[k]) desc.sigma2[k] = 300 + 40 * k;
      if (sym != null) env.wait_started(sym);
      $display("segment %0d from symbol %0d: %s", seg, env.next_sym, desc.describe());
      switch_channel(desc, clean ? 1 : 2, env.next_sym);
      for (int s = 0; s < 2; s++) sym = env.symbol(desc, clean ? 0.0 : 0.005, 1, clean);
    end
    env.drain();
  endtask
endclass

// ============================================================================
// Near-singular channels
// ============================================================================

// A stream far below the others, two streams almost parallel, half gain
// and a quarter turn, at eight and at four streams, in both modes and with
// MMSE on and off
class test_kbest_near_singular extends sit_kbest_test;
  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  function int nudge();
    return $urandom_range(16, 0) - 8;
  endfunction

  // Columns a and b of the shape, chosen among the used streams
  function sit_matrix shaped(int subcarrier, int shape, int columns);
    sit_matrix matrix = new();
    int        a = (columns > NARROW_STREAMS) ? 5 : 1;
    int        b = (columns > NARROW_STREAMS) ? 6 : 2;
    matrix.subcarrier = subcarrier;
    matrix.set_random(0.5, columns);
    for (int i = 0; i < 8; i++) begin
      case (shape)
        0: begin
          matrix.h_re[i][a] = matrix.h_re[i][a] / 512;
          matrix.h_im[i][a] = matrix.h_im[i][a] / 512;
        end
        1: begin
          matrix.h_re[i][b] = matrix.h_re[i][0] + nudge();
          matrix.h_im[i][b] = matrix.h_im[i][0] + nudge();
        end
        2: begin
          matrix.h_re[i][b] = matrix.h_re[i][a] / 2 + nudge();
          matrix.h_im[i][b] = matrix.h_im[i][a] / 2 + nudge();
        end
        default: begin
          matrix.h_re[i][a] = -matrix.h_im[i][0] + nudge();
          matrix.h_im[i][a] = matrix.h_re[i][0] + nudge();
        end
      endcase
    end
    return matrix;
  endfunction

  task body();
    int        streams [4] = '{8, 8, 4, 3};
    int        codes   [4] = '{MOD_QPSK, MOD_QAM16, MOD_QAM64, MOD_QAM16};
    int        ks      [4] = '{16, 5, 16, 9};
    sit_symbol sym;
    for (int seg = 0; seg < 4; seg++) begin
      sit_desc   desc = kb_plain(streams[seg], 8, codes[seg], KBEST_D_MIN + 300, cadence_min(), 12,
                                 ks[seg]);
      sit_matrix matrices[$];
      desc.soft_en = (seg != 2);
      desc.mmse_en = (seg == 1) || (seg == 3);
      desc.llr_scale = 1024;
      set_noise(desc, 0.05);
      if (sym != null) env.wait_started(sym);
      $display("segment %0d from symbol %0d: %s", seg, env.next_sym, desc.describe());
      env.commit_ok(desc, env.next_sym, 1'b1);
      for (int sc = 0; sc < 12; sc++) matrices.push_back(shaped(sc, sc % 4, desc.columns()));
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

// Axes received exactly between two points on the identity channel. Every
// tied axis doubles the paths of the smallest metric, and while K holds
// them all every tied bit has its counter-hypothesis at the ML metric and
// an LLR of +-1. Vectors with more tied paths than K are left to the
// model, which also decides the hard-mode and K = 1 tie rules.
class test_kbest_ties extends test_eight_ties;
  int unsigned over_k;

  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  function void take_beat(sit_symbol symbol, int vec, bit [31:0] tuser, bit [383:0] tdata);
    longint key = (longint'(symbol.sym_idx) << 11) | vec;
    if (!symbol.desc.soft_en || !tie_mask.exists(key)) return;
    if ((1 << $countones(tie_mask[key])) > int'(symbol.desc.kbest_k)) begin
      over_k++;
      return;
    end
    super.take_beat(symbol, vec, tuser, tdata);
  endfunction

  task body();
    int        streams[5] = '{8, 4, 5, 3, 8};
    int        codes  [5] = '{MOD_QPSK, MOD_QAM16, MOD_QAM64, MOD_QPSK, MOD_BPSK};
    int        ks     [5] = '{16, 4, 16, 1, 2};
    bit        soft_out[5] = '{1, 1, 0, 0, 1};
    sit_symbol sym;
    start_watch();
    for (int seg = 0; seg < 5; seg++) begin
      sit_desc desc = soft_plain(streams[seg], 8, codes[seg], KBEST_D_MIN + 100, 16, 8);
      desc.budget_policy = BUDGET_POLICY_KBEST;
      desc.kbest_k = ks[seg];
      desc.soft_en = soft_out[seg];
      if (seg == 4)
        desc.modulation = '{MOD_BPSK, MOD_QAM16, MOD_QPSK, MOD_QAM64, MOD_QAM64, MOD_BPSK,
                            MOD_QAM16, MOD_QPSK};
      desc.llr_scale = 4096;
      desc.llr_clip = 8;
      if (sym != null) env.wait_started(sym);
      $display("segment %0d from symbol %0d: %s", seg, env.next_sym, desc.describe());
      switch_channel(desc, 0, env.next_sym);
      sym = env.build_symbol(desc);
      if (desc.n_streams > NARROW_STREAMS) shape_wide(sym);
      else shape_symbol(sym);
      for (int n = 0; n < int'(desc.n_vec); n++) env.push_vector(sym, n, 0, n == 0);
    end
    env.drain();
    $display("ties: %0d tied bits seen at +-1, %0d soft vectors with more tied paths than K",
             tie_bits, over_k);
    if (tie_bits == 0) env.sb.fail("no tied bit was seen");
  endtask
endclass

// ============================================================================
// Mode changes
// ============================================================================

// Depth-first to K-best and back at programmed symbols, with D lowered at
// the change to depth-first. The K-best symbol of 1,024 vectors at C = 6
// and D = 1,504 (the smallest legal D, near the 1,500 of the design
// review's case) is followed by a depth-first symbol of D = 600 offered
// 6,400 cycles after its start, which the windows rule holds for 648
// cycles. Every start is checked against the rules, and every cycle of
// holding against the model.
class test_kbest_mode_change extends sit_kbest_test;
  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  task body();
    int        vectors = int'(env.cfg.NUM_SUBCARRIERS);
    sit_desc   df = default_budget(plain(4, 4, MOD_QAM64, 600, 6, 256));
    sit_desc   kb = kb_plain(4, 4, MOD_QAM64, KBEST_D_MIN, 6, vectors);
    sit_desc   df_long;
    sit_desc   kb_short;
    sit_desc   order[5];
    sit_matrix matrices[$];
    sit_symbol sent[$];
    int        gap;

    df.soft_en = 1'b1;
    df.llr_scale = 1024;
    set_noise(df, 0.03);
    kb.soft_en = 1'b1;
    kb.llr_scale = 1024;
    kb.sigma2 = df.sigma2;
    df_long = df.copy();
    df_long.n_vec = vectors;
    kb_short = kb.copy();
    kb_short.n_vec = 256;
    order = '{df, kb, df_long, kb_short, df};
    start_watch();

    env.commit_ok(df, 0, 1'b1);
    env.new_channel(vectors, 2, matrices);
    env.upload(matrices);
    env.use_channel(matrices);
    foreach (order[i]) begin
      gap = 0;
      if (i > 0) begin
        env.wait_started(sent[i-1]);
        env.commit_ok(order[i], env.next_sym, 1'b0);
      end
      if (i == 2) begin
        gap_to(sent[1].t0 + 6400, gap);
      end
      $display("symbol %0d: %s", env.next_sym, order[i].describe());
      sent.push_back(env.symbol(order[i], 0.03, 0, 1'b0, gap));
      if (i > 0) begin
        env.wait_started(sent[i]);
        check_start(sent[i-1], sent[i], (i > 1) ? sent[i-2] : null);
      end
    end
    if (int'(sent[2].t0 - sent[1].t0) != 7048)
      env.sb.fail($sformatf(
                  "depth-first symbol started %0d cycles after the K-best one, the windows rule gives 7,048",
                  int'(sent[2].t0 - sent[1].t0)
                  ));
    env.drain(200000);
    expect_counter(CNT_LATE_IDX, 0);
    expect_counter(CNT_MISSING_IDX, 0);
  endtask
endclass

// A K-best and a depth-first symbol in flight together, in both orders,
// each started at the earliest cycle that the rules allow
class test_kbest_two_modes extends sit_kbest_test;
  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  task body();
    sit_desc   kb = kb_plain(4, 4, MOD_QAM16, KBEST_D_MIN, cadence_min(), 48, 8);
    sit_desc   df = plain(4, 4, MOD_QAM16, 300, 8, 48);
    sit_desc   order[5];
    sit_symbol sent[$];
    df.budget_policy = 1;
    df.cap = 60;
    df.soft_en = 1'b1;
    kb.soft_en = 1'b1;
    set_noise(df, 0.04);
    kb.sigma2 = df.sigma2;
    order = '{kb, df, kb, df, df};
    order[4] = df.copy();
    order[4].budget_policy = 0;
    start_watch();

    switch_channel(order[0], 2, 0);
    foreach (order[i]) begin
      if (i > 0) begin
        env.wait_started(sent[i-1]);
        env.commit_ok(order[i], env.next_sym, 1'b0);
      end
      $display("symbol %0d: %s", env.next_sym, order[i].describe());
      sent.push_back(env.symbol(order[i], 0.04, 0, 1'b0));
      if (i > 0) begin
        env.wait_started(sent[i]);
        check_start(sent[i-1], sent[i], (i > 1) ? sent[i-2] : null);
        if (int'(sent[i].t0 - sent[i-1].t_last()) >= 0)
          env.sb.fail($sformatf("symbol %0d started after the last slot of symbol %0d",
                                sent[i].sym_idx, sent[i-1].sym_idx));
      end
    end
    env.drain();
    expect_counter(CNT_LATE_IDX, 0);
  endtask
endclass

// ============================================================================
// Bank swap behind K-best vectors
// ============================================================================

// A new channel applies to the second K-best symbol while vectors of the
// first still wait for their dispatch times or sit in the lanes. The old
// bank drains only when its last vector has been loaded, so a third upload
// to it is held until then. D is long enough that the second symbol, which
// waits for its whole channel to be written, starts before the last
// dispatch time of the first.
class test_kbest_bank_swap extends sit_kbest_test;
  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  task body();
    sit_desc   first = kb_plain(4, 4, MOD_QAM16, 4000, cadence_min(), 64, 16);
    sit_desc   second = kb_plain(4, 4, MOD_QPSK, 4000, cadence_min(), 64, 6);
    sit_desc   third = kb_plain(2, 4, MOD_QAM64, KBEST_D_MIN, cadence_min(), 64, 16);
    sit_matrix matrices[$];
    sit_symbol sent[$];
    int        bank;
    int        waited = 0;

    switch_channel(first, 1, 0);
    sent.push_back(env.symbol(first, 0.0, 0, 1'b1));
    env.wait_started(sent[0]);

    env.commit_ok(second, 1, 1'b1);
    env.new_channel(64, 1, matrices);
    env.upload(matrices);
    env.use_channel(matrices);
    sent.push_back(env.symbol(second, 0.0, 0, 1'b1));
    env.wait_started(sent[1]);

    // Bank 0 holds symbol 0, whose last dispatch time has not come
    env.read(REG_BANK, bank);
    if ((bank & 7) != 4 || ((bank >> 4) & 7) != 3 || ((bank >> 8) & 1) != 1)
      env.sb.fail($sformatf("BANK 0x%08h after the swap, expected bank 0 draining, bank 1 active",
                            bank));
    env.commit_ok(third, 2, 1'b1);
    env.new_channel(64, 2, matrices);
    env.upload(matrices);
    env.use_channel(matrices);
    sent.push_back(env.symbol(third, 0.01, 0, 1'b0));
    while (!sent[2].started && waited < 20000) begin
      env.cycles(100);
      waited += 100;
      env.read(REG_BANK, bank);
    end
    env.drain();
    expect_counter(CNT_CNR_IDX, 0);
    expect_counter(CNT_BANK_IDX, 0);
    expect_counter(CNT_LATE_IDX, 0);
  endtask
endclass

// ============================================================================
// Commit checks
// ============================================================================

// Codes 11 and 12 with their place in the check order, the shortest
// cadence of the build, the register KBEST and the read-only KB_PARAMS
class test_kbest_commit_errors extends test_err_commit;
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
    int      lanes = int'(env.cfg.NUM_LANES);
    int      cadence = (KBEST_FRAME + lanes - 1) / lanes;
    sit_desc good = plain(4, 4, MOD_QAM16, KBEST_D_MIN, cadence, 8);
    sit_desc desc;
    int      out_of_range[3] = '{0, 17, 31};
    bit      slverr;
    int      value;

    good.budget_policy = BUDGET_POLICY_KBEST;
    env.write(REG_IRQ_ENABLE, 'h31FC7);

    // Build values and the reset value of K
    check(REG_KB_PARAMS, lanes | (cadence << 8) | (KBEST_LATENCY << 16), "KB_PARAMS");
    env.apb.write(REG_KB_PARAMS, 'h5A5A5A5A, slverr);
    if (!slverr) env.sb.fail("write of KB_PARAMS without pslverr");
    check(REG_KB_PARAMS, lanes | (cadence << 8) | (KBEST_LATENCY << 16), "KB_PARAMS after a write");
    check(REG_KBEST, KBEST_RESET, "KBEST after reset");
    env.write(REG_KBEST, 'hFFFFFFFF);
    check(REG_KBEST, 'h1F, "KBEST");
    env.write(REG_KBEST, 'h00000A07, 'h2);
    check(REG_KBEST, 'h1F, "KBEST after a write without its byte");
    env.write(REG_KBEST, 'h00000A07, 'h1);
    check(REG_KBEST, 'h07, "KBEST");

    // K out of range
    foreach (out_of_range[i]) begin
      desc = good.copy();
      desc.kbest_k = out_of_range[i];
      try_commit(desc, 0, COMMIT_KBEST_K);
    end

    // Lane rate and latency
    desc = good.copy();
    desc.cadence_c = cadence - 1;
    try_commit(desc, 0, COMMIT_KBEST_RATE);
    desc = good.copy();
    desc.cadence_c = 4;
    try_commit(desc, 0, COMMIT_KBEST_RATE);
    desc = good.copy();
    desc.latency_d = KBEST_D_MIN - 1;
    try_commit(desc, 0, COMMIT_KBEST_RATE);
    desc = good.copy();
    desc.latency_d = 1500;
    try_commit(desc, 0, COMMIT_KBEST_RATE);

    // Order: timing before K, K before the rate, the rate before apply,
    // and the budget check only for cap and pooled
    desc = good.copy();
    desc.cadence_c = 3;
    desc.kbest_k = 0;
    try_commit(desc, 0, COMMIT_TIMING);
    desc = good.copy();
    desc.kbest_k = 0;
    desc.cadence_c = cadence - 1;
    desc.latency_d = 1000;
    try_commit(desc, 0, COMMIT_KBEST_K);
    desc = good.copy();
    desc.latency_d = 1000;
    try_commit(desc, 'h8000, COMMIT_KBEST_RATE);
    desc = good.copy();
    desc.kbest_k = 17;
    try_commit(desc, 'h9000, COMMIT_KBEST_K);
    desc = good.copy();
    desc.n_streams = 5;
    desc.n_antennas = 8;
    desc.modulation[4] = MOD_QAM4096;
    desc.kbest_k = 0;
    try_commit(desc, 0, COMMIT_WIDE_MOD);

    // K and the rate are not checked for a depth-first policy
    desc = plain(4, 4, MOD_QAM16, 200, 4, 8);
    desc.kbest_k = 0;
    try_commit(desc, 0, COMMIT_OK);
    desc = good.copy();
    desc.kbest_k = 0;
    try_commit(desc, 0, COMMIT_PENDING);
    env.read(REG_STATUS, value);

    // Edges that pass, with a cap far below 2 N_s
    env.reset();
    env.program_labels();
    desc = good.copy();
    desc.kbest_k = 1;
    desc.cap = 1;
    desc.pool = 1;
    try_commit(desc, 0, COMMIT_OK);
    check(REG_KBEST, 1, "KBEST of the committed descriptor");
    env.reset();
    env.program_labels();
    desc = good.copy();
    desc.n_streams = 8;
    desc.n_antennas = 8;
    desc.modulation = '{MOD_QAM64, MOD_BPSK, MOD_QPSK, MOD_QAM16, MOD_QAM64, MOD_QAM64,
                        MOD_BPSK, MOD_QPSK};
    desc.soft_en = 1'b1;
    desc.latency_d = 65535;
    try_commit(desc, 'h7FFF, COMMIT_OK);
    env.read(REG_IRQ_STATUS, value);
  endtask
endclass

// ============================================================================
// Late vectors
// ============================================================================

// A gap in the input delays vectors past their K-best dispatch times, which
// erases them as late until the input catches up. A longer gap in a second
// symbol delays vectors past their slots. A third symbol is detected whole.
class test_kbest_late extends sit_kbest_test;
  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  task body();
    sit_desc     desc = kb_plain(2, 2, MOD_QPSK, KBEST_D_MIN, cadence_min(), 32);
    sit_symbol   sent[$];
    int unsigned epoch;
    int          shown;
    int          erased;
    int          missing;
    int          late_beats = 0;
    int          late_count;
    int          irq;

    env.write(REG_IRQ_ENABLE, 'h40);
    start_watch();
    switch_channel(desc, 1, 0);
    epoch = env.sb.epoch;
    for (int s = 0; s < 3; s++) begin
      sit_symbol sym;
      if (s > 0) env.wait_started(sent[s-1]);
      sym = env.build_symbol(desc);
      for (int n = 0; n < int'(desc.n_vec); n++)
        env.push_vector(sym, n, (s == 0 && n == 5) ? 300 : ((s == 1 && n == 3) ? 2500 : 0), n == 0);
      sent.push_back(sym);
    end
    env.drain();
    foreach (sent[s]) begin
      count_beats(epoch, sent[s], shown, erased, missing);
      $display("symbol %0d: %0d beats, %0d erased, %0d missing", s, shown, erased, missing);
      late_beats += erased - missing;
      if (s == 0 && (erased == 0 || missing != 0))
        env.sb.fail("no late erasure in the first symbol, or a missing beat");
      if (s == 1 && missing == 0) env.sb.fail("no missing beat in the second symbol");
      if (s == 2 && erased != 0) env.sb.fail("erased beats in the third symbol");
    end
    env.read(REG_COUNTER_0 + 4 * CNT_LATE_IDX, late_count);
    if (late_count < late_beats)
      env.sb.fail($sformatf("late counter %0d below the %0d late erasures shown", late_count,
                            late_beats));
    env.read(REG_IRQ_STATUS, irq);
    if (((irq >> 6) & 1) == 0 || env.apb_vif.irq !== 1'b1)
      env.sb.fail($sformatf("IRQ_STATUS 0x%08h without the late-dispatch source", irq));
  endtask
endclass

// ============================================================================
// Shape mismatch
// ============================================================================

// K-best descriptors that change the stream or antenna count without a new
// channel erase every vector of their symbols, and those of the bank's own
// shape detect again, in either policy
class test_kbest_shape extends sit_kbest_test;
  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  task body();
    sit_desc   base = kb_plain(6, 8, MOD_QAM16, KBEST_D_MIN, cadence_min(), 16, 12);
    sit_desc   more_streams = kb_plain(7, 8, MOD_QAM16, KBEST_D_MIN, cadence_min(), 16);
    sit_desc   fewer_antennas = kb_plain(6, 7, MOD_QAM16, KBEST_D_MIN + 40, cadence_min(), 16);
    sit_desc   narrow = kb_plain(4, 8, MOD_QAM16, KBEST_D_MIN, cadence_min(), 16, 3);
    sit_desc   depth_first = plain(6, 8, MOD_QAM16, 400, 8, 16);
    sit_desc   order[6];
    int        erased = 0;
    sit_symbol sym;
    order = '{more_streams, fewer_antennas, base, narrow, depth_first, base};

    switch_channel(base, 1, 0);
    sym = env.symbol(base, 0.0, 0, 1'b1);
    foreach (order[i]) begin
      bit match = (order[i].n_streams == base.n_streams) && (order[i].n_antennas == base.n_antennas);
      env.wait_started(sym);
      env.commit_ok(order[i], env.next_sym, 1'b0);
      $display("symbol %0d: %s", env.next_sym, order[i].describe());
      sym = env.symbol(order[i], 0.0, 0, match);
      if (!match) erased += int'(order[i].n_vec);
    end
    env.drain();
    expect_counter(CNT_CNR_IDX, erased);
    expect_counter(CNT_LATE_IDX, 0);
  endtask
endclass

// ============================================================================
// Reset in mid-traffic
// ============================================================================

// A reset while the lanes hold vectors, then an input beat and an APB read
// in the first cycle after it. No result of the lanes may appear later.
class test_kbest_reset_mid extends test_first_cycle;
  function new(sit_env test_env);
    super.new(test_env);
  endfunction

  task body();
    sit_desc   desc = plain(8, 8, MOD_QAM16, KBEST_D_MIN + 400, 16, 32);
    sit_symbol sym;
    desc.budget_policy = BUDGET_POLICY_KBEST;
    desc.kbest_k = 10;
    desc.soft_en = 1'b1;
    switch_channel(desc, 1, 0);
    for (int s = 0; s < 3; s++) sym = env.symbol(desc, 0.0, 1, 1'b1);
    env.wait_started(sym);
    env.cycles($urandom_range(1200, 700));

    first_cycle_accesses();
    env.drain(4000);

    env.program_labels();
    switch_channel(desc, 2, 0);
    for (int s = 0; s < 2; s++) sym = env.symbol(desc, 0.01, 1, 1'b0);
    env.drain();
  endtask
endclass

// ============================================================================
// Bit errors of 8x8 64-QAM
// ============================================================================

// The same channel and vectors run twice, under K-best with K = 16 and,
// after a reset, under the depth-first search with the budget registers at
// their reset values. The bits of both are scored against the sent bits
// and against the model's search without any stop on the same vectors.
// Erased beats count every bit as an error. The figures are printed
// without a limit. The test runs on the reduced build, because a K-best
// result depends on neither the lane count nor the engines. Its
// depth-first figure is that of two engines at C = 16, not of the default
// build.
class test_kbest_ber extends sit_kbest_test;
  int          symbol_count;
  real         snr_db;
  sit_symbol   sent      [$];
  int          pass;
  // Hard decisions by pass, symbol and vector, and the reference
  bit   [47:0] decided   [2][longint];
  bit          was_erased[2][longint];
  bit   [47:0] reference [longint];

  function new(sit_env test_env, int symbols, real snr);
    super.new(test_env);
    symbol_count = symbols;
    snr_db = snr;
  endfunction

  function void take_beat(bit [31:0] tuser, bit [383:0] tdata);
    int        sym = int'(tuser[15:0]);
    int        vec = int'(tuser[25:16]);
    longint    key = (longint'(sym) << 10) | vec;
    bit [47:0] bits = '0;
    bit [47:0] unstopped;
    if (sym >= sent.size()) return;
    for (int b = 0; b < 48; b++) bits[b] = tdata[8*b+7];
    decided[pass][key] = bits;
    was_erased[pass][key] = tuser[26];
    if (!reference.exists(key) && sit_model_reference_bits(sym, vec, unstopped) != 0)
      reference[key] = unstopped;
  endfunction

  task run_pass(sit_desc desc, sit_matrix matrices[$]);
    sit_symbol sym;
    env.commit_ok(desc, 0, 1'b1);
    env.upload(matrices);
    env.use_channel(matrices);
    for (int s = 0; s < symbol_count; s++) begin
      if (pass == 0) begin
        sym = env.symbol(desc, $sqrt(real'(desc.sigma2[0]) / 65536.0 / 2.0), 0, 1'b0);
        sent.push_back(sym);
      end else begin
        sym = replay(sent[s], desc);
      end
      while (env.src.queue.size() > 4 * int'(desc.n_vec)) env.cycles(64);
    end
    env.drain(400000);
  endtask

  task body();
    int        vectors = int'(env.cfg.NUM_SUBCARRIERS);
    sit_desc   kb = kb_plain(8, 8, MOD_QAM64, KBEST_D_MIN + 96, cadence_min(), vectors, 16);
    sit_desc   df;
    sit_matrix matrices[$];
    real       noise_power = real'(STREAMS) / 4.0 / $pow(10.0, snr_db / 10.0);
    int        cfg_reset;
    int        bits = 0;
    int        errors[2] = '{0, 0};
    int        reference_errors = 0;
    int        disagree[2] = '{0, 0};
    int        erased[2] = '{0, 0};
    int        unreferenced = 0;
    string     names[2] = '{"K-best K = 16", "depth-first, reset budget"};

    env.sb.max_errors = 1 << 30;
    void'($value$plusargs("BER_SYMBOLS=%d", symbol_count));
    kb.soft_en = 1'b1;
    kb.llr_scale = 1024;
    foreach (kb.sigma2[k]) kb.sigma2[k] = int'(noise_power * 65536.0 + 0.5);
    df = kb.copy();
    env.read(REG_CFG, cfg_reset);
    df.budget_policy = (cfg_reset >> 12) & 3;
    env.read(REG_CAP, df.cap);
    env.read(REG_POOL, df.pool);
    $display("ber: %0d symbols of %0d vectors, SNR %0.1f dB", symbol_count, vectors, snr_db);
    start_watch();

    sit_model_keep_reference(1);
    for (pass = 0; pass < 2; pass++) begin
      env.reset();
      env.program_labels();
      if (pass == 0) begin
        env.upload_streams = STREAMS;
        env.new_channel(vectors, 2, matrices);
      end
      $display("ber pass %0d: %s", pass, (pass == 0) ? kb.describe() : df.describe());
      run_pass((pass == 0) ? kb : df, matrices);
      dump_counters();
    end

    foreach (sent[s]) begin
      for (int n = 0; n < int'(sent[s].desc.n_vec); n++) begin
        longint    key = (longint'(s) << 10) | n;
        sit_vector vector = sent[s].vectors[n];
        if (!reference.exists(key)) begin
          unreferenced++;
          continue;
        end
        for (int p = 0; p < 2; p++) begin
          if (!decided[p].exists(key)) begin
            env.sb.fail($sformatf("pass %0d: symbol %0d vector %0d not shown", p, s, n));
            continue;
          end
          if (was_erased[p][key]) erased[p]++;
        end
        for (int b = 0; b < 48; b++) begin
          if (vector.tx_bit[b] < 0) continue;
          bits++;
          if (int'(reference[key][b]) != vector.tx_bit[b]) reference_errors++;
          for (int p = 0; p < 2; p++) begin
            bit wrong = !decided[p].exists(key) || was_erased[p][key] ||
                int'(decided[p][key][b]) != vector.tx_bit[b];
            if (wrong) errors[p]++;
            if (decided[p].exists(key) && !was_erased[p][key] &&
                decided[p][key][b] != reference[key][b])
              disagree[p]++;
          end
        end
      end
    end

    $display("ber (make test, kbest_ber_qam64_8x8): %0d bits; search without any stop %0d errors, BER %0.3e",
             bits, reference_errors, (bits == 0) ? 0.0 : real'(reference_errors) / real'(bits));
    for (int p = 0; p < 2; p++)
      $display(
          "ber (make test, kbest_ber_qam64_8x8): %s %0d errors, BER %0.3e, %0d erased beats, %0d bits differ from the search without any stop",
          names[p], errors[p], (bits == 0) ? 0.0 : real'(errors[p]) / real'(bits), erased[p],
          disagree[p]);
    if (bits == 0) env.sb.fail("no bit was scored");
    if (unreferenced != 0) env.sb.fail($sformatf("%0d vectors without a reference", unreferenced));
  endtask
endclass

// ============================================================================
// Random descriptors with the K-best policy
// ============================================================================

// The random test, with every other segment drawn as K-best with a random
// K, a cadence the lanes can take and a D above the lane latency
class test_random_kbest extends test_random;
  function new(sit_env test_env, int segment_count, int symbol_count, int kind, int vectors);
    super.new(test_env, segment_count, symbol_count, kind, vectors);
  endfunction

  function void redraw(sit_desc desc);
    int lanes = int'(env.cfg.NUM_LANES);
    int cadence = (KBEST_FRAME + lanes - 1) / lanes;
    if ($urandom_range(1, 0) == 0) return;
    desc.budget_policy = BUDGET_POLICY_KBEST;
    desc.kbest_k = $urandom_range(KBEST_RESET, 1);
    desc.cadence_c = $urandom_range(cadence + 10, cadence);
    desc.latency_d = $urandom_range(KBEST_D_MIN + 900, KBEST_D_MIN);
  endfunction
endclass

// ============================================================================
// Selection
// ============================================================================

function automatic sit_test sit_make_kbest_test(string name, sit_env env);
  case (name)
    "kbest_qam64_8x8": begin
      test_throughput t = new(env, name, 3, MOD_QAM64, KBEST_D_MIN, 6, 6400, BUDGET_POLICY_KBEST,
                              30.0, 1'b1);
      t.streams = STREAMS;
      return t;
    end
    "kbest_qam4096_4x4": begin
      test_throughput t = new(env, name, 2, MOD_QAM4096, 2000, 6, 6400, BUDGET_POLICY_KBEST,
                              40.0);
      return t;
    end
    "kbest_equiv_depth_first": begin
      test_kbest_equiv t = new(env);
      return t;
    end
    "kbest_k_values": begin
      test_kbest_k_values t = new(env);
      return t;
    end
    "kbest_k_change": begin
      test_kbest_k_change t = new(env);
      return t;
    end
    "kbest_mixed": begin
      test_kbest_mixed t = new(env);
      return t;
    end
    "kbest_near_singular": begin
      test_kbest_near_singular t = new(env);
      return t;
    end
    "kbest_ties": begin
      test_kbest_ties t = new(env);
      return t;
    end
    "kbest_mode_change": begin
      test_kbest_mode_change t = new(env);
      return t;
    end
    "kbest_two_modes": begin
      test_kbest_two_modes t = new(env);
      return t;
    end
    "kbest_bank_swap": begin
      test_kbest_bank_swap t = new(env);
      return t;
    end
    "kbest_commit_errors": begin
      test_kbest_commit_errors t = new(env);
      return t;
    end
    "kbest_late": begin
      test_kbest_late t = new(env);
      return t;
    end
    "kbest_shape": begin
      test_kbest_shape t = new(env);
      return t;
    end
    "kbest_reset_mid": begin
      test_kbest_reset_mid t = new(env);
      return t;
    end
    "kbest_ber_qam64_8x8": begin
      test_kbest_ber t = new(env, 16, 30.0);
      return t;
    end
    "random_kbest": begin
      test_random_kbest t;
      if (env.cfg.NUM_LANES > 1) t = new(env, 4, 2, 1, 128);
      else t = new(env, 8, 2, 1, 16);
      return t;
    end
    default: return null;
  endcase
endfunction
