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
  localparam int unsigned INDEX_W = $clog2(LEVELS);

  typedef struct packed {
    logic [LEVEL_W-1:0] level;
    logic [PED_W-1:0]   ped;
    sit_path_t          path;
    sit_path_labels_t   labels;
    sit_resid_t         own_z;
    sit_center_t        own_c;
  } forward_t;

  function automatic logic [PT_IDX_W-1:0] order_index(input sit_order_t order);
    return order.last_up ? order.hi : order.lo;
  endfunction

  function automatic sit_path_t with_index(input sit_path_t path, input logic [INDEX_W-1:0] level,
                                           input logic [PT_IDX_W-1:0] index);
    sit_path_t result;
    result = path;
    result[level] = index;
    return result;
  endfunction

  function automatic sit_path_labels_t with_label(input sit_path_labels_t labels,
                                                  input logic [INDEX_W-1:0] level,
                                                  input logic [MAX_PAM_BITS-1:0] label);
    sit_path_labels_t result;
    result = labels;
    result[level] = label;
    return result;
  endfunction

  // Bits of the tree: level below n_levels, bit below the level's label
  // size, six bits per level up to eight levels and three above
  function automatic logic [LLR_COUNT-1:0] existing_bits(input logic [LEVEL_W-1:0] levels,
                                                         input logic [LEVELS-1:0][2:0] bits);
    logic [LLR_COUNT-1:0] result;
    for (int i = 0; i < LLR_COUNT; i++) begin
      if (levels > LEVEL_W'(NARROW_LEVELS)) begin
        result[i] = (LEVEL_W'(i / LEVEL_BITS_WIDE) < levels) &&
            (3'(i % LEVEL_BITS_WIDE) < bits[i/LEVEL_BITS_WIDE]);
      end else begin
        result[i] = (LEVEL_W'(i / LEVEL_BITS) < levels) && (3'(i % LEVEL_BITS) < bits[i/LEVEL_BITS]);
      end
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

  logic             [ SLOTS-1:0]                                      busy_q;
  logic             [ SLOTS-1:0]                                      ended_q;
  logic             [ SLOTS-1:0]                                      leaf_q;
  logic             [ SLOTS-1:0]                                      deadline_q;
  logic             [ SLOTS-1:0]                                      budget_q;
  logic             [ SLOTS-1:0]                                      deadline_stop_q;
  logic             [ SLOTS-1:0]                                      budget_stop_q;
  logic             [ SLOTS-1:0][    PED_W-1:0]                       radius_q;
  sit_path_t        [ SLOTS-1:0]                                      best_q;
  sit_path_labels_t [ SLOTS-1:0]                                      ml_labels_q;
  logic             [ SLOTS-1:0][   PASS_W-1:0]                       passes_q;
  logic             [ SLOTS-1:0]                                      forward_valid_q;
  forward_t         [ SLOTS-1:0]                                      forward_q;
  logic             [ SLOTS-1:0][   LEVELS-1:0]                       buffer_valid_q;
  logic             [ SLOTS-1:0]                                      phase_two_q;

  // Node choice of every context, one bit per level store
  logic             [LEVELS-1:0][    SLOTS-1:0]                       entry_choice;
  logic             [LEVELS-1:0][    SLOTS-1:0]                       root_choice;

  // Top center of the root. The rest of the root vector stays in the parent
  // store of the top buffer level, which only the root pass writes.
  logic             [ SLOTS-1:0][    CTR_W-1:0]                       root_top_c_q;

  // Entries of every context, from the level stores
  logic             [LEVELS-1:0][    SLOTS-1:0][ PED_W-1:0]           stored_key;

  // Stage 1 reads of the level stores, zero unless chosen
  logic             [LEVELS-1:0][    PED_W-1:0]                       read_ped;
  logic             [LEVELS-1:0][    PED_W-1:0]                       read_parent_ped;
  logic             [LEVELS-1:0]                                      read_ordered;
  sit_path_t        [LEVELS-1:0]                                      read_path;
  sit_path_labels_t [LEVELS-1:0]                                      read_labels;
  sit_order_t       [LEVELS-1:0]                                      read_order;
  sit_resid_t       [LEVELS-1:0]                                      read_own_z;
  sit_center_t      [LEVELS-1:0]                                      read_own_c;
  sit_resid_t       [LEVELS-1:0]                                      read_parent_z;
  sit_center_t      [LEVELS-1:0]                                      read_parent_c;

  // Search problem, held while the context is busy
  logic             [ SLOTS-1:0][  LEVEL_W-1:0]                       levels_q;
  logic             [ SLOTS-1:0][   LEVELS-1:0][       2:0]           level_bits_q;
  logic             [ SLOTS-1:0][  STREAMS-1:0][   G_W-1:0]           g_q;
  logic             [ SLOTS-1:0][ OFF_DIAG-1:0][       1:0][ A_W-1:0] a_q;
  logic             [ SLOTS-1:0][ OFF_DIAG-1:0][       1:0][AN_W-1:0] a_norm_q;
  logic             [ SLOTS-1:0]                                      soft_q;
  logic             [ SLOTS-1:0][  STREAMS-1:0][ PED_W-1:0]           clip_q;
  logic             [ SLOTS-1:0][    CAP_W-1:0]                       cap_q;
  logic             [ SLOTS-1:0]                                      cap_en_q;
  logic             [ SLOTS-1:0][  STREAMS-1:0][PERM_W-1:0]           perm_q;
  sit_tag_t         [ SLOTS-1:0]                                      tag_q;

  // Label tables and existing bits of every context
  sit_labels_t      [ SLOTS-1:0]                                      context_labels;
  logic             [ SLOTS-1:0][LLR_COUNT-1:0]                       exists_q;
  logic             [ SLOTS-1:0]                                      wide_q;

  logic             [ SLOTS-1:0]                                      load_hit;
  logic             [ SLOTS-1:0]                                      stop_deadline;
  logic             [ SLOTS-1:0]                                      stop_budget;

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
    end
  end

  // ==========================================================================
  // Stage 1: context slot and node select
  // ==========================================================================

  logic             [        1:0] slot_ctx;
  logic                           issue;
  logic                           restart;
  logic                           from_buffer;
  logic             [LEVEL_W-1:0] select_level;
  logic             [   LEVELS:0] select_onehot;
  logic             [  PED_W-1:0] select_ped;
  sit_resid_t                     select_own_z;
  sit_center_t                    select_own_c;
  logic             [  PED_W-1:0] select_parent_ped;
  sit_resid_t                     select_parent_z;
  sit_center_t                    select_parent_c;
  sit_order_t                     select_order;
  logic                           select_ordered;
  sit_path_t                      select_path;
  sit_path_labels_t               select_labels;

  logic             [        1:0] node_ctx;
  logic             [        1:0] expand_ctx;

  // The slot phase comes from the previous cycle, which keeps the cycle
  // counter input off the node select. The counter steps by one every cycle,
  // so the two agree from the second cycle after reset, before any context
  // can be busy.
  //
  // Equal copies of the phase drive the control flags, the node fields and
  // the expand stage, and each level store holds its own, so that no single
  // net carries the whole select. The keep attribute stops synthesis from
  // joining them back into one register.
  (* keep *)logic             [        1:0] phase_q;
  (* keep *)logic             [        1:0] node_phase_q;
  (* keep *)logic             [        1:0] expand_phase_q;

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

  // The context control registers the node of every context's next pass,
  // so the select below is an OR of the chosen store's read and the
  // forwarded node. The root vector comes from the top level's store.
  always_comb begin
    select_ped        = '0;
    select_parent_ped = '0;
    select_order      = '0;
    select_own_z      = '0;
    select_own_c      = '0;
    select_parent_z   = '0;
    select_parent_c   = '0;
    select_ordered    = 1'b0;
    select_path       = '0;
    select_labels     = '0;
    for (int level = 0; level < LEVELS; level++) begin
      select_ped |= read_ped[level];
      select_parent_ped |= read_parent_ped[level];
      select_order |= read_order[level];
      select_own_z |= read_own_z[level];
      select_own_c |= read_own_c[level];
      select_parent_z |= read_parent_z[level];
      select_parent_c |= read_parent_c[level];
      select_ordered |= read_ordered[level];
      select_path |= read_path[level];
      select_labels |= read_labels[level];
      if (root_choice[level][node_ctx]) select_own_c[level] = root_top_c_q[node_ctx];
    end
    if (forward_valid_q[node_ctx]) begin
      select_ped = forward_q[node_ctx].ped;
      select_own_z = forward_q[node_ctx].own_z;
      select_own_c = forward_q[node_ctx].own_c;
      select_path = forward_q[node_ctx].path;
      select_labels = forward_q[node_ctx].labels;
    end
  end

  assign pass_valid_o = issue;
  assign pass_ctx_o   = slot_ctx;

  // ==========================================================================
  // Stages 2 and 3: children and sibling arithmetic
  // ==========================================================================

  logic                           exp_valid;
  logic             [        1:0] exp_ctx;
  logic             [LEVEL_W-1:0] exp_level;
  logic                           exp_from_buffer;
  logic                           node_ordered;
  logic             [  PED_W-1:0] node_parent_ped;
  sit_path_t                      node_path;
  sit_path_labels_t               node_labels;
  sit_tse_pass_t                  exp;

  sit_tse_expand #(
      .CONTEXTS(SLOTS)
  ) u_expand (
      .clk              (clk),
      .rst_n            (rst_n),
      .sel_valid_i      (issue),
      .sel_ctx_i        (expand_ctx),
      .sel_level_i      (select_level),
      .sel_onehot_i     (select_onehot),
      .sel_from_buffer_i(from_buffer),
      .sel_ped_i        (select_ped),
      .sel_own_z_i      (select_own_z),
      .sel_own_c_i      (select_own_c),
      .sel_parent_ped_i (select_parent_ped),
      .sel_parent_z_i   (select_parent_z),
      .sel_parent_c_i   (select_parent_c),
      .sel_order_i      (select_order),
      .sel_ordered_i    (select_ordered),
      .sel_path_i       (select_path),
      .sel_labels_i     (select_labels),
      .level_bits_i     (level_bits_q),
      .g_i              (g_q),
      .a_i              (a_q),
      .a_norm_i         (a_norm_q),
      .labels_i         (context_labels),
      .exp_valid_o      (exp_valid),
      .exp_ctx_o        (exp_ctx),
      .exp_level_o      (exp_level),
      .exp_from_buffer_o(exp_from_buffer),
      .exp_ordered_o    (node_ordered),
      .exp_parent_ped_o (node_parent_ped),
      .exp_path_o       (node_path),
      .exp_labels_o     (node_labels),
      .exp_o            (exp)
  );

  // ==========================================================================
  // Stage 4: leaf rule, bound compares and buffer write
  // ==========================================================================

  logic             [LEVEL_W-1:0]                        child_level;
  logic                                                  node_is_leaf;
  logic                                                  children_are_leaves;
  sit_path_t                                             best_path;
  sit_path_labels_t                                      best_labels;
  logic                                                  soft_search;
  logic                                                  soft_bound;
  logic             [  PED_W-1:0]                        radius;
  logic             [  PED_W-1:0]                        bound;
  logic             [  PED_W-1:0]                        leaf_ped;
  sit_path_t                                             leaf_path;
  sit_path_labels_t                                      leaf_labels;
  logic                                                  leaf_candidate;
  logic                                                  accept;
  logic                                                  shrink;
  logic                                                  sibling_keep;
  logic                                                  second_keep;
  logic                                                  forward_keep;
  logic             [ LEVELS-1:0]                        prune;
  logic                                                  event_valid;
  sit_tse_event_t                                        leaf_event;
  logic             [  SLOTS-1:0][ PED_W-1:0]            bound_q;
  logic             [  SLOTS-1:0][LEVELS-1:0][PED_W-1:0] keys;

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
    child_level = exp_level - LEVEL_W'(1);
    node_is_leaf = exp_level == '0;
    children_are_leaves = exp_level == LEVEL_W'(1);
    leaf_candidate = node_is_leaf || children_are_leaves;
    best_path = with_index(node_path, INDEX_W'(child_level), exp.best.order.hi);
    best_labels = with_label(node_labels, INDEX_W'(child_level), exp.best.label);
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
      prune[level] = shrink && (keys[exp_ctx][level] > leaf_ped);
    end

    // Leaf event of a soft search, for the threshold unit
    event_valid = exp_valid && soft_search && leaf_candidate;
    leaf_event.ctx = exp_ctx;
    leaf_event.accepted = accept;
    leaf_event.leaf_ped = leaf_ped;
    leaf_event.radius = radius;
    leaf_event.differ = leaf_labels ^ ml_labels_q[exp_ctx];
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

  logic                                        round_valid;
  logic [       1:0]                           round_ctx;
  logic [LEVELS-1:0]                           round_prune;
  logic [ SLOTS-1:0][LLR_COUNT-1:0][PED_W-1:0] cbar;

  always_comb begin
    for (int c = 0; c < SLOTS; c++) begin
      for (int level = 0; level < LEVELS; level++) begin
        keys[c][level] = stored_key[level][c];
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
      .wide_i       (wide_q),
      .exists_i     (exists_q),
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

  // Beat j carries sorted stream j, I axis first, up to eight levels, and
  // sorted streams 2j and 2j+1 above
  logic [SLOTS-1:0][BITS_PER_STR-1:0][PED_W-1:0] beat_cbar;

  always_comb begin
    for (int c = 0; c < SLOTS; c++) begin
      for (int b = 0; b < BITS_PER_STR; b++) begin
        logic [PERM_W-1:0] stream;
        logic [INDEX_W-1:0] level;
        int unsigned bit_index;
        if (wide_q[c]) begin
          stream = PERM_W'({beat_q, 1'b0} + PERM_W'(b / BITS_PER_STR_WIDE));
          level = INDEX_W'({stream, ((b % BITS_PER_STR_WIDE) < LEVEL_BITS_WIDE)});
          bit_index = 32'(level) * LEVEL_BITS_WIDE + (b % LEVEL_BITS_WIDE);
        end else begin
          stream = PERM_W'(beat_q);
          level = INDEX_W'({stream, (b < LEVEL_BITS)});
          bit_index = 32'(level) * LEVEL_BITS + (b % LEVEL_BITS);
        end
        beat_cbar[c][b] = cbar[c][bit_index];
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

  logic result_done;

  assign result_done = fire && (beat_q == 2'd3);

  sit_tse_ctrl #(
      .CONTEXTS(SLOTS)
  ) u_ctrl (
      .clk              (clk),
      .rst_n            (rst_n),
      .load_hit_i       (load_hit),
      .load_levels_i    (load_i.n_levels),
      .levels_i         (levels_q),
      .soft_i           (soft_q),
      .cap_i            (cap_q),
      .cap_en_i         (cap_en_q),
      .stop_deadline_i  (stop_deadline),
      .stop_budget_i    (stop_budget),
      .slot_ctx_i       (slot_ctx),
      .exp_valid_i      (exp_valid),
      .exp_ctx_i        (exp_ctx),
      .exp_level_i      (exp_level),
      .exp_from_buffer_i(exp_from_buffer),
      .prune_i          (prune),
      .sibling_keep_i   (sibling_keep),
      .second_keep_i    (second_keep),
      .forward_keep_i   (forward_keep),
      .accept_i         (accept),
      .leaf_ped_i       (leaf_ped),
      .leaf_path_i      (leaf_path),
      .leaf_labels_i    (leaf_labels),
      .round_valid_i    (round_valid),
      .round_ctx_i      (round_ctx),
      .round_prune_i    (round_prune),
      .release_valid_i  (result_done),
      .release_ctx_i    (out_ctx),
      .busy_o           (busy_q),
      .ended_o          (ended_q),
      .leaf_o           (leaf_q),
      .deadline_o       (deadline_q),
      .budget_o         (budget_q),
      .deadline_stop_o  (deadline_stop_q),
      .budget_stop_o    (budget_stop_q),
      .phase_two_o      (phase_two_q),
      .radius_o         (radius_q),
      .best_o           (best_q),
      .ml_labels_o      (ml_labels_q),
      .passes_o         (passes_q),
      .forward_valid_o  (forward_valid_q),
      .buffer_valid_o   (buffer_valid_q),
      .entry_choice_o   (entry_choice),
      .root_choice_o    (root_choice),
      .issue_o          (issue),
      .restart_o        (restart),
      .from_buffer_o    (from_buffer),
      .select_level_o   (select_level),
      .select_onehot_o  (select_onehot)
  );

  // ==========================================================================
  // Context data
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (exp_valid && !node_is_leaf) begin
      forward_q[exp_ctx] <= '{
          level: child_level,
          ped: exp.best.ped,
          path: best_path,
          labels: best_labels,
          own_z: exp.best.z,
          own_c: exp.best.c
      };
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
        root_top_c_q[c] <= load_i.center[INDEX_W'(load_i.n_levels-LEVEL_W'(1))];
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
        exists_q[c] <= existing_bits(load_i.n_levels, load_i.pam_bits);
        wide_q[c] <= load_i.n_levels > LEVEL_W'(NARROW_LEVELS);
      end
    end
  end

  // ==========================================================================
  // Level stores
  // ==========================================================================

  sit_path_t        sibling_path;
  sit_path_labels_t sibling_labels;
  sit_path_t        second_path;
  sit_path_labels_t second_labels;

  always_comb begin
    sibling_path   = with_index(node_path, INDEX_W'(exp_level), order_index(exp.sibling.order));
    sibling_labels = with_label(node_labels, INDEX_W'(exp_level), exp.sibling.label);
    second_path    = with_index(node_path, INDEX_W'(child_level), order_index(exp.second.order));
    second_labels  = with_label(node_labels, INDEX_W'(child_level), exp.second.label);
  end

  for (genvar level = 0; level < LEVELS; level++) begin : g_store
    sit_tse_store #(
        .LEVEL   (level),
        .CONTEXTS(SLOTS)
    ) u_store (
        .clk              (clk),
        .rst_n            (rst_n),
        .cycle_i          (cycle_i),
        .entry_choice_i   (entry_choice[level]),
        .root_choice_i    (root_choice[level]),
        .write_valid_i    (exp_valid),
        .write_ctx_i      (exp_ctx),
        .sibling_write_i  (exp_from_buffer && (exp_level == LEVEL_W'(level))),
        .second_write_i   (exp_level == LEVEL_W'(level + 1)),
        .sibling_i        (exp.sibling),
        .second_i         (exp.second),
        .ordered_i        (exp.ordered),
        .parent_ped_i     (exp.ped),
        .sibling_path_i   (sibling_path),
        .sibling_labels_i (sibling_labels),
        .second_path_i    (second_path),
        .second_labels_i  (second_labels),
        .parent_z_i       (exp.own_z),
        .parent_c_i       (exp.own_c),
        .key_o            (stored_key[level]),
        .read_ped_o       (read_ped[level]),
        .read_parent_ped_o(read_parent_ped[level]),
        .read_ordered_o   (read_ordered[level]),
        .read_path_o      (read_path[level]),
        .read_labels_o    (read_labels[level]),
        .read_order_o     (read_order[level]),
        .read_own_z_o     (read_own_z[level]),
        .read_own_c_o     (read_own_c[level]),
        .read_parent_z_o  (read_parent_z[level]),
        .read_parent_c_o  (read_parent_c[level])
    );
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

  // Levels in use of a deep load, whose bit mapping holds three bits a level
  function automatic logic wide_bits_in_range(input logic [LEVEL_W-1:0] levels,
                                              input logic [LEVELS-1:0][2:0] bits);
    for (int level = 0; level < LEVELS; level++) begin
      if ((LEVEL_W'(level) < levels) && (bits[level] > 3'(LEVEL_BITS_WIDE))) return 1'b0;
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
                   load_valid_i |-> (load_i.n_levels != '0) && !load_i.n_levels[0] &&
                   (load_i.n_levels <= LEVEL_W'(LEVELS)));
  a_load_bits :
  assert property (@(posedge clk) disable iff (!rst_n) load_valid_i |-> bits_in_range(
      load_i.pam_bits
  ));
  // The commit check refuses a stream above 64-QAM beyond four streams, and
  // the engine indexes the bits of a deep load by that limit without a test
  a_load_wide_bits :
  assert property (@(posedge clk) disable iff (!rst_n)
                   load_valid_i && (load_i.n_levels > LEVEL_W'(NARROW_LEVELS)) |->
                   wide_bits_in_range(
      load_i.n_levels, load_i.pam_bits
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
                              LEVELS'((1 << select_level) - 1)) == '0);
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
