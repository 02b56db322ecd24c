/* Kinglet-DAQ waveform generator */
#include "kgl_wavegen.h"

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define CHUNK_SAMPLES 1024.0
#define COMPACT_THRESHOLD 4096

struct rng {
    uint64_t state[4];
    int has_spare;
    double spare;
};

struct pending {
    double t;
    long pair;
    int shape;
};

struct pulse {
    double t0;
    double scale;
    double weight[KGL_WG_CHANNELS];
    int started;
    double tau_rise;
    double rise_step;
    double decay_term;
    double rise_term;
};

struct block {
    struct rng arrival;
    struct rng attribute;
    struct rng noise;
    struct rng follow;
    double next_arrival;
    long periodic_index;

    struct pending *pending;
    size_t pending_head;
    size_t pending_count;
    size_t pending_capacity;

    struct pulse *pulse;
    size_t pulse_head;
    size_t pulse_count;
    size_t pulse_capacity;

    double last_t0;
    long next_id;
    int list_index;
    double drift_phase;
    double full_scale;
};

struct kgl_wg {
    struct kgl_wg_config config;
    struct block block[KGL_WG_MAX_BLOCKS];
    struct rng pair_rng;
    double next_pair;
    long next_pair_id;

    double horizon;
    double margin;
    double cutoff;
    double peak_norm;
    double decay_step;
    double rise_step;
    int code_max;

    uint64_t cycle;
    uint64_t sampled;
    uint64_t moved;
    int codes[2][KGL_WG_MAX_CHANNELS];

    struct kgl_wg_truth *truth;
    size_t truth_count;
    size_t truth_capacity;
};

/* Portable math
 *
 * exp, log and sin are built from IEEE basic operations and the exact
 * functions floor, frexp, ldexp and fmod. We avoid libm's versions because
 * their last bit differs between hosts, which would change a rounded code
 * now and then and break the seed-for-seed reproducibility. */

static const double ln2_hi = 6.93147180369123816490e-01;
static const double ln2_lo = 1.90821492927058770002e-10;
static const double inv_ln2 = 1.44269504088896338700e+00;
static const double two_pi = 6.28318530717958647692;
static const double pi = 3.14159265358979323846;
static const double half_pi = 1.57079632679489661923;

/* 1/k! and 1/(2k+1) */
static const double inverse_factorial[] = {
    1.0, 1.0 / 1.0, 1.0 / 2.0, 1.0 / 6.0, 1.0 / 24.0, 1.0 / 120.0, 1.0 / 720.0, 1.0 / 5040.0,
    1.0 / 40320.0, 1.0 / 362880.0, 1.0 / 3628800.0, 1.0 / 39916800.0, 1.0 / 479001600.0,
    1.0 / 6227020800.0, 1.0 / 87178291200.0, 1.0 / 1307674368000.0, 1.0 / 20922789888000.0,
    1.0 / 355687428096000.0, 1.0 / 6402373705728000.0, 1.0 / 121645100408832000.0,
    1.0 / 2432902008176640000.0, 1.0 / 51090942171709440000.0, 1.0 / 1124000727777607680000.0,
    1.0 / 25852016738884976640000.0
};
static const double inverse_odd[] = {
    1.0, 1.0 / 3.0, 1.0 / 5.0, 1.0 / 7.0, 1.0 / 9.0, 1.0 / 11.0, 1.0 / 13.0, 1.0 / 15.0,
    1.0 / 17.0, 1.0 / 19.0, 1.0 / 21.0, 1.0 / 23.0
};

static double wg_exp(double x)
{
    double k;
    double r;
    double p = inverse_factorial[14];
    int i;

    if (x < -745.0)
        return 0.0;
    if (x > 709.0)
        x = 709.0;

    k = floor(x * inv_ln2 + 0.5);
    r = (x - k * ln2_hi) - k * ln2_lo;
    for (i = 13; i >= 0; i--)
        p = p * r + inverse_factorial[i];
    return ldexp(p, (int)k);
}

static double wg_log(double x)
{
    int exponent;
    double mantissa = frexp(x, &exponent);
    double s;
    double s2;
    double p = 0.0;
    int i;

    if (mantissa < 0.70710678118654752440) {
        mantissa *= 2.0;
        exponent--;
    }
    s = (mantissa - 1.0) / (mantissa + 1.0);
    s2 = s * s;
    for (i = 11; i >= 0; i--)
        p = p * s2 + inverse_odd[i];
    return exponent * ln2_hi + (exponent * ln2_lo + 2.0 * s * p);
}

/* sin(2 pi turns) */
static double wg_sin_turns(double turns)
{
    double x = two_pi * (turns - floor(turns));
    double x2;
    double p;
    int i;

    if (x > pi)
        x -= two_pi;
    if (x > half_pi)
        x = pi - x;
    else if (x < -half_pi)
        x = -pi - x;
    x2 = x * x;
    p = -inverse_factorial[23];
    for (i = 10; i >= 0; i--)
        p = p * x2 + (i % 2 ? -inverse_factorial[2 * i + 1] : inverse_factorial[2 * i + 1]);
    return x * p;
}

/* Random numbers */

static uint64_t splitmix64(uint64_t *state)
{
    uint64_t z = (*state += 0x9E3779B97F4A7C15ULL);
    z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ULL;
    z = (z ^ (z >> 27)) * 0x94D049BB133111EBULL;
    return z ^ (z >> 31);
}

static void rng_seed(struct rng *rng, uint64_t seed, uint64_t stream)
{
    uint64_t state = seed ^ (0xD1B54A32D192ED03ULL * (stream + 1));
    int i;

    for (i = 0; i < 4; i++)
        rng->state[i] = splitmix64(&state);
    rng->has_spare = 0;
    rng->spare = 0.0;
}

static uint64_t rotl(uint64_t x, int k)
{
    return (x << k) | (x >> (64 - k));
}

