/* DPI-C entry points of the reference model */
#include "kgl_model.h"
#include "kgl_regs.h"

#include <stdlib.h>
#include <string.h>

#define MAX_HANDLES 8
#define WRITE_QUEUE 4

struct write {
    uint32_t address;
    uint32_t data;
};

struct handle {
    struct kgl_model *model;
    struct write queue[WRITE_QUEUE];
    int writes;
    uint32_t table_address;
    uint32_t time_high;
    uint32_t shadow[KGL_MAX_BLOCKS][KGL_BLK_STATUS / 4];
    uint32_t global_word[KGL_REG_CASC_PAIR_MAP_HI(KGL_MODEL_RING_BLOCKS - 1) / 4 + 1];
};

static struct handle handles[MAX_HANDLES];
static int current_id = -1;

static struct handle *handle_of(int id)
{
    if (id < 0 || id >= MAX_HANDLES || handles[id].model == NULL)
        return NULL;
    return &handles[id];
}

static struct kgl_model *model_of(int id)
{
    struct handle *handle = handle_of(id);

    return handle == NULL ? NULL : handle->model;
}

/* Register map */

enum access {
    ACCESS_NONE,
    ACCESS_RW,
    ACCESS_RO,
    ACCESS_SH,
    ACCESS_RS,
    ACCESS_W1S
};

static uint32_t block_field_mask(uint32_t offset)
{
    switch (offset) {
    case KGL_BLK_CTRL:
        return 0x3Fu;
    case KGL_BLK_WINDOWS:
        return KGL_WINDOWS_M1_MASK | KGL_WINDOWS_M2_MASK | KGL_WINDOWS_L_MASK | KGL_WINDOWS_G_MASK;
    case KGL_BLK_CFT:
        return KGL_CFT_D_MASK | KGL_CFT_K_MASK | KGL_CFT_WALK_SHIFT_MASK;
    case KGL_BLK_HOLDOFF:
        return KGL_HOLDOFF_H_MASK;
    case KGL_BLK_BASELINE:
        return KGL_BASELINE_B_MASK;
    case KGL_BLK_ARRIVAL_THRESH:
        return KGL_ARRIVAL_THRESH_MASK;
    case KGL_BLK_STUCK_LIMIT:
        return KGL_STUCK_LIMIT_MASK;
    case KGL_BLK_TOKEN:
        return KGL_TOKEN_RATE_MASK | KGL_TOKEN_DEPTH_MASK;
    case KGL_BLK_BUFFER:
        return KGL_BUFFER_RESERVED_MASK | KGL_BUFFER_CAP_MASK;
    case KGL_BLK_COARSE_OFFSET:
        return KGL_COARSE_OFFSET_MASK;
    case KGL_BLK_SNAPSHOT:
        return KGL_SNAPSHOT_PRE_MASK | KGL_SNAPSHOT_POST_MASK | KGL_SNAPSHOT_PRESCALE_MASK;
    case KGL_BLK_WEIGHT:
        return KGL_WEIGHT_SINGLES_MASK | KGL_WEIGHT_SNAPSHOT_MASK;
    default:
        break;
    }
    if (offset >= KGL_BLK_CHANNEL(0) && offset <= KGL_BLK_CHANNEL(3))
        return 0xFFFFFFFFu;
    if (offset >= KGL_BLK_INV_TAU1(0) && offset <= KGL_BLK_INV_TAU2(3))
        return KGL_INV_TAU_MASK;
    if (offset >= KGL_BLK_THRESH(0) && offset <= KGL_BLK_THRESH(3))
        return KGL_THRESH_MASK;
    return 0;
}

static enum access block_access(uint32_t offset)
{
    if (offset == KGL_BLK_COARSE_OFFSET)
        return ACCESS_RS;
    if (offset < KGL_BLK_STATUS)
        return ACCESS_SH;
    if (offset == KGL_BLK_STATUS || (offset >= KGL_BLK_COUNTER_FIRST && offset <= KGL_BLK_COUNTER_LAST))
        return ACCESS_RO;
    return ACCESS_NONE;
}

static enum access global_access(uint32_t address)
{
    switch (address) {
    case KGL_REG_ID:
    case KGL_REG_BUILD:
    case KGL_REG_STATUS:
    case KGL_REG_TIME_LO:
    case KGL_REG_TIME_HI:
    case KGL_REG_FRAME_NUMBER:
    case KGL_REG_PROMPTS:
    case KGL_REG_DELAYED:
    case KGL_REG_KILLED_MULTIPLES:
    case KGL_REG_WINDOW_OVERFLOWS:
    case KGL_REG_DELAY_LINE_DROPS:
    case KGL_REG_SYNCS_IGNORED:
    case KGL_REG_CASC_STATUS:
    case KGL_REG_CASC_TX_SINGLES:
    case KGL_REG_CASC_TX_DROP:
    case KGL_REG_CASC_RX_SINGLES:
    case KGL_REG_CASC_RX_LATE:
    case KGL_REG_CASC_RX_LOST:
    case KGL_REG_CASC_RX_ERROR:
    case KGL_REG_CASC_PAIR_LOST:
        return ACCESS_RO;
    case KGL_REG_CTRL:
    case KGL_REG_SYNC_VALUE_LO:
    case KGL_REG_SYNC_VALUE_HI:
    case KGL_REG_FRAME_PERIOD:
    case KGL_REG_HIGH_WATER:
    case KGL_REG_TABLE_ADDR:
    case KGL_REG_TABLE_DATA:
        return ACCESS_RW;
    case KGL_REG_COMMIT:
        return ACCESS_W1S;
    case KGL_REG_COINC_WINDOW:
    case KGL_REG_COINC_DELAY:
    case KGL_REG_COINC_POLICY:
    case KGL_REG_ENERGY_WINDOW:
    case KGL_REG_ENERGY_SHIFT:
    case KGL_REG_CASC_CTRL:
    case KGL_REG_CASC_SLACK:
        return ACCESS_RS;
    case KGL_REG_QUANTUM_PROMPT:
    case KGL_REG_QUANTUM_DELAYED:
    case KGL_REG_QUANTUM_SINGLES:
    case KGL_REG_QUANTUM_SNAPSHOT:
        return ACCESS_SH;
    default:
        break;
    }
    if (address >= KGL_REG_PAIR_MAP(0) && address <= KGL_REG_PAIR_MAP(KGL_MAX_BLOCKS - 1))
        return ACCESS_RS;
    if (address >= KGL_REG_CASC_PAIR_MAP_LO(0) &&
        address <= KGL_REG_CASC_PAIR_MAP_HI(KGL_MODEL_RING_BLOCKS - 1))
        return ACCESS_RS;
    return ACCESS_NONE;
}

