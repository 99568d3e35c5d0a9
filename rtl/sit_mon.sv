// ============================================================================
// sit_mon.sv : Saturating event counters and minimum slot margin
// ============================================================================

module sit_mon
  import sit_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  sit_events_t                          events_i,
    input  logic                                 margin_valid_i,
    input  logic        [      TIME_W-1:0]       margin_i,
    input  logic                                 clear_i,
    output logic        [NUM_COUNTERS-1:0][31:0] counters_o
);

  localparam logic [31:0] COUNT_MAX = '1;

  // ==========================================================================
  // Events in counter order
  // ==========================================================================

  // The margin slot has no event and its count stays zero
  logic [NUM_COUNTERS-1:0] event_bits;

  always_comb begin
    event_bits               = '0;
    event_bits[CNT_FRAMING]  = events_i.framing_err;
    event_bits[CNT_BANK]     = events_i.bank_err;
    event_bits[CNT_CNR]      = events_i.chan_not_ready;
    event_bits[CNT_HOLD]     = events_i.admit_hold;
    event_bits[CNT_SYMBOLS]  = events_i.symbol_in;
    event_bits[CNT_VEC_IN]   = events_i.vector_in;
    event_bits[CNT_LATE]     = events_i.late_dispatch;
    event_bits[CNT_DEADLINE] = events_i.deadline_stop;
    event_bits[CNT_BUDGET]   = events_i.budget_stop;
    event_bits[CNT_NO_LEAF]  = events_i.no_leaf;
    event_bits[CNT_LATE_RES] = events_i.late_result;
    event_bits[CNT_MISSING]  = events_i.missing;
    event_bits[CNT_DROP]     = events_i.drop;
    event_bits[CNT_VEC_OUT]  = events_i.vector_out;
    event_bits[CNT_POOL]     = events_i.pool_exhausted;
  end

  // ==========================================================================
  // Counters, clear wins over an event in the same cycle
  // ==========================================================================

  logic [NUM_COUNTERS-1:0][31:0] counts;
  logic [            31:0]       min_margin;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counts <= '0;
    end else begin
      for (int i = 0; i < NUM_COUNTERS; i++) begin
        if (clear_i) begin
          counts[i] <= '0;
        end else if (event_bits[i] && counts[i] != COUNT_MAX) begin
          counts[i] <= counts[i] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      min_margin <= COUNT_MAX;
    end else if (clear_i) begin
      min_margin <= COUNT_MAX;
    end else if (margin_valid_i && 32'(margin_i) < min_margin) begin
      min_margin <= 32'(margin_i);
    end
  end

  always_comb begin
    counters_o                 = counts;
    counters_o[CNT_MIN_MARGIN] = min_margin;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_clear_zeroes :
  assert property (@(posedge clk) disable iff (!rst_n) clear_i |=> counts == '0);
  a_margin_monotonic :
  assert property (@(posedge clk) disable iff (!rst_n) !clear_i |=> min_margin <= $past(
      min_margin
  ));
  for (genvar i = 0; i < NUM_COUNTERS; i++) begin : g_assert
    a_saturate :
    assert property (@(posedge clk) disable iff (!rst_n)
                     counts[i] == COUNT_MAX && !clear_i |=> counts[i] == COUNT_MAX);
    a_step :
    assert property (@(posedge clk) disable iff (!rst_n) !clear_i |=> counts[i] - $past(
        counts[i]
    ) <= 32'd1);
  end
`endif

endmodule
