/* Command-line front end and self-check of the waveform generator */
#include "kgl_wavegen.h"

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define MAX_OPTIONS 64

static void usage(void)
{
    fprintf(stderr,
            "usage: kgl_wavegen [-p preset] [-s seed] [-n instants] [-o dir] [-l] [-D key=value]...\n"
            "       kgl_wavegen -c    run the self-check\n"
            "       kgl_wavegen -L    list the presets\n");
}

static struct kgl_wg *build(const char *preset, const char *const *option, int count)
{
    struct kgl_wg_config config;
    struct kgl_wg *generator;
    char message[128];
    int i;

    if (preset == NULL)
        kgl_wavegen_defaults(&config);
    else if (kgl_wavegen_preset(&config, preset) != 0) {
        fprintf(stderr, "kgl_wavegen: unknown preset %s\n", preset);
        return NULL;
    }
    for (i = 0; i < count; i++) {
        if (kgl_wavegen_option(&config, option[i]) != 0) {
            fprintf(stderr, "kgl_wavegen: bad option %s\n", option[i]);
            return NULL;
        }
    }
    if (kgl_wavegen_validate(&config, message, sizeof(message)) != 0) {
        fprintf(stderr, "kgl_wavegen: %s\n", message);
        return NULL;
    }
    generator = kgl_wavegen_new(&config);
    if (generator == NULL)
        fprintf(stderr, "kgl_wavegen: cannot create the run\n");
    return generator;
}

static FILE *open_output(const char *dir, const char *name, const char *suffix)
{
    char path[1024];
    FILE *file;

    snprintf(path, sizeof(path), "%s/%s.%s", dir, name, suffix);
    file = fopen(path, "w");
    if (file == NULL)
        perror(path);
    return file;
}

/* Run to text files */

static int write_run(const char *preset, const char *const *option, int option_count,
                     long instants, const char *dir, int with_lanes)
{
    struct kgl_wg *generator = build(preset, option, option_count);
    const struct kgl_wg_config *config;
    struct kgl_wg_lane lane[KGL_WG_MAX_BLOCKS];
    int codes[KGL_WG_MAX_CHANNELS];
    char name[256];
    FILE *codes_file;
    FILE *truth_file;
    FILE *lanes_file = NULL;
    int channels;
    long n;
    size_t i;
    int c;
    int status = 0;

    if (generator == NULL)
        return 2;
    config = kgl_wavegen_config_of(generator);
    channels = KGL_WG_CHANNELS * config->num_blocks;
    snprintf(name, sizeof(name), "%s-s%llu", preset != NULL ? preset : "default",
             (unsigned long long)config->seed);

    codes_file = open_output(dir, name, "codes");
    truth_file = open_output(dir, name, "truth");
    if (with_lanes)
        lanes_file = open_output(dir, name, "lanes");
    if (codes_file == NULL || truth_file == NULL || (with_lanes && lanes_file == NULL)) {
        kgl_wavegen_free(generator);
        return 2;
    }

    /* codes */
    fprintf(codes_file, "# kgl_wavegen preset=%s seed=%llu blocks=%d width=%d instants=%ld\n",
            preset != NULL ? preset : "default", (unsigned long long)config->seed,
            config->num_blocks, config->sample_width, instants);
    fprintf(codes_file, "# pedestal");
    for (c = 0; c < channels; c++)
        fprintf(codes_file, " %d", config->pedestal[c]);
    fprintf(codes_file, "\n");

    for (n = 0; n < instants; n++) {
        for (c = 0; c < KGL_WG_CHANNELS; c++) {
            int lane_index;

            kgl_wavegen_step(generator, lane);
            if (lanes_file == NULL)
                continue;
            fprintf(lanes_file, "%ld", KGL_WG_CHANNELS * n + c);
            for (lane_index = 0; lane_index < config->num_blocks; lane_index++)
                fprintf(lanes_file, " %05x",
                        (lane[lane_index].valid << 18) | (lane[lane_index].tag << 16) |
                            lane[lane_index].sample);
            fprintf(lanes_file, "\n");
        }
        kgl_wavegen_codes(generator, (uint64_t)n, codes);
        fprintf(codes_file, "%ld", n);
        for (c = 0; c < channels; c++)
            fprintf(codes_file, " %d", codes[c]);
        fprintf(codes_file, "\n");
    }

    /* truth */
    fprintf(truth_file, "# block id t0 amplitude x y w0 w1 w2 w3 pair moved\n");
    for (i = 0; i < kgl_wavegen_truth_count(generator); i++) {
        const struct kgl_wg_truth *truth = kgl_wavegen_truth_at(generator, i);

        if (truth->t0 >= (double)instants)
            continue;
        fprintf(truth_file, "%d %ld %.9f %.6f %.6f %.6f %.6f %.6f %.6f %.6f %ld %d\n",
                truth->block, truth->id, truth->t0, truth->amplitude, truth->x, truth->y,
                truth->weight[0], truth->weight[1], truth->weight[2], truth->weight[3],
                truth->pair, truth->moved);
    }

    if (fclose(codes_file) != 0 || fclose(truth_file) != 0 ||
        (lanes_file != NULL && fclose(lanes_file) != 0))
        status = 2;
    printf("%s/%s: %ld instants, %lu pulses, %llu moved to the pulse-pair resolution\n", dir, name,
           instants, (unsigned long)kgl_wavegen_truth_count(generator),
           (unsigned long long)kgl_wavegen_moved_count(generator));
    kgl_wavegen_free(generator);
    return status;
}

