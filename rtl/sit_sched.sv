// ============================================================================
// sit_sched.sv : Vector and erasure queues, engine and lane dispatch, stops
// ============================================================================

module sit_sched
  import sit_pkg::*;
#(
    parameter sit_cfg_t    CFG       = SIT_CFG_DEFAULT,
    parameter type         vec_t     = sit_rvec_t,
    parameter type         load_t    = sit_ctx_load_t,
    parameter type         res_t     = sit_result_t,
    parameter int unsigned ERS_DEPTH = ERS_QUEUE_DEPTH
) (
    input  logic                                                                 clk,
    input  logic                                                                 rst_n,
    input  logic           [                   TIME_W-1:0]                       cycle_i,
    input  sit_desc_full_t [                          1:0]                       applied_desc_i,
    input  logic                                                                 sym_valid_i,
    input  sit_sym_info_t                                                        sym_i,
    input  logic                                                                 vec_valid_i,
    output logic                                                                 vec_ready_o,
    input  vec_t                                                                 vec_i,
    output logic                                                                 rrec_rd_en_o,
    output logic                                                                 rrec_rd_bank_o,
    output logic           [                     SC_W-1:0]                       rrec_rd_sc_o,
    input  sit_rrec_t                                                            rrec_rd_data_i,
    input  logic                                                                 rrec_rd_sc_valid_i,
    output logic                                                                 vec_dec_valid_o,
    output logic                                                                 vec_dec_bank_o,
    input  logic           [                   SLOT_W-1:0]                       slot_ptr_i,
    output logic                                                                 load_valid_o,
    output logic           [$clog2(CFG.NUM_ENGINES+1)-1:0]                       load_engine_o,
    output logic           [                          1:0]                       load_ctx_o,
    output load_t                                                                load_o,
    output logic           [          CFG.NUM_ENGINES-1:0][         LEVEL_W-1:0] load_levels_o,
    output logic           [          CFG.NUM_ENGINES-1:0][          SLOT_W-1:0] load_slot_o,
    output logic                                                                 kb_load_valid_o,
    output logic           [                KB_LANE_W-1:0]                       kb_load_lane_o,
    input  logic           [            CFG.NUM_LANES-1:0]                       kb_lane_free_i,
    output sit_stop_t      [          CFG.NUM_ENGINES-1:0][CFG.NUM_CONTEXTS-1:0] stop_o,
    input  logic           [          CFG.NUM_ENGINES-1:0][CFG.NUM_CONTEXTS-1:0] ctx_free_i,
    input  logic           [          CFG.NUM_ENGINES-1:0]                       pass_valid_i,
    input  logic           [          CFG.NUM_ENGINES-1:0][                 1:0] pass_ctx_i,
    input  logic           [          CFG.NUM_ENGINES-1:0][CFG.NUM_CONTEXTS-1:0] first_leaf_i,
    input  logic           [          CFG.NUM_ENGINES-1:0]                       yield_valid_i,
    input  logic           [          CFG.NUM_ENGINES-1:0][                 1:0] yield_ctx_i,
    output logic                                                                 ers_valid_o,
    input  logic                                                                 ers_ready_i,
    output res_t                                                                 ers_o,
    output logic                                                                 ers_next_valid_o,
    output logic           [                   SLOT_W-1:0]                       ers_next_slot_o,
    output sit_events_t                                                          events_o
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned ENGINES = CFG.NUM_ENGINES;
  localparam int unsigned CONTEXTS = CFG.NUM_CONTEXTS;
  localparam int unsigned CONTEXT_TOTAL = ENGINES * CONTEXTS;
  localparam int unsigned CONTEXT_INDEX_W = (CONTEXT_TOTAL > 1) ? $clog2(CONTEXT_TOTAL) : 1;
  localparam int unsigned ENGINE_W = $clog2(ENGINES + 1);

  localparam int unsigned QUEUE_DEPTH = CFG.QUEUE_DEPTH;
  localparam int unsigned QUEUE_ADDR_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);

  localparam int unsigned HEAD_DEPTH = 4;
  localparam int unsigned HEAD_COUNT_W = $clog2(HEAD_DEPTH + 1);

  localparam int unsigned GATE_WINDOW = CFG.ROB_DEPTH - CFG.ROB_SLACK;

  localparam int unsigned LANES = CFG.NUM_LANES;

  localparam int unsigned POOLS = 2;
  localparam int unsigned REMAINDER_W = POOL_W + 2;
  localparam int unsigned RESERVE_W = $clog2((2 ** SC_W) * LEVELS + 1);
  localparam int unsigned GROUPS = (ENGINES + 3) / 4;
  localparam int unsigned GROUP_SUM_W = 3;
  localparam int unsigned CHARGE_W = $clog2(ENGINES + 1);
  localparam int unsigned WEIGHT_W = $clog2(CONTEXTS * STREAMS + 1);
  localparam int unsigned RELEASE_W = $clog2(ENGINES * CONTEXTS * STREAMS + STREAMS + 1);
  localparam logic [1:0] LAST_BEAT = 2'(RESULT_BEATS - 1);

  // t_disp holds the latest dispatch time, which is t_kb for a K-best vector
  typedef struct packed {
    load_t             load;
    logic              chan_bad;
    logic              kbest;
    logic [TIME_W-1:0] t_disp;
    logic [TIME_W-1:0] t_kb_early;
    logic [TIME_W-1:0] t_stop_early;
  } head_t;

  // ==========================================================================
  // Vector queue
  // ==========================================================================

  logic [ QUEUE_ADDR_W-1:0] queue_write_ptr;
  logic [ QUEUE_ADDR_W-1:0] queue_read_ptr;
  logic [QUEUE_COUNT_W-1:0] queue_count;
  logic [ HEAD_COUNT_W-1:0] occupancy;
  logic                     queue_write;
  logic                     queue_read;
  logic                     queue_read_q;
  vec_t                     queue_data;
  logic                     head_leave;

  assign vec_ready_o = (queue_count < QUEUE_COUNT_W'(QUEUE_DEPTH));
  assign queue_write = vec_valid_i && vec_ready_o;

  // Occupancy counts reads still in the prepare pipeline plus the head buffer
  assign queue_read  = (queue_count != '0) && (occupancy < HEAD_COUNT_W'(HEAD_DEPTH));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_write_ptr <= '0;
      queue_read_ptr  <= '0;
      queue_count     <= '0;
      occupancy       <= '0;
      queue_read_q    <= 1'b0;
    end else begin
      if (queue_write) queue_write_ptr <= queue_write_ptr + 1'b1;
      if (queue_read) queue_read_ptr <= queue_read_ptr + 1'b1;
      queue_count  <= queue_count + QUEUE_COUNT_W'(queue_write) - QUEUE_COUNT_W'(queue_read);
      occupancy    <= occupancy + HEAD_COUNT_W'(queue_read) - HEAD_COUNT_W'(head_leave);
      queue_read_q <= queue_read;
    end
  end

  sit_ram_1r1w #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH($bits(vec_t))
  ) u_queue (
      .clk    (clk),
      .rd_en  (queue_read),
      .rd_addr(queue_read_ptr),
      .rd_data(queue_data),
      .wr_en  (queue_write),
      .wr_addr(queue_write_ptr),
      .wr_data(vec_i)
  );

  // ==========================================================================
  // Prepare and head buffer
  // ==========================================================================

  logic                     prep_valid;
  head_t                    prep_entry;
  logic                     head_valid;
  head_t                    head;

  // Checked by the assertions only, the occupancy limit keeps the buffer from filling
  /* verilator lint_off UNUSEDSIGNAL */
  logic                     head_in_ready;
  logic  [HEAD_COUNT_W-1:0] head_count;
  /* verilator lint_on UNUSEDSIGNAL */

  sit_sched_prepare #(
      .vec_t (vec_t),
      .load_t(load_t)
  ) u_prepare (
      .clk               (clk),
      .rst_n             (rst_n),
      .applied_desc_i    (applied_desc_i),
      .in_valid_i        (queue_read_q),
      .in_i              (queue_data),
      .rrec_rd_en_o      (rrec_rd_en_o),
      .rrec_rd_bank_o    (rrec_rd_bank_o),
      .rrec_rd_sc_o      (rrec_rd_sc_o),
      .rrec_rd_data_i    (rrec_rd_data_i),
      .rrec_rd_sc_valid_i(rrec_rd_sc_valid_i),
      .out_valid_o       (prep_valid),
      .out_load_o        (prep_entry.load),
      .out_chan_bad_o    (prep_entry.chan_bad),
      .out_kbest_o       (prep_entry.kbest),
      .out_t_disp_o      (prep_entry.t_disp),
      .out_t_kb_early_o  (prep_entry.t_kb_early),
      .out_t_stop_early_o(prep_entry.t_stop_early)
  );

  sit_fifo #(
      .WIDTH($bits(head_t)),
      .DEPTH(HEAD_DEPTH)
  ) u_head (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (prep_valid),
      .in_ready (head_in_ready),
      .in_data  (prep_entry),
      .out_valid(head_valid),
      .out_ready(head_leave),
      .out_data (head),
      .count    (head_count)
  );

  // ==========================================================================
  // Dispatch decision
  // ==========================================================================

  logic [  CONTEXT_TOTAL-1:0] ctx_free;
  logic [         SLOT_W-1:0] slot_distance;
  logic [         TIME_W-1:0] disp_distance;
  logic                       gate_open;
  logic                       late;
  logic                       ers_full;
  logic                       free_any;
  logic [CONTEXT_INDEX_W-1:0] free_index;
  logic [       ENGINE_W-1:0] free_engine;
  logic [                1:0] free_ctx;
  logic                       erase_chan;
  logic                       erase_late;
  logic                       dispatch;
  logic                       kb_due;
  logic                       lane_any;
  logic [      KB_LANE_W-1:0] lane_pick;
  logic                       kb_dispatch;

  assign ctx_free      = ctx_free_i;

  assign slot_distance = head.load.tag.slot - slot_ptr_i;
  assign disp_distance = cycle_i - head.t_disp;

  // A slot that has already come reads as negative and opens the gate
  assign gate_open     = ($signed(slot_distance) < $signed(SLOT_W'(GATE_WINDOW)));
  assign late          = !disp_distance[TIME_W-1];
  // Equality with t_kb - 1 needs no carry, so it runs beside the late test
  assign kb_due        = (cycle_i == head.t_kb_early);

  // Lowest free context
  always_comb begin
    free_any    = 1'b0;
    free_index  = '0;
    free_engine = '0;
    free_ctx    = '0;
    for (int engine = ENGINES - 1; engine >= 0; engine--) begin
      for (int ctx = CONTEXTS - 1; ctx >= 0; ctx--) begin
        if (ctx_free_i[engine][ctx]) begin
          free_any    = 1'b1;
          free_index  = CONTEXT_INDEX_W'(engine * CONTEXTS + ctx);
          free_engine = ENGINE_W'(engine);
          free_ctx    = 2'(ctx);
        end
      end
    end
  end

  // Lowest free lane
  always_comb begin
    lane_any  = 1'b0;
    lane_pick = '0;
    for (int lane = LANES - 1; lane >= 0; lane--) begin
      if (kb_lane_free_i[lane]) begin
        lane_any  = 1'b1;
        lane_pick = KB_LANE_W'(lane);
      end
    end
  end

  // An erasure waits only for room in the erasure queue. A K-best head takes
  // neither the gate nor the load spacing, and waits at the head until the
  // cycle before its t_kb.
  assign erase_chan = head_valid && head.chan_bad && !ers_full;
  assign erase_late = head_valid && !head.chan_bad && late && !ers_full;
  assign dispatch = head_valid && !head.kbest && !head.chan_bad && !late && gate_open && free_any
      && !load_valid_o;
  assign kb_dispatch = head_valid && head.kbest && !head.chan_bad && !late && kb_due && lane_any;
  assign head_leave = erase_chan || erase_late || dispatch || kb_dispatch;

  // ==========================================================================
  // Context and lane load
  // ==========================================================================

  load_t                       load_q;
  logic  [         TIME_W-1:0] stop_early_q;
  logic  [CONTEXT_INDEX_W-1:0] load_index;

  // One kept copy of the level count and slot for each engine. Each engine
  // decodes both in its load cycle, and a single register drove all sixteen
  // places through one weak inverter.
  (* keep *)logic [ENGINES-1:0][LEVEL_W-1:0] levels_copy_q;
  (* keep *)logic [ENGINES-1:0][ SLOT_W-1:0] slot_copy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_valid_o    <= 1'b0;
      load_engine_o   <= '0;
      load_ctx_o      <= '0;
      load_index      <= '0;
      kb_load_valid_o <= 1'b0;
      kb_load_lane_o  <= '0;
      vec_dec_valid_o <= 1'b0;
      vec_dec_bank_o  <= 1'b0;
    end else begin
      load_valid_o    <= dispatch;
      kb_load_valid_o <= kb_dispatch;
      vec_dec_valid_o <= head_leave;
      if (head_leave) vec_dec_bank_o <= head.load.tag.bank;
      if (dispatch) begin
        load_engine_o <= free_engine;
        load_ctx_o    <= free_ctx;
        load_index    <= free_index;
      end
      if (kb_dispatch) kb_load_lane_o <= lane_pick;
    end
  end

  // The head is copied whenever present so that only the valid bit waits on the decision
  always_ff @(posedge clk) begin
    if (head_valid) begin
      load_q        <= head.load;
      stop_early_q  <= head.t_stop_early;
      levels_copy_q <= {ENGINES{head.load.n_levels}};
      slot_copy_q   <= {ENGINES{head.load.tag.slot}};
    end
  end

  assign load_o        = load_q;
  assign load_levels_o = levels_copy_q;
  assign load_slot_o   = slot_copy_q;

  // ==========================================================================
  // Erasure queue
  // ==========================================================================

  localparam int unsigned ERS_ADDR_W = $clog2(ERS_DEPTH);
  localparam int unsigned ERS_COUNT_W = $clog2(ERS_DEPTH + 1);

  typedef struct packed {
    sit_tag_t tag;
    logic     chan_bad;
  } erasure_t;

  // Packed, so that the flow keeps the entries as flops
  erasure_t [  ERS_DEPTH-1:0] ers_entries;
  erasure_t                   ers_incoming;
  erasure_t                   ers_oldest;
  erasure_t                   ers_outgoing;
  logic     [ ERS_ADDR_W-1:0] ers_write_ptr;
  logic     [ ERS_ADDR_W-1:0] ers_read_ptr;
  logic     [ERS_COUNT_W-1:0] ers_count;
  logic                       ers_queued;
  logic                       ers_decided;
  logic                       ers_push;
  logic                       ers_send;
  logic                       ers_send_queue;
  logic                       ers_send_direct;
  logic                       ers_next;
  logic     [     SLOT_W-1:0] ers_slot_distance;
  logic                       ers_gate_open;
  logic                       ers_port_free;
  logic     [            1:0] ers_beat;

  if (2 ** ERS_ADDR_W != ERS_DEPTH) begin : g_ers_depth_check
    $error("ERS_DEPTH must be a power of two");
  end

  assign ers_incoming = '{tag: head.load.tag, chan_bad: head.chan_bad};
  assign ers_queued   = (ers_count != '0);
  assign ers_full     = (ers_count == ERS_COUNT_W'(ERS_DEPTH));
  assign ers_decided  = erase_chan || erase_late;
  assign ers_push     = ers_decided && !ers_send_direct;

  // The free entry at the write pointer takes the head in every cycle, so
  // that only the pointer and the count wait on the decision
  always_ff @(posedge clk) begin
    if (head_valid && !ers_full) ers_entries[ers_write_ptr] <= ers_incoming;
  end

  // Oldest entry held in a register, to keep the read select off the send
  // path. An empty queue takes the head, which is dropped unless pushed.
  always_ff @(posedge clk) begin
    if (!ers_queued || (ers_send_queue && (ers_count == ERS_COUNT_W'(1)))) begin
      ers_oldest <= ers_incoming;
    end else if (ers_send_queue) begin
      ers_oldest <= ers_entries[ers_read_ptr+1'b1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ers_write_ptr <= '0;
      ers_read_ptr  <= '0;
      ers_count     <= '0;
    end else begin
      if (ers_push) ers_write_ptr <= ers_write_ptr + 1'b1;
      if (ers_send_queue) ers_read_ptr <= ers_read_ptr + 1'b1;
      ers_count <= ers_count + ERS_COUNT_W'(ers_push) - ERS_COUNT_W'(ers_send_queue);
    end
  end

  // ==========================================================================
  // Erasure port
  // ==========================================================================

  sit_res_head_t ers_head;

  // The oldest entry goes first. Only an empty queue lets the erasure of
  // this cycle's decision through, on the gate test of the decision.
  assign ers_slot_distance = ers_oldest.tag.slot - slot_ptr_i;
  assign ers_gate_open     = ($signed(ers_slot_distance) < $signed(SLOT_W'(GATE_WINDOW)));
  assign ers_port_free     = !ers_valid_o || (ers_ready_i && (ers_beat == LAST_BEAT));
  assign ers_next          = ers_queued ? ers_gate_open : (ers_decided && gate_open);
  assign ers_send_queue    = ers_queued && ers_gate_open && ers_port_free;
  assign ers_send_direct   = !ers_queued && ers_decided && gate_open && ers_port_free;
  assign ers_send          = ers_send_queue || ers_send_direct;
  assign ers_outgoing      = ers_queued ? ers_oldest : ers_incoming;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ers_valid_o <= 1'b0;
      ers_beat    <= '0;
    end else if (ers_send) begin
      ers_valid_o <= 1'b1;
      ers_beat    <= '0;
    end else if (ers_valid_o && ers_ready_i) begin
      if (ers_beat == LAST_BEAT) ers_valid_o <= 1'b0;
      ers_beat <= ers_beat + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (ers_send) begin
      ers_head          <= '0;
      ers_head.tag      <= ers_outgoing.tag;
      ers_head.erasure  <= 1'b1;
      ers_head.chan_bad <= ers_outgoing.chan_bad;
      ers_head.late     <= !ers_outgoing.chan_bad;
      for (int stream = 0; stream < STREAMS; stream++) ers_head.perm[stream] <= PERM_W'(stream);
    end
  end

  always_comb begin
    ers_o      = '0;
    ers_o.head = ers_head;
    ers_o.beat = ers_beat;
  end

  // ==========================================================================
  // Deadline stops
  // ==========================================================================

  logic [CONTEXT_TOTAL-1:0]             armed;
  logic [CONTEXT_TOTAL-1:0][TIME_W-1:0] stop_time;
  logic [CONTEXT_TOTAL-1:0]             stop_hit;
  logic [CONTEXT_TOTAL-1:0]             stop_q;
  logic [CONTEXT_TOTAL-1:0]             stop_fire;

  // Each context compares its own stop time, so out-of-order finishes never delay a stop.
  // The time held is t_stop - 1 because the pulse leaves a register.
  for (genvar index = 0; index < CONTEXT_TOTAL; index++) begin : g_stop
    assign stop_hit[index]  = armed[index] && !ctx_free[index] && (cycle_i == stop_time[index]);
    assign stop_fire[index] = stop_q[index] && !ctx_free[index];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        armed[index]  <= 1'b0;
        stop_q[index] <= 1'b0;
      end else begin
        stop_q[index] <= stop_hit[index];
        if (load_valid_o && (load_index == CONTEXT_INDEX_W'(index))) begin
          armed[index] <= 1'b1;
        end else if (stop_hit[index] || ctx_free[index]) begin
          armed[index] <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (load_valid_o && (load_index == CONTEXT_INDEX_W'(index))) begin
        stop_time[index] <= stop_early_q;
      end
    end

    assign stop_o[index/CONTEXTS][index%CONTEXTS].deadline = stop_fire[index];
  end

  // ==========================================================================
  // Budget pools: context state
  // ==========================================================================

  logic                              event_late;
  logic                              event_chan;

  // A pool load reads only the budget fields, the stream count and the symbol index
  // verilator lint_off UNUSEDSIGNAL
  sit_sym_info_t                     symbol;
  sit_desc_t                         sym_desc;
  // verilator lint_on UNUSEDSIGNAL

  logic          [        POOLS-1:0] pool_load;
  logic          [        POOLS-1:0] pool_exhausted;
  logic          [CONTEXT_TOTAL-1:0] ctx_pool;
  logic          [CONTEXT_TOTAL-1:0] member;
  logic          [CONTEXT_TOTAL-1:0] noleaf;
  logic          [CONTEXT_TOTAL-1:0] sent;
  logic          [CONTEXT_TOTAL-1:0] load_hot;
  logic          [CONTEXT_TOTAL-1:0] ctx_released;
  logic          [CONTEXT_TOTAL-1:0] ctx_unload;
  logic          [CONTEXT_TOTAL-1:0] budget_hit;
  logic          [CONTEXT_TOTAL-1:0] budget_q;
  logic          [CONTEXT_TOTAL-1:0] budget_fire;
  logic          [CONTEXT_TOTAL-1:0] yield_pulse;

  assign symbol   = sym_i;
  assign sym_desc = applied_desc_i[symbol.desc_slot].desc;

  for (genvar pool = 0; pool < POOLS; pool++) begin : g_pool_load
    assign pool_load[pool] = sym_valid_i && (symbol.pool_sel == 1'(pool));
  end

  for (genvar index = 0; index < CONTEXT_TOTAL; index++) begin : g_budget
    assign load_hot[index] = load_valid_o && (load_index == CONTEXT_INDEX_W'(index));
    assign ctx_released[index] = noleaf[index] && (first_leaf_i[index/CONTEXTS][index%CONTEXTS]
                                                   || ctx_free[index]);
    assign ctx_unload[index] = ctx_free[index] || pool_load[ctx_pool[index]];
    assign budget_hit[index] = member[index] && pool_exhausted[ctx_pool[index]] && !sent[index]
        && !yield_pulse[index];
    assign budget_fire[index] = budget_q[index] && !ctx_free[index];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ctx_pool[index] <= 1'b0;
        member[index]   <= 1'b0;
        noleaf[index]   <= 1'b0;
        sent[index]     <= 1'b0;
        budget_q[index] <= 1'b0;
      end else begin
        budget_q[index] <= budget_hit[index];
        if (load_hot[index]) begin
          ctx_pool[index] <= load_q.tag.pool_sel;
          member[index]   <= 1'b1;
          noleaf[index]   <= 1'b1;
          sent[index]     <= 1'b0;
        end else begin
          if (ctx_unload[index]) member[index] <= 1'b0;
          if (ctx_released[index] || pool_load[ctx_pool[index]]) noleaf[index] <= 1'b0;
          if (budget_hit[index] || yield_pulse[index]) sent[index] <= 1'b1;
        end
      end
    end

    assign stop_o[index/CONTEXTS][index%CONTEXTS].budget = budget_fire[index] || yield_pulse[index];
  end

  // ==========================================================================
  // Budget pools: charge and release sums
  // ==========================================================================

  // Stage A holds the events of one cycle, stage B the sums over four engines,
  // stage C the totals. A pool load clears every stage of its pool so that no
  // event of the old symbol reaches the new load.
  logic [POOLS-1:0][      ENGINES-1:0]                  charge_now;
  logic [POOLS-1:0][CONTEXT_TOTAL-1:0]                  release_now;
  logic [POOLS-1:0]                                     erase_release;
  logic [POOLS-1:0][      ENGINES-1:0]                  charge_a;
  logic [POOLS-1:0][CONTEXT_TOTAL-1:0]                  release_a;
  logic [POOLS-1:0]                                     erase_a;
  logic [POOLS-1:0][       GROUPS-1:0][GROUP_SUM_W-1:0] charge_b;
  logic [POOLS-1:0][      ENGINES-1:0][   WEIGHT_W-1:0] release_b;
  logic [POOLS-1:0][     WEIGHT_W-1:0]                  erase_b;
  logic [POOLS-1:0][     CHARGE_W-1:0]                  charge_c;
  logic [POOLS-1:0][    RELEASE_W-1:0]                  release_c;

  logic [POOLS-1:0]                                     pool_active;
  logic [POOLS-1:0][     STREAM_W-1:0]                  pool_streams;
  logic [POOLS-1:0][        SYM_W-1:0]                  pool_symbol;
  logic [POOLS-1:0][  REMAINDER_W-1:0]                  remainder;
  logic [POOLS-1:0][    RESERVE_W-1:0]                  reserve;

  // Charges follow the context named by each engine's pass
  always_comb begin
    charge_now = '0;
    for (int engine = 0; engine < ENGINES; engine++) begin
      for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
        if (pass_valid_i[engine] && (pass_ctx_i[engine] == 2'(ctx))
            && member[engine*CONTEXTS+ctx]) begin
          charge_now[ctx_pool[engine*CONTEXTS+ctx]][engine] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    release_now = '0;
    for (int index = 0; index < CONTEXT_TOTAL; index++) begin
      release_now[ctx_pool[index]][index] = ctx_released[index];
    end
  end

  // In the erasure event cycle the load copy still holds the decided head
  for (genvar pool = 0; pool < POOLS; pool++) begin : g_erase_release
    assign erase_release[pool] = (event_late || event_chan)
                                 && (load_q.tag.pool_sel == 1'(pool))
                                 && (load_q.tag.sym_idx == pool_symbol[pool]);
  end

  logic [POOLS-1:0][   GROUPS-1:0][GROUP_SUM_W-1:0] charge_group;
  logic [POOLS-1:0][  ENGINES-1:0][   WEIGHT_W-1:0] release_weight;
  logic [POOLS-1:0][ WEIGHT_W-1:0]                  erase_weight;
  logic [POOLS-1:0][ CHARGE_W-1:0]                  charge_total;
  logic [POOLS-1:0][RELEASE_W-1:0]                  release_total;

  // Stage B: counts over four engines, and releases weighted by the streams
  always_comb begin
    for (int pool = 0; pool < POOLS; pool++) begin
      for (int group = 0; group < GROUPS; group++) begin
        charge_group[pool][group] = '0;
        for (int lane = 0; lane < 4; lane++) begin
          if (group * 4 + lane < ENGINES) begin
            charge_group[pool][group] += GROUP_SUM_W'(charge_a[pool][group*4+lane]);
          end
        end
      end
      for (int engine = 0; engine < ENGINES; engine++) begin
        release_weight[pool][engine] = '0;
        for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
          if (release_a[pool][engine*CONTEXTS+ctx]) begin
            release_weight[pool][engine] += WEIGHT_W'(pool_streams[pool]);
          end
        end
      end
      erase_weight[pool] = erase_a[pool] ? WEIGHT_W'(pool_streams[pool]) : '0;
    end
  end

  // Stage C: totals
  always_comb begin
    for (int pool = 0; pool < POOLS; pool++) begin
      charge_total[pool]  = '0;
      release_total[pool] = RELEASE_W'(erase_b[pool]);
      for (int group = 0; group < GROUPS; group++) begin
        charge_total[pool] += CHARGE_W'(charge_b[pool][group]);
      end
      for (int engine = 0; engine < ENGINES; engine++) begin
        release_total[pool] += RELEASE_W'(release_b[pool][engine]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      charge_a  <= '0;
      release_a <= '0;
      erase_a   <= '0;
      charge_b  <= '0;
      release_b <= '0;
      erase_b   <= '0;
      charge_c  <= '0;
      release_c <= '0;
    end else begin
      for (int pool = 0; pool < POOLS; pool++) begin
        if (pool_load[pool]) begin
          charge_a[pool]  <= '0;
          release_a[pool] <= '0;
          erase_a[pool]   <= 1'b0;
          charge_b[pool]  <= '0;
          release_b[pool] <= '0;
          erase_b[pool]   <= '0;
          charge_c[pool]  <= '0;
          release_c[pool] <= '0;
        end else begin
          charge_a[pool]  <= charge_now[pool];
          release_a[pool] <= release_now[pool];
          erase_a[pool]   <= erase_release[pool];
          charge_b[pool]  <= charge_group[pool];
          release_b[pool] <= release_weight[pool];
          erase_b[pool]   <= erase_weight[pool];
          charge_c[pool]  <= charge_total[pool];
          release_c[pool] <= release_total[pool];
        end
      end
    end
  end

  // ==========================================================================
  // Budget pools: remainder, reserve and exhaustion
  // ==========================================================================

  logic [RESERVE_W-1:0] load_reserve;
  logic [    POOLS-1:0] exhaust_now;
  logic                 event_pool;

  assign load_reserve = (RESERVE_W'(symbol.n_vec) * RESERVE_W'(sym_desc.n_streams)) << 1;

  for (genvar pool = 0; pool < POOLS; pool++) begin : g_pool
    assign exhaust_now[pool] = pool_active[pool] && !pool_exhausted[pool] && !pool_load[pool]
        && ($signed(
        remainder[pool]
    ) <= $signed(
        REMAINDER_W'(reserve[pool])
    ));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pool_active[pool]    <= 1'b0;
        pool_streams[pool]   <= '0;
        pool_symbol[pool]    <= '0;
        remainder[pool]      <= '0;
        reserve[pool]        <= '0;
        pool_exhausted[pool] <= 1'b0;
      end else if (pool_load[pool]) begin
        pool_active[pool]    <= (sym_desc.budget_policy == BUDGET_POOLED);
        pool_streams[pool]   <= sym_desc.n_streams;
        pool_symbol[pool]    <= symbol.sym_idx;
        remainder[pool]      <= REMAINDER_W'(sym_desc.pool_size);
        reserve[pool]        <= load_reserve;
        pool_exhausted[pool] <= 1'b0;
      end else begin
        remainder[pool] <= remainder[pool] - REMAINDER_W'(charge_c[pool]);
        reserve[pool]   <= reserve[pool] - RESERVE_W'({release_c[pool], 1'b0});
        if (exhaust_now[pool]) pool_exhausted[pool] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_pool <= 1'b0;
    end else begin
      event_pool <= |exhaust_now;
    end
  end

  // ==========================================================================
  // Yield stops
  // ==========================================================================

  // The decision registers only the pick and its valid bit. The pulse and
  // the sent flag follow from the pick in the next cycle, and yield_pulse
  // stands in for the sent flag there, so the late test drives two flops
  // instead of one per context.
  logic                                            yield_hold;
  logic [  CONTEXT_TOTAL-1:0]                      yield_allowed;
  logic [        ENGINES-1:0]                      yield_ok;
  logic [        ENGINES-1:0][CONTEXT_INDEX_W-1:0] yield_index;
  logic                                            yield_any;
  logic [CONTEXT_INDEX_W-1:0]                      yield_pick;
  logic                                            yield_now;
  logic                                            yield_q;
  logic [CONTEXT_INDEX_W-1:0]                      yield_pick_q;

  for (genvar index = 0; index < CONTEXT_TOTAL; index++) begin : g_yield_allowed
    assign yield_allowed[index] = member[index] && !sent[index] && pool_active[ctx_pool[index]]
        && !pool_exhausted[ctx_pool[index]];
  end

  // Offer of each engine
  always_comb begin
    for (int engine = 0; engine < ENGINES; engine++) begin
      yield_ok[engine]    = 1'b0;
      yield_index[engine] = CONTEXT_INDEX_W'(engine * CONTEXTS);
      for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
        if (yield_ctx_i[engine] == 2'(ctx)) begin
          yield_ok[engine]    = yield_valid_i[engine] && yield_allowed[engine*CONTEXTS+ctx];
          yield_index[engine] = CONTEXT_INDEX_W'(engine * CONTEXTS + ctx);
        end
      end
    end
  end

  // Lowest engine
  always_comb begin
    yield_any  = 1'b0;
    yield_pick = '0;
    for (int engine = ENGINES - 1; engine >= 0; engine--) begin
      if (yield_ok[engine]) begin
        yield_any  = 1'b1;
        yield_pick = yield_index[engine];
      end
    end
  end

  assign yield_now = head_valid && !head.kbest && !head.chan_bad && !late && gate_open && !free_any
      && !yield_hold && yield_any;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      yield_hold <= 1'b0;
      yield_q    <= 1'b0;
    end else begin
      yield_q <= yield_now;
      if (yield_now) yield_hold <= 1'b1;
      else if (head_leave) yield_hold <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    yield_pick_q <= yield_pick;
  end

  for (genvar index = 0; index < CONTEXT_TOTAL; index++) begin : g_yield_pulse
    assign yield_pulse[index] = yield_q && (yield_pick_q == CONTEXT_INDEX_W'(index));
  end

  // ==========================================================================
  // Events
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_late <= 1'b0;
      event_chan <= 1'b0;
    end else begin
      event_late <= erase_late;
      event_chan <= erase_chan;
    end
  end

  always_comb begin
    events_o                = '0;
    events_o.late_dispatch  = event_late;
    events_o.chan_not_ready = event_chan;
    events_o.deadline_stop  = |stop_fire;
    events_o.pool_exhausted = event_pool;
  end

  // ==========================================================================
  // Next erasure
  // ==========================================================================

  // The LLR unit grants an erasure waiting behind the port's result with that
  // result's last beat, so that erasures can leave one every four cycles
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ers_next_valid_o <= 1'b0;
    end else begin
      ers_next_valid_o <= ers_next && ers_valid_o;
    end
  end

  always_ff @(posedge clk) begin
    ers_next_slot_o <= ers_outgoing.tag.slot;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic [ TIME_W-1:0] disp_q;
  logic [ENGINES-1:0] pass_context_ok;

  // A pass names an existing context of its engine
  always_comb begin
    for (int engine = 0; engine < ENGINES; engine++) begin
      pass_context_ok[engine] = 32'(pass_ctx_i[engine]) < CONTEXTS;
    end
  end
  logic [CONTEXT_TOTAL-1:0] stopped;

  always_ff @(posedge clk) begin
    if (head_valid) disp_q <= head.t_disp;
  end

  logic [CONTEXT_TOTAL-1:0] budgeted;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stopped  <= '0;
      budgeted <= '0;
    end else begin
      for (int index = 0; index < CONTEXT_TOTAL; index++) begin
        if (load_valid_o && (load_index == CONTEXT_INDEX_W'(index))) begin
          stopped[index]  <= 1'b0;
          budgeted[index] <= 1'b0;
        end else begin
          if (stop_fire[index]) stopped[index] <= 1'b1;
          if (budget_fire[index] || yield_pulse[index]) budgeted[index] <= 1'b1;
        end
      end
    end
  end

  a_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
                   queue_write |-> queue_count < QUEUE_COUNT_W'(QUEUE_DEPTH));
  a_queue_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count <= QUEUE_COUNT_W'(QUEUE_DEPTH));
  a_occupancy_range :
  assert property (@(posedge clk) disable iff (!rst_n) occupancy <= HEAD_COUNT_W'(HEAD_DEPTH));
  a_head_space :
  assert property (@(posedge clk) disable iff (!rst_n) prep_valid |-> head_in_ready);
  a_head_within_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n) head_count <= occupancy);
  a_vec_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   vec_valid_i && !vec_ready_o |=> vec_valid_i && $stable(
      vec_i
  ));
  a_load_free :
  assert property (@(posedge clk) disable iff (!rst_n) load_valid_o |-> ctx_free[load_index]);
  a_load_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) load_valid_o |=> !load_valid_o);
  a_load_taken :
  assert property (@(posedge clk) disable iff (!rst_n) load_valid_o |=> !ctx_free[load_index]);
  a_load_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) load_valid_o |-> $signed(
      cycle_i - disp_q
  ) <= 0);
  a_one_leave :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {erase_chan, erase_late, dispatch, kb_dispatch}
  ));

  // Erasure queue, against a model that numbers the erasures in decision order
  logic     [ERS_ADDR_W-1:0]             ers_model_in;
  logic     [ERS_ADDR_W-1:0]             ers_model_out;
  erasure_t [ ERS_DEPTH-1:0]             ers_model;
  logic     [ ERS_DEPTH-1:0][TIME_W-1:0] ers_model_cycle;
  logic                                  ers_sent_q;
  logic     [    SLOT_W-1:0]             slot_ptr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ers_model_in  <= '0;
      ers_model_out <= '0;
      ers_sent_q    <= 1'b0;
    end else begin
      if (ers_push) begin
        ers_model[ers_model_in]       <= ers_incoming;
        ers_model_cycle[ers_model_in] <= cycle_i;
        ers_model_in                  <= ers_model_in + 1'b1;
      end
      if (ers_send_queue) ers_model_out <= ers_model_out + 1'b1;
      ers_sent_q <= ers_send;
    end
  end

  always_ff @(posedge clk) slot_ptr_q <= slot_ptr_i;

  a_ers_no_push_full :
  assert property (@(posedge clk) disable iff (!rst_n) ers_push |-> !ers_full);
  a_ers_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) ers_count <= ERS_COUNT_W'(ERS_DEPTH));
  a_ers_count_ptr :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ers_write_ptr == ers_read_ptr + ERS_ADDR_W'(ers_count));
  a_ers_oldest :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ers_count != '0 |-> ers_oldest == ers_entries[ers_read_ptr]);
  a_ers_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ers_send_queue |-> ers_oldest == ers_model[ers_model_out]);
  a_ers_direct_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ers_send_direct |-> !ers_queued && ers_decided && !ers_push);
  a_ers_entered_before :
  assert property (@(posedge clk) disable iff (!rst_n) ers_send_queue |-> $signed(
      cycle_i - ers_model_cycle[ers_model_out]
  ) > 0);
  a_ers_head_leaves :
  assert property (@(posedge clk) disable iff (!rst_n)
                   head_valid && (head.chan_bad || late) && !ers_full |-> ers_decided);
  a_ers_sent_gate :
  assert property (@(posedge clk) disable iff (!rst_n) ers_sent_q |-> $signed(
      ers_o.head.tag.slot - slot_ptr_q
  ) < $signed(
      SLOT_W'(GATE_WINDOW)
  ));
  a_ers_sent_shown :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ers_sent_q |-> ers_valid_o && (ers_beat == 2'd0));
  a_ers_waits_for_port :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ers_valid_o && !(ers_ready_i && (ers_beat == LAST_BEAT)) |=> !ers_sent_q);
  a_ers_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ers_valid_o && !ers_ready_i |=> ers_valid_o && $stable(
      ers_o
  ));
  a_ers_beat_step :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ers_valid_o && ers_ready_i && (ers_beat != LAST_BEAT) |=>
                   ers_valid_o && (ers_beat == $past(
      ers_beat
  ) + 1'b1) && $stable(
      ers_o.head
  ));
  a_ers_first_beat :
  assert property (@(posedge clk) disable iff (!rst_n) ers_valid_o && !$past(
      ers_valid_o
  ) |-> ers_beat == 2'd0);
  a_ers_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ers_valid_o |-> ers_o.head.erasure && (ers_o.head.chan_bad != ers_o.head.late));
  a_next_erasure_shown :
  assert property (@(posedge clk) disable iff (!rst_n) ers_next_valid_o |-> $past(ers_valid_o));
  a_next_erasure_placed :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ers_next_valid_o && ers_valid_o && ers_ready_i && (ers_beat == LAST_BEAT) |=>
                   ers_valid_o && (ers_beat == 2'd0)
                   && (ers_o.head.tag.slot == $past(
      ers_next_slot_o
  )));

  // Lane loads
  logic              kbest_q;
  logic [TIME_W-1:0] kb_early_q;
  logic [ LANES-1:0] lane_free_q;

  always_ff @(posedge clk) begin
    if (head_valid) begin
      kbest_q    <= head.kbest;
      kb_early_q <= head.t_kb_early;
    end
    lane_free_q <= kb_lane_free_i;
  end

  a_kb_lane_exists :
  assert property (@(posedge clk) disable iff (!rst_n)
                   kb_load_valid_o |-> 32'(kb_load_lane_o) < LANES);
  a_kb_lane_free :
  assert property (@(posedge clk) disable iff (!rst_n)
                   kb_load_valid_o |-> lane_free_q[kb_load_lane_o]);
  a_kb_at_t_kb :
  assert property (@(posedge clk) disable iff (!rst_n)
                   kb_load_valid_o |-> cycle_i == kb_early_q + 1'b1);
  a_kb_alone :
  assert property (@(posedge clk) disable iff (!rst_n) kb_load_valid_o |-> !load_valid_o);
  a_kb_only_kbest :
  assert property (@(posedge clk) disable iff (!rst_n) kb_load_valid_o |-> kbest_q);
  a_load_not_kbest :
  assert property (@(posedge clk) disable iff (!rst_n) load_valid_o |-> !kbest_q);
  a_kb_due_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
                   head_valid && head.kbest && kb_due |-> !late);
  a_kb_no_yield :
  assert property (@(posedge clk) disable iff (!rst_n) yield_now |-> !head.kbest);

  for (genvar index = 0; index < CONTEXT_TOTAL; index++) begin : g_stop_check
    a_one_stop :
    assert property (@(posedge clk) disable iff (!rst_n) stop_fire[index] |-> !stopped[index]);
    a_stop_busy :
    assert property (@(posedge clk) disable iff (!rst_n) stop_fire[index] |-> !ctx_free[index]);
    a_one_budget :
    assert property (@(posedge clk) disable iff (!rst_n)
                     budget_fire[index] || yield_pulse[index] |-> !budgeted[index]);
    a_budget_busy :
    assert property (@(posedge clk) disable iff (!rst_n) budget_fire[index] |-> !ctx_free[index]);
  end

  for (genvar pool = 0; pool < POOLS; pool++) begin : g_pool_check
    a_reserve_no_wrap :
    assert property (@(posedge clk) disable iff (!rst_n)
                     !pool_load[pool] |-> {1'b0, reserve[pool]} >= (RESERVE_W + 1)'({
      release_c[pool], 1'b0
    }));
    a_exhausted_active :
    assert property (@(posedge clk) disable iff (!rst_n) pool_exhausted[pool] |-> pool_active[pool]);
  end

  a_pass_context :
  assert property (@(posedge clk) disable iff (!rst_n) (pass_valid_i & ~pass_context_ok) == '0);

  // Yield stops
  logic [CONTEXT_TOTAL-1:0] pooled_q;

  always_ff @(posedge clk) begin
    for (int index = 0; index < CONTEXT_TOTAL; index++) begin
      pooled_q[index] <= member[index] && pool_active[ctx_pool[index]]
          && !pool_exhausted[ctx_pool[index]];
    end
  end

  a_yield_none_free :
  assert property (@(posedge clk) disable iff (!rst_n) yield_now |-> ctx_free == '0);
  a_yield_one_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) yield_now |-> !yield_hold);
  a_yield_head_waits :
  assert property (@(posedge clk) disable iff (!rst_n) yield_hold |-> head_valid);
  a_yield_no_leave :
  assert property (@(posedge clk) disable iff (!rst_n) yield_now |-> !head_leave);

  for (genvar index = 0; index < CONTEXT_TOTAL; index++) begin : g_yield_check
    a_yield_offered :
    assert property (@(posedge clk) disable iff (!rst_n) yield_pulse[index] |-> $past(
        yield_valid_i[index/CONTEXTS] && (yield_ctx_i[index/CONTEXTS] == 2'(index % CONTEXTS))
    ));
    a_yield_busy :
    assert property (@(posedge clk) disable iff (!rst_n) yield_pulse[index] |-> !ctx_free[index]);
    a_yield_pooled :
    assert property (@(posedge clk) disable iff (!rst_n) yield_pulse[index] |-> pooled_q[index]);
  end
`endif

endmodule
