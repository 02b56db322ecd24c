/* Back end model: time base, admission, singles buffer, merge and coincidences */
#include "kgl_model.h"

#include <stdlib.h>
#include <string.h>

/* Queues */

void kgl_fifo_init(struct kgl_fifo *fifo, size_t element)
{
    memset(fifo, 0, sizeof *fifo);
    fifo->element = element;
}

void kgl_fifo_free(struct kgl_fifo *fifo)
{
    free(fifo->data);
    fifo->data = NULL;
    fifo->head = 0;
    fifo->count = 0;
    fifo->capacity = 0;
}

void kgl_fifo_clear(struct kgl_fifo *fifo)
{
    fifo->head = 0;
    fifo->count = 0;
}

void *kgl_fifo_at(const struct kgl_fifo *fifo, size_t index)
{
    if (index >= fifo->count)
        return NULL;
    return fifo->data + ((fifo->head + index) % fifo->capacity) * fifo->element;
}

void *kgl_fifo_push(struct kgl_fifo *fifo)
{
    if (fifo->count == fifo->capacity) {
        size_t capacity = fifo->capacity ? 2 * fifo->capacity : 64;
        unsigned char *data = malloc(capacity * fifo->element);
        size_t index;

        if (data == NULL)
            abort();
        for (index = 0; index < fifo->count; index++)
            memcpy(data + index * fifo->element, kgl_fifo_at(fifo, index), fifo->element);
        free(fifo->data);
        fifo->data = data;
        fifo->head = 0;
        fifo->capacity = capacity;
    }
    fifo->count++;
    return kgl_fifo_at(fifo, fifo->count - 1);
}

void kgl_fifo_pop(struct kgl_fifo *fifo)
{
    if (fifo->count == 0)
        return;
    fifo->head = (fifo->head + 1) % fifo->capacity;
    fifo->count--;
}

/* Modular time */

int64_t kgl_time_difference(uint64_t a, uint64_t b)
{
    uint64_t difference = (a - b) & KGL_MODEL_TIME_MASK;

    if (difference & (UINT64_C(1) << 53))
        return (int64_t)difference - ((int64_t)1 << 54);
    return (int64_t)difference;
}

int64_t kgl_count_difference(uint64_t a, uint64_t b)
{
    uint64_t difference = (a - b) & KGL_MODEL_COUNT_MASK;

    if (difference & (UINT64_C(1) << 47))
        return (int64_t)difference - ((int64_t)1 << 48);
    return (int64_t)difference;
}

/* Reset values */

void kgl_model_block_reset_config(const struct kgl_model *model,
                                  struct kgl_model_block_config *config)
{
    int c;

    memset(config, 0, sizeof *config);
    config->m1 = 0x10;
    config->m2 = 0x10;
    config->trap_length = 0x08;
    config->gap = 0x04;
    config->cft_delay = 2;
    config->cft_fraction = 0x66;
    config->walk_shift = 0;
    config->holdoff = 24;
    config->baseline_log = 4;
    config->arrival_threshold = 0x400;
    config->reserved = model->merge_depth / (2 * model->num_blocks);
    config->cap = model->merge_depth;
    config->snap_pre = 4;
    config->snap_post = 16;
    config->snap_prescale = 0;
    config->singles_weight = 1;
    config->snapshot_weight = 1;
    for (c = 0; c < KGL_MODEL_CHANNELS; c++) {
        config->channel[c].gain = 0x4000;
        config->channel[c].threshold = 0x7FFFF;
    }
}

void kgl_model_global_reset_config(struct kgl_model_global_config *config)
{
    int b;

    memset(config, 0, sizeof *config);
    config->window = 32;
    config->delay = 256;
    config->policy = KGL_MODEL_ALL_PAIRS;
    config->prompt_enable = 1;
    config->delayed_enable = 1;
    config->energy_low = 0;
    config->energy_high = 0xFFFF;
    config->high_water = 48;
    config->quantum[KGL_CLASS_PROMPT] = 96;
    config->quantum[KGL_CLASS_DELAYED] = 96;
    config->quantum[KGL_CLASS_SINGLES] = 64;
    config->quantum[KGL_CLASS_SNAPSHOT] = 64;
    for (b = 0; b < KGL_MODEL_MAX_BLOCKS; b++)
        config->pair_map[b] = 0xFFFFFFFFu;
    config->casc_slack = 64;
    for (b = 0; b < KGL_MODEL_RING_BLOCKS; b++)
        config->casc_pair_map[b] = ~UINT64_C(0);
}

/* Coincidence windows */

static void window_init(struct kgl_coinc_window *window, int delayed)
{
    memset(window, 0, sizeof *window);
    window->delayed = delayed;
    kgl_fifo_init(&window->items, sizeof(struct kgl_coinc_item));
    kgl_fifo_init(&window->records, sizeof(struct kgl_model_coinc));
}

