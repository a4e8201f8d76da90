/* ============================================================================
 * grf_l2_regs.h : Griffin-L2 register offsets and fields
 * ============================================================================ */

#ifndef GRF_L2_REGS_H
#define GRF_L2_REGS_H

/* ----------------------------------------------------------------------------
 * Offsets
 * ---------------------------------------------------------------------------- */

#define GRF_L2_REG_ID          0x000u
#define GRF_L2_REG_ENABLE      0x004u
#define GRF_L2_REG_POWER       0x008u
#define GRF_L2_REG_POWER_STAT  0x00Cu
#define GRF_L2_REG_ERR_STAT    0x010u
#define GRF_L2_REG_ERR_ADDR_L  0x014u
#define GRF_L2_REG_ERR_ADDR_H  0x018u
#define GRF_L2_REG_IRQ_EN      0x01Cu
#define GRF_L2_REG_CNT_CTRL    0x020u
#define GRF_L2_REG_CNT_BASE    0x100u

/* Counter n: low half, then high half as latched by the low half read */
#define GRF_L2_REG_CNT_L(n)    (GRF_L2_REG_CNT_BASE + 8u * (n))
#define GRF_L2_REG_CNT_H(n)    (GRF_L2_REG_CNT_BASE + 8u * (n) + 4u)

/* ----------------------------------------------------------------------------
 * ID
 * ---------------------------------------------------------------------------- */

#define GRF_L2_ID_VALUE        0x47524C31u

/* ----------------------------------------------------------------------------
 * ENABLE and POWER
 * ---------------------------------------------------------------------------- */

#define GRF_L2_ENABLE_GRANT    (1u << 0)
#define GRF_L2_ENABLE_CLKGATE  (1u << 1)
#define GRF_L2_ENABLE_MASK     0x3u

#define GRF_L2_POWER_FORCE_ON  (1u << 0)

/* POWER_STAT: clock of each domain gated */
#define GRF_L2_POWER_STAT_CHK       (1u << 0)
#define GRF_L2_POWER_STAT_GROUP(g)  (1u << (1u + (g)))
#define GRF_L2_POWER_STAT_MASK      0x1Fu

/* ----------------------------------------------------------------------------
 * Errors and interrupt
 * ---------------------------------------------------------------------------- */

/* ERR_STATUS, write 1 to clear; IRQ_EN has the same layout */
#define GRF_L2_ERR_STAT_FILL      (1u << 0)
#define GRF_L2_ERR_STAT_UP_PROTO  (1u << 1)
#define GRF_L2_ERR_STAT_MASK      0x3u

#define GRF_L2_IRQ_EN_FILL        GRF_L2_ERR_STAT_FILL
#define GRF_L2_IRQ_EN_UP_PROTO    GRF_L2_ERR_STAT_UP_PROTO
#define GRF_L2_IRQ_EN_MASK        GRF_L2_ERR_STAT_MASK

/* ERR_ADDR_L holds line address bits 31:6 in place, ERR_ADDR_H bits 43:32 */
#define GRF_L2_ERR_ADDR_L_MASK    0xFFFFFFC0u
#define GRF_L2_ERR_ADDR_H_MASK    0xFFFu

/* ----------------------------------------------------------------------------
 * Counters
 * ---------------------------------------------------------------------------- */

#define GRF_L2_CNT_CTRL_RUN    (1u << 0)
#define GRF_L2_CNT_CTRL_CLEAR  (1u << 1)

#define GRF_L2_CNT_BITS        48u
#define GRF_L2_CNT_H_MASK      0xFFFFu

#define GRF_L2_CNT_HITS         0u
#define GRF_L2_CNT_MISSES       1u
#define GRF_L2_CNT_SNOOPS       2u
#define GRF_L2_CNT_SNP_FILTER   3u
#define GRF_L2_CNT_SNP_TO_LSU   4u
#define GRF_L2_CNT_PARKED       5u
#define GRF_L2_CNT_RECALLS      6u
#define GRF_L2_CNT_WB_IN        7u
#define GRF_L2_CNT_WB_OUT       8u
#define GRF_L2_CNT_ENT_GRANT    9u
#define GRF_L2_CNT_ENT_REFUSE   10u
#define GRF_L2_CNT_CYCLES       11u
#define GRF_L2_CNT_COUNT        12u

#endif
