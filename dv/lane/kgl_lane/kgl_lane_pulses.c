/* Directed pulses for the lane testbench, drawn with the generator's pulse shape */
#include "kgl_wavegen.h"

#include <math.h>

#define MAX_PULSES 512
#define SHAPE_CUTOFF 200.0

struct directed_pulse {
    double t0;
    double amplitude;
    double weight[KGL_WG_CHANNELS];
};

static struct kgl_wg *shape_source;
static struct directed_pulse pulses[MAX_PULSES];
static int pulse_count;

/* Verilator builds .c files with the C++ compiler, so the entry points
 * need C linkage to match the imports. */
#ifdef __cplusplus
extern "C" {
#endif

/* A quiet run of the generator's default settings lends us its shape */
static int ensure_source(void)
{
    struct kgl_wg_config config;
    int block;

    if (shape_source != NULL)
        return 0;
    kgl_wavegen_defaults(&config);
    config.num_blocks = 4;
    for (block = 0; block < KGL_WG_MAX_BLOCKS; block++)
        config.rate[block] = 0.0;
    shape_source = kgl_wavegen_new(&config);
    return shape_source != NULL ? 0 : -1;
}

void kgl_lp_clear(void)
{
    pulse_count = 0;
}

/* Amplitude in codes, split over the channels by the Anger weights of (x, y) */
int kgl_lp_add(double t0, double amplitude, double x, double y)
{
    struct directed_pulse *pulse;

    if (ensure_source() != 0 || pulse_count == MAX_PULSES)
        return -1;
    pulse = &pulses[pulse_count++];
    pulse->t0 = t0;
    pulse->amplitude = amplitude;
    pulse->weight[0] = (1.0 - x) * (1.0 - y);
    pulse->weight[1] = x * (1.0 - y);
    pulse->weight[2] = (1.0 - x) * y;
    pulse->weight[3] = x * y;
    return 0;
}

int kgl_lp_count(void)
{
    return pulse_count;
}

/* Sum of the pulses on one channel at one instant, rounded to a code step */
int kgl_lp_level(int instant, int channel)
{
    double level = 0.0;
    int index;

    if (shape_source == NULL || channel < 0 || channel >= KGL_WG_CHANNELS)
        return 0;
    for (index = 0; index < pulse_count; index++) {
        const struct directed_pulse *pulse = &pulses[index];
        double age = (double)instant - pulse->t0;

        if (age > 0.0 && age < SHAPE_CUTOFF)
            level += pulse->amplitude * pulse->weight[channel] * kgl_wavegen_shape(shape_source, age);
    }
    return (int)floor(level + 0.5);
}

#ifdef __cplusplus
}
#endif
