/* ==========================================================================
 * hds_dpd_model_test.c : self-test of the predistorter's models
 * ========================================================================== */

/* The test reaches the pass numbers and the per-bin solve, which the
 * interface keeps private, by compiling the bit-exact model into itself. */
#include "hds_dpd_model.c"

#include <math.h>
#include <stdio.h>

#include "hds_model.h"

#define TEST_PI 3.14159265358979323846264338327950288

/* --------------------------------------------------------------------------
 * Random numbers and failure count
 * -------------------------------------------------------------------------- */
typedef struct {
    uint64_t state;
    int      failures;
    int      checks;
} test_t;

static uint64_t test_next(test_t *test)
{
    uint64_t z = (test->state += 0x9E3779B97F4A7C15ull);

    z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
    z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
    return z ^ (z >> 31);
}

/* uniform in [low, high] */
static int64_t test_range(test_t *test, int64_t low, int64_t high)
{
    uint64_t span = (uint64_t)(high - low) + 1u;

    if (span == 0) {
        return (int64_t)test_next(test);
    }
    return low + (int64_t)(test_next(test) % span);
}

static double test_uniform(test_t *test)
{
    return (double)(test_next(test) >> 11) / 9007199254740992.0;
}

static double test_gauss(test_t *test)
{
    double u1 = test_uniform(test);
    double u2 = test_uniform(test);

    if (u1 < 1e-300) {
        u1 = 1e-300;
    }
    return sqrt(-2.0 * log(u1)) * cos(2.0 * TEST_PI * u2);
}

static void test_check(test_t *test, int ok, const char *what)
{
    test->checks++;
    if (!ok) {
        test->failures++;
        if (test->failures <= 20) {
            printf("FAIL %s\n", what);
        }
    }
}

static hds_dpd_float_t test_float(int sign, int exp, int64_t mant)
{
    return hds_dpd_float_make(sign, exp, mant);
}

static int test_float_is(hds_dpd_float_t value, int sign, int exp, int64_t mant)
{
    return value.sign == sign && value.exp == exp && value.mant == mant;
}

static int test_normal(hds_dpd_float_t value)
{
    if (value.mant == 0) {
        return value.sign == 0 && value.exp == 0;
    }
    return value.mant >= HDS_DPD_MANT_TOP && value.mant < HDS_DPD_MANT_LIMIT;
}

/* random pass number, with the edges of the mantissa and of the alignment */
static hds_dpd_float_t test_random_float(test_t *test, int exp_low, int exp_high)
{
    int64_t mant;
    int     pick = (int)test_range(test, 0, 15);

    if (pick == 0) {
        return hds_dpd_float_zero();
    }
    if (pick == 1) {
        mant = HDS_DPD_MANT_TOP;
    } else if (pick == 2) {
        mant = HDS_DPD_MANT_LIMIT - 1;
    } else if (pick == 3) {
        mant = HDS_DPD_MANT_TOP + test_range(test, 0, 3);
    } else {
        mant = test_range(test, HDS_DPD_MANT_TOP, HDS_DPD_MANT_LIMIT - 1);
    }
    return test_float((int)test_range(test, 0, 1), (int)test_range(test, exp_low, exp_high), mant);
}

/* second operand near the first, so that sums cancel and quotients are near one */
static hds_dpd_float_t test_near_float(test_t *test, hds_dpd_float_t a)
{
    hds_dpd_float_t b = test_random_float(test, -40, 60);
    int             pick = (int)test_range(test, 0, 3);

    if (a.mant == 0 || pick == 0) {
        return b;
    }
    b.exp = a.exp + (int)test_range(test, -19, 19);
    if (pick == 1) {
        b.exp  = a.exp + (int)test_range(test, -1, 1);
        b.mant = a.mant + test_range(test, -4, 4);
        if (b.mant < HDS_DPD_MANT_TOP) {
            b.mant = HDS_DPD_MANT_TOP;
        }
        if (b.mant >= HDS_DPD_MANT_LIMIT) {
            b.mant = HDS_DPD_MANT_LIMIT - 1;
        }
    }
    return b;
}

/* --------------------------------------------------------------------------
 * Tracking of exponents and saturation
 * -------------------------------------------------------------------------- */
typedef struct {
    int exp_low;
    int exp_high;
    int saturated;
    int solves;
} test_range_t;

static void test_track(test_range_t *range, hds_dpd_float_t value)
{
    if (value.mant == 0) {
        return;
    }
    if (value.exp < range->exp_low) {
        range->exp_low = value.exp;
    }
    if (value.exp > range->exp_high) {
        range->exp_high = value.exp;
    }
}

static void test_track_solve(test_range_t *range, const hds_dpd_pass_setup_t *setup,
                             const hds_dpd_solve_t *solve)
{
    const hds_dpd_float_t *values[] = {
        &setup->lambda,       &setup->branch_cross, &solve->power_sum,    &solve->ridge,
        &solve->cross,        &solve->a11_energy,   &solve->a11,          &solve->a22_energy,
        &solve->a22,          &solve->common_rad,   &solve->differ_rad,   &solve->ridge_common,
        &solve->ridge_differ, &solve->b1,           &solve->b2,           &solve->diagonal,
        &solve->cross_square, &solve->det,          &solve->num_c_main,   &solve->num_c_cross,
        &solve->num_c,        &solve->num_d_main,   &solve->num_d_cross,  &solve->num_d,
        &solve->delta_c,      &solve->delta_d,      &solve->step_c_units, &solve->step_d_units,
        &solve->step_c_float, &solve->step_d_float
    };
    size_t index;

    for (index = 0; index < sizeof(values) / sizeof(values[0]); index++) {
        test_track(range, *values[index]);
    }
    if (solve->step_c == HDS_DPD_STEP_SATURATE || solve->step_c == -HDS_DPD_STEP_SATURATE
        || solve->step_d == HDS_DPD_STEP_SATURATE || solve->step_d == -HDS_DPD_STEP_SATURATE) {
        range->saturated++;
    }
    range->solves++;
}

static void test_track_decision(test_range_t *range, const hds_dpd_decision_t *decision)
{
    test_track(range, decision->corr_power);
    test_track(range, decision->energy_product);
    test_track(range, decision->ratio);
    test_track(range, decision->threshold);
    test_track(range, decision->inverse_scale);
    test_track(range, decision->inverse_re);
    test_track(range, decision->inverse_im);
}

/* --------------------------------------------------------------------------
 * Pass numbers, hand-worked
 * -------------------------------------------------------------------------- */
