/* Lane model: channel chain, arrival detection and hit formation */
#include "kgl_model.h"

#include <string.h>

#define HISTORY_MASK (KGL_HISTORY - 1)
#define RAW_MASK (KGL_RAW_RING - 1)

/* Cycles from channel 3 of the first instant D of a drain by instants to its
 * apply in t0(D) + 126 and to its clear in t0(D) + 128 */
#define DRAIN_APPLY_CLOCK 123
#define DRAIN_CLEAR_CLOCK 125

/* Arithmetic */

int32_t kgl_model_sat(int64_t value, int width)
{
    int64_t high = ((int64_t)1 << (width - 1)) - 1;
    int64_t low = -((int64_t)1 << (width - 1));

    if (value > high)
        return (int32_t)high;
    if (value < low)
        return (int32_t)low;
    return (int32_t)value;
}

int64_t kgl_model_floor_shift(int64_t value, int shift)
{
    if (value >= 0)
        return value >> shift;
    return -((-value - 1) >> shift) - 1;
}

/* Six-step restoring division of the crossing fraction, current >= 0 and
 * previous < 0, so the quotient is below 1 and needs no integer part. */
int kgl_model_cft_fraction(int64_t current, int64_t previous)
{
    int64_t divisor = current - previous;
    int64_t remainder = current;
    int quotient = 0;
    int step;

    for (step = 0; step < 6; step++) {
        remainder <<= 1;
        quotient <<= 1;
        if (remainder >= divisor) {
            remainder -= divisor;
            quotient |= 1;
        }
    }
    return quotient;
}

static int clamp_int(int value, int low, int high)
{
    if (value < low)
        return low;
    if (value > high)
        return high;
    return value;
}

static int64_t threshold_value(uint32_t field)
{
    field &= 0xFFFFFu;
    if (field & 0x80000u)
        return (int64_t)field - 0x100000;
    return (int64_t)field;
}

/* Clear and apply */

static void drop_snapshots(struct kgl_model *model, int b)
{
    struct kgl_block *block = &model->block[b];

    block->counter[KGL_COUNT_SNAPSHOT_DROP] += (uint32_t)block->snapshot_jobs;
    block->snapshot_jobs = 0;
}

void kgl_lane_clear(struct kgl_model *model, int b)
{
    struct kgl_block *block = &model->block[b];
    int index;

    memset(block->channel, 0, sizeof block->channel);
    memset(block->raw, 0, sizeof block->raw);
    block->instant = 0;
    block->step_previous = 0;
    block->edge_previous = 0;
    block->start_armed = 0;
    block->start_again = 0;
    block->start_delay = 0;
    block->drain_hold = 0;
    block->drain_left = 0;
    for (index = 0; index < KGL_STATE_HISTORY; index++)
        block->state_history[index] = KGL_MODE_DRAIN;
    block->has_arrival = 0;
    block->last_arrival = 0;
    block->window_position = 0;
    block->window_index = 0;
    block->window_quiet = 1;
    block->previous_quiet = 0;
    block->base_count = 0;
    block->baseline_valid = 0;
    block->prescale_count = 0;
    drop_snapshots(model, b);
    kgl_back_clear_block(model, b);
}

