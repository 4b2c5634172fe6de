/* ==========================================================================
 * hds_cfr_real.c : double-precision peak cancellation reference
 * ========================================================================== */

#include <math.h>
#include <stdint.h>
#include <string.h>

#include "hds_cfr_model.h"

/* Fed by the bit-exact model, which decides the peaks */
void hds_cfr_real_reset(int stages, int half_length);
void hds_cfr_real_enter(int valid, int epoch, int i, int q);
void hds_cfr_real_step(int stage, int taken, int threshold, const int *pulse);

#define HDS_CFR_REAL_STAGES    3
#define HDS_CFR_REAL_HALF      32
#define HDS_CFR_REAL_RING      128
#define HDS_CFR_REAL_RING_MASK (HDS_CFR_REAL_RING - 1)
#define HDS_CFR_REAL_LIMIT     32767.0
#define HDS_CFR_REAL_UNIT_TAP  16384.0

/* --------------------------------------------------------------------------
 * State
 * -------------------------------------------------------------------------- */
typedef struct {
    int    valid;
    int    epoch;
    double i;
    double q;
    int    taken;
    double corr_i;
    double corr_q;
    double pulse[HDS_CFR_REAL_HALF + 1];
} hds_cfr_real_slot_t;

typedef struct {
    hds_cfr_real_slot_t ring[HDS_CFR_REAL_RING];
    int64_t             newest;
} hds_cfr_real_stage_t;

static hds_cfr_real_stage_t hds_cfr_real_stages[HDS_CFR_REAL_STAGES];
static int                  hds_cfr_real_stage_count = 2;
static int                  hds_cfr_real_half        = 32;
static double               hds_cfr_real_out_i;
static double               hds_cfr_real_out_q;

static hds_cfr_real_slot_t *hds_cfr_real_at(hds_cfr_real_stage_t *stage, int64_t index)
{
    return &stage->ring[(uint64_t)index & HDS_CFR_REAL_RING_MASK];
}

static void hds_cfr_real_push_stage(int number, int valid, int epoch, double i, double q)
{
    hds_cfr_real_stage_t *stage = &hds_cfr_real_stages[number];
    hds_cfr_real_slot_t  *slot  = hds_cfr_real_at(stage, ++stage->newest);

    slot->valid  = valid;
    slot->epoch  = epoch;
    slot->i      = valid ? i : 0.0;
    slot->q      = valid ? q : 0.0;
    slot->taken  = 0;
    slot->corr_i = 0.0;
    slot->corr_q = 0.0;
}

/* --------------------------------------------------------------------------
 * Entry points for the bit-exact model
 * -------------------------------------------------------------------------- */
void hds_cfr_real_reset(int stages, int half_length)
{
    int number;

    hds_cfr_real_stage_count = stages;
    hds_cfr_real_half        = half_length;
    hds_cfr_real_out_i       = 0.0;
    hds_cfr_real_out_q       = 0.0;
    for (number = 0; number < HDS_CFR_REAL_STAGES; number++) {
        memset(hds_cfr_real_stages[number].ring, 0, sizeof hds_cfr_real_stages[number].ring);
        hds_cfr_real_stages[number].newest = 0;
    }
}

void hds_cfr_real_enter(int valid, int epoch, int i, int q)
{
    hds_cfr_real_push_stage(0, valid, epoch, (double)i, (double)q);
}

/* The slot before the newest of the stage took a CPG when taken is set. The
 * slot M + 1 places before the newest then leaves for the next stage. */
void hds_cfr_real_step(int number, int taken, int threshold, const int *pulse)
{
    hds_cfr_real_stage_t *stage  = &hds_cfr_real_stages[number];
    int64_t               newest = stage->newest;
    int64_t               index  = newest - hds_cfr_real_half - 1;
    hds_cfr_real_slot_t   leaving;
    int64_t               peak;
    double                sum_i  = 0.0;
    double                sum_q  = 0.0;
    int                   landed = 0;
    int                   k;

    /* c = x (1 - T / |x|) from this model's own stage input */
    if (taken) {
        hds_cfr_real_slot_t *slot      = hds_cfr_real_at(stage, newest - 1);
        double               magnitude = hypot(slot->i, slot->q);
        double               scale     = (magnitude > 0.0) ? 1.0 - threshold / magnitude : 0.0;

        slot->taken  = 1;
        slot->corr_i = slot->i * scale;
        slot->corr_q = slot->q * scale;
        for (k = 0; k <= hds_cfr_real_half; k++) {
            slot->pulse[k] = pulse[k] / HDS_CFR_REAL_UNIT_TAP;
        }
    }

    /* cancellation of the leaving slot */
    leaving = *hds_cfr_real_at(stage, index);
    if (leaving.valid) {
        for (peak = index - hds_cfr_real_half; peak <= index + hds_cfr_real_half; peak++) {
            const hds_cfr_real_slot_t *source = hds_cfr_real_at(stage, peak);
            int64_t offset = (peak > index) ? peak - index : index - peak;

            if (!source->taken || source->epoch != leaving.epoch) {
                continue;
            }
            sum_i  += source->corr_i * source->pulse[offset];
            sum_q  += source->corr_q * source->pulse[offset];
            landed  = 1;
        }
        if (landed) {
            leaving.i = fmin(fmax(leaving.i - sum_i, -HDS_CFR_REAL_LIMIT), HDS_CFR_REAL_LIMIT);
            leaving.q = fmin(fmax(leaving.q - sum_q, -HDS_CFR_REAL_LIMIT), HDS_CFR_REAL_LIMIT);
        }
    }

    if (number + 1 < hds_cfr_real_stage_count) {
        hds_cfr_real_push_stage(number + 1, leaving.valid, leaving.epoch, leaving.i, leaving.q);
    } else {
        hds_cfr_real_out_i = leaving.i;
        hds_cfr_real_out_q = leaving.q;
    }
}

/* --------------------------------------------------------------------------
 * Output of the slot that the last push returned
 * -------------------------------------------------------------------------- */
void hds_cfr_real_last(double *out_i, double *out_q)
{
    *out_i = hds_cfr_real_out_i;
    *out_q = hds_cfr_real_out_q;
}
