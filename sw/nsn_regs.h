/* ==========================================================================
 * nsn_regs.h : register offsets and fields of the APB target
 * ========================================================================== */

#ifndef NSN_REGS_H
#define NSN_REGS_H

/* ==========================================================================
 * Identification
 * ========================================================================== */
#define NSN_ID_OFFSET                   0x000u
#define NSN_MARKER_OFFSET               0x040u
#define NSN_MARKER_VALUE                0x4E534E31u

/* ==========================================================================
 * Run control
 * ========================================================================== */
#define NSN_CTRL_OFFSET                 0x004u
#define NSN_CTRL_START_SHIFT            0u
#define NSN_CTRL_START_MASK             0x00000001u
#define NSN_CTRL_ABORT_SHIFT            1u
#define NSN_CTRL_ABORT_MASK             0x00000002u
#define NSN_CTRL_CFG_SRC_SHIFT          2u
#define NSN_CTRL_CFG_SRC_MASK           0x00000004u
#define NSN_CTRL_COMP_ENTER_SHIFT       3u
#define NSN_CTRL_COMP_ENTER_MASK        0x00000008u
#define NSN_CTRL_COMP_EXIT_SHIFT        4u
#define NSN_CTRL_COMP_EXIT_MASK         0x00000010u

#define NSN_STATUS_OFFSET               0x008u
#define NSN_STATUS_BUSY_SHIFT           0u
#define NSN_STATUS_BUSY_MASK            0x00000001u
#define NSN_STATUS_DONE_SHIFT           1u
#define NSN_STATUS_DONE_MASK            0x00000002u
#define NSN_STATUS_PASS_SHIFT           2u
#define NSN_STATUS_PASS_MASK            0x00000004u
#define NSN_STATUS_REASON_SHIFT         4u
#define NSN_STATUS_REASON_MASK          0x000000F0u
#define NSN_STATUS_STATE_SHIFT          8u
#define NSN_STATUS_STATE_MASK           0x00000F00u
#define NSN_STATUS_LOCKOUT_SHIFT        12u
#define NSN_STATUS_LOCKOUT_MASK         0x00001000u
#define NSN_STATUS_SEC_SEEN_SHIFT       13u
#define NSN_STATUS_SEC_SEEN_MASK        0x00002000u
#define NSN_STATUS_DED_SEEN_SHIFT       14u
#define NSN_STATUS_DED_SEEN_MASK        0x00004000u
#define NSN_STATUS_COMP_ACTIVE_SHIFT    15u
#define NSN_STATUS_COMP_ACTIVE_MASK     0x00008000u
#define NSN_STATUS_SOURCE_SHIFT         16u
#define NSN_STATUS_SOURCE_MASK          0x00030000u

/* Run states in STATUS.STATE */
#define NSN_STATE_IDLE                  0u
#define NSN_STATE_FENCE                 1u
#define NSN_STATE_TOKEN                 2u
#define NSN_STATE_TEST                  3u
#define NSN_STATE_RELEASE               4u
#define NSN_STATE_PRST                  5u
#define NSN_STATE_DONE                  6u
#define NSN_STATE_RECOVER               7u
#define NSN_STATE_MBIST                 8u
#define NSN_STATE_LOAD                  9u

/* Verdict reasons in STATUS.REASON */
#define NSN_REASON_NONE                 0u
#define NSN_REASON_CKPT_FAIL            1u
#define NSN_REASON_FINAL_FAIL           2u
#define NSN_REASON_DESC_DED             3u
#define NSN_REASON_STREAM_DED           4u
#define NSN_REASON_ABORT                5u
#define NSN_REASON_START_WDOG           6u
#define NSN_REASON_RUN_WDOG             7u
#define NSN_REASON_NO_GOLDEN            8u
#define NSN_REASON_DESC_INVALID         9u
#define NSN_REASON_RESET                10u
#define NSN_REASON_CRC                  11u
#define NSN_REASON_MISSED               12u
#define NSN_REASON_SLICE_WDOG           13u
#define NSN_REASON_MBIST                14u
#define NSN_REASON_REP_LOAD             15u