/* Self-check */

static int failures;

static void report(const char *name, double value, const char *limit, int pass)
{
    printf("%-44s %14.4f  %-22s %s\n", name, value, limit, pass ? "pass" : "FAIL");
    if (!pass)
        failures++;
}

static void run_instants(struct kgl_wg *generator, long instants)
{
    struct kgl_wg_lane lane[KGL_WG_MAX_BLOCKS];
    long cycle;

    for (cycle = 0; cycle < KGL_WG_CHANNELS * instants; cycle++)
        kgl_wavegen_step(generator, lane);
}

static void check_rate(void)
{
    const char *option[] = {"sigma=0"};
    const char *flood_option[] = {"sigma=0", "blocks=4"};
    long instants = 10000000;
    struct kgl_wg *generator = build("poisson_8m", option, 1);
    struct kgl_wg *flood;
    long count[KGL_WG_MAX_BLOCKS] = {0};
    double expected;
    double worst = 0.0;
    long total = 0;
    size_t i;
    int b;

    if (generator == NULL) {
        report("rate: run created", 0.0, "", 0);
        return;
    }
    run_instants(generator, instants);
    for (i = 0; i < kgl_wavegen_truth_count(generator); i++) {
        const struct kgl_wg_truth *truth = kgl_wavegen_truth_at(generator, i);

        if (truth->t0 >= 0.0 && truth->t0 < instants)
            count[truth->block]++;
    }
    expected = 500e3 * instants / KGL_WG_SAMPLE_RATE;
    for (b = 0; b < 16; b++) {
        double error = fabs(count[b] / expected - 1.0) * 100.0;

        total += count[b];
        if (error > worst)
            worst = error;
    }
    report("rate: 16 x 500 k/s, total error (%)", fabs(total / (16.0 * expected) - 1.0) * 100.0,
           "<= 2", fabs(total / (16.0 * expected) - 1.0) <= 0.02);
    report("rate: 16 x 500 k/s, worst block error (%)", worst, "<= 2", worst <= 2.0);
    kgl_wavegen_free(generator);

    /* A block at 20 M/s keeps its rate although most arrivals move. */
    instants = 1000000;
    flood = build("flood", flood_option, 2);
    if (flood == NULL) {
        report("rate: flood run created", 0.0, "", 0);
        return;
    }
    run_instants(flood, instants);
    total = 0;
    for (i = 0; i < kgl_wavegen_truth_count(flood); i++) {
        const struct kgl_wg_truth *truth = kgl_wavegen_truth_at(flood, i);

        if (truth->block == 0 && truth->t0 >= 0.0 && truth->t0 < instants)
            total++;
    }
    expected = 20e6 * instants / KGL_WG_SAMPLE_RATE;
    report("rate: 20 M/s block error (%)", fabs(total / expected - 1.0) * 100.0, "<= 2",
           fabs(total / expected - 1.0) <= 0.02);
    kgl_wavegen_free(flood);
}

