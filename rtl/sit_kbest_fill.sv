// ============================================================================
// sit_kbest_fill.sv : Children residual, center and first child
// ============================================================================

module sit_kbest_fill
  import sit_pkg::*;
#(
    parameter int unsigned STAGE = 1
) (
    input logic clk,
    input logic rst_n,

    // Only the low bits of the cycle counter place the row reads
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [TIME_W-1:0] cycle_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Row read of the stream constants, requested one cycle ahead, data two
    // cycles after the request. Pairs with streams not above this level's
    // and the other level's values are not used.
    output logic                                    read_next_o,
    output logic [        6:0]                      read_next_frame_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [        1:0][  Z_W-1:0]           row_resid_i,
    input  logic [        1:0][CTR_W-1:0]           row_center_i,
    input  logic [    G_W-1:0]                      row_g_i,
    input  logic [ LEVELS-1:0][      2:0]           row_bits_i,
    input  logic [ KB_K_W-1:0]                      row_k_i,
    input  logic [STREAMS-2:0][      1:0][ A_W-1:0] row_a_i,
    input  logic [STREAMS-2:0][      1:0][AN_W-1:0] row_a_norm_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Survivor of the level above, whose path is zero at this level and
    // below
    input logic                  surv_valid_i,
    input logic      [      2:0] surv_set_i,
    input logic      [      3:0] surv_rank_i,
    input logic      [PED_W-1:0] surv_ped_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input sit_path_t             surv_path_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Turn constants of the stage's next vector
    output logic              param_valid_o,
    output logic [       2:0] param_set_o,
    output logic [KB_K_W-1:0] param_k_o,
    output logic [       2:0] param_bits_o,
    output logic [   G_W-1:0] param_g_o,

    // First child into the frontier
    output logic                   entry_valid_o,
    output logic       [      2:0] entry_set_o,
    output logic       [      3:0] entry_rank_o,
    output logic       [PED_W-1:0] entry_ped_o,
    output sit_order_t             entry_order_o,

    // Survivor record
    output logic                  record_valid_o,
    output logic      [      2:0] record_set_o,
    output logic      [      3:0] record_rank_o,
    output sit_path_t             record_path_o,
    output logic      [PED_W-1:0] record_ped_o,
    output logic      [  Z_W-1:0] record_z_o
);

  // ==========================================================================
  // Level, widths and timing
  // ==========================================================================

  localparam int unsigned LEVEL = LEVELS - 1 - STAGE;
  localparam int unsigned STREAM = LEVEL / 2;
  localparam int unsigned SIDE = LEVEL % 2;
  localparam int unsigned UPPER = STREAMS - 1 - STREAM;
  localparam int unsigned PHASE_W = 12;
  localparam int unsigned SUM_W = 40;
  localparam int unsigned DELAY = 7;

  // Row reads of the two levels of a stream fall on different phases, the
  // odd stages two cycles after the even ones, so that one single-port RAM
  // serves both. Each read lands between the last use of a slot's row by
  // the vector four frames earlier and the first use by the next one.
  localparam int unsigned READ_AT = (STAGE % 2 == 1) ? 8 : 6;
  localparam logic [PHASE_W-1:0] READ_OFFSET = PHASE_W'(KB_PERIOD * (STAGE - 1) + READ_AT);
  localparam logic [PHASE_W-1:0] REQUEST_OFFSET = READ_OFFSET - 1'b1;
  localparam logic [PHASE_W-1:0] TURN_OFFSET = PHASE_W'(KB_PERIOD * STAGE);

  typedef struct packed {
    logic       hit;
    logic [7:0] frame;
  } event_t;

  // Event of the vector of frame f in cycle 16f + slot + offset
  function automatic event_t slot_event(input logic [PHASE_W-1:0] cycle,
                                        input logic [PHASE_W-1:0] offset);
    logic [PHASE_W-1:0] phase;
    event_t found;
    phase       = cycle - offset;
    found.hit   = (phase[3:2] == 2'b00) && (phase[1:0] == phase[5:4]);
    found.frame = phase[PHASE_W-1:4];
    return found;
  endfunction

  typedef logic signed [SUM_W-1:0] sum_t;

  // ==========================================================================
  // Row latch per slot
  // ==========================================================================

  typedef struct packed {
    logic [Z_W-1:0]                    resid;
    logic [CTR_W-1:0]                  center;
    logic [G_W-1:0]                    g;
    logic [LEVELS-1:0][2:0]            bits;
    logic [KB_K_W-1:0]                 k;
    logic [STREAMS-2:0][1:0][A_W-1:0]  a;
    logic [STREAMS-2:0][1:0][AN_W-1:0] a_norm;
  } row_t;

  event_t                request_event;
  event_t                turn_event;
  logic                  read_valid;
  logic   [         1:0] read_slot;
  logic                  latch_valid;
  logic   [         1:0] latch_slot;
  row_t   [KB_SLOTS-1:0] row_q;

  assign request_event     = slot_event(cycle_i[PHASE_W-1:0], REQUEST_OFFSET);
  assign turn_event        = slot_event(cycle_i[PHASE_W-1:0], TURN_OFFSET);
  assign read_next_o       = request_event.hit;
  assign read_next_frame_o = request_event.frame[6:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid  <= 1'b0;
      latch_valid <= 1'b0;
    end else begin
      read_valid  <= request_event.hit;
      latch_valid <= read_valid;
    end
  end

  always_ff @(posedge clk) begin
    read_slot  <= request_event.frame[1:0];
    latch_slot <= read_slot;
    if (latch_valid) begin
      row_q[latch_slot].resid  <= row_resid_i[SIDE];
      row_q[latch_slot].center <= row_center_i[SIDE];
      row_q[latch_slot].g      <= row_g_i;
      row_q[latch_slot].bits   <= row_bits_i;
      row_q[latch_slot].k      <= row_k_i;
      row_q[latch_slot].a      <= row_a_i;
      row_q[latch_slot].a_norm <= row_a_norm_i;
    end
  end

  // The stage takes the constants of a slot's next vector at turn 0 of the
  // vector before it, when the row latch already holds the next one
  assign param_valid_o = turn_event.hit;
  assign param_set_o   = {~turn_event.frame[2], turn_event.frame[1:0]};
  assign param_k_o     = row_q[turn_event.frame[1:0]].k;
  assign param_bits_o  = row_q[turn_event.frame[1:0]].bits[LEVEL];
  assign param_g_o     = row_q[turn_event.frame[1:0]].g;

  // ==========================================================================
  // Survivor delay, so that the row and record writes fall in the windows
  // left by the vector four frames earlier
  // ==========================================================================

  // Only the path levels above this one are carried
  typedef struct packed {
    logic [2:0]                      set;
    logic [3:0]                      rank;
    logic [PED_W-1:0]                ped;
    logic [STAGE-1:0][PT_IDX_W-1:0] path;
  } surv_t;

  logic  [DELAY-1:0] delay_valid;
  surv_t [DELAY-1:0] delay_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) delay_valid <= '0;
    else delay_valid <= {delay_valid[DELAY-2:0], surv_valid_i};
  end

  always_ff @(posedge clk) begin
    delay_q[0] <= '{
        set: surv_set_i,
        rank: surv_rank_i,
        ped: surv_ped_i,
        path: surv_path_i[LEVELS-1-:STAGE]
    };
    for (int stage = 1; stage < DELAY; stage++) delay_q[stage] <= delay_q[stage-1];
  end

  // ==========================================================================
  // Lattice points of the levels above the stream
  // ==========================================================================

  // The row fields of the products are registered here with the points, so
  // that the slot select of the row latch does not reach the multipliers.
  typedef struct packed {
    surv_t                             surv;
    logic [LEVELS-1:0][PT_W-1:0]       point;
    logic [G_W-1:0]                    g;
    logic [2:0]                        bits;
    logic [Z_W-1:0]                    resid;
    logic [CTR_W-1:0]                  center;
    logic [STREAMS-2:0][1:0][A_W-1:0]  a;
    logic [STREAMS-2:0][1:0][AN_W-1:0] a_norm;
  } point_stage_t;

  surv_t        point_surv;
  /* verilator lint_off UNUSEDSIGNAL */
  row_t         point_row;
  /* verilator lint_on UNUSEDSIGNAL */
  point_stage_t point_d;

  assign point_surv = delay_q[DELAY-1];
  assign point_row  = row_q[point_surv.set[1:0]];

  always_comb begin
    point_d      = '0;
    point_d.surv = point_surv;
    point_d.g    = point_row.g;
    point_d.bits = point_row.bits[LEVEL];
    point_d.resid  = point_row.resid;
    point_d.center = point_row.center;
    for (int upper = 0; upper < int'(UPPER); upper++) begin
      point_d.a[upper]      = point_row.a[upper];
      point_d.a_norm[upper] = point_row.a_norm[upper];
    end
    for (int level = 2 * STREAM + 2; level < LEVELS; level++) begin
      point_d.point[level] = PT_W'({1'b0, point_surv.path[level-LEVEL-1], 1'b1}) -
          PT_W'(8'd1 << point_row.bits[level]);
    end
  end

  logic         point_valid;
  point_stage_t point_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) point_valid <= 1'b0;
    else point_valid <= delay_valid[DELAY-1];
  end

  always_ff @(posedge clk) begin
    point_q <= point_d;
  end

  // ==========================================================================
  // Products, two per stream above
  // ==========================================================================

  typedef struct packed {
    surv_t                         surv;
    logic [G_W-1:0]                g;
    logic [2:0]                    bits;
    logic [Z_W-1:0]                resid;
    logic [CTR_W-1:0]              center;
    logic [STREAMS-1:0][SUM_W-1:0] part_z;
    logic [STREAMS-1:0][SUM_W-1:0] part_c;
  } part_stage_t;

  part_stage_t part_d;

  // Coefficient of path level j for this level m: the real or imaginary
  // part of the pair's entry, negated for an odd m under an even j
  always_comb begin
    part_d        = '0;
    part_d.surv   = point_q.surv;
    part_d.g      = point_q.g;
    part_d.bits   = point_q.bits;
    part_d.resid  = point_q.resid;
    part_d.center = point_q.center;
    for (int upper = 0; upper < int'(UPPER); upper++) begin
      sum_t sum_z;
      sum_t sum_c;
      sum_z = '0;
      sum_c = '0;
      for (int side = 0; side < 2; side++) begin
        int   level;
        int   part;
        logic negate;
        level  = 2 * (STREAM + 1 + upper) + side;
        part   = (side == 1) ? 1 - int'(SIDE) : int'(SIDE);
        negate = (SIDE == 1) && (side == 0);
        if (negate) begin
          sum_z = sum_z - SUM_W'($signed(point_q.a[upper][part]) * $signed(point_q.point[level]));
          sum_c = sum_c -
              SUM_W'($signed(point_q.a_norm[upper][part]) * $signed(point_q.point[level]));
        end else begin
          sum_z = sum_z + SUM_W'($signed(point_q.a[upper][part]) * $signed(point_q.point[level]));
          sum_c = sum_c +
              SUM_W'($signed(point_q.a_norm[upper][part]) * $signed(point_q.point[level]));
        end
      end
      part_d.part_z[upper] = sum_z;
      part_d.part_c[upper] = sum_c;
    end
  end

  logic        part_valid;
  part_stage_t part_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) part_valid <= 1'b0;
    else part_valid <= point_valid;
  end

  always_ff @(posedge clk) begin
    part_q <= part_d;
  end

  // ==========================================================================
  // Sums, saturated once
  // ==========================================================================

  function automatic logic [Z_W-1:0] saturate_z(input sum_t value);
    if (value[SUM_W-1:Z_W-1] == '0 || value[SUM_W-1:Z_W-1] == '1) return Z_W'(value);
    return value[SUM_W-1] ? {1'b1, {(Z_W - 1) {1'b0}}} : {1'b0, {(Z_W - 1) {1'b1}}};
  endfunction

  function automatic logic [CTR_W-1:0] saturate_c(input sum_t value);
    if (value[SUM_W-1:CTR_W-1] == '0 || value[SUM_W-1:CTR_W-1] == '1) return CTR_W'(value);
    return value[SUM_W-1] ? {1'b1, {(CTR_W - 1) {1'b0}}} : {1'b0, {(CTR_W - 1) {1'b1}}};
  endfunction

  typedef struct packed {
    surv_t            surv;
    logic [G_W-1:0]   g;
    logic [2:0]       bits;
    logic [Z_W-1:0]   z;
    logic [CTR_W-1:0] c;
  } vector_stage_t;

  sum_t          total_z;
  sum_t          total_c;
  vector_stage_t vector_d;

  always_comb begin
    total_z = SUM_W'($signed(part_q.resid));
    total_c = SUM_W'($signed(part_q.center));
    for (int upper = 0; upper < int'(UPPER); upper++) begin
      total_z = total_z - part_q.part_z[upper];
      total_c = total_c - part_q.part_c[upper];
    end
    vector_d.surv = part_q.surv;
    vector_d.g    = part_q.g;
    vector_d.bits = part_q.bits;
    vector_d.z    = saturate_z(total_z);
    vector_d.c    = saturate_c(total_c);
  end

  logic          vector_valid;
  vector_stage_t vector_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) vector_valid <= 1'b0;
    else vector_valid <= part_valid;
  end

  always_ff @(posedge clk) begin
    vector_q <= vector_d;
  end

  // ==========================================================================
  // Record write, one cycle later to clear the reads of the vector eight
  // frames earlier
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) record_valid_o <= 1'b0;
    else record_valid_o <= vector_valid;
  end

  always_ff @(posedge clk) begin
    record_set_o  <= vector_q.surv.set;
    record_rank_o <= vector_q.surv.rank;
    record_path_o <= sit_path_t'(vector_q.surv.path) << (PT_IDX_W * (LEVEL + 1));
    record_ped_o  <= vector_q.surv.ped;
    record_z_o    <= vector_q.z;
  end

  // ==========================================================================
  // First child
  // ==========================================================================

  logic [6:0] child_tag;

  sit_kbest_child #(
      .TAG_W(7)
  ) u_child (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid_i(vector_valid),
      .z_i    (vector_q.z),
      .c_i    (vector_q.c),
      .g_i    (vector_q.g),
      .bits_i (vector_q.bits),
      .ped_i  (vector_q.surv.ped),
      .tag_i  ({vector_q.surv.set, vector_q.surv.rank}),
      .valid_o(entry_valid_o),
      .ped_o  (entry_ped_o),
      .order_o(entry_order_o),
      .tag_o  (child_tag)
  );

  assign entry_set_o  = child_tag[6:4];
  assign entry_rank_o = child_tag[3:0];

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic [         2:0]      read_set;
  logic [         2:0]      latch_set;
  logic [KB_SLOTS-1:0][2:0] row_set_q;

  always_ff @(posedge clk) begin
    read_set  <= request_event.frame[2:0];
    latch_set <= read_set;
    if (latch_valid) row_set_q[latch_slot] <= latch_set;
  end

  // Every use of a slot's row finds the row of the survivor's own vector
  a_row_of_vector :
  assert property (@(posedge clk) disable iff (!rst_n)
                   delay_valid[DELAY-1] |-> row_set_q[point_surv.set[1:0]] == point_surv.set);
  a_points_known :
  assert property (@(posedge clk) disable iff (!rst_n) point_valid |-> !$isunknown(point_q.point));
`endif

endmodule