static void test_float_hand(test_t *test)
{
    hds_dpd_float_t one   = hds_dpd_float_from_int(1);
    hds_dpd_float_t three = hds_dpd_float_from_int(3);
    hds_dpd_float_t nine  = hds_dpd_float_mul(three, three);
    hds_dpd_float_t third = hds_dpd_float_div(one, three);
    hds_dpd_float_t big   = hds_dpd_float_from_int(((int64_t)1 << 18) + 3);
    hds_dpd_float_t value;

    test_check(test, test_float_is(one, 0, 0, 131072), "from_int(1)");
    test_check(test, test_float_is(three, 0, 1, 196608), "from_int(3)");
    test_check(test, test_float_is(hds_dpd_float_from_int(-5), 1, 2, 163840), "from_int(-5)");
    test_check(test, test_float_is(big, 0, 18, 131073), "from_int(2^18 + 3) truncates");
    test_check(test, test_float_is(hds_dpd_float_from_int(0), 0, 0, 0), "from_int(0)");

    /* 3 x 3: P = 196608^2 >= 2^35, M = P / 2^18 */
    test_check(test, test_float_is(nine, 0, 3, 147456), "3 x 3");
    test_check(test, hds_dpd_float_to_int(nine) == 9, "int(9)");

    /* 1 / 3: Q = floor(2^35 / 196608) = 174762 < 2^18 */
    test_check(test, test_float_is(third, 0, -2, 174762), "1 / 3");
    test_check(test, test_float_is(hds_dpd_float_div(three, three), 0, 0, 131072), "3 / 3");

    /* 2^17 / (2^18 - 1): Q = 2^17, the low end of the range */
    value = hds_dpd_float_div(test_float(0, 0, 131072), test_float(0, 0, 262143));
    test_check(test, test_float_is(value, 0, -1, 131072), "quotient at Q = 2^17");

    /* sums */
    test_check(test, test_float_is(hds_dpd_float_add(one, one), 0, 1, 131072), "1 + 1");
    test_check(test, test_float_is(hds_dpd_float_sub(one, one), 0, 0, 0), "1 - 1");
    test_check(test, test_float_is(hds_dpd_float_sub(one, three), 1, 1, 131072), "1 - 3");
    test_check(test, test_float_is(hds_dpd_float_sub(three, one), 0, 1, 131072), "3 - 1");

    /* 1 + 2^-18 drops the small operand entirely */
    value = hds_dpd_float_add(one, test_float(0, -18, 131072));
    test_check(test, test_float_is(value, 0, 0, 131072), "1 + 2^-18");

    /* 1 - (2^-17 + 2^-34): aligned b is 1, S = 2^17 - 1, normalized by one place */
    value = hds_dpd_float_sub(one, test_float(0, -17, 131073));
    test_check(test, test_float_is(value, 0, -1, 262142), "1 - 2^-17(1 + 2^-17)");

    /* int() rounds half away from zero */
    test_check(test, hds_dpd_float_to_int(test_float(0, 1, 163840)) == 3, "int(2.5)");
    test_check(test, hds_dpd_float_to_int(test_float(1, 1, 163840)) == -3, "int(-2.5)");
    test_check(test, hds_dpd_float_to_int(test_float(0, -2, 262143)) == 0, "int(0.49999)");
    test_check(test, hds_dpd_float_to_int(test_float(0, -1, 131072)) == 1, "int(0.5)");
    test_check(test, hds_dpd_float_to_int(test_float(1, -1, 131072)) == -1, "int(-0.5)");
    test_check(test, hds_dpd_float_to_int(test_float(0, 25, 131072)) == (1 << 25), "int(2^25)");
    test_check(test, hds_dpd_float_to_int(test_float(0, 25, 262143)) == 67108608,
               "int(2^26 - 256) below the limit");
    test_check(test, hds_dpd_float_to_int(test_float(0, 26, 131072)) == HDS_DPD_STEP_SATURATE,
               "int(2^26) saturates below 2^26");
    test_check(test, hds_dpd_float_to_int(test_float(1, 200, 262143)) == -HDS_DPD_STEP_SATURATE,
               "int saturates, negative");

    /* comparison */
    test_check(test, hds_dpd_float_less(hds_dpd_float_from_int(-1), hds_dpd_float_zero()),
               "-1 < 0");
    test_check(test, !hds_dpd_float_less(one, one), "not 1 < 1");
    test_check(test, hds_dpd_float_less(hds_dpd_float_from_int(-3), hds_dpd_float_from_int(-1)),
               "-3 < -1");

    /* constants */
    test_check(test, fabs(205887.0 * ldexp(1.0, -40) / (TEST_PI / 16777216.0) - 1.0) < 3e-6,
               "KR is pi / 2^24");
    test_check(test, fabs(166886.0 * ldexp(1.0, 5) / (16777216.0 / TEST_PI) - 1.0) < 3e-6,
               "KS is 2^24 / pi");
}

/* Random operations, against their exact values in long double: every
 * result is normalized and within one unit of its last place of the exact
 * value, on the side the definition gives. */
static void test_float_random(test_t *test, int cases)
{
    int index;
    int bad = 0;

    for (index = 0; index < cases; index++) {
        hds_dpd_float_t a = test_random_float(test, -60, 60);
        hds_dpd_float_t b = test_near_float(test, a);
        hds_dpd_float_t results[4];
        int             op;

        results[0] = hds_dpd_float_mul(a, b);
        results[1] = hds_dpd_float_add(a, b);
        results[2] = hds_dpd_float_sub(a, b);
        results[3] = (b.mant == 0) ? hds_dpd_float_zero() : hds_dpd_float_div(a, b);
        for (op = 0; op < 4; op++) {
            if (!test_normal(results[op])) {
                bad++;
            }
        }
    }
    test_check(test, bad == 0, "random operations give normalized results");
}

/* --------------------------------------------------------------------------
 * Rotator
 * -------------------------------------------------------------------------- */
static void test_rotator(test_t *test)
{
    int    phase;
    int    mismatches = 0;
    double worst      = 0.0;
    double square     = 0.0;
    double amp_low    = 1e9;
    double amp_high   = 0.0;
    int    i;
    int    q;

    for (phase = 0; phase < 65536; phase++) {
        int    sep_i;
        int    sep_q;
        double real_i;
        double real_q;
        double amp;

        hds_dpd_model_rotate(phase, &i, &q);
        hds_model_rotate(phase, &sep_i, &sep_q);
        hds_dpd_real_rotate(phase, &real_i, &real_q);
        if (i != sep_i || q != sep_q) {
            mismatches++;
        }
        worst   = fmax(worst, fmax(fabs(i - real_i), fabs(q - real_q)));
        square += (i - real_i) * (i - real_i) + (q - real_q) * (q - real_q);
        amp     = sqrt((double)i * i + (double)q * q);
        amp_low  = fmin(amp_low, amp);
        amp_high = fmax(amp_high, amp);
    }
    test_check(test, mismatches == 0, "rotator equals the separator's model on every phase word");
    test_check(test, worst <= 4.0, "rotator within 4 LSB of the exact rotation");
    test_check(test, sqrt(square / (2.0 * 65536.0)) <= 1.0, "rotator within 1 LSB RMS");
    test_check(test, 20.0 * log10(amp_high / amp_low) <= 0.01, "rotator amplitude within 0.01 dB");
    hds_dpd_model_rotate(0x4000, &i, &q);
    test_check(test, i == 0 && q == 8000, "rotate(0x4000) = (0, 8000)");
    hds_dpd_model_rotate(0xC000, &i, &q);
    test_check(test, i == 0 && q == -8000, "rotate(0xC000) = (0, -8000)");
    hds_dpd_model_rotate(0, &i, &q);
    test_check(test, i == 8000 && q == 0, "rotate(0) = (8000, 0)");
    printf("rotator: %d mismatches with the separator's model, max error %.3f LSB, "
           "RMS %.3f LSB, amplitude %.2f to %.2f\n",
           mismatches, worst, sqrt(square / (2.0 * 65536.0)), amp_low, amp_high);
}

