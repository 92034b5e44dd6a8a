#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "../ajg_model.h"
#include "../../sw/ajg_regs.h"

#define SRC_ADDR     0x4000000000ull
#define SRC1_ADDR    0x4010000000ull
#define HDR0_ADDR    0x4020000000ull
#define HDR1_ADDR    0x4030000000ull
#define OVL_ADDR     0x4040000000ull
#define OVL_HDR_ADDR 0x4050000000ull
#define BLOCKS_A_CODE 2000  /* random blocks of each code and format */
#define PATTERN_COUNT 5
#define HASH_IMAGE    PATTERN_COUNT  /* the coordinate hash of ajg_model_fill_image */

static int failures;

static void expect(int condition, const char *what)
{
    if (!condition) {
        printf("comp_check: FAIL %s\n", what);
        failures++;
    }
}

static const unsigned formats[2] = {AJG_FMT_ARGB8888, AJG_FMT_ARGB2101010};
static const char *const format_names[2] = {"argb8888", "argb2101010"};
static const char *const pattern_names[PATTERN_COUNT + 1] = {
    "random", "gradients", "solid blocks", "every code", "mix", "coordinate hash",
};

/* INDEPENDENT ENCODING SIZE */
static unsigned widths_of(unsigned fmt, unsigned c)
{
    static const unsigned argb8888[4] = {8, 8, 8, 8};
    static const unsigned argb2101010[4] = {10, 10, 10, 2};

    return fmt == AJG_FMT_ARGB2101010 ? argb2101010[c] : argb8888[c];
}

static unsigned smallest_code(unsigned fmt, const uint32_t element[64])
{
    unsigned sum = 0, lsb = 0, c, i;

    for (c = 0; c < 4; c++) {
        unsigned mask = (1u << widths_of(fmt, c)) - 1;
        unsigned low = mask, high = 0, span, bits = 0;

        for (i = 0; i < 64; i++) {
            unsigned value = (element[i] >> lsb) & mask;

            low = value < low ? value : low;
            high = value > high ? value : high;
        }
        for (span = high - low; span; span >>= 1)
            bits++;
        sum += bits;
        lsb += widths_of(fmt, c);
    }
    return 48 + 64 * sum > 7 * 256 ? 7 : (48 + 64 * sum + 255) / 256 - 1;
}

static unsigned stream_bit(const uint8_t slot[256], unsigned j)
{
    return (slot[j / 8] >> (j % 8)) & 1;
}

/* CODEC */
static void check_vectors(void)
{
    uint32_t element[64], decoded[64];
    uint8_t slot[256];
    unsigned i, j, value;
    int ok;

    for (i = 0; i < 64; i++)
        element[i] = 0x80402010u;
    expect(ajg_comp_encode(AJG_FMT_ARGB8888, element, slot) == 0, "a solid block takes code 0");
    expect(slot[0] == 0x10 && slot[1] == 0x20 && slot[2] == 0x40 && slot[3] == 0x80 && slot[4] == 0
           && slot[5] == 0, "a solid block is its element and four zero widths");

    /* B counts 0 to 63, so w_0 = 6 and the stream is 48 + 64 * 6 = 432 bits */
    for (i = 0; i < 64; i++)
        element[i] = 0xFF000000u | (5u << 8) | (i + 7);
    expect(ajg_comp_encode(AJG_FMT_ARGB8888, element, slot) == 1, "a 6-bit B ramp takes code 1");
    expect(slot[0] == 7 && slot[1] == 5 && slot[2] == 0 && slot[3] == 0xFF, "bases are the smallest components");
    expect(slot[4] == 0x06 && slot[5] == 0x00, "widths are 6, 0, 0, 0");
    ok = 1;
    for (i = 0; i < 64; i++) {
        value = 0;
        for (j = 0; j < 6; j++)
            value |= stream_bit(slot, 48 + 6 * i + j) << j;
        ok &= value == i;
    }
    expect(ok, "element i holds difference i at bit 48 + 6i");
    expect(ajg_comp_decode(AJG_FMT_ARGB8888, 1, slot, decoded) == 0 && !memcmp(decoded, element, sizeof decoded),
           "the ramp decodes");

    /* ARGB2101010 alpha is 2 bits wide */
    for (i = 0; i < 64; i++)
        element[i] = ((i % 4) << 30) | (0x3FFu << 20) | (0x155u << 10) | 0x2AAu;
    expect(ajg_comp_encode(AJG_FMT_ARGB2101010, element, slot) == 0, "a 2-bit alpha ramp takes code 0");
    expect(slot[4] == 0x00 && slot[5] == 0x20, "ARGB2101010 widths are 0, 0, 0, 2");
    expect(ajg_comp_decode(AJG_FMT_ARGB2101010, 0, slot, decoded) == 0 && !memcmp(decoded, element, sizeof decoded),
           "the alpha ramp decodes");

    /* a wrapping encoding that the model does not write is still decoded mod 2^W */
    memset(slot, 0, sizeof slot);
    slot[0] = 0xFF;
    slot[4] = 0x01;
    for (i = 0; i < 64; i++)
        if (i % 2)
            slot[(48 + i) / 8] |= (uint8_t)(1u << ((48 + i) % 8));
    expect(ajg_comp_decode(AJG_FMT_ARGB8888, 0, slot, decoded) == 0 && decoded[0] == 0xFF && decoded[1] == 0x00,
           "a base of 255 plus 1 wraps to 0");
}