void kgl_lane_apply(struct kgl_model *model, int b)
{
    struct kgl_block *block = &model->block[b];
    struct kgl_model_block_config *active = &block->active;
    int was_enabled = active->enable;
    int holdoff;

    *active = block->staged ? block->staged_config : block->shadow;
    block->staged = 0;
    block->apply_early = 0;
    block->apply_again = 0;
    block->commit_taken = 0;

    /* clamp the window fields */
    active->m1 = clamp_int(active->m1, 2, 32);
    active->m2 = clamp_int(active->m2, 2, 32);
    active->trap_length = clamp_int(active->trap_length, 2, 32);
    active->cft_delay = clamp_int(active->cft_delay, 1, 8);
    active->baseline_log = clamp_int(active->baseline_log, 0, 7);
    if (active->snap_pre > 32)
        active->snap_pre = 32;
    if (active->snap_pre + active->snap_post > 32)
        active->snap_post = 32 - active->snap_pre;
    if (active->snap_pre + active->snap_post < 1)
        active->snap_post = 1;

    /* derived settings */
    block->m = active->m1 + (active->double_mwd ? active->m2 : 0);
    holdoff = active->holdoff;
    if (holdoff < 24)
        holdoff = 24;
    if (holdoff < active->gap + active->trap_length + 1)
        holdoff = active->gap + active->trap_length + 1;
    if (holdoff < block->m + active->cft_delay + 1)
        holdoff = block->m + active->cft_delay + 1;
    if (holdoff > 192)
        holdoff = 192;
    block->holdoff_effective = holdoff;
    block->fill = block->m + active->trap_length + active->cft_delay;

    block->drain_after_hit = 0;
    if (!active->enable || !was_enabled) {
        block->locked = 0;
        block->mode = KGL_MODE_IDLE;
    } else {
        block->mode = block->locked ? KGL_MODE_FILL : KGL_MODE_IDLE;
    }
    kgl_lane_clear(model, b);
}

/* Snapshots */

static void emit_snapshot(struct kgl_model *model, int b, const struct kgl_snapshot_job *job)
{
    struct kgl_block *block = &model->block[b];
    struct kgl_model_packet *packet = kgl_fifo_push(&block->snapshots);
    int words = (int)(job->last - job->first + 1);
    int word;
    int c;

    memset(packet, 0, sizeof *packet);
    packet->type = KGL_PACKET_SNAPSHOT;
    packet->block = b;
    packet->length = 1 + words;
    packet->beat[0] = ((uint64_t)KGL_PACKET_SNAPSHOT << 60) |
                      ((uint64_t)(unsigned)packet->length << 52) | ((uint64_t)(unsigned)b << 47) |
                      ((uint64_t)(unsigned)job->pre << 41) |
                      (job->arrival_count & ((UINT64_C(1) << 40) - 1));
    for (word = 0; word < words; word++) {
        const uint16_t *raw = block->raw[(job->first + (uint64_t)word) & RAW_MASK];

        for (c = 0; c < KGL_MODEL_CHANNELS; c++)
            packet->beat[1 + word] |= (uint64_t)raw[c] << (16 * c);
    }
}

static void take_snapshot(struct kgl_model *model, int b)
{
    struct kgl_block *block = &model->block[b];
    const struct kgl_model_block_config *config = &block->active;
    struct kgl_snapshot_job job;

    if (!config->snapshot || !model->global.snapshot)
        return;
    block->prescale_count++;
    if (config->snap_prescale > 1 && block->prescale_count < config->snap_prescale)
        return;
    block->prescale_count = 0;

    if (block->hit.arrival < (uint64_t)config->snap_pre) {
        block->counter[KGL_COUNT_SNAPSHOT_DROP]++;
        return;
    }
    job.first = block->hit.arrival - (uint64_t)config->snap_pre;
    job.last = block->hit.arrival + (uint64_t)config->snap_post - 1;
    job.arrival_count = block->hit.arrival_count;
    job.pre = config->snap_pre;
    if (block->instant - job.first >= KGL_MODEL_SNAPSHOT_RING)
        model->warning[KGL_WARN_SNAPSHOT_RING]++;
    if (job.last <= block->instant) {
        emit_snapshot(model, b, &job);
    } else if (block->snapshot_jobs < KGL_MAX_SNAPSHOTS) {
        block->snapshot_job[block->snapshot_jobs++] = job;
    } else {
        block->counter[KGL_COUNT_SNAPSHOT_DROP]++;
    }
}

