/* Register access sequences of the top-level tests, built from the register header */
#include "kgl_regs.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define MAX_ACCESSES 65536
#define READ_ACCESS 1
#define WRITE_ACCESS 0
#define STROBE_ALL 0xF
#define EXPECT_MODEL -1
#define EXPECT_OK 0
#define EXPECT_ERROR 1

/* Pulses of the generator decay with tau = 4.5 samples. */
#define INV_TAU_DEFAULT 13059
#define CFT_FRACTION 102
#define WALK_SHIFT_AT_14_BITS 13
#define DISABLED_CRYSTAL_STRIDE 16u
#define TABLE_PATTERN (-1000)

struct access {
    int kind;
    uint32_t address;
    uint32_t data;
    int strobe;
    int expect;
    int check;
};

struct block_knobs {
    int pedestal[KGL_CHANNELS];
    int gain[KGL_CHANNELS];
    int inv_tau1[KGL_CHANNELS];
    int inv_tau2_channel[KGL_CHANNELS];
    int threshold[KGL_CHANNELS];
    int coarse_offset;
    int singles;
    int reject;
    int snapshot;
    int bypass;
    int holdoff;
    int pair_map;
    int token;
    int double_mwd;
    int inv_tau2;
    int gap;
    int stuck_limit;
    int trap_length;
    int buffer;
};

struct knobs {
    int blocks;
    int width;
    int merge_depth;
    uint32_t mask;
    int m1;
    int m2;
    int trap_length;
    int gap;
    int double_mwd;
    int cft_delay;
    int cft_fraction;
    int baseline_log;
    int arrival_threshold;
    int channel_threshold;
    int inv_tau;
    int window;
    int delay;
    int policy;
    int prompt;
    int delayed;
    int energy_low;
    int energy_high;
    int energy_shift;
    int frame_period;
    int high_water;
    int run_singles;
    int run_snapshot;
    int disabled_crystal;
    int token;
    int buffer;
    int walk;
    int fine_offset;
    uint32_t sync_low;
    uint32_t sync_high;
    struct block_knobs block[KGL_MAX_BLOCKS];
};

static struct access queue[MAX_ACCESSES];
static int head;
static int tail;
static struct knobs knob;
static int knobs_ready;

/* Defaults */

static void default_knobs(void)
{
    int b;
    int c;

    memset(&knob, 0, sizeof knob);
    knob.blocks = (int)KGL_DEFAULT_NUM_BLOCKS;
    knob.width = (int)KGL_DEFAULT_SAMPLE_WIDTH;
    knob.merge_depth = (int)KGL_DEFAULT_MERGE_DEPTH;
    knob.mask = 0xFFFFu;
    knob.m1 = 16;
    knob.m2 = 8;
    knob.trap_length = 16;
    knob.gap = 4;
    knob.cft_delay = 2;
    knob.cft_fraction = CFT_FRACTION;
    knob.baseline_log = 2;
    knob.arrival_threshold = 400;
    knob.channel_threshold = 64;
    knob.inv_tau = INV_TAU_DEFAULT;
    knob.window = 128;
    knob.delay = 256;
    knob.policy = (int)KGL_POLICY_ALL_PAIRS;
    knob.prompt = 1;
    knob.delayed = 1;
    knob.energy_low = 0;
    knob.energy_high = 0xFFFF;
    knob.energy_shift = 3;
    knob.high_water = (int)KGL_HIGH_WATER_RESET;
    knob.run_singles = 1;
    knob.disabled_crystal = -1;
    knob.token = 0;
    knob.buffer = -1;
    knob.walk = TABLE_PATTERN;
    knob.fine_offset = TABLE_PATTERN;
    for (b = 0; b < (int)KGL_MAX_BLOCKS; b++) {
        for (c = 0; c < (int)KGL_CHANNELS; c++) {
            knob.block[b].pedestal[c] = 0;
            knob.block[b].gain[c] = -1;
            knob.block[b].inv_tau1[c] = -1;
            knob.block[b].inv_tau2_channel[c] = -1;
            knob.block[b].threshold[c] = -1;
        }
        knob.block[b].singles = 1;
        knob.block[b].bypass = 1;
        knob.block[b].holdoff = (int)KGL_BLK_HOLDOFF_RESET;
        knob.block[b].pair_map = -1;
        knob.block[b].token = -1;
        knob.block[b].double_mwd = -1;
        knob.block[b].inv_tau2 = -1;
        knob.block[b].gap = -1;
        knob.block[b].trap_length = -1;
        knob.block[b].buffer = -1;
    }
    knobs_ready = 1;
}

static struct knobs *knobs(void)
{
    if (!knobs_ready)
        default_knobs();
    return &knob;
}

/* Queue */

static void push(int kind, uint32_t address, uint32_t data, int strobe, int expect, int check)
{
    struct access *entry;

    if (tail == MAX_ACCESSES) {
        fprintf(stderr, "kgl_top_seq: access queue full\n");
        abort();
    }
    entry = &queue[tail++];
    entry->kind = kind;
    entry->address = address;
    entry->data = data;
    entry->strobe = strobe;
    entry->expect = expect;
    entry->check = check;
}

static void write_reg(uint32_t address, uint32_t data)
{
    push(WRITE_ACCESS, address, data, STROBE_ALL, EXPECT_OK, 0);
}

static void write_refused(uint32_t address, uint32_t data, int strobe)
{
    push(WRITE_ACCESS, address, data, strobe, EXPECT_ERROR, 0);
}

static void read_reg(uint32_t address)
{
    push(READ_ACCESS, address, 0, STROBE_ALL, EXPECT_MODEL, 0);
}

static void read_expect(uint32_t address, uint32_t value)
{
    push(READ_ACCESS, address, value, 0, EXPECT_OK, 1);
}

static void read_refused(uint32_t address)
{
    push(READ_ACCESS, address, 0, 0, EXPECT_ERROR, 0);
}

/* Register values */

static uint32_t scaled(int value_at_14_bits)
{
    int width = knobs()->width;

    if (width >= 14)
        return (uint32_t)value_at_14_bits << (width - 14);
    return (uint32_t)value_at_14_bits >> (14 - width);
}

