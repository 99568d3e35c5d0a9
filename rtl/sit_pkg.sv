// ============================================================================
// sit_pkg.sv : Situla-SD shared types and constants
// ============================================================================

package sit_pkg;

  // ==========================================================================
  // Configuration
  // ==========================================================================

  typedef struct packed {
    int unsigned NUM_ENGINES;
    int unsigned NUM_CONTEXTS;
    int unsigned MAX_STREAMS;
    int unsigned MAX_ANTENNAS;
    int unsigned NUM_SUBCARRIERS;
    int unsigned QUEUE_DEPTH;
    int unsigned ROB_DEPTH;
    int unsigned ROB_SLACK;
    int unsigned CHAN_FIFO_MATRICES;
    int unsigned DATA_FIFO_VECTORS;
    int unsigned NUM_LANES;
  } sit_cfg_t;

  localparam sit_cfg_t SIT_CFG_DEFAULT = '{
      NUM_ENGINES: 16,
      NUM_CONTEXTS: 4,
      MAX_STREAMS: 8,
      MAX_ANTENNAS: 8,
      NUM_SUBCARRIERS: 1024,
      QUEUE_DEPTH: 1024,
      ROB_DEPTH: 256,
      ROB_SLACK: 16,
      CHAN_FIFO_MATRICES: 2,
      DATA_FIFO_VECTORS: 8,
      NUM_LANES: 3
  };

  // Reduced build for most random tests
  localparam sit_cfg_t SIT_CFG_SMALL = '{
      NUM_ENGINES: 2,
      NUM_CONTEXTS: 4,
      MAX_STREAMS: 8,
      MAX_ANTENNAS: 8,
      NUM_SUBCARRIERS: 64,
      QUEUE_DEPTH: 64,
      ROB_DEPTH: 64,
      ROB_SLACK: 16,
      CHAN_FIFO_MATRICES: 2,
      DATA_FIFO_VECTORS: 8,
      NUM_LANES: 1
  };

  // ==========================================================================
  // Sizes fixed by the ports
  // ==========================================================================

  localparam int unsigned STREAMS = 8;
  localparam int unsigned ANTENNAS = 8;
  localparam int unsigned LEVELS = 2 * STREAMS;
  localparam int unsigned STREAM_W = 4;
  localparam int unsigned LEVEL_W = 5;
  localparam int unsigned PERM_W = 3;
  localparam int unsigned ROW_PAIR_W = 2;
  localparam int unsigned OFF_DIAG = STREAMS * (STREAMS - 1) / 2;
  localparam int unsigned LLR_COUNT = 48;
  localparam int unsigned LLR_W = 8;
  localparam int unsigned MAX_PAM_BITS = 6;
  localparam int unsigned LABEL_BITS = 642;

  // Byte layout of the output beat: 12 bytes per stream up to four streams,
  // 6 bytes per stream from five to eight
  localparam int unsigned NARROW_STREAMS = 4;
  localparam int unsigned BITS_PER_STR = 12;
  localparam int unsigned BITS_PER_STR_WIDE = 6;

  // Tree bit mapping: 6 bits per level up to 8 levels, 3 bits up to 16
  localparam int unsigned NARROW_LEVELS = 2 * NARROW_STREAMS;
  localparam int unsigned LEVEL_BITS = 6;
  localparam int unsigned LEVEL_BITS_WIDE = 3;

  localparam int unsigned S_DATA_W = 256;
  localparam int unsigned S_USER_W = 17;
  localparam int unsigned M_DATA_W = LLR_COUNT * LLR_W;
  localparam int unsigned M_USER_W = 32;
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  localparam int unsigned SAMPLE_W = 16;
  localparam int unsigned TIME_W = 32;
  localparam int unsigned SYM_W = 16;
  localparam int unsigned SC_W = 10;
  localparam int unsigned NVEC_W = 11;
  localparam int unsigned SLOT_W = 16;
  localparam int unsigned D_W = 16;
  localparam int unsigned C_W = 8;
  localparam int unsigned CAP_W = 16;
  localparam int unsigned POOL_W = 24;
  localparam int unsigned PASS_W = 24;

  // ==========================================================================
  // Fixed-point formats (total width, fraction bits)
  // ==========================================================================

  // Input samples H and y, signed Q3.12
  localparam int unsigned IN_FRAC = 12;

  // Noise variance and its square root, unsigned Q4.16
  localparam int unsigned SIGMA2_W = 20;
  localparam int unsigned SIGMA2_FRAC = 16;
  localparam int unsigned SIGMA_W = 20;
  localparam int unsigned SIGMA_FRAC = 16;

  // Q^H entries, signed Q1.14
  localparam int unsigned QH_W = 16;
  localparam int unsigned QH_FRAC = 14;

  // R entries, signed Q5.14, diagonal unsigned Q6.14
  localparam int unsigned R_W = 20;
  localparam int unsigned R_FRAC = 14;

  // Reciprocal of the R diagonal, unsigned Q12.12, saturating
  localparam int unsigned INV_R_W = 24;
  localparam int unsigned INV_R_FRAC = 12;

  // Metric domain: rotated samples, residuals and coefficients
  localparam int unsigned Z_W = 28;
  localparam int unsigned Z_FRAC = 16;
  localparam int unsigned G_W = 22;
  localparam int unsigned G_FRAC = 16;
  localparam int unsigned A_W = 24;
  localparam int unsigned A_FRAC = 16;

  // Lattice domain: centers and normalized coefficients
  localparam int unsigned CTR_W = 20;
  localparam int unsigned CTR_FRAC = 10;
  localparam int unsigned AN_W = 24;
  localparam int unsigned AN_FRAC = 10;

  // Partial Euclidean distances and metrics, unsigned, saturating
  localparam int unsigned PED_W = 40;
  localparam int unsigned PED_FRAC = 20;
  localparam logic [PED_W-1:0] PED_MAX = '1;

  // Lattice point, odd integer in [-(M-1), M-1], or 0
  localparam int unsigned PT_W = 8;
  localparam int unsigned PT_IDX_W = 6;

  // LLR scale Q8.8, multiplier Q20.12
  localparam int unsigned SCALE_W = 16;
  localparam int unsigned SCALE_FRAC = 8;
  localparam int unsigned MULT_W = 32;
  localparam int unsigned MULT_FRAC = 12;
  localparam int unsigned CLIP_W = 7;

  // ==========================================================================
  // Timing constants (cycles)
  // ==========================================================================

  localparam int unsigned RESULT_BEATS = 4;
  localparam int unsigned L_TAIL = 40;
  localparam int unsigned LEAF_BASE = 16;
  localparam int unsigned D_MIN = 160;
  localparam int unsigned C_MIN = 4;
  localparam int unsigned ROT_INTERVAL = 4;

  // ==========================================================================
  // K-best mode
  // ==========================================================================

  localparam int unsigned KB_K_W = 5;
  localparam int unsigned KB_K_MAX = 16;
  localparam int unsigned KB_LANE_W = 2;
  localparam int unsigned KB_STAGES = 16;
  localparam int unsigned KB_TURNS = 16;
  localparam int unsigned KB_SLOTS = 4;
  localparam int unsigned KB_FRAME = 16;
  localparam int unsigned KB_PERIOD = 80;
  localparam int unsigned L_KB = 1344;

  // Decided erasures waiting for their slot gate or the erasure port
  localparam int unsigned ERS_QUEUE_DEPTH = 128;
  localparam int unsigned D_KB_MIN = L_KB + D_MIN;

  // Shortest cadence of a K-best descriptor: a lane takes one vector per frame
  function automatic int unsigned kb_cadence_min(input int unsigned lanes);
    return (KB_FRAME + lanes - 1) / lanes;
  endfunction

  // ==========================================================================
  // Modulation
  // ==========================================================================

  typedef enum logic [2:0] {
    MOD_BPSK    = 3'd0,
    MOD_QPSK    = 3'd1,
    MOD_QAM16   = 3'd2,
    MOD_QAM64   = 3'd3,
    MOD_QAM256  = 3'd4,
    MOD_QAM1024 = 3'd5,
    MOD_QAM4096 = 3'd6
  } sit_mod_e;

  typedef enum logic [1:0] {
    BUDGET_UNLIMITED = 2'd0,
    BUDGET_CAP       = 2'd1,
    BUDGET_POOLED    = 2'd2,
    BUDGET_KBEST     = 2'd3
  } sit_budget_e;

  // Bits per axis: I then Q; BPSK Q axis is the single point 0
  function automatic logic [2:0] pam_bits_i(input sit_mod_e modulation);
    case (modulation)
      MOD_BPSK, MOD_QPSK: return 3'd1;
      MOD_QAM16:          return 3'd2;
      MOD_QAM64:          return 3'd3;
      MOD_QAM256:         return 3'd4;
      MOD_QAM1024:        return 3'd5;
      default:            return 3'd6;
    endcase
  endfunction

  function automatic logic [2:0] pam_bits_q(input sit_mod_e modulation);
    return (modulation == MOD_BPSK) ? 3'd0 : pam_bits_i(modulation);
  endfunction

  // Label table offset of a PAM size with the given bits per point
  function automatic int unsigned label_offset(input logic [2:0] bits);
    case (bits)
      3'd1:    return 0;
      3'd2:    return 2;
      3'd3:    return 10;
      3'd4:    return 34;
      3'd5:    return 98;
      3'd6:    return 258;
      default: return 0;
    endcase
  endfunction

  // Constellation scale K = 1/sqrt(E), unsigned Q0.16
  localparam int unsigned K_W = 17;
  localparam int unsigned K_FRAC = 16;

  function automatic logic [K_W-1:0] k_mod(input sit_mod_e modulation);
    case (modulation)
      MOD_BPSK:    return 17'd65536;
      MOD_QPSK:    return 17'd46341;
      MOD_QAM16:   return 17'd20724;
      MOD_QAM64:   return 17'd10112;
      MOD_QAM256:  return 17'd5026;
      MOD_QAM1024: return 17'd2510;
      default:     return 17'd1254;
    endcase
  endfunction

  // Inverse scale sqrt(E), unsigned Q6.10
  localparam int unsigned INV_K_W = 16;
  localparam int unsigned INV_K_FRAC = 10;

  function automatic logic [INV_K_W-1:0] inv_k_mod(input sit_mod_e modulation);
    case (modulation)
      MOD_BPSK:    return 16'd1024;
      MOD_QPSK:    return 16'd1448;
      MOD_QAM16:   return 16'd3238;
      MOD_QAM64:   return 16'd6636;
      MOD_QAM256:  return 16'd13351;
      MOD_QAM1024: return 16'd26742;
      default:     return 16'd53503;
    endcase
  endfunction

  // ==========================================================================
  // Descriptor
  // ==========================================================================

  typedef struct packed {
    logic [STREAM_W-1:0]              n_streams;
    logic [3:0]                       n_antennas;
    sit_mod_e [STREAMS-1:0]           modulation;
    logic [STREAMS-1:0][SIGMA2_W-1:0] sigma2;
    logic                             mmse_en;
    logic                             soft_en;
    logic                             early_keep;
    logic [SCALE_W-1:0]               llr_scale;
    logic [CLIP_W-1:0]                llr_clip;
    logic [LABEL_BITS-1:0]            label_i;
    logic [LABEL_BITS-1:0]            label_q;
    sit_budget_e                      budget_policy;
    logic [KB_K_W-1:0]                kbest_k;
    logic [CAP_W-1:0]                 budget_cap;
    logic [POOL_W-1:0]                pool_size;
    logic [D_W-1:0]                   latency_d;
    logic [C_W-1:0]                   cadence_c;
    logic [NVEC_W-1:0]                n_vec;
    logic [SYM_W-1:0]                 apply_idx;
    logic                             new_channel;
  } sit_desc_t;

  // Derived at commit
  typedef struct packed {
    logic [STREAMS-1:0][SIGMA_W-1:0] sigma;
    logic [STREAMS-1:0][MULT_W-1:0]  llr_mult;
    logic [STREAMS-1:0][PED_W-1:0]   clip_metric;
  } sit_derived_t;

  typedef struct packed {
    sit_desc_t    desc;
    sit_derived_t derived;
  } sit_desc_full_t;

  // Bit-label tables of one applied descriptor
  typedef struct packed {
    logic [LABEL_BITS-1:0] label_i;
    logic [LABEL_BITS-1:0] label_q;
  } sit_labels_t;

  // Channel-path parameters latched at the first beat of an upload
  typedef struct packed {
    logic [STREAM_W-1:0]              n_streams;
    logic [3:0]                       n_antennas;
    logic                             mmse_en;
    logic [STREAMS-1:0][SIGMA2_W-1:0] sigma2;
    logic [STREAMS-1:0][SIGMA_W-1:0]  sigma;
  } sit_qrd_params_t;

  // Stream and antenna counts of a descriptor or of a bank's upload
  typedef struct packed {
    logic [STREAM_W-1:0] n_streams;
    logic [3:0]          n_antennas;
  } sit_shape_t;

  // Descriptor handoff between sit_regs and sit_ingress
  typedef struct packed {
    logic              pending;
    sit_shape_t        shape;
    logic              kbest;
    logic [SYM_W-1:0]  apply_idx;
    logic              new_channel;
    logic [D_W-1:0]    latency_d;
    logic [C_W-1:0]    cadence_c;
    logic [NVEC_W-1:0] n_vec;
  } sit_pending_t;

  // Commit in check or derivation, from sit_regs to sit_ingress
  typedef struct packed {
    logic             busy;
    logic [SYM_W-1:0] apply_idx;
  } sit_commit_t;

  // ==========================================================================
  // Input framing
  // ==========================================================================

  localparam int unsigned TU_KIND = 0;
  localparam int unsigned TU_SOS = 1;
  localparam int unsigned TU_FIRST = 2;
  localparam int unsigned TU_LAST = 3;
  localparam int unsigned TU_COL = 4;
  localparam int unsigned TU_SC = 6;

  localparam int unsigned TU_COL_HI = 16;

  typedef struct packed {
    logic            column_hi;
    logic [SC_W-1:0] subcarrier;
    logic [1:0]      column;
    logic            upload_last;
    logic            upload_first;
    logic            sos;
    logic            channel;
  } sit_s_user_t;

  typedef struct packed {
    logic             prev_dropped;
    logic             early_stop;
    logic             missing;
    logic             erasure;
    logic [SC_W-1:0]  vec_idx;
    logic [SYM_W-1:0] sym_idx;
  } sit_m_user_body_t;

  // ==========================================================================
  // Vector tag, carried from ingress to egress
  // ==========================================================================

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [SYM_W-1:0]  sym_idx;
    logic [SC_W-1:0]   vec_idx;
    logic              desc_slot;
    logic              bank;
    logic              pool_sel;
    logic              chan_bad;
    logic [TIME_W-1:0] t_slot;
  } sit_tag_t;

  // ==========================================================================
  // Unit interfaces
  // ==========================================================================

  // ingress -> qrd: one column beat of a well-formed matrix, or an end token
  typedef struct packed {
    logic [ANTENNAS-1:0][1:0][SAMPLE_W-1:0] column;
    logic [PERM_W-1:0]                      col_idx;
    logic [SC_W-1:0]                        subcarrier;
    logic                                   bank;
    logic                                   end_only;
    logic                                   upload_last;
    sit_qrd_params_t                        params;
  } sit_chan_req_t;

  // R record, one per bank and subcarrier
  typedef struct packed {
    logic [STREAMS-1:0][R_W-1:0]       r_diag;
    logic [STREAMS-1:0][INV_R_W-1:0]   inv_r;
    logic [OFF_DIAG-1:0][1:0][R_W-1:0] r_off;
    logic [STREAMS-1:0][PERM_W-1:0]    perm;
  } sit_rrec_t;

  // qrd -> chmem: one matrix result, or an end token
  typedef struct packed {
    logic [STREAMS-1:0][ANTENNAS-1:0][1:0][QH_W-1:0] qh;
    sit_rrec_t                                       rrec;
    logic [SC_W-1:0]                                 subcarrier;
    logic                                            bank;
    logic                                            end_only;
    logic                                            upload_last;
  } sit_qrd_rsp_t;

  // ingress -> rot: one data vector
  typedef struct packed {
    logic [ANTENNAS-1:0][1:0][SAMPLE_W-1:0] y;
    sit_tag_t                               tag;
  } sit_vec_req_t;

  // rot -> sched: rotated vector
  typedef struct packed {
    logic [STREAMS-1:0][1:0][Z_W-1:0] ytilde;
    sit_tag_t                         tag;
  } sit_rvec_t;

  // ingress -> sched, reorder, regs: one admitted symbol
  typedef struct packed {
    logic [SYM_W-1:0]  sym_idx;
    logic [SLOT_W-1:0] slot_base;
    logic [NVEC_W-1:0] n_vec;
    logic [TIME_W-1:0] t_first;
    logic [C_W-1:0]    cadence_c;
    logic              desc_slot;
    logic              bank;
    logic              pool_sel;
    logic              chan_bad;
  } sit_sym_info_t;

  // sched -> tse: context load
  typedef struct packed {
    logic [LEVEL_W-1:0]                 n_levels;
    logic [LEVELS-1:0][2:0]             pam_bits;
    logic [STREAMS-1:0][G_W-1:0]        g;
    logic [OFF_DIAG-1:0][1:0][A_W-1:0]  a;
    logic [OFF_DIAG-1:0][1:0][AN_W-1:0] a_norm;
    logic [LEVELS-1:0][CTR_W-1:0]       center;
    logic [LEVELS-1:0][Z_W-1:0]         resid;
    logic                               soft_en;
    logic [STREAMS-1:0][PED_W-1:0]      clip_metric;
    logic [CAP_W-1:0]                   cap;
    logic                               cap_en;
    logic [KB_K_W-1:0]                  kb_k;
    logic [STREAMS-1:0][PERM_W-1:0]     perm;
    sit_tag_t                           tag;
  } sit_ctx_load_t;

  // Stop causes
  typedef struct packed {
    logic deadline;
    logic budget;
  } sit_stop_t;

  // Result header, repeated on every beat
  typedef struct packed {
    sit_tag_t                        tag;
    logic [STREAMS-1:0][PERM_W-1:0]  perm;
    logic [LEVELS-1:0][PT_IDX_W-1:0] ml_idx;
    logic [PED_W-1:0]                lambda_ml;
    logic [PASS_W-1:0]               passes;
    logic                            erasure;
    logic                            no_leaf;
    logic                            chan_bad;
    logic                            late;
    logic                            deadline_stop;
    logic                            budget_stop;
  } sit_res_head_t;

  // tse or sched -> llr: one of four result beats
  typedef struct packed {
    sit_res_head_t                      head;
    logic [1:0]                         beat;
    logic [BITS_PER_STR-1:0][PED_W-1:0] cbar;
  } sit_result_t;

  // llr -> reorder: one output beat for its slot
  typedef struct packed {
    logic [LLR_COUNT-1:0][LLR_W-1:0] llr;
    sit_tag_t                        tag;
    logic                            erasure;
    logic                            early_stop;
  } sit_llr_beat_t;

  // ==========================================================================
  // Search engine internals
  // ==========================================================================

  // Enumerator state: highest and lowest index so far, side of the last one
  typedef struct packed {
    logic [PT_IDX_W-1:0] hi;
    logic [PT_IDX_W-1:0] lo;
    logic                last_up;
  } sit_order_t;

  typedef logic [LEVELS-1:0][PT_IDX_W-1:0] sit_path_t;
  typedef logic [LEVELS-1:0][MAX_PAM_BITS-1:0] sit_path_labels_t;
  typedef logic [LEVELS-1:0][Z_W-1:0] sit_resid_t;
  typedef logic [LEVELS-1:0][CTR_W-1:0] sit_center_t;

  // Child or next sibling formed by a pass
  typedef struct packed {
    logic                    exists;
    sit_order_t              order;
    logic [PED_W-1:0]        ped;
    logic [MAX_PAM_BITS-1:0] label;
    sit_resid_t              z;
    sit_center_t             c;
  } sit_tse_node_t;

  // Node of a pass and its children, entering the last stage
  typedef struct packed {
    logic [PED_W-1:0] ped;
    sit_resid_t       own_z;
    sit_center_t      own_c;
    logic             ordered;
    sit_tse_node_t    best;
    sit_tse_node_t    second;
    sit_tse_node_t    sibling;
  } sit_tse_pass_t;

  // Leaf event of a soft search
  typedef struct packed {
    logic [1:0]                    ctx;
    logic                          accepted;
    logic [PED_W-1:0]              leaf_ped;
    logic [PED_W-1:0]              radius;
    sit_path_labels_t              differ;
    logic [STREAMS-1:0][PED_W-1:0] clamp;
    sit_path_labels_t              parent_labels;
  } sit_tse_event_t;

  // ==========================================================================
  // K-best lane internals
  // ==========================================================================

  // Per-vector constants of the leaf unit, given once before its leaves
  typedef struct packed {
    sit_tag_t                       tag;
    logic [STREAMS-1:0][PERM_W-1:0] perm;
    logic                           soft_en;
    logic [LEVEL_W-1:0]             n_levels;
    logic [LEVELS-1:0][2:0]         pam_bits;
    logic [STREAMS-1:0][PED_W-1:0]  clip_metric;
    logic [TIME_W-1:0]              release_time;
  } sit_kb_vec_t;

  // Leaf of the list: point index per level, zero at levels not on the path
  typedef struct packed {
    sit_path_t        path;
    logic [PED_W-1:0] ped;
  } sit_kb_leaf_t;

  // ==========================================================================
  // Events and counters
  // ==========================================================================

  typedef struct packed {
    logic framing_err;
    logic bank_err;
    logic chan_not_ready;
    logic admit_hold;
    logic symbol_in;
    logic vector_in;
    logic late_dispatch;
    logic deadline_stop;
    logic budget_stop;
    logic no_leaf;
    logic late_result;
    logic missing;
    logic drop;
    logic vector_out;
    logic pool_exhausted;
  } sit_events_t;

  typedef enum logic [3:0] {
    CNT_FRAMING    = 4'd0,
    CNT_BANK       = 4'd1,
    CNT_CNR        = 4'd2,
    CNT_HOLD       = 4'd3,
    CNT_SYMBOLS    = 4'd4,
    CNT_VEC_IN     = 4'd5,
    CNT_LATE       = 4'd6,
    CNT_DEADLINE   = 4'd7,
    CNT_BUDGET     = 4'd8,
    CNT_NO_LEAF    = 4'd9,
    CNT_LATE_RES   = 4'd10,
    CNT_MISSING    = 4'd11,
    CNT_DROP       = 4'd12,
    CNT_VEC_OUT    = 4'd13,
    CNT_MIN_MARGIN = 4'd14,
    CNT_POOL       = 4'd15
  } sit_counter_e;

  localparam int unsigned NUM_COUNTERS = 16;

  // ==========================================================================
  // Channel bank states
  // ==========================================================================

  typedef enum logic [2:0] {
    BANK_FREE     = 3'd0,
    BANK_LOADING  = 3'd1,
    BANK_LOADED   = 3'd2,
    BANK_ACTIVE   = 3'd3,
    BANK_DRAINING = 3'd4
  } sit_bank_e;

endpackage