static uint32_t global_field_mask(uint32_t address)
{
    switch (address) {
    case KGL_REG_CTRL:
        return KGL_CTRL_RUN_MASK | KGL_CTRL_SINGLES_MASK | KGL_CTRL_SNAPSHOT_MASK;
    case KGL_REG_SYNC_VALUE_HI:
        return KGL_SYNC_VALUE_HI_MASK;
    case KGL_REG_COINC_WINDOW:
        return KGL_COINC_WINDOW_MASK;
    case KGL_REG_COINC_DELAY:
        return KGL_COINC_DELAY_MASK;
    case KGL_REG_COINC_POLICY:
        return KGL_COINC_POLICY_POLICY_MASK | KGL_COINC_POLICY_PROMPT_MASK |
               KGL_COINC_POLICY_DELAYED_MASK;
    case KGL_REG_ENERGY_SHIFT:
        return KGL_ENERGY_SHIFT_MASK;
    case KGL_REG_HIGH_WATER:
        return KGL_HIGH_WATER_MASK;
    case KGL_REG_QUANTUM_PROMPT:
    case KGL_REG_QUANTUM_DELAYED:
    case KGL_REG_QUANTUM_SINGLES:
    case KGL_REG_QUANTUM_SNAPSHOT:
        return KGL_QUANTUM_MASK;
    case KGL_REG_TABLE_ADDR:
        return KGL_TABLE_ADDR_INDEX_MASK | KGL_TABLE_ADDR_BLOCK_MASK | KGL_TABLE_ADDR_TABLE_MASK;
    case KGL_REG_CASC_CTRL:
        return KGL_CASC_CTRL_ENABLE_MASK | KGL_CASC_CTRL_POSITION_MASK;
    case KGL_REG_CASC_SLACK:
        return 0x000000FFu;
    default:
        return 0xFFFFFFFFu;
    }
}

/* Decoding of configuration words into the model */

static void decode_block(struct kgl_model *model, uint32_t block, uint32_t offset, uint32_t value)
{
    struct kgl_model_block_config *config = kgl_model_shadow(model, (int)block);
    int c;

    switch (offset) {
    case KGL_BLK_CTRL:
        config->enable = (int)kgl_get32(value, KGL_BLK_CTRL_ENABLE_MASK, KGL_BLK_CTRL_ENABLE_SHIFT);
        config->double_mwd = (int)kgl_get32(value, KGL_BLK_CTRL_DOUBLE_MASK, KGL_BLK_CTRL_DOUBLE_SHIFT);
        config->reject = (int)kgl_get32(value, KGL_BLK_CTRL_REJECT_MASK, KGL_BLK_CTRL_REJECT_SHIFT);
        config->snapshot =
            (int)kgl_get32(value, KGL_BLK_CTRL_SNAPSHOT_MASK, KGL_BLK_CTRL_SNAPSHOT_SHIFT);
        config->singles = (int)kgl_get32(value, KGL_BLK_CTRL_SINGLES_MASK, KGL_BLK_CTRL_SINGLES_SHIFT);
        config->bypass = (int)kgl_get32(value, KGL_BLK_CTRL_BYPASS_MASK, KGL_BLK_CTRL_BYPASS_SHIFT);
        return;
    case KGL_BLK_WINDOWS:
        config->m1 = (int)kgl_get32(value, KGL_WINDOWS_M1_MASK, KGL_WINDOWS_M1_SHIFT);
        config->m2 = (int)kgl_get32(value, KGL_WINDOWS_M2_MASK, KGL_WINDOWS_M2_SHIFT);
        config->trap_length = (int)kgl_get32(value, KGL_WINDOWS_L_MASK, KGL_WINDOWS_L_SHIFT);
        config->gap = (int)kgl_get32(value, KGL_WINDOWS_G_MASK, KGL_WINDOWS_G_SHIFT);
        return;
    case KGL_BLK_CFT:
        config->cft_delay = (int)kgl_get32(value, KGL_CFT_D_MASK, KGL_CFT_D_SHIFT);
        config->cft_fraction = (int)kgl_get32(value, KGL_CFT_K_MASK, KGL_CFT_K_SHIFT);
        config->walk_shift = (int)kgl_get32(value, KGL_CFT_WALK_SHIFT_MASK, KGL_CFT_WALK_SHIFT_SHIFT);
        return;
    case KGL_BLK_HOLDOFF:
        config->holdoff = (int)kgl_get32(value, KGL_HOLDOFF_H_MASK, KGL_HOLDOFF_H_SHIFT);
        return;
    case KGL_BLK_BASELINE:
        config->baseline_log = (int)kgl_get32(value, KGL_BASELINE_B_MASK, KGL_BASELINE_B_SHIFT);
        return;
    case KGL_BLK_ARRIVAL_THRESH:
        config->arrival_threshold =
            kgl_get32(value, KGL_ARRIVAL_THRESH_MASK, KGL_ARRIVAL_THRESH_SHIFT);
        return;
    case KGL_BLK_STUCK_LIMIT:
        config->stuck_limit = (int)kgl_get32(value, KGL_STUCK_LIMIT_MASK, KGL_STUCK_LIMIT_SHIFT);
        return;
    case KGL_BLK_TOKEN:
        config->token_rate = (int)kgl_get32(value, KGL_TOKEN_RATE_MASK, KGL_TOKEN_RATE_SHIFT);
        config->token_depth = (int)kgl_get32(value, KGL_TOKEN_DEPTH_MASK, KGL_TOKEN_DEPTH_SHIFT);
        return;
    case KGL_BLK_BUFFER:
        config->reserved = (int)kgl_get32(value, KGL_BUFFER_RESERVED_MASK, KGL_BUFFER_RESERVED_SHIFT);
        config->cap = (int)kgl_get32(value, KGL_BUFFER_CAP_MASK, KGL_BUFFER_CAP_SHIFT);
        return;
    case KGL_BLK_COARSE_OFFSET:
        kgl_model_global(model)->coarse_offset[block] =
            kgl_get32(value, KGL_COARSE_OFFSET_MASK, KGL_COARSE_OFFSET_SHIFT);
        return;
    case KGL_BLK_SNAPSHOT:
        config->snap_pre = (int)kgl_get32(value, KGL_SNAPSHOT_PRE_MASK, KGL_SNAPSHOT_PRE_SHIFT);
        config->snap_post = (int)kgl_get32(value, KGL_SNAPSHOT_POST_MASK, KGL_SNAPSHOT_POST_SHIFT);
        config->snap_prescale =
            (int)kgl_get32(value, KGL_SNAPSHOT_PRESCALE_MASK, KGL_SNAPSHOT_PRESCALE_SHIFT);
        return;
    case KGL_BLK_WEIGHT:
        config->singles_weight =
            (int)kgl_get32(value, KGL_WEIGHT_SINGLES_MASK, KGL_WEIGHT_SINGLES_SHIFT);
        config->snapshot_weight =
            (int)kgl_get32(value, KGL_WEIGHT_SNAPSHOT_MASK, KGL_WEIGHT_SNAPSHOT_SHIFT);
        return;
    default:
        break;
    }
    for (c = 0; c < KGL_MODEL_CHANNELS; c++) {
        if (offset == KGL_BLK_CHANNEL(c)) {
            config->channel[c].pedestal =
                kgl_get32(value, KGL_CHANNEL_PEDESTAL_MASK, KGL_CHANNEL_PEDESTAL_SHIFT);
            config->channel[c].gain = kgl_get32(value, KGL_CHANNEL_GAIN_MASK, KGL_CHANNEL_GAIN_SHIFT);
        } else if (offset == KGL_BLK_INV_TAU1(c)) {
            config->channel[c].inv_tau1 = kgl_get32(value, KGL_INV_TAU_MASK, KGL_INV_TAU_SHIFT);
        } else if (offset == KGL_BLK_INV_TAU2(c)) {
            config->channel[c].inv_tau2 = kgl_get32(value, KGL_INV_TAU_MASK, KGL_INV_TAU_SHIFT);
        } else if (offset == KGL_BLK_THRESH(c)) {
            config->channel[c].threshold = kgl_get32(value, KGL_THRESH_MASK, KGL_THRESH_SHIFT);
        }
    }
}

