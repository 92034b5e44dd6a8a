#include <string.h>

#include "ajg_model.h"
#include "../sw/ajg_regs.h"

#define BLOCK_ELEMENTS 64
#define SLOT_BYTES     256
#define BEAT_BITS      256
#define HEADER_BITS    48   /* bases and widths */
#define CODE_RAW       7
#define CODE_RESERVED  8    /* first reserved code */
#define CODE_COUNT     16

/* COMPONENTS */
static void component_widths(unsigned fmt, unsigned width[4])
{
    unsigned c;

    for (c = 0; c < 4; c++)
        width[c] = 8;
    if (fmt == AJG_FMT_ARGB2101010) {
        width[0] = width[1] = width[2] = 10;
        width[3] = 2;
    }
}

static unsigned component(uint32_t element, const unsigned width[4], unsigned c)
{
    unsigned lsb = 0;
    unsigned i;

    for (i = 0; i < c; i++)
        lsb += width[i];
    return (element >> lsb) & ((1u << width[c]) - 1);
}

static uint32_t pack_components(const unsigned value[4], const unsigned width[4])
{
    uint32_t element = 0;
    unsigned lsb = 0;
    unsigned c;

    for (c = 0; c < 4; c++) {
        element |= (uint32_t)(value[c] & ((1u << width[c]) - 1)) << lsb;
        lsb += width[c];
    }
    return element;
}

static unsigned bits_for(unsigned value)
{
    unsigned bits = 0;

    while (value >> bits)
        bits++;
    return bits;
}

/* BIT STREAM */
static void put_bits(uint8_t slot[SLOT_BYTES], unsigned pos, unsigned count, uint32_t value)
{
    unsigned i;

    for (i = 0; i < count; i++, pos++) {
        uint8_t bit = (uint8_t)(1u << (pos % 8));

        if ((value >> i) & 1)
            slot[pos / 8] |= bit;
        else
            slot[pos / 8] &= (uint8_t)~bit;
    }
}

static uint32_t get_bits(const uint8_t slot[SLOT_BYTES], unsigned pos, unsigned count)
{
    uint32_t value = 0;
    unsigned i;

    for (i = 0; i < count; i++, pos++)
        value |= (uint32_t)((slot[pos / 8] >> (pos % 8)) & 1) << i;
    return value;
}

static unsigned stream_bits(unsigned sum)
{
    return HEADER_BITS + BLOCK_ELEMENTS * sum;
}

static void raw_words(const uint8_t slot[SLOT_BYTES], uint32_t element[BLOCK_ELEMENTS])
{
    unsigned i;

    for (i = 0; i < BLOCK_ELEMENTS; i++)
        element[i] = get_bits(slot, 32 * i, 32);
}

/* ENCODER */
int ajg_comp_encode(unsigned fmt, const uint32_t element[64], uint8_t slot[256])
{
    unsigned width[4], low[4], high[4], diff_width[4];
    unsigned sum = 0;
    unsigned beats, pos, i, c;

    component_widths(fmt, width);
    for (c = 0; c < 4; c++) {
        low[c] = 1u << width[c];
        high[c] = 0;
    }
    for (i = 0; i < BLOCK_ELEMENTS; i++)
        for (c = 0; c < 4; c++) {
            unsigned value = component(element[i], width, c);

            if (value < low[c])
                low[c] = value;
            if (value > high[c])
                high[c] = value;
        }
    for (c = 0; c < 4; c++) {
        diff_width[c] = bits_for(high[c] - low[c]);
        sum += diff_width[c];
    }

    memset(slot, 0, SLOT_BYTES);
    beats = (stream_bits(sum) + BEAT_BITS - 1) / BEAT_BITS;
    if (beats > CODE_RAW) {
        for (i = 0; i < BLOCK_ELEMENTS; i++)
            put_bits(slot, 32 * i, 32, element[i]);
        return CODE_RAW;
    }

    put_bits(slot, 0, 32, pack_components(low, width));
    for (c = 0; c < 4; c++)
        put_bits(slot, 32 + 4 * c, 4, diff_width[c]);
    pos = HEADER_BITS;
    for (i = 0; i < BLOCK_ELEMENTS; i++)
        for (c = 0; c < 4; c++) {
            put_bits(slot, pos, diff_width[c], component(element[i], width, c) - low[c]);
            pos += diff_width[c];
        }
    return (int)beats - 1;
}

/* DECODER */
int ajg_comp_decode(unsigned fmt, unsigned code, const uint8_t slot[256], uint32_t element[64])
{
    unsigned width[4], base[4], diff_width[4], value[4];
    unsigned sum = 0;
    unsigned pos, i, c;
    uint32_t bases;

    raw_words(slot, element);
    if (code >= CODE_RESERVED)
        return AJG_CAUSE_RESERVED;
    if (code == CODE_RAW)
        return 0;

    component_widths(fmt, width);
    bases = get_bits(slot, 0, 32);
    for (c = 0; c < 4; c++) {
        base[c] = component(bases, width, c);
        diff_width[c] = get_bits(slot, 32 + 4 * c, 4);
        if (diff_width[c] > width[c])
            return AJG_CAUSE_FIT;
        sum += diff_width[c];
    }
    if (stream_bits(sum) > BEAT_BITS * (code + 1))
        return AJG_CAUSE_FIT;

    pos = HEADER_BITS;
    for (i = 0; i < BLOCK_ELEMENTS; i++) {
        for (c = 0; c < 4; c++) {
            value[c] = base[c] + get_bits(slot, pos, diff_width[c]);
            pos += diff_width[c];
        }
        element[i] = pack_components(value, width);
    }
    return 0;
}