/* ==========================================================================
 * Interrupts
 * ========================================================================== */
#define NSN_IRQ_STATUS_OFFSET           0x00Cu
#define NSN_IRQ_STATUS_DONE_SHIFT       0u
#define NSN_IRQ_STATUS_DONE_MASK        0x00000001u
#define NSN_IRQ_STATUS_SEC_SHIFT        1u
#define NSN_IRQ_STATUS_SEC_MASK         0x00000002u
#define NSN_IRQ_STATUS_LOCKOUT_SHIFT    2u
#define NSN_IRQ_STATUS_LOCKOUT_MASK     0x00000004u

#define NSN_IRQ_ENABLE_OFFSET           0x010u
#define NSN_IRQ_ENABLE_DONE_SHIFT       0u
#define NSN_IRQ_ENABLE_DONE_MASK        0x00000001u
#define NSN_IRQ_ENABLE_SEC_SHIFT        1u
#define NSN_IRQ_ENABLE_SEC_MASK         0x00000002u
#define NSN_IRQ_ENABLE_LOCKOUT_SHIFT    2u
#define NSN_IRQ_ENABLE_LOCKOUT_MASK     0x00000004u

/* ==========================================================================
 * Watchdogs
 * ========================================================================== */
#define NSN_START_WDOG_OFFSET           0x020u
#define NSN_RUN_WDOG_OFFSET             0x024u
#define NSN_START_WDOG_RESET            50000000u
#define NSN_RUN_WDOG_RESET              9500000u

/* ==========================================================================
 * Configuration record, CFGn at 0x040 + 4n for n = 1 to 15
 * ========================================================================== */
#define NSN_CFG_BASE_OFFSET             0x040u
#define NSN_CFG_FIRST                   1u
#define NSN_CFG_LAST                    15u
#define NSN_CFG_OFFSET(n)               (NSN_CFG_BASE_OFFSET + 4u * (unsigned)(n))

#define NSN_CFG_PAT_COUNT_WORD          1u
#define NSN_CFG_PAT_COUNT_WORDS         1u
#define NSN_CFG_PAT_COUNT_SHIFT         0u
#define NSN_CFG_PAT_COUNT_MASK          0x000FFFFFu

#define NSN_CFG_SHIFT_LEN_WORD          2u
#define NSN_CFG_SHIFT_LEN_WORDS         1u
#define NSN_CFG_SHIFT_LEN_SHIFT         0u
#define NSN_CFG_SHIFT_LEN_MASK          0x000007FFu
#define NSN_CFG_DIV_SEL_WORD            2u
#define NSN_CFG_DIV_SEL_WORDS           1u
#define NSN_CFG_DIV_SEL_SHIFT           12u
#define NSN_CFG_DIV_SEL_MASK            0x00003000u
#define NSN_CFG_BUDGET_WORD             2u
#define NSN_CFG_BUDGET_WORDS            1u
#define NSN_CFG_BUDGET_SHIFT            16u
#define NSN_CFG_BUDGET_MASK             0x00030000u
#define NSN_CFG_COMP_MODE_WORD          2u
#define NSN_CFG_COMP_MODE_WORDS         1u
#define NSN_CFG_COMP_MODE_SHIFT         20u
#define NSN_CFG_COMP_MODE_MASK          0x00100000u

#define NSN_CFG_CKPT_INTERVAL_WORD      3u
#define NSN_CFG_CKPT_INTERVAL_WORDS     1u
#define NSN_CFG_CKPT_INTERVAL_SHIFT     0u
#define NSN_CFG_CKPT_INTERVAL_MASK      0x0000FFFFu
#define NSN_CFG_RESEED_COUNT_WORD       3u
#define NSN_CFG_RESEED_COUNT_WORDS      1u
#define NSN_CFG_RESEED_COUNT_SHIFT      16u
#define NSN_CFG_RESEED_COUNT_MASK       0xFFFF0000u

