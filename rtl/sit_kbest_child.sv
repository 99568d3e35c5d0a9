// ============================================================================
// sit_kbest_child.sv : First child of a K-best survivor
// ============================================================================

module sit_kbest_child
  import sit_pkg::*;
#(
    parameter int unsigned TAG_W = 8
) (
    input logic clk,
    input logic rst_n,

    // Children residual and center of a survivor, the level's scale and size
    input logic             valid_i,
    input logic [  Z_W-1:0] z_i,
    // Only the center's bits above the point spacing set the start
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [CTR_W-1:0] c_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [  G_W-1:0] g_i,
    input logic [      2:0] bits_i,
    input logic [PED_W-1:0] ped_i,
    input logic [TAG_W-1:0] tag_i,

    // Best child, four cycles later
    output logic                   valid_o,
    output logic       [PED_W-1:0] ped_o,
    output sit_order_t             order_o,
    output logic       [TAG_W-1:0] tag_o
);

  // ==========================================================================
  // Widths and helpers
  // ==========================================================================

  localparam int unsigned DIFF_W = 32;
  localparam int unsigned SQUARE_W = 27;
  localparam int unsigned SQUARE_SHIFT = 2 * Z_FRAC - PED_FRAC;
  localparam int unsigned TOTAL_W = 2 * SQUARE_W + 1;
  localparam int unsigned HALF_W = CTR_W - CTR_FRAC - 1;

  typedef logic signed [DIFF_W-1:0] diff_t;

  // Parent PED plus the squared increment. An increment outside SQUARE_W
  // bits saturates the PED anyway, so only its low bits are squared.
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

  // ==========================================================================
  // Cycle 1: start index and point
  // ==========================================================================

  typedef struct packed {
    logic [Z_W-1:0]      z;
    logic [G_W-1:0]      g;
    logic [PED_W-1:0]    ped;
    logic [PT_IDX_W-1:0] start;
    logic [PT_IDX_W:0]   top;
    logic                room_up;
    logic                room_down;
    logic [PT_W-1:0]     point;
    logic [TAG_W-1:0]    tag;
  } start_t;

  logic signed [HALF_W-1:0] half;
  logic signed [HALF_W-1:0] half_clamped;
  logic signed [  HALF_W:0] half_points;
  logic signed [  HALF_W:0] half_wide;
  logic        [       5:0] half_count;
  logic        [PT_IDX_W:0] top_index;
  start_t                   start_d;

  // The start point is the odd integer 2*floor(c/2)+1 clamped to the axis,
  // taken from the clamped half without an add
  always_comb begin
    half        = $signed(c_i[CTR_W-1:CTR_FRAC+1]);
    half_count  = (bits_i == '0) ? '0 : 6'd1 << (bits_i - 3'd1);
    half_points = $signed((HALF_W + 1)'(half_count));
    half_wide   = $signed({half[HALF_W-1], half});
    top_index   = (PT_IDX_W + 1)'((7'd1 << bits_i) - 7'd1);
    if (half_wide >= half_points) begin
      half_clamped = HALF_W'(half_points) - HALF_W'(1);
    end else if (half_wide < -half_points) begin
      half_clamped = HALF_W'(-half_points);
    end else begin
      half_clamped = half;
    end

    start_d     = '0;
    start_d.z   = z_i;
    start_d.g   = g_i;
    start_d.ped = ped_i;
    start_d.tag = tag_i;
    if (bits_i == '0) begin
      start_d.start = '0;
      start_d.point = '0;
    end else begin
      start_d.start = PT_IDX_W'(half_clamped + HALF_W'(half_points));
      start_d.point = PT_W'({half_clamped, 1'b1});
    end
    start_d.top       = top_index;
    start_d.room_up   = {1'b0, start_d.start} < top_index;
    start_d.room_down = start_d.start != '0;
  end

  logic   start_valid;
  start_t start_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) start_valid <= 1'b0;
    else start_valid <= valid_i;
  end

  always_ff @(posedge clk) begin
    if (valid_i) start_q <= start_d;
  end

  // ==========================================================================
  // Cycle 2: increment at the start point
  // ==========================================================================

  typedef struct packed {
    logic [PED_W-1:0]    ped;
    logic [PT_IDX_W-1:0] start;
    logic                room_up;
    logic                room_down;
    logic [DIFF_W-1:0]   diff;
    logic [G_W-1:0]      g;
    logic [TAG_W-1:0]    tag;
  } diff_stage_t;

  diff_stage_t diff_d;

  always_comb begin
    diff_d           = '0;
    diff_d.ped       = start_q.ped;
    diff_d.start     = start_q.start;
    diff_d.room_up   = start_q.room_up;
    diff_d.room_down = start_q.room_down;
    diff_d.g         = start_q.g;
    diff_d.tag       = start_q.tag;
    diff_d.diff      = DIFF_W'($signed(start_q.z)) -
        DIFF_W'($signed({1'b0, start_q.g}) * $signed(start_q.point));
  end

  logic        diff_valid;
  diff_stage_t diff_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) diff_valid <= 1'b0;
    else diff_valid <= start_valid;
  end

  always_ff @(posedge clk) begin
    if (start_valid) diff_q <= diff_d;
  end

  // ==========================================================================
  // Cycle 3: correction and direction
  // ==========================================================================

  typedef struct packed {
    logic [PED_W-1:0]  ped;
    logic [DIFF_W-1:0] diff;
    sit_order_t        order;
    logic [TAG_W-1:0]  tag;
  } best_t;

  diff_t step;
  diff_t half_up;
  diff_t half_down;
  diff_t diff_up;
  diff_t diff_down;
  logic  move_up;
  logic  move_down;
  best_t best_d;

  // Increments at the halfway points and the neighbours, one scale step
  // apart, each a single add on the increment at the start
  always_comb begin
    step      = DIFF_W'({1'b0, diff_q.g});
    half_up   = diff_q.diff - step;
    half_down = diff_q.diff + step;
    diff_up   = diff_q.diff - {step[DIFF_W-2:0], 1'b0};
    diff_down = diff_q.diff + {step[DIFF_W-2:0], 1'b0};
    move_up   = !half_up[DIFF_W-1] && (half_up != '0) && diff_q.room_up;
    move_down = !move_up && half_down[DIFF_W-1] && diff_q.room_down;

    best_d = '0;
    best_d.ped = diff_q.ped;
    best_d.tag = diff_q.tag;
    if (move_up) begin
      best_d.diff     = diff_up;
      best_d.order.hi = diff_q.start + 1'b1;
    end else if (move_down) begin
      best_d.diff     = diff_down;
      best_d.order.hi = diff_q.start - 1'b1;
    end else begin
      best_d.diff     = diff_q.diff;
      best_d.order.hi = diff_q.start;
    end
    best_d.order.lo      = best_d.order.hi;
    // Direction up when the increment of the best point is not negative,
    // which leaves the last side down
    best_d.order.last_up = best_d.diff[DIFF_W-1];
  end

  logic  best_valid;
  best_t best_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) best_valid <= 1'b0;
    else best_valid <= diff_valid;
  end

  always_ff @(posedge clk) begin
    if (diff_valid) best_q <= best_d;
  end

  // ==========================================================================
  // Cycle 4: PED of the best child
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_o <= 1'b0;
    else valid_o <= best_valid;
  end

  always_ff @(posedge clk) begin
    if (best_valid) begin
      ped_o   <= ped_of(best_q.diff, best_q.ped);
      order_o <= best_q.order;
      tag_o   <= best_q.tag;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_start_on_axis :
  assert property (@(posedge clk) disable iff (!rst_n)
                   start_valid |-> {1'b0, start_q.start} <= start_q.top);
  a_single_move :
  assert property (@(posedge clk) disable iff (!rst_n) diff_valid |-> !(move_up && move_down));
`endif

endmodule