static void table_access(struct handle *handle, int write, uint32_t data, uint32_t *read)
{
    uint32_t address = handle->table_address;
    int table = (int)kgl_get32(address, KGL_TABLE_ADDR_TABLE_MASK, KGL_TABLE_ADDR_TABLE_SHIFT);
    int block = (int)kgl_get32(address, KGL_TABLE_ADDR_BLOCK_MASK, KGL_TABLE_ADDR_BLOCK_SHIFT);
    uint32_t index = kgl_get32(address, KGL_TABLE_ADDR_INDEX_MASK, KGL_TABLE_ADDR_INDEX_SHIFT);

    if (write)
        kgl_model_table_write(handle->model, table, block, (int)index, data);
    else if (read != NULL)
        *read = kgl_model_table_read(handle->model, table, block, (int)index);
    handle->table_address = kgl_put32(address, KGL_TABLE_ADDR_INDEX_MASK, KGL_TABLE_ADDR_INDEX_SHIFT,
                                      (index + 1u) & (KGL_TABLE_ADDR_INDEX_MASK >> KGL_TABLE_ADDR_INDEX_SHIFT));
}

static int table_in_range(const struct handle *handle)
{
    uint32_t address = handle->table_address;
    uint32_t table = kgl_get32(address, KGL_TABLE_ADDR_TABLE_MASK, KGL_TABLE_ADDR_TABLE_SHIFT);
    uint32_t block = kgl_get32(address, KGL_TABLE_ADDR_BLOCK_MASK, KGL_TABLE_ADDR_BLOCK_SHIFT);
    uint32_t index = kgl_get32(address, KGL_TABLE_ADDR_INDEX_MASK, KGL_TABLE_ADDR_INDEX_SHIFT);

    return block < (uint32_t)handle->model->num_blocks && index < kgl_table_entries(table);
}

