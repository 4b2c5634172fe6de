/* ==========================================================================
 * hds_dpd_model.c : bit-exact model of the adaptive predistorter
 * ========================================================================== */

#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#include "hds_dpd_model.h"

/* --------------------------------------------------------------------------
 * Formats
 * -------------------------------------------------------------------------- */
#define HDS_DPD_PHASE_MASK     0xFFFF
#define HDS_DPD_FRACTION_BITS  10
#define HDS_DPD_FRACTION_MASK  0x3FF
#define HDS_DPD_INDEX_MASK     0x3F
#define HDS_DPD_ENTRY_BITS     24
#define HDS_DPD_ACC_FRACTION   18
#define HDS_DPD_AMP_FRACTION   14
#define HDS_DPD_ERROR_BITS     20
#define HDS_DPD_FEEDBACK_BITS  16
#define HDS_DPD_SHIFT_MAX      47

#define HDS_DPD_MANT_BITS      18
#define HDS_DPD_MANT_TOP       ((int64_t)1 << (HDS_DPD_MANT_BITS - 1))
#define HDS_DPD_MANT_LIMIT     ((int64_t)1 << HDS_DPD_MANT_BITS)
#define HDS_DPD_STEP_SATURATE  (((int64_t)1 << 26) - 1)
#define HDS_DPD_QUALITY_MAX    65535
#define HDS_DPD_QMIN_SCALE     (-16)

/* Pass constants */
#define HDS_DPD_RADIAN_MANT    205887
#define HDS_DPD_RADIAN_EXP     (-23)
#define HDS_DPD_STEP_MANT      166886
#define HDS_DPD_STEP_EXP       22
#define HDS_DPD_BRANCH_POWER   15625
#define HDS_DPD_BRANCH_SCALE   (-16)
#define HDS_DPD_LAMBDA_SCALE   6
#define HDS_DPD_CLAMP_UNIT     512

/* --------------------------------------------------------------------------
 * State
 * -------------------------------------------------------------------------- */
/* Pass number: (-1)^sign * mant * 2^(exp - 17) */
typedef struct {
    int     sign;
    int     exp;
    int64_t mant;
} hds_dpd_float_t;

typedef struct {
    int64_t rc;
    int64_t rd;
    int64_t scc;
    int64_t sdd;
    int     count;
} hds_dpd_bin_t;

typedef struct {
    hds_dpd_bin_t   bin[HDS_DPD_ENTRIES];
    int64_t         corr_re;
    int64_t         corr_im;
    int64_t         ref_power;
    int64_t         fb_power;
    int             gain_valid;
    int64_t         gain_re;
    int64_t         gain_im;
    int             gain_shift;
    hds_dpd_float_t step_c[HDS_DPD_ENTRIES]; /* last pass, before int() */
    hds_dpd_float_t step_d[HDS_DPD_ENTRIES];
} hds_dpd_state_t;

/* Values of one pair */
typedef struct {
    int64_t ref_i;
    int64_t ref_q;
    int64_t branch1_i;
    int64_t branch1_q;
    int64_t branch2_i;
    int64_t branch2_q;
    int64_t common_i;
    int64_t common_q;
    int64_t differ_i;
    int64_t differ_q;
    int64_t error_i;
    int64_t error_q;
    int     bin;
    int64_t rc;
    int64_t rd;
    int64_t scc;
    int64_t sdd;
    int64_t corr_re;
    int64_t corr_im;
    int64_t ref_power;
    int64_t fb_power;
} hds_dpd_pair_t;

/* Block tests and gain inverse */
typedef struct {
    int             reason;
    int             quality;
    hds_dpd_float_t corr_power;
    hds_dpd_float_t energy_product;
    hds_dpd_float_t ratio;
    hds_dpd_float_t threshold;
    hds_dpd_float_t inverse_scale;
    hds_dpd_float_t inverse_re;
    hds_dpd_float_t inverse_im;
    int64_t         gain_re;
    int64_t         gain_im;
    int             gain_shift;
} hds_dpd_decision_t;

/* Once per pass */
typedef struct {
    int             step_exp;
    int             eta_exp;
    int64_t         limit;
    hds_dpd_float_t lambda;
    hds_dpd_float_t branch_cross;
} hds_dpd_pass_setup_t;

