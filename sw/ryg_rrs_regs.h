/* ============================================================================
 * ryg_rrs_regs.h
 * Register map of the read-retry sequencer
 * ============================================================================ */

#ifndef RYG_RRS_REGS_H
#define RYG_RRS_REGS_H

/* ---------------------------------------------------------------------------
 * Register offsets
 * ------------------------------------------------------------------------- */
#define RYG_RRS_ID                 0x0000u
#define RYG_RRS_VERSION            0x0004u
#define RYG_RRS_CMD                0x0008u
#define RYG_RRS_STATUS             0x000Cu
#define RYG_RRS_TAGS               0x0010u
#define RYG_RRS_IRQ_STATUS         0x0014u
#define RYG_RRS_IRQ_MASK           0x0018u
#define RYG_RRS_CFG                0x001Cu
#define RYG_RRS_WATCHDOG           0x0020u
#define RYG_RRS_POLL_DELAY         0x0024u
#define RYG_RRS_POLL_INTERVAL      0x0028u
#define RYG_RRS_POLL_LIMIT         0x002Cu
#define RYG_RRS_VERDICT_TIMEOUT    0x0030u
#define RYG_RRS_STATUS_BITS        0x0034u
#define RYG_RRS_HARD_LLR           0x0038u
#define RYG_RRS_CNT_ACCEPTED       0x0040u
#define RYG_RRS_CNT_COMPLETED      0x0044u
#define RYG_RRS_CNT_ARRAY_READS    0x0048u
#define RYG_RRS_CNT_POLLS          0x004Cu
#define RYG_RRS_CNT_RETRIES        0x0050u
#define RYG_RRS_CNT_SOFT           0x0054u
#define RYG_RRS_CNT_DELIVERIES     0x0058u
#define RYG_RRS_CNT_STRAY_VERDICTS 0x005Cu
#define RYG_RRS_CNT_STRAY_BEATS    0x0060u
#define RYG_RRS_LLR_CFG(t)         (0x0080u + 4u * (unsigned)(t))
#define RYG_RRS_LLR_TABLE(t, r)    (0x0100u + 0x20u * (unsigned)(t) + 4u * (unsigned)(r))
#define RYG_RRS_HISTORY(g)         (0x0180u + 4u * (unsigned)(g))
#define RYG_RRS_PAGE_TYPE(p)       (0x01C0u + 4u * (unsigned)(p))
#define RYG_RRS_LEVEL_W0(i)        (0x0400u + 8u * (unsigned)(i))
#define RYG_RRS_LEVEL_W1(i)        (0x0404u + 8u * (unsigned)(i))
#define RYG_RRS_MODE(m)            (0x0500u + 4u * (unsigned)(m))
#define RYG_RRS_TEMPLATE(t)        (0x0800u + 4u * (unsigned)(t))
#define RYG_RRS_TRACKED(g, l)      (0x1000u + 0x40u * (unsigned)(g) + 4u * (unsigned)(l))
#define RYG_RRS_RETRY(s, l)        (0x2000u + 0x40u * (unsigned)(s) + 4u * (unsigned)(l))

#define RYG_RRS_ID_VALUE          0x52595253u
#define RYG_RRS_VERSION_VALUE     0x00010000u
#define RYG_RRS_VERSION_MAJOR(v)  (((v) >> 16) & 0xFFFFu)
#define RYG_RRS_VERSION_MINOR(v)  ((v) & 0xFFFFu)

/* ---------------------------------------------------------------------------
 * Table sizes
 * ------------------------------------------------------------------------- */
#define RYG_RRS_LLR_TABLES        4u
#define RYG_RRS_LLR_REGIONS       8u
#define RYG_RRS_GROUPS            16u
#define RYG_RRS_PAGE_TYPES        16u
#define RYG_RRS_LEVEL_ENTRIES     26u
#define RYG_RRS_MODE_ENTRIES      4u
#define RYG_RRS_TEMPLATE_ENTRIES  128u
#define RYG_RRS_MODE_LEVELS       15u
#define RYG_RRS_RETRY_STEPS_MAX   32u
#define RYG_RRS_COUNTERS          9u
#define RYG_RRS_CONTEXTS          8u
#define RYG_RRS_DIES              4u
#define RYG_RRS_DELIVERY_TAGS     16u
#define RYG_RRS_CODEWORD_BEATS    640u