static void check_random_blocks(void)
{
    uint32_t element[64], decoded[64];
    uint8_t slot[256];
    unsigned f, code, seed, counted = 0;
    char what[160];

    for (f = 0; f < 2; f++)
        for (code = 0; code < 8; code++) {
            int wrong_code = 0, wrong_data = 0, wrong_scratch = 0;

            for (seed = 0; seed < BLOCKS_A_CODE; seed++) {
                int scratch;
                unsigned i;

                ajg_comp_block_for_code(formats[f], 1000003ull * seed + code, code, element);
                wrong_code += (unsigned)ajg_comp_encode(formats[f], element, slot) != code
                            || smallest_code(formats[f], element) != code;
                wrong_data += ajg_comp_decode(formats[f], code, slot, decoded) != 0
                           || memcmp(decoded, element, sizeof decoded) != 0;

                /* the scratch slot has random bits past the stream */
                scratch = ajg_comp_scratch_fill((int)formats[f], (int)seed, (int)code);
                for (i = 0; i < 64; i++)
                    element[i] = (uint32_t)ajg_comp_scratch_element((int)i);
                wrong_scratch += scratch != (int)code || ajg_comp_scratch_decode((int)formats[f], scratch) != 0;
                for (i = 0; i < 64; i++)
                    wrong_scratch += (uint32_t)ajg_comp_scratch_element((int)i) != element[i];
                counted++;
            }
            snprintf(what, sizeof what, "%s code %u: %d wrong codes, %d wrong decodes, %d scratch mismatches",
                     format_names[f], code, wrong_code, wrong_data, wrong_scratch);
            expect(!wrong_code && !wrong_data && !wrong_scratch, what);
        }
    printf("comp_check: %u random blocks of every code 0 to 7 in both formats round-trip\n", counted);
}

static void check_pattern_blocks(void)
{
    uint32_t element[64], decoded[64];
    uint8_t slot[256];
    unsigned f, bx, by, code;
    int pattern;
    char what[160];

    for (f = 0; f < 2; f++)
        for (pattern = 0; pattern < PATTERN_COUNT; pattern++) {
            unsigned histogram[8] = {0};
            int wrong = 0;

            for (by = 0; by < 96; by++)
                for (bx = 0; bx < 96; bx++) {
                    ajg_comp_pattern_block(formats[f], 0x1234567ull * (f + 1), pattern, bx, by, element);
                    code = (unsigned)ajg_comp_encode(formats[f], element, slot);
                    wrong += code != smallest_code(formats[f], element)
                           || ajg_comp_decode(formats[f], code, slot, decoded) != 0
                           || memcmp(decoded, element, sizeof decoded) != 0;
                    histogram[code]++;
                }
            snprintf(what, sizeof what, "%s pattern %s: %d blocks do not round-trip", format_names[f],
                     pattern_names[pattern], wrong);
            expect(!wrong, what);
            printf("comp_check: %-11s %-13s codes 0-7: %u %u %u %u %u %u %u %u\n", format_names[f],
                   pattern_names[pattern], histogram[0], histogram[1], histogram[2], histogram[3],
                   histogram[4], histogram[5], histogram[6], histogram[7]);
        }
}

static void check_decode_errors(void)
{
    uint32_t element[64], decoded[64];
    uint8_t slot[256];
    unsigned f, code, i;
    int ok = 1;

    for (f = 0; f < 2; f++) {
        ajg_comp_block_for_code(formats[f], 77, 3, element);
        ajg_comp_encode(formats[f], element, slot);
        for (code = 8; code < 16; code++) {
            ok &= ajg_comp_decode(formats[f], code, slot, decoded) == AJG_CAUSE_RESERVED;
            for (i = 0; i < 64; i++)
                ok &= decoded[i] == ((uint32_t)slot[4 * i] | (uint32_t)slot[4 * i + 1] << 8
                                     | (uint32_t)slot[4 * i + 2] << 16 | (uint32_t)slot[4 * i + 3] << 24);
        }
        ok &= ajg_comp_decode(formats[f], 2, slot, decoded) == AJG_CAUSE_FIT;
        ok &= ajg_comp_decode(formats[f], 4, slot, decoded) == 0 && !memcmp(decoded, element, sizeof decoded);

        /* a width above the component's, in every component */
        for (i = 0; i < 4; i++) {
            uint8_t broken[256];

            memcpy(broken, slot, sizeof broken);
            broken[4 + i / 2] = (uint8_t)((broken[4 + i / 2] & (i % 2 ? 0x0F : 0xF0))
                                          | ((widths_of(formats[f], i) + 1) << (4 * (i % 2))));
            ok &= ajg_comp_decode(formats[f], 6, broken, decoded) == AJG_CAUSE_FIT;
        }
    }
    expect(ok, "reserved codes give cause 2 with the raw words, and short codes and wide widths cause 3");
}

