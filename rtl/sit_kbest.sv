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
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic        [       TIME_W-1:0] cycle_i,
    input  logic                            load_valid_i,
    input  logic        [    KB_LANE_W-1:0] load_lane_i,
    input  load_t                           load_i,
    input  sit_labels_t [              1:0] labels_i,
    output logic        [CFG.NUM_LANES-1:0] lane_free_o,
    output logic        [CFG.NUM_LANES-1:0] res_valid_o,
    input  logic        [CFG.NUM_LANES-1:0] res_ready_i,
    output res_t        [CFG.NUM_LANES-1:0] res_o
);

  // ==========================================================================
  // Lanes
  // ==========================================================================

  for (genvar lane = 0; lane < CFG.NUM_LANES; lane++) begin : g_lane
    logic lane_load;

    assign lane_load = load_valid_i && (load_lane_i == KB_LANE_W'(lane));

    sit_kbest_lane #(
        .load_t(load_t),
        .res_t (res_t)
    ) u_lane (
        .clk         (clk),
        .rst_n       (rst_n),
        .cycle_i     (cycle_i),
        .load_valid_i(lane_load),
        .load_i      (load_i),
        .labels_i    (labels_i),
        .free_o      (lane_free_o[lane]),
        .res_valid_o (res_valid_o[lane]),
        .res_ready_i (res_ready_i[lane]),
        .res_o       (res_o[lane])
    );
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_lane_exists :
  assert property (@(posedge clk) disable iff (!rst_n)
                   load_valid_i |-> load_lane_i < KB_LANE_W'(CFG.NUM_LANES));
`endif

endmodule