static void window_reset(struct kgl_coinc_window *window)
{
    kgl_fifo_clear(&window->items);
    kgl_fifo_clear(&window->records);
    window->first_sequence = 0;
    window->next_sequence = 0;
    window->decide_sequence = 0;
    memset(window->alive, 0, sizeof window->alive);
}

static struct kgl_coinc_item *window_item(const struct kgl_coinc_window *window, uint64_t sequence)
{
    return kgl_fifo_at(&window->items, (size_t)(sequence - window->first_sequence));
}

static int energy_ok(const struct kgl_model *model, unsigned energy)
{
    return energy >= model->global.energy_low && energy <= model->global.energy_high;
}

/* Ring blocks with ENABLE set, the chip's own blocks with it clear */
static int pair_allowed(const struct kgl_model *model, int a, int b)
{
    if (model->global.casc_enable)
        return ((model->global.casc_pair_map[a] >> b) & 1u) &&
               ((model->global.casc_pair_map[b] >> a) & 1u);
    return ((model->global.pair_map[a] >> b) & 1u) && ((model->global.pair_map[b] >> a) & 1u);
}

static int is_candidate(const struct kgl_model *model, const struct kgl_coinc_window *window,
                        const struct kgl_coinc_item *earlier, const struct kgl_coinc_item *later)
{
    int a = earlier->single.block;
    int b = later->single.block;
    int64_t difference = kgl_time_difference(later->time, earlier->time);

    if (earlier->excluded || later->excluded)
        return 0;
    if (window->delayed && earlier->copy == later->copy)
        return 0;
    if (difference < 0 || difference > model->global.window)
        return 0;
    if (a == b)
        return 0;
    if (!pair_allowed(model, a, b))
        return 0;
    return energy_ok(model, earlier->single.energy) && energy_ok(model, later->single.energy);
}

static void consider_partner(struct kgl_coinc_item *item, const struct kgl_coinc_item *partner)
{
    item->partners++;
    if (!item->has_best || partner->single.energy > item->best_energy ||
        (partner->single.energy == item->best_energy && partner->sequence < item->best_sequence)) {
        item->has_best = 1;
        item->best_energy = partner->single.energy;
        item->best_sequence = partner->sequence;
    }
}

static void window_add(struct kgl_model *model, struct kgl_coinc_window *window,
                       const struct kgl_model_single *single, uint64_t time, int copy)
{
    struct kgl_coinc_item *item;
    uint64_t found[KGL_MAX_CANDIDATES];
    int count = 0;
    uint64_t sequence;
    int block = single->block;

    item = kgl_fifo_push(&window->items);
    memset(item, 0, sizeof *item);
    item->single = *single;
    item->time = time;
    item->copy = copy;
    item->sequence = window->next_sequence++;

    /* outside the energy window a single neither takes nor meets its block's entry */
    if (!energy_ok(model, single->energy)) {
        item->excluded = 1;
        return;
    }

    /* one alive single per block and stream in the window array */
    if (window->alive[block][copy] &&
        kgl_time_difference(time, window->alive_time[block][copy]) <= 2 * model->global.window) {
        if (kgl_model_ring_owned(model, block)) {
            model->global_counter[KGL_GLOBAL_WINDOW_OVERFLOWS]++;
            model->warning[KGL_WARN_WINDOW_OVERFLOW]++;
        }
        item->excluded = 1;
        return;
    }
    window->alive[block][copy] = 1;
    window->alive_time[block][copy] = time;

    for (sequence = item->sequence; sequence-- > window->first_sequence;) {
        struct kgl_coinc_item *earlier = window_item(window, sequence);

        if (kgl_time_difference(time, earlier->time) > model->global.window)
            break;
        if (!is_candidate(model, window, earlier, item))
            continue;
        if (count == KGL_MAX_CANDIDATES)
            abort();
        found[count++] = sequence;
        consider_partner(earlier, item);
        consider_partner(item, earlier);
    }
    while (count > 0)
        item->candidate[item->candidates++] = found[--count];
}

static void decide_pair(struct kgl_model *model, struct kgl_coinc_window *window,
                        const struct kgl_coinc_item *earlier, const struct kgl_coinc_item *later)
{
    const struct kgl_coinc_item *copy = earlier->copy ? earlier : later;
    const struct kgl_coinc_item *original = earlier->copy ? later : earlier;
    struct kgl_model_coinc *record;
    int report;

    switch (model->global.policy) {
    case KGL_MODEL_KILL_ALL:
        report = earlier->partners == 1 && later->partners == 1;
        break;
    case KGL_MODEL_HIGHEST:
        report = earlier->best_sequence == later->sequence &&
                 later->best_sequence == earlier->sequence;
        break;
    case KGL_MODEL_ALL_PAIRS:
        report = 1;
        break;
    default:
        model->warning[KGL_WARN_POLICY]++;
        report = 1;
        break;
    }

    if (window->delayed && copy->single.block >= original->single.block)
        return;
    if (!kgl_model_ring_owned(model, window->delayed ? copy->single.block : earlier->single.block))
        return;
    if (!report) {
        model->global_counter[KGL_GLOBAL_KILLED_MULTIPLES]++;
        return;
    }

    record = kgl_fifo_push(&window->records);
    record->delayed = window->delayed;
    if (window->delayed) {
        record->a = copy->single;
        record->b = original->single;
        record->time_difference = (int)kgl_time_difference(original->time, copy->time);
        model->global_counter[KGL_GLOBAL_DELAYED]++;
    } else {
        record->a = earlier->single;
        record->b = later->single;
        record->time_difference = (int)kgl_time_difference(later->time, earlier->time);
        model->global_counter[KGL_GLOBAL_PROMPTS]++;
    }
}

