/* ==========================================================================
 * hds_model.c : bit-exact model of the sample path
 * ========================================================================== */

#include <stdint.h>

#include "hds_model.h"

__extension__ typedef unsigned __int128 hds_wide_t;

/* --------------------------------------------------------------------------
 * CORDIC angle tables
 * -------------------------------------------------------------------------- */

/* atan(2^-i) / (2 pi), rounded to nearest with 22 fraction bits of a turn */
static const int64_t hds_atan_turns22[18] = {
    524288, 309505, 163534, 83012, 41667, 20854, 10430, 5215, 2608,
    1304,   652,    326,    163,   81,    41,    20,    10,   5
};

/* the same with 20 fraction bits */
static const int64_t hds_atan_turns20[17] = {
    131072, 77376, 40884, 20753, 10417, 5213, 2607, 1304, 652,
    326,    163,   81,    41,    20,    10,   5,    3
};

/* --------------------------------------------------------------------------
 * Integer arithmetic
 * -------------------------------------------------------------------------- */

/* floor(value / 2^shift) for either sign */
static int64_t hds_floor_shift(int64_t value, int shift)
{
    if (shift <= 0) {
        return value;
    }
    if (value >= 0) {
        return value >> shift;
    }
    return -((-value + (((int64_t)1 << shift) - 1)) >> shift);
}

/* floor(value * 2^up / 2^down) mod 2^width for a non-negative value */
static int64_t hds_scale_mod(hds_wide_t value, int up, int down, int width)
{
    int        net = up - down;
    hds_wide_t scaled;

    if (net >= width) {
        return 0;
    }
    if (net >= 0) {
        scaled = value << net;
    } else {
        scaled = (-net >= 127) ? 0 : value >> (-net);
    }
    return (int64_t)(scaled & ((((hds_wide_t)1) << width) - 1));
}

/* reduce modulo 2^width into [-2^(width-1), 2^(width-1)) */
static int64_t hds_wrap(int64_t value, int width)
{
    uint64_t mask = ((uint64_t)1 << width) - 1;
    uint64_t low  = (uint64_t)value & mask;

    if (low & ((uint64_t)1 << (width - 1))) {
        return (int64_t)low - ((int64_t)1 << width);
    }
    return (int64_t)low;
}

/* rounded shift R(a, s) = floor(a / 2^s) + a[s-1], R(a, 0) = a */
static int64_t hds_round_shift(int64_t value, int shift)
{
    if (shift <= 0) {
        return value;
    }
    return hds_floor_shift(value, shift) + (int64_t)(((uint64_t)value >> (shift - 1)) & 1u);
}

static int hds_leading_zeros(uint64_t value, int width)
{
    int count = 0;
    int bit;

    for (bit = width - 1; bit >= 0; bit--) {
        if (value & ((uint64_t)1 << bit)) {
            break;
        }
        count++;
    }
    return count;
}

static int hds_sign_extend16(uint32_t value)
{
    value &= 0xFFFFu;
    return (value & 0x8000u) ? (int)value - 0x10000 : (int)value;
}

/* --------------------------------------------------------------------------
 * Input gain stage
 * -------------------------------------------------------------------------- */
static int hds_gain_component(int sample, int gain, int *limited)
{
    int64_t product = (int64_t)sample * (int64_t)(gain & 0xFFFF);
    int64_t rounded = hds_floor_shift(product + (1 << 13), 14);

    if (rounded > 32767) {
        *limited = 1;
        return 32767;
    }
    if (rounded < -32767) {
        *limited = 1;
        return -32767;
    }
    return (int)rounded;
}

void hds_model_gain(int tdata, int gain, int *i, int *q, int *saturated)
{
    uint32_t word    = (uint32_t)tdata;
    int      limited = 0;

    *i         = hds_gain_component(hds_sign_extend16(word), gain, &limited);
    *q         = hds_gain_component(hds_sign_extend16(word >> 16), gain, &limited);
    *saturated = limited;
}