/* Every value of one bin's solve */
typedef struct {
    int64_t         c2;
    int64_t         d2;
    hds_dpd_float_t power_sum;
    hds_dpd_float_t ridge;
    hds_dpd_float_t cross;
    hds_dpd_float_t a11_energy;
    hds_dpd_float_t a11;
    hds_dpd_float_t a22_energy;
    hds_dpd_float_t a22;
    hds_dpd_float_t common_rad;
    hds_dpd_float_t differ_rad;
    hds_dpd_float_t ridge_common;
    hds_dpd_float_t ridge_differ;
    hds_dpd_float_t b1;
    hds_dpd_float_t b2;
    hds_dpd_float_t diagonal;
    hds_dpd_float_t cross_square;
    hds_dpd_float_t det;
    hds_dpd_float_t num_c_main;
    hds_dpd_float_t num_c_cross;
    hds_dpd_float_t num_c;
    hds_dpd_float_t num_d_main;
    hds_dpd_float_t num_d_cross;
    hds_dpd_float_t num_d;
    hds_dpd_float_t delta_c;
    hds_dpd_float_t delta_d;
    hds_dpd_float_t step_c_units;
    hds_dpd_float_t step_d_units;
    hds_dpd_float_t step_c_float;
    hds_dpd_float_t step_d_float;
    int64_t         step_c;
    int64_t         step_d;
    int64_t         c2_new;
    int64_t         d2_new;
    int             clamped;
    int64_t         table1;
    int64_t         table2;
} hds_dpd_solve_t;

/* --------------------------------------------------------------------------
 * Integer helpers
 * -------------------------------------------------------------------------- */

/* floor(value / 2^shift) for either sign */
static int64_t hds_dpd_floor_shift(int64_t value, int shift)
{
    if (shift <= 0) {
        return value;
    }
    if (shift >= 63) {
        return (value < 0) ? -1 : 0;
    }
    if (value >= 0) {
        return value >> shift;
    }
    return -((-value + (((int64_t)1 << shift) - 1)) >> shift);
}

/* rnd_s(a) = floor((a + 2^(s-1)) / 2^s), rnd_0(a) = a */
static int64_t hds_dpd_round_shift(int64_t value, int shift)
{
    if (shift <= 0) {
        return value;
    }
    return hds_dpd_floor_shift(value + ((int64_t)1 << (shift - 1)), shift);
}

static int64_t hds_dpd_saturate(int64_t value, int width)
{
    int64_t high = ((int64_t)1 << (width - 1)) - 1;
    int64_t low  = -((int64_t)1 << (width - 1));

    if (value > high) {
        return high;
    }
    if (value < low) {
        return low;
    }
    return value;
}

/* low width bits as a signed number */
static int64_t hds_dpd_sign_extend(int64_t value, int width)
{
    uint64_t mask = ((uint64_t)1 << width) - 1;
    uint64_t low  = (uint64_t)value & mask;

    if (low & ((uint64_t)1 << (width - 1))) {
        return (int64_t)low - ((int64_t)1 << width);
    }
    return (int64_t)low;
}

static int hds_dpd_bit_length(uint64_t value)
{
    int width = 0;

    while (value != 0) {
        width++;
        value >>= 1;
    }
    return width;
}

/* --------------------------------------------------------------------------
 * Pass numbers
 * -------------------------------------------------------------------------- */
static hds_dpd_float_t hds_dpd_float_zero(void)
{
    hds_dpd_float_t zero;

    zero.sign = 0;
    zero.exp  = 0;
    zero.mant = 0;
    return zero;
}

static hds_dpd_float_t hds_dpd_float_make(int sign, int exp, int64_t mant)
{
    hds_dpd_float_t value;

    if (mant == 0) {
        return hds_dpd_float_zero();
    }
    value.sign = sign;
    value.exp  = exp;
    value.mant = mant;
    return value;
}

static hds_dpd_float_t hds_dpd_float_from_int(int64_t value)
{
    uint64_t magnitude;
    int      width;
    int64_t  mant;

    if (value == 0) {
        return hds_dpd_float_zero();
    }
    magnitude = (value < 0) ? (uint64_t)0 - (uint64_t)value : (uint64_t)value;
    width     = hds_dpd_bit_length(magnitude);
    if (width > HDS_DPD_MANT_BITS) {
        mant = (int64_t)(magnitude >> (width - HDS_DPD_MANT_BITS));
    } else {
        mant = (int64_t)(magnitude << (HDS_DPD_MANT_BITS - width));
    }
    return hds_dpd_float_make(value < 0, width - 1, mant);
}

static hds_dpd_float_t hds_dpd_float_scale(hds_dpd_float_t value, int shift)
{
    if (value.mant == 0) {
        return value;
    }
    value.exp += shift;
    return value;
}

static hds_dpd_float_t hds_dpd_float_negate(hds_dpd_float_t value)
{
    if (value.mant != 0) {
        value.sign = !value.sign;
    }
    return value;
}

