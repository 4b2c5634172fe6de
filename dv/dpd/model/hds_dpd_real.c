/* ==========================================================================
 * hds_dpd_real.c : double-precision model of the predistorter
 * ========================================================================== */

#include <math.h>

#include "hds_dpd_model.h"

#define HDS_DPD_REAL_PI     3.14159265358979323846264338327950288
#define HDS_DPD_REAL_TURN   65536.0
#define HDS_DPD_REAL_ENTRY  256.0
#define HDS_DPD_REAL_AMP    8000.0

static double hds_dpd_real_entry(int value)
{
    int low = value & 0xFFFFFF;

    return (double)((low & 0x800000) ? low - 0x1000000 : low);
}

/* into [0, 65536) */
static double hds_dpd_real_wrap(double lsb)
{
    double wrapped = fmod(lsb, HDS_DPD_REAL_TURN);

    if (wrapped < 0.0) {
        wrapped += HDS_DPD_REAL_TURN;
    }
    if (wrapped >= HDS_DPD_REAL_TURN) {
        wrapped -= HDS_DPD_REAL_TURN;
    }
    return wrapped;
}

/* --------------------------------------------------------------------------
 * Correction path
 * -------------------------------------------------------------------------- */
static double hds_dpd_real_table(int delta, const int *table)
{
    int    index    = (delta >> 10) & 63;
    int    next     = (index + 1) & 63;
    double fraction = (double)(delta & 1023) / 1024.0;
    double here     = hds_dpd_real_entry(table[index]);
    double there    = hds_dpd_real_entry(table[next]);

    return (here + fraction * (there - here)) / HDS_DPD_REAL_ENTRY;
}

/* Wrapped into [0, 65536) LSB */
void hds_dpd_real_correct(int phase1, int phase2, int enable, const int *table1,
                          const int *table2, double *corrected1, double *corrected2)
{
    int    word1 = phase1 & 0xFFFF;
    int    word2 = phase2 & 0xFFFF;
    int    delta = (word1 - word2) & 0xFFFF;
    double corr1 = 0.0;
    double corr2 = 0.0;

    if (enable) {
        corr1 = hds_dpd_real_table(delta, table1);
        corr2 = hds_dpd_real_table(delta, table2);
    }
    *corrected1 = hds_dpd_real_wrap((double)word1 + corr1);
    *corrected2 = hds_dpd_real_wrap((double)word2 + corr2);
}

void hds_dpd_real_rotate(int phase, double *out_i, double *out_q)
{
    double angle = 2.0 * HDS_DPD_REAL_PI * (double)(phase & 0xFFFF) / HDS_DPD_REAL_TURN;

    *out_i = HDS_DPD_REAL_AMP * cos(angle);
    *out_q = HDS_DPD_REAL_AMP * sin(angle);
}

/* --------------------------------------------------------------------------
 * Pass
 * -------------------------------------------------------------------------- */

/* c and d in c2 units (1/512 LSB) are clamped to the limit, and T1 and T2
 * are returned unrounded. Returns the number of bins clamped. */
int hds_dpd_real_pass(void *model, int step_exp, int kappa_exp, int eta_exp, int limit, int a1,
                      int a2, const int *table1, const int *table2, double *new_table1,
                      double *new_table2)
{
    long long corr_re;
    long long corr_im;
    long long ref_power;
    long long fb_power;
    double    amp1     = (double)(a1 & 0xFFFF);
    double    amp2     = (double)(a2 & 0xFFFF);
    double    radian   = HDS_DPD_REAL_PI / 16777216.0;
    double    mu       = ldexp(1.0, -step_exp);
    double    bound    = 512.0 * (double)limit;
    double    lambda;
    double    branch_cross;
    int       clamped  = 0;
    int       bin;

    hds_dpd_model_block_sums(model, &corr_re, &corr_im, &ref_power, &fb_power);
    lambda = ldexp((double)ref_power, -kappa_exp) / 64.0;

    /* |p1|^2 - |p2|^2 of one pair, p_k = a_k 8000 / 2^14 */
    branch_cross = (amp1 * amp1 - amp2 * amp2) * HDS_DPD_REAL_AMP * HDS_DPD_REAL_AMP / 268435456.0;

    for (bin = 0; bin < HDS_DPD_ENTRIES; bin++) {
        long long rc_sum;
        long long rd_sum;
        long long scc_sum;
        long long sdd_sum;
        int       count;
        double    c2 = hds_dpd_real_entry(table1[bin]) + hds_dpd_real_entry(table2[bin]);
        double    d2 = hds_dpd_real_entry(table1[bin]) - hds_dpd_real_entry(table2[bin]);
        double    ridge;
        double    cross;
        double    a11;
        double    a22;
        double    b1;
        double    b2;
        double    det;
        double    delta_c = 0.0;
        double    delta_d = 0.0;
        double    c2_new;
        double    d2_new;
        int       limited = 0;

        hds_dpd_model_bin_sums(model, bin, &rc_sum, &rd_sum, &scc_sum, &sdd_sum, &count);

        /* regularized system, c and d in radians */
        ridge = ldexp((double)scc_sum + (double)sdd_sum, -eta_exp) / 2.0;
        cross = (double)count * branch_cross;
        a11   = (double)scc_sum + lambda + ridge;
        a22   = (double)sdd_sum + lambda + ridge;
        b1    = (double)rc_sum + ridge * c2 * radian;
        b2    = (double)rd_sum + ridge * d2 * radian;
        det   = a11 * a22 - cross * cross;
        if (det > 0.0) {
            delta_c = (a22 * b1 - cross * b2) / det;
            delta_d = (a11 * b2 - cross * b1) / det;
        }

        /* steps and clamp in c2 units */
        c2_new = c2 - mu * delta_c / radian;
        d2_new = d2 - mu * delta_d / radian;
        if (c2_new > bound || c2_new < -bound) {
            c2_new  = (c2_new > 0.0) ? bound : -bound;
            limited = 1;
        }
        if (d2_new > bound || d2_new < -bound) {
            d2_new  = (d2_new > 0.0) ? bound : -bound;
            limited = 1;
        }
        clamped += limited;

        new_table1[bin] = (c2_new + d2_new) / 2.0;
        new_table2[bin] = (c2_new - d2_new) / 2.0;
    }
    return clamped;
}