/* --------------------------------------------------------------------------
 * Derived bank constants
 * -------------------------------------------------------------------------- */
static void hds_recip(int amp, int *recip, int *shift)
{
    uint64_t divisor = 2u * (uint64_t)(amp & 0xFFFF);
    int      count   = 0;

    /* zero amplitudes are refused by the registers */
    if (divisor == 0) {
        *recip = 0;
        *shift = 0;
        return;
    }
    while (divisor < ((uint64_t)1 << 16)) {
        divisor <<= 1;
        count++;
    }
    *recip = (int)((((uint64_t)1 << 40) - 1) / divisor);
    *shift = count;
}

void hds_model_bank(int a1, int a2, long long *upper, long long *lower, long long *diff,
                    int *recip1, int *recip1_shift, int *recip2, int *recip2_shift)
{
    int64_t amp1 = a1 & 0xFFFF;
    int64_t amp2 = a2 & 0xFFFF;

    *upper = (long long)((amp1 + amp2) * (amp1 + amp2));
    *lower = (long long)((amp1 - amp2) * (amp1 - amp2));
    *diff  = (long long)(amp1 * amp1 - amp2 * amp2);
    hds_recip(a1, recip1, recip1_shift);
    hds_recip(a2, recip2, recip2_shift);
}

/* --------------------------------------------------------------------------
 * Polar conversion and envelope limits
 * -------------------------------------------------------------------------- */
void hds_model_polar(int i, int q, long long upper, long long lower,
                     int *theta, int *mag, int *shift, long long *energy, int *flags)
{
    int64_t ax    = (i < 0) ? -(int64_t)i : (int64_t)i;
    int64_t ay    = (q < 0) ? -(int64_t)q : (int64_t)q;
    int64_t bits  = ax | ay;
    int64_t power = ax * ax + ay * ay;
    int64_t x;
    int64_t y;
    int64_t z     = 0;
    int     half  = (i < 0);
    int     count = 0;
    int     step;

    /* squared envelope against the limits, lower first */
    *flags = 0;
    if (power <= (int64_t)lower) {
        *flags |= HDS_FLAG_LOWER;
        *energy = lower;
    } else if (power >= (int64_t)upper) {
        *flags |= HDS_FLAG_UPPER;
        *energy = upper;
    } else {
        *energy = power;
    }

    if (bits == 0) {
        *flags |= HDS_FLAG_ZERO;
        *theta = 0;
        *mag   = 0;
        *shift = 0;
        return;
    }

    /* normalization and quadrant */
    while ((bits >> (count + 1)) != 0) {
        count++;
    }
    *shift = 16 - count;
    x      = ax << *shift;
    y      = 4 * (ay << *shift);
    if ((half == 0 && q < 0) || (half == 1 && q > 0)) {
        y = -y;
    }

    /* vectoring iterations */
    for (step = 0; step < 18; step++) {
        int64_t shifted_y = (y + ((int64_t)1 << (step + 1))) >> (step + 2);
        int64_t shifted_x;

        if (step <= 2) {
            shifted_x = x << (2 - step);
        } else {
            shifted_x = (x + ((int64_t)1 << (step - 3))) >> (step - 2);
        }
        if (y >= 0) {
            x += shifted_y;
            y -= shifted_x;
            z += hds_atan_turns22[step];
        } else {
            x -= shifted_y;
            y += shifted_x;
            z -= hds_atan_turns22[step];
        }
    }

    *theta = (int)((hds_floor_shift(z + 8, 4) + (int64_t)half * (1 << 17)) & 0x3FFFF);
    *mag   = (int)hds_floor_shift(x * 159188 + (1 << 17), 18);
    if (*mag < (1 << 16)) {
        *mag = 1 << 16;
    }
}

/* --------------------------------------------------------------------------
 * Argument solver
 * -------------------------------------------------------------------------- */