static hds_dpd_float_t hds_dpd_float_mul(hds_dpd_float_t a, hds_dpd_float_t b)
{
    int64_t product;

    if (a.mant == 0 || b.mant == 0) {
        return hds_dpd_float_zero();
    }
    product = a.mant * b.mant;
    if (product >= ((int64_t)1 << 35)) {
        return hds_dpd_float_make(a.sign ^ b.sign, a.exp + b.exp + 1, product >> 18);
    }
    return hds_dpd_float_make(a.sign ^ b.sign, a.exp + b.exp, product >> 17);
}

static hds_dpd_float_t hds_dpd_float_add(hds_dpd_float_t a, hds_dpd_float_t b)
{
    hds_dpd_float_t swap;
    int64_t         aligned;
    int64_t         sum;
    int             distance;
    int             exp;
    int             sign;

    if (a.mant == 0) {
        return b;
    }
    if (b.mant == 0) {
        return a;
    }
    if (b.exp > a.exp) {
        swap = a;
        a    = b;
        b    = swap;
    }
    distance = a.exp - b.exp;
    aligned  = (distance >= HDS_DPD_MANT_BITS) ? 0 : (b.mant >> distance);

    /* same sign */
    if (a.sign == b.sign) {
        sum = a.mant + aligned;
        if (sum >= HDS_DPD_MANT_LIMIT) {
            return hds_dpd_float_make(a.sign, a.exp + 1, sum >> 1);
        }
        return hds_dpd_float_make(a.sign, a.exp, sum);
    }

    /* opposite signs */
    sum = a.mant - aligned;
    if (sum == 0) {
        return hds_dpd_float_zero();
    }
    sign = a.sign;
    if (sum < 0) {
        sign = b.sign;
        sum  = -sum;
    }
    exp = a.exp;
    while (sum < HDS_DPD_MANT_TOP) {
        sum <<= 1;
        exp--;
    }
    return hds_dpd_float_make(sign, exp, sum);
}

static hds_dpd_float_t hds_dpd_float_sub(hds_dpd_float_t a, hds_dpd_float_t b)
{
    return hds_dpd_float_add(a, hds_dpd_float_negate(b));
}

/* b must not be zero */
static hds_dpd_float_t hds_dpd_float_div(hds_dpd_float_t a, hds_dpd_float_t b)
{
    int64_t quotient;

    if (a.mant == 0 || b.mant == 0) {
        return hds_dpd_float_zero();
    }
    quotient = (a.mant << HDS_DPD_MANT_BITS) / b.mant;
    if (quotient >= HDS_DPD_MANT_LIMIT) {
        return hds_dpd_float_make(a.sign ^ b.sign, a.exp - b.exp, quotient >> 1);
    }
    return hds_dpd_float_make(a.sign ^ b.sign, a.exp - b.exp - 1, quotient);
}

/* -1, 0 or 1 as the values compare */
static int hds_dpd_float_compare(hds_dpd_float_t a, hds_dpd_float_t b)
{
    int magnitude;
    int sign_a = (a.mant == 0) ? 0 : (a.sign ? -1 : 1);
    int sign_b = (b.mant == 0) ? 0 : (b.sign ? -1 : 1);

    if (sign_a != sign_b) {
        return (sign_a < sign_b) ? -1 : 1;
    }
    if (sign_a == 0) {
        return 0;
    }
    if (a.exp != b.exp) {
        magnitude = (a.exp < b.exp) ? -1 : 1;
    } else if (a.mant != b.mant) {
        magnitude = (a.mant < b.mant) ? -1 : 1;
    } else {
        magnitude = 0;
    }
    return sign_a * magnitude;
}

static int hds_dpd_float_less(hds_dpd_float_t a, hds_dpd_float_t b)
{
    return hds_dpd_float_compare(a, b) < 0;
}

static int hds_dpd_float_positive(hds_dpd_float_t value)
{
    return value.mant != 0 && !value.sign;
}

/* round half away from zero, magnitude saturated at 2^26 - 1 */
static int64_t hds_dpd_float_to_int(hds_dpd_float_t value)
{
    int64_t magnitude;

    if (value.mant == 0 || value.exp < -1) {
        return 0;
    }
    if (value.exp >= 17) {
        /* the mantissa has bit 17 set, so any shift past 8 is above the limit */
        if (value.exp - 17 > 8) {
            magnitude = HDS_DPD_STEP_SATURATE;
        } else {
            magnitude = value.mant << (value.exp - 17);
        }
    } else {
        magnitude = (value.mant + ((int64_t)1 << (16 - value.exp))) >> (17 - value.exp);
    }
    if (magnitude > HDS_DPD_STEP_SATURATE) {
        magnitude = HDS_DPD_STEP_SATURATE;
    }
    return value.sign ? -magnitude : magnitude;
}

/* --------------------------------------------------------------------------
 * Rotator
 * -------------------------------------------------------------------------- */