static uint64_t rng_next(struct rng *rng)
{
    uint64_t *s = rng->state;
    uint64_t result = rotl(s[1] * 5, 7) * 9;
    uint64_t t = s[1] << 17;

    s[2] ^= s[0];
    s[3] ^= s[1];
    s[1] ^= s[2];
    s[0] ^= s[3];
    s[2] ^= t;
    s[3] = rotl(s[3], 45);
    return result;
}

/* uniform in [0, 1) */
static double rng_uniform(struct rng *rng)
{
    return (double)(rng_next(rng) >> 11) * (1.0 / 9007199254740992.0);
}

static double rng_exponential(struct rng *rng)
{
    return -wg_log(1.0 - rng_uniform(rng));
}

/* polar method */
static double rng_gauss(struct rng *rng)
{
    double u;
    double v;
    double s;
    double factor;

    if (rng->has_spare) {
        rng->has_spare = 0;
        return rng->spare;
    }
    do {
        u = 2.0 * rng_uniform(rng) - 1.0;
        v = 2.0 * rng_uniform(rng) - 1.0;
        s = u * u + v * v;
    } while (s >= 1.0 || s == 0.0);
    factor = sqrt(-2.0 * wg_log(s) / s);
    rng->spare = v * factor;
    rng->has_spare = 1;
    return u * factor;
}

/* Configuration */

static const char *const preset_names[] = {
    "iso_sweep",
    "poisson_8m",
    "b2b_pairs",
    "baseline_drift",
    "pileup_cft",
    "overrange",
    "flood",
    NULL
};

void kgl_wavegen_defaults(struct kgl_wg_config *config)
{
    int i;

    memset(config, 0, sizeof(*config));
    config->seed = 1;
    config->num_blocks = 16;
    config->sample_width = 14;
    for (i = 0; i < KGL_WG_MAX_CHANNELS; i++)
        config->pedestal[i] = -1;
    for (i = 0; i < KGL_WG_MAX_BLOCKS; i++) {
        config->noise_sigma[i] = 2.0;
        config->rate[i] = 500e3;
        config->resolution[i] = 8.0;
    }
    config->drift_period = 50000.0;
    config->tau_rise = 0.7;
    config->tau_decay = 4.5;
    config->amplitude_mode = KGL_WG_AMPLITUDE_UNIFORM;
    config->amplitude_low = 0.05;
    config->amplitude_high = 0.95;
    config->overrange_fraction = 1.5;
    config->position_mode = KGL_WG_POSITION_UNIFORM;
    config->position_x = 0.5;
    config->position_y = 0.5;
    config->pair_mode = KGL_WG_PAIR_NONE;
    config->pair_block_b = 8;
    config->pair_blocks = 0xFFFFFFFFu;
    config->follow_min = 2.0;
    config->follow_max = 7.0;
}

const char *kgl_wavegen_preset_name(int index)
{
    if (index < 0 || index >= (int)(sizeof(preset_names) / sizeof(preset_names[0])))
        return NULL;
    return preset_names[index];
}

static void set_rates(struct kgl_wg_config *config, double rate)
{
    int i;

    for (i = 0; i < KGL_WG_MAX_BLOCKS; i++)
        config->rate[i] = rate;
}

int kgl_wavegen_preset(struct kgl_wg_config *config, const char *name)
{
    int i;

    kgl_wavegen_defaults(config);

    if (strcmp(name, "iso_sweep") == 0) {
        set_rates(config, 0.0);
        config->rate[0] = 1.0;
        config->spacing = 400.0;
        config->amplitude_mode = KGL_WG_AMPLITUDE_LIST;
        config->amplitude_count = 19;
        for (i = 0; i < 19; i++)
            config->amplitude_list[i] = 0.05 * (i + 1);
    } else if (strcmp(name, "poisson_8m") == 0) {
        set_rates(config, 500e3);
    } else if (strcmp(name, "b2b_pairs") == 0) {
        set_rates(config, 100e3);
        config->pair_mode = KGL_WG_PAIR_RANDOM;
        config->pair_rate = 1e6;
        config->pair_time_min = -2.0;
        config->pair_time_max = 2.0;
    } else if (strcmp(name, "baseline_drift") == 0) {
        set_rates(config, 200e3);
        config->drift_amplitude = 50.0;
        config->drift_period = 50000.0;
    } else if (strcmp(name, "pileup_cft") == 0) {
        config->rate[0] = 4e6;
        config->rate[1] = 4e6;
    } else if (strcmp(name, "overrange") == 0) {
        config->overrange_probability = 0.2;
        config->overrange_fraction = 1.5;
    } else if (strcmp(name, "flood") == 0) {
        /* At R = 8 a block holds at most 14 M pulses/s, so the flooded
         * block alone gets R = 4 to reach 20 M/s. */
        config->rate[0] = 20e6;
        config->resolution[0] = 4.0;
    } else {
        return -1;
    }
    return 0;
}

static int parse_index(const char *key, const char *name, int *index)
{
    size_t length = strlen(name);
    char *end;
    long value;

    if (strncmp(key, name, length) != 0)
        return 0;
    if (key[length] == '\0') {
        *index = -1;
        return 1;
    }
    if (key[length] != '.')
        return 0;
    value = strtol(key + length + 1, &end, 10);
    if (end == key + length + 1 || *end != '\0' || value < 0 || value >= KGL_WG_MAX_CHANNELS)
        return 0;
    *index = (int)value;
    return 1;
}

static int parse_number(const char *text, double *value)
{
    char *end;

    *value = strtod(text, &end);
    return end != text && *end == '\0' && isfinite(*value);
}

static int parse_integer(const char *text, long *value)
{
    char *end;

    *value = strtol(text, &end, 0);
    return end != text && *end == '\0';
}

/* splits "a:b:c" in place */
static int split_fields(char *text, char **field, int max_fields)
{
    int count = 0;

    field[count++] = text;
    for (; *text != '\0'; text++) {
        if (*text == ':' || *text == ',') {
            if (count == max_fields)
                return -1;
            *text = '\0';
            field[count++] = text + 1;
        }
    }
    return count;
}