static void hds_limit_modes(int flags, long long diff, int *sine_mode, int *negative)
{
    if (flags & HDS_FLAG_UPPER) {
        *sine_mode = 3;
        *negative  = 0;
    } else if (diff > 0) {
        *sine_mode = 3;
        *negative  = 2;
    } else if (diff < 0) {
        *sine_mode = 3;
        *negative  = 1;
    } else {
        *sine_mode = 0;
        *negative  = 0;
    }
}

void hds_model_arg(int mag, int shift, long long energy, int flags,
                   long long upper, long long lower, long long diff,
                   int recip1, int recip1_shift, int recip2, int recip2_shift,
                   int *sine_mode, int *negative, int *arg1, int *arg2)
{
    const int64_t bound = 741455;
    int64_t m         = mag & 0x3FFFF;
    int     s         = shift & 0x1F;
    int64_t e         = energy & 0xFFFFFFFFLL;
    int64_t remainder = 1 << 15;
    int64_t recip0    = 0;
    int64_t q2;
    int64_t e1_scaled;
    int64_t e1;
    int64_t f;
    int64_t y;
    int64_t dist_upper;
    int64_t dist_lower;
    int     zeros_upper;
    int     zeros_lower;
    int64_t mant_upper;
    int64_t mant_lower;
    int64_t product;
    int     zeros;
    int     j;
    int     h;
    int64_t radicand;
    int64_t root = 0;
    int64_t rest = 0;
    int     bit;
    int     branch;
    int64_t numerator[2];
    int64_t recip[2];
    int     recip_shift[2];
    int64_t fields[2];

    *sine_mode = 0;
    *negative  = 0;
    *arg1      = 0;
    *arg2      = 0;

    /* reciprocal of the mantissa */
    for (bit = 1; bit <= 20; bit++) {
        if (remainder >= 0) {
            remainder = hds_wrap(2 * remainder - m, 20);
        } else {
            remainder = hds_wrap(2 * remainder + m, 20);
        }
        if (remainder >= 0) {
            recip0 |= (int64_t)1 << (20 - bit);
        }
    }

    /* Newton step on the scaled energy */
    q2        = hds_scale_mod((hds_wide_t)recip0 * recip0, 0, 14, 25);
    e1_scaled = hds_scale_mod((hds_wide_t)e, 2 * s, 11, 24);
    e1        = hds_scale_mod((hds_wide_t)e1_scaled * q2, 0, 25, 22);
    f         = (3 * ((int64_t)1 << 20) - e1) & (((int64_t)1 << 22) - 1);
    y         = hds_scale_mod((hds_wide_t)recip0 * f, 0, 16, 25);

    /* distances to the limits and their normalized product */
    dist_upper  = ((int64_t)upper - e) & (((int64_t)1 << 34) - 1);
    dist_lower  = (e - (int64_t)lower) & (((int64_t)1 << 34) - 1);
    zeros_upper = hds_leading_zeros((uint64_t)dist_upper, 34);
    zeros_lower = hds_leading_zeros((uint64_t)dist_lower, 34);
    mant_upper  = hds_scale_mod((hds_wide_t)dist_upper, zeros_upper, 13, 21);
    mant_lower  = hds_scale_mod((hds_wide_t)dist_lower, zeros_lower, 13, 21);
    product     = mant_upper * mant_lower;
    zeros       = zeros_upper + zeros_lower;
    if ((zeros & 1) == 0) {
        j = 2;
    } else if (product < ((int64_t)1 << 41)) {
        j = 1;
    } else {
        j = 3;
    }
    radicand = (product >> j) & (((int64_t)1 << 40) - 1);
    h        = (j + 26 - zeros) / 2;

    /* non-restoring square root */
    for (bit = 1; bit <= 20; bit++) {
        int64_t pair = (radicand >> (40 - 2 * bit)) & 3;

        if (rest >= 0) {
            rest = hds_wrap(4 * rest + pair - (4 * root + 1), 22);
        } else {
            rest = hds_wrap(4 * rest + pair + (4 * root + 3), 22);
        }
        root = (rest >= 0) ? 2 * root + 1 : 2 * root;
    }

    /* per branch: scale factor, cosine, sine and selection */
    numerator[0]   = e + (int64_t)diff;
    numerator[1]   = e - (int64_t)diff;
    recip[0]       = recip1 & 0xFFFFFF;
    recip[1]       = recip2 & 0xFFFFFF;
    recip_shift[0] = recip1_shift & 0x1F;
    recip_shift[1] = recip2_shift & 0x1F;
    for (branch = 0; branch < 2; branch++) {
        int64_t scale   = hds_scale_mod((hds_wide_t)recip[branch] * y, 0, 23, 26);
        int64_t absnum  = (numerator[branch] < 0) ? -numerator[branch] : numerator[branch];
        int64_t cos_num = hds_scale_mod((hds_wide_t)absnum, s + recip_shift[branch], 10, 25);
        int64_t sin_num = hds_scale_mod((hds_wide_t)root, h + s + recip_shift[branch] + 20,
                                        30, 25);
        int64_t cosine  = hds_scale_mod((hds_wide_t)cos_num * scale, 0, 27, 21);
        int64_t sine    = hds_scale_mod((hds_wide_t)sin_num * scale, 0, 27, 21);

        if (cosine <= sine) {
            fields[branch] = (cosine < bound) ? cosine : bound;
        } else {
            fields[branch] = (sine < bound) ? sine : bound;
            *sine_mode |= 1 << branch;
        }
        if (numerator[branch] < 0) {
            *negative |= 1 << branch;
        }
    }
    *arg1 = (int)fields[0];
    *arg2 = (int)fields[1];

    /* limit slots */
    if (flags & (HDS_FLAG_UPPER | HDS_FLAG_LOWER | HDS_FLAG_ZERO)) {
        hds_limit_modes(flags, diff, sine_mode, negative);
        *arg1 = 0;
        *arg2 = 0;
    }
}