static uint32_t ctrl_value(int run)
{
    const struct knobs *k = knobs();
    uint32_t value = 0;

    value = kgl_put32(value, KGL_CTRL_RUN_MASK, KGL_CTRL_RUN_SHIFT, (uint32_t)run);
    value = kgl_put32(value, KGL_CTRL_SINGLES_MASK, KGL_CTRL_SINGLES_SHIFT, (uint32_t)k->run_singles);
    value = kgl_put32(value, KGL_CTRL_SNAPSHOT_MASK, KGL_CTRL_SNAPSHOT_SHIFT,
                      (uint32_t)k->run_snapshot);
    return value;
}

/* Per-block settings that fall back to the global knob when negative */
static int block_double(int block)
{
    int value = knobs()->block[block].double_mwd;

    return value >= 0 ? value : knobs()->double_mwd;
}

static int block_inv_tau2(int block, int channel)
{
    int value = knobs()->block[block].inv_tau2_channel[channel];

    if (value < 0)
        value = knobs()->block[block].inv_tau2;
    return value >= 0 ? value : knobs()->inv_tau;
}

/* Per-channel settings that fall back to the block-wide ones when negative */
static uint32_t channel_gain(int block, int channel)
{
    int value = knobs()->block[block].gain[channel];

    return value >= 0 ? (uint32_t)value : KGL_GAIN_ONE;
}

static uint32_t channel_inv_tau1(int block, int channel)
{
    int value = knobs()->block[block].inv_tau1[channel];

    return (uint32_t)(value >= 0 ? value : knobs()->inv_tau);
}

static uint32_t channel_threshold(int block, int channel)
{
    int value = knobs()->block[block].threshold[channel];

    return value >= 0 ? (uint32_t)value : scaled(knobs()->channel_threshold);
}

static uint32_t blk_ctrl_value(int block, int enable)
{
    const struct block_knobs *b = &knobs()->block[block];
    uint32_t value = 0;

    value = kgl_put32(value, KGL_BLK_CTRL_ENABLE_MASK, KGL_BLK_CTRL_ENABLE_SHIFT, (uint32_t)enable);
    value = kgl_put32(value, KGL_BLK_CTRL_DOUBLE_MASK, KGL_BLK_CTRL_DOUBLE_SHIFT,
                      (uint32_t)block_double(block));
    value = kgl_put32(value, KGL_BLK_CTRL_REJECT_MASK, KGL_BLK_CTRL_REJECT_SHIFT, (uint32_t)b->reject);
    value = kgl_put32(value, KGL_BLK_CTRL_SNAPSHOT_MASK, KGL_BLK_CTRL_SNAPSHOT_SHIFT,
                      (uint32_t)b->snapshot);
    value = kgl_put32(value, KGL_BLK_CTRL_SINGLES_MASK, KGL_BLK_CTRL_SINGLES_SHIFT,
                      (uint32_t)b->singles);
    value = kgl_put32(value, KGL_BLK_CTRL_BYPASS_MASK, KGL_BLK_CTRL_BYPASS_SHIFT, (uint32_t)b->bypass);
    return value;
}

static uint32_t windows_value(int block)
{
    const struct knobs *k = knobs();
    int gap = k->block[block].gap >= 0 ? k->block[block].gap : k->gap;
    int length = k->block[block].trap_length >= 0 ? k->block[block].trap_length : k->trap_length;
    uint32_t value = 0;

    value = kgl_put32(value, KGL_WINDOWS_M1_MASK, KGL_WINDOWS_M1_SHIFT, (uint32_t)k->m1);
    value = kgl_put32(value, KGL_WINDOWS_M2_MASK, KGL_WINDOWS_M2_SHIFT, (uint32_t)k->m2);
    value = kgl_put32(value, KGL_WINDOWS_L_MASK, KGL_WINDOWS_L_SHIFT, (uint32_t)length);
    value = kgl_put32(value, KGL_WINDOWS_G_MASK, KGL_WINDOWS_G_SHIFT, (uint32_t)gap);
    return value;
}

static uint32_t cft_value(void)
{
    const struct knobs *k = knobs();
    uint32_t value = 0;

    value = kgl_put32(value, KGL_CFT_D_MASK, KGL_CFT_D_SHIFT, (uint32_t)k->cft_delay);
    value = kgl_put32(value, KGL_CFT_K_MASK, KGL_CFT_K_SHIFT, (uint32_t)k->cft_fraction);
    value = kgl_put32(value, KGL_CFT_WALK_SHIFT_MASK, KGL_CFT_WALK_SHIFT_SHIFT,
                      (uint32_t)(WALK_SHIFT_AT_14_BITS + k->width - 14));
    return value;
}

static uint32_t policy_value(void)
{
    const struct knobs *k = knobs();
    uint32_t value = 0;

    value = kgl_put32(value, KGL_COINC_POLICY_POLICY_MASK, KGL_COINC_POLICY_POLICY_SHIFT,
                      (uint32_t)k->policy);
    value = kgl_put32(value, KGL_COINC_POLICY_PROMPT_MASK, KGL_COINC_POLICY_PROMPT_SHIFT,
                      (uint32_t)k->prompt);
    value = kgl_put32(value, KGL_COINC_POLICY_DELAYED_MASK, KGL_COINC_POLICY_DELAYED_SHIFT,
                      (uint32_t)k->delayed);
    return value;
}

static uint32_t energy_window_value(void)
{
    const struct knobs *k = knobs();
    uint32_t value = 0;

    value = kgl_put32(value, KGL_ENERGY_LOW_MASK, KGL_ENERGY_LOW_SHIFT, (uint32_t)k->energy_low);
    value = kgl_put32(value, KGL_ENERGY_HIGH_MASK, KGL_ENERGY_HIGH_SHIFT, (uint32_t)k->energy_high);
    return value;
}

/* Table contents, the same for every block */

static uint32_t walk_entry(uint32_t index)
{
    if (knobs()->walk != TABLE_PATTERN)
        return (uint32_t)knobs()->walk & KGL_WALK_MASK;
    return (uint32_t)((int)(index * 5u % 17u) - 8) & KGL_WALK_MASK;
}

static uint32_t position_entry(uint32_t index)
{
    uint32_t x = index % 64u;
    uint32_t y = index / 64u;

    return ((16u * (y >> 2) + (x >> 2)) ^ 0x5Au) & KGL_POSITION_MASK;
}

