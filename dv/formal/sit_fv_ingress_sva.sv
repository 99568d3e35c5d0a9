// ============================================================================
// sit_fv_ingress_sva.sv : Symbol admission and flip assertions
// ============================================================================

module sit_fv_ingress_sva
  import sit_pkg::*;
#(
    parameter int unsigned CYCLE_W    = TIME_W,
    parameter int unsigned HOLD_DEPTH = 8
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        s_axis_tvalid,
    input logic                        s_axis_tready,
    input logic         [S_USER_W-1:0] s_axis_tuser,
    input sit_pending_t                pending_i,
    input logic                        qrd_busy_i,
    input logic                        chan_wr_busy_i,
    input logic                        chan_empty,
    input logic                        vector_in,
    input logic                        vec_valid_o,
    input logic                        vec_ready_i,
    input logic                        flip_o,
    input logic                        upload_start_o,
    input logic                        active_bank_i,
    input logic                        chan_valid_o,
    input logic                        chan_bank,
    input logic                        sym_valid_o,
    input logic         [  TIME_W-1:0] sym_t_first
);

  localparam int unsigned HOLD_W = $clog2(HOLD_DEPTH + 1);
  localparam int unsigned WIDE_W = 32;

  sit_s_user_t                user;
  logic         [CYCLE_W-1:0] cycle_q;
  sit_pending_t               pend_q1;
  sit_pending_t               pend_q2;
  logic                       admit_q1;
  logic                       admit_q2;
  logic         [ HOLD_W-1:0] held_q;
  logic                       idle_q;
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
  logic         [CYCLE_W-1:0] first_q;
  logic         [        1:0] stale_q;

  logic                       offered_start;
  logic                       applies;
  logic                       any_desc;
  logic                       admitted;
  logic                       same_now;
  logic                       same_before;
  logic         [    D_W-1:0] use_d;
  logic         [    C_W-1:0] use_c;
  logic         [ NVEC_W-1:0] use_n;
  logic         [CYCLE_W-1:0] last_new;
  logic         [CYCLE_W-1:0] gap;
  logic                       rules_hold;

  function automatic logic pending_equal(input sit_pending_t a, input sit_pending_t b);
    return (a.pending == b.pending) && (!a.pending || (a == b));
  endfunction

  // Rules of the admission table for the current cycle
  assign user = sit_s_user_t'(s_axis_tuser);
  assign same_now = pending_equal(pending_i, pend_q1);
  assign same_before = pending_equal(pend_q1, pend_q2);
  assign applies = pending_i.pending
      && (!applied_q || (SYM_W'(sym_q - pending_i.apply_idx) < SYM_W'(2 ** (SYM_W - 1))));
  assign any_desc = applied_q || pending_i.pending;
  assign use_d = applies ? pending_i.latency_d : d_q;
  assign use_c = applies ? pending_i.cadence_c : c_q;
  assign use_n = applies ? pending_i.n_vec : n_q;
  assign last_new = cycle_q + CYCLE_W'(use_d) + CYCLE_W'(WIDE_W'(use_n - 1'b1) * WIDE_W'(use_c));
  assign gap = cycle_q + CYCLE_W'(use_d) - last1_q - CYCLE_W'(cad1_q);
  assign rules_hold = !admit_q1 && !admit_q2 && same_now && same_before
      && (held_q < HOLD_W'(HOLD_DEPTH))
      && (!any_desc || ((!live1_q || !gap[CYCLE_W-1]) && !live2_q
                        && (!(applies && pending_i.new_channel) || idle_q)));

  assign offered_start = !user.channel && user.sos;
  assign admitted = s_axis_tvalid && s_axis_tready && offered_start && any_desc;

  // Reference state, slot times with a flag per symbol
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q   <= '0;
      pend_q1   <= '0;
      pend_q2   <= '0;
      admit_q1  <= 1'b0;
      admit_q2  <= 1'b0;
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
      first_q   <= '0;
      stale_q   <= '0;
    end else begin
      cycle_q  <= cycle_q + 1'b1;
      pend_q1  <= pending_i;
      pend_q2  <= pend_q1;
      admit_q1 <= admitted;
      admit_q2 <= admit_q1;
      held_q   <= held_q + HOLD_W'(vector_in) - HOLD_W'(vec_valid_o && vec_ready_i);
      idle_q   <= chan_empty && !qrd_busy_i && !chan_wr_busy_i;
      if (admitted) begin
        sym_q   <= sym_q + 1'b1;
        d_q     <= use_d;
        c_q     <= use_c;
        n_q     <= use_n;
        last1_q <= last_new;
        last2_q <= last1_q;
        cad1_q  <= use_c;
        live1_q <= (last_new != cycle_q);
        live2_q <= live1_q && (last1_q != cycle_q);
        first_q <= cycle_q + CYCLE_W'(use_d);
        if (applies) applied_q <= 1'b1;
      end else begin
        if (last1_q == cycle_q) live1_q <= 1'b0;
        if (last2_q == cycle_q) live2_q <= 1'b0;
      end

      // Bank that drains since a flip, until an upload starts there
      if (flip_o) stale_q[active_bank_i] <= 1'b1;
      if (upload_start_o) stale_q[!active_bank_i] <= 1'b0;
    end
  end

  // The release edge samples the last reset cycle, which disable iff does
  // not cover: tready is low there whatever the rules
  a_ingress_admit :
  assert property (@(posedge clk) disable iff (!rst_n)
                   offered_start |-> (s_axis_tready == (rst_n && rules_hold)));
  a_ingress_t_first :
  assert property (@(posedge clk) disable iff (!rst_n)
                   sym_valid_o |-> (sym_t_first == TIME_W'(first_q)));
  a_ingress_flip_idle :
  assert property (@(posedge clk) disable iff (!rst_n) flip_o |-> idle_q && !chan_valid_o);
  a_ingress_no_stale :
  assert property (@(posedge clk) disable iff (!rst_n) chan_valid_o |-> !stale_q[chan_bank]);

endmodule

bind sit_ingress sit_fv_ingress_sva #(
    .CYCLE_W   (CYCLE_W),
    .HOLD_DEPTH(CFG.DATA_FIFO_VECTORS)
) u_fv_ingress_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axis_tvalid (s_axis_tvalid),
    .s_axis_tready (s_axis_tready),
    .s_axis_tuser  (s_axis_tuser),
    .pending_i     (pending_i),
    .qrd_busy_i    (qrd_busy_i),
    .chan_wr_busy_i(chan_wr_busy_i),
    .chan_empty    (chan_empty),
    .vector_in     (events_o.vector_in),
    .vec_valid_o   (vec_valid_o),
    .vec_ready_i   (vec_ready_i),
    .flip_o        (flip_o),
    .upload_start_o(upload_start_o),
    .active_bank_i (active_bank_i),
    .chan_valid_o  (chan_valid_o),
    .chan_bank     (chan_o.bank),
    .sym_valid_o   (sym_valid_o),
    .sym_t_first   (sym_o.t_first)
);
