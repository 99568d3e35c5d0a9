// ============================================================================
// sit_tse_expand.sv : Tree search pass, children and sibling arithmetic
// ============================================================================

module sit_tse_expand
  import sit_pkg::*;
#(
    parameter int unsigned CONTEXTS = 4
) (
    input logic clk,
    input logic rst_n,

    // Selected node, stage 1
    input logic                           sel_valid_i,
    input logic             [        1:0] sel_ctx_i,
    input logic             [LEVEL_W-1:0] sel_level_i,
    input logic             [   LEVELS:0] sel_onehot_i,
    input logic                           sel_from_buffer_i,
    input logic             [  PED_W-1:0] sel_ped_i,
    input sit_resid_t                     sel_own_z_i,
    input sit_center_t                    sel_own_c_i,
    input logic             [  PED_W-1:0] sel_parent_ped_i,
    input sit_resid_t                     sel_parent_z_i,
    input sit_center_t                    sel_parent_c_i,
    input sit_order_t                     sel_order_i,
    input logic                           sel_ordered_i,
    input sit_path_t                      sel_path_i,
    input sit_path_labels_t               sel_labels_i,

    // Search problem of every context
    input logic        [CONTEXTS-1:0][  LEVELS-1:0][    2:0]           level_bits_i,
    input logic        [CONTEXTS-1:0][ STREAMS-1:0][G_W-1:0]           g_i,
    input logic        [CONTEXTS-1:0][OFF_DIAG-1:0][    1:0][ A_W-1:0] a_i,
    input logic        [CONTEXTS-1:0][OFF_DIAG-1:0][    1:0][AN_W-1:0] a_norm_i,
    input sit_labels_t [CONTEXTS-1:0]                                  labels_i,

    // Pass entering stage 4, its control apart from its arithmetic
    output logic                           exp_valid_o,
    output logic             [        1:0] exp_ctx_o,
    output logic             [LEVEL_W-1:0] exp_level_o,
    output logic                           exp_from_buffer_o,
    output logic                           exp_ordered_o,
    output logic             [  PED_W-1:0] exp_parent_ped_o,
    output sit_path_t                      exp_path_o,
    output sit_path_labels_t               exp_labels_o,
    output sit_tse_pass_t                  exp_o
);

  // ==========================================================================
  // Widths and helpers
  // ==========================================================================

  localparam int unsigned DIFF_W = 32;
  localparam int unsigned PROD_W = 34;
  localparam int unsigned SQUARE_W = 27;
  // Square of a Z-format increment over the PED resolution
  localparam int unsigned SQUARE_SHIFT = 2 * Z_FRAC - PED_FRAC;
  localparam int unsigned TOTAL_W = 2 * SQUARE_W + 1;
  localparam int OFFSETS = 9;
  localparam int CENTER = 4;
  localparam int CHOICES = 5;
  // Levels below the top stream, the only ones a lower point can update
  localparam int UPDATED = LEVELS - 2;
  localparam int unsigned HALF_W = CTR_W - CTR_FRAC - 1;
  // Widest candidate value, and the candidates of one value side by side
  localparam int unsigned PICK_W = PED_W;
  localparam int unsigned PICK_BITS = CHOICES * PICK_W;
  localparam int unsigned INDEX_W = $clog2(LEVELS);

  typedef struct packed {
    logic       exists;
    sit_order_t order;
  } step_t;

  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [PT_W-1:0] point_t;

  function automatic logic [PT_IDX_W-1:0] max_index(input logic [2:0] bits);
    return PT_IDX_W'((7'd1 << bits) - 7'd1);
  endfunction

  function automatic point_t point_of(input logic [PT_IDX_W-1:0] index, input logic [2:0] bits);
    return PT_W'({1'b0, index, 1'b0} - {2'b0, max_index(bits)});
  endfunction

  function automatic logic [PT_IDX_W-1:0] index_of(input sit_order_t order);
    return order.last_up ? order.hi : order.lo;
  endfunction

  // Next point in Schnorr-Euchner order, preferring the side opposite the last
  function automatic step_t next_point(input sit_order_t order, input logic [2:0] bits);
    logic  up_ok;
    logic  down_ok;
    step_t step;
    up_ok       = order.hi < max_index(bits);
    down_ok     = order.lo != '0;
    step.exists = up_ok || down_ok;
    step.order  = order;
    if (up_ok && (!order.last_up || !down_ok)) begin
      step.order.hi      = order.hi + 1'b1;
      step.order.last_up = 1'b1;
    end else if (down_ok) begin
      step.order.lo      = order.lo - 1'b1;
      step.order.last_up = 1'b0;
    end
    return step;
  endfunction

  // Pair index of a lower and an upper stream. The pairs of four streams keep
  // their row order, and the pairs with streams 4 to 7 follow column by
  // column.
  function automatic int pair_of(input int lower, input int upper);
    if (upper < NARROW_STREAMS) return (lower == 0) ? upper - 1 : lower + upper;
    return upper * (upper - 1) / 2 + lower;
  endfunction

  // Saturation from the bits above the target width, with no compare
  function automatic logic signed [Z_W-1:0] saturate_z(input prod_t value);
    if (value[PROD_W-1:Z_W-1] == '0 || value[PROD_W-1:Z_W-1] == '1) return Z_W'(value);
    return value[PROD_W-1] ? {1'b1, {(Z_W - 1) {1'b0}}} : {1'b0, {(Z_W - 1) {1'b1}}};
  endfunction

  function automatic logic signed [CTR_W-1:0] saturate_c(input prod_t value);
    if (value[PROD_W-1:CTR_W-1] == '0 || value[PROD_W-1:CTR_W-1] == '1) return CTR_W'(value);
    return value[PROD_W-1] ? {1'b1, {(CTR_W - 1) {1'b0}}} : {1'b0, {(CTR_W - 1) {1'b1}}};
  endfunction

  // Parent PED plus the squared increment, accumulated in the square. An
  // increment outside SQUARE_W bits saturates the PED anyway, so only the
  // low SQUARE_W bits are squared.
  function automatic logic [PED_W-1:0] ped_of(input diff_t diff, input logic [PED_W-1:0] parent);
    logic                       fits;
    logic signed [SQUARE_W-1:0] narrow;
    // Fraction bits below the PED resolution are dropped
    /* verilator lint_off UNUSEDSIGNAL */
    logic        [ TOTAL_W-1:0] total;
    /* verilator lint_on UNUSEDSIGNAL */
    fits   = (diff[DIFF_W-1:SQUARE_W-1] == '0) || (diff[DIFF_W-1:SQUARE_W-1] == '1);
    narrow = diff[SQUARE_W-1:0];
    total  = TOTAL_W'(narrow * narrow) + TOTAL_W'({parent, SQUARE_SHIFT'(0)});
    if (!fits || (|total[TOTAL_W-1:PED_W+SQUARE_SHIFT])) return PED_MAX;
    return total[PED_W+SQUARE_SHIFT-1:SQUARE_SHIFT];
  endfunction

  // Label of a point index in one axis table
  function automatic logic [MAX_PAM_BITS-1:0] label_of(input logic [LABEL_BITS-1:0] table_bits,
                                                       input logic [2:0] bits,
                                                       input logic [PT_IDX_W-1:0] index);
    logic [MAX_PAM_BITS-1:0] label;
    logic [MAX_PAM_BITS-1:0] mask;
    label = '0;
    mask  = MAX_PAM_BITS'((7'd1 << bits) - 7'd1);
    for (int p = 1; p <= MAX_PAM_BITS; p++) begin
      for (int i = 0; i < (1 << p); i++) begin
        if ((bits == 3'(p)) && (index == PT_IDX_W'(i))) begin
          label = table_bits[label_offset(3'(p))+p*i+:MAX_PAM_BITS];
        end
      end
    end
    return label & mask;
  endfunction

  function automatic logic [LABEL_BITS-1:0] axis_table(input sit_labels_t labels,
                                                       input logic level_odd);
    return level_odd ? labels.label_i : labels.label_q;
  endfunction

  // ==========================================================================
  // Stage 1: start point, candidate points and next sibling
  // ==========================================================================

  typedef struct packed {
    logic [1:0]                   ctx;
    logic [LEVEL_W-1:0]           level;
    logic                         from_buffer;
    logic [PED_W-1:0]             ped;
    logic [PED_W-1:0]             parent_ped;
    logic                         ordered;
    sit_path_t                    path;
    sit_path_labels_t             labels;
    logic [PT_IDX_W-1:0]          start;
    logic [OFFSETS-1:0][PT_W-1:0] point;
    step_t                        sibling;
    logic [PT_W-1:0]              sibling_point;
    logic [G_W-1:0]               child_g;
    logic [G_W-1:0]               node_g;
    logic [Z_W-1:0]               child_z;
    logic [Z_W-1:0]               node_z;
    logic [UPDATED-1:0][A_W-1:0]  child_coef_z;
    logic [UPDATED-1:0][AN_W-1:0] child_coef_c;
    logic [UPDATED-1:0]           child_negated;
    logic [UPDATED-1:0][PT_W-1:0] child_point;
    logic [UPDATED-1:0][A_W-1:0]  node_coef_z;
    logic [UPDATED-1:0][AN_W-1:0] node_coef_c;
    logic [UPDATED-1:0][PT_W-1:0] node_point;
    sit_resid_t                   own_z;
    sit_center_t                  own_c;
    sit_resid_t                   parent_z;
    sit_center_t                  parent_c;
  } stage2_t;

  logic        [         2:0]                    s1_child_bits;
  logic        [         2:0]                    s1_node_bits;
  logic signed [  HALF_W-1:0]                    s1_half;
  logic signed [  HALF_W-1:0]                    s1_half_clamped;
  logic signed [    HALF_W:0]                    s1_half_points;
  logic signed [    HALF_W:0]                    s1_half_wide;
  logic        [         5:0]                    s1_half_count;
  logic        [PT_IDX_W-1:0]                    s1_sibling_index;
  logic        [    PT_W-1:0]                    s1_start_negated;
  logic        [    PT_W-1:0]                    s1_sibling_negated;
  logic        [ UPDATED-1:0]                    s1_node_negated;
  stage2_t                                       s1;

  // The node level comes one-hot from the context control, so every level
  // value below is an OR of the chosen level's wires. Each level's
  // coefficients are fixed wires of the loaded table, so no pass forms a
  // pair index.
  logic        [  LEVELS-1:0]                    s1_child_onehot;
  logic        [  LEVELS-1:0]                    s1_node_onehot;
  logic        [  LEVELS-1:0][    2:0]           s1_bits;
  logic        [ STREAMS-1:0][G_W-1:0]           s1_g;
  logic        [OFF_DIAG-1:0][    1:0][ A_W-1:0] s1_a;
  logic        [OFF_DIAG-1:0][    1:0][AN_W-1:0] s1_a_norm;

  assign s1_child_onehot = sel_onehot_i[LEVELS:1];
  assign s1_node_onehot  = sel_onehot_i[LEVELS-1:0];
  assign s1_bits         = level_bits_i[sel_ctx_i];
  assign s1_g            = g_i[sel_ctx_i];
  assign s1_a            = a_i[sel_ctx_i];
  assign s1_a_norm       = a_norm_i[sel_ctx_i];

  // The start point is the odd integer 2*floor(c/2)+1 clamped to the axis,
  // so it and its negation come from the clamped half without an add.
  always_comb begin
    s1_child_bits = '0;
    s1_node_bits  = '0;
    s1_half       = '0;
    for (int level = 0; level < LEVELS; level++) begin
      if (s1_child_onehot[level]) begin
        s1_child_bits |= s1_bits[level];
        s1_half |= $signed(sel_own_c_i[level][CTR_W-1:CTR_FRAC+1]);
      end
      if (s1_node_onehot[level]) s1_node_bits |= s1_bits[level];
    end
    s1_half_count  = (s1_child_bits == '0) ? '0 : 6'd1 << (s1_child_bits - 3'd1);
    s1_half_points = $signed((HALF_W + 1)'(s1_half_count));
    s1_half_wide   = $signed({s1_half[HALF_W-1], s1_half});
    if (s1_half_wide >= s1_half_points) begin
      s1_half_clamped = HALF_W'(s1_half_points) - HALF_W'(1);
    end else if (s1_half_wide < -s1_half_points) begin
      s1_half_clamped = HALF_W'(-s1_half_points);
    end else begin
      s1_half_clamped = s1_half;
    end

    s1             = '0;
    s1.ctx         = sel_ctx_i;
    s1.level       = sel_level_i;
    s1.from_buffer = sel_from_buffer_i;
    s1.ped         = sel_ped_i;
    s1.parent_ped  = sel_parent_ped_i;
    s1.ordered     = sel_ordered_i;
    s1.path        = sel_path_i;
    s1.labels      = sel_labels_i;
    s1.own_z       = sel_own_z_i;
    s1.own_c       = sel_own_c_i;
    s1.parent_z    = sel_parent_z_i;
    s1.parent_c    = sel_parent_c_i;

    if (s1_child_bits == '0) begin
      s1.start = '0;
      for (int offset = 0; offset < OFFSETS; offset++) begin
        s1.point[offset] = PT_W'(offset - CENTER);
      end
      s1_start_negated = '0;
    end else begin
      s1.start = PT_IDX_W'(s1_half_clamped + HALF_W'(s1_half_points));
      for (int offset = 0; offset < OFFSETS; offset++) begin
        s1.point[offset] = PT_W'({s1_half_clamped, 1'b1}) + PT_W'(offset - CENTER);
      end
      s1_start_negated = PT_W'({~s1_half_clamped, 1'b1});
    end

    // Scales and coupling coefficients of the two levels, so that stage 2
    // starts its products from registers
    s1.child_g = '0;
    s1.node_g  = '0;
    s1.child_z = '0;
    s1.node_z  = '0;
    for (int level = 0; level < LEVELS; level++) begin
      if (s1_child_onehot[level]) begin
        s1.child_g |= s1_g[level>>1];
        s1.child_z |= sel_own_z_i[level];
      end
      if (s1_node_onehot[level]) begin
        s1.node_g |= s1_g[level>>1];
        s1.node_z |= sel_parent_z_i[level];
      end
    end
    // An odd level m takes the real part from an I-axis node and the negated
    // imaginary part from a Q-axis node. The sign goes onto the point.
    for (int m = 0; m < UPDATED; m++) begin
      s1.child_negated[m] = (m % 2 == 1) && sel_level_i[0];
      s1_node_negated[m]  = (m % 2 == 1) && !sel_level_i[0];
      for (int level = 2 * (m / 2 + 1); level < LEVELS; level++) begin
        int pair;
        int part;
        pair = pair_of(m / 2, level / 2);
        part = (level % 2 == 1) ? 1 - m % 2 : m % 2;
        if (s1_child_onehot[level]) begin
          s1.child_coef_z[m] |= s1_a[pair][part];
          s1.child_coef_c[m] |= s1_a_norm[pair][part];
        end
        if (s1_node_onehot[level]) begin
          s1.node_coef_z[m] |= s1_a[pair][part];
          s1.node_coef_c[m] |= s1_a_norm[pair][part];
        end
      end
    end

    s1.sibling = next_point(sel_order_i, s1_node_bits);
    if (!sel_from_buffer_i) s1.sibling.exists = 1'b0;
    s1_sibling_index   = index_of(s1.sibling.order);
    s1.sibling_point   = point_of(s1_sibling_index, s1_node_bits);
    s1_sibling_negated = point_of(~s1_sibling_index & max_index(s1_node_bits), s1_node_bits);

    // One register of the signed point per product, to spread the fan-out
    for (int m = 0; m < UPDATED; m++) begin
      s1.child_point[m] = s1.child_negated[m] ? s1_start_negated : s1.point[CENTER];
      s1.node_point[m]  = s1_node_negated[m] ? s1_sibling_negated : s1.sibling_point;
    end
  end

  logic    s2_valid;
  stage2_t s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) s2_valid <= 1'b0;
    else s2_valid <= sel_valid_i;
  end

  // Each copy of the child scale feeds three of the nine increments, and the
  // center updates take their points from copies of their own, which keeps
  // the fan-out of a scale or point bit off the products. The keep attribute
  // stops synthesis from merging the copies.
  localparam int unsigned G_COPIES = 3;

  (* keep *)logic [G_COPIES-1:0][ G_W-1:0] s2_child_g;
  (* keep *)logic [ UPDATED-1:0][PT_W-1:0] s2_child_point_c;
  (* keep *)logic [ UPDATED-1:0][PT_W-1:0] s2_node_point_c;

  always_ff @(posedge clk) begin
    if (sel_valid_i) begin
      s2               <= s1;
      s2_child_g       <= {G_COPIES{s1.child_g}};
      s2_child_point_c <= s1.child_point;
      s2_node_point_c  <= s1.node_point;
    end
  end

  // ==========================================================================
  // Stage 2: increments, update products and labels
  // ==========================================================================

  typedef struct packed {
    logic [1:0]                           ctx;
    logic [LEVEL_W-1:0]                   level;
    logic                                 from_buffer;
    logic [PED_W-1:0]                     ped;
    logic [PED_W-1:0]                     parent_ped;
    logic                                 ordered;
    sit_path_t                            path;
    sit_path_labels_t                     labels;
    logic [PT_IDX_W-1:0]                  start;
    step_t                                sibling;
    logic [2:0]                           room_up;
    logic [2:0]                           room_down;
    logic                                 g_zero;
    logic [OFFSETS-1:0][DIFF_W-1:0]       diff;
    logic [DIFF_W-1:0]                    sibling_diff;
    logic [UPDATED-1:0][PROD_W-1:0]       child_part_z;
    logic [UPDATED-1:0][PROD_W-1:0]       child_part_c;
    logic [UPDATED-1:0][A_W-1:0]          child_coef_z;
    logic [UPDATED-1:0][AN_W-1:0]         child_coef_c;
    logic [UPDATED-1:0]                   child_negated;
    logic [UPDATED-1:0][PROD_W-1:0]       sibling_part_z;
    logic [UPDATED-1:0][PROD_W-1:0]       sibling_part_c;
    logic [CHOICES-1:0][MAX_PAM_BITS-1:0] child_label;
    logic [MAX_PAM_BITS-1:0]              sibling_label;
    sit_resid_t                           own_z;
    sit_center_t                          own_c;
    sit_resid_t                           parent_z;
    sit_center_t                          parent_c;
  } stage3_t;

  logic    [INDEX_W-1:0] s2_child_level;
  logic    [        2:0] s2_child_bits;
  logic    [        2:0] s2_node_bits;
  stage3_t               s2_out;

  always_comb begin
    s2_child_level       = INDEX_W'(s2.level - LEVEL_W'(1));
    s2_child_bits        = level_bits_i[s2.ctx][s2_child_level];
    s2_node_bits         = level_bits_i[s2.ctx][INDEX_W'(s2.level)];

    s2_out               = '0;
    s2_out.ctx           = s2.ctx;
    s2_out.level         = s2.level;
    s2_out.from_buffer   = s2.from_buffer;
    s2_out.ped           = s2.ped;
    s2_out.parent_ped    = s2.parent_ped;
    s2_out.ordered       = s2.ordered;
    s2_out.path          = s2.path;
    s2_out.labels        = s2.labels;
    s2_out.start         = s2.start;
    s2_out.sibling       = s2.sibling;
    s2_out.own_z         = s2.own_z;
    s2_out.own_c         = s2.own_c;
    s2_out.parent_z      = s2.parent_z;
    s2_out.parent_c      = s2.parent_c;
    s2_out.g_zero        = s2.child_g == '0;
    s2_out.child_coef_z  = s2.child_coef_z;
    s2_out.child_coef_c  = s2.child_coef_c;
    s2_out.child_negated = s2.child_negated;

    // Room above and below the start for each correction
    for (int offset = 0; offset < 3; offset++) begin
      s2_out.room_up[offset] = ({1'b0, s2.start} + 7'(offset)) <
          ({1'b0, max_index(s2_child_bits)} + 7'd1);
      s2_out.room_down[offset] = ({1'b0, s2.start} + 7'(offset)) > 7'd1;
    end

    // Increments of the children around the start, and of the sibling
    for (int offset = 0; offset < OFFSETS; offset++) begin
      s2_out.diff[offset] = DIFF_W'($signed(s2.child_z)) -
          DIFF_W'($signed({1'b0, s2_child_g[offset%G_COPIES]}) * $signed(s2.point[offset]));
    end
    s2_out.sibling_diff = DIFF_W'($signed(s2.node_z)) -
        DIFF_W'($signed({1'b0, s2.node_g}) * $signed(s2.sibling_point));

    // Lower-level updates for the start point and the sibling
    for (int m = 0; m < UPDATED; m++) begin
      s2_out.child_part_z[m] = PROD_W'($signed(s2.own_z[m])) -
          PROD_W'($signed(s2.child_coef_z[m]) * $signed(s2.child_point[m]));
      s2_out.child_part_c[m] = PROD_W'($signed(s2.own_c[m])) -
          PROD_W'($signed(s2.child_coef_c[m]) * $signed(s2_child_point_c[m]));
      s2_out.sibling_part_z[m] = PROD_W'($signed(s2.parent_z[m])) -
          PROD_W'($signed(s2.node_coef_z[m]) * $signed(s2.node_point[m]));
      s2_out.sibling_part_c[m] = PROD_W'($signed(s2.parent_c[m])) -
          PROD_W'($signed(s2.node_coef_c[m]) * $signed(s2_node_point_c[m]));
    end

    // Labels of the candidate children and of the sibling
    for (int choice = 0; choice < CHOICES; choice++) begin
      s2_out.child_label[choice] = label_of(
        axis_table(
          labels_i[s2.ctx], s2_child_level[0]
        ),
        s2_child_bits,
        PT_IDX_W'(s2.start + PT_IDX_W'(choice - 2))
      );
    end
    s2_out.sibling_label = label_of(axis_table(labels_i[s2.ctx], s2.level[0]), s2_node_bits,
                                    index_of(s2.sibling.order));
  end

  logic    s3_valid;
  stage3_t s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) s3_valid <= 1'b0;
    else s3_valid <= s2_valid;
  end

  always_ff @(posedge clk) begin
    if (s2_valid) s3 <= s2_out;
  end

  // ==========================================================================
  // Stage 3: correction, order, PEDs and vector updates
  // ==========================================================================

  // Every candidate is squared and updated in parallel, and the correction
  // only selects among the results, so that no compare sits in front of the
  // multipliers or adders.

  logic        [         2:0]                         s3_child_stream;
  logic        [         2:0]                         s3_node_stream;
  logic                                               s3_has_children;
  logic                                               s3_move_up;
  logic                                               s3_move_down;
  logic signed [         2:0]                         s3_best_offset;
  logic signed [         2:0]                         s3_second_offset;
  logic                                               s3_up_ok;
  logic                                               s3_down_ok;
  logic                                               s3_up_first;
  logic                                               s3_above_clear;
  logic                                               s3_below_clear;
  logic                                               s3_take_up;
  logic        [ CHOICES-1:0]                         s3_best_pick;
  logic        [ CHOICES-1:0]                         s3_second_pick;
  logic        [PT_IDX_W-1:0]                         s3_best;
  logic        [ CHOICES-1:0][  PED_W-1:0]            s3_ped;
  logic        [ UPDATED-1:0][CHOICES-1:0][  Z_W-1:0] s3_choice_z;
  logic        [ UPDATED-1:0][CHOICES-1:0][CTR_W-1:0] s3_choice_c;
  typedef struct packed {
    logic [1:0]         ctx;
    logic [LEVEL_W-1:0] level;
    logic               from_buffer;
    logic               ordered;
    logic [PED_W-1:0]   parent_ped;
    sit_path_t          path;
    sit_path_labels_t   labels;
    sit_tse_pass_t      pass;
  } stage4_t;

  stage4_t s3_out;

  function automatic logic is_negative(input logic [DIFF_W-1:0] value);
    return value[DIFF_W-1];
  endfunction

  function automatic logic is_positive(input logic [DIFF_W-1:0] value);
    return !value[DIFF_W-1] && (value != '0);
  endfunction

  // Update of a candidate two or four points from the start, one add of a
  // shifted coefficient
  function automatic prod_t complete(input prod_t part, input prod_t coefficient,
                                     input int candidate);
    case (candidate)
      0:       return part + (coefficient <<< 2);
      1:       return part + (coefficient <<< 1);
      3:       return part - (coefficient <<< 1);
      4:       return part - (coefficient <<< 2);
      default: return part;
    endcase
  endfunction

  // Candidate of an index step from the start, with the coupling sign, one-hot
  function automatic logic [CHOICES-1:0] pick_of(input logic signed [2:0] offset,
                                                 input logic negated);
    logic signed [2:0] step;
    logic [CHOICES-1:0] pick;
    step = negated ? -offset : offset;
    for (int choice = 0; choice < CHOICES; choice++) pick[choice] = step == 3'(choice - 2);
    return pick;
  endfunction

  // One-hot select of a candidate value of any width up to PICK_W. The
  // candidates come packed side by side, width bits each.
  function automatic logic [PICK_W-1:0] pick(input logic [PICK_BITS-1:0] values,
                                             input int unsigned width,
                                             input logic [CHOICES-1:0] select);
    logic [PICK_W-1:0] result;
    result = '0;
    for (int choice = 0; choice < CHOICES; choice++) begin
      if (select[choice]) result |= values[choice*width+:PICK_W];
    end
    return result & ~(PICK_W'('1) << width);
  endfunction

  always_comb begin
    s3_child_stream = 3'((s3.level - LEVEL_W'(1)) >> 1);
    s3_node_stream = s3.level[INDEX_W-1:1];
    s3_has_children = s3.level != '0;

    // One correction step, then the direction of the order
    s3_move_up = is_positive(s3.diff[CENTER+1]) && s3.room_up[1];
    s3_move_down = !s3_move_up && is_negative(s3.diff[CENTER-1]) && s3.room_down[1];
    s3_best_offset = s3_move_up ? 3'sd1 : (s3_move_down ? -3'sd1 : 3'sd0);
    s3_best = s3.start + PT_IDX_W'(s3_best_offset);

    // Neighbours of the best child, and the increments halfway to them
    case (s3_best_offset)
      -3'sd1: begin
        s3_up_ok       = s3.room_up[0];
        s3_down_ok     = s3.room_down[0];
        s3_up_first    = !is_negative(s3.diff[CENTER-2]);
        s3_above_clear = !is_positive(s3.diff[CENTER-1]);
        s3_below_clear = !is_negative(s3.diff[CENTER-3]);
      end
      3'sd1: begin
        s3_up_ok       = s3.room_up[2];
        s3_down_ok     = s3.room_down[2];
        s3_up_first    = !is_negative(s3.diff[CENTER+2]);
        s3_above_clear = !is_positive(s3.diff[CENTER+3]);
        s3_below_clear = !is_negative(s3.diff[CENTER+1]);
      end
      default: begin
        s3_up_ok       = s3.room_up[1];
        s3_down_ok     = s3.room_down[1];
        s3_up_first    = !is_negative(s3.diff[CENTER]);
        s3_above_clear = !is_positive(s3.diff[CENTER+1]);
        s3_below_clear = !is_negative(s3.diff[CENTER-1]);
      end
    endcase

    // Second child, preferring the side of the residual
    s3_take_up = s3_up_ok && (s3_up_first || !s3_down_ok);
    s3_second_offset = s3_take_up ? s3_best_offset + 3'sd1 : s3_best_offset - 3'sd1;
    s3_best_pick = pick_of(s3_best_offset, 1'b0);
    s3_second_pick = pick_of(s3_second_offset, 1'b0);

    // PEDs of every candidate child
    for (int choice = 0; choice < CHOICES; choice++) begin
      s3_ped[choice] = ped_of(s3.diff[CENTER+2*(choice-2)], s3.ped);
    end

    // Lower-level updates of every candidate, completed by a shifted coefficient
    for (int m = 0; m < UPDATED; m++) begin
      for (int choice = 0; choice < CHOICES; choice++) begin
        s3_choice_z[m][choice] =
            saturate_z(complete(s3.child_part_z[m], PROD_W'($signed(s3.child_coef_z[m])), choice));
        s3_choice_c[m][choice] =
            saturate_c(complete(s3.child_part_c[m], PROD_W'($signed(s3.child_coef_c[m])), choice));
      end
    end

    s3_out = '0;
    s3_out.ctx = s3.ctx;
    s3_out.level = s3.level;
    s3_out.from_buffer = s3.from_buffer;
    s3_out.ordered = s3.ordered;
    s3_out.parent_ped = s3.parent_ped;
    s3_out.path = s3.path;
    s3_out.labels = s3.labels;
    s3_out.pass.ped = s3.ped;
    s3_out.pass.own_z = s3.own_z;
    s3_out.pass.own_c = s3.own_c;
    s3_out.pass.ordered     = s3.g_zero || ((!s3_up_ok || s3_above_clear) &&
                                       (!s3_down_ok || s3_below_clear));

    s3_out.pass.best.exists = s3_has_children;
    s3_out.pass.best.order.hi = s3_best;
    s3_out.pass.best.order.lo = s3_best;
    s3_out.pass.best.order.last_up = !s3_up_first;
    s3_out.pass.best.ped = PED_W'(pick(PICK_BITS'(s3_ped), PED_W, s3_best_pick));
    s3_out.pass.best.label =
        MAX_PAM_BITS'(pick(PICK_BITS'(s3.child_label), MAX_PAM_BITS, s3_best_pick));

    s3_out.pass.second.exists = s3_has_children && (s3_up_ok || s3_down_ok);
    s3_out.pass.second.order.hi = s3_take_up ? s3_best + 1'b1 : s3_best;
    s3_out.pass.second.order.lo = s3_take_up ? s3_best : s3_best - 1'b1;
    s3_out.pass.second.order.last_up = s3_take_up;
    s3_out.pass.second.ped = PED_W'(pick(PICK_BITS'(s3_ped), PED_W, s3_second_pick));
    s3_out.pass.second.label =
        MAX_PAM_BITS'(pick(PICK_BITS'(s3.child_label), MAX_PAM_BITS, s3_second_pick));

    s3_out.pass.sibling.exists = s3.sibling.exists;
    s3_out.pass.sibling.order = s3.sibling.order;
    s3_out.pass.sibling.ped = ped_of(s3.sibling_diff, s3.parent_ped);
    s3_out.pass.sibling.label = s3.sibling_label;

    // Levels of the same or a higher stream keep the parent's values
    s3_out.pass.best.z = s3.own_z;
    s3_out.pass.best.c = s3.own_c;
    s3_out.pass.second.z = s3.own_z;
    s3_out.pass.second.c = s3.own_c;
    s3_out.pass.sibling.z = s3.parent_z;
    s3_out.pass.sibling.c = s3.parent_c;
    for (int m = 0; m < UPDATED; m++) begin
      if (s3_has_children && (3'(m >> 1) < s3_child_stream)) begin
        logic [CHOICES-1:0] best_pick;
        logic [CHOICES-1:0] second_pick;
        best_pick = pick_of(s3_best_offset, s3.child_negated[m]);
        second_pick = pick_of(s3_second_offset, s3.child_negated[m]);
        s3_out.pass.best.z[m] = Z_W'(pick(PICK_BITS'(s3_choice_z[m]), Z_W, best_pick));
        s3_out.pass.best.c[m] = CTR_W'(pick(PICK_BITS'(s3_choice_c[m]), CTR_W, best_pick));
        s3_out.pass.second.z[m] = Z_W'(pick(PICK_BITS'(s3_choice_z[m]), Z_W, second_pick));
        s3_out.pass.second.c[m] = CTR_W'(pick(PICK_BITS'(s3_choice_c[m]), CTR_W, second_pick));
      end
      if (s3.from_buffer && (3'(m >> 1) < s3_node_stream)) begin
        s3_out.pass.sibling.z[m] = saturate_z(s3.sibling_part_z[m]);
        s3_out.pass.sibling.c[m] = saturate_c(s3.sibling_part_c[m]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) exp_valid_o <= 1'b0;
    else exp_valid_o <= s3_valid;
  end

  stage4_t s4;

  always_ff @(posedge clk) begin
    if (s3_valid) s4 <= s3_out;
  end

  assign exp_ctx_o         = s4.ctx;
  assign exp_level_o       = s4.level;
  assign exp_from_buffer_o = s4.from_buffer;
  assign exp_ordered_o     = s4.ordered;
  assign exp_parent_ped_o  = s4.parent_ped;
  assign exp_path_o        = s4.path;
  assign exp_labels_o      = s4.labels;
  assign exp_o             = s4.pass;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_offsets_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s3_valid && s3_has_children |-> s3_second_offset >= -3'sd2 &&
                   s3_second_offset <= 3'sd2);
  a_start_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s2_valid && s2.level != '0 |-> s2.start <= max_index(
      s2_child_bits
  ));
  a_start_point :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s2_valid && s2.level != '0 |->
                   s2.point[CENTER] == point_of(
      s2.start, s2_child_bits
  ));
  a_child_level_defined :
  assert property (@(posedge clk) disable iff (!rst_n) s2_valid |-> s2.level <= LEVEL_W'(LEVELS));
  a_sibling_from_buffer :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s2_valid && s2.from_buffer |-> s2.level < LEVEL_W'(LEVELS));
`endif

endmodule