/* SURFACES */
struct frame {
    unsigned fmt, rot, buffer;
    unsigned src_x, src_y, src_w, src_h;
    int shift_max;             /* 0 for no SHIFT_EN */
    int overlay;
    unsigned ovl_fmt, ovl_x, ovl_y, ovl_w, ovl_h, ovl_src_x, ovl_src_y;
};

static unsigned round_up(unsigned value, unsigned step)
{
    return (value + step - 1) / step * step;
}

static void set(unsigned offset, uint64_t value)
{
    ajg_model_set((int)offset, (int)(uint32_t)value);
}

static int transposed_rot(unsigned rot)
{
    return (rot & 3) == AJG_ROT_90 || (rot & 3) == AJG_ROT_270;
}

static void program(const struct frame *f, unsigned layout, unsigned ovl_layout)
{
    unsigned margin = (unsigned)f->shift_max;
    unsigned width = f->src_x + f->src_w + margin;
    unsigned height = f->src_y + f->src_h + margin;
    unsigned out_w = transposed_rot(f->rot) ? f->src_h : f->src_w;
    unsigned out_h = transposed_rot(f->rot) ? f->src_w : f->src_h;
    unsigned ovl_width = f->ovl_src_x + (transposed_rot(f->rot) ? f->ovl_h : f->ovl_w);
    unsigned ovl_height = f->ovl_src_y + (transposed_rot(f->rot) ? f->ovl_w : f->ovl_h);
    unsigned band;

    ajg_model_reset();
    set(AJG_REG_CTRL, f->buffer ? AJG_CTRL_BUF_SEL : 0);
    set(AJG_REG_SRC0_BASE_LO, (uint32_t)SRC_ADDR);
    set(AJG_REG_SRC0_BASE_HI, SRC_ADDR >> 32);
    set(AJG_REG_SRC1_BASE_LO, (uint32_t)SRC1_ADDR);
    set(AJG_REG_SRC1_BASE_HI, SRC1_ADDR >> 32);
    set(AJG_REG_PITCH, round_up(width, 32) * 4);
    set(AJG_REG_FMT, f->fmt);
    set(AJG_REG_LAYOUT, layout);
    set(AJG_REG_HDR0_BASE_LO, (uint32_t)HDR0_ADDR);
    set(AJG_REG_HDR0_BASE_HI, HDR0_ADDR >> 32);
    set(AJG_REG_HDR1_BASE_LO, (uint32_t)HDR1_ADDR);
    set(AJG_REG_HDR1_BASE_HI, HDR1_ADDR >> 32);
    set(AJG_REG_HDR_PITCH, round_up((height + 31) / 32 * 8 + 8, 32));
    set(AJG_REG_ROT, f->rot);
    set(AJG_REG_SRC_X, f->src_x);
    set(AJG_REG_SRC_Y, f->src_y);
    set(AJG_REG_SRC_W, f->src_w);
    set(AJG_REG_SRC_H, f->src_h);
    set(AJG_REG_H_TOTAL, round_up(out_w + 64, 2) < 128 ? 128 : round_up(out_w + 64, 2));
    set(AJG_REG_H_ACTIVE_START, 32);
    set(AJG_REG_H_ACTIVE, out_w);
    set(AJG_REG_V_ACTIVE_START, 48);
    set(AJG_REG_V_ACTIVE, out_h);
    set(AJG_REG_V_TOTAL, out_h + 52);
    set(AJG_REG_CADENCE_NUM, 1);
    set(AJG_REG_CADENCE_DEN, 1);
    set(AJG_REG_LATCH_LINE, 2);
    set(AJG_REG_PREFETCH_LINE, 8);

    /* a different clamped shift in every band */
    if (f->shift_max) {
        set(AJG_REG_SHIFT_CTRL, AJG_SHIFT_CTRL_EN | ((uint32_t)f->shift_max << AJG_SHIFT_CTRL_MAX_SHIFT));
        for (band = 0; band < ajg_model_band_count(); band++)
            ajg_model_shift_band((int)band, (int)AJG_SHIFT_PACK((int)(band * 7 % 23) - 11,
                                                                 (int)(band * 5 % 19) - 9));
    }
    if (f->overlay) {
        set(AJG_REG_OVL_CTRL, AJG_OVL_CTRL_EN | (200u << AJG_OVL_CTRL_PLANE_ALPHA_SHIFT));
        set(AJG_REG_OVL_BASE_LO, (uint32_t)OVL_ADDR);
        set(AJG_REG_OVL_BASE_HI, OVL_ADDR >> 32);
        set(AJG_REG_OVL_PITCH, round_up(ovl_width, 32) * 4);
        set(AJG_REG_OVL_FMT, f->ovl_fmt);
        set(AJG_REG_OVL_LAYOUT, ovl_layout);
        set(AJG_REG_OVL_SRC_X, f->ovl_src_x);
        set(AJG_REG_OVL_SRC_Y, f->ovl_src_y);
        set(AJG_REG_OVL_X, f->ovl_x);
        set(AJG_REG_OVL_Y, f->ovl_y);
        set(AJG_REG_OVL_W, f->ovl_w);
        set(AJG_REG_OVL_H, f->ovl_h);
        set(AJG_REG_OVL_HDR_BASE_LO, (uint32_t)OVL_HDR_ADDR);
        set(AJG_REG_OVL_HDR_BASE_HI, OVL_HDR_ADDR >> 32);
        set(AJG_REG_OVL_HDR_PITCH, round_up((ovl_height + 31) / 32 * 8 + 8, 32));
    }
}