static void apply_global(struct handle *handle, uint32_t address, uint32_t value)
{
    struct kgl_model *model = handle->model;
    struct kgl_model_global_config *global = kgl_model_global(model);

    switch (address) {
    case KGL_REG_CTRL:
        global->singles = (int)kgl_get32(value, KGL_CTRL_SINGLES_MASK, KGL_CTRL_SINGLES_SHIFT);
        global->snapshot = (int)kgl_get32(value, KGL_CTRL_SNAPSHOT_MASK, KGL_CTRL_SNAPSHOT_SHIFT);
        kgl_model_set_run(model, (int)kgl_get32(value, KGL_CTRL_RUN_MASK, KGL_CTRL_RUN_SHIFT));
        break;
    case KGL_REG_SYNC_VALUE_LO:
        global->sync_value = (global->sync_value & ~UINT64_C(0xFFFFFFFF)) | value;
        break;
    case KGL_REG_SYNC_VALUE_HI:
        global->sync_value = (global->sync_value & UINT64_C(0xFFFFFFFF)) |
                             ((uint64_t)kgl_get32(value, KGL_SYNC_VALUE_HI_MASK,
                                                  KGL_SYNC_VALUE_HI_SHIFT) << 32);
        break;
    case KGL_REG_FRAME_PERIOD:
        global->frame_period = value;
        break;
    case KGL_REG_COMMIT:
        kgl_model_commit(model, value);
        return;
    case KGL_REG_COINC_WINDOW:
        global->window = (int)kgl_get32(value, KGL_COINC_WINDOW_MASK, KGL_COINC_WINDOW_SHIFT);
        break;
    case KGL_REG_COINC_DELAY:
        global->delay = (int)kgl_get32(value, KGL_COINC_DELAY_MASK, KGL_COINC_DELAY_SHIFT);
        break;
    case KGL_REG_COINC_POLICY:
        global->policy =
            (int)kgl_get32(value, KGL_COINC_POLICY_POLICY_MASK, KGL_COINC_POLICY_POLICY_SHIFT);
        global->prompt_enable =
            (int)kgl_get32(value, KGL_COINC_POLICY_PROMPT_MASK, KGL_COINC_POLICY_PROMPT_SHIFT);
        global->delayed_enable =
            (int)kgl_get32(value, KGL_COINC_POLICY_DELAYED_MASK, KGL_COINC_POLICY_DELAYED_SHIFT);
        break;
    case KGL_REG_ENERGY_WINDOW:
        global->energy_low = kgl_get32(value, KGL_ENERGY_LOW_MASK, KGL_ENERGY_LOW_SHIFT);
        global->energy_high = kgl_get32(value, KGL_ENERGY_HIGH_MASK, KGL_ENERGY_HIGH_SHIFT);
        break;
    case KGL_REG_ENERGY_SHIFT:
        global->energy_shift = (int)kgl_get32(value, KGL_ENERGY_SHIFT_MASK, KGL_ENERGY_SHIFT_SHIFT);
        break;
    case KGL_REG_HIGH_WATER:
        global->high_water = (int)kgl_get32(value, KGL_HIGH_WATER_MASK, KGL_HIGH_WATER_SHIFT);
        break;
    case KGL_REG_QUANTUM_PROMPT:
    case KGL_REG_QUANTUM_DELAYED:
    case KGL_REG_QUANTUM_SINGLES:
    case KGL_REG_QUANTUM_SNAPSHOT:
        global->quantum[(address - KGL_REG_QUANTUM_PROMPT) / 4] = value;
        break;
    case KGL_REG_TABLE_ADDR:
        handle->table_address = value;
        return;
    case KGL_REG_TABLE_DATA:
        table_access(handle, 1, value, NULL);
        return;
    case KGL_REG_CASC_CTRL:
        global->casc_enable =
            (int)kgl_get32(value, KGL_CASC_CTRL_ENABLE_MASK, KGL_CASC_CTRL_ENABLE_SHIFT);
        global->casc_position =
            (int)kgl_get32(value, KGL_CASC_CTRL_POSITION_MASK, KGL_CASC_CTRL_POSITION_SHIFT);
        break;
    case KGL_REG_CASC_SLACK:
        global->casc_slack = (int)(value & 0xFFu);
        break;
    default:
        if (address >= KGL_REG_PAIR_MAP(0) && address <= KGL_REG_PAIR_MAP(KGL_MAX_BLOCKS - 1)) {
            global->pair_map[(address - KGL_REG_PAIR_MAP_BASE) / 4] = value;
        } else if (address >= KGL_REG_CASC_PAIR_MAP_LO(0) &&
                   address <= KGL_REG_CASC_PAIR_MAP_HI(KGL_MODEL_RING_BLOCKS - 1)) {
            uint64_t *row = &global->casc_pair_map[(address - KGL_REG_CASC_PAIR_MAP_BASE) / 8];
            uint32_t shift = (address & 4u) ? 32u : 0u;

            *row = (*row & ~(UINT64_C(0xFFFFFFFF) << shift)) | ((uint64_t)value << shift);
        }
        break;
    }
    handle->global_word[address / 4] = value;
}

static void apply_write(struct handle *handle, uint32_t address, uint32_t data)
{
    if (address >= KGL_BLOCK_BASE(0)) {
        uint32_t block = (address - KGL_BLOCK_BASE(0)) / KGL_BLOCK_SPAN;
        uint32_t offset = (address - KGL_BLOCK_BASE(0)) % KGL_BLOCK_SPAN;
        uint32_t value = data & block_field_mask(offset);

        handle->shadow[block][offset / 4] = value;
        decode_block(handle->model, block, offset, value);
        return;
    }
    apply_global(handle, address, data & global_field_mask(address));
}

/* Returns the access kind, or ACCESS_NONE for an address outside the map */
static enum access decode_address(const struct handle *handle, uint32_t address)
{
    if ((address & 3u) != 0)
        return ACCESS_NONE;
    if (address >= KGL_BLOCK_BASE(0)) {
        uint32_t block = (address - KGL_BLOCK_BASE(0)) / KGL_BLOCK_SPAN;

        if (block >= (uint32_t)handle->model->num_blocks)
            return ACCESS_NONE;
        return block_access((address - KGL_BLOCK_BASE(0)) % KGL_BLOCK_SPAN);
    }
    if (address >= KGL_REG_PAIR_MAP(0) && address <= KGL_REG_PAIR_MAP(KGL_MAX_BLOCKS - 1) &&
        (address - KGL_REG_PAIR_MAP_BASE) / 4 >= (uint32_t)handle->model->num_blocks)
        return ACCESS_NONE;
    if (address >= KGL_REG_CASC_PAIR_MAP_LO(0) &&
        address <= KGL_REG_CASC_PAIR_MAP_HI(KGL_MODEL_RING_BLOCKS - 1) &&
        (address - KGL_REG_CASC_PAIR_MAP_BASE) / 8 >= 2u * (uint32_t)handle->model->num_blocks)
        return ACCESS_NONE;
    return global_access(address);
}

static int delay_rule_broken(const struct kgl_model *model, uint32_t address, uint32_t data)
{
    uint32_t window = (uint32_t)model->global.window;
    uint32_t delay = (uint32_t)model->global.delay;

    if (address == KGL_REG_COINC_DELAY)
        delay = kgl_get32(data, KGL_COINC_DELAY_MASK, KGL_COINC_DELAY_SHIFT);
    else if (address == KGL_REG_COINC_WINDOW)
        window = kgl_get32(data, KGL_COINC_WINDOW_MASK, KGL_COINC_WINDOW_SHIFT);
    else
        return 0;
    return delay == 0 || delay > KGL_COINC_DELAY_MAX || 64u * delay <= 2u * window;
}

