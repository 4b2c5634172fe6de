/* ==========================================================================
 * hds_model.h : sample path reference models, DPI entry points
 * ========================================================================== */

#ifndef HDS_MODEL_H
#define HDS_MODEL_H

#ifdef __cplusplus
extern "C" {
#endif

/* --------------------------------------------------------------------------
 * Slot flags returned by hds_model_sample
 * -------------------------------------------------------------------------- */
#define HDS_FLAG_SATURATED 0x1
#define HDS_FLAG_UPPER     0x2
#define HDS_FLAG_LOWER     0x4
#define HDS_FLAG_ZERO      0x8

/* --------------------------------------------------------------------------
 * Top level, one slot
 * -------------------------------------------------------------------------- */

/* Bit-exact branch outputs of one slot. An idle slot (valid = 0) is computed
 * from a zero sample, and only its zero flag is returned, because idle slots
 * set no status. I/Q are the rotator outputs, sign-extended, in every build. */
void hds_model_sample(int tdata, int valid, int gain, int a1, int a2, int offset1, int offset2,
                      int *phase1, int *phase2, int *i1, int *q1, int *i2, int *q2, int *flags);

/* Double-precision branch phases in turns [0, 1) of the post-gain sample */
void hds_real_sample(int tdata, int valid, int gain, int a1, int a2, int offset1, int offset2,
                     double *phase1, double *phase2);

/* --------------------------------------------------------------------------
 * Unit level
 * -------------------------------------------------------------------------- */

/* Input gain stage: post-gain I and Q and the saturation flag */
void hds_model_gain(int tdata, int gain, int *i, int *q, int *saturated);

/* Derived bank constants: S, T, D, m_k and n_k */
void hds_model_bank(int a1, int a2, long long *upper, long long *lower, long long *diff,
                    int *recip1, int *recip1_shift, int *recip2, int *recip2_shift);

/* Polar conversion of a post-gain sample against S (upper) and T (lower).
 * flags: HDS_FLAG_UPPER, HDS_FLAG_LOWER, HDS_FLAG_ZERO of a live slot. */
void hds_model_polar(int i, int q, long long upper, long long lower,
                     int *theta, int *mag, int *shift, long long *energy, int *flags);

/* Argument solver: fields of hds_arg_asin_t from those of hds_polar_arg_t
 * (flags as hds_model_polar gives them) and the slot's bank copy. Bit k-1 of
 * sine_mode and negative belongs to branch k. */
void hds_model_arg(int mag, int shift, long long energy, int flags,
                   long long upper, long long lower, long long diff,
                   int recip1, int recip1_shift, int recip2, int recip2_shift,
                   int *sine_mode, int *negative, int *arg1, int *arg2);

/* Arcsine CORDIC angle z in 2^-22 turn of a UQ0.20 argument */
int hds_model_asin_cordic(int argument);

/* Branch angles in 16-bit turns, with the forced angles of limit slots */
void hds_model_asin(int sine_mode, int negative, int arg1, int arg2, int flags,
                    long long diff, int *alpha1, int *alpha2);

/* Branch phase words from the 18-bit theta, the angles and the offsets */
void hds_model_combine(int theta, int alpha1, int alpha2, int offset1, int offset2,
                       int *phase1, int *phase2);

/* Rotator: Cartesian I/Q of a phase word */
void hds_model_rotate(int phase, int *i, int *q);

/* Real-valued angles in turns of a post-gain sample */
void hds_real_angles(int i, int q, int a1, int a2,
                     double *theta, double *alpha1, double *alpha2);

#ifdef __cplusplus
}
#endif

#endif
