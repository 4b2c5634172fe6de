/* ==========================================================================
 * hds_dpd_plant.h : outphasing amplifier plant of the predistorter tests
 * ========================================================================== */
#ifndef HDS_DPD_PLANT_H
#define HDS_DPD_PLANT_H

#ifdef __cplusplus
extern "C" {
#endif

/* Variants */
#define HDS_DPD_PLANT_HARSH  0 /* gains that depend on the sent outphasing */
#define HDS_DPD_PLANT_MIRROR 1 /* the same with the signs of P1, P2 and S2 reversed */
#define HDS_DPD_PLANT_LINEAR 2 /* m_k = P_k = S_k = 0 */
#define HDS_DPD_PLANT_ZERO   3 /* no feedback: every beat is zero */

/* A plant with branch amplitudes a1 and a2 (UQ1.15, as the bank holds them)
 * and feedback noise snr_db below the noise-free feedback's power, measured
 * over each block of 16,384 presented samples and applied to the next. The
 * noise is seeded, so two plants made with the same arguments and fed the
 * same phase words give the same beats. */
void *hds_dpd_plant_new(int variant, int seed, int a1, int a2, double snr_db);
void hds_dpd_plant_free(void *plant);

/* One presented sample, in the order of presentation, valid or not: the two
 * corrected phase words at the outputs. Returns the feedback beat for it
 * (signed 16-bit I and Q, with the receiver's gain, phase and noise) and the
 * noise-free plant output in input full-scale units. The bench delays the
 * beat by the plant's delay. */
void hds_dpd_plant_sample(void *plant, int phase1, int phase2, int *fb_i, int *fb_q,
                          double *out_re, double *out_im);

#ifdef __cplusplus
}
#endif

#endif
