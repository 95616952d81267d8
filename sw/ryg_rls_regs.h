/* ============================================================================
 * ryg_rls_regs.h
 * Register map of the read-level sweep engine
 * ============================================================================ */

#ifndef RYG_RLS_REGS_H
#define RYG_RLS_REGS_H

/* ---------------------------------------------------------------------------
 * Register offsets
 * ------------------------------------------------------------------------- */
#define RYG_ID                0x0000u
#define RYG_VERSION           0x0004u
#define RYG_CMD               0x0008u
#define RYG_STATUS            0x000Cu
#define RYG_IRQ_STATUS        0x0010u
#define RYG_IRQ_MASK          0x0014u
#define RYG_WATCHDOG          0x0018u
#define RYG_COMP_LO           0x0020u
#define RYG_COMP_HI           0x0024u
#define RYG_CNT_PAGES         0x0030u
#define RYG_CNT_READS         0x0034u
#define RYG_CNT_STRAY         0x0038u
#define RYG_CNT_DOUT_HOLD     0x003Cu
#define RYG_CNT_STALL         0x0040u
#define RYG_LLR_VALLEY        0x0050u
#define RYG_LLR_SOFT0         0x0054u
#define RYG_LLR_SOFT1         0x0058u
#define RYG_LLR_FLAGS         0x005Cu
#define RYG_LLR(k)            (0x0060u + 4u * (unsigned)(k))
#define RYG_ABOVE(set, ctx)   (0x0080u + 8u * (unsigned)(set) + 4u * (unsigned)(ctx))
#define RYG_DESC(n)           (0x0100u + 4u * (unsigned)(n))
#define RYG_LEVEL_W0(i)       (0x0400u + 8u * (unsigned)(i))
#define RYG_LEVEL_W1(i)       (0x0404u + 8u * (unsigned)(i))
#define RYG_MODE(m)           (0x0500u + 4u * (unsigned)(m))
#define RYG_TEMPLATE(t)       (0x0800u + 4u * (unsigned)(t))
#define RYG_HIST(set, ctx, b) (0x1000u + 0x800u * (unsigned)(set) + 0x400u * (unsigned)(ctx) + 4u * (unsigned)(b))

#define RYG_ID_VALUE          0x52594752u
#define RYG_VERSION_VALUE     0x00010001u
#define RYG_VERSION_MAJOR(v)  (((v) >> 16) & 0xFFFFu)
#define RYG_VERSION_MINOR(v)  ((v) & 0xFFFFu)
#define RYG_DESC_WORDS        12u
#define RYG_LEVEL_ENTRIES     26u
#define RYG_MODE_ENTRIES      4u
#define RYG_TEMPLATE_ENTRIES  128u

/* ---------------------------------------------------------------------------
 * CMD bits, one per write
 * ------------------------------------------------------------------------- */
#define RYG_CMD_PUSH            (1u << 0)
#define RYG_CMD_ABORT           (1u << 1)
#define RYG_CMD_POP             (1u << 2)
#define RYG_CMD_RESUME          (1u << 3)
#define RYG_CMD_CLEAR_COUNTERS  (1u << 4)
#define RYG_CMD_RELEASE_SET0    (1u << 5)
#define RYG_CMD_RELEASE_SET1    (1u << 6)
#define RYG_CMD_DISCARD_RESTORE (1u << 7)

/* ---------------------------------------------------------------------------
 * STATUS fields
 * ------------------------------------------------------------------------- */
#define RYG_STATUS_ENGINE_BUSY  (1u << 0)
#define RYG_STATUS_AXI_BUSY     (1u << 1)
#define RYG_STATUS_HALTED       (1u << 2)
#define RYG_STATUS_QUEUE_FULL   (1u << 3)
#define RYG_STATUS_COMP_VALID   (1u << 4)
#define RYG_STATUS_JOB_ACTIVE   (1u << 5)
#define RYG_STATUS_RESTORE_PEND (1u << 6)
#define RYG_STATUS_DESC_COUNT(s)   (((s) >> 8) & 0xFu)
#define RYG_STATUS_COMP_COUNT(s)   (((s) >> 16) & 0x1Fu)
#define RYG_STATUS_SET_STATE(s, n) (((s) >> (24u + 2u * (unsigned)(n))) & 0x3u)

/* ---------------------------------------------------------------------------
 * LLR registers
 * ------------------------------------------------------------------------- */
