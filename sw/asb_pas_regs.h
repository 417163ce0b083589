/* ============================================================================
 * asb_pas_regs.h : Assabet-PAS register map
 * ============================================================================ */

#ifndef ASB_PAS_REGS_H
#define ASB_PAS_REGS_H

#include <stdint.h>

/* ----------------------------------------------------------------------------
 * Global registers
 * ------------------------------------------------------------------------- */
#define ASB_PAS_ID                   0x000u
#define ASB_PAS_VERSION              0x004u
#define ASB_PAS_BUILD                0x008u
#define ASB_PAS_STATUS               0x00Cu
#define ASB_PAS_INT_RAW              0x010u
#define ASB_PAS_INT_ENABLE           0x014u
#define ASB_PAS_INT_STATUS           0x018u
#define ASB_PAS_SNAPSHOT             0x01Cu
#define ASB_PAS_TX_CTRL              0x020u
#define ASB_PAS_TX_CFG               0x024u
#define ASB_PAS_TX_K                 0x028u
#define ASB_PAS_RX_CTRL              0x030u
#define ASB_PAS_RX_CFG               0x034u
#define ASB_PAS_RX_K                 0x038u

#define ASB_PAS_ID_VALUE             0x41534250u

/* BUILD */
#define ASB_PAS_BUILD_N_SHIFT        0
#define ASB_PAS_BUILD_N_MASK         (0xFFu << ASB_PAS_BUILD_N_SHIFT)
#define ASB_PAS_BUILD_L_SHIFT        8
#define ASB_PAS_BUILD_L_MASK         (0xFFu << ASB_PAS_BUILD_L_SHIFT)
#define ASB_PAS_BUILD_FIFO_SHIFT     16
#define ASB_PAS_BUILD_FIFO_MASK      (0xFFFu << ASB_PAS_BUILD_FIFO_SHIFT)

/* STATUS */
#define ASB_PAS_STATUS_TX_CLEARED    (1u << 0)
#define ASB_PAS_STATUS_RX_CLEARED    (1u << 1)

/* INT_RAW, INT_ENABLE and INT_STATUS */
#define ASB_PAS_INT_TX_LEN_ERR       (1u << 0)
#define ASB_PAS_INT_TX_RESET_DONE    (1u << 1)
#define ASB_PAS_INT_RX_LEN_ERR       (1u << 8)
#define ASB_PAS_INT_RX_RESET_DONE    (1u << 9)
#define ASB_PAS_INT_RX_INVALID       (1u << 10)
#define ASB_PAS_INT_RX_RANGE         (1u << 11)
#define ASB_PAS_INT_RX_FLAGGED       (1u << 12)

/* SNAPSHOT */
#define ASB_PAS_SNAPSHOT_TAKE        (1u << 0)

/* TX_CTRL and RX_CTRL */
#define ASB_PAS_CTRL_ENABLE          (1u << 0)
#define ASB_PAS_CTRL_SOFT_RESET      (1u << 1)

/* TX_CFG and RX_CFG */
#define ASB_PAS_CFG_BYPASS           (1u << 0)
#define ASB_PAS_CFG_W_SHIFT          8
#define ASB_PAS_CFG_W_MASK           (0x7Fu << ASB_PAS_CFG_W_SHIFT)
#define ASB_PAS_CFG_FRAME_SHIFT      16
#define ASB_PAS_CFG_FRAME_MASK       (0xFFFu << ASB_PAS_CFG_FRAME_SHIFT)
#define ASB_PAS_CFG_W_MIN            1u
#define ASB_PAS_CFG_W_MAX(n)         ((n) / 2u)
#define ASB_PAS_CFG_FRAME_MAX        4095u

/* TX_K and RX_K */
#define ASB_PAS_K_MASK               0xFFu

/* ----------------------------------------------------------------------------
 * Counters, captured by SNAPSHOT
 * ------------------------------------------------------------------------- */
#define ASB_PAS_TX_FRAMES            0x100u
#define ASB_PAS_TX_GROUPS            0x104u
#define ASB_PAS_TX_LEN_ERR           0x108u
#define ASB_PAS_RX_FRAMES            0x110u
#define ASB_PAS_RX_GROUPS            0x114u
#define ASB_PAS_RX_LEN_ERR           0x118u
#define ASB_PAS_RX_INVALID           0x11Cu
#define ASB_PAS_RX_RANGE             0x120u
#define ASB_PAS_RX_FLAGGED           0x124u

/* CFG word of one path */
static inline uint32_t asb_pas_cfg(uint32_t bypass, uint32_t weight, uint32_t frame_groups)
{
    return (bypass ? ASB_PAS_CFG_BYPASS : 0u) |
           ((weight << ASB_PAS_CFG_W_SHIFT) & ASB_PAS_CFG_W_MASK) |
           ((frame_groups << ASB_PAS_CFG_FRAME_SHIFT) & ASB_PAS_CFG_FRAME_MASK);
}

#endif