/* Decides every single whose window closed at the progress, in stream order */
static void window_decide(struct kgl_model *model, struct kgl_coinc_window *window,
                          uint64_t progress, int all)
{
    while (window->decide_sequence < window->next_sequence) {
        struct kgl_coinc_item *later = window_item(window, window->decide_sequence);
        int index;

        if (!all && kgl_time_difference(progress, later->time) < model->global.window)
            break;
        for (index = 0; index < later->candidates; index++)
            decide_pair(model, window, window_item(window, later->candidate[index]), later);
        window->decide_sequence++;
    }

    while (window->first_sequence < window->decide_sequence) {
        struct kgl_coinc_item *oldest = window_item(window, window->first_sequence);

        if (window->decide_sequence < window->next_sequence &&
            kgl_time_difference(window_item(window, window->decide_sequence)->time, oldest->time) <=
                model->global.window)
            break;
        kgl_fifo_pop(&window->items);
        window->first_sequence++;
    }
}

/* Admission and buffer */

/* Every clear of the lane refills the bucket, the relock after a tag error
 * included. A single reaches admission here as its hit leaves the lane, so a
 * single whose hit left before a tag error meets the level before the relock,
 * however late the chip's single gets to admission. */
void kgl_back_clear_block(struct kgl_model *model, int b)
{
    struct kgl_block *block = &model->block[b];

    block->token_level = (uint64_t)block->active.token_depth << 16;
    block->token_started = 0;
    block->token_last = 0;
}

static int shared_in_use(const struct kgl_model *model)
{
    int shared = 0;
    int b;

    for (b = 0; b < model->num_blocks; b++)
        shared += model->block[b].pool_entries;
    return shared;
}

static int reserved_sum(const struct kgl_model *model)
{
    int sum = 0;
    int b;

    for (b = 0; b < model->num_blocks; b++)
        sum += model->block[b].active.reserved;
    return sum;
}

static int shared_pool(const struct kgl_model *model)
{
    int pool = model->merge_depth - model->pool_reserved[1];

    return pool < 0 ? 0 : pool;
}

static int buffer_in_use(const struct kgl_model *model)
{
    int used = 0;
    int b;

    for (b = 0; b < model->num_blocks; b++)
        used += (int)model->block[b].buffer.count;
    return used;
}

void kgl_back_single(struct kgl_model *model, const struct kgl_model_single *single)
{
    struct kgl_block *block = &model->block[single->block];
    const struct kgl_model_block_config *config = &block->active;
    uint64_t count = single->time >> 6;
    int occupancy = (int)block->buffer.count;
    int margin = model->reservation_margin;
    int shared;
    int pool;
    int used;
    int admit = 1;

    if (model->keep_hits)
        *(struct kgl_model_single *)kgl_fifo_push(&block->built) = *single;
    if (block->has_single && kgl_time_difference(single->time, block->last_single_time) <= 0)
        model->warning[KGL_WARN_ORDER]++;
    block->has_single = 1;
    block->last_single_time = single->time;

    /* token bucket on the singles' own times */
    if (config->token_depth != 0) {
        uint64_t elapsed = 0;
        uint64_t limit = (uint64_t)config->token_depth << 16;

        if (block->token_started) {
            elapsed = (count - block->token_last) & KGL_MODEL_COUNT_MASK;
            if (elapsed > (UINT64_C(1) << 20) - 1)
                elapsed = (UINT64_C(1) << 20) - 1;
        }
        block->token_level += (uint64_t)config->token_rate * elapsed;
        if (block->token_level > limit)
            block->token_level = limit;
        if (block->token_level >= (UINT64_C(1) << 16))
            block->token_level -= UINT64_C(1) << 16;
        else
            admit = 0;
    }
    block->token_started = 1;
    block->token_last = count;
    if (!admit) {
        block->counter[KGL_COUNT_ADMISSION_DROP]++;
        return;
    }

    /* legal settings never make a single late, so a late one is only flagged */
    if (kgl_count_difference(count, (model->count - KGL_MODEL_MERGE_BOUND) & KGL_MODEL_COUNT_MASK) < 0)
        model->warning[KGL_WARN_LATE]++;

    shared = shared_in_use(model);
    pool = shared_pool(model);
    used = buffer_in_use(model);

    /* The model's occupancy leads the chip's by a few entries at most, unless the
     * merge stalls, so only a write near a limit makes the split uncertain. */
    if ((occupancy + margin >= config->reserved &&
         (occupancy + margin >= config->cap || shared + margin >= pool)) ||
        used + margin >= model->merge_depth) {
        if (!block->uncertain_split)
            model->warning[KGL_WARN_RESERVATION]++;
        block->uncertain_split = 1;
    }
    if (used < model->merge_depth &&
        (occupancy < config->reserved || (occupancy < config->cap && shared < pool))) {
        *(struct kgl_model_single *)kgl_fifo_push(&block->buffer) = *single;
        block->counter[KGL_COUNT_ACCEPTED]++;

        /* An entry stays charged to the pool until its release, even when an
         * apply changes the reservation meanwhile */
        if (occupancy >= config->reserved)
            block->pool_entries++;
    } else {
        block->counter[KGL_COUNT_BUFFER_FULL_DROP]++;
    }
}

