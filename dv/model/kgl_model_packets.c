/* Egress packets: encoding, decoding and the per-class checker */
#include "kgl_model.h"

#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define MESSAGE_LIMIT 16
#define MESSAGE_LENGTH 480
#define TRIGGER_MASK ((UINT64_C(1) << 40) - 1)

static uint64_t header(int type, int length, int block)
{
    return ((uint64_t)(unsigned)type << 60) | ((uint64_t)(unsigned)length << 52) |
           ((uint64_t)((unsigned)block & 0x1Fu) << 47);
}

static unsigned field(uint64_t value, int high, int low)
{
    return (unsigned)((value >> low) & ((UINT64_C(1) << (high - low + 1)) - 1));
}

/* Encoding */

void kgl_model_encode_single(const struct kgl_model_single *single,
                             struct kgl_model_packet *packet)
{
    memset(packet, 0, sizeof *packet);
    packet->type = KGL_PACKET_SINGLE;
    packet->block = single->block;
    packet->length = 2;
    packet->beat[0] = header(KGL_PACKET_SINGLE, 2, single->block) |
                      ((uint64_t)((unsigned)single->crystal & 0xFFu) << 39) |
                      ((uint64_t)((unsigned)single->x & 0x3Fu) << 33) |
                      ((uint64_t)((unsigned)single->y & 0x3Fu) << 27) |
                      ((uint64_t)(single->flags & 0x7u) << 23) | (single->energy & 0xFFFFu);
    packet->beat[1] = single->time & KGL_MODEL_TIME_MASK;
}

void kgl_model_encode_coinc(const struct kgl_model_coinc *coinc, struct kgl_model_packet *packet)
{
    int type = coinc->delayed ? KGL_PACKET_DELAYED : KGL_PACKET_PROMPT;

    memset(packet, 0, sizeof *packet);
    packet->type = type;
    packet->block = coinc->a.block;
    packet->length = 3;
    packet->beat[0] = header(type, 3, 0) | ((uint64_t)((unsigned)coinc->a.block & 0x3Fu) << 46) |
                      ((uint64_t)((unsigned)coinc->b.block & 0x3Fu) << 40) |
                      ((uint64_t)((unsigned)coinc->time_difference & 0xFFFFu) << 24);
    packet->beat[1] = ((uint64_t)((unsigned)coinc->a.crystal & 0xFFu) << 56) |
                      (coinc->a.time & KGL_MODEL_TIME_MASK);
    packet->beat[2] = ((uint64_t)(coinc->a.energy & 0xFFFFu) << 48) |
                      ((uint64_t)(coinc->b.energy & 0xFFFFu) << 32) |
                      ((uint64_t)((unsigned)coinc->b.crystal & 0xFFu) << 24) |
                      ((uint64_t)(coinc->a.flags & 0xFu) << 20) |
                      ((uint64_t)(coinc->b.flags & 0xFu) << 16);
}

/* Decoding, 0 when the packet is well formed */

int kgl_model_packet_class(int type)
{
    switch (type) {
    case KGL_PACKET_SINGLE:
        return KGL_CLASS_SINGLES;
    case KGL_PACKET_PROMPT:
        return KGL_CLASS_PROMPT;
    case KGL_PACKET_DELAYED:
        return KGL_CLASS_DELAYED;
    case KGL_PACKET_SNAPSHOT:
        return KGL_CLASS_SNAPSHOT;
    case KGL_PACKET_FRAME_MARK:
        return KGL_CLASS_FRAME;
    default:
        return -1;
    }
}

/* Scheduling inside the singles list and the snapshot class */

int kgl_model_effective_weight(int weight)
{
    return weight < 1 ? 1 : weight;
}

static int list_waiting(uint32_t waiting, int block)
{
    return block < 32 && ((waiting >> block) & 1u) != 0;
}

