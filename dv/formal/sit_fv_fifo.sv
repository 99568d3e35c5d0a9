// ============================================================================
// sit_fv_fifo.sv : Registered FIFO head against the plain select
// ============================================================================

module sit_fv_fifo #(
    parameter int unsigned WIDTH = 4,
    parameter int unsigned DEPTH = 4
) (
    input logic             clk,
    input logic             in_valid,
    input logic [WIDTH-1:0] in_data,
    input logic             out_ready
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic rst_n;

  // One reset cycle from the initial value
  sit_fv_start u_start (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // ==========================================================================
  // Both forms of the head on the same inputs
  // ==========================================================================

  logic               select_in_ready;
  logic               select_out_valid;
  logic [  WIDTH-1:0] select_data;
  logic [COUNT_W-1:0] select_count;

  logic               head_in_ready;
  logic               head_out_valid;
  logic [  WIDTH-1:0] head_data;
  logic [COUNT_W-1:0] head_count;

  sit_fifo #(
      .WIDTH          (WIDTH),
      .DEPTH          (DEPTH),
      .REGISTERED_HEAD(1'b0)
  ) u_select (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (select_in_ready),
      .in_data  (in_data),
      .out_valid(select_out_valid),
      .out_ready(out_ready),
      .out_data (select_data),
      .count    (select_count)
  );

  sit_fifo #(
      .WIDTH          (WIDTH),
      .DEPTH          (DEPTH),
      .REGISTERED_HEAD(1'b1)
  ) u_head (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (head_in_ready),
      .in_data  (in_data),
      .out_valid(head_out_valid),
      .out_ready(out_ready),
      .out_data (head_data),
      .count    (head_count)
  );

  // ==========================================================================
  // Properties
  // ==========================================================================

  logic push;
  logic pop;

  assign push = in_valid && select_in_ready;
  assign pop  = select_out_valid && out_ready;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      // Same handshake and fill level
      a_fifo_ready : assert (head_in_ready == select_in_ready);
      a_fifo_valid : assert (head_out_valid == select_out_valid);
      a_fifo_count : assert (head_count == select_count);

      // Same word whenever one is offered
      if (select_out_valid) a_fifo_head : assert (head_data == select_data);

      // Covers
      c_fifo_bypass : cover (push && pop && (select_count == COUNT_W'(1)));
      c_fifo_advance : cover (push && pop && (select_count == COUNT_W'(2)));
      c_fifo_full_pop : cover (pop && (select_count == COUNT_W'(DEPTH)));
    end
  end

endmodule