/* --------------------------------------------------------------------------
 * Arcsine CORDIC
 * -------------------------------------------------------------------------- */
int hds_model_asin_cordic(int argument)
{
    int64_t x      = 0;
    int64_t y      = 262144;
    int64_t target = argument & 0xFFFFF;
    int64_t z      = 1048576;
    int     step;

    for (step = 1; step <= 17; step++) {
        int     up   = (4 * y < target) && (x >= 0);
        int64_t d    = up ? 1 : -1;
        int64_t x1   = x - d * hds_round_shift(y, step);
        int64_t y1   = y + d * hds_round_shift(x, step);

        x      = x1 - d * hds_round_shift(y1, step);
        y      = y1 + d * hds_round_shift(x1, step);
        target = target + hds_round_shift(target, 2 * step);
        z      = (z + d * 2 * hds_atan_turns22[step]) & 0x3FFFFF;
    }
    return (int)z;
}

static int hds_branch_angle(int argument, int sine_mode, int negative)
{
    int64_t z = hds_model_asin_cordic(argument);
    int64_t angle;

    if (!sine_mode) {
        angle = negative ? 1048576 + z : 1048576 - z;
    } else {
        angle = negative ? 2097152 - z : z;
    }
    angle &= 0x3FFFFF;
    return (int)(hds_round_shift(angle, 6) & 0xFFFF);
}

void hds_model_asin(int sine_mode, int negative, int arg1, int arg2, int flags,
                    long long diff, int *alpha1, int *alpha2)
{
    *alpha1 = hds_branch_angle(arg1, sine_mode & 1, negative & 1);
    *alpha2 = hds_branch_angle(arg2, (sine_mode >> 1) & 1, (negative >> 1) & 1);

    /* forced angles at the limits */
    if (flags & HDS_FLAG_UPPER) {
        *alpha1 = 0x0000;
        *alpha2 = 0x0000;
    } else if (flags & HDS_FLAG_LOWER) {
        if (diff > 0) {
            *alpha1 = 0x0000;
            *alpha2 = 0x8000;
        } else if (diff < 0) {
            *alpha1 = 0x8000;
            *alpha2 = 0x0000;
        } else {
            *alpha1 = 0x4000;
            *alpha2 = 0x4000;
        }
    }
}