static int compare_time(const void *a, const void *b)
{
    double x = *(const double *)a;
    double y = *(const double *)b;

    return (x > y) - (x < y);
}

static void check_resolution(const char *preset, const char *const *option, int count)
{
    struct kgl_wg *generator = build(preset, option, count);
    const struct kgl_wg_config *config;
    double *times;
    double closest = INFINITY;
    long violations = 0;
    long moved = 0;
    char name[64];
    size_t total;
    size_t i;
    size_t n;
    int b;

    if (generator == NULL) {
        report("resolution: run created", 0.0, "", 0);
        return;
    }
    run_instants(generator, 500000);
    config = kgl_wavegen_config_of(generator);
    total = kgl_wavegen_truth_count(generator);
    times = (double *)malloc((total + 1) * sizeof(*times));
    if (times == NULL)
        exit(2);

    for (b = 0; b < config->num_blocks; b++) {
        n = 0;
        for (i = 0; i < total; i++) {
            const struct kgl_wg_truth *truth = kgl_wavegen_truth_at(generator, i);

            if (truth->block != b)
                continue;
            times[n++] = truth->t0;
            moved += truth->moved;
        }
        qsort(times, n, sizeof(*times), compare_time);
        for (i = 1; i < n; i++) {
            double gap = times[i] - times[i - 1];

            violations += gap < config->resolution[b] - 1e-9;
            if (gap < closest)
                closest = gap;
        }
    }

    snprintf(name, sizeof(name), "resolution: %s closest pair (samples)", preset);
    report(name, closest, "-", 1);
    snprintf(name, sizeof(name), "resolution: %s pairs closer than R", preset);
    report(name, (double)violations, "0", violations == 0);
    snprintf(name, sizeof(name), "resolution: %s pulses moved", preset);
    report(name, (double)moved, "> 0, as counted",
           moved > 0 && (uint64_t)moved == kgl_wavegen_moved_count(generator));
    free(times);
    kgl_wavegen_free(generator);
}

static void check_clamping(void)
{
    const char *option[] = {"pedestal=3", "sigma=6", "blocks=4", "width=12"};
    struct kgl_wg *generator = build("overrange", option, 4);
    struct kgl_wg_lane lane[KGL_WG_MAX_BLOCKS];
    long low = 0;
    long high = 0;
    long outside = 0;
    long cycle;
    int b;

    if (generator == NULL) {
        report("clamping: run created", 0.0, "", 0);
        return;
    }
    for (cycle = 0; cycle < 400000; cycle++) {
        kgl_wavegen_step(generator, lane);
        for (b = 0; b < 4; b++) {
            if (lane[b].sample < 0 || lane[b].sample > 4095)
                outside++;
            low += lane[b].sample == 0;
            high += lane[b].sample == 4095;
        }
    }
    report("clamping: codes outside [0, 4095]", (double)outside, "0", outside == 0);
    report("clamping: codes at 0", (double)low, "> 0", low > 0);
    report("clamping: codes at 4095", (double)high, "> 0", high > 0);
    kgl_wavegen_free(generator);
}

/* The codes are recomputed from the ground truth with the C library's
 * exp, so a wrong weight, time or amplitude in either shows up. A value
 * within 1e-6 of a rounding boundary is skipped. */