void kgl_model_inject_single(struct kgl_model *model, const struct kgl_model_single *single)
{
    struct kgl_model_single copy = *single;

    copy.time &= KGL_MODEL_TIME_MASK;
    kgl_back_single(model, &copy);
}

/* Merge */

static uint64_t copy_time(const struct kgl_model *model, const struct kgl_model_single *single)
{
    return (single->time + 64 * (uint64_t)model->global.delay) & KGL_MODEL_TIME_MASK;
}

static int next_release(const struct kgl_model *model, uint64_t horizon, int all)
{
    int chosen = -1;
    const struct kgl_model_single *best = NULL;
    int b;

    for (b = 0; b < model->num_blocks; b++) {
        const struct kgl_model_single *head = kgl_fifo_at(&model->block[b].buffer, 0);

        if (head == NULL)
            continue;
        if (!all && kgl_count_difference(head->time >> 6, horizon) >= 0)
            continue;
        if (best == NULL || kgl_time_difference(head->time, best->time) < 0) {
            best = head;
            chosen = b;
        }
    }
    return chosen;
}

/* Copies still held for a single at the given time, counted from the newest */
static int delay_line_held(const struct kgl_model *model, uint64_t time)
{
    size_t index = model->delay_line.count;
    int held = 0;

    while (index > 0 && held < KGL_MODEL_DELAY_LINE) {
        const struct kgl_model_single *copy = kgl_fifo_at(&model->delay_line, --index);

        if (kgl_time_difference(copy_time(model, copy), time) < 0)
            break;
        held++;
    }
    return held;
}

/* Singles decided by a copy one LSB either side of their own time. The
 * deciding copy is the 256th newest, which may have left just before. */
static void note_delay_line_edge(struct kgl_model *model, uint64_t time, int dropped)
{
    size_t count = model->delay_line.count;
    uint64_t edge;
    int64_t offset;

    if (count >= KGL_MODEL_DELAY_LINE)
        edge = copy_time(model, kgl_fifo_at(&model->delay_line, count - KGL_MODEL_DELAY_LINE));
    else if (count == KGL_MODEL_DELAY_LINE - 1 && model->delay_line_left_valid)
        edge = model->delay_line_left;
    else
        return;
    offset = kgl_time_difference(edge, time);
    if (offset >= -1 && offset <= 1)
        model->delay_line_edge[offset + 1][dropped]++;
}

/* A single of the stream into the coincidence unit, which carries its global block */
void kgl_coinc_take(struct kgl_model *model, const struct kgl_model_single *single)
{
    int owned = kgl_model_ring_owned(model, single->block);
    int dropped;

    if (model->global.prompt_enable)
        window_add(model, &model->prompt, single, single->time, 0);
    if (model->global.delayed_enable) {
        *(struct kgl_model_single *)kgl_fifo_push(&model->delayed_originals) = *single;
        dropped = delay_line_held(model, single->time) == KGL_MODEL_DELAY_LINE;
        if (owned)
            note_delay_line_edge(model, single->time, dropped);
        if (dropped && owned) {
            model->global_counter[KGL_GLOBAL_DELAY_LINE_DROPS]++;
            model->warning[KGL_WARN_DELAY_LINE]++;
        } else if (!dropped) {
            *(struct kgl_model_single *)kgl_fifo_push(&model->delay_line) = *single;
        }
    }
}

static void release(struct kgl_model *model, int b)
{
    struct kgl_block *block = &model->block[b];
    struct kgl_model_single single = *(struct kgl_model_single *)kgl_fifo_at(&block->buffer, 0);

    kgl_fifo_pop(&block->buffer);
    if (block->pool_entries > 0)
        block->pool_entries--;
    if (block->active.singles && model->global.singles)
        *(struct kgl_model_single *)kgl_fifo_push(&block->singles_list) = single;
    if (!model->global.casc_enable) {
        kgl_coinc_take(model, &single);
        return;
    }

    /* with the cascade on, the single waits for its place in the ring stream */
    single.block += model->global.casc_position * model->num_blocks;
    *(struct kgl_model_single *)kgl_fifo_push(&model->ring_released) = single;
    model->casc_counter[KGL_CASC_TX_SINGLES]++;
}