static void fill(const struct frame *f, int image, int seed)
{
    ajg_mem_clear();
    if (image == HASH_IMAGE) {
        ajg_model_fill_image(seed);
        if (f->overlay)
            ajg_model_fill_overlay(seed, 0);
        return;
    }
    ajg_model_fill_pattern(0, seed, image);
    if (f->overlay)
        ajg_model_fill_pattern(1, seed, image);
}

static const struct frame frames[] = {
    {AJG_FMT_ARGB8888, AJG_ROT_90, 0, 5, 7, 200, 96, 0, 0, 0, 0, 0, 0, 0, 0, 0},
    {AJG_FMT_ARGB2101010, AJG_ROT_270 | AJG_ROT_MIRROR, 1, 33, 3, 64, 130, 0, 0, 0, 0, 0, 0, 0, 0, 0},
    {AJG_FMT_ARGB8888, AJG_ROT_0, 0, 40, 36, 96, 70, 12, 0, 0, 0, 0, 0, 0, 0, 0},
    {AJG_FMT_ARGB8888, AJG_ROT_180 | AJG_ROT_MIRROR, 0, 3, 17, 70, 50, 0, 1, AJG_FMT_ARGB2101010, 9, 4, 44, 30, 5, 11},
    {AJG_FMT_ARGB2101010, AJG_ROT_90 | AJG_ROT_MIRROR, 1, 20, 24, 72, 58, 12, 1, AJG_FMT_ARGB8888, 6, 3, 30, 41, 17, 2},
    {AJG_FMT_ARGB8888, AJG_ROT_270, 0, 64, 32, 64, 64, 0, 1, AJG_FMT_ARGB8888, 0, 0, 64, 64, 32, 16},
    {AJG_FMT_ARGB8888, AJG_ROT_90, 0, 16, 100, 48, 40, 0, 1, AJG_FMT_ARGB8888, 2, 0, 30, 40, 3, 90},
};
#define FRAME_COUNT (sizeof frames / sizeof frames[0])

/* Tiles that the TILE32 fill writes: those of the shifted crops, or of the
   overlay's source rectangle */
static int filled_tile(const struct frame *f, unsigned layer, unsigned tx, unsigned ty)
{
    unsigned m = (unsigned)f->shift_max;
    unsigned x0 = layer ? f->ovl_src_x : f->src_x - m;
    unsigned y0 = layer ? f->ovl_src_y : f->src_y - m;
    unsigned x1 = layer ? f->ovl_src_x + (transposed_rot(f->rot) ? f->ovl_h : f->ovl_w) - 1
                        : f->src_x + f->src_w - 1 + m;
    unsigned y1 = layer ? f->ovl_src_y + (transposed_rot(f->rot) ? f->ovl_w : f->ovl_h) - 1
                        : f->src_y + f->src_h - 1 + m;

    return tx >= x0 / 32 && tx <= x1 / 32 && ty >= y0 / 32 && ty <= y1 / 32;
}

