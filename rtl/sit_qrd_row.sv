// ============================================================================
// sit_qrd_row.sv : One Givens row processor of the QR unit
// ============================================================================

module sit_qrd_row
  import sit_pkg::*;
#(
    parameter int unsigned ROW       = 0,
    parameter int unsigned NUM_SLOTS = 5,
    parameter type         tag_t     = logic,

    // Lane, diagonal and reciprocal words
    localparam int unsigned LANE_W = 24,
    localparam int unsigned DIAG_W = 23,
    localparam int unsigned INV_W  = 24,
    localparam int unsigned LANES  = NARROW_STREAMS
) (
    input logic clk,
    input logic rst_n,

    // Row beats, one four-lane group per cycle
    input logic                               in_valid_i,
    input logic [       1:0]                  in_phase_i,
    input tag_t                               in_tag_i,
    input logic [ LANES-1:0][1:0][LANE_W-1:0] in_x_i,
    input logic [DIAG_W-1:0]                  init_r_i,

    // Rotated row towards the next processor, and the new lane state
    output logic                              out_valid_o,
    output logic [      1:0]                  out_phase_o,
    output tag_t                              out_tag_o,
    output logic [LANES-1:0][1:0][LANE_W-1:0] out_x_o,
    output logic [LANES-1:0][1:0][LANE_W-1:0] out_state_o,

    // New diagonal value and reciprocal of every row
    output logic              diag_valid_o,
    output tag_t              diag_tag_o,
    output logic [DIAG_W-1:0] diag_r_o,
    output logic [ INV_W-1:0] diag_inv_o
);

  // ==========================================================================
  // Widths
  // ==========================================================================

  localparam int unsigned CS_W = 18;
  localparam int unsigned SQ_W = 48;
  localparam int unsigned MANT_W = 24;
  localparam int unsigned SEED_W = 17;
  localparam int unsigned T3_W = 27;
  localparam int unsigned ROOT_W = 20;
  localparam int unsigned SCALED_W = 23;
  localparam int unsigned PROD_W = LANE_W + CS_W;
  localparam int unsigned LOW_W = LANE_W / 2;
  localparam int unsigned PAIRS = SQ_W / 2;

  // Pieces of the diagonal cell's products, split at a low part of LOW_*
  // bits
  localparam int unsigned HIGH_R_W = DIAG_W - LOW_W;
  localparam int unsigned LOW_SEED_W = 9;
  localparam int unsigned HIGH_SEED_W = SEED_W - LOW_SEED_W;
  localparam int unsigned SEED_LOW_SQ_W = 2 * LOW_SEED_W - 8;
  localparam int unsigned T1_HIGH_W = LOW_W + 2 * HIGH_SEED_W;
  localparam int unsigned T1_MID_W = LOW_W + SEED_W;
  localparam int unsigned T1_LOW_W = MANT_W + SEED_LOW_SQ_W;
  localparam int unsigned T3_WIDE_W = 51;
  localparam int unsigned LOW_T3_W = 14;
  localparam int unsigned Y_HIGH_W = SEED_W + T3_W - LOW_T3_W;
  localparam int unsigned Y_LOW_W = SEED_W + LOW_T3_W;
  localparam int unsigned LOW_ROOT_W = ROOT_W / 2;
  localparam int unsigned ROOT_PART_W = MANT_W + LOW_ROOT_W;
  localparam int unsigned COEF_PART_W = SCALED_W + LOW_ROOT_W;
  localparam int unsigned PART_HI_W = CS_W + LANE_W - LOW_W;
  localparam int unsigned PART_LO_W = CS_W + LOW_W + 1;
  localparam int unsigned SUM_W = PROD_W + 2;
  localparam int unsigned ROOT_P_W = MANT_W + ROOT_W;
  localparam int unsigned X_DELAY = 11;
  localparam int unsigned SLOT_IDX_W = $clog2(NUM_SLOTS);

  // Beat and lane of this row's diagonal entry. Rows 4 to 7 take it from
  // the second beat, so their first beat meets the coefficients of the row
  // before. That beat holds only columns left of the diagonal, which the
  // lane cells force to zero.
  localparam logic [1:0] DIAG_PHASE = 2'(ROW / LANES);
  localparam int unsigned DIAG_LANE = ROW % LANES;

  // Power-of-two state arrays, the spare entries are never written. Five
  // slots of three beats and four slots of four beats both fit 16 entries.
  localparam int unsigned SLOT_ENTRIES = 1 << SLOT_IDX_W;
  localparam int unsigned STATE_IDX_W = $clog2(NUM_SLOTS * 3);
  localparam int unsigned STATE_ENTRIES = 1 << STATE_IDX_W;

  localparam logic signed [CS_W-1:0] CS_ONE = CS_W'(1 << 16);
  localparam logic signed [CS_W-1:0] CS_MAX = {1'b0, {(CS_W - 1) {1'b1}}};
  localparam logic signed [CS_W-1:0] CS_MIN = {1'b1, {(CS_W - 1) {1'b0}}};
  localparam logic signed [LANE_W-1:0] LANE_MAX = {1'b0, {(LANE_W - 1) {1'b1}}};
  localparam logic signed [LANE_W-1:0] LANE_MIN = {1'b1, {(LANE_W - 1) {1'b0}}};

  typedef logic signed [LANE_W-1:0] lane_t;
  typedef logic signed [CS_W-1:0] cs_t;
  typedef logic signed [PART_HI_W-1:0] part_hi_t;
  typedef logic signed [PART_LO_W-1:0] part_lo_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [2*LOW_W-1:0] piece_t;
  typedef logic signed [COEF_PART_W-1:0] coef_part_t;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic cs_t sat_cs(input logic signed [47:0] value);
    if (value > 48'(CS_MAX)) return CS_MAX;
    if (value < 48'(CS_MIN)) return CS_MIN;
    return value[CS_W-1:0];
  endfunction

  function automatic lane_t sat_lane(input sum_t value);
    logic signed [SUM_W-17:0] shifted;
    shifted = (SUM_W - 16)'(value >>> 16);
    if (shifted > (SUM_W - 16)'(LANE_MAX)) return LANE_MAX;
    if (shifted < (SUM_W - 16)'(LANE_MIN)) return LANE_MIN;
    return shifted[LANE_W-1:0];
  endfunction

  // Product from its two halves, exact in the sum width
  function automatic sum_t join_parts(input part_hi_t high, input part_lo_t low);
    return (SUM_W'(high) <<< LOW_W) + SUM_W'(low);
  endfunction

  function automatic logic [STATE_IDX_W-1:0] state_entry(
      input logic wide, input logic [SLOT_IDX_W-1:0] ctx, input logic [1:0] phase);
    if (wide) return {ctx[1:0], phase};
    return STATE_IDX_W'(ctx) * STATE_IDX_W'(3) + STATE_IDX_W'(phase);
  endfunction

  // Pieces of the square of a lane value: high half squared, high times low
  function automatic piece_t square_high(input logic [LANE_W-LOW_W-1:0] value);
    piece_t high;
    high = piece_t'(signed'(value));
    return high * high;
  endfunction

  function automatic piece_t square_mid(input lane_t value);
    return piece_t'(signed'(value[LANE_W-1:LOW_W])) * piece_t'({1'b0, value[LOW_W-1:0]});
  endfunction

  // ==========================================================================
  // Diagonal cell
  // ==========================================================================

  // Every product of the cell is cut into pieces of at most 16 by 16 bits,
  // formed in one stage and joined by an adder in the next. The Newton step
  // therefore runs from the seed to the root in five stages, and the leading
  // pair search and the mantissa shift share one stage to keep the
  // coefficients at stage 11.

  logic        [       DIAG_W-1:0] diag_state    [SLOT_ENTRIES];

  // Stage valid bits and tags
  logic        [             12:1] d_valid;
  tag_t                            d_tag         [        1:12];
  logic                            d_skip        [        1:11];
  logic                            d_zero        [        3:11];
  logic        [       DIAG_W-1:0] d_r           [        1:11];
  lane_t                           d_xr          [         1:3];
  lane_t                           d_xi          [         1:3];

  // Square pieces and norm
  logic        [   2*HIGH_R_W-1:0] d1_rr_high;
  logic        [       DIAG_W-1:0] d1_rr_mid;
  logic        [      2*LOW_W-1:0] d1_rr_low;
  piece_t                          d1_xx_high    [           2];
  piece_t                          d1_xx_mid     [           2];
  logic        [      2*LOW_W-1:0] d1_xx_low     [           2];
  logic        [         SQ_W-1:0] d2_v;

  // Mantissa, exponent e = p - 15 of the leading bit pair p, scaled operands
  logic        [       MANT_W-1:0] d_mant        [        3:10];
  logic signed [              5:0] d_exp         [        3:11];
  logic signed [     SCALED_W-1:0] d_scaled      [         4:9] [3];

  // Newton step
  logic        [       SEED_W-1:0] d_seed        [         4:8];
  logic        [2*HIGH_SEED_W-1:0] d5_seed_high;
  logic        [       SEED_W-1:0] d5_seed_mid;
  logic        [SEED_LOW_SQ_W-1:0] d5_seed_low;
  logic        [    T1_HIGH_W-1:0] d6_mt_high    [           2];
  logic        [     T1_MID_W-1:0] d6_mt_mid     [           2];
  logic        [     T1_LOW_W-1:0] d6_mt_low;
  logic        [         T3_W-1:0] d7_t3;
  logic        [     Y_HIGH_W-1:0] d8_y_high;
  logic        [      Y_LOW_W-1:0] d8_y_low;
  logic        [       ROOT_W-1:0] d_root        [        9:11];

  // Coefficient and root product pieces, by high and low half of the root
  coef_part_t                      d10_coef_high [           3];
  coef_part_t                      d10_coef_low  [           3];
  logic        [  ROOT_PART_W-1:0] d10_root_high;
  logic        [  ROOT_PART_W-1:0] d10_root_low;

  // Coefficients, one copy per lane for the fanout into the products, and
  // root product
  cs_t                             d11_c         [       LANES];
  cs_t                             d11_sr        [       LANES];
  cs_t                             d11_si        [       LANES];
  logic        [     ROOT_P_W-1:0] d11_root_p;
  logic        [       DIAG_W-1:0] d12_rho;
  logic        [        INV_W-1:0] d12_inv;

  logic        [       SEED_W-1:0] seed;
  logic                            in_row_skip;
  logic        [       DIAG_W-1:0] in_r;
  lane_t                           in_xr;
  lane_t                           in_xi;

  assign in_row_skip = (32'(in_tag_i.row) >= 32'(in_tag_i.n_antennas))
                       || (ROW >= 32'(in_tag_i.n_streams));
  assign in_r = (in_tag_i.row == '0) ? init_r_i : diag_state[in_tag_i.ctx];
  assign in_xr = in_x_i[DIAG_LANE][0];
  assign in_xi = in_x_i[DIAG_LANE][1];

  sit_qrd_rsqrt_rom u_rom (
      .index_i(d_mant[3][MANT_W-1:MANT_W-9]),
      .seed_o (seed)
  );

  // Square norm, the x pieces masked on a skipped row
  logic [SQ_W-1:0] norm;

  always_comb begin
    logic [SQ_W-1:0] x_mask;
    x_mask = {SQ_W{!d_skip[1]}};
    norm   = (SQ_W'(d1_rr_high) << (2 * LOW_W)) + (SQ_W'(d1_rr_mid) << (LOW_W + 1))
             + SQ_W'(d1_rr_low);
    for (int part = 0; part < 2; part++) begin
      norm = norm + (x_mask & (SQ_W'(d1_xx_high[part]) << (2 * LOW_W)))
             + (x_mask & (SQ_W'(d1_xx_mid[part]) << (LOW_W + 1)))
             + (x_mask & SQ_W'(d1_xx_low[part]));
    end
  end

  // Leading bit pair, the mantissa window below it and the exponent. The
  // pair flags are one-hot, so the window and exponent are plain AND-OR
  // selects.
  logic        [ PAIRS-1:0] pair_any;
  logic        [ PAIRS-1:0] pair_top;
  logic        [MANT_W-1:0] lead_mant;
  logic signed [       5:0] lead_exp;

  always_comb begin
    logic above;
    logic [SQ_W+MANT_W-1:0] padded;
    above  = 1'b0;
    padded = {d2_v, MANT_W'(0)};
    for (int p = PAIRS - 1; p >= 0; p--) begin
      pair_any[p] = |d2_v[2*p+:2];
      pair_top[p] = pair_any[p] && !above;
      above       = above || pair_any[p];
    end
    lead_mant = '0;
    lead_exp  = '0;
    for (int p = 0; p < PAIRS; p++) begin
      lead_mant = lead_mant | ({MANT_W{pair_top[p]}} & padded[2*p+2+:MANT_W]);
      lead_exp  = lead_exp | ({6{pair_top[p]}} & 6'(p - 15));
    end
    if (!above) lead_exp = -6'sd16;
  end

  // Operands scaled by 2^(6 - e)
  logic signed [         6:0] norm_scale;
  logic signed [SCALED_W-1:0] norm_scaled[3];

  always_comb begin
    norm_scale = 7'sd6 - 7'(d_exp[3]);
    if (norm_scale >= 0) begin
      norm_scaled[0] = SCALED_W'({1'b0, d_r[3]} << norm_scale);
      norm_scaled[1] = SCALED_W'(d_xr[3] <<< norm_scale);
      norm_scaled[2] = SCALED_W'(d_xi[3] <<< norm_scale);
    end else begin
      norm_scaled[0] = SCALED_W'({1'b0, d_r[3]} >> (-norm_scale));
      norm_scaled[1] = SCALED_W'(d_xr[3] >>> (-norm_scale));
      norm_scaled[2] = SCALED_W'(d_xi[3] >>> (-norm_scale));
    end
  end

  // Low piece of y0^2, of which t1 keeps the bits from 2^8
  logic [2*LOW_SEED_W-1:0] seed_low_square;

  assign seed_low_square = d_seed[4][LOW_SEED_W-1:0] * d_seed[4][LOW_SEED_W-1:0];

  // t3 = 3 * 2^24 - floor(M t1 / 2^24), from the five pieces of M t1. The
  // floor of the difference is taken as that of 3 * 2^48 + 2^24 - 1 - M t1,
  // so one adder forms both.
  logic [T3_W-1:0] newton_t3;

  always_comb begin
    logic [T3_WIDE_W-1:0] wide;
    wide = T3_WIDE_W'(3) << 48;
    wide = wide + T3_WIDE_W'((1 << 24) - 1) - (T3_WIDE_W'(d6_mt_high[0]) << (LOW_W + 10))
           - (T3_WIDE_W'(d6_mt_high[1]) << 10) - (T3_WIDE_W'(d6_mt_mid[0]) << (LOW_W + 2))
           - (T3_WIDE_W'(d6_mt_mid[1]) << 2) - T3_WIDE_W'(d6_mt_low);
    newton_t3 = wide[T3_WIDE_W-1:24];
  end

  // y1 = (y0 t3 + 2^22) >> 23 from the two pieces of y0 t3
  logic [ROOT_W-1:0] newton_root;

  assign newton_root = ROOT_W'(((ROOT_P_W'(d8_y_high) << LOW_T3_W) + ROOT_P_W'(d8_y_low)
                                + ROOT_P_W'(1 << 22)) >> 23);

  // Coefficients, the identity on a skipped row or a zero norm
  cs_t coef_c;
  cs_t coef_sr;
  cs_t coef_si;

  always_comb begin
    logic signed [47:0] prod[3];
    for (int k = 0; k < 3; k++) begin
      prod[k] = ((48'(d10_coef_high[k]) <<< LOW_ROOT_W) + 48'(d10_coef_low[k]) + 48'sd8388608)
                >>> 24;
    end
    if (d_skip[10] || d_zero[10]) begin
      coef_c  = CS_ONE;
      coef_sr = '0;
      coef_si = '0;
    end else begin
      coef_c  = sat_cs(prod[0]);
      coef_sr = sat_cs(prod[1]);
      coef_si = sat_cs(prod[2]);
    end
  end

  // Root and reciprocal. The root shift is at least 18, so the product is
  // cut to its upper bits before the variable shift to keep the add short.
  logic [DIAG_W-1:0] root_rho;
  logic [ INV_W-1:0] root_inv;

  always_comb begin
    logic [5:0] root_shift;
    logic signed [6:0] inv_shift;
    logic [ROOT_P_W-18:0] rho_wide;
    logic [ROOT_W:0] inv_round;
    logic [ROOT_W+8:0] inv_wide;
    root_shift = 6'(7'sd8 - 7'(d_exp[11]));
    rho_wide   = (ROOT_P_W - 17)'(d11_root_p >> 17) >> root_shift;
    rho_wide   = (rho_wide + 1'b1) >> 1;
    inv_shift  = 7'sd6 + 7'(d_exp[11]);
    inv_round  = '0;
    inv_wide   = '0;
    if (inv_shift > 0) begin
      inv_round = (ROOT_W + 1)'(d_root[11] >> (inv_shift - 7'sd1));
      inv_round = (inv_round + 1'b1) >> 1;
    end else begin
      inv_wide = (ROOT_W + 9)'(d_root[11]) << (-inv_shift);
    end
    if (d_zero[11]) begin
      root_rho = '0;
      root_inv = '1;
    end else begin
      if (d_skip[11]) root_rho = d_r[11];
      else if (rho_wide > (ROOT_P_W - 17)'({DIAG_W{1'b1}})) root_rho = '1;
      else root_rho = DIAG_W'(rho_wide);
      if (inv_shift > 0) root_inv = INV_W'(inv_round);
      else if (inv_wide > (ROOT_W + 9)'({INV_W{1'b1}})) root_inv = '1;
      else root_inv = INV_W'(inv_wide);
    end
  end

  // Valid and tag pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d_valid <= '0;
    end else begin
      d_valid <= {d_valid[11:1], in_valid_i && (in_phase_i == DIAG_PHASE)};
    end
  end

  always_ff @(posedge clk) begin
    // Operands and square pieces
    if (in_valid_i && (in_phase_i == DIAG_PHASE)) begin
      d_tag[1]      <= in_tag_i;
      d_skip[1]     <= in_row_skip;
      d_r[1]        <= in_r;
      d_xr[1]       <= in_row_skip ? '0 : in_xr;
      d_xi[1]       <= in_row_skip ? '0 : in_xi;
      d1_rr_high    <= in_r[DIAG_W-1:LOW_W] * in_r[DIAG_W-1:LOW_W];
      d1_rr_mid     <= in_r[DIAG_W-1:LOW_W] * in_r[LOW_W-1:0];
      d1_rr_low     <= in_r[LOW_W-1:0] * in_r[LOW_W-1:0];
      d1_xx_high[0] <= square_high(in_xr[LANE_W-1:LOW_W]);
      d1_xx_high[1] <= square_high(in_xi[LANE_W-1:LOW_W]);
      d1_xx_mid[0]  <= square_mid(in_xr);
      d1_xx_mid[1]  <= square_mid(in_xi);
      d1_xx_low[0]  <= in_xr[LOW_W-1:0] * in_xr[LOW_W-1:0];
      d1_xx_low[1]  <= in_xi[LOW_W-1:0] * in_xi[LOW_W-1:0];
    end

    // Square norm
    if (d_valid[1]) begin
      d_tag[2]  <= d_tag[1];
      d_skip[2] <= d_skip[1];
      d_r[2]    <= d_r[1];
      d_xr[2]   <= d_xr[1];
      d_xi[2]   <= d_xi[1];
      d2_v      <= norm;
    end

    // Leading pair and mantissa
    if (d_valid[2]) begin
      d_tag[3]  <= d_tag[2];
      d_skip[3] <= d_skip[2];
      d_zero[3] <= (d2_v == '0);
      d_r[3]    <= d_r[2];
      d_xr[3]   <= d_xr[2];
      d_xi[3]   <= d_xi[2];
      d_exp[3]  <= lead_exp;
      d_mant[3] <= lead_mant;
    end

    // Seed and scaled operands
    if (d_valid[3]) begin
      d_tag[4]    <= d_tag[3];
      d_skip[4]   <= d_skip[3];
      d_zero[4]   <= d_zero[3];
      d_r[4]      <= d_r[3];
      d_exp[4]    <= d_exp[3];
      d_mant[4]   <= d_mant[3];
      d_scaled[4] <= norm_scaled;
      d_seed[4]   <= seed;
    end

    // Newton step, pieces of t1 = y0^2 >> 8
    if (d_valid[4]) begin
      d_tag[5]     <= d_tag[4];
      d_skip[5]    <= d_skip[4];
      d_zero[5]    <= d_zero[4];
      d_r[5]       <= d_r[4];
      d_exp[5]     <= d_exp[4];
      d_mant[5]    <= d_mant[4];
      d_scaled[5]  <= d_scaled[4];
      d_seed[5]    <= d_seed[4];
      d5_seed_high <= d_seed[4][SEED_W-1:LOW_SEED_W] * d_seed[4][SEED_W-1:LOW_SEED_W];
      d5_seed_mid  <= d_seed[4][SEED_W-1:LOW_SEED_W] * d_seed[4][LOW_SEED_W-1:0];
      d5_seed_low  <= SEED_LOW_SQ_W'(seed_low_square >> 8);
    end

    // Newton step, pieces of M t1
    if (d_valid[5]) begin
      d_tag[6]      <= d_tag[5];
      d_skip[6]     <= d_skip[5];
      d_zero[6]     <= d_zero[5];
      d_r[6]        <= d_r[5];
      d_exp[6]      <= d_exp[5];
      d_mant[6]     <= d_mant[5];
      d_scaled[6]   <= d_scaled[5];
      d_seed[6]     <= d_seed[5];
      d6_mt_high[0] <= d_mant[5][MANT_W-1:LOW_W] * d5_seed_high;
      d6_mt_high[1] <= d_mant[5][LOW_W-1:0] * d5_seed_high;
      d6_mt_mid[0]  <= d_mant[5][MANT_W-1:LOW_W] * d5_seed_mid;
      d6_mt_mid[1]  <= d_mant[5][LOW_W-1:0] * d5_seed_mid;
      d6_mt_low     <= d_mant[5] * d5_seed_low;
    end

    // Newton step, t3
    if (d_valid[6]) begin
      d_tag[7]    <= d_tag[6];
      d_skip[7]   <= d_skip[6];
      d_zero[7]   <= d_zero[6];
      d_r[7]      <= d_r[6];
      d_exp[7]    <= d_exp[6];
      d_mant[7]   <= d_mant[6];
      d_scaled[7] <= d_scaled[6];
      d_seed[7]   <= d_seed[6];
      d7_t3       <= newton_t3;
    end

    // Newton step, pieces of y0 t3
    if (d_valid[7]) begin
      d_tag[8]    <= d_tag[7];
      d_skip[8]   <= d_skip[7];
      d_zero[8]   <= d_zero[7];
      d_r[8]      <= d_r[7];
      d_exp[8]    <= d_exp[7];
      d_mant[8]   <= d_mant[7];
      d_scaled[8] <= d_scaled[7];
      d_seed[8]   <= d_seed[7];
      d8_y_high   <= d_seed[7] * d7_t3[T3_W-1:LOW_T3_W];
      d8_y_low    <= d_seed[7] * d7_t3[LOW_T3_W-1:0];
    end

    // Newton step, y1
    if (d_valid[8]) begin
      d_tag[9]    <= d_tag[8];
      d_skip[9]   <= d_skip[8];
      d_zero[9]   <= d_zero[8];
      d_r[9]      <= d_r[8];
      d_exp[9]    <= d_exp[8];
      d_mant[9]   <= d_mant[8];
      d_scaled[9] <= d_scaled[8];
      d_root[9]   <= newton_root;
    end

    // Coefficient and root product pieces
    if (d_valid[9]) begin
      d_tag[10]     <= d_tag[9];
      d_skip[10]    <= d_skip[9];
      d_zero[10]    <= d_zero[9];
      d_r[10]       <= d_r[9];
      d_exp[10]     <= d_exp[9];
      d_root[10]    <= d_root[9];
      d10_root_high <= d_mant[9] * d_root[9][ROOT_W-1:LOW_ROOT_W];
      d10_root_low  <= d_mant[9] * d_root[9][LOW_ROOT_W-1:0];
      for (int k = 0; k < 3; k++) begin
        d10_coef_high[k] <= d_scaled[9][k] * coef_part_t'({1'b0, d_root[9][ROOT_W-1:LOW_ROOT_W]});
        d10_coef_low[k]  <= d_scaled[9][k] * coef_part_t'({1'b0, d_root[9][LOW_ROOT_W-1:0]});
      end
    end

    // Coefficients and root product
    if (d_valid[10]) begin
      d_tag[11]  <= d_tag[10];
      d_skip[11] <= d_skip[10];
      d_zero[11] <= d_zero[10];
      d_r[11]    <= d_r[10];
      d_exp[11]  <= d_exp[10];
      d_root[11] <= d_root[10];
      d11_root_p <= (ROOT_P_W'(d10_root_high) << LOW_ROOT_W) + ROOT_P_W'(d10_root_low);
      for (int l = 0; l < LANES; l++) begin
        d11_c[l]  <= coef_c;
        d11_sr[l] <= coef_sr;
        d11_si[l] <= coef_si;
      end
    end

    // Root and reciprocal
    if (d_valid[11]) begin
      d_tag[12] <= d_tag[11];
      d12_rho   <= root_rho;
      d12_inv   <= root_inv;
    end

    // Diagonal state
    if (d_valid[12]) diag_state[d_tag[12].ctx] <= d12_rho;
  end

  assign diag_valid_o = d_valid[12];
  assign diag_tag_o   = d_tag[12];
  assign diag_r_o     = d12_rho;
  assign diag_inv_o   = d12_inv;

  // ==========================================================================
  // Lane cells
  // ==========================================================================

  // Lane state, one entry per slot and phase at slot * 3 + phase, or at
  // slot * 4 + phase for an eight-column matrix
  lane_t                      lane_state  [STATE_ENTRIES] [LANES] [2];
  logic     [STATE_IDX_W-1:0] read_entry;
  logic     [STATE_IDX_W-1:0] write_entry;

  // Input delay to meet the coefficients
  logic     [    X_DELAY-1:0] x_valid;
  logic     [            1:0] x_phase     [      X_DELAY];
  tag_t                       x_tag       [      X_DELAY];
  lane_t                      x_data      [      X_DELAY] [LANES] [2];

  // Products, sums, results
  logic                       l1_valid;
  logic     [            1:0] l1_phase;
  tag_t                       l1_tag;
  part_hi_t                   l1_high     [        LANES] [   12];
  part_lo_t                   l1_low      [        LANES] [   12];
  logic                       l2_valid;
  logic     [            1:0] l2_phase;
  tag_t                       l2_tag;
  sum_t                       l2_sum      [        LANES] [    4];
  logic                       l3_valid;
  logic     [            1:0] l3_phase;
  tag_t                       l3_tag;
  lane_t                      l3_state    [        LANES] [    2];
  lane_t                      l3_x        [        LANES] [    2];

  // State read one cycle ahead of the products
  lane_t                      read_state  [        LANES] [    2];
  logic     [ SLOT_IDX_W-1:0] read_ctx;
  assign read_ctx = x_tag[X_DELAY-2].ctx;
  assign read_entry = state_entry(x_tag[X_DELAY-2].wide, read_ctx, x_phase[X_DELAY-2]);
  assign write_entry = state_entry(l2_tag.wide, l2_tag.ctx, l2_phase);

  // Coefficient and lane operand of each product, in the order of the sums.
  // Each product is formed in two halves of its lane operand, which the sum
  // stage joins, so that the product stage holds half a multiply.
  cs_t   product_coef   [LANES][12];
  lane_t product_operand[LANES][12];

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      for (int k = 0; k < 12; k += 3) begin
        product_coef[l][k]   = d11_c[l];
        product_coef[l][k+1] = d11_sr[l];
        product_coef[l][k+2] = d11_si[l];
      end
      product_operand[l] = '{
          read_state[l][0],
          x_data[X_DELAY-1][l][0],
          x_data[X_DELAY-1][l][1],
          read_state[l][1],
          x_data[X_DELAY-1][l][1],
          x_data[X_DELAY-1][l][0],
          x_data[X_DELAY-1][l][0],
          read_state[l][0],
          read_state[l][1],
          x_data[X_DELAY-1][l][1],
          read_state[l][1],
          read_state[l][0]
      };
    end
  end

  // Products joined from their halves
  sum_t l1_product[LANES][12];

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      for (int k = 0; k < 12; k++) begin
        l1_product[l][k] = join_parts(l1_high[l][k], l1_low[l][k]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      x_valid  <= '0;
      l1_valid <= 1'b0;
      l2_valid <= 1'b0;
      l3_valid <= 1'b0;
    end else begin
      x_valid  <= {x_valid[X_DELAY-2:0], in_valid_i};
      l1_valid <= x_valid[X_DELAY-1];
      l2_valid <= l1_valid;
      l3_valid <= l2_valid;
    end
  end

  always_ff @(posedge clk) begin
    // Delay line
    if (in_valid_i) begin
      x_phase[0] <= in_phase_i;
      x_tag[0]   <= in_tag_i;
      for (int l = 0; l < LANES; l++) begin
        x_data[0][l][0] <= in_x_i[l][0];
        x_data[0][l][1] <= in_x_i[l][1];
      end
    end
    for (int d = 1; d < X_DELAY; d++) begin
      if (x_valid[d-1]) begin
        x_phase[d] <= x_phase[d-1];
        x_tag[d]   <= x_tag[d-1];
        x_data[d]  <= x_data[d-1];
      end
    end

    // State read, zero at the first row of a matrix
    if (x_valid[X_DELAY-2]) begin
      for (int l = 0; l < LANES; l++) begin
        if (x_tag[X_DELAY-2].row == '0) begin
          read_state[l][0] <= '0;
          read_state[l][1] <= '0;
        end else begin
          read_state[l][0] <= lane_state[read_entry][l][0];
          read_state[l][1] <= lane_state[read_entry][l][1];
        end
      end
    end

    // Products
    if (x_valid[X_DELAY-1]) begin
      l1_phase <= x_phase[X_DELAY-1];
      l1_tag   <= x_tag[X_DELAY-1];
      for (int l = 0; l < LANES; l++) begin
        for (int k = 0; k < 12; k++) begin
          l1_high[l][k] <= product_coef[l][k] * signed'(product_operand[l][k][LANE_W-1:LOW_W]);
          l1_low[l][k]  <= product_coef[l][k] * signed'({1'b0, product_operand[l][k][LOW_W-1:0]});
        end
      end
    end

    // Sums with the rounding term
    if (l1_valid) begin
      l2_phase <= l1_phase;
      l2_tag   <= l1_tag;
      for (int l = 0; l < LANES; l++) begin
        l2_sum[l][0] <= l1_product[l][0] + l1_product[l][1] + l1_product[l][2] + SUM_W'(32768);
        l2_sum[l][1] <= l1_product[l][3] + l1_product[l][4] - l1_product[l][5] + SUM_W'(32768);
        l2_sum[l][2] <= l1_product[l][6] - l1_product[l][7] + l1_product[l][8] + SUM_W'(32768);
        l2_sum[l][3] <= l1_product[l][9] - l1_product[l][10] - l1_product[l][11] + SUM_W'(32768);
      end
    end

    // Shift, saturate, mask the eliminated positions, update the state
    if (l2_valid) begin
      l3_phase <= l2_phase;
      l3_tag   <= l2_tag;
      for (int l = 0; l < LANES; l++) begin
        if (LANES * 32'(l2_phase) + 32'(l) <= ROW) begin
          l3_state[l][0]                <= '0;
          l3_state[l][1]                <= '0;
          l3_x[l][0]                    <= '0;
          l3_x[l][1]                    <= '0;
          lane_state[write_entry][l][0] <= '0;
          lane_state[write_entry][l][1] <= '0;
        end else begin
          l3_state[l][0]                <= sat_lane(l2_sum[l][0]);
          l3_state[l][1]                <= sat_lane(l2_sum[l][1]);
          l3_x[l][0]                    <= sat_lane(l2_sum[l][2]);
          l3_x[l][1]                    <= sat_lane(l2_sum[l][3]);
          lane_state[write_entry][l][0] <= sat_lane(l2_sum[l][0]);
          lane_state[write_entry][l][1] <= sat_lane(l2_sum[l][1]);
        end
      end
    end
  end

  assign out_valid_o = l3_valid;
  assign out_phase_o = l3_phase;
  assign out_tag_o   = l3_tag;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      out_x_o[l][0]     = l3_x[l][0];
      out_x_o[l][1]     = l3_x[l][1];
      out_state_o[l][0] = l3_state[l][0];
      out_state_o[l][1] = l3_state[l][1];
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_phase_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   in_valid_i && (in_phase_i == 2'd0) |=>
                   in_valid_i && (in_phase_i == 2'd1) ##1 in_valid_i && (in_phase_i == 2'd2));
  a_wide_phase_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   in_valid_i && in_tag_i.wide && (in_phase_i == 2'd2) |=>
                   in_valid_i && (in_phase_i == 2'd3));
  a_diag_row_used :
  assert property (@(posedge clk) disable iff (!rst_n)
                   in_valid_i && (ROW >= LANES) |-> in_tag_i.wide);
  a_phase_start :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid_i && (in_phase_i != 2'd0) |-> $past(
      in_valid_i
  ));
  a_slot_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   in_valid_i |-> 32'(in_tag_i.ctx) < NUM_SLOTS);
  a_mantissa_normal :
  assert property (@(posedge clk) disable iff (!rst_n)
                   d_valid[3] && !d_zero[3] |-> d_mant[3][MANT_W-1:MANT_W-2] != 2'b00);
  a_newton_positive :
  assert property (@(posedge clk) disable iff (!rst_n) d_valid[7] |-> !d7_t3[T3_W-1]);
`endif

endmodule
