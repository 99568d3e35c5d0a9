// ============================================================================
// sit_fv_kbest_sva.sv : K-best lane delivery time and order checks
// ============================================================================

module sit_fv_kbest_sva
  import sit_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic   [TIME_W-1:0] cycle_i,
    input logic                load_valid_i,
    input sit_tag_t            load_tag,
    input logic                res_valid_o,
    input logic                res_ready_i,
    input logic   [       1:0] res_beat,
    input sit_tag_t            res_tag
);

  // A lane holds at most L_KB / 16 vectors, so this many loads are in flight
  localparam int unsigned SPAN = L_KB / KB_FRAME + 4;
  localparam int unsigned SPAN_W = $clog2(SPAN + 1);

  typedef struct packed {
    sit_tag_t          tag;
    logic [TIME_W-1:0] due;
  } loaded_t;

  loaded_t              loaded_q [SPAN];
  logic    [SPAN_W-1:0] write_q;
  logic    [SPAN_W-1:0] read_q;
  logic    [SPAN_W-1:0] inside_q;
  logic                 held_q;
  logic                 offer;
  logic                 due;
  loaded_t              oldest;
  // Counts run across resets
  int unsigned          results = 0;

  // Beat 0 of a result that was not offered in the cycle before
  assign offer  = res_valid_o && (res_beat == 2'd0) && !held_q;
  assign oldest = loaded_q[read_q];
  assign due    = (inside_q != '0) && (cycle_i == oldest.due);

  // Loads in order, each with the cycle of its result
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_q  <= '0;
      read_q   <= '0;
      inside_q <= '0;
      held_q   <= 1'b0;
    end else begin
      if (load_valid_i) begin
        loaded_q[write_q] <= '{tag: load_tag, due: cycle_i + TIME_W'(L_KB)};
        write_q <= (write_q == SPAN_W'(SPAN - 1)) ? '0 : write_q + 1'b1;
      end
      if (offer && (inside_q != '0)) read_q <= (read_q == SPAN_W'(SPAN - 1)) ? '0 : read_q + 1'b1;
      inside_q <= inside_q + SPAN_W'(load_valid_i) - SPAN_W'(offer && (inside_q != '0));
      held_q   <= res_valid_o && (res_beat == 2'd0) && !res_ready_i;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && offer) results <= results + 1;
  end

  // Every result belongs to the oldest load still waiting, comes in the
  // cycle L_KB after that load, and no load is left without its result
  a_kb_no_phantom :
  assert property (@(posedge clk) disable iff (!rst_n) offer |-> inside_q != '0);
  a_kb_result_order :
  assert property (@(posedge clk) disable iff (!rst_n) offer |-> res_tag == oldest.tag);
  a_kb_result_time :
  assert property (@(posedge clk) disable iff (!rst_n) offer |-> cycle_i == oldest.due);
  a_kb_result_due :
  assert property (@(posedge clk) disable iff (!rst_n) due |-> offer);
  a_kb_room :
  assert property (@(posedge clk) disable iff (!rst_n) inside_q <= SPAN_W'(SPAN));

  final $display("sit_fv_kbest_sva: %0d lane results checked", results);

endmodule
