/* Kinglet-DAQ waveform generator */
#ifndef KGL_WAVEGEN_H
#define KGL_WAVEGEN_H

#include <stddef.h>
#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define KGL_WG_MAX_BLOCKS 32
#define KGL_WG_CHANNELS 4
#define KGL_WG_MAX_CHANNELS (KGL_WG_MAX_BLOCKS * KGL_WG_CHANNELS)
#define KGL_WG_MAX_AMPLITUDES 32
#define KGL_WG_MAX_FAULTS 16
#define KGL_WG_SAMPLE_RATE 112.5e6
#define KGL_WG_MAX_PAIR_TIME 1024.0
#define KGL_WG_MAX_BURSTS 8
#define KGL_WG_MAX_PULSES 32

enum kgl_wg_amplitude_mode {
    KGL_WG_AMPLITUDE_UNIFORM,
    KGL_WG_AMPLITUDE_FIXED,
    KGL_WG_AMPLITUDE_LIST
};

enum kgl_wg_position_mode {
    KGL_WG_POSITION_UNIFORM,
    KGL_WG_POSITION_FIXED,
    KGL_WG_POSITION_CORNER
};

enum kgl_wg_pair_mode {
    KGL_WG_PAIR_NONE,
    KGL_WG_PAIR_FIXED,
    KGL_WG_PAIR_RANDOM
};

enum kgl_wg_tag_fault {
    KGL_WG_DROP_VALID,
    KGL_WG_WRONG_TAG
};

struct kgl_wg_tag_error {
    int lane;
    uint64_t cycle;
    int kind;
};

/* Pair k of a burst is blocks first + 2k and first + 2k + 1, at t0 + k and t0 + k + delta */
struct kgl_wg_burst {
    double t0;
    int count;
    double delta;
    int first;
};

/* One pulse at a fixed time, with its own amplitude, rise time and position */
struct kgl_wg_pulse {
    int block;
    double t0;
    double amplitude;
    double tau_rise;
    double x;
    double y;
};

struct kgl_wg_stuck {
    int lane;
    int channel;
    uint64_t instant;
    int code;
};

/* Times are in samples, rates in events per second at KGL_WG_SAMPLE_RATE,
 * amplitudes in fractions of the block's full scale. A negative pedestal
 * takes the default for the sample width. */
struct kgl_wg_config {
    uint64_t seed;
    int num_blocks;
    int sample_width;
    int pedestal[KGL_WG_MAX_CHANNELS];
    double noise_sigma[KGL_WG_MAX_BLOCKS];
    double drift_amplitude;
    double drift_period;
    double tau_rise;
    double tau_decay;
    double resolution[KGL_WG_MAX_BLOCKS];

    /* arrivals, none of a block's own after its until time when that is set */
    double rate[KGL_WG_MAX_BLOCKS];
    double until[KGL_WG_MAX_BLOCKS];
    double spacing;

    /* amplitude */
    int amplitude_mode;
    double amplitude_low;
    double amplitude_high;
    int amplitude_count;
    double amplitude_list[KGL_WG_MAX_AMPLITUDES];
    double overrange_probability;
    double overrange_fraction;

    /* crystal position */
    int position_mode;
    double position_x;
    double position_y;
    int corner;

    /* coincident pairs */
    int pair_mode;
    int pair_block_a;
    int pair_block_b;
    uint32_t pair_blocks;
    double pair_rate;
    double pair_time_min;
    double pair_time_max;

    int burst_count;
    struct kgl_wg_burst burst[KGL_WG_MAX_BURSTS];

    int pulse_count;
    struct kgl_wg_pulse pulse[KGL_WG_MAX_PULSES];

    /* second pulse on the same block, inside the pulse-pair resolution */
    double follow[KGL_WG_MAX_BLOCKS];
    double follow_min;
    double follow_max;

    /* lane faults */
    int skew[KGL_WG_MAX_BLOCKS];
    int tag_error_count;
    struct kgl_wg_tag_error tag_error[KGL_WG_MAX_FAULTS];
    int stuck_count;
    struct kgl_wg_stuck stuck[KGL_WG_MAX_FAULTS];
};

struct kgl_wg_lane {
    int valid;
    int tag;
    int sample;
};

struct kgl_wg_truth {
    int block;
    long id;
    double t0;
    double amplitude;
    double x;
    double y;
    double weight[KGL_WG_CHANNELS];
    long pair;
    int moved;
};

struct kgl_wg;

/* configuration */
void kgl_wavegen_defaults(struct kgl_wg_config *config);
int kgl_wavegen_preset(struct kgl_wg_config *config, const char *name);
const char *kgl_wavegen_preset_name(int index);
int kgl_wavegen_option(struct kgl_wg_config *config, const char *text);
int kgl_wavegen_validate(const struct kgl_wg_config *config, char *message, size_t size);

/* run */
struct kgl_wg *kgl_wavegen_new(const struct kgl_wg_config *config);
void kgl_wavegen_free(struct kgl_wg *generator);
const struct kgl_wg_config *kgl_wavegen_config_of(const struct kgl_wg *generator);
void kgl_wavegen_step(struct kgl_wg *generator, struct kgl_wg_lane *lanes);
uint64_t kgl_wavegen_cycle(const struct kgl_wg *generator);
int kgl_wavegen_codes(const struct kgl_wg *generator, uint64_t instant, int *codes);

/* ground truth, pointers valid until the next step */
size_t kgl_wavegen_truth_count(const struct kgl_wg *generator);
const struct kgl_wg_truth *kgl_wavegen_truth_at(const struct kgl_wg *generator, size_t index);
uint64_t kgl_wavegen_moved_count(const struct kgl_wg *generator);
double kgl_wavegen_shape(const struct kgl_wg *generator, double t);

#ifdef __cplusplus
}
#endif

#endif