/* Only the field is compared, as for COINC_DELAY, so bits above it are ignored */
static int slack_rule_broken(uint32_t address, uint32_t data)
{
    return address == KGL_REG_CASC_SLACK && (data & 0xFFu) < KGL_CASC_SLACK_MIN;
}

/* Life cycle */

int kgl_dpi_new(int num_blocks, int sample_width, int merge_depth)
{
    int id;

    for (id = 0; id < MAX_HANDLES; id++) {
        if (handles[id].model == NULL) {
            memset(&handles[id], 0, sizeof handles[id]);
            handles[id].model = kgl_model_new(num_blocks, sample_width, merge_depth);
            if (handles[id].model == NULL)
                return -1;
            kgl_dpi_reset(id);
            current_id = id;
            return id;
        }
    }
    return -1;
}

void kgl_dpi_free(int id)
{
    struct handle *handle = handle_of(id);

    if (handle == NULL)
        return;
    kgl_model_free(handle->model);
    memset(handle, 0, sizeof *handle);
}

void kgl_dpi_reset(int id)
{
    struct handle *handle = handle_of(id);
    struct kgl_model *model;
    uint32_t block;

    if (handle == NULL)
        return;
    model = handle->model;
    kgl_model_reset(model);
    memset(handle->shadow, 0, sizeof handle->shadow);
    memset(handle->global_word, 0, sizeof handle->global_word);
    handle->writes = 0;
    handle->table_address = KGL_TABLE_ADDR_RESET;
    handle->time_high = 0;
    for (block = 0; block < KGL_MAX_BLOCKS; block++) {
        uint32_t *word = handle->shadow[block];
        int c;

        word[KGL_BLK_WINDOWS / 4] = KGL_BLK_WINDOWS_RESET;
        word[KGL_BLK_CFT / 4] = KGL_BLK_CFT_RESET;
        word[KGL_BLK_HOLDOFF / 4] = KGL_BLK_HOLDOFF_RESET;
        word[KGL_BLK_BASELINE / 4] = KGL_BLK_BASELINE_RESET;
        word[KGL_BLK_ARRIVAL_THRESH / 4] = KGL_BLK_ARRIVAL_THRESH_RESET;
        word[KGL_BLK_BUFFER / 4] =
            kgl_buffer_reset((uint32_t)model->num_blocks, (uint32_t)model->merge_depth);
        word[KGL_BLK_SNAPSHOT / 4] = KGL_BLK_SNAPSHOT_RESET;
        word[KGL_BLK_WEIGHT / 4] = KGL_BLK_WEIGHT_RESET;
        for (c = 0; c < KGL_MODEL_CHANNELS; c++) {
            word[KGL_BLK_CHANNEL(c) / 4] = KGL_BLK_CHANNEL_RESET;
            word[KGL_BLK_THRESH(c) / 4] = KGL_BLK_THRESH_RESET;
        }
    }
    handle->global_word[KGL_REG_COINC_WINDOW / 4] = KGL_COINC_WINDOW_RESET;
    handle->global_word[KGL_REG_COINC_DELAY / 4] = KGL_COINC_DELAY_RESET;
    handle->global_word[KGL_REG_COINC_POLICY / 4] = KGL_COINC_POLICY_RESET;
    handle->global_word[KGL_REG_ENERGY_WINDOW / 4] = KGL_ENERGY_WINDOW_RESET;
    handle->global_word[KGL_REG_HIGH_WATER / 4] = KGL_HIGH_WATER_RESET;
    handle->global_word[KGL_REG_QUANTUM_PROMPT / 4] = KGL_QUANTUM_PROMPT_RESET;
    handle->global_word[KGL_REG_QUANTUM_DELAYED / 4] = KGL_QUANTUM_DELAYED_RESET;
    handle->global_word[KGL_REG_QUANTUM_SINGLES / 4] = KGL_QUANTUM_SINGLES_RESET;
    handle->global_word[KGL_REG_QUANTUM_SNAPSHOT / 4] = KGL_QUANTUM_SNAPSHOT_RESET;
    for (block = 0; block < KGL_MAX_BLOCKS; block++)
        handle->global_word[KGL_REG_PAIR_MAP(block) / 4] = KGL_PAIR_MAP_RESET;
    handle->global_word[KGL_REG_CASC_CTRL / 4] = KGL_CASC_CTRL_RESET;
    handle->global_word[KGL_REG_CASC_SLACK / 4] = KGL_CASC_SLACK_RESET;
    for (block = 0; block < KGL_MODEL_RING_BLOCKS; block++) {
        handle->global_word[KGL_REG_CASC_PAIR_MAP_LO(block) / 4] = KGL_CASC_PAIR_MAP_RESET;
        handle->global_word[KGL_REG_CASC_PAIR_MAP_HI(block) / 4] = KGL_CASC_PAIR_MAP_RESET;
    }
}

/* Registers. An APB write is mirrored in the cycle it completes and takes effect
 * after that cycle, so anything decided in that cycle sees the old value. */

int kgl_dpi_apb_write(int id, int address, int data, int strobe)
{
    struct handle *handle = handle_of(id);
    uint32_t where = (uint32_t)address & 0xFFFFu;
    uint32_t value = (uint32_t)data;
    struct kgl_model *model;
    enum access access;

    if (handle == NULL)
        return 1;
    model = handle->model;
    access = decode_address(handle, where);
    if (access == ACCESS_NONE || access == ACCESS_RO || (strobe & 0xF) != 0xF)
        return 1;
    if (access == ACCESS_RS && (model->global.run || !kgl_model_idle(model)))
        return 1;
    if (delay_rule_broken(model, where, value) || slack_rule_broken(where, value))
        return 1;
    if (where == KGL_REG_TABLE_DATA && !table_in_range(handle))
        return 1;
    if (handle->writes == WRITE_QUEUE)
        return 1;
    handle->queue[handle->writes].address = where;
    handle->queue[handle->writes].data = value;
    handle->writes++;
    return 0;
}

/* Immediate write without access rules, for unit benches that drive configuration */
void kgl_dpi_config_write(int id, int address, int data)
{
    struct handle *handle = handle_of(id);
    uint32_t where = (uint32_t)address & 0xFFFFu;

    if (handle == NULL || decode_address(handle, where) == ACCESS_NONE)
        return;
    apply_write(handle, where, (uint32_t)data);
}