#define NSN_CFG_MASK_COUNT_WORD         4u
#define NSN_CFG_MASK_COUNT_WORDS        1u
#define NSN_CFG_MASK_COUNT_SHIFT        0u
#define NSN_CFG_MASK_COUNT_MASK         0x0000FFFFu
#define NSN_CFG_EARLY_STOP_WORD         4u
#define NSN_CFG_EARLY_STOP_WORDS        1u
#define NSN_CFG_EARLY_STOP_SHIFT        16u
#define NSN_CFG_EARLY_STOP_MASK         0x00010000u
#define NSN_CFG_TP_ENABLE_WORD          4u
#define NSN_CFG_TP_ENABLE_WORDS         1u
#define NSN_CFG_TP_ENABLE_SHIFT         17u
#define NSN_CFG_TP_ENABLE_MASK          0x00020000u
#define NSN_CFG_COMP_MASK_EN_WORD       4u
#define NSN_CFG_COMP_MASK_EN_WORDS      1u
#define NSN_CFG_COMP_MASK_EN_SHIFT      18u
#define NSN_CFG_COMP_MASK_EN_MASK       0x00040000u

#define NSN_CFG_PULSE_MODE_WORD         5u
#define NSN_CFG_PULSE_MODE_WORDS        1u
#define NSN_CFG_PULSE_MODE_SHIFT        0u
#define NSN_CFG_PULSE_MODE_MASK         0x000000FFu
#define NSN_CFG_GAP_WORD                5u
#define NSN_CFG_GAP_WORDS               1u
#define NSN_CFG_GAP_SHIFT               8u
#define NSN_CFG_GAP_MASK                0x00000F00u
#define NSN_CFG_PRE_SETTLE_WORD         5u
#define NSN_CFG_PRE_SETTLE_WORDS        1u
#define NSN_CFG_PRE_SETTLE_SHIFT        12u
#define NSN_CFG_PRE_SETTLE_MASK         0x0000F000u
#define NSN_CFG_POST_SETTLE_WORD        5u
#define NSN_CFG_POST_SETTLE_WORDS       1u
#define NSN_CFG_POST_SETTLE_SHIFT       16u
#define NSN_CFG_POST_SETTLE_MASK        0x000F0000u

#define NSN_CFG_SOFT_SHIFTS_WORD        6u
#define NSN_CFG_SOFT_SHIFTS_WORDS       1u
#define NSN_CFG_SOFT_SHIFTS_SHIFT       0u
#define NSN_CFG_SOFT_SHIFTS_MASK        0x0000FFFFu
#define NSN_CFG_PART_RST_CYCLES_WORD    6u
#define NSN_CFG_PART_RST_CYCLES_WORDS   1u
#define NSN_CFG_PART_RST_CYCLES_SHIFT   16u
#define NSN_CFG_PART_RST_CYCLES_MASK    0xFFFF0000u

#define NSN_CFG_XB_SEL_WORD             7u
#define NSN_CFG_XB_SEL_WORDS            1u
#define NSN_CFG_XB_SEL_SHIFT            0u
#define NSN_CFG_XB_SEL_MASK             0x000000FFu
#define NSN_CFG_COMP_INIT_ADV_WORD      7u
#define NSN_CFG_COMP_INIT_ADV_WORDS     1u
#define NSN_CFG_COMP_INIT_ADV_SHIFT     8u
#define NSN_CFG_COMP_INIT_ADV_MASK      0x00000F00u

#define NSN_CFG_STATIC_MASK_WORD        8u
#define NSN_CFG_STATIC_MASK_WORDS       4u
#define NSN_CFG_STATIC_MASK_SHIFT       0u
#define NSN_CFG_STATIC_MASK_MASK        0xFFFFFFFFu

#define NSN_CFG_TP_BOUND_WORD           12u
#define NSN_CFG_TP_BOUND_WORDS          3u
#define NSN_CFG_TP_BOUND_SHIFT          0u
#define NSN_CFG_TP_BOUND_MASK           0x000FFFFFu

#define NSN_CFG_TP_GROUPS_WORD          15u
#define NSN_CFG_TP_GROUPS_WORDS         1u
#define NSN_CFG_TP_GROUPS_SHIFT         0u
#define NSN_CFG_TP_GROUPS_MASK          0xFFFFFFFFu

/* Reset values that differ from zero */
#define NSN_CFG6_RESET                  0x00100040u