/* --------------------------------------------------------------------------
 * Phase words and rotators
 * -------------------------------------------------------------------------- */
void hds_model_combine(int theta, int alpha1, int alpha2, int offset1, int offset2,
                       int *phase1, int *phase2)
{
    int theta16 = ((theta & 0x3FFFF) / 4 + ((theta >> 1) & 1)) & 0xFFFF;
    int sum1    = (alpha1 + offset1) & 0xFFFF;
    int sum2    = (offset2 - alpha2) & 0xFFFF;

    *phase1 = (theta16 + sum1) & 0xFFFF;
    *phase2 = (theta16 + sum2) & 0xFFFF;
}

void hds_model_rotate(int phase, int *i, int *q)
{
    const int64_t start = 310914;
    int     word     = phase & 0xFFFF;
    int     quadrant = ((word >> 14) + ((word >> 13) & 1)) & 3;
    int64_t x        = 0;
    int64_t y        = 0;
    int64_t residual = word & 0x3FFF;
    int64_t z;
    int     step;

    if (residual & 0x2000) {
        residual -= 0x4000;
    }
    z = residual * 16;

    switch (quadrant) {
        case 0:  x =  start; break;
        case 1:  y =  start; break;
        case 2:  x = -start; break;
        default: y = -start; break;
    }

    for (step = 0; step <= 16; step++) {
        int64_t d  = (z >= 0) ? 1 : -1;
        int64_t xn = x - d * hds_round_shift(y, step);
        int64_t yn = y + d * hds_round_shift(x, step);

        x  = xn;
        y  = yn;
        z -= d * hds_atan_turns20[step];
    }

    *i = (int)hds_round_shift(x, 6);
    *q = (int)hds_round_shift(y, 6);
}

/* --------------------------------------------------------------------------
 * One slot through the whole path
 * -------------------------------------------------------------------------- */
void hds_model_sample(int tdata, int valid, int gain, int a1, int a2, int offset1, int offset2,
                      int *phase1, int *phase2, int *i1, int *q1, int *i2, int *q2, int *flags)
{
    long long upper;
    long long lower;
    long long diff;
    long long energy;
    int       recip1;
    int       recip1_shift;
    int       recip2;
    int       recip2_shift;
    int       i         = 0;
    int       q         = 0;
    int       saturated = 0;
    int       theta;
    int       mag;
    int       shift;
    int       limits;
    int       sine_mode;
    int       negative;
    int       arg1;
    int       arg2;
    int       alpha1;
    int       alpha2;

    hds_model_bank(a1, a2, &upper, &lower, &diff, &recip1, &recip1_shift, &recip2, &recip2_shift);

    /* idle slots carry a zero sample */
    if (valid) {
        hds_model_gain(tdata, gain, &i, &q, &saturated);
    }

    hds_model_polar(i, q, upper, lower, &theta, &mag, &shift, &energy, &limits);
    hds_model_arg(mag, shift, energy, limits, upper, lower, diff,
                  recip1, recip1_shift, recip2, recip2_shift,
                  &sine_mode, &negative, &arg1, &arg2);
    hds_model_asin(sine_mode, negative, arg1, arg2, limits, diff, &alpha1, &alpha2);
    hds_model_combine(theta, alpha1, alpha2, offset1, offset2, phase1, phase2);
    hds_model_rotate(*phase1, i1, q1);
    hds_model_rotate(*phase2, i2, q2);

    /* idle slots set no status */
    *flags = limits & HDS_FLAG_ZERO;
    if (valid) {
        *flags = limits | (saturated ? HDS_FLAG_SATURATED : 0);
    }
}