static uint32_t block_status(const struct kgl_model *model, int block)
{
    const struct kgl_block *state = &model->block[block];
    uint32_t value = (uint32_t)kgl_model_state(model, block);
    int c;

    for (c = 0; c < KGL_MODEL_CHANNELS; c++) {
        if (state->channel[c].stuck)
            value |= 1u << (KGL_BLK_STATUS_STUCK_SHIFT + (uint32_t)c);
    }
    if (state->pending || state->commit_taken)
        value |= KGL_BLK_STATUS_COMMIT_PENDING_MASK;
    if (state->baseline_valid)
        value |= KGL_BLK_STATUS_BASELINE_VALID_MASK;
    return value;
}

/* Expected read data. Counters and status are exact only while the chip is quiet. */
int kgl_dpi_apb_read(int id, int address, int *data)
{
    struct handle *handle = handle_of(id);
    uint32_t where = (uint32_t)address & 0xFFFFu;
    uint32_t value = 0;
    struct kgl_model *model;
    enum access access;

    *data = 0;
    if (handle == NULL)
        return 1;
    model = handle->model;
    access = decode_address(handle, where);
    if (access == ACCESS_NONE)
        return 1;

    if (where >= KGL_BLOCK_BASE(0)) {
        int block = (int)((where - KGL_BLOCK_BASE(0)) / KGL_BLOCK_SPAN);
        uint32_t offset = (where - KGL_BLOCK_BASE(0)) % KGL_BLOCK_SPAN;

        if (offset == KGL_BLK_STATUS)
            value = block_status(model, block);
        else if (offset >= KGL_BLK_COUNTER_FIRST)
            value = kgl_model_counter(model, block, (int)((offset - KGL_BLK_COUNTER_FIRST) / 4));
        else
            value = handle->shadow[block][offset / 4];
        *data = (int)value;
        return 0;
    }

    switch (where) {
    case KGL_REG_ID:
        value = KGL_ID_VALUE;
        break;
    case KGL_REG_BUILD:
        value = kgl_build_value((uint32_t)model->num_blocks, (uint32_t)model->sample_width,
                                (uint32_t)model->merge_depth);
        break;
    case KGL_REG_STATUS:
        value = (kgl_model_idle(model) ? KGL_STATUS_IDLE_MASK : 0u) |
                (kgl_model_pending(model) ? KGL_STATUS_COMMIT_PENDING_MASK : 0u);
        break;
    case KGL_REG_TIME_LO:
        value = (uint32_t)(kgl_model_count(model) & 0xFFFFFFFFu);
        handle->time_high = (uint32_t)(kgl_model_count(model) >> 32) & KGL_TIME_HI_MASK;
        break;
    case KGL_REG_TIME_HI:
        value = handle->time_high;
        break;
    case KGL_REG_FRAME_NUMBER:
        value = model->frame_number;
        break;
    case KGL_REG_COMMIT:
        value = kgl_model_pending(model);
        break;
    case KGL_REG_TABLE_ADDR:
        value = handle->table_address;
        break;
    case KGL_REG_TABLE_DATA:
        if (!table_in_range(handle))
            return 1;
        table_access(handle, 0, 0, &value);
        break;
    case KGL_REG_PROMPTS:
    case KGL_REG_DELAYED:
    case KGL_REG_KILLED_MULTIPLES:
    case KGL_REG_WINDOW_OVERFLOWS:
    case KGL_REG_DELAY_LINE_DROPS:
    case KGL_REG_SYNCS_IGNORED:
        value = kgl_model_global_counter(model, (int)((where - KGL_REG_PROMPTS) / 4));
        break;
    case KGL_REG_CASC_STATUS:
        value = kgl_model_casc_status(model);
        break;
    case KGL_REG_CASC_TX_SINGLES:
    case KGL_REG_CASC_TX_DROP:
    case KGL_REG_CASC_RX_SINGLES:
    case KGL_REG_CASC_RX_LATE:
    case KGL_REG_CASC_RX_LOST:
    case KGL_REG_CASC_RX_ERROR:
    case KGL_REG_CASC_PAIR_LOST:
        value = kgl_model_casc_counter(model, (int)((where - KGL_REG_CASC_TX_SINGLES) / 4));
        break;
    default:
        value = handle->global_word[where / 4];
        break;
    }
    *data = (int)value;
    return 0;
}

void kgl_dpi_apply(int id, int block)
{
    struct kgl_model *model = model_of(id);

    if (model != NULL)
        kgl_model_apply_now(model, block);
}

void kgl_dpi_table_write(int id, int table, int block, int index, int value)
{
    struct kgl_model *model = model_of(id);

    if (model != NULL)
        kgl_model_table_write(model, table, block, index, (uint32_t)value);
}

void kgl_dpi_keep_hits(int id, int keep)
{
    struct kgl_model *model = model_of(id);

    if (model != NULL)
        kgl_model_keep_hits(model, keep);
}

void kgl_dpi_set_margin(int id, int entries)
{
    struct kgl_model *model = model_of(id);

    if (model != NULL)
        kgl_model_set_margin(model, entries);
}

void kgl_dpi_hold_merge(int id, int hold)
{
    struct kgl_model *model = model_of(id);

    if (model != NULL)
        kgl_model_hold_merge(model, hold);
}

/* Cycles */

void kgl_dpi_lane(int id, int block, int valid, int tag, int sample)
{
    struct kgl_model *model = model_of(id);

    if (model != NULL)
        kgl_model_lane(model, block, valid, tag, sample);
}

void kgl_dpi_cycle(int id, int sync)
{
    struct handle *handle = handle_of(id);
    int index;

    if (handle == NULL)
        return;
    kgl_model_cycle(handle->model, sync);
    for (index = 0; index < handle->writes; index++)
        apply_write(handle, handle->queue[index].address, handle->queue[index].data);
    handle->writes = 0;
}

void kgl_dpi_finish(int id)
{
    struct kgl_model *model = model_of(id);

    if (model != NULL)
        kgl_model_finish(model);
}

