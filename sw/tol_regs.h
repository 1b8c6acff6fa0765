/* =============================================================================
 * tol_regs.h : Toliman-BP registers, fields and table map
 * ============================================================================= */
#ifndef TOL_REGS_H
#define TOL_REGS_H

/* =============================================================================
 * Register byte addresses, AXI4-Lite port
 * ============================================================================= */
#define TOL_REG_ID              0x000u
#define TOL_REG_VERSION         0x004u
#define TOL_REG_CTRL            0x008u
#define TOL_REG_STATUS          0x00Cu
#define TOL_REG_IRQ_STATUS      0x010u
#define TOL_REG_IRQ_ENABLE      0x014u
#define TOL_REG_CRC_EXPECT      0x018u
#define TOL_REG_CRC_VALUE       0x01Cu
#define TOL_REG_CODE_N          0x020u
#define TOL_REG_CODE_X          0x024u
#define TOL_REG_CODE_Z          0x028u
#define TOL_REG_CFG_WINDOW      0x02Cu
#define TOL_REG_CFG_ALGO        0x030u
#define TOL_REG_CFG_ITER        0x034u
#define TOL_REG_CFG_LATENCY     0x038u
#define TOL_REG_CFG_BUDGET      0x03Cu
#define TOL_REG_CFG_COST        0x040u
#define TOL_REG_CFG_INGEST      0x044u
#define TOL_REG_CFG_RATE        0x048u
#define TOL_REG_WINDOWS         0x04Cu
#define TOL_REG_ROUNDS          0x050u
#define TOL_REG_LATENCY_MAX     0x054u
#define TOL_REG_ITER_LEN        0x058u
#define TOL_REG_COUNTER(i)      (0x100u + 4u * (unsigned)(i))

#define TOL_ID_VALUE            0x544F4C42u
#define TOL_VERSION_VALUE       0x00010000u

/* =============================================================================
 * Fields, as shift and mask of the register value
 * ============================================================================= */
#define TOL_FIELD(value, name)  (((value) >> name##_SHIFT) & name##_MASK)
#define TOL_PUT(name, field)    ((((unsigned)(field)) & name##_MASK) << name##_SHIFT)

/* CTRL */
#define TOL_CTRL_ENABLE         (1u << 0)
#define TOL_CTRL_FLUSH          (1u << 1)
#define TOL_CTRL_DRAIN          (1u << 2)
#define TOL_CTRL_SWAP           (1u << 3)
#define TOL_CTRL_CRC_CLEAR      (1u << 4)

/* STATUS */
#define TOL_STATUS_TABLES_VALID   (1u << 0)
#define TOL_STATUS_SWAP_PENDING   (1u << 1)
#define TOL_STATUS_SWAP_REFUSED   (1u << 2)
#define TOL_STATUS_REFUSAL_SHIFT  3
#define TOL_STATUS_REFUSAL_MASK   0x7u
#define TOL_STATUS_DRAIN_PENDING  (1u << 6)
#define TOL_STATUS_BUSY           (1u << 7)
#define TOL_STATUS_RING_LEVEL_SHIFT 8
#define TOL_STATUS_RING_LEVEL_MASK  0x1Fu
#define TOL_STATUS_BACKLOG_SHIFT    16
#define TOL_STATUS_BACKLOG_MASK     0x1Fu
#define TOL_STATUS_NOISE_PENDING  (1u << 21)

/* STATUS.REFUSAL */
#define TOL_REFUSAL_NONE        0u
#define TOL_REFUSAL_CRC         1u
#define TOL_REFUSAL_GEOMETRY    2u
#define TOL_REFUSAL_CHANGE      3u
#define TOL_REFUSAL_COLUMN      4u /* OSD on and COLW above 8 */

/* CODE_N */
#define TOL_CODE_N_SHIFT        0
#define TOL_CODE_N_MASK         0x7FFu

/* CODE_X and CODE_Z */
#define TOL_CODE_M_SHIFT        0
#define TOL_CODE_M_MASK         0x3FFu
#define TOL_CODE_COLW_SHIFT     12
#define TOL_CODE_COLW_MASK      0xFu
#define TOL_CODE_G_SHIFT        16
#define TOL_CODE_G_MASK         0x3Fu
#define TOL_CODE_K_SHIFT        24
#define TOL_CODE_K_MASK         0x7Fu

/* CFG_WINDOW */
#define TOL_WINDOW_W_SHIFT      0
#define TOL_WINDOW_W_MASK       0xFu
#define TOL_WINDOW_C_SHIFT      8
#define TOL_WINDOW_C_MASK       0xFu