/* ==========================================================================
 * Register run inputs
 * ========================================================================== */
#define NSN_SEED_LO_OFFSET              0x080u
#define NSN_SEED_LO_VALUE_SHIFT         0u
#define NSN_SEED_LO_VALUE_MASK          0xFFFFFFFFu
#define NSN_SEED_HI_OFFSET              0x084u
#define NSN_SEED_HI_VALUE_SHIFT         0u
#define NSN_SEED_HI_VALUE_MASK          0xFFFFFFFFu
#define NSN_GOLDEN_LO_OFFSET            0x088u
#define NSN_GOLDEN_LO_VALUE_SHIFT       0u
#define NSN_GOLDEN_LO_VALUE_MASK        0xFFFFFFFFu
#define NSN_GOLDEN_HI_OFFSET            0x08Cu
#define NSN_GOLDEN_HI_VALUE_SHIFT       0u
#define NSN_GOLDEN_HI_VALUE_MASK        0xFFFFFFFFu
#define NSN_GOLDEN_EN_OFFSET            0x090u
#define NSN_GOLDEN_EN_ENABLE_SHIFT      0u
#define NSN_GOLDEN_EN_ENABLE_MASK       0x00000001u

/* ==========================================================================
 * Run results
 * ========================================================================== */
#define NSN_MISR_LO_OFFSET              0x0A0u
#define NSN_MISR_LO_VALUE_SHIFT         0u
#define NSN_MISR_LO_VALUE_MASK          0xFFFFFFFFu
#define NSN_MISR_HI_OFFSET              0x0A4u
#define NSN_MISR_HI_VALUE_SHIFT         0u
#define NSN_MISR_HI_VALUE_MASK          0xFFFFFFFFu
#define NSN_FIRST_FAIL_OFFSET           0x0A8u
#define NSN_FIRST_FAIL_INDEX_SHIFT      0u
#define NSN_FIRST_FAIL_INDEX_MASK       0x0000FFFFu
#define NSN_FIRST_FAIL_VALID_SHIFT      31u
#define NSN_FIRST_FAIL_VALID_MASK       0x80000000u
#define NSN_CKPT_COUNT_OFFSET           0x0ACu
#define NSN_CKPT_COUNT_COUNT_SHIFT      0u
#define NSN_CKPT_COUNT_COUNT_MASK       0x0000FFFFu
#define NSN_PAT_DONE_OFFSET             0x0BCu
#define NSN_PAT_DONE_COUNT_SHIFT        0u
#define NSN_PAT_DONE_COUNT_MASK         0x000FFFFFu

/* ==========================================================================
 * OTP error log
 * ========================================================================== */
#define NSN_ECC_SEC_COUNT_OFFSET        0x0B0u
#define NSN_ECC_SEC_COUNT_COUNT_SHIFT   0u
#define NSN_ECC_SEC_COUNT_COUNT_MASK    0x0000FFFFu
#define NSN_ECC_SEC_ADDR_OFFSET         0x0B4u
#define NSN_ECC_SEC_ADDR_ADDR_SHIFT     0u
#define NSN_ECC_SEC_ADDR_ADDR_MASK      0x0000FFFFu
#define NSN_ECC_SEC_ADDR_VALID_SHIFT    31u
#define NSN_ECC_SEC_ADDR_VALID_MASK     0x80000000u
#define NSN_ECC_DED_ADDR_OFFSET         0x0B8u
#define NSN_ECC_DED_ADDR_ADDR_SHIFT     0u
#define NSN_ECC_DED_ADDR_ADDR_MASK      0x0000FFFFu
#define NSN_ECC_DED_ADDR_VALID_SHIFT    31u
#define NSN_ECC_DED_ADDR_VALID_MASK     0x80000000u

/* ==========================================================================
 * In-field test
 * ========================================================================== */
#define NSN_IF_CTRL_OFFSET                  0x0C0u
#define NSN_IF_CTRL_ENABLE_SHIFT            0u
#define NSN_IF_CTRL_ENABLE_MASK             0x00000001u
#define NSN_IF_CTRL_SLICE_LEN_SHIFT         4u
#define NSN_IF_CTRL_SLICE_LEN_MASK          0x000000F0u
#define NSN_IF_CTRL_SAVE_DIV_SHIFT          8u
#define NSN_IF_CTRL_SAVE_DIV_MASK           0x00000300u
#define NSN_IF_CTRL_RESET                   0x00000210u

