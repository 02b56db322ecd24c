/* DPI-C entry points of the waveform generator */
#include "kgl_wavegen.h"

#include <stdio.h>

#define MAX_HANDLES 8

struct handle {
    struct kgl_wg *generator;
    struct kgl_wg_lane lane[KGL_WG_MAX_BLOCKS];
};

/* Verilator builds .c files with the C++ compiler, so the entry points
 * need C linkage to match the imports. */
#ifdef __cplusplus
extern "C" {
#endif

static struct handle handles[MAX_HANDLES];
static struct kgl_wg_config staged;
static int staged_ready;

/* The kgl_wg_set_* calls edit one staged configuration, which
 * kgl_wg_create copies into a new run. */
static struct kgl_wg_config *stage(void)
{
    if (!staged_ready) {
        kgl_wavegen_defaults(&staged);
        staged_ready = 1;
    }
    return &staged;
}

static struct kgl_wg *generator_of(int handle)
{
    if (handle < 0 || handle >= MAX_HANDLES)
        return NULL;
    return handles[handle].generator;
}

static const struct kgl_wg_truth *truth_of(int handle, int index)
{
    struct kgl_wg *generator = generator_of(handle);

    if (generator == NULL || index < 0)
        return NULL;
    return kgl_wavegen_truth_at(generator, (size_t)index);
}

static int lane_ok(int handle, int lane)
{
    struct kgl_wg *generator = generator_of(handle);

    return generator != NULL && lane >= 0 && lane < kgl_wavegen_config_of(generator)->num_blocks;
}

/* staged configuration */

int kgl_wg_set_preset(const char *name)
{
    staged_ready = 1;
    return kgl_wavegen_preset(&staged, name);
}

int kgl_wg_set_option(const char *text)
{
    return kgl_wavegen_option(stage(), text);
}

int kgl_wg_set_seed(int seed)
{
    stage()->seed = (uint64_t)(unsigned int)seed;
    return 0;
}

int kgl_wg_set_blocks(int blocks)
{
    stage()->num_blocks = blocks;
    return 0;
}

int kgl_wg_set_width(int width)
{
    stage()->sample_width = width;
    return 0;
}

int kgl_wg_set_pedestal(int channel, int code)
{
    if (channel < 0 || channel >= KGL_WG_MAX_CHANNELS)
        return -1;
    stage()->pedestal[channel] = code;
    return 0;
}

int kgl_wg_set_rate(int block, int events_per_second)
{
    if (block < 0 || block >= KGL_WG_MAX_BLOCKS)
        return -1;
    stage()->rate[block] = events_per_second;
    return 0;
}

int kgl_wg_set_skew(int lane, int cycles)
{
    if (lane < 0 || lane >= KGL_WG_MAX_BLOCKS)
        return -1;
    stage()->skew[lane] = cycles;
    return 0;
}

int kgl_wg_set_pair_blocks(int block_a, int block_b)
{
    stage()->pair_mode = KGL_WG_PAIR_FIXED;
    stage()->pair_block_a = block_a;
    stage()->pair_block_b = block_b;
    return 0;
}

/* kind 0 drops valid, kind 1 sends the wrong tag */
int kgl_wg_set_tag_error(int lane, int cycle, int kind)
{
    struct kgl_wg_config *config = stage();
    struct kgl_wg_tag_error *error;

    if (config->tag_error_count == KGL_WG_MAX_FAULTS || cycle < 0 ||
        (kind != KGL_WG_DROP_VALID && kind != KGL_WG_WRONG_TAG))
        return -1;
    error = &config->tag_error[config->tag_error_count++];
    error->lane = lane;
    error->cycle = (uint64_t)cycle;
    error->kind = kind;
    return 0;
}

int kgl_wg_set_stuck(int lane, int channel, int instant, int code)
{
    struct kgl_wg_config *config = stage();
    struct kgl_wg_stuck *stuck;

    if (config->stuck_count == KGL_WG_MAX_FAULTS || instant < 0)
        return -1;
    stuck = &config->stuck[config->stuck_count++];
    stuck->lane = lane;
    stuck->channel = channel;
    stuck->instant = (uint64_t)instant;
    stuck->code = code;
    return 0;
}

/* runs */

int kgl_wg_create(void)
{
    char message[128];
    int i;

    if (kgl_wavegen_validate(stage(), message, sizeof(message)) != 0) {
        fprintf(stderr, "kgl_wg_create: %s\n", message);
        return -1;
    }
    for (i = 0; i < MAX_HANDLES; i++) {
        if (handles[i].generator == NULL) {
            handles[i].generator = kgl_wavegen_new(&staged);
            return handles[i].generator != NULL ? i : -1;
        }
    }
    fprintf(stderr, "kgl_wg_create: all %d handles in use\n", MAX_HANDLES);
    return -1;
}

void kgl_wg_destroy(int handle)
{
    struct kgl_wg *generator = generator_of(handle);

    if (generator != NULL) {
        kgl_wavegen_free(generator);
        handles[handle].generator = NULL;
    }
}

int kgl_wg_next_cycle(int handle)
{
    struct kgl_wg *generator = generator_of(handle);

    if (generator == NULL)
        return -1;
    kgl_wavegen_step(generator, handles[handle].lane);
    return 0;
}

int kgl_wg_lane_valid(int handle, int lane)
{
    return lane_ok(handle, lane) ? handles[handle].lane[lane].valid : 0;
}

int kgl_wg_lane_tag(int handle, int lane)
{
    return lane_ok(handle, lane) ? handles[handle].lane[lane].tag : 0;
}

int kgl_wg_lane_sample(int handle, int lane)
{
    return lane_ok(handle, lane) ? handles[handle].lane[lane].sample : 0;
}

/* -1 once the instant has left the two-instant buffer */
int kgl_wg_code(int handle, int instant, int channel)
{
    struct kgl_wg *generator = generator_of(handle);
    int codes[KGL_WG_MAX_CHANNELS];

    if (generator == NULL || instant < 0 || channel < 0 ||
        channel >= KGL_WG_CHANNELS * kgl_wavegen_config_of(generator)->num_blocks ||
        kgl_wavegen_codes(generator, (uint64_t)instant, codes) != 0)
        return -1;
    return codes[channel];
}

int kgl_wg_pedestal(int handle, int channel)
{
    struct kgl_wg *generator = generator_of(handle);

    if (generator == NULL || channel < 0 || channel >= KGL_WG_MAX_CHANNELS)
        return -1;
    return kgl_wavegen_config_of(generator)->pedestal[channel];
}

int kgl_wg_moved(int handle)
{
    struct kgl_wg *generator = generator_of(handle);

    return generator != NULL ? (int)kgl_wavegen_moved_count(generator) : -1;
}

/* ground truth */

int kgl_wg_truth_count(int handle)
{
    struct kgl_wg *generator = generator_of(handle);

    return generator != NULL ? (int)kgl_wavegen_truth_count(generator) : -1;
}

int kgl_wg_truth_block(int handle, int index)
{
    const struct kgl_wg_truth *truth = truth_of(handle, index);

    return truth != NULL ? truth->block : -1;
}

int kgl_wg_truth_id(int handle, int index)
{
    const struct kgl_wg_truth *truth = truth_of(handle, index);

    return truth != NULL ? (int)truth->id : -1;
}

double kgl_wg_truth_t0(int handle, int index)
{
    const struct kgl_wg_truth *truth = truth_of(handle, index);

    return truth != NULL ? truth->t0 : -1.0;
}

double kgl_wg_truth_amplitude(int handle, int index)
{
    const struct kgl_wg_truth *truth = truth_of(handle, index);

    return truth != NULL ? truth->amplitude : -1.0;
}

double kgl_wg_truth_x(int handle, int index)
{
    const struct kgl_wg_truth *truth = truth_of(handle, index);

    return truth != NULL ? truth->x : -1.0;
}

double kgl_wg_truth_y(int handle, int index)
{
    const struct kgl_wg_truth *truth = truth_of(handle, index);

    return truth != NULL ? truth->y : -1.0;
}

double kgl_wg_truth_weight(int handle, int index, int channel)
{
    const struct kgl_wg_truth *truth = truth_of(handle, index);

    if (truth == NULL || channel < 0 || channel >= KGL_WG_CHANNELS)
        return -1.0;
    return truth->weight[channel];
}

int kgl_wg_truth_pair(int handle, int index)
{
    const struct kgl_wg_truth *truth = truth_of(handle, index);

    return truth != NULL ? (int)truth->pair : -2;
}

int kgl_wg_truth_moved(int handle, int index)
{
    const struct kgl_wg_truth *truth = truth_of(handle, index);

    return truth != NULL ? truth->moved : -1;
}

#ifdef __cplusplus
}
#endif
