#include <stdio.h>
#include <string.h>

#include "../ajg_model.h"
#include "../../sw/ajg_regs.h"

static int failures;

static void expect(int condition, const char *what)
{
    if (!condition) {
        printf("model_check: FAIL %s\n", what);
        failures++;
    }
}

static void write_word(uint64_t addr, uint32_t value, unsigned bytes)
{
    unsigned i;

    for (i = 0; i < bytes; i++)
        ajg_mem_write8((long long)(addr + i), (int)((value >> (8 * i)) & 0xFF));
}

/* Small surface, LINEAR unless tiled, at 0x40_0000_0000 and 0x40_1000_0000 */
static void surface(unsigned fmt, int tiled, unsigned rot, unsigned src_x, unsigned src_y,
                    unsigned src_w, unsigned src_h, unsigned pitch)
{
    int transposed = (rot & AJG_ROT_ANGLE_MASK) == AJG_ROT_90
                  || (rot & AJG_ROT_ANGLE_MASK) == AJG_ROT_270;

    ajg_model_reset();
    ajg_model_set(AJG_REG_SRC0_BASE_HI, 0x40);
    ajg_model_set(AJG_REG_SRC1_BASE_LO, 0x10000000);
    ajg_model_set(AJG_REG_SRC1_BASE_HI, 0x40);
    ajg_model_set(AJG_REG_PLANE1_OFFSET, 0x100000);
    ajg_model_set(AJG_REG_PITCH, (int)pitch);
    ajg_model_set(AJG_REG_FMT, (int)fmt);
    ajg_model_set(AJG_REG_LAYOUT, tiled ? AJG_LAYOUT_TILE32 : AJG_LAYOUT_LINEAR);
    ajg_model_set(AJG_REG_ROT, (int)rot);
    ajg_model_set(AJG_REG_SRC_X, (int)src_x);
    ajg_model_set(AJG_REG_SRC_Y, (int)src_y);
    ajg_model_set(AJG_REG_SRC_W, (int)src_w);
    ajg_model_set(AJG_REG_SRC_H, (int)src_h);
    ajg_model_set(AJG_REG_H_ACTIVE, (int)(transposed ? src_h : src_w));
    ajg_model_set(AJG_REG_V_ACTIVE, (int)(transposed ? src_w : src_h));
}

/* CRC */
static void check_crc(void)
{
    static const uint32_t pixels[4] = {0x3FF00000, 0x000FFC00, 0x000003FF, 0x12345678};
    uint32_t state = 0xFFFFFFFFu;
    unsigned i;

    expect(~ajg_crc_bytes(0xFFFFFFFFu, (const uint8_t *)"123456789", 9) == 0xCBF43926u,
           "CRC-32 of \"123456789\" is 0xCBF43926");
    expect(~ajg_crc_pixel(0xFFFFFFFFu, 0x3FFFFFFF) == 0x649B3D4Fu,
           "CRC-32 of pixel 0x3FFFFFFF is 0x649B3D4F");
    expect(~ajg_crc_pixel(0xFFFFFFFFu, (int)0xFFFFFFFFu) == 0x649B3D4Fu,
           "pixel bits 31:30 are taken as zero");
    for (i = 0; i < 4; i++)
        state = ajg_crc_pixel(state, (int)pixels[i]);
    expect(~state == 0x4EF6C57Bu, "CRC-32 of four pixels is 0x4EF6C57B");
}

/* MEMORY */
static void check_memory(void)
{
    ajg_mem_clear();
    expect((uint32_t)ajg_mem_read32(0x1234560) == 0xA5A5A5A5u, "unwritten memory reads 0xA5");
    write_word(0xFF00000010ull, 0x11223344u, 4);
    expect((uint32_t)ajg_mem_read32(0xFF00000010ll) == 0x11223344u, "read32 is little-endian");
    ajg_mem_write8(0xFF00000013ll, 0x99);
    expect((uint32_t)ajg_mem_read32(0xFF00000010ll) == 0x99223344u, "write8 replaces one byte");
    ajg_mem_clear();
    expect((uint32_t)ajg_mem_read32(0xFF00000010ll) == 0xA5A5A5A5u, "clear empties the memory");
}