/* Originals and copies up to the progress, the original first on equal times */
static void merge_delayed(struct kgl_model *model, uint64_t progress, int all)
{
    for (;;) {
        const struct kgl_model_single *original = kgl_fifo_at(&model->delayed_originals, 0);
        const struct kgl_model_single *copy = kgl_fifo_at(&model->delay_line, 0);
        uint64_t time;

        if (copy != NULL && !all &&
            kgl_time_difference(copy_time(model, copy), progress) > 0)
            copy = NULL;
        if (original == NULL && copy == NULL)
            break;
        if (original != NULL &&
            (copy == NULL || kgl_time_difference(original->time, copy_time(model, copy)) <= 0)) {
            window_add(model, &model->delayed, original, original->time, 0);
            kgl_fifo_pop(&model->delayed_originals);
        } else {
            time = copy_time(model, copy);
            window_add(model, &model->delayed, copy, time, 1);
            kgl_fifo_pop(&model->delay_line);
            model->delay_line_left = time;
            model->delay_line_left_valid = 1;
        }
    }
}

/* The progress never passes a single that waits in the buffer, so with the
 * merge held it stops below the oldest one. Copies and prompt decisions then
 * wait for the singles the merge still owes. */
static uint64_t merge_progress(const struct kgl_model *model, uint64_t progress)
{
    int b;

    for (b = 0; b < model->num_blocks; b++) {
        const struct kgl_model_single *head = kgl_fifo_at(&model->block[b].buffer, 0);

        if (head != NULL && kgl_time_difference(head->time, progress) <= 0)
            progress = (head->time - 1) & KGL_MODEL_TIME_MASK;
    }
    if (kgl_time_difference(progress, model->progress) < 0)
        return model->progress;
    return progress;
}

static void back_advance(struct kgl_model *model, int all)
{
    uint64_t horizon = (model->count - KGL_MODEL_MERGE_BOUND) & KGL_MODEL_COUNT_MASK;
    uint64_t progress = (64 * horizon - 1) & KGL_MODEL_TIME_MASK;
    int b;

    while ((all || !model->merge_held) && (b = next_release(model, horizon, all)) >= 0)
        release(model, b);
    if (!all)
        model->progress = merge_progress(model, progress);

    if (model->global.casc_enable)
        kgl_ring_advance(model, all);
    else
        kgl_coinc_advance(model, model->progress, all);
}

void kgl_back_release_all(struct kgl_model *model)
{
    int b;

    while ((b = next_release(model, 0, 1)) >= 0)
        release(model, b);
}

/* Decisions up to the progress of the coincidence unit's input stream */
void kgl_coinc_advance(struct kgl_model *model, uint64_t progress, int all)
{
    window_decide(model, &model->prompt, progress, all);
    merge_delayed(model, progress, all);
    window_decide(model, &model->delayed, progress, all);

    /* A flush decides everything, as an idle chip has empty window arrays, so
     * no entry may refuse a single after an accepted sync moves time back */
    if (all) {
        memset(model->prompt.alive, 0, sizeof model->prompt.alive);
        memset(model->delayed.alive, 0, sizeof model->delayed.alive);
    }
}

void kgl_back_instant(struct kgl_model *model)
{
    back_advance(model, 0);
}

void kgl_back_flush(struct kgl_model *model)
{
    back_advance(model, 1);
}

int kgl_back_empty(const struct kgl_model *model)
{
    int b;

    for (b = 0; b < model->num_blocks; b++) {
        if (model->block[b].buffer.count != 0)
            return 0;
    }
    return model->delayed_originals.count == 0 && model->delay_line.count == 0 &&
           model->ring_released.count == 0 &&
           model->prompt.decide_sequence == model->prompt.next_sequence &&
           model->delayed.decide_sequence == model->delayed.next_sequence;
}

void kgl_back_init(struct kgl_model *model)
{
    kgl_fifo_init(&model->delayed_originals, sizeof(struct kgl_model_single));
    kgl_fifo_init(&model->delay_line, sizeof(struct kgl_model_single));
    kgl_fifo_init(&model->ring_released, sizeof(struct kgl_model_single));
    window_init(&model->prompt, 0);
    window_init(&model->delayed, 1);
}

void kgl_back_free(struct kgl_model *model)
{
    kgl_fifo_free(&model->delayed_originals);
    kgl_fifo_free(&model->delay_line);
    kgl_fifo_free(&model->ring_released);
    kgl_fifo_free(&model->prompt.items);
    kgl_fifo_free(&model->prompt.records);
    kgl_fifo_free(&model->delayed.items);
    kgl_fifo_free(&model->delayed.records);
}