static void finish_snapshots(struct kgl_model *model, int b)
{
    struct kgl_block *block = &model->block[b];
    int kept = 0;
    int index;

    for (index = 0; index < block->snapshot_jobs; index++) {
        if (block->snapshot_job[index].last <= block->instant)
            emit_snapshot(model, b, &block->snapshot_job[index]);
        else
            block->snapshot_job[kept++] = block->snapshot_job[index];
    }
    block->snapshot_jobs = kept;
}

/* Hits */

static void open_hit(struct kgl_block *block, uint64_t count)
{
    struct kgl_open_hit *hit = &block->hit;
    int c;

    memset(hit, 0, sizeof *hit);
    hit->arrival = block->instant;
    hit->arrival_count = count;
    for (c = 0; c < KGL_MODEL_CHANNELS; c++) {
        if (block->channel[c].stuck)
            hit->stuck_at_arrival |= 1u << c;
    }
    hit->stuck = hit->stuck_at_arrival != 0;
    block->mode = KGL_MODE_BUSY;
}

static void collect_hit(struct kgl_block *block, int overrange, uint64_t count)
{
    const struct kgl_model_block_config *config = &block->active;
    struct kgl_open_hit *hit = &block->hit;
    uint64_t pick = hit->arrival + (uint64_t)config->gap + (uint64_t)config->trap_length;
    uint64_t search_end = hit->arrival + (uint64_t)config->cft_delay + 3;
    int c;

    if (block->instant <= pick && overrange)
        hit->overrange = 1;
    if (block->instant == pick) {
        for (c = 0; c < KGL_MODEL_CHANNELS; c++)
            hit->energy[c] = block->channel[c].trapezoid - block->channel[c].base;
        hit->picked = 1;
    }
    if (block->instant > search_end)
        return;
    for (c = 0; c < KGL_MODEL_CHANNELS; c++) {
        const struct kgl_channel_state *channel = &block->channel[c];
        unsigned bit = 1u << c;

        if (channel->above)
            hit->qualified |= bit;
        if (!(hit->crossed & bit) && channel->cft_previous < 0 && channel->cft >= 0) {
            hit->crossed |= bit;
            hit->fraction[c] = kgl_model_cft_fraction(channel->cft, channel->cft_previous);
            hit->crossing_count[c] = count;
        }
    }
}

static void finish_hit(struct kgl_model *model, int b)
{
    struct kgl_block *block = &model->block[b];
    const struct kgl_model_block_config *config = &block->active;
    const struct kgl_open_hit *hit = &block->hit;
    struct kgl_model_hit record;
    struct kgl_model_single single;
    unsigned qualified = hit->qualified & ~hit->stuck_at_arrival;
    int best = -1;
    int64_t energy;
    int bin;
    int walk;
    int c;

    if (hit->pileup && config->reject) {
        block->counter[KGL_COUNT_PILEUP]++;
        return;
    }
    for (c = 0; c < KGL_MODEL_CHANNELS; c++) {
        if ((qualified & (1u << c)) && (best < 0 || hit->energy[c] > hit->energy[best]))
            best = c;
    }
    if (best < 0 || !(hit->crossed & (1u << best))) {
        block->counter[KGL_COUNT_NO_TIME]++;
        return;
    }

    energy = hit->energy[best];
    bin = 0;
    if (energy > 0) {
        energy >>= config->walk_shift;
        bin = energy > 31 ? 31 : (int)energy;
    }
    walk = config->bypass ? 0 : block->walk[bin];

    memset(&record, 0, sizeof record);
    record.time = (64 * hit->crossing_count[best] - (uint64_t)hit->fraction[best] +
                   (uint64_t)(int64_t)walk) & KGL_MODEL_TIME_MASK;
    record.arrival_count = hit->arrival_count;
    record.arrival_instant = hit->arrival;
    for (c = 0; c < KGL_MODEL_CHANNELS; c++)
        record.energy[c] = (int32_t)hit->energy[c];
    record.timing_channel = best;
    record.qualified = qualified;
    record.flags = (hit->pileup ? KGL_MODEL_FLAG_PILEUP : 0u) |
                   (hit->overrange ? KGL_MODEL_FLAG_OVERRANGE : 0u) |
                   (hit->stuck ? KGL_MODEL_FLAG_STUCK : 0u);
    if (model->keep_hits)
        *(struct kgl_model_hit *)kgl_fifo_push(&block->hits) = record;

    take_snapshot(model, b);
    if (kgl_model_build(model, b, &record, &single))
        kgl_back_single(model, &single);
}