/* FRAME WITH WINDOW AND BACKGROUND */
static void check_frame(void)
{
    uint64_t base = 0x4000000000ull;

    ajg_mem_clear();
    surface(AJG_FMT_ARGB2101010, 0, AJG_ROT_0, 0, 0, 2, 2, 64);
    ajg_model_set(AJG_REG_H_ACTIVE, 4);
    ajg_model_set(AJG_REG_WIN_X, 2);
    ajg_model_set(AJG_REG_BG_COLOR, 0x155AA3C);
    write_word(base + 0, 0xFFF00000u, 4);
    write_word(base + 4, 0x000FFC00u, 4);
    write_word(base + 64, 0x400003FFu, 4);
    write_word(base + 68, 0x12345678u, 4);

    expect((uint32_t)ajg_model_frame_crc() == 0x9E42487Eu, "CRC of a 4 x 2 frame with background");
    expect(ajg_model_pixel(1, 1) == 0x155AA3C, "BG_COLOR left of the window");
    expect(ajg_model_pixel(2, 0) == 0x3FF00000, "alpha is dropped");

    write_word(base + 68, 0x00000001u, 4);
    expect(ajg_model_pixel(3, 1) == 1, "memory write invalidates the cached frame");
    ajg_model_set(AJG_REG_WIN_X, 0);
    expect(ajg_model_pixel(1, 1) == 1, "register write invalidates the cached frame");
}

/* ORIENTATION */
static void check_orientation(void)
{
    /* source a b c / d e f, letters stored as pixel values 1 to 6 */
    static const struct {
        unsigned rot;
        unsigned width, height;
        const char *rows;
    } cases[8] = {
        {AJG_ROT_0, 3, 2, "abcdef"},
        {AJG_ROT_90, 2, 3, "daebfc"},
        {AJG_ROT_180, 3, 2, "fedcba"},
        {AJG_ROT_270, 2, 3, "cfbead"},
        {AJG_ROT_0 | AJG_ROT_MIRROR, 3, 2, "cbafed"},
        {AJG_ROT_90 | AJG_ROT_MIRROR, 2, 3, "fcebda"},
        {AJG_ROT_180 | AJG_ROT_MIRROR, 3, 2, "defabc"},
        {AJG_ROT_270 | AJG_ROT_MIRROR, 2, 3, "adbecf"},
    };
    uint64_t base = 0x4000000000ull;
    unsigned c, u, v;
    char what[80];

    ajg_mem_clear();
    for (v = 0; v < 2; v++)
        for (u = 0; u < 3; u++)
            write_word(base + 64 * (v + 5) + 4 * (u + 7), 1 + 3 * v + u, 4);

    for (c = 0; c < 8; c++) {
        int good = 1;

        surface(AJG_FMT_ARGB2101010, 0, cases[c].rot, 7, 5, 3, 2, 64);
        good &= ajg_model_out_w() == cases[c].width && ajg_model_out_h() == cases[c].height;
        for (v = 0; v < cases[c].height; v++)
            for (u = 0; u < cases[c].width; u++)
                good &= ajg_model_pixel((int)u, (int)v)
                        == cases[c].rows[v * cases[c].width + u] - 'a' + 1;
        snprintf(what, sizeof what, "orientation ROT %u MIRROR %u", (cases[c].rot & 3) * 90,
                 (cases[c].rot & AJG_ROT_MIRROR) ? 1 : 0);
        expect(good, what);
    }
}