/* One cycle of rounds while every block of the mask has a single waiting at
 * each take. Round r visits, in index order, each of them whose weight is r
 * or more, and the cycle ends with the largest of their weights. Returns the
 * cycle length, which is the sum of their weights, and writes up to capacity
 * blocks to order. */
int kgl_model_list_cycle(const int *weight, int num_blocks, uint32_t waiting, int *order,
                         int capacity)
{
    int rounds = 0;
    int length = 0;
    int round;
    int block;

    for (block = 0; block < num_blocks; block++) {
        if (list_waiting(waiting, block) && kgl_model_effective_weight(weight[block]) > rounds)
            rounds = kgl_model_effective_weight(weight[block]);
    }
    for (round = 1; round <= rounds; round++) {
        for (block = 0; block < num_blocks; block++) {
            if (!list_waiting(waiting, block) || kgl_model_effective_weight(weight[block]) < round)
                continue;
            if (order != NULL && length < capacity)
                order[length] = block;
            length++;
        }
    }
    return length;
}

/* Largest |n_a * w_b - n_b * w_a| over any run of consecutive takes in which
 * blocks a and b both have a single waiting at every take, n being the singles
 * each block receives in the run. Each receives exactly its weight in every
 * cycle, so the difference is periodic and its range over one cycle is the
 * bound. That range is w_min * (w_max - w_min + 1), whatever the other blocks
 * do: with equal weights it is one weight, and for 1 against 255 it is 255,
 * that is one single of the lighter block. */
int64_t kgl_model_list_pair_bound(const int *weight, int num_blocks, uint32_t waiting, int a,
                                  int b)
{
    int64_t weight_a;
    int64_t weight_b;
    int64_t difference = 0;
    int64_t highest = 0;
    int64_t lowest = 0;
    int rounds = 0;
    int round;
    int block;

    if (a < 0 || b < 0 || a >= num_blocks || b >= num_blocks || a == b)
        return 0;
    waiting |= (UINT32_C(1) << a) | (UINT32_C(1) << b);
    weight_a = kgl_model_effective_weight(weight[a]);
    weight_b = kgl_model_effective_weight(weight[b]);
    for (block = 0; block < num_blocks; block++) {
        if (list_waiting(waiting, block) && kgl_model_effective_weight(weight[block]) > rounds)
            rounds = kgl_model_effective_weight(weight[block]);
    }
    for (round = 1; round <= rounds; round++) {
        for (block = 0; block < num_blocks; block++) {
            if (!list_waiting(waiting, block) || kgl_model_effective_weight(weight[block]) < round)
                continue;
            if (block == a)
                difference += weight_b;
            else if (block == b)
                difference -= weight_a;
            if (difference > highest)
                highest = difference;
            if (difference < lowest)
                lowest = difference;
        }
    }
    return highest - lowest;
}

/* Quantum of a snapshot block, which a backlogged block receives in every round */
int kgl_model_snapshot_round_beats(int weight)
{
    return 8 * kgl_model_effective_weight(weight);
}

/* Largest |s_a * w_b - s_b * w_a| over any run of consecutive snapshot packets
 * in which blocks a and b both stay backlogged, s being the beats each block
 * receives in the run. Both gain their quantum at every round start, so
 * s = 8 * w * rounds - (deficit at the end - deficit at the start). A deficit
 * never goes negative and ends a round below 33 beats (the longest packet),
 * so it stays within 0 to 8 * w + 32, which gives the bound
 * w_b * (8 * w_a + 32) + w_a * (8 * w_b + 32). Divided by 8 * w_a * w_b it
 * is 2 + 4 / w_a + 4 / w_b rounds. */
int64_t kgl_model_snapshot_pair_bound(int weight_a, int weight_b)
{
    int64_t first = kgl_model_effective_weight(weight_a);
    int64_t second = kgl_model_effective_weight(weight_b);
    int64_t carry = KGL_MODEL_MAX_WORDS;

    return second * (8 * first + carry) + first * (8 * second + carry);
}