static uint32_t calibration_entry(uint32_t crystal)
{
    uint32_t gain = KGL_GAIN_ONE + crystal * 37u % 1024u - 512u;
    int fine = knobs()->fine_offset != TABLE_PATTERN ? knobs()->fine_offset
                                                        : (int)(crystal * 13u % 33u) - 16;
    uint32_t offset = (uint32_t)fine & 0xFFu;
    uint32_t enable = (int)(crystal % DISABLED_CRYSTAL_STRIDE) == knobs()->disabled_crystal ? 0u : 1u;
    uint32_t value = 0;

    value = kgl_put32(value, KGL_CALIBRATION_GAIN_MASK, KGL_CALIBRATION_GAIN_SHIFT, gain);
    value = kgl_put32(value, KGL_CALIBRATION_OFFSET_MASK, KGL_CALIBRATION_OFFSET_SHIFT, offset);
    value = kgl_put32(value, KGL_CALIBRATION_ENABLE_MASK, KGL_CALIBRATION_ENABLE_SHIFT, enable);
    return value;
}

static uint32_t table_entry(uint32_t table, uint32_t index)
{
    switch (table) {
    case KGL_TABLE_WALK:
        return walk_entry(index);
    case KGL_TABLE_POSITION:
        return position_entry(index);
    default:
        return calibration_entry(index);
    }
}

/* Sequences */

static void seq_reset_values(void)
{
    const struct knobs *k = knobs();
    uint32_t build = kgl_build_value((uint32_t)k->blocks, (uint32_t)k->width, (uint32_t)k->merge_depth);
    uint32_t b;
    uint32_t c;
    uint32_t offset;

    read_expect(KGL_REG_ID, KGL_ID_VALUE);
    read_expect(KGL_REG_BUILD, build);
    read_expect(KGL_REG_CTRL, KGL_CTRL_RESET);
    read_expect(KGL_REG_STATUS, KGL_STATUS_RESET);
    read_expect(KGL_REG_SYNC_VALUE_LO, KGL_SYNC_VALUE_LO_RESET);
    read_expect(KGL_REG_SYNC_VALUE_HI, KGL_SYNC_VALUE_HI_RESET);
    read_expect(KGL_REG_FRAME_PERIOD, KGL_FRAME_PERIOD_RESET);
    read_expect(KGL_REG_FRAME_NUMBER, KGL_FRAME_NUMBER_RESET);
    read_expect(KGL_REG_COMMIT, KGL_COMMIT_RESET);
    read_expect(KGL_REG_COINC_WINDOW, KGL_COINC_WINDOW_RESET);
    read_expect(KGL_REG_COINC_DELAY, KGL_COINC_DELAY_RESET);
    read_expect(KGL_REG_COINC_POLICY, KGL_COINC_POLICY_RESET);
    read_expect(KGL_REG_ENERGY_WINDOW, KGL_ENERGY_WINDOW_RESET);
    read_expect(KGL_REG_ENERGY_SHIFT, KGL_ENERGY_SHIFT_RESET);
    read_expect(KGL_REG_HIGH_WATER, KGL_HIGH_WATER_RESET);
    read_expect(KGL_REG_QUANTUM_PROMPT, KGL_QUANTUM_PROMPT_RESET);
    read_expect(KGL_REG_QUANTUM_DELAYED, KGL_QUANTUM_DELAYED_RESET);
    read_expect(KGL_REG_QUANTUM_SINGLES, KGL_QUANTUM_SINGLES_RESET);
    read_expect(KGL_REG_QUANTUM_SNAPSHOT, KGL_QUANTUM_SNAPSHOT_RESET);
    read_expect(KGL_REG_TABLE_ADDR, KGL_TABLE_ADDR_RESET);
    for (b = 0; b < (uint32_t)k->blocks; b++)
        read_expect(KGL_REG_PAIR_MAP(b), KGL_PAIR_MAP_RESET);
    for (offset = KGL_REG_PROMPTS; offset <= KGL_REG_SYNCS_IGNORED; offset += 4u)
        read_expect(offset, 0);
    read_expect(KGL_REG_CASC_CTRL, KGL_CASC_CTRL_RESET);
    read_expect(KGL_REG_CASC_SLACK, KGL_CASC_SLACK_RESET);
    read_expect(KGL_REG_CASC_STATUS, KGL_CASC_STATUS_RESET);
    for (offset = KGL_REG_CASC_TX_SINGLES; offset <= KGL_REG_CASC_PAIR_LOST; offset += 4u)
        read_expect(offset, 0);
    for (b = 0; b < 2u * (uint32_t)k->blocks; b++) {
        read_expect(KGL_REG_CASC_PAIR_MAP_LO(b), KGL_CASC_PAIR_MAP_RESET);
        read_expect(KGL_REG_CASC_PAIR_MAP_HI(b), KGL_CASC_PAIR_MAP_RESET);
    }

    for (b = 0; b < (uint32_t)k->blocks; b++) {
        read_expect(kgl_block_reg(b, KGL_BLK_CTRL), KGL_BLK_CTRL_RESET);
        read_expect(kgl_block_reg(b, KGL_BLK_WINDOWS), KGL_BLK_WINDOWS_RESET);
        read_expect(kgl_block_reg(b, KGL_BLK_CFT), KGL_BLK_CFT_RESET);
        read_expect(kgl_block_reg(b, KGL_BLK_HOLDOFF), KGL_BLK_HOLDOFF_RESET);
        read_expect(kgl_block_reg(b, KGL_BLK_BASELINE), KGL_BLK_BASELINE_RESET);
        read_expect(kgl_block_reg(b, KGL_BLK_ARRIVAL_THRESH), KGL_BLK_ARRIVAL_THRESH_RESET);
        read_expect(kgl_block_reg(b, KGL_BLK_STUCK_LIMIT), KGL_BLK_STUCK_LIMIT_RESET);
        read_expect(kgl_block_reg(b, KGL_BLK_TOKEN), KGL_BLK_TOKEN_RESET);
        read_expect(kgl_block_reg(b, KGL_BLK_BUFFER),
                    kgl_buffer_reset((uint32_t)k->blocks, (uint32_t)k->merge_depth));
        read_expect(kgl_block_reg(b, KGL_BLK_COARSE_OFFSET), KGL_BLK_COARSE_OFFSET_RESET);
        read_expect(kgl_block_reg(b, KGL_BLK_SNAPSHOT), KGL_BLK_SNAPSHOT_RESET);
        read_expect(kgl_block_reg(b, KGL_BLK_WEIGHT), KGL_BLK_WEIGHT_RESET);
        for (c = 0; c < KGL_CHANNELS; c++) {
            read_expect(kgl_block_reg(b, KGL_BLK_CHANNEL(c)), KGL_BLK_CHANNEL_RESET);
            read_expect(kgl_block_reg(b, KGL_BLK_INV_TAU1(c)), KGL_BLK_INV_TAU_RESET);
            read_expect(kgl_block_reg(b, KGL_BLK_INV_TAU2(c)), KGL_BLK_INV_TAU_RESET);
            read_expect(kgl_block_reg(b, KGL_BLK_THRESH(c)), KGL_BLK_THRESH_RESET);
        }
        read_expect(kgl_block_reg(b, KGL_BLK_STATUS), KGL_BLK_STATUS_RESET);
        for (offset = KGL_BLK_COUNTER_FIRST; offset <= KGL_BLK_COUNTER_LAST; offset += 4u)
            read_expect(kgl_block_reg(b, offset), 0);
    }
}