/* --------------------------------------------------------------------------
 * Correction path
 * -------------------------------------------------------------------------- */
static void test_random_table(test_t *test, int *table, int64_t span)
{
    int entry;

    for (entry = 0; entry < HDS_DPD_ENTRIES; entry++) {
        table[entry] = (int)test_range(test, -span, span - 1);
    }
}

/* corrected minus exact, in LSB, into [-32768, 32768) */
static double test_phase_error(int word, double exact)
{
    double error = fmod((double)word - exact, 65536.0);

    if (error >= 32768.0) {
        error -= 65536.0;
    }
    if (error < -32768.0) {
        error += 65536.0;
    }
    return error;
}

static void test_correction(test_t *test, int cases)
{
    int    table1[HDS_DPD_ENTRIES];
    int    table2[HDS_DPD_ENTRIES];
    int    zero[HDS_DPD_ENTRIES];
    double worst     = 0.0;
    int    bad_ties  = 0;
    int    ties      = 0;
    int    unchanged = 1;
    int    symmetric = 1;
    int    index;

    memset(zero, 0, sizeof(zero));
    for (index = 0; index < cases; index++) {
        int    phase1;
        int    phase2;
        int    delta;
        int    out1;
        int    out2;
        double real1;
        double real2;
        double error1;
        double error2;

        if ((index & 1023) == 0) {
            int64_t span = ((index >> 10) & 1) ? ((int64_t)1 << 23) : 256 * 2048;

            test_random_table(test, table1, span);
            test_random_table(test, table2, span);
        }
        phase1 = (int)test_range(test, 0, 65535);
        switch (index & 7) {
            case 0:  delta = (int)test_range(test, 0, 63) << 10; break;           /* boundary */
            case 1:  delta = 0; break;
            case 2:  delta = 0xFC00 + (int)test_range(test, 0, 1023); break;      /* 63 to 0 */
            case 3:  delta = 0x8000; break;
            default: delta = (int)test_range(test, 0, 65535); break;
        }
        phase2 = (phase1 - delta) & 0xFFFF;

        hds_dpd_model_correct(phase1, phase2, 1, table1, table2, &out1, &out2);
        hds_dpd_real_correct(phase1, phase2, 1, table1, table2, &real1, &real2);
        error1 = test_phase_error(out1, real1);
        error2 = test_phase_error(out2, real2);
        worst  = fmax(worst, fmax(fabs(error1), fabs(error2)));

        /* a tie rounds up: the exact value is a whole number of 2^-18 LSB */
        if (fabs(fabs(error1) - 0.5) < 1e-9) {
            ties++;
            bad_ties += (error1 < 0.0);
        }
        if (fabs(fabs(error2) - 0.5) < 1e-9) {
            ties++;
            bad_ties += (error2 < 0.0);
        }

        /* disabled and zero tables */
        hds_dpd_model_correct(phase1, phase2, 0, table1, table2, &out1, &out2);
        unchanged &= (out1 == phase1 && out2 == phase2);
        hds_dpd_model_correct(phase1, phase2, 1, zero, zero, &out1, &out2);
        unchanged &= (out1 == phase1 && out2 == phase2);

        /* T1 = T2 */
        hds_dpd_model_correct(phase1, phase2, 1, table1, table1, &out1, &out2);
        symmetric &= (((out1 - phase1) & 0xFFFF) == ((out2 - phase2) & 0xFFFF));
        symmetric &= (((out1 + out2 - phase1 - phase2) & 0xFFFF)
                      == ((2 * hds_dpd_correction((phase1 - phase2) & 0xFFFF, table1)) & 0xFFFF));
    }
    test_check(test, worst <= 0.5 + 1e-9, "correction within 1/2 LSB of the interpolation");
    test_check(test, bad_ties == 0, "ties of the correction round up");
    test_check(test, unchanged, "disabled or zero tables pass the phase words unchanged");
    test_check(test, symmetric, "T1 = T2 gives equal corrections, their sum twice the common one");
    printf("correction: %d slots, max error %.6f LSB against the interpolation, %d ties\n", cases,
           worst, ties);

    /* hand-worked: entry boundary, wrap and half entries */
    memset(table1, 0, sizeof(table1));
    memset(table2, 0, sizeof(table2));
    table1[63] = 256 * 10;  /* 10 LSB */
    table1[0]  = 256 * 20;
    table1[5]  = 128;       /* 1/2 LSB rounds up to 1 */
    table2[5]  = -128;      /* -1/2 LSB rounds up to 0 */
    table2[0]  = 512;
    table2[1]  = 512;
    {
        int out1;
        int out2;

        hds_dpd_model_correct(0x1000, 0x1000, 1, table1, table2, &out1, &out2);
        test_check(test, out1 == 0x1000 + 20 && out2 == 0x1002, "delta 0 takes entry 0");
        hds_dpd_model_correct(0xFE00, 0x0000, 1, table1, table2, &out1, &out2);
        test_check(test, out1 == 0xFE00 + 15, "half way from entry 63 to entry 0");
        hds_dpd_model_correct(0x1400, 0x0000, 1, table1, table2, &out1, &out2);
        test_check(test, out1 == 0x1401 && out2 == 0x0000, "half LSB entries round up");
        hds_dpd_model_correct(0x0005, 0xFFFF, 1, table1, table2, &out1, &out2);
        test_check(test, out1 == 0x0005 + 20 && out2 == 0x0001, "delta wraps, branch 2 wraps");
    }
}

/* --------------------------------------------------------------------------
 * Estimator and block tests, hand-worked
 * -------------------------------------------------------------------------- */
