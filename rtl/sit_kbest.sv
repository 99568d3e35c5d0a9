// ============================================================================
// sit_kbest.sv : K-best search lanes
// ============================================================================

module sit_kbest
  import sit_pkg::*;
#(
    parameter sit_cfg_t CFG    = SIT_CFG_DEFAULT,
    parameter type      load_t = sit_ctx_load_t,
    parameter type      res_t  = sit_result_t
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic        [          TIME_W-1:0]   cycle_i,
    input  logic                                 load_valid_i,
    input  logic        [       KB_LANE_W-1:0]   load_lane_i,
    input  load_t                                load_i,
    input  sit_labels_t [                 1:0]   labels_i,
    output logic        [   CFG.NUM_LANES-1:0]   lane_free_o,
    output logic        [   CFG.NUM_LANES-1:0]   res_valid_o,
    input  logic        [   CFG.NUM_LANES-1:0]   res_ready_i,
    output res_t        [   CFG.NUM_LANES-1:0]   res_o
);

endmodule
