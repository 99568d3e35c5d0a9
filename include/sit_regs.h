/* ============================================================================
 * sit_regs.h : Situla-SD register offsets, fields and codes
 * ============================================================================
 */

#ifndef SIT_REGS_H
#define SIT_REGS_H

/* ============================================================================
 * Identification
 * ============================================================================
 */

#define SIT_ID_VALUE                0x53495453u
#define SIT_VERSION_MAJOR           3u
#define SIT_VERSION_MINOR           0u
#define SIT_VERSION_VALUE           0x00030000u  /* release 3.0 */

/* ============================================================================
 * Register offsets, relative to the port base
 * ============================================================================
 */

#define SIT_REG_ID                  0x000u
#define SIT_REG_VERSION             0x004u
#define SIT_REG_PARAMS              0x008u
#define SIT_REG_STATUS              0x010u
#define SIT_REG_IRQ_STATUS          0x014u
#define SIT_REG_IRQ_ENABLE          0x018u
#define SIT_REG_SYMBOL              0x01Cu
#define SIT_REG_BANK                0x020u
#define SIT_REG_COMMIT              0x024u
#define SIT_REG_COMMIT_STATUS       0x028u
#define SIT_REG_COUNTER_CLEAR       0x02Cu
#define SIT_REG_KB_PARAMS           0x030u
#define SIT_REG_PARAMS2             0x034u

#define SIT_REG_CFG                 0x040u
#define SIT_REG_MOD                 0x044u
#define SIT_REG_SIGMA2_0            0x048u
#define SIT_REG_SIGMA2_1            0x04Cu
#define SIT_REG_SIGMA2_2            0x050u
#define SIT_REG_SIGMA2_3            0x054u
#define SIT_REG_LLR                 0x058u
#define SIT_REG_LATENCY             0x05Cu
#define SIT_REG_CADENCE             0x060u
#define SIT_REG_CAP                 0x064u
#define SIT_REG_POOL                0x068u
#define SIT_REG_KBEST               0x06Cu

#define SIT_LABEL_BITS              642u
#define SIT_LABEL_WORDS             21u
#define SIT_REG_LABEL_I_0           0x080u
#define SIT_REG_LABEL_I(w)          (SIT_REG_LABEL_I_0 + 4u * (unsigned)(w))
/* Streams 4 to 7, in words left free above the I-axis label table */
#define SIT_REG_MOD_HI              0x0E0u
#define SIT_REG_SIGMA2_4            0x0E4u
#define SIT_REG_SIGMA2_5            0x0E8u
#define SIT_REG_SIGMA2_6            0x0ECu
#define SIT_REG_SIGMA2_7            0x0F0u

#define SIT_REG_LABEL_Q_0           0x100u
#define SIT_REG_LABEL_Q(w)          (SIT_REG_LABEL_Q_0 + 4u * (unsigned)(w))

#define SIT_NUM_COUNTERS            16u
#define SIT_REG_COUNTER_0           0x200u
#define SIT_REG_COUNTER(i)          (SIT_REG_COUNTER_0 + 4u * (unsigned)(i))

/* Modulation and noise variance registers of stream k, 0 to 7 */
#define SIT_REG_MOD_OF(k)           ((unsigned)(k) < 4u ? SIT_REG_MOD : SIT_REG_MOD_HI)
#define SIT_REG_SIGMA2(k)           ((unsigned)(k) < 4u \
                                     ? SIT_REG_SIGMA2_0 + 4u * (unsigned)(k) \
                                     : SIT_REG_SIGMA2_4 + 4u * ((unsigned)(k) - 4u))

/* ============================================================================
 * Status and control fields
 * ============================================================================
 */

#define SIT_PARAMS_ENGINES_SHIFT    0u
#define SIT_PARAMS_ENGINES_MASK     0x000000FFu
#define SIT_PARAMS_CONTEXTS_SHIFT   8u
#define SIT_PARAMS_CONTEXTS_MASK    0x0000FF00u
#define SIT_PARAMS_SUBCARRIERS_SHIFT 16u
#define SIT_PARAMS_SUBCARRIERS_MASK 0xFFFF0000u

#define SIT_PARAMS2_STREAMS_SHIFT   0u
#define SIT_PARAMS2_STREAMS_MASK    0x0000000Fu
#define SIT_PARAMS2_ANTENNAS_SHIFT  4u
#define SIT_PARAMS2_ANTENNAS_MASK   0x000000F0u

#define SIT_KB_PARAMS_LANES_SHIFT   0u
#define SIT_KB_PARAMS_LANES_MASK    0x0000000Fu
#define SIT_KB_PARAMS_CADENCE_MIN_SHIFT 8u
#define SIT_KB_PARAMS_CADENCE_MIN_MASK 0x0000FF00u
#define SIT_KB_PARAMS_LATENCY_SHIFT 16u
#define SIT_KB_PARAMS_LATENCY_MASK  0xFFFF0000u

