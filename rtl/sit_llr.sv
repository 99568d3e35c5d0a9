// ============================================================================
// sit_llr.sv : Oldest-slot result arbiter and LLR pipeline
// ============================================================================

module sit_llr
  import sit_pkg::*;
#(
    parameter sit_cfg_t CFG   = SIT_CFG_DEFAULT,
    parameter type      res_t = sit_result_t,
    parameter type      out_t = sit_llr_beat_t
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  sit_desc_full_t [                            1:0] applied_desc_i,
    input  logic           [CFG.NUM_ENGINES+CFG.NUM_LANES:0] res_valid_i,
    output logic           [CFG.NUM_ENGINES+CFG.NUM_LANES:0] res_ready_o,
    input  res_t           [CFG.NUM_ENGINES+CFG.NUM_LANES:0] res_i,
    input  logic                                             next_valid_i,
    input  logic           [                     SLOT_W-1:0] next_slot_i,
    output logic                                             out_valid_o,
    input  logic                                             out_ready_i,
    output out_t                                             out_o,
    output sit_events_t                                      events_o
);

  // Engines, then the K-best lanes, then the erasure port
  localparam int unsigned PORTS = CFG.NUM_ENGINES + CFG.NUM_LANES + 1;
  localparam int unsigned ERASURE_PORT = PORTS - 1;
  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned CREDIT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned OUT_W = $bits(out_t);
  localparam int unsigned LANE_W = BITS_PER_STR * LLR_W;
  localparam int unsigned WIDE_LANE_W = BITS_PER_STR_WIDE * LLR_W;
  localparam int unsigned HALVES = 2;
  localparam int unsigned HALF_BITS = BITS_PER_STR / HALVES;

  // Metric difference times multiplier, split into 16-bit slices
  localparam int unsigned ROUND_POS = PED_FRAC + MULT_FRAC;
  localparam int unsigned SUM_W = ROUND_POS + CLIP_W;
  localparam int unsigned DELTA_W = SUM_W;
  localparam int unsigned HALF_W = PED_W / 2;
  localparam int unsigned SLICE_W = 16;
  localparam int unsigned PRODUCT_W = 2 * SLICE_W;
  localparam int unsigned MID_W = SUM_W - SLICE_W;
  localparam int unsigned HIGH_W = SUM_W - 2 * SLICE_W;
  localparam logic [SUM_W-1:0] ROUND_HALF = SUM_W'(1) << (ROUND_POS - 1);

  typedef logic [1:0] beat_t;
  typedef logic [PERM_W-1:0] stream_t;

  // ==========================================================================
  // Arbitration
  // ==========================================================================

  logic [   PORTS-1:0]            offer;
  logic [   PORTS-1:0]            offer_q;
  logic [   PORTS-1:0][PORTS-1:0] precede;
  logic [   PORTS-1:0][PORTS-1:0] precede_q;
  logic [   PORTS-1:0]            winner;
  logic [   PORTS-1:0]            grant_q;
  logic                           busy_q;
  logic [         1:0]            beat_count_q;
  logic [   PORTS-1:0]            taken_port;
  logic                           taken;
  logic                           last_taken;
  logic                           grant;
  logic [CREDIT_W-1:0]            credits_q;
  logic                           credit_free;
  logic                           out_pop;

  typedef logic [SLOT_W-1:0] slot_t;

  slot_t [PORTS-1:0] offer_slot;

  // While an erasure transfers, the erasure port offers the erasure waiting
  // behind it, which the scheduler places on the port in the cycle of the
  // last beat. Without this the port could offer only one result in six cycles.
  always_comb begin
    for (int unsigned i = 0; i < PORTS; i++) begin
      offer[i]      = res_valid_i[i] && (res_i[i].beat == 2'd0);
      offer_slot[i] = res_i[i].head.tag.slot;
    end
    if (res_valid_i[ERASURE_PORT] && (res_i[ERASURE_PORT].beat != 2'd0) && next_valid_i) begin
      offer[ERASURE_PORT]      = 1'b1;
      offer_slot[ERASURE_PORT] = next_slot_i;
    end
  end

  // Pairwise slot order, ties to the lower port
  always_comb begin
    precede = '0;
    for (int unsigned i = 0; i < PORTS; i++) begin
      precede[i][i] = 1'b1;
      for (int unsigned j = i + 1; j < PORTS; j++) begin
        logic [SLOT_W-1:0] difference;
        difference    = offer_slot[i] - offer_slot[j];
        precede[i][j] = (difference == '0) || difference[SLOT_W-1];
        precede[j][i] = !precede[i][j];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_q   <= '0;
      precede_q <= '0;
    end else begin
      offer_q   <= offer;
      precede_q <= precede;
    end
  end

  // Candidate that precedes every other candidate
  always_comb begin
    for (int unsigned i = 0; i < PORTS; i++) begin
      winner[i] = offer_q[i] && (&(precede_q[i] | ~offer_q));
    end
  end

  assign credit_free = (credits_q != '0);
  assign taken_port  = res_valid_i & res_ready_o;
  assign taken       = |taken_port;
  assign last_taken  = taken && (beat_count_q == 2'd3);
  assign grant       = (!busy_q || last_taken) && credit_free && (|winner);
  assign res_ready_o = busy_q ? grant_q : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q       <= 1'b0;
      grant_q      <= '0;
      beat_count_q <= '0;
    end else begin
      if (grant) begin
        busy_q       <= 1'b1;
        grant_q      <= winner;
        beat_count_q <= '0;
      end else if (last_taken) begin
        busy_q       <= 1'b0;
        grant_q      <= '0;
        beat_count_q <= '0;
      end else if (taken) begin
        beat_count_q <= beat_count_q + 2'd1;
      end
    end
  end

  // Output queue places, held from grant to hand-over
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credits_q <= CREDIT_W'(QUEUE_DEPTH);
    end else begin
      case ({
        grant, out_pop
      })
        2'b10:   credits_q <= credits_q - 1'b1;
        2'b01:   credits_q <= credits_q + 1'b1;
        default: credits_q <= credits_q;
      endcase
    end
  end

  // ==========================================================================
  // Stage 0: beat register
  // ==========================================================================

  typedef struct packed {
    sit_tag_t                        tag;
    logic [STREAMS-1:0][PERM_W-1:0]  perm;
    logic [LEVELS-1:0][PT_IDX_W-1:0] ml_idx;
    logic [PED_W-1:0]                lambda_ml;
    logic                            erasure;
    logic                            no_leaf;
    logic                            deadline_stop;
    logic                            budget_stop;
  } head_t;

  // Input stream whose lane a half of the beat fills. Up to four streams
  // both halves carry the beat's one sorted stream.
  typedef struct packed {
    stream_t    target;
    logic       write;
    logic [2:0] bits_i;
    logic [2:0] bits_q;
  } half_ctrl_t;

  typedef struct packed {
    beat_t                   beat;
    logic                    wide;
    half_ctrl_t [HALVES-1:0] half;
  } lane_ctrl_t;

  // passes, chan_bad and late are not used here
  // verilator lint_off UNUSEDSIGNAL
  res_t                                taken_beat;
  // verilator lint_on UNUSEDSIGNAL
  head_t                               head_q;
  logic  [BITS_PER_STR-1:0][PED_W-1:0] cbar0_q;
  logic                                valid0_q;
  beat_t                               stream0_q;

  always_comb begin
    taken_beat = '0;
    for (int unsigned i = 0; i < PORTS; i++) begin
      if (grant_q[i]) taken_beat = res_t'(taken_beat | res_i[i]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid0_q  <= 1'b0;
      stream0_q <= '0;
    end else begin
      valid0_q  <= taken;
      stream0_q <= beat_count_q;
    end
  end

  // The head repeats on every beat, so only beat 0 loads it
  always_ff @(posedge clk) begin
    if (taken && (beat_count_q == 2'd0)) begin
      head_q.tag           <= taken_beat.head.tag;
      head_q.perm          <= taken_beat.head.perm;
      head_q.ml_idx        <= taken_beat.head.ml_idx;
      head_q.lambda_ml     <= taken_beat.head.lambda_ml;
      head_q.erasure       <= taken_beat.head.erasure;
      head_q.no_leaf       <= taken_beat.head.no_leaf;
      head_q.deadline_stop <= taken_beat.head.deadline_stop;
      head_q.budget_stop   <= taken_beat.head.budget_stop;
    end
  end

  always_ff @(posedge clk) begin
    if (taken) cbar0_q <= taken_beat.cbar;
  end

  // ==========================================================================
  // Stage 1: input stream, point indices, bits per axis, metric differences
  // ==========================================================================

  sit_desc_full_t                                  desc1;
  logic                                            wide1;
  logic           [      HALVES-1:0][  PERM_W-1:0] sorted1;
  stream_t        [      HALVES-1:0]               target1;
  logic           [      HALVES-1:0]               repeated1;
  logic           [      HALVES-1:0]               write1;
  sit_mod_e       [      HALVES-1:0]               modulation1;
  logic           [      HALVES-1:0][  MULT_W-1:0] mult1;
  logic           [      HALVES-1:0][   PED_W-1:0] radius1;
  logic                                            keep1;
  logic           [BITS_PER_STR-1:0][    HALF_W:0] low1;
  logic           [BITS_PER_STR-1:0][    HALF_W:0] high1;
  logic           [BITS_PER_STR-1:0][    HALF_W:0] high_borrow1;

  logic                                            valid1_q;
  lane_ctrl_t                                      ctrl1_q;
  logic                                            desc_slot1_q;
  logic           [      HALVES-1:0][PT_IDX_W-1:0] index_i1_q;
  logic           [      HALVES-1:0][PT_IDX_W-1:0] index_q1_q;
  logic           [      HALVES-1:0][  MULT_W-1:0] mult1_q;
  logic           [BITS_PER_STR-1:0][    HALF_W:0] low1_q;
  logic           [BITS_PER_STR-1:0][    HALF_W:0] high1_q;
  logic           [BITS_PER_STR-1:0][    HALF_W:0] high_borrow1_q;
  logic           [      HALVES-1:0][   PED_W-1:0] radius1_q;
  logic                                            keep1_q;
  logic           [      CLIP_W-1:0]               clip1_q;

  assign desc1 = applied_desc_i[head_q.tag.desc_slot];
  assign wide1 = desc1.desc.n_streams > STREAM_W'(NARROW_STREAMS);

  // Sorted streams of the beat: one up to four streams, two beyond
  always_comb begin
    for (int unsigned h = 0; h < HALVES; h++) begin
      sorted1[h]     = wide1 ? {stream0_q, 1'(h)} : PERM_W'(stream0_q);
      target1[h]     = head_q.perm[sorted1[h]];
      modulation1[h] = desc1.desc.modulation[target1[h]];
      mult1[h]       = desc1.derived.llr_mult[target1[h]];
      radius1[h]     = desc1.derived.clip_metric[target1[h]];
    end
  end

  // A stopped search keeps its metrics only in the keep mode
  assign keep1 = desc1.desc.soft_en &&
                 (desc1.desc.early_keep || !(head_q.deadline_stop || head_q.budget_stop));

  // The lowest sorted stream of an input stream fills its lane
  always_comb begin
    for (int unsigned h = 0; h < HALVES; h++) begin
      repeated1[h] = 1'b0;
      for (int unsigned p = 0; p < STREAMS - 1; p++) begin
        if ((PERM_W'(p) < sorted1[h]) && (head_q.perm[p] == target1[h])) repeated1[h] = 1'b1;
      end
      write1[h] = !head_q.erasure && !head_q.no_leaf && !repeated1[h] &&
                  (STREAM_W'(sorted1[h]) < desc1.desc.n_streams) &&
                  (STREAM_W'(target1[h]) < desc1.desc.n_streams);
    end
  end

  // The metric difference is split into two halves, each formed with and
  // without the borrow of the lower half, so that no 40-bit carry chain sits
  // behind the wide fan-out of lambda. Stage 2 selects the upper half.
  always_comb begin
    for (int unsigned entry = 0; entry < BITS_PER_STR; entry++) begin
      logic [HALF_W-1:0] cbar_low;
      logic [HALF_W-1:0] cbar_high;
      logic [HALF_W-1:0] lambda_low;
      logic [HALF_W-1:0] lambda_high;
      {cbar_high, cbar_low}     = cbar0_q[entry];
      {lambda_high, lambda_low} = head_q.lambda_ml;
      low1[entry]               = {1'b0, cbar_low} - {1'b0, lambda_low};
      high1[entry]              = {1'b0, cbar_high} - {1'b0, lambda_high};
      high_borrow1[entry]       = {1'b0, cbar_high} + {1'b1, ~lambda_high};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid1_q <= 1'b0;
    end else begin
      valid1_q <= valid0_q;
    end
  end

  always_ff @(posedge clk) begin
    if (valid0_q) begin
      ctrl1_q.beat <= stream0_q;
      ctrl1_q.wide <= wide1;
      for (int unsigned h = 0; h < HALVES; h++) begin
        ctrl1_q.half[h].target <= target1[h];
        ctrl1_q.half[h].write  <= write1[h];
        ctrl1_q.half[h].bits_i <= pam_bits_i(modulation1[h]);
        ctrl1_q.half[h].bits_q <= pam_bits_q(modulation1[h]);
        index_i1_q[h]          <= head_q.ml_idx[2*sorted1[h]+1];
        index_q1_q[h]          <= head_q.ml_idx[2*sorted1[h]];
      end
      desc_slot1_q   <= head_q.tag.desc_slot;
      mult1_q        <= mult1;
      low1_q         <= low1;
      high1_q        <= high1;
      high_borrow1_q <= high_borrow1;
      radius1_q      <= radius1;
      keep1_q        <= keep1;
      clip1_q        <= desc1.desc.llr_clip;
    end
  end

  // Beat flags, taken with the last stream and read at its push four cycles
  // later. The next result's last stream is taken no earlier than that push.
  sit_tag_t tag_q;
  logic     erasure_q;
  logic     early_stop_q;

  always_ff @(posedge clk) begin
    if (valid0_q && (stream0_q == 2'd3)) begin
      tag_q        <= head_q.tag;
      erasure_q    <= head_q.erasure || head_q.no_leaf;
      early_stop_q <= head_q.deadline_stop || head_q.budget_stop;
    end
  end

  // ==========================================================================
  // Stage 2: label look-up, partial products
  // ==========================================================================

  function automatic logic [MAX_PAM_BITS-1:0] label_of(input logic [LABEL_BITS-1:0] labels,
                                                       input logic [2:0] bits,
                                                       input logic [PT_IDX_W-1:0] index);
    logic [MAX_PAM_BITS-1:0] label;
    label = '0;
    for (int unsigned width = 1; width <= MAX_PAM_BITS; width++) begin
      for (int unsigned point = 0; point < (1 << width); point++) begin
        if ((bits == 3'(width)) &&
            ((index & PT_IDX_W'((1 << width) - 1)) == PT_IDX_W'(point))) begin
          for (int unsigned position = 0; position < width; position++) begin
            label[position] = labels[label_offset(3'(width))+width*point+position];
          end
        end
      end
    end
    return label;
  endfunction

  // Up to four streams entries 0 to 5 are the I-axis bits and 6 to 11 the
  // Q-axis bits of the beat's stream. Beyond four, each half of six entries
  // holds three I-axis and three Q-axis bits of its own stream.
  function automatic logic entry_is_q(input logic wide, input int unsigned entry);
    return wide ? ((entry % HALF_BITS) >= BITS_PER_STR_WIDE / 2) : (entry >= MAX_PAM_BITS);
  endfunction

  function automatic logic [2:0] entry_bit(input logic wide, input int unsigned entry);
    return wide ? 3'(entry % (BITS_PER_STR_WIDE / 2)) : 3'(entry % MAX_PAM_BITS);
  endfunction

  logic       [  LABEL_BITS-1:0]                   table_i2;
  logic       [  LABEL_BITS-1:0]                   table_q2;
  logic       [      HALVES-1:0][MAX_PAM_BITS-1:0] label_i2;
  logic       [      HALVES-1:0][MAX_PAM_BITS-1:0] label_q2;
  logic       [BITS_PER_STR-1:0]                   label2;
  logic       [BITS_PER_STR-1:0]                   used2;
  logic       [BITS_PER_STR-1:0][      MULT_W-1:0] entry_mult2;
  logic       [BITS_PER_STR-1:0][       PED_W-1:0] entry_radius2;
  logic       [BITS_PER_STR-1:0][   PRODUCT_W-1:0] low2;
  logic       [BITS_PER_STR-1:0][       MID_W-1:0] cross_a2;
  logic       [BITS_PER_STR-1:0][       MID_W-1:0] cross_b2;
  logic       [BITS_PER_STR-1:0][      HIGH_W-1:0] high2;

  logic                                            valid2_q;
  lane_ctrl_t                                      ctrl2_q;
  logic       [BITS_PER_STR-1:0]                   label2_q;
  logic       [BITS_PER_STR-1:0]                   used2_q;
  logic       [BITS_PER_STR-1:0][   PRODUCT_W-1:0] low2_q;
  logic       [BITS_PER_STR-1:0][       MID_W-1:0] cross_a2_q;
  logic       [BITS_PER_STR-1:0][       MID_W-1:0] cross_b2_q;
  logic       [BITS_PER_STR-1:0][      HIGH_W-1:0] high2_q;
  logic       [BITS_PER_STR-1:0]                   clipped2;
  logic       [BITS_PER_STR-1:0][     DELTA_W-1:0] delta2;
  logic       [BITS_PER_STR-1:0]                   beyond2;
  logic       [BITS_PER_STR-1:0]                   below2;
  logic       [BITS_PER_STR-1:0]                   clipped2_q;
  logic                                            keep2_q;
  logic       [      CLIP_W-1:0]                   clip2_q;

  assign table_i2 = applied_desc_i[desc_slot1_q].desc.label_i;
  assign table_q2 = applied_desc_i[desc_slot1_q].desc.label_q;

  always_comb begin
    for (int unsigned h = 0; h < HALVES; h++) begin
      label_i2[h] = label_of(table_i2, ctrl1_q.half[h].bits_i, index_i1_q[h]);
      label_q2[h] = label_of(table_q2, ctrl1_q.half[h].bits_q, index_q1_q[h]);
    end
  end

  always_comb begin
    for (int unsigned entry = 0; entry < BITS_PER_STR; entry++) begin
      logic       write;
      logic [2:0] bits;
      logic       is_q;
      logic [2:0] position;
      is_q = entry_is_q(ctrl1_q.wide, entry);
      position = entry_bit(ctrl1_q.wide, entry);
      write = ctrl1_q.half[entry/HALF_BITS].write;
      bits = is_q ? ctrl1_q.half[entry/HALF_BITS].bits_q : ctrl1_q.half[entry/HALF_BITS].bits_i;
      used2[entry] = write && (position < bits);
      label2[entry]        = is_q ? label_q2[entry/HALF_BITS][position] :
                                    label_i2[entry/HALF_BITS][position];
      entry_mult2[entry] = mult1_q[entry/HALF_BITS];
      entry_radius2[entry] = radius1_q[entry/HALF_BITS];
    end
  end

  // Metric difference and clip decision beside the products. A bit at or
  // beyond the clip radius gets the clip, because the radius is rounded up.
  // The others have a product below 2^(32 + CLIP_W), so delta and the
  // product sum are kept to that width, and a difference that does not fit
  // it lies beyond every radius of a nonzero multiplier. A zero multiplier
  // has an all-ones radius but must give a magnitude of one.
  always_comb begin
    for (int unsigned entry = 0; entry < BITS_PER_STR; entry++) begin
      logic [ HALF_W:0] high;
      logic [PED_W-1:0] difference;
      high = low1_q[entry][HALF_W] ? high_borrow1_q[entry] : high1_q[entry];
      difference = {high[HALF_W-1:0], low1_q[entry][HALF_W-1:0]};
      below2[entry] = high[HALF_W];
      beyond2[entry] = !below2[entry] && (difference[PED_W-1:DELTA_W] != '0);
      delta2[entry] = below2[entry] ? '0 : DELTA_W'(difference);
      clipped2[entry] = !below2[entry] && (entry_mult2[entry] != '0) &&
                        (beyond2[entry] || (PED_W'(delta2[entry]) >= entry_radius2[entry]));
    end
  end

  // Slices of 16 bits, each product only to the bits the sum keeps
  always_comb begin
    for (int unsigned entry = 0; entry < BITS_PER_STR; entry++) begin
      logic [SLICE_W-1:0] delta_low;
      logic [SLICE_W-1:0] delta_mid;
      logic [ HIGH_W-1:0] delta_top;
      logic [SLICE_W-1:0] mult_low;
      logic [SLICE_W-1:0] mult_high;
      delta_low = delta2[entry][SLICE_W-1:0];
      delta_mid = delta2[entry][2*SLICE_W-1:SLICE_W];
      delta_top = delta2[entry][DELTA_W-1:2*SLICE_W];
      mult_low = entry_mult2[entry][SLICE_W-1:0];
      mult_high = entry_mult2[entry][2*SLICE_W-1:SLICE_W];
      low2[entry] = PRODUCT_W'(delta_low) * PRODUCT_W'(mult_low);
      cross_a2[entry] = MID_W'(PRODUCT_W'(delta_mid) * PRODUCT_W'(mult_low));
      cross_b2[entry] = MID_W'(PRODUCT_W'(delta_low) * PRODUCT_W'(mult_high));
      high2[entry]    = HIGH_W'(delta_mid[HIGH_W-1:0] * mult_high[HIGH_W-1:0]) +
                        HIGH_W'(delta_top * mult_low[HIGH_W-1:0]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid2_q <= 1'b0;
    end else begin
      valid2_q <= valid1_q;
    end
  end

  always_ff @(posedge clk) begin
    if (valid1_q) begin
      ctrl2_q    <= ctrl1_q;
      label2_q   <= label2;
      used2_q    <= used2;
      low2_q     <= low2;
      cross_a2_q <= cross_a2;
      cross_b2_q <= cross_b2;
      high2_q    <= high2;
      clipped2_q <= clipped2;
      keep2_q    <= keep1_q;
      clip2_q    <= clip1_q;
    end
  end

  // ==========================================================================
  // Stage 3: products summed with the rounding half
  // ==========================================================================

  logic       [BITS_PER_STR-1:0][ SUM_W-1:0] sum3;
  logic       [BITS_PER_STR-1:0][CLIP_W-1:0] rounded3;

  logic                                      valid3_q;
  lane_ctrl_t                                ctrl3_q;
  logic       [BITS_PER_STR-1:0]             label3_q;
  logic       [BITS_PER_STR-1:0]             used3_q;
  logic       [BITS_PER_STR-1:0][CLIP_W-1:0] rounded3_q;
  logic       [BITS_PER_STR-1:0]             clipped3_q;
  logic                                      keep3_q;
  logic       [      CLIP_W-1:0]             clip3_q;

  always_comb begin
    for (int unsigned entry = 0; entry < BITS_PER_STR; entry++) begin
      sum3[entry] = SUM_W'(low2_q[entry]) +
                    (SUM_W'(cross_a2_q[entry]) << SLICE_W) +
                    (SUM_W'(cross_b2_q[entry]) << SLICE_W) +
                    (SUM_W'(high2_q[entry]) << (2 * SLICE_W)) +
                    ROUND_HALF;
      rounded3[entry] = CLIP_W'(sum3[entry] >> ROUND_POS);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid3_q <= 1'b0;
    end else begin
      valid3_q <= valid2_q;
    end
  end

  always_ff @(posedge clk) begin
    if (valid2_q) begin
      ctrl3_q    <= ctrl2_q;
      label3_q   <= label2_q;
      used3_q    <= used2_q;
      rounded3_q <= rounded3;
      clipped3_q <= clipped2_q;
      keep3_q    <= keep2_q;
      clip3_q    <= clip2_q;
    end
  end

  // ==========================================================================
  // Stage 4: raise to one, clip
  // ==========================================================================

  logic       [BITS_PER_STR-1:0][CLIP_W-1:0] magnitude4;

  logic                                      valid4_q;
  lane_ctrl_t                                ctrl4_q;
  logic       [BITS_PER_STR-1:0]             label4_q;
  logic       [BITS_PER_STR-1:0]             used4_q;
  logic       [BITS_PER_STR-1:0][CLIP_W-1:0] magnitude4_q;

  // Below the radius the rounded value never exceeds the clip
  always_comb begin
    for (int unsigned entry = 0; entry < BITS_PER_STR; entry++) begin
      if (!keep3_q || clipped3_q[entry]) begin
        magnitude4[entry] = clip3_q;
      end else if (rounded3_q[entry] == '0) begin
        magnitude4[entry] = CLIP_W'(1);
      end else begin
        magnitude4[entry] = rounded3_q[entry];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid4_q <= 1'b0;
    end else begin
      valid4_q <= valid3_q;
    end
  end

  always_ff @(posedge clk) begin
    if (valid3_q) begin
      ctrl4_q      <= ctrl3_q;
      label4_q     <= label3_q;
      used4_q      <= used3_q;
      magnitude4_q <= magnitude4;
    end
  end

  // ==========================================================================
  // Stage 5: LLR bytes and beat assembly
  // ==========================================================================

  logic [BITS_PER_STR-1:0][      LLR_W-1:0] value5;
  logic [      LANE_W-1:0]                  lane5;
  logic [      HALVES-1:0][WIDE_LANE_W-1:0] wide_lane5;
  logic [   LLR_COUNT-1:0][      LLR_W-1:0] lanes5;
  logic [   LLR_COUNT-1:0][      LLR_W-1:0] lanes_q;
  out_t                                     beat5;
  logic                                     push;
  logic                                     push_ready;
  logic [    CREDIT_W-1:0]                  queue_count;
  logic [       OUT_W-1:0]                  queue_data;

  always_comb begin
    for (int unsigned entry = 0; entry < BITS_PER_STR; entry++) begin
      if (!used4_q[entry]) begin
        value5[entry] = '0;
      end else if (label4_q[entry]) begin
        value5[entry] = -LLR_W'(magnitude4_q[entry]);
      end else begin
        value5[entry] = LLR_W'(magnitude4_q[entry]);
      end
    end
  end

  // Q-axis bytes follow the I-axis bytes of the stream
  assign lane5 = LANE_W'(value5[MAX_PAM_BITS-1:0]) |
                 (LANE_W'(value5[BITS_PER_STR-1:MAX_PAM_BITS]) << (LLR_W * ctrl4_q.half[0].bits_i));

  always_comb begin
    for (int unsigned h = 0; h < HALVES; h++) begin
      logic [BITS_PER_STR_WIDE/2-1:0][LLR_W-1:0] value_i;
      logic [BITS_PER_STR_WIDE/2-1:0][LLR_W-1:0] value_q;
      value_i = value5[h*HALF_BITS+:BITS_PER_STR_WIDE/2];
      value_q = value5[h*HALF_BITS+BITS_PER_STR_WIDE/2+:BITS_PER_STR_WIDE/2];
      wide_lane5[h] = WIDE_LANE_W'(value_i) |
                      (WIDE_LANE_W'(value_q) << (LLR_W * ctrl4_q.half[h].bits_i));
    end
  end

  // Beat 0 starts a new output beat with every byte zero
  always_comb begin
    lanes5 = (ctrl4_q.beat == 2'd0) ? '0 : lanes_q;
    if (!ctrl4_q.wide) begin
      if (ctrl4_q.half[0].write) begin
        for (int unsigned k = 0; k < NARROW_STREAMS; k++) begin
          if (ctrl4_q.half[0].target == PERM_W'(k)) begin
            lanes5[k*BITS_PER_STR+:BITS_PER_STR] = lane5;
          end
        end
      end
    end else begin
      for (int unsigned h = 0; h < HALVES; h++) begin
        for (int unsigned k = 0; k < STREAMS; k++) begin
          if (ctrl4_q.half[h].write && (ctrl4_q.half[h].target == PERM_W'(k))) begin
            lanes5[k*BITS_PER_STR_WIDE+:BITS_PER_STR_WIDE] = wide_lane5[h];
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid4_q) lanes_q <= lanes5;
  end

  always_comb begin
    beat5            = '0;
    beat5.tag        = tag_q;
    beat5.erasure    = erasure_q;
    beat5.early_stop = early_stop_q;
    beat5.llr        = lanes5;
  end

  assign push = valid4_q && (ctrl4_q.beat == 2'd3);

  sit_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_out_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push),
      .in_ready (push_ready),
      .in_data  (beat5),
      .out_valid(out_valid_o),
      .out_ready(out_ready_i),
      .out_data (queue_data),
      .count    (queue_count)
  );

  assign out_o   = out_t'(queue_data);
  assign out_pop = out_valid_o && out_ready_i;

  // ==========================================================================
  // Events
  // ==========================================================================

  always_comb begin
    events_o             = '0;
    events_o.budget_stop = valid0_q && (stream0_q == 2'd0) && head_q.budget_stop;
    events_o.no_leaf     = valid0_q && (stream0_q == 2'd0) && head_q.no_leaf;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(res_ready_o));

  a_grant_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) grant |-> $onehot(winner));

  a_candidate_wins :
  assert property (@(posedge clk) disable iff (!rst_n) (|offer_q) |-> (|winner));

  a_beat_order :
  assert property (@(posedge clk) disable iff (!rst_n) taken |-> taken_beat.beat == beat_count_q);

  a_four_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
                   taken && (beat_count_q == 2'd0) |=> taken ##1 taken ##1 taken);

  a_granted_offers :
  assert property (@(posedge clk) disable iff (!rst_n) busy_q |-> taken);

  a_next_erasure_placed :
  assert property (@(posedge clk) disable iff (!rst_n)
                   grant && winner[ERASURE_PORT] |=>
                   res_valid_i[ERASURE_PORT] && (res_i[ERASURE_PORT].beat == 2'd0)
                   && (res_i[ERASURE_PORT].head.tag.slot == $past(
      offer_slot[ERASURE_PORT], 2
  )));

  a_streams_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   valid0_q && (stream0_q != 2'd3) |=>
                   valid0_q && (stream0_q == $past(
      stream0_q
  ) + 2'd1));

  a_flags_held :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> $past(
      valid0_q && (stream0_q == 2'd3), 4
  ));

  a_push_four_apart :
  assert property (@(posedge clk) disable iff (!rst_n) push |=> !push [* 3]);

  for (genvar entry = 0; entry < BITS_PER_STR; entry++) begin : g_entry_checks
    a_rounded_within_clip :
    assert property (@(posedge clk) disable iff (!rst_n)
                     valid3_q && used3_q[entry] && keep3_q && !clipped3_q[entry] |->
                     rounded3_q[entry] <= clip3_q);

    a_magnitude_nonzero :
    assert property (@(posedge clk) disable iff (!rst_n)
                     valid4_q && used4_q[entry] |-> magnitude4_q[entry] != '0);
  end

  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> push_ready);

  a_queue_credits :
  assert property (@(posedge clk) disable iff (!rst_n)
                   32'(queue_count) + 32'(credits_q) <= QUEUE_DEPTH);

  a_credit_range :
  assert property (@(posedge clk) disable iff (!rst_n) credits_q <= CREDIT_W'(QUEUE_DEPTH));

  for (genvar port = 0; port < PORTS; port++) begin : g_port_checks
    a_result_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
                     res_valid_i[port] && !res_ready_o[port] |=>
                     res_valid_i[port] && $stable(
        res_i[port]
    ));
  end

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_o
  ));

  // Beyond four streams the byte layout keeps three bits per axis and drops
  // the rest. Only the commit check keeps wider modulations out.
  for (genvar h = 0; h < HALVES; h++) begin : g_half_checks
    a_wide_bits_fit :
    assert property (@(posedge clk) disable iff (!rst_n)
                     valid1_q && ctrl1_q.wide && ctrl1_q.half[h].write |->
                     (ctrl1_q.half[h].bits_i <= 3'(BITS_PER_STR_WIDE / 2)) &&
                     (ctrl1_q.half[h].bits_q <= 3'(BITS_PER_STR_WIDE / 2)));
  end
`endif

endmodule