static int set_amplitude(struct kgl_wg_config *config, char **field, int count)
{
    int i;

    if (strcmp(field[0], "uniform") == 0 && count == 3) {
        config->amplitude_mode = KGL_WG_AMPLITUDE_UNIFORM;
        return parse_number(field[1], &config->amplitude_low) &&
               parse_number(field[2], &config->amplitude_high) ? 0 : -1;
    }
    if (strcmp(field[0], "fixed") == 0 && count == 2) {
        config->amplitude_mode = KGL_WG_AMPLITUDE_FIXED;
        return parse_number(field[1], &config->amplitude_low) ? 0 : -1;
    }
    if (strcmp(field[0], "list") == 0 && count >= 2) {
        config->amplitude_mode = KGL_WG_AMPLITUDE_LIST;
        config->amplitude_count = count - 1;
        for (i = 1; i < count; i++)
            if (!parse_number(field[i], &config->amplitude_list[i - 1]))
                return -1;
        return 0;
    }
    return -1;
}

static int set_position(struct kgl_wg_config *config, char **field, int count)
{
    long corner;

    if (strcmp(field[0], "uniform") == 0 && count == 1) {
        config->position_mode = KGL_WG_POSITION_UNIFORM;
        return 0;
    }
    if (strcmp(field[0], "fixed") == 0 && count == 3) {
        config->position_mode = KGL_WG_POSITION_FIXED;
        return parse_number(field[1], &config->position_x) &&
               parse_number(field[2], &config->position_y) ? 0 : -1;
    }
    if (strcmp(field[0], "corner") == 0 && count == 2 && parse_integer(field[1], &corner)) {
        config->position_mode = KGL_WG_POSITION_CORNER;
        config->corner = (int)corner;
        return 0;
    }
    return -1;
}

static int set_pair(struct kgl_wg_config *config, char **field, int count)
{
    long a;
    long b;

    if (strcmp(field[0], "none") == 0 && count == 1) {
        config->pair_mode = KGL_WG_PAIR_NONE;
        return 0;
    }
    if (strcmp(field[0], "random") == 0 && count == 1) {
        config->pair_mode = KGL_WG_PAIR_RANDOM;
        return 0;
    }
    if (strcmp(field[0], "fixed") == 0 && count == 3 &&
        parse_integer(field[1], &a) && parse_integer(field[2], &b)) {
        config->pair_mode = KGL_WG_PAIR_FIXED;
        config->pair_block_a = (int)a;
        config->pair_block_b = (int)b;
        return 0;
    }
    return -1;
}

static int set_burst(struct kgl_wg_config *config, char **field, int count)
{
    struct kgl_wg_burst *burst = &config->burst[config->burst_count];
    long pairs;
    long first;

    if (count != 4 || config->burst_count == KGL_WG_MAX_BURSTS)
        return -1;
    if (!parse_number(field[0], &burst->t0) || !parse_integer(field[1], &pairs) ||
        !parse_number(field[2], &burst->delta) || !parse_integer(field[3], &first))
        return -1;
    burst->count = (int)pairs;
    burst->first = (int)first;
    config->burst_count++;
    return 0;
}

/* block:t0:amplitude:tau_rise:x:y */
static int set_pulse(struct kgl_wg_config *config, char **field, int count)
{
    struct kgl_wg_pulse *pulse = &config->pulse[config->pulse_count];
    long block;

    if (count != 6 || config->pulse_count == KGL_WG_MAX_PULSES || !parse_integer(field[0], &block))
        return -1;
    if (!parse_number(field[1], &pulse->t0) || !parse_number(field[2], &pulse->amplitude) ||
        !parse_number(field[3], &pulse->tau_rise) || !parse_number(field[4], &pulse->x) ||
        !parse_number(field[5], &pulse->y))
        return -1;
    pulse->block = (int)block;
    config->pulse_count++;
    return 0;
}

static int set_fault(struct kgl_wg_config *config, const char *key, char **field, int count)
{
    long value[4];
    int i;

    if (strcmp(key, "tag_error") == 0 && count == 3) {
        struct kgl_wg_tag_error *error = &config->tag_error[config->tag_error_count];

        if (config->tag_error_count == KGL_WG_MAX_FAULTS ||
            !parse_integer(field[0], &value[0]) || !parse_integer(field[1], &value[1]) || value[1] < 0)
            return -1;
        if (strcmp(field[2], "drop") == 0)
            error->kind = KGL_WG_DROP_VALID;
        else if (strcmp(field[2], "tag") == 0)
            error->kind = KGL_WG_WRONG_TAG;
        else
            return -1;
        error->lane = (int)value[0];
        error->cycle = (uint64_t)value[1];
        config->tag_error_count++;
        return 0;
    }
    if (strcmp(key, "stuck") == 0 && count == 4) {
        struct kgl_wg_stuck *stuck = &config->stuck[config->stuck_count];

        if (config->stuck_count == KGL_WG_MAX_FAULTS)
            return -1;
        for (i = 0; i < 4; i++)
            if (!parse_integer(field[i], &value[i]))
                return -1;
        if (value[2] < 0)
            return -1;
        stuck->lane = (int)value[0];
        stuck->channel = (int)value[1];
        stuck->instant = (uint64_t)value[2];
        stuck->code = (int)value[3];
        config->stuck_count++;
        return 0;
    }
    return -1;
}

