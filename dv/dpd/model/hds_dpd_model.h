/* ==========================================================================
 * hds_dpd_model.h : models of the adaptive predistorter, DPI-C
 * ========================================================================== */
#ifndef HDS_DPD_MODEL_H
#define HDS_DPD_MODEL_H

#ifdef __cplusplus
extern "C" {
#endif

#define HDS_DPD_ENTRIES 64

/* Refusal reasons, as LAST_PASS.REASON */
#define HDS_DPD_ACCEPTED       0
#define HDS_DPD_REFUSE_ENERGY  1
#define HDS_DPD_REFUSE_QUALITY 2

/* ---------------------------------------------------------------------------
 * Bit-exact model: correction path
 * --------------------------------------------------------------------------- */
/* Corrected phase words of one slot from the tables of the copy that its
 * pointer names. Entries are signed 24-bit values in int. */
void hds_dpd_model_correct(int phase1, int phase2, int enable, const int *table1,
                           const int *table2, int *corrected1, int *corrected2);

/* The separator's rotator: 14-bit I and Q of a phase word at amplitude 8,000 */
void hds_dpd_model_rotate(int phase, int *out_i, int *out_q);

/* ---------------------------------------------------------------------------
 * Bit-exact model: estimator and pass
 * --------------------------------------------------------------------------- */
/* One estimator: the sums of the block in progress and the gain inverse of
 * the last accepted block. A new estimator has no gain inverse. */
void *hds_dpd_model_new(void);
void hds_dpd_model_free(void *model);

/* A restart: the gain inverse is dropped, and the block sums clear */
void hds_dpd_model_restart(void *model);

/* A new block: every bin sum and block sum is zero, the gain inverse stays */
void hds_dpd_model_block(void *model);

/* One counted pair: the record's phase words, the feedback beat and the
 * active copy's a1, a2, o1 and o2 */
void hds_dpd_model_pair(void *model, int phase1, int phase2, int corrected1, int corrected2,
                        int fb_i, int fb_q, int a1, int a2, int o1, int o2);

/* Block tests at the decision edge. Returns HDS_DPD_ACCEPTED or the reason of
 * the refusal and writes LAST_QUALITY. An accepted block sets the gain
 * inverse. */
int hds_dpd_model_decide(void *model, int qmin, int *quality);

/* The pass after an accepted block that is not a measuring block. Reads the
 * active copy's entries, writes the new entries of every bin and returns the
 * number of bins clamped. */
int hds_dpd_model_pass(void *model, int step_exp, int kappa_exp, int eta_exp, int limit, int a1,
                       int a2, const int *table1, const int *table2, int *new_table1,
                       int *new_table2);

/* Whether the model holds a gain inverse, and its value */
int hds_dpd_model_gain(void *model, int *re, int *im, int *shift);

/* Steps of one bin in the last pass, (delta_c * KS) * 2^-m and that of delta_d,
 * before their conversion to an integer: sign, 18-bit mantissa and exponent
 * of each pass number, a zero having mantissa 0 */
void hds_dpd_model_pass_steps(void *model, int bin, int *c_sign, int *c_mant, int *c_exp,
                              int *d_sign, int *d_mant, int *d_exp);

/* Sums, for reports and for tests of the model itself */
void hds_dpd_model_block_sums(void *model, long long *corr_re, long long *corr_im,
                              long long *ref_power, long long *fb_power);
void hds_dpd_model_bin_sums(void *model, int bin, long long *rc, long long *rd, long long *scc,
                            long long *sdd, int *count);

/* Sums placed directly, as a unit bench drives them, in place of pairs */
void hds_dpd_model_set_block_sums(void *model, long long corr_re, long long corr_im,
                                  long long ref_power, long long fb_power);
void hds_dpd_model_set_bin_sums(void *model, int bin, long long rc, long long rd, long long scc,
                                long long sdd, int count);

/* ---------------------------------------------------------------------------
 * Double-precision model of the same method
 * --------------------------------------------------------------------------- */
/* Corrected phase of one slot in LSB, before rounding: theta + T(delta) */
void hds_dpd_real_correct(int phase1, int phase2, int enable, const int *table1,
                          const int *table2, double *corrected1, double *corrected2);

/* Exact rotation of a phase word at amplitude 8,000 */
void hds_dpd_real_rotate(int phase, double *out_i, double *out_q);

/* The pass of the same method in double precision, from the bit-exact
 * model's block and bin sums and the same settings: new entries in entry
 * units (1/256 LSB), before rounding and clamping of T1 and T2 */
int hds_dpd_real_pass(void *model, int step_exp, int kappa_exp, int eta_exp, int limit, int a1,
                      int a2, const int *table1, const int *table2, double *new_table1,
                      double *new_table2);

#ifdef __cplusplus
}
#endif

#endif