static void check_waveform(void)
{
    const char *option[] = {"sigma=0", "blocks=4", "rate=3e6", "overrange=0.1:1.3"};
    struct kgl_wg *generator = build(NULL, option, 4);
    const struct kgl_wg_config *config;
    long instants = 100000;
    long mismatch = 0;
    long skipped = 0;
    int *codes;
    double *ideal;
    double rise;
    double decay;
    double peak;
    double norm;
    size_t i;
    long n;
    int c;

    if (generator == NULL) {
        report("waveform: run created", 0.0, "", 0);
        return;
    }
    config = kgl_wavegen_config_of(generator);
    codes = (int *)malloc((size_t)instants * 16 * sizeof(*codes));
    ideal = (double *)malloc((size_t)instants * 16 * sizeof(*ideal));
    if (codes == NULL || ideal == NULL)
        exit(2);

    for (n = 0; n < instants; n++) {
        run_instants(generator, 1);
        kgl_wavegen_codes(generator, (uint64_t)n, codes + 16 * n);
        for (c = 0; c < 16; c++)
            ideal[16 * n + c] = config->pedestal[c];
    }

    rise = config->tau_rise;
    decay = config->tau_decay;
    peak = log(decay / rise) * decay * rise / (decay - rise);
    norm = exp(-peak / decay) - exp(-peak / rise);
    for (i = 0; i < kgl_wavegen_truth_count(generator); i++) {
        const struct kgl_wg_truth *truth = kgl_wavegen_truth_at(generator, i);

        for (n = (long)ceil(truth->t0); n < instants && n < truth->t0 + 200.0; n++) {
            double t = n - truth->t0;
            double value = truth->amplitude * (exp(-t / decay) - exp(-t / rise)) / norm;

            if (t <= 0.0)
                continue;
            for (c = 0; c < KGL_WG_CHANNELS; c++)
                ideal[16 * n + 4 * truth->block + c] += value * truth->weight[c];
        }
    }

    for (n = 0; n < 16 * instants; n++) {
        double expected = floor(ideal[n] + 0.5);

        if (fabs(ideal[n] - floor(ideal[n]) - 0.5) < 1e-6) {
            skipped++;
            continue;
        }
        expected = fmin(fmax(expected, 0.0), (double)((1 << config->sample_width) - 1));
        mismatch += codes[n] != (int)expected;
    }
    report("waveform: codes off the truth", (double)mismatch, "0", mismatch == 0 && skipped < 100);
    free(codes);
    free(ideal);
    kgl_wavegen_free(generator);
}

static uint64_t hash_block(uint64_t hash, const int *codes, int block)
{
    int c;

    for (c = 0; c < KGL_WG_CHANNELS; c++)
        hash = (hash ^ (uint64_t)codes[KGL_WG_CHANNELS * block + c]) * 0x100000001B3ULL;
    return hash;
}

/* same seed gives the same run, and the flood preset differs from
 * poisson_8m on block 0 only */
static void check_reproducible(void)
{
    struct kgl_wg *first = build("poisson_8m", NULL, 0);
    struct kgl_wg *second = build("poisson_8m", NULL, 0);
    struct kgl_wg *flooded = build("flood", NULL, 0);
    uint64_t hash[3][2];
    int codes[KGL_WG_MAX_CHANNELS];
    long n;
    int b;
    int k;

    if (first == NULL || second == NULL || flooded == NULL) {
        report("reproducible: runs created", 0.0, "", 0);
        return;
    }
    for (k = 0; k < 3; k++) {
        hash[k][0] = 0xCBF29CE484222325ULL;
        hash[k][1] = 0xCBF29CE484222325ULL;
    }
    for (n = 0; n < 200000; n++) {
        struct kgl_wg *run[3];

        run[0] = first;
        run[1] = second;
        run[2] = flooded;
        for (k = 0; k < 3; k++) {
            run_instants(run[k], 1);
            kgl_wavegen_codes(run[k], (uint64_t)n, codes);
            hash[k][0] = hash_block(hash[k][0], codes, 0);
            for (b = 1; b < 16; b++)
                hash[k][1] = hash_block(hash[k][1], codes, b);
        }
    }
    report("reproducible: same seed, codes differ", (double)(hash[0][0] != hash[1][0] || hash[0][1] != hash[1][1]),
           "0", hash[0][0] == hash[1][0] && hash[0][1] == hash[1][1]);
    report("isolation: blocks 1-15 differ under flood", (double)(hash[0][1] != hash[2][1]), "0",
           hash[0][1] == hash[2][1]);
    report("isolation: flooded block changed", (double)(hash[0][0] != hash[2][0]), "1",
           hash[0][0] != hash[2][0]);
    kgl_wavegen_free(first);
    kgl_wavegen_free(second);
    kgl_wavegen_free(flooded);
}