/* atan(2^-i) / (2 pi), rounded to nearest with 20 fraction bits of a turn */
static const int64_t hds_dpd_atan_turns20[17] = {
    131072, 77376, 40884, 20753, 10417, 5213, 2607, 1304, 652,
    326,    163,   81,    41,    20,    10,   5,    3
};

void hds_dpd_model_rotate(int phase, int *out_i, int *out_q)
{
    const int64_t start    = 310914;
    int           word     = phase & HDS_DPD_PHASE_MASK;
    int           quadrant = ((word >> 14) + ((word >> 13) & 1)) & 3;
    int64_t       x        = 0;
    int64_t       y        = 0;
    int64_t       z        = hds_dpd_sign_extend(word & 0x3FFF, 14) * 16;
    int           step;

    switch (quadrant) {
        case 0:  x =  start; break;
        case 1:  y =  start; break;
        case 2:  x = -start; break;
        default: y = -start; break;
    }

    for (step = 0; step <= 16; step++) {
        int64_t direction = (z >= 0) ? 1 : -1;
        int64_t x_next    = x - direction * hds_dpd_round_shift(y, step);
        int64_t y_next    = y + direction * hds_dpd_round_shift(x, step);

        x  = x_next;
        y  = y_next;
        z -= direction * hds_dpd_atan_turns20[step];
    }

    *out_i = (int)hds_dpd_round_shift(x, 6);
    *out_q = (int)hds_dpd_round_shift(y, 6);
}

/* --------------------------------------------------------------------------
 * Correction path
 * -------------------------------------------------------------------------- */
static int hds_dpd_correction(int delta, const int *table)
{
    int     index    = (delta >> HDS_DPD_FRACTION_BITS) & HDS_DPD_INDEX_MASK;
    int     fraction = delta & HDS_DPD_FRACTION_MASK;
    int     next     = (index + 1) & HDS_DPD_INDEX_MASK;
    int64_t here     = hds_dpd_sign_extend(table[index], HDS_DPD_ENTRY_BITS);
    int64_t there    = hds_dpd_sign_extend(table[next], HDS_DPD_ENTRY_BITS);
    int64_t acc      = here * ((int64_t)1 << HDS_DPD_FRACTION_BITS) + fraction * (there - here);

    return (int)(hds_dpd_round_shift(acc, HDS_DPD_ACC_FRACTION) & HDS_DPD_PHASE_MASK);
}

void hds_dpd_model_correct(int phase1, int phase2, int enable, const int *table1,
                           const int *table2, int *corrected1, int *corrected2)
{
    int delta = (phase1 - phase2) & HDS_DPD_PHASE_MASK;
    int corr1 = 0;
    int corr2 = 0;

    if (enable) {
        corr1 = hds_dpd_correction(delta, table1);
        corr2 = hds_dpd_correction(delta, table2);
    }
    *corrected1 = (phase1 + corr1) & HDS_DPD_PHASE_MASK;
    *corrected2 = (phase2 + corr2) & HDS_DPD_PHASE_MASK;
}

/* --------------------------------------------------------------------------
 * Estimator
 * -------------------------------------------------------------------------- */