#define RYG_LLR_VALLEY_CODE(v)   ((v) & 0xFFu)
#define RYG_LLR_VALLEY_VALID(v)  (((v) >> 8) & 0x1u)
#define RYG_LLR_SOFT(v, k)       (((v) >> (8u * (unsigned)(k))) & 0xFFu)
#define RYG_LLR_ZERO_A(v)        ((v) & 0xFFu)
#define RYG_LLR_ZERO_B(v)        (((v) >> 8) & 0xFFu)
#define RYG_LLR_VALUE(v)         ((v) & 0xFFFFu)

#define RYG_SET_FREE   0u
#define RYG_SET_FILL   1u
#define RYG_SET_DRAIN  2u
#define RYG_SET_HELD   3u

/* ---------------------------------------------------------------------------
 * IRQ_STATUS and IRQ_MASK bits
 * ------------------------------------------------------------------------- */
#define RYG_IRQ_COMPLETION  (1u << 0)
#define RYG_IRQ_OVERFLOW    (1u << 1)
#define RYG_IRQ_HALTED      (1u << 2)
#define RYG_IRQ_SATURATION  (1u << 3)
#define RYG_IRQ_STRAY       (1u << 4)

/* ---------------------------------------------------------------------------
 * Descriptor words
 * ------------------------------------------------------------------------- */
#define RYG_D0_JOB_ID(v)        (((unsigned)(v) & 0xFFFFu) << 0)
#define RYG_D0_TARGET(v)        (((unsigned)(v) & 0x3u) << 16)
#define RYG_D0_MODE(v)          (((unsigned)(v) & 0x3u) << 18)
#define RYG_D0_LEVEL(v)         (((unsigned)(v) & 0xFu) << 20)
#define RYG_D0_ORDER(v)         (((unsigned)(v) & 0x3u) << 24)
#define RYG_D0_WINDOW           (1u << 26)
#define RYG_D0_READ_RECORDS     (1u << 27)
#define RYG_D0_HIST_DUMP        (1u << 28)
#define RYG_D0_CLASSIFY         (1u << 29)
#define RYG_D0_LLR              (1u << 30)
#define RYG_D0_HOLD             (1u << 31)
#define RYG_D1_ROW(v)           (((unsigned)(v) & 0xFFFFFFu) << 0)
#define RYG_D1_START(v)         (((unsigned)(v) & 0xFFu) << 24)
#define RYG_D2_COLUMN(v)        (((unsigned)(v) & 0xFFFFu) << 0)
#define RYG_D2_PAGES(v)         (((unsigned)(v) & 0xFFFFu) << 16)
#define RYG_D3_ROW_STRIDE(v)    (((unsigned)(v) & 0xFFFFFFu) << 0)
#define RYG_D3_STEP(v)          (((unsigned)(v) & 0xFFu) << 24)
#define RYG_D4_PAGE_BEATS(v)    (((unsigned)(v) & 0xFFFu) << 0)
#define RYG_D4_LEVELS(v)        (((unsigned)(v) & 0x1FFu) << 12)
#define RYG_D4_REPEAT(v)        (((unsigned)(v) & 0x1Fu) << 21)
#define RYG_D4_VALLEY_WIDTH(v)  (((unsigned)(v) & 0x3u) << 26)
#define RYG_D5_WINDOW_START(v)  (((unsigned)(v) & 0xFFFu) << 0)
#define RYG_D5_SOFT_STEP(v)     (((unsigned)(v) & 0xFFu) << 12)
#define RYG_D6_BISECT_TARGET(v) (((unsigned)(v) & 0x3FFFFu) << 0)

#define RYG_MODE_SLC 0u
#define RYG_MODE_MLC 1u
#define RYG_MODE_TLC 2u
#define RYG_MODE_QLC 3u

#define RYG_ORDER_ASCENDING  0u
#define RYG_ORDER_DESCENDING 1u
#define RYG_ORDER_BISECTING  2u

/* ---------------------------------------------------------------------------
 * Completion entry
 * ------------------------------------------------------------------------- */
#define RYG_COMP_JOB_ID(lo)       ((lo) & 0xFFFFu)
#define RYG_COMP_STATUS(lo)       (((lo) >> 16) & 0xFu)
#define RYG_COMP_SET_INDEX(lo)    (((lo) >> 20) & 0x1u)
#define RYG_COMP_SET_USED(lo)     (((lo) >> 21) & 0x1u)
#define RYG_COMP_HELD(lo)         (((lo) >> 22) & 0x1u)
#define RYG_COMP_SATURATED(lo)    (((lo) >> 23) & 0x1u)
#define RYG_COMP_VALLEY(lo)       (((lo) >> 24) & 0xFFu)
#define RYG_COMP_BISECT_LEVEL(hi) ((hi) & 0xFFu)
#define RYG_COMP_BISECT_FOUND(hi) (((hi) >> 8) & 0x1u)
#define RYG_COMP_VALLEY_VALID(hi) (((hi) >> 9) & 0x1u)
#define RYG_COMP_PAGES(hi)        (((hi) >> 16) & 0xFFFFu)

