// ============================================================================
// sit_tb_regs.svh : Register offsets and codes for the testbench
// ============================================================================

// ============================================================================
// Offsets
// ============================================================================

localparam int REG_ID = 'h000;
localparam int REG_VERSION = 'h004;
localparam int REG_PARAMS = 'h008;
localparam int REG_PARAMS2 = 'h034;
localparam int REG_STATUS = 'h010;
localparam int REG_IRQ_STATUS = 'h014;
localparam int REG_IRQ_ENABLE = 'h018;
localparam int REG_SYMBOL = 'h01C;
localparam int REG_BANK = 'h020;
localparam int REG_COMMIT = 'h024;
localparam int REG_COMMIT_STATUS = 'h028;
localparam int REG_COUNTER_CLEAR = 'h02C;
localparam int REG_KB_PARAMS = 'h030;
localparam int REG_CFG = 'h040;
localparam int REG_MOD = 'h044;
localparam int REG_SIGMA2_0 = 'h048;
localparam int REG_LLR = 'h058;
localparam int REG_LATENCY = 'h05C;
localparam int REG_CADENCE = 'h060;
localparam int REG_CAP = 'h064;
localparam int REG_POOL = 'h068;
localparam int REG_KBEST = 'h06C;
localparam int REG_MOD_HI = 'h0E0;
localparam int REG_SIGMA2_4 = 'h0E4;
localparam int REG_LABEL_I_0 = 'h080;
localparam int REG_LABEL_Q_0 = 'h100;
localparam int REG_COUNTER_0 = 'h200;

localparam int LABEL_WORDS = 21;
localparam int COUNTERS = 16;

// ============================================================================
// Codes
// ============================================================================

localparam int ID_VALUE = 'h53495453;
localparam int VERSION_VALUE = 'h00030000;

localparam int COMMIT_OK = 0;
localparam int COMMIT_STROBE = 1;
localparam int COMMIT_PENDING = 2;
localparam int COMMIT_SHAPE = 3;
localparam int COMMIT_MODULATION = 4;
localparam int COMMIT_NOISE = 5;
localparam int COMMIT_TIMING = 6;
localparam int COMMIT_CLIP = 7;
localparam int COMMIT_BUDGET = 8;
localparam int COMMIT_APPLY = 9;
localparam int COMMIT_WIDE_MOD = 10;
localparam int COMMIT_KBEST_K = 11;
localparam int COMMIT_KBEST_RATE = 12;

// K-best policy
localparam int BUDGET_POLICY_KBEST = 3;
localparam int KBEST_RESET = 16;
localparam int KBEST_LATENCY = 1344;
localparam int KBEST_D_MIN = KBEST_LATENCY + 160;
localparam int KBEST_FRAME = 16;

// Highest modulation code of five to eight streams (64-QAM)
localparam int WIDE_TOP_MODULATION = 3;

localparam int CNT_FRAMING_IDX = 0;
localparam int CNT_BANK_IDX = 1;
localparam int CNT_CNR_IDX = 2;
localparam int CNT_HOLD_IDX = 3;
localparam int CNT_SYMBOLS_IDX = 4;
localparam int CNT_VEC_IN_IDX = 5;
localparam int CNT_LATE_IDX = 6;
localparam int CNT_DEADLINE_IDX = 7;
localparam int CNT_BUDGET_IDX = 8;
localparam int CNT_NO_LEAF_IDX = 9;
localparam int CNT_LATE_RES_IDX = 10;
localparam int CNT_MISSING_IDX = 11;
localparam int CNT_DROP_IDX = 12;
localparam int CNT_VEC_OUT_IDX = 13;
localparam int CNT_MARGIN_IDX = 14;

// Access completion, in cycles after the setup cycle
localparam int APB_DONE_FAIL = 2;
localparam int APB_DONE_COMMIT = 85;
