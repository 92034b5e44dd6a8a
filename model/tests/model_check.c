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
    check_image();
    check_commit();

    printf("model_check: %s, %d failures\n", failures ? "FAIL" : "PASS", failures);
    return failures ? 1 : 0;
}