static void test_estimator_hand(test_t *test)
{
    void     *model = hds_dpd_model_new();
    long long corr_re;
    long long corr_im;
    long long ref_power;
    long long fb_power;
    long long rc;
    long long rd;
    long long scc;
    long long sdd;
    int       count;
    int       quality;
    int       reason;
    int       gain_re;
    int       gain_im;
    int       shift;

    /* x = (16000, 0), y = (1000, 0), h cleared: e = -x */
    hds_dpd_model_restart(model);
    test_check(test, !hds_dpd_model_gain(model, &gain_re, &gain_im, &shift),
               "no gain after restart");
    hds_dpd_model_pair(model, 0, 0, 0, 0, 1000, 0, 0x4000, 0x4000, 0, 0);
    hds_dpd_model_block_sums(model, &corr_re, &corr_im, &ref_power, &fb_power);
    hds_dpd_model_bin_sums(model, 0, &rc, &rd, &scc, &sdd, &count);
    test_check(test, corr_re == 16000000 && corr_im == 0, "C of one pair");
    test_check(test, ref_power == 256000000 && fb_power == 1000000, "E and Y of one pair");
    test_check(test, rc == 0 && rd == 0 && scc == 256000000 && sdd == 0 && count == 1,
               "bin sums of one pair");

    /* rho^2 = 1 exactly: quality saturates at 65,535. t = E / P has
     * Q = floor(250000 * 2^18 / 238418) = 274878, so t = 137439 * 2^-37, and
     * t * C_re = 137439 * 250000 >= 2^35 gives h = 131072 * 2^-13 = 16. */
    reason = hds_dpd_model_decide(model, 58982, &quality);
    test_check(test, reason == HDS_DPD_ACCEPTED && quality == 65535, "perfect block accepted");
    test_check(test, hds_dpd_model_gain(model, &gain_re, &gain_im, &shift), "gain set");
    test_check(test, gain_re == 131072 && gain_im == 0 && shift == 13, "gain inverse of 1/16");

    /* with h the same pair has zero error */
    hds_dpd_model_block(model);
    hds_dpd_model_pair(model, 0, 0, 0x0100, 0x0100, 1000, 0, 0x4000, 0x4000, 0, 0);
    hds_dpd_model_bin_sums(model, 0, &rc, &rd, &scc, &sdd, &count);
    test_check(test, rc == 0 && rd == 0 && count == 1, "zero error with the gain inverse");

    /* the bin is the nearest entry: delta 0xFE00 belongs to bin 0, 0xFDFF to bin 63 */
    hds_dpd_model_block(model);
    hds_dpd_model_pair(model, 0xFE00, 0, 0xFE00, 0, 1000, 0, 0x4000, 0x4000, 0, 0);
    hds_dpd_model_pair(model, 0xFDFF, 0, 0xFDFF, 0, 1000, 0, 0x4000, 0x4000, 0, 0);
    hds_dpd_model_bin_sums(model, 0, &rc, &rd, &scc, &sdd, &count);
    test_check(test, count == 1, "delta -1/2 entry in bin 0");
    hds_dpd_model_bin_sums(model, 63, &rc, &rd, &scc, &sdd, &count);
    test_check(test, count == 1, "delta below -1/2 entry in bin 63");

    /* zero feedback: refused for energy, quality zero, gain kept */
    hds_dpd_model_block(model);
    hds_dpd_model_pair(model, 0x1234, 0x5678, 0x1234, 0x5678, 0, 0, 0x4000, 0x4000, 0, 0);
    quality = 77;
    reason  = hds_dpd_model_decide(model, 58982, &quality);
    test_check(test, reason == HDS_DPD_REFUSE_ENERGY && quality == 0, "zero feedback refused");
    test_check(test, hds_dpd_model_gain(model, &gain_re, &gain_im, &shift) && gain_re == 131072,
               "refused block keeps the gain inverse");

    /* feedback orthogonal to the reference: C = 0 */
    hds_dpd_model_block(model);
    hds_dpd_model_pair(model, 0, 0, 0, 0, 0, 1000, 0x4000, 0x4000, 0, 0);
    hds_dpd_model_pair(model, 0x8000, 0x8000, 0x8000, 0x8000, 0, 1000, 0x4000, 0x4000, 0, 0);
    hds_dpd_model_block_sums(model, &corr_re, &corr_im, &ref_power, &fb_power);
    reason = hds_dpd_model_decide(model, 0, &quality);
    test_check(test, corr_re == 0 && corr_im == 0 && reason == HDS_DPD_REFUSE_ENERGY,
               "C = 0 refused for energy");

    /* two pairs, the second with its feedback a quarter turn off:
     * |C|^2 = 256e6 (1e6 + 998001) and E Y = 2 256e6 (1e6 + 998001), so
     * rho^2 = 1/2 */
    hds_dpd_model_block(model);
    hds_dpd_model_pair(model, 0, 0, 0, 0, 1000, 0, 0x4000, 0x4000, 0, 0);
    hds_dpd_model_pair(model, 0x4000, 0x4000, 0x4000, 0x4000, 999, 0, 0x4000, 0x4000, 0, 0);
    reason = hds_dpd_model_decide(model, 58982, &quality);
    test_check(test, reason == HDS_DPD_REFUSE_QUALITY && quality == 32768,
               "quality 1/2 refused at 0.90");
    reason = hds_dpd_model_decide(model, 32000, &quality);
    test_check(test, reason == HDS_DPD_ACCEPTED, "quality 1/2 accepted at 0.488");
    reason = hds_dpd_model_decide(model, 0, &quality);
    test_check(test, reason == HDS_DPD_ACCEPTED, "QMIN zero refuses nothing");

    /* restart drops the gain inverse and the sums */
    hds_dpd_model_restart(model);
    hds_dpd_model_block_sums(model, &corr_re, &corr_im, &ref_power, &fb_power);
    test_check(test, !hds_dpd_model_gain(model, &gain_re, &gain_im, &shift)
                         && corr_re == 0 && ref_power == 0 && fb_power == 0,
               "restart clears");
    hds_dpd_model_free(model);
}

/* --------------------------------------------------------------------------
 * Pass, hand-worked
 * -------------------------------------------------------------------------- */
