// ============================================================================
// sit_regs.sv : APB4 registers, descriptor commit and apply
// ============================================================================

module sit_regs
  import sit_pkg::*;
#(
    parameter sit_cfg_t CFG = SIT_CFG_DEFAULT
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     psel,
    input  logic                                     penable,
    input  logic                                     pwrite,
    input  logic            [  APB_ADDR_W-1:0]       paddr,
    input  logic            [  APB_DATA_W-1:0]       pwdata,
    input  logic            [             3:0]       pstrb,
    // Protection attributes are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic            [             2:0]       pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic            [  APB_DATA_W-1:0]       prdata,
    output logic                                     pready,
    output logic                                     pslverr,
    output logic                                     irq,
    output sit_desc_full_t  [             1:0]       applied_desc_o,
    output sit_pending_t                             pending_o,
    output sit_commit_t                              commit_o,
    output sit_qrd_params_t                          qrd_params_o,
    input  logic                                     apply_i,
    input  logic                                     apply_slot_i,
    input  logic            [       SYM_W-1:0]       cur_sym_i,
    input  sit_bank_e       [             1:0]       bank_state_i,
    input  logic                                     active_bank_i,
    // Hold and vector events are counted but raise no interrupt
    /* verilator lint_off UNUSEDSIGNAL */
    input  sit_events_t                              events_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic            [NUM_COUNTERS-1:0][31:0] counters_i,
    output logic                                     cnt_clear_o
);

  // ==========================================================================
  // Register map
  // ==========================================================================

  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] ADDR_VERSION = 12'h004;
  localparam logic [APB_ADDR_W-1:0] ADDR_PARAMS = 12'h008;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATUS = 12'h010;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_STATUS = 12'h014;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_ENABLE = 12'h018;
  localparam logic [APB_ADDR_W-1:0] ADDR_SYMBOL = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] ADDR_BANK = 12'h020;
  localparam logic [APB_ADDR_W-1:0] ADDR_COMMIT = 12'h024;
  localparam logic [APB_ADDR_W-1:0] ADDR_COMMIT_STATUS = 12'h028;
  localparam logic [APB_ADDR_W-1:0] ADDR_COUNTER_CLEAR = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] ADDR_KB_PARAMS = 12'h030;
  localparam logic [APB_ADDR_W-1:0] ADDR_PARAMS2 = 12'h034;
  localparam logic [APB_ADDR_W-1:0] ADDR_CFG = 12'h040;
  localparam logic [APB_ADDR_W-1:0] ADDR_MOD = 12'h044;
  localparam logic [APB_ADDR_W-1:0] ADDR_SIGMA2_0 = 12'h048;
  localparam logic [APB_ADDR_W-1:0] ADDR_SIGMA2_1 = 12'h04C;
  localparam logic [APB_ADDR_W-1:0] ADDR_SIGMA2_2 = 12'h050;
  localparam logic [APB_ADDR_W-1:0] ADDR_SIGMA2_3 = 12'h054;
  localparam logic [APB_ADDR_W-1:0] ADDR_LLR = 12'h058;
  localparam logic [APB_ADDR_W-1:0] ADDR_LATENCY = 12'h05C;
  localparam logic [APB_ADDR_W-1:0] ADDR_CADENCE = 12'h060;
  localparam logic [APB_ADDR_W-1:0] ADDR_CAP = 12'h064;
  localparam logic [APB_ADDR_W-1:0] ADDR_POOL = 12'h068;
  localparam logic [APB_ADDR_W-1:0] ADDR_KBEST = 12'h06C;
  localparam logic [APB_ADDR_W-1:0] ADDR_LABEL_I = 12'h080;
  localparam logic [APB_ADDR_W-1:0] ADDR_MOD_HI = 12'h0E0;
  localparam logic [APB_ADDR_W-1:0] ADDR_SIGMA2_4 = 12'h0E4;
  localparam logic [APB_ADDR_W-1:0] ADDR_SIGMA2_5 = 12'h0E8;
  localparam logic [APB_ADDR_W-1:0] ADDR_SIGMA2_6 = 12'h0EC;
  localparam logic [APB_ADDR_W-1:0] ADDR_SIGMA2_7 = 12'h0F0;
  localparam logic [APB_ADDR_W-1:0] ADDR_LABEL_Q = 12'h100;
  localparam logic [APB_ADDR_W-1:0] ADDR_COUNTER = 12'h200;

  localparam logic [31:0] ID_VALUE = 32'h5349_5453;
  localparam logic [31:0] VERSION_VALUE = 32'h0003_0000;

  // Default budget, the passes of 16 engines over a symbol period of 6,400 cycles
  localparam logic [CAP_W-1:0] CAP_RESET = '1;
  localparam logic [POOL_W-1:0] POOL_RESET = POOL_W'(16 * 6400);
  localparam logic [KB_K_W-1:0] KBEST_RESET = KB_K_W'(KB_K_MAX);

  // Lane count, shortest cadence and lane latency of the K-best search
  localparam int unsigned KB_CADENCE_MIN = kb_cadence_min(CFG.NUM_LANES);

  // The pool floor is formed before the shape and vector count are checked,
  // so it is sized for any value of the two fields
  localparam int unsigned FIRST_LEAF_W = NVEC_W + LEVEL_W;

  localparam int unsigned LABEL_WORDS = (LABEL_BITS + 31) / 32;
  localparam int unsigned WORD_IDX_W = 5;
  localparam int unsigned LABEL_PAD_W = (2 ** WORD_IDX_W) * 32;
  localparam int unsigned COUNTER_PAD = 16;

  // Interrupt sources, bits 0 to 12 follow the counter index of the event
  localparam int unsigned IRQ_W = 18;
  localparam int unsigned IRQ_FRAMING = 0;
  localparam int unsigned IRQ_BANK = 1;
  localparam int unsigned IRQ_CNR = 2;
  localparam int unsigned IRQ_LATE = 6;
  localparam int unsigned IRQ_DEADLINE = 7;
  localparam int unsigned IRQ_BUDGET = 8;
  localparam int unsigned IRQ_NO_LEAF = 9;
  localparam int unsigned IRQ_LATE_RES = 10;
  localparam int unsigned IRQ_MISSING = 11;
  localparam int unsigned IRQ_DROP = 12;
  localparam int unsigned IRQ_APPLIED = 16;
  localparam int unsigned IRQ_COMMIT_ERROR = 17;
  localparam logic [IRQ_W-1:0] IRQ_VALID = 18'h3_1FC7;

  // Commit status codes, in check order
  localparam int unsigned CODE_W = 4;
  localparam logic [CODE_W-1:0] CODE_OK = 4'd0;
  localparam logic [CODE_W-1:0] CODE_STROBE = 4'd1;
  localparam logic [CODE_W-1:0] CODE_PENDING = 4'd2;
  localparam logic [CODE_W-1:0] CODE_SHAPE = 4'd3;
  localparam logic [CODE_W-1:0] CODE_MODULATION = 4'd4;
  localparam logic [CODE_W-1:0] CODE_NOISE = 4'd5;
  localparam logic [CODE_W-1:0] CODE_TIMING = 4'd6;
  localparam logic [CODE_W-1:0] CODE_CLIP = 4'd7;
  localparam logic [CODE_W-1:0] CODE_BUDGET = 4'd8;
  localparam logic [CODE_W-1:0] CODE_APPLY = 4'd9;
  localparam logic [CODE_W-1:0] CODE_WIDE_MOD = 4'd10;
  localparam logic [CODE_W-1:0] CODE_KBEST_K = 4'd11;
  localparam logic [CODE_W-1:0] CODE_KBEST_RATE = 4'd12;

  localparam logic [2:0] MOD_RESERVED = 3'd7;

  typedef enum logic [2:0] {
    APB_IDLE   = 3'd0,
    APB_ACCESS = 3'd1,
    APB_CHECK  = 3'd2,
    APB_LOAD   = 3'd3,
    APB_DERIVE = 3'd4
  } apb_state_e;

  // ==========================================================================
  // State
  // ==========================================================================

  apb_state_e                              state;
  logic                                    ready_q;
  logic                                    error_q;
  logic            [ APB_DATA_W-1:0]       rdata_q;

  sit_desc_t                               shadow;
  sit_desc_t                               pending_desc;
  logic                                    pending_flag;
  sit_desc_full_t  [            1:0]       applied;
  sit_qrd_params_t                         qrd_params;
  logic            [      SYM_W-1:0]       commit_apply;
  logic                                    commit_new_channel;
  logic                                    commit_strobe_ok;
  logic                                    commit_busy;
  logic                                    apply_overtaken;
  logic            [     CODE_W-1:0]       commit_code;
  logic                                    applied_any;
  logic                                    last_slot;
  logic            [      IRQ_W-1:0]       irq_status;
  logic            [      IRQ_W-1:0]       irq_enable;
  logic                                    clear_q;

  // ==========================================================================
  // Access decode
  // ==========================================================================

  logic                                    setup;
  logic            [ APB_ADDR_W-1:0]       word_addr;
  logic            [ WORD_IDX_W-1:0]       word_idx;
  logic                                    in_label_i;
  logic                                    in_label_q;
  logic                                    in_counter;
  logic                                    mapped;
  logic                                    read_only;
  logic                                    is_commit;
  logic            [ APB_DATA_W-1:0]       read_data;
  logic            [ APB_DATA_W-1:0]       strobe_mask;
  logic                                    write_ok;

  logic            [COUNTER_PAD-1:0][31:0] counters_pad;
  logic            [LABEL_PAD_W-1:0]       label_i_pad;
  logic            [LABEL_PAD_W-1:0]       label_q_pad;
  logic            [ APB_DATA_W-1:0]       cfg_word;
  logic            [ APB_DATA_W-1:0]       mod_word;
  logic            [ APB_DATA_W-1:0]       mod_hi_word;
  logic            [ APB_DATA_W-1:0]       llr_word;
  logic            [ APB_DATA_W-1:0]       cadence_word;
  logic            [ APB_DATA_W-1:0]       status_word;
  logic            [ APB_DATA_W-1:0]       bank_word;
  logic            [ APB_DATA_W-1:0]       params_word;
  logic            [ APB_DATA_W-1:0]       params2_word;
  logic            [ APB_DATA_W-1:0]       kb_params_word;

  assign setup = (state == APB_IDLE) && psel && !penable;
  assign word_addr = {paddr[APB_ADDR_W-1:2], 2'b00};
  assign word_idx = paddr[WORD_IDX_W+1:2];

  assign in_label_i = (paddr[APB_ADDR_W-1:7] == ADDR_LABEL_I[APB_ADDR_W-1:7])
                   && (word_idx < WORD_IDX_W'(LABEL_WORDS));
  assign in_label_q = (paddr[APB_ADDR_W-1:7] == ADDR_LABEL_Q[APB_ADDR_W-1:7])
                   && (word_idx < WORD_IDX_W'(LABEL_WORDS));
  assign in_counter = (paddr[APB_ADDR_W-1:6] == ADDR_COUNTER[APB_ADDR_W-1:6])
                   && (5'(paddr[5:2]) < 5'(NUM_COUNTERS));

  assign strobe_mask = {{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}};

  // Register views
  // Padded to a power of two so that every index of the read mux is in range
  assign counters_pad = (COUNTER_PAD * 32)'(counters_i);
  assign label_i_pad = LABEL_PAD_W'(shadow.label_i);
  assign label_q_pad = LABEL_PAD_W'(shadow.label_q);

  assign cfg_word = {
    18'd0,
    shadow.budget_policy,
    1'b0,
    shadow.early_keep,
    shadow.soft_en,
    shadow.mmse_en,
    shadow.n_antennas,
    shadow.n_streams
  };

  // Streams 4 to 7 keep the field layout of MOD in their own register
  always_comb begin
    mod_word    = '0;
    mod_hi_word = '0;
    for (int k = 0; k < NARROW_STREAMS; k++) begin
      mod_word[4*k+:3]    = shadow.modulation[k];
      mod_hi_word[4*k+:3] = shadow.modulation[NARROW_STREAMS+k];
    end
  end

  assign llr_word       = {9'd0, shadow.llr_clip, shadow.llr_scale};
  assign cadence_word   = {5'd0, shadow.n_vec, 8'd0, shadow.cadence_c};
  assign status_word    = {20'd0, commit_code, 5'd0, last_slot, applied_any, pending_flag};
  assign bank_word      = {23'd0, active_bank_i, 1'b0, bank_state_i[1], 1'b0, bank_state_i[0]};
  assign params_word    = {CFG.NUM_SUBCARRIERS[15:0], CFG.NUM_CONTEXTS[7:0], CFG.NUM_ENGINES[7:0]};
  assign params2_word   = {24'd0, CFG.MAX_ANTENNAS[3:0], CFG.MAX_STREAMS[3:0]};
  assign kb_params_word = {L_KB[15:0], KB_CADENCE_MIN[7:0], 4'd0, CFG.NUM_LANES[3:0]};

  always_comb begin
    mapped    = 1'b1;
    read_only = 1'b0;
    is_commit = 1'b0;
    read_data = '0;
    if (in_label_i) begin
      read_data = label_i_pad[32*word_idx+:32];
    end else if (in_label_q) begin
      read_data = label_q_pad[32*word_idx+:32];
    end else if (in_counter) begin
      read_only = 1'b1;
      read_data = counters_pad[paddr[5:2]];
    end else begin
      case (word_addr)
        ADDR_ID: begin
          read_only = 1'b1;
          read_data = ID_VALUE;
        end
        ADDR_VERSION: begin
          read_only = 1'b1;
          read_data = VERSION_VALUE;
        end
        ADDR_PARAMS: begin
          read_only = 1'b1;
          read_data = params_word;
        end
        ADDR_PARAMS2: begin
          read_only = 1'b1;
          read_data = params2_word;
        end
        ADDR_KB_PARAMS: begin
          read_only = 1'b1;
          read_data = kb_params_word;
        end
        ADDR_STATUS: begin
          read_only = 1'b1;
          read_data = status_word;
        end
        ADDR_IRQ_STATUS:    read_data = APB_DATA_W'(irq_status);
        ADDR_IRQ_ENABLE:    read_data = APB_DATA_W'(irq_enable);
        ADDR_SYMBOL: begin
          read_only = 1'b1;
          read_data = APB_DATA_W'(cur_sym_i);
        end
        ADDR_BANK: begin
          read_only = 1'b1;
          read_data = bank_word;
        end
        ADDR_COMMIT:        is_commit = 1'b1;
        ADDR_COMMIT_STATUS: begin
          read_only = 1'b1;
          read_data = APB_DATA_W'(commit_code);
        end
        ADDR_COUNTER_CLEAR: read_data = '0;
        ADDR_CFG:           read_data = cfg_word;
        ADDR_MOD:           read_data = mod_word;
        ADDR_SIGMA2_0:      read_data = APB_DATA_W'(shadow.sigma2[0]);
        ADDR_SIGMA2_1:      read_data = APB_DATA_W'(shadow.sigma2[1]);
        ADDR_SIGMA2_2:      read_data = APB_DATA_W'(shadow.sigma2[2]);
        ADDR_SIGMA2_3:      read_data = APB_DATA_W'(shadow.sigma2[3]);
        ADDR_MOD_HI:        read_data = mod_hi_word;
        ADDR_SIGMA2_4:      read_data = APB_DATA_W'(shadow.sigma2[4]);
        ADDR_SIGMA2_5:      read_data = APB_DATA_W'(shadow.sigma2[5]);
        ADDR_SIGMA2_6:      read_data = APB_DATA_W'(shadow.sigma2[6]);
        ADDR_SIGMA2_7:      read_data = APB_DATA_W'(shadow.sigma2[7]);
        ADDR_LLR:           read_data = llr_word;
        ADDR_LATENCY:       read_data = APB_DATA_W'(shadow.latency_d);
        ADDR_CADENCE:       read_data = cadence_word;
        ADDR_CAP:           read_data = APB_DATA_W'(shadow.budget_cap);
        ADDR_POOL:          read_data = APB_DATA_W'(shadow.pool_size);
        ADDR_KBEST:         read_data = APB_DATA_W'(shadow.kbest_k);
        default:            mapped = 1'b0;
      endcase
    end
  end

  assign write_ok = setup && pwrite && mapped && !read_only && !is_commit;

  function automatic logic [APB_DATA_W-1:0] merge(input logic [APB_DATA_W-1:0] old_word,
                                                  input logic [APB_DATA_W-1:0] new_word,
                                                  input logic [APB_DATA_W-1:0] mask);
    return (old_word & ~mask) | (new_word & mask);
  endfunction

  // ==========================================================================
  // Commit checks
  // ==========================================================================

  logic [      CODE_W-1:0] check_code;
  logic [     LEVEL_W-1:0] levels;
  logic [FIRST_LEAF_W-1:0] first_leaf_passes;
  logic                    mod_bad;
  logic                    wide_mod_bad;
  logic                    noise_bad;
  logic                    budget_bad;
  logic                    kbest;
  logic                    kbest_k_bad;
  logic                    kbest_rate_bad;
  logic [       SYM_W-1:0] apply_distance;
  logic                    apply_late;
  logic                    commit_load;

  assign levels            = {shadow.n_streams, 1'b0};
  assign first_leaf_passes = FIRST_LEAF_W'(shadow.n_vec) * FIRST_LEAF_W'(levels);
  assign apply_distance    = commit_apply - cur_sym_i;

  // Above four streams every used stream must fit three bits per axis
  function automatic logic too_wide(input logic [STREAM_W-1:0] streams,
                                    input sit_mod_e [STREAMS-1:0] modulation);
    logic wide_bad;
    wide_bad = 1'b0;
    for (int k = 0; k < STREAMS; k++) begin
      if (STREAM_W'(k) < streams && modulation[k] > MOD_QAM64) wide_bad = 1'b1;
    end
    return wide_bad && (streams > STREAM_W'(NARROW_STREAMS));
  endfunction

  always_comb begin
    mod_bad   = 1'b0;
    noise_bad = 1'b0;
    for (int k = 0; k < STREAMS; k++) begin
      if (STREAM_W'(k) < shadow.n_streams) begin
        if (shadow.modulation[k] == sit_mod_e'(MOD_RESERVED)) mod_bad = 1'b1;
        if (shadow.sigma2[k] == '0) noise_bad = 1'b1;
      end
    end
    noise_bad = noise_bad && (shadow.soft_en || shadow.mmse_en);
  end

  assign wide_mod_bad = too_wide(shadow.n_streams, shadow.modulation);

  // Budget of the depth-first policies, and the K and rate of the K-best one
  assign budget_bad = ((shadow.budget_policy == BUDGET_CAP || shadow.budget_policy == BUDGET_POOLED)
                       && shadow.budget_cap < CAP_W'(levels))
                   || (shadow.budget_policy == BUDGET_POOLED
                       && shadow.pool_size < POOL_W'(first_leaf_passes));

  assign kbest          = (shadow.budget_policy == BUDGET_KBEST);
  assign kbest_k_bad    = kbest && (shadow.kbest_k == '0 || 32'(shadow.kbest_k) > KB_K_MAX);
  assign kbest_rate_bad = kbest && (32'(shadow.cadence_c) < KB_CADENCE_MIN
                                    || 32'(shadow.latency_d) < D_KB_MIN);

  always_comb begin
    if (!commit_strobe_ok) begin
      check_code = CODE_STROBE;
    end else if (pending_flag) begin
      check_code = CODE_PENDING;
    end else if (shadow.n_streams == '0 || 32'(shadow.n_streams) > CFG.MAX_STREAMS
                 || shadow.n_antennas == '0 || 32'(shadow.n_antennas) > CFG.MAX_ANTENNAS
                 || 4'(shadow.n_streams) > shadow.n_antennas) begin
      check_code = CODE_SHAPE;
    end else if (mod_bad) begin
      check_code = CODE_MODULATION;
    end else if (wide_mod_bad) begin
      check_code = CODE_WIDE_MOD;
    end else if (noise_bad) begin
      check_code = CODE_NOISE;
    end else if (32'(shadow.latency_d) < D_MIN || 32'(shadow.cadence_c) < C_MIN
                 || shadow.n_vec == '0 || 32'(shadow.n_vec) > CFG.NUM_SUBCARRIERS) begin
      check_code = CODE_TIMING;
    end else if (shadow.llr_clip == '0) begin
      check_code = CODE_CLIP;
    end else if (budget_bad) begin
      check_code = CODE_BUDGET;
    end else if (kbest_k_bad) begin
      check_code = CODE_KBEST_K;
    end else if (kbest_rate_bad) begin
      check_code = CODE_KBEST_RATE;
    end else if (apply_distance[SYM_W-1]) begin
      check_code = CODE_APPLY;
    end else begin
      check_code = CODE_OK;
    end
  end

  // Second apply check, prepared in s + 1
  // The index can fall behind SYMBOL in s + 2 only if it equalled SYMBOL in
  // s + 1 and that symbol was admitted, so the wide copy and derivation
  // enables hang off a register instead of the SYMBOL compare.
  assign apply_late  = (state == APB_LOAD) && apply_overtaken;
  assign commit_load = (state == APB_LOAD) && !apply_overtaken;

  // ==========================================================================
  // Derivation, one unit per stream
  // ==========================================================================

  logic                       derive_start;
  logic         [STREAMS-1:0] derive_busy;
  logic         [STREAMS-1:0] derive_done;
  sit_derived_t               derived;

  assign derive_start = commit_load;

  for (genvar k = 0; k < STREAMS; k++) begin : g_derive
    sit_regs_derive u_derive (
        .clk          (clk),
        .rst_n        (rst_n),
        .start_i      (derive_start),
        .used_i       (STREAM_W'(k) < shadow.n_streams),
        .sigma2_i     (shadow.sigma2[k]),
        .scale_i      (shadow.llr_scale),
        .clip_i       (shadow.llr_clip),
        .sigma_o      (derived.sigma[k]),
        .llr_mult_o   (derived.llr_mult[k]),
        .clip_metric_o(derived.clip_metric[k]),
        .busy_o       (derive_busy[k]),
        .done_o       (derive_done[k])
    );
  end

  // ==========================================================================
  // APB control
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state              <= APB_IDLE;
      ready_q            <= 1'b0;
      error_q            <= 1'b0;
      rdata_q            <= '0;
      commit_apply       <= '0;
      commit_new_channel <= 1'b0;
      commit_strobe_ok   <= 1'b0;
      commit_busy        <= 1'b0;
      apply_overtaken    <= 1'b0;
    end else begin
      case (state)
        APB_IDLE: begin
          if (setup) begin
            if (pwrite && is_commit) begin
              state              <= APB_CHECK;
              commit_apply       <= pwdata[SYM_W-1:0];
              commit_new_channel <= pwdata[SYM_W];
              commit_strobe_ok   <= &pstrb[2:0];
              commit_busy        <= 1'b1;
            end else begin
              state   <= APB_ACCESS;
              ready_q <= 1'b1;
              error_q <= !mapped || (pwrite && read_only);
              rdata_q <= (pwrite || !mapped) ? '0 : read_data;
            end
          end
        end
        APB_CHECK: begin
          apply_overtaken <= (commit_apply == cur_sym_i) && events_i.symbol_in;
          if (check_code != CODE_OK) begin
            state       <= APB_ACCESS;
            ready_q     <= 1'b1;
            error_q     <= 1'b1;
            commit_busy <= 1'b0;
          end else begin
            state <= APB_LOAD;
          end
        end
        APB_LOAD: begin
          if (apply_late) begin
            state       <= APB_ACCESS;
            ready_q     <= 1'b1;
            error_q     <= 1'b1;
            commit_busy <= 1'b0;
          end else begin
            state <= APB_DERIVE;
          end
        end
        APB_DERIVE: begin
          if (derive_done[0]) begin
            state       <= APB_ACCESS;
            ready_q     <= 1'b1;
            error_q     <= 1'b0;
            commit_busy <= 1'b0;
          end
        end
        default: begin
          state   <= APB_IDLE;
          ready_q <= 1'b0;
          error_q <= 1'b0;
          rdata_q <= '0;
        end
      endcase
    end
  end

  assign prdata  = rdata_q;
  assign pready  = ready_q;
  assign pslverr = error_q;

  assign commit_o.busy      = commit_busy;
  assign commit_o.apply_idx = commit_apply;

  // ==========================================================================
  // Descriptor shadow
  // ==========================================================================

  // Reserved bits of the merged word and the label padding are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ APB_DATA_W-1:0] write_word;
  logic [LABEL_PAD_W-1:0] label_i_next;
  logic [LABEL_PAD_W-1:0] label_q_next;
  /* verilator lint_on UNUSEDSIGNAL */

  assign write_word = merge(read_data, pwdata, strobe_mask);

  always_comb begin
    label_i_next                  = label_i_pad;
    label_q_next                  = label_q_pad;
    label_i_next[32*word_idx+:32] = write_word;
    label_q_next[32*word_idx+:32] = write_word;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow               <= '0;
      shadow.budget_policy <= BUDGET_POOLED;
      shadow.budget_cap    <= CAP_RESET;
      shadow.pool_size     <= POOL_RESET;
      shadow.kbest_k       <= KBEST_RESET;
    end else if (write_ok) begin
      if (in_label_i) shadow.label_i <= label_i_next[LABEL_BITS-1:0];
      if (in_label_q) shadow.label_q <= label_q_next[LABEL_BITS-1:0];
      case (word_addr)
        ADDR_CFG: begin
          shadow.n_streams     <= write_word[STREAM_W-1:0];
          shadow.n_antennas    <= write_word[7:4];
          shadow.mmse_en       <= write_word[8];
          shadow.soft_en       <= write_word[9];
          shadow.early_keep    <= write_word[10];
          shadow.budget_policy <= sit_budget_e'(write_word[13:12]);
        end
        ADDR_MOD: begin
          for (int k = 0; k < NARROW_STREAMS; k++) begin
            shadow.modulation[k] <= sit_mod_e'(write_word[4*k+:3]);
          end
        end
        ADDR_SIGMA2_0: shadow.sigma2[0] <= write_word[SIGMA2_W-1:0];
        ADDR_SIGMA2_1: shadow.sigma2[1] <= write_word[SIGMA2_W-1:0];
        ADDR_SIGMA2_2: shadow.sigma2[2] <= write_word[SIGMA2_W-1:0];
        ADDR_SIGMA2_3: shadow.sigma2[3] <= write_word[SIGMA2_W-1:0];
        ADDR_MOD_HI: begin
          for (int k = 0; k < NARROW_STREAMS; k++) begin
            shadow.modulation[NARROW_STREAMS+k] <= sit_mod_e'(write_word[4*k+:3]);
          end
        end
        ADDR_SIGMA2_4: shadow.sigma2[4] <= write_word[SIGMA2_W-1:0];
        ADDR_SIGMA2_5: shadow.sigma2[5] <= write_word[SIGMA2_W-1:0];
        ADDR_SIGMA2_6: shadow.sigma2[6] <= write_word[SIGMA2_W-1:0];
        ADDR_SIGMA2_7: shadow.sigma2[7] <= write_word[SIGMA2_W-1:0];
        ADDR_LLR: begin
          shadow.llr_scale <= write_word[SCALE_W-1:0];
          shadow.llr_clip  <= write_word[16+:CLIP_W];
        end
        ADDR_LATENCY:  shadow.latency_d <= write_word[D_W-1:0];
        ADDR_CADENCE: begin
          shadow.cadence_c <= write_word[C_W-1:0];
          shadow.n_vec     <= write_word[16+:NVEC_W];
        end
        ADDR_CAP:      shadow.budget_cap <= write_word[CAP_W-1:0];
        ADDR_POOL:     shadow.pool_size <= write_word[POOL_W-1:0];
        ADDR_KBEST:    shadow.kbest_k <= write_word[KB_K_W-1:0];
        default:       ;
      endcase
    end
  end

  // ==========================================================================
  // Pending and applied descriptors
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_desc <= '0;
      pending_flag <= 1'b0;
      applied      <= '0;
      qrd_params   <= '0;
      commit_code  <= CODE_OK;
      applied_any  <= 1'b0;
      last_slot    <= 1'b0;
    end else begin
      if (state == APB_CHECK && check_code != CODE_OK) begin
        commit_code <= check_code;
      end
      if (apply_late) commit_code <= CODE_APPLY;

      if (commit_load) begin
        pending_desc             <= shadow;
        pending_desc.apply_idx   <= commit_apply;
        pending_desc.new_channel <= commit_new_channel;
      end

      if (state == APB_DERIVE && derive_done[0]) begin
        pending_flag          <= 1'b1;
        commit_code           <= CODE_OK;
        qrd_params.n_streams  <= pending_desc.n_streams;
        qrd_params.n_antennas <= pending_desc.n_antennas;
        qrd_params.mmse_en    <= pending_desc.mmse_en;
        qrd_params.sigma2     <= pending_desc.sigma2;
        qrd_params.sigma      <= derived.sigma;
      end

      if (apply_i) begin
        applied[apply_slot_i].desc    <= pending_desc;
        applied[apply_slot_i].derived <= derived;
        pending_flag                  <= 1'b0;
        applied_any                   <= 1'b1;
        last_slot                     <= apply_slot_i;
      end
    end
  end

  assign applied_desc_o             = applied;
  assign qrd_params_o               = qrd_params;
  assign pending_o.pending          = pending_flag;
  assign pending_o.shape.n_streams  = pending_desc.n_streams;
  assign pending_o.shape.n_antennas = pending_desc.n_antennas;
  assign pending_o.kbest            = (pending_desc.budget_policy == BUDGET_KBEST);
  assign pending_o.apply_idx        = pending_desc.apply_idx;
  assign pending_o.new_channel      = pending_desc.new_channel;
  assign pending_o.latency_d        = pending_desc.latency_d;
  assign pending_o.cadence_c        = pending_desc.cadence_c;
  assign pending_o.n_vec            = pending_desc.n_vec;

  // ==========================================================================
  // Interrupts and counter clear
  // ==========================================================================

  logic [IRQ_W-1:0] irq_set;
  logic [IRQ_W-1:0] irq_clear;

  always_comb begin
    irq_set                   = '0;
    irq_set[IRQ_FRAMING]      = events_i.framing_err;
    irq_set[IRQ_BANK]         = events_i.bank_err;
    irq_set[IRQ_CNR]          = events_i.chan_not_ready;
    irq_set[IRQ_LATE]         = events_i.late_dispatch;
    irq_set[IRQ_DEADLINE]     = events_i.deadline_stop;
    irq_set[IRQ_BUDGET]       = events_i.budget_stop;
    irq_set[IRQ_NO_LEAF]      = events_i.no_leaf;
    irq_set[IRQ_LATE_RES]     = events_i.late_result;
    irq_set[IRQ_MISSING]      = events_i.missing;
    irq_set[IRQ_DROP]         = events_i.drop;
    irq_set[IRQ_APPLIED]      = apply_i;
    irq_set[IRQ_COMMIT_ERROR] = ((state == APB_CHECK) && (check_code != CODE_OK)) || apply_late;
  end

  assign irq_clear = (write_ok && word_addr == ADDR_IRQ_STATUS)
                   ? IRQ_W'(pwdata & strobe_mask) & IRQ_VALID : '0;

  // A new event wins over a clear of its bit in the same cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status <= '0;
      irq_enable <= '0;
      clear_q    <= 1'b0;
    end else begin
      irq_status <= (irq_status & ~irq_clear) | irq_set;
      if (write_ok && word_addr == ADDR_IRQ_ENABLE) begin
        irq_enable <= write_word[IRQ_W-1:0] & IRQ_VALID;
      end
      clear_q <= write_ok && (word_addr == ADDR_COUNTER_CLEAR) && pstrb[0] && pwdata[0];
    end
  end

  assign irq         = |(irq_status & irq_enable);
  assign cnt_clear_o = clear_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> psel && penable);
  a_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready);
  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable);
  a_stable_while_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
                   psel && penable && !pready |=> psel && penable && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ));
  a_pending_derived :
  assert property (@(posedge clk) disable iff (!rst_n) pending_flag |-> derive_busy == '0);
  a_apply_needs_pending :
  assert property (@(posedge clk) disable iff (!rst_n) apply_i |-> pending_flag);
  a_derive_lockstep :
  assert property (@(posedge clk) disable iff (!rst_n) derive_done == '0 || derive_done == '1);
  a_irq_status_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (irq_status & ~IRQ_VALID) == '0);
  a_pending_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
                   pending_flag |-> (pending_desc.n_streams != '0)
                   && (32'(pending_desc.n_streams) <= CFG.MAX_STREAMS)
                   && !too_wide(
      pending_desc.n_streams, pending_desc.modulation
  ));
  a_pending_kbest :
  assert property (@(posedge clk) disable iff (!rst_n)
                   pending_flag && pending_o.kbest |->
                   (pending_desc.kbest_k != '0) && (32'(pending_desc.kbest_k) <= KB_K_MAX)
                   && (32'(pending_desc.cadence_c) >= KB_CADENCE_MIN)
                   && (32'(pending_desc.latency_d) >= D_KB_MIN));

  // Commit handoff to the input
  a_busy_state :
  assert property (@(posedge clk) disable iff (!rst_n)
                   commit_busy == (state inside {APB_CHECK, APB_LOAD, APB_DERIVE}));
  a_busy_not_ready :
  assert property (@(posedge clk) disable iff (!rst_n) commit_busy |-> !pready);
  a_busy_ends_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) commit_busy ##1 !commit_busy |-> pready);
  a_symbol_event :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cur_sym_i == $past(cur_sym_i) + SYM_W'($past(events_i.symbol_in)));
  a_second_check :
  assert property (@(posedge clk) disable iff (!rst_n)
                   state == APB_LOAD |-> apply_late == apply_distance[SYM_W-1]);
  a_late_nothing_loaded :
  assert property (@(posedge clk) disable iff (!rst_n)
                   apply_late |=> pready && pslverr && (commit_code == CODE_APPLY)
                   && irq_status[IRQ_COMMIT_ERROR] && !pending_flag && $stable(pending_desc)
                   && (derive_busy == '0));
`endif

endmodule
