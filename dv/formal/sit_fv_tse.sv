// ============================================================================
// sit_fv_tse.sv : Formal wrapper for the tree search engine
// ============================================================================

module sit_fv_tse
  import sit_pkg::*;
#(
    parameter int unsigned CONTEXTS = 2,
    parameter bit          LEAF     = 1'b0
) (
    input logic                         clk,
    input logic                         load_valid,
    input logic          [         1:0] load_ctx,
    input sit_ctx_load_t                load_any,
    input sit_stop_t     [CONTEXTS-1:0] stop,
    input logic                         res_ready
);

  // ==========================================================================
  // Reduced configuration
  // ==========================================================================

  localparam sit_cfg_t CFG = '{
      NUM_ENGINES: 1,
      NUM_CONTEXTS: CONTEXTS,
      MAX_STREAMS: 4,
      MAX_ANTENNAS: 8,
      NUM_SUBCARRIERS: 64,
      QUEUE_DEPTH: 4,
      ROB_DEPTH: 64,
      ROB_SLACK: 16,
      CHAN_FIFO_MATRICES: 2,
      DATA_FIFO_VECTORS: 8,
      NUM_LANES: 1
  };

  localparam int unsigned STOP_WINDOW = 5;
  localparam int unsigned INDEX_W = $clog2(LEVELS);
  localparam bit STACK = !LEAF;

  logic              rst_n;
  logic [TIME_W-1:0] cycle_q;

  // One reset cycle from the initial value, then free running from any counter value
  sit_fv_start u_start (
      .clk  (clk),
      .rst_n(rst_n)
  );

  always_ff @(posedge clk) cycle_q <= cycle_q + 1'b1;

  // ==========================================================================
  // Unit under proof
  // ==========================================================================

  // Outputs that no property reads are left open
  /* verilator lint_off UNUSEDSIGNAL */
  sit_ctx_load_t                load;
  logic          [CONTEXTS-1:0] ctx_free;
  logic                         pass_valid;
  logic          [         1:0] pass_ctx;
  logic          [CONTEXTS-1:0] first_leaf;
  logic                         res_valid;
  sit_result_t                  res;

  // The result names its context in the symbol index
  always_comb begin
    load             = load_any;
    load.tag.sym_idx = SYM_W'(load_ctx);
  end

  /* verilator lint_on UNUSEDSIGNAL */

  sit_tse #(
      .CFG   (CFG),
      .load_t(sit_ctx_load_t),
      .res_t (sit_result_t)
  ) u_tse (
      .clk         (clk),
      .rst_n       (rst_n),
      .cycle_i     (cycle_q),
      .load_valid_i(load_valid),
      .load_ctx_i  (load_ctx),
      .load_i      (load),
      .labels_i    ('0),
      .stop_i      (stop),
      .ctx_free_o  (ctx_free),
      .pass_valid_o(pass_valid),
      .pass_ctx_o  (pass_ctx),
      .first_leaf_o(first_leaf),
      .res_valid_o (res_valid),
      .res_ready_i (res_ready),
      .res_o       (res)
  );

  // ==========================================================================
  // Assumptions: loads as the dispatch unit issues them
  // ==========================================================================

  always_comb begin
    if (rst_n && load_valid) begin
      assume (32'(load_ctx) < CONTEXTS);
      assume (ctx_free[load_ctx[$clog2(CONTEXTS)-1:0]]);
      assume ((load_any.n_levels != '0) && !load_any.n_levels[0] &&
              (load_any.n_levels <= LEVEL_W'(LEVELS)));
    end
  end

  // ==========================================================================
  // Stack bounds
  // ==========================================================================

  // Buffer entries lie below n_levels, the forwarded node at or below the root
  for (genvar c = 0; c < CONTEXTS; c++) begin : g_stack
    logic [LEVEL_W-1:0] levels;
    logic [ LEVELS-1:0] above;

    assign levels = u_tse.levels_q[c];
    assign above  = ~LEVELS'((17'd1 << levels) - 17'd1);

    always_ff @(posedge clk) begin
      if (STACK && rst_n && u_tse.busy_q[c]) begin
        a_levels_legal : assert ((levels != '0) && !levels[0] && (levels <= LEVEL_W'(LEVELS)));
        a_buffer_below : assert ((u_tse.buffer_valid_q[c] & above) == '0);
        if (u_tse.forward_valid_q[c]) a_forward_level : assert (u_tse.forward_q[c].level <= levels);
      end
    end
  end

  // Every pass selects and writes levels inside its own tree
  always_ff @(posedge clk) begin
    if (STACK && rst_n) begin
      if (pass_valid) begin
        a_select_level : assert (u_tse.select_level <= u_tse.levels_q[pass_ctx]);
        if (u_tse.from_buffer)
          a_select_buffer : assert (u_tse.select_level < u_tse.levels_q[pass_ctx]);
      end
      if (u_tse.exp_valid) begin
        a_expand_level : assert (u_tse.exp_level <= u_tse.levels_q[u_tse.exp_ctx]);
        a_expand_busy : assert (u_tse.busy_q[u_tse.exp_ctx] && !u_tse.ended_q[u_tse.exp_ctx]);
      end
    end
  end

  // ==========================================================================
  // Buffer writes
  // ==========================================================================

  // An entry becomes valid only by a pass of its own context that writes its
  // level: the sibling at the node level or the second child below it. A
  // threshold round only clears entries.
  for (genvar c = 0; c < CONTEXTS; c++) begin : g_write
    logic [LEVELS-1:0] valid_q;
    logic [LEVELS-1:0] written_q;
    logic [LEVELS-1:0] written;

    always_comb begin
      written = '0;
      if (u_tse.exp_valid && (u_tse.exp_ctx == 2'(c))) begin
        if (u_tse.exp_from_buffer) written[INDEX_W'(u_tse.exp_level)] = 1'b1;
        if (u_tse.exp_level != '0) written[INDEX_W'(u_tse.exp_level-LEVEL_W'(1))] = 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      valid_q   <= u_tse.buffer_valid_q[c];
      written_q <= written;
    end

    always_ff @(posedge clk) begin
      if (STACK && rst_n) begin
        a_valid_by_write : assert ((u_tse.buffer_valid_q[c] & ~valid_q & ~written_q) == '0);
      end
    end
  end

  // ==========================================================================
  // Deadline stop
  // ==========================================================================

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_stop
    logic                   stopped_q;
    logic [STOP_WINDOW-1:0] age_q;
    logic                   alone_q;
    logic                   others_busy;
    logic                   pulse;

    assign pulse       = stop[c].deadline && !ctx_free[c];
    assign others_busy = (~ctx_free & ~(CONTEXTS'(1) << c)) != '0;

    // Cycles since the pulse, restarted by a load of the context
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        stopped_q <= 1'b0;
        age_q     <= '0;
        alone_q   <= 1'b0;
      end else if (load_valid && (load_ctx == 2'(c))) begin
        stopped_q <= 1'b0;
        age_q     <= '0;
        alone_q   <= 1'b0;
      end else begin
        if (pulse) stopped_q <= 1'b1;
        age_q <= {age_q[STOP_WINDOW-2:0], pulse};
        if (pulse) alone_q <= !others_busy;
        else alone_q <= alone_q && !others_busy;
      end
    end

    always_ff @(posedge clk) begin
      if (STACK && rst_n) begin
        // No pass after the pulse
        if (pass_valid && (pass_ctx == 2'(c))) a_no_pass_after_stop : assert (!stopped_q);

        // Five cycles on, an idle port that belongs to the context offers
        // its result, unless it was already sent
        if (age_q[STOP_WINDOW-1]) begin
          if (!u_tse.lock_q && (u_tse.choice == 2'(c))) begin
            a_stop_offered : assert (ctx_free[c] || res_valid);
          end
          if (alone_q && !others_busy) begin
            a_stop_own_result :
            assert (ctx_free[c] || (res_valid && (res.head.tag.sym_idx == SYM_W'(c))));
          end
        end
      end
    end
  end

  // A result is offered only for a busy context
  always_ff @(posedge clk) begin
    if (STACK && rst_n && res_valid) a_result_owner : assert (32'(res.head.tag.sym_idx) < CONTEXTS);
  end

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_owner
    always_ff @(posedge clk) begin
      if (STACK && rst_n && res_valid && (res.head.tag.sym_idx == SYM_W'(c))) begin
        a_result_busy : assert (!ctx_free[c]);
      end
    end
  end

  // ==========================================================================
  // First leaf before an on-time deadline
  // ==========================================================================

  // Until its first leaf or a deadline pulse, a context issues a pass in
  // every slot cycle, and each pass expands the best child of the one
  // before, so the L-th pass expands a node of level 1 and records the leaf. The bound of a soft
  // search is a cut point here, and is held at PED_MAX until the first leaf
  // as the threshold unit keeps it.
  localparam int unsigned AGE_W = 7;

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_leaf
    logic [  AGE_W-1:0] age_q;
    logic               early_q;
    logic [  AGE_W-1:0] leaf_age;
    logic               pulse;
    logic               fresh;
    logic               slot;
    logic               passed_q;
    logic [LEVEL_W-1:0] prev_level_q;

    assign pulse    = stop[c].deadline && !ctx_free[c];
    assign leaf_age = AGE_W'(4 * u_tse.levels_q[c]);
    assign fresh    = u_tse.busy_q[c] && !u_tse.leaf_q[c] && !u_tse.deadline_q[c];
    assign slot     = (u_tse.slot_ctx == 2'(c));

    always_comb begin
      if (LEAF && rst_n && u_tse.busy_q[c] && u_tse.soft_q[c] && !u_tse.leaf_q[c]) begin
        assume (u_tse.bound_q[c] == PED_MAX);
      end
    end

    // Cycles since the load, a pulse before the cycle of the L-th pass, and
    // the level of the last pass
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        age_q    <= '0;
        early_q  <= 1'b0;
        passed_q <= 1'b0;
      end else if (load_valid && (load_ctx == 2'(c))) begin
        age_q    <= AGE_W'(1);
        early_q  <= 1'b0;
        passed_q <= 1'b0;
      end else begin
        if (age_q != '1) age_q <= age_q + 1'b1;
        if (pulse && (age_q < leaf_age)) early_q <= 1'b1;
        if (pass_valid && (pass_ctx == 2'(c))) begin
          passed_q     <= 1'b1;
          prev_level_q <= u_tse.select_level;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (LEAF && rst_n) begin
        if (fresh) a_leaf_no_end : assert (!u_tse.ended_q[c]);
        if (fresh && slot) begin
          a_leaf_issue : assert (u_tse.issue);
          a_leaf_level :
          assert (!u_tse.from_buffer && (u_tse.select_level
                                         == (passed_q ? prev_level_q - LEVEL_W'(1) : u_tse.levels_q[c])));
        end
        if (res_valid && (res.head.tag.sym_idx == SYM_W'(c)) && res.head.no_leaf) begin
          a_leaf_result : assert (u_tse.deadline_q[c]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (STACK && rst_n) begin
      c_leaf_last :
      cover (g_leaf[0].age_q == g_leaf[0].leaf_age + AGE_W'(4) && first_leaf[0]
                           && u_tse.levels_q[0] == LEVEL_W'(4));
      c_no_leaf_early : cover (res_valid && res.head.no_leaf && g_leaf[1].early_q);
    end
  end

  // ==========================================================================
  // Reachability of the proved cases
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (STACK && rst_n) begin
      c_top_entry :
      cover (u_tse.busy_q[0] && u_tse.levels_q[0] == LEVEL_W'(8) && u_tse.buffer_valid_q[0][7]);
      c_top_entry_wide :
      cover (u_tse.busy_q[0] && u_tse.levels_q[0] == LEVEL_W'(16) && u_tse.buffer_valid_q[0][15]);
      c_leaf_pass : cover (u_tse.exp_valid && (u_tse.exp_level == 4'd0));
      c_stop_result :
      cover (g_stop[0].age_q[STOP_WINDOW-1] && g_stop[0].alone_q && res_valid &&
                             (res.head.tag.sym_idx == '0) && res.head.deadline_stop);
      c_stop_passes :
      cover (g_stop[1].stopped_q && !ctx_free[1] && res_valid && (res.head.passes > 24'd2) &&
                             (res.head.tag.sym_idx == 16'd1) && res.head.deadline_stop);
    end
  end

endmodule