void kgl_back_reset(struct kgl_model *model)
{
    kgl_fifo_clear(&model->delayed_originals);
    kgl_fifo_clear(&model->delay_line);
    kgl_fifo_clear(&model->ring_released);
    model->delay_line_left_valid = 0;
    memset(model->delay_line_edge, 0, sizeof model->delay_line_edge);
    window_reset(&model->prompt);
    window_reset(&model->delayed);
    model->progress = (64 * ((model->count - KGL_MODEL_MERGE_BOUND) & KGL_MODEL_COUNT_MASK) - 1) &
                      KGL_MODEL_TIME_MASK;
    memset(model->global_counter, 0, sizeof model->global_counter);
    memset(model->casc_counter, 0, sizeof model->casc_counter);
}

/* Life cycle */

struct kgl_model *kgl_model_new(int num_blocks, int sample_width, int merge_depth)
{
    struct kgl_model *model;
    int b;

    if (num_blocks < 1 || num_blocks > KGL_MODEL_MAX_BLOCKS || sample_width < 12 ||
        sample_width > 16 || merge_depth < 1)
        return NULL;
    model = calloc(1, sizeof *model);
    if (model == NULL)
        return NULL;
    model->num_blocks = num_blocks;
    model->sample_width = sample_width;
    model->merge_depth = merge_depth;
    model->keep_hits = 1;
    model->reservation_margin = 2;
    for (b = 0; b < KGL_MODEL_MAX_BLOCKS; b++) {
        struct kgl_block *block = &model->block[b];

        kgl_fifo_init(&block->buffer, sizeof(struct kgl_model_single));
        kgl_fifo_init(&block->hits, sizeof(struct kgl_model_hit));
        kgl_fifo_init(&block->built, sizeof(struct kgl_model_single));
        kgl_fifo_init(&block->singles_list, sizeof(struct kgl_model_single));
        kgl_fifo_init(&block->snapshots, sizeof(struct kgl_model_packet));
    }
    kgl_fifo_init(&model->frames, sizeof(struct kgl_model_frame));
    kgl_back_init(model);
    kgl_model_reset(model);
    return model;
}

void kgl_model_free(struct kgl_model *model)
{
    int b;

    if (model == NULL)
        return;
    kgl_model_ring_leave(model);
    for (b = 0; b < KGL_MODEL_MAX_BLOCKS; b++) {
        kgl_fifo_free(&model->block[b].buffer);
        kgl_fifo_free(&model->block[b].hits);
        kgl_fifo_free(&model->block[b].built);
        kgl_fifo_free(&model->block[b].singles_list);
        kgl_fifo_free(&model->block[b].snapshots);
    }
    kgl_fifo_free(&model->frames);
    kgl_back_free(model);
    kgl_checker_free(model);
    free(model);
}

/* Reset leaves the walk, position and calibration tables as they are */
void kgl_model_reset(struct kgl_model *model)
{
    int b;

    model->count = 0;
    model->phase = 0;
    model->sync_load = 0;
    model->frame_instants = 0;
    model->frame_number = 0;
    model->frames_started = 0;
    kgl_fifo_clear(&model->frames);
    kgl_model_global_reset_config(&model->global);
    memset(model->lane, 0, sizeof model->lane);
    memset(model->warning, 0, sizeof model->warning);
    for (b = 0; b < KGL_MODEL_MAX_BLOCKS; b++) {
        struct kgl_block *block = &model->block[b];

        kgl_model_block_reset_config(model, &block->shadow);
        block->active = block->shadow;
        block->locked = 0;
        block->expected_tag = 0;
        block->mode = KGL_MODE_IDLE;
        block->pending = 0;
        block->boundary = 0;
        block->drain_after_hit = 0;
        block->drain_count = 0;
        block->clear_left = 0;
        block->drain_clock = -1;
        block->staged = 0;
        block->snapshot_jobs = 0;
        block->uncertain_split = 0;
        block->has_single = 0;
        kgl_fifo_clear(&block->buffer);
        block->pool_entries = 0;
        kgl_fifo_clear(&block->hits);
        kgl_fifo_clear(&block->built);
        kgl_fifo_clear(&block->singles_list);
        kgl_fifo_clear(&block->snapshots);
        kgl_lane_apply(model, b);
        memset(block->counter, 0, sizeof block->counter);
    }
    model->merge_held = 0;
    model->pool_reserved[0] = reserved_sum(model);
    model->pool_reserved[1] = model->pool_reserved[0];
    kgl_back_reset(model);
    kgl_checker_reset(model);
}

/* Configuration */

struct kgl_model_block_config *kgl_model_shadow(struct kgl_model *model, int block)
{
    if (block < 0 || block >= model->num_blocks)
        return NULL;
    return &model->block[block].shadow;
}

struct kgl_model_global_config *kgl_model_global(struct kgl_model *model)
{
    return &model->global;
}

void kgl_model_commit(struct kgl_model *model, uint32_t mask)
{
    int b;

    for (b = 0; b < model->num_blocks; b++) {
        if ((mask >> b) & 1u)
            model->block[b].pending = 1;
    }
}

