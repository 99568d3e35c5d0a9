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
    input logic [         1:0]            sel_ctx_i,
    input logic [         3:0]            sel_level_i,
    input logic                           sel_from_buffer_i,
    input logic [   PED_W-1:0]            sel_ped_i,
    input logic [  LEVELS-1:0][  Z_W-1:0] sel_own_z_i,
    input logic [  LEVELS-1:0][CTR_W-1:0] sel_own_c_i,
    input logic [   PED_W-1:0]            sel_parent_ped_i,
    input logic [  LEVELS-1:0][  Z_W-1:0] sel_parent_z_i,
    input logic [  LEVELS-1:0][CTR_W-1:0] sel_parent_c_i,
    input logic [2*PT_IDX_W:0]            sel_order_i,

    // Search problem of every context
    input logic [CONTEXTS-1:0][ LEVELS-1:0][    2:0]           level_bits_i,
    input logic [CONTEXTS-1:0][STREAMS-1:0][G_W-1:0]           g_i,
    input logic [CONTEXTS-1:0][        5:0][    1:0][ A_W-1:0] a_i,
    input logic [CONTEXTS-1:0][        5:0][    1:0][AN_W-1:0] a_norm_i,

    // Expanded node, stage 4
    output logic                           exp_valid_o,
    output logic [         1:0]            exp_ctx_o,
    output logic [         3:0]            exp_level_o,
    output logic                           exp_from_buffer_o,
    output logic [   PED_W-1:0]            exp_ped_o,
    output logic [  LEVELS-1:0][  Z_W-1:0] exp_own_z_o,
    output logic [  LEVELS-1:0][CTR_W-1:0] exp_own_c_o,
    output logic                           exp_sibling_exists_o,
    output logic [2*PT_IDX_W:0]            exp_sibling_order_o,
    output logic [   PED_W-1:0]            exp_sibling_ped_o,
    output logic [  LEVELS-1:0][  Z_W-1:0] exp_sibling_z_o,
    output logic [  LEVELS-1:0][CTR_W-1:0] exp_sibling_c_o,
    output logic [PT_IDX_W-1:0]            exp_best_index_o,
    output logic [   PED_W-1:0]            exp_best_ped_o,
    output logic [  LEVELS-1:0][  Z_W-1:0] exp_best_z_o,
    output logic [  LEVELS-1:0][CTR_W-1:0] exp_best_c_o,
    output logic                           exp_second_exists_o,
    output logic [2*PT_IDX_W:0]            exp_second_order_o,
    output logic [   PED_W-1:0]            exp_second_ped_o,
    output logic [  LEVELS-1:0][  Z_W-1:0] exp_second_z_o,
    output logic [  LEVELS-1:0][CTR_W-1:0] exp_second_c_o
);

  // ==========================================================================
  // Widths and helpers
  // ==========================================================================

  localparam int unsigned DIFF_W = 32;
  localparam int unsigned PROD_W = 34;
  localparam int unsigned SQUARE_W = 27;
  localparam int OFFSETS = 9;
  localparam int CENTER_OFFSET = 4;

  typedef struct packed {
    logic [PT_IDX_W-1:0] hi;
    logic [PT_IDX_W-1:0] lo;
    logic                last_up;
  } order_t;

  typedef struct packed {
    logic   exists;
    order_t order;
  } step_t;

  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic signed [PROD_W-1:0] prod_t;

  function automatic logic [PT_IDX_W-1:0] max_index(input logic [2:0] bits);
    return PT_IDX_W'((7'd1 << bits) - 7'd1);
  endfunction

  function automatic logic signed [PT_W-1:0] point_of(input logic [PT_IDX_W-1:0] index,
                                                      input logic [2:0] bits);
    return PT_W'({1'b0, index, 1'b0} - {2'b0, max_index(bits)});
  endfunction

  function automatic logic [PT_IDX_W-1:0] index_of(input order_t order);
    return order.last_up ? order.hi : order.lo;
  endfunction

  // Next point in Schnorr-Euchner order, preferring the side opposite the last
  function automatic step_t next_point(input order_t order, input logic [2:0] bits);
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

  // Odd point nearest the center, clamped to the axis
  function automatic logic [PT_IDX_W-1:0] start_index(input logic [CTR_W-CTR_FRAC-2:0] center_half,
                                                      input logic [2:0] bits);
    logic signed [CTR_W-CTR_FRAC-2:0] half;
    logic signed [CTR_W-CTR_FRAC+1:0] index;
    logic        [      PT_IDX_W-1:0] half_points;
    half        = $signed(center_half);
    half_points = PT_IDX_W'(({1'b0, max_index(bits)} + 1'b1) >> 1);
    index       = (CTR_W - CTR_FRAC + 2)'(half) + $signed({6'b0, half_points});
    if (bits == '0 || index < 0) return '0;
    if (index > $signed({6'b0, max_index(bits)})) return max_index(bits);
    return PT_IDX_W'(index);
  endfunction

  // Pair index of a lower and an upper stream
  function automatic logic [2:0] pair_of(input logic [1:0] lower, input logic [1:0] upper);
    case ({
      lower, upper
    })
      4'b00_01: return 3'd0;
      4'b00_10: return 3'd1;
      4'b00_11: return 3'd2;
      4'b01_10: return 3'd3;
      4'b01_11: return 3'd4;
      default:  return 3'd5;
    endcase
  endfunction

  // Coupling of level m by a point fixed at level j: part (1 = imaginary), sign
  function automatic logic [1:0] coupling_of(input logic m_odd, input logic j_odd);
    if (j_odd) return {~m_odd, 1'b0};
    return {m_odd, m_odd};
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
    logic        [2*SQUARE_W:0] total;
    /* verilator lint_on UNUSEDSIGNAL */
    fits   = (diff[DIFF_W-1:SQUARE_W-1] == '0) || (diff[DIFF_W-1:SQUARE_W-1] == '1);
    narrow = diff[SQUARE_W-1:0];
    total  = (2 * SQUARE_W + 1)'(narrow * narrow) + (2 * SQUARE_W + 1)'({parent, 20'b0});
    return (!fits || (|total[2*SQUARE_W:PED_W+20])) ? PED_MAX : total[PED_W+19:20];
  endfunction

  // Increment of the point a given number of indices from the start
  function automatic diff_t diff_at(input diff_t [OFFSETS-1:0] diff,
                                    input logic signed [2:0] offset);
    case (offset)
      -3'sd2:  return diff[CENTER_OFFSET-4];
      -3'sd1:  return diff[CENTER_OFFSET-2];
      3'sd1:   return diff[CENTER_OFFSET+2];
      3'sd2:   return diff[CENTER_OFFSET+4];
      default: return diff[CENTER_OFFSET];
    endcase
  endfunction

  // ==========================================================================
  // Stage 1: start index and next sibling
  // ==========================================================================

  logic  [         2:0] s1_child_level;
  logic  [         2:0] s1_child_bits;
  logic  [PT_IDX_W-1:0] s1_start;
  step_t                s1_sibling;

  always_comb begin
    s1_child_level = 3'(sel_level_i - 4'd1);
    s1_child_bits  = level_bits_i[sel_ctx_i][s1_child_level];
    s1_start       = start_index(sel_own_c_i[s1_child_level][CTR_W-1:CTR_FRAC+1], s1_child_bits);
    s1_sibling     = next_point(order_t'(sel_order_i), level_bits_i[sel_ctx_i][sel_level_i[2:0]]);
    if (!sel_from_buffer_i) s1_sibling.exists = 1'b0;
  end

  logic                            s2_valid;
  logic  [         1:0]            s2_ctx;
  logic  [         3:0]            s2_level;
  logic                            s2_from_buffer;
  logic  [PT_IDX_W-1:0]            s2_start;
  logic  [   PED_W-1:0]            s2_ped;
  logic  [  LEVELS-1:0][  Z_W-1:0] s2_own_z;
  logic  [  LEVELS-1:0][CTR_W-1:0] s2_own_c;
  logic  [   PED_W-1:0]            s2_parent_ped;
  logic  [  LEVELS-1:0][  Z_W-1:0] s2_parent_z;
  logic  [  LEVELS-1:0][CTR_W-1:0] s2_parent_c;
  step_t                           s2_sibling;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) s2_valid <= 1'b0;
    else s2_valid <= sel_valid_i;
  end

  always_ff @(posedge clk) begin
    if (sel_valid_i) begin
      s2_ctx         <= sel_ctx_i;
      s2_level       <= sel_level_i;
      s2_from_buffer <= sel_from_buffer_i;
      s2_start       <= s1_start;
      s2_ped         <= sel_ped_i;
      s2_own_z       <= sel_own_z_i;
      s2_own_c       <= sel_own_c_i;
      s2_parent_ped  <= sel_parent_ped_i;
      s2_parent_z    <= sel_parent_z_i;
      s2_parent_c    <= sel_parent_c_i;
      s2_sibling     <= s1_sibling;
    end
  end

  // ==========================================================================
  // Stage 2: increments and update products
  // ==========================================================================

  logic        [        2:0] s2_child_level;
  logic        [        2:0] s2_child_bits;
  logic        [        1:0] s2_child_stream;
  logic        [        1:0] s2_node_stream;
  logic signed [   PT_W-1:0] s2_start_point;
  logic signed [   PT_W-1:0] s2_sibling_point;
  logic signed [      G_W:0] s2_child_g;
  logic signed [      G_W:0] s2_node_g;
  diff_t                     s2_g_start;
  logic        [        2:0] s2_room_up;
  logic        [        2:0] s2_room_down;
  diff_t       [OFFSETS-1:0] s2_diff;
  diff_t                     s2_sibling_diff;
  prod_t       [ LEVELS-1:0] s2_child_part_z;
  prod_t       [ LEVELS-1:0] s2_child_part_c;
  prod_t       [ LEVELS-1:0] s2_sibling_part_z;
  prod_t       [ LEVELS-1:0] s2_sibling_part_c;

  always_comb begin
    s2_child_level   = 3'(s2_level - 4'd1);
    s2_child_bits    = level_bits_i[s2_ctx][s2_child_level[2:0]];
    s2_child_stream  = s2_child_level[2:1];
    s2_node_stream   = s2_level[2:1];
    s2_start_point   = point_of(s2_start, s2_child_bits);
    s2_sibling_point = point_of(index_of(s2_sibling.order), level_bits_i[s2_ctx][s2_level[2:0]]);
    s2_child_g       = $signed({1'b0, g_i[s2_ctx][s2_child_stream]});
    s2_node_g        = $signed({1'b0, g_i[s2_ctx][s2_node_stream]});

    // Room above and below the best child for each correction
    for (int offset = 0; offset < 3; offset++) begin
      s2_room_up[offset] = ({1'b0, s2_start} + 7'(offset)) <
          ({1'b0, max_index(s2_child_bits)} + 7'd1);
      s2_room_down[offset] = ({1'b0, s2_start} + 7'(offset)) > 7'd1;
    end

    // Children increments around the start point
    s2_g_start = DIFF_W'(s2_child_g * s2_start_point);
    // Three points away is never a first or second child
    for (int offset = 0; offset < OFFSETS; offset++) begin
      if ((offset - CENTER_OFFSET == 3) || (offset - CENTER_OFFSET == -3)) begin
        s2_diff[offset] = '0;
      end else begin
        s2_diff[offset] = DIFF_W'($signed(s2_own_z[s2_child_level[2:0]])) - s2_g_start -
            DIFF_W'(s2_child_g * (offset - CENTER_OFFSET));
      end
    end
    s2_sibling_diff = DIFF_W'($signed(s2_parent_z[s2_level[2:0]])) -
        DIFF_W'(s2_node_g * s2_sibling_point);

    // Lower-level updates, product merged with the subtract
    for (int m = 0; m < LEVELS; m++) begin
      logic [1:0] child_coupling;
      logic [1:0] node_coupling;
      logic [2:0] child_pair;
      logic [2:0] node_pair;
      logic signed [PT_W:0] child_point;
      logic signed [PT_W:0] node_point;
      child_coupling = coupling_of(1'(m), s2_child_level[0]);
      node_coupling = coupling_of(1'(m), s2_level[0]);
      child_pair = pair_of(2'(m >> 1), s2_child_stream);
      node_pair = pair_of(2'(m >> 1), s2_node_stream);
      child_point = child_coupling[0] ? -(PT_W + 1)'(s2_start_point) : (PT_W + 1)'(s2_start_point);
      node_point     = node_coupling[0] ? -(PT_W + 1)'(s2_sibling_point) :
          (PT_W + 1)'(s2_sibling_point);
      s2_child_part_z[m] = PROD_W'($signed(s2_own_z[m])) -
          PROD_W'($signed(a_i[s2_ctx][child_pair][child_coupling[1]]) * child_point);
      s2_child_part_c[m] = PROD_W'($signed(s2_own_c[m])) -
          PROD_W'($signed(a_norm_i[s2_ctx][child_pair][child_coupling[1]]) * child_point);
      s2_sibling_part_z[m] = PROD_W'($signed(s2_parent_z[m])) -
          PROD_W'($signed(a_i[s2_ctx][node_pair][node_coupling[1]]) * node_point);
      s2_sibling_part_c[m] = PROD_W'($signed(s2_parent_c[m])) -
          PROD_W'($signed(a_norm_i[s2_ctx][node_pair][node_coupling[1]]) * node_point);
    end
  end

  logic                            s3_valid;
  logic  [         1:0]            s3_ctx;
  logic  [         3:0]            s3_level;
  logic                            s3_from_buffer;
  logic  [PT_IDX_W-1:0]            s3_start;
  logic  [   PED_W-1:0]            s3_ped;
  logic  [  LEVELS-1:0][  Z_W-1:0] s3_own_z;
  logic  [  LEVELS-1:0][CTR_W-1:0] s3_own_c;
  logic  [   PED_W-1:0]            s3_parent_ped;
  logic  [  LEVELS-1:0][  Z_W-1:0] s3_parent_z;
  logic  [  LEVELS-1:0][CTR_W-1:0] s3_parent_c;
  step_t                           s3_sibling;
  diff_t [ OFFSETS-1:0]            s3_diff;
  diff_t                           s3_sibling_diff;
  logic  [         2:0]            s3_room_up;
  logic  [         2:0]            s3_room_down;
  prod_t [  LEVELS-1:0]            s3_child_part_z;
  prod_t [  LEVELS-1:0]            s3_child_part_c;
  prod_t [  LEVELS-1:0]            s3_sibling_part_z;
  prod_t [  LEVELS-1:0]            s3_sibling_part_c;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) s3_valid <= 1'b0;
    else s3_valid <= s2_valid;
  end

  always_ff @(posedge clk) begin
    if (s2_valid) begin
      s3_ctx            <= s2_ctx;
      s3_level          <= s2_level;
      s3_from_buffer    <= s2_from_buffer;
      s3_start          <= s2_start;
      s3_ped            <= s2_ped;
      s3_own_z          <= s2_own_z;
      s3_own_c          <= s2_own_c;
      s3_parent_ped     <= s2_parent_ped;
      s3_parent_z       <= s2_parent_z;
      s3_parent_c       <= s2_parent_c;
      s3_sibling        <= s2_sibling;
      s3_diff           <= s2_diff;
      s3_sibling_diff   <= s2_sibling_diff;
      s3_room_up        <= s2_room_up;
      s3_room_down      <= s2_room_down;
      s3_child_part_z   <= s2_child_part_z;
      s3_child_part_c   <= s2_child_part_c;
      s3_sibling_part_z <= s2_sibling_part_z;
      s3_sibling_part_c <= s2_sibling_part_c;
    end
  end

  // ==========================================================================
  // Stage 3: order, PEDs and vector updates
  // ==========================================================================

  logic        [         2:0]            s3_child_level;
  logic        [         1:0]            s3_child_stream;
  logic        [         1:0]            s3_node_stream;
  logic                                  s3_has_children;
  logic                                  s3_move_up;
  logic                                  s3_move_down;
  logic        [PT_IDX_W-1:0]            s3_best;
  logic signed [         2:0]            s3_best_offset;
  logic signed [         2:0]            s3_second_offset;
  diff_t                                 s3_best_diff;
  diff_t                                 s3_second_diff;
  step_t                                 s3_second;
  logic                                  s3_up_ok;
  logic                                  s3_down_ok;
  logic                                  s3_take_up;
  logic        [   PED_W-1:0]            s3_best_ped;
  logic        [   PED_W-1:0]            s3_second_ped;
  logic        [   PED_W-1:0]            s3_sibling_ped;
  logic        [  LEVELS-1:0][  Z_W-1:0] s3_best_z;
  logic        [  LEVELS-1:0][CTR_W-1:0] s3_best_c;
  logic        [  LEVELS-1:0][  Z_W-1:0] s3_second_z;
  logic        [  LEVELS-1:0][CTR_W-1:0] s3_second_c;
  logic        [  LEVELS-1:0][  Z_W-1:0] s3_sibling_z;
  logic        [  LEVELS-1:0][CTR_W-1:0] s3_sibling_c;

  always_comb begin
    s3_child_level = 3'(s3_level - 4'd1);
    s3_child_stream = s3_child_level[2:1];
    s3_node_stream = s3_level[2:1];
    s3_has_children = s3_level != '0;

    // One correction step, then the direction of the order
    s3_move_up = !s3_diff[CENTER_OFFSET+1][DIFF_W-1] && (s3_diff[CENTER_OFFSET+1] != '0) &&
        s3_room_up[1];
    s3_move_down = !s3_move_up && s3_diff[CENTER_OFFSET-1][DIFF_W-1] && s3_room_down[1];
    s3_best_offset = s3_move_up ? 3'sd1 : (s3_move_down ? -3'sd1 : 3'sd0);
    s3_best = s3_start + PT_IDX_W'(s3_best_offset);
    s3_best_diff = diff_at(s3_diff, s3_best_offset);

    // Second child, preferring the side of the residual
    // Room is indexed by the best offset plus one, taken as unsigned so that
    // a signed index never falls outside the array
    s3_up_ok = s3_room_up[2'(unsigned'(s3_best_offset+3'sd1))];
    s3_down_ok = s3_room_down[2'(unsigned'(s3_best_offset+3'sd1))];
    s3_take_up = s3_up_ok && (!s3_best_diff[DIFF_W-1] || !s3_down_ok);
    s3_second.exists = s3_up_ok || s3_down_ok;
    s3_second.order.hi = s3_take_up ? s3_best + 1'b1 : s3_best;
    s3_second.order.lo = s3_take_up ? s3_best : s3_best - 1'b1;
    s3_second.order.last_up = s3_take_up;
    s3_second_offset = s3_take_up ? s3_best_offset + 3'sd1 : s3_best_offset - 3'sd1;
    s3_second_diff = diff_at(s3_diff, s3_second_offset);
    if (!s3_has_children) s3_second.exists = 1'b0;

    s3_best_ped    = ped_of(s3_best_diff, s3_ped);
    s3_second_ped  = ped_of(s3_second_diff, s3_ped);
    s3_sibling_ped = ped_of(s3_sibling_diff, s3_parent_ped);

    // Lower levels of lower streams take the fixed point
    s3_best_z      = s3_own_z;
    s3_best_c      = s3_own_c;
    s3_second_z    = s3_own_z;
    s3_second_c    = s3_own_c;
    s3_sibling_z   = s3_parent_z;
    s3_sibling_c   = s3_parent_c;
    for (int m = 0; m < LEVELS; m++) begin
      logic [1:0] coupling;
      logic [2:0] pair;
      logic signed [A_W-1:0] coefficient;
      logic signed [AN_W-1:0] coefficient_norm;
      logic signed [3:0] best_step;
      logic signed [3:0] second_step;
      coupling = coupling_of(1'(m), s3_child_level[0]);
      pair = pair_of(2'(m >> 1), s3_child_stream);
      coefficient = a_i[s3_ctx][pair][coupling[1]];
      coefficient_norm = a_norm_i[s3_ctx][pair][coupling[1]];
      best_step = coupling[0] ? -4'(2 * s3_best_offset) : 4'(2 * s3_best_offset);
      second_step = coupling[0] ? -4'(2 * s3_second_offset) : 4'(2 * s3_second_offset);
      if (s3_has_children && (2'(m >> 1) < s3_child_stream)) begin
        s3_best_z[m]   = saturate_z(s3_child_part_z[m] - PROD_W'(coefficient * best_step));
        s3_best_c[m]   = saturate_c(s3_child_part_c[m] - PROD_W'(coefficient_norm * best_step));
        s3_second_z[m] = saturate_z(s3_child_part_z[m] - PROD_W'(coefficient * second_step));
        s3_second_c[m] = saturate_c(s3_child_part_c[m] - PROD_W'(coefficient_norm * second_step));
      end
      if (s3_from_buffer && (2'(m >> 1) < s3_node_stream)) begin
        s3_sibling_z[m] = saturate_z(s3_sibling_part_z[m]);
        s3_sibling_c[m] = saturate_c(s3_sibling_part_c[m]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) exp_valid_o <= 1'b0;
    else exp_valid_o <= s3_valid;
  end

  always_ff @(posedge clk) begin
    if (s3_valid) begin
      exp_ctx_o            <= s3_ctx;
      exp_level_o          <= s3_level;
      exp_from_buffer_o    <= s3_from_buffer;
      exp_ped_o            <= s3_ped;
      exp_own_z_o          <= s3_own_z;
      exp_own_c_o          <= s3_own_c;
      exp_sibling_exists_o <= s3_sibling.exists;
      exp_sibling_order_o  <= s3_sibling.order;
      exp_sibling_ped_o    <= s3_sibling_ped;
      exp_sibling_z_o      <= s3_sibling_z;
      exp_sibling_c_o      <= s3_sibling_c;
      exp_best_index_o     <= s3_best;
      exp_best_ped_o       <= s3_best_ped;
      exp_best_z_o         <= s3_best_z;
      exp_best_c_o         <= s3_best_c;
      exp_second_exists_o  <= s3_second.exists;
      exp_second_order_o   <= s3_second.order;
      exp_second_ped_o     <= s3_second_ped;
      exp_second_z_o       <= s3_second_z;
      exp_second_c_o       <= s3_second_c;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_offsets_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s3_valid && s3_has_children |-> s3_second_offset >= -3'sd2 &&
                   s3_second_offset <= 3'sd2);
  a_child_level_defined :
  assert property (@(posedge clk) disable iff (!rst_n) s2_valid |-> s2_level <= 4'(LEVELS));
  a_sibling_from_buffer :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s2_valid && s2_from_buffer |-> s2_level < 4'(LEVELS));
`endif

endmodule
