/* ============================================================================
 * hds_dpd_regs.h : adaptive predistorter register map for software
 * ============================================================================ */

#ifndef HDS_DPD_REGS_H
#define HDS_DPD_REGS_H

#include <stdint.h>

/* ----------------------------------------------------------------------------
 * Register offsets, bytes from the block base
 * ---------------------------------------------------------------------------- */
#define HDS_DPD_ID                      0x000u
#define HDS_DPD_VERSION                 0x004u
#define HDS_DPD_BUILD                   0x008u
#define HDS_DPD_CTRL                    0x010u
#define HDS_DPD_STATUS                  0x014u
#define HDS_DPD_INT_EN                  0x018u
#define HDS_DPD_BANK_STATUS             0x01Cu
#define HDS_DPD_DELAY                   0x020u
#define HDS_DPD_BLOCK                   0x024u
#define HDS_DPD_LIMIT                   0x028u
#define HDS_DPD_QMIN                    0x02Cu
#define HDS_DPD_REFUSE_COUNT            0x030u
#define HDS_DPD_UPDATE_COUNT            0x034u
#define HDS_DPD_CLAMP_COUNT             0x038u
#define HDS_DPD_LAST_QUALITY            0x03Cu
#define HDS_DPD_LAST_PASS               0x040u
#define HDS_DPD_A1_SHADOW               0x080u
#define HDS_DPD_A2_SHADOW               0x084u
#define HDS_DPD_O1_SHADOW               0x088u
#define HDS_DPD_O2_SHADOW               0x08Cu
#define HDS_DPD_A1_ACTIVE               0x0C0u
#define HDS_DPD_A2_ACTIVE               0x0C4u
#define HDS_DPD_O1_ACTIVE               0x0C8u
#define HDS_DPD_O2_ACTIVE               0x0CCu

/* Table entries are numbered 0 to 63 */
#define HDS_DPD_T1_SHADOW(entry)        (0x100u + 4u * (uint32_t)(entry))
#define HDS_DPD_T2_SHADOW(entry)        (0x200u + 4u * (uint32_t)(entry))
#define HDS_DPD_T1_ACTIVE(entry)        (0x300u + 4u * (uint32_t)(entry))
#define HDS_DPD_T2_ACTIVE(entry)        (0x400u + 4u * (uint32_t)(entry))

#define HDS_DPD_ENTRIES                 64u

/* ----------------------------------------------------------------------------
 * Reset values
 * ---------------------------------------------------------------------------- */
#define HDS_DPD_ID_VALUE                0x48444450u  /* "HDDP" */
#define HDS_DPD_VERSION_VALUE           0x00010000u  /* 1.0 */
#define HDS_DPD_BUILD_DEFAULT           0x001F0003u
#define HDS_DPD_BUILD_PHASE             0x000C0000u
#define HDS_DPD_BLOCK_RESET             0x0602010Cu
#define HDS_DPD_LIMIT_RESET             0x00002000u  /* 8192 LSB, 45 degrees */
#define HDS_DPD_QMIN_RESET              0x0000E666u  /* 0.90 */
#define HDS_DPD_AMP_RESET               0x00004000u  /* 0.5 */

/* ----------------------------------------------------------------------------
 * VERSION
 * ---------------------------------------------------------------------------- */
#define HDS_DPD_VERSION_MINOR_SHIFT     0u
#define HDS_DPD_VERSION_MINOR_MASK      0x0000FFFFu
#define HDS_DPD_VERSION_MAJOR_SHIFT     16u
#define HDS_DPD_VERSION_MAJOR_MASK      0xFFFF0000u

/* ----------------------------------------------------------------------------
 * BUILD
 * ---------------------------------------------------------------------------- */
#define HDS_DPD_BUILD_CARTESIAN         (1u << 0)
#define HDS_DPD_BUILD_ADAPT             (1u << 1)
#define HDS_DPD_BUILD_LATENCY_SHIFT     16u
#define HDS_DPD_BUILD_LATENCY_MASK      0xFFFF0000u

/* ----------------------------------------------------------------------------
 * CTRL (ARM and DISARM are commands and read as zero, both set arms)
 * ---------------------------------------------------------------------------- */
#define HDS_DPD_CTRL_ENABLE             (1u << 0)
#define HDS_DPD_CTRL_ADAPT              (1u << 1)
#define HDS_DPD_CTRL_SWAP_MODE          (1u << 2)  /* 1: a pass swaps at the strobe */
#define HDS_DPD_CTRL_ARM                (1u << 4)
#define HDS_DPD_CTRL_DISARM             (1u << 5)

