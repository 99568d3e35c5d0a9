// ============================================================================
// sit_tests_targets.svh : Measurements against the customer's targets
// ============================================================================

import "DPI-C" function void sit_model_search_ends(
  output int finished,
  output int deadline,
  output int budget,
  output int stopped_phase1,
  output int stopped_phase2
);

// ============================================================================
// Hard-decision accuracy against floating-point exhaustive ML
// ============================================================================

// Drives a generator case (+GEN_DIR) with every beat checked by the model,
// and counts the vectors whose hard decision, read back from the LLR signs
// through the label tables, equals the generator's float exhaustive ML.
// Erased and unmatched beats count as disagreements. In soft mode every LLR
// is also compared with the float max-log LLR of llr.txt.
class test_accuracy extends test_gen_file;
  string       target_name;
  real         target_percent;
  real         target_llr_percent;

  real         llr_ref[int][48];
  int unsigned unclipped;
  int unsigned in_lsb;
  int unsigned clipped;
  int unsigned clipped_wrong;

  int          case_of[int];
  int          expected_vectors;
  int unsigned shown;
  int unsigned compared;
  int unsigned agreed;
  int unsigned erased_beats;
  int unsigned early_beats;
  int unsigned unmatched;
  int unsigned early_differ;

  function new(sit_env test_env, string name, real percent, real llr_percent = 0.0);
    super.new(test_env);
    target_name = name;
    target_percent = percent;
    target_llr_percent = llr_percent;
  endfunction

  function void split(string line, ref string tokens[$]);
    string word = "";
    tokens.delete();
    for (int i = 0; i < line.len(); i++) begin
      byte c = line[i];
      if (c == " " || c == "\t" || c == "\n" || c == "\r") begin
        if (word.len() != 0) tokens.push_back(word);
        word = "";
      end else word = {word, string'(c)};
    end
    if (word.len() != 0) tokens.push_back(word);
  endfunction

  // Float max-log LLRs in LLR units, "sym vec | clip | L ..."
  function void read_llrs();
    int    fd = open_file("llr.txt");
    string line;
    string tokens[$];
    int    count = desc.bytes_per_stream() * int'(desc.n_streams);
    if (fd == 0) return;
    while ($fgets(
        line, fd
    )) begin
      real values[48];
      if (line.len() == 0 || line[0] == "#") continue;
      split(line, tokens);
      if (tokens.size() != 5 + count || tokens[2] != "|" || tokens[4] != "|") begin
        env.sb.fail($sformatf("unparsed line of llr.txt: %s", line));
        continue;
      end
      if (tokens[3].atoi() != int'(desc.llr_clip))
        env.sb.fail($sformatf("llr.txt clip %s, descriptor %0d", tokens[3], desc.llr_clip));
      foreach (values[b]) values[b] = (b < count) ? tokens[5+b].atoreal() : 0.0;
      llr_ref[(tokens[0].atoi()<<11)|tokens[1].atoi()] = values;
    end
    $fclose(fd);
  endfunction

  function void compare_llrs(int key, bit [383:0] tdata);
    real limit = real'(desc.llr_clip) - 1.0;
    int  per_stream = desc.bytes_per_stream();
    if (!llr_ref.exists(key)) return;
    for (int k = 0; k < int'(desc.n_streams); k++) begin
      int used = bits_i(desc.modulation[k]) + bits_q(desc.modulation[k]);
      for (int b = 0; b < used; b++) begin
        real reference = llr_ref[key][per_stream*k+b];
        real seen = real'(byte'(tdata[8*(per_stream*k+b)+:8]));
        if (reference > -limit && reference < limit) begin
          unclipped++;
          if (seen - reference <= 1.0 && reference - seen <= 1.0) in_lsb++;
        end else begin
          clipped++;
          if ((seen < 0.0) != (reference < 0.0)) clipped_wrong++;
        end
      end
    end
  endfunction

  function int gray_inverse(int label);
    int index = label;
    for (int shift = 1; shift < 8; shift <<= 1) index ^= index >> shift;
    return index;
  endfunction

  function int axis_index(bit [383:0] tdata, int first_bit, int bits);
    int label = 0;
    for (int b = 0; b < bits; b++) begin
      byte value = byte'(tdata[8*(first_bit+b)+:8]);
      if (value < 0) label |= 1 << b;
    end
    return gray_inverse(label);
  endfunction

  function void take_beat(bit [31:0] tuser, bit [383:0] tdata);
    int sym = int'(tuser[15:0]);
    int vec = int'(tuser[25:16]);
    int key;
    int per_stream = desc.bytes_per_stream();
    bit same = 1'b1;
    shown++;
    if (tuser[26]) begin
      erased_beats++;
      return;
    end
    if (tuser[28]) early_beats++;
    key = case_of.exists(sym) ? ((case_of[sym] << 11) | vec) : -1;
    if (key < 0 || !ml_index.exists(key)) begin
      unmatched++;
      return;
    end
    compared++;
    if (desc.soft_en) compare_llrs(key, tdata);
    for (int k = 0; k < int'(desc.n_streams); k++) begin
      int p_i = bits_i(desc.modulation[k]);
      int p_q = bits_q(desc.modulation[k]);
      int index_i = axis_index(tdata, per_stream * k, p_i);
      int index_q = (p_q == 0) ? 0 : axis_index(tdata, per_stream * k + p_i, p_q);
      if (index_i != ml_index[key][2*k] || index_q != ml_index[key][2*k+1]) same = 1'b0;
    end
    if (same) agreed++;
    else if (tuser[28]) early_differ++;
    if (!same && compared - agreed <= 20)
      $display(
          "accuracy: symbol %0d vector %0d differs from float ML%s",
          case_of[sym],
          vec,
          tuser[28] ? ", stopped at its deadline" : ""
      );
  endfunction

  task watch();
    forever begin
      @(posedge env.ctl.clk);
      if (env.ctl.live() && env.out_vif.tvalid && env.out_vif.tready)
        take_beat(env.out_vif.tuser, env.out_vif.tdata);
    end
  endtask

  // As the plain file test, but the sign check against ML is left to the
  // count here, so that a disagreement is measured instead of failing.
  task drive_counted();
    int                fd = open_file("beats.hex");
    string             line;
    bit        [S_USER_W-1:0] tuser;
    bit        [255:0] tdata;
    sit_symbol         current;
    if (fd == 0) return;
    while ($fgets(
        line, fd
    )) begin
      sit_beat beat;
      if (line.len() == 0 || line[0] == "#") continue;
      if ($sscanf(line, "%h %h", tuser, tdata) != 2) begin
        env.sb.fail($sformatf("unparsed line of beats.hex: %s", line));
        continue;
      end
      beat = new();
      beat.tuser = tuser;
      beat.tdata = tdata;
      beat.gap = $urandom_range(2, 0);
      if (!tuser[0] && tuser[1]) begin
        current = env.build_symbol(desc, 0.0, 1'b0);
        case_of[current.sym_idx] = symbols.size();
        symbols.push_back(current);
        beat.symbol = current;
      end
      while (env.src.queue.size() > 64) env.cycles(16);
      env.src.push(beat);
    end
    $fclose(fd);
  endtask

  task body();
    real percent;
    real llr_percent;
    int  deadline_stops;
    if (!$value$plusargs("GEN_DIR=%s", folder)) begin
      env.sb.fail("no +GEN_DIR given");
      return;
    end
    // Runs to the end so that the figure is printed even when beats differ
    // from the model; every difference still counts as an error.
    env.sb.max_errors = 1 << 30;
    read_descriptor();
    read_expected();
    if (desc.soft_en) read_llrs();
    expected_vectors = ml_index.num();
    program_registers();
    fork
      watch();
    join_none
    drive_counted();
    env.drain();

    percent = (expected_vectors == 0) ? 0.0 : 100.0 * real'(agreed) / real'(expected_vectors);
    $display(
        "accuracy (make test, %s): %0d vectors in %0d symbols, %0d shown, %0d compared, %0d erased, %0d early stop, %0d unmatched",
        target_name, expected_vectors, symbols.size(), shown, compared, erased_beats, early_beats,
        unmatched);
    $display(
        "accuracy (make test, %s): %0d of %0d hard decisions equal float exhaustive ML, %0.3f %%, target at least %0.1f %%",
        target_name, agreed, expected_vectors, percent, target_percent);
    $display(
        "accuracy (make test, %s): %0d of the %0d beats that differ were stopped at the deadline",
        target_name, early_differ, compared - agreed);
    if (expected_vectors == 0) env.sb.fail("no expected vector read");
    else if (shown != expected_vectors)
      env.sb.fail($sformatf("%0d beats shown for %0d vectors", shown, expected_vectors));
    if (percent < target_percent)
      env.sb.fail($sformatf(
                  "hard decisions agree on %0.3f %%, below %0.1f %%", percent, target_percent));
    if (!desc.soft_en) return;

    // Soft figures, valid only when no search was cut short
    env.read(REG_COUNTER_0 + 4 * CNT_DEADLINE_IDX, deadline_stops);
    llr_percent = (unclipped == 0) ? 0.0 : 100.0 * real'(in_lsb) / real'(unclipped);
    $display(
        "accuracy (make test, %s): %0d searches stopped at their deadline (counter), %0d early-stop beats",
        target_name, deadline_stops, early_beats);
    $display(
        "accuracy (make test, %s): %0d of %0d unclipped LLRs within 1 LSB of float max-log, %0.3f %%, target at least %0.1f %%",
        target_name, in_lsb, unclipped, llr_percent, target_llr_percent);
    $display(
        "accuracy (make test, %s): %0d clipped LLRs, %0d with the sign of the float max-log LLR",
        target_name, clipped, clipped - clipped_wrong);
    if (llr_ref.num() != expected_vectors)
      env.sb.fail($sformatf("%0d LLR lines for %0d vectors", llr_ref.num(), expected_vectors));
    if (deadline_stops != 0 || early_beats != 0)
      env.sb.fail("searches were stopped early, the LLR figure does not hold for an unlimited search");
    if (llr_percent < target_llr_percent)
      env.sb.fail($sformatf(
                  "LLRs within 1 LSB on %0.3f %% of unclipped bits, below %0.1f %%",
                  llr_percent,
                  target_llr_percent
                  ));
    if (clipped_wrong != 0)
      env.sb.fail($sformatf("%0d clipped LLRs with the wrong sign", clipped_wrong));
  endtask
endclass

// ============================================================================
// Hard-mode throughput, symbols offered at a fixed period
// ============================================================================

// Symbols of N vectors start every PERIOD cycles on a random Rayleigh channel
// (entries CN(0, 0.25), so four unit-energy streams give unit power per
// antenna). Every vector must leave with a detection result in its slot,
// and every beat exactly at T0 + D + nC.
class test_throughput extends sit_test;
  string       target_name;
  bit          soft_output;
  int          symbol_count;
  int          modulation;
  int          cadence;
  int          latency;
  int          period;
  int          budget;
  real         snr_db;
  // Stream count, and whether the budget registers keep their reset values
  int          streams = 4;
  bit          reset_budget;

  int unsigned beats         [       $];
  int unsigned finished      [       $];
  int unsigned early         [       $];
  int unsigned erased        [       $];
  int unsigned missing       [       $];
  int unsigned first_show    [       $];
  int unsigned last_show     [       $];
  int          index_of[int];
  sit_symbol   sent          [       $];
  int          counters      [COUNTERS];

  function new(sit_env test_env, string name, int symbols, int modulation_code, int d, int c,
               int offer_period, int budget_policy, real snr, bit soft_mode = 1'b0);
    super.new(test_env);
    soft_output = soft_mode;
    target_name = name;
    symbol_count = symbols;
    modulation = modulation_code;
    latency = d;
    cadence = c;
    period = offer_period;
    budget = budget_policy;
    snr_db = snr;
  endfunction

  function void take_beat(int unsigned cycle, bit [31:0] tuser);
    int sym = int'(tuser[15:0]);
    int s;
    if (!index_of.exists(sym)) return;
    s = index_of[sym];
    if (beats[s] == 0) first_show[s] = cycle;
    last_show[s] = cycle;
    beats[s]++;
    if (tuser[27]) missing[s]++;
    if (tuser[26]) erased[s]++;
    else if (tuser[28]) early[s]++;
    else finished[s]++;
  endfunction

  // LLRs of every beat that transfers, for a test that scores them
  virtual function void take_data(bit [31:0] tuser, bit [383:0] tdata);
  endfunction

  task watch();
    forever begin
      @(posedge env.ctl.clk);
      if (env.ctl.live() && env.out_vif.tvalid && env.out_vif.tready) begin
        take_beat(env.ctl.cycle, env.out_vif.tuser);
        take_data(env.out_vif.tuser, env.out_vif.tdata);
      end
    end
  endtask

  task body();
    int      vectors = int'(env.cfg.NUM_SUBCARRIERS);
    sit_desc desc = plain(streams, streams, modulation, latency, cadence, vectors);
    real     noise_power;
    real     noise;
    int      total_finished = 0;
    int      total_early = 0;
    int      total_erased = 0;
    int      total_missing = 0;
    int      total_beats = 0;
    int      worst_period = 0;
    int      model_finished;
    int      model_deadline;
    int      model_budget;
    int      stopped_phase1;
    int      stopped_phase2;

    // Runs to the end so that the figure is printed even when beats differ
    // from the model; every difference still counts as an error.
    env.sb.max_errors = 1 << 30;

    // Probe overrides, for runs outside the list
    void'($value$plusargs("TP_BUDGET=%d", budget));
    void'($value$plusargs("TP_LATENCY=%d", latency));
    void'($value$plusargs("TP_MOD=%d", modulation));
    desc.latency_d = latency;
    foreach (desc.modulation[k]) desc.modulation[k] = modulation;
    desc.budget_policy = budget;
    desc.soft_en = soft_output;
    if (reset_budget) begin
      int cfg_reset;
      int cap_reset;
      int pool_reset;
      env.read(REG_CFG, cfg_reset);
      env.read(REG_CAP, cap_reset);
      env.read(REG_POOL, pool_reset);
      desc.budget_policy = (cfg_reset >> 12) & 3;
      desc.cap = cap_reset;
      desc.pool = pool_reset;
    end
    void'($value$plusargs("TP_CAP=%d", desc.cap));
    void'($value$plusargs("TP_SNR=%f", snr_db));
    // Entries CN(0, 0.25) give a received power of N_s / 4 per antenna
    noise_power = real'(streams) / 4.0 / $pow(10.0, snr_db / 10.0);
    noise = $sqrt(noise_power / 2.0);
    foreach (desc.sigma2[k]) desc.sigma2[k] = int'(noise_power * 65536.0 + 0.5);
    $display("throughput: %s, %0d symbols offered every %0d cycles, SNR %0.1f dB", desc.describe(),
             symbol_count, period, snr_db);

    switch_channel(desc, 2, 0);
    fork
      watch();
    join_none
    for (int s = 0; s < symbol_count; s++) begin
      sit_symbol sym;
      int        gap = 0;

      // A beat queued after the rising edge of cycle c transfers in cycle
      // c + 1 + gap, so the start is placed exactly one period after the
      // previous one.
      if (s > 0) begin
        env.wait_started(sent[s-1]);
        env.wait_source_idle();
        @(posedge env.ctl.clk);
        gap = int'(sent[s-1].t0 + period - env.ctl.cycle) - 1;
        if (gap < 0) gap = 0;
      end
      sym = env.symbol(desc, noise, 0, 1'b0, gap);
      index_of[sym.sym_idx] = s;
      sent.push_back(sym);
      beats.push_back(0);
      finished.push_back(0);
      early.push_back(0);
      erased.push_back(0);
      missing.push_back(0);
      first_show.push_back(0);
      last_show.push_back(0);
    end
    env.drain();
    for (int i = 0; i < COUNTERS; i++) env.read(REG_COUNTER_0 + 4 * i, counters[i]);

    // Per symbol
    foreach (sent[s]) begin
      int start_gap = (s == 0) ? 0 : int'(sent[s].t0 - sent[s-1].t0);
      if (start_gap > worst_period) worst_period = start_gap;
      $display(
          "throughput: symbol %0d started %0d cycles after the previous, %0d beats from cycle %0d to %0d, %0d finished, %0d early stop, %0d erased, %0d missing",
          s, start_gap, beats[s], first_show[s], last_show[s], finished[s], early[s], erased[s],
          missing[s]);
      total_beats += beats[s];
      total_finished += finished[s];
      total_early += early[s];
      total_erased += erased[s];
      total_missing += missing[s];
      if (beats[s] != vectors)
        env.sb.fail($sformatf("symbol %0d: %0d of %0d beats shown", s, beats[s], vectors));
      if (s > 0 && start_gap != period)
        env.sb.fail(
            $sformatf(
            "symbol %0d started %0d cycles after the previous, offered at %0d", s, start_gap, period
            ));
    end

    $display(
        "throughput (make test, %s mode, %s): %0d vectors per %0d-cycle symbol period, %0d symbols, %0d vectors: %0d finished, %0d early stop at the deadline, %0d erased (%0d missing)",
        soft_output ? "soft" : "hard", target_name, vectors, worst_period, symbol_count, total_beats,
        total_finished, total_early,
        total_erased, total_missing);
    $display(
        "throughput (make test, %s mode, %s): counters late_dispatch=%0d deadline=%0d budget=%0d no_leaf=%0d late_result=%0d missing=%0d min_margin=%0d",
        soft_output ? "soft" : "hard", target_name, counters[CNT_LATE_IDX], counters[CNT_DEADLINE_IDX],
        counters[CNT_BUDGET_IDX],
        counters[CNT_NO_LEAF_IDX], counters[CNT_LATE_RES_IDX], counters[CNT_MISSING_IDX],
        counters[CNT_MARGIN_IDX]);

    sit_model_search_ends(model_finished, model_deadline, model_budget, stopped_phase1,
                          stopped_phase2);
    $display(
        "throughput (make test, %s mode, %s): block searches %0d finished, %0d stopped (counters deadline=%0d budget=%0d); model searches %0d finished, %0d deadline stops, %0d budget stops, %0d stopped in phase 1, %0d in phase 2",
        soft_output ? "soft" : "hard", target_name, total_finished, total_early,
        counters[CNT_DEADLINE_IDX], counters[CNT_BUDGET_IDX], model_finished, model_deadline,
        model_budget, stopped_phase1, stopped_phase2);

    if (total_erased != 0 || total_missing != 0)
      env.sb.fail($sformatf("%0d vectors erased, %0d missing", total_erased, total_missing));
    if (counters[CNT_LATE_IDX] != 0 || counters[CNT_NO_LEAF_IDX] != 0 ||
        counters[CNT_LATE_RES_IDX] != 0 || counters[CNT_MISSING_IDX] != 0)
      env.sb.fail("a vector was late, missing or stopped with no leaf");

    // Timing of every beat, measured by the scoreboard with the sink ready
    $display(
        "throughput (make test, %s mode, %s): %0d of %0d beats timed, D deviation %0d to %0d, C deviation %0d to %0d cycles",
        soft_output ? "soft" : "hard", target_name, env.sb.timing_beats, total_beats, env.sb.d_dev_min,
        env.sb.d_dev_max, env.sb.c_dev_min, env.sb.c_dev_max);
    if (env.sb.timing_beats != total_beats)
      env.sb.fail($sformatf("%0d of %0d beats timed", env.sb.timing_beats, total_beats));
    if (env.sb.d_dev_min != 0 || env.sb.d_dev_max != 0 || env.sb.c_dev_min != 0 ||
        env.sb.c_dev_max != 0)
      env.sb.fail("D or C varied");
  endtask
endclass
