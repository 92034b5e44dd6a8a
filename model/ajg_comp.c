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

static void pad_slot(uint8_t slot[SLOT_BYTES], unsigned from_bit, uint64_t *state)
{
    unsigned bit, byte;

    for (bit = from_bit; bit % 8 && bit < SLOT_BYTES * 8; bit++)
        put_bits(slot, bit, 1, (uint32_t)next_random(state));
    for (byte = bit / 8; byte < SLOT_BYTES; byte++)
        slot[byte] = (uint8_t)next_random(state);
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
    int encoded;

    if (code_wanted < 0 || code_wanted > CODE_RAW)
        code = random_below(&state, CODE_RAW + 1);
    ajg_comp_block_for_code((unsigned)fmt, next_random(&state), code, element);
    encoded = ajg_comp_encode((unsigned)fmt, element, scratch_slot);

    /* Random padding past the stream, which the decoder must ignore */
    if (encoded != CODE_RAW)
        pad_slot(scratch_slot, stream_bits(get_bits(scratch_slot, 32, 4) + get_bits(scratch_slot, 36, 4)
                                           + get_bits(scratch_slot, 40, 4) + get_bits(scratch_slot, 44, 4)),
                 &state);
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

/* SURFACE BLOCKS */
#define CACHE_SLOTS 4096
#define ADDR_MASK   ((1ull << 40) - 1)

struct decoded_block {
    uint64_t slot;
    uint64_t version;
    unsigned code;
    unsigned fmt;
    int valid;
    uint32_t element[BLOCK_ELEMENTS];
};

static struct decoded_block cache[CACHE_SLOTS];

static uint64_t slot_addr(const struct ajg_comp_surface *s, unsigned bx, unsigned by)
{
    unsigned tx = bx / 2, ty = by / 8;
    unsigned k = 2 * (by % 8) + bx % 2;

    return (s->start + (uint64_t)ty * 32 * s->pitch + (uint64_t)tx * 4096 + 256ull * k) & ADDR_MASK;
}

static uint64_t record_addr(const struct ajg_comp_surface *s, unsigned tx, unsigned ty)
{
    return (s->header + (uint64_t)tx * s->header_pitch + 8ull * ty) & ADDR_MASK;
}

static unsigned block_code(const struct ajg_comp_surface *s, unsigned bx, unsigned by)
{
    unsigned k = 2 * (by % 8) + bx % 2;
    uint8_t byte = ajg_mem_peek(record_addr(s, bx / 2, by / 8) + k / 2);

    return (byte >> (4 * (k % 2))) & 0xF;
}

static void set_block_code(const struct ajg_comp_surface *s, unsigned bx, unsigned by, unsigned code)
{
    unsigned k = 2 * (by % 8) + bx % 2;
    uint64_t addr = record_addr(s, bx / 2, by / 8) + k / 2;
    unsigned shift = 4 * (k % 2);
    uint8_t byte = ajg_mem_peek(addr);

    byte = (uint8_t)((byte & ~(0xFu << shift)) | ((code & 0xFu) << shift));
    ajg_mem_poke(addr, byte);
}

static void read_slot(uint64_t slot, uint8_t data[SLOT_BYTES])
{
    unsigned i;

    for (i = 0; i < SLOT_BYTES; i++)
        data[i] = ajg_mem_peek(slot + i);
}

static void write_slot(uint64_t slot, const uint8_t data[SLOT_BYTES])
{
    unsigned i;

    for (i = 0; i < SLOT_BYTES; i++)
        ajg_mem_poke(slot + i, data[i]);
}

uint32_t ajg_comp_element(const struct ajg_comp_surface *s, unsigned x, unsigned y)
{
    unsigned bx = x / 16, by = y / 4;
    uint64_t slot = slot_addr(s, bx, by);
    unsigned code = block_code(s, bx, by);
    uint64_t version = ajg_mem_version();
    struct decoded_block *entry = &cache[(slot >> 8) % CACHE_SLOTS];

    if (!entry->valid || entry->slot != slot || entry->code != code || entry->fmt != s->fmt
        || entry->version != version) {
        uint8_t data[SLOT_BYTES];

        read_slot(slot, data);
        ajg_comp_decode(s->fmt, code, data, entry->element);
        entry->slot = slot;
        entry->code = code;
        entry->fmt = s->fmt;
        entry->version = version;
        entry->valid = 1;
    }
    return entry->element[((x % 16) / 4) * 16 + (y % 4) * 4 + x % 4];
}

/* Bits past a compressed stream, and the slot's unused beats, are written
   with a hash of the slot address, so that a decoder which reads them shows. */
void ajg_comp_write_block(const struct ajg_comp_surface *s, unsigned bx, unsigned by,
                          const uint32_t element[64])
{
    uint64_t slot = slot_addr(s, bx, by);
    uint64_t state = slot ^ 0x3C6EF372FE94F82Bull;
    uint8_t data[SLOT_BYTES];
    unsigned code = (unsigned)ajg_comp_encode(s->fmt, element, data);

    if (code != CODE_RAW) {
        unsigned sum = get_bits(data, 32, 4) + get_bits(data, 36, 4) + get_bits(data, 40, 4)
                     + get_bits(data, 44, 4);

        pad_slot(data, stream_bits(sum), &state);
    }
    write_slot(slot, data);
    set_block_code(s, bx, by, code);
}

/* TEST PATTERNS */
enum pattern {
    PATTERN_RANDOM,
    PATTERN_GRADIENT,
    PATTERN_SOLID,
    PATTERN_CODES,
    PATTERN_MIX
};

static uint64_t block_key(uint64_t key, unsigned bx, unsigned by, unsigned salt)
{
    uint64_t state = key ^ ((uint64_t)bx << 32) ^ ((uint64_t)by << 8) ^ salt;

    return next_random(&state);
}

/* Each component ramps by up to 6/8 of a code a pixel in x and in y, with
   alpha held opaque, so most blocks take 2 to 4 beats and the blocks where
   a component wraps take more. */
static uint32_t gradient_element(unsigned fmt, uint64_t key, unsigned x, unsigned y)
{
    uint64_t state = key ^ 0x6A09E667F3BCC908ull;
    unsigned width[4], value[4];
    unsigned c;

    component_widths(fmt, width);
    for (c = 0; c < 3; c++) {
        unsigned offset = random_below(&state, 1u << width[c]);
        unsigned slope_x = random_below(&state, 7);
        unsigned slope_y = random_below(&state, 7);

        value[c] = offset + (x * slope_x + y * slope_y) / 8;
    }
    value[3] = (1u << width[3]) - 1;
    return pack_components(value, width);
}

void ajg_comp_pattern_block(unsigned fmt, uint64_t key, int pattern, unsigned bx, unsigned by,
                            uint32_t element[64])
{
    uint64_t state = block_key(key, bx, by, 0);
    unsigned i;

    if (pattern == PATTERN_MIX)
        pattern = (int)random_below(&state, PATTERN_MIX);
    switch (pattern) {
    case PATTERN_GRADIENT:
        for (i = 0; i < BLOCK_ELEMENTS; i++)
            element[i] = gradient_element(fmt, key, 16 * bx + 4 * (i / 16) + i % 4, 4 * by + (i / 4) % 4);
        break;
    case PATTERN_SOLID:
        element[0] = (uint32_t)next_random(&state);
        for (i = 1; i < BLOCK_ELEMENTS; i++)
            element[i] = element[0];
        break;
    case PATTERN_CODES:
        ajg_comp_block_for_code(fmt, next_random(&state), (bx + by) % (CODE_RAW + 1), element);
        break;
    default:
        for (i = 0; i < BLOCK_ELEMENTS; i++)
            element[i] = (uint32_t)next_random(&state);
        break;
    }
}

/* HEADER RECORDS AND FAILURES */
static void layer_surface(int layer, struct ajg_comp_surface *s)
{
    ajg_comp_layer(layer, s);
}

long long ajg_comp_header_addr(int layer, int tx, int ty)
{
    struct ajg_comp_surface s;

    layer_surface(layer, &s);
    return (long long)record_addr(&s, (unsigned)tx, (unsigned)ty);
}

int ajg_comp_code(int layer, int tx, int ty, int block)
{
    struct ajg_comp_surface s;
    unsigned k = (unsigned)block & 15;

    layer_surface(layer, &s);
    return (int)block_code(&s, 2 * (unsigned)tx + k % 2, 8 * (unsigned)ty + k / 2);
}

void ajg_comp_set_code(int layer, int tx, int ty, int block, int code)
{
    struct ajg_comp_surface s;
    unsigned k = (unsigned)block & 15;

    layer_surface(layer, &s);
    set_block_code(&s, 2 * (unsigned)tx + k % 2, 8 * (unsigned)ty + k / 2, (unsigned)code);
    ajg_model_invalidate();
}

/* Kind 0 gives component 0 one bit more than its width. Kind 1 spreads the
   smallest width sum that no longer fits the coded length over the
   components. Raw and reserved blocks have no widths and are left alone. */
void ajg_comp_break_block(int layer, int tx, int ty, int block, int kind)
{
    struct ajg_comp_surface s;
    unsigned k = (unsigned)block & 15;
    unsigned bx = 2 * (unsigned)tx + k % 2, by = 8 * (unsigned)ty + k / 2;
    unsigned code, width[4], diff_width[4], sum, c;
    uint64_t slot;
    uint8_t data[SLOT_BYTES];

    layer_surface(layer, &s);
    code = block_code(&s, bx, by);
    if (code >= CODE_RAW)
        return;
    slot = slot_addr(&s, bx, by);
    read_slot(slot, data);
    component_widths(s.fmt, width);
    for (c = 0; c < 4; c++)
        diff_width[c] = get_bits(data, 32 + 4 * c, 4);

    if (kind == 0) {
        diff_width[0] = width[0] + 1;
    } else {
        sum = (BEAT_BITS * (code + 1) - HEADER_BITS) / BLOCK_ELEMENTS + 1;
        for (c = 0; c < 4; c++) {
            diff_width[c] = sum < width[c] ? sum : width[c];
            sum -= diff_width[c];
        }
    }
    for (c = 0; c < 4; c++)
        put_bits(data, 32 + 4 * c, 4, diff_width[c]);
    write_slot(slot, data);
    ajg_model_invalidate();
}

/* BEAT COUNTS */
struct beat_count {
    long long payload;
    long long header;
    long long blocks;
};

static long long floor_div(long long a, long long b)
{
    return a >= 0 ? a / b : -((-a + b - 1) / b);
}

static void count_band(const struct ajg_comp_surface *s, const int box[4], struct beat_count *count)
{
    long long bx0 = floor_div(box[0], 16), bx1 = floor_div(box[1], 16);
    long long by0 = floor_div(box[2], 4), by1 = floor_div(box[3], 4);
    long long bx, by, tx;

    for (by = by0; by <= by1; by++)
        for (bx = bx0; bx <= bx1; bx++) {
            unsigned code = block_code(s, (unsigned)bx, (unsigned)by);

            count->payload += code < CODE_RAW ? code + 1 : 8;
            count->blocks++;
        }

    /* records of one tile column from its first to its last tile row */
    for (tx = floor_div(bx0, 2); tx <= floor_div(bx1, 2); tx++) {
        uint64_t first = record_addr(s, (unsigned)tx, (unsigned)floor_div(by0, 8));
        uint64_t last = record_addr(s, (unsigned)tx, (unsigned)floor_div(by1, 8)) + 7;

        count->header += (long long)(last / 32 - first / 32 + 1);
    }
}

static struct beat_count count_frame(void)
{
    struct beat_count count = {0, 0, 0};
    struct ajg_comp_surface s;
    unsigned bands = ajg_model_band_count();
    unsigned band;
    int layer, box[4];

    for (layer = 0; layer < 2; layer++) {
        if (!ajg_comp_layer(layer, &s))
            continue;
        for (band = 0; band < bands; band++)
            if (ajg_model_band_box(layer, band, box))
                count_band(&s, box, &count);
    }
    return count;
}

long long ajg_comp_frame_beats(void)
{
    struct beat_count count = count_frame();

    return count.payload + count.header;
}

long long ajg_comp_header_beats(void)
{
    return count_frame().header;
}

long long ajg_comp_raw_beats(void)
{
    return 8 * count_frame().blocks;
}