/* lane rotation, skew, tag errors and a stuck channel */
static void check_lanes(void)
{
    const char *option[] = {"blocks=4", "skew.1=3", "skew.2=1", "tag_error=2:101:drop",
                            "tag_error=3:102:tag", "stuck=0:2:50:1234"};
    struct kgl_wg *generator = build("poisson_8m", option, 6);
    struct kgl_wg_lane lane[KGL_WG_MAX_BLOCKS];
    int codes[2][KGL_WG_MAX_CHANNELS];
    long errors = 0;
    long cycle;
    int b;

    if (generator == NULL) {
        report("lanes: run created", 0.0, "", 0);
        return;
    }
    for (cycle = 0; cycle < 4000; cycle++) {
        kgl_wavegen_step(generator, lane);
        if (cycle % 4 == 0 && cycle >= 4)
            kgl_wavegen_codes(generator, (uint64_t)(cycle / 4 - 1), codes[(cycle / 4 - 1) & 1]);
        if (cycle % 4 == 0)
            kgl_wavegen_codes(generator, (uint64_t)(cycle / 4), codes[(cycle / 4) & 1]);

        for (b = 0; b < 4; b++) {
            const int skew[4] = {0, 3, 1, 0};
            long slot = cycle - skew[b];
            int valid = slot >= 0 && !(b == 2 && cycle == 101);
            int tag = slot >= 0 ? (int)(slot % 4) : 0;
            int sample = slot >= 0 ? codes[(slot / 4) & 1][4 * b + tag] : 0;

            if (b == 3 && cycle == 102)
                tag = (tag + 1) % 4;
            if (b == 0 && slot >= 0 && slot / 4 >= 50 && slot % 4 == 2 && sample != 1234)
                errors++;
            if (lane[b].valid != valid || lane[b].tag != tag || (slot >= 0 && lane[b].sample != sample))
                errors++;
        }
    }
    report("lanes: cycles off the rotation rule", (double)errors, "0", errors == 0);
    kgl_wavegen_free(generator);
}

/* random pairs kept to a block mask, and a follow-up pulse after every arrival of block 3 */
static void check_pair_mask_and_follow(void)
{
    const char *option[] = {"blocks=8", "sigma=0", "pair_blocks=0xF6", "pair_rate=2e6",
                            "rate=100e3", "follow.3=1", "follow_gap=3:6", "resolution.3=2"};
    struct kgl_wg *generator = build("b2b_pairs", option, 8);
    long outside = 0;
    long pulses = 0;
    long in_gap = 0;
    double last = -INFINITY;
    size_t total;
    size_t i;

    if (generator == NULL) {
        report("pair mask: run created", 0.0, "", 0);
        return;
    }
    run_instants(generator, 200000);
    total = kgl_wavegen_truth_count(generator);
    for (i = 0; i < total; i++) {
        const struct kgl_wg_truth *truth = kgl_wavegen_truth_at(generator, i);

        if (truth->pair >= 0 && !((0xF6u >> truth->block) & 1u))
            outside++;
        if (truth->block == 3) {
            pulses++;
            if (truth->t0 - last >= 3.0 && truth->t0 - last <= 6.0)
                in_gap++;
            last = truth->t0;
        }
    }
    report("pair mask: paired pulses outside the mask", (double)outside, "0", outside == 0);
    report("follow: share of followers in the gap", pulses ? 2.0 * in_gap / pulses : 0.0,
           ">= 0.95", pulses > 0 && 2.0 * in_gap >= 0.95 * pulses);
    kgl_wavegen_free(generator);
}

/* three pairs placed by a burst, and none of them on other blocks */
static void check_burst(void)
{
    const char *option[] = {"blocks=8", "sigma=0", "rate=0", "pair_burst=1000:3:1.5:2"};
    struct kgl_wg *generator = build("poisson_8m", option, 4);
    long placed = 0;
    long stray = 0;
    size_t i;

    if (generator == NULL) {
        report("burst: run created", 0.0, "", 0);
        return;
    }
    run_instants(generator, 2000);
    for (i = 0; i < kgl_wavegen_truth_count(generator); i++) {
        const struct kgl_wg_truth *truth = kgl_wavegen_truth_at(generator, i);
        int k = (truth->block - 2) / 2;
        double expected = 1000.0 + k + ((truth->block - 2) % 2 ? 1.5 : 0.0);

        if (truth->block >= 2 && truth->block < 8 && fabs(truth->t0 - expected) < 1e-9)
            placed++;
        else
            stray++;
    }
    report("burst: pulses at their times", (double)placed, "6", placed == 6);
    report("burst: other pulses", (double)stray, "0", stray == 0);
    kgl_wavegen_free(generator);
}