int kgl_model_decode_single(const struct kgl_model_packet *packet, struct kgl_model_single *single)
{
    uint64_t first = packet->beat[0];

    if (packet->length != 2 || field(first, 63, 60) != KGL_PACKET_SINGLE ||
        field(first, 59, 52) != 2)
        return 1;
    if (field(first, 26, 26) != 0 || field(first, 22, 16) != 0 || (packet->beat[1] >> 54) != 0)
        return 2;
    memset(single, 0, sizeof *single);
    single->block = (int)field(first, 51, 47);
    single->crystal = (int)field(first, 46, 39);
    single->x = (int)field(first, 38, 33);
    single->y = (int)field(first, 32, 27);
    single->flags = field(first, 25, 23);
    single->energy = field(first, 15, 0);
    single->time = packet->beat[1];
    return 0;
}

int kgl_model_decode_coinc(const struct kgl_model_packet *packet, struct kgl_model_coinc *coinc)
{
    uint64_t first = packet->beat[0];
    unsigned type = field(first, 63, 60);
    unsigned difference;

    if (packet->length != 3 || (type != KGL_PACKET_PROMPT && type != KGL_PACKET_DELAYED) ||
        field(first, 59, 52) != 3)
        return 1;
    if (field(first, 23, 0) != 0 || field(packet->beat[1], 55, 54) != 0 ||
        field(packet->beat[2], 15, 0) != 0 || field(packet->beat[2], 23, 23) != 0 ||
        field(packet->beat[2], 19, 19) != 0)
        return 2;
    memset(coinc, 0, sizeof *coinc);
    coinc->delayed = type == KGL_PACKET_DELAYED;
    coinc->a.block = (int)field(first, 51, 46);
    coinc->b.block = (int)field(first, 45, 40);
    difference = field(first, 39, 24);
    coinc->time_difference = (difference & 0x8000u) ? (int)difference - 0x10000 : (int)difference;
    coinc->a.crystal = (int)field(packet->beat[1], 63, 56);
    coinc->a.time = packet->beat[1] & KGL_MODEL_TIME_MASK;
    coinc->a.energy = field(packet->beat[2], 63, 48);
    coinc->b.energy = field(packet->beat[2], 47, 32);
    coinc->b.crystal = (int)field(packet->beat[2], 31, 24);
    coinc->a.flags = field(packet->beat[2], 23, 20);
    coinc->b.flags = field(packet->beat[2], 19, 16);
    return 0;
}

int kgl_model_check_snapshot(const struct kgl_model_packet *packet, int num_blocks,
                             int sample_width)
{
    uint64_t first = packet->beat[0];
    int words = packet->length - 1;
    int word;
    int c;

    if (field(first, 63, 60) != KGL_PACKET_SNAPSHOT || (int)field(first, 59, 52) != packet->length)
        return 1;
    if (words < 1 || words > KGL_MODEL_MAX_WORDS || (int)field(first, 51, 47) >= num_blocks)
        return 2;
    if ((int)field(first, 46, 41) > words || field(first, 40, 40) != 0)
        return 3;
    for (word = 1; word <= words; word++) {
        for (c = 0; c < KGL_MODEL_CHANNELS; c++) {
            if ((field(packet->beat[word], 16 * c + 15, 16 * c) >> sample_width) != 0)
                return 4;
        }
    }
    return 0;
}

int kgl_model_check_frame_mark(const struct kgl_model_packet *packet, int num_blocks)
{
    uint64_t first = packet->beat[0];

    if (field(first, 63, 60) != KGL_PACKET_FRAME_MARK || packet->length != 2 + 2 * num_blocks ||
        (int)field(first, 59, 52) != packet->length)
        return 1;
    if (field(first, 51, 32) != 0)
        return 2;
    if ((packet->beat[1] >> 54) != 0 || (packet->beat[1] & 0x3Fu) != 0)
        return 3;
    return 0;
}

/* Expected packets */

