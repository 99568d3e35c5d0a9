// ============================================================================
// sit_tb_scoreboard.svh : Port monitor, model calls and output checks
// ============================================================================

class sit_scoreboard;
  virtual sit_tb_ctl_if   ctl;
  virtual sit_apb_if      apb;
  virtual sit_axis_in_if  src;
  virtual sit_axis_out_if snk;
  sit_sink                sink;
  sit_coverage            coverage;

  sit_symbol              symbols[longint];
  int unsigned            epoch;
  int                     errors;
  int                     max_errors        = 20;
  bit                     verbose;

  // APB access in flight
  bit                     apb_open;
  int unsigned            apb_setup;
  bit                     apb_is_write;
  int                     apb_addr;
  int                     exp_slverr;
  int                     exp_rdata;

  // Output stream state
  bit                     showing;
  bit                     have_last;
  int                     last_sym;
  int                     last_vec;
  bit                     last_tlast;

  // Statistics
  int unsigned            beats;
  int unsigned            erased;
  int unsigned            missing;
  int unsigned            early;
  int unsigned            dropped_marks;
  int unsigned            tx_checked;
  int unsigned            llr_checked;
  int unsigned            soft_beats;
  int unsigned            llr_bits;
  int unsigned            soft_llr_bits;
  int unsigned            sign_checked;
  int unsigned            llr_ones;
  int unsigned            unknown_symbol;
  int unsigned            in_beats;
  int unsigned            holds;
  int unsigned            apb_accesses;
  int unsigned            timing_beats;
  int                     d_dev_min;
  int                     d_dev_max;
  int                     c_dev_min;
  int                     c_dev_max;
  int unsigned            prev_show;
  int                     prev_show_vec;
  int                     prev_show_sym;

  function new(virtual sit_tb_ctl_if ctl_vif, virtual sit_apb_if apb_vif,
               virtual sit_axis_in_if in_vif, virtual sit_axis_out_if out_vif,
               sit_sink sink_handle, int lane_count = 1);
    ctl = ctl_vif;
    apb = apb_vif;
    src = in_vif;
    snk = out_vif;
    sink = sink_handle;
    coverage = new(lane_count);
    prev_show_sym = -1;
  endfunction

  // ==========================================================================
  // Bookkeeping
  // ==========================================================================

  function void fail(string message);
    errors++;
    $display("[%0t] ERROR cycle %0d: %s", $time, ctl.cycle, message);
    if (errors >= max_errors) begin
      $display("[%0t] too many errors, stopping", $time);
      $error("scoreboard error limit reached");
      $finish;
    end
  endfunction

  function longint key(int unsigned at_epoch, int sym);
    return (longint'(at_epoch) << 16) | longint'(sym & 'hFFFF);
  endfunction

  function void add_symbol(sit_symbol symbol);
    symbol.epoch = epoch;
    symbols[key(epoch, symbol.sym_idx)] = symbol;
  endfunction

  function void on_reset();
    epoch++;
    epoch_in_beats = 0;
    epoch_apb = 0;
    apb_open = 1'b0;
    showing = 1'b0;
    have_last = 1'b0;
    prev_show_sym = -1;
    coverage.on_reset();
  endfunction

  // ==========================================================================
  // Cycle loop
  // ==========================================================================


  // First input transfer and first APB setup after the last reset
  int unsigned epoch_in_beats;
  int unsigned epoch_apb;
  int unsigned first_in_cycle;
  int unsigned first_apb_cycle;

  // Called by the monitor in every cycle of reset
  function void on_reset_cycle();
    apb_open = 1'b0;
    showing  = 1'b0;
  endfunction

  function void sample (int unsigned cycle);
    sample_apb(cycle);
    sample_input(cycle);
    sample_output(cycle);
  endfunction

  // ==========================================================================
  // APB against the model
  // ==========================================================================

  // The model is told of an access in its setup cycle, before any other
  // call of that cycle, and predicts the response.
  function void sample_apb(int unsigned cycle);
    if (apb.psel && !apb.penable) begin
      if (apb_open) fail("APB setup while an access is open");
      apb_open  = 1'b1;
      apb_setup = cycle;
      if (epoch_apb == 0) first_apb_cycle = cycle;
      epoch_apb++;
      apb_is_write = apb.pwrite;
      apb_addr = int'(apb.paddr);
      apb_accesses++;
      coverage.apb_setup(apb.pwrite, int'(apb.paddr), int'(apb.pwdata), int'(apb.pstrb));
      if (apb.pwrite) begin
        exp_slverr =
            sit_model_apb_write(int'(cycle), int'(apb.paddr), int'(apb.pwdata), int'(apb.pstrb));
      end else begin
        exp_slverr = sit_model_apb_read(int'(cycle), int'(apb.paddr), exp_rdata);
      end
    end else if (apb.psel && apb.penable && apb.pready) begin
      int unsigned took;
      int unsigned expected_took;
      if (!apb_open) begin
        fail("APB completion without a setup cycle");
        return;
      end
      apb_open = 1'b0;
      coverage.apb_done(apb.pslverr, int'(apb.prdata));
      took = cycle - apb_setup;

      // A commit's outcome is final only after its second check in s + 2
      expected_took = int'(sit_model_apb_response(int'(cycle), exp_slverr));
      if (took != expected_took)
        fail($sformatf(
             "APB %s 0x%03h completed %0d cycles after setup, expected %0d",
             apb_is_write ? "write" : "read",
             apb_addr,
             took,
             expected_took
             ));
      if (int'(apb.pslverr) != exp_slverr)
        fail($sformatf(
             "APB %s 0x%03h pslverr %0d, model %0d",
             apb_is_write ? "write" : "read",
             apb_addr,
             apb.pslverr,
             exp_slverr
             ));
      if (!apb_is_write && int'(apb.prdata) != exp_rdata)
        fail($sformatf(
             "APB read 0x%03h data 0x%08h, model 0x%08h (%s)",
             apb_addr,
             apb.prdata,
             exp_rdata,
             sit_model_note()
             ));
    end
  endfunction

  // ==========================================================================
  // Input stream against the model
  // ==========================================================================

  function void sample_input(int unsigned cycle);
    if (src.tvalid && !src.tuser[0] && src.tuser[1]) begin
      int ok = sit_model_admit_cycle_ok(int'(cycle), int'(src.tuser));
      if (!src.tready) holds++;
      if ((ok != 0) != (src.tready == 1'b1))
        fail($sformatf(
             "symbol start index %0d: tready %0d, admission rules say %0d (%s)",
             src.tuser[15:6],
             src.tready,
             ok,
             sit_model_note()
             ));
    end
    if (src.tvalid && src.tready) begin
      if (epoch_in_beats == 0) first_in_cycle = cycle;
      epoch_in_beats++;
      in_beats++;
      if (verbose)
        $display(
            "[%0t] in cycle %0d tuser 0x%04h (%s)",
            $time,
            cycle,
            src.tuser,
            src.tuser[0] ? "channel" : (src.tuser[1] ? "sos" : "data")
        );
      sit_model_in_beat(int'(cycle), src.tdata, int'(src.tuser));
      coverage.sample_input(src.tuser);
    end
  endfunction

  // ==========================================================================
  // Output stream against the model and the rules
  // ==========================================================================

  function void sample_output(int unsigned cycle);
    sit_model_out_cycle(int'(cycle), int'(snk.tvalid), int'(snk.tready));
    if (snk.tvalid && !showing) begin
      new_beat(cycle);
      coverage.sample_beat(snk.tuser, snk.tlast, !snk.tready);
    end
    showing = snk.tvalid && !snk.tready;
  endfunction

  function void new_beat(int unsigned cycle);
    bit        [383:0] exp_data;
    int                exp_user;
    int                exp_last;
    int                exp_show;
    int                sym;
    int                vec;
    bit                erasure_flag;
    bit                missing_flag;
    bit                early_flag;
    bit                dropped_flag;
    sit_symbol         symbol;
    bit                predicted;

    beats++;
    sym = int'(snk.tuser[15:0]);
    vec = int'(snk.tuser[25:16]);
    erasure_flag = snk.tuser[26];
    missing_flag = snk.tuser[27];
    early_flag = snk.tuser[28];
    dropped_flag = snk.tuser[29];
    if (erasure_flag) erased++;
    if (missing_flag) missing++;
    if (early_flag) early++;
    if (dropped_flag) dropped_marks++;
    if (verbose)
      $display(
          "[%0t] out cycle %0d sym %0d vec %0d user 0x%08h last %0d",
          $time,
          cycle,
          sym,
          vec,
          snk.tuser,
          snk.tlast
      );

    // Model prediction
    predicted = sit_model_out_pop(exp_data, exp_user, exp_last, exp_show) != 0;
    if (!predicted) begin
      fail($sformatf("beat sym %0d vec %0d shown, model predicts none", sym, vec));
    end else begin
      if (exp_show != int'(cycle))
        fail($sformatf(
             "beat sym %0d vec %0d first shown in cycle %0d, model %0d", sym, vec, cycle, exp_show
             ));
      if (exp_user != int'(snk.tuser))
        fail($sformatf(
             "beat sym %0d vec %0d tuser 0x%08h, model 0x%08h", sym, vec, snk.tuser, exp_user));
      if (exp_last != int'(snk.tlast))
        fail($sformatf("beat sym %0d vec %0d tlast %0d, model %0d", sym, vec, snk.tlast, exp_last));
      if (exp_data != snk.tdata)
        fail($sformatf(
             "beat sym %0d vec %0d LLRs differ\n  seen  %h\n  model %h",
             sym,
             vec,
             snk.tdata,
             exp_data
             ));
    end

    // One beat per slot, in order, so never duplicated
    if (have_last) begin
      if (sym == last_sym) begin
        if (vec != last_vec + 1)
          fail($sformatf("beat sym %0d vec %0d follows vec %0d", sym, vec, last_vec));
        if (last_tlast) fail($sformatf("beat sym %0d vec %0d follows tlast", sym, vec));
      end else begin
        int step = (sym - last_sym) & 'hFFFF;
        if (step == 0 || step >= 'h8000)
          fail($sformatf("symbol %0d shown after symbol %0d", sym, last_sym));
        if ((step != 1 || !last_tlast) && !dropped_flag)
          fail($sformatf(
               "symbol %0d follows symbol %0d vec %0d without prev_dropped", sym, last_sym, last_vec
               ));
        if (vec != 0) fail($sformatf("symbol %0d starts at vec %0d", sym, vec));
      end
    end
    have_last  = 1'b1;
    last_sym   = sym;
    last_vec   = vec;
    last_tlast = snk.tlast;

    // Flags and LLR range
    if (missing_flag && !erasure_flag)
      fail($sformatf("missing beat sym %0d vec %0d not erased", sym, vec));
    if (erasure_flag && snk.tdata != '0)
      fail($sformatf("erased beat sym %0d vec %0d has LLRs", sym, vec));

    symbol = symbols.exists(key(epoch, sym)) ? symbols[key(epoch, sym)] : null;
    if (symbol == null) begin
      unknown_symbol++;
      return;
    end
    symbol.beats_seen++;
    if (symbol.beats_seen == 1) coverage.sample_symbol(symbol.desc);
    coverage.sample_output(symbol.desc, sym, erasure_flag);
    if (symbol.desc.budget_policy == BUDGET_POLICY_KBEST)
      coverage.sample_kbest_beat(symbol.desc, sym, erasure_flag, missing_flag, symbol.started,
                                 symbol.t0 + symbol.desc.latency_d + vec * symbol.desc.cadence_c
                                 - L_TAIL - KBEST_LATENCY);
    if (int'(snk.tlast) != int'(vec == int'(symbol.desc.n_vec) - 1))
      fail($sformatf(
           "beat sym %0d vec %0d tlast %0d with N = %0d", sym, vec, snk.tlast, symbol.desc.n_vec));
    if (vec >= int'(symbol.desc.n_vec))
      fail($sformatf("beat sym %0d vec %0d beyond N = %0d", sym, vec, symbol.desc.n_vec));
    if (symbol.expect_valid && erasure_flag)
      fail($sformatf(
           "beat sym %0d vec %0d erased (missing %0d), every beat must be valid",
           sym,
           vec,
           missing_flag
           ));
    if (!erasure_flag) check_llrs(symbol, vec, early_flag, predicted, exp_data);
    check_timing(symbol, vec, cycle);
  endfunction

  // Every used bit: nonzero, within the clip, exactly the clip where the
  // magnitude is not soft, and signed as the model's ML label bit
  function void check_llrs(sit_symbol symbol, int vec, bit early_flag, bit predicted,
                           bit [383:0] model_data);
    sit_desc desc = symbol.desc;
    bit      full_clip = !desc.soft_en || (early_flag && !desc.early_keep);
    int      per_stream = desc.bytes_per_stream();
    llr_checked++;
    if (desc.soft_en) soft_beats++;
    for (int k = 0; k < 48 / per_stream; k++) begin
      int used = (k < int'(desc.n_streams)) ? bits_i(
          desc.modulation[k]
      ) + bits_q(
          desc.modulation[k]
      ) : 0;
      for (int b = 0; b < per_stream; b++) begin
        int  byte_idx = per_stream * k + b;
        byte value = byte'(snk.tdata[8*byte_idx+:8]);
        byte model_value = byte'(model_data[8*byte_idx+:8]);
        int  magnitude = (value < 0) ? -int'(value) : int'(value);
        if (b >= used) begin
          if (value != 0)
            fail(
                $sformatf(
                "sym %0d vec %0d unused LLR byte %0d is %0d", symbol.sym_idx, vec, byte_idx, value
                ));
          continue;
        end
        llr_bits++;
        if (desc.soft_en) soft_llr_bits++;
        if (magnitude == 1) llr_ones++;
        if (value == 0 || magnitude > int'(desc.llr_clip))
          fail($sformatf(
               "sym %0d vec %0d LLR byte %0d is %0d, clip %0d",
               symbol.sym_idx,
               vec,
               byte_idx,
               value,
               desc.llr_clip
               ));
        else if (full_clip && magnitude != int'(desc.llr_clip))
          fail($sformatf(
               "sym %0d vec %0d %s LLR byte %0d is %0d, not +-%0d",
               symbol.sym_idx,
               vec,
               desc.soft_en ? "early-stop" : "hard",
               byte_idx,
               value,
               desc.llr_clip
               ));
        if (predicted) begin
          sign_checked++;
          if (model_value == 0)
            fail($sformatf(
                 "sym %0d vec %0d model LLR byte %0d is zero", symbol.sym_idx, vec, byte_idx));
          else if ((value < 0) != (model_value < 0))
            fail($sformatf(
                 "sym %0d vec %0d LLR byte %0d is %0d, the ML label bit is %0d",
                 symbol.sym_idx,
                 vec,
                 byte_idx,
                 value,
                 model_value < 0
                 ));
        end
      end
    end

    // Sign against the bits the vector was built from
    if (symbol.check_tx && !early_flag && vec < symbol.vectors.size()) begin
      sit_vector vector = symbol.vectors[vec];
      tx_checked++;
      for (int b = 0; b < 48; b++) begin
        byte value = byte'(snk.tdata[8*b+:8]);
        if (vector.tx_bit[b] >= 0 && int'(value < 0) != vector.tx_bit[b])
          fail($sformatf(
               "sym %0d vec %0d LLR byte %0d is %0d, sent bit %0d",
               symbol.sym_idx,
               vec,
               b,
               value,
               vector.tx_bit[b]
               ));
      end
    end
  endfunction

  // With the sink always ready every beat is shown exactly at its slot
  function void check_timing(sit_symbol symbol, int vec, int unsigned cycle);
    int d_dev;
    int c_dev;
    if (sink.ever_stalled || !symbol.started || dropped_marks != 0) return;
    d_dev = int'(cycle - symbol.t0 - symbol.desc.latency_d - vec * symbol.desc.cadence_c);
    if (timing_beats == 0) begin
      d_dev_min = d_dev;
      d_dev_max = d_dev;
    end
    if (d_dev < d_dev_min) d_dev_min = d_dev;
    if (d_dev > d_dev_max) d_dev_max = d_dev;
    if (prev_show_sym == symbol.sym_idx && prev_show_vec == vec - 1) begin
      c_dev = int'(cycle - prev_show) - int'(symbol.desc.cadence_c);
      if (c_dev < c_dev_min) c_dev_min = c_dev;
      if (c_dev > c_dev_max) c_dev_max = c_dev;
    end
    timing_beats++;
    if (d_dev != 0)
      fail($sformatf(
           "beat sym %0d vec %0d shown %0d cycles off T0 + D + nC", symbol.sym_idx, vec, d_dev));
    prev_show = cycle;
    prev_show_vec = vec;
    prev_show_sym = symbol.sym_idx;
  endfunction

  // ==========================================================================
  // Report
  // ==========================================================================

  // Every symbol of the current reset epoch must have been admitted and
  // shown whole, unless the output dropped beats. A symbol dropped whole
  // with nothing shown after it leaves no prev_dropped mark, so the model's
  // drop count is consulted as well.
  function void check_complete();
    foreach (symbols[k]) begin
      sit_symbol symbol = symbols[k];
      if (symbol.epoch != epoch) continue;
      if (!symbol.started) fail($sformatf("symbol %0d never admitted", symbol.sym_idx));
      else if (symbol.beats_seen != int'(symbol.desc.n_vec) && dropped_marks == 0 &&
               sit_model_counter(
              CNT_DROP_IDX
          ) == 0)
        fail($sformatf(
             "symbol %0d: %0d of %0d beats shown",
             symbol.sym_idx,
             symbol.beats_seen,
             symbol.desc.n_vec
             ));
    end
  endfunction

  // Latest slot of the admitted symbols of this epoch, relative to now
  function int cycles_to_last_slot(int unsigned now);
    int latest = -1000000;
    foreach (symbols[k]) begin
      sit_symbol symbol = symbols[k];
      if (symbol.epoch != epoch || !symbol.started) continue;
      if (int'(symbol.t_last() - now) > latest) latest = int'(symbol.t_last() - now);
    end
    return latest;
  endfunction

  function void report(string test_name);
    int vectors;
    int ml_checked;
    int passes;
    sit_model_stats(vectors, ml_checked, passes);
    $display("scoreboard: %0d input beats, %0d APB accesses, %0d hold cycles", in_beats,
             apb_accesses, holds);
    $display(
        "scoreboard: %0d output beats (%0d erased, %0d missing, %0d early stop, %0d prev_dropped)",
        beats, erased, missing, early, dropped_marks);
    $display(
        "scoreboard: %0d beats range-checked, %0d sign-checked against sent bits, %0d of unknown symbols",
        llr_checked, tx_checked, unknown_symbol);
    $display(
        "scoreboard: %0d LLRs of used bits range-checked (%0d in %0d soft beats), %0d sign-checked against the model's ML label bits, %0d of magnitude 1",
        llr_bits, soft_llr_bits, soft_beats, sign_checked, llr_ones);
    $display("model: %0d vectors searched, %0d compared to exhaustive ML (%0d differ), %0d passes",
             vectors, ml_checked, sit_model_ml_mismatches(), passes);
    if (sit_model_assumed() != 0)
      $display(
          "model: %0d predictions rest on assumed latencies and are unchecked", sit_model_assumed()
      );
    if (timing_beats != 0)
      $display(
          "timing (make test, %s): %0d beats, D deviation %0d to %0d, C deviation %0d to %0d cycles",
          test_name,
          timing_beats,
          d_dev_min,
          d_dev_max,
          c_dev_min,
          c_dev_max
      );
    else $display("timing (make test, %s): no beat measured with the sink always ready", test_name);
  endfunction
endclass