int kgl_wavegen_option(struct kgl_wg_config *config, const char *text)
{
    char buffer[512];
    char *value;
    char *field[KGL_WG_MAX_AMPLITUDES + 1];
    int count;
    int index;
    int i;
    long integer;
    double number;

    if (strlen(text) >= sizeof(buffer))
        return -1;
    strcpy(buffer, text);
    value = strchr(buffer, '=');
    if (value == NULL)
        return -1;
    *value++ = '\0';

    /* structured values */
    if (strcmp(buffer, "amplitude") == 0 || strcmp(buffer, "position") == 0 ||
        strcmp(buffer, "pair") == 0 || strcmp(buffer, "drift") == 0 ||
        strcmp(buffer, "overrange") == 0 || strcmp(buffer, "pair_time") == 0 ||
        strcmp(buffer, "tag_error") == 0 || strcmp(buffer, "stuck") == 0 ||
        strcmp(buffer, "follow_gap") == 0 || strcmp(buffer, "pair_burst") == 0 ||
        strcmp(buffer, "pulse") == 0) {
        count = split_fields(value, field, KGL_WG_MAX_AMPLITUDES + 1);
        if (count < 0)
            return -1;
        if (strcmp(buffer, "amplitude") == 0)
            return set_amplitude(config, field, count);
        if (strcmp(buffer, "position") == 0)
            return set_position(config, field, count);
        if (strcmp(buffer, "pair") == 0)
            return set_pair(config, field, count);
        if (count == 2 && strcmp(buffer, "drift") == 0)
            return parse_number(field[0], &config->drift_amplitude) &&
                   parse_number(field[1], &config->drift_period) ? 0 : -1;
        if (count == 2 && strcmp(buffer, "overrange") == 0)
            return parse_number(field[0], &config->overrange_probability) &&
                   parse_number(field[1], &config->overrange_fraction) ? 0 : -1;
        if (count == 2 && strcmp(buffer, "pair_time") == 0)
            return parse_number(field[0], &config->pair_time_min) &&
                   parse_number(field[1], &config->pair_time_max) ? 0 : -1;
        if (count == 2 && strcmp(buffer, "follow_gap") == 0)
            return parse_number(field[0], &config->follow_min) &&
                   parse_number(field[1], &config->follow_max) ? 0 : -1;
        if (strcmp(buffer, "follow_gap") == 0)
            return -1;
        if (strcmp(buffer, "pair_burst") == 0)
            return set_burst(config, field, count);
        if (strcmp(buffer, "pulse") == 0)
            return set_pulse(config, field, count);
        return set_fault(config, buffer, field, count);
    }

    /* integers */
    if (strcmp(buffer, "seed") == 0) {
        char *end;

        config->seed = strtoull(value, &end, 0);
        return end != value && *end == '\0' ? 0 : -1;
    }
    if (strcmp(buffer, "pair_blocks") == 0) {
        if (!parse_integer(value, &integer))
            return -1;
        config->pair_blocks = (uint32_t)integer;
        return 0;
    }
    if (strcmp(buffer, "blocks") == 0 || strcmp(buffer, "width") == 0 ||
        parse_index(buffer, "pedestal", &index) || parse_index(buffer, "skew", &index)) {
        if (!parse_integer(value, &integer))
            return -1;
        if (strcmp(buffer, "blocks") == 0)
            config->num_blocks = (int)integer;
        else if (strcmp(buffer, "width") == 0)
            config->sample_width = (int)integer;
        else if (buffer[0] == 'p')
            for (i = 0; i < KGL_WG_MAX_CHANNELS; i++) {
                if (index < 0 || index == i)
                    config->pedestal[i] = (int)integer;
            }
        else if (index >= KGL_WG_MAX_BLOCKS)
            return -1;
        else
            for (i = 0; i < KGL_WG_MAX_BLOCKS; i++) {
                if (index < 0 || index == i)
                    config->skew[i] = (int)integer;
            }
        return 0;
    }

    /* reals */
    if (!parse_number(value, &number))
        return -1;
    if (parse_index(buffer, "sigma", &index) || parse_index(buffer, "rate", &index) ||
        parse_index(buffer, "resolution", &index) || parse_index(buffer, "follow", &index) ||
        parse_index(buffer, "until", &index)) {
        double *target = config->resolution;

        if (buffer[0] == 's')
            target = config->noise_sigma;
        else if (strncmp(buffer, "rate", 4) == 0)
            target = config->rate;
        else if (buffer[0] == 'f')
            target = config->follow;
        else if (buffer[0] == 'u')
            target = config->until;

        if (index >= KGL_WG_MAX_BLOCKS)
            return -1;
        for (i = 0; i < KGL_WG_MAX_BLOCKS; i++)
            if (index < 0 || index == i)
                target[i] = number;
        return 0;
    }
    if (strcmp(buffer, "tau_rise") == 0)
        config->tau_rise = number;
    else if (strcmp(buffer, "tau_decay") == 0)
        config->tau_decay = number;
    else if (strcmp(buffer, "spacing") == 0)
        config->spacing = number;
    else if (strcmp(buffer, "pair_rate") == 0)
        config->pair_rate = number;
    else
        return -1;
    return 0;
}

static int default_pedestal(int width, int channel)
{
    int base = 400 + 8 * ((5 * channel) % 16);

    return width >= 14 ? base << (width - 14) : base >> (14 - width);
}

static int fail(char *message, size_t size, const char *text)
{
    if (message != NULL && size > 0)
        snprintf(message, size, "%s", text);
    return -1;
}

/* Blocks that random pairs may use */
static int pair_block_count(const struct kgl_wg_config *config)
{
    int count = 0;
    int i;

    for (i = 0; i < config->num_blocks; i++)
        count += (int)((config->pair_blocks >> i) & 1u);
    return count;
}

static int pair_block_at(const struct kgl_wg_config *config, int position)
{
    int i;

    for (i = 0; i < config->num_blocks; i++) {
        if (((config->pair_blocks >> i) & 1u) && position-- == 0)
            return i;
    }
    return 0;
}