/* State and counters */

long long kgl_dpi_count(int id)
{
    struct kgl_model *model = model_of(id);

    return model == NULL ? 0 : (long long)kgl_model_count(model);
}

int kgl_dpi_phase(int id)
{
    struct kgl_model *model = model_of(id);

    return model == NULL ? 0 : kgl_model_phase(model);
}

int kgl_dpi_idle(int id)
{
    struct kgl_model *model = model_of(id);

    return model != NULL && kgl_model_idle(model);
}

int kgl_dpi_state(int id, int block)
{
    struct kgl_model *model = model_of(id);

    if (model == NULL || block < 0 || block >= model->num_blocks)
        return -1;
    return kgl_model_state(model, block);
}

int kgl_dpi_heff(int id, int block)
{
    struct kgl_model *model = model_of(id);

    return model == NULL ? 0 : kgl_model_heff(model, block);
}

/* A commit that the block took and has not yet applied, as against one still pending */
int kgl_dpi_commit_taken(int id, int block)
{
    struct kgl_model *model = model_of(id);

    if (model == NULL || block < 0 || block >= model->num_blocks)
        return 0;
    return model->block[block].commit_taken;
}

int kgl_dpi_counter(int id, int block, int offset)
{
    struct kgl_model *model = model_of(id);

    if (model == NULL || offset < (int)KGL_BLK_COUNTER_FIRST || offset > (int)KGL_BLK_COUNTER_LAST)
        return 0;
    return (int)kgl_model_counter(model, block, (offset - (int)KGL_BLK_COUNTER_FIRST) / 4);
}

int kgl_dpi_global_counter(int id, int address)
{
    struct kgl_model *model = model_of(id);

    if (model == NULL || address < (int)KGL_REG_PROMPTS || address > (int)KGL_REG_SYNCS_IGNORED)
        return 0;
    return (int)kgl_model_global_counter(model, (address - (int)KGL_REG_PROMPTS) / 4);
}

/* Cascade */

int kgl_dpi_ring_join(int id0, int id1)
{
    struct kgl_model *first = model_of(id0);
    struct kgl_model *second = model_of(id1);

    if (first == NULL || second == NULL)
        return 1;
    return kgl_model_ring_join(first, second);
}

int kgl_dpi_ring_leave(int id)
{
    struct kgl_model *model = model_of(id);

    if (model == NULL || model->peer == NULL)
        return 1;
    kgl_model_ring_leave(model);
    return 0;
}

int kgl_dpi_ring_linked(int id)
{
    struct kgl_model *model = model_of(id);

    return model != NULL && kgl_model_ring_linked(model);
}

int kgl_dpi_ring_owned(int id, int global_block)
{
    struct kgl_model *model = model_of(id);

    return model != NULL && kgl_model_ring_owned(model, global_block);
}

int kgl_dpi_casc_counter(int id, int address)
{
    struct kgl_model *model = model_of(id);

    if (model == NULL || address < (int)KGL_REG_CASC_TX_SINGLES ||
        address > (int)KGL_REG_CASC_PAIR_LOST)
        return 0;
    return (int)kgl_model_casc_counter(model, (address - (int)KGL_REG_CASC_TX_SINGLES) / 4);
}

int kgl_dpi_casc_status(int id)
{
    struct kgl_model *model = model_of(id);

    return model == NULL ? 0 : (int)kgl_model_casc_status(model);
}

int kgl_dpi_casc_digest(int id)
{
    struct kgl_model *model = model_of(id);

    return model == NULL ? 0 : (int)kgl_model_casc_digest(model);
}

int kgl_dpi_casc_check_code(long long header, long long last)
{
    return (int)kgl_model_casc_check_code((uint64_t)header, (uint64_t)last);
}

int kgl_dpi_block_exact(int id, int block)
{
    struct kgl_model *model = model_of(id);

    return model != NULL && kgl_model_block_exact(model, block);
}

int kgl_dpi_warnings(int id, int kind)
{
    struct kgl_model *model = model_of(id);

    return model == NULL ? 0 : (int)kgl_model_warnings(model, kind);
}

int kgl_dpi_delay_line_edge(int id, int offset, int dropped)
{
    struct kgl_model *model = model_of(id);

    return model == NULL ? 0 : (int)kgl_model_delay_line_edge(model, offset, dropped);
}

/* Expected hits of a lane */

static const struct kgl_model_hit *hit_of(int id, int block)
{
    struct kgl_model *model = model_of(id);

    return model == NULL ? NULL : kgl_model_hit_peek(model, block);
}

int kgl_dpi_hit_count(int id, int block)
{
    struct kgl_model *model = model_of(id);

    return model == NULL ? 0 : (int)kgl_model_hit_count(model, block);
}

long long kgl_dpi_hit_time(int id, int block)
{
    const struct kgl_model_hit *hit = hit_of(id, block);

    return hit == NULL ? -1 : (long long)hit->time;
}

long long kgl_dpi_hit_arrival(int id, int block)
{
    const struct kgl_model_hit *hit = hit_of(id, block);

    return hit == NULL ? -1 : (long long)hit->arrival_count;
}

/* Arrival instant counted from the first instant after the block's last clear */
long long kgl_dpi_hit_instant(int id, int block)
{
    const struct kgl_model_hit *hit = hit_of(id, block);

    return hit == NULL ? -1 : (long long)hit->arrival_instant;
}

int kgl_dpi_hit_energy(int id, int block, int channel)
{
    const struct kgl_model_hit *hit = hit_of(id, block);

    if (hit == NULL || channel < 0 || channel >= KGL_MODEL_CHANNELS)
        return 0;
    return hit->energy[channel];
}

int kgl_dpi_hit_timing_channel(int id, int block)
{
    const struct kgl_model_hit *hit = hit_of(id, block);

    return hit == NULL ? -1 : hit->timing_channel;
}

int kgl_dpi_hit_qualified(int id, int block)
{
    const struct kgl_model_hit *hit = hit_of(id, block);

    return hit == NULL ? 0 : (int)hit->qualified;
}

int kgl_dpi_hit_flags(int id, int block)
{
    const struct kgl_model_hit *hit = hit_of(id, block);

    return hit == NULL ? 0 : (int)hit->flags;
}

