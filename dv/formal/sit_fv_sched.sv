// ============================================================================
// sit_fv_sched.sv : Formal wrapper for the dispatch unit
// ============================================================================

module sit_fv_sched
  import sit_pkg::*;
#(
    parameter int unsigned ENGINES     = 2,
    parameter int unsigned CONTEXTS    = 2,
    parameter int unsigned QUEUE_DEPTH = 4,
    parameter bit          FRIENDLY    = 1'b0,
    parameter bit          POOL_ENV    = 1'b0,
    parameter bit          DEADLINE    = 1'b0,
    parameter bit          RATE        = 1'b0,
    parameter bit          TIMELY      = 1'b0,
    parameter bit          KBEST       = 1'b0,
    parameter int unsigned LANES       = 1,
    parameter int unsigned KB_SPACING  = kb_cadence_min(LANES),
    parameter bit          KB_PAIR     = 1'b0,
    parameter bit          KB_FREE     = 1'b0,
    parameter int unsigned FLOOR       = 7 * ENGINES - 1 + ENGINES * CONTEXTS * LEVELS,
    parameter int unsigned ERS_DEPTH   = ERS_QUEUE_DEPTH
) (
    input logic                                       clk,
    input logic                                       vec_valid,
    input sit_rvec_t                                  vec_any,
    input sit_desc_full_t [                 1:0]      applied_desc,
    input sit_rrec_t                                  rrec_data,
    input logic                                       rrec_sc_valid,
    input logic           [          SLOT_W-1:0]      slot_ptr_any,
    input logic                                       ers_ready_any,
    input logic           [ENGINES*CONTEXTS-1:0]      finish_any,
    input logic                                       sym_valid_any,
    input sit_sym_info_t                              sym_any,
    input logic           [         ENGINES-1:0]      pass_any,
    input logic           [         ENGINES-1:0][1:0] pass_ctx_any,
    input logic                                       backlog_any
);

  // ==========================================================================
  // Reduced configuration
  // ==========================================================================

  localparam sit_cfg_t CFG = '{
      NUM_ENGINES: ENGINES,
      NUM_CONTEXTS: CONTEXTS,
      MAX_STREAMS: 4,
      MAX_ANTENNAS: 8,
      NUM_SUBCARRIERS: 64,
      QUEUE_DEPTH: QUEUE_DEPTH,
      ROB_DEPTH: 64,
      ROB_SLACK: 16,
      CHAN_FIFO_MATRICES: 2,
      DATA_FIFO_VECTORS: 8,
      NUM_LANES: LANES
  };

  localparam int unsigned TOTAL = ENGINES * CONTEXTS;
  localparam int unsigned ENGINE_W = $clog2(ENGINES + 1);
  localparam int unsigned PROGRESS_BOUND = 12;
  localparam int unsigned ERS_PROGRESS_BOUND = 3;
  localparam int unsigned PENDING_W = $clog2(ERS_DEPTH + 1) + 1;
  localparam bit ORDER = !DEADLINE && !RATE && !KB_PAIR && !KB_FREE;

  logic                   rst_n;
  logic      [TIME_W-1:0] cycle_q;
  sit_rvec_t              vec;
  logic      [SLOT_W-1:0] slot_ptr;
  logic                   ers_ready;

  // One reset cycle from the initial value, then free running
  sit_fv_start u_start (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // The counter starts from any value
  always_ff @(posedge clk) cycle_q <= cycle_q + 1'b1;

  // ==========================================================================
  // Unit under proof
  // ==========================================================================

  // Outputs that no property reads are left open
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                       vec_ready;
  logic                                       rrec_rd_en;
  logic                                       rrec_rd_bank;
  logic          [    SC_W-1:0]               rrec_rd_sc;
  logic                                       vec_dec_valid;
  logic                                       vec_dec_bank;
  logic                                       load_valid;
  logic          [ENGINE_W-1:0]               load_engine;
  logic          [         1:0]               load_ctx;
  sit_ctx_load_t                              load;
  logic                                       kb_load_valid;
  logic          [KB_LANE_W-1:0]              kb_load_lane;
  logic          [   LANES-1:0]               lane_free;
  sit_stop_t     [ ENGINES-1:0][CONTEXTS-1:0] stop;
  logic          [ ENGINES-1:0][CONTEXTS-1:0] ctx_free;
  logic                                       ers_valid;
  sit_result_t                                ers;
  sit_events_t                                events;
  logic                                       sym_valid;
  sit_sym_info_t                              sym;
  logic          [ ENGINES-1:0]               pass_valid;
  logic          [ ENGINES-1:0][         1:0] pass_ctx;
  logic          [ ENGINES-1:0][CONTEXTS-1:0] first_leaf;

  /* verilator lint_on UNUSEDSIGNAL */

  // Without the pool environment no symbol is admitted and no engine passes
  assign sym_valid  = POOL_ENV ? sym_valid_any : 1'b0;
  assign sym        = POOL_ENV ? sym_any : '0;
  assign pass_valid = POOL_ENV ? pass_any : '0;
  assign pass_ctx   = POOL_ENV ? pass_ctx_any : '0;

  sit_sched #(
      .CFG      (CFG),
      .vec_t    (sit_rvec_t),
      .load_t   (sit_ctx_load_t),
      .res_t    (sit_result_t),
      .ERS_DEPTH(ERS_DEPTH)
  ) u_sched (
      .clk               (clk),
      .rst_n             (rst_n),
      .cycle_i           (cycle_q),
      .applied_desc_i    (applied_desc),
      .sym_valid_i       (sym_valid),
      .sym_i             (sym),
      .vec_valid_i       (vec_valid),
      .vec_ready_o       (vec_ready),
      .vec_i             (vec),
      .rrec_rd_en_o      (rrec_rd_en),
      .rrec_rd_bank_o    (rrec_rd_bank),
      .rrec_rd_sc_o      (rrec_rd_sc),
      .rrec_rd_data_i    (rrec_data),
      .rrec_rd_sc_valid_i(rrec_sc_valid),
      .vec_dec_valid_o   (vec_dec_valid),
      .vec_dec_bank_o    (vec_dec_bank),
      .slot_ptr_i        (slot_ptr),
      .load_valid_o      (load_valid),
      .load_engine_o     (load_engine),
      .load_ctx_o        (load_ctx),
      .load_o            (load),
      .kb_load_valid_o   (kb_load_valid),
      .kb_load_lane_o    (kb_load_lane),
      .kb_lane_free_i    (lane_free),
      .stop_o            (stop),
      .ctx_free_i        (ctx_free),
      .pass_valid_i      (pass_valid),
      .pass_ctx_i        (pass_ctx),
      .first_leaf_i      (first_leaf),
      // No engine offers a yield, so the proofs leave yield stops out
      .yield_valid_i     ('0),
      .yield_ctx_i       ('0),
      .ers_valid_o       (ers_valid),
      .ers_ready_i       (ers_ready),
      .ers_o             (ers),
      .events_o          (events)
  );

  // ==========================================================================
  // Environment: watched vectors and context model
  // ==========================================================================

  // Two watched vectors, A and B, accepted in that order, carry a mark in the
  // low symbol index bits. Every other vector carries no mark.
  localparam logic [1:0] MARK_A = 2'd1;
  localparam logic [1:0] MARK_B = 2'd2;
  localparam logic [1:0] MARK_NONE = 2'd0;

  logic [    TOTAL-1:0] busy_q;
  logic [    TOTAL-1:0] load_hot;
  logic                 ers_held_q;
  logic                 ers_new;
  logic [          1:0] ers_mark;
  logic                 erased;
  logic                 leave;
  logic [          1:0] leave_mark;
  logic [          1:0] in_mark;
  logic                 accept;
  logic                 a_in_q;
  logic                 a_out_q;
  logic                 b_in_q;
  logic                 b_out_q;
  logic [          4:0] idle_q;
  logic                 a_erased_q;
  logic                 a_chan_q;
  logic                 a_sent_q;
  logic                 b_erased_q;
  logic                 b_chan_q;
  logic                 b_sent_q;
  logic [PENDING_W-1:0] ers_pending_q;
  logic                 a_erased_now;
  logic                 a_chan_now;
  logic                 b_erased_now;
  logic                 b_chan_now;
  logic [          3:0] ers_idle_q;

  always_comb begin
    vec = vec_any;
    if (FRIENDLY) begin
      vec.tag.slot = '0;
    end
  end

  assign slot_ptr  = FRIENDLY ? '0 : slot_ptr_any;
  assign ers_ready = FRIENDLY ? 1'b1 : ers_ready_any;

  for (genvar index = 0; index < TOTAL; index++) begin : g_ctx
    assign ctx_free[index/CONTEXTS][index%CONTEXTS] = !busy_q[index];
    assign load_hot[index] = load_valid && (32'(load_engine) * CONTEXTS + 32'(load_ctx) == index);
  end

  // A context is busy from the cycle after its load until the engine frees it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q <= '0;
    end else begin
      busy_q <= (busy_q & ~finish_any) | load_hot;
    end
  end

  // A vector leaves the head in its decision cycle and is seen in the cycle
  // after it, when the load copy still holds it. An erasure is seen by its
  // event. Beat 0 of an erasure result is new unless it was already offered
  // and held.
  assign erased     = events.late_dispatch || events.chan_not_ready;
  assign leave      = load_valid || kb_load_valid || erased;
  assign leave_mark = load.tag.sym_idx[1:0];
  assign ers_new    = ers_valid && (ers.beat == 2'd0) && !ers_held_q;
  assign ers_mark   = ers.head.tag.sym_idx[1:0];
  assign in_mark    = vec_any.tag.sym_idx[1:0];
  assign accept     = vec_valid && vec_ready;

  // An erasure that finds its queue empty is presented in the cycle of its
  // event, so the event of that cycle counts
  assign a_erased_now = a_erased_q || (erased && (leave_mark == MARK_A));
  assign a_chan_now   = a_erased_q ? a_chan_q : events.chan_not_ready;
  assign b_erased_now = b_erased_q || (erased && (leave_mark == MARK_B));
  assign b_chan_now   = b_erased_q ? b_chan_q : events.chan_not_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      a_in_q        <= 1'b0;
      a_out_q       <= 1'b0;
      b_in_q        <= 1'b0;
      b_out_q       <= 1'b0;
      ers_held_q    <= 1'b0;
      idle_q        <= '0;
      a_erased_q    <= 1'b0;
      a_sent_q      <= 1'b0;
      b_erased_q    <= 1'b0;
      b_sent_q      <= 1'b0;
      ers_pending_q <= '0;
      ers_idle_q    <= '0;
    end else begin
      if (accept && (in_mark == MARK_A)) a_in_q <= 1'b1;
      if (accept && (in_mark == MARK_B)) b_in_q <= 1'b1;
      if (leave && (leave_mark == MARK_A)) a_out_q <= 1'b1;
      if (leave && (leave_mark == MARK_B)) b_out_q <= 1'b1;
      ers_held_q <= ers_valid && (ers.beat == 2'd0) && !ers_ready;
      if (leave || !a_in_q || a_out_q) idle_q <= '0;
      else if (idle_q != '1) idle_q <= idle_q + 1'b1;

      // Erasure events and the results presented for them
      if (erased && (leave_mark == MARK_A)) begin
        a_erased_q <= 1'b1;
        a_chan_q   <= events.chan_not_ready;
      end
      if (erased && (leave_mark == MARK_B)) begin
        b_erased_q <= 1'b1;
        b_chan_q   <= events.chan_not_ready;
      end
      if (ers_new && (ers_mark == MARK_A)) a_sent_q <= 1'b1;
      if (ers_new && (ers_mark == MARK_B)) b_sent_q <= 1'b1;
      ers_pending_q <= ers_pending_q + PENDING_W'(erased) - PENDING_W'(ers_new);
      if (ers_new || (ers_pending_q == '0)) ers_idle_q <= '0;
      else if (ers_idle_q != '1) ers_idle_q <= ers_idle_q + 1'b1;
    end
  end

  // ==========================================================================
  // Environment: engine contract of the search
  // ==========================================================================

  // A context records its first leaf with its L-th pass and reports it four
  // cycles later, it passes only in its slot cycles, and it obeys a budget
  // pulse once it holds a leaf. Deadline stops are free: a context may stop
  // passing at any time.
  logic [TOTAL-1:0]      pass_hot;
  logic [TOTAL-1:0][LEVEL_W-1:0] levels_q;
  logic [TOTAL-1:0][LEVEL_W-1:0] passes_q;
  logic [TOTAL-1:0][3:0] due_q;
  logic [TOTAL-1:0][3:0] quiet_q;
  logic [TOTAL-1:0]      leaf_q;
  logic [TOTAL-1:0]      budget_q;
  logic [TOTAL-1:0]      leaf_now;
  logic [TOTAL-1:0]      leaf_pass;
  logic [TOTAL-1:0]      budget_pulse;

  for (genvar index = 0; index < TOTAL; index++) begin : g_engine
    assign pass_hot[index] = pass_valid[index/CONTEXTS]
        && (32'(pass_ctx[index/CONTEXTS]) == index % CONTEXTS);
    assign first_leaf[index/CONTEXTS][index%CONTEXTS] = due_q[index][3];
    assign budget_pulse[index] = stop[index/CONTEXTS][index%CONTEXTS].budget;
    assign leaf_now[index] = leaf_q[index] || due_q[index][3];
    assign leaf_pass[index] = pass_hot[index] && (passes_q[index] + LEVEL_W'(1) == levels_q[index]);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        levels_q[index] <= '0;
        passes_q[index] <= '0;
        due_q[index]    <= '0;
        quiet_q[index]  <= '1;
        leaf_q[index]   <= 1'b0;
        budget_q[index] <= 1'b0;
      end else if (load_hot[index]) begin
        levels_q[index] <= load.n_levels;
        passes_q[index] <= '0;
        due_q[index]    <= '0;
        quiet_q[index]  <= '1;
        leaf_q[index]   <= 1'b0;
        budget_q[index] <= 1'b0;
      end else begin
        if (pass_hot[index] && passes_q[index] != '1) passes_q[index] <= passes_q[index] + 1'b1;
        due_q[index] <= {due_q[index][2:0], leaf_pass[index]};
        if (pass_hot[index]) quiet_q[index] <= '0;
        else if (quiet_q[index] != '1) quiet_q[index] <= quiet_q[index] + 1'b1;
        if (due_q[index][3]) leaf_q[index] <= 1'b1;
        if (budget_pulse[index]) budget_q[index] <= 1'b1;
      end
    end

    always_comb begin
      if (rst_n && POOL_ENV) begin
        if (pass_hot[index]) begin
          assume (busy_q[index] && !finish_any[index]);
          assume (cycle_q[1:0] == 2'(index % CONTEXTS));
          assume (!(leaf_now[index] && budget_q[index]));
        end
        if (finish_any[index]) assume (quiet_q[index] >= 4'd8 && due_q[index] == '0);
      end
    end
  end

  // ==========================================================================
  // Assumptions
  // ==========================================================================

  sit_rvec_t      vec_q;
  logic           vec_wait_q;
  sit_desc_full_t desc_q;
  logic           desc_seen_q;

  always_ff @(posedge clk) begin
    vec_q       <= vec_any;
    vec_wait_q  <= rst_n && vec_valid && !vec_ready;
    desc_q      <= applied_desc[0];
    desc_seen_q <= rst_n;
  end

  always_comb begin
    if (rst_n) begin
      // A vector offered and not taken stays offered and unchanged
      if (vec_wait_q) begin
        assume (vec_valid);
        assume (vec_any == vec_q);
      end
      assume (applied_desc[0].desc.n_streams inside {[STREAM_W'(1) : STREAM_W'(STREAMS)]});
      assume (applied_desc[1].desc.n_streams inside {[STREAM_W'(1) : STREAM_W'(STREAMS)]});
      if (!KBEST) begin
        assume (applied_desc[0].desc.budget_policy != BUDGET_KBEST);
        assume (applied_desc[1].desc.budget_policy != BUDGET_KBEST);
      end

      // A is taken once, B once and after A
      if (accept) begin
        assume (in_mark inside {MARK_NONE, MARK_A, MARK_B});
        if (in_mark == MARK_A) assume (!a_in_q);
        if (in_mark == MARK_B) assume ((a_in_q || KB_PAIR) && !b_in_q);
      end

      // Only a busy context is freed
      assume ((finish_any & ~busy_q) == '0);

      // Passes name an existing context. Both applied slots hold one fixed
      // descriptor, so every vector has the tree levels of its pool, and a
      // pool is at least its first-leaf reserve, as the commit check ensures.
      if (POOL_ENV) begin
        for (int engine = 0; engine < ENGINES; engine++) begin
          if (pass_valid[engine]) assume (32'(pass_ctx[engine]) < CONTEXTS);
        end
        assume (applied_desc[0] == applied_desc[1]);
        if (desc_seen_q) assume (applied_desc[0] == desc_q);
        if (sym_valid) begin
          assume (sym.n_vec >= NVEC_W'(8) && sym.n_vec <= NVEC_W'(64));
          assume (32'(applied_desc[0].desc.pool_size)
                  >= 2 * 32'(applied_desc[0].desc.n_streams) * 32'(sym.n_vec));
        end
      end
      if (FRIENDLY) begin
        assume (busy_q != '1);
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (ORDER && rst_n) begin
      // Every vector leaves the head once, after every vector accepted
      // before it
      if (leave) begin
        a_mark_legal : assert (leave_mark inside {MARK_NONE, MARK_A, MARK_B});
        if (leave_mark == MARK_A) a_a_once : assert (a_in_q && !a_out_q);
        if (leave_mark == MARK_B) a_b_once : assert (b_in_q && !b_out_q);
        if (leave_mark == MARK_B) a_order : assert (a_out_q);
      end
      a_single_leave :
      assert (32'(load_valid) + 32'(kb_load_valid) + 32'(events.late_dispatch)
              + 32'(events.chan_not_ready) <= 1);
      a_dec_pulse : assert (vec_dec_valid == leave);

      // Every erasure result follows the decision of its vector as an
      // erasure of the same kind, once, and in decision order, and no more
      // erasures wait for their results than the erasure queue holds
      a_ers_capacity : assert (ers_pending_q <= PENDING_W'(ERS_DEPTH));
      if (ers_new) begin
        a_ers_mark_legal : assert (ers_mark inside {MARK_NONE, MARK_A, MARK_B});
        a_ers_decided : assert ((ers_pending_q != '0) || erased);
        if (ers_mark == MARK_A) begin
          a_ers_a_once :
          assert (a_erased_now && !a_sent_q && (ers.head.chan_bad == a_chan_now)
                  && (ers.head.late == !a_chan_now));
        end
        if (ers_mark == MARK_B) begin
          a_ers_b_once :
          assert (b_erased_now && !b_sent_q && (ers.head.chan_bad == b_chan_now)
                  && (ers.head.late == !b_chan_now));
        end
        if (ers_mark == MARK_B) a_ers_order : assert (!a_erased_now || a_sent_q);
      end

      // Exclusive ownership: a load goes to a free, existing context
      if (load_valid) begin
        a_load_engine : assert (32'(load_engine) < ENGINES);
        a_load_ctx : assert (32'(load_ctx) < CONTEXTS);
        a_load_free : assert ((load_hot & busy_q) == '0);
      end

      // With the gate open, the erasure port ready and a context free, some
      // vector leaves the head at least every bound cycles while A waits, so
      // A leaves, and a waiting erasure result is presented at least every
      // bound cycles
      if (FRIENDLY) begin
        a_progress : assert (idle_q <= 5'(PROGRESS_BOUND));
        a_ers_progress : assert (ers_idle_q <= 4'(ERS_PROGRESS_BOUND));
      end
    end
  end

  // A deadline stop only reaches a busy context
  for (genvar index = 0; index < TOTAL; index++) begin : g_stop_check
    always_ff @(posedge clk) begin
      if (ORDER && rst_n) begin
        if (stop[index/CONTEXTS][index%CONTEXTS].deadline) a_stop_busy : assert (busy_q[index]);
        if (stop[index/CONTEXTS][index%CONTEXTS].budget) a_budget_busy : assert (busy_q[index]);
        if (!POOL_ENV) a_no_budget_stop : assert (!stop[index/CONTEXTS][index%CONTEXTS].budget);
      end
    end
  end

  // ==========================================================================
  // Lanes
  // ==========================================================================

  // A lane is free in cycle d when it was not loaded in the cycles d - 14
  // to d, as the lanes report it
  localparam int unsigned LANE_HOLD = KB_FRAME - 2;

  logic [LANES-1:0][3:0] lane_count_q;
  logic [LANES-1:0]      lane_hot;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    assign lane_hot[lane]  = kb_load_valid && (32'(kb_load_lane) == lane);
    assign lane_free[lane] = (lane_count_q[lane] == '0) && !lane_hot[lane];

    always_ff @(posedge clk) begin
      if (!rst_n) lane_count_q[lane] <= '0;
      else if (lane_hot[lane]) lane_count_q[lane] <= 4'(LANE_HOLD);
      else if (lane_count_q[lane] != '0) lane_count_q[lane] <= lane_count_q[lane] - 1'b1;
    end
  end

  // A lane load goes to an existing lane that was free in the cycle before
  logic [LANES-1:0] lane_free_q;

  always_ff @(posedge clk) lane_free_q <= lane_free;

  always_ff @(posedge clk) begin
    if (KBEST && rst_n && kb_load_valid) begin
      a_kb_lane_exists : assert (32'(kb_load_lane) < LANES);
      a_kb_lane_free : assert (lane_free_q[kb_load_lane]);
      a_kb_no_engine_load : assert (!load_valid);
    end
  end

  logic kb_decision;

  assign kb_decision = u_sched.head_valid && u_sched.head.kbest && !u_sched.head.chan_bad
      && u_sched.kb_due;

  always_ff @(posedge clk) begin
    if (KBEST && ORDER && rst_n) begin
      c_kb_b_after_a : cover (kb_load_valid && (leave_mark == MARK_B) && a_out_q);
    end
  end

  // ==========================================================================
  // Pool floor
  // ==========================================================================

  // Once the remainder reaches the reserve, leaf holders are stopped within
  // the charge lag, and a search without a leaf spends no more than the L
  // passes it reserves. An active pool therefore never falls below its
  // reserve by more than FLOOR passes: the overshoot of the exhausting cycle
  // (ENGINES - 1), six cycles of passes between the compare and the obeyed
  // pulse, and L passes of every context still on its way to a first leaf.
  logic signed [31:0] headroom[2];

  for (genvar pool = 0; pool < 2; pool++) begin : g_floor
    assign headroom[pool] = 32'($signed(u_sched.remainder[pool])) - 32'(u_sched.reserve[pool]);

    always_ff @(posedge clk) begin
      if (rst_n && POOL_ENV && u_sched.pool_active[pool]) begin
        a_pool_floor : assert (headroom[pool] >= -$signed(32'(FLOOR)));
      end
    end
  end

  // ==========================================================================
  // Deadline margin
  // ==========================================================================

  // Every load comes no later than t_disp of its vector, and its deadline
  // pulse comes at t_stop, so a context holds its vector for at least
  // L_leaf(L) = 16 + 4L cycles before the pulse. Both times are taken from
  // the slot time that the load carries.
  localparam int unsigned DISP_LEAD = L_TAIL + LEAF_BASE;

  typedef struct packed {
    sit_ctx_load_t     load;
    logic              chan_bad;
    logic              kbest;
    logic [TIME_W-1:0] t_disp;
    logic [TIME_W-1:0] t_kb_early;
    logic [TIME_W-1:0] t_stop_early;
  } head_t;

  function automatic logic [TIME_W-1:0] disp_time(input logic [TIME_W-1:0] t_slot,
                                                  input logic [LEVEL_W-1:0] levels);
    return t_slot - TIME_W'(DISP_LEAD) - TIME_W'(4 * levels);
  endfunction

  function automatic logic head_times(input head_t entry);
    return !entry.kbest &&
        (entry.t_disp == disp_time(entry.load.tag.t_slot, entry.load.n_levels)) &&
        (entry.t_stop_early == entry.load.tag.t_slot - TIME_W'(L_TAIL + 1));
  endfunction

  logic [TIME_W-1:0] load_disp;
  assign load_disp = disp_time(load.tag.t_slot, load.n_levels);

  always_ff @(posedge clk) begin
    if (DEADLINE && rst_n && load_valid) begin
      a_disp_in_time : assert ($signed(load_disp - cycle_q) >= 0);
      c_load_at_disp : cover (cycle_q == load_disp);
    end
  end

  for (genvar index = 0; index < TOTAL; index++) begin : g_margin
    logic              loaded_q;
    logic [TIME_W-1:0] slot_time_q;
    logic [TIME_W-1:0] load_time_q;
    logic [LEVEL_W-1:0] levels_q;
    logic [ TIME_W-1:0] margin;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        loaded_q <= 1'b0;
      end else if (load_hot[index]) begin
        loaded_q    <= 1'b1;
        slot_time_q <= load.tag.t_slot;
        load_time_q <= cycle_q;
        levels_q    <= load.n_levels;
      end
    end

    assign margin = cycle_q - TIME_W'(LEAF_BASE) - TIME_W'(4 * levels_q) - load_time_q;

    always_ff @(posedge clk) begin
      if (DEADLINE && rst_n && stop[index/CONTEXTS][index%CONTEXTS].deadline) begin
        a_stop_at_deadline : assert (loaded_q && (cycle_q == slot_time_q - TIME_W'(L_TAIL)));
        a_stop_margin : assert ($signed(margin) >= 0);
      end
    end

    // Lemmas for the induction
    always_ff @(posedge clk) begin
      if (DEADLINE && rst_n) begin
        if (loaded_q) begin
          l_stop_time : assert (u_sched.stop_time[index] == slot_time_q - TIME_W'(L_TAIL + 1));
          l_load_time : assert ($signed(disp_time(slot_time_q, levels_q) - load_time_q) >= 0);
        end
        if (u_sched.armed[index] || u_sched.stop_q[index]) l_armed_loaded : assert (loaded_q);
        if (u_sched.stop_q[index]) begin
          l_stop_cycle : assert (cycle_q == u_sched.stop_time[index] + 1'b1);
        end
      end
    end
  end

  // Timing fields travel with each vector through the prepare stages and the
  // head buffer
  always_ff @(posedge clk) begin
    if (DEADLINE && rst_n) begin
      if (u_sched.u_prepare.s2_valid) begin
        l_s2 :
        assert (!u_sched.u_prepare.s2.kbest && (u_sched.u_prepare.s2.t_base
                        == u_sched.u_prepare.s2.vec.tag.t_slot - TIME_W'(DISP_LEAD))
                       && (u_sched.u_prepare.s2.t_stop_early
                           == u_sched.u_prepare.s2.vec.tag.t_slot - TIME_W'(L_TAIL + 1)));
      end
      if (u_sched.u_prepare.s3_valid) begin
        l_s3 :
        assert (!u_sched.u_prepare.s3_side.kbest && (u_sched.u_prepare.s3_side.t_disp == disp_time(
            u_sched.u_prepare.s3_side.tag.t_slot, u_sched.u_prepare.s3_side.levels
        )) && (u_sched.u_prepare.s3_side.t_stop_early ==
               u_sched.u_prepare.s3_side.tag.t_slot - TIME_W'(L_TAIL + 1)));
      end
      if (u_sched.u_prepare.s4_valid) begin
        l_s4 :
        assert (!u_sched.u_prepare.s4_side.kbest && (u_sched.u_prepare.s4_side.t_disp == disp_time(
            u_sched.u_prepare.s4_side.tag.t_slot, u_sched.u_prepare.s4_side.levels
        )) && (u_sched.u_prepare.s4_side.t_stop_early ==
               u_sched.u_prepare.s4_side.tag.t_slot - TIME_W'(L_TAIL + 1)));
      end
      if (u_sched.u_prepare.s5_valid) begin
        l_s5 :
        assert (!u_sched.u_prepare.s5_side.kbest && (u_sched.u_prepare.s5_side.t_disp == disp_time(
            u_sched.u_prepare.s5_side.tag.t_slot, u_sched.u_prepare.s5_side.levels
        )) && (u_sched.u_prepare.s5_side.t_stop_early ==
               u_sched.u_prepare.s5_side.tag.t_slot - TIME_W'(L_TAIL + 1)));
      end
      if (u_sched.u_prepare.s6_valid) begin
        l_s6 :
        assert (!u_sched.u_prepare.s6_side.kbest && (u_sched.u_prepare.s6_side.t_disp == disp_time(
            u_sched.u_prepare.s6_side.tag.t_slot, u_sched.u_prepare.s6_side.levels
        )) && (u_sched.u_prepare.s6_side.t_stop_early ==
               u_sched.u_prepare.s6_side.tag.t_slot - TIME_W'(L_TAIL + 1)));
      end
      if (load_valid) begin
        l_load_stop : assert (u_sched.stop_early_q == load.tag.t_slot - TIME_W'(L_TAIL + 1));
      end
      l_head_ptr :
      assert ((u_sched.u_head.count <= 3'd4)
              && (u_sched.u_head.write_ptr == 2'(u_sched.u_head.read_ptr + u_sched.u_head.count)));
      l_load_index :
      assert (32'(u_sched.load_index) == 32'(load_engine) * CONTEXTS + 32'(load_ctx));
    end
  end

  for (genvar entry = 0; entry < 4; entry++) begin : g_head_lemma
    head_t stored;
    assign stored = head_t'(u_sched.u_head.entries[entry]);

    always_ff @(posedge clk) begin
      if (DEADLINE && rst_n && (2'(entry - u_sched.u_head.read_ptr) < u_sched.u_head.count)) begin
        l_head : assert (head_times(stored));
      end
    end
  end

  // ==========================================================================
  // Lane load spacing
  // ==========================================================================

  // A and B are any two vectors, accepted in either order, whose t_kb lie at
  // least KB_SPACING apart, as they do for any two K-best vectors under the
  // admission rules. In the decision cycle of B, a lane load of A lies at
  // least KB_SPACING cycles before or after the load that B would make.
  // With the lane rule this leaves a lane free at every decision, which the
  // lane task shows.
  localparam int unsigned KB_LOAD_LEAD = L_TAIL + L_KB;
  localparam logic [TIME_W-1:0] PAIR_RANGE = TIME_W'(1 << 30);

  logic [TIME_W-1:0] a_slot_q;
  logic [TIME_W-1:0] b_slot_q;
  logic              a_lane_q;
  logic [TIME_W-1:0] a_lane_time_q;
  logic [TIME_W-1:0] pair_gap;
  logic [TIME_W-1:0] pair_gap_abs;
  logic [TIME_W-1:0] load_gap;
  logic [TIME_W-1:0] load_gap_abs;
  logic [       1:0] head_mark;
  logic [TIME_W-1:0] slot_gap;
  logic [TIME_W-1:0] slot_gap_abs;

  assign pair_gap     = (in_mark == MARK_A) ? vec_any.tag.t_slot - b_slot_q : vec_any.tag.t_slot - a_slot_q;
  assign pair_gap_abs = pair_gap[TIME_W-1] ? -pair_gap : pair_gap;
  assign head_mark    = u_sched.head.load.tag.sym_idx[1:0];
  assign slot_gap     = a_slot_q - b_slot_q;
  assign slot_gap_abs = slot_gap[TIME_W-1] ? -slot_gap : slot_gap;
  assign load_gap     = cycle_q + 1'b1 - a_lane_time_q;
  assign load_gap_abs = load_gap[TIME_W-1] ? -load_gap : load_gap;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      a_lane_q <= 1'b0;
    end else begin
      if (accept && (in_mark == MARK_A)) a_slot_q <= vec_any.tag.t_slot;
      if (accept && (in_mark == MARK_B)) b_slot_q <= vec_any.tag.t_slot;
      if (kb_load_valid && (leave_mark == MARK_A)) begin
        a_lane_q      <= 1'b1;
        a_lane_time_q <= cycle_q;
      end
    end
  end

  always_comb begin
    if (KB_PAIR && rst_n && vec_valid) begin
      if ((in_mark == MARK_A) && b_in_q) begin
        assume (pair_gap_abs >= TIME_W'(KB_SPACING) && pair_gap_abs < PAIR_RANGE);
      end
      if ((in_mark == MARK_B) && a_in_q) begin
        assume (pair_gap_abs >= TIME_W'(KB_SPACING) && pair_gap_abs < PAIR_RANGE);
      end
    end
  end

  // A lane load follows a decision with a free lane, to the lowest free lane
  logic                 decided_q;
  logic [KB_LANE_W-1:0] lowest_q;

  always_ff @(posedge clk) begin
    decided_q <= rst_n && kb_decision && (lane_free != '0);
    lowest_q  <= '0;
    for (int lane = LANES - 1; lane >= 0; lane--) begin
      if (lane_free[lane]) lowest_q <= KB_LANE_W'(lane);
    end
  end

  always_ff @(posedge clk) begin
    if (KB_PAIR && rst_n) begin
      a_kb_load_after_decision : assert (kb_load_valid == decided_q);
      if (kb_load_valid) a_kb_lowest_lane : assert (kb_load_lane == lowest_q);
      if (kb_load_valid) a_kb_load_at_t_kb : assert (cycle_q == load.tag.t_slot - TIME_W'(KB_LOAD_LEAD));
      if (kb_decision && (head_mark == MARK_B) && a_lane_q) begin
        a_kb_spacing : assert (load_gap_abs >= TIME_W'(KB_SPACING));
        c_kb_spacing_tight : cover (load_gap == TIME_W'(KB_SPACING));
      end
    end
  end

  // Lemmas for the induction: the marks of A and B travel with their own
  // slot times, and every stage and head entry holds the times of its slot
  function automatic logic mark_slot(input sit_tag_t tag);
    return ((tag.sym_idx[1:0] != MARK_A) || (a_in_q && (tag.t_slot == a_slot_q)))
        && ((tag.sym_idx[1:0] != MARK_B) || (b_in_q && (tag.t_slot == b_slot_q)))
        && (tag.sym_idx[1:0] inside {MARK_NONE, MARK_A, MARK_B});
  endfunction

  function automatic logic side_times(input sit_tag_t tag, input logic kbest,
                                      input logic [TIME_W-1:0] t_disp,
                                      input logic [TIME_W-1:0] t_kb_early,
                                      input logic [TIME_W-1:0] t_stop_early);
    return (t_kb_early == tag.t_slot - TIME_W'(KB_LOAD_LEAD + 1))
        && (t_stop_early == tag.t_slot - TIME_W'(L_TAIL + 1))
        && (!kbest || (t_disp == tag.t_slot - TIME_W'(KB_LOAD_LEAD)));
  endfunction

  always_ff @(posedge clk) begin
    if (KB_PAIR && rst_n) begin
      if (a_in_q && b_in_q) l_pair_gap : assert (slot_gap_abs >= TIME_W'(KB_SPACING) && slot_gap_abs < PAIR_RANGE);
      if (a_lane_q) l_a_lane : assert (a_in_q && (a_lane_time_q == a_slot_q - TIME_W'(KB_LOAD_LEAD)));
      if (u_sched.queue_read_q) l_pair_read : assert (mark_slot(u_sched.queue_data.tag));
      if (u_sched.u_prepare.s1_valid) l_pair_s1 : assert (mark_slot(u_sched.u_prepare.s1_vec.tag));
      if (u_sched.u_prepare.s2_valid) begin
        l_pair_s2 :
        assert (mark_slot(u_sched.u_prepare.s2.vec.tag) && (u_sched.u_prepare.s2.t_stop_early
                == u_sched.u_prepare.s2.vec.tag.t_slot - TIME_W'(L_TAIL + 1)));
      end
      if (u_sched.u_prepare.s3_valid) begin
        l_pair_s3 :
        assert (mark_slot(u_sched.u_prepare.s3_side.tag) && side_times(
            u_sched.u_prepare.s3_side.tag, u_sched.u_prepare.s3_side.kbest,
            u_sched.u_prepare.s3_side.t_disp, u_sched.u_prepare.s3_side.t_kb_early,
            u_sched.u_prepare.s3_side.t_stop_early));
      end
      if (u_sched.u_prepare.s4_valid) begin
        l_pair_s4 :
        assert (mark_slot(u_sched.u_prepare.s4_side.tag) && side_times(
            u_sched.u_prepare.s4_side.tag, u_sched.u_prepare.s4_side.kbest,
            u_sched.u_prepare.s4_side.t_disp, u_sched.u_prepare.s4_side.t_kb_early,
            u_sched.u_prepare.s4_side.t_stop_early));
      end
      if (u_sched.u_prepare.s5_valid) begin
        l_pair_s5 :
        assert (mark_slot(u_sched.u_prepare.s5_side.tag) && side_times(
            u_sched.u_prepare.s5_side.tag, u_sched.u_prepare.s5_side.kbest,
            u_sched.u_prepare.s5_side.t_disp, u_sched.u_prepare.s5_side.t_kb_early,
            u_sched.u_prepare.s5_side.t_stop_early));
      end
      if (u_sched.u_prepare.s6_valid) begin
        l_pair_s6 :
        assert (mark_slot(u_sched.u_prepare.s6_side.tag) && side_times(
            u_sched.u_prepare.s6_side.tag, u_sched.u_prepare.s6_side.kbest,
            u_sched.u_prepare.s6_side.t_disp, u_sched.u_prepare.s6_side.t_kb_early,
            u_sched.u_prepare.s6_side.t_stop_early));
      end
      if (kb_load_valid) l_lane_load : assert (mark_slot(load.tag));
      l_pair_head_ptr :
      assert ((u_sched.u_head.count <= 3'd4)
              && (u_sched.u_head.write_ptr == 2'(u_sched.u_head.read_ptr + u_sched.u_head.count)));
      l_queue_ptr :
      assert ((u_sched.queue_count <= 3'(QUEUE_DEPTH))
              && (u_sched.queue_write_ptr == 2'(u_sched.queue_read_ptr + u_sched.queue_count)));
    end
  end

  for (genvar entry = 0; entry < 4; entry++) begin : g_pair_lemma
    head_t            stored;
    sit_rvec_t        word;
    assign stored = head_t'(u_sched.u_head.entries[entry]);
    assign word   = u_sched.u_queue.g_flops.words[entry];

    always_ff @(posedge clk) begin
      if (KB_PAIR && rst_n && (2'(entry - u_sched.u_head.read_ptr) < u_sched.u_head.count)) begin
        l_pair_head :
        assert (mark_slot(stored.load.tag)
                && side_times(stored.load.tag, stored.kbest, stored.t_disp, stored.t_kb_early,
                              stored.t_stop_early));
      end
      if (KB_PAIR && rst_n && (3'(2'(entry - u_sched.queue_read_ptr)) < u_sched.queue_count)) begin
        l_pair_word : assert (mark_slot(word.tag));
      end
    end
  end

  // ==========================================================================
  // Free lane at every K-best decision
  // ==========================================================================

  // Every K-best vector that is not a channel erasure is assumed where its
  // policy becomes known, in stage 3, to have a t_kb at least KB_SPACING
  // after that of the one before it, as a signed difference. Times are kept
  // as t_kb - 1, the value that the unit compares with the cycle.
  localparam int unsigned LANE_SPAN = KB_FRAME - 1;
  localparam int unsigned GAP_MAX = KB_FRAME;

  function automatic logic kb_counted(input logic kbest, input logic chan_bad);
    return kbest && !chan_bad;
  endfunction

  function automatic logic kb_after(input logic [TIME_W-1:0] later, input logic [TIME_W-1:0] earlier);
    return $signed(later - earlier) >= $signed(TIME_W'(KB_SPACING));
  endfunction

  logic              kb_known_q;
  logic [TIME_W-1:0] kb_last_q;
  logic              kb_done_valid_q;
  logic [TIME_W-1:0] kb_done_q;
  logic [       4:0] kb_gap_q;
  logic              kb_s3;

  assign kb_s3 = u_sched.u_prepare.s3_valid
      && kb_counted(u_sched.u_prepare.s3_side.kbest, u_sched.u_prepare.s3_side.chan_bad);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      kb_known_q      <= 1'b0;
      kb_done_valid_q <= 1'b0;
      kb_gap_q        <= 5'(GAP_MAX);
    end else begin
      if (kb_s3) begin
        kb_known_q <= 1'b1;
        kb_last_q  <= u_sched.u_prepare.s3_side.t_kb_early;
      end
      if (u_sched.head_leave && kb_counted(u_sched.head.kbest, u_sched.head.chan_bad)) begin
        kb_done_valid_q <= 1'b1;
        kb_done_q       <= u_sched.head.t_kb_early;
      end
      if (u_sched.kb_dispatch) kb_gap_q <= '0;
      else if (kb_gap_q != 5'(GAP_MAX)) kb_gap_q <= kb_gap_q + 1'b1;
    end
  end

  always_comb begin
    if (KB_FREE && rst_n && kb_s3 && kb_known_q) begin
      assume (kb_after(u_sched.u_prepare.s3_side.t_kb_early, kb_last_q));
    end
  end

  // Property and cover
  logic [2:0] free_count;

  always_comb begin
    free_count = '0;
    for (int lane = 0; lane < LANES; lane++) free_count += 3'(lane_free[lane]);
  end

  always_ff @(posedge clk) begin
    if (KB_FREE && rst_n) begin
      if (kb_decision) a_kb_lane_at_decision : assert (lane_free != '0);
      c_kb_one_free : cover (kb_decision && (free_count == 3'd1));
      a_kb_free_after_decision : assert (kb_load_valid == decided_q);
      if (kb_load_valid) a_kb_free_lowest : assert (kb_load_lane == lowest_q);
    end
  end

  // Lemmas for the induction. The counted entries behind the last one that
  // left, oldest first, are each KB_SPACING after the one before.
  logic              walk_ok;
  logic              walk_any;
  logic [TIME_W-1:0] walk_last;
  head_t             walk_entry;

  always_comb begin
    walk_ok   = 1'b1;
    walk_any  = kb_done_valid_q;
    walk_last = kb_done_q;
    for (int index = 0; index < 4; index++) begin
      walk_entry = head_t'(u_sched.u_head.entries[2'(u_sched.u_head.read_ptr + 2'(index))]);
      if ((3'(index) < u_sched.u_head.count) && kb_counted(walk_entry.kbest, walk_entry.chan_bad)) begin
        if (walk_any && !kb_after(walk_entry.t_kb_early, walk_last)) walk_ok = 1'b0;
        walk_any  = 1'b1;
        walk_last = walk_entry.t_kb_early;
      end
    end
    if (u_sched.u_prepare.s6_valid
        && kb_counted(u_sched.u_prepare.s6_side.kbest, u_sched.u_prepare.s6_side.chan_bad)) begin
      if (walk_any && !kb_after(u_sched.u_prepare.s6_side.t_kb_early, walk_last)) walk_ok = 1'b0;
      walk_any  = 1'b1;
      walk_last = u_sched.u_prepare.s6_side.t_kb_early;
    end
    if (u_sched.u_prepare.s5_valid
        && kb_counted(u_sched.u_prepare.s5_side.kbest, u_sched.u_prepare.s5_side.chan_bad)) begin
      if (walk_any && !kb_after(u_sched.u_prepare.s5_side.t_kb_early, walk_last)) walk_ok = 1'b0;
      walk_any  = 1'b1;
      walk_last = u_sched.u_prepare.s5_side.t_kb_early;
    end
    if (u_sched.u_prepare.s4_valid
        && kb_counted(u_sched.u_prepare.s4_side.kbest, u_sched.u_prepare.s4_side.chan_bad)) begin
      if (walk_any && !kb_after(u_sched.u_prepare.s4_side.t_kb_early, walk_last)) walk_ok = 1'b0;
      walk_any  = 1'b1;
      walk_last = u_sched.u_prepare.s4_side.t_kb_early;
    end
  end

  // A lane counts 15 in the cycle of its load and then runs down to 0
  logic [LANES-1:0][3:0] lane_left;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_left
    assign lane_left[lane] = lane_hot[lane] ? 4'(LANE_SPAN) : lane_count_q[lane];
  end

  logic [4:0] gap_left;
  assign gap_left = (kb_gap_q < 5'(LANE_SPAN)) ? 5'(LANE_SPAN) - kb_gap_q : '0;

  always_ff @(posedge clk) begin
    if (KB_FREE && rst_n) begin
      l_free_walk : assert (walk_ok);
      l_free_last : assert ((kb_known_q == walk_any) && (!walk_any || (kb_last_q == walk_last)));
      l_free_gap :
      assert ((kb_gap_q <= 5'(GAP_MAX)) && ((kb_gap_q == 5'(GAP_MAX)) || (kb_done_valid_q
              && ((kb_done_q - (cycle_q - TIME_W'(kb_gap_q) - 1'b1)) <= TIME_W'(kb_gap_q)))));
      l_free_load : assert (kb_load_valid == (kb_gap_q == '0));
      if (kb_gap_q < 5'(LANE_SPAN)) begin
        l_free_recent : assert ((32'(kb_load_lane) < LANES) && (5'(lane_left[kb_load_lane]) == gap_left));
      end
      l_free_head_ptr :
      assert ((u_sched.u_head.count <= 3'd4)
              && (u_sched.u_head.write_ptr == 2'(u_sched.u_head.read_ptr + u_sched.u_head.count)));
      l_free_occupancy :
      assert (32'(u_sched.occupancy) == (32'(u_sched.queue_read_q) + 32'(u_sched.u_prepare.s1_valid)
              + 32'(u_sched.u_prepare.s2_valid) + 32'(u_sched.u_prepare.s3_valid)
              + 32'(u_sched.u_prepare.s4_valid) + 32'(u_sched.u_prepare.s5_valid)
              + 32'(u_sched.u_prepare.s6_valid) + 32'(u_sched.u_head.count)));
      l_free_occupancy_max : assert (u_sched.occupancy <= 3'd4);
      if (u_sched.u_prepare.s3_valid && u_sched.u_prepare.s3_side.kbest) begin
        l_free_s3 : assert (u_sched.u_prepare.s3_side.t_disp == u_sched.u_prepare.s3_side.t_kb_early + 1'b1);
      end
      if (u_sched.u_prepare.s4_valid && u_sched.u_prepare.s4_side.kbest) begin
        l_free_s4 : assert (u_sched.u_prepare.s4_side.t_disp == u_sched.u_prepare.s4_side.t_kb_early + 1'b1);
      end
      if (u_sched.u_prepare.s5_valid && u_sched.u_prepare.s5_side.kbest) begin
        l_free_s5 : assert (u_sched.u_prepare.s5_side.t_disp == u_sched.u_prepare.s5_side.t_kb_early + 1'b1);
      end
      if (u_sched.u_prepare.s6_valid && u_sched.u_prepare.s6_side.kbest) begin
        l_free_s6 : assert (u_sched.u_prepare.s6_side.t_disp == u_sched.u_prepare.s6_side.t_kb_early + 1'b1);
      end
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_free_lemma
    always_ff @(posedge clk) begin
      if (KB_FREE && rst_n) l_free_left : assert (5'(lane_left[lane]) <= gap_left);
    end

    for (genvar other = lane + 1; other < LANES; other++) begin : g_pair
      always_ff @(posedge clk) begin
        if (KB_FREE && rst_n && (lane_left[lane] != '0) && (lane_left[other] != '0)) begin
          l_free_apart :
          assert ((5'(lane_left[lane]) >= 5'(lane_left[other]) + 5'(KB_SPACING))
                  || (5'(lane_left[other]) >= 5'(lane_left[lane]) + 5'(KB_SPACING)));
        end
      end
    end
  end

  for (genvar entry = 0; entry < 4; entry++) begin : g_free_head_lemma
    head_t stored;
    assign stored = head_t'(u_sched.u_head.entries[entry]);

    always_ff @(posedge clk) begin
      if (KB_FREE && rst_n && (2'(entry - u_sched.u_head.read_ptr) < u_sched.u_head.count) && stored.kbest) begin
        l_free_head : assert (stored.t_disp == stored.t_kb_early + 1'b1);
      end
    end
  end

  // ==========================================================================
  // Dispatch rate
  // ==========================================================================

  // Every vector is searchable and arrives at least RATE_LEAD cycles before
  // its slot, the latest dispatch time of sixteen levels plus the ten cycles
  // from acceptance to load. With TIMELY the late test is a cut point held
  // low instead, so that the proof carries no time values. The input runs in
  // one of two modes, chosen freely at the start and then held. At the
  // rotation rate it hands over a vector at most every ROT_INTERVAL cycles,
  // and with a backlog it offers one in every cycle.
  localparam int unsigned LOAD_LATENCY = 10;
  localparam int unsigned RATE_LEAD = DISP_LEAD + 4 * LEVELS + LOAD_LATENCY + 16;
  localparam int unsigned RATE_RANGE = 1 << 30;

  logic [LOAD_LATENCY-1:0] accepted_q;
  logic [             2:0] load_gap_q;
  logic                    loaded_once_q;
  logic                    backlog_q;
  logic [      TIME_W-1:0] lead;

  assign lead = vec_any.tag.t_slot - cycle_q;

  always_ff @(posedge clk) begin
    backlog_q <= backlog_any;
    if (!rst_n) begin
      accepted_q    <= '0;
      load_gap_q    <= '0;
      loaded_once_q <= 1'b0;
    end else begin
      accepted_q <= {accepted_q[LOAD_LATENCY-2:0], accept};
      if (load_valid) load_gap_q <= '0;
      else if (load_gap_q != '1) load_gap_q <= load_gap_q + 1'b1;
      if (load_valid) loaded_once_q <= 1'b1;
    end
  end

  always_comb begin
    if (RATE && rst_n) begin
      assume (!vec_any.tag.chan_bad);
      assume (rrec_sc_valid);
      if (TIMELY) begin
        assume (!u_sched.late);
      end else if (vec_valid) begin
        assume (lead >= TIME_W'(RATE_LEAD) && lead < TIME_W'(RATE_RANGE));
      end
      assume (backlog_any == backlog_q);
      if (backlog_any) begin
        assume (vec_valid);
      end else begin
        assume (!(vec_valid && (accepted_q[ROT_INTERVAL-2:0] != '0)));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (RATE && rst_n) begin
      // At the rotation rate the queue never holds the input back, and every
      // vector is loaded exactly LOAD_LATENCY cycles after it was accepted
      if (!backlog_q) begin
        a_rate_ready : assert (vec_ready);
        a_rate_latency : assert (load_valid == accepted_q[LOAD_LATENCY-1]);
      end

      // With a backlog, loads follow each other at most ROT_INTERVAL cycles
      // apart after the first
      if (backlog_q) begin
        a_rate_interval :
        assert (!loaded_once_q || load_valid || (load_gap_q < 3'(ROT_INTERVAL - 1)));
      end
      a_rate_no_erasure : assert (!ers_valid);
    end
  end

  // Two loads of the same level count ROT_INTERVAL cycles apart, for every
  // stream count
  logic [ROT_INTERVAL-1:0][LEVEL_W-1:0] levels_hist_q;
  logic [ROT_INTERVAL-1:0]              load_hist_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_hist_q <= '0;
    end else begin
      load_hist_q   <= {load_hist_q[ROT_INTERVAL-2:0], load_valid};
      levels_hist_q <= {levels_hist_q[ROT_INTERVAL-2:0], load.n_levels};
    end
  end

  for (genvar streams = 1; streams <= STREAMS; streams++) begin : g_rate_cover
    always_ff @(posedge clk) begin
      if (RATE && !backlog_q && rst_n) begin
        c_rate_streams :
        cover (load_valid && (load.n_levels == LEVEL_W'(2 * streams))
               && load_hist_q[ROT_INTERVAL-1]
               && (levels_hist_q[ROT_INTERVAL-1] == LEVEL_W'(2 * streams)));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (RATE && backlog_q && rst_n) begin
      c_backlog_full : cover (!vec_ready && loaded_once_q);
      c_backlog_gap : cover (load_valid && (load_gap_q == 3'(ROT_INTERVAL - 2)));
    end
  end

  // ==========================================================================
  // Reachability of the proved cases
  // ==========================================================================

  logic [1:0] wide_load_q;
  logic       b_full_wait;
  logic       b_waited_q;

  // B is an erasure head that waits for room while the erasure of A waits
  assign b_full_wait = u_sched.head_valid && u_sched.ers_full
      && (u_sched.head.chan_bad || u_sched.late)
      && (u_sched.head.load.tag.sym_idx[1:0] == MARK_B) && a_erased_q && !a_sent_q;

  always_ff @(posedge clk) begin
    if (!rst_n) b_waited_q <= 1'b0;
    else if (b_full_wait) b_waited_q <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wide_load_q <= '0;
    end else begin
      wide_load_q <= {wide_load_q[0], load_valid && (load.n_levels == LEVEL_W'(LEVELS))};
    end
  end

  always_ff @(posedge clk) begin
    if (ORDER && rst_n) begin
      c_wide_back_to_back : cover (wide_load_q[1] && load_valid && (load.n_levels == LEVEL_W'(LEVELS)));
      c_a_erased : cover (ers_new && (ers_mark == MARK_A));
      c_b_loaded : cover (load_valid && (leave_mark == MARK_B) && a_out_q);
      c_b_passes_erasure :
      cover ((load_valid || kb_load_valid) && (leave_mark == MARK_B) && a_erased_q && !a_sent_q);
      c_ers_both : cover (ers_new && (ers_mark == MARK_B) && a_sent_q);

      // Only a reduced erasure queue fills within the depth
      if (ERS_DEPTH < ERS_QUEUE_DEPTH) begin
        c_ers_full_wait : cover (b_full_wait);
        c_ers_full_leave : cover (erased && (leave_mark == MARK_B) && b_waited_q);
      end
      c_queue_full : cover (!vec_ready && a_in_q && !a_out_q);
      if (POOL_ENV) begin
        c_pool_exhausted : cover (events.pool_exhausted);
        c_budget_stop : cover (budget_pulse != '0);
        c_pass_after_stop : cover ((pass_hot & budget_q) != '0);
        c_leaf_after_exhaustion : cover (u_sched.pool_exhausted != '0 && first_leaf != '0);
        c_two_pools :
        cover ((&u_sched.pool_active) && (u_sched.pool_exhausted != '0)
               && (|(u_sched.member & ~u_sched.ctx_pool)) && (|(u_sched.member & u_sched.ctx_pool)));
      end
    end
  end

endmodule