/* ---------------------------------------------------------------------------
 * CMD bits, exactly one per write
 * ------------------------------------------------------------------------- */
#define RYG_RRS_CMD_ABORT          (1u << 0)
#define RYG_RRS_CMD_RESTORE        (1u << 1)
#define RYG_RRS_CMD_CLEAR_COUNTERS (1u << 2)

/* ---------------------------------------------------------------------------
 * STATUS fields
 * ------------------------------------------------------------------------- */
#define RYG_RRS_STATUS_RUNNING(s)    ((s) & 0xFFu)
#define RYG_RRS_STATUS_OWNED(s)      (((s) >> 8) & 0xFu)
#define RYG_RRS_STATUS_UNKNOWN(s)    (((s) >> 12) & 0xFu)
#define RYG_RRS_STATUS_CREDITS(s)    (((s) >> 16) & 0xFu)
#define RYG_RRS_STATUS_BUFFERS(s)    (((s) >> 20) & 0x3u)
#define RYG_RRS_STATUS_ABORTING       (1u << 24)
#define RYG_RRS_STATUS_RESTORING      (1u << 25)
#define RYG_RRS_STATUS_RESTORE_FAILED (1u << 26)
#define RYG_RRS_STATUS_BUSY           (1u << 31)

#define RYG_RRS_TAGS_RESERVED(v)     ((v) & 0xFFFFu)

/* ---------------------------------------------------------------------------
 * IRQ_STATUS and IRQ_MASK bits
 * ------------------------------------------------------------------------- */
#define RYG_RRS_IRQ_ABORT_DONE      (1u << 0)
#define RYG_RRS_IRQ_RESTORE_DONE    (1u << 1)
#define RYG_RRS_IRQ_PHY_ERROR       (1u << 2)
#define RYG_RRS_IRQ_DIE_TIMEOUT     (1u << 3)
#define RYG_RRS_IRQ_VERDICT_TIMEOUT (1u << 4)
#define RYG_RRS_IRQ_STRAY           (1u << 5)
#define RYG_RRS_IRQ_STRAY_BEAT      (1u << 6)
#define RYG_RRS_IRQ_ALL             0x7Fu

/* ---------------------------------------------------------------------------
 * Configuration
 * ------------------------------------------------------------------------- */
#define RYG_RRS_CFG_DIE_LAST(v)      (((unsigned)(v) & 0x3u) << 0)
#define RYG_RRS_CFG_HISTORY          (1u << 4)
#define RYG_RRS_CFG_RETRY_STEPS(v)   (((unsigned)(v) & 0x3Fu) << 8)
#define RYG_RRS_CFG_RESTORE_MODES(v) (((unsigned)(v) & 0xFu) << 16)
#define RYG_RRS_CFG_POLL_START(v)    (((unsigned)(v) & 0x7Fu) << 24)
#define RYG_RRS_CFG_MASK             0x7F0F3F13u

#define RYG_RRS_TIMER_MASK           0xFFFFu
#define RYG_RRS_VERDICT_TIMEOUT_MASK 0xFFFFFFu

#define RYG_RRS_STATUS_BITS_READY(v) (((unsigned)(v) & 0xFFu) << 0)
#define RYG_RRS_STATUS_BITS_FAIL(v)  (((unsigned)(v) & 0xFFu) << 8)
#define RYG_RRS_STATUS_BITS_RESET    0x00000140u

#define RYG_RRS_HARD_LLR_MASK        0xFu

/* ---------------------------------------------------------------------------
 * LLR tables
 * ------------------------------------------------------------------------- */
#define RYG_RRS_LLR_CFG_SOFT_STEP(v) (((unsigned)(v) & 0xFFu) << 0)
#define RYG_RRS_LLR_CFG_SCALE(v)     (((unsigned)(v) & 0xFu) << 8)
#define RYG_RRS_LLR_CFG_MASK         0x00000FFFu
#define RYG_RRS_LLR_VALUE(v)         ((unsigned)(v) & 0xFFFFu)