void kgl_dpi_hit_pop(int id, int block)
{
    struct kgl_model *model = model_of(id);

    if (model != NULL)
        kgl_model_hit_pop(model, block);
}

/* The model a bound checker compares with: the one created last */
int kgl_dpi_current(void)
{
    return handle_of(current_id) == NULL ? -1 : current_id;
}

/* Singles as they leave the block builder */

int kgl_dpi_built_count(int id, int block)
{
    struct kgl_model *model = model_of(id);

    return model == NULL ? 0 : (int)kgl_model_built_count(model, block);
}

long long kgl_dpi_built_time(int id, int block)
{
    struct kgl_model *model = model_of(id);
    const struct kgl_model_single *single = model == NULL ? NULL : kgl_model_built_peek(model, block);

    return single == NULL ? -1 : (long long)single->time;
}

/* Fields 0 crystal, 1 energy, 2 X, 3 Y, 4 flags */
int kgl_dpi_built_field(int id, int block, int field)
{
    struct kgl_model *model = model_of(id);
    const struct kgl_model_single *single = model == NULL ? NULL : kgl_model_built_peek(model, block);

    if (single == NULL)
        return -1;
    switch (field) {
    case 0:
        return single->crystal;
    case 1:
        return (int)single->energy;
    case 2:
        return single->x;
    case 3:
        return single->y;
    default:
        return (int)single->flags;
    }
}

void kgl_dpi_built_pop(int id, int block)
{
    struct kgl_model *model = model_of(id);

    if (model != NULL)
        kgl_model_built_pop(model, block);
}

void kgl_dpi_check_note(int id, const char *text)
{
    struct kgl_model *model = model_of(id);

    if (model != NULL && text != NULL)
        kgl_model_check_note(model, text);
}

/* Expected packets */

int kgl_dpi_expect_count(int id, int class_id, int block)
{
    struct kgl_model *model = model_of(id);

    return model == NULL ? 0 : (int)kgl_model_expect_count(model, class_id, block);
}

int kgl_dpi_expect_length(int id, int class_id, int block)
{
    struct kgl_model *model = model_of(id);
    struct kgl_model_packet packet;

    if (model == NULL || !kgl_model_expect_peek(model, class_id, block, &packet))
        return 0;
    return packet.length;
}

long long kgl_dpi_expect_beat(int id, int class_id, int block, int beat)
{
    struct kgl_model *model = model_of(id);
    struct kgl_model_packet packet;

    if (model == NULL || !kgl_model_expect_peek(model, class_id, block, &packet) || beat < 0 ||
        beat >= packet.length)
        return 0;
    return (long long)packet.beat[beat];
}

void kgl_dpi_expect_pop(int id, int class_id, int block)
{
    struct kgl_model *model = model_of(id);

    if (model != NULL)
        kgl_model_expect_pop(model, class_id, block);
}

/* Output checker */

int kgl_dpi_observe(int id, long long data, int last)
{
    struct kgl_model *model = model_of(id);

    return model == NULL ? 1 : kgl_model_observe_beat(model, (uint64_t)data, last);
}

int kgl_dpi_check_errors(int id)
{
    struct kgl_model *model = model_of(id);

    return model == NULL ? 1 : kgl_model_check_errors(model);
}

const char *kgl_dpi_check_message(int id)
{
    struct kgl_model *model = model_of(id);

    return model == NULL ? "no model" : kgl_model_check_message(model);
}

int kgl_dpi_check_finish(int id)
{
    struct kgl_model *model = model_of(id);

    return model == NULL ? 1 : kgl_model_check_finish(model);
}

int kgl_dpi_check_skipped(int id, int class_id, int block)
{
    struct kgl_model *model = model_of(id);

    return model == NULL ? 0 : (int)kgl_model_check_skipped(model, class_id, block);
}

/* Scheduling rules of the egress, with the weights as written. Tests write
 * them while CTRL.RUN is clear, when they take effect at once. */

static int written_weights(int id, int snapshot, int *weight)
{
    struct kgl_model *model = model_of(id);
    int block;

    if (model == NULL)
        return 0;
    for (block = 0; block < model->num_blocks; block++) {
        const struct kgl_model_block_config *config = kgl_model_shadow(model, block);

        weight[block] = snapshot ? config->snapshot_weight : config->singles_weight;
    }
    return model->num_blocks;
}

int kgl_dpi_list_cycle_length(int id, int waiting)
{
    int weight[KGL_MODEL_MAX_BLOCKS];
    int blocks = written_weights(id, 0, weight);

    return kgl_model_list_cycle(weight, blocks, (uint32_t)waiting, NULL, 0);
}

int kgl_dpi_list_cycle_block(int id, int waiting, int index)
{
    static int order[KGL_MODEL_MAX_BLOCKS * 255];
    int weight[KGL_MODEL_MAX_BLOCKS];
    int blocks = written_weights(id, 0, weight);
    int length = kgl_model_list_cycle(weight, blocks, (uint32_t)waiting, order,
                                      (int)(sizeof order / sizeof order[0]));

    return index >= 0 && index < length ? order[index] : -1;
}

long long kgl_dpi_list_pair_bound(int id, int waiting, int a, int b)
{
    int weight[KGL_MODEL_MAX_BLOCKS];
    int blocks = written_weights(id, 0, weight);

    return (long long)kgl_model_list_pair_bound(weight, blocks, (uint32_t)waiting, a, b);
}

int kgl_dpi_snapshot_round_beats(int id, int block)
{
    int weight[KGL_MODEL_MAX_BLOCKS];
    int blocks = written_weights(id, 1, weight);

    return block >= 0 && block < blocks ? kgl_model_snapshot_round_beats(weight[block]) : 0;
}

long long kgl_dpi_snapshot_pair_bound(int id, int a, int b)
{
    int weight[KGL_MODEL_MAX_BLOCKS];
    int blocks = written_weights(id, 1, weight);

    if (a < 0 || b < 0 || a >= blocks || b >= blocks)
        return 0;
    return (long long)kgl_model_snapshot_pair_bound(weight[a], weight[b]);
}