static struct kgl_fifo *expect_fifo(const struct kgl_model *model, int class_id, int block)
{
    struct kgl_model *writable = (struct kgl_model *)model;

    switch (class_id) {
    case KGL_CLASS_PROMPT:
        return &writable->prompt.records;
    case KGL_CLASS_DELAYED:
        return &writable->delayed.records;
    case KGL_CLASS_SINGLES:
        if (block < 0 || block >= model->num_blocks)
            return NULL;
        return &writable->block[block].singles_list;
    case KGL_CLASS_SNAPSHOT:
        if (block < 0 || block >= model->num_blocks)
            return NULL;
        return &writable->block[block].snapshots;
    default:
        return NULL;
    }
}

static int encode_at(const struct kgl_model *model, int class_id, int block, size_t index,
                     struct kgl_model_packet *packet)
{
    struct kgl_fifo *fifo = expect_fifo(model, class_id, block);
    const void *element;

    if (fifo == NULL || (element = kgl_fifo_at(fifo, index)) == NULL)
        return 0;
    if (class_id == KGL_CLASS_PROMPT || class_id == KGL_CLASS_DELAYED)
        kgl_model_encode_coinc(element, packet);
    else if (class_id == KGL_CLASS_SINGLES)
        kgl_model_encode_single(element, packet);
    else
        *packet = *(const struct kgl_model_packet *)element;
    return 1;
}

size_t kgl_model_expect_count(const struct kgl_model *model, int class_id, int block)
{
    struct kgl_fifo *fifo = expect_fifo(model, class_id, block);

    return fifo == NULL ? 0 : fifo->count;
}

int kgl_model_expect_peek(const struct kgl_model *model, int class_id, int block,
                          struct kgl_model_packet *packet)
{
    return encode_at(model, class_id, block, 0, packet);
}

void kgl_model_expect_pop(struct kgl_model *model, int class_id, int block)
{
    struct kgl_fifo *fifo = expect_fifo(model, class_id, block);

    if (fifo != NULL)
        kgl_fifo_pop(fifo);
}

const struct kgl_model_coinc *kgl_model_coinc_peek(const struct kgl_model *model, int delayed)
{
    return kgl_fifo_at(delayed ? &model->delayed.records : &model->prompt.records, 0);
}

const struct kgl_model_single *kgl_model_single_peek(const struct kgl_model *model, int block)
{
    if (block < 0 || block >= model->num_blocks)
        return NULL;
    return kgl_fifo_at(&model->block[block].singles_list, 0);
}

/* Checker. Observed packets wait per class (and per block for the singles list and
 * snapshots) until the model has the matching expected packet. */

struct kgl_checker {
    struct kgl_model_packet current;
    int beats;
    struct kgl_fifo observed[KGL_CLASSES][KGL_MODEL_MAX_BLOCKS];
    uint32_t skipped[KGL_CLASSES][KGL_MODEL_MAX_BLOCKS];
    uint32_t matched[KGL_CLASSES][KGL_MODEL_MAX_BLOCKS];
    int errors;
    int has_frame;
    uint32_t last_frame;
    int messages;
    char message[MESSAGE_LIMIT * (MESSAGE_LENGTH + 1) + MESSAGE_LENGTH];
    size_t message_length;
};

static struct kgl_checker *checker_of(struct kgl_model *model)
{
    int class_id;
    int block;

    if (model->checker == NULL) {
        model->checker = calloc(1, sizeof *model->checker);
        if (model->checker == NULL)
            abort();
        for (class_id = 0; class_id < KGL_CLASSES; class_id++) {
            for (block = 0; block < KGL_MODEL_MAX_BLOCKS; block++)
                kgl_fifo_init(&model->checker->observed[class_id][block],
                              sizeof(struct kgl_model_packet));
        }
    }
    return model->checker;
}

