// ============================================================================
// sit_tse_thresh.sv : Soft search metrics, bound and threshold rounds
// ============================================================================

module sit_tse_thresh
  import sit_pkg::*;
#(
    parameter int unsigned CONTEXTS = 4
) (
    input logic clk,
    input logic rst_n,

    // Context load
    input logic [CONTEXTS-1:0] clear_i,

    // Leaf event of stage 4
    input logic           event_valid_i,
    input sit_tse_event_t event_i,

    // Context state read by the rounds
    input logic             [CONTEXTS-1:0]                           wide_i,
    input logic             [CONTEXTS-1:0][LLR_COUNT-1:0]            exists_i,
    input logic             [CONTEXTS-1:0][    PED_W-1:0]            radius_i,
    input sit_path_labels_t [CONTEXTS-1:0]                           ml_labels_i,
    input logic             [CONTEXTS-1:0][   LEVELS-1:0][PED_W-1:0] keys_i,

    // Round result, at the edge that ends the compare cycle
    output logic                                          prune_valid_o,
    output logic [         1:0]                           prune_ctx_o,
    output logic [  LEVELS-1:0]                           prune_o,
    output logic [CONTEXTS-1:0][    PED_W-1:0]            bound_o,
    output logic [CONTEXTS-1:0][LLR_COUNT-1:0][PED_W-1:0] cbar_o
);

  // ==========================================================================
  // Types and helpers
  // ==========================================================================

  // Tree bits in sixteen groups of three, two groups a level up to 8 levels
  localparam int unsigned TREE_BITS = LLR_COUNT;
  localparam int unsigned GROUP_BITS = LEVEL_BITS_WIDE;
  localparam int unsigned GROUPS = TREE_BITS / GROUP_BITS;

  // Radius, the group maxima over every bit, the group maxima over the bits
  // in which the parent path differs from the ML labels
  localparam int unsigned ROUND_VALUES = 2 * GROUPS + 1;
  localparam int unsigned ALL_BASE = 1;
  localparam int unsigned DIFF_BASE = GROUPS + 1;

  typedef logic [TREE_BITS-1:0][PED_W-1:0] metrics_t;
  typedef logic [GROUPS-1:0][PED_W-1:0] group_metric_t;
  typedef logic [LEVELS-1:0][PED_W-1:0] level_metric_t;

  function automatic logic [PED_W-1:0] minimum(input logic [PED_W-1:0] a,
                                               input logic [PED_W-1:0] b);
    return (b < a) ? b : a;
  endfunction

  // Tree bits of a set of path labels in either mapping
  function automatic logic [TREE_BITS-1:0] tree_bits(input sit_path_labels_t labels,
                                                     input logic wide);
    logic [TREE_BITS-1:0] result;
    for (int i = 0; i < TREE_BITS; i++) begin
      if (wide) result[i] = labels[i/LEVEL_BITS_WIDE][i%LEVEL_BITS_WIDE];
      else result[i] = labels[i/LEVEL_BITS][i%LEVEL_BITS];
    end
    return result;
  endfunction

  // Largest member of a group. Every pair is compared at once and the first
  // of the largest members selects its value, so only one compare lies on
  // the path. An empty set gives zero.
  function automatic logic [PED_W-1:0] set_max_group(input logic [GROUP_BITS-1:0][PED_W-1:0] values,
                                                     input logic [GROUP_BITS-1:0] member);
    logic [GROUP_BITS-1:0][GROUP_BITS-1:0] at_least;
    logic [PED_W-1:0] result;
    for (int i = 0; i < GROUP_BITS; i++) begin
      for (int j = i + 1; j < GROUP_BITS; j++) begin
        at_least[i][j] = values[i] >= values[j];
        at_least[j][i] = !at_least[i][j];
      end
      at_least[i][i] = 1'b1;
    end
    result = '0;
    for (int i = 0; i < GROUP_BITS; i++) begin
      logic wins;
      wins = member[i];
      for (int j = 0; j < GROUP_BITS; j++) begin
        if (j != i) wins = wins && (!member[j] || at_least[i][j]);
      end
      if (wins) result = values[i];
    end
    return result;
  endfunction

  // Largest member of the round values, from a shared compare matrix
  function automatic logic [PED_W-1:0] set_max_round(
      input logic [ROUND_VALUES-1:0][PED_W-1:0] values,
      input logic [ROUND_VALUES-1:0][ROUND_VALUES-1:0] at_least,
      input logic [ROUND_VALUES-1:0] member);
    logic [PED_W-1:0] result;
    result = '0;
    for (int i = 0; i < ROUND_VALUES; i++) begin
      logic wins;
      wins = member[i];
      for (int j = 0; j < ROUND_VALUES; j++) begin
        if (j != i) wins = wins && (!member[j] || at_least[i][j]);
      end
      if (wins) result = values[i];
    end
    return result;
  endfunction

  // Members of the threshold up to group g: the radius, every group maximum
  // up to g and every differing maximum above g
  function automatic logic [ROUND_VALUES-1:0] threshold_set(input int group);
    logic [ROUND_VALUES-1:0] member;
    member = '0;
    member[0] = 1'b1;
    for (int h = 0; h < GROUPS; h++) begin
      if (h <= group) member[ALL_BASE+h] = 1'b1;
      else member[DIFF_BASE+h] = 1'b1;
    end
    return member;
  endfunction

  // ==========================================================================
  // Metrics of every context
  // ==========================================================================

  metrics_t [CONTEXTS-1:0]            cbar_q;
  logic     [CONTEXTS-1:0][PED_W-1:0] bound_q;

  assign cbar_o  = cbar_q;
  assign bound_o = bound_q;

  // ==========================================================================
  // Leaf update, the cycle after stage 4
  // ==========================================================================

  logic                           update_valid_q;
  sit_tse_event_t                 update_q;
  metrics_t                       update_old;
  metrics_t                       update_new;
  logic                           update_wide;
  logic           [TREE_BITS-1:0] update_exists;
  logic           [TREE_BITS-1:0] update_differ;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) update_valid_q <= 1'b0;
    else update_valid_q <= event_valid_i;
  end

  always_ff @(posedge clk) begin
    if (event_valid_i) update_q <= event_i;
  end

  // An accepted leaf moves the differing bits to the old radius and clamps
  // every bit at its stream's clip radius. A rejected leaf lowers only the
  // bits in which it differs from the ML labels.
  always_comb begin
    update_old    = cbar_q[update_q.ctx];
    update_wide   = wide_i[update_q.ctx];
    update_exists = exists_i[update_q.ctx];
    update_differ = tree_bits(update_q.differ, update_wide) & update_exists;
    update_new    = update_old;
    for (int i = 0; i < TREE_BITS; i++) begin
      logic [PED_W-1:0] held;
      logic [PED_W-1:0] offered;
      logic [PED_W-1:0] clamp;
      clamp = update_wide ? update_q.clamp[i/(2*LEVEL_BITS_WIDE)] : update_q.clamp[i/(2*LEVEL_BITS)];
      if (update_q.accepted) begin
        held    = update_differ[i] ? update_q.radius : update_old[i];
        offered = clamp;
      end else begin
        held    = update_old[i];
        offered = update_differ[i] ? update_q.leaf_ped : PED_MAX;
      end
      if (update_exists[i]) update_new[i] = minimum(held, offered);
    end
  end

  always_ff @(posedge clk) begin
    if (update_valid_q) cbar_q[update_q.ctx] <= update_new;
    for (int c = 0; c < CONTEXTS; c++) begin
      if (clear_i[c]) cbar_q[c] <= {TREE_BITS{PED_MAX}};
    end
  end

  // ==========================================================================
  // Group maxima, two cycles after stage 4
  // ==========================================================================

  logic                             level_valid_q;
  logic             [          1:0] level_ctx_q;
  sit_path_labels_t                 level_parent_q;
  logic             [TREE_BITS-1:0] level_exists;
  logic             [TREE_BITS-1:0] level_differ_bits;
  group_metric_t                    level_all;
  group_metric_t                    level_differ;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) level_valid_q <= 1'b0;
    else level_valid_q <= update_valid_q;
  end

  always_ff @(posedge clk) begin
    if (update_valid_q) begin
      level_ctx_q    <= update_q.ctx;
      level_parent_q <= update_q.parent_labels;
    end
  end

  always_comb begin
    level_exists = exists_i[level_ctx_q];
    level_differ_bits = level_exists &
        tree_bits(level_parent_q ^ ml_labels_i[level_ctx_q], wide_i[level_ctx_q]);
    for (int g = 0; g < GROUPS; g++) begin
      level_all[g] = set_max_group(cbar_q[level_ctx_q][g*GROUP_BITS+:GROUP_BITS],
                                   level_exists[g*GROUP_BITS+:GROUP_BITS]);
      level_differ[g] = set_max_group(cbar_q[level_ctx_q][g*GROUP_BITS+:GROUP_BITS],
                                      level_differ_bits[g*GROUP_BITS+:GROUP_BITS]);
    end
  end

  // ==========================================================================
  // Bound and thresholds, three cycles after stage 4
  // ==========================================================================

  logic                                               round_valid_q;
  logic          [             1:0]                   round_ctx_q;
  group_metric_t                                      round_all_q;
  group_metric_t                                      round_differ_q;
  logic          [ROUND_VALUES-1:0][       PED_W-1:0] round_values;
  logic          [ROUND_VALUES-1:0][ROUND_VALUES-1:0] round_at_least;
  group_metric_t                                      round_group;
  level_metric_t                                      round_threshold;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) round_valid_q <= 1'b0;
    else round_valid_q <= level_valid_q;
  end

  always_ff @(posedge clk) begin
    if (level_valid_q) begin
      round_ctx_q    <= level_ctx_q;
      round_all_q    <= level_all;
      round_differ_q <= level_differ;
    end
  end

  // The bound is the threshold of the last group. A level of the narrow
  // mapping ends at its second group.
  always_comb begin
    round_values[0] = radius_i[round_ctx_q];
    for (int g = 0; g < GROUPS; g++) begin
      round_values[ALL_BASE+g]  = round_all_q[g];
      round_values[DIFF_BASE+g] = round_differ_q[g];
    end
    for (int i = 0; i < ROUND_VALUES; i++) begin
      for (int j = i + 1; j < ROUND_VALUES; j++) begin
        round_at_least[i][j] = round_values[i] >= round_values[j];
        round_at_least[j][i] = !round_at_least[i][j];
      end
      round_at_least[i][i] = 1'b1;
    end
  end

  // One block per group keeps the unrolled selects of each block small
  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    always_comb begin
      round_group[g] = set_max_round(round_values, round_at_least, threshold_set(g));
    end
  end

  always_comb begin
    for (int level = 0; level < LEVELS; level++) begin
      if (wide_i[round_ctx_q]) round_threshold[level] = round_group[level];
      else round_threshold[level] = round_group[(2*level+1<GROUPS)?2*level+1 : GROUPS-1];
    end
  end

  // ==========================================================================
  // Key compares, four cycles after stage 4
  // ==========================================================================

  logic                      compare_valid_q;
  logic          [      1:0] compare_ctx_q;
  logic          [PED_W-1:0] compare_bound_q;
  level_metric_t             compare_threshold_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) compare_valid_q <= 1'b0;
    else compare_valid_q <= round_valid_q;
  end

  always_ff @(posedge clk) begin
    if (round_valid_q) begin
      compare_ctx_q       <= round_ctx_q;
      compare_bound_q     <= round_group[GROUPS-1];
      compare_threshold_q <= round_threshold;
    end
  end

  assign prune_valid_o = compare_valid_q;
  assign prune_ctx_o   = compare_ctx_q;

  always_comb begin
    for (int level = 0; level < LEVELS; level++) begin
      prune_o[level] = keys_i[compare_ctx_q][level] > compare_threshold_q[level];
    end
  end

  // The bound takes the round at the same edge as the pruning
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bound_q <= {CONTEXTS{PED_MAX}};
    end else begin
      if (compare_valid_q) bound_q[compare_ctx_q] <= compare_bound_q;
      for (int c = 0; c < CONTEXTS; c++) begin
        if (clear_i[c]) bound_q[c] <= PED_MAX;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  for (genvar c = 0; c < CONTEXTS; c++) begin : g_check
    a_event_spacing :
    assert property (@(posedge clk) disable iff (!rst_n)
                     event_valid_i && (event_i.ctx == 2'(c)) |=>
                     !(event_valid_i && (event_i.ctx == 2'(c))) [* 3]);
    a_no_clear_in_round :
    assert property (@(posedge clk) disable iff (!rst_n)
                     event_valid_i && (event_i.ctx == 2'(c)) |->
                     !clear_i[c] [* 5]);
    a_bound_never_rises :
    assert property (@(posedge clk) disable iff (!rst_n) !clear_i[c] |=> bound_q[c] <= $past(
        bound_q[c]
    ));
    a_bound_covers_radius :
    assert property (@(posedge clk) disable iff (!rst_n)
                     compare_valid_q && (compare_ctx_q == 2'(c)) |->
                     compare_bound_q >= radius_i[c]);
  end

  a_threshold_within_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
                   compare_valid_q |-> compare_threshold_q[LEVELS-1] == compare_bound_q);
  a_event_context :
  assert property (@(posedge clk) disable iff (!rst_n)
                   event_valid_i |-> 32'(event_i.ctx) < CONTEXTS);
`endif

endmodule