#define SIT_STATUS_PENDING_SHIFT    0u
#define SIT_STATUS_PENDING_MASK     0x00000001u
#define SIT_STATUS_APPLIED_SHIFT    1u
#define SIT_STATUS_APPLIED_MASK     0x00000002u
#define SIT_STATUS_SLOT_SHIFT       2u
#define SIT_STATUS_SLOT_MASK        0x00000004u
#define SIT_STATUS_CODE_SHIFT       8u
#define SIT_STATUS_CODE_MASK        0x00000F00u

#define SIT_SYMBOL_INDEX_SHIFT      0u
#define SIT_SYMBOL_INDEX_MASK       0x0000FFFFu

#define SIT_BANK_BANK0_SHIFT        0u
#define SIT_BANK_BANK0_MASK         0x00000007u
#define SIT_BANK_BANK1_SHIFT        4u
#define SIT_BANK_BANK1_MASK         0x00000070u
#define SIT_BANK_ACTIVE_SHIFT       8u
#define SIT_BANK_ACTIVE_MASK        0x00000100u

#define SIT_COMMIT_APPLY_SHIFT      0u
#define SIT_COMMIT_APPLY_MASK       0x0000FFFFu
#define SIT_COMMIT_NEW_CHANNEL_SHIFT 16u
#define SIT_COMMIT_NEW_CHANNEL_MASK 0x00010000u

#define SIT_COMMIT_STATUS_CODE_SHIFT 0u
#define SIT_COMMIT_STATUS_CODE_MASK 0x0000000Fu

#define SIT_COUNTER_CLEAR_SHIFT     0u
#define SIT_COUNTER_CLEAR_MASK      0x00000001u

/* ============================================================================
 * Descriptor shadow fields
 * ============================================================================
 */

#define SIT_CFG_STREAMS_SHIFT       0u
#define SIT_CFG_STREAMS_MASK        0x0000000Fu
#define SIT_CFG_ANTENNAS_SHIFT      4u
#define SIT_CFG_ANTENNAS_MASK       0x000000F0u
#define SIT_CFG_MMSE_SHIFT          8u
#define SIT_CFG_MMSE_MASK           0x00000100u
#define SIT_CFG_SOFT_SHIFT          9u
#define SIT_CFG_SOFT_MASK           0x00000200u
#define SIT_CFG_EARLY_KEEP_SHIFT    10u
#define SIT_CFG_EARLY_KEEP_MASK     0x00000400u
#define SIT_CFG_BUDGET_SHIFT        12u
#define SIT_CFG_BUDGET_MASK         0x00003000u

/* Stream k modulation code at bits 4j+2:4j of SIT_REG_MOD_OF(k), j = k mod 4 */
#define SIT_MOD_SHIFT(k)            (4u * ((unsigned)(k) & 3u))
#define SIT_MOD_MASK(k)             (0x7u << SIT_MOD_SHIFT(k))

#define SIT_SIGMA2_SHIFT            0u
#define SIT_SIGMA2_MASK             0x000FFFFFu

#define SIT_LLR_SCALE_SHIFT         0u
#define SIT_LLR_SCALE_MASK          0x0000FFFFu
#define SIT_LLR_CLIP_SHIFT          16u
#define SIT_LLR_CLIP_MASK           0x007F0000u

#define SIT_LATENCY_D_SHIFT         0u
#define SIT_LATENCY_D_MASK          0x0000FFFFu

#define SIT_CADENCE_C_SHIFT         0u
#define SIT_CADENCE_C_MASK          0x000000FFu
#define SIT_CADENCE_NVEC_SHIFT      16u
#define SIT_CADENCE_NVEC_MASK       0x07FF0000u

#define SIT_CAP_SHIFT               0u
#define SIT_CAP_MASK                0x0000FFFFu

#define SIT_POOL_SHIFT              0u
#define SIT_POOL_MASK               0x00FFFFFFu

#define SIT_KBEST_K_SHIFT           0u
#define SIT_KBEST_K_MASK            0x0000001Fu

/* Budget reset values: pooled policy, largest cap, 16 engines x 6,400 cycles */
#define SIT_CFG_RESET               0x00002000u
#define SIT_CAP_RESET               0x0000FFFFu
#define SIT_POOL_RESET              0x00019000u
#define SIT_KBEST_RESET             0x00000010u  /* K = 16 */

/* Build and status values after reset */
#define SIT_PARAMS_DEFAULT          0x04000410u  /* 16 engines, 4 contexts, 1,024 vectors */
#define SIT_PARAMS_SMALL            0x00400402u  /* 2 engines, 4 contexts, 64 vectors */
#define SIT_PARAMS2_VALUE           0x00000088u
#define SIT_KB_PARAMS_DEFAULT       0x05400603u  /* 3 lanes, cadence 6, latency 1,344 */
#define SIT_KB_PARAMS_SMALL         0x05401001u  /* 1 lane, cadence 16, latency 1,344 */
#define SIT_BANK_RESET              0x00000100u  /* both banks free, bank 1 active */
#define SIT_MIN_MARGIN_RESET        0xFFFFFFFFu

