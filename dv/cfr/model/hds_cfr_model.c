/* ==========================================================================
 * hds_cfr_model.c : bit-exact slot model of the CFR engine
 * ========================================================================== */

#include <stdint.h>
#include <stdio.h>
#include <string.h>

#include "hds_cfr_model.h"

/* Double-precision model, fed in step with the stages below */
void hds_cfr_real_reset(int stages, int half_length);
void hds_cfr_real_enter(int valid, int epoch, int i, int q);
void hds_cfr_real_step(int stage, int taken, int threshold, const int *pulse);

/* --------------------------------------------------------------------------
 * Build limits and constants
 * -------------------------------------------------------------------------- */
#define HDS_CFR_MAX_STAGES      3
#define HDS_CFR_MAX_CPGS        8
#define HDS_CFR_MIN_HALF        2
#define HDS_CFR_MAX_HALF        32
#define HDS_CFR_ITERATIONS      18
#define HDS_CFR_INVERSE_GAIN    159188
#define HDS_CFR_SUM_FRACTION    17
#define HDS_CFR_SAMPLE_MAX      32767
#define HDS_CFR_UNIT_TAP        0x4000
#define HDS_CFR_RESET_THRESHOLD 0xFFFF

/* Slots of one stage from the oldest peak that reaches the leaving slot up to
 * the newest; a power of two above 2M + 2 */
#define HDS_CFR_RING 128
#define HDS_CFR_RING_MASK (HDS_CFR_RING - 1)

/* --------------------------------------------------------------------------
 * State
 * -------------------------------------------------------------------------- */
typedef struct {
    int enable;
    int threshold;
} hds_cfr_stage_cfg_t;

typedef struct {
    hds_cfr_stage_cfg_t stage[HDS_CFR_MAX_STAGES];
    int                 tap[HDS_CFR_MAX_HALF + 1];
} hds_cfr_copy_t;

typedef struct {
    int      valid;
    int      tag;
    int      epoch;
    int      i;
    int      q;
    int      events;
    /* detection in the current stage */
    int64_t  mag;
    int      flip;
    uint32_t directions;
    int      taken;
    int64_t  corr_i;
    int64_t  corr_q;
} hds_cfr_slot_t;

typedef struct {
    hds_cfr_slot_t ring[HDS_CFR_RING];
    int64_t        newest;
    int64_t        free_at[HDS_CFR_MAX_CPGS];
    uint32_t       peaks;
    uint32_t       skips;
} hds_cfr_stage_t;

static hds_cfr_copy_t  hds_cfr_bank[2];
static hds_cfr_stage_t hds_cfr_stages[HDS_CFR_MAX_STAGES];
static int             hds_cfr_stage_count = 2;
static int             hds_cfr_cpg_count   = 8;
static int             hds_cfr_half        = 32;
static int64_t         hds_cfr_pushes;

/* --------------------------------------------------------------------------
 * Integer arithmetic
 * -------------------------------------------------------------------------- */

/* floor(value / 2^shift) for either sign */
static int64_t hds_cfr_floor_shift(int64_t value, int shift)
{
    if (shift <= 0) {
        return value;
    }
    if (value >= 0) {
        return value >> shift;
    }
    return -((-value + (((int64_t)1 << shift) - 1)) >> shift);
}

/* rsh(v, i) = floor((v + 2^(i-1)) / 2^i), rsh(v, 0) = v */
static int64_t hds_cfr_rsh(int64_t value, int shift)
{
    if (shift <= 0) {
        return value;
    }
    return hds_cfr_floor_shift(value + ((int64_t)1 << (shift - 1)), shift);
}

static int hds_cfr_sign_extend16(int value)
{
    value &= 0xFFFF;
    return (value & 0x8000) ? value - 0x10000 : value;
}

static int hds_cfr_limit(int64_t value, int *limited)
{
    if (value > HDS_CFR_SAMPLE_MAX) {
        *limited = 1;
        return HDS_CFR_SAMPLE_MAX;
    }
    if (value < -HDS_CFR_SAMPLE_MAX) {
        *limited = 1;
        return -HDS_CFR_SAMPLE_MAX;
    }
    return (int)value;
}