#define NSN_IF_PERIOD_OFFSET                0x0C4u
#define NSN_IF_PERIOD_RESET                 384000u
#define NSN_IF_TOKEN_LIMIT_OFFSET           0x0C8u
#define NSN_IF_TOKEN_LIMIT_RESET            NSN_START_WDOG_RESET
#define NSN_IF_DRAIN_LIMIT_OFFSET           0x0CCu
#define NSN_IF_DRAIN_LIMIT_RESET            4096u
#define NSN_IF_MISS_LIMIT_OFFSET            0x0D0u
#define NSN_IF_MISS_LIMIT_COUNT_SHIFT       0u
#define NSN_IF_MISS_LIMIT_COUNT_MASK        0x000000FFu
#define NSN_IF_MISS_LIMIT_RESET             4u
#define NSN_IF_SLICE_LIMIT_OFFSET           0x0D4u
#define NSN_IF_SLICE_LIMIT_RESET            1000000u

#define NSN_IF_STATUS_OFFSET                0x0D8u
#define NSN_IF_STATUS_ACTIVE_SHIFT          0u
#define NSN_IF_STATUS_ACTIVE_MASK           0x00000001u
#define NSN_IF_STATUS_IN_SLICE_SHIFT        1u
#define NSN_IF_STATUS_IN_SLICE_MASK         0x00000002u
#define NSN_IF_STATUS_RESULT_VALID_SHIFT    2u
#define NSN_IF_STATUS_RESULT_VALID_MASK     0x00000004u
#define NSN_IF_STATUS_LAST_PASS_SHIFT       3u
#define NSN_IF_STATUS_LAST_PASS_MASK        0x00000008u
#define NSN_IF_STATUS_LAST_REASON_SHIFT     4u
#define NSN_IF_STATUS_LAST_REASON_MASK      0x000000F0u
#define NSN_IF_STATUS_MISSES_SHIFT          8u
#define NSN_IF_STATUS_MISSES_MASK           0x0000FF00u
#define NSN_IF_STATUS_FAIL_SHIFT            16u
#define NSN_IF_STATUS_FAIL_MASK             0x00010000u
#define NSN_IF_STATUS_START_REFUSED_SHIFT   17u
#define NSN_IF_STATUS_START_REFUSED_MASK    0x00020000u

#define NSN_IF_SLICES_OFFSET                0x0DCu
#define NSN_IF_SESSIONS_OFFSET              0x0E0u
#define NSN_IF_FIRST_FAIL_OFFSET            0x0E4u
#define NSN_IF_FIRST_FAIL_INDEX_SHIFT       0u
#define NSN_IF_FIRST_FAIL_INDEX_MASK        0x0000FFFFu
#define NSN_IF_FIRST_FAIL_VALID_SHIFT       31u
#define NSN_IF_FIRST_FAIL_VALID_MASK        0x80000000u

#define NSN_IF_CLEAR_OFFSET                 0x0E8u
#define NSN_IF_CLEAR_CLEAR_SHIFT            0u
#define NSN_IF_CLEAR_CLEAR_MASK             0x00000001u

/* ==========================================================================
 * Checkpoint buffer
 * ========================================================================== */
#define NSN_CKPT_BUF_OFFSET             0x100u
#define NSN_CKPT_BUF_ENTRIES            32u
#define NSN_CKPT_BUF_LO_OFFSET(e)       (NSN_CKPT_BUF_OFFSET + 8u * (unsigned)(e))
#define NSN_CKPT_BUF_HI_OFFSET(e)       (NSN_CKPT_BUF_OFFSET + 4u + 8u * (unsigned)(e))

/* ==========================================================================
 * Memory BIST configuration, MB_CFGn at 0x200 + 4n for n = 0 to 6
 * ========================================================================== */