/* RGB WIDENING */
static void check_widening(void)
{
    uint64_t base = 0x4000000000ull;

    ajg_mem_clear();
    surface(AJG_FMT_RGB565, 0, AJG_ROT_0, 0, 0, 2, 1, 64);
    write_word(base, 0xFFFF, 2);
    write_word(base + 2, 0x8410, 2);
    expect(ajg_model_pixel(0, 0) == 0x3FFFFFFF, "RGB565 white");
    expect(ajg_model_pixel(1, 0) == (0x210 << 20 | 0x208 << 10 | 0x210), "RGB565 replication");

    surface(AJG_FMT_ARGB8888, 0, AJG_ROT_0, 0, 0, 2, 1, 64);
    write_word(base, 0x80FF8040u, 4);
    expect(ajg_model_pixel(0, 0) == (0x3FF << 20 | 0x202 << 10 | 0x101), "ARGB8888 replication");
}

/* ADDRESSING */
static void check_addressing(void)
{
    surface(AJG_FMT_ARGB8888, 1, AJG_ROT_0, 0, 0, 64, 64, 256);
    expect(ajg_element_addr(0, 33, 5) == 0x4000000000ull + 4096 + 512 + 16 + 4,
           "TILE32 element (33, 5) of 4 bytes");
    expect(ajg_element_addr(0, 2, 37) == 0x4000000000ull + 32 * 256 + 128 * 4 + 4 * 4 + 8,
           "TILE32 element (2, 37) of 4 bytes");
    ajg_model_set(AJG_REG_CTRL, AJG_CTRL_BUF_SEL);
    expect(ajg_element_addr(0, 0, 0) == 0x4010000000ull, "BUF_SEL selects SRC1_BASE");
    surface(AJG_FMT_NV12, 0, AJG_ROT_0, 0, 0, 64, 64, 192);
    expect(ajg_element_addr(1, 3, 2) == 0x4000100000ull + 2 * 192 + 3 * 2,
           "LINEAR NV12 chroma element (3, 2)");
}

/* CHROMA UPSAMPLING */
static void check_chroma(void)
{
    static const unsigned cb[2][2] = {{100, 200}, {60, 20}};  /* [j][i], 8 bits */
    uint64_t chroma = 0x4000100000ull;
    unsigned i, j, y;
    int r, g, b;

    ajg_mem_clear();
    surface(AJG_FMT_NV12, 0, AJG_ROT_0, 0, 0, 4, 4, 64);
    ajg_model_set(AJG_REG_CSC_MODE, AJG_CSC_BT709_FULL);
    for (y = 0; y < 4; y++)
        write_word(0x4000000000ull + 64 * y, 0x80808080u, 4);
    for (j = 0; j < 2; j++)
        for (i = 0; i < 2; i++)
            write_word(chroma + 64 * j + 2 * i, cb[j][i] | (255 - cb[j][i]) << 8, 2);

    ajg_csc(AJG_CSC_BT709_FULL, 512, 490, 530, &r, &g, &b);
    expect(ajg_model_pixel(1, 1) == (r << 20 | g << 10 | b), "NV12 odd x, odd y");
    ajg_csc(AJG_CSC_BT709_FULL, 512, 400, 620, &r, &g, &b);
    expect(ajg_model_pixel(0, 0) == (r << 20 | g << 10 | b), "NV12 top row clamps");
    ajg_csc(AJG_CSC_BT709_FULL, 512, 80, 940, &r, &g, &b);
    expect(ajg_model_pixel(3, 3) == (r << 20 | g << 10 | b), "NV12 right and bottom clamp");

    /* odd crop origin: x = 1 is the crop's first column and uses i = 0 and 1 */
    surface(AJG_FMT_NV12, 0, AJG_ROT_0, 1, 1, 2, 2, 64);
    ajg_model_set(AJG_REG_CSC_MODE, AJG_CSC_BT709_FULL);
    ajg_csc(AJG_CSC_BT709_FULL, 512, 490, 530, &r, &g, &b);
    expect(ajg_model_pixel(0, 0) == (r << 20 | g << 10 | b), "NV12 odd crop origin");
}

