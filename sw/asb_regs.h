/* ============================================================================
 * asb_regs.h : Assabet-FEC register map
 * ============================================================================ */

#ifndef ASB_REGS_H
#define ASB_REGS_H

#include <stdint.h>

/* ----------------------------------------------------------------------------
 * Global registers
 * ------------------------------------------------------------------------- */
#define ASB_ID                  0x000u
#define ASB_BUILD               0x004u
#define ASB_MAP                 0x008u
#define ASB_STATUS              0x00Cu
#define ASB_RX_RST              0x010u
#define ASB_TX_RST              0x014u
#define ASB_SCALE               0x018u
#define ASB_SYNC                0x01Cu
#define ASB_INT_STATUS          0x020u
#define ASB_INT_ENABLE          0x024u
#define ASB_SNAPSHOT            0x028u
#define ASB_MAP_CLR             0x02Cu
#define ASB_VERSION             0x030u

#define ASB_ID_VALUE            0x41534246u

/* BUILD */
#define ASB_BUILD_CHASE_EN      (1u << 0)
#define ASB_BUILD_SCHED_EN      (1u << 1)
#define ASB_BUILD_HIST_EN       (1u << 2)
#define ASB_BUILD_NUM_CH_SHIFT  8
#define ASB_BUILD_NUM_CH_MASK   (0x7u << ASB_BUILD_NUM_CH_SHIFT)
#define ASB_BUILD_LANES_SHIFT   16
#define ASB_BUILD_LANES_MASK    (0x3Fu << ASB_BUILD_LANES_SHIFT)

/* MAP */
#define ASB_MAP_MASK            0x3u
#define ASB_MAP_1X400           0u
#define ASB_MAP_2X200           1u
#define ASB_MAP_1X200_2X100     2u
#define ASB_MAP_4X100           3u

/* STATUS */
#define ASB_STATUS_LOCK(ch)     (1u << (ch))
#define ASB_STATUS_LOCK_MASK    0xFu
#define ASB_STATUS_MAP_REFUSED  (1u << 8)
#define ASB_STATUS_MAP_READY    (1u << 9)

/* RX_RST and TX_RST */
#define ASB_RST_CH(ch)          (1u << (ch))

/* SCALE */
#define ASB_SCALE_X_SHIFT       0
#define ASB_SCALE_X_MASK        (0xFFu << ASB_SCALE_X_SHIFT)
#define ASB_SCALE_Y_SHIFT       8
#define ASB_SCALE_Y_MASK        (0xFFu << ASB_SCALE_Y_SHIFT)
#define ASB_SCALE_RESET         0x2020u

/* SYNC */
#define ASB_SYNC_THR_SHIFT      0
#define ASB_SYNC_THR_MASK       (0xFu << ASB_SYNC_THR_SHIFT)
#define ASB_SYNC_LOCK_SHIFT     8
#define ASB_SYNC_LOCK_MASK      (0xFu << ASB_SYNC_LOCK_SHIFT)
#define ASB_SYNC_UNLOCK_SHIFT   16
#define ASB_SYNC_UNLOCK_MASK    (0xFu << ASB_SYNC_UNLOCK_SHIFT)
#define ASB_SYNC_RESET          0x00030204u

/* VERSION, release 1.0 */
#define ASB_VERSION_MAJOR_SHIFT 16
#define ASB_VERSION_MAJOR_MASK  (0xFFFFu << ASB_VERSION_MAJOR_SHIFT)
#define ASB_VERSION_MINOR_SHIFT 0
#define ASB_VERSION_MINOR_MASK  (0xFFFFu << ASB_VERSION_MINOR_SHIFT)
#define ASB_VERSION_VALUE       0x00010000u

/* SNAPSHOT and MAP_CLR */
#define ASB_SNAPSHOT_CAPTURE    (1u << 0)
#define ASB_MAP_CLR_REFUSED     (1u << 0)

/* ----------------------------------------------------------------------------
 * Interrupts: bit 8 ch + e of INT_STATUS and INT_ENABLE
 * ------------------------------------------------------------------------- */
#define ASB_EVT_LOF             0
#define ASB_EVT_LOCK            1
#define ASB_EVT_UNCORR          2
#define ASB_EVT_ABANDON         3
#define ASB_EVT_LATE_REJECT     4
#define ASB_EVT_EGR_DROP        5
#define ASB_EVT_TX_UNDERRUN     6
#define ASB_EVT_STALE           7

#define ASB_INT_BIT(ch, evt)    (1u << (8u * (ch) + (evt)))
#define ASB_INT_CH_MASK(ch)     (0xFFu << (8u * (ch)))

/* ----------------------------------------------------------------------------
 * Counters of channel ch, captured by SNAPSHOT
 * ------------------------------------------------------------------------- */
#define ASB_CNT_BASE(ch)        (0x100u + 0x40u * (ch))

#define ASB_CNT_PREFEC_LO       0x00u
#define ASB_CNT_PREFEC_HI       0x04u
#define ASB_CNT_CORR_LO         0x08u
#define ASB_CNT_CORR_HI         0x0Cu
#define ASB_CNT_UNCORR          0x10u
#define ASB_CNT_SLOT_USED       0x14u
#define ASB_CNT_SLOT_LENT       0x18u
#define ASB_CNT_SLOT_BORROWED   0x1Cu
#define ASB_CNT_TAIL_REJECT     0x20u
#define ASB_CNT_DEC_FAIL        0x24u
#define ASB_CNT_ABANDON         0x28u
#define ASB_CNT_LATE_REJECT     0x2Cu
#define ASB_CNT_FLIP_STALL      0x30u
#define ASB_CNT_EGR_DROP        0x34u
#define ASB_CNT_TX_UNDERRUN     0x38u
#define ASB_CNT_TX_DISCARD      0x3Cu

#define ASB_CNT(ch, off)        (ASB_CNT_BASE(ch) + (off))
#define ASB_CNT_HI_MASK         0xFFFFu

/* ----------------------------------------------------------------------------
 * Decode slot histograms (HIST_EN builds), bin b of channel ch
 * ------------------------------------------------------------------------- */
#define ASB_HIST_BINS           16u
#define ASB_HIST(ch, bin)       (0x200u + 0x40u * (ch) + 4u * (bin))

/* ----------------------------------------------------------------------------
 * Accessors over a memory-mapped base
 * ------------------------------------------------------------------------- */
static inline uint32_t asb_read(volatile uint32_t *base, uint32_t off)
{
    return base[off / 4u];
}

static inline void asb_write(volatile uint32_t *base, uint32_t off, uint32_t val)
{
    base[off / 4u] = val;
}

/* 48-bit counter from the last snapshot */
static inline uint64_t asb_read_cnt48(volatile uint32_t *base, uint32_t ch, uint32_t lo_off)
{
    uint64_t lo = asb_read(base, ASB_CNT(ch, lo_off));
    uint64_t hi = asb_read(base, ASB_CNT(ch, lo_off + 4u)) & ASB_CNT_HI_MASK;
    return (hi << 32) | lo;
}

#endif /* ASB_REGS_H */