#define NSN_MB_CFG0_OFFSET                  0x200u
#define NSN_MB_CFG0_CONTENT_SHIFT           0u
#define NSN_MB_CFG0_CONTENT_MASK            0x00000003u
#define NSN_MB_CFG0_REP_SRC_SHIFT           2u
#define NSN_MB_CFG0_REP_SRC_MASK            0x0000000Cu
#define NSN_MB_CFG0_SOFT_EN_SHIFT           4u
#define NSN_MB_CFG0_SOFT_EN_MASK            0x00000010u
#define NSN_MB_CFG0_ROW_FAST_SHIFT          5u
#define NSN_MB_CFG0_ROW_FAST_MASK           0x00000020u
#define NSN_MB_CFG0_BG_SHIFT                8u
#define NSN_MB_CFG0_BG_MASK                 0x00000F00u
#define NSN_MB_CFG0_RESET                   0x00000314u

/* Run content in MB_CFG0.CONTENT */
#define NSN_MB_CONTENT_LBIST                0u
#define NSN_MB_CONTENT_MBIST                1u
#define NSN_MB_CONTENT_MBIST_LBIST          2u

/* Repair source in MB_CFG0.REP_SRC */
#define NSN_MB_REP_SRC_OFF                  0u
#define NSN_MB_REP_SRC_FUSES                1u
#define NSN_MB_REP_SRC_CURRENT              2u

/* Background codes, MB_CFG0.BG bit (BG_SHIFT + code) selects code */
#define NSN_MB_BG_SOLID                     0u
#define NSN_MB_BG_CHECKERBOARD              1u
#define NSN_MB_BG_ROW_STRIPE                2u
#define NSN_MB_BG_COLUMN_STRIPE             3u

/* Element table, element e in MB_CFG(1 + e / 2) bits 16(e mod 2) + 15:16(e mod 2) */
#define NSN_MB_CFG1_OFFSET                  0x204u
#define NSN_MB_CFG1_RESET                   0x500C4002u
#define NSN_MB_CFG2_OFFSET                  0x208u
#define NSN_MB_CFG2_RESET                   0x900C5009u
#define NSN_MB_CFG3_OFFSET                  0x20Cu
#define NSN_MB_CFG3_RESET                   0x40009009u
#define NSN_MB_CFG4_OFFSET                  0x210u
#define NSN_MB_CFG4_RESET                   0x00004002u
#define NSN_MB_ELEMS                        8u
#define NSN_MB_ELEM_OFFSET(e)               (NSN_MB_CFG1_OFFSET + 4u * ((unsigned)(e) / 2u))
#define NSN_MB_ELEM_SHIFT(e)                (16u * ((unsigned)(e) % 2u))
#define NSN_MB_ELEM_MASK(e)                 (0xFFFFu << NSN_MB_ELEM_SHIFT(e))

/* Fields of one 16-bit element */
#define NSN_MB_ELEM_KIND_SHIFT              14u
#define NSN_MB_ELEM_KIND_MASK               0x0000C000u
#define NSN_MB_ELEM_COUNT_SHIFT             12u
#define NSN_MB_ELEM_COUNT_MASK              0x00003000u
#define NSN_MB_ELEM_OPS_SHIFT               0u
#define NSN_MB_ELEM_OPS_MASK                0x000000FFu
#define NSN_MB_ELEM_LENGTH_SHIFT            0u
#define NSN_MB_ELEM_LENGTH_MASK             0x00003FFFu
#define NSN_MB_ELEM_OP_SHIFT(i)             (2u * (unsigned)(i))
#define NSN_MB_ELEM_OP_MASK(i)              (0x3u << NSN_MB_ELEM_OP_SHIFT(i))

/* Element kinds and operations */
#define NSN_MB_KIND_NONE                    0u
#define NSN_MB_KIND_UP                      1u
#define NSN_MB_KIND_DOWN                    2u
#define NSN_MB_KIND_PAUSE                   3u
#define NSN_MB_OP_R0                        0u
#define NSN_MB_OP_R1                        1u
#define NSN_MB_OP_W0                        2u
#define NSN_MB_OP_W1                        3u