/* TWO-PLANE SAMPLES TO RGB */
static int rgb(unsigned mode, int y, int cb, int cr)
{
    int r, g, b;

    ajg_csc(mode, y, cb, cr, &r, &g, &b);
    return r << 20 | g << 10 | b;
}

/* COLOR MATRIX, EXACT VALUES OF THE FIXED-POINT FORMULA */
static void check_csc_points(void)
{
    static const struct {
        unsigned mode;
        int y, cb, cr;
        int pixel;
    } points[12] = {
        {AJG_CSC_BT709_LIMITED, 502, 300, 700, 0x3527203e},
        {AJG_CSC_BT709_LIMITED, 64, 960, 64, 0x000243b5},
        {AJG_CSC_BT709_LIMITED, 700, 450, 580, 0x361b4263},
        {AJG_CSC_BT709_FULL, 502, 300, 700, 0x31e7186d},
        {AJG_CSC_BT709_FULL, 64, 960, 64, 0x0002fb7f},
        {AJG_CSC_BT709_FULL, 700, 450, 580, 0x327aa249},
        {AJG_CSC_BT2020_LIMITED, 502, 300, 700, 0x33c6b438},
        {AJG_CSC_BT2020_LIMITED, 64, 960, 64, 0x000343c2},
        {AJG_CSC_BT2020_LIMITED, 700, 450, 580, 0x359b1a61},
        {AJG_CSC_BT2020_FULL, 502, 300, 700, 0x30b6b467},
        {AJG_CSC_BT2020_FULL, 64, 960, 64, 0x0003db8b},
        {AJG_CSC_BT2020_FULL, 700, 450, 580, 0x320a7e47},
    };
    char what[80];
    unsigned k;

    for (k = 0; k < 12; k++) {
        snprintf(what, sizeof what, "CSC_MODE %u, Y %d Cb %d Cr %d", points[k].mode, points[k].y,
                 points[k].cb, points[k].cr);
        expect(rgb(points[k].mode, points[k].y, points[k].cb, points[k].cr) == points[k].pixel, what);
    }
}