/* Baseline windows, returns 1 at a baseline update */
static int baseline_step(struct kgl_block *block, int quiet)
{
    const struct kgl_model_block_config *config = &block->active;
    int update = 0;
    int c;

    if (block->instant < (uint64_t)block->fill)
        return 0;
    if (!quiet)
        block->window_quiet = 0;
    if (block->window_position < config->trap_length - 1) {
        block->window_position++;
        return 0;
    }

    if (block->window_index > 0 && block->previous_quiet && block->window_quiet) {
        for (c = 0; c < KGL_MODEL_CHANNELS; c++)
            block->channel[c].accumulator += block->channel[c].window_value;
        block->base_count++;
        if (block->base_count == 1 << config->baseline_log) {
            for (c = 0; c < KGL_MODEL_CHANNELS; c++) {
                struct kgl_channel_state *channel = &block->channel[c];

                channel->base = kgl_model_floor_shift(channel->accumulator, config->baseline_log);
                channel->accumulator = 0;
            }
            block->base_count = 0;
            block->baseline_valid = 1;
            update = 1;
        }
    }
    block->previous_quiet = block->window_quiet;
    for (c = 0; c < KGL_MODEL_CHANNELS; c++)
        block->channel[c].window_value = block->channel[c].trapezoid;
    block->window_index++;
    block->window_position = 0;
    block->window_quiet = 1;
    return update;
}

/* Called at channel 3 of the first drain instant */
static void start_drain(struct kgl_block *block)
{
    block->mode = KGL_MODE_DRAIN;
    block->clear_left = 0;
    block->drain_count = 0;
    block->drain_timed = 0;
    block->drain_steps = 0;
    block->drain_run_steps = 0;
    block->drain_dead = 0;
    block->drain_clock = 0;
}

/* A drain by the time base lasts its 32 steps whatever the lock does */
static void start_timed_drain(struct kgl_block *block)
{
    start_drain(block);
    block->drain_timed = 1;
    block->drain_clock = -1;
}

/* A time base step starts a pending commit at a frame boundary, or at every
 * step while the run bit is clear or frames are off */
static int commit_start(struct kgl_model *model, struct kgl_block *block)
{
    int start = !model->global.run || model->global.frame_period == 0 || block->boundary;

    block->boundary = 0;
    return start && block->pending;
}

/* The locked lane decides at the first channel-3 sample three or more cycles
 * after the start step, on the state it had five instants earlier */
static void commit_decide(struct kgl_block *block)
{
    int earlier = block->state_history[(block->instant - 5) & (KGL_STATE_HISTORY - 1)];

    block->start_armed = 0;
    if (earlier != KGL_MODE_IDLE && earlier != KGL_MODE_BUSY) {
        /* a later start that came before this decision decides at the next instant */
        if (block->start_again) {
            block->start_armed = 1;
            block->start_delay = 0;
        }
        block->start_again = 0;
        return;
    }
    block->start_again = 0;
    block->pending = 0;
    block->commit_taken = 1;
    if (block->mode == KGL_MODE_IDLE)
        start_drain(block);
    else if (block->mode == KGL_MODE_BUSY)
        block->drain_after_hit = 1;
}

/* Lane side of the apply of a drain by instants, after its last drain instant.
 * A lane that locked again out of phase can get there before cycle
 * t0(D) + 126. It is cleared at once, because no instant of it completes
 * before the clear in t0(D) + 128 anyway, and keeps the commit pending. */