static int hds_cfr_clamp_int(int value, int low, int high, const char *name)
{
    if (value < low || value > high) {
        fprintf(stderr, "hds_cfr_model_init: %s %d outside %d to %d, limited\n",
                name, value, low, high);
        return (value < low) ? low : high;
    }
    return value;
}

/* --------------------------------------------------------------------------
 * Magnitude and angle
 * -------------------------------------------------------------------------- */
static void hds_cfr_vector(hds_cfr_slot_t *slot)
{
    int64_t x = 4 * (int64_t)slot->i;
    int64_t y = 4 * (int64_t)slot->q;
    int     step;

    /* quadrant */
    slot->flip = (slot->i < 0);
    if (slot->flip) {
        x = -x;
        y = -y;
    }

    /* vectoring iterations */
    slot->directions = 0;
    for (step = 0; step < HDS_CFR_ITERATIONS; step++) {
        int64_t shifted_y = hds_cfr_rsh(y, step);
        int64_t shifted_x = hds_cfr_rsh(x, step);

        if (y >= 0) {
            slot->directions |= (uint32_t)1 << step;
            x += shifted_y;
            y -= shifted_x;
        } else {
            x -= shifted_y;
            y += shifted_x;
        }
    }

    slot->mag = hds_cfr_floor_shift(x * HDS_CFR_INVERSE_GAIN + ((int64_t)1 << 17), 18);
}

/* --------------------------------------------------------------------------
 * Correction scalar
 * -------------------------------------------------------------------------- */
static void hds_cfr_correction(hds_cfr_slot_t *slot, int threshold)
{
    int64_t excess = slot->mag - 4 * (int64_t)threshold;
    int64_t u      = hds_cfr_floor_shift(excess * HDS_CFR_INVERSE_GAIN + ((int64_t)1 << 16), 17);
    int64_t v      = 0;
    int     step;

    /* rotation by the sample's angle */
    for (step = 0; step < HDS_CFR_ITERATIONS; step++) {
        int64_t shifted_u = hds_cfr_rsh(u, step);
        int64_t shifted_v = hds_cfr_rsh(v, step);

        if ((slot->directions >> step) & 1u) {
            u -= shifted_v;
            v += shifted_u;
        } else {
            u += shifted_v;
            v -= shifted_u;
        }
    }

    slot->corr_i = slot->flip ? -u : u;
    slot->corr_q = slot->flip ? -v : v;
}

/* --------------------------------------------------------------------------
 * One slot into a stage, the slot M + 1 places earlier out of it
 * -------------------------------------------------------------------------- */
static hds_cfr_slot_t *hds_cfr_at(hds_cfr_stage_t *stage, int64_t index)
{
    return &stage->ring[(uint64_t)index & HDS_CFR_RING_MASK];
}

static void hds_cfr_peak_test(int number, hds_cfr_stage_t *stage, int64_t index)
{
    hds_cfr_slot_t            *slot = hds_cfr_at(stage, index);
    const hds_cfr_slot_t      *prev = hds_cfr_at(stage, index - 1);
    const hds_cfr_slot_t      *next = hds_cfr_at(stage, index + 1);
    const hds_cfr_stage_cfg_t *cfg  = &hds_cfr_bank[slot->tag].stage[number];
    int64_t                    mag_prev;
    int64_t                    mag_next;
    int                        cpg;

    if (!slot->valid || !cfg->enable) {
        return;
    }

    /* neighbours that are gaps or of another epoch count as zero */
    mag_prev = (prev->valid && prev->epoch == slot->epoch) ? prev->mag : 0;
    mag_next = (next->valid && next->epoch == slot->epoch) ? next->mag : 0;
    if (!(slot->mag > 4 * (int64_t)cfg->threshold && slot->mag >= mag_prev &&
          slot->mag > mag_next)) {
        return;
    }

    slot->events |= 1 << (3 * number + HDS_CFR_EVENT_PEAK);
    stage->peaks++;

    /* lowest free CPG */
    for (cpg = 0; cpg < hds_cfr_cpg_count; cpg++) {
        if (stage->free_at[cpg] <= index) {
            break;
        }
    }
    if (cpg == hds_cfr_cpg_count) {
        slot->events |= 1 << (3 * number + HDS_CFR_EVENT_SKIPPED);
        stage->skips++;
        return;
    }
    stage->free_at[cpg] = index + 2 * hds_cfr_half + 1;
    slot->taken         = 1;
    hds_cfr_correction(slot, cfg->threshold);
}

