// ============================================================================
// sit_eq_fifo.sv : Both FIFO head forms on the same inputs
// ============================================================================

module sit_eq_fifo #(
    parameter int unsigned WIDTH = 4
) (
    input  logic                                 clk,
    input  logic                                 reset_n,
    input  logic [1:0]                           in_valid,
    input  logic [1:0][     WIDTH-1:0]           in_data,
    input  logic [1:0]                           out_ready,
    output logic [1:0][          1:0][      4:0] status,
    output logic [1:0][          1:0][WIDTH-1:0] data
);

  // One reset cycle from the initial value, then a reset at any time
  logic started;
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n;
  /* verilator lint_on SYNCASYNCNET */

  /* verilator lint_off MULTIDRIVEN */
  initial started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  /* verilator lint_on MULTIDRIVEN */

  assign rst_n = started && reset_n;

  // ==========================================================================
  // Plain select and registered head at depths 3 and 4
  // ==========================================================================

  for (genvar size = 0; size < 2; size++) begin : g_depth
    localparam int unsigned DEPTH = 3 + size;
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

    logic [1:0]              in_ready;
    logic [1:0]              out_valid;
    logic [1:0][  WIDTH-1:0] word;
    logic [1:0][COUNT_W-1:0] count;
    logic                    written;

    for (genvar form = 0; form < 2; form++) begin : g_form
      sit_fifo #(
          .WIDTH          (WIDTH),
          .DEPTH          (DEPTH),
          .REGISTERED_HEAD(form == 1)
      ) u_fifo (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (in_valid[size]),
          .in_ready (in_ready[form]),
          .in_data  (in_data[size]),
          .out_valid(out_valid[form]),
          .out_ready(out_ready[size]),
          .out_data (word[form]),
          .count    (count[form])
      );
    end

    // The handshake and count are shown one cycle late from a flop, because
    // a matched output that the FIFO also reads inside would be cut into a
    // free input of the proof.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) status[size] <= '0;
      else begin
        for (int form = 0; form < 2; form++) begin
          status[size][form] <= {in_ready[form], out_valid[form], 3'(count[form])};
        end
      end
    end

    // Until the first write after reset both forms show a stale word, entry 0
    // of the select and the last head of the register, and these differ after
    // a reset in mid-traffic. From that write on the word is compared in
    // every cycle, valid or not.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) written <= 1'b0;
      else if (in_valid[size] && in_ready[0]) written <= 1'b1;
    end

    for (genvar form = 0; form < 2; form++) begin : g_data
      assign data[size][form] = written ? word[form] : '0;
    end
  end

endmodule
