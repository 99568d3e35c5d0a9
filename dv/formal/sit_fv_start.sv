// ============================================================================
// sit_fv_start.sv : One reset cycle from the initial value
// ============================================================================

module sit_fv_start (
    input  logic clk,
    output logic rst_n
);

  // The derived reset drives the asynchronous resets of the unit under proof
  /* verilator lint_off SYNCASYNCNET */
  /* verilator lint_off MULTIDRIVEN */
  initial rst_n = 1'b0;
  always_ff @(posedge clk) rst_n <= 1'b1;
  /* verilator lint_on MULTIDRIVEN */
  /* verilator lint_on SYNCASYNCNET */

endmodule