static void drain_apply(struct kgl_model *model, int b)
{
    struct kgl_block *block = &model->block[b];
    int early = !block->staged && block->drain_clock >= 0 && block->drain_clock < DRAIN_APPLY_CLOCK;
    int taken = block->commit_taken;

    kgl_lane_apply(model, b);
    if (early) {
        block->commit_taken = taken;
        block->apply_early = 1;
    }
}

/* The apply of a drain by instants in cycle t0(D) + 126 takes the shadow as it
 * stands then and clears the pending bit. The settings reach the lane after
 * its last drain instant, whose arrivals are decided under the old ones. */
static void drain_apply_cycle(struct kgl_model *model, int b)
{
    struct kgl_block *block = &model->block[b];

    if (block->apply_early) {
        kgl_lane_apply(model, b);
        return;
    }
    block->staged_config = block->shadow;
    block->staged = 1;
    block->commit_taken = 0;
}

/* Returns 1 when this instant ends the drain */
static int drain_step(struct kgl_model *model, int b)
{
    struct kgl_block *block = &model->block[b];

    if (++block->drain_count < KGL_MODEL_DRAIN_INSTANTS)
        return 0;
    drain_apply(model, b);
    return 1;
}

/* One sample instant of a locked lane */
static void lane_instant(struct kgl_model *model, int b)
{
    struct kgl_block *block = &model->block[b];
    const struct kgl_model_block_config *config = &block->active;
    uint64_t n = block->instant;
    uint64_t count = block->partial_count;
    int width = model->sample_width + 4;
    int full = (1 << model->sample_width) - 1;
    int64_t threshold = (int64_t)(config->arrival_threshold & 0xFFFFFu);
    int64_t step = 0;
    int64_t edge;
    int overrange = 0;
    int above = 0;
    int arrival;
    int protected_arrival;
    int quiet;
    int state;
    int update;
    int c;
    int k;

    /* ingress and filters per channel */
    for (c = 0; c < KGL_MODEL_CHANNELS; c++) {
        struct kgl_channel_state *channel = &block->channel[c];
        const struct kgl_model_channel_config *setting = &config->channel[c];
        int raw = block->partial[c];
        int slot = (int)(n & HISTORY_MASK);
        int64_t x;
        int64_t previous;
        int64_t total;
        int32_t y1;
        int32_t y;

        block->raw[n & RAW_MASK][c] = (uint16_t)raw;
        if (raw == 0 || raw == full) {
            overrange = 1;
            block->counter[KGL_COUNT_OVERRANGE]++;
        }

        if (n > 0 && raw == channel->last_raw) {
            if (channel->run < 65535)
                channel->run++;
        } else {
            channel->run = 0;
        }
        channel->last_raw = raw;
        if (config->stuck_limit != 0 && channel->run >= config->stuck_limit) {
            if (!channel->stuck)
                block->counter[KGL_COUNT_STUCK_EVENTS]++;
            channel->stuck = 1;
        } else {
            channel->stuck = 0;
        }

        x = kgl_model_floor_shift(
            (int64_t)(raw - (int)(setting->pedestal & (uint32_t)full)) * (int64_t)setting->gain + 8192,
            14);
        channel->x[slot] = (int32_t)x;
        previous = channel->x[(n - 1) & HISTORY_MASK];
        step += x - previous +
                kgl_model_floor_shift(previous * (int64_t)setting->inv_tau1 + 32768, 16);

        total = 0;
        for (k = 1; k <= config->m1; k++)
            total += channel->x[(n - (uint64_t)k) & HISTORY_MASK];
        y1 = kgl_model_sat(x - channel->x[(n - (uint64_t)config->m1) & HISTORY_MASK] +
                               kgl_model_floor_shift(total * (int64_t)setting->inv_tau1 + 32768, 16),
                           width);
        channel->y1[slot] = y1;

        if (config->double_mwd) {
            total = 0;
            for (k = 1; k <= config->m2; k++)
                total += channel->y1[(n - (uint64_t)k) & HISTORY_MASK];
            y = kgl_model_sat((int64_t)y1 - channel->y1[(n - (uint64_t)config->m2) & HISTORY_MASK] +
                                  kgl_model_floor_shift(total * (int64_t)setting->inv_tau2 + 32768, 16),
                              width);
        } else {
            y = y1;
        }
        channel->y[slot] = y;

        total = 0;
        for (k = 0; k < config->trap_length; k++)
            total += channel->y[(n - (uint64_t)k) & HISTORY_MASK];
        channel->trapezoid = total;
        channel->cft_previous = channel->cft;
        channel->cft = 256 * (int64_t)channel->y[(n - (uint64_t)config->cft_delay) & HISTORY_MASK] -
                       (int64_t)config->cft_fraction * y;
        channel->above = y >= threshold_value(setting->threshold);
        above |= channel->above;
    }

    /* leading edge of A */
    edge = step + block->step_previous;
    arrival = edge >= threshold && block->edge_previous < threshold;
    block->step_previous = step;
    block->edge_previous = edge;

    /* state at this instant */
    if (block->mode == KGL_MODE_BUSY &&
        n == block->hit.arrival + (uint64_t)block->holdoff_effective) {
        finish_hit(model, b);
        if (block->drain_after_hit) {
            block->drain_after_hit = 0;
            start_drain(block);
        } else {
            block->mode = KGL_MODE_IDLE;
        }
    }
    if (block->start_armed && block->start_delay == 0)
        commit_decide(block);
    state = block->mode;
    block->state_history[n & (KGL_STATE_HISTORY - 1)] = state;

    /* arrival outcome */
    protected_arrival = block->has_arrival &&
                        n - block->last_arrival <= (uint64_t)(block->m + config->cft_delay);
    if (arrival && model->global.run) {
        switch (state) {
        case KGL_MODE_BUSY:
            block->counter[KGL_COUNT_PILEUP]++;
            block->hit.pileup = 1;
            break;
        case KGL_MODE_DRAIN:
        case KGL_MODE_FILL:
        case KGL_MODE_BASELINE:
            block->counter[KGL_COUNT_DRAIN_LOSS]++;
            break;
        default:
            if (protected_arrival)
                block->counter[KGL_COUNT_PILEUP]++;
            else
                open_hit(block, count);
            break;
        }
    }
    quiet = (state == KGL_MODE_IDLE || state == KGL_MODE_BASELINE) && !arrival &&
            !protected_arrival && !above;
    if (arrival) {
        block->has_arrival = 1;
        block->last_arrival = n;
    }

    if (block->mode == KGL_MODE_BUSY)
        collect_hit(block, overrange, count);
    update = baseline_step(block, quiet);
    finish_snapshots(model, b);

    if (model->global.run && state != KGL_MODE_IDLE) {
        block->counter[KGL_COUNT_DEAD_TIME]++;
        if (state == KGL_MODE_DRAIN)
            block->drain_dead++;
    }

    /* transitions at the end of the instant */
    if (block->mode == KGL_MODE_FILL && n + 1 >= (uint64_t)block->fill)
        block->mode = KGL_MODE_BASELINE;
    else if (state == KGL_MODE_BASELINE && update)
        block->mode = KGL_MODE_IDLE;
    block->instant++;

    /* The last drain instant of a lane that kept its lock ends in t0(D) + 127,
     * so its clear meets the sample of the next cycle. A lane that lost its
     * lock in the drain already counts to that cycle. */
    if (state == KGL_MODE_DRAIN && !block->drain_timed && drain_step(model, b) &&
        block->clear_left == 0)
        block->clear_left = 1;
}