/* A raw block is the TILE32 block, and the frame is the TILE32 frame */
static void check_same_frame(void)
{
    static uint8_t tile32[2][8192 * 8];
    unsigned i, j, layer, slot_count[2];
    int image;
    char what[200];

    for (i = 0; i < FRAME_COUNT; i++)
        for (image = 0; image <= HASH_IMAGE; image++) {
            const struct frame *f = &frames[i];
            uint32_t plain, compressed;
            unsigned raw_blocks = 0, raw_bad = 0;

            program(f, AJG_LAYOUT_TILE32, AJG_LAYOUT_TILE32);
            fill(f, image, (int)(i + 3));
            plain = (uint32_t)ajg_model_frame_crc();
            for (layer = 0; layer < 2; layer++) {
                uint64_t start = layer ? OVL_ADDR : (f->buffer ? SRC1_ADDR : SRC_ADDR);

                slot_count[layer] = (unsigned)(sizeof tile32[0] / 256);
                for (j = 0; j < sizeof tile32[0]; j++)
                    tile32[layer][j] = ajg_mem_peek(start + j);
            }

            program(f, AJG_LAYOUT_TILE32C, AJG_LAYOUT_TILE32C);
            fill(f, image, (int)(i + 3));
            compressed = (uint32_t)ajg_model_frame_crc();
            snprintf(what, sizeof what, "frame %u %s: TILE32C CRC %08x, TILE32 CRC %08x", i,
                     pattern_names[image], compressed, plain);
            expect(plain == compressed, what);

            /* the first tile rows of each layer, block by block */
            for (layer = 0; layer < (f->overlay ? 2u : 1u); layer++) {
                struct ajg_comp_surface s;
                uint64_t start = layer ? OVL_ADDR : (f->buffer ? SRC1_ADDR : SRC_ADDR);

                ajg_comp_layer((int)layer, &s);
                for (j = 0; j < slot_count[layer]; j++) {
                    unsigned tile = j / 16, k = j % 16;
                    unsigned columns = (unsigned)(s.pitch / 128);
                    unsigned tx = tile % columns, ty = tile / columns;
                    unsigned b;

                    if (!filled_tile(f, layer, tx, ty) || ajg_comp_code((int)layer, (int)tx, (int)ty, (int)k) != 7)
                        continue;
                    raw_blocks++;
                    for (b = 0; b < 256; b++)
                        raw_bad += ajg_mem_peek(start + 256ull * j + b) != tile32[layer][256 * j + b];
                }
            }
            snprintf(what, sizeof what, "frame %u %s: %u bytes of %u raw blocks differ from TILE32", i,
                     pattern_names[image], raw_bad, raw_blocks);
            expect(raw_bad == 0, what);
            if (image == 0 || image == HASH_IMAGE)
                expect(raw_blocks > 0, "random images hold raw blocks");
        }
    printf("comp_check: %u frames of every pattern give the TILE32 CRC in TILE32C\n", (unsigned)FRAME_COUNT);
}

/* HEADER RECORDS AND BROKEN BLOCKS */
static void check_failure_helpers(void)
{
    const struct frame *f = &frames[4];
    uint8_t before[256];
    uint64_t record;
    unsigned b, k;
    int code, tx = 1, ty = 1, found = -1;

    program(f, AJG_LAYOUT_TILE32C, AJG_LAYOUT_TILE32C);
    fill(f, 3, 9);
    expect(ajg_comp_header_addr(0, 2, 3) == (long long)(HDR1_ADDR + 2 * ajg_model_reg(AJG_REG_HDR_PITCH) + 24),
           "the record of tile (2, 3) is at base + 2 * pitch + 24");
    expect(ajg_comp_header_addr(1, 1, 0) == (long long)(OVL_HDR_ADDR + ajg_model_reg(AJG_REG_OVL_HDR_PITCH)),
           "the overlay record is at its own header base");

    /* set_code changes one nibble of the record and nothing else */
    record = (uint64_t)ajg_comp_header_addr(0, tx, ty);
    for (b = 0; b < 8; b++)
        before[b] = ajg_mem_peek(record + b);
    code = ajg_comp_code(0, tx, ty, 5);
    ajg_comp_set_code(0, tx, ty, 5, 12);
    expect(ajg_comp_code(0, tx, ty, 5) == 12, "set_code writes the code");
    expect((ajg_mem_peek(record + 2) & 0x0F) == (before[2] & 0x0F) && ajg_mem_peek(record) == before[0]
           && ajg_mem_peek(record + 7) == before[7], "set_code keeps the other codes");
    ajg_comp_set_code(0, tx, ty, 5, code);

    /* break a compressed block of each kind; its code stays */
    for (k = 0; k < 16 && found < 0; k++) {
        int c = ajg_comp_code(0, tx, ty, (int)k);

        if (c > 0 && c < 7)
            found = (int)k;
    }
    expect(found >= 0, "the every-code pattern has a compressed block in tile (1, 1)");
    if (found >= 0) {
        struct ajg_comp_surface s;
        uint64_t slot = SRC1_ADDR + 32ull * ty * ajg_model_reg(AJG_REG_PITCH) + 4096ull * tx + 256ull * found;
        uint32_t decoded[64];
        uint8_t data[256];
        int kind;

        ajg_comp_layer(0, &s);
        expect(s.start == SRC1_ADDR && s.header == HDR1_ADDR, "BUF_SEL selects the second buffer and header");
        code = ajg_comp_code(0, tx, ty, found);
        for (kind = 0; kind < 2; kind++) {
            fill(f, 3, 9);
            ajg_comp_break_block(0, tx, ty, found, kind);
            for (b = 0; b < 256; b++)
                data[b] = ajg_mem_peek(slot + b);
            expect(ajg_comp_code(0, tx, ty, found) == code, "break_block keeps the code");
            expect(ajg_comp_decode(s.fmt, (unsigned)code, data, decoded) == AJG_CAUSE_FIT,
                   kind ? "kind 1 is too long for its code" : "kind 0 has a width above its component's");
        }
    }
}