void kgl_checker_free(struct kgl_model *model)
{
    int class_id;
    int block;

    if (model->checker == NULL)
        return;
    for (class_id = 0; class_id < KGL_CLASSES; class_id++) {
        for (block = 0; block < KGL_MODEL_MAX_BLOCKS; block++)
            kgl_fifo_free(&model->checker->observed[class_id][block]);
    }
    free(model->checker);
    model->checker = NULL;
}

void kgl_checker_reset(struct kgl_model *model)
{
    struct kgl_checker *checker = model->checker;
    int class_id;
    int block;

    if (checker == NULL)
        return;
    for (class_id = 0; class_id < KGL_CLASSES; class_id++) {
        for (block = 0; block < KGL_MODEL_MAX_BLOCKS; block++)
            kgl_fifo_clear(&checker->observed[class_id][block]);
    }
    checker->beats = 0;
    checker->has_frame = 0;
}

/* Every mismatch is counted, and the first ones are kept in full */
static void report(struct kgl_checker *checker, const char *format, ...)
{
    char line[MESSAGE_LENGTH];
    va_list arguments;
    int written;

    checker->errors++;
    if (checker->messages > MESSAGE_LIMIT)
        return;
    if (checker->messages == MESSAGE_LIMIT) {
        snprintf(line, sizeof line, "later mismatches are counted but not listed");
    } else {
        va_start(arguments, format);
        written = vsnprintf(line, sizeof line, format, arguments);
        va_end(arguments);
        if (written < 0)
            snprintf(line, sizeof line, "mismatch with an unprintable message");
    }
    checker->messages++;
    checker->message_length += (size_t)snprintf(checker->message + checker->message_length,
                                                sizeof checker->message - checker->message_length,
                                                "%s\n", line);
}

static const char *class_name(int class_id)
{
    static const char *const names[KGL_CLASSES] = {"prompt", "delayed", "single", "snapshot",
                                                    "frame mark"};

    return class_id >= 0 && class_id < KGL_CLASSES ? names[class_id] : "unknown";
}

static int same_packet(const struct kgl_model_packet *a, const struct kgl_model_packet *b)
{
    int beat;

    if (a->length != b->length)
        return 0;
    for (beat = 0; beat < a->length; beat++) {
        if (a->beat[beat] != b->beat[beat])
            return 0;
    }
    return 1;
}

static void report_mismatch(struct kgl_checker *checker, int class_id, int block,
                            const struct kgl_model_packet *observed,
                            const struct kgl_model_packet *expected)
{
    int beat;

    for (beat = 0; beat < observed->length && beat < expected->length; beat++) {
        if (observed->beat[beat] != expected->beat[beat])
            break;
    }
    report(checker, "%s block %d: beat %d is 0x%016llx, expected 0x%016llx (lengths %d and %d)",
           class_name(class_id), block, beat,
           (unsigned long long)(beat < observed->length ? observed->beat[beat] : 0),
           (unsigned long long)(beat < expected->length ? expected->beat[beat] : 0),
           observed->length, expected->length);
}

static int64_t trigger_difference(uint64_t a, uint64_t b)
{
    uint64_t difference = (a - b) & TRIGGER_MASK;

    if (difference & (UINT64_C(1) << 39))
        return (int64_t)difference - ((int64_t)1 << 40);
    return (int64_t)difference;
}

/* Positive when a belongs after b in its block's stream */
static int64_t packet_order(const struct kgl_model_packet *a, const struct kgl_model_packet *b,
                            int class_id)
{
    if (class_id == KGL_CLASS_SINGLES)
        return kgl_time_difference(a->beat[1], b->beat[1]);
    return trigger_difference(a->beat[0], b->beat[0]);
}

/* Records leave in the order of the later single's time, which is the time of
 * A plus the positive part of the difference (plus the delay, for every
 * delayed record alike). A packet that fails to decode sorts as equal. */