#define RYG_RRS_HISTORY_STEP(v)      ((unsigned)(v) & 0x1Fu)

/* ---------------------------------------------------------------------------
 * Page types and level tables
 * ------------------------------------------------------------------------- */
#define RYG_RRS_PT_MODE(v)           (((unsigned)(v) & 0x3u) << 0)
#define RYG_RRS_PT_LEVEL_MASK(v)     (((unsigned)(v) & 0x7FFFu) << 16)
#define RYG_RRS_PT_MASK              0x7FFF0003u

#define RYG_RRS_OFFSET(v)            ((unsigned)(v) & 0xFFu)

/* ---------------------------------------------------------------------------
 * Command tables, in the layout of the RLS
 * ------------------------------------------------------------------------- */
#define RYG_RRS_LW0_CHANGE_START(v) (((unsigned)(v) & 0x7Fu) << 0)
#define RYG_RRS_LW0_READ_START(v)   (((unsigned)(v) & 0x7Fu) << 8)
#define RYG_RRS_LW0_ENCODING(v)     (((unsigned)(v) & 0x3u) << 16)
#define RYG_RRS_LW0_FIELD_WIDTH(v)  (((unsigned)(v) & 0xFu) << 20)
#define RYG_RRS_LW0_BIT_POS(v)      (((unsigned)(v) & 0x7u) << 24)
#define RYG_RRS_LW0_POLARITY        (1u << 31)
#define RYG_RRS_LW0_MASK            0x87F37F7Fu
#define RYG_RRS_LW1_CONST_BITS(v)   (((unsigned)(v) & 0xFFu) << 0)
#define RYG_RRS_LW1_MIN_OFFSET(v)   (((unsigned)(v) & 0xFFu) << 8)
#define RYG_RRS_LW1_MAX_OFFSET(v)   (((unsigned)(v) & 0xFFu) << 16)
#define RYG_RRS_LW1_MASK            0x00FFFFFFu

#define RYG_RRS_MODE_READ_START(v)  (((unsigned)(v) & 0x7Fu) << 0)
#define RYG_RRS_MODE_DOUT_START(v)  (((unsigned)(v) & 0x7Fu) << 8)
#define RYG_RRS_MODE_MASK           0x00007F7Fu

#define RYG_RRS_TPL(kind, arg)      ((((unsigned)(kind) & 0xFu) << 12) | ((unsigned)(arg) & 0xFFFu))
#define RYG_RRS_TPL_MASK            0x0000FFFFu

#define RYG_RRS_ENC_TWOS        0u
#define RYG_RRS_ENC_SIGN_MAG    1u
#define RYG_RRS_ENC_OFFSET_BIN  2u

#define RYG_RRS_TPL_END         0u
#define RYG_RRS_TPL_CMD         1u
#define RYG_RRS_TPL_ADDR        2u
#define RYG_RRS_TPL_ADDR_COL    3u
#define RYG_RRS_TPL_ADDR_ROW    4u
#define RYG_RRS_TPL_DIN         5u
#define RYG_RRS_TPL_DIN_OFFSET  6u
#define RYG_RRS_TPL_WAIT        7u
#define RYG_RRS_TPL_WAIT_RB     8u
#define RYG_RRS_TPL_TIMING      9u
#define RYG_RRS_TPL_DOUT        10u
#define RYG_RRS_TPL_DIN_LEVEL   11u

#define RYG_RRS_MODE_SLC 0u
#define RYG_RRS_MODE_MLC 1u
#define RYG_RRS_MODE_TLC 2u
#define RYG_RRS_MODE_QLC 3u

/* Level table entry of a cell mode's level */
#define RYG_RRS_LEVEL_BASE_SLC  0u
#define RYG_RRS_LEVEL_BASE_MLC  1u
#define RYG_RRS_LEVEL_BASE_TLC  4u
#define RYG_RRS_LEVEL_BASE_QLC  11u

/* ---------------------------------------------------------------------------
 * Request descriptor, 77 bits, bit positions from bit 0
 * ------------------------------------------------------------------------- */