/* BEATS */
/* Every element a band needs, from the window pixels of its lines, and the
   blocks and records that hold them, counted without the model's boxes */
struct tally {
    long long payload, header, blocks;
};

static int band_of(unsigned v)
{
    unsigned rot = ajg_model_reg(AJG_REG_ROT) & 3;
    int mirror = (ajg_model_reg(AJG_REG_ROT) & AJG_ROT_MIRROR) != 0;
    int rising = rot == AJG_ROT_0 || (rot == AJG_ROT_90 && !mirror) || (rot == AJG_ROT_270 && mirror);
    unsigned x, y, first;

    ajg_map_window(rot, mirror, ajg_model_reg(AJG_REG_SRC_W), ajg_model_reg(AJG_REG_SRC_H), 0, 0, &x, &y);
    first = transposed_rot(rot) ? ajg_model_reg(AJG_REG_SRC_X) + x : ajg_model_reg(AJG_REG_SRC_Y) + y;
    return (int)((v + (rising ? first % 16 : 15 - first % 16)) / 16);
}

#define GRID 512  /* blocks a side */

static void tally_layer(int layer, struct tally *t)
{
    static int mark[GRID][GRID];
    struct ajg_comp_surface s;
    unsigned out_w = ajg_model_out_w(), out_h = ajg_model_out_h();
    unsigned rot = ajg_model_reg(AJG_REG_ROT) & 3;
    int mirror = (ajg_model_reg(AJG_REG_ROT) & AJG_ROT_MIRROR) != 0;
    int stamp = 0, band, last_band = band_of(out_h - 1);
    unsigned u, v, x, y;

    if (!ajg_comp_layer(layer, &s))
        return;
    memset(mark, 0, sizeof mark);
    for (band = 0; band <= last_band; band++) {
        int row_low[GRID / 2], row_high[GRID / 2];
        unsigned tx;

        stamp++;
        for (tx = 0; tx < GRID / 2; tx++) {
            row_low[tx] = GRID;
            row_high[tx] = -1;
        }
        for (v = 0; v < out_h; v++) {
            int dx = 0, dy = 0;

            if (band_of(v) != band)
                continue;
            if (!layer && (ajg_model_reg(AJG_REG_SHIFT_CTRL) & AJG_SHIFT_CTRL_EN)) {
                int word = ajg_model_shift_latched((int)AJG_SHIFT_PACK((int)((unsigned)band * 7 % 23) - 11,
                                                                       (int)((unsigned)band * 5 % 19) - 9));

                dx = (int16_t)(word & 0xFFFF);
                dy = (int16_t)((uint32_t)word >> 16);
            }
            for (u = 0; u < out_w; u++) {
                unsigned bx, by;

                if (layer) {
                    if (!ajg_overlay_source(u, v, &x, &y))
                        continue;
                } else {
                    ajg_map_window(rot, mirror, ajg_model_reg(AJG_REG_SRC_W), ajg_model_reg(AJG_REG_SRC_H), u, v,
                                   &x, &y);
                    x = (unsigned)((int)(x + ajg_model_reg(AJG_REG_SRC_X)) + dx);
                    y = (unsigned)((int)(y + ajg_model_reg(AJG_REG_SRC_Y)) + dy);
                }
                bx = x / 16;
                by = y / 4;
                if (bx >= GRID || by >= GRID) {
                    expect(0, "beat tally: element outside the grid");
                    return;
                }
                if (mark[by][bx] == stamp)
                    continue;
                mark[by][bx] = stamp;
                {
                    int code = ajg_comp_code(layer, (int)(bx / 2), (int)(by / 8), (int)(2 * (by % 8) + bx % 2));

                    t->payload += code < 7 ? code + 1 : 8;
                    t->blocks++;
                }
                if ((int)(by / 8) < row_low[bx / 2])
                    row_low[bx / 2] = (int)(by / 8);
                if ((int)(by / 8) > row_high[bx / 2])
                    row_high[bx / 2] = (int)(by / 8);
            }
        }
        for (tx = 0; tx < GRID / 2; tx++)
            if (row_high[tx] >= 0) {
                long long first = ajg_comp_header_addr(layer, (int)tx, row_low[tx]);
                long long last = ajg_comp_header_addr(layer, (int)tx, row_high[tx]) + 7;

                t->header += last / 32 - first / 32 + 1;
            }
    }
}