/* TWO-PLANE ELEMENTS AND INTERIOR FILTER */
static void check_two_plane(void)
{
    /* 8-bit chroma [j][i], Cr is 255 - Cb */
    static const unsigned cb[4][4] = {
        {10, 40, 90, 160}, {200, 30, 120, 250}, {70, 140, 20, 180}, {110, 230, 60, 5},
    };
    uint64_t luma = 0x4000000000ull;
    uint64_t chroma = 0x4000100000ull;
    unsigned i, j, y;
    int cb_want, cr_want;

    /* NV12, 8 x 8 luma from the surface origin */
    ajg_mem_clear();
    surface(AJG_FMT_NV12, 0, AJG_ROT_0, 0, 0, 8, 8, 64);
    ajg_model_set(AJG_REG_CSC_MODE, AJG_CSC_BT2020_FULL);
    for (y = 0; y < 8; y++) {
        write_word(luma + 64 * y, 0x90909090u, 4);  /* Y 576 */
        write_word(luma + 64 * y + 4, 0x90909090u, 4);
    }
    for (j = 0; j < 4; j++)
        for (i = 0; i < 4; i++)
            write_word(chroma + 64 * j + 2 * i, cb[j][i] | (255 - cb[j][i]) << 8, 2);

    /* (3, 4): i0 1, i1 2, jn 2, jf 1 */
    cb_want = (4 * (3 * 140 + 30 + 3 * 20 + 120) + 4) >> 3;
    cr_want = (4 * (3 * 115 + 225 + 3 * 235 + 135) + 4) >> 3;
    expect(ajg_model_pixel(3, 4) == rgb(AJG_CSC_BT2020_FULL, 576, cb_want, cr_want),
           "NV12 odd x, even y inside the crop");
    /* (4, 5): i 2, jn 2, jf 3 */
    cb_want = (4 * (3 * 20 + 60 + 3 * 20 + 60) + 4) >> 3;
    cr_want = (4 * (3 * 235 + 195 + 3 * 235 + 195) + 4) >> 3;
    expect(ajg_model_pixel(4, 5) == rgb(AJG_CSC_BT2020_FULL, 576, cb_want, cr_want),
           "NV12 even x, odd y inside the crop");
    /* (7, 6): i0 3, i1 4 clamped to 3, jn 3, jf 2 */
    cb_want = (4 * (3 * 5 + 180 + 3 * 5 + 180) + 4) >> 3;
    cr_want = (4 * (3 * 250 + 75 + 3 * 250 + 75) + 4) >> 3;
    expect(ajg_model_pixel(7, 6) == rgb(AJG_CSC_BT2020_FULL, 576, cb_want, cr_want),
           "NV12 last column clamps i1");

    /* crop 3..5 in both: chroma range 1..2, (3, 3) uses rows and columns 1 and 2, (5, 5) clamps both */
    surface(AJG_FMT_NV12, 0, AJG_ROT_0, 3, 3, 3, 3, 64);
    ajg_model_set(AJG_REG_CSC_MODE, AJG_CSC_BT2020_FULL);
    cb_want = (4 * (3 * 30 + 140 + 3 * 120 + 20) + 4) >> 3;
    cr_want = (4 * (3 * 225 + 115 + 3 * 135 + 235) + 4) >> 3;
    expect(ajg_model_pixel(0, 0) == rgb(AJG_CSC_BT2020_FULL, 576, cb_want, cr_want),
           "NV12 odd crop origin, first pixel");
    expect(ajg_model_pixel(2, 2) == rgb(AJG_CSC_BT2020_FULL, 576, 80, 940),
           "NV12 odd crop end clamps i1 and jf");

    /* P010: samples in bits 15:6, low bits ignored */
    ajg_mem_clear();
    surface(AJG_FMT_P010, 0, AJG_ROT_0, 0, 0, 2, 2, 64);
    ajg_model_set(AJG_REG_CSC_MODE, AJG_CSC_BT709_LIMITED);
    write_word(luma, 0x7D80u | 0x2Au, 2);        /* Y 502 */
    write_word(luma + 2, 0x7D80u | 0x15u, 2);
    write_word(luma + 64, 0xAF00u | 0x3Fu, 2);   /* Y 700 */
    write_word(luma + 66, 0xAF00u, 2);
    write_word(chroma, ((0xAF00u | 0x3Fu) << 16) | 0x4B00u | 0x21u, 4);  /* Cb 300, Cr 700 */
    expect(ajg_model_pixel(0, 0) == 0x3527203e, "P010 Y 502, Cb 300, Cr 700 at BT.709 limited");
    expect(ajg_model_pixel(1, 1) == rgb(AJG_CSC_BT709_LIMITED, 700, 300, 700), "P010 bits 5:0 ignored");

    /* TILE32 chroma addresses, 2 and 4 bytes an element */
    surface(AJG_FMT_NV12, 1, AJG_ROT_0, 0, 0, 128, 64, 256);
    expect(ajg_element_addr(1, 33, 5) == chroma + 2048 + 256 + 8 + 2, "TILE32 NV12 chroma element (33, 5)");
    expect(ajg_element_addr(0, 33, 5) == luma + 1024 + 128 + 4 + 1, "TILE32 NV12 luma element (33, 5)");
    surface(AJG_FMT_P010, 1, AJG_ROT_0, 0, 0, 128, 64, 512);
    expect(ajg_element_addr(1, 33, 5) == chroma + 4096 + 512 + 16 + 4, "TILE32 P010 chroma element (33, 5)");
    expect(ajg_element_addr(0, 2, 37) == luma + 32 * 512 + 256 + 8 + 4, "TILE32 P010 luma element (2, 37)");
}

