// ============================================================================
// sit_fv_tse_sva.sv : Search stack bounds, deadline stop and first leaf
// ============================================================================

module sit_fv_tse_sva
  import sit_pkg::*;
#(
    parameter int unsigned CONTEXTS = 4
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  load_valid_i,
    input logic      [         1:0]              load_ctx_i,
    input sit_tag_t                              load_tag,
    input sit_stop_t [CONTEXTS-1:0]              stop_i,
    input logic      [CONTEXTS-1:0]              ctx_free_o,
    input logic                                  pass_valid_o,
    input logic      [         1:0]              pass_ctx_o,
    input logic                                  res_valid_o,
    input sit_tag_t                              res_tag,
    input logic      [         3:0][LEVEL_W-1:0] levels_q,
    input logic      [         3:0][ LEVELS-1:0] buffer_valid_q,
    input logic      [         3:0][LEVEL_W-1:0] forward_level,
    input logic      [         3:0]              busy_q,
    input logic      [         3:0]              ended_q,
    input logic      [         3:0]              forward_valid_q,
    input logic      [ LEVEL_W-1:0]              select_level,
    input logic                                  from_buffer,
    input logic                                  lock_q,
    input logic      [         1:0]              choice,
    input logic                                  exp_valid,
    input logic      [         1:0]              exp_ctx,
    input logic      [ LEVEL_W-1:0]              exp_level,
    input logic      [         3:0]              leaf_q,
    input logic      [         3:0]              soft_q,
    input logic      [         3:0][  PED_W-1:0] bound_q,
    input logic                                  res_no_leaf,
    input logic      [         1:0]              slot_ctx,
    input logic      [         3:0]              deadline_q
);

  localparam int unsigned STOP_WINDOW = 5;
  localparam int unsigned AGE_W = 7;

  a_tse_select_level :
  assert property (@(posedge clk) disable iff (!rst_n)
                   pass_valid_o |-> select_level <= levels_q[pass_ctx_o]);
  a_tse_select_buffer :
  assert property (@(posedge clk) disable iff (!rst_n)
                   pass_valid_o && from_buffer |-> select_level < levels_q[pass_ctx_o]);
  a_tse_expand_level :
  assert property (@(posedge clk) disable iff (!rst_n)
                   exp_valid |-> exp_level <= levels_q[exp_ctx]);
  a_tse_expand_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
                   exp_valid |-> busy_q[exp_ctx] && !ended_q[exp_ctx]);

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_context
    logic     [LEVELS-1:0] above;
    logic                  stopped_q;
    sit_tag_t              tag_q;
    logic                  pulse;
    logic                  reload;
    logic                  others_busy;
    logic     [ AGE_W-1:0] age_q;
    logic                  early_q;

    assign above       = ~LEVELS'((17'd1 << levels_q[c]) - 17'd1);
    assign pulse       = stop_i[c].deadline && !ctx_free_o[c];
    assign reload      = load_valid_i && (load_ctx_i == 2'(c));
    assign others_busy = (~ctx_free_o & ~(CONTEXTS'(1) << c)) != '0;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stopped_q <= 1'b0;
      end else if (reload) begin
        stopped_q <= 1'b0;
        tag_q     <= load_tag;
      end else if (pulse) begin
        stopped_q <= 1'b1;
      end
    end

    // Cycles since the load, and a deadline pulse before the L-th slot cycle
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        age_q   <= '0;
        early_q <= 1'b0;
      end else if (reload) begin
        age_q   <= AGE_W'(1);
        early_q <= 1'b0;
      end else begin
        if (age_q != '1) age_q <= age_q + 1'b1;
        if (pulse && (age_q < AGE_W'(4 * levels_q[c]))) early_q <= 1'b1;
      end
    end

    // Until the first leaf or a deadline pulse, one pass per slot cycle
    // down the forwarded path
    logic               fresh;
    logic               passed_q;
    logic [LEVEL_W-1:0] prev_level_q;

    assign fresh = busy_q[c] && !leaf_q[c] && !deadline_q[c];

    // Level of the last pass since the load
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        passed_q <= 1'b0;
      end else if (reload) begin
        passed_q <= 1'b0;
      end else if (pass_valid_o && (pass_ctx_o == 2'(c))) begin
        passed_q     <= 1'b1;
        prev_level_q <= select_level;
      end
    end

    a_tse_leaf_no_end :
    assert property (@(posedge clk) disable iff (!rst_n) fresh |-> !ended_q[c]);
    a_tse_leaf_issue :
    assert property (@(posedge clk) disable iff (!rst_n)
                     fresh && (slot_ctx == 2'(c)) |-> pass_valid_o);
    a_tse_leaf_level :
    assert property (@(posedge clk) disable iff (!rst_n)
                     fresh && (slot_ctx == 2'(c)) |-> !from_buffer &&
                     (select_level == (passed_q ? prev_level_q - LEVEL_W'(1) : levels_q[c])));
    a_tse_leaf_deadline :
    assert property (@(posedge clk) disable iff (!rst_n)
                     res_valid_o && busy_q[c] && (res_tag == tag_q) && res_no_leaf |-> deadline_q[c]);
    a_tse_leaf_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
                     busy_q[c] && soft_q[c] && !leaf_q[c] |-> bound_q[c] == PED_MAX);
    a_tse_leaf_in_time :
    assert property (@(posedge clk) disable iff (!rst_n)
                     busy_q[c] && !early_q && (age_q >= AGE_W'(4 * levels_q[c] + 4)) |-> leaf_q[c]);
    a_tse_leaf_result :
    assert property (@(posedge clk) disable iff (!rst_n)
                     res_valid_o && busy_q[c] && (res_tag == tag_q) && res_no_leaf |-> early_q);
    a_tse_levels_legal :
    assert property (@(posedge clk) disable iff (!rst_n)
                     busy_q[c] |-> (levels_q[c] != '0) && !levels_q[c][0] &&
                     (levels_q[c] <= LEVEL_W'(LEVELS)));
    a_tse_buffer_below :
    assert property (@(posedge clk) disable iff (!rst_n)
                     busy_q[c] |-> (buffer_valid_q[c] & above) == '0);
    a_tse_forward_level :
    assert property (@(posedge clk) disable iff (!rst_n)
                     busy_q[c] && forward_valid_q[c] |-> forward_level[c] <= levels_q[c]);
    a_tse_no_pass_after_stop :
    assert property (@(posedge clk) disable iff (!rst_n)
                     pass_valid_o && (pass_ctx_o == 2'(c)) |-> !stopped_q);
    a_tse_stop_offered :
    assert property (@(posedge clk) disable iff (!rst_n)
                     pulse ##1 !reload [*STOP_WINDOW] |->
                     ctx_free_o[c] || lock_q || (choice != 2'(c)) || res_valid_o);
    a_tse_stop_own_result :
    assert property (@(posedge clk) disable iff (!rst_n)
                     pulse && !others_busy ##1 (!reload && !others_busy) [*STOP_WINDOW] |->
                     ctx_free_o[c] || (res_valid_o && (res_tag == tag_q)));
  end

endmodule