/* Groups and enables */
#define NSN_MB_CFG5_OFFSET                  0x214u
#define NSN_MB_CFG5_RESET                   0u
#define NSN_MB_CFG5_GROUP_SHIFT(k)          (2u * (unsigned)(k))
#define NSN_MB_CFG5_GROUP_MASK(k)           (0x3u << NSN_MB_CFG5_GROUP_SHIFT(k))
#define NSN_MB_CFG6_OFFSET                  0x218u
#define NSN_MB_CFG6_MEM_EN_SHIFT            0u
#define NSN_MB_CFG6_MEM_EN_MASK             0x0000FFFFu

/* ==========================================================================
 * Memory BIST results
 * ========================================================================== */
#define NSN_MB_STATUS_OFFSET                0x220u
#define NSN_MB_STATUS_LOADED_SHIFT          0u
#define NSN_MB_STATUS_LOADED_MASK           0x00000001u
#define NSN_MB_STATUS_REP_DED_SHIFT         1u
#define NSN_MB_STATUS_REP_DED_MASK          0x00000002u
#define NSN_MB_STATUS_REP_TIMEOUT_SHIFT     2u
#define NSN_MB_STATUS_REP_TIMEOUT_MASK      0x00000004u
#define NSN_MB_STATUS_SOFT_SEEN_SHIFT       3u
#define NSN_MB_STATUS_SOFT_SEEN_MASK        0x00000008u
#define NSN_MB_STATUS_COLLAR_FAIL_SHIFT     4u
#define NSN_MB_STATUS_COLLAR_FAIL_MASK      0x00000010u
#define NSN_MB_STATUS_COLLAR_IDX_SHIFT      8u
#define NSN_MB_STATUS_COLLAR_IDX_MASK       0x00000F00u
#define NSN_MB_STATUS_TOO_LONG_SHIFT        12u
#define NSN_MB_STATUS_TOO_LONG_MASK         0x00001000u
#define NSN_MB_STATUS_CHAIN_BUSY_SHIFT      13u
#define NSN_MB_STATUS_CHAIN_BUSY_MASK       0x00002000u
#define NSN_MB_STATUS_READ_DONE_SHIFT       14u
#define NSN_MB_STATUS_READ_DONE_MASK        0x00004000u
#define NSN_MB_STATUS_CMD_DROPPED_SHIFT     15u
#define NSN_MB_STATUS_CMD_DROPPED_MASK      0x00008000u
#define NSN_MB_STATUS_W1C_MASK              0x0000800Eu

/* Memory k in MB_MEM_STATUS(k / 8) bits 4(k mod 8) + 2:4(k mod 8) */
#define NSN_MB_MEM_STATUS0_OFFSET           0x224u
#define NSN_MB_MEM_STATUS1_OFFSET           0x228u
#define NSN_MB_MEM_STATUS_PER_REG           8u
#define NSN_MB_MEM_STATUS_OFFSET(k)         (NSN_MB_MEM_STATUS0_OFFSET + 4u * ((unsigned)(k) / 8u))
#define NSN_MB_MEM_STATUS_SHIFT(k)          (4u * ((unsigned)(k) % 8u))
#define NSN_MB_MEM_STATUS_MASK(k)           (0x7u << NSN_MB_MEM_STATUS_SHIFT(k))

/* Memory status codes */
#define NSN_MEM_NOT_TESTED                  0u
#define NSN_MEM_PASS                        1u
#define NSN_MEM_PASS_FUSE                   2u
#define NSN_MEM_PASS_SOFT                   3u
#define NSN_MEM_FAIL_REPAIRABLE             4u
#define NSN_MEM_UNREPAIRABLE                5u