/* TEST BLOCKS */
static uint64_t next_random(uint64_t *state)
{
    uint64_t z = (*state += 0x9E3779B97F4A7C15ull);

    z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
    z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
    return z ^ (z >> 31);
}

static unsigned random_below(uint64_t *state, unsigned limit)
{
    return (unsigned)(next_random(state) % limit);
}

/* Splits a width sum over the four components without passing any one's width */
static void split_widths(uint64_t *state, unsigned sum, const unsigned width[4], unsigned diff_width[4])
{
    unsigned c;

    for (c = 0; c < 4; c++)
        diff_width[c] = 0;
    while (sum) {
        c = random_below(state, 4);
        if (diff_width[c] < width[c]) {
            diff_width[c]++;
            sum--;
        }
    }
}

/* The smallest code of a width sum, 7 when the stream needs more than 7 beats */
static unsigned code_of_sum(unsigned sum)
{
    unsigned beats = (stream_bits(sum) + BEAT_BITS - 1) / BEAT_BITS;

    return beats > CODE_RAW ? CODE_RAW : beats - 1;
}

int ajg_comp_block_for_code(unsigned fmt, uint64_t seed, unsigned code, uint32_t element[64])
{
    uint64_t state = seed;
    unsigned width[4], diff_width[4], base[4], value[4];
    unsigned candidates[33];
    unsigned count = 0, max_sum = 0;
    unsigned sum, low_index, high_index, i, c;

    component_widths(fmt, width);
    for (c = 0; c < 4; c++)
        max_sum += width[c];
    for (sum = 0; sum <= max_sum; sum++)
        if (code_of_sum(sum) == code)
            candidates[count++] = sum;
    if (count == 0)
        return -1;
    split_widths(&state, candidates[random_below(&state, count)], width, diff_width);

    /* One element holds every base and another every largest difference, so the
       smallest encoding has exactly these widths. */
    low_index = random_below(&state, BLOCK_ELEMENTS);
    high_index = (low_index + 1 + random_below(&state, BLOCK_ELEMENTS - 1)) % BLOCK_ELEMENTS;
    for (c = 0; c < 4; c++)
        base[c] = random_below(&state, (1u << width[c]) - (1u << diff_width[c]) + 1);
    for (i = 0; i < BLOCK_ELEMENTS; i++) {
        for (c = 0; c < 4; c++) {
            unsigned span = 1u << diff_width[c];
            unsigned diff = (unsigned)(next_random(&state) & (span - 1));

            if (i == low_index)
                diff = 0;
            else if (i == high_index && diff_width[c])
                diff |= span >> 1;
            value[c] = base[c] + diff;
        }
        element[i] = pack_components(value, width);
    }
    return (int)code;
}

/* SCRATCH SLOT */
static uint8_t scratch_slot[SLOT_BYTES];
static uint32_t scratch_elements[BLOCK_ELEMENTS];

int ajg_comp_scratch_fill(int fmt, int seed, int code_wanted)
{
    uint64_t state = 0x5C7A7C4B10C0DE00ull ^ (uint64_t)(uint32_t)seed;
    uint32_t element[BLOCK_ELEMENTS];
    unsigned code = (unsigned)code_wanted;
    unsigned used, bit;
    int encoded;

    if (code_wanted < 0 || code_wanted > CODE_RAW)
        code = random_below(&state, CODE_RAW + 1);
    ajg_comp_block_for_code((unsigned)fmt, next_random(&state), code, element);
    encoded = ajg_comp_encode((unsigned)fmt, element, scratch_slot);

    /* Random padding past the stream, which the decoder must ignore */
    if (encoded != CODE_RAW) {
        used = stream_bits(get_bits(scratch_slot, 32, 4) + get_bits(scratch_slot, 36, 4) +
                           get_bits(scratch_slot, 40, 4) + get_bits(scratch_slot, 44, 4));
        for (bit = used; bit < SLOT_BYTES * 8; bit++)
            put_bits(scratch_slot, bit, 1, (uint32_t)next_random(&state));
    }
    memcpy(scratch_elements, element, sizeof scratch_elements);
    return encoded;
}

int ajg_comp_scratch_word(int index)
{
    if (index < 0 || index >= BLOCK_ELEMENTS)
        return 0;
    return (int)get_bits(scratch_slot, 32 * (unsigned)index, 32);
}

void ajg_comp_scratch_set_word(int index, int word)
{
    if (index >= 0 && index < BLOCK_ELEMENTS)
        put_bits(scratch_slot, 32 * (unsigned)index, 32, (uint32_t)word);
}

int ajg_comp_scratch_decode(int fmt, int code)
{
    return ajg_comp_decode((unsigned)fmt, (unsigned)code & (CODE_COUNT - 1), scratch_slot, scratch_elements);
}

int ajg_comp_scratch_element(int index)
{
    if (index < 0 || index >= BLOCK_ELEMENTS)
        return 0;
    return (int)scratch_elements[index];
}