/* Lane input of one cycle */

/* A locked lane decides a started commit a few cycles later, any other lane
 * drains over the next 32 steps */
static void step_start(struct kgl_model *model, int b)
{
    struct kgl_block *block = &model->block[b];

    if (!commit_start(model, block))
        return;
    if (block->active.enable && block->locked) {
        if (block->start_armed) {
            block->start_again = 1;
        } else {
            block->start_armed = 1;
            block->start_delay = 3;
        }
    } else if (block->mode == KGL_MODE_IDLE) {
        block->pending = 0;
        block->commit_taken = 1;
        start_timed_drain(block);
    }
}

static void lock_lane(struct kgl_model *model, int b)
{
    struct kgl_block *block = &model->block[b];
    int drain_left = block->drain_left;

    /* A relock inside a drain that lost its lock counts the instants whose
     * channel 3 comes by t0(D) + 127. With none left, the apply stays in
     * t0(D) + 126. */
    if (drain_left >= 2)
        block->drain_count = KGL_MODEL_DRAIN_INSTANTS - ((drain_left - 2) / 4 + 1);
    block->locked = 1;
    kgl_lane_clear(model, b);
    if (drain_left == 1)
        block->drain_left = 1;
    if (block->mode != KGL_MODE_DRAIN)
        block->mode = KGL_MODE_FILL;
}

