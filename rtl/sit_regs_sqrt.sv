// ============================================================================
// sit_regs_sqrt.sv : Integer square root, one root bit per cycle
// ============================================================================

module sit_regs_sqrt #(
    parameter int unsigned RADICAND_W = 36
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    load_i,
    input  logic                    step_i,
    input  logic [  RADICAND_W-1:0] radicand_i,
    output logic [RADICAND_W/2-1:0] root_o,
    output logic [  RADICAND_W/2:0] remainder_o
);

  localparam int unsigned ROOT_W = RADICAND_W / 2;
  localparam int unsigned REM_W = ROOT_W + 1;
  localparam int unsigned PARTIAL_W = ROOT_W + 3;

  // Radicand pairs shift out at the top, root bits shift in below
  logic [RADICAND_W-1:0] shift;
  logic [    ROOT_W-1:0] root;
  logic [     REM_W-1:0] remainder;
  logic [ PARTIAL_W-1:0] partial;
  logic [ PARTIAL_W-1:0] trial;
  logic                  fits;

  assign partial = {remainder, shift[RADICAND_W-1-:2]};
  assign trial   = {1'b0, root, 2'b01};
  assign fits    = (partial >= trial);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift     <= '0;
      root      <= '0;
      remainder <= '0;
    end else if (load_i) begin
      shift     <= radicand_i;
      root      <= '0;
      remainder <= '0;
    end else if (step_i) begin
      shift     <= {shift[RADICAND_W-3:0], 2'b00};
      root      <= {root[ROOT_W-2:0], fits};
      remainder <= fits ? REM_W'(partial - trial) : REM_W'(partial);
    end
  end

  assign root_o      = root;
  assign remainder_o = remainder;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_load_or_step :
  assert property (@(posedge clk) disable iff (!rst_n) !(load_i && step_i));

  a_remainder_bound :
  assert property (@(posedge clk) disable iff (!rst_n) remainder <= {root, 1'b0});
`endif

endmodule
