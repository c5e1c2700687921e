#ifndef TK_FRONTEND_REGS_H
#define TK_FRONTEND_REGS_H

/* Register offsets (bytes, 64-bit registers) */
#define TK_REG_CTRL                 0x000u
#define TK_REG_POWER                0x008u
#define TK_REG_FILTER               0x010u
#define TK_REG_WDOG                 0x018u
#define TK_REG_BKPT0                0x020u
#define TK_REG_BKPT1                0x028u
#define TK_REG_BKPT2                0x030u
#define TK_REG_BKPT3                0x038u
#define TK_REG_BKPT(n)              (TK_REG_BKPT0 + 8u * (unsigned)(n))
#define TK_REG_STATUS               0x040u
#define TK_REG_ERRINFO              0x048u
#define TK_REG_CNT_UOPS_UOC         0x080u
#define TK_REG_CNT_UOPS_LEGACY      0x088u
#define TK_REG_CNT_INSTS            0x090u
#define TK_REG_CNT_IC_DATA_READS    0x098u
#define TK_REG_CNT_UOC_LOOKUPS      0x0A0u
#define TK_REG_CNT_UOC_HITS         0x0A8u
#define TK_REG_CNT_UOC_BUILDS       0x0B0u
#define TK_REG_CNT_UOC_ABORTS       0x0B8u
#define TK_REG_CNT_PARITY_ERRORS    0x0C0u
#define TK_REG_CNT_SNOOP_HITS       0x0C8u
#define TK_REG_CNT_RESYNCS          0x0D0u
#define TK_REG_CNT_WDOG_TRIPS       0x0D8u
#define TK_REG_CNT_GATED_CYCLES     0x0E0u
#define TK_REG_CNT_CYCLES           0x0E8u
#define TK_REG_CNT_UOC_LINES        0x0F0u
#define TK_REG_CNT_UOC_BANK_READS   0x0F8u
#define TK_REG_CNT_UOC_NO_CUT       0x100u

#define TK_BKPT_COUNT               4u

/* CTRL */
#define TK_CTRL_UOC_EN_SHIFT        0
#define TK_CTRL_UOC_EN_MASK         0x1ull
#define TK_CTRL_GATE_EN_SHIFT       1
#define TK_CTRL_GATE_EN_MASK        0x2ull
#define TK_CTRL_FILTER_EN_SHIFT     2
#define TK_CTRL_FILTER_EN_MASK      0x4ull
#define TK_CTRL_FORCE_LEGACY_SHIFT  3
#define TK_CTRL_FORCE_LEGACY_MASK   0x8ull
#define TK_CTRL_RESET               0x7ull

/* POWER */
#define TK_POWER_SLEEP_AFTER_SHIFT  0
#define TK_POWER_SLEEP_AFTER_MASK   0xFFull
#define TK_POWER_WAKE_CYCLES_SHIFT  8
#define TK_POWER_WAKE_CYCLES_MASK   0x300ull
#define TK_POWER_RESET              0x110ull

/* FILTER */
#define TK_FILTER_INTERVAL_SHIFT    0
#define TK_FILTER_INTERVAL_MASK     0xFFFFull
#define TK_FILTER_RESET             0x1000ull

/* WDOG */
#define TK_WDOG_LIMIT_SHIFT         0
#define TK_WDOG_LIMIT_MASK          0xFFFFull
#define TK_WDOG_FORCE_SHIFT         16
#define TK_WDOG_FORCE_MASK          0xFFFF0000ull
#define TK_WDOG_RESET               0x00400400ull

/* BKPT0 to BKPT3 (address bit 0 is ignored) */
#define TK_BKPT_ADDR_SHIFT          1
#define TK_BKPT_ADDR_MASK           0x0000007FFFFFFFFEull
#define TK_BKPT_ENABLE_SHIFT        63
#define TK_BKPT_ENABLE_MASK         0x8000000000000000ull
#define TK_BKPT_RESET               0x0ull

/* STATUS (read-only) */
#define TK_STATUS_STREAM_SHIFT      0
#define TK_STATUS_STREAM_MASK       0x1ull
#define TK_STATUS_GATED_SHIFT       1
#define TK_STATUS_GATED_MASK        0x2ull
#define TK_STATUS_FORCED_SHIFT      2
#define TK_STATUS_FORCED_MASK       0x4ull

/* ERRINFO (read-only, last parity error) */
#define TK_ERRINFO_VALID_SHIFT      0
#define TK_ERRINFO_VALID_MASK       0x1ull
#define TK_ERRINFO_DATA_SHIFT       1
#define TK_ERRINFO_DATA_MASK        0x2ull
#define TK_ERRINFO_WAY_SHIFT        2
#define TK_ERRINFO_WAY_MASK         0xCull
#define TK_ERRINFO_LINE_SHIFT       6
#define TK_ERRINFO_LINE_MASK        0x00000FFFFFFFFFC0ull

#endif