void kgl_model_apply_now(struct kgl_model *model, int block)
{
    if (block < 0 || block >= model->num_blocks)
        return;
    model->block[block].pending = 0;
    model->block[block].drain_clock = -1;
    model->block[block].staged = 0;
    kgl_lane_apply(model, block);
}

void kgl_model_set_run(struct kgl_model *model, int run)
{
    if (run && !model->global.run) {
        model->frame_instants = 0;
        model->frame_number = 0;
        model->frames_started = 0;
    }
    model->global.run = run != 0;
}

void kgl_model_set_margin(struct kgl_model *model, int entries)
{
    model->reservation_margin = entries < 0 ? 0 : entries;
}

/* The test holds the merge while it knows the chip's merge to be stalled */
void kgl_model_hold_merge(struct kgl_model *model, int hold)
{
    model->merge_held = hold != 0;
}

void kgl_model_keep_hits(struct kgl_model *model, int keep)
{
    model->keep_hits = keep != 0;
}

void kgl_model_table_write(struct kgl_model *model, int table, int block, int index,
                           uint32_t value)
{
    struct kgl_block *target;

    if (block < 0 || block >= model->num_blocks || index < 0)
        return;
    target = &model->block[block];
    if (table == KGL_TABLE_WALK_ID && index < 32)
        target->walk[index] = (int8_t)(uint8_t)(value & 0xFFu);
    else if (table == KGL_TABLE_POSITION_ID && index < 4096)
        target->position[index] = (uint8_t)(value & 0xFFu);
    else if (table == KGL_TABLE_CALIBRATION_ID && index < 256)
        target->calibration[index] = value & 0x1FFFFFFu;
}

uint32_t kgl_model_table_read(const struct kgl_model *model, int table, int block, int index)
{
    const struct kgl_block *target;

    if (block < 0 || block >= model->num_blocks || index < 0)
        return 0;
    target = &model->block[block];
    if (table == KGL_TABLE_WALK_ID && index < 32)
        return (uint8_t)target->walk[index];
    if (table == KGL_TABLE_POSITION_ID && index < 4096)
        return target->position[index];
    if (table == KGL_TABLE_CALIBRATION_ID && index < 256)
        return target->calibration[index];
    return 0;
}

/* Cycles */

void kgl_model_lane(struct kgl_model *model, int block, int valid, int tag, int sample)
{
    if (block < 0 || block >= model->num_blocks)
        return;
    model->lane[block].valid = valid != 0;
    model->lane[block].tag = tag & 3;
    model->lane[block].sample = sample;
}

static void time_base_instant(struct kgl_model *model)
{
    struct kgl_model_frame *frame;
    int b;

    /* A write is applied after the cycle in which it completes, so the run bit
     * and period seen here are those of the last cycle of the instant. */
    if (model->global.run && model->global.frame_period != 0 &&
        ++model->frame_instants >= model->global.frame_period) {
        model->frame_instants = 0;
        if (model->frames_started)
            model->frame_number++;
        model->frames_started = 1;
        frame = kgl_fifo_push(&model->frames);
        frame->number = model->frame_number;
        frame->count = model->count;
        for (b = 0; b < model->num_blocks; b++)
            model->block[b].boundary = 1;
    }
    for (b = 0; b < model->num_blocks; b++)
        kgl_lane_tick(model, b);
    kgl_back_instant(model);
}

void kgl_model_cycle(struct kgl_model *model, int sync)
{
    int accepted = 0;
    int b;

    model->pool_reserved[1] = model->pool_reserved[0];
    model->pool_reserved[0] = reserved_sum(model);
    for (b = 0; b < model->num_blocks; b++)
        kgl_lane_cycle(model, b);
    memset(model->lane, 0, sizeof model->lane);

    if (sync) {
        if (!model->global.run && kgl_model_idle(model) &&
            (!model->global.casc_enable || kgl_model_peer_idle(model))) {
            accepted = 1;
        } else {
            model->global_counter[KGL_GLOBAL_SYNCS_IGNORED]++;
        }
    }
    model->sync_load = accepted;

    if (accepted) {
        /* an accepted sync finds the back end empty, so nothing pending spans the jump */
        kgl_back_flush(model);
        model->count = model->global.sync_value & KGL_MODEL_COUNT_MASK;
        model->phase = 0;
        model->progress =
            (64 * ((model->count - KGL_MODEL_MERGE_BOUND) & KGL_MODEL_COUNT_MASK) - 1) &
            KGL_MODEL_TIME_MASK;
        time_base_instant(model);
        return;
    }
    model->phase = (model->phase + 1) & 3;
    if (model->phase == 0) {
        model->count = (model->count + 1) & KGL_MODEL_COUNT_MASK;
        time_base_instant(model);
    }
}

void kgl_model_run(struct kgl_model *model, const struct kgl_model_lane_input *lanes,
                   size_t cycles)
{
    size_t cycle;
    int b;

    for (cycle = 0; cycle < cycles; cycle++) {
        for (b = 0; b < model->num_blocks; b++)
            model->lane[b] = lanes[cycle * (size_t)model->num_blocks + (size_t)b];
        kgl_model_cycle(model, 0);
    }
}