static void hds_dpd_pair_values(int phase1, int phase2, int corrected1, int corrected2, int fb_i,
                                int fb_q, int a1, int a2, int o1, int o2, int64_t gain_re,
                                int64_t gain_im, int gain_shift, hds_dpd_pair_t *pair)
{
    int     unit1_i;
    int     unit1_q;
    int     unit2_i;
    int     unit2_q;
    int     sent1_i;
    int     sent1_q;
    int     sent2_i;
    int     sent2_q;
    int64_t amp1 = a1 & 0xFFFF;
    int64_t amp2 = a2 & 0xFFFF;
    int64_t y_i  = hds_dpd_sign_extend(fb_i, HDS_DPD_FEEDBACK_BITS);
    int64_t y_q  = hds_dpd_sign_extend(fb_q, HDS_DPD_FEEDBACK_BITS);
    int64_t g_i;
    int64_t g_q;

    /* unit vectors */
    hds_dpd_model_rotate((phase1 - o1) & HDS_DPD_PHASE_MASK, &unit1_i, &unit1_q);
    hds_dpd_model_rotate((phase2 - o2) & HDS_DPD_PHASE_MASK, &unit2_i, &unit2_q);
    hds_dpd_model_rotate(corrected1 & HDS_DPD_PHASE_MASK, &sent1_i, &sent1_q);
    hds_dpd_model_rotate(corrected2 & HDS_DPD_PHASE_MASK, &sent2_i, &sent2_q);

    /* reference and sent branches */
    pair->ref_i     = hds_dpd_round_shift(amp1 * unit1_i + amp2 * unit2_i, HDS_DPD_AMP_FRACTION);
    pair->ref_q     = hds_dpd_round_shift(amp1 * unit1_q + amp2 * unit2_q, HDS_DPD_AMP_FRACTION);
    pair->branch1_i = hds_dpd_round_shift(amp1 * sent1_i, HDS_DPD_AMP_FRACTION);
    pair->branch1_q = hds_dpd_round_shift(amp1 * sent1_q, HDS_DPD_AMP_FRACTION);
    pair->branch2_i = hds_dpd_round_shift(amp2 * sent2_i, HDS_DPD_AMP_FRACTION);
    pair->branch2_q = hds_dpd_round_shift(amp2 * sent2_q, HDS_DPD_AMP_FRACTION);

    /* sensitivities */
    pair->common_i = -(pair->branch1_q + pair->branch2_q);
    pair->common_q = pair->branch1_i + pair->branch2_i;
    pair->differ_i = -(pair->branch1_q - pair->branch2_q);
    pair->differ_q = pair->branch1_i - pair->branch2_i;

    /* error against the gain-corrected feedback */
    g_i            = gain_re * y_i - gain_im * y_q;
    g_q            = gain_re * y_q + gain_im * y_i;
    pair->error_i  = hds_dpd_saturate(hds_dpd_round_shift(g_i, gain_shift) - pair->ref_i,
                                      HDS_DPD_ERROR_BITS);
    pair->error_q  = hds_dpd_saturate(hds_dpd_round_shift(g_q, gain_shift) - pair->ref_q,
                                      HDS_DPD_ERROR_BITS);

    /* bin of the nearest entry */
    pair->bin = ((((phase1 - phase2) & HDS_DPD_PHASE_MASK) + 512) >> HDS_DPD_FRACTION_BITS)
                & HDS_DPD_INDEX_MASK;

    /* products */
    pair->rc  = pair->common_i * pair->error_i + pair->common_q * pair->error_q;
    pair->rd  = pair->differ_i * pair->error_i + pair->differ_q * pair->error_q;
    pair->scc = pair->common_i * pair->common_i + pair->common_q * pair->common_q;
    pair->sdd = pair->differ_i * pair->differ_i + pair->differ_q * pair->differ_q;

    pair->corr_re   = pair->ref_i * y_i + pair->ref_q * y_q;
    pair->corr_im   = pair->ref_i * y_q - pair->ref_q * y_i;
    pair->ref_power = pair->ref_i * pair->ref_i + pair->ref_q * pair->ref_q;
    pair->fb_power  = y_i * y_i + y_q * y_q;
}

void *hds_dpd_model_new(void)
{
    return calloc(1, sizeof(hds_dpd_state_t));
}

void hds_dpd_model_free(void *model)
{
    free(model);
}

void hds_dpd_model_block(void *model)
{
    hds_dpd_state_t *state = (hds_dpd_state_t *)model;

    memset(state->bin, 0, sizeof(state->bin));
    state->corr_re   = 0;
    state->corr_im   = 0;
    state->ref_power = 0;
    state->fb_power  = 0;
}

void hds_dpd_model_restart(void *model)
{
    hds_dpd_state_t *state = (hds_dpd_state_t *)model;

    hds_dpd_model_block(model);
    state->gain_valid = 0;
    state->gain_re    = 0;
    state->gain_im    = 0;
    state->gain_shift = 0;
}

/* A measuring block runs with the cleared gain inverse, h = 0 */
void hds_dpd_model_pair(void *model, int phase1, int phase2, int corrected1, int corrected2,
                        int fb_i, int fb_q, int a1, int a2, int o1, int o2)
{
    hds_dpd_state_t *state = (hds_dpd_state_t *)model;
    hds_dpd_pair_t   pair;
    hds_dpd_bin_t   *bin;

    hds_dpd_pair_values(phase1, phase2, corrected1, corrected2, fb_i, fb_q, a1, a2, o1, o2,
                        state->gain_re, state->gain_im, state->gain_shift, &pair);

    bin         = &state->bin[pair.bin];
    bin->rc    += pair.rc;
    bin->rd    += pair.rd;
    bin->scc   += pair.scc;
    bin->sdd   += pair.sdd;
    bin->count += 1;

    state->corr_re   += pair.corr_re;
    state->corr_im   += pair.corr_im;
    state->ref_power += pair.ref_power;
    state->fb_power  += pair.fb_power;
}

/* --------------------------------------------------------------------------
 * Block tests and gain inverse
 * -------------------------------------------------------------------------- */
