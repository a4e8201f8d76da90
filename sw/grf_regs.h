/* ============================================================================
 * grf_regs.h : Griffin-LSU register offsets and fields
 * ============================================================================ */

#ifndef GRF_REGS_H
#define GRF_REGS_H

/* ----------------------------------------------------------------------------
 * Offsets
 * ---------------------------------------------------------------------------- */

#define GRF_REG_ID          0x000u
#define GRF_REG_MODE        0x004u
#define GRF_REG_MODE_STAT   0x008u
#define GRF_REG_ENABLE      0x00Cu
#define GRF_REG_POWER       0x010u
#define GRF_REG_POWER_STAT  0x014u
#define GRF_REG_ERR_STAT    0x018u
#define GRF_REG_ERR_ADDR_L  0x01Cu
#define GRF_REG_ERR_ADDR_H  0x020u
#define GRF_REG_IRQ_EN      0x024u
#define GRF_REG_CNT_CTRL    0x028u
#define GRF_REG_CNT_BASE    0x100u

/* Counter n: low half, then high half as latched by the low half read */
#define GRF_REG_CNT_L(n)    (GRF_REG_CNT_BASE + 8u * (n))
#define GRF_REG_CNT_H(n)    (GRF_REG_CNT_BASE + 8u * (n) + 4u)

/* ----------------------------------------------------------------------------
 * ID
 * ---------------------------------------------------------------------------- */

#define GRF_ID_VALUE        0x47524601u

/* ----------------------------------------------------------------------------
 * MODE and MODE_STAT
 * ---------------------------------------------------------------------------- */

#define GRF_MODE_MASK       0x3u
#define GRF_MODE_RVWMO      0x0u
#define GRF_MODE_TSO        0x1u
#define GRF_MODE_TSO_RRB    0x2u

#define GRF_MODE_STAT_ACTIVE_SHIFT   0u
#define GRF_MODE_STAT_ACTIVE_MASK    0x3u
#define GRF_MODE_STAT_PENDING_SHIFT  4u
#define GRF_MODE_STAT_PENDING        (1u << GRF_MODE_STAT_PENDING_SHIFT)

/* ----------------------------------------------------------------------------
 * ENABLE and POWER
 * ---------------------------------------------------------------------------- */

#define GRF_ENABLE_PREFETCH  (1u << 0)
#define GRF_ENABLE_WAYPRED   (1u << 1)
#define GRF_ENABLE_RRB       (1u << 2)
#define GRF_ENABLE_CLKGATE   (1u << 3)
#define GRF_ENABLE_MASK      0xFu

#define GRF_POWER_FORCE_ON   (1u << 0)

/* POWER_STAT: clock of each domain gated */
#define GRF_POWER_STAT_LQ       (1u << 0)
#define GRF_POWER_STAT_SQ       (1u << 1)
#define GRF_POWER_STAT_SB       (1u << 2)
#define GRF_POWER_STAT_RRB      (1u << 3)
#define GRF_POWER_STAT_PF       (1u << 4)
#define GRF_POWER_STAT_BANK(b)  (1u << (5u + (b)))
#define GRF_POWER_STAT_MSHR     (1u << 13)
#define GRF_POWER_STAT_MASK     0x3FFFu

/* ----------------------------------------------------------------------------
 * Errors and interrupt
 * ---------------------------------------------------------------------------- */

/* ERR_STATUS, write 1 to clear; IRQ_EN has the same layout */
#define GRF_ERR_STAT_ST_DROP  (1u << 0)
#define GRF_ERR_STAT_DEV_ST   (1u << 1)
#define GRF_ERR_STAT_MASK     0x3u

#define GRF_IRQ_EN_ST_DROP    GRF_ERR_STAT_ST_DROP
#define GRF_IRQ_EN_DEV_ST     GRF_ERR_STAT_DEV_ST
#define GRF_IRQ_EN_MASK       GRF_ERR_STAT_MASK

/* ERR_ADDR_H holds address bits 43:32 */
#define GRF_ERR_ADDR_H_MASK   0xFFFu

/* ----------------------------------------------------------------------------
 * Counters
 * ---------------------------------------------------------------------------- */

#define GRF_CNT_CTRL_RUN     (1u << 0)
#define GRF_CNT_CTRL_CLEAR   (1u << 1)

#define GRF_CNT_BITS         48u
#define GRF_CNT_H_MASK       0xFFFFu

#define GRF_CNT_LOADS           0u
#define GRF_CNT_STORES          1u
#define GRF_CNT_WAY_READS       2u
#define GRF_CNT_WAY_MISPRED     3u
#define GRF_CNT_HITS            4u
#define GRF_CNT_MISSES          5u
#define GRF_CNT_MISS_CYCLES     6u
#define GRF_CNT_STORES_DRAINED  7u
#define GRF_CNT_SNOOPS          8u
#define GRF_CNT_PARKED          9u
#define GRF_CNT_PARK_WORST      10u
#define GRF_CNT_SNP_SQUASH      11u
#define GRF_CNT_RRB_FULL        12u
#define GRF_CNT_MSHR_FULL       13u
#define GRF_CNT_PF_ISSUED       14u
#define GRF_CNT_PF_USED         15u
#define GRF_CNT_CYCLES          16u
#define GRF_CNT_MISS_MAX        17u
#define GRF_CNT_COUNT           18u

#endif
