/* Self-test of the reference model on hand-computed cases */
#include "kgl_model.h"
#include "kgl_regs.h"

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

static int failures;
static int checks;

#define CHECK_EQ(actual, expected)                                                              \
    check_equal((long long)(actual), (long long)(expected), #actual, __FILE__, __LINE__)

static void check_equal(long long actual, long long expected, const char *text, const char *file,
                        int line)
{
    checks++;
    if (actual == expected)
        return;
    failures++;
    fprintf(stderr, "%s:%d: %s is %lld, expected %lld\n", file, line, text, actual, expected);
}

static struct kgl_model *fresh(int num_blocks, int sample_width, int merge_depth)
{
    struct kgl_model *model = kgl_model_new(num_blocks, sample_width, merge_depth);

    if (model == NULL) {
        fprintf(stderr, "no model\n");
        exit(1);
    }
    return model;
}

static void run_cycles(struct kgl_model *model, long cycles)
{
    long cycle;

    for (cycle = 0; cycle < cycles; cycle++)
        kgl_model_cycle(model, 0);
}

/* One locked instant of block 0 with the given raw codes */
static void feed_instant(struct kgl_model *model, const int raw[4])
{
    int tag;

    for (tag = 0; tag < 4; tag++) {
        kgl_model_lane(model, 0, 1, tag, raw[tag]);
        kgl_model_cycle(model, 0);
    }
}

static void enable_now(struct kgl_model *model, int block)
{
    kgl_model_shadow(model, block)->enable = 1;
    kgl_model_apply_now(model, block);
}

/* Channel chain */

static void test_mwd_single(void)
{
    struct kgl_model *model = fresh(1, 14, 128);
    struct kgl_model_block_config *config = kgl_model_shadow(model, 0);
    static const int32_t y[5] = {0, 100, 113, 25, 25};
    static const int64_t trapezoid[5] = {0, 100, 213, 138, 50};
    static const int64_t cft[5] = {0, -12800, 11136, 25728, 3200};
    int n;
    int c;

    config->m1 = 2;
    config->trap_length = 2;
    config->cft_delay = 1;
    config->cft_fraction = 128;
    config->arrival_threshold = 0xFFFFF;
    for (c = 0; c < 4; c++) {
        config->channel[c].pedestal = 1000;
        config->channel[c].inv_tau1 = 8192;
    }
    enable_now(model, 0);

    for (n = 0; n < 5; n++) {
        int raw[4] = {n == 0 ? 1000 : 1100, 1000, 1000, 1000};
        const struct kgl_channel_state *channel = &model->block[0].channel[0];

        feed_instant(model, raw);
        CHECK_EQ(channel->y[n], y[n]);
        CHECK_EQ(channel->trapezoid, trapezoid[n]);
        CHECK_EQ(channel->cft, cft[n]);
    }
    CHECK_EQ(kgl_model_cft_fraction(11136, -12800), 29);
    kgl_model_free(model);
}

static void test_mwd_double(void)
{
    struct kgl_model *model = fresh(1, 14, 128);
    struct kgl_model_block_config *config = kgl_model_shadow(model, 0);
    static const int32_t y[5] = {0, 100, 138, -22, -53};
    int n;

    config->double_mwd = 1;
    config->m1 = 2;
    config->m2 = 2;
    config->arrival_threshold = 0xFFFFF;
    config->channel[0].pedestal = 1000;
    config->channel[0].inv_tau1 = 8192;
    config->channel[0].inv_tau2 = 16384;
    enable_now(model, 0);

    for (n = 0; n < 5; n++) {
        int raw[4] = {n == 0 ? 1000 : 1100, 1000, 1000, 1000};

        feed_instant(model, raw);
        CHECK_EQ(model->block[0].channel[0].y[n], y[n]);
    }
    kgl_model_free(model);
}

static void test_saturation(void)
{
    struct kgl_model *model = fresh(1, 12, 128);
    struct kgl_model_block_config *config = kgl_model_shadow(model, 0);
    static const int32_t y1[3] = {16000, 32000, 32767};
    int n;

    config->m1 = 32;
    config->arrival_threshold = 0xFFFFF;
    config->channel[0].pedestal = 0;
    config->channel[0].gain = 65535;
    config->channel[0].inv_tau1 = 65535;
    enable_now(model, 0);

    for (n = 0; n < 3; n++) {
        int raw[4] = {4000, 100, 100, 100};

        feed_instant(model, raw);
        CHECK_EQ(model->block[0].channel[0].x[n], 16000);
        CHECK_EQ(model->block[0].channel[0].y1[n], y1[n]);
    }
    kgl_model_free(model);
}

/* Six-step division against the exact floor over many pairs */
static void test_cft_division(void)
{
    uint64_t state = 12345;
    int index;
    int wrong = 0;

    for (index = 0; index < 200000; index++) {
        int64_t current;
        int64_t previous;

        state = state * 6364136223846793005ull + 1442695040888963407ull;
        current = (int64_t)((state >> 20) % (1u << 22));
        previous = -1 - (int64_t)((state >> 44) % (1u << 19));
        if (kgl_model_cft_fraction(current, previous) != (int)(64 * current / (current - previous)))
            wrong++;
    }
    CHECK_EQ(wrong, 0);
    CHECK_EQ(kgl_model_cft_fraction(0, -1), 0);
    CHECK_EQ(kgl_model_cft_fraction(154000, -102000), 38);
    CHECK_EQ(kgl_model_cft_fraction(999999, -1), 63);
    CHECK_EQ(kgl_model_cft_fraction(1, -1), 32);
    CHECK_EQ(kgl_model_cft_fraction(100, -300), 16);
    CHECK_EQ(kgl_model_cft_fraction(3, -61), 3);
}

/* Block builder */

static void test_reciprocal(void)
{
    int leading;
    int index;
    int wrong = 0;

    CHECK_EQ(kgl_model_seed(0), 65281);
    CHECK_EQ(kgl_model_seed(127), 32832);
    CHECK_EQ(kgl_model_seed(122), 33487);
    for (index = 0; index < 128; index++) {
        double exact = floor(2147483648.0 / (32768.0 + 256.0 * index + 128.0) + 0.5);

        if (kgl_model_seed(index) != (uint32_t)exact)
            wrong++;
    }
    CHECK_EQ(wrong, 0);

    CHECK_EQ(kgl_model_reciprocal(32768, &leading), 65535);
    CHECK_EQ(leading, 15);
    CHECK_EQ(kgl_model_reciprocal(1, &leading), 65535);
    CHECK_EQ(leading, 0);
    CHECK_EQ(kgl_model_reciprocal(65535, &leading), 32768);
    CHECK_EQ(kgl_model_reciprocal(1000, &leading), 33553);
    CHECK_EQ(leading, 9);
    CHECK_EQ(kgl_model_reciprocal(100000, &leading), 42949);
    CHECK_EQ(leading, 16);
    CHECK_EQ(kgl_model_reciprocal(600, NULL), 55923);
    CHECK_EQ(kgl_model_reciprocal(800, NULL), 41942);

    CHECK_EQ(kgl_model_position(-1000, 1000), 0);
    CHECK_EQ(kgl_model_position(400, 1000), 44);
    CHECK_EQ(kgl_model_position(200, 1000), 38);
    CHECK_EQ(kgl_model_position(600, 600), 63);
    CHECK_EQ(kgl_model_position(-800, 800), 0);
    CHECK_EQ(kgl_model_position(0, 1000), 32);
}

static void test_builder(void)
{
    struct kgl_model *model = fresh(2, 14, 128);
    struct kgl_model_hit hit;
    struct kgl_model_single single;

    memset(&hit, 0, sizeof hit);
    hit.time = 1000;
    hit.energy[0] = 100;
    hit.energy[1] = 300;
    hit.energy[2] = 200;
    hit.energy[3] = 400;

    /* bypass: crystal from the raw position, gain 1.0 */
    kgl_model_shadow(model, 0)->bypass = 1;
    kgl_model_apply_now(model, 0);
    CHECK_EQ(kgl_model_build(model, 0, &hit, &single), 1);
    CHECK_EQ(single.x, 44);
    CHECK_EQ(single.y, 38);
    CHECK_EQ(single.crystal, 16 * 9 + 11);
    CHECK_EQ(single.energy, 1000);
    CHECK_EQ(single.time, 1000);

    model->global.energy_shift = 2;
    CHECK_EQ(kgl_model_build(model, 0, &hit, &single), 1);
    CHECK_EQ(single.energy, 250);
    model->global.energy_shift = 0;

    /* tables, fine and coarse offsets */
    kgl_model_table_write(model, KGL_TABLE_POSITION_ID, 1, 64 * 38 + 44, 77);
    kgl_model_table_write(model, KGL_TABLE_CALIBRATION_ID, 1, 77, (1u << 24) | (0xFDu << 16) | 20000u);
    model->global.coarse_offset[1] = 0x3C0;
    CHECK_EQ(kgl_model_build(model, 1, &hit, &single), 1);
    CHECK_EQ(single.crystal, 77);
    CHECK_EQ(single.energy, 1221);
    CHECK_EQ(single.time, 1000 - 64 - 3);

    /* disabled crystal and invalid energy */
    kgl_model_table_write(model, KGL_TABLE_CALIBRATION_ID, 1, 77, 20000u);
    CHECK_EQ(kgl_model_build(model, 1, &hit, &single), 0);
    CHECK_EQ(kgl_model_counter(model, 1, KGL_COUNT_DISABLED_CRYSTAL), 1);
    hit.energy[3] = -600;
    CHECK_EQ(kgl_model_build(model, 1, &hit, &single), 0);
    CHECK_EQ(kgl_model_counter(model, 1, KGL_COUNT_INVALID_ENERGY), 1);

    /* the energy saturates at 16 bits */
    hit.energy[0] = 70000;
    hit.energy[3] = 0;
    CHECK_EQ(kgl_model_build(model, 0, &hit, &single), 1);
    CHECK_EQ(single.energy, 65535);
    kgl_model_free(model);
}

/* Back end with injected singles */

static struct kgl_model_single make_single(int block, uint64_t time, unsigned energy)
{
    struct kgl_model_single single;

    memset(&single, 0, sizeof single);
    single.block = block;
    single.time = time & KGL_MODEL_TIME_MASK;
    single.crystal = 10 + block;
    single.energy = energy;
    return single;
}

static void inject(struct kgl_model *model, int block, uint64_t time, unsigned energy)
{
    struct kgl_model_single single = make_single(block, time, energy);

    kgl_model_inject_single(model, &single);
}

static void expect_coinc(struct kgl_model *model, int delayed, int block_a, int block_b,
                         uint64_t time_a, int difference)
{
    const struct kgl_model_coinc *coinc = kgl_model_coinc_peek(model, delayed);

    checks++;
    if (coinc == NULL) {
        failures++;
        fprintf(stderr, "missing %s record %d-%d\n", delayed ? "delayed" : "prompt", block_a,
                block_b);
        return;
    }
    CHECK_EQ(coinc->a.block, block_a);
    CHECK_EQ(coinc->b.block, block_b);
    CHECK_EQ(coinc->a.time, time_a);
    CHECK_EQ(coinc->time_difference, difference);
    kgl_model_expect_pop(model, delayed ? KGL_CLASS_DELAYED : KGL_CLASS_PROMPT, 0);
}

static void test_prompt_pair(void)
{
    struct kgl_model *model = fresh(4, 14, 128);
    uint64_t base = 64 * 1000;

    inject(model, 2, base + 5, 400);
    inject(model, 0, base + 20, 400);
    inject(model, 1, base + 3000, 400);
    inject(model, 3, base + 3000, 400);
    run_cycles(model, 4 * 1400);
    CHECK_EQ(kgl_model_expect_count(model, KGL_CLASS_PROMPT, 0), 2);
    expect_coinc(model, 0, 2, 0, base + 5, 15);
    expect_coinc(model, 0, 1, 3, base + 3000, 0);
    kgl_model_finish(model);
    CHECK_EQ(kgl_model_expect_count(model, KGL_CLASS_DELAYED, 0), 0);
    CHECK_EQ(kgl_model_global_counter(model, KGL_GLOBAL_PROMPTS), 2);
    CHECK_EQ(kgl_model_global_counter(model, KGL_GLOBAL_KILLED_MULTIPLES), 0);
    CHECK_EQ(kgl_model_idle(model), 1);
    kgl_model_free(model);
}

static void test_delayed_pair(void)
{
    struct kgl_model *model = fresh(4, 14, 128);
    uint64_t a = 64 * 2000;
    uint64_t c = 64 * 3000;
    uint64_t e = 64 * 4000;
    uint64_t g = 64 * 5000;

    model->global.delay = 10;

    /* copy before the original, original before the copy, wrong block order, equal times */
    inject(model, 0, a, 300);
    inject(model, 1, a + 640 + 5, 300);
    inject(model, 1, c + 640 - 7, 300);
    inject(model, 0, c, 300);
    inject(model, 1, e, 300);
    inject(model, 0, e + 640 + 3, 300);
    inject(model, 0, g, 300);
    inject(model, 2, g + 640, 300);
    run_cycles(model, 4 * 5600);
    kgl_model_finish(model);

    CHECK_EQ(kgl_model_expect_count(model, KGL_CLASS_DELAYED, 0), 3);
    expect_coinc(model, 1, 0, 1, a, 5);
    expect_coinc(model, 1, 0, 1, c, -7);
    expect_coinc(model, 1, 0, 2, g, 0);
    CHECK_EQ(kgl_model_expect_count(model, KGL_CLASS_PROMPT, 0), 0);
    CHECK_EQ(kgl_model_global_counter(model, KGL_GLOBAL_DELAYED), 3);
    CHECK_EQ(kgl_model_global_counter(model, KGL_GLOBAL_KILLED_MULTIPLES), 0);
    kgl_model_free(model);
}

/* Under kill all a pair is decided only once the later single's window closed,
 * here across two sample counts */
static void test_decision_time(void)
{
    struct kgl_model *model = fresh(3, 14, 128);
    uint64_t base = 64 * 500 + 10;

    model->global.window = 64;
    model->global.policy = KGL_MODEL_KILL_ALL;
    inject(model, 0, base, 300);
    inject(model, 1, base + 40, 300);
    inject(model, 2, base + 80, 300);
    run_cycles(model, 4 * 1200);
    kgl_model_finish(model);
    CHECK_EQ(kgl_model_expect_count(model, KGL_CLASS_PROMPT, 0), 0);
    CHECK_EQ(kgl_model_global_counter(model, KGL_GLOBAL_KILLED_MULTIPLES), 2);
    kgl_model_free(model);
}

/* Delayed records follow the later of the two in the delayed stream, where an
 * original goes before a copy of equal time. Originals P and H, copies of Q and G. */
static void test_delayed_order(void)
{
    struct kgl_model *model = fresh(4, 14, 128);
    uint64_t x = 64 * 6000;

    model->global.delay = 10;
    inject(model, 1, x - 642, 300);
    inject(model, 0, x - 640, 300);
    inject(model, 3, x - 3, 300);
    inject(model, 2, x, 300);
    run_cycles(model, 4 * 7000);
    kgl_model_finish(model);
    CHECK_EQ(kgl_model_expect_count(model, KGL_CLASS_DELAYED, 0), 4);
    expect_coinc(model, 1, 1, 3, x - 642, -1);
    expect_coinc(model, 1, 1, 2, x - 642, 2);
    expect_coinc(model, 1, 0, 3, x - 640, -3);
    expect_coinc(model, 1, 0, 2, x - 640, 0);
    kgl_model_free(model);
}

static void run_triple(int policy, unsigned energy_first, unsigned energy_last, int *reported,
                       int *first_pair, int *killed)
{
    struct kgl_model *model = fresh(3, 14, 128);
    uint64_t base = 64 * 500;
    const struct kgl_model_coinc *coinc;

    model->global.window = 16;
    model->global.policy = policy;
    inject(model, 0, base, energy_first);
    inject(model, 1, base + 10, 300);
    inject(model, 2, base + 20, energy_last);
    run_cycles(model, 4 * 2000);
    kgl_model_finish(model);

    *reported = (int)kgl_model_expect_count(model, KGL_CLASS_PROMPT, 0);
    coinc = kgl_model_coinc_peek(model, 0);
    *first_pair = coinc == NULL ? -1 : 10 * coinc->a.block + coinc->b.block;
    *killed = (int)kgl_model_global_counter(model, KGL_GLOBAL_KILLED_MULTIPLES);
    kgl_model_free(model);
}

static void test_policies(void)
{
    int reported;
    int pair;
    int killed;

    run_triple(KGL_MODEL_ALL_PAIRS, 400, 500, &reported, &pair, &killed);
    CHECK_EQ(reported, 2);
    CHECK_EQ(pair, 1);
    CHECK_EQ(killed, 0);

    run_triple(KGL_MODEL_KILL_ALL, 400, 500, &reported, &pair, &killed);
    CHECK_EQ(reported, 0);
    CHECK_EQ(killed, 2);

    run_triple(KGL_MODEL_HIGHEST, 400, 500, &reported, &pair, &killed);
    CHECK_EQ(reported, 1);
    CHECK_EQ(pair, 12);
    CHECK_EQ(killed, 1);

    /* equal energies: the earlier single wins */
    run_triple(KGL_MODEL_HIGHEST, 500, 500, &reported, &pair, &killed);
    CHECK_EQ(reported, 1);
    CHECK_EQ(pair, 1);
    CHECK_EQ(killed, 1);
}

static void test_pair_rules(void)
{
    struct kgl_model *model = fresh(4, 14, 128);
    uint64_t base = 64 * 700;

    /* block 3 is not allowed with block 0 on one side of the map only */
    model->global.pair_map[3] &= ~1u;
    model->global.energy_low = 200;
    model->global.energy_high = 600;
    inject(model, 0, base, 400);
    inject(model, 3, base + 4, 400);
    inject(model, 1, base + 3000, 400);
    inject(model, 2, base + 3001, 601);
    inject(model, 1, base + 6000, 200);
    inject(model, 2, base + 6032, 600);
    inject(model, 0, base + 9000, 400);
    inject(model, 1, base + 9033, 400);
    run_cycles(model, 4 * 1400);
    kgl_model_finish(model);
    CHECK_EQ(kgl_model_expect_count(model, KGL_CLASS_PROMPT, 0), 1);
    expect_coinc(model, 0, 1, 2, base + 6000, 32);
    kgl_model_free(model);
}

static void test_wrap(void)
{
    struct kgl_model *model = fresh(2, 14, 128);
    uint64_t before = KGL_MODEL_TIME_MASK - 9;

    model->global.sync_value = KGL_MODEL_COUNT_MASK - 599;
    kgl_model_cycle(model, 1);
    CHECK_EQ(kgl_model_count(model), KGL_MODEL_COUNT_MASK - 599);
    CHECK_EQ(kgl_model_phase(model), 0);

    inject(model, 0, before, 400);
    inject(model, 1, 5, 400);
    run_cycles(model, 4 * 1500);
    kgl_model_finish(model);
    CHECK_EQ(kgl_model_expect_count(model, KGL_CLASS_PROMPT, 0), 1);
    expect_coinc(model, 0, 0, 1, before, 15);
    CHECK_EQ(kgl_model_warnings(model, KGL_WARN_LATE), 0);

    /* a sync while running is ignored */
    model->global.run = 1;
    kgl_model_cycle(model, 1);
    CHECK_EQ(kgl_model_global_counter(model, KGL_GLOBAL_SYNCS_IGNORED), 1);
    kgl_model_free(model);
}

/* A block's single after a sync back in time meets no alive entry, and a
 * burst inside one delay fills the delay line with its first 256 singles */
static void test_window_losses(void)
{
    struct kgl_model *model = fresh(4, 14, 128);
    int index;

    inject(model, 2, 64 * 1000, 400);
    run_cycles(model, 4 * 1600);
    CHECK_EQ(kgl_model_idle(model), 1);
    model->global.sync_value = 500;
    kgl_model_cycle(model, 1);
    CHECK_EQ(kgl_model_count(model), 500);
    inject(model, 2, 64 * 700, 400);
    inject(model, 1, 64 * 700 + 10, 400);
    run_cycles(model, 4 * 1400);
    kgl_model_finish(model);
    CHECK_EQ(kgl_model_global_counter(model, KGL_GLOBAL_WINDOW_OVERFLOWS), 0);
    CHECK_EQ(kgl_model_expect_count(model, KGL_CLASS_PROMPT, 0), 1);
    expect_coinc(model, 0, 2, 1, 64 * 700, 10);
    kgl_model_free(model);

    model = fresh(4, 14, 512);
    model->global.delay = 1024;
    model->global.window = 8;
    for (index = 0; index < 300; index++)
        inject(model, index % 4, 64 * (2000 + (uint64_t)index) + index % 4, 400);
    run_cycles(model, 4 * 5000);
    kgl_model_finish(model);
    CHECK_EQ(kgl_model_global_counter(model, KGL_GLOBAL_DELAY_LINE_DROPS), 44);
    CHECK_EQ(kgl_model_global_counter(model, KGL_GLOBAL_WINDOW_OVERFLOWS), 0);
    kgl_model_free(model);
}

/* A full delay line whose oldest copy A falls due one LSB after, at and one
 * LSB before three new singles. Only copies due at or after a single's own
 * time are held for it, so the first two are dropped and the third is copied.
 * With A on the last LSB of a sample, the third single comes an instant after
 * A's copy has left. */
static void test_delay_line_edge(int fraction)
{
    struct kgl_model *model = fresh(8, 14, 512);
    uint64_t a = 64 * 2000 + (uint64_t)fraction;
    uint64_t due = a + 64 * 1024;
    int index;

    model->global.delay = 1024;
    model->global.window = 8;
    inject(model, 0, a, 400);
    for (index = 0; index < 256; index++)
        inject(model, 4 + index % 3, 64 * (2002 + (uint64_t)index), 400);
    inject(model, 1, due - 1, 400);
    inject(model, 2, due, 400);
    inject(model, 3, due + 1, 400);
    inject(model, 7, due + 1 + 64 * 1024 + 2, 400);
    run_cycles(model, 4 * 4400);
    kgl_model_finish(model);

    CHECK_EQ(kgl_model_global_counter(model, KGL_GLOBAL_DELAY_LINE_DROPS), 3);
    CHECK_EQ(kgl_model_delay_line_edge(model, 1, 1), 1);
    CHECK_EQ(kgl_model_delay_line_edge(model, 0, 1), 1);
    CHECK_EQ(kgl_model_delay_line_edge(model, -1, 0), 1);
    CHECK_EQ(kgl_model_delay_line_edge(model, 1, 0) + kgl_model_delay_line_edge(model, 0, 0) +
                 kgl_model_delay_line_edge(model, -1, 1),
             0);

    /* A's copy meets all three originals, and only the third has a copy for block 7 */
    CHECK_EQ(kgl_model_expect_count(model, KGL_CLASS_DELAYED, 0), 4);
    expect_coinc(model, 1, 0, 1, a, -1);
    expect_coinc(model, 1, 0, 2, a, 0);
    expect_coinc(model, 1, 0, 3, a, 1);
    expect_coinc(model, 1, 3, 7, due + 1, 2);
    kgl_model_free(model);
}

/* A full delay line whose copies stay through a long hold of the merge. Four
 * singles at count 2400 wait in the buffer while the count passes every copy
 * time, and each finds the 256 copies due from 3024 on, so it is dropped. A
 * copy leaves only ahead of a later original, so the copy of the first single
 * still meets block 3 at 3024 + 2/64. The model without the hold must agree. */
static void run_held_line(int hold, uint32_t *drops, size_t *prompts, size_t *delayed,
                          uint64_t *first_delayed)
{
    struct kgl_model *model = fresh(4, 14, 512);
    const struct kgl_model_coinc *coinc;
    int index;

    model->global.delay = 1024;
    model->global.window = 8;
    for (index = 0; index < 256; index++)
        inject(model, index % 4, 64 * (2000 + (uint64_t)index), 400);
    run_cycles(model, 4 * 2300);
    if (hold)
        kgl_model_hold_merge(model, 1);
    for (index = 0; index < 4; index++)
        inject(model, index, 64 * 2400 + (uint64_t)index, 400);
    run_cycles(model, 4 * 600);
    inject(model, 3, 64 * 3024 + 2, 400);
    run_cycles(model, 4 * 800);
    kgl_model_hold_merge(model, 0);
    run_cycles(model, 4 * 1600);
    kgl_model_finish(model);

    *drops = kgl_model_global_counter(model, KGL_GLOBAL_DELAY_LINE_DROPS);
    *prompts = kgl_model_expect_count(model, KGL_CLASS_PROMPT, 0);
    *delayed = kgl_model_expect_count(model, KGL_CLASS_DELAYED, 0);
    coinc = kgl_model_coinc_peek(model, 1);
    *first_delayed = coinc == NULL ? 0 : 1000u * (unsigned)coinc->a.block +
                                            100u * (unsigned)coinc->b.block +
                                            (unsigned)(coinc->time_difference + 50);
    kgl_model_free(model);
}

static void test_delay_line_held(void)
{
    uint32_t drops[2];
    size_t prompts[2];
    size_t delayed[2];
    uint64_t first[2];
    int hold;

    for (hold = 0; hold < 2; hold++)
        run_held_line(hold, &drops[hold], &prompts[hold], &delayed[hold], &first[hold]);
    for (hold = 0; hold < 2; hold++) {
        CHECK_EQ(drops[hold], 4);
        CHECK_EQ(prompts[hold], 6);
        CHECK_EQ(delayed[hold], 1);
        CHECK_EQ(first[hold], 352);
    }
}

static void test_admission(void)
{
    struct kgl_model *model = fresh(2, 14, 8);
    static const uint64_t counts[5] = {100, 101, 102, 103, 110};
    int index;

    kgl_model_shadow(model, 0)->token_rate = 0x8000;
    kgl_model_shadow(model, 0)->token_depth = 2;
    kgl_model_shadow(model, 0)->reserved = 8;
    kgl_model_shadow(model, 0)->cap = 8;
    kgl_model_shadow(model, 1)->reserved = 0;
    kgl_model_apply_now(model, 0);
    kgl_model_apply_now(model, 1);
    for (index = 0; index < 5; index++)
        inject(model, 0, 64 * counts[index], 100);
    CHECK_EQ(kgl_model_counter(model, 0, KGL_COUNT_ACCEPTED), 4);
    CHECK_EQ(kgl_model_counter(model, 0, KGL_COUNT_ADMISSION_DROP), 1);
    kgl_model_free(model);

    /* reservations and the shared pool, with nothing released */
    model = fresh(2, 14, 8);
    kgl_model_shadow(model, 0)->reserved = 2;
    kgl_model_shadow(model, 0)->cap = 8;
    kgl_model_shadow(model, 1)->reserved = 2;
    kgl_model_shadow(model, 1)->cap = 3;
    kgl_model_apply_now(model, 0);
    kgl_model_apply_now(model, 1);
    for (index = 0; index < 6; index++)
        inject(model, 1, 64 * (uint64_t)(1000 + 30 * index), 100);
    for (index = 0; index < 6; index++)
        inject(model, 0, 64 * (uint64_t)(1000 + 30 * index), 100);
    CHECK_EQ(kgl_model_counter(model, 1, KGL_COUNT_ACCEPTED), 3);
    CHECK_EQ(kgl_model_counter(model, 1, KGL_COUNT_BUFFER_FULL_DROP), 3);
    CHECK_EQ(kgl_model_counter(model, 0, KGL_COUNT_ACCEPTED), 5);
    CHECK_EQ(kgl_model_counter(model, 0, KGL_COUNT_BUFFER_FULL_DROP), 1);
    CHECK_EQ(kgl_model_block_exact(model, 0), 0);
    kgl_model_free(model);

    /* A lower reservation keeps its charges, and the pool follows two cycles
     * after the apply, so a third block below its reservation finds no entry. */
    model = fresh(3, 14, 8);
    kgl_model_shadow(model, 0)->reserved = 6;
    kgl_model_shadow(model, 1)->reserved = 0;
    kgl_model_shadow(model, 2)->reserved = 2;
    for (index = 0; index < 3; index++)
        kgl_model_apply_now(model, index);
    run_cycles(model, 2);
    kgl_model_hold_merge(model, 1);
    for (index = 0; index < 5; index++)
        inject(model, 0, 64 * (uint64_t)(1000 + 30 * index), 100);
    kgl_model_shadow(model, 0)->reserved = 2;
    kgl_model_apply_now(model, 0);
    inject(model, 1, 64 * 1000, 100);
    run_cycles(model, 1);
    inject(model, 1, 64 * 1030, 100);
    run_cycles(model, 1);
    for (index = 2; index < 6; index++)
        inject(model, 1, 64 * (uint64_t)(1000 + 30 * index), 100);
    inject(model, 2, 64 * 1000, 100);
    CHECK_EQ(kgl_model_counter(model, 0, KGL_COUNT_ACCEPTED), 5);
    CHECK_EQ(kgl_model_counter(model, 1, KGL_COUNT_ACCEPTED), 3);
    CHECK_EQ(kgl_model_counter(model, 1, KGL_COUNT_BUFFER_FULL_DROP), 3);
    CHECK_EQ(kgl_model_counter(model, 2, KGL_COUNT_BUFFER_FULL_DROP), 1);
    kgl_model_hold_merge(model, 0);
    kgl_model_finish(model);
    inject(model, 2, 64 * 2000, 100);
    CHECK_EQ(kgl_model_counter(model, 2, KGL_COUNT_ACCEPTED), 1);
    kgl_model_free(model);
}

/* A relock after a tag error clears the token bucket. Depth 2 admits two of
 * three singles 60 samples apart. The third comes before the tag error and
 * meets the empty bucket, and after the relock the bucket is full again. At
 * a rate of 64 a bucket kept over the 580 samples up to the fourth single
 * would hold 0.57 tokens and drop it. */
static void test_relock_bucket(int rate)
{
    struct kgl_model *model = fresh(1, 14, 128);
    int raw[4] = {1000, 1000, 1000, 1000};
    int index;
    int tag;
    int c;

    kgl_model_shadow(model, 0)->token_rate = rate;
    kgl_model_shadow(model, 0)->token_depth = 2;
    for (c = 0; c < 4; c++)
        kgl_model_shadow(model, 0)->channel[c].pedestal = 1000;
    enable_now(model, 0);
    feed_instant(model, raw);
    for (index = 0; index < 3; index++)
        inject(model, 0, 64 * (uint64_t)(100 + 60 * index), 100);
    CHECK_EQ(kgl_model_counter(model, 0, KGL_COUNT_ACCEPTED), 2);
    CHECK_EQ(kgl_model_counter(model, 0, KGL_COUNT_ADMISSION_DROP), 1);

    /* valid low in slot 0, then the lane locks on the next tag 0 */
    kgl_model_lane(model, 0, 0, 0, 1000);
    kgl_model_cycle(model, 0);
    for (tag = 1; tag < 4; tag++) {
        kgl_model_lane(model, 0, 1, tag, 1000);
        kgl_model_cycle(model, 0);
    }
    feed_instant(model, raw);
    CHECK_EQ(kgl_model_counter(model, 0, KGL_COUNT_TAG_ERRORS), 1);
    CHECK_EQ(kgl_model_state(model, 0), KGL_MODEL_SETTLE);

    for (index = 0; index < 3; index++)
        inject(model, 0, 64 * (uint64_t)(800 + 60 * index), 100);
    CHECK_EQ(kgl_model_counter(model, 0, KGL_COUNT_ACCEPTED), 4);
    CHECK_EQ(kgl_model_counter(model, 0, KGL_COUNT_ADMISSION_DROP), 2);
    kgl_model_free(model);
}

/* Lanes to singles and a prompt pair. Stimulus is placed by time base count, and
 * every lane sends tag 0 in phase 0, so TS of an instant is its count. */

static int stimulus(int block, int channel, uint64_t count)
{
    int raw = 1000;

    if (channel == 0 && count >= 52)
        raw += 1000;
    if (block == 2)
        return raw;
    if (channel == 3 && count >= 92)
        raw += 600;
    if (channel == 1 && count >= 132)
        raw += 800;
    if (channel == 2 && count >= 142)
        raw += 800;
    return raw;
}

static void expect_single(struct kgl_model *model, int block, uint64_t time, int crystal, int x,
                          int y, unsigned energy, unsigned flags)
{
    struct kgl_model_single single = make_single(block, time, energy);
    struct kgl_model_packet expected;
    struct kgl_model_packet packet;

    single.crystal = crystal;
    single.x = x;
    single.y = y;
    single.flags = flags;
    kgl_model_encode_single(&single, &expected);
    checks++;
    if (!kgl_model_expect_peek(model, KGL_CLASS_SINGLES, block, &packet)) {
        failures++;
        fprintf(stderr, "missing single of block %d at %llu\n", block, (unsigned long long)time);
        return;
    }
    CHECK_EQ(packet.beat[0], expected.beat[0]);
    CHECK_EQ(packet.beat[1], expected.beat[1]);
    kgl_model_expect_pop(model, KGL_CLASS_SINGLES, block);
}

static void test_lanes(void)
{
    struct kgl_model *model = fresh(3, 14, 128);
    struct kgl_model_packet snapshot;
    const struct kgl_model_hit *hit;
    int block;
    int c;
    long cycle;

    for (block = 0; block < 3; block++) {
        struct kgl_model_block_config *config = kgl_model_shadow(model, block);

        config->enable = 1;
        config->singles = 1;
        config->bypass = block == 0;
        config->m1 = 2;
        config->trap_length = 2;
        config->gap = 0;
        config->cft_delay = 1;
        config->cft_fraction = 102;
        config->walk_shift = 5;
        config->baseline_log = 0;
        config->arrival_threshold = 500;
        for (c = 0; c < 4; c++) {
            config->channel[c].pedestal = 1000;
            if (block != 1)
                config->channel[c].threshold = 500;
        }
    }
    kgl_model_shadow(model, 0)->snapshot = 1;
    kgl_model_shadow(model, 0)->snap_pre = 2;
    kgl_model_shadow(model, 0)->snap_post = 3;
    kgl_model_shadow(model, 0)->snap_prescale = 2;
    model->global.snapshot = 1;
    kgl_model_table_write(model, KGL_TABLE_WALK_ID, 2, 31, (uint32_t)(uint8_t)-5);
    kgl_model_table_write(model, KGL_TABLE_POSITION_ID, 2, 0, 77);
    kgl_model_table_write(model, KGL_TABLE_CALIBRATION_ID, 2, 77, (1u << 24) | (0xFDu << 16) | 20000u);
    model->global.coarse_offset[2] = 0x3C0;
    model->global.window = 80;
    model->global.singles = 1;

    for (cycle = 0; cycle < 4 * 2000; cycle++) {
        uint64_t count = kgl_model_count(model);
        int tag = kgl_model_phase(model);

        if (cycle == 1)
            kgl_model_commit(model, 7);
        if (count == 45 && tag == 0)
            kgl_model_set_run(model, 1);
        if (count == 32 && tag == 0)
            CHECK_EQ(kgl_model_state(model, 0), KGL_MODEL_DRAIN);
        if (count == 33 && tag == 0)
            CHECK_EQ(kgl_model_state(model, 0), KGL_MODEL_UNLOCKED);
        for (block = 0; block < 3; block++)
            kgl_model_lane(model, block, 1, tag, stimulus(block, tag, count));
        kgl_model_cycle(model, 0);
    }
    kgl_model_finish(model);

    /* the commit written in cycle 0 starts at the step to 1 and applies at the step to 33 */
    CHECK_EQ(kgl_model_state(model, 0), KGL_MODEL_IDLE);
    CHECK_EQ(kgl_model_heff(model, 0), 24);

    CHECK_EQ(kgl_model_hit_count(model, 0), 3);
    hit = kgl_model_hit_peek(model, 0);
    if (hit != NULL) {
        CHECK_EQ(hit->time, 3354);
        CHECK_EQ(hit->arrival_count, 52);
        CHECK_EQ(hit->energy[0], 1000);
        CHECK_EQ(hit->energy[1], 0);
        CHECK_EQ(hit->timing_channel, 0);
        CHECK_EQ(hit->qualified, 1);
        CHECK_EQ(hit->flags, 0);
    }
    kgl_model_hit_pop(model, 0);
    hit = kgl_model_hit_peek(model, 0);
    if (hit != NULL) {
        CHECK_EQ(hit->time, 5914);
        CHECK_EQ(hit->energy[3], 600);
        CHECK_EQ(hit->timing_channel, 3);
    }
    kgl_model_hit_pop(model, 0);
    hit = kgl_model_hit_peek(model, 0);
    if (hit != NULL) {
        CHECK_EQ(hit->time, 8474);
        CHECK_EQ(hit->energy[1], 800);
        CHECK_EQ(hit->energy[2], 0);
        CHECK_EQ(hit->flags, KGL_MODEL_FLAG_PILEUP);
    }
    hit = kgl_model_hit_peek(model, 2);
    if (hit != NULL)
        CHECK_EQ(hit->time, 3354 - 5);

    expect_single(model, 0, 3354, 0, 0, 0, 1000, 0);
    expect_single(model, 0, 5914, 255, 63, 63, 600, 0);
    expect_single(model, 0, 8474, 15, 63, 0, 800, KGL_MODEL_FLAG_PILEUP);
    expect_single(model, 2, 3354 - 5 - 64 - 3, 77, 0, 0, 1221, 0);
    CHECK_EQ(kgl_model_expect_count(model, KGL_CLASS_SINGLES, 1), 0);

    CHECK_EQ(kgl_model_expect_count(model, KGL_CLASS_PROMPT, 0), 1);
    expect_coinc(model, 0, 2, 0, 3354 - 5 - 64 - 3, 72);

    /* every second hit of block 0 takes instants a - 2 to a + 2, here the one at 92 */
    CHECK_EQ(kgl_model_expect_count(model, KGL_CLASS_SNAPSHOT, 0), 1);
    if (kgl_model_expect_peek(model, KGL_CLASS_SNAPSHOT, 0, &snapshot)) {
        uint64_t quiet = 2000 | (UINT64_C(1000) << 16) | (UINT64_C(1000) << 32) | (UINT64_C(1000) << 48);
        uint64_t pulse = 2000 | (UINT64_C(1000) << 16) | (UINT64_C(1000) << 32) | (UINT64_C(1600) << 48);

        CHECK_EQ(snapshot.length, 6);
        CHECK_EQ(snapshot.beat[0], (UINT64_C(3) << 60) | (UINT64_C(6) << 52) | (UINT64_C(2) << 41) | 92);
        CHECK_EQ(snapshot.beat[1], quiet);
        CHECK_EQ(snapshot.beat[2], quiet);
        CHECK_EQ(snapshot.beat[3], pulse);
        CHECK_EQ(snapshot.beat[5], pulse);
        CHECK_EQ(kgl_model_check_snapshot(&snapshot, 3, 14), 0);
    }

    CHECK_EQ(kgl_model_counter(model, 0, KGL_COUNT_ACCEPTED), 3);
    CHECK_EQ(kgl_model_counter(model, 0, KGL_COUNT_PILEUP), 1);
    CHECK_EQ(kgl_model_counter(model, 0, KGL_COUNT_DEAD_TIME), 3 * 23);
    CHECK_EQ(kgl_model_counter(model, 0, KGL_COUNT_LOSS), 0);
    CHECK_EQ(kgl_model_counter(model, 1, KGL_COUNT_NO_TIME), 3);
    CHECK_EQ(kgl_model_counter(model, 1, KGL_COUNT_PILEUP), 1);
    CHECK_EQ(kgl_model_counter(model, 1, KGL_COUNT_LOSS), 3);
    CHECK_EQ(kgl_model_counter(model, 2, KGL_COUNT_ACCEPTED), 1);
    kgl_model_free(model);
}

/* An arrival in settle, a protected arrival right after busy, and a tag error
 * inside a hit. Settle is 5 fill instants and then windows [5,6], [7,8], [9,10]. */
static void test_lane_rules(int reject)
{
    struct kgl_model *model = fresh(1, 14, 128);
    struct kgl_model_block_config *config = kgl_model_shadow(model, 0);
    int raw[4];
    int n;
    int c;

    config->reject = reject;
    config->m1 = 2;
    config->trap_length = 2;
    config->cft_delay = 1;
    config->baseline_log = 0;
    config->arrival_threshold = 500;
    for (c = 0; c < 4; c++) {
        config->channel[c].pedestal = 1000;
        config->channel[c].threshold = 500;
    }
    enable_now(model, 0);
    kgl_model_set_run(model, 1);

    for (n = 0; n < 55; n++) {
        raw[0] = 1000 + (n >= 3 ? 600 : 0);
        raw[1] = 1000 + (n >= 15 ? 600 : 0) + (n >= 50 ? 600 : 0);
        raw[2] = 1000 + (n >= 36 ? 600 : 0);
        raw[3] = 1000 + (n >= 39 ? 1200 : 0);
        feed_instant(model, raw);
        if (n == 10 || n == 39)
            CHECK_EQ(kgl_model_state(model, 0), KGL_MODEL_IDLE);
        if (n == 39)
            CHECK_EQ(kgl_model_counter(model, 0, KGL_COUNT_PILEUP), reject ? 3 : 2);
    }

    /* arrival 3 in fill, 15 opens a hit, 36 piles up, 39 is protected, 50 opens a hit.
     * A rejected hit counts its own arrival once more. */
    CHECK_EQ(kgl_model_counter(model, 0, KGL_COUNT_DRAIN_LOSS), 1);
    CHECK_EQ(kgl_model_counter(model, 0, KGL_COUNT_PILEUP), reject ? 3 : 2);
    CHECK_EQ(kgl_model_hit_count(model, 0), reject ? 0 : 1);
    if (kgl_model_hit_peek(model, 0) != NULL) {
        CHECK_EQ(kgl_model_hit_peek(model, 0)->flags, KGL_MODEL_FLAG_PILEUP);
        CHECK_EQ(kgl_model_hit_peek(model, 0)->timing_channel, 1);
    }
    CHECK_EQ(kgl_model_state(model, 0), KGL_MODEL_BUSY);

    /* a tag error abandons the open hit as a drain loss, the relock settles again */
    kgl_model_lane(model, 0, 1, 2, 1000);
    kgl_model_cycle(model, 0);
    CHECK_EQ(kgl_model_counter(model, 0, KGL_COUNT_TAG_ERRORS), 1);
    CHECK_EQ(kgl_model_counter(model, 0, KGL_COUNT_DRAIN_LOSS), 2);
    CHECK_EQ(kgl_model_state(model, 0), KGL_MODEL_UNLOCKED);
    feed_instant(model, raw);
    CHECK_EQ(kgl_model_state(model, 0), KGL_MODEL_SETTLE);
    kgl_model_free(model);
}

/* The crossing search ends at a + d + 3, and the overrange flag covers a to p.
 * Channel 1 stays below the arrival threshold but above its own. */
static void test_hit_ranges(void)
{
    struct kgl_model *model = fresh(1, 14, 128);
    struct kgl_model_packet snapshot;
    struct kgl_model_block_config *config = kgl_model_shadow(model, 0);
    const struct kgl_model_hit *hit;
    int raw[4];
    int n;
    int c;

    config->m1 = 2;
    config->trap_length = 2;
    config->gap = 3;
    config->cft_delay = 1;
    config->baseline_log = 0;
    config->arrival_threshold = 500;
    for (c = 0; c < 4; c++)
        config->channel[c].threshold = 500;
    config->channel[1].threshold = 400;
    config->channel[0].pedestal = 1000;
    config->channel[1].pedestal = 1000;
    config->snapshot = 1;
    config->snap_pre = 20;
    config->snap_post = 1;
    model->global.snapshot = 1;
    enable_now(model, 0);
    kgl_model_set_run(model, 1);

    /* arrival at 20 on channel 0, channel 1 crosses at 24, p = 25 */
    for (n = 0; n < 50; n++) {
        raw[0] = 1000 + (n >= 20 ? 600 : 0);
        raw[1] = 1000 + (n >= 23 ? 450 : 0);
        raw[2] = n == 25 ? 0 : 1;
        raw[3] = n == 26 ? 16383 : 16382;
        feed_instant(model, raw);
    }
    CHECK_EQ(kgl_model_hit_count(model, 0), 1);
    hit = kgl_model_hit_peek(model, 0);
    if (hit != NULL) {
        CHECK_EQ(hit->timing_channel, 1);
        CHECK_EQ(hit->time, 64 * 24 - 38);
        CHECK_EQ(hit->energy[0], 0);
        CHECK_EQ(hit->energy[1], 450);
        CHECK_EQ(hit->energy[2], -1);
        CHECK_EQ(hit->energy[3], 0);
        CHECK_EQ(hit->qualified, 3);
        CHECK_EQ(hit->flags, KGL_MODEL_FLAG_OVERRANGE);
    }
    CHECK_EQ(kgl_model_counter(model, 0, KGL_COUNT_OVERRANGE), 2);
    CHECK_EQ(kgl_model_counter(model, 0, KGL_COUNT_PILEUP), 0);

    /* a snapshot reaching back to the first instant after the clear is kept */
    CHECK_EQ(kgl_model_counter(model, 0, KGL_COUNT_SNAPSHOT_DROP), 0);
    CHECK_EQ(kgl_model_expect_count(model, KGL_CLASS_SNAPSHOT, 0), 1);
    if (kgl_model_expect_peek(model, KGL_CLASS_SNAPSHOT, 0, &snapshot)) {
        CHECK_EQ(snapshot.length, 22);
        CHECK_EQ(snapshot.beat[0], (UINT64_C(3) << 60) | (UINT64_C(22) << 52) | (UINT64_C(20) << 41) | 20);
        CHECK_EQ(snapshot.beat[1], 1000 | (UINT64_C(1000) << 16) | (UINT64_C(1) << 32) | (UINT64_C(16382) << 48));
    }
    kgl_model_free(model);
}

/* A window counts only when its guard window is quiet too, and the baseline
 * is taken off the energy. Windows start at 5 and are 2 long. */
static void test_baseline(void)
{
    struct kgl_model *model = fresh(1, 14, 128);
    struct kgl_model_block_config *config = kgl_model_shadow(model, 0);
    int raw[4] = {1000, 1000, 1000, 1000};
    int n;
    int c;

    config->m1 = 2;
    config->trap_length = 2;
    config->gap = 0;
    config->cft_delay = 1;
    config->baseline_log = 0;
    config->arrival_threshold = 500;
    for (c = 0; c < 4; c++)
        config->channel[c].pedestal = 1000;
    config->channel[0].threshold = 10;
    enable_now(model, 0);

    /* channel 0 is above its threshold at 7 and 8, so [5,6] and [7,8] are not good */
    for (n = 0; n <= 12; n++) {
        raw[0] = n >= 7 ? 1020 : 1000;
        feed_instant(model, raw);
        if (n == 10)
            CHECK_EQ(kgl_model_state(model, 0), KGL_MODEL_SETTLE);
    }
    CHECK_EQ(kgl_model_state(model, 0), KGL_MODEL_IDLE);
    CHECK_EQ(model->block[0].channel[0].base, 0);
    kgl_model_free(model);

    /* a decay constant leaves y at 25, so every window holds 50 */
    model = fresh(1, 14, 128);
    config = kgl_model_shadow(model, 0);
    config->m1 = 2;
    config->trap_length = 2;
    config->gap = 0;
    config->cft_delay = 1;
    config->baseline_log = 0;
    config->arrival_threshold = 500;
    for (c = 0; c < 4; c++) {
        config->channel[c].pedestal = 1000;
        config->channel[c].threshold = 500;
    }
    config->channel[0].inv_tau1 = 8192;
    enable_now(model, 0);
    kgl_model_set_run(model, 1);
    for (n = 0; n < 50; n++) {
        raw[0] = n >= 20 ? 2100 : 1100;
        feed_instant(model, raw);
        if (n == 19)
            CHECK_EQ(model->block[0].channel[0].base, 50);
    }
    CHECK_EQ(kgl_model_hit_count(model, 0), 1);
    if (kgl_model_hit_peek(model, 0) != NULL)
        CHECK_EQ(kgl_model_hit_peek(model, 0)->energy[0], 1425 - 50);
    kgl_model_free(model);
}

/* Channel 2 holds one code, so it is stuck at the arrival and may not time the
 * hit although its energy is the largest. The other channels toggle by one code,
 * which a 2-instant window cancels. */
static void test_stuck(void)
{
    struct kgl_model *model = fresh(1, 14, 128);
    struct kgl_model_block_config *config = kgl_model_shadow(model, 0);
    const struct kgl_model_hit *hit;
    int raw[4];
    int n;
    int c;

    config->m1 = 2;
    config->trap_length = 2;
    config->gap = 0;
    config->cft_delay = 1;
    config->baseline_log = 0;
    config->arrival_threshold = 500;
    config->stuck_limit = 3;
    for (c = 0; c < 4; c++) {
        config->channel[c].pedestal = 1000;
        config->channel[c].threshold = 500;
    }
    enable_now(model, 0);
    kgl_model_set_run(model, 1);

    for (n = 0; n < 50; n++) {
        raw[0] = 1000 + (n & 1) + (n >= 20 ? 600 : 0);
        raw[1] = 1000 + (n & 1);
        raw[2] = 1000 + (n >= 21 ? 900 : 0);
        raw[3] = 1000 + (n & 1);
        feed_instant(model, raw);
        if (n == 3)
            CHECK_EQ(kgl_model_counter(model, 0, KGL_COUNT_STUCK_EVENTS), 1);
    }
    CHECK_EQ(kgl_model_counter(model, 0, KGL_COUNT_STUCK_EVENTS), 2);
    CHECK_EQ(kgl_model_hit_count(model, 0), 1);
    hit = kgl_model_hit_peek(model, 0);
    if (hit != NULL) {
        CHECK_EQ(hit->energy[0], 600);
        CHECK_EQ(hit->energy[2], 1800);
        CHECK_EQ(hit->timing_channel, 0);
        CHECK_EQ(hit->qualified, 1);
        CHECK_EQ(hit->flags, KGL_MODEL_FLAG_STUCK);
    }
    kgl_model_free(model);
}

/* Arrivals are found on A, the block sum over two instants of each channel's
 * first deconvolution step. With m1 = m2 = 4, L = 2 and d = 1, settle ends at
 * 10 in single mode and at 14 in double mode. */
static void test_arrival(int double_mwd)
{
    struct kgl_model *model = fresh(1, 14, 128);
    struct kgl_model_block_config *config = kgl_model_shadow(model, 0);
    const struct kgl_model_hit *hit;
    int raw[4] = {1000, 1000, 1000, 1000};
    int n;
    int c;

    config->double_mwd = double_mwd;
    config->m1 = 4;
    config->m2 = 4;
    config->trap_length = 2;
    config->cft_delay = 1;
    config->baseline_log = 0;
    config->arrival_threshold = 700;
    for (c = 0; c < 4; c++) {
        config->channel[c].pedestal = 1000;
        config->channel[c].threshold = 500;
    }
    config->channel[0].inv_tau1 = 8192;
    enable_now(model, 0);
    kgl_model_set_run(model, 1);

    /* channel 0 steps by 2000 at 20 and its rounded tail term is 250 from 21 on */
    for (n = 0; n < 22; n++) {
        raw[0] = n >= 20 ? 3000 : 1000;
        feed_instant(model, raw);
        if (n == 19)
            CHECK_EQ(kgl_model_state(model, 0), KGL_MODEL_IDLE);
        if (n == 20)
            CHECK_EQ(model->block[0].edge_previous, 2000);
    }
    CHECK_EQ(model->block[0].edge_previous, 2250);

    /* Channel 1 steps at 24 = 20 + m1, where the single-MWD y of channel 0 drops
     * by its step and hides the edge in the block sum of y. A still sees it. In
     * double mode no step follows, and the lobe of y from 24 on gives no arrival. */
    for (n = 22; n < 80; n++) {
        raw[0] = 3000;
        raw[1] = (!double_mwd && n >= 24) ? 1600 : 1000;
        feed_instant(model, raw);
        if (n == 24)
            CHECK_EQ(model->block[0].edge_previous, double_mwd ? 500 : 1100);
    }
    CHECK_EQ(kgl_model_counter(model, 0, KGL_COUNT_PILEUP), double_mwd ? 0 : 1);
    CHECK_EQ(kgl_model_hit_count(model, 0), 1);
    hit = kgl_model_hit_peek(model, 0);
    if (hit != NULL) {
        CHECK_EQ(hit->arrival_count, 20);
        CHECK_EQ(hit->flags, double_mwd ? 0u : KGL_MODEL_FLAG_PILEUP);
    }
    kgl_model_free(model);
}

/* A locked block decides a commit at the first instant whose channel 3 comes
 * three or more cycles after the start step, on its state five instants
 * earlier. With skew 1 channel 3 falls on the step cycle itself, so the
 * decision moves one instant later. Settle after the first apply ends at 60. */
static void test_commit_locked(int skew)
{
    struct kgl_model *model = fresh(1, 14, 128);
    struct kgl_model_block_config *config = kgl_model_shadow(model, 0);
    int raw[4] = {1000, 1000, 1000, 1000};
    int first_drain = -1;
    int n;
    int c;

    config->m1 = 2;
    config->trap_length = 2;
    config->cft_delay = 1;
    config->baseline_log = 0;
    config->arrival_threshold = 500;
    for (c = 0; c < 4; c++)
        config->channel[c].pedestal = 1000;
    enable_now(model, 0);
    run_cycles(model, skew);

    /* commit written in the cycle of channel 3 of instant 19 */
    for (n = 0; n < 100; n++) {
        if (n == 20 || n == 63)
            kgl_model_commit(model, 1);
        feed_instant(model, raw);
        if (kgl_model_state(model, 0) == KGL_MODEL_DRAIN && first_drain < 0)
            first_drain = n;
        if (n == 20 + skew)
            CHECK_EQ(first_drain, 20 + skew);
        if (n == 51 + skew)
            CHECK_EQ(kgl_model_state(model, 0), KGL_MODEL_SETTLE);
        if (n == 60 + skew)
            CHECK_EQ(kgl_model_state(model, 0), KGL_MODEL_IDLE);
        if (n == 65 + skew) {
            CHECK_EQ(kgl_model_state(model, 0), KGL_MODEL_IDLE);
            CHECK_EQ(kgl_model_pending(model), 1);
        }
        if (n == 66 + skew)
            CHECK_EQ(kgl_model_state(model, 0), KGL_MODEL_DRAIN);
    }
    kgl_model_free(model);
}

/* A commit written in cycle 0 to a disabled block starts at the step of cycle
 * 4 and applies in cycle 132. The lane is cleared for the sample of that cycle,
 * and the pending bit shows up to it. A sync accepted in phase 1 is no step, so
 * the remaining steps come 2 cycles later, one in phase 3 is a step, and one
 * that loads the count at the first step does not start the commit. */
static void test_sync_drain(long sync_cycle, long apply)
{
    struct kgl_model *model = fresh(1, 14, 128);
    long cycle;

    kgl_model_shadow(model, 0)->enable = 1;
    model->global.sync_value = 1000;
    for (cycle = 0; cycle <= apply; cycle++) {
        if (cycle == 1)
            kgl_model_commit(model, 1);
        kgl_model_cycle(model, cycle == sync_cycle);
        if (cycle == apply - 2)
            CHECK_EQ(kgl_model_state(model, 0), KGL_MODEL_DRAIN);
        if (cycle == apply - 1) {
            CHECK_EQ(kgl_model_state(model, 0), KGL_MODEL_UNLOCKED);
            CHECK_EQ(kgl_model_pending(model), 1);
        }
    }
    CHECK_EQ(kgl_model_state(model, 0), KGL_MODEL_UNLOCKED);
    CHECK_EQ(kgl_model_pending(model), 0);
    CHECK_EQ(kgl_model_counter(model, 0, KGL_COUNT_DEAD_TIME), 0);
    kgl_model_free(model);
}

/* A commit that reached a locked, idle block is still taken when the lock is
 * lost before its deciding instant, and the drain counts the 32 steps after
 * channel 3 of that instant was due. Without skew the commit starts at cycle 80,
 * instant 20 decides at 83 and the apply is in cycle 208. With skew 1 it starts
 * at 84, instant 21 decides at 88, and the apply is in 216 even though the
 * lock is lost at 85. */
static void test_commit_lock_loss(int skew, int valid_cycles, long apply)
{
    struct kgl_model *model = fresh(1, 14, 128);
    struct kgl_model_block_config *config = kgl_model_shadow(model, 0);
    int raw[4] = {1000, 1000, 1000, 1000};
    long cycle = 4 * 20 + skew;
    int tag;
    int n;
    int c;

    config->m1 = 2;
    config->trap_length = 2;
    config->cft_delay = 1;
    config->baseline_log = 0;
    config->arrival_threshold = 500;
    for (c = 0; c < 4; c++)
        config->channel[c].pedestal = 1000;
    enable_now(model, 0);
    run_cycles(model, skew);
    for (n = 0; n < 20; n++)
        feed_instant(model, raw);
    CHECK_EQ(kgl_model_state(model, 0), KGL_MODEL_IDLE);

    kgl_model_commit(model, 1);
    for (tag = 0; tag < valid_cycles; tag++, cycle++) {
        kgl_model_lane(model, 0, 1, tag & 3, 1000);
        kgl_model_cycle(model, 0);
    }
    for (; cycle <= apply; cycle++) {
        kgl_model_cycle(model, 0);
        if (cycle == apply - 2)
            CHECK_EQ(kgl_model_state(model, 0), KGL_MODEL_DRAIN);
        if (cycle == apply - 1)
            CHECK_EQ(kgl_model_pending(model), 1);
    }
    CHECK_EQ(kgl_model_state(model, 0), KGL_MODEL_UNLOCKED);
    CHECK_EQ(kgl_model_pending(model), 0);
    CHECK_EQ(kgl_model_counter(model, 0, KGL_COUNT_TAG_ERRORS), 1);
    kgl_model_free(model);
}

/* A drain by instants from D loses its lock in D + 8, locks again one cycle
 * out of phase and loses the lock a second time. The apply stays in cycle
 * t0(D) + 126 and the clear in t0(D) + 128. With t0(D) = 400 the lock goes at
 * 433, comes back on the tag 0 of 501, goes at 506 and comes back on the tag
 * 0 of 521 or 525. From 521 the lane drains one more instant, and from 525 it
 * is inside an instant at 528. Either way the clear drops that instant and the
 * settle starts at 529. The drain counts 8 instants, then 17 steps up to the
 * first relock and one instant after it, then the 5 steps up to 524, or 4 steps
 * up to the relock at 521 and one more instant. */
static void test_relock_lost(long back, int drain_dead)
{
    struct kgl_model *model = fresh(1, 14, 128);
    struct kgl_model_block_config *config = kgl_model_shadow(model, 0);
    uint32_t dead = 0;
    long cycle;
    int c;

    config->m1 = 2;
    config->trap_length = 2;
    config->cft_delay = 1;
    config->baseline_log = 0;
    config->arrival_threshold = 500;
    for (c = 0; c < 4; c++)
        config->channel[c].pedestal = 1000;
    enable_now(model, 0);
    kgl_model_set_run(model, 1);

    for (cycle = 0; cycle < 600; cycle++) {
        int shift = cycle > 433 ? 1 : 0;
        int valid = !(cycle >= 433 && cycle < 501) && cycle != 506 &&
                    !(cycle > 506 && cycle < back);

        if (cycle == 400)
            kgl_model_commit(model, 1);
        kgl_model_lane(model, 0, valid, (int)((cycle - shift) & 3), 1000);
        kgl_model_cycle(model, 0);
        if (cycle == 402)
            dead = kgl_model_counter(model, 0, KGL_COUNT_DEAD_TIME);
        if (cycle == 403)
            CHECK_EQ(kgl_model_state(model, 0), KGL_MODEL_DRAIN);
        if (cycle == 528)
            CHECK_EQ(kgl_model_state(model, 0), KGL_MODEL_UNLOCKED);
        if (cycle == 529) {
            CHECK_EQ(kgl_model_state(model, 0), KGL_MODEL_SETTLE);
            CHECK_EQ(kgl_model_counter(model, 0, KGL_COUNT_DEAD_TIME) - dead, (uint32_t)drain_dead);
        }
    }
    CHECK_EQ(kgl_model_counter(model, 0, KGL_COUNT_TAG_ERRORS), 2);
    kgl_model_free(model);
}

/* The clear of a drain by instants from D (t0(D) = 400) meets the sample of
 * cycle 528 before the lock check. A lane that kept its lock, or that lost it
 * at lost and locked again in phase by 524, waits for the next valid tag 0
 * without a tag error when that sample is valid low (kind 1), tag 1 (kind 2),
 * or held back two cycles (kind 3). A lane that locked again out of phase
 * (its samples shift cycles late) and gets a valid tag 0 in 528 (kind 0) drops
 * its instant and settles from there. While unlocked the block shows drain up
 * to the apply in 526 and unlocked after it, and its relocked instants show
 * drain. Dead time counts the drain instants and the steps from the loss up to
 * the relock and at most 524. */
static void test_clear_sample(long lost, long relock, int shift, int kind, long settle,
                              int drain_dead)
{
    struct kgl_model *model = fresh(1, 14, 128);
    struct kgl_model_block_config *config = kgl_model_shadow(model, 0);
    uint32_t dead = 0;
    long cycle;
    int c;

    config->m1 = 2;
    config->trap_length = 2;
    config->cft_delay = 1;
    config->baseline_log = 0;
    config->arrival_threshold = 500;
    for (c = 0; c < 4; c++)
        config->channel[c].pedestal = 1000;
    enable_now(model, 0);
    kgl_model_set_run(model, 1);

    for (cycle = 0; cycle < 600; cycle++) {
        int late = lost >= 0 && cycle > lost && cycle < 528 ? shift : 0;
        int valid = !(lost >= 0 && cycle >= lost && cycle < relock);
        int tag;

        if (kind == 3 && cycle >= 528) {
            late = 2;
            valid = valid && cycle >= 530;
        }
        if (kind == 1 && cycle == 528)
            valid = 0;
        tag = (int)((cycle - late) & 3);
        if (kind == 2 && cycle == 528)
            tag = 1;
        if (cycle == 400)
            kgl_model_commit(model, 1);
        kgl_model_lane(model, 0, valid, tag, 1000);
        kgl_model_cycle(model, 0);
        if (cycle == 402)
            dead = kgl_model_counter(model, 0, KGL_COUNT_DEAD_TIME);
        if (cycle == 523)
            CHECK_EQ(kgl_model_state(model, 0), KGL_MODEL_DRAIN);
        if (cycle == 526 && lost >= 0 && relock > 526)
            CHECK_EQ(kgl_model_state(model, 0), KGL_MODEL_UNLOCKED);
        if (cycle == 528 && settle > 528)
            CHECK_EQ(kgl_model_state(model, 0), KGL_MODEL_UNLOCKED);
        if (cycle == settle) {
            CHECK_EQ(kgl_model_state(model, 0), KGL_MODEL_SETTLE);
            CHECK_EQ(kgl_model_counter(model, 0, KGL_COUNT_DEAD_TIME) - dead, (uint32_t)drain_dead);
        }
    }
    CHECK_EQ(kgl_model_counter(model, 0, KGL_COUNT_TAG_ERRORS), lost >= 0 ? 1 : 0);
    kgl_model_free(model);
}

/* A drain by instants whose lane loses its lock in its first instants and
 * locks again soon after. The lane's tag 0 comes three cycles after each
 * step, so the commit of the step in cycle 400 drains from the instant at
 * t0(n) = 403, and steps fall in t0(n) + 1, + 5, + 9 and so on. The lane is
 * valid low in the loss cycle and on every tag 0 up to the relock. A loss in
 * t0(n) + 5 and a relock in t0(n) + 16 count instant n, the steps in
 * t0(n) + 9 and + 13, and the 28 instants from n + 4, so 31. */
static void test_relock_early(long lost, long relock, int drain_dead)
{
    struct kgl_model *model = fresh(1, 14, 128);
    struct kgl_model_block_config *config = kgl_model_shadow(model, 0);
    const long first = 403;
    uint32_t dead = 0;
    long cycle;
    int c;

    config->m1 = 2;
    config->trap_length = 2;
    config->cft_delay = 1;
    config->baseline_log = 0;
    config->arrival_threshold = 500;
    for (c = 0; c < 4; c++)
        config->channel[c].pedestal = 1000;
    enable_now(model, 0);
    kgl_model_set_run(model, 1);

    for (cycle = 0; cycle < 600; cycle++) {
        int tag = (int)((cycle - 3) & 3);
        int valid = cycle != first + lost &&
                    !(cycle > first + lost && cycle < first + relock && tag == 0);

        if (cycle == 400)
            kgl_model_commit(model, 1);
        kgl_model_lane(model, 0, valid, tag, 1000);
        kgl_model_cycle(model, 0);
        if (cycle == first - 1)
            dead = kgl_model_counter(model, 0, KGL_COUNT_DEAD_TIME);
        if (cycle == first + 3)
            CHECK_EQ(kgl_model_state(model, 0), KGL_MODEL_DRAIN);
        if (cycle == first + 129) {
            CHECK_EQ(kgl_model_state(model, 0), KGL_MODEL_SETTLE);
            CHECK_EQ(kgl_model_counter(model, 0, KGL_COUNT_DEAD_TIME) - dead, (uint32_t)drain_dead);
        }
    }
    CHECK_EQ(kgl_model_counter(model, 0, KGL_COUNT_TAG_ERRORS), 1);
    kgl_model_free(model);
}

/* Lane input of block 0 in one cycle, by the caller's tag */
static void drive_cycle(struct kgl_model *model, int valid, int tag)
{
    kgl_model_lane(model, 0, valid, tag, 1000);
    kgl_model_cycle(model, 0);
}

/* A drain by instants from D applies in cycle t0(D) + 126: the pending bit is
 * clear from t0(D) + 127 on, and a shadow write that completes in t0(D) + 125
 * is taken, one in t0(D) + 126 is not. With relock >= 0 the lock is lost in
 * instant D + 8 and comes back on a tag 0 of cycle t0(D) + 121 + relock, so
 * the last drain instant ends in t0(D) + 124 + relock. Cycles are counted from
 * the first model cycle, 0. */
static void test_drain_apply_cycle(int relock, int write_offset, int taken)
{
    struct kgl_model *model = fresh(1, 14, 128);
    struct kgl_model_block_config *config = kgl_model_shadow(model, 0);
    long cycle = 0;
    long first = -1;
    long apply = -1;
    long resume = -1;
    int tag = 0;
    int c;

    config->m1 = 2;
    config->trap_length = 2;
    config->cft_delay = 1;
    config->baseline_log = 0;
    config->arrival_threshold = 500;
    config->holdoff = 24;
    for (c = 0; c < 4; c++)
        config->channel[c].pedestal = 1000;
    enable_now(model, 0);
    for (; cycle < 4 * 20; cycle++, tag = (tag + 1) & 3)
        drive_cycle(model, 1, tag);
    CHECK_EQ(kgl_model_state(model, 0), KGL_MODEL_IDLE);
    kgl_model_commit(model, 1);

    for (; cycle < 4 * 120; cycle++) {
        int valid = 1;

        if (relock >= 0 && first >= 0 && cycle >= first + 33 && cycle < resume)
            valid = 0;
        if (cycle == resume)
            tag = 0;
        drive_cycle(model, valid, tag);
        if (valid)
            tag = (tag + 1) & 3;

        /* channel 3 of D comes in t0(D) + 3, the cycle that enters the drain */
        if (first < 0 && kgl_model_state(model, 0) == KGL_MODEL_DRAIN) {
            first = cycle - 3;
            apply = first + 126;
            resume = first + 121 + relock;
            kgl_model_shadow(model, 0)->holdoff = 24;
        }
        if (apply < 0)
            continue;
        if (cycle == apply + write_offset)
            kgl_model_shadow(model, 0)->holdoff = 40;
        if (cycle == apply - 1 || cycle == apply)
            CHECK_EQ(kgl_model_pending(model), cycle == apply ? 0 : 1);
        if (cycle == apply + 1)
            CHECK_EQ(kgl_model_heff(model, 0), taken ? 40 : 24);
    }
    CHECK_EQ(first >= 0, 1);
    CHECK_EQ(kgl_model_counter(model, 0, KGL_COUNT_TAG_ERRORS), relock >= 0 ? 1 : 0);
    CHECK_EQ(kgl_model_state(model, 0), KGL_MODEL_IDLE);
    CHECK_EQ(kgl_model_heff(model, 0), taken ? 40 : 24);
    kgl_model_free(model);
}

/* A drain by the time base applies in the cycle of its 32nd step. A commit
 * written in cycle 0 starts at the step of cycle 4 and applies in cycle 132:
 * the pending bit is clear from 133 on, and a shadow write that completes in
 * 131 or earlier is taken, one in 132 or later is not. Kind 0 is a disabled
 * block that the commit enables, kind 1 an enabled block whose lane is
 * unlocked at the start and locks again in cycle 100, inside the drain, and
 * kind 2 a disabled block that only the late write enables. The late write
 * raises the hold-off in kinds 0 and 1. The lane's tag 0 comes in the apply
 * cycle, so a block that comes out of the apply enabled locks on it. */
static void test_timed_apply_cycle(int kind, int write_offset, int taken)
{
    struct kgl_model *model = fresh(1, 14, 128);
    struct kgl_model_block_config *config = kgl_model_shadow(model, 0);
    const long apply = 132;
    long cycle;
    int c;

    config->m1 = 2;
    config->trap_length = 2;
    config->cft_delay = 1;
    config->baseline_log = 0;
    config->arrival_threshold = 500;
    config->holdoff = 24;
    for (c = 0; c < 4; c++)
        config->channel[c].pedestal = 1000;
    if (kind == 1)
        enable_now(model, 0);
    config->enable = kind != 2;

    for (cycle = 0; cycle <= apply + 1; cycle++) {
        if (cycle == 1)
            kgl_model_commit(model, 1);
        drive_cycle(model, kind != 1 || cycle >= 100, (int)(cycle & 3));
        if (cycle == 4)
            CHECK_EQ(kgl_model_state(model, 0), KGL_MODEL_DRAIN);
        if (cycle == apply + write_offset) {
            if (kind == 2)
                config->enable = 1;
            else
                config->holdoff = 40;
        }
        if (cycle == apply - 1 || cycle == apply)
            CHECK_EQ(kgl_model_pending(model), cycle == apply ? 0 : 1);
    }
    if (kind == 2 && !taken) {
        CHECK_EQ(kgl_model_state(model, 0), KGL_MODEL_DISABLED);
    } else {
        CHECK_EQ(kgl_model_state(model, 0), KGL_MODEL_SETTLE);
        CHECK_EQ(kgl_model_heff(model, 0), kind != 2 && taken ? 40 : 24);
    }
    CHECK_EQ(kgl_model_counter(model, 0, KGL_COUNT_TAG_ERRORS), 0);
    kgl_model_free(model);
}

/* Packets, the register header and the checker */

static void test_packets(void)
{
    struct kgl_model_single single = make_single(0, 0, 0);
    struct kgl_model_coinc coinc;
    struct kgl_model_packet packet;
    struct kgl_model_coinc decoded;

    single.crystal = 0xFF;
    kgl_model_encode_single(&single, &packet);
    CHECK_EQ(packet.beat[0] & ~UINT64_C(0xFFF0000000000000), KGL_SINGLE_CRYSTAL_MASK);
    single.crystal = 0;
    single.x = 63;
    kgl_model_encode_single(&single, &packet);
    CHECK_EQ(packet.beat[0] & ~UINT64_C(0xFFF0000000000000), KGL_SINGLE_X_MASK);
    single.x = 0;
    single.y = 63;
    kgl_model_encode_single(&single, &packet);
    CHECK_EQ(packet.beat[0] & ~UINT64_C(0xFFF0000000000000), KGL_SINGLE_Y_MASK);
    single.y = 0;
    single.flags = 7;
    single.energy = 0xFFFF;
    single.block = 31;
    single.time = KGL_MODEL_TIME_MASK;
    kgl_model_encode_single(&single, &packet);
    CHECK_EQ(packet.beat[0], (UINT64_C(2) << KGL_PKT_LENGTH_SHIFT) | KGL_PKT_BLOCK_MASK |
                                 (KGL_SINGLE_FLAGS_MASK & ~(UINT64_C(1) << 26)) | KGL_SINGLE_ENERGY_MASK);
    CHECK_EQ(packet.beat[1], KGL_SINGLE_TIME_MASK);

    memset(&coinc, 0, sizeof coinc);
    coinc.delayed = 1;
    coinc.b.block = 63;
    coinc.time_difference = -1;
    coinc.a.crystal = 0xFF;
    coinc.a.time = KGL_MODEL_TIME_MASK;
    coinc.a.energy = 0xFFFF;
    coinc.b.energy = 0xFFFF;
    coinc.b.crystal = 0xFF;
    coinc.a.flags = 7;
    coinc.b.flags = 7;
    kgl_model_encode_coinc(&coinc, &packet);
    CHECK_EQ(packet.beat[0], (UINT64_C(2) << KGL_PKT_TYPE_SHIFT) | (UINT64_C(3) << KGL_PKT_LENGTH_SHIFT) |
                                 KGL_COINC_BLOCK_B_MASK | KGL_COINC_DT_MASK);
    CHECK_EQ(packet.beat[1], KGL_COINC_CRYSTAL_A_MASK | KGL_COINC_TIME_A_MASK);
    CHECK_EQ(packet.beat[2], KGL_COINC_ENERGY_A_MASK | KGL_COINC_ENERGY_B_MASK | KGL_COINC_CRYSTAL_B_MASK |
                                 (KGL_COINC_FLAGS_A_MASK & ~(UINT64_C(1) << 23)) |
                                 (KGL_COINC_FLAGS_B_MASK & ~(UINT64_C(1) << 19)));
    CHECK_EQ(kgl_coinc_time_difference(packet.beat[0]), -1);
    CHECK_EQ(kgl_model_decode_coinc(&packet, &decoded), 0);
    CHECK_EQ(decoded.time_difference, -1);
    CHECK_EQ(decoded.b.block, 63);

    /* six-bit global blocks of A and B */
    memset(&coinc, 0, sizeof coinc);
    coinc.a.block = 63;
    kgl_model_encode_coinc(&coinc, &packet);
    CHECK_EQ(packet.beat[0], (UINT64_C(1) << KGL_PKT_TYPE_SHIFT) | (UINT64_C(3) << KGL_PKT_LENGTH_SHIFT) |
                                 KGL_COINC_BLOCK_A_MASK);
    coinc.a.block = 37;
    coinc.b.block = 18;
    coinc.time_difference = 255;
    kgl_model_encode_coinc(&coinc, &packet);
    CHECK_EQ(kgl_get64(packet.beat[0], KGL_COINC_BLOCK_A_MASK, KGL_COINC_BLOCK_A_SHIFT), 37);
    CHECK_EQ(kgl_get64(packet.beat[0], KGL_COINC_BLOCK_B_MASK, KGL_COINC_BLOCK_B_SHIFT), 18);
    CHECK_EQ(kgl_coinc_time_difference(packet.beat[0]), 255);
    CHECK_EQ(kgl_model_decode_coinc(&packet, &decoded), 0);
    CHECK_EQ(decoded.a.block, 37);
    CHECK_EQ(decoded.b.block, 18);
    CHECK_EQ(decoded.time_difference, 255);
    packet.beat[0] |= UINT64_C(1) << 23;
    CHECK_EQ(kgl_model_decode_coinc(&packet, &decoded), 2);

    /* register offsets from the specification's tables */
    CHECK_EQ(KGL_REG_PAIR_MAP(1), 0x084);
    CHECK_EQ(KGL_REG_SYNCS_IGNORED, 0x114);
    CHECK_EQ(kgl_block_reg(2, KGL_BLK_THRESH(3)), 0x126C);
    CHECK_EQ(KGL_BLK_LOSS, 0xBC);
    CHECK_EQ(KGL_SNAP_PRE_MASK, UINT64_C(0x3F) << 41);
    CHECK_EQ(KGL_PKT_FRAME_MARK_BEATS(16), 34);
}

/* Egress scheduling rules */

static void test_list_cycle(void)
{
    static const int example[3] = {1, 3, 2};
    static const int served[6] = {0, 1, 2, 1, 2, 1};
    int weight[KGL_MODEL_MAX_BLOCKS];
    int order[64];
    int length;
    int index;
    int first;
    int second;

    /* the worked example of the specification, and weight 0 as 1 */
    length = kgl_model_list_cycle(example, 3, 0x7u, order, 64);
    CHECK_EQ(length, 6);
    for (index = 0; index < 6; index++)
        CHECK_EQ(order[index], served[index]);
    weight[0] = 0;
    weight[1] = 3;
    weight[2] = 2;
    CHECK_EQ(kgl_model_list_cycle(weight, 3, 0x7u, order, 64), 6);
    CHECK_EQ(order[0], 0);
    CHECK_EQ(order[3], 1);

    /* blocks without a single are left out, and so are their rounds */
    CHECK_EQ(kgl_model_list_cycle(example, 3, 0x5u, order, 64), 3);
    CHECK_EQ(order[0], 0);
    CHECK_EQ(order[1], 2);
    CHECK_EQ(order[2], 2);
    CHECK_EQ(kgl_model_list_cycle(example, 3, 0u, order, 64), 0);

    /* the capacity limits the order written, not the length */
    weight[0] = 255;
    weight[1] = 17;
    CHECK_EQ(kgl_model_list_cycle(weight, 2, 0x3u, order, 4), 272);
    CHECK_EQ(order[3], 1);

    /* pair bounds of the example, counted by hand */
    CHECK_EQ(kgl_model_list_pair_bound(example, 3, 0x7u, 1, 2), 4);
    CHECK_EQ(kgl_model_list_pair_bound(example, 3, 0x7u, 0, 1), 3);
    CHECK_EQ(kgl_model_list_pair_bound(example, 3, 0x7u, 2, 0), 2);

    /* the closed form, for either index order and with a heavier third block */
    for (first = 1; first <= 20; first++) {
        for (second = 1; second <= 20; second++) {
            int low = first < second ? first : second;
            int high = first < second ? second : first;

            weight[0] = first;
            weight[1] = second;
            weight[2] = 40;
            CHECK_EQ(kgl_model_list_pair_bound(weight, 3, 0x7u, 0, 1), low * (high - low + 1));
            CHECK_EQ(kgl_model_list_pair_bound(weight, 3, 0x3u, 1, 0), low * (high - low + 1));
        }
    }
    weight[0] = 0;
    weight[1] = 255;
    CHECK_EQ(kgl_model_list_pair_bound(weight, 2, 0x3u, 0, 1), 255);
    weight[0] = 17;
    CHECK_EQ(kgl_model_list_pair_bound(weight, 2, 0x3u, 1, 0), 17 * 239);
}

static void test_snapshot_rounds(void)
{
    CHECK_EQ(kgl_model_snapshot_round_beats(0), 8);
    CHECK_EQ(kgl_model_snapshot_round_beats(1), 8);
    CHECK_EQ(kgl_model_snapshot_round_beats(255), 2040);
    CHECK_EQ(kgl_model_snapshot_pair_bound(1, 1), 2 * 40);
    CHECK_EQ(kgl_model_snapshot_pair_bound(0, 255), 255 * 40 + 2072);
    CHECK_EQ(kgl_model_snapshot_pair_bound(17, 255), kgl_model_snapshot_pair_bound(255, 17));
}

/* Both rules over DPI, with the weights as written: singles in 7:0, snapshots in 15:8 */
static void test_rules_over_dpi(void)
{
    int id = kgl_dpi_new(4, 14, 128);

    CHECK_EQ(kgl_dpi_apb_write(id, kgl_block_reg(0, KGL_BLK_WEIGHT), (255 << 8) | 1, 0xF), 0);
    CHECK_EQ(kgl_dpi_apb_write(id, kgl_block_reg(1, KGL_BLK_WEIGHT), (17 << 8) | 3, 0xF), 0);
    CHECK_EQ(kgl_dpi_apb_write(id, kgl_block_reg(2, KGL_BLK_WEIGHT), 2, 0xF), 0);
    kgl_dpi_cycle(id, 0);
    CHECK_EQ(kgl_dpi_list_cycle_length(id, 0x7), 6);
    CHECK_EQ(kgl_dpi_list_cycle_length(id, 0xF), 7);
    CHECK_EQ(kgl_dpi_list_cycle_block(id, 0x7, 5), 1);
    CHECK_EQ(kgl_dpi_list_cycle_block(id, 0x7, 6), -1);
    CHECK_EQ(kgl_dpi_list_pair_bound(id, 0x7, 1, 2), 4);
    CHECK_EQ(kgl_dpi_snapshot_round_beats(id, 0), 2040);
    CHECK_EQ(kgl_dpi_snapshot_round_beats(id, 2), 8);
    CHECK_EQ(kgl_dpi_snapshot_pair_bound(id, 0, 1), kgl_model_snapshot_pair_bound(255, 17));
    kgl_dpi_free(id);
}

static void test_checker(void)
{
    struct kgl_model *model = fresh(2, 14, 128);
    struct kgl_model_packet packet;
    int index;

    model->global.singles = 1;
    kgl_model_shadow(model, 1)->singles = 1;
    kgl_model_apply_now(model, 1);
    for (index = 0; index < 3; index++)
        inject(model, 1, 64 * (uint64_t)(100 + 40 * index), 100);
    run_cycles(model, 4 * 500);
    CHECK_EQ(kgl_model_expect_count(model, KGL_CLASS_SINGLES, 1), 3);

    /* the second single is dropped at the egress, the third arrives intact */
    kgl_model_encode_single(kgl_fifo_at(&model->block[1].singles_list, 2), &packet);
    kgl_model_observe_beat(model, packet.beat[0], 0);
    CHECK_EQ(kgl_model_observe_beat(model, packet.beat[1], 1), 0);
    CHECK_EQ(kgl_model_check_skipped(model, KGL_CLASS_SINGLES, 1), 2);
    CHECK_EQ(kgl_model_check_matched(model, KGL_CLASS_SINGLES, 1), 1);

    /* a corrupted prompt record is reported */
    inject(model, 0, 64 * 600, 100);
    inject(model, 1, 64 * 600 + 3, 100);
    run_cycles(model, 4 * 600);
    CHECK_EQ(kgl_model_expect_peek(model, KGL_CLASS_PROMPT, 0, &packet), 1);
    kgl_model_observe_beat(model, packet.beat[0], 0);
    kgl_model_observe_beat(model, packet.beat[1] ^ 1, 0);
    CHECK_EQ(kgl_model_observe_beat(model, packet.beat[2], 1), 1);
    CHECK_EQ(kgl_model_check_finish(model), 1);
    kgl_model_free(model);
}

static void test_registers(void)
{
    int id = kgl_dpi_new(16, 14, 128);
    int data = 0;

    CHECK_EQ(id >= 0, 1);
    CHECK_EQ(kgl_dpi_apb_read(id, KGL_REG_BUILD, &data), 0);
    CHECK_EQ(data, 16 | (14 << 8) | (128 << 16));
    CHECK_EQ(kgl_dpi_apb_read(id, kgl_block_reg(3, KGL_BLK_BUFFER), &data), 0);
    CHECK_EQ(data, (128 << 16) | 4);
    CHECK_EQ(kgl_dpi_apb_read(id, kgl_block_reg(16, KGL_BLK_CTRL), &data), 1);
    CHECK_EQ(kgl_dpi_apb_read(id, 0x02C, &data), 1);
    CHECK_EQ(kgl_dpi_apb_write(id, KGL_REG_ID, 0, 0xF), 1);
    CHECK_EQ(kgl_dpi_apb_write(id, KGL_REG_CTRL, 1, 0x7), 1);
    CHECK_EQ(kgl_dpi_apb_write(id, KGL_REG_CTRL + 2, 1, 0xF), 1);
    CHECK_EQ(kgl_dpi_apb_write(id, KGL_REG_PAIR_MAP(16), 0, 0xF), 1);

    /* the delay must stay above 2*WINDOW/64 samples */
    CHECK_EQ(kgl_dpi_apb_write(id, KGL_REG_COINC_DELAY, 1, 0xF), 1);
    CHECK_EQ(kgl_dpi_apb_write(id, KGL_REG_COINC_DELAY, 1025, 0xF), 1);
    CHECK_EQ(kgl_dpi_apb_write(id, KGL_REG_COINC_DELAY, 2, 0xF), 0);
    kgl_dpi_cycle(id, 0);
    CHECK_EQ(kgl_dpi_apb_write(id, KGL_REG_COINC_WINDOW, 64, 0xF), 1);

    /* tables step their index on every access */
    CHECK_EQ(kgl_dpi_apb_write(id, KGL_REG_TABLE_ADDR, (int)kgl_table_addr(KGL_TABLE_WALK, 5, 30), 0xF), 0);
    kgl_dpi_cycle(id, 0);
    CHECK_EQ(kgl_dpi_apb_write(id, KGL_REG_TABLE_DATA, 0x1AB, 0xF), 0);
    kgl_dpi_cycle(id, 0);
    CHECK_EQ(kgl_dpi_apb_write(id, KGL_REG_TABLE_DATA, 0x2CD, 0xF), 0);
    kgl_dpi_cycle(id, 0);
    CHECK_EQ(kgl_dpi_apb_write(id, KGL_REG_TABLE_DATA, 0, 0xF), 1);
    CHECK_EQ(kgl_dpi_apb_read(id, KGL_REG_TABLE_ADDR, &data), 0);
    CHECK_EQ(data, (int)kgl_table_addr(KGL_TABLE_WALK, 5, 32));

    /* run-static writes wait for run clear, shadowed ones do not */
    CHECK_EQ(kgl_dpi_apb_write(id, KGL_REG_CTRL, 1, 0xF), 0);
    kgl_dpi_cycle(id, 0);
    CHECK_EQ(kgl_dpi_apb_write(id, KGL_REG_ENERGY_SHIFT, 1, 0xF), 1);
    CHECK_EQ(kgl_dpi_apb_write(id, kgl_block_reg(0, KGL_BLK_COARSE_OFFSET), 1, 0xF), 1);
    CHECK_EQ(kgl_dpi_apb_write(id, kgl_block_reg(0, KGL_BLK_HOLDOFF), 40, 0xF), 0);
    kgl_dpi_cycle(id, 0);
    CHECK_EQ(kgl_dpi_apb_read(id, kgl_block_reg(0, KGL_BLK_HOLDOFF), &data), 0);
    CHECK_EQ(data, 40);
    CHECK_EQ(kgl_dpi_heff(id, 0), 24);
    kgl_dpi_apply(id, 0);
    CHECK_EQ(kgl_dpi_heff(id, 0), 40);
    kgl_dpi_free(id);
}

/* Cascade: two joined chips, and a chip of twice the blocks as the whole ring */

static struct kgl_model *ring_chip(int num_blocks, int position)
{
    struct kgl_model *model = fresh(num_blocks, 14, 256);

    model->global.casc_enable = 1;
    model->global.casc_position = position;
    return model;
}

static void ring_cycles(struct kgl_model *const *chip, int chips, long cycles)
{
    long cycle;
    int c;

    for (cycle = 0; cycle < cycles; cycle++) {
        for (c = 0; c < chips; c++)
            kgl_model_cycle(chip[c], 0);
    }
}

/* A single of a ring block, given to the chip at that block's position. Its
 * crystal follows the ring block, as for the same single of a chip of 2N blocks. */
static void ring_inject(struct kgl_model *const *chip, int global_block, uint64_t time,
                        unsigned energy)
{
    int n = chip[0]->num_blocks;
    int c = chip[0]->global.casc_position == global_block / n ? 0 : 1;
    struct kgl_model_single single = make_single(global_block % n, time, energy);

    single.crystal = 10 + global_block;
    kgl_model_inject_single(chip[c], &single);
}

static void ring_finish(struct kgl_model *const *chip)
{
    kgl_model_finish(chip[0]);
    kgl_model_finish(chip[1]);
}

static void test_ring_equal_times(void)
{
    struct kgl_model *chip[2];
    uint64_t base = 64 * 1000;
    int swap;

    for (swap = 0; swap < 2; swap++) {
        int position = swap ? 1 : 0;

        chip[0] = ring_chip(4, position);
        chip[1] = ring_chip(4, !position);
        CHECK_EQ(kgl_model_ring_join(chip[0], chip[1]), 0);
        CHECK_EQ(kgl_model_ring_linked(chip[0]), 1);

        /* equal times go in position order, so position 0 owns the pair */
        inject(chip[0], 2, base, 400);
        inject(chip[1], 1, base, 400);

        /* an earlier single of either chip owns its pair */
        inject(chip[1], 3, base + 3000, 400);
        inject(chip[0], 0, base + 3010, 400);
        ring_cycles(chip, 2, 4 * 1400);
        ring_finish(chip);

        if (!swap) {
            CHECK_EQ(kgl_model_expect_count(chip[0], KGL_CLASS_PROMPT, 0), 1);
            expect_coinc(chip[0], 0, 2, 5, base, 0);
            CHECK_EQ(kgl_model_expect_count(chip[1], KGL_CLASS_PROMPT, 0), 1);
            expect_coinc(chip[1], 0, 7, 0, base + 3000, 10);
        } else {
            CHECK_EQ(kgl_model_expect_count(chip[1], KGL_CLASS_PROMPT, 0), 2);
            expect_coinc(chip[1], 0, 1, 6, base, 0);
            expect_coinc(chip[1], 0, 3, 4, base + 3000, 10);
            CHECK_EQ(kgl_model_expect_count(chip[0], KGL_CLASS_PROMPT, 0), 0);
        }
        CHECK_EQ(kgl_model_global_counter(chip[0], KGL_GLOBAL_PROMPTS), swap ? 0 : 1);
        CHECK_EQ(kgl_model_global_counter(chip[1], KGL_GLOBAL_PROMPTS), swap ? 2 : 1);
        CHECK_EQ(kgl_model_casc_counter(chip[0], KGL_CASC_TX_SINGLES), 2);
        CHECK_EQ(kgl_model_casc_counter(chip[0], KGL_CASC_RX_SINGLES), 2);
        CHECK_EQ(kgl_model_casc_counter(chip[1], KGL_CASC_TX_SINGLES), 2);
        CHECK_EQ(kgl_model_casc_counter(chip[1], KGL_CASC_RX_SINGLES), 2);
        CHECK_EQ(kgl_model_casc_counter(chip[1], KGL_CASC_RX_LOST), 0);
        CHECK_EQ(kgl_model_casc_status(chip[0]),
                 KGL_CASC_STATUS_PEER_IDLE_MASK);
        CHECK_EQ(kgl_model_idle(chip[0]) && kgl_model_idle(chip[1]), 1);
        kgl_model_free(chip[0]);
        kgl_model_free(chip[1]);
    }
}

/* Pairs across the wrap of the time, each owned by the chip of its earlier single */
static void test_ring_wrap(void)
{
    struct kgl_model *chip[2] = {ring_chip(4, 0), ring_chip(4, 1)};
    uint64_t end = KGL_MODEL_TIME_MASK;
    int c;

    kgl_model_ring_join(chip[0], chip[1]);
    for (c = 0; c < 2; c++)
        chip[c]->global.sync_value = KGL_MODEL_COUNT_MASK - 599;
    for (c = 0; c < 2; c++)
        kgl_model_cycle(chip[c], 1);
    CHECK_EQ(kgl_model_count(chip[0]), KGL_MODEL_COUNT_MASK - 599);
    CHECK_EQ(kgl_model_count(chip[1]), KGL_MODEL_COUNT_MASK - 599);
    CHECK_EQ(kgl_model_global_counter(chip[0], KGL_GLOBAL_SYNCS_IGNORED), 0);

    inject(chip[0], 0, end - 9, 400);
    inject(chip[1], 3, 5, 400);
    inject(chip[1], 0, 64 * 200 - 3, 400);
    inject(chip[0], 1, 64 * 200 + 2, 400);
    ring_cycles(chip, 2, 4 * 1500);
    ring_finish(chip);
    CHECK_EQ(kgl_model_expect_count(chip[0], KGL_CLASS_PROMPT, 0), 1);
    expect_coinc(chip[0], 0, 0, 7, end - 9, 15);
    CHECK_EQ(kgl_model_expect_count(chip[1], KGL_CLASS_PROMPT, 0), 1);
    expect_coinc(chip[1], 0, 4, 1, 64 * 200 - 3, 5);
    CHECK_EQ(kgl_model_warnings(chip[0], KGL_WARN_LATE), 0);
    CHECK_EQ(kgl_model_warnings(chip[1], KGL_WARN_LATE), 0);
    kgl_model_free(chip[0]);
    kgl_model_free(chip[1]);

    /* a chip with the cascade on takes no sync while its peer is missing or busy */
    chip[0] = ring_chip(4, 0);
    kgl_model_cycle(chip[0], 1);
    CHECK_EQ(kgl_model_global_counter(chip[0], KGL_GLOBAL_SYNCS_IGNORED), 1);
    chip[1] = ring_chip(4, 1);
    kgl_model_ring_join(chip[0], chip[1]);
    chip[1]->global.run = 1;
    kgl_model_cycle(chip[0], 1);
    CHECK_EQ(kgl_model_global_counter(chip[0], KGL_GLOBAL_SYNCS_IGNORED), 2);
    chip[1]->global.run = 0;
    kgl_model_cycle(chip[0], 1);
    CHECK_EQ(kgl_model_global_counter(chip[0], KGL_GLOBAL_SYNCS_IGNORED), 2);
    kgl_model_free(chip[0]);
    kgl_model_free(chip[1]);
}

/* Ring blocks 0 and 1 on chip 0, ring block 4 on chip 1 between them, so
 * block 4 has two partners and each chip owns one of the pairs */
static void run_ring_triple(int policy, unsigned energy_first, unsigned energy_last, int *first,
                            int *second, int *killed)
{
    struct kgl_model *chip[2] = {ring_chip(4, 0), ring_chip(4, 1)};
    uint64_t base = 64 * 500;
    const struct kgl_model_coinc *coinc;
    int c;

    kgl_model_ring_join(chip[0], chip[1]);
    for (c = 0; c < 2; c++) {
        chip[c]->global.window = 16;
        chip[c]->global.policy = policy;
    }
    inject(chip[0], 0, base, energy_first);
    inject(chip[1], 0, base + 10, 300);
    inject(chip[0], 1, base + 20, energy_last);
    ring_cycles(chip, 2, 4 * 2000);
    ring_finish(chip);

    coinc = kgl_model_coinc_peek(chip[0], 0);
    *first = coinc == NULL ? -1 : 10 * coinc->a.block + coinc->b.block;
    coinc = kgl_model_coinc_peek(chip[1], 0);
    *second = coinc == NULL ? -1 : 10 * coinc->a.block + coinc->b.block;
    CHECK_EQ(kgl_model_expect_count(chip[0], KGL_CLASS_PROMPT, 0) <= 1, 1);
    CHECK_EQ(kgl_model_expect_count(chip[1], KGL_CLASS_PROMPT, 0) <= 1, 1);
    killed[0] = (int)kgl_model_global_counter(chip[0], KGL_GLOBAL_KILLED_MULTIPLES);
    killed[1] = (int)kgl_model_global_counter(chip[1], KGL_GLOBAL_KILLED_MULTIPLES);
    kgl_model_free(chip[0]);
    kgl_model_free(chip[1]);
}

static void test_ring_policies(void)
{
    int first;
    int second;
    int killed[2];

    run_ring_triple(KGL_MODEL_ALL_PAIRS, 400, 500, &first, &second, killed);
    CHECK_EQ(first, 4);
    CHECK_EQ(second, 41);
    CHECK_EQ(killed[0] + killed[1], 0);

    run_ring_triple(KGL_MODEL_KILL_ALL, 400, 500, &first, &second, killed);
    CHECK_EQ(first, -1);
    CHECK_EQ(second, -1);
    CHECK_EQ(killed[0], 1);
    CHECK_EQ(killed[1], 1);

    run_ring_triple(KGL_MODEL_HIGHEST, 400, 500, &first, &second, killed);
    CHECK_EQ(first, -1);
    CHECK_EQ(second, 41);
    CHECK_EQ(killed[0], 1);
    CHECK_EQ(killed[1], 0);

    /* equal energies: the earlier single in ring order wins */
    run_ring_triple(KGL_MODEL_HIGHEST, 500, 500, &first, &second, killed);
    CHECK_EQ(first, 4);
    CHECK_EQ(second, -1);
    CHECK_EQ(killed[0], 0);
    CHECK_EQ(killed[1], 1);
}

/* Overflows and delay-line drops count on the chip that owns the single, and the
 * delayed window orders blocks by their ring numbers */
static void test_ring_owner(void)
{
    struct kgl_model *chip[2] = {ring_chip(4, 0), ring_chip(4, 1)};
    struct kgl_model *whole = fresh(8, 14, 256);
    uint64_t a = 64 * 2000;
    uint64_t c = 64 * 3000;
    int index;

    kgl_model_ring_join(chip[0], chip[1]);
    chip[0]->global.delay = 10;
    chip[1]->global.delay = 10;
    whole->global.delay = 10;

    /* copy of ring block 3 before the original of ring block 4, which local
     * blocks 3 and 0 would leave out, and the other way round */
    inject(chip[0], 3, a, 300);
    inject(chip[1], 0, a + 640 + 5, 300);
    inject(chip[1], 0, c, 300);
    inject(chip[0], 3, c + 640 - 2, 300);
    inject(whole, 3, a, 300);
    inject(whole, 4, a + 640 + 5, 300);
    inject(whole, 4, c, 300);
    inject(whole, 3, c + 640 - 2, 300);

    /* a second single of ring block 6 inside 2*WINDOW */
    inject(chip[1], 2, 64 * 4000, 300);
    inject(chip[1], 2, 64 * 4000 + 10, 300);
    inject(whole, 6, 64 * 4000, 300);
    inject(whole, 6, 64 * 4000 + 10, 300);
    ring_cycles(chip, 2, 4 * 4600);
    run_cycles(whole, 4 * 4600);
    ring_finish(chip);
    kgl_model_finish(whole);

    CHECK_EQ(kgl_model_expect_count(chip[0], KGL_CLASS_DELAYED, 0), 1);
    expect_coinc(chip[0], 1, 3, 4, a, 5);
    CHECK_EQ(kgl_model_expect_count(chip[1], KGL_CLASS_DELAYED, 0), 0);
    CHECK_EQ(kgl_model_expect_count(whole, KGL_CLASS_DELAYED, 0), 1);
    CHECK_EQ(kgl_model_global_counter(chip[0], KGL_GLOBAL_KILLED_MULTIPLES), 0);
    CHECK_EQ(kgl_model_global_counter(chip[1], KGL_GLOBAL_KILLED_MULTIPLES), 0);
    CHECK_EQ(kgl_model_global_counter(whole, KGL_GLOBAL_WINDOW_OVERFLOWS) > 0, 1);
    CHECK_EQ(kgl_model_global_counter(chip[0], KGL_GLOBAL_WINDOW_OVERFLOWS), 0);
    CHECK_EQ(kgl_model_global_counter(chip[1], KGL_GLOBAL_WINDOW_OVERFLOWS),
             kgl_model_global_counter(whole, KGL_GLOBAL_WINDOW_OVERFLOWS));
    kgl_model_free(chip[0]);
    kgl_model_free(chip[1]);
    kgl_model_free(whole);

    /* 300 singles inside one delay on ring blocks 0 to 7: the last 44 are not
     * copied, 24 of them on chip 0 and 20 on chip 1 */
    chip[0] = fresh(4, 14, 512);
    chip[1] = fresh(4, 14, 512);
    kgl_model_ring_join(chip[0], chip[1]);
    for (index = 0; index < 2; index++) {
        chip[index]->global.casc_enable = 1;
        chip[index]->global.casc_position = index;
        chip[index]->global.delay = 1024;
        chip[index]->global.window = 8;
    }
    for (index = 0; index < 300; index++)
        ring_inject(chip, index % 8, 64 * (2000 + (uint64_t)index) + index % 4, 400);
    ring_cycles(chip, 2, 4 * 5000);
    ring_finish(chip);
    CHECK_EQ(kgl_model_global_counter(chip[0], KGL_GLOBAL_DELAY_LINE_DROPS), 24);
    CHECK_EQ(kgl_model_global_counter(chip[1], KGL_GLOBAL_DELAY_LINE_DROPS), 20);
    CHECK_EQ(kgl_model_global_counter(chip[0], KGL_GLOBAL_WINDOW_OVERFLOWS), 0);
    CHECK_EQ(kgl_model_casc_counter(chip[0], KGL_CASC_TX_SINGLES), 152);
    CHECK_EQ(kgl_model_casc_counter(chip[1], KGL_CASC_RX_SINGLES), 152);
    CHECK_EQ(kgl_model_casc_counter(chip[1], KGL_CASC_TX_SINGLES), 148);
    CHECK_EQ(kgl_model_casc_counter(chip[0], KGL_CASC_RX_SINGLES), 148);
    kgl_model_free(chip[0]);
    kgl_model_free(chip[1]);
}

/* Chips of 32 blocks: ring blocks up to 63 and the upper word of the pair map */
static void test_ring_large(void)
{
    struct kgl_model *chip[2] = {ring_chip(32, 0), ring_chip(32, 1)};
    uint64_t base = 64 * 1000;

    kgl_model_ring_join(chip[0], chip[1]);
    chip[0]->global.casc_pair_map[0] &= ~(UINT64_C(1) << 62);
    chip[1]->global.casc_pair_map[0] &= ~(UINT64_C(1) << 62);
    inject(chip[1], 31, base, 400);
    inject(chip[0], 0, base + 5, 400);
    inject(chip[1], 30, base + 3000, 400);
    inject(chip[0], 0, base + 3000, 400);
    inject(chip[0], 31, base + 6000, 400);
    inject(chip[1], 0, base + 6000 + 64 * 256 + 7, 400);
    ring_cycles(chip, 2, 4 * 1700);
    ring_finish(chip);
    CHECK_EQ(kgl_model_expect_count(chip[1], KGL_CLASS_PROMPT, 0), 1);
    expect_coinc(chip[1], 0, 63, 0, base, 5);
    CHECK_EQ(kgl_model_expect_count(chip[0], KGL_CLASS_PROMPT, 0), 0);
    CHECK_EQ(kgl_model_expect_count(chip[0], KGL_CLASS_DELAYED, 0), 1);
    expect_coinc(chip[0], 1, 31, 32, base + 6000, 7);
    CHECK_EQ(kgl_model_expect_count(chip[1], KGL_CLASS_DELAYED, 0), 0);
    kgl_model_free(chip[0]);
    kgl_model_free(chip[1]);
}

/* Random ring traffic */

static uint32_t ring_random_state;

static uint32_t ring_random(uint32_t range)
{
    ring_random_state ^= ring_random_state << 13;
    ring_random_state ^= ring_random_state >> 17;
    ring_random_state ^= ring_random_state << 5;
    return ring_random_state % range;
}

struct ring_single {
    int block;
    uint64_t time;
    unsigned energy;
};

/* Bursts of one to three singles on random ring blocks, many of them at equal
 * times and inside the window, with each block's singles in increasing time */
static int ring_traffic(struct ring_single *single, int capacity, int blocks, uint64_t start,
                        int window)
{
    uint64_t last[KGL_MODEL_RING_BLOCKS];
    int used[KGL_MODEL_RING_BLOCKS] = {0};
    uint64_t time = start;
    int count = 0;

    while (count + 3 <= capacity) {
        int burst = 1 + (int)ring_random(3);
        int index;

        time = (time + ring_random(6 * 64)) & KGL_MODEL_TIME_MASK;
        for (index = 0; index < burst; index++) {
            int block = (int)ring_random((uint32_t)blocks);
            uint64_t when = (time + (ring_random(2) ? 0 : ring_random((uint32_t)window + 1))) &
                            KGL_MODEL_TIME_MASK;

            if (used[block] && kgl_time_difference(when, last[block]) <= 0)
                continue;
            used[block] = 1;
            last[block] = when;
            single[count].block = block;
            single[count].time = when;
            single[count].energy = 100 + ring_random(600);
            count++;
        }
    }
    return count;
}

static int take_records(struct kgl_model *model, int delayed, struct kgl_model_coinc *record,
                        int capacity)
{
    const struct kgl_model_coinc *coinc;
    int count = 0;

    while ((coinc = kgl_model_coinc_peek(model, delayed)) != NULL) {
        if (count < capacity)
            record[count] = *coinc;
        count++;
        kgl_model_expect_pop(model, delayed ? KGL_CLASS_DELAYED : KGL_CLASS_PROMPT, 0);
    }
    return count;
}

static int same_record(const struct kgl_model_coinc *a, const struct kgl_model_coinc *b)
{
    struct kgl_model_packet first;
    struct kgl_model_packet second;
    int beat;

    kgl_model_encode_coinc(a, &first);
    kgl_model_encode_coinc(b, &second);
    for (beat = 0; beat < 3; beat++) {
        if (first.beat[beat] != second.beat[beat])
            return 0;
    }
    return 1;
}

#define RING_RECORDS 4096

/* Each chip's records are exactly those of a chip of 2N blocks that sees the
 * whole ring, kept to the pairs whose A it owns, in the same order */
static void compare_with_whole(struct kgl_model *const *chip, struct kgl_model *whole, int delayed,
                               const char *name)
{
    static struct kgl_model_coinc own[RING_RECORDS];
    static struct kgl_model_coinc all[RING_RECORDS];
    int total = take_records(whole, delayed, all, RING_RECORDS);
    int reported = 0;
    int c;

    CHECK_EQ(total < RING_RECORDS, 1);
    for (c = 0; c < 2; c++) {
        int count = take_records(chip[c], delayed, own, RING_RECORDS);
        int next = 0;
        int index;
        int mismatches = 0;

        for (index = 0; index < total; index++) {
            if (!kgl_model_ring_owned(chip[c], all[index].a.block))
                continue;
            if (next >= count || !same_record(&own[next], &all[index]))
                mismatches++;
            next++;
        }
        if (mismatches != 0 || next != count)
            fprintf(stderr, "%s %s records of chip %d: %d of %d differ, %d expected\n", name,
                    delayed ? "delayed" : "prompt", c, mismatches, count, next);
        CHECK_EQ(mismatches, 0);
        CHECK_EQ(count, next);
        CHECK_EQ(kgl_model_global_counter(chip[c], delayed ? KGL_GLOBAL_DELAYED : KGL_GLOBAL_PROMPTS),
                 count);
        reported += count;
    }
    CHECK_EQ(reported, total);
}

static void run_ring_union(int num_blocks, int policy, int swap, int wrap, uint32_t seed,
                           int *prompts)
{
    static struct ring_single single[1200];
    struct kgl_model *chip[2] = {ring_chip(num_blocks, swap), ring_chip(num_blocks, !swap)};
    struct kgl_model *whole = fresh(2 * num_blocks, 14, 512);
    struct kgl_model *all[3] = {chip[0], chip[1], whole};
    uint64_t start = wrap ? KGL_MODEL_COUNT_MASK - 900 : 0;
    uint32_t sent[2] = {0, 0};
    int count;
    int next = 0;
    int block;
    int c;
    char name[64];

    snprintf(name, sizeof name, "ring of 2x%d, policy %d%s%s", num_blocks, policy,
             swap ? ", swapped" : "", wrap ? ", wrap" : "");
    ring_random_state = seed;
    kgl_model_ring_join(chip[0], chip[1]);
    for (c = 0; c < 3; c++) {
        all[c]->global.window = 24;
        all[c]->global.delay = 20;
        all[c]->global.policy = policy;
        all[c]->global.energy_low = 150;
        all[c]->global.energy_high = 650;
        all[c]->global.sync_value = start;
    }

    /* a sparse pair map, one-sided in places */
    for (block = 0; block < 2 * num_blocks; block++) {
        uint64_t row = ~UINT64_C(0);

        if (block % 5 == 1)
            row &= ~(UINT64_C(1) << ((block * 7 + 3) % (2 * num_blocks)));
        if (block % 3 == 0)
            row &= ~(UINT64_C(1) << ((block + num_blocks) % (2 * num_blocks)));
        chip[0]->global.casc_pair_map[block] = row;
        chip[1]->global.casc_pair_map[block] = row;
        whole->global.pair_map[block] = (uint32_t)row;
    }

    for (c = 0; c < 3; c++)
        kgl_model_cycle(all[c], 1);
    CHECK_EQ(kgl_model_count(chip[0]), start);
    CHECK_EQ(kgl_model_count(chip[1]), start);
    CHECK_EQ(kgl_model_ring_linked(chip[0]), 1);

    count = ring_traffic(single, 1200, 2 * num_blocks, 64 * ((start + 300) & KGL_MODEL_COUNT_MASK),
                         24);
    while (next < count) {
        uint64_t now = kgl_model_count(whole);

        while (next < count && kgl_count_difference(single[next].time >> 6, now) <= 4) {
            int global_block = single[next].block;

            ring_inject(chip, global_block, single[next].time, single[next].energy);
            inject(whole, global_block, single[next].time, single[next].energy);
            sent[chip[0]->global.casc_position == global_block / num_blocks ? 0 : 1]++;
            next++;
        }
        ring_cycles(all, 3, 4);
    }
    ring_cycles(all, 3, 4 * 600);
    CHECK_EQ(kgl_model_idle(chip[0]) && kgl_model_idle(chip[1]), 1);
    ring_finish(chip);
    kgl_model_finish(whole);

    compare_with_whole(chip, whole, 0, name);
    compare_with_whole(chip, whole, 1, name);
    CHECK_EQ(kgl_model_global_counter(chip[0], KGL_GLOBAL_KILLED_MULTIPLES) +
                 kgl_model_global_counter(chip[1], KGL_GLOBAL_KILLED_MULTIPLES),
             kgl_model_global_counter(whole, KGL_GLOBAL_KILLED_MULTIPLES));
    CHECK_EQ(kgl_model_global_counter(chip[0], KGL_GLOBAL_WINDOW_OVERFLOWS) +
                 kgl_model_global_counter(chip[1], KGL_GLOBAL_WINDOW_OVERFLOWS),
             kgl_model_global_counter(whole, KGL_GLOBAL_WINDOW_OVERFLOWS));
    CHECK_EQ(kgl_model_global_counter(chip[0], KGL_GLOBAL_DELAY_LINE_DROPS) +
                 kgl_model_global_counter(chip[1], KGL_GLOBAL_DELAY_LINE_DROPS),
             kgl_model_global_counter(whole, KGL_GLOBAL_DELAY_LINE_DROPS));
    for (c = 0; c < 2; c++) {
        CHECK_EQ(kgl_model_casc_counter(chip[c], KGL_CASC_TX_SINGLES), sent[c]);
        CHECK_EQ(kgl_model_casc_counter(chip[c], KGL_CASC_RX_SINGLES), sent[!c]);
        CHECK_EQ(kgl_model_casc_counter(chip[c], KGL_CASC_TX_DROP), 0);
        CHECK_EQ(kgl_model_casc_counter(chip[c], KGL_CASC_RX_LATE), 0);
        CHECK_EQ(kgl_model_casc_counter(chip[c], KGL_CASC_RX_LOST), 0);
        CHECK_EQ(kgl_model_casc_counter(chip[c], KGL_CASC_RX_ERROR), 0);
        CHECK_EQ(kgl_model_casc_counter(chip[c], KGL_CASC_PAIR_LOST), 0);
        CHECK_EQ(kgl_model_warnings(chip[c], KGL_WARN_LATE), 0);
        CHECK_EQ(kgl_model_casc_status(chip[c]), KGL_CASC_STATUS_PEER_IDLE_MASK);
    }
    CHECK_EQ(sent[0] + sent[1], (uint32_t)count);
    *prompts = (int)kgl_model_global_counter(whole, KGL_GLOBAL_PROMPTS);
    kgl_model_free(chip[0]);
    kgl_model_free(chip[1]);
    kgl_model_free(whole);
}

static void test_ring_union(void)
{
    int policy;
    int prompts;

    for (policy = 0; policy < 3; policy++) {
        run_ring_union(16, policy, 0, 0, 11u + (uint32_t)policy, &prompts);
        CHECK_EQ(prompts > 50, 1);
        run_ring_union(16, policy, 1, 1, 23u + (uint32_t)policy, &prompts);
        CHECK_EQ(prompts > 50, 1);
        run_ring_union(4, policy, 0, 1, 37u + (uint32_t)policy, &prompts);
        CHECK_EQ(prompts > 50, 1);
    }
}

/* Joined chips with ENABLE clear behave as two chips alone, and a chip whose
 * peer is off takes its own stream only and shows the time-out */
static void test_ring_disabled(void)
{
    static struct ring_single single[600];
    static struct kgl_model_coinc own[RING_RECORDS];
    static struct kgl_model_coinc alone[RING_RECORDS];
    int enabled;

    for (enabled = 0; enabled < 2; enabled++) {
        struct kgl_model *chip[2] = {fresh(8, 14, 256), fresh(8, 14, 256)};
        struct kgl_model *single_chip[2] = {fresh(8, 14, 256), fresh(8, 14, 256)};
        struct kgl_model *all[4] = {chip[0], chip[1], single_chip[0], single_chip[1]};
        int count;
        int index;
        int c;
        int delayed;

        ring_random_state = 99u + (uint32_t)enabled;
        kgl_model_ring_join(chip[0], chip[1]);
        chip[0]->global.casc_enable = enabled;
        for (c = 0; c < 4; c++) {
            all[c]->global.window = 24;
            all[c]->global.delay = 20;
            all[c]->global.policy = KGL_MODEL_HIGHEST;
        }
        count = ring_traffic(single, 600, 16, 64 * 300, 24);
        for (index = 0; index < count; index++) {
            c = single[index].block / 8;
            inject(chip[c], single[index].block % 8, single[index].time, single[index].energy);
            inject(single_chip[c], single[index].block % 8, single[index].time,
                   single[index].energy);
        }
        ring_cycles(all, 4, 4 * 2000);
        for (c = 0; c < 4; c++)
            kgl_model_finish(all[c]);

        for (c = 0; c < 2; c++) {
            for (delayed = 0; delayed < 2; delayed++) {
                int kept = take_records(chip[c], delayed, own, RING_RECORDS);
                int expected = take_records(single_chip[c], delayed, alone, RING_RECORDS);
                int mismatches = 0;

                CHECK_EQ(kept, expected);
                for (index = 0; index < kept && index < expected; index++)
                    mismatches += !same_record(&own[index], &alone[index]);
                CHECK_EQ(mismatches, 0);
            }
            for (index = 0; index < KGL_GLOBAL_COUNTERS; index++)
                CHECK_EQ(kgl_model_global_counter(chip[c], index),
                         kgl_model_global_counter(single_chip[c], index));
            CHECK_EQ(kgl_model_casc_counter(chip[c], KGL_CASC_RX_SINGLES), 0);
        }
        CHECK_EQ(kgl_model_global_counter(chip[0], KGL_GLOBAL_PROMPTS) > 10, 1);
        CHECK_EQ(kgl_model_ring_linked(chip[0]), 0);
        CHECK_EQ(kgl_model_casc_counter(chip[0], KGL_CASC_TX_SINGLES),
                 enabled ? kgl_model_counter(chip[0], 0, KGL_COUNT_ACCEPTED) +
                               kgl_model_counter(chip[0], 1, KGL_COUNT_ACCEPTED) +
                               kgl_model_counter(chip[0], 2, KGL_COUNT_ACCEPTED) +
                               kgl_model_counter(chip[0], 3, KGL_COUNT_ACCEPTED) +
                               kgl_model_counter(chip[0], 4, KGL_COUNT_ACCEPTED) +
                               kgl_model_counter(chip[0], 5, KGL_COUNT_ACCEPTED) +
                               kgl_model_counter(chip[0], 6, KGL_COUNT_ACCEPTED) +
                               kgl_model_counter(chip[0], 7, KGL_COUNT_ACCEPTED)
                         : 0);
        CHECK_EQ(kgl_model_casc_counter(chip[1], KGL_CASC_TX_SINGLES), 0);
        CHECK_EQ(kgl_model_casc_status(chip[0]), enabled ? KGL_CASC_STATUS_TIMEOUT_MASK : 0);
        CHECK_EQ(kgl_model_casc_status(chip[1]), 0);
        for (c = 0; c < 4; c++)
            kgl_model_free(all[c]);
    }
}

/* Equal positions or different settings split the chips, and each then drops
 * the other's singles as lost */
static void test_ring_split(void)
{
    struct kgl_model *chip[2] = {ring_chip(4, 0), ring_chip(4, 0)};

    kgl_model_ring_join(chip[0], chip[1]);
    CHECK_EQ(kgl_model_casc_status(chip[0]),
             KGL_CASC_STATUS_SPLIT_MASK | KGL_CASC_STATUS_PEER_IDLE_MASK | KGL_CASC_STATUS_TIMEOUT_MASK);
    inject(chip[0], 1, 64 * 1000, 300);
    inject(chip[1], 2, 64 * 1000 + 4, 300);
    inject(chip[1], 3, 64 * 1000 + 8, 300);
    ring_cycles(chip, 2, 4 * 1400);
    ring_finish(chip);
    CHECK_EQ(kgl_model_expect_count(chip[0], KGL_CLASS_PROMPT, 0), 0);
    CHECK_EQ(kgl_model_expect_count(chip[1], KGL_CLASS_PROMPT, 0), 1);
    expect_coinc(chip[1], 0, 2, 3, 64 * 1000 + 4, 4);
    CHECK_EQ(kgl_model_casc_counter(chip[0], KGL_CASC_RX_LOST), 2);
    CHECK_EQ(kgl_model_casc_counter(chip[1], KGL_CASC_RX_LOST), 1);
    CHECK_EQ(kgl_model_casc_counter(chip[0], KGL_CASC_RX_SINGLES), 0);

    chip[1]->global.casc_position = 1;
    CHECK_EQ(kgl_model_ring_linked(chip[0]), 1);
    chip[1]->global.casc_slack = 65;
    CHECK_EQ(kgl_model_ring_linked(chip[0]), 0);
    CHECK_EQ(kgl_model_casc_status(chip[1]) & KGL_CASC_STATUS_SPLIT_MASK,
             KGL_CASC_STATUS_SPLIT_MASK);
    chip[1]->global.casc_slack = 64;
    chip[1]->global.casc_pair_map[7] &= ~UINT64_C(1);
    CHECK_EQ(kgl_model_ring_linked(chip[0]), 0);
    chip[0]->global.casc_pair_map[7] &= ~UINT64_C(1);
    CHECK_EQ(kgl_model_ring_linked(chip[0]), 1);
    kgl_model_free(chip[0]);
    kgl_model_free(chip[1]);
}

/* Digest and check code against the CRC-16 of the XMODEM family, initial value 0xFFFF */
static void test_ring_crc(void)
{
    struct kgl_model *model = fresh(16, 14, 128);
    uint16_t crc = 0xFFFFu;

    crc = kgl_model_casc_crc_word(crc, 0x31323334u);
    crc = kgl_model_casc_crc_word(crc, 0x35363738u);
    CHECK_EQ(crc, 0xA12B);
    CHECK_EQ(kgl_model_casc_digest(model), 0xEC32);
    CHECK_EQ(kgl_model_casc_check_code(UINT64_C(0x12123496ACC7CB95), UINT64_C(0x0123456789AB)),
             0xE553);
    kgl_model_free(model);
    model = fresh(4, 14, 128);
    CHECK_EQ(kgl_model_casc_digest(model), 0x2A3B);
    kgl_model_free(model);
}

static void test_ring_registers(void)
{
    int id0 = kgl_dpi_new(16, 14, 128);
    int id1 = kgl_dpi_new(16, 14, 128);
    int data = 0;
    int address;

    CHECK_EQ(kgl_dpi_apb_read(id0, KGL_REG_CASC_CTRL, &data), 0);
    CHECK_EQ(data, 0);
    CHECK_EQ(kgl_dpi_apb_read(id0, KGL_REG_CASC_SLACK, &data), 0);
    CHECK_EQ(data, 64);
    CHECK_EQ(kgl_dpi_apb_read(id0, KGL_REG_CASC_STATUS, &data), 0);
    CHECK_EQ(data, 0);
    CHECK_EQ(kgl_dpi_apb_read(id0, KGL_REG_CASC_PAIR_MAP_HI(31), &data), 0);
    CHECK_EQ(data, -1);
    CHECK_EQ(kgl_dpi_apb_read(id0, KGL_REG_CASC_PAIR_MAP_LO(32), &data), 1);
    CHECK_EQ(kgl_dpi_apb_read(id0, 0x20C, &data), 1);
    CHECK_EQ(kgl_dpi_apb_read(id0, 0x22C, &data), 1);
    for (address = KGL_REG_CASC_TX_SINGLES; address <= (int)KGL_REG_CASC_PAIR_LOST; address += 4) {
        CHECK_EQ(kgl_dpi_apb_read(id0, address, &data), 0);
        CHECK_EQ(data, 0);
        CHECK_EQ(kgl_dpi_apb_write(id0, address, 0, 0xF), 1);
    }
    CHECK_EQ(kgl_dpi_apb_write(id0, KGL_REG_CASC_STATUS, 0, 0xF), 1);
    CHECK_EQ(kgl_dpi_apb_write(id0, KGL_REG_CASC_PAIR_MAP_HI(32), 0, 0xF), 1);

    /* a slack field outside 48 to 255 is refused, and bits above the field are ignored */
    CHECK_EQ(kgl_dpi_apb_write(id0, KGL_REG_CASC_SLACK, 47, 0xF), 1);
    CHECK_EQ(kgl_dpi_apb_write(id0, KGL_REG_CASC_SLACK, 256, 0xF), 1);
    CHECK_EQ(kgl_dpi_apb_write(id0, KGL_REG_CASC_SLACK, 0x130, 0xF), 0);
    kgl_dpi_cycle(id0, 0);
    CHECK_EQ(kgl_dpi_apb_read(id0, KGL_REG_CASC_SLACK, &data), 0);
    CHECK_EQ(data, 48);
    CHECK_EQ(kgl_dpi_apb_write(id0, KGL_REG_CASC_SLACK, 49, 0xF), 0);
    kgl_dpi_cycle(id0, 0);
    CHECK_EQ(kgl_dpi_apb_read(id0, KGL_REG_CASC_SLACK, &data), 0);
    CHECK_EQ(data, 49);
    CHECK_EQ(kgl_dpi_apb_write(id0, KGL_REG_CASC_SLACK, 255, 0xF), 0);
    CHECK_EQ(kgl_dpi_apb_write(id0, KGL_REG_CASC_PAIR_MAP_HI(5), 0x7FFFFFFF, 0xF), 0);
    kgl_dpi_cycle(id0, 0);
    CHECK_EQ(kgl_dpi_apb_write(id0, KGL_REG_CASC_PAIR_MAP_LO(5), (int)0xFFFFFFFEu, 0xF), 0);
    kgl_dpi_cycle(id0, 0);
    CHECK_EQ(kgl_dpi_apb_read(id0, KGL_REG_CASC_PAIR_MAP_HI(5), &data), 0);
    CHECK_EQ(data, 0x7FFFFFFF);
    CHECK_EQ(kgl_dpi_casc_digest(id0) != kgl_dpi_casc_digest(id1), 1);
    CHECK_EQ(kgl_dpi_apb_write(id0, KGL_REG_CASC_SLACK, 64, 0xF), 0);
    kgl_dpi_cycle(id0, 0);
    CHECK_EQ(kgl_dpi_apb_write(id0, KGL_REG_CASC_PAIR_MAP_LO(5), -1, 0xF), 0);
    kgl_dpi_cycle(id0, 0);
    CHECK_EQ(kgl_dpi_apb_write(id0, KGL_REG_CASC_PAIR_MAP_HI(5), -1, 0xF), 0);
    kgl_dpi_cycle(id0, 0);
    CHECK_EQ(kgl_dpi_casc_digest(id0), 0xEC32);

    /* joined chips with ENABLE set on both see each other idle */
    CHECK_EQ(kgl_dpi_ring_join(id0, id0), 1);
    CHECK_EQ(kgl_dpi_ring_join(id0, 7), 1);
    CHECK_EQ(kgl_dpi_ring_join(id0, id1), 0);
    CHECK_EQ(kgl_dpi_apb_write(id0, KGL_REG_CASC_CTRL, (int)KGL_CASC_CTRL_ENABLE_MASK, 0xF), 0);
    CHECK_EQ(kgl_dpi_apb_write(id1, KGL_REG_CASC_CTRL, 0x7, 0xF), 0);
    kgl_dpi_cycle(id0, 0);
    kgl_dpi_cycle(id1, 0);
    CHECK_EQ(kgl_dpi_apb_read(id1, KGL_REG_CASC_CTRL, &data), 0);
    CHECK_EQ(data, 3);
    CHECK_EQ(kgl_dpi_ring_linked(id0), 1);
    CHECK_EQ(kgl_dpi_ring_owned(id1, 16), 1);
    CHECK_EQ(kgl_dpi_ring_owned(id1, 15), 0);
    CHECK_EQ(kgl_dpi_ring_owned(id0, 15), 1);
    CHECK_EQ(kgl_dpi_apb_read(id0, KGL_REG_CASC_STATUS, &data), 0);
    CHECK_EQ(data, (int)KGL_CASC_STATUS_PEER_IDLE_MASK);
    CHECK_EQ(kgl_dpi_casc_status(id1), (int)KGL_CASC_STATUS_PEER_IDLE_MASK);
    CHECK_EQ(kgl_dpi_casc_counter(id0, KGL_REG_CASC_TX_SINGLES), 0);
    CHECK_EQ(kgl_dpi_casc_check_code(0x12123496ACC7CB95LL, 0x0123456789ABLL), 0xE553);

    /* run-static while running */
    CHECK_EQ(kgl_dpi_apb_write(id0, KGL_REG_CTRL, 1, 0xF), 0);
    kgl_dpi_cycle(id0, 0);
    CHECK_EQ(kgl_dpi_apb_write(id0, KGL_REG_CASC_CTRL, 0, 0xF), 1);
    CHECK_EQ(kgl_dpi_apb_write(id0, KGL_REG_CASC_PAIR_MAP_LO(0), 0, 0xF), 1);
    CHECK_EQ(kgl_dpi_casc_status(id1), 0);
    CHECK_EQ(kgl_dpi_ring_leave(id1), 0);
    CHECK_EQ(kgl_dpi_ring_leave(id0), 1);
    CHECK_EQ(kgl_dpi_ring_linked(id0), 0);
    kgl_dpi_free(id0);
    kgl_dpi_free(id1);
}

int main(void)
{
    int relock;
    int kind;
    int offset;

    test_mwd_single();
    test_mwd_double();
    test_saturation();
    test_cft_division();
    test_reciprocal();
    test_builder();
    test_prompt_pair();
    test_delayed_pair();
    test_policies();
    test_decision_time();
    test_delayed_order();
    test_pair_rules();
    test_wrap();
    test_window_losses();
    test_delay_line_edge(32);
    test_delay_line_edge(63);
    test_delay_line_held();
    test_admission();
    test_relock_bucket(0);
    test_relock_bucket(64);
    test_lanes();
    test_lane_rules(0);
    test_lane_rules(1);
    test_hit_ranges();
    test_baseline();
    test_stuck();
    test_arrival(0);
    test_arrival(1);
    test_commit_locked(0);
    test_commit_locked(1);
    test_sync_drain(-1, 132);
    test_sync_drain(41, 134);
    test_sync_drain(43, 132);
    test_sync_drain(3, 136);
    test_commit_lock_loss(0, 1, 208);
    test_commit_lock_loss(1, 4, 216);
    test_relock_lost(521, 31);
    test_relock_lost(525, 31);
    for (relock = -1; relock < 4; relock++) {
        test_drain_apply_cycle(relock, -1, 1);
        test_drain_apply_cycle(relock, 0, 0);
    }
    test_clear_sample(-1, 0, 0, 0, 528, 32);
    test_clear_sample(-1, 0, 0, 1, 532, 32);
    test_clear_sample(-1, 0, 0, 2, 532, 32);
    test_clear_sample(-1, 0, 0, 3, 530, 32);
    test_clear_sample(433, 524, 0, 1, 532, 32);
    test_clear_sample(433, 520, 0, 2, 532, 32);
    test_clear_sample(433, 524, 0, 3, 530, 32);
    test_clear_sample(433, 521, 1, 0, 528, 31);
    test_clear_sample(433, 525, 1, 0, 528, 31);
    test_clear_sample(433, 526, 2, 0, 528, 31);
    test_clear_sample(433, 523, 3, 0, 528, 31);
    test_clear_sample(433, 527, 3, 0, 528, 31);
    test_clear_sample(513, 520, 0, 1, 532, 32);
    test_clear_sample(513, 532, 0, 0, 532, 31);
    test_relock_early(5, 16, 31);
    test_relock_early(4, 16, 32);
    test_relock_early(13, 16, 31);
    test_relock_early(5, 20, 31);
    for (kind = 0; kind < 3; kind++) {
        for (offset = -2; offset < 2; offset++)
            test_timed_apply_cycle(kind, offset, offset < 0);
    }
    test_packets();
    test_list_cycle();
    test_snapshot_rounds();
    test_rules_over_dpi();
    test_checker();
    test_registers();
    test_ring_equal_times();
    test_ring_wrap();
    test_ring_policies();
    test_ring_owner();
    test_ring_large();
    test_ring_union();
    test_ring_disabled();
    test_ring_split();
    test_ring_crc();
    test_ring_registers();

    printf("model self-test: %d checks, %d failed\n", checks, failures);
    return failures == 0 ? 0 : 1;
}
