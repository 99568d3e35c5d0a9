// ============================================================================
// sit_kbest_leaf.sv : K-best list leaf rule and result
// ============================================================================

module sit_kbest_leaf
  import sit_pkg::*;
#(
    parameter type res_t = sit_result_t
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic        [TIME_W-1:0]   cycle_i,
    input  sit_labels_t [       1:0]   labels_i,
    input  logic                       start_valid_i,
    input  logic        [       1:0]   start_slot_i,
    input  sit_kb_vec_t                start_i,
    input  logic                       leaf_valid_i,
    input  logic        [       1:0]   leaf_slot_i,
    input  sit_kb_leaf_t               leaf_i,
    input  logic                       end_valid_i,
    input  logic        [       1:0]   end_slot_i,
    output logic                       res_valid_o,
    input  logic                       res_ready_i,
    output res_t                       res_o
);

endmodule