/* Every case of the error list while the run bit is clear and the chip idle */
static void seq_errors(void)
{
    const struct knobs *k = knobs();
    uint32_t missing = (uint32_t)k->blocks;
    static const uint32_t global_holes[] = {0x02Cu, 0x048u, 0x04Cu, 0x068u, 0x07Cu,
                                            0x118u, 0x20Cu, 0x22Cu, 0x300u, 0x0FFCu};
    static const uint32_t block_holes[] = {0x74u, 0x78u, 0x7Cu, 0xC0u, 0xFCu};
    static const uint32_t read_only[] = {KGL_REG_ID, KGL_REG_BUILD, KGL_REG_STATUS,
                                         KGL_REG_TIME_LO, KGL_REG_TIME_HI, KGL_REG_FRAME_NUMBER,
                                         KGL_REG_PROMPTS, KGL_REG_DELAYED,
                                         KGL_REG_KILLED_MULTIPLES, KGL_REG_WINDOW_OVERFLOWS,
                                         KGL_REG_DELAY_LINE_DROPS, KGL_REG_SYNCS_IGNORED,
                                         KGL_REG_CASC_STATUS, KGL_REG_CASC_TX_SINGLES,
                                         KGL_REG_CASC_TX_DROP, KGL_REG_CASC_RX_SINGLES,
                                         KGL_REG_CASC_RX_LATE, KGL_REG_CASC_RX_LOST,
                                         KGL_REG_CASC_RX_ERROR, KGL_REG_CASC_PAIR_LOST};
    static const int bad_strobes[] = {0x0, 0x1, 0x7, 0xE};
    size_t i;
    uint32_t offset;

    /* outside the map */
    for (i = 0; i < sizeof global_holes / sizeof global_holes[0]; i++) {
        read_refused(global_holes[i]);
        write_refused(global_holes[i], 0xFFFFFFFFu, STROBE_ALL);
    }
    for (i = 0; i < sizeof block_holes / sizeof block_holes[0]; i++) {
        read_refused(kgl_block_reg(0, block_holes[i]));
        write_refused(kgl_block_reg(0, block_holes[i]), 1u, STROBE_ALL);
    }

    /* blocks at or above NUM_BLOCKS */
    if (missing < KGL_MAX_BLOCKS) {
        read_refused(kgl_block_reg(missing, KGL_BLK_CTRL));
        write_refused(kgl_block_reg(missing, KGL_BLK_CTRL), 1u, STROBE_ALL);
        read_refused(kgl_block_reg(missing, KGL_BLK_ACCEPTED));
        read_refused(kgl_block_reg(KGL_MAX_BLOCKS - 1u, KGL_BLK_CTRL));
        read_refused(KGL_REG_PAIR_MAP(missing));
        write_refused(KGL_REG_PAIR_MAP(missing), 0u, STROBE_ALL);
        read_refused(KGL_REG_CASC_PAIR_MAP_LO(2u * missing));
        write_refused(KGL_REG_CASC_PAIR_MAP_HI(2u * missing), 0u, STROBE_ALL);
    }
    read_refused(kgl_block_reg(KGL_MAX_BLOCKS, KGL_BLK_CTRL));

    /* cascade slack outside its range */
    write_refused(KGL_REG_CASC_SLACK, KGL_CASC_SLACK_MIN - 1u, STROBE_ALL);
    write_refused(KGL_REG_CASC_SLACK, KGL_CASC_SLACK_MAX + 1u, STROBE_ALL);

    /* unaligned */
    read_refused(KGL_REG_ID + 1u);
    read_refused(KGL_REG_CTRL + 2u);
    write_refused(KGL_REG_CTRL + 3u, KGL_CTRL_RUN_MASK, STROBE_ALL);
    write_refused(kgl_block_reg(0, KGL_BLK_CTRL) + 1u, KGL_BLK_CTRL_ENABLE_MASK, STROBE_ALL);

    /* read-only registers */
    for (i = 0; i < sizeof read_only / sizeof read_only[0]; i++)
        write_refused(read_only[i], 0x5A5A5A5Au, STROBE_ALL);
    write_refused(kgl_block_reg(0, KGL_BLK_STATUS), 0xFFFFFFFFu, STROBE_ALL);
    for (offset = KGL_BLK_COUNTER_FIRST; offset <= KGL_BLK_COUNTER_LAST; offset += 4u)
        write_refused(kgl_block_reg(missing - 1u, offset), 0x1234u, STROBE_ALL);

    /* partial strobes */
    for (i = 0; i < sizeof bad_strobes / sizeof bad_strobes[0]; i++) {
        write_refused(KGL_REG_CTRL, KGL_CTRL_RUN_MASK, bad_strobes[i]);
        write_refused(KGL_REG_FRAME_PERIOD, 0x11u, bad_strobes[i]);
        write_refused(kgl_block_reg(0, KGL_BLK_HOLDOFF), 0x40u, bad_strobes[i]);
    }

    /* delay rule, with the reset window of 32 */
    write_refused(KGL_REG_COINC_DELAY, 0u, STROBE_ALL);
    write_refused(KGL_REG_COINC_DELAY, KGL_COINC_DELAY_MAX + 1u, STROBE_ALL);
    write_refused(KGL_REG_COINC_DELAY, KGL_COINC_DELAY_MASK, STROBE_ALL);
    write_refused(KGL_REG_COINC_DELAY, 1u, STROBE_ALL);
    write_reg(KGL_REG_COINC_DELAY, 2u);
    write_refused(KGL_REG_COINC_WINDOW, 64u, STROBE_ALL);
    write_reg(KGL_REG_COINC_WINDOW, 63u);
    write_reg(KGL_REG_COINC_DELAY, KGL_COINC_DELAY_MAX);
    write_reg(KGL_REG_COINC_WINDOW, KGL_COINC_WINDOW_RESET);
    write_reg(KGL_REG_COINC_DELAY, KGL_COINC_DELAY_RESET);

    /* table port out of range */
    write_reg(KGL_REG_TABLE_ADDR, kgl_table_addr(3u, 0u, 0u));
    read_refused(KGL_REG_TABLE_DATA);
    write_refused(KGL_REG_TABLE_DATA, 1u, STROBE_ALL);
    if (missing < KGL_MAX_BLOCKS) {
        write_reg(KGL_REG_TABLE_ADDR, kgl_table_addr(KGL_TABLE_WALK, missing, 0u));
        read_refused(KGL_REG_TABLE_DATA);
        write_refused(KGL_REG_TABLE_DATA, 1u, STROBE_ALL);
    }
    write_reg(KGL_REG_TABLE_ADDR, kgl_table_addr(KGL_TABLE_WALK, 0u, KGL_WALK_ENTRIES));
    read_refused(KGL_REG_TABLE_DATA);
    write_refused(KGL_REG_TABLE_DATA, 1u, STROBE_ALL);
    write_reg(KGL_REG_TABLE_ADDR, kgl_table_addr(KGL_TABLE_CALIBRATION, 0u, KGL_CALIBRATION_ENTRIES));
    read_refused(KGL_REG_TABLE_DATA);
    write_refused(KGL_REG_TABLE_DATA, 1u, STROBE_ALL);
    write_reg(KGL_REG_TABLE_ADDR, KGL_TABLE_ADDR_RESET);
}