static int64_t coinc_order(const struct kgl_model_packet *a, const struct kgl_model_packet *b)
{
    struct kgl_model_coinc first;
    struct kgl_model_coinc second;

    if (kgl_model_decode_coinc(a, &first) != 0 || kgl_model_decode_coinc(b, &second) != 0)
        return 0;
    return kgl_time_difference(
        (first.a.time + (uint64_t)(first.time_difference > 0 ? first.time_difference : 0)) &
            KGL_MODEL_TIME_MASK,
        (second.a.time + (uint64_t)(second.time_difference > 0 ? second.time_difference : 0)) &
            KGL_MODEL_TIME_MASK);
}

/* Coincidences are exact: a record the chip left out or added is reported on
 * its own, so one difference does not shift the rest of the stream. Records
 * with the same header (blocks and time difference) are counterparts. */
static void match_exact(struct kgl_model *model, struct kgl_checker *checker, int class_id)
{
    struct kgl_fifo *observed = &checker->observed[class_id][0];
    struct kgl_model_packet expected;

    while (observed->count > 0 && kgl_model_expect_peek(model, class_id, 0, &expected)) {
        const struct kgl_model_packet *packet = kgl_fifo_at(observed, 0);
        int64_t order = packet->beat[0] == expected.beat[0] ? 0 : coinc_order(packet, &expected);

        if (same_packet(packet, &expected)) {
            checker->matched[class_id][0]++;
        } else if (order > 0) {
            report(checker, "%s: expected record missing, header 0x%016llx, time of A 0x%014llx",
                   class_name(class_id), (unsigned long long)expected.beat[0],
                   (unsigned long long)expected.beat[1]);
            kgl_model_expect_pop(model, class_id, 0);
            continue;
        } else if (order < 0) {
            report(checker, "%s: unexpected record, header 0x%016llx, time of A 0x%014llx",
                   class_name(class_id), (unsigned long long)packet->beat[0],
                   (unsigned long long)packet->beat[1]);
            kgl_fifo_pop(observed);
            continue;
        } else {
            report_mismatch(checker, class_id, 0, packet, &expected);
        }
        kgl_fifo_pop(observed);
        kgl_model_expect_pop(model, class_id, 0);
    }
}

/* Entries of the singles list and snapshots may be dropped at the egress, so an
 * observed packet matches the first equal expected one and skips those before it. */
static void match_with_drops(struct kgl_model *model, struct kgl_checker *checker, int class_id,
                             int block, int final)
{
    struct kgl_fifo *observed = &checker->observed[class_id][block];
    size_t available;
    size_t index;

    while (observed->count > 0) {
        const struct kgl_model_packet *packet = kgl_fifo_at(observed, 0);
        struct kgl_model_packet expected;
        int found = 0;
        int passed = 0;
        size_t counterpart = SIZE_MAX;

        available = kgl_model_expect_count(model, class_id, block);
        for (index = 0; index < available; index++) {
            encode_at(model, class_id, block, index, &expected);
            if (same_packet(packet, &expected)) {
                found = 1;
                break;
            }
            if (counterpart == SIZE_MAX && packet_order(&expected, packet, class_id) == 0)
                counterpart = index;
            if (packet_order(&expected, packet, class_id) > 0) {
                passed = 1;
                break;
            }
        }
        if (found) {
            checker->skipped[class_id][block] += (uint32_t)index;
            while (index-- > 0)
                kgl_model_expect_pop(model, class_id, block);
            kgl_model_expect_pop(model, class_id, block);
            checker->matched[class_id][block]++;
        } else if ((passed || final) && counterpart != SIZE_MAX) {
            /* An entry with the same time is taken as this packet's counterpart
             * and consumed, so one wrong field gives one report. */
            encode_at(model, class_id, block, counterpart, &expected);
            report_mismatch(checker, class_id, block, packet, &expected);
            checker->skipped[class_id][block] += (uint32_t)counterpart;
            for (index = 0; index <= counterpart; index++)
                kgl_model_expect_pop(model, class_id, block);
        } else if (passed || final) {
            if (available > 0) {
                encode_at(model, class_id, block, 0, &expected);
                report_mismatch(checker, class_id, block, packet, &expected);
            } else {
                report(checker, "%s block %d: unexpected packet, header 0x%016llx",
                       class_name(class_id), block, (unsigned long long)packet->beat[0]);
            }
        } else {
            return;
        }
        kgl_fifo_pop(observed);
    }
}