/* CFG_ALGO */
#define TOL_ALGO_SP             (1u << 0)
#define TOL_ALGO_FLOODING       (1u << 1)
#define TOL_ALGO_OSD            (1u << 2)
#define TOL_ALGO_ALPHA_SHIFT    4
#define TOL_ALGO_ALPHA_MASK     0x1Fu
#define TOL_ALGO_BETA_SHIFT     12
#define TOL_ALGO_BETA_MASK      0x7u

/* CFG_ITER */
#define TOL_ITER_CAP_SHIFT      0
#define TOL_ITER_CAP_MASK       0xFFu
#define TOL_ITER_RESTARTS_SHIFT 8
#define TOL_ITER_RESTARTS_MASK  0xFu
#define TOL_ITER_OSC_SHIFT      16
#define TOL_ITER_OSC_MASK       0xFu

/* CFG_LATENCY */
#define TOL_LATENCY_BOUND_SHIFT 0
#define TOL_LATENCY_BOUND_MASK  0xFFFFu

/* CFG_BUDGET */
#define TOL_BUDGET_STEP_SHIFT   0
#define TOL_BUDGET_STEP_MASK    0xFFFFu
#define TOL_BUDGET_TAIL_SHIFT   16
#define TOL_BUDGET_TAIL_MASK    0xFFFFu

/* CFG_COST */
#define TOL_COST_ITER_SHIFT     0
#define TOL_COST_ITER_MASK      0xFFFFu
#define TOL_COST_ZERO_SHIFT     16
#define TOL_COST_ZERO_MASK      0xFFFFu

/* CFG_INGEST */
#define TOL_INGEST_GAP_SHIFT     0
#define TOL_INGEST_GAP_MASK      0xFu
#define TOL_INGEST_CONFIRM_SHIFT 4
#define TOL_INGEST_CONFIRM_MASK  0xFu
#define TOL_INGEST_IDLE_SHIFT    8
#define TOL_INGEST_IDLE_MASK     0xFFFFu

/* CFG_RATE */
#define TOL_RATE_INTERVAL_SHIFT 0
#define TOL_RATE_INTERVAL_MASK  0xFFFFu
#define TOL_RATE_BURST_SHIFT    16
#define TOL_RATE_BURST_MASK     0xFu

/* ITER_LEN */
#define TOL_ITER_LEN_X_SHIFT    0
#define TOL_ITER_LEN_X_MASK     0xFFFFu
#define TOL_ITER_LEN_Z_SHIFT    16
#define TOL_ITER_LEN_Z_MASK     0xFFFFu

/* =============================================================================
 * Reset values
 * ============================================================================= */
#define TOL_RESET_CFG_ALGO      0x000000C0u /* ALPHA 12 */
#define TOL_RESET_CFG_ITER      0x00000018u /* CAP 24 */
#define TOL_RESET_CFG_LATENCY   0x00001200u /* BOUND 4608 */
#define TOL_RESET_CFG_BUDGET    0x00A00090u /* STEP 144, TAIL 160 */
#define TOL_RESET_CFG_COST      0x01000090u /* ITER 144, ZERO 256 */
#define TOL_RESET_CFG_INGEST    0x00010038u /* GAP 8, CONFIRM 3, IDLE 256 */
#define TOL_RESET_CFG_RATE      0x00080180u /* INTERVAL 384, BURST 8 */

/* =============================================================================
 * Fault classes: counter TOL_REG_COUNTER(i) and IRQ bit i
 * ============================================================================= */
#define TOL_FAULT_CLIPPED       0
#define TOL_FAULT_LEAK          1
#define TOL_FAULT_MISSING       2
#define TOL_FAULT_LATE          3
#define TOL_FAULT_DUP_BEAT      4
#define TOL_FAULT_MALFORMED     5
#define TOL_FAULT_CORRUPT_TAG   6
#define TOL_FAULT_RESYNC        7
#define TOL_FAULT_OVERFLOW      8
#define TOL_FAULT_CLAMPED       9
#define TOL_FAULT_CRC           10
#define TOL_FAULT_SWAP_REFUSE   11
#define TOL_FAULT_UNCONVERGED   12
#define TOL_FAULT_TABLE_WRITE   13
#define TOL_FAULT_FLUSHED       14
#define TOL_FAULT_NUM           15

/* IRQ_STATUS and IRQ_ENABLE bits above the fault classes, no counter */
#define TOL_IRQ_WINDOW          15
#define TOL_IRQ_SWAP_DONE       16
#define TOL_IRQ_DRAIN           17