/* a placed pulse on channel 1 of block 3, with its own rise time and height */
static void check_placed(void)
{
    const char *option[] = {"blocks=4", "sigma=0", "rate=0", "pulse=3:500.25:0.5:2.0:1:0"};
    struct kgl_wg *generator = build("poisson_8m", option, 4);
    const struct kgl_wg_truth *truth;
    int codes[KGL_WG_MAX_CHANNELS];
    double peak_time = 4.5 * 2.0 / 2.5 * log(4.5 / 2.0);
    double peak = exp(-peak_time / 4.5) - exp(-peak_time / 2.0);
    double worst = 0.0;
    long instant;

    if (generator == NULL) {
        report("placed: run created", 0.0, "", 0);
        return;
    }
    for (instant = 0; instant < 520; instant++) {
        double t = (double)instant - 500.25;
        double expected = 0.0;

        run_instants(generator, 1);
        if (t > 0.0)
            expected = (exp(-t / 4.5) - exp(-t / 2.0)) / peak;
        kgl_wavegen_codes(generator, (uint64_t)instant, codes);
        truth = kgl_wavegen_truth_at(generator, 0);
        if (truth != NULL)
            expected *= truth->amplitude;
        if (fabs(codes[13] - kgl_wavegen_config_of(generator)->pedestal[13] - expected) > worst)
            worst = fabs(codes[13] - kgl_wavegen_config_of(generator)->pedestal[13] - expected);
    }
    truth = kgl_wavegen_truth_at(generator, 0);
    report("placed: pulses", (double)kgl_wavegen_truth_count(generator), "1",
           kgl_wavegen_truth_count(generator) == 1 && truth->block == 3 && truth->t0 == 500.25);
    report("placed: largest code error (codes)", worst, "<= 0.5", worst <= 0.5 + 1e-9);
    kgl_wavegen_free(generator);
}

static int self_check(void)
{
    const char *pileup_option[] = {"blocks=4"};
    const char *pair_option[] = {"blocks=4", "pair=fixed:0:2", "pair_rate=5e6", "pair_time=-3:3",
                                 "rate=2e6"};

    printf("%-44s %14s  %-22s %s\n", "check", "value", "limit", "result");
    check_rate();
    check_resolution("pileup_cft", pileup_option, 1);
    check_resolution("flood", pileup_option, 1);
    check_resolution("b2b_pairs", pair_option, 5);
    check_clamping();
    check_waveform();
    check_reproducible();
    check_lanes();
    check_pair_mask_and_follow();
    check_burst();
    check_placed();
    printf("%d failed\n", failures);
    return failures != 0;
}

int main(int argc, char **argv)
{
    const char *option[MAX_OPTIONS] = {NULL};
    const char *preset = NULL;
    const char *dir = ".";
    long instants = 100000;
    int option_count = 0;
    int with_lanes = 0;
    char seed[64];
    int i;

    for (i = 1; i < argc; i++) {
        const char *arg = argv[i];
        const char *value = i + 1 < argc ? argv[i + 1] : NULL;

        if (strcmp(arg, "-c") == 0)
            return self_check();
        if (strcmp(arg, "-L") == 0) {
            int k;

            for (k = 0; kgl_wavegen_preset_name(k) != NULL; k++)
                printf("%s\n", kgl_wavegen_preset_name(k));
            return 0;
        }
        if (strcmp(arg, "-l") == 0) {
            with_lanes = 1;
            continue;
        }
        if (value == NULL || option_count == MAX_OPTIONS - 1) {
            usage();
            return 2;
        }
        i++;
        if (strcmp(arg, "-p") == 0)
            preset = value;
        else if (strcmp(arg, "-o") == 0)
            dir = value;
        else if (strcmp(arg, "-n") == 0)
            instants = strtol(value, NULL, 0);
        else if (strcmp(arg, "-D") == 0)
            option[option_count++] = value;
        else if (strcmp(arg, "-s") == 0) {
            snprintf(seed, sizeof(seed), "seed=%s", value);
            option[option_count++] = seed;
        } else {
            usage();
            return 2;
        }
    }
    if (instants <= 0) {
        usage();
        return 2;
    }
    return write_run(preset, option, option_count, instants, dir, with_lanes);
}