/* A started commit that is still waiting for its deciding instant n is taken
 * when the state of n - 5 allows it, and then drains by the time base over the
 * steps after channel 3 of n was due. Returns the cycles until then, or -1. */
static int waiting_commit(const struct kgl_block *block)
{
    int ahead = 3 - block->expected_tag;
    uint64_t decide = block->instant;
    int earlier;

    if (!block->start_armed)
        return -1;
    if (ahead < block->start_delay) {
        ahead += 4;
        decide++;
    }
    earlier = block->state_history[(decide - 5) & (KGL_STATE_HISTORY - 1)];
    if (earlier != KGL_MODE_IDLE && earlier != KGL_MODE_BUSY)
        return -1;
    return ahead;
}

static void lose_lock(struct kgl_model *model, int b)
{
    struct kgl_block *block = &model->block[b];
    int hold = waiting_commit(block);

    block->counter[KGL_COUNT_TAG_ERRORS]++;
    block->locked = 0;
    block->start_armed = 0;
    block->start_again = 0;
    drop_snapshots(model, b);
    if (block->mode == KGL_MODE_BUSY)
        block->counter[KGL_COUNT_DRAIN_LOSS]++;
    if (hold >= 0) {
        block->pending = 0;
        block->commit_taken = 1;
        block->drain_after_hit = 0;
        start_timed_drain(block);
        block->drain_hold = hold;
    } else if (block->mode == KGL_MODE_BUSY && block->drain_after_hit) {
        block->drain_after_hit = 0;
        start_timed_drain(block);
    } else if (block->mode == KGL_MODE_DRAIN && block->drain_timed) {
        /* A drain by the time base that locked again keeps its steps. Every
         * step so far counts as dead time, including one inside the instant
         * this sample broke, and the apply stays at the 32nd step. */
        if (block->drain_run_steps > block->drain_dead)
            block->counter[KGL_COUNT_DEAD_TIME] +=
                (uint32_t)(block->drain_run_steps - block->drain_dead);
        block->drain_dead = block->drain_run_steps;
    } else if (block->mode == KGL_MODE_DRAIN) {
        /* A drain by instants keeps its apply in cycle t0(D) + 126 and its
         * clear in t0(D) + 128, also after a relock out of phase */
        block->drain_left = DRAIN_APPLY_CLOCK - block->drain_clock;
        block->clear_left = DRAIN_CLEAR_CLOCK - block->drain_clock;
        if (block->drain_left <= 0) {
            block->drain_left = 0;
            kgl_lane_apply(model, b);
        }
    } else {
        block->mode = KGL_MODE_IDLE;
    }
}

