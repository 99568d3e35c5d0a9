// ============================================================================
// sit_eq_ingress.sv : Input unit with its event outputs registered
// ============================================================================

module sit_eq_ingress
  import sit_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            s_axis_tvalid,
    output logic                            s_axis_tready,
    input  logic           [S_DATA_W-1:0]   s_axis_tdata,
    input  logic           [S_USER_W-1:0]   s_axis_tuser,
    output logic           [  TIME_W-1:0]   cycle_o,
    output logic           [   SYM_W-1:0]   cur_sym_o,
    input  sit_pending_t                    pending_i,
    input  sit_commit_t                     commit_i,
    input  sit_qrd_params_t                 qrd_params_i,
    output logic                            apply_o,
    output logic                            apply_slot_o,
    output logic                            upload_start_o,
    output sit_shape_t                      upload_shape_o,
    input  sit_shape_t                      active_shape_i,
    input  logic                            target_bank_i,
    input  sit_bank_e                       target_state_i,
    output logic                            flip_o,
    input  logic                            active_bank_i,
    input  logic                            active_complete_i,
    input  logic                            chan_wr_busy_i,
    input  logic                            qrd_busy_i,
    output logic                            vec_inc_valid_o,
    output logic                            vec_inc_bank_o,
    output logic                            chan_valid_o,
    input  logic                            chan_ready_i,
    output sit_chan_req_t                   chan_o,
    output logic                            vec_valid_o,
    input  logic                            vec_ready_i,
    output sit_vec_req_t                    vec_o,
    output logic                            sym_valid_o,
    output sit_sym_info_t                   sym_o,
    output sit_events_t                     events_o
);

  // The symbol event is the admit decision itself. As a port it would be
  // cut into a free input of every partition that reads the decision, so
  // it leaves through a flop.
  sit_events_t events;

  sit_ingress u_ingress (
      .*,
      .events_o(events)
  );

  always_ff @(posedge clk) events_o <= events;

endmodule
