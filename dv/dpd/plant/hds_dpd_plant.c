/* ==========================================================================
 * hds_dpd_plant.c : outphasing amplifier plant of the predistorter tests
 * ========================================================================== */

#include <math.h>
#include <stdint.h>
#include <stdlib.h>

#include "hds_dpd_plant.h"

/* --------------------------------------------------------------------------
 * Definition of the plant
 *
 * Branch k sends a_k (1 - m_k cos^2(D/2)) exp(j (P_k sin^2(D/2) + S_k sin D))
 * exp(j theta_k'), where D = theta_1' - theta_2' is the sent outphasing and
 * a_k = A_k / 2^15 in input full-scale units. The output is the sum of the
 * two branches.
 *
 * The receiver returns G y with G = 0.7 exp(j 1.1), in LSB of a 16-bit word
 * with 1.0 full scale at 32,768 LSB, plus complex Gaussian noise, and I and Q
 * are rounded to the nearest integer and saturated to 16 bits.
 *
 * The noise follows the plant's own output power, block by block. In each
 * block of 16,384 presented samples its power is snr_db below the mean power
 * of G y over the block before. In the first block it is set, sample by
 * sample, from the mean over the samples so far, the current one included.
 * Every presented sample counts, valid or not, because the DACs send each
 * one. A level held from the first block would not do, because the tables
 * move the output power as they converge, on the mirrored plant by about
 * 0.7 dB over 64 updates.
 * -------------------------------------------------------------------------- */
#define HDS_DPD_PLANT_PI         3.14159265358979323846
#define HDS_DPD_PLANT_DEGREE     (HDS_DPD_PLANT_PI / 180.0)
#define HDS_DPD_PLANT_TURN       65536.0
#define HDS_DPD_PLANT_AMP_SCALE  32768.0
#define HDS_DPD_PLANT_FB_SCALE   32768.0
#define HDS_DPD_PLANT_FB_GAIN    0.7
#define HDS_DPD_PLANT_FB_PHASE   1.1
#define HDS_DPD_PLANT_BLOCK      16384
#define HDS_DPD_PLANT_FB_MAX     32767.0
#define HDS_DPD_PLANT_FB_MIN     (-32768.0)

typedef struct {
    double a[2];
    double m[2];
    double p[2];
    double s[2];
    int    feedback;
    double fb_re;
    double fb_im;
    double noise_ratio; /* noise over signal power, per rail */
    double power_sum;   /* G y over the block so far, LSB^2 */
    int    counted;     /* samples in power_sum */
    int    settled;     /* a whole block has been measured */
    double noise_sigma; /* per rail, LSB */
    uint64_t state;
    int    spare_valid;
    double spare;
} hds_dpd_plant_t;

/* --------------------------------------------------------------------------
 * Noise: splitmix64 uniforms and the polar Box-Muller method
 * -------------------------------------------------------------------------- */
static uint64_t hds_dpd_plant_next(hds_dpd_plant_t *plant)
{
    uint64_t z;
    plant->state += 0x9E3779B97F4A7C15ULL;
    z = plant->state;
    z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ULL;
    z = (z ^ (z >> 27)) * 0x94D049BB133111EBULL;
    return z ^ (z >> 31);
}

/* Uniform in (-1, 1) with 53 bits */
static double hds_dpd_plant_uniform(hds_dpd_plant_t *plant)
{
    uint64_t bits = hds_dpd_plant_next(plant) >> 11;
    return ((double)bits + 0.5) / 4503599627370496.0 - 1.0;
}

static double hds_dpd_plant_gauss(hds_dpd_plant_t *plant)
{
    double u;
    double v;
    double r;
    double f;
    if (plant->spare_valid) {
        plant->spare_valid = 0;
        return plant->spare;
    }
    do {
        u = hds_dpd_plant_uniform(plant);
        v = hds_dpd_plant_uniform(plant);
        r = u * u + v * v;
    } while (r >= 1.0 || r == 0.0);
    f = sqrt(-2.0 * log(r) / r);
    plant->spare       = v * f;
    plant->spare_valid = 1;
    return u * f;
}

static double hds_dpd_plant_quantize(double value)
{
    double rounded = floor(value + 0.5);
    if (rounded > HDS_DPD_PLANT_FB_MAX) return HDS_DPD_PLANT_FB_MAX;
    if (rounded < HDS_DPD_PLANT_FB_MIN) return HDS_DPD_PLANT_FB_MIN;
    return rounded;
}

/* --------------------------------------------------------------------------
 * Interface
 * -------------------------------------------------------------------------- */
