// ============================================================================
// sit_fv_sched_sva.sv : Dispatch order, rate, ownership, deadline and pool checks
// ============================================================================

module sit_fv_sched_sva
  import sit_pkg::*;
#(
    parameter int unsigned ENGINES     = 16,
    parameter int unsigned CONTEXTS    = 4,
    parameter int unsigned QUEUE_DEPTH = 1024,
    parameter int unsigned LANES       = 1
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
    input logic                                            head_chan_bad,
    input logic                                            late,
    input logic                                            queue_waiting,
    input logic      [                  1:0]               pool_active,
    input logic      [                  1:0][  POOL_W+1:0] remainder,
    input logic      [                  1:0][        14:0] reserve,
    // Lane loads and the K-best flag of the head, low where not bound
    input logic                                            kb_load_valid_o = 1'b0,
    input logic                                            head_kbest = 1'b0,
    // The t_kb compare of the head and the lanes that are free
    input logic                                            kb_due = 1'b0,
    input logic      [                LANES-1:0]             kb_lane_free_i = '1,
    input logic      [            KB_LANE_W-1:0]             kb_load_lane_o = '0
);

  localparam int unsigned TOTAL = ENGINES * CONTEXTS;
  localparam int unsigned SPAN = QUEUE_DEPTH + 8;
  localparam int unsigned SPAN_W = $clog2(SPAN + 1);
  localparam int unsigned ERS_SPAN = ERS_QUEUE_DEPTH + 1;
  localparam int unsigned ERS_SPAN_W = $clog2(ERS_SPAN + 1);
  localparam int unsigned PROGRESS_BOUND = 12;
  localparam int unsigned DISP_LEAD = L_TAIL + LEAF_BASE;

  // Largest overshoot of a pool below its reserve: the exhausting cycle, six
  // cycles of passes up to the obeyed pulse, and L passes of every context
  // still on its way to a first leaf
  localparam int FLOOR = 7 * ENGINES - 1 + TOTAL * LEVELS;

  // Accepted vectors in order, with their acceptance cycle
  typedef struct packed {
    sit_tag_t          tag;
    logic [TIME_W-1:0] cycle;
  } accepted_t;

  accepted_t                  accepted_q   [    SPAN];
  logic      [    SPAN_W-1:0] write_q;
  logic      [    SPAN_W-1:0] read_q;
  logic      [    SPAN_W-1:0] inside_q;
  sit_tag_t                   erased_q     [ERS_SPAN];
  logic      [ERS_SPAN_W-1:0] ers_write_q;
  logic      [ERS_SPAN_W-1:0] ers_read_q;
  logic      [ERS_SPAN_W-1:0] ers_inside_q;
  logic                       ers_held_q;
  logic                       ers_new;
  logic                       leave;
  logic                       erased;
  logic                       ers_room;
  logic                       ers_direct;
  sit_tag_t                   ers_expected;
  logic                       friendly;
  logic      [           4:0] idle_q;

  // A vector leaves the head in its decision cycle and is seen in the cycle
  // after it, with its tag in the load copy. An erasure then waits in the
  // erasure queue, and its result must follow the erasures decided before
  // it. A lane load presents the same load copy as an engine load. A K-best
  // head waits for its dispatch time, so progress is not asked of it.
  assign leave = vec_dec_valid_o;
  assign erased = vec_dec_valid_o && !load_valid_o && !kb_load_valid_o;
  assign ers_new = ers_valid_o && (ers_beat == 2'd0) && !ers_held_q;

  // An erasure that finds the list empty can be presented in the cycle in
  // which it is seen, and then never enters the list
  assign ers_direct = ers_new && erased && (ers_inside_q == '0);
  assign ers_expected = (ers_inside_q != '0) ? erased_q[ers_read_q] : load_tag;

  // The list lags the unit's erasure queue by at most the erasure decided in
  // the cycle before, so a list below the queue depth less one leaves room
  assign ers_room = ers_inside_q < ERS_SPAN_W'(ERS_QUEUE_DEPTH - 1);
  assign friendly = (ctx_free_i != '0) && ers_room && (!head_valid || (gate_open && !head_kbest));

  // Order tracking
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_q      <= '0;
      read_q       <= '0;
      inside_q     <= '0;
      ers_write_q  <= '0;
      ers_read_q   <= '0;
      ers_inside_q <= '0;
      ers_held_q   <= 1'b0;
      idle_q       <= '0;
    end else begin
      if (vec_valid_i && vec_ready_o) begin
        accepted_q[write_q] <= '{tag: vec_tag, cycle: cycle_i};
        write_q <= (write_q == SPAN_W'(SPAN - 1)) ? '0 : write_q + 1'b1;
      end
      if (leave && (inside_q != '0)) begin
        read_q <= (read_q == SPAN_W'(SPAN - 1)) ? '0 : read_q + 1'b1;
      end
      inside_q <= inside_q + SPAN_W'(vec_valid_i && vec_ready_o) - SPAN_W'(leave && (inside_q != '0));

      if (erased && !ers_direct) begin
        erased_q[ers_write_q] <= load_tag;
        ers_write_q <= (ers_write_q == ERS_SPAN_W'(ERS_SPAN - 1)) ? '0 : ers_write_q + 1'b1;
      end
      if (ers_new && (ers_inside_q != '0)) begin
        ers_read_q <= (ers_read_q == ERS_SPAN_W'(ERS_SPAN - 1)) ? '0 : ers_read_q + 1'b1;
      end
      ers_inside_q <= ers_inside_q + ERS_SPAN_W'(erased && !ers_direct)
          - ERS_SPAN_W'(ers_new && (ers_inside_q != '0));

      ers_held_q <= ers_valid_o && (ers_beat == 2'd0) && !ers_ready_i;
      if (leave || (inside_q == '0) || !friendly) idle_q <= '0;
      else if (idle_q != '1) idle_q <= idle_q + 1'b1;
    end
  end

  a_sched_no_phantom :
  assert property (@(posedge clk) disable iff (!rst_n) leave |-> inside_q != '0);
  a_sched_order :
  assert property (@(posedge clk) disable iff (!rst_n) leave |-> load_tag == accepted_q[read_q].tag);
  a_sched_single_leave :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({load_valid_o, kb_load_valid_o}));
  a_sched_dec_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
                   load_valid_o || kb_load_valid_o |-> vec_dec_valid_o);
  a_sched_ers_no_phantom :
  assert property (@(posedge clk) disable iff (!rst_n) ers_new |-> (ers_inside_q != '0) || erased);
  a_sched_ers_order :
  assert property (@(posedge clk) disable iff (!rst_n) ers_new |-> ers_tag == ers_expected);
  a_sched_ers_capacity :
  assert property (@(posedge clk) disable iff (!rst_n) ers_inside_q <= ERS_SPAN_W'(ERS_QUEUE_DEPTH));
  a_sched_load_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   load_valid_o |-> (32'(load_engine_o) < ENGINES) && (32'(load_ctx_o) < CONTEXTS));
  a_sched_load_free :
  assert property (@(posedge clk) disable iff (!rst_n)
                   load_valid_o |-> ctx_free_i[load_engine_o][load_ctx_o]);
  a_sched_progress :
  assert property (@(posedge clk) disable iff (!rst_n) idle_q <= 5'(PROGRESS_BOUND));

  // ==========================================================================
  // Dispatch rate
  // ==========================================================================

  localparam int unsigned READ_TO_LOAD = 9;
  localparam int unsigned ACCEPT_TO_LOAD = READ_TO_LOAD + 1;

  logic        dispatch_hold;
  logic        rate_hold;
  logic [ 3:0] rate_age_q;
  logic        rate_armed_q;
  logic [ 2:0] load_gap_q;
  int unsigned rate_loads;

  // The erasure port is left out, because no erasure leaves while the head
  // is searchable and in time.
  assign dispatch_hold = (ctx_free_i != '0)
                         && (!head_valid || (gate_open && !head_chan_bad && !late && !head_kbest));
  assign rate_hold     = dispatch_hold && queue_waiting;

  // The gap is checked only after a load that comes at least READ_TO_LOAD
  // cycles into an unbroken hold. Vectors read from the queue before the
  // backlog began can still be in the prepare pipeline until then, and the
  // gaps they leave are longer.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rate_age_q   <= '0;
      rate_armed_q <= 1'b0;
      load_gap_q   <= '0;
      rate_loads   <= 0;
    end else begin
      if (!rate_hold) begin
        rate_age_q   <= '0;
        rate_armed_q <= 1'b0;
      end else begin
        if (rate_age_q != '1) rate_age_q <= rate_age_q + 1'b1;
        if (load_valid_o && (rate_age_q >= 4'(READ_TO_LOAD))) rate_armed_q <= 1'b1;
        if (load_valid_o && rate_armed_q) rate_loads <= rate_loads + 1;
      end
      if (load_valid_o) load_gap_q <= '0;
      else if (load_gap_q != '1) load_gap_q <= load_gap_q + 1'b1;
    end
  end

  a_sched_rate :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rate_armed_q && rate_hold |-> load_valid_o || (load_gap_q < 3'(ROT_INTERVAL - 1)));

  // A load comes at most ACCEPT_TO_LOAD cycles after its vector was accepted
  // or ROT_INTERVAL cycles after the load before it, whichever is later, when
  // the hold has lasted since the acceptance
  logic [TIME_W-1:0] break_time_q;
  logic [TIME_W-1:0] last_load_q;
  logic              broken_q;
  logic              loaded_once_q;
  logic [TIME_W-1:0] load_accept_time;
  logic              latency_checked;
  int unsigned       latency_loads;
  int unsigned       total_loads;

  assign load_accept_time = accepted_q[read_q].cycle;
  assign latency_checked  = load_valid_o
                            && (!broken_q || ($signed(load_accept_time - break_time_q) > 0));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      broken_q      <= 1'b0;
      loaded_once_q <= 1'b0;
      latency_loads <= 0;
      total_loads   <= 0;
    end else begin
      if (!dispatch_hold) begin
        broken_q     <= 1'b1;
        break_time_q <= cycle_i;
      end
      if (load_valid_o) begin
        loaded_once_q <= 1'b1;
        last_load_q   <= cycle_i;
        total_loads   <= total_loads + 1;
      end
      if (latency_checked) latency_loads <= latency_loads + 1;
    end
  end

  a_sched_rate_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
                   latency_checked |->
                   (cycle_i - load_accept_time <= TIME_W'(ACCEPT_TO_LOAD))
                   || (loaded_once_q && (cycle_i - last_load_q <= TIME_W'(ROT_INTERVAL))));

  final
    $display("sit_fv_sched_sva: %0d loads, rate checked on %0d with a backlog, latency on %0d",
             total_loads, rate_loads, latency_loads);

  // ==========================================================================
  // Dispatch time and stops
  // ==========================================================================

  // Latest dispatch time of the load, from its own slot time
  function automatic logic [TIME_W-1:0] disp_time(input logic [TIME_W-1:0] t_slot,
                                                  input logic [LEVEL_W-1:0] levels);
    return t_slot - TIME_W'(DISP_LEAD) - TIME_W'(4 * levels);
  endfunction

  a_sched_disp_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) load_valid_o |-> $signed(
      disp_time(load_tag.t_slot, load_levels) - cycle_i
  ) >= 0);

  // A lane load comes exactly at t_kb of its vector
  a_sched_lane_at_t_kb :
  assert property (@(posedge clk) disable iff (!rst_n)
                   kb_load_valid_o |-> cycle_i == load_tag.t_slot - TIME_W'(L_TAIL + L_KB));

  // ==========================================================================
  // Lanes
  // ==========================================================================

  // In the decision cycle of a K-best head (the cycle before its t_kb), the
  // last lane load lies at least the shortest K-best cadence before the
  // load that the head makes, and a lane is free. Both hold while the
  // admission rules hold and every K-best descriptor keeps that cadence.
  localparam int unsigned KB_SPACING = kb_cadence_min(LANES);

  logic              kb_decision;
  logic              lane_loaded_q;
  logic [TIME_W-1:0] lane_load_q;
  // Counts run across resets
  int unsigned       kb_decisions = 0;

  assign kb_decision = head_valid && head_kbest && !head_chan_bad && kb_due;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_loaded_q <= 1'b0;
    end else if (kb_load_valid_o) begin
      lane_loaded_q <= 1'b1;
      lane_load_q   <= cycle_i;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && kb_decision) kb_decisions <= kb_decisions + 1;
  end

  a_sched_lane_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
                   kb_decision && lane_loaded_q |->
                   cycle_i + 1'b1 - lane_load_q >= TIME_W'(KB_SPACING));
  a_sched_lane_at_due :
  assert property (@(posedge clk) disable iff (!rst_n) kb_decision |-> kb_lane_free_i != '0);

  // A lane load follows a decision that found a free lane, to the lowest one
  logic [KB_LANE_W-1:0] lowest_lane;

  always_comb begin
    lowest_lane = '0;
    for (int lane = LANES - 1; lane >= 0; lane--) begin
      if (kb_lane_free_i[lane]) lowest_lane = KB_LANE_W'(lane);
    end
  end

  a_sched_lane_after_decision :
  assert property (@(posedge clk) disable iff (!rst_n)
                   kb_load_valid_o |-> $past(kb_decision && (kb_lane_free_i != '0)));
  a_sched_lane_lowest :
  assert property (@(posedge clk) disable iff (!rst_n)
                   kb_load_valid_o |-> kb_load_lane_o == $past(lowest_lane));

  final $display("sit_fv_sched_sva: %0d K-best decisions", kb_decisions);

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