static hds_cfr_slot_t hds_cfr_stage_step(int number, hds_cfr_slot_t arriving)
{
    hds_cfr_stage_t *stage = &hds_cfr_stages[number];
    int64_t          newest;
    int64_t          index;
    int64_t          peak;
    hds_cfr_slot_t  *tested;
    hds_cfr_slot_t   leaving;
    int64_t          sum_i   = 0;
    int64_t          sum_q   = 0;
    int              landed  = 0;
    int              limited = 0;

    /* entry */
    newest          = ++stage->newest;
    arriving.taken  = 0;
    arriving.corr_i = 0;
    arriving.corr_q = 0;
    *hds_cfr_at(stage, newest) = arriving;
    hds_cfr_vector(hds_cfr_at(stage, newest));

    /* peak test of the slot before, now that its successor is known */
    hds_cfr_peak_test(number, stage, newest - 1);
    tested = hds_cfr_at(stage, newest - 1);
    hds_cfr_real_step(number, tested->taken,
                      hds_cfr_bank[tested->tag].stage[number].threshold,
                      hds_cfr_bank[tested->tag].tap);

    /* every peak within M of the leaving slot is known */
    index   = newest - hds_cfr_half - 1;
    leaving = *hds_cfr_at(stage, index);
    if (!leaving.valid) {
        leaving.i = 0;
        leaving.q = 0;
        return leaving;
    }
    for (peak = index - hds_cfr_half; peak <= index + hds_cfr_half; peak++) {
        const hds_cfr_slot_t *source = hds_cfr_at(stage, peak);
        int64_t               offset = (peak > index) ? peak - index : index - peak;
        int64_t               tap;

        if (!source->taken || source->epoch != leaving.epoch) {
            continue;
        }
        tap     = hds_cfr_bank[source->tag].tap[offset];
        sum_i  += source->corr_i * tap;
        sum_q  += source->corr_q * tap;
        landed  = 1;
    }

    /* rounding, subtract and symmetric limit */
    if (landed) {
        int64_t round_i = hds_cfr_floor_shift(sum_i + ((int64_t)1 << (HDS_CFR_SUM_FRACTION - 1)),
                                              HDS_CFR_SUM_FRACTION);
        int64_t round_q = hds_cfr_floor_shift(sum_q + ((int64_t)1 << (HDS_CFR_SUM_FRACTION - 1)),
                                              HDS_CFR_SUM_FRACTION);

        leaving.i = hds_cfr_limit((int64_t)leaving.i - round_i, &limited);
        leaving.q = hds_cfr_limit((int64_t)leaving.q - round_q, &limited);
        if (limited) {
            leaving.events |= 1 << (3 * number + HDS_CFR_EVENT_SATURATED);
        }
    }
    return leaving;
}

/* --------------------------------------------------------------------------
 * Build and bank
 * -------------------------------------------------------------------------- */
static void hds_cfr_reset_copy(hds_cfr_copy_t *copy)
{
    int stage;
    int k;

    for (stage = 0; stage < HDS_CFR_MAX_STAGES; stage++) {
        copy->stage[stage].enable    = 0;
        copy->stage[stage].threshold = HDS_CFR_RESET_THRESHOLD;
    }
    for (k = 0; k <= HDS_CFR_MAX_HALF; k++) {
        copy->tap[k] = 0;
    }
    copy->tap[0] = HDS_CFR_UNIT_TAP;
}