static void check_frame(struct kgl_model *model, struct kgl_checker *checker,
                        const struct kgl_model_packet *packet)
{
    uint32_t number = (uint32_t)(packet->beat[0] & 0xFFFFFFFFu);
    int status = kgl_model_check_frame_mark(packet, model->num_blocks);
    struct kgl_model_frame frame = {0, 0};
    int found = 0;

    if (status != 0) {
        report(checker, "frame mark: malformed (%d), header 0x%016llx", status,
               (unsigned long long)packet->beat[0]);
        return;
    }
    /* numbers restart at 0 with every run, and merged boundaries skip numbers */
    if (checker->has_frame && number != 0 && number <= checker->last_frame)
        report(checker, "frame mark: number %u after %u", number, checker->last_frame);

    /* The mark must name one of the model's boundaries, and those it skipped
     * were merged into it */
    while (model->frames.count > 0 && !found) {
        frame = *(const struct kgl_model_frame *)kgl_fifo_at(&model->frames, 0);
        found = frame.number == number;
        kgl_fifo_pop(&model->frames);
    }
    if (!found)
        report(checker, "frame mark %u: no such boundary in the model", number);
    else if (packet->beat[1] != ((frame.count << 6) & KGL_MODEL_TIME_MASK))
        report(checker, "frame mark %u: boundary time 0x%014llx, expected 0x%014llx", number,
               (unsigned long long)packet->beat[1],
               (unsigned long long)((frame.count << 6) & KGL_MODEL_TIME_MASK));
    checker->has_frame = 1;
    checker->last_frame = number;
    checker->matched[KGL_CLASS_FRAME][0]++;
}

static void complete_packet(struct kgl_model *model, struct kgl_checker *checker)
{
    struct kgl_model_packet *packet = &checker->current;
    struct kgl_model_single single;
    struct kgl_model_coinc coinc;
    int declared = (int)field(packet->beat[0], 59, 52);
    int class_id;
    int block = (int)field(packet->beat[0], 51, 47);

    packet->type = (int)field(packet->beat[0], 63, 60);
    packet->block = block;
    class_id = kgl_model_packet_class(packet->type);
    if (declared != packet->length) {
        report(checker, "%s: %d beats, header says %d", class_name(class_id), packet->length,
               declared);
        return;
    }
    switch (class_id) {
    case KGL_CLASS_FRAME:
        check_frame(model, checker, packet);
        return;
    case KGL_CLASS_SNAPSHOT:
        if (kgl_model_check_snapshot(packet, model->num_blocks, model->sample_width) != 0) {
            report(checker, "snapshot: malformed, header 0x%016llx",
                   (unsigned long long)packet->beat[0]);
            return;
        }
        break;
    case KGL_CLASS_SINGLES:
        if (kgl_model_decode_single(packet, &single) != 0 || block >= model->num_blocks) {
            report(checker, "single: malformed, header 0x%016llx",
                   (unsigned long long)packet->beat[0]);
            return;
        }
        break;
    case KGL_CLASS_PROMPT:
    case KGL_CLASS_DELAYED:
        if (kgl_model_decode_coinc(packet, &coinc) != 0) {
            report(checker, "%s: malformed, header 0x%016llx", class_name(class_id),
                   (unsigned long long)packet->beat[0]);
            return;
        }
        block = 0;
        break;
    default:
        report(checker, "unknown packet type %d", packet->type);
        return;
    }

    *(struct kgl_model_packet *)kgl_fifo_push(&checker->observed[class_id][block]) = *packet;
    if (class_id == KGL_CLASS_PROMPT || class_id == KGL_CLASS_DELAYED)
        match_exact(model, checker, class_id);
    else
        match_with_drops(model, checker, class_id, block, 0);
}

