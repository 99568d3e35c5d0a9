// ============================================================================
// sit_tb_ctl_if.sv : Testbench clock, reset and cycle count
// ============================================================================

interface sit_tb_ctl_if (
    input logic clk
);

  logic              rst_n;
  logic        [1:0] sync_edges;
  logic              released;
  int unsigned       cycle;
  bit                live_started;

  // ==========================================================================
  // Synchronized release as seen by the block
  // ==========================================================================

  // The block leaves reset on the second rising edge after rst_n rises.
  // Drivers read released at the falling edge and monitors read cycle at the
  // rising edge, so neither races with the update.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_edges <= 2'd0;
    end else if (sync_edges != 2'd2) begin
      sync_edges <= sync_edges + 2'd1;
    end
  end

  assign released = (sync_edges == 2'd2);

  always @(negedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= 0;
    end else if (released) begin
      cycle <= live_started ? cycle + 1 : 0;
    end
  end

  always @(negedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_started <= 1'b0;
    end else if (released) begin
      live_started <= 1'b1;
    end
  end

  // Live in the cycle read at a rising edge
  function automatic bit live();
    return live_started && released && rst_n;
  endfunction

endinterface