/* TEST IMAGE */
static uint32_t frame_crc(unsigned fmt, int tiled, unsigned rot, unsigned buffer, int seed)
{
    unsigned pitch = tiled ? 1024 : 640;

    ajg_mem_clear();
    surface(fmt, tiled, rot, 3, 5, 70, 38, pitch);
    ajg_model_set(AJG_REG_CTRL, buffer ? AJG_CTRL_BUF_SEL : 0);
    ajg_model_fill_image(seed);
    return (uint32_t)ajg_model_frame_crc();
}

static void check_image(void)
{
    unsigned fmt;
    char what[80];

    for (fmt = AJG_FMT_RGB565; fmt <= AJG_FMT_P010; fmt++) {
        uint32_t linear = frame_crc(fmt, 0, AJG_ROT_90 | AJG_ROT_MIRROR, 0, 7);

        snprintf(what, sizeof what, "FMT %u, LINEAR and TILE32 give one frame", fmt);
        expect(linear == frame_crc(fmt, 1, AJG_ROT_90 | AJG_ROT_MIRROR, 0, 7), what);
        snprintf(what, sizeof what, "FMT %u, buffer index changes the image", fmt);
        expect(linear != frame_crc(fmt, 0, AJG_ROT_90 | AJG_ROT_MIRROR, 1, 7), what);
        snprintf(what, sizeof what, "FMT %u, seed changes the image", fmt);
        expect(linear != frame_crc(fmt, 0, AJG_ROT_90 | AJG_ROT_MIRROR, 0, 8), what);
    }

    /* LINEAR ARGB8888 crop x 3 to 72, rows 5 to 42: blocks 0 to 4 of each row */
    frame_crc(AJG_FMT_ARGB8888, 0, AJG_ROT_0, 0, 1);
    expect((uint32_t)ajg_mem_read32(0x4000000000ll + 5 * 640 + 0) != 0xA5A5A5A5u
           && (uint32_t)ajg_mem_read32(0x4000000000ll + 5 * 640 + 316) != 0xA5A5A5A5u,
           "LINEAR fill covers whole 64-byte blocks");
    expect((uint32_t)ajg_mem_read32(0x4000000000ll + 5 * 640 + 320) == 0xA5A5A5A5u
           && (uint32_t)ajg_mem_read32(0x4000000000ll + 4 * 640 + 0) == 0xA5A5A5A5u,
           "LINEAR fill stays within the blocks of the crop");

    /* TILE32 NV12 chroma columns 1 to 36 and rows 2 to 21: tiles (0, 0) and (1, 0) */
    frame_crc(AJG_FMT_NV12, 1, AJG_ROT_0, 0, 1);
    expect((uint32_t)ajg_mem_read32((long long)ajg_element_addr(1, 63, 31)) != 0xA5A5A5A5u,
           "TILE32 fill covers whole tiles");
    expect((uint32_t)ajg_mem_read32((long long)ajg_element_addr(1, 0, 32)) == 0xA5A5A5A5u,
           "TILE32 fill stays within the tiles of the crop");
}

/* FILTER ERRORS SHOW IN THE TEST IMAGE */
enum filter_fault {
    FAULT_NONE,
    FAULT_FAR_ROW_SIDE,  /* far row taken on the wrong side of the near one */
    FAULT_EQUAL_WEIGHTS, /* rows weighted 2 and 2 */
    FAULT_NO_COLUMN_MIX, /* odd x takes column i0 only */
    FAULT_NO_CLAMP,      /* indices outside the crop's chroma range used as they are */
    FAULT_COUNT
};

static const char *const fault_names[FAULT_COUNT] = {
    "none", "far row on the wrong side", "equal row weights", "no column mix", "no clamp",
};

static unsigned clamp_to(int index, unsigned low, unsigned high)
{
    return index < (int)low ? low : index > (int)high ? high : (unsigned)index;
}