static void hds_dpd_decision(int64_t corr_re, int64_t corr_im, int64_t ref_power,
                             int64_t fb_power, int qmin, hds_dpd_decision_t *out)
{
    hds_dpd_float_t corr_re_f;
    hds_dpd_float_t corr_im_f;
    hds_dpd_float_t energy;
    int64_t         quality;
    int             larger;

    memset(out, 0, sizeof(*out));

    /* energy */
    if (ref_power == 0 || fb_power == 0 || (corr_re == 0 && corr_im == 0)) {
        out->reason  = HDS_DPD_REFUSE_ENERGY;
        out->quality = 0;
        return;
    }

    /* quality */
    corr_re_f           = hds_dpd_float_from_int(corr_re);
    corr_im_f           = hds_dpd_float_from_int(corr_im);
    energy              = hds_dpd_float_from_int(ref_power);
    out->corr_power     = hds_dpd_float_add(hds_dpd_float_mul(corr_re_f, corr_re_f),
                                            hds_dpd_float_mul(corr_im_f, corr_im_f));
    out->energy_product = hds_dpd_float_mul(energy, hds_dpd_float_from_int(fb_power));
    out->ratio          = hds_dpd_float_div(out->corr_power, out->energy_product);
    quality             = hds_dpd_float_to_int(hds_dpd_float_scale(out->ratio, 16));
    out->quality        = (int)((quality > HDS_DPD_QUALITY_MAX) ? HDS_DPD_QUALITY_MAX : quality);
    out->threshold      = hds_dpd_float_mul(
        hds_dpd_float_scale(hds_dpd_float_from_int(qmin & 0xFFFF), HDS_DPD_QMIN_SCALE),
        out->energy_product);
    if (hds_dpd_float_less(out->corr_power, out->threshold)) {
        out->reason = HDS_DPD_REFUSE_QUALITY;
        return;
    }
    out->reason = HDS_DPD_ACCEPTED;

    /* h = E conj(C) / |C|^2 */
    out->inverse_scale = hds_dpd_float_div(energy, out->corr_power);
    out->inverse_re    = hds_dpd_float_mul(out->inverse_scale, corr_re_f);
    out->inverse_im    = hds_dpd_float_negate(hds_dpd_float_mul(out->inverse_scale, corr_im_f));

    if (out->inverse_re.mant == 0) {
        larger = out->inverse_im.exp;
    } else if (out->inverse_im.mant == 0) {
        larger = out->inverse_re.exp;
    } else {
        larger = (out->inverse_re.exp > out->inverse_im.exp) ? out->inverse_re.exp
                                                             : out->inverse_im.exp;
    }
    out->gain_re = 0;
    out->gain_im = 0;
    if (out->inverse_re.mant != 0 && larger - out->inverse_re.exp < 63) {
        out->gain_re = out->inverse_re.mant >> (larger - out->inverse_re.exp);
        out->gain_re = out->inverse_re.sign ? -out->gain_re : out->gain_re;
    }
    if (out->inverse_im.mant != 0 && larger - out->inverse_im.exp < 63) {
        out->gain_im = out->inverse_im.mant >> (larger - out->inverse_im.exp);
        out->gain_im = out->inverse_im.sign ? -out->gain_im : out->gain_im;
    }
    out->gain_shift = 17 - larger;
    if (out->gain_shift < 0) {
        out->gain_shift = 0;
    }
    if (out->gain_shift > HDS_DPD_SHIFT_MAX) {
        out->gain_shift = HDS_DPD_SHIFT_MAX;
    }
}

int hds_dpd_model_decide(void *model, int qmin, int *quality)
{
    hds_dpd_state_t   *state = (hds_dpd_state_t *)model;
    hds_dpd_decision_t decision;

    hds_dpd_decision(state->corr_re, state->corr_im, state->ref_power, state->fb_power, qmin,
                     &decision);
    *quality = decision.quality;
    if (decision.reason == HDS_DPD_ACCEPTED) {
        state->gain_valid = 1;
        state->gain_re    = decision.gain_re;
        state->gain_im    = decision.gain_im;
        state->gain_shift = decision.gain_shift;
    }
    return decision.reason;
}

int hds_dpd_model_gain(void *model, int *re, int *im, int *shift)
{
    hds_dpd_state_t *state = (hds_dpd_state_t *)model;

    *re    = (int)state->gain_re;
    *im    = (int)state->gain_im;
    *shift = state->gain_shift;
    return state->gain_valid;
}

/* --------------------------------------------------------------------------
 * Pass
 * -------------------------------------------------------------------------- */