/* ----------------------------------------------------------------------------
 * STATUS (write one to clear) and INT_EN
 * ---------------------------------------------------------------------------- */
#define HDS_DPD_STATUS_REFUSED          (1u << 0)
#define HDS_DPD_STATUS_LIMITED          (1u << 1)
#define HDS_DPD_STATUS_SWAPPED          (1u << 2)
#define HDS_DPD_STATUS_MISSED           (1u << 3)
#define HDS_DPD_STATUS_ALL              0x0000000Fu

/* ----------------------------------------------------------------------------
 * BANK_STATUS
 * ---------------------------------------------------------------------------- */
#define HDS_DPD_BANK_PTR                (1u << 0)
#define HDS_DPD_BANK_CLOSED             (1u << 1)
#define HDS_DPD_BANK_ARMED              (1u << 2)
#define HDS_DPD_BANK_BUSY               (1u << 3)
#define HDS_DPD_BANK_STATE_SHIFT        4u
#define HDS_DPD_BANK_STATE_MASK         0x00000070u

#define HDS_DPD_STATE_OFF               0u
#define HDS_DPD_STATE_MEASURE           1u
#define HDS_DPD_STATE_COLLECT           2u
#define HDS_DPD_STATE_DECIDE            3u
#define HDS_DPD_STATE_PASS              4u
#define HDS_DPD_STATE_WAIT              5u

/* ----------------------------------------------------------------------------
 * Settings (a write outside a field's range ends in an error)
 * ---------------------------------------------------------------------------- */
#define HDS_DPD_DELAY_MASK              0x000000FFu  /* d, 0 to 255 cycles */
#define HDS_DPD_BLOCK_L_SHIFT           0u
#define HDS_DPD_BLOCK_L_MASK            0x0000001Fu  /* 2^L pairs, L = 12 to 16 */
#define HDS_DPD_BLOCK_M_SHIFT           8u
#define HDS_DPD_BLOCK_M_MASK            0x00000700u  /* mu = 2^-M */
#define HDS_DPD_BLOCK_KAPPA_SHIFT       16u
#define HDS_DPD_BLOCK_KAPPA_MASK        0x00070000u  /* kappa = 2^-KAPPA */
#define HDS_DPD_BLOCK_ETA_SHIFT         24u
#define HDS_DPD_BLOCK_ETA_MASK          0x0F000000u  /* eta = 2^-ETA */
#define HDS_DPD_BLOCK_L_MIN             12u
#define HDS_DPD_BLOCK_L_MAX             16u
#define HDS_DPD_LIMIT_MASK              0x00007FFFu  /* phase LSB */
#define HDS_DPD_QMIN_MASK               0x0000FFFFu  /* UQ0.16 */

/* ----------------------------------------------------------------------------
 * Counters, 16 bits, wrapping, and results
 * ---------------------------------------------------------------------------- */
#define HDS_DPD_COUNT_MASK              0x0000FFFFu
#define HDS_DPD_LAST_QUALITY_MASK       0x0000FFFFu  /* rho^2, UQ0.16 */
#define HDS_DPD_LAST_PASS_CLAMPED_SHIFT 0u
#define HDS_DPD_LAST_PASS_CLAMPED_MASK  0x0000007Fu  /* bins, 0 to 64 */
#define HDS_DPD_LAST_PASS_REASON_SHIFT  8u
#define HDS_DPD_LAST_PASS_REASON_MASK   0x00000300u

#define HDS_DPD_REASON_NONE             0u
#define HDS_DPD_REASON_ENERGY           1u
#define HDS_DPD_REASON_QUALITY          2u

/* ----------------------------------------------------------------------------
 * Bank fields
 * ---------------------------------------------------------------------------- */
#define HDS_DPD_AMP_MASK                0x0000FFFFu  /* UQ1.15 */
#define HDS_DPD_OFFSET_MASK             0x0000FFFFu  /* phase LSB */
#define HDS_DPD_ENTRY_MASK              0x00FFFFFFu  /* signed, 8 fraction bits */
#define HDS_DPD_ENTRY_FRACTION          8u

/* ----------------------------------------------------------------------------
 * Timing, in clock cycles
 * ---------------------------------------------------------------------------- */
#define HDS_DPD_LATENCY_DEFAULT         31u
#define HDS_DPD_LATENCY_PHASE           12u
#define HDS_DPD_CLOSURE                 4u    /* swap to reload */
#define HDS_DPD_DECISION                256u  /* last pair to block tests */

#endif /* HDS_DPD_REGS_H */
