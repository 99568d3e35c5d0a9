// ============================================================================
// sit_ingress.sv : Input framing, symbol admission and vector tags
// ============================================================================

module sit_ingress
  import sit_pkg::*;
#(
    parameter sit_cfg_t    CFG     = SIT_CFG_DEFAULT,
    parameter type         chan_t  = sit_chan_req_t,
    parameter type         vec_t   = sit_vec_req_t,
    parameter int unsigned CYCLE_W = TIME_W
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           s_axis_tvalid,
    output logic                           s_axis_tready,
    input  logic            [S_DATA_W-1:0] s_axis_tdata,
    input  logic            [S_USER_W-1:0] s_axis_tuser,
    output logic            [  TIME_W-1:0] cycle_o,
    output logic            [   SYM_W-1:0] cur_sym_o,
    input  sit_pending_t                   pending_i,
    input  sit_commit_t                    commit_i,
    input  sit_qrd_params_t                qrd_params_i,
    output logic                           apply_o,
    output logic                           apply_slot_o,
    output logic                           upload_start_o,
    output sit_shape_t                     upload_shape_o,
    input  sit_shape_t                     active_shape_i,
    input  logic                           target_bank_i,
    input  sit_bank_e                      target_state_i,
    output logic                           flip_o,
    input  logic                           active_bank_i,
    input  logic                           active_complete_i,
    input  logic                           chan_wr_busy_i,
    input  logic                           qrd_busy_i,
    output logic                           vec_inc_valid_o,
    output logic                           vec_inc_bank_o,
    output logic                           chan_valid_o,
    input  logic                           chan_ready_i,
    output chan_t                          chan_o,
    output logic                           vec_valid_o,
    input  logic                           vec_ready_i,
    output vec_t                           vec_o,
    output logic                           sym_valid_o,
    output sit_sym_info_t                  sym_o,
    output sit_events_t                    events_o
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned HOLD_DEPTH = CFG.DATA_FIFO_VECTORS;
  localparam int unsigned HOLD_W = $clog2(HOLD_DEPTH + 1);
  localparam int unsigned WIN_MAX_W = 24;
  localparam int unsigned WIN_W = (CYCLE_W < WIN_MAX_W) ? CYCLE_W : WIN_MAX_W;
  localparam int unsigned VEC_W = $bits(vec_t);
  localparam int unsigned PROD_W = SC_W + C_W;
  localparam int unsigned SPAN_W = NVEC_W + C_W;

  typedef logic signed [WIN_W-1:0] window_t;

  localparam window_t PASSED = '1;

  // Lead of the latest dispatch time before the stop deadline
  function automatic window_t dispatch_lead(input logic kbest, input logic [STREAM_W-1:0] streams);
    return kbest ? window_t'(L_KB) : window_t'(LEAF_BASE) + window_t'({streams, 3'b000});
  endfunction

  // ==========================================================================
  // Beat decode
  // ==========================================================================

  sit_s_user_t  user;
  logic         beat;
  logic         chan_beat;
  logic         data_beat;
  logic         start_beat;
  logic         chan_ready;
  logic         admit;
  logic         hold_room;
  logic         pending_same;
  sit_pending_t pending_q;

  assign user = sit_s_user_t'(s_axis_tuser);
  // Fields count only while a descriptor is pending
  assign pending_same = (pending_i.pending == pending_q.pending)
      && (!pending_i.pending || (pending_i == pending_q));

  // Only the kind and sos bits select a term, and every term is a register.
  // The ready registers reset high, so reset alone keeps tready low.
  always_comb begin
    if (!rst_n) s_axis_tready = 1'b0;
    else if (user.channel) s_axis_tready = chan_ready;
    else if (user.sos) s_axis_tready = admit && pending_same;
    else s_axis_tready = hold_room;
  end

  assign beat       = s_axis_tvalid && s_axis_tready;
  assign chan_beat  = beat && user.channel;
  assign data_beat  = beat && !user.channel;
  assign start_beat = data_beat && user.sos;

  // ==========================================================================
  // Cycle counter
  // ==========================================================================

  // A reduced CYCLE_W wraps the counter early, for the proof of the windows
  logic [CYCLE_W-1:0] cycle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cycle <= '0;
    else cycle <= cycle + 1'b1;
  end

  assign cycle_o = TIME_W'(cycle);

  // ==========================================================================
  // Applying descriptor
  // ==========================================================================

  logic       [ SYM_W-1:0] cur_sym;
  logic                    none_applied;
  logic                    cur_desc_slot;
  logic       [   D_W-1:0] cur_d;
  logic       [   C_W-1:0] cur_c;
  logic       [NVEC_W-1:0] cur_n;
  sit_shape_t              cur_shape;
  logic                    cur_kbest;

  logic                    cand_any;
  logic                    cand_due;
  logic                    cand_flip;
  logic       [   D_W-1:0] cand_d;
  logic       [   C_W-1:0] cand_c;
  logic       [NVEC_W-1:0] cand_n;
  sit_shape_t              cand_shape;
  logic                    cand_kbest;
  logic                    cand_order;
  window_t                 cand_margin;

  logic                    admitted;
  logic       [ SYM_W-1:0] cur_sym_next;
  logic                    none_applied_next;
  logic                    due_next;
  logic       [   D_W-1:0] cur_d_next;
  logic       [   C_W-1:0] cur_c_next;
  logic       [NVEC_W-1:0] cur_n_next;
  sit_shape_t              cur_shape_next;
  logic                    cur_kbest_next;
  window_t                 pending_lead;
  window_t                 margin_after_admit;
  window_t                 margin_after_hold;

  // Index a lies before b over half the 16-bit range
  function automatic logic sym_before(input logic [SYM_W-1:0] a, input logic [SYM_W-1:0] b);
    logic [SYM_W-1:0] difference;
    difference = a - b;
    return difference[SYM_W-1];
  endfunction

  assign admitted = start_beat && cand_any;
  assign cur_sym_next = admitted ? cur_sym + 1'b1 : cur_sym;
  assign none_applied_next = none_applied && !(admitted && cand_due);
  assign cur_d_next = admitted ? cand_d : cur_d;
  assign cur_c_next = admitted ? cand_c : cur_c;
  assign cur_n_next = admitted ? cand_n : cur_n;
  assign cur_shape_next = admitted ? cand_shape : cur_shape;
  assign cur_kbest_next = admitted ? cand_kbest : cur_kbest;
  assign due_next = pending_i.pending && (none_applied_next || !sym_before(
      cur_sym_next, pending_i.apply_idx
  ));

  // K-best order margin D(k) + X(k-1) - X(k) for both outcomes of this
  // cycle, so that the input port only selects between registers' sums
  assign pending_lead = dispatch_lead(pending_i.kbest, pending_i.shape.n_streams);
  assign margin_after_admit = window_t'(pending_i.latency_d)
      + dispatch_lead(cand_kbest, cand_shape.n_streams) - pending_lead;
  assign margin_after_hold = window_t'(pending_i.latency_d)
      + dispatch_lead(cur_kbest, cur_shape.n_streams) - pending_lead;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q     <= '0;
      cur_sym       <= '0;
      none_applied  <= 1'b1;
      cur_desc_slot <= 1'b1;
      cur_d         <= '0;
      cur_c         <= '0;
      cur_n         <= '0;
      cur_shape     <= '0;
      cur_kbest     <= 1'b0;
      cand_any      <= 1'b0;
      cand_due      <= 1'b0;
      cand_flip     <= 1'b0;
      cand_d        <= '0;
      cand_c        <= '0;
      cand_n        <= '0;
      cand_shape    <= '0;
      cand_kbest    <= 1'b0;
      cand_order    <= 1'b0;
      cand_margin   <= '0;
    end else begin
      pending_q <= pending_i;
      cur_sym   <= cur_sym_next;
      cur_d     <= cur_d_next;
      cur_c     <= cur_c_next;
      cur_n     <= cur_n_next;
      cur_shape <= cur_shape_next;
      cur_kbest <= cur_kbest_next;
      if (admitted) begin
        if (cand_due) begin
          none_applied  <= 1'b0;
          cur_desc_slot <= !cur_desc_slot;
        end
      end

      // Candidate for the next symbol start
      cand_due   <= due_next;
      cand_any   <= due_next || !none_applied_next;
      cand_flip  <= due_next && pending_i.new_channel;
      cand_d     <= due_next ? pending_i.latency_d : cur_d_next;
      cand_c     <= due_next ? pending_i.cadence_c : cur_c_next;
      cand_n     <= due_next ? pending_i.n_vec : cur_n_next;
      cand_shape <= due_next ? pending_i.shape : cur_shape_next;
      cand_kbest <= due_next ? pending_i.kbest : cur_kbest_next;
      cand_order <= (due_next && pending_i.kbest) || cur_kbest_next;
      if (!due_next) cand_margin <= window_t'(cur_d_next);
      else if (admitted) cand_margin <= margin_after_admit;
      else cand_margin <= margin_after_hold;
    end
  end

  assign cur_sym_o    = cur_sym;
  assign apply_o      = admitted && cand_due;
  assign apply_slot_o = !cur_desc_slot;
  assign flip_o       = admitted && cand_flip;

  // ==========================================================================
  // Symbol windows
  // ==========================================================================

  // Each counter holds its slot minus cycle minus one, negative once passed
  window_t              last1;
  window_t              end1;
  window_t              last2;
  logic                 window_load;
  logic    [SPAN_W-1:0] span_product;
  window_t              last_base;
  window_t              end_base;
  logic                 recent;
  logic    [NVEC_W-1:0] n_minus_one;

  function automatic window_t count_down(input window_t value);
    return (value >= 0) ? value - 1'b1 : value;
  endfunction

  assign n_minus_one = (cand_n == '0) ? '0 : cand_n - 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last1        <= PASSED;
      end1         <= PASSED;
      last2        <= PASSED;
      window_load  <= 1'b0;
      span_product <= '0;
      last_base    <= '0;
      end_base     <= '0;
      recent       <= 1'b0;
    end else begin
      recent      <= admitted;
      window_load <= admitted;
      if (admitted) begin
        span_product <= n_minus_one * cand_c;
        last_base    <= window_t'(cand_d) - window_t'(3);
        end_base     <= window_t'(cand_d) + window_t'(cand_c) - window_t'(3);
        last2        <= count_down(last1);
        last1        <= PASSED;
        end1         <= PASSED;
      end else if (window_load) begin
        last1 <= last_base + window_t'(span_product);
        end1  <= end_base + window_t'(span_product);
        last2 <= count_down(last2);
      end else begin
        last1 <= count_down(last1);
        end1  <= count_down(end1);
        last2 <= count_down(last2);
      end
    end
  end

  // ==========================================================================
  // Admission, evaluated for the next cycle
  // ==========================================================================

  logic              chan_empty;
  logic              chan_idle;
  logic              rule_spacing;
  logic              rule_stable;
  logic              rule_ready;
  logic              rule_windows;
  logic              rule_order;
  logic              rule_two;
  logic              rule_channel;
  logic [HOLD_W-1:0] hold_count;
  logic [HOLD_W-1:0] hold_count_next;
  logic              accept;
  logic              vec_pop;

  assign chan_idle       = chan_empty && !qrd_busy_i && !chan_wr_busy_i;
  assign rule_spacing    = !admitted && !recent;
  assign rule_stable     = pending_same;
  assign rule_ready      = !commit_i.busy
                        || (!none_applied && sym_before(cur_sym, commit_i.apply_idx));
  assign rule_windows    = (last1 < 0) || (window_t'(cand_d) >= end1);
  assign rule_order      = (last1 < 0) || !cand_order || (cand_margin >= end1);
  assign rule_two        = (last2 < 0);
  assign rule_channel    = !cand_flip || chan_idle;

  assign hold_count_next = hold_count + HOLD_W'(accept) - HOLD_W'(vec_pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admit      <= 1'b1;
      hold_room  <= 1'b1;
      hold_count <= '0;
    end else begin
      hold_count <= hold_count_next;
      hold_room <= (hold_count_next < HOLD_W'(HOLD_DEPTH));
      admit      <= rule_spacing && rule_stable && rule_ready
          && (hold_count_next < HOLD_W'(HOLD_DEPTH))
          && (!cand_any || (rule_windows && rule_order && rule_two && rule_channel));
    end
  end

  // ==========================================================================
  // Data framing
  // ==========================================================================

  logic              sym_open;
  logic [NVEC_W-1:0] sym_n;
  logic [NVEC_W-1:0] min_index;
  logic [  SC_W-1:0] index;
  logic              index_ok;
  logic              data_err;

  assign index = user.subcarrier;
  assign index_ok = start_beat ? (NVEC_W'(index) < cand_n)
                               : ((NVEC_W'(index) >= min_index) && (NVEC_W'(index) < sym_n));
  assign accept = data_beat && (start_beat ? cand_any : sym_open) && index_ok;
  assign data_err = data_beat && !accept;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sym_open  <= 1'b0;
      sym_n     <= '0;
      min_index <= '0;
    end else begin
      if (start_beat) begin
        sym_open  <= cand_any;
        sym_n     <= cand_n;
        min_index <= '0;
      end
      if (accept) min_index <= NVEC_W'(index) + 1'b1;
    end
  end

  // ==========================================================================
  // Symbol context
  // ==========================================================================

  logic       [  SYM_W-1:0] ctx_sym;
  logic       [ SLOT_W-1:0] ctx_base;
  logic       [ SLOT_W-1:0] next_base;
  logic       [ NVEC_W-1:0] ctx_n;
  logic       [    C_W-1:0] ctx_c;
  logic       [CYCLE_W-1:0] ctx_first;
  logic                     ctx_desc_slot;
  logic                     ctx_pool;
  logic                     pool_next;
  logic                     ctx_bank;
  logic                     ctx_bad;
  sit_shape_t               ctx_shape;
  logic                     shape_differs;
  logic                     sym_new;
  logic                     sym_bank;
  logic                     sym_bad;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_sym       <= '0;
      ctx_base      <= '0;
      next_base     <= '0;
      ctx_n         <= '0;
      ctx_c         <= '0;
      ctx_first     <= '0;
      ctx_desc_slot <= 1'b0;
      ctx_pool      <= 1'b0;
      pool_next     <= 1'b0;
      ctx_bank      <= 1'b0;
      ctx_bad       <= 1'b0;
      ctx_shape     <= '0;
      sym_new       <= 1'b0;
    end else begin
      sym_new <= admitted;
      if (admitted) begin
        ctx_sym       <= cur_sym;
        ctx_base      <= next_base;
        next_base     <= next_base + SLOT_W'(cand_n);
        ctx_n         <= cand_n;
        ctx_c         <= cand_c;
        ctx_first     <= cycle + CYCLE_W'(cand_d);
        ctx_desc_slot <= cand_due ? !cur_desc_slot : cur_desc_slot;
        ctx_shape     <= cand_shape;
        ctx_pool      <= pool_next;
        pool_next     <= !pool_next;
      end
      if (sym_new) begin
        ctx_bank <= active_bank_i;
        ctx_bad  <= !active_complete_i || shape_differs;
      end
    end
  end

  // A bank decomposed for other stream or antenna counts is not ready
  assign shape_differs = (ctx_shape != active_shape_i);

  // Bank and channel state are read in the cycle after the start
  assign sym_bank = sym_new ? active_bank_i : ctx_bank;
  assign sym_bad = sym_new ? (!active_complete_i || shape_differs) : ctx_bad;

  always_comb begin
    sym_o           = '0;
    sym_o.sym_idx   = ctx_sym;
    sym_o.slot_base = ctx_base;
    sym_o.n_vec     = ctx_n;
    sym_o.t_first   = TIME_W'(ctx_first);
    sym_o.cadence_c = ctx_c;
    sym_o.desc_slot = ctx_desc_slot;
    sym_o.bank      = sym_bank;
    sym_o.pool_sel  = ctx_pool;
    sym_o.chan_bad  = sym_bad;
  end

  assign sym_valid_o = sym_new;

  // ==========================================================================
  // Vector pipeline
  // ==========================================================================

  typedef logic [ANTENNAS-1:0][1:0][SAMPLE_W-1:0] samples_t;

  logic                                stage1_valid;
  samples_t                            stage1_y;
  logic     [                SC_W-1:0] stage1_index;
  sit_tag_t                            stage1_tag;

  logic                                stage2_valid;
  samples_t                            stage2_y;
  sit_tag_t                            stage2_tag;
  logic     [              PROD_W-1:0] stage2_offset;
  logic     [             CYCLE_W-1:0] stage2_first;

  vec_t                                vec_in;
  logic                                fifo_room;
  logic     [$clog2(HOLD_DEPTH+1)-1:0] fifo_count;
  logic     [               VEC_W-1:0] fifo_out;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage1_valid <= 1'b0;
      stage2_valid <= 1'b0;
    end else begin
      stage1_valid <= accept;
      stage2_valid <= stage1_valid;
    end
  end

  // Tag fields from the symbol context, then the slot time
  always_comb begin
    stage1_tag           = '0;
    stage1_tag.slot      = ctx_base + SLOT_W'(stage1_index);
    stage1_tag.sym_idx   = ctx_sym;
    stage1_tag.vec_idx   = stage1_index;
    stage1_tag.desc_slot = ctx_desc_slot;
    stage1_tag.bank      = sym_bank;
    stage1_tag.pool_sel  = ctx_pool;
    stage1_tag.chan_bad  = sym_bad;
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      stage1_y     <= samples_t'(s_axis_tdata);
      stage1_index <= index;
    end
    if (stage1_valid) begin
      stage2_y      <= stage1_y;
      stage2_tag    <= stage1_tag;
      stage2_offset <= stage1_index * ctx_c;
      stage2_first  <= ctx_first;
    end
  end

  always_comb begin
    vec_in            = '0;
    vec_in.y          = stage2_y;
    vec_in.tag        = stage2_tag;
    vec_in.tag.t_slot = TIME_W'(stage2_first + CYCLE_W'(stage2_offset));
  end

  assign vec_inc_valid_o = stage1_valid;
  assign vec_inc_bank_o  = sym_bank;

  sit_fifo #(
      .WIDTH(VEC_W),
      .DEPTH(HOLD_DEPTH)
  ) u_data_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (stage2_valid),
      .in_ready (fifo_room),
      .in_data  (vec_in),
      .out_valid(vec_valid_o),
      .out_ready(vec_ready_i),
      .out_data (fifo_out),
      .count    (fifo_count)
  );

  assign vec_o   = vec_t'(fifo_out);
  assign vec_pop = vec_valid_o && vec_ready_i;

  // ==========================================================================
  // Channel path
  // ==========================================================================

  logic chan_framing_err;
  logic chan_bank_err;

  sit_ingress_chan #(
      .CFG   (CFG),
      .chan_t(chan_t)
  ) u_chan (
      .clk           (clk),
      .rst_n         (rst_n),
      .beat_valid_i  (chan_beat),
      .beat_data_i   (s_axis_tdata),
      .beat_user_i   (user),
      .qrd_params_i  (qrd_params_i),
      .target_bank_i (target_bank_i),
      .target_state_i(target_state_i),
      .flip_i        (flip_o),
      .ready_o       (chan_ready),
      .empty_o       (chan_empty),
      .upload_start_o(upload_start_o),
      .upload_shape_o(upload_shape_o),
      .chan_valid_o  (chan_valid_o),
      .chan_ready_i  (chan_ready_i),
      .chan_o        (chan_o),
      .framing_err_o (chan_framing_err),
      .bank_err_o    (chan_bank_err)
  );

  // ==========================================================================
  // Events
  // ==========================================================================

  always_comb begin
    events_o             = '0;
    events_o.framing_err = data_err || chan_framing_err;
    events_o.bank_err    = chan_bank_err;
    events_o.admit_hold  = s_axis_tvalid && !user.channel && user.sos && !s_axis_tready;
    events_o.symbol_in   = admitted;
    events_o.vector_in   = accept;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_axis_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axis_tvalid && !s_axis_tready |=> s_axis_tvalid
                   && $stable(
      s_axis_tdata
  ) && $stable(
      s_axis_tuser
  ));
  a_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) stage2_valid |-> fifo_room);
  a_hold_count :
  assert property (@(posedge clk) disable iff (!rst_n)
                   hold_count == (HOLD_W'(fifo_count) + HOLD_W'(stage1_valid)
                                  + HOLD_W'(stage2_valid)));
  a_hold_range :
  assert property (@(posedge clk) disable iff (!rst_n) hold_count <= HOLD_W'(HOLD_DEPTH));
  a_start_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) admitted |=> !admitted [* 2]);
  // Slot times of the two previous symbols, for checking only. Each is
  // compared only while its flag shows that the slot has not passed, so the
  // check holds across a wrap of the cycle counter.
  logic [CYCLE_W-1:0] check_last1;
  logic [CYCLE_W-1:0] check_end1;
  logic [CYCLE_W-1:0] check_last2;
  logic               check_live1;
  logic               check_live2;
  logic [CYCLE_W-1:0] check_last_new;
  logic [CYCLE_W-1:0] check_gap;
  logic               check_kbest1;
  logic [CYCLE_W-1:0] check_lead1;
  logic [CYCLE_W-1:0] check_lead_new;
  logic [CYCLE_W-1:0] check_order_gap;

  assign check_last_new = cycle + CYCLE_W'(cand_d) + CYCLE_W'(n_minus_one) * CYCLE_W'(cand_c);
  assign check_gap = cycle + CYCLE_W'(cand_d) - check_end1;
  assign check_lead_new = cand_kbest ? CYCLE_W'(L_KB)
                                     : CYCLE_W'(LEAF_BASE) + CYCLE_W'(8 * cand_shape.n_streams);
  assign check_order_gap = cycle + CYCLE_W'(cand_d) - check_lead_new - (check_end1 - check_lead1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_live1  <= 1'b0;
      check_live2  <= 1'b0;
      check_last1  <= '0;
      check_end1   <= '0;
      check_last2  <= '0;
      check_kbest1 <= 1'b0;
      check_lead1  <= '0;
    end else if (admitted) begin
      check_live1  <= (check_last_new != cycle);
      check_live2  <= check_live1 && (check_last1 != cycle);
      check_last2  <= check_last1;
      check_last1  <= check_last_new;
      check_end1   <= check_last_new + CYCLE_W'(cand_c);
      check_kbest1 <= cand_kbest;
      check_lead1  <= check_lead_new;
    end else begin
      if (check_last1 == cycle) check_live1 <= 1'b0;
      if (check_last2 == cycle) check_live2 <= 1'b0;
    end
  end

  a_start_two_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) admitted |-> !check_live2);
  a_start_windows :
  assert property (@(posedge clk) disable iff (!rst_n)
                   admitted && check_live1 |-> !check_gap[CYCLE_W-1]);
  a_start_kbest_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   admitted && check_live1 && (cand_kbest || check_kbest1)
                   |-> !check_order_gap[CYCLE_W-1]);
  a_start_channel :
  assert property (@(posedge clk) disable iff (!rst_n) flip_o |-> $past(chan_idle));
  a_start_stable :
  assert property (@(posedge clk) disable iff (!rst_n) start_beat |-> pending_same && $past(
      pending_same
  ));
  a_start_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
                   start_beat && $past(rst_n) |-> $past(rule_ready));
  a_ready_hold_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axis_tvalid && !user.channel && user.sos && $past(rst_n) && !$past(rule_ready)
                   |-> events_o.admit_hold);
  a_apply_pending :
  assert property (@(posedge clk) disable iff (!rst_n) apply_o |-> pending_i.pending);
  a_shape_erase :
  assert property (@(posedge clk) disable iff (!rst_n)
                   sym_valid_o && (ctx_shape != active_shape_i) |-> sym_o.chan_bad);
  a_inc_once :
  assert property (@(posedge clk) disable iff (!rst_n) vec_inc_valid_o |-> $past(accept));
`endif

endmodule
