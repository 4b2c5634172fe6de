/* ============================================================================
 * hds_regs.h : Honeydew-SCS register map for software
 * ============================================================================ */

#ifndef HDS_REGS_H
#define HDS_REGS_H

#include <stdint.h>

/* ----------------------------------------------------------------------------
 * Register offsets, bytes from the block base
 * ---------------------------------------------------------------------------- */
#define HDS_ID                  0x000u
#define HDS_VERSION             0x004u
#define HDS_BUILD               0x008u
#define HDS_CTRL                0x010u
#define HDS_STATUS              0x014u
#define HDS_INT_EN              0x018u
#define HDS_BANK_STATUS         0x01Cu
#define HDS_GAIN_SHADOW         0x020u
#define HDS_GAIN_ACTIVE         0x024u
#define HDS_A1_SHADOW           0x030u
#define HDS_A2_SHADOW           0x034u
#define HDS_OFFSET1_SHADOW      0x038u
#define HDS_OFFSET2_SHADOW      0x03Cu
#define HDS_A1_ACTIVE           0x040u
#define HDS_A2_ACTIVE           0x044u
#define HDS_OFFSET1_ACTIVE      0x048u
#define HDS_OFFSET2_ACTIVE      0x04Cu
#define HDS_CAL_CFG             0x060u
#define HDS_CAL_QMIN            0x064u
#define HDS_CAL_NOM             0x068u
#define HDS_CAL_QUALITY         0x070u
#define HDS_CAL_GAIN1           0x074u
#define HDS_CAL_GAIN2           0x078u
#define HDS_CAL_COUNT           0x07Cu

/* Block sums, LO word bits 31:0 and HI word bits 47:32. Read LO first, which
 * latches the HI word of the same sum. */
#define HDS_SUM_R11_LO          0x080u
#define HDS_SUM_R11_HI          0x084u
#define HDS_SUM_R22_LO          0x088u
#define HDS_SUM_R22_HI          0x08Cu
#define HDS_SUM_R12_RE_LO       0x090u
#define HDS_SUM_R12_RE_HI       0x094u
#define HDS_SUM_R12_IM_LO       0x098u
#define HDS_SUM_R12_IM_HI       0x09Cu
#define HDS_SUM_P1_RE_LO        0x0A0u
#define HDS_SUM_P1_RE_HI        0x0A4u
#define HDS_SUM_P1_IM_LO        0x0A8u
#define HDS_SUM_P1_IM_HI        0x0ACu
#define HDS_SUM_P2_RE_LO        0x0B0u
#define HDS_SUM_P2_RE_HI        0x0B4u
#define HDS_SUM_P2_IM_LO        0x0B8u
#define HDS_SUM_P2_IM_HI        0x0BCu
#define HDS_SUM_EYY_LO          0x0C0u
#define HDS_SUM_EYY_HI          0x0C4u

#define HDS_SUM_COUNT           9u
#define HDS_SUM_LO(index)       (HDS_SUM_R11_LO + 8u * (uint32_t)(index))
#define HDS_SUM_HI(index)       (HDS_SUM_R11_HI + 8u * (uint32_t)(index))

/* ----------------------------------------------------------------------------
 * Reset values (default build)
 * ---------------------------------------------------------------------------- */
#define HDS_ID_VALUE            0x48445343u
#define HDS_VERSION_VALUE       0x00010000u  /* release 1.0 */
#define HDS_BUILD_DEFAULT       0x00007703u
#define HDS_BUILD_PHASE_ONLY    0x00006400u
#define HDS_BANK_STATUS_RESET   0x00000020u
#define HDS_GAIN_RESET          0x4000u
#define HDS_AMP_RESET           0x4000u
#define HDS_CAL_CFG_RESET       0x00000100u
#define HDS_CAL_QMIN_RESET      0xFD71u
#define HDS_CAL_NOM_RESET       0x4000u

/* ----------------------------------------------------------------------------
 * VERSION
 * ---------------------------------------------------------------------------- */
#define HDS_VERSION_MINOR_SHIFT 0u
#define HDS_VERSION_MINOR_MASK  0x0000FFFFu
#define HDS_VERSION_MAJOR_SHIFT 16u
#define HDS_VERSION_MAJOR_MASK  0xFFFF0000u

/* ----------------------------------------------------------------------------
 * BUILD
 * ---------------------------------------------------------------------------- */