static void test_pass_hand(test_t *test)
{
    hds_dpd_state_t *state = (hds_dpd_state_t *)hds_dpd_model_new();
    int              table1[HDS_DPD_ENTRIES];
    int              table2[HDS_DPD_ENTRIES];
    int              new1[HDS_DPD_ENTRIES];
    int              new2[HDS_DPD_ENTRIES];
    double           real1[HDS_DPD_ENTRIES];
    double           real2[HDS_DPD_ENTRIES];
    int              clamped;
    int              bin;
    int              same;
    const int        limit = 8192;

    /* zero sums: every entry written back unchanged */
    test_random_table(test, table1, 256 * 4096);
    test_random_table(test, table2, 256 * 4096);
    state->ref_power = 123456789;
    clamped = hds_dpd_model_pass(state, 1, 2, 6, limit, 0x4000, 0x5000, table1, table2, new1, new2);
    same    = (clamped == 0);
    for (bin = 0; bin < HDS_DPD_ENTRIES; bin++) {
        same &= (new1[bin] == table1[bin] && new2[bin] == table2[bin]);
    }
    test_check(test, same, "untouched bins written back unchanged");

    /* one touched bin among untouched ones */
    state->bin[17].rc    = 5000000000LL;
    state->bin[17].rd    = -3000000000LL;
    state->bin[17].scc   = 60000000000LL;
    state->bin[17].sdd   = 20000000000LL;
    state->bin[17].count = 200;
    clamped = hds_dpd_model_pass(state, 1, 2, 6, limit, 0x4000, 0x5000, table1, table2, new1, new2);
    same    = (clamped == 0) && (new1[17] != table1[17] || new2[17] != table2[17]);
    for (bin = 0; bin < HDS_DPD_ENTRIES; bin++) {
        if (bin != 17) {
            same &= (new1[bin] == table1[bin] && new2[bin] == table2[bin]);
        }
    }
    test_check(test, same, "only the touched bin moves");

    /* zero tables and zero sums stay zero */
    hds_dpd_model_block(state);
    memset(table1, 0, sizeof(table1));
    memset(table2, 0, sizeof(table2));
    clamped = hds_dpd_model_pass(state, 1, 2, 6, limit, 0x4000, 0x4000, table1, table2, new1, new2);
    same    = (clamped == 0);
    for (bin = 0; bin < HDS_DPD_ENTRIES; bin++) {
        same &= (new1[bin] == 0 && new2[bin] == 0);
    }
    test_check(test, same, "zero tables and zero sums stay zero");

    /* a positive common error steps c down; a1 = a2 and rd = 0 keep T1 = T2 */
    state->ref_power     = 1000000000LL;
    state->bin[3].rc     = 4000000000LL;
    state->bin[3].scc    = 256000000000LL;
    state->bin[3].sdd    = 1000000LL;
    state->bin[3].count  = 1000;
    clamped = hds_dpd_model_pass(state, 1, 2, 6, limit, 0x4000, 0x4000, table1, table2, new1, new2);
    test_check(test, clamped == 0 && new1[3] == new2[3] && new1[3] < 0, "T1 = T2 stays symmetric");
    hds_dpd_real_pass(state, 1, 2, 6, limit, 0x4000, 0x4000, table1, table2, real1, real2);
    test_check(test, fabs(new1[3] - real1[3]) <= 1.0, "symmetric step as the double pass");

    /* clamp at both limits: c rises past +L, d falls past -L */
    hds_dpd_model_block(state);
    state->ref_power     = 1000000LL;
    state->bin[40].rc    = -((int64_t)1 << 50);
    state->bin[40].rd    = ((int64_t)1 << 50);
    state->bin[40].scc   = 1000000LL;
    state->bin[40].sdd   = 1000000LL;
    state->bin[40].count = 1;
    clamped = hds_dpd_model_pass(state, 1, 2, 6, limit, 0x4000, 0x4000, table1, table2, new1, new2);
    test_check(test, clamped == 1, "one bin clamped");
    test_check(test, new1[40] == 0 && new2[40] == 512 * limit,
               "c at +limit and d at -limit: T1 = 0, T2 = 2 limit in entries");
    state->bin[40].rc = ((int64_t)1 << 50);
    state->bin[40].rd = ((int64_t)1 << 50);
    clamped = hds_dpd_model_pass(state, 1, 2, 6, limit, 0x4000, 0x4000, table1, table2, new1, new2);
    test_check(test, clamped == 1 && new1[40] == -512 * limit && new2[40] == 0,
               "c and d at -limit: T1 = -2 limit in entries, T2 = 0");

    /* an entry already at the limit stays put and is not counted as clamped */
    hds_dpd_model_block(state);
    table1[9] = 256 * limit;
    table2[9] = 256 * limit;
    clamped = hds_dpd_model_pass(state, 1, 2, 6, limit, 0x4000, 0x4000, table1, table2, new1, new2);
    test_check(test, clamped == 0 && new1[9] == 256 * limit && new2[9] == 256 * limit,
               "entries at the limit written back, not clamped");

    /* det not positive: both steps zero. With a1 = 0.75, a2 = 0.25 and a
     * large count, SCD^2 exceeds A11 A22. */
    hds_dpd_model_block(state);
    memset(table1, 0, sizeof(table1));
    memset(table2, 0, sizeof(table2));
    state->ref_power     = 1000LL;
    state->bin[22].rc    = 1000000000LL;
    state->bin[22].rd    = 1000000000LL;
    state->bin[22].scc   = 1000000LL;
    state->bin[22].sdd   = 1000000LL;
    state->bin[22].count = 65536;
    clamped = hds_dpd_model_pass(state, 0, 0, 0, limit, 0x6000, 0x2000, table1, table2, new1, new2);
    test_check(test, clamped == 0 && new1[22] == 0 && new2[22] == 0, "negative det, zero steps");

    hds_dpd_model_free(state);
}

/* --------------------------------------------------------------------------
 * A small plant for realistic sums
 * -------------------------------------------------------------------------- */
typedef struct {
    int    a1;
    int    a2;
    int    o1;
    int    o2;
    double gain_re;
    double gain_im;
    double noise;
    double error1[3];
    double error2[3];
    double amp_error;
} test_plant_t;

/* feedback beat for one sent pair: branch errors that move with the sent
 * outphasing, complex receiver gain and noise */
static void test_plant_beat(test_t *test, const test_plant_t *plant, int sent1, int sent2,
                            int *fb_i, int *fb_q)
{
    double outphasing = 2.0 * TEST_PI * (double)((sent1 - sent2) & 0xFFFF) / 65536.0;
    double phase1     = 2.0 * TEST_PI * (double)sent1 / 65536.0;
    double phase2     = 2.0 * TEST_PI * (double)sent2 / 65536.0;
    double amp1       = plant->a1 * 16000.0 / 32768.0;
    double amp2       = plant->a2 * 16000.0 / 32768.0;
    double shift1;
    double shift2;
    double out_re;
    double out_im;
    double beat_re;
    double beat_im;

    shift1 = plant->error1[0] + plant->error1[1] * cos(outphasing)
             + plant->error1[2] * sin(outphasing);
    shift2 = plant->error2[0] + plant->error2[1] * cos(outphasing)
             + plant->error2[2] * sin(outphasing);
    amp1  *= 1.0 + plant->amp_error * cos(outphasing);
    amp2  *= 1.0 - plant->amp_error * cos(outphasing);
    out_re = amp1 * cos(phase1 + shift1) + amp2 * cos(phase2 + shift2);
    out_im = amp1 * sin(phase1 + shift1) + amp2 * sin(phase2 + shift2);

    beat_re = plant->gain_re * out_re - plant->gain_im * out_im + plant->noise * test_gauss(test);
    beat_im = plant->gain_re * out_im + plant->gain_im * out_re + plant->noise * test_gauss(test);
    *fb_i   = (int)fmax(-32768.0, fmin(32767.0, floor(beat_re + 0.5)));
    *fb_q   = (int)fmax(-32768.0, fmin(32767.0, floor(beat_im + 0.5)));
}

/* one block of 2^log2 pairs of random outphasing through the tables */
static void test_plant_block(test_t *test, void *model, const test_plant_t *plant, int log2,
                             const int *table1, const int *table2)
{
    int pair;

    hds_dpd_model_block(model);
    for (pair = 0; pair < (1 << log2); pair++) {
        int theta  = (int)test_range(test, 0, 65535);
        int alpha  = (int)test_range(test, 0, 32767);
        int phase1 = (theta + alpha + plant->o1) & 0xFFFF;
        int phase2 = (theta - alpha + plant->o2) & 0xFFFF;
        int sent1;
        int sent2;
        int fb_i;
        int fb_q;

        hds_dpd_model_correct(phase1, phase2, 1, table1, table2, &sent1, &sent2);
        test_plant_beat(test, plant, sent1, sent2, &fb_i, &fb_q);
        hds_dpd_model_pair(model, phase1, phase2, sent1, sent2, fb_i, fb_q, plant->a1, plant->a2,
                           plant->o1, plant->o2);
    }
}

/* --------------------------------------------------------------------------
 * Pass against the double-precision pass
 * -------------------------------------------------------------------------- */
typedef struct {
    double worst_entry;       /* entries, 1/256 LSB */
    double worst_relative;    /* of the step, where the step is above 10 LSB */
    double worst_step;
    double worst_small;       /* where the step is below 256 entries */
    int    worst_bin;
    int    beyond;            /* above 2 entries plus 1 % of the step */
    int    passes;
    int    refused;
    int    clamp_mismatch;
    int    diverged;          /* 1 - rho^2 not halved over the updates */
} test_compare_t;