void kgl_lane_cycle(struct kgl_model *model, int b)
{
    struct kgl_block *block = &model->block[b];
    const struct kgl_model_lane_input *input = &model->lane[b];
    int sample = input->sample & ((1 << model->sample_width) - 1);
    int step = model->phase == 0 && block->phase_seen == 3;

    if (block->apply_again)
        kgl_lane_apply(model, b);
    if (block->drain_hold > 0)
        block->drain_hold--;
    if (block->drain_clock >= 0 && block->drain_clock < DRAIN_CLEAR_CLOCK &&
        ++block->drain_clock == DRAIN_APPLY_CLOCK)
        drain_apply_cycle(model, b);
    if (block->drain_left > 0 && --block->drain_left == 0)
        kgl_lane_apply(model, b);

    /* The clear of a drain by instants meets the sample of t0(D) + 128 before
     * the lock check. A lane inside an instant drops it, and a lane that finds
     * no valid tag 0 there waits for one, in both cases without a tag error.
     * A valid tag 0 starts the settle, and locks the lane again below when it
     * was inside an instant. */
    if (block->clear_left > 0 && --block->clear_left == 0 && block->locked &&
        (block->expected_tag != 0 || !input->valid || input->tag != 0)) {
        block->locked = 0;
        block->mode = KGL_MODE_IDLE;
    }
    block->phase_seen = model->phase;

    /* An accepted sync gives a step only in phase 3 and never starts a commit,
     * whatever count it loads */
    if (step && !model->sync_load)
        step_start(model, b);
    if (!block->active.enable)
        return;
    if (!block->locked) {
        if (input->valid && input->tag == 0) {
            lock_lane(model, b);
            block->partial[0] = sample;
            block->partial_count = model->count;
            block->expected_tag = 1;
        }
        return;
    }
    if (!input->valid || input->tag != block->expected_tag) {
        lose_lock(model, b);
        return;
    }
    block->partial[input->tag] = sample;
    if (input->tag == 0)
        block->partial_count = model->count;
    block->expected_tag = (input->tag + 1) & 3;
    if (input->tag == 3)
        lane_instant(model, b);
    if (block->start_delay > 0)
        block->start_delay--;
}

/* Time base step of a block, called in the cycle before the step. A drain by
 * the time base ends at its 32nd step even when the lane locked again, and the
 * apply meets the sample of the step cycle. A sync accepted in phase 0, 1 or 2
 * also comes here but is no step. */
void kgl_lane_tick(struct kgl_model *model, int b)
{
    struct kgl_block *block = &model->block[b];
    int locked;

    if (block->mode != KGL_MODE_DRAIN || block->phase_seen != 3 || block->drain_hold > 0)
        return;
    locked = block->active.enable && block->locked;
    if (block->drain_timed) {
        block->drain_steps++;
        if (model->global.run)
            block->drain_run_steps++;

        /* a relocked lane counts its drain instants instead, and drops the one in progress */
        if (!locked && model->global.run) {
            block->counter[KGL_COUNT_DEAD_TIME]++;
            block->drain_dead++;
        }
        /* The lane is cleared here for the sample of the apply cycle, but the
         * apply takes the shadow as it stands in that cycle and shows the
         * commit pending in it, so the settings are taken once more before
         * that sample. No sample comes in between, so the second clear finds
         * the lane as the first one left it. */
        if (block->drain_steps >= KGL_MODEL_DRAIN_INSTANTS) {
            block->locked = 0;
            kgl_lane_apply(model, b);
            block->commit_taken = 1;
            block->apply_again = 1;
        }
        return;
    }
    if (locked)
        return;

    /* only steps up to t0(D) + 124 count in a drain by instants that lost its lock */
    if (block->drain_left > 0) {
        if (block->drain_left >= 3 && model->global.run)
            block->counter[KGL_COUNT_DEAD_TIME]++;
        return;
    }
    if (model->global.run) {
        block->counter[KGL_COUNT_DEAD_TIME]++;
        block->drain_dead++;
    }
    drain_step(model, b);
}