#define HDS_BUILD_CARTESIAN     (1u << 0)
#define HDS_BUILD_CAL           (1u << 1)
#define HDS_BUILD_LATENCY_SHIFT 8u
#define HDS_BUILD_LATENCY_MASK  0x0000FF00u

/* ----------------------------------------------------------------------------
 * CTRL (ARM and DISARM are commands and read as zero)
 * ---------------------------------------------------------------------------- */
#define HDS_CTRL_ENABLE         (1u << 0)
#define HDS_CTRL_CAL_EN         (1u << 1)
#define HDS_CTRL_ARM            (1u << 2)
#define HDS_CTRL_DISARM         (1u << 3)

/* ----------------------------------------------------------------------------
 * STATUS (write one to clear) and INT_EN
 * ---------------------------------------------------------------------------- */
#define HDS_STATUS_UNDERFLOW    (1u << 0)
#define HDS_STATUS_SATURATED    (1u << 1)
#define HDS_STATUS_UPPER        (1u << 2)
#define HDS_STATUS_LOWER        (1u << 3)
#define HDS_STATUS_SWAP_DONE    (1u << 4)
#define HDS_STATUS_MISSED       (1u << 5)
#define HDS_STATUS_CAL_ACCEPT   (1u << 6)
#define HDS_STATUS_CAL_REFUSE   (1u << 7)
#define HDS_STATUS_CAL_OVERRUN  (1u << 8)
#define HDS_STATUS_ALL          0x000001FFu

/* ----------------------------------------------------------------------------
 * BANK_STATUS
 * ---------------------------------------------------------------------------- */
#define HDS_BANK_GAIN_PTR       (1u << 0)
#define HDS_BANK_BRANCH_PTR     (1u << 1)
#define HDS_BANK_GAIN_CLOSED    (1u << 2)
#define HDS_BANK_BRANCH_CLOSED  (1u << 3)
#define HDS_BANK_PREPARING      (1u << 4)
#define HDS_BANK_BRANCH_READY   (1u << 5)
#define HDS_BANK_ARMED          (1u << 6)
#define HDS_BANK_CAL_PENDING    (1u << 7)

/* ----------------------------------------------------------------------------
 * Coefficients, bits 15:0 of each register
 * ---------------------------------------------------------------------------- */
#define HDS_COEFF_MASK          0x0000FFFFu

/* ----------------------------------------------------------------------------
 * Calibration settings
 * ---------------------------------------------------------------------------- */
#define HDS_CAL_CFG_DELAY_SHIFT 0u
#define HDS_CAL_CFG_DELAY_MASK  0x000000FFu
#define HDS_CAL_CFG_STEP_SHIFT  8u
#define HDS_CAL_CFG_STEP_MASK   0x00000700u
#define HDS_CAL_QMIN_MASK       0x0000FFFFu
#define HDS_CAL_NOM_MASK        0x0000FFFFu

/* ----------------------------------------------------------------------------
 * Calibration results
 * ---------------------------------------------------------------------------- */
#define HDS_CAL_QUALITY_SHIFT   0u
#define HDS_CAL_QUALITY_MASK    0x0000FFFFu
#define HDS_CAL_REASON_SHIFT    16u
#define HDS_CAL_REASON_MASK     0x00030000u
#define HDS_CAL_REASON_NONE     0u
#define HDS_CAL_REASON_QUALITY  1u
#define HDS_CAL_REASON_SINGULAR 2u
#define HDS_CAL_REASON_ENERGY   3u
#define HDS_CAL_GAIN_MAG_SHIFT  0u
#define HDS_CAL_GAIN_MAG_MASK   0x0000FFFFu
#define HDS_CAL_GAIN_ANGLE_SHIFT 16u
#define HDS_CAL_GAIN_ANGLE_MASK 0xFFFF0000u
#define HDS_CAL_ACCEPTED_SHIFT  0u
#define HDS_CAL_ACCEPTED_MASK   0x0000FFFFu
#define HDS_CAL_REFUSED_SHIFT   16u
#define HDS_CAL_REFUSED_MASK    0xFFFF0000u
#define HDS_SUM_HI_MASK         0x0000FFFFu

/* ----------------------------------------------------------------------------
 * Timing, in clock cycles
 * ---------------------------------------------------------------------------- */
#define HDS_PREP_CYCLES         50u

#endif /* HDS_REGS_H */