/* Run-static writes, refused while the run bit is set or the chip is busy. As
 * reads, the same addresses give a run with the same APB timing. */
static void seq_static_writes(int kind, int expect)
{
    const struct knobs *k = knobs();
    uint32_t last = (uint32_t)k->blocks - 1u;
    int check = 0;

    push(kind, KGL_REG_COINC_WINDOW, 16u, STROBE_ALL, expect, check);
    push(kind, KGL_REG_COINC_DELAY, 700u, STROBE_ALL, expect, check);
    push(kind, KGL_REG_COINC_POLICY, KGL_POLICY_KILL_ALL, STROBE_ALL, expect, check);
    push(kind, KGL_REG_ENERGY_WINDOW, 0x10000000u, STROBE_ALL, expect, check);
    push(kind, KGL_REG_ENERGY_SHIFT, 0u, STROBE_ALL, expect, check);
    push(kind, KGL_REG_PAIR_MAP(0), 0u, STROBE_ALL, expect, check);
    push(kind, KGL_REG_PAIR_MAP(last), 1u, STROBE_ALL, expect, check);
    push(kind, kgl_block_reg(0, KGL_BLK_COARSE_OFFSET), 0x1FFu, STROBE_ALL, expect, check);
    push(kind, kgl_block_reg(last, KGL_BLK_COARSE_OFFSET), 0x200u, STROBE_ALL, expect, check);
}

static void seq_blocks(void)
{
    const struct knobs *k = knobs();
    uint32_t commit = 0;
    uint32_t b;
    uint32_t c;

    for (b = 0; b < (uint32_t)k->blocks; b++) {
        const struct block_knobs *block = &k->block[b];

        if (!((k->mask >> b) & 1u))
            continue;
        for (c = 0; c < KGL_CHANNELS; c++) {
            uint32_t channel = 0;

            channel = kgl_put32(channel, KGL_CHANNEL_PEDESTAL_MASK, KGL_CHANNEL_PEDESTAL_SHIFT,
                                (uint32_t)block->pedestal[c]);
            channel = kgl_put32(channel, KGL_CHANNEL_GAIN_MASK, KGL_CHANNEL_GAIN_SHIFT,
                                channel_gain((int)b, (int)c));
            write_reg(kgl_block_reg(b, KGL_BLK_CHANNEL(c)), channel);
            write_reg(kgl_block_reg(b, KGL_BLK_INV_TAU1(c)), channel_inv_tau1((int)b, (int)c));
            if (block_double((int)b))
                write_reg(kgl_block_reg(b, KGL_BLK_INV_TAU2(c)),
                          (uint32_t)block_inv_tau2((int)b, (int)c));
            write_reg(kgl_block_reg(b, KGL_BLK_THRESH(c)), channel_threshold((int)b, (int)c));
        }
        write_reg(kgl_block_reg(b, KGL_BLK_WINDOWS), windows_value((int)b));
        write_reg(kgl_block_reg(b, KGL_BLK_CFT), cft_value());
        write_reg(kgl_block_reg(b, KGL_BLK_HOLDOFF), (uint32_t)block->holdoff);
        write_reg(kgl_block_reg(b, KGL_BLK_BASELINE), (uint32_t)k->baseline_log);
        write_reg(kgl_block_reg(b, KGL_BLK_ARRIVAL_THRESH), scaled(k->arrival_threshold));
        if (block->stuck_limit != 0)
            write_reg(kgl_block_reg(b, KGL_BLK_STUCK_LIMIT), (uint32_t)block->stuck_limit);
        if (block->token >= 0)
            write_reg(kgl_block_reg(b, KGL_BLK_TOKEN), (uint32_t)block->token);
        else if (k->token != 0)
            write_reg(kgl_block_reg(b, KGL_BLK_TOKEN), (uint32_t)k->token);
        if (block->buffer >= 0)
            write_reg(kgl_block_reg(b, KGL_BLK_BUFFER), (uint32_t)block->buffer);
        else if (k->buffer >= 0)
            write_reg(kgl_block_reg(b, KGL_BLK_BUFFER), (uint32_t)k->buffer);
        write_reg(kgl_block_reg(b, KGL_BLK_COARSE_OFFSET),
                  (uint32_t)block->coarse_offset & KGL_COARSE_OFFSET_MASK);
        write_reg(kgl_block_reg(b, KGL_BLK_CTRL), blk_ctrl_value((int)b, 1));
        commit |= 1u << b;
    }
    write_reg(KGL_REG_COMMIT, commit);
}