/* Decides everything still open, as if the time base ran far ahead */
void kgl_model_finish(struct kgl_model *model)
{
    kgl_back_flush(model);
}

/* State */

uint64_t kgl_model_count(const struct kgl_model *model)
{
    return model->count;
}

int kgl_model_phase(const struct kgl_model *model)
{
    return model->phase;
}

int kgl_model_idle(const struct kgl_model *model)
{
    int b;

    for (b = 0; b < model->num_blocks; b++) {
        if (model->block[b].mode == KGL_MODE_BUSY)
            return 0;
    }
    return kgl_back_empty(model);
}

int kgl_model_state(const struct kgl_model *model, int b)
{
    const struct kgl_block *block = &model->block[b];

    switch (block->mode) {
    case KGL_MODE_BUSY:
        return KGL_MODEL_BUSY;
    case KGL_MODE_DRAIN:
        return KGL_MODEL_DRAIN;
    case KGL_MODE_FILL:
    case KGL_MODE_BASELINE:
        return KGL_MODEL_SETTLE;
    default:
        break;
    }
    if (!block->active.enable)
        return KGL_MODEL_DISABLED;
    return block->locked ? KGL_MODEL_IDLE : KGL_MODEL_UNLOCKED;
}

uint32_t kgl_model_pending(const struct kgl_model *model)
{
    uint32_t mask = 0;
    int b;

    for (b = 0; b < model->num_blocks; b++) {
        if (model->block[b].pending || model->block[b].commit_taken)
            mask |= 1u << b;
    }
    return mask;
}

uint32_t kgl_model_counter(const struct kgl_model *model, int block, int counter)
{
    const uint32_t *value;

    if (block < 0 || block >= model->num_blocks || counter < 0 || counter >= KGL_MODEL_COUNTERS)
        return 0;
    value = model->block[block].counter;
    if (counter == KGL_COUNT_LOSS)
        return value[KGL_COUNT_DRAIN_LOSS] + value[KGL_COUNT_ADMISSION_DROP] +
               value[KGL_COUNT_BUFFER_FULL_DROP] + value[KGL_COUNT_LATE_DROP] +
               value[KGL_COUNT_INVALID_ENERGY] + value[KGL_COUNT_DISABLED_CRYSTAL] +
               value[KGL_COUNT_NO_TIME];
    return value[counter];
}

uint32_t kgl_model_global_counter(const struct kgl_model *model, int counter)
{
    if (counter < 0 || counter >= KGL_GLOBAL_COUNTERS)
        return 0;
    return model->global_counter[counter];
}

uint32_t kgl_model_casc_counter(const struct kgl_model *model, int counter)
{
    if (counter < 0 || counter >= KGL_CASC_COUNTERS)
        return 0;
    return model->casc_counter[counter];
}

/* offset -1, 0 or 1 of the deciding copy from the single, copied or dropped */
uint32_t kgl_model_delay_line_edge(const struct kgl_model *model, int offset, int dropped)
{
    if (offset < -1 || offset > 1)
        return 0;
    return model->delay_line_edge[offset + 1][dropped != 0];
}

uint32_t kgl_model_warnings(const struct kgl_model *model, int warning)
{
    if (warning < 0 || warning >= KGL_WARNINGS)
        return 0;
    return model->warning[warning];
}

int kgl_model_block_exact(const struct kgl_model *model, int block)
{
    if (block < 0 || block >= model->num_blocks)
        return 0;
    return !model->block[block].uncertain_split;
}

int kgl_model_heff(const struct kgl_model *model, int block)
{
    if (block < 0 || block >= model->num_blocks)
        return 0;
    return model->block[block].holdoff_effective;
}

/* Expected hits */

size_t kgl_model_hit_count(const struct kgl_model *model, int block)
{
    if (block < 0 || block >= model->num_blocks)
        return 0;
    return model->block[block].hits.count;
}

const struct kgl_model_hit *kgl_model_hit_peek(const struct kgl_model *model, int block)
{
    if (block < 0 || block >= model->num_blocks)
        return NULL;
    return kgl_fifo_at(&model->block[block].hits, 0);
}

void kgl_model_hit_pop(struct kgl_model *model, int block)
{
    if (block >= 0 && block < model->num_blocks)
        kgl_fifo_pop(&model->block[block].hits);
}

size_t kgl_model_built_count(const struct kgl_model *model, int block)
{
    if (block < 0 || block >= model->num_blocks)
        return 0;
    return model->block[block].built.count;
}

const struct kgl_model_single *kgl_model_built_peek(const struct kgl_model *model, int block)
{
    if (block < 0 || block >= model->num_blocks)
        return NULL;
    return kgl_fifo_at(&model->block[block].built, 0);
}

void kgl_model_built_pop(struct kgl_model *model, int block)
{
    if (block >= 0 && block < model->num_blocks)
        kgl_fifo_pop(&model->block[block].built);
}