int kgl_wavegen_validate(const struct kgl_wg_config *config, char *message, size_t size)
{
    int blocks = config->num_blocks;
    int code_max = (1 << config->sample_width) - 1;
    int paired;
    double load;
    int i;

    if (blocks < 4 || blocks > KGL_WG_MAX_BLOCKS)
        return fail(message, size, "blocks must be 4 to 32");
    if (config->sample_width < 12 || config->sample_width > 16)
        return fail(message, size, "width must be 12 to 16");
    for (i = 0; i < blocks * KGL_WG_CHANNELS; i++)
        if (config->pedestal[i] >= code_max)
            return fail(message, size, "pedestal must be below the largest code");
    if (!(config->tau_rise > 0.0 && config->tau_decay > config->tau_rise))
        return fail(message, size, "time constants need 0 < tau_rise < tau_decay");
    if (!(config->spacing >= 0.0))
        return fail(message, size, "spacing must not be negative");
    if (config->drift_amplitude != 0.0 && !(config->drift_period > 0.0))
        return fail(message, size, "drift period must be positive");

    paired = pair_block_count(config);
    if (config->pair_mode == KGL_WG_PAIR_RANDOM && paired < 2)
        return fail(message, size, "random pairs need two blocks in pair_blocks");
    if (!(config->follow_min > 0.0 && config->follow_max >= config->follow_min))
        return fail(message, size, "follow gap needs 0 < min <= max");

    for (i = 0; i < blocks; i++) {
        if (!(config->noise_sigma[i] >= 0.0 && config->rate[i] >= 0.0 && config->resolution[i] >= 0.0))
            return fail(message, size, "sigma, rate and resolution must not be negative");
        if (!(config->follow[i] >= 0.0 && config->follow[i] <= 1.0))
            return fail(message, size, "follow fraction must be 0 to 1");
        if (!(config->until[i] >= 0.0))
            return fail(message, size, "until must not be negative");
        load = config->rate[i] * (1.0 + config->follow[i]) / KGL_WG_SAMPLE_RATE;
        if (config->pair_mode == KGL_WG_PAIR_RANDOM && ((config->pair_blocks >> i) & 1u))
            load += 2.0 * config->pair_rate / KGL_WG_SAMPLE_RATE / paired;
        else if (config->pair_mode == KGL_WG_PAIR_FIXED)
            load += config->pair_rate / KGL_WG_SAMPLE_RATE;
        if (config->spacing == 0.0 && load * config->resolution[i] > 0.9)
            return fail(message, size, "rate too high for the pulse-pair resolution");
        if (config->spacing > 0.0 && config->spacing < config->resolution[i] + 1.0)
            return fail(message, size, "spacing must exceed the pulse-pair resolution");
        if (config->skew[i] < 0 || config->skew[i] > 3)
            return fail(message, size, "skew must be 0 to 3 cycles");
    }

    if (config->amplitude_low < 0.0 || config->amplitude_high < config->amplitude_low)
        return fail(message, size, "bad amplitude range");
    if (config->amplitude_mode == KGL_WG_AMPLITUDE_LIST &&
        (config->amplitude_count < 1 || config->amplitude_count > KGL_WG_MAX_AMPLITUDES))
        return fail(message, size, "amplitude list needs 1 to 32 values");
    for (i = 0; i < config->amplitude_count; i++)
        if (config->amplitude_list[i] < 0.0)
            return fail(message, size, "negative amplitude");
    if (!(config->overrange_probability >= 0.0 && config->overrange_probability <= 1.0) ||
        config->overrange_fraction < 0.0)
        return fail(message, size, "bad overrange setting");

    if (config->position_x < 0.0 || config->position_x > 1.0 ||
        config->position_y < 0.0 || config->position_y > 1.0 ||
        config->corner < -1 || config->corner > 3)
        return fail(message, size, "bad crystal position");

    if (config->pair_mode != KGL_WG_PAIR_NONE) {
        if (!(config->pair_rate >= 0.0))
            return fail(message, size, "pair rate must not be negative");
        if (config->pair_time_min > config->pair_time_max ||
            fabs(config->pair_time_min) > KGL_WG_MAX_PAIR_TIME ||
            fabs(config->pair_time_max) > KGL_WG_MAX_PAIR_TIME)
            return fail(message, size, "pair time must lie within 1024 samples");
    }
    if (config->pair_mode == KGL_WG_PAIR_FIXED &&
        (config->pair_block_a < 0 || config->pair_block_a >= blocks ||
         config->pair_block_b < 0 || config->pair_block_b >= blocks ||
         config->pair_block_a == config->pair_block_b))
        return fail(message, size, "pair needs two different blocks");

    for (i = 0; i < config->burst_count; i++) {
        const struct kgl_wg_burst *burst = &config->burst[i];

        if (burst->t0 < 0.0 || burst->count < 1 || burst->first < 0 ||
            burst->first + 2 * burst->count > blocks || fabs(burst->delta) > KGL_WG_MAX_PAIR_TIME)
            return fail(message, size, "bad pair burst");
    }
    for (i = 0; i < config->pulse_count; i++) {
        const struct kgl_wg_pulse *pulse = &config->pulse[i];

        if (pulse->block < 0 || pulse->block >= blocks || pulse->t0 < 0.0 || pulse->amplitude < 0.0 ||
            !(pulse->tau_rise > 0.0 && pulse->tau_rise < config->tau_decay) ||
            pulse->x < 0.0 || pulse->x > 1.0 || pulse->y < 0.0 || pulse->y > 1.0)
            return fail(message, size, "bad placed pulse");
    }
    for (i = 0; i < config->tag_error_count; i++)
        if (config->tag_error[i].lane < 0 || config->tag_error[i].lane >= blocks)
            return fail(message, size, "tag error on a missing lane");
    for (i = 0; i < config->stuck_count; i++)
        if (config->stuck[i].lane < 0 || config->stuck[i].lane >= blocks ||
            config->stuck[i].channel < 0 || config->stuck[i].channel >= KGL_WG_CHANNELS ||
            config->stuck[i].code < 0 || config->stuck[i].code > code_max)
            return fail(message, size, "bad stuck channel");
    return 0;
}

/* Pulse shape */

/* Peak of exp(-t/decay) - exp(-t/rise), so amplitudes are peak heights */
static double peak_of(double rise, double decay)
{
    double peak_time = decay * rise / (decay - rise) * wg_log(decay / rise);

    return wg_exp(-peak_time / decay) - wg_exp(-peak_time / rise);
}

double kgl_wavegen_shape(const struct kgl_wg *generator, double t)
{
    if (t <= 0.0)
        return 0.0;
    return (wg_exp(-t / generator->config.tau_decay) - wg_exp(-t / generator->config.tau_rise)) /
           generator->peak_norm;
}