/* Cb or Cr of absolute luma (x, y) under a faulty rule, from the model's memory */
static void faulty_chroma(unsigned fmt, enum filter_fault fault, unsigned x, unsigned y,
                          unsigned *cb, unsigned *cr)
{
    unsigned src_x = ajg_model_reg(AJG_REG_SRC_X), src_y = ajg_model_reg(AJG_REG_SRC_Y);
    unsigned i_low = src_x / 2, i_high = (src_x + ajg_model_reg(AJG_REG_SRC_W) - 1) / 2;
    unsigned j_low = src_y / 2, j_high = (src_y + ajg_model_reg(AJG_REG_SRC_H) - 1) / 2;
    int i0 = (int)x / 2, i1 = (int)(x + 1) / 2;
    int jn = (int)y / 2, jf = y % 2 ? jn + 1 : jn - 1;
    unsigned near_weight = 3, far_weight = 1;
    unsigned sum_cb = 0, sum_cr = 0;
    int i[4], j[4];
    unsigned k;

    if (fault == FAULT_FAR_ROW_SIDE)
        jf = y % 2 ? jn - 1 : jn + 1;
    if (fault == FAULT_EQUAL_WEIGHTS)
        near_weight = far_weight = 2;
    if (fault == FAULT_NO_COLUMN_MIX)
        i1 = i0;
    i[0] = i[1] = i0;
    i[2] = i[3] = i1;
    j[0] = j[2] = jn;
    j[1] = j[3] = jf;

    for (k = 0; k < 4; k++) {
        unsigned ci = fault == FAULT_NO_CLAMP ? (unsigned)i[k] : clamp_to(i[k], i_low, i_high);
        unsigned cj = fault == FAULT_NO_CLAMP ? (unsigned)j[k] : clamp_to(j[k], j_low, j_high);
        uint32_t element = ajg_element_read(1, ci, cj);
        unsigned weight = k % 2 ? far_weight : near_weight;

        if (fmt == AJG_FMT_NV12) {
            sum_cb += weight * ((element & 0xFF) << 2);
            sum_cr += weight * (((element >> 8) & 0xFF) << 2);
        } else {
            sum_cb += weight * ((element >> 6) & 0x3FF);
            sum_cr += weight * ((element >> 22) & 0x3FF);
        }
    }
    *cb = (sum_cb + 4) >> 3;
    *cr = (sum_cr + 4) >> 3;
}

/*
 * Every fault must change at least 90% of the crop pixels whose filter input
 * it changes, and in every configuration some pixel, so a converter or reader
 * that makes one of them cannot pass a frame of the test image.
 */
static void check_filter_faults(void)
{
    static const unsigned formats[2] = {AJG_FMT_NV12, AJG_FMT_P010};
    unsigned long affected[FAULT_COUNT] = {0}, changed[FAULT_COUNT] = {0};
    unsigned f, mode, origin, x, y;
    char what[120];
    int fault;

    for (f = 0; f < 2; f++) {
        for (mode = 0; mode < 4; mode++) {
            for (origin = 0; origin < 2; origin++) {
                unsigned src_x = 2 + origin, src_y = 4 + origin;
                unsigned long config_changed[FAULT_COUNT] = {0};
                unsigned long control_wrong = 0;

                ajg_mem_clear();
                surface(formats[f], mode % 2, AJG_ROT_0, src_x, src_y, 37, 21, 1024);
                ajg_model_set(AJG_REG_CSC_MODE, (int)mode);
                ajg_model_fill_image((int)(11 + 4 * f + mode));
                for (y = src_y; y < src_y + 21; y++) {
                    for (x = src_x; x < src_x + 37; x++) {
                        uint32_t good = ajg_source_pixel(x, y);
                        uint32_t luma = ajg_element_read(0, x, y);
                        unsigned good_cb, good_cr, cb, cr;

                        /* the fault-free rule, checked against the model */
                        faulty_chroma(formats[f], FAULT_NONE, x, y, &good_cb, &good_cr);
                        if ((uint32_t)ajg_model_convert((int)formats[f], (int)mode, (int)luma, (int)good_cb,
                                                        (int)good_cr) != good)
                            control_wrong++;
                        for (fault = FAULT_FAR_ROW_SIDE; fault < FAULT_COUNT; fault++) {
                            faulty_chroma(formats[f], (enum filter_fault)fault, x, y, &cb, &cr);
                            if (cb == good_cb && cr == good_cr)
                                continue;
                            affected[fault]++;
                            if ((uint32_t)ajg_model_convert((int)formats[f], (int)mode, (int)luma,
                                                            (int)cb, (int)cr) != good) {
                                changed[fault]++;
                                config_changed[fault]++;
                            }
                        }
                    }
                }
                snprintf(what, sizeof what, "FMT %u CSC_MODE %u origin (%u, %u): %lu pixels differ from the fault-free rule",
                         formats[f], mode, src_x, src_y, control_wrong);
                expect(control_wrong == 0, what);
                for (fault = FAULT_FAR_ROW_SIDE; fault < FAULT_COUNT; fault++) {
                    snprintf(what, sizeof what, "FMT %u CSC_MODE %u origin (%u, %u): %s shows",
                             formats[f], mode, src_x, src_y, fault_names[fault]);
                    expect(config_changed[fault] > 0, what);
                }
            }
        }
    }

    for (fault = FAULT_FAR_ROW_SIDE; fault < FAULT_COUNT; fault++) {
        printf("model_check: %s changes %lu of %lu affected pixels\n", fault_names[fault],
               changed[fault], affected[fault]);
        snprintf(what, sizeof what, "%s changes 90%% of the pixels it affects", fault_names[fault]);
        expect(affected[fault] > 0 && changed[fault] * 10 >= affected[fault] * 9, what);
    }
}