/* Post-processing classes: counter TOL_REG_COUNTER(i) and IRQ bit i */
#define TOL_EVENT_OSD_CORRECTED 18
#define TOL_EVENT_OSD_FAILED    19

#define TOL_IRQ_ALL             0xFFFFFu

/* =============================================================================
 * Table map, AXI4 byte address
 * ============================================================================= */
#define TOL_TAB_COPY_SHIFT      19 /* 0 shadow, 1 active */
#define TOL_TAB_TYPE_SHIFT      18 /* 0 X, 1 Z */
#define TOL_TAB_SEL_SHIFT       15
#define TOL_TAB_SEL_MASK        0x7u
#define TOL_TAB_INDEX_SHIFT     3
#define TOL_TAB_INDEX_MASK      0xFFFu

#define TOL_TAB_ROW             0u
#define TOL_TAB_CMAP            1u
#define TOL_TAB_GROUP           2u
#define TOL_TAB_LAYER           3u
#define TOL_TAB_MASK            4u
#define TOL_TAB_NOISE           5u
#define TOL_TAB_COL             6u

#define TOL_TAB_ADDR(copy, type, table, index)                                    \
  ((((unsigned)(copy) & 1u) << TOL_TAB_COPY_SHIFT) |                             \
   (((unsigned)(type) & 1u) << TOL_TAB_TYPE_SHIFT) |                             \
   (((unsigned)(table) & TOL_TAB_SEL_MASK) << TOL_TAB_SEL_SHIFT) |               \
   (((unsigned)(index) & TOL_TAB_INDEX_MASK) << TOL_TAB_INDEX_SHIFT))

/* Table sizes in 64-bit words for instance limits */
#define TOL_TAB_ROW_WORDS(g_max, ncp)      (2u * (g_max) * (ncp))
#define TOL_TAB_CMAP_WORDS(m_max)          (((m_max) + 3u) / 4u)
#define TOL_TAB_GROUP_WORDS(g_max)         (g_max)
#define TOL_TAB_LAYER_WORDS(g_max, w_max)  (((g_max) * (w_max) + 3u) / 4u)
#define TOL_TAB_MASK_WORDS(k_max, n_max)   ((k_max) * (((n_max) + 63u) / 64u))
#define TOL_TAB_NOISE_WORDS(n_max, m_max)  (((n_max) + (m_max) + 3u) / 4u)
#define TOL_TAB_COL_WORDS(n_max)           (2u * (n_max))

/* Row table, word 0 and word 1 */
#define TOL_ROW_CHECK_SHIFT     0
#define TOL_ROW_CHECK_MASK      0x3FFu
#define TOL_ROW_CHECK_UNUSED    0x3FFu
#define TOL_ROW_COL_SHIFT(i)    (16u + 11u * ((unsigned)(i) % 4u))
#define TOL_ROW_COL_MASK        0x7FFu
#define TOL_ROW_COL_UNUSED      0x7FFu

/* Check map, four 16-bit entries a word, entry j at 16 (j % 4) */
#define TOL_CMAP_POS_SHIFT      0
#define TOL_CMAP_POS_MASK       0x1Fu
#define TOL_CMAP_GROUP_SHIFT    8
#define TOL_CMAP_GROUP_MASK     0x3Fu

/* Group table */
#define TOL_GROUP_ROWS_SHIFT    0
#define TOL_GROUP_ROWS_MASK     0x3Fu
#define TOL_GROUP_SLOTS_SHIFT   8
#define TOL_GROUP_SLOTS_MASK    0x7u

/* Layer sequence, four 16-bit entries a word, entry i at 16 (i % 4) */
#define TOL_LAYER_ROUND_SHIFT   0
#define TOL_LAYER_ROUND_MASK    0xFu
#define TOL_LAYER_GROUP_SHIFT   8
#define TOL_LAYER_GROUP_MASK    0x3Fu

/* Column table, words 2q and 2q+1 for data column q, checks in ascending order */
#define TOL_COL_COUNT_SHIFT     0
#define TOL_COL_COUNT_MASK      0xFu
#define TOL_COL_CHECKS_MAX      8u
#define TOL_COL_CHECK_WORD(i)   ((unsigned)(i) < 6u ? 0u : 1u)
#define TOL_COL_CHECK_SHIFT(i)                                                    \
  ((unsigned)(i) < 6u ? 4u + 10u * (unsigned)(i) : 10u * ((unsigned)(i) - 6u))
#define TOL_COL_CHECK_MASK      0x3FFu

/* Noise table, four 16-bit Q8.8 entries a word, stored clamped */
#define TOL_NOISE_C_MIN         1986u
#define TOL_NOISE_C_MAX         17872u