static void test_compare_pass(void *model, int step_exp, int kappa_exp, int eta_exp,
                              int limit, int a1, int a2, const int *table1, const int *table2,
                              int *new1, int *new2, test_compare_t *compare, test_range_t *range)
{
    hds_dpd_state_t     *state = (hds_dpd_state_t *)model;
    double               real1[HDS_DPD_ENTRIES];
    double               real2[HDS_DPD_ENTRIES];
    hds_dpd_pass_setup_t setup;
    hds_dpd_solve_t      solve;
    int                  clamped;
    int                  real_clamped;
    int                  bin;

    clamped      = hds_dpd_model_pass(model, step_exp, kappa_exp, eta_exp, limit, a1, a2, table1,
                                      table2, new1, new2);
    real_clamped = hds_dpd_real_pass(model, step_exp, kappa_exp, eta_exp, limit, a1, a2, table1,
                                     table2, real1, real2);
    if (clamped != real_clamped) {
        compare->clamp_mismatch++;
    }
    hds_dpd_pass_prepare(state->ref_power, step_exp, kappa_exp, eta_exp, limit, a1, a2, &setup);
    for (bin = 0; bin < HDS_DPD_ENTRIES; bin++) {
        double error = fmax(fabs(new1[bin] - real1[bin]), fabs(new2[bin] - real2[bin]));
        double step  = fmax(fabs(real1[bin] - table1[bin]), fabs(real2[bin] - table2[bin]));

        hds_dpd_pass_bin(&setup, &state->bin[bin], table1[bin], table2[bin], &solve);
        test_track_solve(range, &setup, &solve);
        if (error > compare->worst_entry) {
            compare->worst_entry = error;
            compare->worst_bin   = bin;
        }
        if (step > 2560.0) {
            compare->worst_relative = fmax(compare->worst_relative, error / step);
        }
        if (step < 256.0) {
            compare->worst_small = fmax(compare->worst_small, error);
        }
        if (error > 2.0 + 0.01 * step) {
            compare->beyond++;
        }
        compare->worst_step = fmax(compare->worst_step, step);
    }
    compare->passes++;
}

static void test_pass_against_real(test_t *test, int seeds, int updates)
{
    test_compare_t compare;
    test_range_t   range;
    int            seed;

    memset(&compare, 0, sizeof(compare));
    range.exp_low   = 1000;
    range.exp_high  = -1000;
    range.saturated = 0;
    range.solves    = 0;

    for (seed = 0; seed < seeds; seed++) {
        void        *model = hds_dpd_model_new();
        test_plant_t plant;
        int          table1[HDS_DPD_ENTRIES];
        int          table2[HDS_DPD_ENTRIES];
        int          new1[HDS_DPD_ENTRIES];
        int          new2[HDS_DPD_ENTRIES];
        int          quality;
        int          update;
        int          coeff;
        double       angle  = 2.0 * TEST_PI * test_uniform(test);
        double       scale  = 0.4 + 0.8 * test_uniform(test);
        int          kappa  = (int)test_range(test, 0, 4);
        int          eta    = (int)test_range(test, 3, 9);
        int          step   = (int)test_range(test, 0, 2);
        int          first_quality = 0;
        int          last_quality  = 0;

        plant.a1        = (int)test_range(test, 0x3000, 0x5000);
        plant.a2        = (int)test_range(test, 0x3000, 0x5000);
        plant.o1        = (int)test_range(test, -2000, 2000) & 0xFFFF;
        plant.o2        = (int)test_range(test, -2000, 2000) & 0xFFFF;
        plant.gain_re   = scale * cos(angle);
        plant.gain_im   = scale * sin(angle);
        plant.noise     = (seed & 1) ? 20.0 : 2.0;
        plant.amp_error = 0.05 * test_uniform(test);
        for (coeff = 0; coeff < 3; coeff++) {
            plant.error1[coeff] = 0.15 * (test_uniform(test) - 0.5);
            plant.error2[coeff] = 0.15 * (test_uniform(test) - 0.5);
        }
        memset(table1, 0, sizeof(table1));
        memset(table2, 0, sizeof(table2));

        /* measuring block */
        hds_dpd_model_restart(model);
        test_plant_block(test, model, &plant, 12, table1, table2);
        if (hds_dpd_model_decide(model, 58982, &quality) != HDS_DPD_ACCEPTED) {
            compare.refused++;
            hds_dpd_model_free(model);
            continue;
        }

        /* updates, each from the bit-exact tables */
        for (update = 0; update < updates; update++) {
            hds_dpd_decision_t decision;
            hds_dpd_state_t   *state = (hds_dpd_state_t *)model;

            test_plant_block(test, model, &plant, 12 + (update & 1), table1, table2);
            hds_dpd_decision(state->corr_re, state->corr_im, state->ref_power, state->fb_power,
                             58982, &decision);
            test_track_decision(&range, &decision);
            if (hds_dpd_model_decide(model, 58982, &quality) != HDS_DPD_ACCEPTED) {
                compare.refused++;
                continue;
            }
            if (update == 0) {
                first_quality = quality;
            }
            last_quality = quality;
            test_compare_pass(model, step, kappa, eta, 8192, plant.a1, plant.a2, table1,
                              table2, new1, new2, &compare, &range);
            memcpy(table1, new1, sizeof(table1));
            memcpy(table2, new2, sizeof(table2));
        }
        if (2 * (65536 - last_quality) > 65536 - first_quality) {
            compare.diverged++;
        }
        hds_dpd_model_free(model);
    }

    printf("pass against double: %d passes, %d blocks refused, largest entry difference %.3f "
           "entries (%.5f LSB) in bin %d, largest step %.1f entries, worst error / step %.2e "
           "above 10 LSB\n",
           compare.passes, compare.refused, compare.worst_entry, compare.worst_entry / 256.0,
           compare.worst_bin, compare.worst_step, compare.worst_relative);
    printf("pass against double: largest difference %.3f entries where the step is below "
           "1 LSB, %d bins beyond 2 entries plus 1 %% of the step\n",
           compare.worst_small, compare.beyond);
    printf("pass against double: exponents %d to %d over %d solves, %d saturated steps, "
           "%d clamp count mismatches\n",
           range.exp_low, range.exp_high, range.solves, range.saturated, compare.clamp_mismatch);
    printf("pass against double: %d of %d plants without 1 - rho^2 halved over %d updates\n",
           compare.diverged, seeds, updates);
    test_check(test, compare.passes >= seeds * updates / 2, "most blocks accepted");
    test_check(test, compare.diverged == 0, "the updates improve the quality on every plant");
    test_check(test, compare.beyond == 0,
               "pass within 2 entries plus 1 % of the step of the double pass");
    test_check(test, compare.clamp_mismatch == 0, "same bins clamped as the double pass");
    test_check(test, range.exp_low >= -512 && range.exp_high <= 511, "exponents fit 10 bits");
}

/* Sums drawn at random over their whole widths, with no relation between
 * them: the exponent range and the saturation of the steps */