#define RYG_STATUS_OK                 0u
#define RYG_STATUS_INVALID_DESCRIPTOR 1u
#define RYG_STATUS_ABORTED            2u
#define RYG_STATUS_FLUSHED            3u
#define RYG_STATUS_PHY_TIMEOUT        4u
#define RYG_STATUS_PHY_LENGTH         5u
#define RYG_STATUS_AXI_WRITE_ERROR    6u
#define RYG_STATUS_AXI_READ_ERROR     7u

/* ---------------------------------------------------------------------------
 * Command tables
 * ------------------------------------------------------------------------- */
#define RYG_LW0_CHANGE_START(v) (((unsigned)(v) & 0x7Fu) << 0)
#define RYG_LW0_READ_START(v)   (((unsigned)(v) & 0x7Fu) << 8)
#define RYG_LW0_ENCODING(v)     (((unsigned)(v) & 0x3u) << 16)
#define RYG_LW0_FIELD_WIDTH(v)  (((unsigned)(v) & 0xFu) << 20)
#define RYG_LW0_BIT_POS(v)      (((unsigned)(v) & 0x7u) << 24)
#define RYG_LW0_POLARITY        (1u << 31)
#define RYG_LW1_CONST_BITS(v)   (((unsigned)(v) & 0xFFu) << 0)
#define RYG_LW1_MIN_OFFSET(v)   (((unsigned)(v) & 0xFFu) << 8)
#define RYG_LW1_MAX_OFFSET(v)   (((unsigned)(v) & 0xFFu) << 16)
#define RYG_MODE_START(v)       (((unsigned)(v) & 0x7Fu) << 0)
#define RYG_MODE_END(v)         (((unsigned)(v) & 0x7Fu) << 8)
#define RYG_TPL(kind, arg)      ((((unsigned)(kind) & 0xFu) << 12) | ((unsigned)(arg) & 0xFFFu))

#define RYG_ENC_TWOS        0u
#define RYG_ENC_SIGN_MAG    1u
#define RYG_ENC_OFFSET_BIN  2u

#define RYG_TPL_END         0u
#define RYG_TPL_CMD         1u
#define RYG_TPL_ADDR        2u
#define RYG_TPL_ADDR_COL    3u
#define RYG_TPL_ADDR_ROW    4u
#define RYG_TPL_DIN         5u
#define RYG_TPL_DIN_OFFSET  6u
#define RYG_TPL_WAIT        7u
#define RYG_TPL_WAIT_RB     8u
#define RYG_TPL_TIMING      9u
#define RYG_TPL_DOUT        10u

/* Level table entry of a cell mode's level */
#define RYG_LEVEL_BASE_SLC  0u
#define RYG_LEVEL_BASE_MLC  1u
#define RYG_LEVEL_BASE_TLC  4u
#define RYG_LEVEL_BASE_QLC  11u

/* ---------------------------------------------------------------------------
 * PHY command entries
 * ------------------------------------------------------------------------- */
#define RYG_PHY_CMD      0u
#define RYG_PHY_ADDR     1u
#define RYG_PHY_DIN      2u
#define RYG_PHY_DOUT     3u
#define RYG_PHY_WAIT     4u
#define RYG_PHY_WAIT_RB  5u
#define RYG_PHY_TIMING   6u
#define RYG_PHY_ENTRY_KIND(e)   (((e) >> 18) & 0x7u)
#define RYG_PHY_ENTRY_TARGET(e) (((e) >> 16) & 0x3u)
#define RYG_PHY_ENTRY_ARG(e)    ((e) & 0xFFFFu)

/* ---------------------------------------------------------------------------
 * Host memory layout, byte offsets from the result base
 * ------------------------------------------------------------------------- */
#define RYG_MEM_JOB_RECORD       0x0000u
#define RYG_MEM_HIST_DUMP        0x0100u
#define RYG_MEM_PAGE_BLOCKS      0x1000u
#define RYG_MEM_JOB_RECORD_BEATS 22u
#define RYG_MEM_HIST_DUMP_BEATS  257u
#define RYG_MEM_WINDOW_BYTES     20480u
#define RYG_MEM_RECORD_BYTES     64u
#define RYG_BISECT_LEVEL_SLOTS   9u

#endif
