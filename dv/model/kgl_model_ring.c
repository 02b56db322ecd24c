/* Cascade model: two chips that share one ring stream */
#include "kgl_model.h"
#include "kgl_regs.h"

#include <string.h>

#define SETTINGS_WORDS (9 + 2 * KGL_MODEL_RING_BLOCKS)

/* Joining */

int kgl_model_ring_join(struct kgl_model *first, struct kgl_model *second)
{
    if (first == NULL || second == NULL || first == second)
        return 1;
    kgl_model_ring_leave(first);
    kgl_model_ring_leave(second);
    first->peer = second;
    second->peer = first;
    return 0;
}

void kgl_model_ring_leave(struct kgl_model *model)
{
    if (model->peer != NULL && model->peer->peer == model)
        model->peer->peer = NULL;
    model->peer = NULL;
}

/* Settings digest */

uint16_t kgl_model_casc_crc_word(uint16_t crc, uint32_t word)
{
    int bit;

    for (bit = 31; bit >= 0; bit--) {
        unsigned feedback = ((unsigned)(crc >> 15) ^ (unsigned)(word >> bit)) & 1u;

        crc = (uint16_t)(crc << 1);
        if (feedback)
            crc ^= 0x1021u;
    }
    return crc;
}

/* Over the header and bits 47:0 of the last beat, as two words and a half */
uint16_t kgl_model_casc_check_code(uint64_t header, uint64_t last)
{
    uint16_t crc = 0xFFFFu;
    int bit;

    crc = kgl_model_casc_crc_word(crc, (uint32_t)(header >> 32));
    crc = kgl_model_casc_crc_word(crc, (uint32_t)header);
    for (bit = 47; bit >= 0; bit--) {
        unsigned feedback = ((unsigned)(crc >> 15) ^ (unsigned)(last >> bit)) & 1u;

        crc = (uint16_t)(crc << 1);
        if (feedback)
            crc ^= 0x1021u;
    }
    return crc;
}

/* Read values of the digested registers, in address order */
static int settings_words(const struct kgl_model *model, uint32_t *word)
{
    const struct kgl_model_global_config *global = &model->global;
    int count = 0;
    int block;

    word[count++] = kgl_build_value((uint32_t)model->num_blocks, (uint32_t)model->sample_width,
                                    (uint32_t)model->merge_depth);
    word[count++] = (uint32_t)(global->sync_value & 0xFFFFFFFFu);
    word[count++] = (uint32_t)(global->sync_value >> 32) & KGL_SYNC_VALUE_HI_MASK;
    word[count++] = (uint32_t)global->window;
    word[count++] = (uint32_t)global->delay;
    word[count++] = (uint32_t)global->policy |
                    ((uint32_t)global->prompt_enable << KGL_COINC_POLICY_PROMPT_SHIFT) |
                    ((uint32_t)global->delayed_enable << KGL_COINC_POLICY_DELAYED_SHIFT);
    word[count++] = (global->energy_low << KGL_ENERGY_LOW_SHIFT) |
                    (global->energy_high << KGL_ENERGY_HIGH_SHIFT);
    word[count++] = (uint32_t)global->energy_shift;
    word[count++] = (uint32_t)global->casc_slack;
    for (block = 0; block < 2 * model->num_blocks; block++) {
        word[count++] = (uint32_t)(global->casc_pair_map[block] & 0xFFFFFFFFu);
        word[count++] = (uint32_t)(global->casc_pair_map[block] >> 32);
    }
    return count;
}

static uint16_t digest_of(const uint32_t *word, int count)
{
    uint16_t crc = 0xFFFFu;
    int index;

    for (index = 0; index < count; index++)
        crc = kgl_model_casc_crc_word(crc, word[index]);
    return crc;
}

uint16_t kgl_model_casc_digest(const struct kgl_model *model)
{
    uint32_t word[SETTINGS_WORDS];

    return digest_of(word, settings_words(model, word));
}

/* Link state of a quiet chip */

static int peer_enabled(const struct kgl_model *model)
{
    return model->global.casc_enable && model->peer != NULL && model->peer->global.casc_enable;
}

