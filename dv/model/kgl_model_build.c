/* Block builder model: energy sum, Anger position, tables and calibration */
#include "kgl_model.h"

#include <string.h>

/* SEED[i] = floor(2^31 / (32768 + 256*i + 128) + 1/2), as one integer division */
uint32_t kgl_model_seed(int index)
{
    uint64_t divisor = 32768u + 256u * (uint64_t)index + 128u;

    return (uint32_t)(((UINT64_C(1) << 32) + divisor) / (2 * divisor));
}

static int leading_one(int64_t value)
{
    int position = 0;

    while (value > 1) {
        value >>= 1;
        position++;
    }
    return position;
}

static int64_t normalize(int64_t value, int leading)
{
    if (leading >= 15)
        return kgl_model_floor_shift(value, leading - 15);
    return value * ((int64_t)1 << (15 - leading));
}

/* Seed lookup and one Newton-Raphson step on the mantissa of a positive sum */
uint32_t kgl_model_reciprocal(int64_t sum, int *leading)
{
    int position = leading_one(sum);
    int64_t mantissa = normalize(sum, position);
    int index = (int)((mantissa >> 8) & 0x7F);
    uint64_t seed = kgl_model_seed(index);
    uint64_t error = (UINT64_C(1) << 32) - (uint64_t)mantissa * seed;
    uint64_t result = (seed * (error >> 15)) >> 16;

    if (leading != NULL)
        *leading = position;
    return result > 65535 ? 65535u : (uint32_t)result;
}

static int position_from(int64_t numerator, int leading, uint32_t reciprocal)
{
    int64_t scaled = normalize(numerator, leading);
    int64_t value;

    if (scaled < -65536)
        scaled = -65536;
    if (scaled > 65535)
        scaled = 65535;
    value = 32 + kgl_model_floor_shift(scaled * (int64_t)reciprocal, 26);
    if (value < 0)
        return 0;
    if (value > 63)
        return 63;
    return (int)value;
}

int kgl_model_position(int64_t numerator, int64_t sum)
{
    int leading;
    uint32_t reciprocal = kgl_model_reciprocal(sum, &leading);

    return position_from(numerator, leading, reciprocal);
}

/* Returns 1 with a single, 0 when the hit is dropped and counted */
int kgl_model_build(struct kgl_model *model, int b, const struct kgl_model_hit *hit,
                    struct kgl_model_single *single)
{
    struct kgl_block *block = &model->block[b];
    const struct kgl_model_block_config *config = &block->active;
    const int32_t *e = hit->energy;
    int64_t sum = (int64_t)e[0] + e[1] + e[2] + e[3];
    int64_t energy;
    int64_t offset;
    uint32_t reciprocal;
    uint32_t gain;
    int leading;
    int fine;
    int shift = model->global.energy_shift;

    if (sum <= 0) {
        block->counter[KGL_COUNT_INVALID_ENERGY]++;
        return 0;
    }

    memset(single, 0, sizeof *single);
    reciprocal = kgl_model_reciprocal(sum, &leading);
    single->x = position_from(((int64_t)e[1] + e[3]) - ((int64_t)e[0] + e[2]), leading, reciprocal);
    single->y = position_from(((int64_t)e[2] + e[3]) - ((int64_t)e[0] + e[1]), leading, reciprocal);

    if (config->bypass) {
        single->crystal = 16 * (single->y >> 2) + (single->x >> 2);
        gain = 16384;
        fine = 0;
    } else {
        uint32_t word;

        single->crystal = block->position[64 * single->y + single->x];
        word = block->calibration[single->crystal];
        if (!(word & (1u << 24))) {
            block->counter[KGL_COUNT_DISABLED_CRYSTAL]++;
            return 0;
        }
        gain = word & 0xFFFFu;
        fine = (int)(int8_t)(uint8_t)((word >> 16) & 0xFFu);
    }

    energy = (sum * (int64_t)gain + ((int64_t)1 << (13 + shift))) >> (14 + shift);
    single->energy = energy > 65535 ? 65535u : (unsigned)energy;

    offset = (int64_t)(model->global.coarse_offset[b] & 0x3FFu);
    if (offset & 0x200)
        offset -= 0x400;
    single->time = (hit->time + (uint64_t)offset + (uint64_t)(int64_t)fine) & KGL_MODEL_TIME_MASK;
    single->block = b;
    single->flags = hit->flags;
    return 1;
}