static void seq_disable(void)
{
    const struct knobs *k = knobs();
    uint32_t commit = 0;
    uint32_t b;

    for (b = 0; b < (uint32_t)k->blocks; b++) {
        if (!((k->mask >> b) & 1u))
            continue;
        write_reg(kgl_block_reg(b, KGL_BLK_CTRL), blk_ctrl_value((int)b, 0));
        commit |= 1u << b;
    }
    write_reg(KGL_REG_COMMIT, commit);
}

static void seq_coinc(void)
{
    const struct knobs *k = knobs();
    uint32_t b;

    /* the largest delay first, so no intermediate pair breaks the delay rule */
    write_reg(KGL_REG_COINC_DELAY, KGL_COINC_DELAY_MAX);
    write_reg(KGL_REG_COINC_WINDOW, (uint32_t)k->window);
    write_reg(KGL_REG_COINC_DELAY, (uint32_t)k->delay);
    write_reg(KGL_REG_COINC_POLICY, policy_value());
    write_reg(KGL_REG_ENERGY_WINDOW, energy_window_value());
    write_reg(KGL_REG_ENERGY_SHIFT, (uint32_t)k->energy_shift);
    write_reg(KGL_REG_HIGH_WATER, (uint32_t)k->high_water);
    write_reg(KGL_REG_FRAME_PERIOD, (uint32_t)k->frame_period);
    for (b = 0; b < (uint32_t)k->blocks; b++) {
        if (k->block[b].pair_map != -1)
            write_reg(KGL_REG_PAIR_MAP(b), (uint32_t)k->block[b].pair_map);
    }
}

static void seq_tables(int check)
{
    const struct knobs *k = knobs();
    static const uint32_t tables[] = {KGL_TABLE_WALK, KGL_TABLE_POSITION, KGL_TABLE_CALIBRATION};
    uint32_t b;
    size_t t;
    uint32_t index;

    for (b = 0; b < (uint32_t)k->blocks; b++) {
        if (!((k->mask >> b) & 1u))
            continue;
        for (t = 0; t < sizeof tables / sizeof tables[0]; t++) {
            uint32_t entries = kgl_table_entries(tables[t]);

            write_reg(KGL_REG_TABLE_ADDR, kgl_table_addr(tables[t], b, 0u));
            for (index = 0; index < entries; index++) {
                if (check)
                    read_expect(KGL_REG_TABLE_DATA, table_entry(tables[t], index));
                else
                    write_reg(KGL_REG_TABLE_DATA, table_entry(tables[t], index));
            }
        }
    }
}

/* A few entries of every table, read back through the auto-increment */
static void seq_table_spot_check(void)
{
    const struct knobs *k = knobs();
    uint32_t b;
    uint32_t index;

    for (b = 0; b < (uint32_t)k->blocks; b++) {
        if (!((k->mask >> b) & 1u))
            continue;
        write_reg(KGL_REG_TABLE_ADDR, kgl_table_addr(KGL_TABLE_WALK, b, 30u));
        read_expect(KGL_REG_TABLE_DATA, walk_entry(30u));
        read_expect(KGL_REG_TABLE_DATA, walk_entry(31u));
        write_reg(KGL_REG_TABLE_ADDR, kgl_table_addr(KGL_TABLE_POSITION, b, 4093u));
        for (index = 4093u; index < KGL_POSITION_ENTRIES; index++)
            read_expect(KGL_REG_TABLE_DATA, position_entry(index));
        write_reg(KGL_REG_TABLE_ADDR, kgl_table_addr(KGL_TABLE_CALIBRATION, b, 0u));
        for (index = 0; index < 4u; index++)
            read_expect(KGL_REG_TABLE_DATA, calibration_entry(index));
        read_expect(KGL_REG_TABLE_ADDR, kgl_table_addr(KGL_TABLE_CALIBRATION, b, 4u));
    }
}

static void seq_counters(void)
{
    const struct knobs *k = knobs();
    uint32_t b;
    uint32_t offset;

    for (b = 0; b < (uint32_t)k->blocks; b++) {
        for (offset = KGL_BLK_COUNTER_FIRST; offset <= KGL_BLK_COUNTER_LAST; offset += 4u)
            read_reg(kgl_block_reg(b, offset));
        read_reg(kgl_block_reg(b, KGL_BLK_STATUS));
    }
    for (offset = KGL_REG_PROMPTS; offset <= KGL_REG_SYNCS_IGNORED; offset += 4u)
        read_reg(offset);
    read_reg(KGL_REG_STATUS);
    read_reg(KGL_REG_COMMIT);
}

static void seq_shadows(void)
{
    const struct knobs *k = knobs();
    uint32_t b;

    for (b = 0; b < (uint32_t)k->blocks; b++) {
        read_reg(kgl_block_reg(b, KGL_BLK_CTRL));
        read_reg(kgl_block_reg(b, KGL_BLK_WINDOWS));
        read_reg(kgl_block_reg(b, KGL_BLK_CHANNEL(3)));
        read_reg(kgl_block_reg(b, KGL_BLK_COARSE_OFFSET));
    }
    read_reg(KGL_REG_CTRL);
    read_reg(KGL_REG_COINC_WINDOW);
    read_reg(KGL_REG_COINC_DELAY);
    read_reg(KGL_REG_COINC_POLICY);
    read_reg(KGL_REG_ENERGY_WINDOW);
    read_reg(KGL_REG_ENERGY_SHIFT);
    read_reg(KGL_REG_PAIR_MAP(0));
}

/* DPI entry points */

