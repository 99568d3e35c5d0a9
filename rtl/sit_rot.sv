// ============================================================================
// sit_rot.sv : Q^H y rotation, one vector per four cycles
// ============================================================================

module sit_rot
  import sit_pkg::*;
#(
    parameter type req_t = sit_vec_req_t,
    parameter type rsp_t = sit_rvec_t
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  req_valid_i,
    output logic                  req_ready_o,
    input  req_t                  req_i,
    output logic                  qh_rd_en_o,
    output logic                  qh_rd_bank_o,
    output logic [      SC_W-1:0] qh_rd_sc_o,
    output logic [ROW_PAIR_W-1:0] qh_rd_row_o,
    input  logic [2*S_DATA_W-1:0] qh_rd_data_i,
    input  logic                  qh_rd_sc_valid_i,
    output logic                  rsp_valid_o,
    input  logic                  rsp_ready_i,
    output rsp_t                  rsp_o
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned TAG_W = $bits(sit_tag_t);
  localparam int unsigned RSP_W = $bits(rsp_t);
  localparam int unsigned PROD_W = 2 * SAMPLE_W;
  localparam int unsigned PART_W = PROD_W + 1;
  localparam int unsigned SUM4_W = PART_W + 1;
  localparam int unsigned SUM2_W = PART_W + 2;
  localparam int unsigned SUM_W = PART_W + 3;
  localparam int unsigned SHIFT = QH_FRAC + IN_FRAC - Z_FRAC;
  localparam int unsigned ROUNDED_W = SUM_W - SHIFT + 1;
  localparam int unsigned LANES = 2;
  localparam int unsigned PAIRS = STREAMS / LANES;
  localparam int unsigned PAIR_W = $clog2(PAIRS);
  localparam int unsigned PAIR_LAST = PAIRS - 1;

  typedef logic signed [SAMPLE_W-1:0] sample_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [PART_W-1:0] part_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [Z_W-1:0] z_t;
  typedef logic [ANTENNAS-1:0][1:0][SAMPLE_W-1:0] samples_t;
  typedef logic [LANES-1:0][1:0][Z_W-1:0] pair_result_t;

  // Fields of an accepted vector that the reads need
  typedef struct packed {
    samples_t        y;
    logic            bank;
    logic [SC_W-1:0] subcarrier;
    logic            bad;
  } issue_t;

  localparam int unsigned WIDE_W = ((ROUNDED_W > Z_W) ? ROUNDED_W : Z_W) + 1;
  localparam logic signed [SUM_W:0] BIAS_POS = (SUM_W + 1)'(1 << (SHIFT - 1));
  localparam logic signed [SUM_W:0] BIAS_NEG = (SUM_W + 1)'((1 << (SHIFT - 1)) - 1);

  // Round half away from zero, then saturate to the Z format
  function automatic z_t round_sat(input sum_t value);
    logic signed [     SUM_W:0] biased;
    logic signed [  WIDE_W-1:0] rounded;
    logic        [WIDE_W-Z_W:0] upper;
    biased  = (SUM_W + 1)'(value) + (value[SUM_W-1] ? BIAS_NEG : BIAS_POS);
    rounded = WIDE_W'(biased >>> SHIFT);
    upper   = rounded[WIDE_W-1:Z_W-1];

    // In range when every bit above the Z sign bit repeats it
    if ((upper == '0) || (upper == '1)) return z_t'(rounded);
    return rounded[WIDE_W-1] ? {1'b1, {(Z_W - 1) {1'b0}}} : {1'b0, {(Z_W - 1) {1'b1}}};
  endfunction

  // ==========================================================================
  // Issue stage
  // ==========================================================================

  logic                 vec_valid;
  issue_t               vec;
  logic   [ PAIR_W-1:0] vec_pair;
  logic                 take;
  logic                 push;
  logic   [COUNT_W-1:0] in_flight;
  logic   [COUNT_W-1:0] out_count;

  assign req_ready_o = (!vec_valid || (vec_pair == PAIR_W'(PAIR_LAST)))
      && ((in_flight + out_count) < COUNT_W'(OUT_DEPTH));
  assign take = req_valid_i && req_ready_o;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vec_valid <= 1'b0;
      vec_pair  <= '0;
    end else begin
      if (take) begin
        vec_valid <= 1'b1;
        vec_pair  <= '0;
      end else if (vec_valid) begin
        vec_valid <= (vec_pair != PAIR_W'(PAIR_LAST));
        vec_pair  <= vec_pair + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take)
      vec <= '{
          y: req_i.y,
          bank: req_i.tag.bank,
          subcarrier: req_i.tag.vec_idx,
          bad: req_i.tag.chan_bad
      };
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight <= '0;
    end else begin
      case ({
        take, push
      })
        2'b10:   in_flight <= in_flight + 1'b1;
        2'b01:   in_flight <= in_flight - 1'b1;
        default: in_flight <= in_flight;
      endcase
    end
  end

  assign qh_rd_en_o   = vec_valid && !vec.bad;
  assign qh_rd_bank_o = vec.bank;
  assign qh_rd_sc_o   = vec.subcarrier;
  assign qh_rd_row_o  = vec_pair;

  // ==========================================================================
  // Read data stages
  // ==========================================================================

  logic                  read_valid;
  logic     [PAIR_W-1:0] read_pair;
  logic                  read_bad;
  samples_t              read_y;
  logic                  row_zero;
  logic                  vec_invalid;

  logic                  data_valid;
  logic     [PAIR_W-1:0] data_pair;
  logic                  data_zero;
  samples_t [ LANES-1:0] data_y;
  samples_t [ LANES-1:0] data_q;

  assign row_zero = read_bad || ((read_pair == '0) ? !qh_rd_sc_valid_i : vec_invalid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid  <= 1'b0;
      data_valid  <= 1'b0;
      vec_invalid <= 1'b0;
    end else begin
      read_valid <= vec_valid;
      data_valid <= read_valid;
      if (read_valid && (read_pair == '0)) vec_invalid <= !read_bad && !qh_rd_sc_valid_i;
    end
  end

  // One copy of the samples per lane, to halve the load on each register
  always_ff @(posedge clk) begin
    read_pair <= vec_pair;
    read_bad  <= vec.bad;
    read_y    <= vec.y;
    data_pair <= read_pair;
    data_zero <= row_zero;
    data_y    <= {LANES{read_y}};
    data_q    <= qh_rd_data_i;
  end

  // ==========================================================================
  // Multiply and sum
  // ==========================================================================

  logic                                  product_valid;
  logic         [PAIR_W-1:0]             product_pair;
  logic                                  product_zero;
  logic                                  part_valid;
  logic         [PAIR_W-1:0]             part_pair;
  logic                                  part_zero;
  logic         [       2:0]             tree_valid;
  logic         [       2:0][PAIR_W-1:0] tree_pair;
  logic         [       2:0]             tree_zero;
  pair_result_t                          row_result;
  logic                                  row_is_zero;

  // Lane 0 takes the even row of the pair, lane 1 the odd row
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic [ANTENNAS-1:0][      3:0][PROD_W-1:0] product;
    logic [ANTENNAS-1:0][      1:0][PART_W-1:0] part;
    logic [         3:0][      1:0][SUM4_W-1:0] sum4;
    logic [         1:0][      1:0][SUM2_W-1:0] sum2;
    logic [         1:0][SUM_W-1:0]             sum1;

    // Four real products per entry
    always_ff @(posedge clk) begin
      for (int ant = 0; ant < ANTENNAS; ant++) begin
        product[ant][0] <= sample_t'(data_q[lane][ant][0]) * sample_t'(data_y[lane][ant][0]);
        product[ant][1] <= sample_t'(data_q[lane][ant][1]) * sample_t'(data_y[lane][ant][1]);
        product[ant][2] <= sample_t'(data_q[lane][ant][0]) * sample_t'(data_y[lane][ant][1]);
        product[ant][3] <= sample_t'(data_q[lane][ant][1]) * sample_t'(data_y[lane][ant][0]);
      end
    end

    // Real and imaginary parts
    always_ff @(posedge clk) begin
      for (int ant = 0; ant < ANTENNAS; ant++) begin
        part[ant][0] <= part_t'(prod_t'(product[ant][0])) - part_t'(prod_t'(product[ant][1]));
        part[ant][1] <= part_t'(prod_t'(product[ant][2])) + part_t'(prod_t'(product[ant][3]));
      end
    end

    // Adder tree, one level per stage
    always_ff @(posedge clk) begin
      for (int pair = 0; pair < 4; pair++) begin
        for (int axis = 0; axis < 2; axis++) begin
          sum4[pair][axis] <= SUM4_W'($signed(part[2*pair][axis])) +
              SUM4_W'($signed(part[2*pair+1][axis]));
        end
      end
      for (int pair = 0; pair < 2; pair++) begin
        for (int axis = 0; axis < 2; axis++) begin
          sum2[pair][axis] <= SUM2_W'($signed(sum4[2*pair][axis])) +
              SUM2_W'($signed(sum4[2*pair+1][axis]));
        end
      end
      for (int axis = 0; axis < 2; axis++) begin
        sum1[axis] <= SUM_W'($signed(sum2[0][axis])) + SUM_W'($signed(sum2[1][axis]));
      end
    end

    for (genvar axis = 0; axis < 2; axis++) begin : g_round
      assign row_result[lane][axis] = row_is_zero ? '0 : round_sat(sum_t'(sum1[axis]));
    end
  end

  // Pair index and zero flag beside the data
  always_ff @(posedge clk) begin
    product_pair <= data_pair;
    product_zero <= data_zero;
    part_pair    <= product_pair;
    part_zero    <= product_zero;
    tree_pair    <= {tree_pair[1:0], part_pair};
    tree_zero    <= {tree_zero[1:0], part_zero};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      product_valid <= 1'b0;
      part_valid    <= 1'b0;
      tree_valid    <= '0;
    end else begin
      product_valid <= data_valid;
      part_valid    <= product_valid;
      tree_valid    <= {tree_valid[1:0], part_valid};
    end
  end

  // ==========================================================================
  // Rounding and collection
  // ==========================================================================

  pair_result_t [  PAIRS-2:0] collected;
  logic                       collected_bad;
  logic                       row_valid;
  logic         [ PAIR_W-1:0] pair_index;
  sit_tag_t                   out_tag;
  logic                       tag_valid;
  rsp_t                       result;
  logic                       tag_room;
  logic                       out_room;
  logic         [COUNT_W-1:0] tag_count;
  logic         [  RSP_W-1:0] out_data;

  assign row_valid   = tree_valid[2];
  assign pair_index  = tree_pair[2];
  assign row_is_zero = tree_zero[2];
  assign push        = row_valid && (pair_index == PAIR_W'(PAIR_LAST));

  // Pairs 0 to 2 wait for pair 3, and pair 0 sets the channel flag
  always_ff @(posedge clk) begin
    if (row_valid && (pair_index != PAIR_W'(PAIR_LAST))) collected[pair_index] <= row_result;
    if (row_valid && (pair_index == '0)) collected_bad <= row_is_zero;
  end

  always_comb begin
    result = '0;
    for (int pair = 0; pair < PAIRS - 1; pair++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        result.ytilde[LANES*pair+lane] = collected[pair][lane];
      end
    end
    for (int lane = 0; lane < LANES; lane++) begin
      result.ytilde[LANES*PAIR_LAST+lane] = row_result[lane];
    end
    result.tag          = out_tag;
    result.tag.chan_bad = out_tag.chan_bad || collected_bad;
  end

  sit_fifo #(
      .WIDTH(TAG_W),
      .DEPTH(OUT_DEPTH)
  ) u_tag_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (take),
      .in_ready (tag_room),
      .in_data  (req_i.tag),
      .out_valid(tag_valid),
      .out_ready(push),
      .out_data (out_tag),
      .count    (tag_count)
  );

  // The head leaves a flop because the dispatch unit writes it straight
  // into its queue macros.
  sit_fifo #(
      .WIDTH          (RSP_W),
      .DEPTH          (OUT_DEPTH),
      .REGISTERED_HEAD(1'b1)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push),
      .in_ready (out_room),
      .in_data  (result),
      .out_valid(rsp_valid_o),
      .out_ready(rsp_ready_i),
      .out_data (out_data),
      .count    (out_count)
  );

  assign rsp_o = rsp_t'(out_data);

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   req_valid_i && !req_ready_o |=> req_valid_i && $stable(
      req_i
  ));
  a_rsp_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rsp_valid_o && !rsp_ready_i |=> rsp_valid_o && $stable(
      rsp_o
  ));
  a_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (in_flight + out_count) <= COUNT_W'(OUT_DEPTH));
  a_tag_room :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> tag_room);
  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> out_room);
  a_tags_match :
  assert property (@(posedge clk) disable iff (!rst_n) tag_count == in_flight);
  a_push_has_tag :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> tag_valid);
  a_interval :
  assert property (@(posedge clk) disable iff (!rst_n) take |=> !take [* 3]);
  a_no_read_for_bad :
  assert property (@(posedge clk) disable iff (!rst_n) vec_valid && vec.bad |-> !qh_rd_en_o);
`endif

endmodule