void *hds_dpd_plant_new(int variant, int seed, int a1, int a2, double snr_db)
{
    hds_dpd_plant_t *plant;
    double           sign = 1.0;

    if (variant < HDS_DPD_PLANT_HARSH || variant > HDS_DPD_PLANT_ZERO) return NULL;
    plant = (hds_dpd_plant_t *)calloc(1, sizeof(*plant));
    if (plant == NULL) return NULL;

    plant->a[0] = (double)(a1 & 0xFFFF) / HDS_DPD_PLANT_AMP_SCALE;
    plant->a[1] = (double)(a2 & 0xFFFF) / HDS_DPD_PLANT_AMP_SCALE;

    /* Branch gains */
    if (variant != HDS_DPD_PLANT_LINEAR) {
        if (variant == HDS_DPD_PLANT_MIRROR) sign = -1.0;
        plant->m[0] = 0.056;
        plant->m[1] = 0.034;
        plant->p[0] = sign * 10.0 * HDS_DPD_PLANT_DEGREE;
        plant->p[1] = sign * -8.0 * HDS_DPD_PLANT_DEGREE;
        plant->s[0] = 0.0;
        plant->s[1] = sign * 4.0 * HDS_DPD_PLANT_DEGREE;
    }

    /* Receiver */
    plant->feedback = variant != HDS_DPD_PLANT_ZERO;
    plant->fb_re    = HDS_DPD_PLANT_FB_GAIN * cos(HDS_DPD_PLANT_FB_PHASE) * HDS_DPD_PLANT_FB_SCALE;
    plant->fb_im    = HDS_DPD_PLANT_FB_GAIN * sin(HDS_DPD_PLANT_FB_PHASE) * HDS_DPD_PLANT_FB_SCALE;
    plant->noise_ratio = pow(10.0, -snr_db / 10.0) / 2.0;

    plant->state = 0x5DEECE66DULL ^ ((uint64_t)(uint32_t)seed << 17) ^ (uint64_t)(uint32_t)seed;
    return plant;
}

void hds_dpd_plant_free(void *plant)
{
    free(plant);
}

void hds_dpd_plant_sample(void *handle, int phase1, int phase2, int *fb_i, int *fb_q,
                          double *out_re, double *out_im)
{
    hds_dpd_plant_t *plant = (hds_dpd_plant_t *)handle;
    double           theta[2];
    double           delta;
    double           half_sin;
    double           half_cos;
    double           re = 0.0;
    double           im = 0.0;
    double           signal_re;
    double           signal_im;
    double           noise_re;
    double           noise_im;

    if (plant == NULL) {
        *fb_i   = 0;
        *fb_q   = 0;
        *out_re = 0.0;
        *out_im = 0.0;
        return;
    }

    /* Sent outphasing */
    theta[0] = 2.0 * HDS_DPD_PLANT_PI * (double)(phase1 & 0xFFFF) / HDS_DPD_PLANT_TURN;
    theta[1] = 2.0 * HDS_DPD_PLANT_PI * (double)(phase2 & 0xFFFF) / HDS_DPD_PLANT_TURN;
    delta    = 2.0 * HDS_DPD_PLANT_PI * (double)((phase1 - phase2) & 0xFFFF) / HDS_DPD_PLANT_TURN;
    half_sin = sin(delta / 2.0);
    half_cos = cos(delta / 2.0);

    /* Branches */
    for (int k = 0; k < 2; k++) {
        double gain  = plant->a[k] * (1.0 - plant->m[k] * half_cos * half_cos);
        double angle = theta[k] + plant->p[k] * half_sin * half_sin + plant->s[k] * sin(delta);
        re += gain * cos(angle);
        im += gain * sin(angle);
    }
    *out_re = re;
    *out_im = im;

    /* Output power of the block */
    signal_re = plant->fb_re * re - plant->fb_im * im;
    signal_im = plant->fb_re * im + plant->fb_im * re;
    plant->power_sum += signal_re * signal_re + signal_im * signal_im;
    plant->counted++;
    if (!plant->settled) {
        plant->noise_sigma = sqrt(plant->power_sum / plant->counted * plant->noise_ratio);
    }

    /* Receiver, one noise pair per sample whether or not it is returned */
    noise_re = plant->noise_sigma * hds_dpd_plant_gauss(plant);
    noise_im = plant->noise_sigma * hds_dpd_plant_gauss(plant);

    /* Noise level of the next block */
    if (plant->counted == HDS_DPD_PLANT_BLOCK) {
        plant->noise_sigma = sqrt(plant->power_sum / HDS_DPD_PLANT_BLOCK * plant->noise_ratio);
        plant->power_sum   = 0.0;
        plant->counted     = 0;
        plant->settled     = 1;
    }
    if (!plant->feedback) {
        *fb_i = 0;
        *fb_q = 0;
        return;
    }
    *fb_i = (int)hds_dpd_plant_quantize(signal_re + noise_re);
    *fb_q = (int)hds_dpd_plant_quantize(signal_im + noise_im);
}
