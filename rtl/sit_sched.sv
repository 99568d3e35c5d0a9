// ============================================================================
// sit_sched.sv : Vector queue, context dispatch and deadline stops
// ============================================================================

module sit_sched
  import sit_pkg::*;
#(
    parameter sit_cfg_t CFG    = SIT_CFG_DEFAULT,
    parameter type      vec_t  = sit_rvec_t,
    parameter type      load_t = sit_ctx_load_t,
    parameter type      res_t  = sit_result_t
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
    output sit_stop_t      [          CFG.NUM_ENGINES-1:0][CFG.NUM_CONTEXTS-1:0] stop_o,
    input  logic           [          CFG.NUM_ENGINES-1:0][CFG.NUM_CONTEXTS-1:0] ctx_free_i,
    input  logic           [          CFG.NUM_ENGINES-1:0]                       pass_valid_i,
    input  logic           [          CFG.NUM_ENGINES-1:0][                 1:0] pass_ctx_i,
    input  logic           [          CFG.NUM_ENGINES-1:0][CFG.NUM_CONTEXTS-1:0] first_leaf_i,
    output logic                                                                 ers_valid_o,
    input  logic                                                                 ers_ready_i,
    output res_t                                                                 ers_o,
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
  localparam logic [1:0] LAST_BEAT = 2'(RESULT_BEATS - 1);

  typedef struct packed {
    load_t             load;
    logic              chan_bad;
    logic [TIME_W-1:0] t_disp;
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
      .out_t_disp_o      (prep_entry.t_disp),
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
  logic                       ers_free;
  logic [                1:0] ers_beat;
  logic                       free_any;
  logic [CONTEXT_INDEX_W-1:0] free_index;
  logic [       ENGINE_W-1:0] free_engine;
  logic [                1:0] free_ctx;
  logic                       erase_chan;
  logic                       erase_late;
  logic                       dispatch;

  assign ctx_free      = ctx_free_i;

  assign slot_distance = head.load.tag.slot - slot_ptr_i;
  assign disp_distance = cycle_i - head.t_disp;

  // A slot that has already come reads as negative and opens the gate
  assign gate_open     = ($signed(slot_distance) < $signed(SLOT_W'(GATE_WINDOW)));
  assign late          = !disp_distance[TIME_W-1];
  assign ers_free      = !ers_valid_o || (ers_ready_i && (ers_beat == LAST_BEAT));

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

  assign erase_chan = head_valid && head.chan_bad && gate_open && ers_free;
  assign erase_late = head_valid && !head.chan_bad && late && gate_open && ers_free;
  assign dispatch = head_valid && !head.chan_bad && !late && gate_open && free_any && !load_valid_o;
  assign head_leave = erase_chan || erase_late || dispatch;

  // ==========================================================================
  // Context load
  // ==========================================================================

  load_t                       load_q;
  logic  [         TIME_W-1:0] stop_early_q;
  logic  [CONTEXT_INDEX_W-1:0] load_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_valid_o    <= 1'b0;
      load_engine_o   <= '0;
      load_ctx_o      <= '0;
      load_index      <= '0;
      vec_dec_valid_o <= 1'b0;
      vec_dec_bank_o  <= 1'b0;
    end else begin
      load_valid_o    <= dispatch;
      vec_dec_valid_o <= head_leave;
      if (head_leave) vec_dec_bank_o <= head.load.tag.bank;
      if (dispatch) begin
        load_engine_o <= free_engine;
        load_ctx_o    <= free_ctx;
        load_index    <= free_index;
      end
    end
  end

  // The head is copied whenever present so that only the valid bit waits on the decision
  always_ff @(posedge clk) begin
    if (head_valid) begin
      load_q       <= head.load;
      stop_early_q <= head.t_stop_early;
    end
  end

  assign load_o = load_q;

  // ==========================================================================
  // Erasure port
  // ==========================================================================

  sit_res_head_t ers_head;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ers_valid_o <= 1'b0;
      ers_beat    <= '0;
    end else if (erase_chan || erase_late) begin
      ers_valid_o <= 1'b1;
      ers_beat    <= '0;
    end else if (ers_valid_o && ers_ready_i) begin
      if (ers_beat == LAST_BEAT) ers_valid_o <= 1'b0;
      ers_beat <= ers_beat + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (erase_chan || erase_late) begin
      ers_head          <= '0;
      ers_head.tag      <= head.load.tag;
      ers_head.erasure  <= 1'b1;
      ers_head.chan_bad <= erase_chan;
      ers_head.late     <= erase_late;
      for (int stream = 0; stream < STREAMS; stream++) begin
        ers_head.perm[stream] <= 2'(stream);
      end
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
    assign stop_o[index/CONTEXTS][index%CONTEXTS].budget   = 1'b0;
  end

  // ==========================================================================
  // Budget pools
  // ==========================================================================

  // Pooled budgets are not implemented; the pooled policy runs as a plain cap.
  // These inputs are kept for the pool accounting.
  logic unused_pool_inputs;
  assign unused_pool_inputs = ^{sym_valid_i, sym_i, pass_valid_i, pass_ctx_i, first_leaf_i};

  // ==========================================================================
  // Events
  // ==========================================================================

  logic event_late;
  logic event_chan;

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
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic [TIME_W-1:0] disp_q;
  logic [CONTEXT_TOTAL-1:0] stopped;

  always_ff @(posedge clk) begin
    if (head_valid) disp_q <= head.t_disp;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stopped <= '0;
    end else begin
      for (int index = 0; index < CONTEXT_TOTAL; index++) begin
        if (load_valid_o && (load_index == CONTEXT_INDEX_W'(index))) begin
          stopped[index] <= 1'b0;
        end else if (stop_fire[index]) begin
          stopped[index] <= 1'b1;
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
  a_ers_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ers_valid_o && !ers_ready_i |=> ers_valid_o && $stable(
      ers_o
  ));
  a_one_leave :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {erase_chan, erase_late, dispatch}
  ));

  for (genvar index = 0; index < CONTEXT_TOTAL; index++) begin : g_stop_check
    a_one_stop :
    assert property (@(posedge clk) disable iff (!rst_n) stop_fire[index] |-> !stopped[index]);
    a_stop_busy :
    assert property (@(posedge clk) disable iff (!rst_n) stop_fire[index] |-> !ctx_free[index]);
  end
`endif

endmodule
