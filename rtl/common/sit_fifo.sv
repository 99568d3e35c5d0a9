// ============================================================================
// sit_fifo.sv : Flop FIFO, first-word fall-through
// ============================================================================

module sit_fifo #(
    parameter int unsigned WIDTH           = 8,
    parameter int unsigned DEPTH           = 4,
    parameter bit          REGISTERED_HEAD = 1'b0
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       in_valid,
    output logic                       in_ready,
    input  logic [          WIDTH-1:0] in_data,
    output logic                       out_valid,
    input  logic                       out_ready,
    output logic [          WIDTH-1:0] out_data,
    output logic [$clog2(DEPTH+1)-1:0] count
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic [DEPTH-1:0][WIDTH-1:0] entries;
  logic [PTR_W-1:0]            write_ptr;
  logic [PTR_W-1:0]            read_ptr;
  logic                        push;
  logic                        pop;

  assign in_ready  = (count != DEPTH[$clog2(DEPTH+1)-1:0]);
  assign out_valid = (count != '0);
  assign push      = in_valid && in_ready;
  assign pop       = out_valid && out_ready;

  function automatic logic [PTR_W-1:0] next_ptr(input logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // Pointers and count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr  <= '0;
      count     <= '0;
    end else begin
      if (push) write_ptr <= next_ptr(write_ptr);
      if (pop) read_ptr <= next_ptr(read_ptr);
      case ({
        push, pop
      })
        2'b10:   count <= count + 1'b1;
        2'b01:   count <= count - 1'b1;
        default: count <= count;
      endcase
    end
  end

  // Storage, no reset on data
  always_ff @(posedge clk) begin
    if (push) entries[write_ptr] <= in_data;
  end

  // Head output
  if (REGISTERED_HEAD) begin : g_head_register

    logic [WIDTH-1:0] head;
    logic             load_input;

    // Load the next head ahead of time, to keep the read pointer select off
    // the consumer's path. While the FIFO is empty the head holds a stale
    // word, which a consumer must never take without out_valid.
    assign load_input = push && ((count == '0) || ((count == ($clog2(DEPTH + 1))'(1)) && pop));
    assign out_data   = head;

    always_ff @(posedge clk) begin
      if (load_input) head <= in_data;
      else if (pop) head <= entries[next_ptr(read_ptr)];
    end

  end else begin : g_head_select

    assign out_data = entries[read_ptr];

  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= ($clog2(DEPTH + 1))'(DEPTH));
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));
  a_head_matches :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_data == entries[read_ptr]);
`endif

endmodule
