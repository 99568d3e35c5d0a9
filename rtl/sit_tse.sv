// ============================================================================
// sit_tse.sv : Single-tree search engine, four interleaved contexts
// ============================================================================

module sit_tse
  import sit_pkg::*;
#(
    parameter sit_cfg_t CFG    = SIT_CFG_DEFAULT,
    parameter type      load_t = sit_ctx_load_t,
    parameter type      res_t  = sit_result_t
) (
    input  logic                               clk,
    input  logic                               rst_n,
    // Only the phase of the cycle counter selects the context slot.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        [          TIME_W-1:0] cycle_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                               load_valid_i,
    input  logic        [                 1:0] load_ctx_i,
    input  load_t                              load_i,
    input  sit_labels_t [                 1:0] labels_i,
    input  sit_stop_t   [CFG.NUM_CONTEXTS-1:0] stop_i,
    output logic        [CFG.NUM_CONTEXTS-1:0] ctx_free_o,
    output logic                               pass_valid_o,
    output logic        [                 1:0] pass_ctx_o,
    output logic        [CFG.NUM_CONTEXTS-1:0] first_leaf_o,
    output logic                               yield_valid_o,
    output logic        [                 1:0] yield_ctx_o,
    output logic                               res_valid_o,
    input  logic                               res_ready_i,
    output res_t                               res_o
);

  // ==========================================================================
  // Types and constants
  // ==========================================================================

  localparam int unsigned CONTEXTS = CFG.NUM_CONTEXTS;
  // The round-robin always has four slots, and contexts above CONTEXTS stay idle
  localparam int unsigned SLOTS = 4;

  typedef struct packed {
    sit_order_t       order;
    logic             ordered;
    logic [PED_W-1:0] ped;
    logic [PED_W-1:0] parent_ped;
    sit_path_t        path;
    sit_path_labels_t labels;
  } entry_t;

  typedef struct packed {
    logic [3:0]       level;
    logic [PED_W-1:0] ped;
    sit_path_t        path;
    sit_path_labels_t labels;
    sit_resid_t       own_z;
    sit_center_t      own_c;
  } forward_t;

  function automatic logic [PT_IDX_W-1:0] order_index(input sit_order_t order);
    return order.last_up ? order.hi : order.lo;
  endfunction

  function automatic sit_path_t with_index(input sit_path_t path, input logic [2:0] level,
                                           input logic [PT_IDX_W-1:0] index);
    sit_path_t result;
    result = path;
    result[level] = index;
    return result;
  endfunction

  function automatic sit_path_labels_t with_label(input sit_path_labels_t labels,
                                                  input logic [2:0] level,
                                                  input logic [MAX_PAM_BITS-1:0] label);
    sit_path_labels_t result;
    result = labels;
    result[level] = label;
    return result;
  endfunction

  // Own PED for ordered children, parent PED for unordered ones
  function automatic logic [PED_W-1:0] key_of(input logic ordered, input logic [PED_W-1:0] ped,
                                              input logic [PED_W-1:0] parent_ped);
    return ordered ? ped : parent_ped;
  endfunction

  // Bits of the tree: level below n_levels, bit below the level's label size
  function automatic sit_path_labels_t existing_bits(input logic [3:0] levels,
                                                     input logic [LEVELS-1:0][2:0] bits);
    sit_path_labels_t result;
    for (int m = 0; m < LEVELS; m++) begin
      result[m] = (4'(m) < levels) ? MAX_PAM_BITS'((7'd1 << bits[m]) - 7'd1) : '0;
    end
    return result;
  endfunction

  function automatic logic slot_before(input logic [SLOT_W-1:0] a, input logic [SLOT_W-1:0] b);
    logic [SLOT_W-1:0] diff;
    diff = a - b;
    return diff[SLOT_W-1];
  endfunction

  // ==========================================================================
  // Context state
  // ==========================================================================

  logic             [ SLOTS-1:0]                                   busy_q;
  logic             [ SLOTS-1:0]                                   ended_q;
  logic             [ SLOTS-1:0]                                   leaf_q;
  logic             [ SLOTS-1:0]                                   deadline_q;
  logic             [ SLOTS-1:0]                                   budget_q;
  logic             [ SLOTS-1:0]                                   deadline_stop_q;
  logic             [ SLOTS-1:0]                                   budget_stop_q;
  logic             [ SLOTS-1:0][  PED_W-1:0]                      radius_q;
  sit_path_t        [ SLOTS-1:0]                                   best_q;
  sit_path_labels_t [ SLOTS-1:0]                                   ml_labels_q;
  logic             [ SLOTS-1:0][ PASS_W-1:0]                      passes_q;
  logic             [ SLOTS-1:0]                                   forward_valid_q;
  forward_t         [ SLOTS-1:0]                                   forward_q;
  logic             [ SLOTS-1:0][ LEVELS-1:0]                      buffer_valid_q;
  entry_t           [ SLOTS-1:0][ LEVELS-1:0]                      buffer_q;

  // Soft search phase, and the top center of the root. The rest of the
  // root vector stays in the parent store of the top buffer level, which
  // only the root pass writes.
  logic             [ SLOTS-1:0]                                   phase_two_q;
  logic             [ SLOTS-1:0][  CTR_W-1:0]                      root_top_c_q;

  // Buffer vectors of the slot context, from the per-level stores
  sit_resid_t       [LEVELS-1:0]                                   stored_parent_z;
  sit_center_t      [LEVELS-1:0]                                   stored_parent_c;
  sit_resid_t       [LEVELS-1:0]                                   stored_own_z;
  sit_center_t      [LEVELS-1:0]                                   stored_own_c;

  // Search problem, held while the context is busy
  logic             [ SLOTS-1:0][        3:0]                      levels_q;
  logic             [ SLOTS-1:0][ LEVELS-1:0][      2:0]           level_bits_q;
  logic             [ SLOTS-1:0][STREAMS-1:0][  G_W-1:0]           g_q;
  logic             [ SLOTS-1:0][        5:0][      1:0][ A_W-1:0] a_q;
  logic             [ SLOTS-1:0][        5:0][      1:0][AN_W-1:0] a_norm_q;
  logic             [ SLOTS-1:0]                                   soft_q;
  logic             [ SLOTS-1:0][STREAMS-1:0][PED_W-1:0]           clip_q;
  logic             [ SLOTS-1:0][  CAP_W-1:0]                      cap_q;
  logic             [ SLOTS-1:0]                                   cap_en_q;
  logic             [ SLOTS-1:0][STREAMS-1:0][      1:0]           perm_q;
  sit_tag_t         [ SLOTS-1:0]                                   tag_q;

  // Label tables and existing bits of every context
  sit_labels_t      [ SLOTS-1:0]                                   context_labels;
  sit_path_labels_t [ SLOTS-1:0]                                   exists;

  logic             [ SLOTS-1:0]                                   load_hit;
  logic             [ SLOTS-1:0]                                   stop_deadline;
  logic             [ SLOTS-1:0]                                   stop_budget;

  always_comb begin
    for (int c = 0; c < SLOTS; c++) begin
      load_hit[c]      = load_valid_i && (load_ctx_i == 2'(c)) && (c < CONTEXTS);
      stop_deadline[c] = 1'b0;
      stop_budget[c]   = 1'b0;
      if (c < CONTEXTS) begin
        stop_deadline[c] = stop_i[c].deadline;
        stop_budget[c]   = stop_i[c].budget;
      end
      context_labels[c] = labels_i[tag_q[c].desc_slot];
      exists[c]         = existing_bits(levels_q[c], level_bits_q[c]);
    end
  end

  // ==========================================================================
  // Stage 1: context slot and node select
  // ==========================================================================

  logic        [       1:0] slot_ctx;
  logic                     slot_active;
  logic                     has_node;
  logic                     first_phase;
  logic                     has_work;
  logic                     restart;
  logic                     cap_reached;
  logic                     stop_now;
  logic                     issue;
  logic                     finish;
  logic                     from_buffer;
  logic                     from_root;
  logic        [       2:0] deepest;
  logic        [       2:0] root_level;
  sit_resid_t               root_z;
  sit_center_t              root_c;
  logic        [       3:0] select_level;
  logic        [ PED_W-1:0] select_ped;
  sit_resid_t               select_own_z;
  sit_center_t              select_own_c;
  logic        [ PED_W-1:0] select_parent_ped;
  sit_resid_t               select_parent_z;
  sit_center_t              select_parent_c;
  sit_order_t               select_order;
  logic        [PASS_W-1:0] passes_next;

  logic        [       1:0] node_ctx;
  logic        [       1:0] expand_ctx;

  // The slot phase comes from the previous cycle, which keeps the cycle
  // counter input off the node select. The counter steps by one every cycle,
  // so the two agree from the second cycle after reset, before any context
  // can be busy.
  //
  // Equal copies of the phase drive the control flags, the node fields, the
  // expand stage and each level of the vector store, so that no single net
  // carries the whole select. The keep attribute stops synthesis from joining
  // them back into one register.
  (* keep *)logic        [       1:0] phase_q;
  (* keep *)logic        [       1:0] node_phase_q;
  (* keep *)logic        [       1:0] expand_phase_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) phase_q <= '0;
    else phase_q <= cycle_i[1:0] + 2'd1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) node_phase_q <= '0;
    else node_phase_q <= cycle_i[1:0] + 2'd1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) expand_phase_q <= '0;
    else expand_phase_q <= cycle_i[1:0] + 2'd1;
  end

  assign slot_ctx   = phase_q;
  assign node_ctx   = node_phase_q;
  assign expand_ctx = expand_phase_q;

  // Root vector of the slot context
  always_comb begin
    root_level         = 3'(levels_q[node_ctx] - 4'd1);
    root_z             = stored_parent_z[root_level];
    root_c             = stored_parent_c[root_level];
    root_c[root_level] = root_top_c_q[node_ctx];
  end

  always_comb begin
    slot_active = busy_q[slot_ctx] && !ended_q[slot_ctx];
    has_node    = forward_valid_q[slot_ctx] || (|buffer_valid_q[slot_ctx]);
    first_phase = soft_q[slot_ctx] && !phase_two_q[slot_ctx];
    has_work    = has_node || first_phase;
    cap_reached = cap_en_q[slot_ctx] && (passes_q[slot_ctx] >= PASS_W'(cap_q[slot_ctx]));
    stop_now    = deadline_q[slot_ctx] || (leaf_q[slot_ctx] && (budget_q[slot_ctx] || cap_reached));
    issue       = slot_active && has_work && !stop_now;
    restart     = issue && !has_node;
    finish      = slot_active && !issue;

    // The node source ignores the mode, because a context without a node
    // issues only in the first phase of a soft search.
    from_buffer = !forward_valid_q[slot_ctx] && (|buffer_valid_q[slot_ctx]);
    from_root   = !has_node;

    // Lowest valid level of the buffer
    deepest     = '0;
    for (int level = LEVELS - 1; level >= 0; level--) begin
      if (buffer_valid_q[slot_ctx][level]) deepest = 3'(level);
    end

    if (from_root) begin
      select_level = levels_q[node_ctx];
      select_ped   = '0;
      select_own_z = root_z;
      select_own_c = root_c;
    end else if (from_buffer) begin
      select_level = {1'b0, deepest};
      select_ped   = buffer_q[node_ctx][deepest].ped;
      select_own_z = stored_own_z[deepest];
      select_own_c = stored_own_c[deepest];
    end else begin
      select_level = forward_q[node_ctx].level;
      select_ped   = forward_q[node_ctx].ped;
      select_own_z = forward_q[node_ctx].own_z;
      select_own_c = forward_q[node_ctx].own_c;
    end
    select_parent_ped = buffer_q[node_ctx][deepest].parent_ped;
    select_parent_z   = stored_parent_z[deepest];
    select_parent_c   = stored_parent_c[deepest];
    select_order      = buffer_q[node_ctx][deepest].order;
    passes_next       = (&passes_q[slot_ctx]) ? passes_q[slot_ctx] : passes_q[slot_ctx] + 1'b1;
  end

  assign pass_valid_o = issue;
  assign pass_ctx_o   = slot_ctx;

  // ==========================================================================
  // Stages 2 and 3: children and sibling arithmetic
  // ==========================================================================

  logic                exp_valid;
  logic          [1:0] exp_ctx;
  logic          [3:0] exp_level;
  logic                exp_from_buffer;
  sit_tse_pass_t       exp;

  sit_tse_expand #(
      .CONTEXTS(SLOTS)
  ) u_expand (
      .clk              (clk),
      .rst_n            (rst_n),
      .sel_valid_i      (issue),
      .sel_ctx_i        (expand_ctx),
      .sel_level_i      (select_level),
      .sel_from_buffer_i(from_buffer),
      .sel_ped_i        (select_ped),
      .sel_own_z_i      (select_own_z),
      .sel_own_c_i      (select_own_c),
      .sel_parent_ped_i (select_parent_ped),
      .sel_parent_z_i   (select_parent_z),
      .sel_parent_c_i   (select_parent_c),
      .sel_order_i      (select_order),
      .level_bits_i     (level_bits_q),
      .g_i              (g_q),
      .a_i              (a_q),
      .a_norm_i         (a_norm_q),
      .labels_i         (context_labels),
      .exp_valid_o      (exp_valid),
      .exp_ctx_o        (exp_ctx),
      .exp_level_o      (exp_level),
      .exp_from_buffer_o(exp_from_buffer),
      .exp_o            (exp)
  );

  // ==========================================================================
  // Stage 4: leaf rule, bound compares and buffer write
  // ==========================================================================

  logic             [       3:0]                        child_level;
  logic                                                 node_is_leaf;
  logic                                                 children_are_leaves;
  logic                                                 node_ordered;
  logic             [ PED_W-1:0]                        node_parent_ped;
  sit_path_t                                            node_path;
  sit_path_labels_t                                     node_labels;
  sit_path_t                                            best_path;
  sit_path_labels_t                                     best_labels;
  logic                                                 soft_search;
  logic                                                 soft_bound;
  logic             [ PED_W-1:0]                        radius;
  logic             [ PED_W-1:0]                        bound;
  logic             [ PED_W-1:0]                        leaf_ped;
  sit_path_t                                            leaf_path;
  sit_path_labels_t                                     leaf_labels;
  logic                                                 leaf_candidate;
  logic                                                 accept;
  logic                                                 shrink;
  logic                                                 sibling_keep;
  logic                                                 second_keep;
  logic                                                 forward_keep;
  logic             [LEVELS-1:0]                        prune;
  logic                                                 event_valid;
  sit_tse_event_t                                       leaf_event;
  logic             [ SLOTS-1:0][ PED_W-1:0]            bound_q;
  logic             [ SLOTS-1:0][LEVELS-1:0][PED_W-1:0] keys;

  // Compare every stored and new key against the old bound and against the
  // candidate leaf in parallel, then combine with the leaf decision.
  function automatic logic within_bound(input logic [PED_W-1:0] key,
                                        input logic [PED_W-1:0] old_bound,
                                        input logic [PED_W-1:0] leaf, input logic leaf_shrinks);
    return (key <= old_bound) && !(leaf_shrinks && (key > leaf));
  endfunction

  function automatic logic [PED_W-1:0] clamp_sum(input logic [PED_W-1:0] ped,
                                                 input logic [PED_W-1:0] clip);
    logic [PED_W:0] sum;
    sum = {1'b0, ped} + {1'b0, clip};
    return sum[PED_W] ? PED_MAX : sum[PED_W-1:0];
  endfunction

  always_comb begin
    child_level = exp_level - 4'd1;
    node_is_leaf = exp_level == 4'd0;
    children_are_leaves = exp_level == 4'd1;
    leaf_candidate = node_is_leaf || children_are_leaves;
    node_ordered = buffer_q[exp_ctx][exp_level[2:0]].ordered;
    node_parent_ped = buffer_q[exp_ctx][exp_level[2:0]].parent_ped;
    node_path = exp_from_buffer ? buffer_q[exp_ctx][exp_level[2:0]].path : forward_q[exp_ctx].path;
    node_labels = exp_from_buffer ? buffer_q[exp_ctx][exp_level[2:0]].labels :
        forward_q[exp_ctx].labels;
    best_path = with_index(node_path, child_level[2:0], exp.best.order.hi);
    best_labels = with_label(node_labels, child_level[2:0], exp.best.label);
    soft_search = soft_q[exp_ctx];
    soft_bound = soft_search && phase_two_q[exp_ctx];
    radius = radius_q[exp_ctx];
    bound = soft_bound ? bound_q[exp_ctx] : radius;
    leaf_ped = node_is_leaf ? exp.ped : exp.best.ped;
    leaf_path = node_is_leaf ? node_path : best_path;
    leaf_labels = node_is_leaf ? node_labels : best_labels;

    accept = exp_valid && leaf_candidate &&
        (!leaf_q[exp_ctx] || (leaf_ped < radius) ||
         ((leaf_ped == radius) && (leaf_path < best_q[exp_ctx])));
    // Only the radius shrinks the bound within the pass, in a hard search
    // and in the first phase of a soft one
    shrink = accept && !soft_bound;

    sibling_keep = exp_from_buffer && exp.sibling.exists &&
        (node_ordered ? within_bound(exp.sibling.ped, bound, leaf_ped, shrink) :
         within_bound(node_parent_ped, bound, leaf_ped, shrink));
    forward_keep = !leaf_candidate && (exp.best.ped <= bound);
    if (children_are_leaves) begin
      second_keep = exp.second.exists &&
          (exp.ordered ? within_bound(exp.second.ped, bound, leaf_ped, shrink) :
           within_bound(exp.ped, bound, leaf_ped, shrink));
    end else begin
      second_keep = exp.second.exists &&
          (exp.ordered ? (exp.second.ped <= bound) && (exp.best.ped <= bound) :
                         (exp.ped <= bound));
    end

    for (int level = 0; level < LEVELS; level++) begin
      prune[level] = shrink && (key_of(
        buffer_q[exp_ctx][level].ordered,
        buffer_q[exp_ctx][level].ped,
        buffer_q[exp_ctx][level].parent_ped
      ) > leaf_ped);
    end

    // Leaf event of a soft search, for the threshold unit
    event_valid = exp_valid && soft_search && leaf_candidate;
    leaf_event.ctx = exp_ctx;
    leaf_event.accepted = accept;
    leaf_event.leaf_ped = leaf_ped;
    leaf_event.radius = radius;
    leaf_event.differ = (leaf_labels ^ ml_labels_q[exp_ctx]) & exists[exp_ctx];
    for (int k = 0; k < STREAMS; k++) begin
      leaf_event.clamp[k] = clamp_sum(leaf_ped, clip_q[exp_ctx][k]);
    end
    leaf_event.parent_labels = node_labels;
  end

  // First leaf, registered to keep the leaf rule off the output path
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_leaf_o <= '0;
    end else begin
      for (int c = 0; c < CONTEXTS; c++) begin
        first_leaf_o[c] <= accept && (exp_ctx == 2'(c)) && !leaf_q[c];
      end
    end
  end

  // ==========================================================================
  // Threshold rounds of the soft search
  // ==========================================================================

  logic                                                       round_valid;
  logic [       1:0]                                          round_ctx;
  logic [LEVELS-1:0]                                          round_prune;
  logic [ SLOTS-1:0][LEVELS-1:0][MAX_PAM_BITS-1:0][PED_W-1:0] cbar;

  always_comb begin
    for (int c = 0; c < SLOTS; c++) begin
      for (int level = 0; level < LEVELS; level++) begin
        keys[c][level] = key_of(buffer_q[c][level].ordered, buffer_q[c][level].ped,
                                buffer_q[c][level].parent_ped);
      end
    end
  end

  sit_tse_thresh #(
      .CONTEXTS(SLOTS)
  ) u_thresh (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear_i      (load_hit),
      .event_valid_i(event_valid),
      .event_i      (leaf_event),
      .exists_i     (exists),
      .radius_i     (radius_q),
      .ml_labels_i  (ml_labels_q),
      .keys_i       (keys),
      .prune_valid_o(round_valid),
      .prune_ctx_o  (round_ctx),
      .prune_o      (round_prune),
      .bound_o      (bound_q),
      .cbar_o       (cbar)
  );

  // ==========================================================================
  // Result port
  // ==========================================================================

  logic                        lock_q;
  logic [      1:0]            lock_ctx_q;
  logic [      1:0]            beat_q;
  logic [SLOTS-1:0][SLOTS-1:0] older_q;
  logic [SLOTS-1:0]            waiting;
  logic [      1:0]            winner_low;
  logic [      1:0]            winner_high;
  logic [      1:0]            choice;
  logic [      1:0]            out_ctx;
  logic                        fire;

  // Slot order of every pair of contexts, set when either one is loaded, to
  // keep the slot compares off the result path
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      older_q <= '0;
    end else begin
      for (int c = 0; c < SLOTS; c++) begin
        if (load_hit[c]) begin
          for (int other = 0; other < SLOTS; other++) begin
            if (other != c) begin
              older_q[c][other] <= slot_before(load_i.tag.slot, tag_q[other].slot);
              older_q[other][c] <= slot_before(tag_q[other].slot, load_i.tag.slot);
            end
          end
        end
      end
    end
  end

  // The oldest busy context owns the port and is offered once its search has
  // ended. A newer result that ended early is held back, because once offered
  // it could not be replaced and would block the older one behind it.
  always_comb begin
    waiting = busy_q;
    winner_low = (waiting[0] && (!waiting[1] || !older_q[1][0])) ? 2'd0 : 2'd1;
    winner_high = (waiting[2] && (!waiting[3] || !older_q[3][2])) ? 2'd2 : 2'd3;
    choice = (waiting[winner_low] && (!waiting[winner_high] ||
                                      !older_q[winner_high][winner_low])) ?
        winner_low : winner_high;
    out_ctx = lock_q ? lock_ctx_q : choice;
  end

  assign res_valid_o = lock_q || ((|waiting) && ended_q[choice]);
  assign fire        = res_valid_o && res_ready_i;

  // Beat j carries sorted stream j, I axis first
  logic [SLOTS-1:0][BITS_PER_STR-1:0][PED_W-1:0] beat_cbar;

  always_comb begin
    for (int c = 0; c < SLOTS; c++) begin
      for (int b = 0; b < MAX_PAM_BITS; b++) begin
        beat_cbar[c][b]              = cbar[c][{beat_q, 1'b1}][b];
        beat_cbar[c][b+MAX_PAM_BITS] = cbar[c][{beat_q, 1'b0}][b];
      end
    end
  end

  always_comb begin
    res_o                    = '0;
    res_o.beat               = beat_q;
    res_o.head.tag           = tag_q[out_ctx];
    res_o.head.perm          = perm_q[out_ctx];
    res_o.head.ml_idx        = best_q[out_ctx];
    res_o.head.lambda_ml     = radius_q[out_ctx];
    res_o.head.passes        = passes_q[out_ctx];
    res_o.head.erasure       = !leaf_q[out_ctx];
    res_o.head.no_leaf       = !leaf_q[out_ctx];
    res_o.head.deadline_stop = deadline_stop_q[out_ctx];
    res_o.head.budget_stop   = budget_stop_q[out_ctx];
    if (soft_q[out_ctx]) res_o.cbar = beat_cbar[out_ctx];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_q     <= 1'b0;
      lock_ctx_q <= '0;
      beat_q     <= '0;
    end else if (fire) begin
      lock_ctx_q <= out_ctx;
      if (beat_q == 2'd3) begin
        lock_q <= 1'b0;
        beat_q <= '0;
      end else begin
        lock_q <= 1'b1;
        beat_q <= beat_q + 1'b1;
      end
    end else if (res_valid_o) begin
      lock_q     <= 1'b1;
      lock_ctx_q <= out_ctx;
    end
  end

  assign ctx_free_o = ~busy_q[CONTEXTS-1:0];

  // Yield offer of the oldest busy context. A stop of any newer context
  // would leave its context held behind the older search.
  assign yield_valid_o = (|waiting) && soft_q[choice] && phase_two_q[choice] && !ended_q[choice]
      && !deadline_q[choice] && !budget_q[choice];
  assign yield_ctx_o = choice;

  // ==========================================================================
  // Context control
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q          <= '0;
      ended_q         <= '0;
      leaf_q          <= '0;
      deadline_q      <= '0;
      budget_q        <= '0;
      deadline_stop_q <= '0;
      budget_stop_q   <= '0;
      phase_two_q     <= '0;
      radius_q        <= '0;
      best_q          <= '0;
      ml_labels_q     <= '0;
      passes_q        <= '0;
      forward_valid_q <= '0;
      buffer_valid_q  <= '0;
    end else begin
      // Stop pulses
      for (int c = 0; c < SLOTS; c++) begin
        if (busy_q[c] && !ended_q[c]) begin
          deadline_q[c] <= deadline_q[c] || stop_deadline[c];
          budget_q[c]   <= budget_q[c] || stop_budget[c];
        end
      end

      // Pass issue and end of search
      if (issue) passes_q[slot_ctx] <= passes_next;
      if (restart) phase_two_q[slot_ctx] <= 1'b1;
      if (finish) begin
        ended_q[slot_ctx]         <= 1'b1;
        deadline_stop_q[slot_ctx] <= has_work && deadline_q[slot_ctx];
        budget_stop_q[slot_ctx]   <= has_work && !deadline_q[slot_ctx];
      end

      // Threshold round; the entries that a pass writes at the same edge
      // take the pass result below
      if (round_valid) begin
        for (int level = 0; level < LEVELS; level++) begin
          if (round_prune[level]) buffer_valid_q[round_ctx][level] <= 1'b0;
        end
      end

      // Pass results
      if (exp_valid) begin
        for (int level = 0; level < LEVELS; level++) begin
          if (prune[level]) buffer_valid_q[exp_ctx][level] <= 1'b0;
        end
        if (exp_from_buffer) buffer_valid_q[exp_ctx][exp_level[2:0]] <= sibling_keep;
        if (!node_is_leaf) buffer_valid_q[exp_ctx][child_level[2:0]] <= second_keep;
        forward_valid_q[exp_ctx] <= forward_keep;
        if (accept) begin
          leaf_q[exp_ctx]      <= 1'b1;
          radius_q[exp_ctx]    <= leaf_ped;
          best_q[exp_ctx]      <= leaf_path;
          ml_labels_q[exp_ctx] <= leaf_labels;
        end
      end

      // Result sent
      if (fire && (beat_q == 2'd3)) busy_q[out_ctx] <= 1'b0;

      // Load
      for (int c = 0; c < SLOTS; c++) begin
        if (load_hit[c]) begin
          busy_q[c]          <= 1'b1;
          ended_q[c]         <= 1'b0;
          leaf_q[c]          <= 1'b0;
          deadline_q[c]      <= 1'b0;
          budget_q[c]        <= 1'b0;
          deadline_stop_q[c] <= 1'b0;
          budget_stop_q[c]   <= 1'b0;
          phase_two_q[c]     <= 1'b0;
          radius_q[c]        <= PED_MAX;
          best_q[c]          <= '0;
          ml_labels_q[c]     <= '0;
          passes_q[c]        <= '0;
          forward_valid_q[c] <= 1'b1;
          buffer_valid_q[c]  <= '0;
        end
      end
    end
  end

  // ==========================================================================
  // Context data
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (exp_valid) begin
      if (exp_from_buffer) begin
        buffer_q[exp_ctx][exp_level[2:0]].order <= exp.sibling.order;
        buffer_q[exp_ctx][exp_level[2:0]].ped <= exp.sibling.ped;
        buffer_q[exp_ctx][exp_level[2:0]].path <= with_index(
            node_path, exp_level[2:0], order_index(exp.sibling.order)
        );
        buffer_q[exp_ctx][exp_level[2:0]].labels <= with_label(
            node_labels, exp_level[2:0], exp.sibling.label
        );
      end
      if (!node_is_leaf) begin
        buffer_q[exp_ctx][child_level[2:0]] <= '{
            order: exp.second.order,
            ordered: exp.ordered,
            ped: exp.second.ped,
            parent_ped: exp.ped,
            path: with_index(node_path, child_level[2:0], order_index(exp.second.order)),
            labels: with_label(node_labels, child_level[2:0], exp.second.label)
        };
        forward_q[exp_ctx] <= '{
            level: child_level,
            ped: exp.best.ped,
            path: best_path,
            labels: best_labels,
            own_z: exp.best.z,
            own_c: exp.best.c
        };
      end
    end

    // The root pass of the second phase starts from an empty path, as the
    // first pass does
    if (restart) begin
      forward_q[slot_ctx].path   <= '0;
      forward_q[slot_ctx].labels <= '0;
    end

    for (int c = 0; c < SLOTS; c++) begin
      if (load_hit[c]) begin
        forward_q[c] <= '{
            level: load_i.n_levels,
            ped: '0,
            path: '0,
            labels: '0,
            own_z: load_i.resid,
            own_c: load_i.center
        };
        root_top_c_q[c] <= load_i.center[3'(load_i.n_levels-4'd1)];
        levels_q[c] <= load_i.n_levels;
        level_bits_q[c] <= load_i.pam_bits;
        g_q[c] <= load_i.g;
        a_q[c] <= load_i.a;
        a_norm_q[c] <= load_i.a_norm;
        soft_q[c] <= load_i.soft_en;
        clip_q[c] <= load_i.clip_metric;
        cap_q[c] <= load_i.cap;
        cap_en_q[c] <= load_i.cap_en;
        perm_q[c] <= load_i.perm;
        tag_q[c] <= load_i.tag;
      end
    end
  end

  // ==========================================================================
  // Buffer vectors
  // ==========================================================================

  // An entry of level l keeps the parent's residuals up to level l and the
  // centers and its own vector below level l, which is all a later pass reads.

  for (genvar level = 0; level < LEVELS; level++) begin : g_store
    logic second_write;
    logic [SLOTS-1:0][level:0][Z_W-1:0] parent_z_q;
    (* keep *) logic [1:0] store_phase_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) store_phase_q <= '0;
      else store_phase_q <= cycle_i[1:0] + 2'd1;
    end

    assign second_write = exp_valid && (exp_level == 4'(level + 1));

    always_ff @(posedge clk) begin
      if (second_write) parent_z_q[exp_ctx] <= exp.own_z[level:0];
    end

    assign stored_parent_z[level] = sit_resid_t'(parent_z_q[store_phase_q]);

    if (level > 0) begin : g_lower
      logic sibling_write;
      logic [SLOTS-1:0][level-1:0][CTR_W-1:0] parent_c_q;
      logic [SLOTS-1:0][level-1:0][Z_W-1:0] own_z_q;
      logic [SLOTS-1:0][level-1:0][CTR_W-1:0] own_c_q;

      assign sibling_write = exp_valid && exp_from_buffer && (exp_level == 4'(level));

      always_ff @(posedge clk) begin
        if (second_write) begin
          parent_c_q[exp_ctx] <= exp.own_c[level-1:0];
          own_z_q[exp_ctx]    <= exp.second.z[level-1:0];
          own_c_q[exp_ctx]    <= exp.second.c[level-1:0];
        end else if (sibling_write) begin
          own_z_q[exp_ctx] <= exp.sibling.z[level-1:0];
          own_c_q[exp_ctx] <= exp.sibling.c[level-1:0];
        end
      end

      assign stored_parent_c[level] = sit_center_t'(parent_c_q[store_phase_q]);
      assign stored_own_z[level]    = sit_resid_t'(own_z_q[store_phase_q]);
      assign stored_own_c[level]    = sit_center_t'(own_c_q[store_phase_q]);
    end else begin : g_leaf
      assign stored_parent_c[level] = '0;
      assign stored_own_z[level]    = '0;
      assign stored_own_c[level]    = '0;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  function automatic logic bits_in_range(input logic [LEVELS-1:0][2:0] bits);
    for (int level = 0; level < LEVELS; level++) begin
      if (bits[level] > 3'(MAX_PAM_BITS)) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Every valid entry of a hard search has its key within the radius
  function automatic logic keys_within(input logic [LEVELS-1:0] valid,
                                       input logic [LEVELS-1:0][PED_W-1:0] entry_keys,
                                       input logic [PED_W-1:0] limit);
    for (int level = 0; level < LEVELS; level++) begin
      if (valid[level] && (entry_keys[level] > limit)) return 1'b0;
    end
    return 1'b1;
  endfunction

  // No busy context holds an older slot
  function automatic logic oldest_busy(input logic [SLOTS-1:0] busy,
                                       input logic [SLOTS-1:0][SLOTS-1:0] older,
                                       input logic [1:0] ctx);
    for (int c = 0; c < SLOTS; c++) begin
      if (busy[c] && older[c][ctx]) return 1'b0;
    end
    return 1'b1;
  endfunction

  initial begin
    if (CONTEXTS < 1 || CONTEXTS > SLOTS) $error("sit_tse: NUM_CONTEXTS must be 1 to 4");
  end

  a_load_free :
  assert property (@(posedge clk) disable iff (!rst_n)
                   load_valid_i |-> (32'(load_ctx_i) < CONTEXTS) && !busy_q[load_ctx_i]);
  a_load_levels :
  assert property (@(posedge clk) disable iff (!rst_n)
                   load_valid_i |-> load_i.n_levels inside {4'd2, 4'd4, 4'd6, 4'd8});
  a_load_bits :
  assert property (@(posedge clk) disable iff (!rst_n) load_valid_i |-> bits_in_range(
      load_i.pam_bits
  ));
  a_result_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   res_valid_o && !res_ready_i |=> res_valid_o && $stable(
      res_o
  ));
  a_result_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
                   fire && beat_q != 2'd3 |=> res_valid_o && lock_q);
  a_pass_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
                   exp_valid |-> exp_ctx == 2'(cycle_i[1:0] - 2'd3));
  a_expand_level :
  assert property (@(posedge clk) disable iff (!rst_n)
                   exp_valid |-> exp_level <= levels_q[exp_ctx]);
  a_pass_level :
  assert property (@(posedge clk) disable iff (!rst_n)
                   issue |-> select_level <= levels_q[slot_ctx] &&
                   (!from_buffer || select_level < levels_q[slot_ctx]));
  a_lower_levels_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
                   issue |-> (buffer_valid_q[slot_ctx] &
                              LEVELS'((9'd1 << select_level) - 9'd1)) == '0);
  // Step 6 keeps every key of a hard search and of a first phase in the radius
  a_radius_keys_within_radius :
  assert property (@(posedge clk) disable iff (!rst_n)
                   issue && !(soft_q[slot_ctx] && phase_two_q[slot_ctx]) |-> keys_within(
      buffer_valid_q[slot_ctx], keys[slot_ctx], radius_q[slot_ctx]
  ));
  a_soft_bound_above_radius :
  assert property (@(posedge clk) disable iff (!rst_n)
                   busy_q[slot_ctx] && soft_q[slot_ctx] |-> bound_q[slot_ctx] >= radius_q[slot_ctx]);
  a_round_not_hard :
  assert property (@(posedge clk) disable iff (!rst_n) round_valid |-> soft_q[round_ctx]);
  a_phase_follows_counter :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> phase_q == cycle_i[1:0] || busy_q == '0);
  a_ended_not_issuing :
  assert property (@(posedge clk) disable iff (!rst_n)
                   issue |-> !ended_q[slot_ctx] && busy_q[slot_ctx]);
  a_ended_not_expanding :
  assert property (@(posedge clk) disable iff (!rst_n) exp_valid |-> !ended_q[exp_ctx]);

  // Yield offer
  a_yield_second_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
                   yield_valid_o |-> busy_q[yield_ctx_o] && soft_q[yield_ctx_o] &&
                   phase_two_q[yield_ctx_o] && !ended_q[yield_ctx_o]);
  a_yield_not_stopped :
  assert property (@(posedge clk) disable iff (!rst_n)
                   yield_valid_o |-> !deadline_q[yield_ctx_o] && !budget_q[yield_ctx_o]);
  a_yield_oldest :
  assert property (@(posedge clk) disable iff (!rst_n) yield_valid_o |-> oldest_busy(
      busy_q, older_q, yield_ctx_o
  ));

  // Second phase of the soft search
  a_restart_without_node :
  assert property (@(posedge clk) disable iff (!rst_n)
                   restart |-> soft_q[slot_ctx] && !phase_two_q[slot_ctx] && leaf_q[slot_ctx] &&
                   !forward_valid_q[slot_ctx] && (buffer_valid_q[slot_ctx] == '0));
  a_restart_at_root :
  assert property (@(posedge clk) disable iff (!rst_n)
                   restart |-> !from_buffer && (select_level == levels_q[slot_ctx]) &&
                   (select_ped == '0));
  a_second_phase_keeps_leaf :
  assert property (@(posedge clk) disable iff (!rst_n) exp_valid && soft_bound |-> !accept);

  for (genvar c = 0; c < SLOTS; c++) begin : g_phase_check
    a_phase_two_soft :
    assert property (@(posedge clk) disable iff (!rst_n) phase_two_q[c] |-> soft_q[c]);
    a_phase_enter :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
        phase_two_q[c]
    ) |-> $past(
        restart && (slot_ctx == 2'(c))
    ));
    a_phase_leave :
    assert property (@(posedge clk) disable iff (!rst_n) $fell(
        phase_two_q[c]
    ) |-> $past(
        load_hit[c]
    ));
    a_phase_held_after_end :
    assert property (@(posedge clk) disable iff (!rst_n) ended_q[c] && !load_hit[c] |=> $stable(
        phase_two_q[c]
    ));
  end
`endif

endmodule