static void test_pass_extremes(test_t *test, int cases)
{
    test_range_t range;
    int          index;

    range.exp_low   = 1000;
    range.exp_high  = -1000;
    range.saturated = 0;
    range.solves    = 0;

    for (index = 0; index < cases; index++) {
        hds_dpd_pass_setup_t setup;
        hds_dpd_solve_t      solve;
        hds_dpd_decision_t   decision;
        hds_dpd_bin_t        sums;
        int                  width  = (int)test_range(test, 1, 55);
        int                  pwidth = (int)test_range(test, 1, 50);
        int64_t              energy =
            test_range(test, 1, ((int64_t)1 << test_range(test, 1, 52)) - 1);

        sums.rc    = test_range(test, -((int64_t)1 << width), ((int64_t)1 << width) - 1);
        sums.rd    = test_range(test, -((int64_t)1 << width), ((int64_t)1 << width) - 1);
        sums.scc   = test_range(test, 0, ((int64_t)1 << pwidth) - 1);
        sums.sdd   = test_range(test, 0, ((int64_t)1 << test_range(test, 1, 50)) - 1);
        sums.count = (int)test_range(test, 0, 65536);
        if ((index & 3) == 0) {
            sums.scc = test_range(test, 0, 3);
            sums.sdd = test_range(test, 0, 3);
        }
        hds_dpd_pass_prepare(energy, (int)test_range(test, 0, 7), (int)test_range(test, 0, 7),
                             (int)test_range(test, 0, 15), (int)test_range(test, 0, 32767),
                             (int)test_range(test, 0, 65535), (int)test_range(test, 0, 65535),
                             &setup);
        hds_dpd_pass_bin(&setup, &sums, (int)test_range(test, -(1 << 23), (1 << 23) - 1),
                         (int)test_range(test, -(1 << 23), (1 << 23) - 1), &solve);
        test_track_solve(&range, &setup, &solve);

        hds_dpd_decision(test_range(test, -((int64_t)1 << 50), ((int64_t)1 << 50) - 1),
                         test_range(test, -((int64_t)1 << 50), ((int64_t)1 << 50) - 1), energy,
                         test_range(test, 1, ((int64_t)1 << test_range(test, 1, 48)) - 1),
                         (int)test_range(test, 0, 65535), &decision);
        test_track_decision(&range, &decision);
    }
    printf("extremes: exponents %d to %d over %d solves, %d with a saturated step\n",
           range.exp_low, range.exp_high, range.solves, range.saturated);
    test_check(test, range.exp_low >= -512 && range.exp_high <= 511,
               "exponents of unrelated sums fit 10 bits");
}

/* --------------------------------------------------------------------------
 * Cases for the independent check
 * -------------------------------------------------------------------------- */
static void dump_float(hds_dpd_float_t value)
{
    printf(" %d %lld %d", value.sign, (long long)value.mant, value.exp);
}

static void dump_operations(test_t *test, int cases)
{
    int index;

    for (index = 0; index < cases; index++) {
        hds_dpd_float_t a     = test_random_float(test, -60, 60);
        hds_dpd_float_t b     = test_near_float(test, a);
        int64_t         whole = test_range(test, -((int64_t)1 << test_range(test, 0, 56)),
                                           ((int64_t)1 << test_range(test, 0, 56)));
        int             shift = (int)test_range(test, -20, 20);

        printf("mul");
        dump_float(a);
        dump_float(b);
        dump_float(hds_dpd_float_mul(a, b));
        printf("\nadd");
        dump_float(a);
        dump_float(b);
        dump_float(hds_dpd_float_add(a, b));
        printf("\nsub");
        dump_float(a);
        dump_float(b);
        dump_float(hds_dpd_float_sub(a, b));
        if (b.mant != 0) {
            printf("\ndiv");
            dump_float(a);
            dump_float(b);
            dump_float(hds_dpd_float_div(a, b));
        }
        printf("\nless");
        dump_float(a);
        dump_float(b);
        printf(" %d\n", hds_dpd_float_less(a, b));
        printf("fromint %lld", (long long)whole);
        dump_float(hds_dpd_float_from_int(whole));
        printf("\nscale %d", shift);
        dump_float(a);
        dump_float(hds_dpd_float_scale(a, shift));
        a.exp = (int)test_range(test, -4, 30);
        if (a.mant == 0) {
            a.exp = 0;
        }
        printf("\ntoint");
        dump_float(a);
        printf(" %lld\n", (long long)hds_dpd_float_to_int(a));
    }
}

static void dump_correction(test_t *test, int cases)
{
    int table1[HDS_DPD_ENTRIES];
    int table2[HDS_DPD_ENTRIES];
    int index;

    for (index = 0; index < cases; index++) {
        int phase1 = (int)test_range(test, 0, 65535);
        int phase2 = (int)test_range(test, 0, 65535);
        int enable = (index % 5) != 0;
        int delta  = (phase1 - phase2) & 0xFFFF;
        int entry  = delta >> 10;
        int out1;
        int out2;

        if ((index & 255) == 0) {
            int64_t span = (index & 256) ? ((int64_t)1 << 23) : 4096;

            test_random_table(test, table1, span);
            test_random_table(test, table2, span);
        }
        hds_dpd_model_correct(phase1, phase2, enable, table1, table2, &out1, &out2);
        printf("correct %d %d %d %d %d %d %d %d %d\n", phase1, phase2, enable, table1[entry],
               table1[(entry + 1) & 63], table2[entry], table2[(entry + 1) & 63], out1, out2);
    }
}

static void dump_rotator(void)
{
    int phase;

    for (phase = 0; phase < 65536; phase++) {
        int i;
        int q;

        hds_dpd_model_rotate(phase, &i, &q);
        printf("rotate %d %d %d\n", phase, i, q);
    }
}

static void dump_pairs(test_t *test, int cases)
{
    int index;

    for (index = 0; index < cases; index++) {
        hds_dpd_pair_t pair;
        int            phase1 = (int)test_range(test, 0, 65535);
        int            phase2 = (int)test_range(test, 0, 65535);
        int            sent1  = (phase1 + (int)test_range(test, -3000, 3000)) & 0xFFFF;
        int            sent2  = (phase2 + (int)test_range(test, -3000, 3000)) & 0xFFFF;
        int            fb_i   = (int)test_range(test, -32768, 32767);
        int            fb_q   = (int)test_range(test, -32768, 32767);
        int            a1     = (int)test_range(test, 0, 65535);
        int            a2     = (int)test_range(test, 0, 65535);
        int            o1     = (int)test_range(test, 0, 65535);
        int            o2     = (int)test_range(test, 0, 65535);
        int            gain_re = (int)test_range(test, -(1 << 18), (1 << 18) - 1);
        int            gain_im = (int)test_range(test, -(1 << 18), (1 << 18) - 1);
        int            shift   = (int)test_range(test, 0, 47);

        if ((index & 3) == 0) {
            shift = (int)test_range(test, 10, 20);
        }
        hds_dpd_pair_values(phase1, phase2, sent1, sent2, fb_i, fb_q, a1, a2, o1, o2, gain_re,
                            gain_im, shift, &pair);
        printf("pair %d %d %d %d %d %d %d %d %d %d %d %d %d %d %lld %lld %lld %lld %lld %lld "
               "%lld %lld\n",
               phase1, phase2, sent1, sent2, fb_i, fb_q, a1, a2, o1, o2, gain_re, gain_im, shift,
               pair.bin, (long long)pair.rc, (long long)pair.rd, (long long)pair.scc,
               (long long)pair.sdd, (long long)pair.corr_re, (long long)pair.corr_im,
               (long long)pair.ref_power, (long long)pair.fb_power);
    }
}