static void hds_dpd_pass_prepare(int64_t ref_power, int step_exp, int kappa_exp, int eta_exp,
                                 int limit, int a1, int a2, hds_dpd_pass_setup_t *setup)
{
    int64_t amp1 = a1 & 0xFFFF;
    int64_t amp2 = a2 & 0xFFFF;

    setup->step_exp     = step_exp;
    setup->eta_exp      = eta_exp;
    setup->limit        = (int64_t)HDS_DPD_CLAMP_UNIT * limit;
    setup->lambda       = hds_dpd_float_scale(hds_dpd_float_from_int(ref_power),
                                              -(kappa_exp + HDS_DPD_LAMBDA_SCALE));
    setup->branch_cross = hds_dpd_float_scale(
        hds_dpd_float_mul(hds_dpd_float_from_int(amp1 * amp1 - amp2 * amp2),
                          hds_dpd_float_from_int(HDS_DPD_BRANCH_POWER)),
        HDS_DPD_BRANCH_SCALE);
}

static int64_t hds_dpd_clamp(int64_t value, int64_t limit, int *clamped)
{
    if (value > limit) {
        *clamped = 1;
        return limit;
    }
    if (value < -limit) {
        *clamped = 1;
        return -limit;
    }
    return value;
}

static void hds_dpd_pass_bin(const hds_dpd_pass_setup_t *setup, const hds_dpd_bin_t *sums,
                             int table1, int table2, hds_dpd_solve_t *out)
{
    const hds_dpd_float_t radian = hds_dpd_float_make(0, HDS_DPD_RADIAN_EXP, HDS_DPD_RADIAN_MANT);
    const hds_dpd_float_t step   = hds_dpd_float_make(0, HDS_DPD_STEP_EXP, HDS_DPD_STEP_MANT);
    hds_dpd_float_t       rc     = hds_dpd_float_from_int(sums->rc);
    hds_dpd_float_t       rd     = hds_dpd_float_from_int(sums->rd);
    hds_dpd_float_t       scc    = hds_dpd_float_from_int(sums->scc);
    hds_dpd_float_t       sdd    = hds_dpd_float_from_int(sums->sdd);
    int64_t               t1     = hds_dpd_sign_extend(table1, HDS_DPD_ENTRY_BITS);
    int64_t               t2     = hds_dpd_sign_extend(table2, HDS_DPD_ENTRY_BITS);

    memset(out, 0, sizeof(*out));

    /* 1: c2 and d2 */
    out->c2 = t1 + t2;
    out->d2 = t1 - t2;

    /* 2 to 4: matrix */
    out->power_sum  = hds_dpd_float_add(scc, sdd);
    out->ridge      = hds_dpd_float_scale(out->power_sum, -(setup->eta_exp + 1));
    out->cross      = hds_dpd_float_mul(hds_dpd_float_from_int(sums->count), setup->branch_cross);
    out->a11_energy = hds_dpd_float_add(scc, setup->lambda);
    out->a11        = hds_dpd_float_add(out->a11_energy, out->ridge);
    out->a22_energy = hds_dpd_float_add(sdd, setup->lambda);
    out->a22        = hds_dpd_float_add(out->a22_energy, out->ridge);

    /* 5: right-hand side */
    out->common_rad   = hds_dpd_float_mul(hds_dpd_float_from_int(out->c2), radian);
    out->differ_rad   = hds_dpd_float_mul(hds_dpd_float_from_int(out->d2), radian);
    out->ridge_common = hds_dpd_float_mul(out->ridge, out->common_rad);
    out->ridge_differ = hds_dpd_float_mul(out->ridge, out->differ_rad);
    out->b1           = hds_dpd_float_add(rc, out->ridge_common);
    out->b2           = hds_dpd_float_add(rd, out->ridge_differ);

    /* 6 and 7: solve */
    out->diagonal     = hds_dpd_float_mul(out->a11, out->a22);
    out->cross_square = hds_dpd_float_mul(out->cross, out->cross);
    out->det          = hds_dpd_float_sub(out->diagonal, out->cross_square);
    out->num_c_main   = hds_dpd_float_mul(out->a22, out->b1);
    out->num_c_cross  = hds_dpd_float_mul(out->cross, out->b2);
    out->num_c        = hds_dpd_float_sub(out->num_c_main, out->num_c_cross);
    out->num_d_main   = hds_dpd_float_mul(out->a11, out->b2);
    out->num_d_cross  = hds_dpd_float_mul(out->cross, out->b1);
    out->num_d        = hds_dpd_float_sub(out->num_d_main, out->num_d_cross);
    if (hds_dpd_float_positive(out->det)) {
        out->delta_c = hds_dpd_float_div(out->num_c, out->det);
        out->delta_d = hds_dpd_float_div(out->num_d, out->det);
    } else {
        out->delta_c = hds_dpd_float_zero();
        out->delta_d = hds_dpd_float_zero();
    }

    /* 8 and 9: steps */
    out->step_c_units = hds_dpd_float_mul(out->delta_c, step);
    out->step_d_units = hds_dpd_float_mul(out->delta_d, step);
    out->step_c_float = hds_dpd_float_scale(out->step_c_units, -setup->step_exp);
    out->step_d_float = hds_dpd_float_scale(out->step_d_units, -setup->step_exp);
    out->step_c       = hds_dpd_float_to_int(out->step_c_float);
    out->step_d       = hds_dpd_float_to_int(out->step_d_float);

    /* 10: clamp */
    out->c2_new = hds_dpd_clamp(out->c2 - out->step_c, setup->limit, &out->clamped);
    out->d2_new = hds_dpd_clamp(out->d2 - out->step_d, setup->limit, &out->clamped);

    /* 11: entries, in 24 bits */
    out->table1 = hds_dpd_sign_extend(hds_dpd_floor_shift(out->c2_new + out->d2_new, 1),
                                      HDS_DPD_ENTRY_BITS);
    out->table2 = hds_dpd_sign_extend(hds_dpd_floor_shift(out->c2_new - out->d2_new, 1),
                                      HDS_DPD_ENTRY_BITS);
}

