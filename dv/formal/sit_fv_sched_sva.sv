// ============================================================================
// sit_fv_sched_sva.sv : Dispatch order, ownership, deadline and pool checks
// ============================================================================

module sit_fv_sched_sva
  import sit_pkg::*;
#(
    parameter int unsigned ENGINES     = 16,
    parameter int unsigned CONTEXTS    = 4,
    parameter int unsigned QUEUE_DEPTH = 1024
) (
    input logic                                            clk,
    input logic                                            rst_n,
    input logic      [           TIME_W-1:0]               cycle_i,
    input logic                                            vec_valid_i,
    input logic                                            vec_ready_o,
    input sit_tag_t                                        vec_tag,
    input logic                                            load_valid_o,
    input logic      [$clog2(ENGINES+1)-1:0]               load_engine_o,
    input logic      [                  1:0]               load_ctx_o,
    input sit_tag_t                                        load_tag,
    input logic      [            LEVEL_W-1:0]               load_levels,
    input logic                                            ers_valid_o,
    input logic                                            ers_ready_i,
    input sit_tag_t                                        ers_tag,
    input logic      [                  1:0]               ers_beat,
    input logic                                            vec_dec_valid_o,
    input logic      [          ENGINES-1:0][CONTEXTS-1:0] ctx_free_i,
    input sit_stop_t [          ENGINES-1:0][CONTEXTS-1:0] stop_o,
    input logic                                            head_valid,
    input logic                                            gate_open,
    input logic      [                  1:0]               pool_active,
    input logic      [                  1:0][  POOL_W+1:0] remainder,
    input logic      [                  1:0][        14:0] reserve
);

  localparam int unsigned TOTAL = ENGINES * CONTEXTS;
  localparam int unsigned SPAN = QUEUE_DEPTH + 8;
  localparam int unsigned SPAN_W = $clog2(SPAN + 1);
  localparam int unsigned PROGRESS_BOUND = 12;
  localparam int unsigned DISP_LEAD = L_TAIL + LEAF_BASE;

  // Largest overshoot of a pool below its reserve: the exhausting cycle, six
  // cycles of passes up to the obeyed pulse, and L passes of every context
  // still on its way to a first leaf
  localparam int FLOOR = 7 * ENGINES - 1 + TOTAL * LEVELS;

  sit_tag_t              expected_q [SPAN];
  logic     [SPAN_W-1:0] write_q;
  logic     [SPAN_W-1:0] read_q;
  logic     [SPAN_W-1:0] inside_q;
  logic                  ers_held_q;
  logic                  ers_new;
  logic                  leave;
  sit_tag_t              leave_tag;
  logic                  friendly;
  logic     [       4:0] idle_q;

  assign ers_new   = ers_valid_o && (ers_beat == 2'd0) && !ers_held_q;
  assign leave     = load_valid_o || ers_new;
  assign leave_tag = load_valid_o ? load_tag : ers_tag;
  assign friendly  = ers_ready_i && (ctx_free_i != '0) && (!head_valid || gate_open);

  // Accepted tags in order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_q    <= '0;
      read_q     <= '0;
      inside_q   <= '0;
      ers_held_q <= 1'b0;
      idle_q     <= '0;
    end else begin
      if (vec_valid_i && vec_ready_o) begin
        expected_q[write_q] <= vec_tag;
        write_q <= (write_q == SPAN_W'(SPAN - 1)) ? '0 : write_q + 1'b1;
      end
      if (leave && (inside_q != '0)) begin
        read_q <= (read_q == SPAN_W'(SPAN - 1)) ? '0 : read_q + 1'b1;
      end
      inside_q <= inside_q + SPAN_W'(vec_valid_i && vec_ready_o) - SPAN_W'(leave && (inside_q != '0));
      ers_held_q <= ers_valid_o && (ers_beat == 2'd0) && !ers_ready_i;
      if (leave || (inside_q == '0) || !friendly) idle_q <= '0;
      else if (idle_q != '1) idle_q <= idle_q + 1'b1;
    end
  end

  a_sched_no_phantom :
  assert property (@(posedge clk) disable iff (!rst_n) leave |-> inside_q != '0);
  a_sched_order :
  assert property (@(posedge clk) disable iff (!rst_n) leave |-> leave_tag == expected_q[read_q]);
  a_sched_single_leave :
  assert property (@(posedge clk) disable iff (!rst_n) !(load_valid_o && ers_new));
  a_sched_dec_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) vec_dec_valid_o == leave);
  a_sched_load_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   load_valid_o |-> (32'(load_engine_o) < ENGINES) && (32'(load_ctx_o) < CONTEXTS));
  a_sched_load_free :
  assert property (@(posedge clk) disable iff (!rst_n)
                   load_valid_o |-> ctx_free_i[load_engine_o][load_ctx_o]);
  a_sched_progress :
  assert property (@(posedge clk) disable iff (!rst_n) idle_q <= 5'(PROGRESS_BOUND));

  // Latest dispatch time of the load, from its own slot time
  function automatic logic [TIME_W-1:0] disp_time(input logic [TIME_W-1:0] t_slot,
                                                  input logic [LEVEL_W-1:0] levels);
    return t_slot - TIME_W'(DISP_LEAD) - TIME_W'(4 * levels);
  endfunction

  a_sched_disp_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) load_valid_o |-> $signed(
      disp_time(load_tag.t_slot, load_levels) - cycle_i
  ) >= 0);

  for (genvar index = 0; index < TOTAL; index++) begin : g_stop
    logic              loaded_q;
    logic [TIME_W-1:0] slot_time_q;
    logic [TIME_W-1:0] load_time_q;
    logic [LEVEL_W-1:0] levels_q;
    logic [TIME_W-1:0] margin;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        loaded_q <= 1'b0;
      end else if (load_valid_o && (32'(load_engine_o) * CONTEXTS + 32'(load_ctx_o) == index)) begin
        loaded_q    <= 1'b1;
        slot_time_q <= load_tag.t_slot;
        load_time_q <= cycle_i;
        levels_q    <= load_levels;
      end
    end

    assign margin = cycle_i - TIME_W'(LEAF_BASE) - TIME_W'(4 * levels_q) - load_time_q;

    a_sched_stop_at_deadline :
    assert property (@(posedge clk) disable iff (!rst_n)
                     stop_o[index/CONTEXTS][index%CONTEXTS].deadline |->
                     loaded_q && (cycle_i == slot_time_q - TIME_W'(L_TAIL)) && ($signed(
        margin
    ) >= 0));
    a_sched_stop_busy :
    assert property (@(posedge clk) disable iff (!rst_n)
                     stop_o[index/CONTEXTS][index%CONTEXTS].deadline |->
                     !ctx_free_i[index/CONTEXTS][index%CONTEXTS]);
    a_sched_budget_busy :
    assert property (@(posedge clk) disable iff (!rst_n)
                     stop_o[index/CONTEXTS][index%CONTEXTS].budget |->
                     !ctx_free_i[index/CONTEXTS][index%CONTEXTS]);
  end

  for (genvar pool = 0; pool < 2; pool++) begin : g_pool
    a_sched_pool_floor :
    assert property (@(posedge clk) disable iff (!rst_n) pool_active[pool] |-> ($signed(
        {{6{remainder[pool][POOL_W+1]}}, remainder[pool]}
    ) - $signed(
        {17'd0, reserve[pool]}
    )) >= -FLOOR);
  end

endmodule