/* Storage */

static void *grow(void *array, size_t *capacity, size_t element)
{
    size_t next = *capacity ? 2 * *capacity : 64;
    void *resized = realloc(array, next * element);

    if (resized == NULL) {
        fprintf(stderr, "kgl_wavegen: out of memory\n");
        exit(1);
    }
    *capacity = next;
    return resized;
}

static void insert_pending(struct block *block, double t, long pair, int shape)
{
    size_t position;

    if (block->pending_head > COMPACT_THRESHOLD) {
        memmove(block->pending, block->pending + block->pending_head,
                (block->pending_count - block->pending_head) * sizeof(*block->pending));
        block->pending_count -= block->pending_head;
        block->pending_head = 0;
    }
    if (block->pending_count == block->pending_capacity)
        block->pending = (struct pending *)grow(block->pending, &block->pending_capacity,
                                                 sizeof(*block->pending));

    position = block->pending_count;
    while (position > block->pending_head && block->pending[position - 1].t > t) {
        block->pending[position] = block->pending[position - 1];
        position--;
    }
    block->pending[position].t = t;
    block->pending[position].pair = pair;
    block->pending[position].shape = shape;
    block->pending_count++;
}

static double draw_fraction(struct kgl_wg *generator, struct block *block)
{
    const struct kgl_wg_config *config = &generator->config;
    double fraction;

    if (config->overrange_probability > 0.0 &&
        rng_uniform(&block->attribute) < config->overrange_probability)
        return config->overrange_fraction;

    switch (config->amplitude_mode) {
    case KGL_WG_AMPLITUDE_FIXED:
        return config->amplitude_low;
    case KGL_WG_AMPLITUDE_LIST:
        fraction = config->amplitude_list[block->list_index];
        block->list_index = (block->list_index + 1) % config->amplitude_count;
        return fraction;
    default:
        return config->amplitude_low +
               (config->amplitude_high - config->amplitude_low) * rng_uniform(&block->attribute);
    }
}

static void draw_position(struct kgl_wg *generator, struct block *block, double *x, double *y)
{
    const struct kgl_wg_config *config = &generator->config;
    int corner;

    switch (config->position_mode) {
    case KGL_WG_POSITION_FIXED:
        *x = config->position_x;
        *y = config->position_y;
        break;
    case KGL_WG_POSITION_CORNER:
        corner = config->corner >= 0 ? config->corner : (int)(4.0 * rng_uniform(&block->attribute));
        *x = corner & 1;
        *y = corner >> 1;
        break;
    default:
        *x = rng_uniform(&block->attribute);
        *y = rng_uniform(&block->attribute);
        break;
    }
}

/* Two pulses on a block are never placed closer than the resolution R,
 * because the scintillator itself cannot separate them. A closer arrival
 * is delayed to R after the previous one and counted. */
static void schedule(struct kgl_wg *generator, int index, const struct pending *arrival)
{
    struct block *block = &generator->block[index];
    struct kgl_wg_truth *truth;
    struct pulse *pulse;
    const struct kgl_wg_pulse *placed = NULL;
    double earliest = block->last_t0 + generator->config.resolution[index];
    double x;
    double y;

    if (block->pulse_head > COMPACT_THRESHOLD) {
        memmove(block->pulse, block->pulse + block->pulse_head,
                (block->pulse_count - block->pulse_head) * sizeof(*block->pulse));
        block->pulse_count -= block->pulse_head;
        block->pulse_head = 0;
    }
    if (block->pulse_count == block->pulse_capacity)
        block->pulse = (struct pulse *)grow(block->pulse, &block->pulse_capacity, sizeof(*block->pulse));
    if (generator->truth_count == generator->truth_capacity)
        generator->truth = (struct kgl_wg_truth *)grow(generator->truth, &generator->truth_capacity,
                                                       sizeof(*generator->truth));

    pulse = &block->pulse[block->pulse_count++];
    truth = &generator->truth[generator->truth_count++];

    truth->block = index;
    truth->id = block->next_id++;
    truth->pair = arrival->pair;
    truth->moved = arrival->t < earliest;
    truth->t0 = truth->moved ? earliest : arrival->t;
    if (arrival->shape >= 0) {
        placed = &generator->config.pulse[arrival->shape];
        truth->amplitude = placed->amplitude * block->full_scale;
        x = placed->x;
        y = placed->y;
    } else {
        truth->amplitude = draw_fraction(generator, block) * block->full_scale;
        draw_position(generator, block, &x, &y);
    }
    truth->x = x;
    truth->y = y;
    truth->weight[0] = (1.0 - x) * (1.0 - y);
    truth->weight[1] = x * (1.0 - y);
    truth->weight[2] = (1.0 - x) * y;
    truth->weight[3] = x * y;
    if (truth->moved)
        generator->moved++;
    block->last_t0 = truth->t0;

    pulse->t0 = truth->t0;
    pulse->started = 0;
    if (placed != NULL) {
        pulse->tau_rise = placed->tau_rise;
        pulse->rise_step = wg_exp(-1.0 / placed->tau_rise);
        pulse->scale = truth->amplitude / peak_of(placed->tau_rise, generator->config.tau_decay);
    } else {
        pulse->tau_rise = generator->config.tau_rise;
        pulse->rise_step = generator->rise_step;
        pulse->scale = truth->amplitude / generator->peak_norm;
    }
    memcpy(pulse->weight, truth->weight, sizeof(pulse->weight));
}

static void next_arrival(struct kgl_wg *generator, struct block *block, int index)
{
    const struct kgl_wg_config *config = &generator->config;

    if (config->rate[index] <= 0.0) {
        block->next_arrival = INFINITY;
    } else if (config->spacing > 0.0) {
        block->periodic_index++;
        block->next_arrival = (block->periodic_index + 0.5) * config->spacing +
                              rng_uniform(&block->arrival);
    } else {
        block->next_arrival += rng_exponential(&block->arrival) * KGL_WG_SAMPLE_RATE / config->rate[index];
    }
    if (config->until[index] > 0.0 && block->next_arrival >= config->until[index])
        block->next_arrival = INFINITY;
}

