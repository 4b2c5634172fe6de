/* ==========================================================================
 * hds_cfr_model.h : models of the crest-factor reduction engine, DPI-C
 * ========================================================================== */
#ifndef HDS_CFR_MODEL_H
#define HDS_CFR_MODEL_H

#ifdef __cplusplus
extern "C" {
#endif

/* Events of one slot in one stage, bit 3 * stage + event (stage from 0) */
#define HDS_CFR_EVENT_PEAK      0
#define HDS_CFR_EVENT_SKIPPED   1
#define HDS_CFR_EVENT_SATURATED 2

/* ---------------------------------------------------------------------------
 * Bit-exact model
 * --------------------------------------------------------------------------- */
/* Empties the model (every slot a gap, every CPG free, counters zero) and sets
 * the build. Both bank copies take the reset set. */
void hds_cfr_model_init(int stages, int cpgs, int half_length);

/* Contents of a bank copy, as they are when the slots that name it are
 * processed. Stage from 0. */
void hds_cfr_model_set_stage(int copy, int stage, int enable, int threshold);
void hds_cfr_model_set_tap(int copy, int k, int tap);

/* Slots in the order in which they enter the engine, one per call. Once the
 * model has seen enough slots after it, a call also returns the slot that
 * entered hds_cfr_model_delay() calls earlier, as it leaves the last stage:
 * the return value is 1 and *out_valid, *out_i, *out_q and *out_events are
 * written. Before that the return value is 0. */
int hds_cfr_model_push(int valid, int tag, int epoch, int i, int q,
                       int *out_valid, int *out_i, int *out_q, int *out_events);

/* Number of calls between a slot's push and its return */
int hds_cfr_model_delay(void);

/* Counters since init, wrapping at 2^16 as the registers do. Stage from 0. */
int hds_cfr_model_peaks(int stage);
int hds_cfr_model_skips(int stage);

/* ---------------------------------------------------------------------------
 * Double-precision model, given the same input and the peaks that the
 * bit-exact model let take a CPG
 * --------------------------------------------------------------------------- */
/* Output of the slot that the last hds_cfr_model_push call returned */
void hds_cfr_real_last(double *out_i, double *out_q);

#ifdef __cplusplus
}
#endif

#endif