/* COMMIT CHECKS */
static void timing(void)
{
    ajg_model_set(AJG_REG_H_TOTAL, 256);
    ajg_model_set(AJG_REG_H_ACTIVE_START, 32);
    ajg_model_set(AJG_REG_V_TOTAL, 100);
    ajg_model_set(AJG_REG_V_ACTIVE_START, 20);
    ajg_model_set(AJG_REG_CADENCE_NUM, 2);
    ajg_model_set(AJG_REG_CADENCE_DEN, 3);
    ajg_model_set(AJG_REG_LATCH_LINE, 1);
    ajg_model_set(AJG_REG_PREFETCH_LINE, 4);
}

static void check_commit(void)
{
    surface(AJG_FMT_NV12, 1, AJG_ROT_90, 1, 1, 64, 40, 128);
    timing();
    expect(ajg_model_reject_cause(2160) == 0, "valid settings pass the commit checks");
    expect(ajg_model_reject_cause(32) == AJG_REJECT_OUT_W, "OUT_W above MAX_LINE");

    ajg_model_set(AJG_REG_PLANE1_OFFSET, 0x100040);
    expect(ajg_model_reject_cause(2160) == AJG_REJECT_ALIGN, "TILE32 chroma plane off 4 KB");

    surface(AJG_FMT_ARGB8888, 0, AJG_ROT_0, 0, 0, 63, 10, 256);
    timing();
    ajg_model_set(AJG_REG_FMT, 5);
    ajg_model_set(AJG_REG_CTRL, 3 << AJG_CTRL_LOCK_MODE_SHIFT);
    ajg_model_set(AJG_REG_PREFETCH_LINE, 20);
    expect(ajg_model_reject_cause(2160)
           == (AJG_REJECT_OUT_W | AJG_REJECT_TIMING | AJG_REJECT_CODES | AJG_REJECT_LINES
               | AJG_REJECT_LOCK),
           "odd OUT_W and H_ACTIVE, FMT 5, PREFETCH_LINE at the first window line, LOCK_MODE 3");
}

int main(void)
{
    check_crc();
    check_memory();
    check_frame();
    check_orientation();
    check_widening();
    check_addressing();
    check_chroma();
    check_csc_points();
    check_two_plane();
    check_filter_faults();
    check_image();
    check_commit();

    printf("model_check: %s, %d failures\n", failures ? "FAIL" : "PASS", failures);
    return failures ? 1 : 0;
}