void hds_cfr_model_init(int stages, int cpgs, int half_length)
{
    int number;
    int cpg;

    hds_cfr_stage_count = hds_cfr_clamp_int(stages, 1, HDS_CFR_MAX_STAGES, "stages");
    hds_cfr_cpg_count   = hds_cfr_clamp_int(cpgs, 1, HDS_CFR_MAX_CPGS, "cpgs");
    hds_cfr_half        = hds_cfr_clamp_int(half_length, HDS_CFR_MIN_HALF, HDS_CFR_MAX_HALF,
                                            "half_length");
    hds_cfr_pushes      = 0;

    hds_cfr_reset_copy(&hds_cfr_bank[0]);
    hds_cfr_reset_copy(&hds_cfr_bank[1]);

    /* every stage full of gap slots, every CPG free */
    for (number = 0; number < HDS_CFR_MAX_STAGES; number++) {
        hds_cfr_stage_t *stage = &hds_cfr_stages[number];

        memset(stage->ring, 0, sizeof stage->ring);
        stage->newest = 0;
        for (cpg = 0; cpg < HDS_CFR_MAX_CPGS; cpg++) {
            stage->free_at[cpg] = INT64_MIN / 2;
        }
        stage->peaks = 0;
        stage->skips = 0;
    }

    hds_cfr_real_reset(hds_cfr_stage_count, hds_cfr_half);
}

void hds_cfr_model_set_stage(int copy, int stage, int enable, int threshold)
{
    if (copy < 0 || copy > 1 || stage < 0 || stage >= HDS_CFR_MAX_STAGES) {
        fprintf(stderr, "hds_cfr_model_set_stage: copy %d stage %d out of range\n", copy, stage);
        return;
    }
    hds_cfr_bank[copy].stage[stage].enable    = enable & 1;
    hds_cfr_bank[copy].stage[stage].threshold = threshold & 0xFFFF;
}

void hds_cfr_model_set_tap(int copy, int k, int tap)
{
    if (copy < 0 || copy > 1 || k < 0 || k > HDS_CFR_MAX_HALF) {
        fprintf(stderr, "hds_cfr_model_set_tap: copy %d tap %d out of range\n", copy, k);
        return;
    }
    hds_cfr_bank[copy].tap[k] = hds_cfr_sign_extend16(tap);
}

/* --------------------------------------------------------------------------
 * Slots
 * -------------------------------------------------------------------------- */
int hds_cfr_model_delay(void)
{
    return hds_cfr_stage_count * (hds_cfr_half + 1);
}

int hds_cfr_model_push(int valid, int tag, int epoch, int i, int q,
                       int *out_valid, int *out_i, int *out_q, int *out_events)
{
    hds_cfr_slot_t slot;
    int            number;

    memset(&slot, 0, sizeof slot);
    /* a gap slot carries zero data */
    slot.valid = valid & 1;
    slot.tag   = tag & 1;
    slot.epoch = epoch & 0xF;
    if (slot.valid) {
        slot.i = hds_cfr_sign_extend16(i);
        slot.q = hds_cfr_sign_extend16(q);
    }

    hds_cfr_real_enter(slot.valid, slot.epoch, slot.i, slot.q);
    for (number = 0; number < hds_cfr_stage_count; number++) {
        slot = hds_cfr_stage_step(number, slot);
    }

    hds_cfr_pushes++;
    if (hds_cfr_pushes <= hds_cfr_model_delay()) {
        return 0;
    }
    *out_valid  = slot.valid;
    *out_i      = slot.i;
    *out_q      = slot.q;
    *out_events = slot.events;
    return 1;
}

/* --------------------------------------------------------------------------
 * Counters
 * -------------------------------------------------------------------------- */
int hds_cfr_model_peaks(int stage)
{
    if (stage < 0 || stage >= HDS_CFR_MAX_STAGES) {
        return 0;
    }
    return (int)(hds_cfr_stages[stage].peaks & 0xFFFFu);
}

int hds_cfr_model_skips(int stage)
{
    if (stage < 0 || stage >= HDS_CFR_MAX_STAGES) {
        return 0;
    }
    return (int)(hds_cfr_stages[stage].skips & 0xFFFFu);
}
