// ============================================================================
// sit_tb_env.svh : Bench environment and stimulus helpers
// ============================================================================

class sit_env;
  sit_cfg_t               cfg;
  virtual sit_tb_ctl_if   ctl;
  virtual sit_apb_if      apb_vif;
  virtual sit_axis_in_if  in_vif;
  virtual sit_axis_out_if out_vif;

  sit_apb_driver          apb;
  sit_source              src;
  sit_sink                sink;
  sit_scoreboard          sb;
  sit_monitor             monitor;

  // Index the next admitted symbol takes, as the bench counts it
  int                     next_sym;
  // Stream count of the last accepted commit, which sets the column count
  // of the next upload
  int                     upload_streams = 1;
  sit_matrix              channel[int];

  function new(sit_cfg_t build_cfg, virtual sit_tb_ctl_if ctl_vif, virtual sit_apb_if apb_if_h,
               virtual sit_axis_in_if in_if_h, virtual sit_axis_out_if out_if_h);
    cfg = build_cfg;
    ctl = ctl_vif;
    apb_vif = apb_if_h;
    in_vif = in_if_h;
    out_vif = out_if_h;
    apb = new(apb_vif, ctl);
    src = new(in_vif, ctl);
    sink = new(out_vif, ctl);
    sb = new(ctl, apb_vif, in_vif, out_vif, sink, int'(cfg.NUM_LANES));
    monitor = new(ctl, apb_vif, in_vif, out_vif, sb);
    sit_model_init(int'(cfg.NUM_ENGINES), int'(cfg.NUM_SUBCARRIERS), int'(cfg.QUEUE_DEPTH),
                   int'(cfg.ROB_DEPTH), int'(cfg.ROB_SLACK));
    sit_model_set_lanes(int'(cfg.NUM_LANES));
  endfunction

  task start();
    apb.idle();
    fork
      src.run();
      sink.run();
      monitor.run();
    join_none
  endtask

  // ==========================================================================
  // Reset and time
  // ==========================================================================

  // Asserted at a falling edge, released at a falling edge; returns in the
  // first cycle after the synchronized release (cycle 0)
  task reset(int unsigned low_cycles = 4);
    @(negedge ctl.clk);
    ctl.rst_n = 1'b0;
    src.flush();
    sit_model_reset();
    sb.on_reset();
    next_sym = 0;
    upload_streams = 1;
    repeat (low_cycles) @(negedge ctl.clk);
    ctl.rst_n = 1'b1;
    while (!ctl.released) @(negedge ctl.clk);
  endtask

  // Reset at an arbitrary point inside a cycle
  task reset_async(int unsigned low_cycles = 3);
    #(0.3);
    ctl.rst_n = 1'b0;
    src.flush();
    sit_model_reset();
    sb.on_reset();
    next_sym = 0;
    upload_streams = 1;
    repeat (low_cycles) @(negedge ctl.clk);
    #(0.2);
    ctl.rst_n = 1'b1;
    while (!ctl.released) @(negedge ctl.clk);
  endtask

  task cycles(int unsigned count);
    repeat (count) @(posedge ctl.clk);
  endtask

  task wait_source_idle(int unsigned limit = 200000);
    int unsigned waited = 0;
    while (src.busy()) begin
      @(posedge ctl.clk);
      waited++;
      if (waited > limit) begin
        sb.fail($sformatf("input stream stuck, %0d beats not taken", src.queue.size() + 1));
        return;
      end
    end
  endtask

  // Runs until the model expects no further beat and the port is quiet
  task drain(int unsigned limit = 100000);
    int unsigned waited = 0;
    int unsigned quiet = 0;
    wait_source_idle(limit);
    while (quiet < 64) begin
      @(posedge ctl.clk);
      waited++;
      if (sit_model_pending() == 0 && !out_vif.tvalid && sb.cycles_to_last_slot(ctl.cycle) < 0)
        quiet++;
      else quiet = 0;
      if (waited > limit) begin
        sb.fail($sformatf("%0d expected beats never shown", sit_model_pending()));
        return;
      end
    end
  endtask

  // ==========================================================================
  // Registers
  // ==========================================================================

  task write(int addr, int data, int strb = 'hF);
    bit slverr;
    apb.write(addr, data, slverr, strb);
  endtask

  task read(int addr, output int data);
    bit slverr;
    apb.read(addr, data, slverr);
  endtask

  task program_labels();
    bit [LABEL_BITS-1:0] table_bits = '0;
    for (int p = 1; p <= 6; p++) begin
      for (int i = 0; i < (1 << p); i++) begin
        for (int b = 0; b < p; b++) table_bits[label_offset_of(p)+p*i+b] = (gray(i) >> b) & 1;
      end
    end
    for (int w = 0; w < LABEL_WORDS; w++) begin
      bit [31:0] word = '0;
      for (int b = 0; b < 32; b++) if (32 * w + b < LABEL_BITS) word[b] = table_bits[32*w+b];
      write(REG_LABEL_I_0 + 4 * w, int'(word));
      write(REG_LABEL_Q_0 + 4 * w, int'(word));
    end
  endtask

  // The registers of streams 4 to 7 are written only for a wide
  // descriptor, so that a narrow one takes exactly the 1.0 accesses
  task program_shadow(sit_desc desc);
    int mod_word = 0;
    int mod_hi_word = 0;
    for (int k = 0; k < 4; k++) begin
      mod_word |= (desc.modulation[k] & 7) << (4 * k);
      mod_hi_word |= (desc.modulation[4+k] & 7) << (4 * k);
    end
    write(REG_CFG,
          (desc.n_streams & 'hF) | ((desc.n_antennas & 'hF) << 4) | (int'(desc.mmse_en) << 8)
          | (int'(desc.soft_en) << 9) | (int'(desc.early_keep) << 10)
          | ((desc.budget_policy & 3) << 12));
    write(REG_MOD, mod_word);
    for (int k = 0; k < 4; k++) write(REG_SIGMA2_0 + 4 * k, desc.sigma2[k] & 'hFFFFF);
    if (desc.n_streams > NARROW_STREAMS) begin
      write(REG_MOD_HI, mod_hi_word);
      for (int k = 0; k < 4; k++) write(REG_SIGMA2_4 + 4 * k, desc.sigma2[4+k] & 'hFFFFF);
    end
    write(REG_LLR, (desc.llr_scale & 'hFFFF) | ((desc.llr_clip & 'h7F) << 16));
    write(REG_LATENCY, desc.latency_d & 'hFFFF);
    write(REG_CADENCE, (desc.cadence_c & 'hFF) | ((desc.n_vec & 'h7FF) << 16));
    write(REG_CAP, desc.cap & 'hFFFF);
    write(REG_POOL, desc.pool & 'hFFFFFF);
    // KBEST is written only where it matters, so that the accesses of a
    // depth-first descriptor stay those of release 2.0
    if (desc.budget_policy == BUDGET_POLICY_KBEST || desc.kbest_k != KBEST_RESET)
      write(REG_KBEST, desc.kbest_k);
  endtask

  // Returns the observed PSLVERR of the commit write
  task commit(sit_desc desc, int apply_idx, bit new_channel, output bit slverr,
              input bit write_shadow = 1'b1);
    if (write_shadow) program_shadow(desc);
    apb.write(REG_COMMIT, (apply_idx & 'hFFFF) | (int'(new_channel) << 16), slverr);
    if (!slverr) upload_streams = int'(desc.n_streams);
  endtask

  task commit_ok(sit_desc desc, int apply_idx, bit new_channel);
    bit slverr;
    commit(desc, apply_idx, new_channel, slverr);
    if (slverr) sb.fail($sformatf("commit for symbol %0d refused: %s", apply_idx, desc.describe()));
  endtask

  // ==========================================================================
  // Stream stimulus
  // ==========================================================================

  function sit_beat column_beat(sit_matrix matrix, int column, bit first, bit last,
                                int unsigned gap);
    sit_beat beat = new();
    beat.tdata = matrix.column(column);
    beat.tuser = '0;
    beat.tuser[0] = 1'b1;
    beat.tuser[1] = 1'($urandom);
    beat.tuser[2] = first;
    beat.tuser[3] = last;
    beat.tuser[5:4] = 2'(column);
    beat.tuser[15:6] = 10'(matrix.subcarrier);
    beat.tuser[TU_COL_HI] = 1'(column >> 2);
    // Markers only count on column 0
    if (column != 0) beat.tuser[3:2] = 2'($urandom);
    beat.gap = gap;
    return beat;
  endfunction

  // One upload of the listed matrices, in order, with the column count of
  // the last accepted commit unless one is given
  function void upload(sit_matrix matrices[$], int unsigned max_gap = 0, int columns = 0);
    if (columns == 0) columns = (upload_streams > NARROW_STREAMS) ? STREAMS : NARROW_STREAMS;
    foreach (matrices[m]) begin
      for (int j = 0; j < columns; j++) begin
        src.push(column_beat(
                 matrices[m],
                 j,
                 m == 0,
                 m == matrices.size() - 1,
                 (max_gap == 0) ? 0 : $urandom_range(
                     max_gap, 0)
                 ));
      end
    end
  endfunction

  function sit_matrix make_matrix(int subcarrier, int kind, int columns = NARROW_STREAMS);
    sit_matrix matrix = new();
    matrix.subcarrier = subcarrier;
    case (kind)
      0: matrix.set_identity(4096, columns);
      1: matrix.set_dominant(columns);
      default: matrix.set_random(0.5, columns);
    endcase
    return matrix;
  endfunction

  // A channel for subcarriers 0 to count-1 of the given kind, kept for
  // building the vectors of later symbols. Its column count follows the
  // last accepted commit.
  function void new_channel(int count, int kind, ref sit_matrix matrices[$]);
    int columns = (upload_streams > NARROW_STREAMS) ? STREAMS : NARROW_STREAMS;
    matrices.delete();
    for (int sc = 0; sc < count; sc++) matrices.push_back(make_matrix(sc, kind, columns));
  endfunction

  function void use_channel(sit_matrix matrices[$]);
    channel.delete();
    foreach (matrices[m]) channel[matrices[m].subcarrier] = matrices[m];
  endfunction

  // Builds a symbol on the current channel without queueing it
  function sit_symbol build_symbol(sit_desc desc, real noise = 0.0, bit check_tx = 1'b0,
                                   bit known = 1'b1);
    sit_symbol sym = new(next_sym, desc);
    next_sym = (next_sym + 1) & 'hFFFF;
    sym.check_tx = check_tx;
    if (known) sb.add_symbol(sym);
    for (int n = 0; n < int'(desc.n_vec); n++) begin
      sit_vector vector = new();
      sit_matrix h = channel.exists(n) ? channel[n] : make_matrix(n, 0);
      vector.index = n;
      vector.build(h, desc, noise, 1'b1);
      sym.vectors.push_back(vector);
    end
    return sym;
  endfunction

  // Queues the beat of vector n of a symbol, with any index in TUSER
  function void push_vector(sit_symbol sym, int n, int unsigned gap = 0, bit sos = 1'b0,
                            int index = -1);
    sit_beat beat = new();
    beat.tdata = sym.vectors[n].tdata;
    beat.tuser = '0;
    beat.tuser[1] = sos;
    beat.tuser[5:2] = 4'($urandom);
    beat.tuser[15:6] = 10'((index < 0) ? n : index);
    beat.symbol = sym;
    beat.vec_idx = n;
    beat.gap = gap;
    src.push(beat);
  endfunction

  // Builds a symbol and queues every vector in order, except those from
  // skip_from to skip_to. Gaps are drawn per beat from 0 to max_gap.
  function sit_symbol symbol(sit_desc desc, real noise = 0.0, int unsigned max_gap = 0,
                             bit check_tx = 1'b0, int unsigned first_gap = 0, int skip_from = -1,
                             int skip_to = -1);
    sit_symbol sym = build_symbol(desc, noise, check_tx);
    for (int n = 0; n < int'(desc.n_vec); n++) begin
      if (n >= skip_from && n <= skip_to && n != 0) continue;
      push_vector(sym, n, (n == 0) ? first_gap : ((max_gap == 0) ? 0 : $urandom_range(max_gap, 0)),
                  n == 0);
    end
    return sym;
  endfunction

  // A raw data beat, for framing cases
  function void data_beat(int index, bit sos, int unsigned gap = 0);
    sit_beat beat = new();
    beat.tdata = {8{$urandom}};
    beat.tuser = '0;
    beat.tuser[1] = sos;
    beat.tuser[15:6] = 10'(index);
    beat.gap = gap;
    src.push(beat);
  endfunction

  task wait_started(sit_symbol sym, int unsigned limit = 100000);
    int unsigned waited = 0;
    while (!sym.started) begin
      @(posedge ctl.clk);
      waited++;
      if (waited > limit) begin
        sb.fail($sformatf("symbol %0d never admitted", sym.sym_idx));
        return;
      end
    end
  endtask

  // ==========================================================================
  // Counters and final report
  // ==========================================================================

  task read_counters();
    int value;
    for (int i = 0; i < COUNTERS; i++) read(REG_COUNTER_0 + 4 * i, value);
  endtask

  function int finish(string test_name);
    sb.check_complete();
    sb.report(test_name);
    if (sit_model_pending() != 0)
      sb.fail($sformatf("%0d expected beats never shown", sit_model_pending()));
    return sb.errors;
  endfunction
endclass
