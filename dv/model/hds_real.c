/* ==========================================================================
 * hds_real.c : real-valued outphasing model for error bounds
 * ========================================================================== */

#include <math.h>

#include "hds_model.h"

#define HDS_TWO_PI 6.283185307179586476925286766559

static double hds_real_wrap(double turns)
{
    double wrapped = turns - floor(turns);

    if (wrapped >= 1.0) {
        wrapped -= 1.0;
    }
    return wrapped;
}

static double hds_real_clamp_unit(double value)
{
    if (value > 1.0) {
        return 1.0;
    }
    if (value < -1.0) {
        return -1.0;
    }
    return value;
}

/* --------------------------------------------------------------------------
 * Branch angles of one quantized sample, in turns
 * -------------------------------------------------------------------------- */
void hds_real_angles(int i, int q, int a1, int a2,
                     double *theta, double *alpha1, double *alpha2)
{
    double amp1   = (double)(a1 & 0xFFFF);
    double amp2   = (double)(a2 & 0xFFFF);
    double upper  = (amp1 + amp2) * (amp1 + amp2);
    double lower  = (amp1 - amp2) * (amp1 - amp2);
    double energy = (double)i * (double)i + (double)q * (double)q;
    double envelope;

    *theta = (i == 0 && q == 0) ? 0.0 : atan2((double)q, (double)i) / HDS_TWO_PI;

    /* envelope limits, exact in r^2 units */
    if (energy > upper) {
        energy = upper;
    }
    if (energy < lower) {
        energy = lower;
    }
    envelope = sqrt(energy);

    /* matched branches at zero envelope: x_k tends to 0 */
    if (envelope == 0.0) {
        *alpha1 = 0.25;
        *alpha2 = 0.25;
        return;
    }

    *alpha1 = acos(hds_real_clamp_unit((energy + amp1 * amp1 - amp2 * amp2) /
                                       (2.0 * envelope * amp1))) / HDS_TWO_PI;
    *alpha2 = acos(hds_real_clamp_unit((energy + amp2 * amp2 - amp1 * amp1) /
                                       (2.0 * envelope * amp2))) / HDS_TWO_PI;
}

/* --------------------------------------------------------------------------
 * Branch phases of one slot
 * -------------------------------------------------------------------------- */
void hds_real_sample(int tdata, int valid, int gain, int a1, int a2, int offset1, int offset2,
                     double *phase1, double *phase2)
{
    int    i         = 0;
    int    q         = 0;
    int    saturated = 0;
    double theta;
    double alpha1;
    double alpha2;

    /* idle slots carry a zero sample */
    if (valid) {
        hds_model_gain(tdata, gain, &i, &q, &saturated);
    }

    hds_real_angles(i, q, a1, a2, &theta, &alpha1, &alpha2);

    *phase1 = hds_real_wrap(theta + alpha1 + (double)(offset1 & 0xFFFF) / 65536.0);
    *phase2 = hds_real_wrap(theta - alpha2 + (double)(offset2 & 0xFFFF) / 65536.0);
}