#define RYG_RRS_REQ_BITS             77u
#define RYG_RRS_REQ_TAG_LSB          0u
#define RYG_RRS_REQ_TAG_WIDTH        8u
#define RYG_RRS_REQ_TARGET_LSB       8u
#define RYG_RRS_REQ_TARGET_WIDTH     2u
#define RYG_RRS_REQ_ROW_LSB          10u
#define RYG_RRS_REQ_ROW_WIDTH        24u
#define RYG_RRS_REQ_COLUMN_LSB       34u
#define RYG_RRS_REQ_COLUMN_WIDTH     16u
#define RYG_RRS_REQ_BEATS_LSB        50u
#define RYG_RRS_REQ_BEATS_WIDTH      10u
#define RYG_RRS_REQ_PAGE_TYPE_LSB    60u
#define RYG_RRS_REQ_PAGE_TYPE_WIDTH  4u
#define RYG_RRS_REQ_GROUP_LSB        64u
#define RYG_RRS_REQ_GROUP_WIDTH      4u
#define RYG_RRS_REQ_LLR_TABLE_LSB    68u
#define RYG_RRS_REQ_LLR_TABLE_WIDTH  2u
#define RYG_RRS_REQ_HARD_LIMIT_LSB   70u
#define RYG_RRS_REQ_HARD_LIMIT_WIDTH 6u
#define RYG_RRS_REQ_SOFT_ENABLE_LSB  76u

/* ---------------------------------------------------------------------------
 * Completion entry, 40 bits
 * ------------------------------------------------------------------------- */
#define RYG_RRS_CMP_BITS             40u
#define RYG_RRS_CMP_TAG(e)           ((unsigned)((e) & 0xFFu))
#define RYG_RRS_CMP_STATUS(e)        ((unsigned)(((e) >> 8) & 0xFu))
#define RYG_RRS_CMP_ATTEMPTS(e)      ((unsigned)(((e) >> 12) & 0x3Fu))
#define RYG_RRS_CMP_STEP(e)          ((unsigned)(((e) >> 18) & 0x1Fu))
#define RYG_RRS_CMP_SOFT_STARTED(e)  ((unsigned)(((e) >> 23) & 0x1u))
#define RYG_RRS_CMP_INFO(e)          ((unsigned)(((e) >> 24) & 0xFFFFu))

#define RYG_RRS_ST_OK               0u
#define RYG_RRS_ST_INVALID          1u
#define RYG_RRS_ST_UNCORRECTABLE    2u
#define RYG_RRS_ST_SOFT_RANGE       3u
#define RYG_RRS_ST_ABORTED          4u
#define RYG_RRS_ST_PHY_TIMEOUT      5u
#define RYG_RRS_ST_PHY_LENGTH       6u
#define RYG_RRS_ST_STATUS_FAIL      7u
#define RYG_RRS_ST_DIE_TIMEOUT      8u
#define RYG_RRS_ST_VERDICT_TIMEOUT  9u

/* ---------------------------------------------------------------------------
 * LLR beats
 * ------------------------------------------------------------------------- */
#define RYG_RRS_LLR_MAX          15
#define RYG_RRS_LLR_CELL_LSB(i)  (5u * (unsigned)(i))

/* ---------------------------------------------------------------------------
 * PHY command entries, as in the RLS
 * ------------------------------------------------------------------------- */
#define RYG_RRS_PHY_CMD      0u
#define RYG_RRS_PHY_ADDR     1u
#define RYG_RRS_PHY_DIN      2u
#define RYG_RRS_PHY_DOUT     3u
#define RYG_RRS_PHY_WAIT     4u
#define RYG_RRS_PHY_WAIT_RB  5u
#define RYG_RRS_PHY_TIMING   6u
#define RYG_RRS_PHY_ENTRY_KIND(e)   (((e) >> 18) & 0x7u)
#define RYG_RRS_PHY_ENTRY_TARGET(e) (((e) >> 16) & 0x3u)
#define RYG_RRS_PHY_ENTRY_ARG(e)    ((e) & 0xFFFFu)

#endif
