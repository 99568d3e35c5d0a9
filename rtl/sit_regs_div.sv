// ============================================================================
// sit_regs_div.sv : Restoring divider, one quotient bit per cycle
// ============================================================================

module sit_regs_div #(
    parameter int unsigned DIVIDEND_W = 36,
    parameter int unsigned DIVISOR_W  = 32
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  load_i,
    input  logic                  step_i,
    input  logic [DIVIDEND_W-1:0] dividend_i,
    input  logic [ DIVISOR_W-1:0] divisor_i,
    output logic [DIVIDEND_W-1:0] quotient_o,
    output logic [ DIVISOR_W-1:0] remainder_o
);

  localparam int unsigned PARTIAL_W = DIVISOR_W + 1;

  // Dividend bits shift out at the top while quotient bits shift in below
  logic [DIVIDEND_W-1:0] shift;
  logic [ DIVISOR_W-1:0] remainder;
  logic [ PARTIAL_W-1:0] partial;
  logic [ DIVISOR_W-1:0] difference;
  logic                  fits;

  assign partial    = {remainder, shift[DIVIDEND_W-1]};
  assign difference = DIVISOR_W'(partial - {1'b0, divisor_i});
  assign fits       = (partial >= {1'b0, divisor_i});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift     <= '0;
      remainder <= '0;
    end else if (load_i) begin
      shift     <= dividend_i;
      remainder <= '0;
    end else if (step_i) begin
      shift     <= {shift[DIVIDEND_W-2:0], fits};
      remainder <= fits ? difference : partial[DIVISOR_W-1:0];
    end
  end

  assign quotient_o  = shift;
  assign remainder_o = remainder;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_load_or_step :
  assert property (@(posedge clk) disable iff (!rst_n) !(load_i && step_i));

  a_remainder_below_divisor :
  assert property (@(posedge clk) disable iff (!rst_n)
                   step_i && (divisor_i != '0) |=> remainder < $past(
      divisor_i
  ));
`endif

endmodule