#define NSN_MB_FIRST_FAIL_OFFSET            0x22Cu
#define NSN_MB_FIRST_FAIL_MEM_SHIFT         0u
#define NSN_MB_FIRST_FAIL_MEM_MASK          0x0000000Fu
#define NSN_MB_FIRST_FAIL_PASS_SHIFT        4u
#define NSN_MB_FIRST_FAIL_PASS_MASK         0x00000010u
#define NSN_MB_FIRST_FAIL_BG_SHIFT          5u
#define NSN_MB_FIRST_FAIL_BG_MASK           0x00000060u
#define NSN_MB_FIRST_FAIL_ELEMENT_SHIFT     7u
#define NSN_MB_FIRST_FAIL_ELEMENT_MASK      0x00000380u
#define NSN_MB_FIRST_FAIL_OP_SHIFT          10u
#define NSN_MB_FIRST_FAIL_OP_MASK           0x00000C00u
#define NSN_MB_FIRST_FAIL_VALID_SHIFT       31u
#define NSN_MB_FIRST_FAIL_VALID_MASK        0x80000000u
#define NSN_MB_FIRST_ADDR_OFFSET            0x230u
#define NSN_MB_FIRST_ADDR_ADDR_SHIFT        0u
#define NSN_MB_FIRST_ADDR_ADDR_MASK         0x0000FFFFu
#define NSN_MB_RUN_LEN_OFFSET               0x234u
#define NSN_MB_CYCLES_OFFSET                0x238u

/* ==========================================================================
 * Repair
 * ========================================================================== */
#define NSN_REP_CTRL_OFFSET                 0x23Cu
#define NSN_REP_CTRL_LOAD_SHIFT             0u
#define NSN_REP_CTRL_LOAD_MASK              0x00000001u
#define NSN_REP_CTRL_READ_SHIFT             1u
#define NSN_REP_CTRL_READ_MASK              0x00000002u

/* Window, record of memory k at 0x300 + 8k (bits 31:0) and 0x304 + 8k (63:32) */
#define NSN_REP_WIN_OFFSET                  0x300u
#define NSN_REP_WIN_ENTRIES                 16u
#define NSN_REP_WIN_LO_OFFSET(k)            (NSN_REP_WIN_OFFSET + 8u * (unsigned)(k))
#define NSN_REP_WIN_HI_OFFSET(k)            (NSN_REP_WIN_OFFSET + 4u + 8u * (unsigned)(k))

/* Repair record, fields of the low and the high word */
#define NSN_REP_LO_ROW0_SHIFT               0u
#define NSN_REP_LO_ROW0_MASK                0x0000FFFFu
#define NSN_REP_LO_ROW1_SHIFT               16u
#define NSN_REP_LO_ROW1_MASK                0xFFFF0000u
#define NSN_REP_HI_COL0_SHIFT               0u
#define NSN_REP_HI_COL0_MASK                0x00000FFFu
#define NSN_REP_HI_COL1_SHIFT               12u
#define NSN_REP_HI_COL1_MASK                0x00FFF000u
#define NSN_REP_HI_FAIL_SEEN_SHIFT          24u
#define NSN_REP_HI_FAIL_SEEN_MASK           0x01000000u
#define NSN_REP_HI_NO_SOLUTION_SHIFT        25u
#define NSN_REP_HI_NO_SOLUTION_MASK         0x02000000u
#define NSN_REP_HI_SPARE_ROWS_SHIFT         26u
#define NSN_REP_HI_SPARE_ROWS_MASK          0x0C000000u
#define NSN_REP_HI_SPARE_COLS_SHIFT         28u
#define NSN_REP_HI_SPARE_COLS_MASK          0x30000000u

/* Row and column entries, after the shift of their record field */
#define NSN_REP_ROW_VALID_SHIFT             15u
#define NSN_REP_ROW_VALID_MASK              0x00008000u
#define NSN_REP_ROW_ADDR_SHIFT              0u
#define NSN_REP_ROW_ADDR_MASK               0x00007FFFu
#define NSN_REP_COL_VALID_SHIFT             11u
#define NSN_REP_COL_VALID_MASK              0x00000800u
#define NSN_REP_COL_IO_SHIFT                0u
#define NSN_REP_COL_IO_MASK                 0x000000FFu

/* ==========================================================================
 * Field access
 * ========================================================================== */
#define NSN_FIELD_GET(value, reg_field) \
  (((value) & reg_field##_MASK) >> reg_field##_SHIFT)
#define NSN_FIELD_PUT(value, reg_field) \
  (((unsigned)(value) << reg_field##_SHIFT) & reg_field##_MASK)

#endif /* NSN_REGS_H */
