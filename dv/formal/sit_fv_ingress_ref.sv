// ============================================================================
// sit_fv_ingress_ref.sv : Reference admission rules of the timing model
// ============================================================================

module sit_fv_ingress_ref
  import sit_pkg::*;
#(
    parameter int unsigned CYCLE_W    = TIME_W,
    parameter int unsigned HOLD_DEPTH = 8
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        s_valid,
    input  logic                        s_ready,
    input  logic         [S_USER_W-1:0] s_user,
    input  sit_pending_t                pending,
    input  sit_commit_t                 commit,
    input  logic                        path_idle,
    input  logic                        vector_in,
    input  logic                        vector_out,
    input  logic                        flip,
    input  logic                        upload_start,
    input  logic                        active_bank,
    output logic                        offered_start,
    output logic                        admitted,
    output logic                        rules_hold,
    output logic                        idle_q,
    output logic         [ CYCLE_W-1:0] first_q,
    output logic         [         1:0] stale_q
);

  localparam int unsigned HOLD_W = $clog2(HOLD_DEPTH + 1);
  localparam int unsigned WIDE_W = NVEC_W + C_W + 1;

  sit_s_user_t                user;
  logic         [CYCLE_W-1:0] cycle_q;
  sit_pending_t               pend_q1;
  sit_pending_t               pend_q2;
  logic                       admit_q1;
  logic                       admit_q2;
  logic                       ready_q;
  logic         [ HOLD_W-1:0] held_q;
  logic         [  SYM_W-1:0] sym_q;
  logic                       applied_q;
  logic         [    D_W-1:0] d_q;
  logic         [    C_W-1:0] c_q;
  logic         [ NVEC_W-1:0] n_q;
  logic         [STREAM_W-1:0] streams_q;
  logic         [CYCLE_W-1:0] last1_q;
  logic         [CYCLE_W-1:0] last2_q;
  logic         [    C_W-1:0] cad1_q;
  logic                       live1_q;
  logic                       live2_q;
  logic                       kb1_q;
  logic         [CYCLE_W-1:0] lead1_q;
  logic                       use_kb;
  logic         [CYCLE_W-1:0] use_lead;
  logic         [CYCLE_W-1:0] order_gap;
  logic                       rule_order;

  logic                       applies;
  logic                       any_desc;
  logic                       same_now;
  logic                       same_before;
  logic         [    D_W-1:0] use_d;
  logic         [    C_W-1:0] use_c;
  logic         [ NVEC_W-1:0] use_n;
  logic         [CYCLE_W-1:0] last_new;
  logic         [CYCLE_W-1:0] gap;
  logic                       rule_spacing;
  logic                       rule_stable;
  logic                       rule_ready;
  logic                       rule_room;
  logic                       rule_windows;
  logic                       rule_two;
  logic                       rule_channel;

  // Two pending values are equal when neither is pending or all fields match
  function automatic logic pending_equal(input sit_pending_t a, input sit_pending_t b);
    return (a.pending == b.pending) && (!a.pending || (a == b));
  endfunction

  // ==========================================================================
  // Rules for the current cycle
  // ==========================================================================

  assign user = sit_s_user_t'(s_user);
  assign offered_start = !user.channel && user.sos;
  assign admitted = s_valid && s_ready && offered_start && any_desc;

  assign same_now = pending_equal(pending, pend_q1);
  assign same_before = pending_equal(pend_q1, pend_q2);
  assign applies = pending.pending
      && (!applied_q || (SYM_W'(sym_q - pending.apply_idx) < SYM_W'(2 ** (SYM_W - 1))));
  assign any_desc = applied_q || pending.pending;
  assign use_d = applies ? pending.latency_d : d_q;
  assign use_c = applies ? pending.cadence_c : c_q;
  assign use_n = applies ? pending.n_vec : n_q;
  assign last_new = cycle_q + CYCLE_W'(use_d) + CYCLE_W'(WIDE_W'(use_n - 1'b1) * WIDE_W'(use_c));
  assign gap = cycle_q + CYCLE_W'(use_d) - last1_q - CYCLE_W'(cad1_q);
  assign use_kb = applies ? pending.kbest : kb1_q;
  assign use_lead = use_kb ? CYCLE_W'(L_KB)
      : CYCLE_W'(16 + 8 * (applies ? pending.shape.n_streams : streams_q));
  assign order_gap = (cycle_q + CYCLE_W'(use_d) - use_lead) - (last1_q - lead1_q + CYCLE_W'(cad1_q));
  assign rule_order = !live1_q || !(use_kb || kb1_q) || !order_gap[CYCLE_W-1];

  assign rule_spacing = !admit_q1 && !admit_q2;
  assign rule_stable = same_now && same_before;
  assign rule_ready = ready_q;
  assign rule_room = (held_q < HOLD_W'(HOLD_DEPTH));
  assign rule_windows = !live1_q || !gap[CYCLE_W-1];
  assign rule_two = !live2_q;
  assign rule_channel = !(applies && pending.new_channel) || idle_q;
  assign rules_hold = rule_spacing && rule_stable && rule_ready && rule_room
      && (!any_desc || (rule_windows && rule_order && rule_two && rule_channel));

  // ==========================================================================
  // Symbol state, last slots with a flag per symbol
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle_q   <= '0;
      pend_q1   <= '0;
      pend_q2   <= '0;
      admit_q1  <= 1'b0;
      admit_q2  <= 1'b0;
      ready_q   <= 1'b1;
      held_q    <= '0;
      idle_q    <= 1'b1;
      sym_q     <= '0;
      applied_q <= 1'b0;
      d_q       <= '0;
      c_q       <= '0;
      n_q       <= '0;
      last1_q   <= '0;
      last2_q   <= '0;
      cad1_q    <= '0;
      live1_q   <= 1'b0;
      live2_q   <= 1'b0;
      kb1_q     <= 1'b0;
      lead1_q   <= '0;
      streams_q <= '0;
      first_q   <= '0;
      stale_q   <= '0;
    end else begin
      cycle_q  <= cycle_q + 1'b1;
      pend_q1  <= pending;
      pend_q2  <= pend_q1;
      admit_q1 <= admitted;
      admit_q2 <= admit_q1;
      held_q   <= held_q + HOLD_W'(vector_in) - HOLD_W'(vector_out);

      // Descriptor ready, from the commit, index and applied flag of this cycle
      ready_q  <= !commit.busy
          || (applied_q && (SYM_W'(sym_q - commit.apply_idx) >= SYM_W'(2 ** (SYM_W - 1))));

      idle_q   <= path_idle;
      if (admitted) begin
        sym_q   <= sym_q + 1'b1;
        d_q     <= use_d;
        c_q     <= use_c;
        n_q     <= use_n;
        last1_q <= last_new;
        last2_q <= last1_q;
        cad1_q  <= use_c;
        kb1_q   <= use_kb;
        lead1_q <= use_lead;
        if (applies) streams_q <= pending.shape.n_streams;
        live1_q <= (last_new != cycle_q);
        live2_q <= live1_q && (last1_q != cycle_q);
        first_q <= cycle_q + CYCLE_W'(use_d);
        if (applies) applied_q <= 1'b1;
      end else begin
        if (last1_q == cycle_q) live1_q <= 1'b0;
        if (last2_q == cycle_q) live2_q <= 1'b0;
      end

      // Bank that drains since a flip, until an upload starts there
      if (flip) stale_q[active_bank] <= 1'b1;
      if (upload_start) stale_q[!active_bank] <= 1'b0;
    end
  end

endmodule