static void next_pair(struct kgl_wg *generator)
{
    const struct kgl_wg_config *config = &generator->config;

    if (config->pair_mode == KGL_WG_PAIR_NONE || config->pair_rate <= 0.0)
        generator->next_pair = INFINITY;
    else
        generator->next_pair += rng_exponential(&generator->pair_rng) * KGL_WG_SAMPLE_RATE / config->pair_rate;
}

static void add_pair(struct kgl_wg *generator)
{
    const struct kgl_wg_config *config = &generator->config;
    struct rng *rng = &generator->pair_rng;
    int blocks = config->num_blocks;
    int a = config->pair_block_a;
    int b = config->pair_block_b;
    double delta;

    if (config->pair_mode == KGL_WG_PAIR_RANDOM) {
        blocks = pair_block_count(config);
        a = (int)(blocks * rng_uniform(rng));
        b = (a + 1 + (int)((blocks - 1) * rng_uniform(rng))) % blocks;
        a = pair_block_at(config, a);
        b = pair_block_at(config, b);
    }
    delta = config->pair_time_min + (config->pair_time_max - config->pair_time_min) * rng_uniform(rng);
    insert_pending(&generator->block[a], generator->next_pair, generator->next_pair_id, -1);
    insert_pending(&generator->block[b], generator->next_pair + delta, generator->next_pair_id, -1);
    generator->next_pair_id++;
}

/* A second pulse shortly after an arrival, for pile-up inside the CFT delay.
 * It has its own random stream, so other settings keep their pulses. */
static void add_follower(struct kgl_wg *generator, struct block *block, int index)
{
    const struct kgl_wg_config *config = &generator->config;
    double gap;

    if (config->follow[index] <= 0.0 || rng_uniform(&block->follow) >= config->follow[index])
        return;
    gap = config->follow_min + (config->follow_max - config->follow_min) * rng_uniform(&block->follow);
    insert_pending(block, block->next_arrival + gap, -1, -1);
}

/* Generates arrivals chunk by chunk until every pulse that can start at or
 * before the given instant has its final time. */
static void advance(struct kgl_wg *generator, double instant)
{
    int blocks = generator->config.num_blocks;
    double end;
    int i;

    while (generator->horizon - generator->margin <= instant) {
        end = generator->horizon + CHUNK_SAMPLES;

        for (i = 0; i < blocks; i++) {
            struct block *block = &generator->block[i];

            while (block->next_arrival < end) {
                insert_pending(block, block->next_arrival, -1, -1);
                add_follower(generator, block, i);
                next_arrival(generator, block, i);
            }
        }
        while (generator->next_pair < end) {
            add_pair(generator);
            next_pair(generator);
        }
        generator->horizon = end;

        for (i = 0; i < blocks; i++) {
            struct block *block = &generator->block[i];

            while (block->pending_head < block->pending_count &&
                   block->pending[block->pending_head].t < end - generator->margin) {
                schedule(generator, i, &block->pending[block->pending_head]);
                block->pending_head++;
            }
        }
    }
}

/* Pairs and pulses placed at fixed times, for example across a wrap of the time base */
static void add_placed(struct kgl_wg *generator)
{
    const struct kgl_wg_config *config = &generator->config;
    int i;
    int k;

    for (i = 0; i < config->burst_count; i++) {
        const struct kgl_wg_burst *burst = &config->burst[i];

        for (k = 0; k < burst->count; k++) {
            double t = burst->t0 + k;

            insert_pending(&generator->block[burst->first + 2 * k], t, generator->next_pair_id, -1);
            insert_pending(&generator->block[burst->first + 2 * k + 1], t + burst->delta,
                           generator->next_pair_id, -1);
            generator->next_pair_id++;
        }
    }
    for (i = 0; i < config->pulse_count; i++)
        insert_pending(&generator->block[config->pulse[i].block], config->pulse[i].t0, -1, i);
}

/* Run */

struct kgl_wg *kgl_wavegen_new(const struct kgl_wg_config *config)
{
    struct kgl_wg *generator;
    int i;
    int c;

    if (kgl_wavegen_validate(config, NULL, 0) != 0)
        return NULL;
    generator = (struct kgl_wg *)calloc(1, sizeof(*generator));
    if (generator == NULL)
        return NULL;

    generator->config = *config;
    for (i = 0; i < KGL_WG_MAX_CHANNELS; i++)
        if (generator->config.pedestal[i] < 0)
            generator->config.pedestal[i] = default_pedestal(config->sample_width, i);

    generator->peak_norm = peak_of(config->tau_rise, config->tau_decay);
    generator->decay_step = wg_exp(-1.0 / config->tau_decay);
    generator->rise_step = wg_exp(-1.0 / config->tau_rise);
    generator->cutoff = 40.0 * config->tau_decay;
    generator->code_max = (1 << config->sample_width) - 1;
    generator->margin = 1.0;
    if (config->pair_mode != KGL_WG_PAIR_NONE)
        generator->margin += fmax(fabs(config->pair_time_min), fabs(config->pair_time_max));

    /* Each block draws from its own streams, so a change to one block's
     * rate leaves every other block's waveform unchanged. */
    for (i = 0; i < config->num_blocks; i++) {
        struct block *block = &generator->block[i];
        int lowest = generator->code_max;

        rng_seed(&block->arrival, config->seed, 3 * (uint64_t)i);
        rng_seed(&block->attribute, config->seed, 3 * (uint64_t)i + 1);
        rng_seed(&block->noise, config->seed, 3 * (uint64_t)i + 2);
        block->last_t0 = -INFINITY;
        block->periodic_index = -1;
        block->drift_phase = rng_uniform(&block->attribute);
        for (c = 0; c < KGL_WG_CHANNELS; c++) {
            int full_scale = generator->code_max - generator->config.pedestal[KGL_WG_CHANNELS * i + c];

            if (full_scale < lowest)
                lowest = full_scale;
        }
        /* The amplitude fractions refer to the channel with the highest
         * pedestal, so a fraction of 1 fits every channel at every position. */
        block->full_scale = lowest;
        next_arrival(generator, block, i);
    }
    for (i = 0; i < config->num_blocks; i++)
        rng_seed(&generator->block[i].follow, config->seed, 3 * KGL_WG_MAX_BLOCKS + 1 + (uint64_t)i);
    rng_seed(&generator->pair_rng, config->seed, 3 * KGL_WG_MAX_BLOCKS);
    next_pair(generator);
    add_placed(generator);
    return generator;
}