int kgl_model_observe_beat(struct kgl_model *model, uint64_t data, int last)
{
    struct kgl_checker *checker = checker_of(model);
    int before = checker->errors;
    int class_id;
    int block;

    if (checker->beats < KGL_MODEL_MAX_BEATS)
        checker->current.beat[checker->beats] = data;
    checker->beats++;
    if (last) {
        checker->current.length = checker->beats;
        if (checker->beats > KGL_MODEL_MAX_BEATS)
            report(checker, "packet of %d beats", checker->beats);
        else
            complete_packet(model, checker);
        checker->beats = 0;
    }

    /* packets seen before the model produced them are retried as the model catches up */
    match_exact(model, checker, KGL_CLASS_PROMPT);
    match_exact(model, checker, KGL_CLASS_DELAYED);
    for (class_id = KGL_CLASS_SINGLES; class_id <= KGL_CLASS_SNAPSHOT; class_id++) {
        for (block = 0; block < model->num_blocks; block++)
            match_with_drops(model, checker, class_id, block, 0);
    }
    return checker->errors - before;
}

int kgl_model_check_errors(const struct kgl_model *model)
{
    return model->checker == NULL ? 0 : model->checker->errors;
}

const char *kgl_model_check_message(const struct kgl_model *model)
{
    return model->checker == NULL ? "" : model->checker->message;
}

/* A mismatch found by a bound checker inside the chip joins the stream report */
void kgl_model_check_note(struct kgl_model *model, const char *text)
{
    report(checker_of(model), "%s", text);
}

/* At the end of a test: leftover coincidences are errors, leftover singles-list
 * and snapshot entries count as dropped. Returns the total error count. */
int kgl_model_check_finish(struct kgl_model *model)
{
    struct kgl_checker *checker = checker_of(model);
    int class_id;
    int block;
    size_t left;

    if (checker->beats != 0)
        report(checker, "stream ends inside a packet after %d beats", checker->beats);
    for (class_id = KGL_CLASS_PROMPT; class_id <= KGL_CLASS_DELAYED; class_id++) {
        match_exact(model, checker, class_id);
        if (checker->observed[class_id][0].count > 0)
            report(checker, "%s: %zu packets beyond the expected ones", class_name(class_id),
                   checker->observed[class_id][0].count);
        left = kgl_model_expect_count(model, class_id, 0);
        if (left > 0)
            report(checker, "%s: %zu expected packets missing", class_name(class_id), left);
        kgl_fifo_clear(&checker->observed[class_id][0]);
        while (kgl_model_expect_count(model, class_id, 0) > 0)
            kgl_model_expect_pop(model, class_id, 0);
    }
    for (class_id = KGL_CLASS_SINGLES; class_id <= KGL_CLASS_SNAPSHOT; class_id++) {
        for (block = 0; block < model->num_blocks; block++) {
            match_with_drops(model, checker, class_id, block, 1);
            left = kgl_model_expect_count(model, class_id, block);
            checker->skipped[class_id][block] += (uint32_t)left;
            while (left-- > 0)
                kgl_model_expect_pop(model, class_id, block);
        }
    }
    return checker->errors;
}

uint32_t kgl_model_check_skipped(const struct kgl_model *model, int class_id, int block)
{
    if (model->checker == NULL || class_id < 0 || class_id >= KGL_CLASSES || block < 0 ||
        block >= KGL_MODEL_MAX_BLOCKS)
        return 0;
    return model->checker->skipped[class_id][block];
}

uint32_t kgl_model_check_matched(const struct kgl_model *model, int class_id, int block)
{
    if (model->checker == NULL || class_id < 0 || class_id >= KGL_CLASSES || block < 0 ||
        block >= KGL_MODEL_MAX_BLOCKS)
        return 0;
    return model->checker->matched[class_id][block];
}
