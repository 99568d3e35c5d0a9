// ============================================================================
// sit_fv_reorder.sv : Formal wrapper for the reorder buffer
// ============================================================================

module sit_fv_reorder
  import sit_pkg::*;
#(
    parameter int unsigned ROB_DEPTH = 4,
    parameter int unsigned ROB_SLACK = 2,
    parameter bit          DROP_ENV  = 1'b0
) (
    input logic                       clk,
    input logic                       sym_valid,
    input logic          [       1:0] sym_n_extra,
    input logic          [       1:0] sym_cadence_extra,
    input logic          [       1:0] sym_lead_extra,
    input logic                       in_valid,
    input logic                       in_older,
    input logic          [NVEC_W-1:0] in_vector,
    input sit_llr_beat_t              in_any,
    input logic                       tready,
    input logic          [SLOT_W-1:0] watch_any
);

  // ==========================================================================
  // Reduced configuration
  // ==========================================================================

  localparam sit_cfg_t CFG = '{
      NUM_ENGINES: 1,
      NUM_CONTEXTS: 4,
      MAX_STREAMS: 4,
      MAX_ANTENNAS: 8,
      NUM_SUBCARRIERS: 64,
      QUEUE_DEPTH: 4,
      ROB_DEPTH: ROB_DEPTH,
      ROB_SLACK: ROB_SLACK,
      CHAN_FIFO_MATRICES: 2,
      DATA_FIFO_VECTORS: 8,
      NUM_LANES: 1
  };

  localparam int unsigned MAX_VECTORS = 3;
  localparam int unsigned MIN_LEAD = 12;
  localparam int unsigned LATE_LIMIT = 6;
  localparam int unsigned GATE_WINDOW = ROB_DEPTH - ROB_SLACK;

  logic              rst_n;
  logic [TIME_W-1:0] cycle_q;

  // One reset cycle from the initial value, then the counter runs from zero
  sit_fv_start u_start (
      .clk  (clk),
      .rst_n(rst_n)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) cycle_q <= '0;
    else cycle_q <= cycle_q + 1'b1;
  end

  // ==========================================================================
  // Symbol source
  // ==========================================================================

  // Symbols of 1 to 3 vectors, cadence 4 to 7, first slot 12 to 15 cycles
  // after the pulse, which is the shortest lead the reorder unit allows
  logic [NVEC_W-1:0] sym_n_vec;
  logic [   C_W-1:0] sym_cadence;
  logic [TIME_W-1:0] sym_t_first;

  // The drop task keeps the shortest cadence and lead, so that the port
  // fills and a drop comes within the depth
  assign sym_n_vec   = NVEC_W'(1) + NVEC_W'(sym_n_extra);
  assign sym_cadence = C_W'(C_MIN) + (DROP_ENV ? '0 : C_W'(sym_cadence_extra));
  assign sym_t_first = cycle_q + TIME_W'(MIN_LEAD) + (DROP_ENV ? '0 : TIME_W'(sym_lead_extra));

  // Last two admitted symbols, index 1 the newer
  logic          [       1:0]             live_q;
  logic          [       1:0][SLOT_W-1:0] base_q;
  logic          [       1:0][NVEC_W-1:0] count_q;
  logic          [       1:0][TIME_W-1:0] first_q;
  logic          [       1:0][   C_W-1:0] cadence_q;
  logic          [       1:0][TIME_W-1:0] last_q;
  logic          [       1:0]             passed_q;
  logic          [ SYM_W-1:0]             sym_next_q;
  logic          [SLOT_W-1:0]             base_next_q;
  logic          [TIME_W-1:0]             sym_t_last;
  sit_sym_info_t                          sym;

  always_comb begin
    sym_t_last = sym_t_first;
    for (int n = 1; n < MAX_VECTORS; n++) begin
      if (NVEC_W'(n) < sym_n_vec) sym_t_last = sym_t_last + TIME_W'(sym_cadence);
    end
    sym           = '0;
    sym.sym_idx   = sym_next_q;
    sym.slot_base = base_next_q;
    sym.n_vec     = sym_n_vec;
    sym.t_first   = sym_t_first;
    sym.cadence_c = sym_cadence;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live_q      <= '0;
      passed_q    <= '1;
      sym_next_q  <= '0;
      base_next_q <= '0;
    end else begin
      for (int k = 0; k < 2; k++) begin
        if (cycle_q == last_q[k]) passed_q[k] <= 1'b1;
      end
      if (sym_valid) begin
        live_q      <= {1'b1, live_q[1]};
        base_q      <= {base_next_q, base_q[1]};
        count_q     <= {sym_n_vec, count_q[1]};
        first_q     <= {sym_t_first, first_q[1]};
        cadence_q   <= {sym_cadence, cadence_q[1]};
        last_q      <= {sym_t_last, last_q[1]};
        passed_q    <= {1'b0, passed_q[1] || (cycle_q == last_q[1])};
        sym_next_q  <= sym_next_q + 1'b1;
        base_next_q <= base_next_q + SLOT_W'(sym_n_vec);
      end
    end
  end

  // Admission rules of the timing model, with short latencies
  logic [TIME_W-1:0] after_previous;

  assign after_previous = sym_t_first - (last_q[1] + TIME_W'(cadence_q[1]));

  always_comb begin
    if (rst_n && sym_valid) begin
      assume (sym_n_vec <= NVEC_W'(MAX_VECTORS));
      if (live_q[1] && !passed_q[1]) assume (!after_previous[TIME_W-1]);
      if (live_q[0]) assume (passed_q[0]);
    end
  end

  // ==========================================================================
  // Result source
  // ==========================================================================

  logic                       in_symbol;
  logic          [SLOT_W-1:0] in_slot;
  logic          [TIME_W-1:0] in_t_slot;
  sit_llr_beat_t              beat;
  logic          [SLOT_W-1:0] slot_ptr;

  // A result names a vector of one of the two newest symbols
  assign in_symbol = in_older ? 1'b0 : 1'b1;

  always_comb begin
    in_slot   = base_q[in_symbol] + SLOT_W'(in_vector);
    in_t_slot = first_q[in_symbol];
    for (int n = 1; n < MAX_VECTORS; n++) begin
      if (NVEC_W'(n) <= in_vector) in_t_slot = in_t_slot + TIME_W'(cadence_q[in_symbol]);
    end
    beat            = in_any;
    beat.llr[1:0]   = in_slot;
    beat.tag.slot   = in_slot;
    beat.tag.t_slot = in_t_slot;
  end

  logic [SLOT_W-1:0] gate_distance;
  assign gate_distance = in_slot - slot_ptr;

  always_comb begin
    if (rst_n && in_valid) begin
      assume (live_q[in_symbol]);
      assume (in_vector < count_q[in_symbol]);
      assume ($signed(gate_distance) < $signed(SLOT_W'(GATE_WINDOW)));
    end
  end

  // ==========================================================================
  // Unit under proof
  // ==========================================================================

  // Outputs that no property reads are left open
  /* verilator lint_off UNUSEDSIGNAL */
  logic                            in_ready;
  logic                            tvalid;
  logic             [M_DATA_W-1:0] tdata;
  logic             [M_USER_W-1:0] tuser;
  logic                            tlast;
  logic                            margin_valid;
  logic             [  TIME_W-1:0] margin;
  sit_events_t                     events;
  sit_m_user_body_t                user;

  /* verilator lint_on UNUSEDSIGNAL */

  sit_reorder #(
      .CFG (CFG),
      .in_t(sit_llr_beat_t)
  ) u_reorder (
      .clk           (clk),
      .rst_n         (rst_n),
      .cycle_i       (cycle_q),
      .sym_valid_i   (sym_valid),
      .sym_i         (sym),
      .in_valid_i    (in_valid),
      .in_ready_o    (in_ready),
      .in_i          (beat),
      .slot_ptr_o    (slot_ptr),
      .m_axis_tvalid (tvalid),
      .m_axis_tready (tready),
      .m_axis_tdata  (tdata),
      .m_axis_tuser  (tuser),
      .m_axis_tlast  (tlast),
      .margin_valid_o(margin_valid),
      .margin_o      (margin),
      .events_o      (events)
  );

  assign user = sit_m_user_body_t'(tuser[$bits(sit_m_user_body_t)-1:0]);

  // ==========================================================================
  // Watched slot
  // ==========================================================================

  // Any slot, chosen in the reset cycle and held
  logic [SLOT_W-1:0] watch_q;
  always_ff @(posedge clk) begin
    if (!rst_n) watch_q <= watch_any;
  end

  logic              watch_in;
  logic              watch_admit;
  logic              watch_known_q;
  logic [ SYM_W-1:0] watch_sym_q;
  logic [  SC_W-1:0] watch_vec_q;
  logic [TIME_W-1:0] watch_t_slot_q;
  logic              watch_last_q;
  logic              watch_written_q;
  logic              watch_seen_q;
  logic              watch_erasure_q;
  logic              watch_early_q;
  logic [SLOT_W-1:0] watch_offset;
  logic [TIME_W-1:0] watch_t_slot;

  assign watch_in     = in_valid && (in_slot == watch_q);
  assign watch_offset = watch_q - base_next_q;
  assign watch_admit  = sym_valid && (watch_offset < SLOT_W'(sym_n_vec));

  always_comb begin
    watch_t_slot = sym_t_first;
    for (int n = 1; n < MAX_VECTORS; n++) begin
      if (SLOT_W'(n) <= watch_offset) watch_t_slot = watch_t_slot + TIME_W'(sym_cadence);
    end
  end

  // One result per vector. The drop task offers the result of W only, so
  // that every other beat leaves as a missing beat.
  always_comb begin
    if (rst_n && watch_in) assume (!watch_seen_q);
    if (rst_n && in_valid && DROP_ENV) assume (in_slot == watch_q);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_known_q   <= 1'b0;
      watch_written_q <= 1'b0;
      watch_seen_q    <= 1'b0;
    end else begin
      if (watch_admit) begin
        watch_known_q  <= 1'b1;
        watch_sym_q    <= sym_next_q;
        watch_vec_q    <= SC_W'(watch_offset);
        watch_t_slot_q <= watch_t_slot;
        watch_last_q   <= (watch_offset == SLOT_W'(sym_n_vec - 1'b1));
      end
      if (watch_in) begin
        watch_seen_q    <= 1'b1;
        watch_written_q <= ($signed(in_t_slot - cycle_q) >= $signed(TIME_W'(LATE_LIMIT)));
        watch_erasure_q <= in_any.erasure;
        watch_early_q   <= in_any.early_stop;
      end
    end
  end

  // ==========================================================================
  // Egress tracking
  // ==========================================================================

  // Every LLR bit takes the same path, so the low slot bits and the top byte
  // stand for the whole beat and keep the other RAM bits out of the proof.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [SLOT_W+LLR_W-1:0] checked(input logic [M_DATA_W-1:0] data);
    return {data[M_DATA_W-1-:LLR_W], data[SLOT_W-1:0]};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic                held_q;
  logic                shown;
  logic                any_shown_q;
  logic [   SYM_W-1:0] prev_sym_q;
  logic [    SC_W-1:0] prev_vec_q;
  logic                prev_last_q;
  logic                ready_always_q;
  logic                watch_shown;
  logic                watch_done_q;
  logic                watch_after;
  logic                watch_passed_q;
  logic [         2:0] drops_q;
  logic [   SYM_W-1:0] skipped;
  logic [M_DATA_W-1:0] tdata_q;
  logic [M_USER_W-1:0] tuser_q;
  logic                tlast_q;

  assign shown = tvalid && !held_q;
  assign watch_shown = shown && watch_known_q && (user.sym_idx == watch_sym_q) &&
      (user.vec_idx == watch_vec_q);

  // A beat after W in slot order
  assign watch_after = watch_known_q && (($signed(
      user.sym_idx - watch_sym_q
  ) > 0) || ((user.sym_idx == watch_sym_q) && (user.vec_idx > watch_vec_q)));

  // Symbols left out between the previous beat and this one
  assign skipped = any_shown_q ? (user.sym_idx - prev_sym_q - SYM_W'(prev_last_q)) : user.sym_idx;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q         <= 1'b0;
      any_shown_q    <= 1'b0;
      ready_always_q <= 1'b1;
      watch_done_q   <= 1'b0;
      watch_passed_q <= 1'b0;
      drops_q        <= '0;
    end else begin
      held_q  <= tvalid && !tready;
      tdata_q <= tdata;
      tuser_q <= tuser;
      tlast_q <= tlast;
      if (!tready) ready_always_q <= 1'b0;
      if (shown) begin
        any_shown_q <= 1'b1;
        prev_sym_q  <= user.sym_idx;
        prev_vec_q  <= user.vec_idx;
        prev_last_q <= tlast;
      end
      if (watch_shown) watch_done_q <= 1'b1;
      if (shown && watch_after) watch_passed_q <= 1'b1;
      if (shown) drops_q <= '0;
      else if (events.drop && (drops_q != '1)) drops_q <= drops_q + 1'b1;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (rst_n) begin
      // Every symbol start is taken
      if (sym_valid) a_symbol_room : assert (u_reorder.symbol_ready);
      a_in_ready : assert (in_ready);

      // A shown beat stays, unchanged, until it transfers
      if (held_q) begin
        a_hold_valid : assert (tvalid);
        a_hold_data :
        assert ((checked(tdata) == checked(tdata_q)) && (tuser == tuser_q) && (tlast == tlast_q));
      end

      // Beats leave in slot order and skip only dropped symbols
      if (shown) begin
        if (user.prev_dropped) begin
          a_drop_restart : assert (user.vec_idx == '0);
          if (any_shown_q) a_drop_forward : assert ($signed(user.sym_idx - prev_sym_q) > 0);
        end else if (!any_shown_q) begin
          a_first_beat : assert ((user.sym_idx == '0) && (user.vec_idx == '0));
        end else if (prev_last_q) begin
          a_next_symbol : assert ((user.sym_idx == prev_sym_q + 1'b1) && (user.vec_idx == '0));
        end else begin
          a_next_vector :
          assert ((user.sym_idx == prev_sym_q) && (user.vec_idx == prev_vec_q + 1'b1));
        end
      end

      // Every drop takes exactly one whole symbol
      if (shown) a_drop_count : assert (skipped == SYM_W'(drops_q));

      // W is left out only with the rest of its symbol, by a drop
      if (shown && watch_after && !watch_done_q && !watch_passed_q) begin
        a_watch_skip :
        assert (user.prev_dropped && (user.vec_idx == '0) && (user.sym_idx != watch_sym_q));
      end

      // No other beat carries the result of W
      if (shown && !user.missing && (tdata[SLOT_W-1:0] == watch_q)) begin
        a_watch_foreign : assert (watch_shown);
      end

      // The watched slot leaves at most once, with its own result
      if (watch_shown) begin
        a_watch_once : assert (!watch_done_q && !watch_passed_q);
        a_watch_last : assert (tlast == watch_last_q);
        if (watch_written_q) begin
          a_watch_data : assert (!user.missing && (tdata[SLOT_W-1:0] == watch_q));
          a_watch_flags :
          assert ((user.erasure == watch_erasure_q) && (user.early_stop == watch_early_q));
        end else begin
          a_watch_missing : assert (user.missing && user.erasure && (tdata[SLOT_W-1:0] == '0));
        end
      end

      // With the port always ready, the watched beat is shown exactly at its slot
      if (ready_always_q && tready && watch_known_q) begin
        if (cycle_q == watch_t_slot_q) a_watch_on_time : assert (watch_shown);
        if (watch_shown) a_watch_not_early : assert (cycle_q == watch_t_slot_q);
      end
    end
  end

  // ==========================================================================
  // Reachability of the proved cases
  // ==========================================================================

  // Drops are covered in the drop task only, where they come soonest
  always_ff @(posedge clk) begin
    if (rst_n) begin
      c_watch_written : cover (watch_shown && watch_written_q && ready_always_q);
      c_watch_missing : cover (watch_shown && !watch_written_q);
      c_second_symbol : cover (shown && (user.sym_idx == 16'd1) && tlast && ready_always_q);
      if (DROP_ENV) begin
        c_drop_shown : cover (shown && user.prev_dropped);
        c_watch_after_drop : cover (watch_shown && watch_written_q && user.prev_dropped);
        c_watch_dropped : cover (shown && watch_after && !watch_done_q && !watch_passed_q);
      end
    end
  end

endmodule