/* =============================================================================
 * Output record, 64-bit beats: shift and mask of a beat value
 * ============================================================================= */
/* beat 0 */
#define TOL_REC0_WINDOW_SHIFT     0
#define TOL_REC0_WINDOW_MASK      0xFFFFFFFFu
#define TOL_REC0_TAG_SHIFT        32
#define TOL_REC0_TAG_MASK         0xFFFFu
#define TOL_REC0_COMMITTED_SHIFT  48
#define TOL_REC0_COMMITTED_MASK   0xFu
#define TOL_REC0_LENGTH_SHIFT     52
#define TOL_REC0_LENGTH_MASK      0xFu
#define TOL_REC0_FINAL_SHIFT      56
#define TOL_REC0_FINAL_MASK       0x1u

/* beat 1 */
#define TOL_REC1_ITER_X_SHIFT            0
#define TOL_REC1_ITER_X_MASK             0xFFu
#define TOL_REC1_ITER_Z_SHIFT            8
#define TOL_REC1_ITER_Z_MASK             0xFFu
#define TOL_REC1_RESTARTS_X_SHIFT        16
#define TOL_REC1_RESTARTS_X_MASK         0xFu
#define TOL_REC1_RESTARTS_Z_SHIFT        20
#define TOL_REC1_RESTARTS_Z_MASK         0xFu
#define TOL_REC1_ERASED_SHIFT            24
#define TOL_REC1_ERASED_MASK             0xFu
#define TOL_REC1_CONV_X_SHIFT            28
#define TOL_REC1_CONV_X_MASK             0x1u
#define TOL_REC1_CONV_Z_SHIFT            29
#define TOL_REC1_CONV_Z_MASK             0x1u
#define TOL_REC1_UNCONV_X_SHIFT          30
#define TOL_REC1_UNCONV_X_MASK           0x1u
#define TOL_REC1_UNCONV_Z_SHIFT          31
#define TOL_REC1_UNCONV_Z_MASK           0x1u
#define TOL_REC1_BUDGET_X_SHIFT          32
#define TOL_REC1_BUDGET_X_MASK           0x1u
#define TOL_REC1_BUDGET_Z_SHIFT          33
#define TOL_REC1_BUDGET_Z_MASK           0x1u
#define TOL_REC1_OSD_CORRECTED_X_SHIFT   34
#define TOL_REC1_OSD_CORRECTED_X_MASK    0x1u
#define TOL_REC1_OSD_CORRECTED_Z_SHIFT   35
#define TOL_REC1_OSD_CORRECTED_Z_MASK    0x1u
#define TOL_REC1_OSD_FAILED_X_SHIFT      36
#define TOL_REC1_OSD_FAILED_X_MASK       0x1u
#define TOL_REC1_OSD_FAILED_Z_SHIFT      37
#define TOL_REC1_OSD_FAILED_Z_MASK       0x1u
#define TOL_REC1_OSD_REASON_X_SHIFT      38
#define TOL_REC1_OSD_REASON_X_MASK       0x3u
#define TOL_REC1_OSD_REASON_Z_SHIFT      40
#define TOL_REC1_OSD_REASON_Z_MASK       0x3u
#define TOL_REC1_SWEEP_SATISFIED_X_SHIFT 42
#define TOL_REC1_SWEEP_SATISFIED_X_MASK  0x1u
#define TOL_REC1_SWEEP_SATISFIED_Z_SHIFT 43
#define TOL_REC1_SWEEP_SATISFIED_Z_MASK  0x1u

/* beat 1 OSD_REASON */
#define TOL_OSD_REASON_NONE         0u
#define TOL_OSD_REASON_VARS         1u /* more than OSD_VARS cluster variables */
#define TOL_OSD_REASON_CHECKS       2u /* more than OSD_CHECKS seeds or cluster checks */
#define TOL_OSD_REASON_INCONSISTENT 3u

/* beats of one record for N qubits and M_X, M_Z checks */
#define TOL_REC_WORDS(count)      (((count) + 63u) / 64u)
#define TOL_REC_BEATS(n, m_x, m_z)                                               \
  (2u + 2u * TOL_REC_WORDS(n) + TOL_REC_WORDS(m_x) + TOL_REC_WORDS(m_z) + 4u)

/* =============================================================================
 * AXI responses
 * ============================================================================= */
#define TOL_RESP_OKAY           0u
#define TOL_RESP_SLVERR         2u
#define TOL_RESP_DECERR         3u

#endif /* TOL_REGS_H */