static void check_beats(void)
{
    unsigned i;
    int image;
    char what[200];

    for (i = 0; i < FRAME_COUNT; i++)
        for (image = 0; image <= HASH_IMAGE; image++) {
            struct tally t = {0, 0, 0};

            program(&frames[i], AJG_LAYOUT_TILE32C, AJG_LAYOUT_TILE32C);
            fill(&frames[i], image, (int)(i + 5));
            tally_layer(0, &t);
            tally_layer(1, &t);
            snprintf(what, sizeof what,
                     "frame %u %s beats: model %lld + %lld header, %lld raw; element walk %lld + %lld, %lld raw", i,
                     pattern_names[image], ajg_comp_frame_beats() - ajg_comp_header_beats(),
                     ajg_comp_header_beats(), ajg_comp_raw_beats(), t.payload, t.header, 8 * t.blocks);
            expect(ajg_comp_frame_beats() == t.payload + t.header && ajg_comp_header_beats() == t.header
                   && ajg_comp_raw_beats() == 8 * t.blocks, what);
        }

    /* a reserved code is read as 8 beats */
    program(&frames[0], AJG_LAYOUT_TILE32C, AJG_LAYOUT_TILE32C);
    fill(&frames[0], 2, 1);
    {
        long long solid = ajg_comp_frame_beats();

        ajg_comp_set_code(0, 0, 0, 2, 9);
        expect(ajg_comp_frame_beats() == solid + 7, "a reserved code adds 7 beats to a 1-beat block");
    }

    /* TILE32 layers read no compressed beats */
    program(&frames[3], AJG_LAYOUT_TILE32, AJG_LAYOUT_TILE32C);
    fill(&frames[3], 1, 1);
    {
        struct tally t = {0, 0, 0};

        tally_layer(1, &t);
        expect(ajg_comp_frame_beats() == t.payload + t.header, "only the TILE32C overlay is counted");
    }
    printf("comp_check: beats of %u frames match a walk over every window pixel\n", (unsigned)FRAME_COUNT);
}

/* REGISTERS AND COMMIT CHECKS */
static void check_registers(void)
{
    const struct frame *f = &frames[4];
    unsigned fmt;

    program(f, AJG_LAYOUT_TILE32C, AJG_LAYOUT_TILE32C);
    expect(ajg_model_reject_cause(2160) == 0, "a TILE32C frame with a TILE32C overlay is accepted");
    set(AJG_REG_LAYOUT, 0xFF);
    expect(ajg_model_reg(AJG_REG_LAYOUT) == 3, "LAYOUT keeps two bits");
    expect(ajg_model_reject_cause(2160) == AJG_REJECT_CODES, "LAYOUT 3 fails check 5");
    set(AJG_REG_LAYOUT, AJG_LAYOUT_TILE32C);
    for (fmt = 0; fmt <= AJG_FMT_P010; fmt++) {
        int compressible = fmt == AJG_FMT_ARGB8888 || fmt == AJG_FMT_ARGB2101010;

        set(AJG_REG_FMT, fmt);
        expect(((ajg_model_reject_cause(2160) & AJG_REJECT_CODES) != 0) == !compressible,
               "TILE32C takes ARGB8888 and ARGB2101010 only");
        set(AJG_REG_OVL_FMT, fmt);
        expect(((ajg_model_reject_cause(2160) & AJG_REJECT_OVL_FMT) != 0) == (fmt > AJG_FMT_ARGB2101010 || !compressible),
               "an overlay in TILE32C takes ARGB8888 and ARGB2101010 only");
    }
    program(f, AJG_LAYOUT_TILE32C, AJG_LAYOUT_TILE32C);
    set(AJG_REG_OVL_LAYOUT, 3);
    expect(ajg_model_reject_cause(2160) == AJG_REJECT_OVL_FMT, "OVL_LAYOUT 3 fails check 12");

    /* header alignment, of the selected buffer only */
    program(f, AJG_LAYOUT_TILE32C, AJG_LAYOUT_TILE32C);
    set(AJG_REG_HDR0_BASE_LO, (uint32_t)HDR0_ADDR + 16);
    expect(ajg_model_reject_cause(2160) == 0, "HDR0_BASE is not checked with BUF_SEL set");
    set(AJG_REG_HDR1_BASE_LO, (uint32_t)HDR1_ADDR + 8);
    expect(ajg_model_reject_cause(2160) == AJG_REJECT_ALIGN, "HDR1_BASE off 32 bytes fails check 6");
    set(AJG_REG_LAYOUT, AJG_LAYOUT_TILE32);
    expect(ajg_model_reject_cause(2160) == 0, "TILE32 ignores the header registers");
    set(AJG_REG_LAYOUT, AJG_LAYOUT_TILE32C);
    set(AJG_REG_HDR1_BASE_LO, (uint32_t)HDR1_ADDR);
    set(AJG_REG_HDR_PITCH, 200);
    expect(ajg_model_reject_cause(2160) == AJG_REJECT_ALIGN, "HDR_PITCH of 200 fails check 6");
    set(AJG_REG_HDR_PITCH, 224);
    set(AJG_REG_PITCH, ajg_model_reg(AJG_REG_PITCH) + 64);
    expect(ajg_model_reject_cause(2160) == AJG_REJECT_ALIGN, "a TILE32C PITCH off 128 bytes fails check 6");

    program(f, AJG_LAYOUT_TILE32C, AJG_LAYOUT_TILE32C);
    set(AJG_REG_OVL_HDR_BASE_LO, (uint32_t)OVL_HDR_ADDR + 4);
    expect(ajg_model_reject_cause(2160) == AJG_REJECT_OVL_ALIGN, "OVL_HDR_BASE off 32 bytes fails check 13");
    set(AJG_REG_OVL_LAYOUT, AJG_LAYOUT_TILE32);
    expect(ajg_model_reject_cause(2160) == 0, "a TILE32 overlay ignores its header registers");
    set(AJG_REG_OVL_LAYOUT, AJG_LAYOUT_TILE32C);
    set(AJG_REG_OVL_HDR_BASE_LO, (uint32_t)OVL_HDR_ADDR);
    set(AJG_REG_OVL_HDR_PITCH, 48);
    expect(ajg_model_reject_cause(2160) == AJG_REJECT_OVL_ALIGN, "OVL_HDR_PITCH of 48 fails check 13");
    set(AJG_REG_OVL_HDR_PITCH, 64);
    set(AJG_REG_OVL_BASE_LO, (uint32_t)OVL_ADDR + 2048);
    expect(ajg_model_reject_cause(2160) == AJG_REJECT_OVL_ALIGN, "a TILE32C OVL_BASE off 4 KB fails check 13");

    /* OVERLAY = 0 keeps the frame's header registers and drops the overlay's */
    program(f, AJG_LAYOUT_TILE32C, AJG_LAYOUT_TILE32C);
    ajg_model_overlay_built(0);
    expect(ajg_model_reg(AJG_REG_HDR0_BASE_HI) == (HDR0_ADDR >> 32) && ajg_model_reg(AJG_REG_HDR1_BASE_LO) == (uint32_t)HDR1_ADDR
           && ajg_model_reg(AJG_REG_HDR_PITCH) != 0, "HDR0, HDR1 and HDR_PITCH stay without the overlay");
    expect(ajg_model_reg(AJG_REG_OVL_HDR_BASE_HI) == 0 && ajg_model_reg(AJG_REG_OVL_HDR_PITCH) == 0,
           "the OVL_HDR registers read zero without the overlay");
    set(AJG_REG_OVL_HDR_PITCH, 64);
    set(AJG_REG_HDR_PITCH, 96);
    expect(ajg_model_reg(AJG_REG_OVL_HDR_PITCH) == 0 && ajg_model_reg(AJG_REG_HDR_PITCH) == 96,
           "writes reach HDR_PITCH but not OVL_HDR_PITCH without the overlay");
    expect((ajg_model_reject_cause(2160) & AJG_REJECT_OVL_FMT) != 0, "OVL_EN still fails check 12");
    ajg_model_overlay_built(1);

    set(AJG_REG_HDR0_BASE_HI, 0xFFFF);
    set(AJG_REG_HDR_PITCH, 0xFFFFFFFF);
    set(AJG_REG_OVL_HDR_BASE_LO, 0xFFFFFFFF);
    expect(ajg_model_reg(AJG_REG_HDR0_BASE_HI) == 0xFF && ajg_model_reg(AJG_REG_HDR_PITCH) == 0xFFFF
           && ajg_model_reg(AJG_REG_OVL_HDR_BASE_LO) == 0xFFFFFFFF, "header register widths");
}