void kgl_wavegen_free(struct kgl_wg *generator)
{
    int i;

    if (generator == NULL)
        return;
    for (i = 0; i < KGL_WG_MAX_BLOCKS; i++) {
        free(generator->block[i].pending);
        free(generator->block[i].pulse);
    }
    free(generator->truth);
    free(generator);
}

const struct kgl_wg_config *kgl_wavegen_config_of(const struct kgl_wg *generator)
{
    return &generator->config;
}

static void sample_instant(struct kgl_wg *generator)
{
    const struct kgl_wg_config *config = &generator->config;
    uint64_t instant = generator->sampled;
    double now = (double)instant;
    int *codes = generator->codes[instant & 1];
    int i;
    int c;

    advance(generator, now);

    for (i = 0; i < config->num_blocks; i++) {
        struct block *block = &generator->block[i];
        double level[KGL_WG_CHANNELS] = {0.0, 0.0, 0.0, 0.0};
        double drift = 0.0;
        size_t p;

        while (block->pulse_head < block->pulse_count &&
               now - block->pulse[block->pulse_head].t0 > generator->cutoff)
            block->pulse_head++;
        /* Both exponentials advance by one constant factor per instant,
         * which is much cheaper than evaluating them afresh. */
        for (p = block->pulse_head; p < block->pulse_count && block->pulse[p].t0 < now; p++) {
            struct pulse *pulse = &block->pulse[p];
            double value;

            if (!pulse->started) {
                pulse->decay_term = wg_exp(-(now - pulse->t0) / config->tau_decay);
                pulse->rise_term = wg_exp(-(now - pulse->t0) / pulse->tau_rise);
                pulse->started = 1;
            }
            value = pulse->scale * (pulse->decay_term - pulse->rise_term);
            pulse->decay_term *= generator->decay_step;
            pulse->rise_term *= pulse->rise_step;

            for (c = 0; c < KGL_WG_CHANNELS; c++)
                level[c] += value * pulse->weight[c];
        }

        if (config->drift_amplitude != 0.0)
            drift = config->drift_amplitude *
                    wg_sin_turns(fmod(now, config->drift_period) / config->drift_period + block->drift_phase);

        for (c = 0; c < KGL_WG_CHANNELS; c++) {
            int channel = KGL_WG_CHANNELS * i + c;
            double value = config->pedestal[channel] + drift + level[c];
            double code;

            if (config->noise_sigma[i] > 0.0)
                value += config->noise_sigma[i] * rng_gauss(&block->noise);
            code = floor(value + 0.5);
            if (code < 0.0)
                code = 0.0;
            if (code > generator->code_max)
                code = generator->code_max;
            codes[channel] = (int)code;
        }
    }

    for (i = 0; i < config->stuck_count; i++) {
        const struct kgl_wg_stuck *stuck = &config->stuck[i];

        if (instant >= stuck->instant)
            codes[KGL_WG_CHANNELS * stuck->lane + stuck->channel] = stuck->code;
    }
    generator->sampled++;
}

void kgl_wavegen_step(struct kgl_wg *generator, struct kgl_wg_lane *lanes)
{
    const struct kgl_wg_config *config = &generator->config;
    uint64_t cycle = generator->cycle;
    int lane;
    int i;

    if (cycle % KGL_WG_CHANNELS == 0)
        sample_instant(generator);

    for (lane = 0; lane < config->num_blocks; lane++) {
        struct kgl_wg_lane *out = &lanes[lane];
        uint64_t skew = (uint64_t)config->skew[lane];

        if (cycle < skew) {
            out->valid = 0;
            out->tag = 0;
            out->sample = 0;
        } else {
            uint64_t slot = cycle - skew;
            uint64_t instant = slot / KGL_WG_CHANNELS;
            int channel = (int)(slot % KGL_WG_CHANNELS);

            out->valid = 1;
            out->tag = channel;
            out->sample = generator->codes[instant & 1][KGL_WG_CHANNELS * lane + channel];
        }
    }

    for (i = 0; i < config->tag_error_count; i++) {
        const struct kgl_wg_tag_error *error = &config->tag_error[i];

        if (error->cycle != cycle)
            continue;
        if (error->kind == KGL_WG_DROP_VALID)
            lanes[error->lane].valid = 0;
        else
            lanes[error->lane].tag = (lanes[error->lane].tag + 1) % KGL_WG_CHANNELS;
    }
    generator->cycle++;
}

uint64_t kgl_wavegen_cycle(const struct kgl_wg *generator)
{
    return generator->cycle;
}

/* only the last two sampled instants are kept */
int kgl_wavegen_codes(const struct kgl_wg *generator, uint64_t instant, int *codes)
{
    int count = generator->config.num_blocks * KGL_WG_CHANNELS;

    if (instant >= generator->sampled || instant + 2 < generator->sampled)
        return -1;
    memcpy(codes, generator->codes[instant & 1], (size_t)count * sizeof(*codes));
    return 0;
}

size_t kgl_wavegen_truth_count(const struct kgl_wg *generator)
{
    return generator->truth_count;
}

const struct kgl_wg_truth *kgl_wavegen_truth_at(const struct kgl_wg *generator, size_t index)
{
    return index < generator->truth_count ? &generator->truth[index] : NULL;
}

uint64_t kgl_wavegen_moved_count(const struct kgl_wg *generator)
{
    return generator->moved;
}
