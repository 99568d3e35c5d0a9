// ============================================================================
// sit_fv_ingress.sv : Formal wrapper for symbol admission and flips
// ============================================================================

module sit_fv_ingress
  import sit_pkg::*;
#(
    parameter int unsigned CYCLE_W = 8,
    parameter bit          CHANNEL = 1'b0,
    parameter bit          KBEST   = 1'b0
) (
    input logic                           clk,
    input logic                           s_valid,
    input logic            [S_DATA_W-1:0] s_data,
    input logic            [S_USER_W-1:0] s_user_any,
    input sit_pending_t                   pending,
    input sit_commit_t                    commit,
    input sit_qrd_params_t                qrd_params,
    input sit_shape_t                     active_shape,
    input sit_bank_e                      target_state,
    input logic                           active_complete,
    input logic                           chan_wr_busy,
    input logic                           qrd_busy,
    input logic                           chan_ready,
    input logic                           vec_ready
);

  // ==========================================================================
  // Reduced configuration
  // ==========================================================================

  localparam sit_cfg_t CFG = '{
      NUM_ENGINES: 2,
      NUM_CONTEXTS: 4,
      MAX_STREAMS: 4,
      MAX_ANTENNAS: 8,
      NUM_SUBCARRIERS: 64,
      QUEUE_DEPTH: 64,
      ROB_DEPTH: 64,
      ROB_SLACK: 16,
      CHAN_FIFO_MATRICES: 2,
      DATA_FIFO_VECTORS: 4,
      NUM_LANES: 1
  };

  localparam int unsigned HOLD_DEPTH = CFG.DATA_FIFO_VECTORS;
  localparam int unsigned HOLD_W = $clog2(HOLD_DEPTH + 1);
  // With K-best descriptors a window plus the lane latency must fit, so
  // that no margin of the order rule wraps in the reduced counter
  localparam int unsigned SPAN_LIMIT = 2 ** (CYCLE_W - 1) - 1 - (KBEST ? L_KB : 0);
  localparam int unsigned WIDE_W = NVEC_W + C_W + 1;

  logic rst_n;

  // One reset cycle from the initial value, then free running
  sit_fv_start u_start (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // ==========================================================================
  // Unit under proof
  // ==========================================================================

  sit_s_user_t s_user;
  logic        active_q;

  // Only data beats in the admission proof
  always_comb begin
    s_user = sit_s_user_t'(s_user_any);
    if (!CHANNEL) s_user.channel = 1'b0;
  end

  // Outputs that no property reads are left open
  /* verilator lint_off UNUSEDSIGNAL */
  logic                       s_ready;
  logic          [TIME_W-1:0] cycle;
  logic          [ SYM_W-1:0] cur_sym;
  logic                       apply;
  logic                       apply_slot;
  logic                       upload_start;
  sit_shape_t                 upload_shape;
  logic                       flip;
  logic                       vec_inc_valid;
  logic                       vec_inc_bank;
  logic                       chan_valid;
  sit_chan_req_t              chan;
  logic                       vec_valid;
  sit_vec_req_t               vec;
  logic                       sym_valid;
  sit_sym_info_t              sym;
  sit_events_t                events;
  /* verilator lint_on UNUSEDSIGNAL */

  sit_ingress #(
      .CFG    (CFG),
      .chan_t (sit_chan_req_t),
      .vec_t  (sit_vec_req_t),
      .CYCLE_W(CYCLE_W)
  ) u_ingress (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axis_tvalid    (s_valid),
      .s_axis_tready    (s_ready),
      .s_axis_tdata     (s_data),
      .s_axis_tuser     (S_USER_W'(s_user)),
      .cycle_o          (cycle),
      .cur_sym_o        (cur_sym),
      .pending_i        (pending),
      .commit_i         (commit),
      .qrd_params_i     (qrd_params),
      .apply_o          (apply),
      .apply_slot_o     (apply_slot),
      .upload_start_o   (upload_start),
      .upload_shape_o   (upload_shape),
      .active_shape_i   (active_shape),
      .target_bank_i    (!active_q),
      .target_state_i   (target_state),
      .flip_o           (flip),
      .active_bank_i    (active_q),
      .active_complete_i(active_complete),
      .chan_wr_busy_i   (chan_wr_busy),
      .qrd_busy_i       (qrd_busy),
      .vec_inc_valid_o  (vec_inc_valid),
      .vec_inc_bank_o   (vec_inc_bank),
      .chan_valid_o     (chan_valid),
      .chan_ready_i     (chan_ready),
      .chan_o           (chan),
      .vec_valid_o      (vec_valid),
      .vec_ready_i      (vec_ready),
      .vec_o            (vec),
      .sym_valid_o      (sym_valid),
      .sym_o            (sym),
      .events_o         (events)
  );

  // Active bank as the channel memory keeps it: bank 1 after reset
  always_ff @(posedge clk) begin
    if (!rst_n) active_q <= 1'b1;
    else if (flip) active_q <= !active_q;
  end

  // ==========================================================================
  // Reference admission rules
  // ==========================================================================

  logic               offered_start;
  logic               admitted;
  logic               rules_hold;
  logic               idle_q;
  logic [CYCLE_W-1:0] first_q;
  logic [        1:0] stale_q;

  sit_fv_ingress_ref #(
      .CYCLE_W   (CYCLE_W),
      .HOLD_DEPTH(HOLD_DEPTH)
  ) u_ref (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_valid      (s_valid),
      .s_ready      (s_ready),
      .s_user       (S_USER_W'(s_user)),
      .pending      (pending),
      .commit       (commit),
      .path_idle    (u_ingress.chan_idle),
      .vector_in    (events.vector_in),
      .vector_out   (vec_valid && vec_ready),
      .flip         (flip),
      .upload_start (upload_start),
      .active_bank  (active_q),
      .offered_start(offered_start),
      .admitted     (admitted),
      .rules_hold   (rules_hold),
      .idle_q       (idle_q),
      .first_q      (first_q),
      .stale_q      (stale_q)
  );

  // Reference state, named for the lemmas
  logic         [CYCLE_W-1:0] ref_cycle;
  sit_pending_t               pend_q1;
  logic                       admit_q1;
  logic                       admit_q2;
  logic                       same_before;
  logic         [ HOLD_W-1:0] held_q;
  logic         [  SYM_W-1:0] sym_q;
  logic                       applied_q;
  logic         [    D_W-1:0] d_q;
  logic         [    C_W-1:0] c_q;
  logic         [ NVEC_W-1:0] n_q;
  logic         [CYCLE_W-1:0] last1_q;
  logic         [CYCLE_W-1:0] last2_q;
  logic         [    C_W-1:0] cad1_q;
  logic                       live1_q;
  logic                       live2_q;
  logic         [CYCLE_W-1:0] gap;
  logic                       rule_spacing;
  logic                       rule_stable;
  logic                       rule_ready;
  logic                       rule_room;

  assign ref_cycle    = u_ref.cycle_q;
  assign pend_q1      = u_ref.pend_q1;
  assign admit_q1     = u_ref.admit_q1;
  assign admit_q2     = u_ref.admit_q2;
  assign same_before  = u_ref.same_before;
  assign held_q       = u_ref.held_q;
  assign sym_q        = u_ref.sym_q;
  assign applied_q    = u_ref.applied_q;
  assign d_q          = u_ref.d_q;
  assign c_q          = u_ref.c_q;
  assign n_q          = u_ref.n_q;
  assign last1_q      = u_ref.last1_q;
  assign last2_q      = u_ref.last2_q;
  assign cad1_q       = u_ref.cad1_q;
  assign live1_q      = u_ref.live1_q;
  assign live2_q      = u_ref.live2_q;
  assign gap          = u_ref.gap;
  assign rule_spacing = u_ref.rule_spacing;
  assign rule_stable  = u_ref.rule_stable;
  assign rule_ready   = u_ref.rule_ready;
  assign rule_room    = u_ref.rule_room;

  // ==========================================================================
  // Environment
  // ==========================================================================

  // Every window fits in half the reduced counter range
  logic [WIDE_W-1:0] span_any;

  assign span_any = WIDE_W'(pending.latency_d)
      + WIDE_W'(pending.n_vec) * WIDE_W'(pending.cadence_c);

  always_comb begin
    if (rst_n && !KBEST) assume (!pending.kbest);
    if (rst_n && pending.pending) begin
      assume (pending.n_vec != '0);
      assume (span_any <= WIDE_W'(SPAN_LIMIT));
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // Upload on a bank that drains since a flip, until a new upload starts there
  logic [        1:0] stale_seen_q;
  logic [CYCLE_W-1:0] since_last1;

  assign since_last1 = ref_cycle - last1_q;

  always_ff @(posedge clk) begin
    if (!rst_n) stale_seen_q <= '0;
    else if (flip) stale_seen_q[active_q] <= 1'b1;
  end

  // Columns sent on: 0 to C-1 of every matrix in order, C taken from the
  // stream count that the matrix carries, and end tokens between matrices
  logic [2:0] expect_col_q;
  logic [2:0] sent_last;

  function automatic logic [2:0] last_of(input logic [STREAM_W-1:0] streams);
    return (streams > STREAM_W'(NARROW_STREAMS)) ? 3'd7 : 3'd3;
  endfunction

  assign sent_last = last_of(chan.params.n_streams);

  always_ff @(posedge clk) begin
    if (!rst_n) expect_col_q <= '0;
    else if (chan_valid && chan_ready && !chan.end_only) begin
      expect_col_q <= (chan.col_idx == sent_last) ? '0 : chan.col_idx + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (!CHANNEL) begin
        // Admission equals the rules of the specification in every cycle
        if (offered_start) a_admit_rules : assert (s_ready == rules_hold);
        if (sym_valid) a_t_first : assert (sym.t_first == TIME_W'(first_q));
      end else begin
        // A flip finds the channel path empty, and nothing of an upload on
        // the bank that then drains is sent on afterwards
        if (flip) a_flip_idle : assert (idle_q && !chan_valid);
        if (chan_valid) a_no_stale : assert (!stale_q[chan.bank]);
        if (chan_valid) begin
          a_column_order :
          assert (chan.end_only ? (expect_col_q == '0)
                                : ((chan.col_idx == expect_col_q) && (chan.col_idx <= sent_last)));
        end
      end
    end
  end

  // ==========================================================================
  // Lemmas for the induction
  // ==========================================================================

  // The unit's own state is named here only to make the proof inductive. Each
  // lemma is proved with the properties.
  localparam int unsigned WIN_W = (CYCLE_W < 24) ? CYCLE_W : 24;
  localparam int unsigned MATRICES = CFG.CHAN_FIFO_MATRICES;

  logic               path_idle_q;
  logic               c_due;
  logic               c_any;
  logic               c_flip;
  logic [    D_W-1:0] c_d;
  logic [    C_W-1:0] c_c;
  logic [ NVEC_W-1:0] c_n;
  logic [CYCLE_W-1:0] c_gap;
  logic               c_rules;
  logic [CYCLE_W-1:0] to_last1;
  logic [CYCLE_W-1:0] to_last2;
  logic [CYCLE_W-1:0] loaded_last;
  logic [ WIDE_W-1:0] span_stored;
  logic               c_kbest;
  logic [STREAM_W-1:0] c_streams;
  logic [  WIN_W-1:0] c_margin;
  logic [CYCLE_W-1:0] c_order_gap;

  // Lead of the latest dispatch time before the stop deadline
  function automatic logic [CYCLE_W-1:0] lead_of(input logic kbest,
                                                 input logic [STREAM_W-1:0] streams);
    return kbest ? CYCLE_W'(L_KB) : CYCLE_W'(16 + 8 * streams);
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) path_idle_q <= 1'b1;
    else path_idle_q <= u_ingress.chan_idle;
  end

  assign c_due = pend_q1.pending
      && (!applied_q || (SYM_W'(sym_q - pend_q1.apply_idx) < SYM_W'(2 ** (SYM_W - 1))));
  assign c_any = c_due || applied_q;
  assign c_flip = c_due && pend_q1.new_channel;
  assign c_d = c_due ? pend_q1.latency_d : d_q;
  assign c_c = c_due ? pend_q1.cadence_c : c_q;
  assign c_n = c_due ? pend_q1.n_vec : n_q;
  assign c_gap = ref_cycle + CYCLE_W'(c_d) - last1_q - CYCLE_W'(cad1_q);
  assign c_kbest = c_due ? pend_q1.kbest : u_ref.kb1_q;
  assign c_streams = c_due ? pend_q1.shape.n_streams : u_ref.streams_q;
  assign c_margin = c_due ? WIN_W'(pend_q1.latency_d) + WIN_W'(lead_of(u_ref.kb1_q, u_ref.streams_q))
      - WIN_W'(lead_of(pend_q1.kbest, pend_q1.shape.n_streams)) : WIN_W'(d_q);
  assign c_order_gap = ref_cycle + CYCLE_W'(c_d) - lead_of(c_kbest, c_streams)
      - (last1_q - u_ref.lead1_q + CYCLE_W'(cad1_q));
  assign c_rules = !admit_q1 && !admit_q2 && same_before && u_ref.ready_q
      && (held_q < HOLD_W'(HOLD_DEPTH))
      && (!c_any || ((!live1_q || !c_gap[CYCLE_W-1]) && !live2_q && (!c_flip || path_idle_q)
      && (!live1_q || !(c_kbest || u_ref.kb1_q) || !c_order_gap[CYCLE_W-1])));
  assign to_last1 = last1_q - ref_cycle;
  assign to_last2 = last2_q - ref_cycle;
  assign loaded_last = ref_cycle - 1'b1 + CYCLE_W'(d_q) + CYCLE_W'(WIDE_W'(n_q - 1'b1) * WIDE_W'(c_q));
  assign span_stored = WIDE_W'(d_q) + WIDE_W'(n_q) * WIDE_W'(c_q);

  always_ff @(posedge clk) begin
    if (rst_n) begin
      l_cycle : assert (u_ingress.cycle == ref_cycle);
      l_sym : assert (u_ingress.cur_sym == sym_q);
      l_applied : assert (u_ingress.none_applied == !applied_q);
      l_cur :
      assert ((u_ingress.cur_d == d_q) && (u_ingress.cur_c == c_q) && (u_ingress.cur_n == n_q));
      l_stored : assert (!applied_q || ((n_q != '0) && (span_stored <= WIDE_W'(SPAN_LIMIT))));
      l_pending : assert (u_ingress.pending_q == pend_q1);
      l_recent : assert ((u_ingress.recent == admit_q1) && (u_ingress.window_load == admit_q1));
      l_hold : assert (u_ingress.hold_count == held_q);
      l_room : assert (u_ingress.hold_room == (held_q < HOLD_W'(HOLD_DEPTH)));
      l_cand :
      assert ((u_ingress.cand_due == c_due) && (u_ingress.cand_any == c_any)
                       && (u_ingress.cand_flip == c_flip) && (u_ingress.cand_d == c_d)
                       && (u_ingress.cand_c == c_c) && (u_ingress.cand_n == c_n));
      l_admit : assert (u_ingress.admit == c_rules);
      if (!KBEST) begin
        l_no_kbest :
        assert (!u_ingress.cur_kbest && !u_ingress.cand_kbest && !u_ingress.cand_order
                && !u_ref.kb1_q);
      end else begin
        l_kbest : assert (u_ingress.cur_kbest == u_ref.kb1_q);
        if (!applied_q) l_unapplied : assert (!live1_q && !live2_q && !u_ref.kb1_q);
        l_streams : assert (u_ingress.cur_shape.n_streams == u_ref.streams_q);
        if (applied_q) l_lead : assert (u_ref.lead1_q == lead_of(u_ref.kb1_q, u_ref.streams_q));
        l_cand_kbest :
        assert ((u_ingress.cand_kbest == c_kbest) && (u_ingress.cand_order == (c_kbest || u_ref.kb1_q))
                && (u_ingress.cand_shape.n_streams == c_streams));
        l_margin : assert (u_ingress.cand_margin == c_margin);
      end
      l_first : assert (u_ingress.ctx_first == first_q);
      l_idle_path :
      assert (!path_idle_q
                            || ((u_ingress.u_chan.stored == '0) && (u_ingress.u_chan.token_count == '0)));

      // Windows: a counter holds its last slot minus cycle minus one while
      // the slot lies ahead, and is negative once the flag has cleared
      if (admit_q1) begin
        l_load :
        assert ((u_ingress.last1 == '1) && (u_ingress.end1 == '1)
                         && (u_ingress.span_product == (NVEC_W + C_W)'(WIDE_W'(n_q - 1'b1) * WIDE_W'(c_q)))
                         && (u_ingress.last_base == WIN_W'(d_q) - WIN_W'(3))
                         && (u_ingress.end_base == WIN_W'(d_q) + WIN_W'(c_q) - WIN_W'(3)));
        l_load_ref :
        assert ((last1_q == loaded_last) && (cad1_q == c_q)
                             && (live1_q == (loaded_last != ref_cycle - 1'b1)));
      end else begin
        l_last1_sign : assert (!u_ingress.last1[WIN_W-1] == (live1_q && (last1_q != ref_cycle)));
        if (!u_ingress.last1[WIN_W-1]) begin
          l_last1 : assert (u_ingress.last1 == WIN_W'(to_last1 - 1'b1));
          l_end1 : assert (u_ingress.end1 == u_ingress.last1 + WIN_W'(cad1_q));
        end
        if (live1_q) l_live1 : assert (to_last1 <= CYCLE_W'(SPAN_LIMIT));
      end
      l_last2_sign : assert (!u_ingress.last2[WIN_W-1] == (live2_q && (last2_q != ref_cycle)));
      if (!u_ingress.last2[WIN_W-1]) l_last2 : assert (u_ingress.last2 == WIN_W'(to_last2 - 1'b1));
      if (live2_q) l_live2 : assert (to_last2 <= CYCLE_W'(SPAN_LIMIT));
      if (live1_q && !admit_q1)
        l_cad1 : assert ((WIDE_W'(to_last1) + WIDE_W'(cad1_q)) <= WIDE_W'(SPAN_LIMIT));

      if (!CHANNEL) begin
        l_no_upload :
        assert ((u_ingress.u_chan.stored == '0) && (u_ingress.u_chan.token_count == '0)
                              && !u_ingress.u_chan.matrix_active && !u_ingress.u_chan.upload_open);
        l_idle : assert (path_idle_q == idle_q);
      end else begin
        l_stored_range :
        assert ((u_ingress.u_chan.stored <= MATRICES) && (u_ingress.u_chan.token_count <= 2'd2));
        if (u_ingress.u_chan.matrix_active) l_matrix_open : assert (u_ingress.u_chan.upload_open);
        if (u_ingress.u_chan.matrix_active) begin
          l_matrix_col :
          assert (((u_ingress.u_chan.matrix_end == 3'd3) || (u_ingress.u_chan.matrix_end == 3'd7))
                  && (u_ingress.u_chan.matrix_col != '0)
                  && (u_ingress.u_chan.matrix_col <= u_ingress.u_chan.matrix_end));
        end
        if (u_ingress.u_chan.stored == '0)
          l_read_col_idle : assert (u_ingress.u_chan.read_col == '0);
        l_expect_col : assert (expect_col_q == u_ingress.u_chan.read_col);
        if (u_ingress.u_chan.upload_open) begin
          l_upload_wide :
          assert (u_ingress.u_chan.upload_wide
                  == (u_ingress.u_chan.upload_params.n_streams > STREAM_W'(NARROW_STREAMS)));
        end
        if (u_ingress.u_chan.matrix_active) begin
          l_matrix_end :
          assert (u_ingress.u_chan.matrix_end == (u_ingress.u_chan.upload_wide ? 3'd7 : 3'd3));
        end
        if (u_ingress.u_chan.matrix_active && !u_ingress.u_chan.upload_discard) begin
          l_reserve : assert (u_ingress.u_chan.stored < MATRICES);
        end
        if (u_ingress.u_chan.ready_o) begin
          l_chan_ready :
          assert (((u_ingress.u_chan.stored < MATRICES)
                                  || (u_ingress.u_chan.matrix_active && !u_ingress.u_chan.upload_discard))
                                 && (u_ingress.u_chan.token_count < 2'd2));
        end
        if (u_ingress.u_chan.upload_open && !u_ingress.u_chan.upload_discard) begin
          l_open_fresh : assert (!stale_q[u_ingress.u_chan.upload_bank]);
        end
      end
    end
  end

  // Queued matrices and tokens never belong to a stale bank
  for (genvar slot = 0; slot < MATRICES; slot++) begin : g_slot_lemma
    always_ff @(posedge clk) begin
      if (rst_n && CHANNEL && ((u_ingress.u_chan.stored == MATRICES)
          || ((u_ingress.u_chan.stored != '0) && (u_ingress.u_chan.read_slot == slot)))) begin
        l_slot_fresh : assert (!stale_q[u_ingress.u_chan.slot_bank[slot]]);
        l_slot_end :
        assert (u_ingress.u_chan.slot_end[slot] == last_of(
            u_ingress.u_chan.slot_params[slot].n_streams
        ));
      end
      if (rst_n && CHANNEL && (u_ingress.u_chan.stored != '0) && (u_ingress.u_chan.read_slot == slot)) begin
        l_read_col : assert (u_ingress.u_chan.read_col <= u_ingress.u_chan.slot_end[slot]);
      end
    end
  end

  for (genvar token = 0; token < 2; token++) begin : g_token_lemma
    always_ff @(posedge clk) begin
      if (rst_n && CHANNEL && (u_ingress.u_chan.token_count > token)) begin
        l_token_fresh : assert (!stale_q[u_ingress.u_chan.token_bank[token]]);
      end
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================

  if (!CHANNEL) begin : g_admit_cover
    logic busy_q;

    always_ff @(posedge clk) begin
      if (!rst_n) busy_q <= 1'b0;
      else busy_q <= commit.busy;
    end

    always_ff @(posedge clk) begin
      if (rst_n && !KBEST) begin
        // A start held by a window whose last slot lies beyond the wrap
        c_wrap_hold :
        cover (offered_start && s_valid && !s_ready && live1_q && gap[CYCLE_W-1]
                             && (last1_q < ref_cycle) && rule_spacing && rule_stable && rule_ready
                             && rule_room);
        // A start admitted so long after the last slot of the symbol before
        // that a plain compare would put that slot in the future
        c_idle_admit : cover (admitted && (sym_q != '0) && !live1_q && since_last1[CYCLE_W-1]);
        // Starts held by a commit in progress alone, before any descriptor
        // (the start would be discarded) and after the first was applied
        c_commit_first :
        cover (offered_start && s_valid && !s_ready && !rule_ready && !applied_q && !pending.pending
               && rule_spacing && rule_stable && rule_room);
        c_commit_hold :
        cover (offered_start && s_valid && !s_ready && !rule_ready && applied_q && rule_spacing
               && rule_stable && rule_room && u_ref.rule_windows && u_ref.rule_two
               && u_ref.rule_channel);
        // A start admitted during a commit whose apply index lies ahead
        c_commit_ahead : cover (admitted && busy_q && applied_q);
      end
      // A K-best start held by the order rule alone. After a K-best symbol
      // the rule is never stricter than the windows rule.
      if (rst_n && KBEST) begin
        c_order_hold :
        cover (offered_start && s_valid && !s_ready && !u_ref.kb1_q && u_ref.use_kb
               && !u_ref.rule_order && u_ref.rule_windows && u_ref.rule_two && rule_spacing
               && rule_stable && rule_ready && rule_room);
      end
    end
  end else begin : g_flip_cover
    always_ff @(posedge clk) begin
      if (rst_n) begin
        // A flip that discards the upload open on the bank that starts draining
        c_flip_discard :
        cover (flip && u_ingress.u_chan.upload_open
                                && !u_ingress.u_chan.upload_discard
                                && (u_ingress.u_chan.upload_bank == active_q));
        // A matrix of a new upload sent on a bank that drained after such a flip
        c_fresh_after_stale : cover (chan_valid && stale_seen_q[chan.bank]);
        // The last column of an eight-column matrix sent on
        c_wide_matrix : cover (chan_valid && chan_ready && (chan.col_idx == 3'd7));
      end
    end
  end

endmodule