/* SAVINGS */
/* One eye frame, 2160 x 2160 at ROT 90 in ARGB8888, for every test image */
static void report_savings(void)
{
    struct frame eye = {AJG_FMT_ARGB8888, AJG_ROT_90, 0, 0, 0, 2160, 2160, 0, 0, 0, 0, 0, 0, 0, 0, 0};
    int image;

    printf("comp_check: eye frame 2160 x 2160, ROT 90, TILE32C ARGB8888, beats read at the AXI port\n");
    printf("comp_check: %-16s %10s %10s %10s %10s %8s\n", "image", "TILE32", "TILE32C", "payload", "header", "saved");
    for (image = 0; image <= HASH_IMAGE; image++) {
        long long total, header, raw;

        program(&eye, AJG_LAYOUT_TILE32C, AJG_LAYOUT_TILE32C);
        fill(&eye, image, 1);
        total = ajg_comp_frame_beats();
        header = ajg_comp_header_beats();
        raw = ajg_comp_raw_beats();
        expect(raw == 8ll * 135 * 540, "the eye frame reads 72,900 blocks");
        printf("comp_check: %-16s %10lld %10lld %10lld %10lld %7.1f%%\n", pattern_names[image], raw, total,
               total - header, header, 100.0 * (double)(raw - total) / (double)raw);
    }
}

int main(void)
{
    check_vectors();
    check_random_blocks();
    check_pattern_blocks();
    check_decode_errors();
    check_registers();
    check_same_frame();
    check_failure_helpers();
    check_beats();
    report_savings();
    printf("comp_check: %s, %d failures\n", failures ? "FAIL" : "PASS", failures);
    return failures ? 1 : 0;
}