/* Limits checked at commit */
#define SIT_MAX_STREAMS             8u
#define SIT_MAX_ANTENNAS            8u
#define SIT_NARROW_STREAMS          4u
#define SIT_WIDE_MAX_MOD            3u  /* 64-QAM above four streams */
#define SIT_D_MIN                   160u
#define SIT_C_MIN                   4u
#define SIT_KBEST_K_MAX             16u
#define SIT_L_KB                    1344u  /* lane latency */
#define SIT_D_KB_MIN                1504u  /* SIT_L_KB + SIT_D_MIN */
/* Shortest cadence of a K-best descriptor with the given lane count */
#define SIT_KB_CADENCE_MIN(lanes)   ((16u + (unsigned)(lanes) - 1u) / (unsigned)(lanes))

/* ============================================================================
 * Codes
 * ============================================================================
 */

#define SIT_MOD_BPSK                0u
#define SIT_MOD_QPSK                1u
#define SIT_MOD_QAM16               2u
#define SIT_MOD_QAM64               3u
#define SIT_MOD_QAM256              4u
#define SIT_MOD_QAM1024             5u
#define SIT_MOD_QAM4096             6u
#define SIT_MOD_RESERVED            7u

#define SIT_BUDGET_UNLIMITED        0u
#define SIT_BUDGET_CAP              1u
#define SIT_BUDGET_POOLED           2u
#define SIT_BUDGET_KBEST            3u

#define SIT_BANK_FREE               0u
#define SIT_BANK_LOADING            1u
#define SIT_BANK_LOADED             2u
#define SIT_BANK_ACTIVE             3u
#define SIT_BANK_DRAINING           4u

/* Commit status codes, in the order the checks are made except that code
 * 10 is checked right after code 4, and codes 11 and 12 right after code 8 */
#define SIT_COMMIT_OK               0u
#define SIT_COMMIT_STROBE           1u
#define SIT_COMMIT_PENDING          2u
#define SIT_COMMIT_SHAPE            3u
#define SIT_COMMIT_MODULATION       4u
#define SIT_COMMIT_NOISE            5u
#define SIT_COMMIT_TIMING           6u
#define SIT_COMMIT_CLIP             7u
#define SIT_COMMIT_BUDGET           8u
#define SIT_COMMIT_APPLY            9u
#define SIT_COMMIT_WIDE_MOD         10u
#define SIT_COMMIT_KBEST_K          11u
#define SIT_COMMIT_KBEST_RATE       12u

/* ============================================================================
 * Interrupt sources, bits of IRQ_STATUS and IRQ_ENABLE
 * ============================================================================
 */

#define SIT_IRQ_FRAMING             (1u << 0)
#define SIT_IRQ_BANK                (1u << 1)
#define SIT_IRQ_CHAN_NOT_READY      (1u << 2)
#define SIT_IRQ_LATE_DISPATCH       (1u << 6)
#define SIT_IRQ_DEADLINE            (1u << 7)
#define SIT_IRQ_BUDGET              (1u << 8)
#define SIT_IRQ_NO_LEAF             (1u << 9)
#define SIT_IRQ_LATE_RESULT         (1u << 10)
#define SIT_IRQ_MISSING             (1u << 11)
#define SIT_IRQ_DROP                (1u << 12)
#define SIT_IRQ_APPLIED             (1u << 16)
#define SIT_IRQ_COMMIT_ERROR        (1u << 17)
#define SIT_IRQ_ALL                 0x00031FC7u

/* ============================================================================
 * Counter indices
 * ============================================================================
 */

#define SIT_CNT_FRAMING             0u
#define SIT_CNT_BANK                1u
#define SIT_CNT_CHAN_NOT_READY      2u
#define SIT_CNT_HOLD                3u
#define SIT_CNT_SYMBOLS             4u
#define SIT_CNT_VECTORS_IN          5u
#define SIT_CNT_LATE_DISPATCH       6u
#define SIT_CNT_DEADLINE            7u
#define SIT_CNT_BUDGET              8u
#define SIT_CNT_NO_LEAF             9u
#define SIT_CNT_LATE_RESULT         10u
#define SIT_CNT_MISSING             11u
#define SIT_CNT_DROP                12u
#define SIT_CNT_VECTORS_OUT         13u
#define SIT_CNT_MIN_MARGIN          14u
#define SIT_CNT_POOL_EXHAUSTED      15u

/* ============================================================================
 * Commit timing, in cycles after the setup cycle of the commit write
 * ============================================================================
 */

#define SIT_COMMIT_FAIL_CYCLES      2u
#define SIT_COMMIT_DONE_CYCLES      85u

#endif /* SIT_REGS_H */
