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
    input sit_commit_t                 commit_i,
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
    input logic                        chan_ready_i,
    input logic                        chan_bank,
    input logic                        chan_end_only,
    input logic         [         2:0] chan_col_idx,
    input logic         [STREAM_W-1:0] chan_streams,
    input logic                        sym_valid_o,
    input logic         [  TIME_W-1:0] sym_t_first
);

  logic               offered_start;
  // Admission is checked against the rules, not the event
  /* verilator lint_off UNUSEDSIGNAL */
  logic               admitted;
  /* verilator lint_on UNUSEDSIGNAL */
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
      .s_valid      (s_axis_tvalid),
      .s_ready      (s_axis_tready),
      .s_user       (s_axis_tuser),
      .pending      (pending_i),
      .commit       (commit_i),
      .path_idle    (chan_empty && !qrd_busy_i && !chan_wr_busy_i),
      .vector_in    (vector_in),
      .vector_out   (vec_valid_o && vec_ready_i),
      .flip         (flip_o),
      .upload_start (upload_start_o),
      .active_bank  (active_bank_i),
      .offered_start(offered_start),
      .admitted     (admitted),
      .rules_hold   (rules_hold),
      .idle_q       (idle_q),
      .first_q      (first_q),
      .stale_q      (stale_q)
  );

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

  // Columns 0 to C-1 of every matrix in order, C from its stream count
  logic [2:0] expect_col_q;
  logic [2:0] sent_last;

  assign sent_last = (chan_streams > STREAM_W'(NARROW_STREAMS)) ? 3'd7 : 3'd3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) expect_col_q <= '0;
    else if (chan_valid_o && chan_ready_i && !chan_end_only) begin
      expect_col_q <= (chan_col_idx == sent_last) ? '0 : chan_col_idx + 1'b1;
    end
  end

  a_ingress_column_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   chan_valid_o |-> (chan_end_only ? (expect_col_q == '0)
                                     : ((chan_col_idx == expect_col_q) && (chan_col_idx <= sent_last))));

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
    .commit_i      (commit_i),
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
    .chan_ready_i  (chan_ready_i),
    .chan_bank     (chan_o.bank),
    .chan_end_only (chan_o.end_only),
    .chan_col_idx  (chan_o.col_idx),
    .chan_streams  (chan_o.params.n_streams),
    .sym_valid_o   (sym_valid_o),
    .sym_t_first   (sym_o.t_first)
);