int kgl_seq_set(const char *key, int value)
{
    struct knobs *k = knobs();
    int b;

    if (strcmp(key, "defaults") == 0) {
        default_knobs();
        return 0;
    }
    if (strcmp(key, "blocks") == 0)
        k->blocks = value;
    else if (strcmp(key, "width") == 0)
        k->width = value;
    else if (strcmp(key, "merge_depth") == 0)
        k->merge_depth = value;
    else if (strcmp(key, "mask") == 0)
        k->mask = (uint32_t)value;
    else if (strcmp(key, "m1") == 0)
        k->m1 = value;
    else if (strcmp(key, "m2") == 0)
        k->m2 = value;
    else if (strcmp(key, "trap_length") == 0)
        k->trap_length = value;
    else if (strcmp(key, "gap") == 0)
        k->gap = value;
    else if (strcmp(key, "double") == 0)
        k->double_mwd = value;
    else if (strcmp(key, "cft_delay") == 0)
        k->cft_delay = value;
    else if (strcmp(key, "cft_fraction") == 0)
        k->cft_fraction = value;
    else if (strcmp(key, "baseline") == 0)
        k->baseline_log = value;
    else if (strcmp(key, "arrival_threshold") == 0)
        k->arrival_threshold = value;
    else if (strcmp(key, "channel_threshold") == 0)
        k->channel_threshold = value;
    else if (strcmp(key, "window") == 0)
        k->window = value;
    else if (strcmp(key, "delay") == 0)
        k->delay = value;
    else if (strcmp(key, "policy") == 0)
        k->policy = value;
    else if (strcmp(key, "prompt") == 0)
        k->prompt = value;
    else if (strcmp(key, "delayed") == 0)
        k->delayed = value;
    else if (strcmp(key, "energy_low") == 0)
        k->energy_low = value;
    else if (strcmp(key, "energy_high") == 0)
        k->energy_high = value;
    else if (strcmp(key, "energy_shift") == 0)
        k->energy_shift = value;
    else if (strcmp(key, "frame_period") == 0)
        k->frame_period = value;
    else if (strcmp(key, "high_water") == 0)
        k->high_water = value;
    else if (strcmp(key, "run_singles") == 0)
        k->run_singles = value;
    else if (strcmp(key, "run_snapshot") == 0)
        k->run_snapshot = value;
    else if (strcmp(key, "disabled_crystal") == 0)
        k->disabled_crystal = value;
    else if (strcmp(key, "token") == 0)
        k->token = value;
    else if (strcmp(key, "buffer") == 0)
        k->buffer = value;
    else if (strcmp(key, "walk") == 0)
        k->walk = value;
    else if (strcmp(key, "fine_offset") == 0)
        k->fine_offset = value;
    else if (strcmp(key, "sync_low") == 0)
        k->sync_low = (uint32_t)value;
    else if (strcmp(key, "sync_high") == 0)
        k->sync_high = (uint32_t)value;
    else if (strcmp(key, "holdoff") == 0 || strcmp(key, "reject") == 0 ||
             strcmp(key, "singles") == 0 || strcmp(key, "bypass") == 0 ||
             strcmp(key, "snapshot") == 0) {
        for (b = 0; b < (int)KGL_MAX_BLOCKS; b++) {
            if (key[0] == 'h')
                k->block[b].holdoff = value;
            else if (key[0] == 'r')
                k->block[b].reject = value;
            else if (key[1] == 'i')
                k->block[b].singles = value;
            else if (key[0] == 'b')
                k->block[b].bypass = value;
            else
                k->block[b].snapshot = value;
        }
    } else
        return -1;
    return 0;
}

int kgl_seq_set_block(int block, const char *key, int value)
{
    struct block_knobs *b;

    if (block < 0 || block >= (int)KGL_MAX_BLOCKS)
        return -1;
    b = &knobs()->block[block];
    if (strncmp(key, "pedestal", 8) == 0 && key[8] >= '0' && key[8] <= '3' && key[9] == '\0')
        b->pedestal[key[8] - '0'] = value;
    else if (strncmp(key, "gain", 4) == 0 && key[4] >= '0' && key[4] <= '3' && key[5] == '\0')
        b->gain[key[4] - '0'] = value;
    else if (strncmp(key, "inv_tau1_", 9) == 0 && key[9] >= '0' && key[9] <= '3' && key[10] == '\0')
        b->inv_tau1[key[9] - '0'] = value;
    else if (strncmp(key, "inv_tau2_", 9) == 0 && key[9] >= '0' && key[9] <= '3' && key[10] == '\0')
        b->inv_tau2_channel[key[9] - '0'] = value;
    else if (strncmp(key, "threshold", 9) == 0 && key[9] >= '0' && key[9] <= '3' && key[10] == '\0')
        b->threshold[key[9] - '0'] = value;
    else if (strcmp(key, "coarse_offset") == 0)
        b->coarse_offset = value;
    else if (strcmp(key, "singles") == 0)
        b->singles = value;
    else if (strcmp(key, "reject") == 0)
        b->reject = value;
    else if (strcmp(key, "snapshot") == 0)
        b->snapshot = value;
    else if (strcmp(key, "bypass") == 0)
        b->bypass = value;
    else if (strcmp(key, "holdoff") == 0)
        b->holdoff = value;
    else if (strcmp(key, "pair_map") == 0)
        b->pair_map = value;
    else if (strcmp(key, "token") == 0)
        b->token = value;
    else if (strcmp(key, "double") == 0)
        b->double_mwd = value;
    else if (strcmp(key, "inv_tau2") == 0)
        b->inv_tau2 = value;
    else if (strcmp(key, "gap") == 0)
        b->gap = value;
    else if (strcmp(key, "stuck_limit") == 0)
        b->stuck_limit = value;
    else if (strcmp(key, "trap_length") == 0)
        b->trap_length = value;
    else if (strcmp(key, "buffer") == 0)
        b->buffer = value;
    else
        return -1;
    return 0;
}

/* Appends the accesses of a named sequence; returns their number, or -1 */
int kgl_seq_build(const char *name)
{
    int before = tail - head;

    if (head == tail)
        head = tail = 0;
    if (strcmp(name, "reset_values") == 0)
        seq_reset_values();
    else if (strcmp(name, "errors") == 0)
        seq_errors();
    else if (strcmp(name, "static_refused") == 0)
        seq_static_writes(WRITE_ACCESS, EXPECT_ERROR);
    else if (strcmp(name, "static_any") == 0)
        seq_static_writes(WRITE_ACCESS, EXPECT_MODEL);
    else if (strcmp(name, "static_reads") == 0)
        seq_static_writes(READ_ACCESS, EXPECT_OK);
    else if (strcmp(name, "blocks") == 0)
        seq_blocks();
    else if (strcmp(name, "disable") == 0)
        seq_disable();
    else if (strcmp(name, "coinc") == 0)
        seq_coinc();
    else if (strcmp(name, "tables") == 0)
        seq_tables(0);
    else if (strcmp(name, "tables_check") == 0)
        seq_tables(1);
    else if (strcmp(name, "table_spot_check") == 0)
        seq_table_spot_check();
    else if (strcmp(name, "counters") == 0)
        seq_counters();
    else if (strcmp(name, "shadows") == 0)
        seq_shadows();
    else if (strcmp(name, "run") == 0)
        write_reg(KGL_REG_CTRL, ctrl_value(1));
    else if (strcmp(name, "stop") == 0)
        write_reg(KGL_REG_CTRL, ctrl_value(0));
    else if (strcmp(name, "sync_value") == 0) {
        write_reg(KGL_REG_SYNC_VALUE_LO, knobs()->sync_low);
        write_reg(KGL_REG_SYNC_VALUE_HI, knobs()->sync_high & KGL_SYNC_VALUE_HI_MASK);
    } else if (strcmp(name, "status") == 0)
        read_reg(KGL_REG_STATUS);
    else if (strcmp(name, "time") == 0) {
        read_reg(KGL_REG_TIME_LO);
        read_reg(KGL_REG_TIME_HI);
    } else
        return -1;
    return tail - head - before;
}

