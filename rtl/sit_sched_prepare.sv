// ============================================================================
// sit_sched_prepare.sv : Search context preparation pipeline
// ============================================================================

module sit_sched_prepare
  import sit_pkg::*;
#(
    parameter type vec_t  = sit_rvec_t,
    parameter type load_t = sit_ctx_load_t
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  sit_desc_full_t [       1:0] applied_desc_i,
    input  logic                        in_valid_i,
    input  vec_t                        in_i,
    output logic                        rrec_rd_en_o,
    output logic                        rrec_rd_bank_o,
    output logic           [  SC_W-1:0] rrec_rd_sc_o,
    input  sit_rrec_t                   rrec_rd_data_i,
    input  logic                        rrec_rd_sc_valid_i,
    output logic                        out_valid_o,
    output load_t                       out_load_o,
    output logic                        out_chan_bad_o,
    output logic                        out_kbest_o,
    output logic           [TIME_W-1:0] out_t_disp_o,
    output logic           [TIME_W-1:0] out_t_kb_early_o,
    output logic           [TIME_W-1:0] out_t_stop_early_o
);

  // ==========================================================================
  // Widths and shifts
  // ==========================================================================

  localparam int unsigned PAIRS = OFF_DIAG;
  localparam int unsigned S_W = INV_R_W + INV_K_W;
  localparam int unsigned S_FRAC = INV_R_FRAC + INV_K_FRAC;
  localparam int unsigned G_PROD_W = R_W + K_W;
  localparam int unsigned A_PROD_W = R_W + K_W + 1;
  localparam int unsigned AN_PROD_W = A_W + S_W + 1;
  localparam int unsigned CTR_PROD_W = Z_W + S_W + 1;
  localparam int unsigned WIDE_W = CTR_PROD_W + 2;

  localparam int unsigned G_SHIFT = R_FRAC + K_FRAC - G_FRAC;
  localparam int unsigned A_SHIFT = R_FRAC + K_FRAC - A_FRAC;
  localparam int unsigned AN_SHIFT = A_FRAC + S_FRAC - AN_FRAC;
  localparam int unsigned CTR_SHIFT = Z_FRAC + S_FRAC - CTR_FRAC;

  localparam int unsigned STOP_EARLY_OFFSET = L_TAIL + 1;
  localparam int unsigned DISP_OFFSET = L_TAIL + LEAF_BASE;
  localparam int unsigned KB_OFFSET = L_KB - 1;

  // Pair p = (k, j): the six pairs of four streams row by row, then
  // columns 4 to 7 from the top row down
  // verilog_format: off
  localparam int unsigned PAIR_ROW[PAIRS] = '{
      0, 0, 0, 1, 1, 2,
      0, 1, 2, 3,
      0, 1, 2, 3, 4,
      0, 1, 2, 3, 4, 5,
      0, 1, 2, 3, 4, 5, 6
  };
  localparam int unsigned PAIR_COL[PAIRS] = '{
      1, 2, 3, 2, 3, 3,
      4, 4, 4, 4,
      5, 5, 5, 5, 5,
      6, 6, 6, 6, 6, 6,
      7, 7, 7, 7, 7, 7, 7
  };
  // verilog_format: on

  // Round to nearest, ties away from zero, then clamp to a signed width
  function automatic logic signed [WIDE_W-1:0] round_sat(
      input logic signed [WIDE_W-1:0] value, input int unsigned shift, input int unsigned width);
    logic signed [WIDE_W-1:0] half;
    logic signed [WIDE_W-1:0] biased;
    logic signed [WIDE_W-1:0] rounded;
    logic signed [WIDE_W-1:0] upper;
    logic signed [WIDE_W-1:0] lower;
    half    = WIDE_W'(1) <<< (shift - 1);
    biased  = value + half - WIDE_W'(value < 0);
    rounded = biased >>> shift;
    upper   = (WIDE_W'(1) <<< (width - 1)) - 1;
    lower   = -(WIDE_W'(1) <<< (width - 1));
    if (rounded > upper) return upper;
    if (rounded < lower) return lower;
    return rounded;
  endfunction

  // Fields that ride along unchanged once the R record has been read
  typedef struct packed {
    logic                           chan_bad;
    logic [STREAMS-1:0][PERM_W-1:0] perm;
    logic [LEVELS-1:0][2:0]         pam_bits;
    logic [LEVEL_W-1:0]             levels;
    logic [LEVELS-1:0][Z_W-1:0]     resid;
    sit_tag_t                       tag;
    logic                           soft_en;
    logic                           cap_en;
    logic [CAP_W-1:0]               cap;
    logic [KB_K_W-1:0]              kb_k;
    logic [STREAMS-1:0][PED_W-1:0]  clip;
    logic                           kbest;
    logic [TIME_W-1:0]              t_disp;
    logic [TIME_W-1:0]              t_kb_early;
    logic [TIME_W-1:0]              t_stop_early;
  } side_t;

  // ==========================================================================
  // Stage 1: queue word
  // ==========================================================================

  logic s1_valid;
  vec_t s1_vec;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= in_valid_i;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid_i) s1_vec <= in_i;
  end

  // ==========================================================================
  // Stage 2: R-record request, descriptor, stop time
  // ==========================================================================

  typedef struct packed {
    logic                          read;
    vec_t                          vec;
    logic [STREAM_W-1:0]           streams;
    sit_mod_e [STREAMS-1:0]        modulation;
    logic                          soft_en;
    logic                          cap_en;
    logic [CAP_W-1:0]              cap;
    logic [KB_K_W-1:0]             kb_k;
    logic                          kbest;
    logic [STREAMS-1:0][PED_W-1:0] clip;
    logic [TIME_W-1:0]             t_base;
    logic [TIME_W-1:0]             t_stop_early;
  } stage2_t;

  sit_desc_full_t                          desc;
  logic           [STREAMS-1:0][PED_W-1:0] clip_used;

  logic                                    s2_valid;
  stage2_t                                 s2;

  assign rrec_rd_en_o   = s1_valid && !s1_vec.tag.chan_bad;
  assign rrec_rd_bank_o = s1_vec.tag.bank;
  assign rrec_rd_sc_o   = s1_vec.tag.vec_idx;

  assign desc           = applied_desc_i[s1_vec.tag.desc_slot];

  // Clip metric of used input streams
  always_comb begin
    for (int stream = 0; stream < STREAMS; stream++) begin
      clip_used[stream] = (STREAM_W'(stream) < desc.desc.n_streams) ? desc.derived.clip_metric[stream] : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      s2.read <= rrec_rd_en_o;
      s2.vec <= s1_vec;
      s2.streams <= desc.desc.n_streams;
      s2.modulation <= desc.desc.modulation;
      s2.soft_en <= desc.desc.soft_en;
      s2.cap_en       <= (desc.desc.budget_policy == BUDGET_CAP) ||
                         (desc.desc.budget_policy == BUDGET_POOLED);
      s2.cap <= desc.desc.budget_cap;
      s2.kb_k <= desc.desc.kbest_k;
      s2.kbest <= (desc.desc.budget_policy == BUDGET_KBEST);
      s2.clip <= clip_used;
      s2.t_base <= s1_vec.tag.t_slot - TIME_W'(DISP_OFFSET);
      s2.t_stop_early <= s1_vec.tag.t_slot - TIME_W'(STOP_EARLY_OFFSET);
    end
  end

  // ==========================================================================
  // Stage 3: R record, modulation per sorted stream, latest dispatch time
  // ==========================================================================

  logic                                          rrec_good;
  sit_rrec_t                                     rrec;
  sit_mod_e  [STREAMS-1:0]                       sorted_mod;
  logic      [STREAMS-1:0]                       stream_used;

  logic                                          s3_valid;
  side_t                                         s3_side;
  logic      [STREAMS-1:0][    K_W-1:0]          s3_k;
  logic      [STREAMS-1:0][INV_K_W-1:0]          s3_inv_k;
  logic      [STREAMS-1:0][    R_W-1:0]          s3_r_diag;
  logic      [STREAMS-1:0][INV_R_W-1:0]          s3_inv_r;
  logic      [  PAIRS-1:0][        1:0][R_W-1:0] s3_r_off;
  logic      [STREAMS-1:0][    K_W-1:0]          k_used;

  // One copy of K per product. Synthesis joins equal registers, so the
  // copies carry keep, or one K would drive fifteen products.
  (* keep *)
  logic      [  PAIRS-1:0][        1:0][K_W-1:0] s3_k_pair;

  // Latest dispatch time, t_kb for a K-best vector
  logic [TIME_W-1:0] t_disp;
  logic [TIME_W-1:0] t_kb;

  assign t_disp = s2.t_base - TIME_W'({s2.streams, 3'b000});
  assign t_kb   = s2.t_stop_early - TIME_W'(KB_OFFSET);

  // Invalid subcarriers return undefined records, so they are zeroed here
  assign rrec_good = s2.read && rrec_rd_sc_valid_i;
  assign rrec      = rrec_good ? rrec_rd_data_i : '0;

  always_comb begin
    for (int stream = 0; stream < STREAMS; stream++) begin
      stream_used[stream] = (STREAM_W'(stream) < s2.streams);
      sorted_mod[stream]  = s2.modulation[rrec.perm[stream]];
      k_used[stream]      = stream_used[stream] ? k_mod(sorted_mod[stream]) : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid <= 1'b0;
    end else begin
      s3_valid <= s2_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid) begin
      s3_side.chan_bad <= !rrec_good;
      for (int stream = 0; stream < STREAMS; stream++) begin
        s3_k[stream]                 <= k_used[stream];
        s3_inv_k[stream]             <= stream_used[stream] ? inv_k_mod(sorted_mod[stream]) : '0;
        s3_side.pam_bits[2*stream+1] <= stream_used[stream] ? pam_bits_i(sorted_mod[stream]) : '0;
        s3_side.pam_bits[2*stream]   <= stream_used[stream] ? pam_bits_q(sorted_mod[stream]) : '0;
        s3_side.resid[2*stream+1]    <= stream_used[stream] ? s2.vec.ytilde[stream][0] : '0;
        s3_side.resid[2*stream]      <= stream_used[stream] ? s2.vec.ytilde[stream][1] : '0;
        s3_side.clip[stream]         <= stream_used[stream] ? s2.clip[rrec.perm[stream]] : '0;
      end
      for (int pair = 0; pair < PAIRS; pair++) begin
        s3_k_pair[pair] <= {2{k_used[PAIR_COL[pair]]}};
      end
      s3_r_diag            <= rrec.r_diag;
      s3_inv_r             <= rrec.inv_r;
      s3_r_off             <= rrec.r_off;
      s3_side.perm         <= rrec.perm;
      s3_side.levels       <= {s2.streams, 1'b0};
      s3_side.tag          <= s2.vec.tag;
      s3_side.soft_en      <= s2.soft_en;
      s3_side.cap_en       <= s2.cap_en;
      s3_side.cap          <= s2.cap;
      s3_side.kb_k         <= s2.kb_k;
      s3_side.kbest        <= s2.kbest;
      s3_side.t_disp       <= s2.kbest ? t_kb : t_disp;
      s3_side.t_kb_early   <= s2.t_stop_early - TIME_W'(L_KB);
      s3_side.t_stop_early <= s2.t_stop_early;
    end
  end

  // ==========================================================================
  // Stage 4: scale products
  // ==========================================================================

  logic                                            s4_valid;
  side_t                                           s4_side;
  logic  [STREAMS-1:0][G_PROD_W-1:0]               s4_g_prod;
  logic  [  PAIRS-1:0][         1:0][A_PROD_W-1:0] s4_a_prod;
  logic  [STREAMS-1:0][     S_W-1:0]               s4_scale;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_valid <= 1'b0;
    end else begin
      s4_valid <= s3_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s3_valid) begin
      for (int stream = 0; stream < STREAMS; stream++) begin
        s4_g_prod[stream] <= G_PROD_W'(s3_r_diag[stream]) * G_PROD_W'(s3_k[stream]);
        s4_scale[stream]  <= S_W'(s3_inv_r[stream]) * S_W'(s3_inv_k[stream]);
      end
      for (int pair = 0; pair < PAIRS; pair++) begin
        for (int part = 0; part < 2; part++) begin
          s4_a_prod[pair][part] <=
              A_PROD_W'($signed(s3_r_off[pair][part]) * $signed({1'b0, s3_k_pair[pair][part]}));
        end
      end
      s4_side <= s3_side;
    end
  end

  // ==========================================================================
  // Stage 5: g and a rounded
  // ==========================================================================

  logic                                  s5_valid;
  side_t                                 s5_side;
  logic  [STREAMS-1:0][G_W-1:0]          s5_g;
  logic  [  PAIRS-1:0][    1:0][A_W-1:0] s5_a;
  logic  [STREAMS-1:0][S_W-1:0]          s5_scale;

  // One copy of the scale per pair, kept apart like the copies of K, so
  // that the scale of stream 0 does not drive fourteen products
  (* keep *)
  logic  [  PAIRS-1:0][S_W-1:0]          s5_scale_pair;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s5_valid <= 1'b0;
    end else begin
      s5_valid <= s4_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s4_valid) begin
      for (int stream = 0; stream < STREAMS; stream++) begin
        s5_g[stream] <= G_W'(round_sat(WIDE_W'(s4_g_prod[stream]), G_SHIFT, G_W + 1));
      end
      for (int pair = 0; pair < PAIRS; pair++) begin
        for (int part = 0; part < 2; part++) begin
          s5_a[pair][part] <=
              A_W'(round_sat(WIDE_W'($signed(s4_a_prod[pair][part])), A_SHIFT, A_W));
        end
      end
      for (int pair = 0; pair < PAIRS; pair++) begin
        s5_scale_pair[pair] <= s4_scale[PAIR_ROW[pair]];
      end
      s5_scale <= s4_scale;
      s5_side  <= s4_side;
    end
  end

  // ==========================================================================
  // Stage 6: normalized coefficient and center products
  // ==========================================================================

  logic                                               s6_valid;
  side_t                                              s6_side;
  logic  [  PAIRS-1:0][           1:0][AN_PROD_W-1:0] s6_an_prod;
  logic  [ LEVELS-1:0][CTR_PROD_W-1:0]                s6_center_prod;
  logic  [STREAMS-1:0][       G_W-1:0]                s6_g;
  logic  [  PAIRS-1:0][           1:0][      A_W-1:0] s6_a;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s6_valid <= 1'b0;
    end else begin
      s6_valid <= s5_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s5_valid) begin
      for (int pair = 0; pair < PAIRS; pair++) begin
        for (int part = 0; part < 2; part++) begin
          s6_an_prod[pair][part] <=
              AN_PROD_W'($signed(s5_a[pair][part]) * $signed({1'b0, s5_scale_pair[pair]}));
        end
      end
      for (int level = 0; level < LEVELS; level++) begin
        s6_center_prod[level] <=
            CTR_PROD_W'($signed(s5_side.resid[level]) * $signed({1'b0, s5_scale[level/2]}));
      end
      s6_g    <= s5_g;
      s6_a    <= s5_a;
      s6_side <= s5_side;
    end
  end

  // ==========================================================================
  // Output: normalized coefficients and centers rounded
  // ==========================================================================

  always_comb begin
    out_load_o = '0;
    for (int pair = 0; pair < PAIRS; pair++) begin
      for (int part = 0; part < 2; part++) begin
        out_load_o.a_norm[pair][part] =
            AN_W'(round_sat(WIDE_W'($signed(s6_an_prod[pair][part])), AN_SHIFT, AN_W));
      end
    end
    for (int level = 0; level < LEVELS; level++) begin
      out_load_o.center[level] =
          CTR_W'(round_sat(WIDE_W'($signed(s6_center_prod[level])), CTR_SHIFT, CTR_W));
    end
    out_load_o.n_levels    = s6_side.levels;
    out_load_o.pam_bits    = s6_side.pam_bits;
    out_load_o.g           = s6_g;
    out_load_o.a           = s6_a;
    out_load_o.resid       = s6_side.resid;
    out_load_o.soft_en     = s6_side.soft_en;
    out_load_o.clip_metric = s6_side.clip;
    out_load_o.cap         = s6_side.cap;
    out_load_o.cap_en      = s6_side.cap_en;
    out_load_o.kb_k        = s6_side.kb_k;
    out_load_o.perm        = s6_side.perm;
    out_load_o.tag         = s6_side.tag;
  end

  assign out_valid_o        = s6_valid;
  assign out_chan_bad_o     = s6_side.chan_bad;
  assign out_kbest_o        = s6_side.kbest;
  assign out_t_disp_o       = s6_side.t_disp;
  assign out_t_kb_early_o   = s6_side.t_kb_early;
  assign out_t_stop_early_o = s6_side.t_stop_early;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_rrec_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) rrec_rd_en_o |=> !$isunknown(
      rrec_rd_sc_valid_i
  ));
  a_streams_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) s2_valid |-> s2.streams <= STREAM_W'(STREAMS));
`endif

endmodule