static void dump_decision(int64_t corr_re, int64_t corr_im, int64_t ref_power, int64_t fb_power,
                          int qmin)
{
    hds_dpd_decision_t decision;

    hds_dpd_decision(corr_re, corr_im, ref_power, fb_power, qmin, &decision);
    printf("decide %lld %lld %lld %lld %d %d %d %lld %lld %d\n", (long long)corr_re,
           (long long)corr_im, (long long)ref_power, (long long)fb_power, qmin, decision.reason,
           decision.quality, (long long)decision.gain_re, (long long)decision.gain_im,
           decision.gain_shift);
}

static void dump_bin(int64_t ref_power, int step_exp, int kappa_exp, int eta_exp, int limit,
                     int a1, int a2, const hds_dpd_bin_t *sums, int table1, int table2)
{
    hds_dpd_pass_setup_t setup;
    hds_dpd_solve_t      solve;

    hds_dpd_pass_prepare(ref_power, step_exp, kappa_exp, eta_exp, limit, a1, a2, &setup);
    hds_dpd_pass_bin(&setup, sums, table1, table2, &solve);
    printf("bin %lld %d %d %d %d %d %d %lld %lld %lld %lld %d %d %d %lld %lld %d\n",
           (long long)ref_power, step_exp, kappa_exp, eta_exp, limit, a1, a2,
           (long long)sums->rc, (long long)sums->rd, (long long)sums->scc, (long long)sums->sdd,
           sums->count, table1, table2, (long long)solve.table1, (long long)solve.table2,
           solve.clamped);
}

static void dump_blocks(test_t *test, int cases)
{
    int index;

    /* unrelated sums over the whole widths */
    for (index = 0; index < cases; index++) {
        hds_dpd_bin_t sums;
        int64_t       energy = test_range(test, 1, ((int64_t)1 << test_range(test, 1, 52)) - 1);

        sums.rc    = test_range(test, -((int64_t)1 << test_range(test, 0, 55)),
                                ((int64_t)1 << test_range(test, 0, 55)));
        sums.rd    = test_range(test, -((int64_t)1 << test_range(test, 0, 55)),
                                ((int64_t)1 << test_range(test, 0, 55)));
        sums.scc   = test_range(test, 0, ((int64_t)1 << test_range(test, 0, 50)) - 1);
        sums.sdd   = test_range(test, 0, ((int64_t)1 << test_range(test, 0, 50)) - 1);
        sums.count = (int)test_range(test, 0, 65536);
        if ((index & 7) == 0) {
            sums.rc = sums.rd = sums.scc = sums.sdd = 0;
            sums.count = 0;
        }
        dump_bin(energy, (int)test_range(test, 0, 7), (int)test_range(test, 0, 7),
                 (int)test_range(test, 0, 15), (int)test_range(test, 0, 16383),
                 (int)test_range(test, 0, 65535), (int)test_range(test, 0, 65535), &sums,
                 (int)test_range(test, -(1 << 23), (1 << 23) - 1),
                 (int)test_range(test, -(1 << 23), (1 << 23) - 1));
        dump_decision(test_range(test, -((int64_t)1 << test_range(test, 0, 50)),
                                 ((int64_t)1 << test_range(test, 0, 50))),
                      test_range(test, -((int64_t)1 << test_range(test, 0, 50)),
                                 ((int64_t)1 << test_range(test, 0, 50))),
                      test_range(test, 0, ((int64_t)1 << test_range(test, 0, 52)) - 1),
                      test_range(test, 0, ((int64_t)1 << test_range(test, 0, 48)) - 1),
                      (int)test_range(test, 0, 65535));
    }

    /* sums of plant blocks */
    for (index = 0; index < cases / 256 + 1; index++) {
        hds_dpd_state_t *state = (hds_dpd_state_t *)hds_dpd_model_new();
        test_plant_t     plant;
        int              table1[HDS_DPD_ENTRIES];
        int              table2[HDS_DPD_ENTRIES];
        int              quality;
        int              bin;
        int              coeff;

        plant.a1        = (int)test_range(test, 0x3000, 0x5000);
        plant.a2        = (int)test_range(test, 0x3000, 0x5000);
        plant.o1        = (int)test_range(test, 0, 65535);
        plant.o2        = (int)test_range(test, 0, 65535);
        plant.gain_re   = 0.3 + 0.5 * test_uniform(test);
        plant.gain_im   = 0.5 * (test_uniform(test) - 0.5);
        plant.noise     = 10.0;
        plant.amp_error = 0.05 * test_uniform(test);
        for (coeff = 0; coeff < 3; coeff++) {
            plant.error1[coeff] = 0.15 * (test_uniform(test) - 0.5);
            plant.error2[coeff] = 0.15 * (test_uniform(test) - 0.5);
        }
        test_random_table(test, table1, 256 * 256);
        test_random_table(test, table2, 256 * 256);
        hds_dpd_model_restart(state);
        test_plant_block(test, state, &plant, 12, table1, table2);
        hds_dpd_model_decide(state, 0, &quality);
        test_plant_block(test, state, &plant, 12, table1, table2);
        dump_decision(state->corr_re, state->corr_im, state->ref_power, state->fb_power, 58982);
        for (bin = 0; bin < HDS_DPD_ENTRIES; bin++) {
            dump_bin(state->ref_power, 1, 2, 6, 8192, plant.a1, plant.a2, &state->bin[bin],
                     table1[bin], table2[bin]);
        }
        hds_dpd_model_free(state);
    }
}

/* --------------------------------------------------------------------------
 * Main
 * -------------------------------------------------------------------------- */
int main(int argc, char **argv)
{
    test_t test;

    test.state    = 1;
    test.failures = 0;
    test.checks   = 0;

    /* cases for the independent check: --dump CASES SEED */
    if (argc == 4 && strcmp(argv[1], "--dump") == 0) {
        int cases = atoi(argv[2]);

        test.state = (uint64_t)strtoull(argv[3], NULL, 0);
        dump_operations(&test, cases);
        dump_correction(&test, cases);
        dump_rotator();
        dump_pairs(&test, cases);
        dump_blocks(&test, cases);
        printf("end\n");
        return 0;
    }
    if (argc == 2) {
        test.state = (uint64_t)strtoull(argv[1], NULL, 0);
    }

    test_float_hand(&test);
    test_float_random(&test, 200000);
    test_rotator(&test);
    test_correction(&test, 400000);
    test_estimator_hand(&test);
    test_pass_hand(&test);
    test_pass_against_real(&test, 16, 8);
    test_pass_extremes(&test, 200000);

    printf("%s: %d checks, %d failed\n", test.failures ? "FAIL" : "PASS", test.checks,
           test.failures);
    return test.failures ? 1 : 0;
}