/* Pops the next access; returns 0 when the queue is empty */
int kgl_seq_next(int *kind, int *address, int *data, int *strobe, int *expect, int *check)
{
    const struct access *entry;

    if (head == tail)
        return 0;
    entry = &queue[head++];
    *kind = entry->kind;
    *address = (int)entry->address;
    *data = (int)entry->data;
    *strobe = entry->strobe;
    *expect = entry->expect;
    *check = entry->check;
    return 1;
}

/* Register classes that the end-of-run comparison treats apart */
int kgl_seq_register_class(int address)
{
    uint32_t where = (uint32_t)address;
    uint32_t offset;

    if (where == KGL_REG_STATUS)
        return 6;
    if (where < KGL_BLOCK_BASE(0))
        return 0;
    offset = (where - KGL_BLOCK_BASE(0)) % KGL_BLOCK_SPAN;
    switch (offset) {
    case KGL_BLK_ACCEPTED:
        return 1;
    case KGL_BLK_BUFFER_FULL_DROP:
    case KGL_BLK_LOSS:
        return 2;
    case KGL_BLK_SINGLES_LIST_DROP:
        return 3;
    case KGL_BLK_SNAPSHOT_DROP:
        return 4;
    case KGL_BLK_STATUS:
        return 5;
    default:
        return 0;
    }
}

/* Block and counter index of a per-block counter address, -1 otherwise */
int kgl_seq_counter_block(int address)
{
    uint32_t where = (uint32_t)address;

    if (where < KGL_BLOCK_BASE(0))
        return -1;
    return (int)((where - KGL_BLOCK_BASE(0)) / KGL_BLOCK_SPAN);
}

int kgl_seq_counter_address(int block, const char *name)
{
    static const char *const names[] = {"accepted", "pileup", "drain_loss", "admission_drop",
                                        "buffer_full_drop", "late_drop", "invalid_energy",
                                        "disabled_crystal", "no_time", "dead_time", "tag_errors",
                                        "overrange", "stuck_events", "singles_list_drop",
                                        "snapshot_drop", "loss"};
    size_t i;

    for (i = 0; i < sizeof names / sizeof names[0]; i++) {
        if (strcmp(name, names[i]) == 0)
            return (int)kgl_block_reg((uint32_t)block, KGL_BLK_COUNTER_FIRST + 4u * (uint32_t)i);
    }
    if (strcmp(name, "status") == 0)
        return (int)kgl_block_reg((uint32_t)block, KGL_BLK_STATUS);
    return -1;
}

int kgl_seq_global_address(const char *name)
{
    if (strcmp(name, "status") == 0)
        return (int)KGL_REG_STATUS;
    if (strcmp(name, "ctrl") == 0)
        return (int)KGL_REG_CTRL;
    if (strcmp(name, "time_lo") == 0)
        return (int)KGL_REG_TIME_LO;
    if (strcmp(name, "time_hi") == 0)
        return (int)KGL_REG_TIME_HI;
    if (strcmp(name, "frame_number") == 0)
        return (int)KGL_REG_FRAME_NUMBER;
    if (strcmp(name, "syncs_ignored") == 0)
        return (int)KGL_REG_SYNCS_IGNORED;
    if (strcmp(name, "killed_multiples") == 0)
        return (int)KGL_REG_KILLED_MULTIPLES;
    if (strcmp(name, "prompts") == 0)
        return (int)KGL_REG_PROMPTS;
    if (strcmp(name, "delayed") == 0)
        return (int)KGL_REG_DELAYED;
    if (strcmp(name, "window_overflows") == 0)
        return (int)KGL_REG_WINDOW_OVERFLOWS;
    if (strcmp(name, "delay_line_drops") == 0)
        return (int)KGL_REG_DELAY_LINE_DROPS;
    if (strcmp(name, "commit") == 0)
        return (int)KGL_REG_COMMIT;
    if (strcmp(name, "frame_period") == 0)
        return (int)KGL_REG_FRAME_PERIOD;
    if (strcmp(name, "table_addr") == 0)
        return (int)KGL_REG_TABLE_ADDR;
    if (strcmp(name, "table_data") == 0)
        return (int)KGL_REG_TABLE_DATA;
    return -1;
}

/* Packet fields for the stream parser */
int kgl_seq_packet_type(long long header)
{
    return (int)kgl_pkt_type((uint64_t)header);
}

int kgl_seq_packet_length(long long header)
{
    return (int)kgl_pkt_length((uint64_t)header);
}

int kgl_seq_packet_block(long long header)
{
    return (int)kgl_pkt_block((uint64_t)header);
}

int kgl_seq_expected_length(int type, int num_blocks)
{
    switch ((uint32_t)type) {
    case KGL_PKT_SINGLE:
        return (int)KGL_PKT_SINGLE_BEATS;
    case KGL_PKT_PROMPT:
    case KGL_PKT_DELAYED:
        return (int)KGL_PKT_COINC_BEATS;
    case KGL_PKT_FRAME_MARK:
        return (int)KGL_PKT_FRAME_MARK_BEATS(num_blocks);
    case KGL_PKT_SNAPSHOT:
        return 0;
    default:
        return -1;
    }
}

long long kgl_seq_single_time(long long beat)
{
    return (long long)kgl_get64((uint64_t)beat, KGL_SINGLE_TIME_MASK, KGL_SINGLE_TIME_SHIFT);
}

int kgl_seq_time_before(long long a, long long b)
{
    return kgl_time_before((uint64_t)a, (uint64_t)b);
}
