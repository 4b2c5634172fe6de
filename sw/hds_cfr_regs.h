/* ============================================================================
 * hds_cfr_regs.h : crest-factor reduction engine register map for software
 * ============================================================================ */

#ifndef HDS_CFR_REGS_H
#define HDS_CFR_REGS_H

#include <stdint.h>

/* ----------------------------------------------------------------------------
 * Register offsets, bytes from the block base
 * ---------------------------------------------------------------------------- */
#define HDS_CFR_ID                      0x000u
#define HDS_CFR_VERSION                 0x004u
#define HDS_CFR_BUILD                   0x008u
#define HDS_CFR_CTRL                    0x010u
#define HDS_CFR_STATUS                  0x014u
#define HDS_CFR_INT_EN                  0x018u
#define HDS_CFR_BANK_STATUS             0x01Cu
#define HDS_CFR_OVERFLOW_COUNT          0x020u

/* Stages are numbered 1 to STAGES, pulse taps 0 to HALF_LENGTH */
#define HDS_CFR_STAGE_COUNT(stage)      (0x030u + 4u * ((uint32_t)(stage) - 1u))
#define HDS_CFR_STAGE_SHADOW(stage)     (0x040u + 4u * ((uint32_t)(stage) - 1u))
#define HDS_CFR_STAGE_ACTIVE(stage)     (0x050u + 4u * ((uint32_t)(stage) - 1u))
#define HDS_CFR_PULSE_SHADOW(tap)       (0x100u + 4u * (uint32_t)(tap))
#define HDS_CFR_PULSE_ACTIVE(tap)       (0x200u + 4u * (uint32_t)(tap))

#define HDS_CFR_MAX_STAGES              3u
#define HDS_CFR_MAX_HALF_LENGTH         32u

/* ----------------------------------------------------------------------------
 * Reset values
 * ---------------------------------------------------------------------------- */
#define HDS_CFR_ID_VALUE                0x48444346u  /* "HDCF" */
#define HDS_CFR_VERSION_VALUE           0x00010000u  /* 1.0 */
#define HDS_CFR_BUILD_DEFAULT           0x00B42082u
#define HDS_CFR_BUILD_SINGLE_STAGE      0x005B2041u
#define HDS_CFR_STAGE_RESET             0x0000FFFFu  /* disabled, threshold 0xFFFF */
#define HDS_CFR_PULSE0_RESET            0x00004000u  /* p(0) = 1.0 */
#define HDS_CFR_PULSE_RESET             0x00000000u  /* every other tap */

/* ----------------------------------------------------------------------------
 * VERSION
 * ---------------------------------------------------------------------------- */
#define HDS_CFR_VERSION_MINOR_SHIFT     0u
#define HDS_CFR_VERSION_MINOR_MASK      0x0000FFFFu
#define HDS_CFR_VERSION_MAJOR_SHIFT     16u
#define HDS_CFR_VERSION_MAJOR_MASK      0xFFFF0000u

/* ----------------------------------------------------------------------------
 * BUILD
 * ---------------------------------------------------------------------------- */
#define HDS_CFR_BUILD_STAGES_SHIFT      0u
#define HDS_CFR_BUILD_STAGES_MASK       0x00000003u
#define HDS_CFR_BUILD_CPGS_SHIFT        4u
#define HDS_CFR_BUILD_CPGS_MASK         0x000000F0u
#define HDS_CFR_BUILD_HALF_LENGTH_SHIFT 8u
#define HDS_CFR_BUILD_HALF_LENGTH_MASK  0x00003F00u
#define HDS_CFR_BUILD_LATENCY_SHIFT     16u
#define HDS_CFR_BUILD_LATENCY_MASK      0xFFFF0000u

/* ----------------------------------------------------------------------------
 * CTRL (ARM and DISARM are commands and read as zero, both set arms)
 * ---------------------------------------------------------------------------- */
#define HDS_CFR_CTRL_ENABLE             (1u << 0)
#define HDS_CFR_CTRL_ARM                (1u << 2)
#define HDS_CFR_CTRL_DISARM             (1u << 3)

/* ----------------------------------------------------------------------------
 * STATUS (write one to clear) and INT_EN
 * ---------------------------------------------------------------------------- */
#define HDS_CFR_STATUS_UNDERFLOW        (1u << 0)
#define HDS_CFR_STATUS_SATURATED        (1u << 1)
#define HDS_CFR_STATUS_SKIPPED          (1u << 2)
#define HDS_CFR_STATUS_OVERFLOW         (1u << 3)
#define HDS_CFR_STATUS_SWAP_DONE        (1u << 4)
#define HDS_CFR_STATUS_MISSED           (1u << 5)
#define HDS_CFR_STATUS_ALL              0x0000003Fu

/* ----------------------------------------------------------------------------
 * BANK_STATUS
 * ---------------------------------------------------------------------------- */
#define HDS_CFR_BANK_PTR                (1u << 0)
#define HDS_CFR_BANK_CLOSED             (1u << 1)
#define HDS_CFR_BANK_ARMED              (1u << 2)

/* ----------------------------------------------------------------------------
 * Counters, 16 bits, wrapping
 * ---------------------------------------------------------------------------- */
#define HDS_CFR_OVERFLOW_COUNT_MASK     0x0000FFFFu
#define HDS_CFR_STAGE_PEAKS_SHIFT       0u
#define HDS_CFR_STAGE_PEAKS_MASK        0x0000FFFFu
#define HDS_CFR_STAGE_SKIPS_SHIFT       16u
#define HDS_CFR_STAGE_SKIPS_MASK        0xFFFF0000u

/* ----------------------------------------------------------------------------
 * Coefficients
 * ---------------------------------------------------------------------------- */
#define HDS_CFR_STAGE_THRESHOLD_SHIFT   0u
#define HDS_CFR_STAGE_THRESHOLD_MASK    0x0000FFFFu  /* unsigned, input LSB */
#define HDS_CFR_STAGE_ENABLE            (1u << 16)
#define HDS_CFR_PULSE_TAP_MASK          0x0000FFFFu  /* signed Q2.14 */
#define HDS_CFR_PULSE_ONE               0x4000u

/* Later stages at the previous threshold plus the bound rounded up to an LSB */
#define HDS_CFR_ROUNDING_BOUND          3u

/* ----------------------------------------------------------------------------
 * Timing, in clock cycles
 * ---------------------------------------------------------------------------- */
#define HDS_CFR_LATENCY_DEFAULT         180u
#define HDS_CFR_LATENCY_SINGLE_STAGE    91u
#define HDS_CFR_CLOSURE_DEFAULT         214u  /* swap to reload, latency + M + 2 */
#define HDS_CFR_CLOSURE_SINGLE_STAGE    125u

#endif /* HDS_CFR_REGS_H */