/* The digest is only computed when the settings differ, since the model asks
 * at every instant */
static int split(const struct kgl_model *model)
{
    uint32_t own[SETTINGS_WORDS];
    uint32_t other[SETTINGS_WORDS];
    int own_count;
    int other_count;

    if (!peer_enabled(model))
        return 0;
    if (model->global.casc_position == model->peer->global.casc_position)
        return 1;
    own_count = settings_words(model, own);
    other_count = settings_words(model->peer, other);
    if (own_count == other_count && memcmp(own, other, sizeof own[0] * (size_t)own_count) == 0)
        return 0;
    return digest_of(own, own_count) != digest_of(other, other_count);
}

int kgl_model_ring_linked(const struct kgl_model *model)
{
    return peer_enabled(model) && !split(model);
}

int kgl_model_ring_owned(const struct kgl_model *model, int global_block)
{
    int first = model->global.casc_enable ? model->global.casc_position * model->num_blocks : 0;

    return global_block >= first && global_block < first + model->num_blocks;
}

int kgl_model_peer_idle(const struct kgl_model *model)
{
    return peer_enabled(model) && !model->peer->global.run && kgl_model_idle(model->peer);
}

uint32_t kgl_model_casc_status(const struct kgl_model *model)
{
    uint32_t status = 0;

    if (!model->global.casc_enable)
        return 0;
    if (split(model))
        status |= KGL_CASC_STATUS_SPLIT_MASK;
    if (kgl_model_peer_idle(model))
        status |= KGL_CASC_STATUS_PEER_IDLE_MASK;
    if (!kgl_model_ring_linked(model))
        status |= KGL_CASC_STATUS_TIMEOUT_MASK;
    return status;
}

/* Ring stream */

static int ring_before(const struct kgl_model_single *a, const struct kgl_model_single *b)
{
    int64_t difference = kgl_time_difference(a->time, b->time);

    return difference < 0 || (difference == 0 && a->block < b->block);
}

/* Moves released singles of both chips into the ring stream in (time, global
 * block) order, as far as both merges have passed, and decides each chip's
 * windows up to there. The ring stream is taken once per chip, with that
 * chip's own settings. Without a linked peer the stream is the chip's own.
 *
 * We predict no gaps and so no withheld candidates. Which candidates the gap
 * rule withholds depends on the link and progress timing, so the testbench
 * checks CASC_PAIR_LOST and the withheld records by their properties, and the
 * records here hold for runs without lost, late or stalled singles. */
void kgl_ring_advance(struct kgl_model *model, int all)
{
    struct kgl_model *chip[2] = {model, NULL};
    uint64_t progress = model->progress;
    int chips = 1;
    int lost = peer_enabled(model) && split(model);
    int c;

    if (kgl_model_ring_linked(model)) {
        chip[chips++] = model->peer;
        if (all)
            kgl_back_release_all(model->peer);
        if (kgl_time_difference(model->peer->progress, progress) < 0)
            progress = model->peer->progress;
    }

    for (;;) {
        const struct kgl_model_single *next = NULL;
        struct kgl_model_single single;
        int from = 0;

        for (c = 0; c < chips; c++) {
            const struct kgl_model_single *head = kgl_fifo_at(&chip[c]->ring_released, 0);

            if (head != NULL && (next == NULL || ring_before(head, next))) {
                next = head;
                from = c;
            }
        }
        if (next == NULL || (!all && kgl_time_difference(next->time, progress) > 0))
            break;
        single = *next;
        kgl_fifo_pop(&chip[from]->ring_released);
        for (c = 0; c < chips; c++) {
            kgl_coinc_take(chip[c], &single);
            if (c != from)
                chip[c]->casc_counter[KGL_CASC_RX_SINGLES]++;
        }

        /* a split peer drops every good single it receives */
        if (lost)
            model->peer->casc_counter[KGL_CASC_RX_LOST]++;
    }

    for (c = 0; c < chips; c++)
        kgl_coinc_advance(chip[c], progress, all);
}