int hds_dpd_model_pass(void *model, int step_exp, int kappa_exp, int eta_exp, int limit, int a1,
                       int a2, const int *table1, const int *table2, int *new_table1,
                       int *new_table2)
{
    hds_dpd_state_t     *state   = (hds_dpd_state_t *)model;
    int                  clamped = 0;
    hds_dpd_pass_setup_t setup;
    hds_dpd_solve_t      solve;
    int                  bin;

    hds_dpd_pass_prepare(state->ref_power, step_exp, kappa_exp, eta_exp, limit, a1, a2, &setup);
    for (bin = 0; bin < HDS_DPD_ENTRIES; bin++) {
        hds_dpd_pass_bin(&setup, &state->bin[bin], table1[bin], table2[bin], &solve);
        state->step_c[bin] = solve.step_c_float;
        state->step_d[bin] = solve.step_d_float;
        new_table1[bin] = (int)solve.table1;
        new_table2[bin] = (int)solve.table2;
        clamped += solve.clamped;
    }
    return clamped;
}

/* --------------------------------------------------------------------------
 * Sums
 * -------------------------------------------------------------------------- */
void hds_dpd_model_block_sums(void *model, long long *corr_re, long long *corr_im,
                              long long *ref_power, long long *fb_power)
{
    hds_dpd_state_t *state = (hds_dpd_state_t *)model;

    *corr_re   = state->corr_re;
    *corr_im   = state->corr_im;
    *ref_power = state->ref_power;
    *fb_power  = state->fb_power;
}

void hds_dpd_model_bin_sums(void *model, int bin, long long *rc, long long *rd, long long *scc,
                            long long *sdd, int *count)
{
    hds_dpd_state_t *state = (hds_dpd_state_t *)model;
    hds_dpd_bin_t   *sums  = &state->bin[bin & HDS_DPD_INDEX_MASK];

    *rc    = sums->rc;
    *rd    = sums->rd;
    *scc   = sums->scc;
    *sdd   = sums->sdd;
    *count = sums->count;
}

void hds_dpd_model_pass_steps(void *model, int bin, int *c_sign, int *c_mant, int *c_exp,
                              int *d_sign, int *d_mant, int *d_exp)
{
    hds_dpd_state_t *state = (hds_dpd_state_t *)model;
    hds_dpd_float_t  c     = state->step_c[bin & HDS_DPD_INDEX_MASK];
    hds_dpd_float_t  d     = state->step_d[bin & HDS_DPD_INDEX_MASK];

    *c_sign = c.sign;
    *c_mant = (int)c.mant;
    *c_exp  = c.exp;
    *d_sign = d.sign;
    *d_mant = (int)d.mant;
    *d_exp  = d.exp;
}

/* --------------------------------------------------------------------------
 * Sums placed directly
 * -------------------------------------------------------------------------- */
void hds_dpd_model_set_block_sums(void *model, long long corr_re, long long corr_im,
                                  long long ref_power, long long fb_power)
{
    hds_dpd_state_t *state = (hds_dpd_state_t *)model;

    state->corr_re   = corr_re;
    state->corr_im   = corr_im;
    state->ref_power = ref_power;
    state->fb_power  = fb_power;
}

void hds_dpd_model_set_bin_sums(void *model, int bin, long long rc, long long rd, long long scc,
                                long long sdd, int count)
{
    hds_dpd_state_t *state = (hds_dpd_state_t *)model;
    hds_dpd_bin_t   *sums  = &state->bin[bin & HDS_DPD_INDEX_MASK];

    sums->rc    = rc;
    sums->rd    = rd;
    sums->scc   = scc;
    sums->sdd   = sdd;
    sums->count = count;
}
