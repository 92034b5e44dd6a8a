#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "../ajg_model.h"
#include "../../sw/ajg_regs.h"

#define BASE_ADDR    0x0500000000ull
#define OVERLAY_ADDR 0x0600000000ull
#define WIN_X        6
#define WIN_Y        3
#define CROP_X       5
#define CROP_Y       7
#define LONG_SIDE    36
#define SHORT_SIDE   22
#define MAX_PIXELS   (64 * 64)

struct rect {
    const char *name;
    unsigned x, y, w, h;
};

static int failures;

static void expect(int condition, const char *what)
{
    if (!condition) {
        printf("overlay_check: FAIL %s\n", what);
        failures++;
    }
}

static void set(unsigned offset, unsigned value)
{
    ajg_model_set((int)offset, (int)value);
}

/* SETTINGS */
/* A base frame that passes every commit check: ARGB8888 LINEAR crop at
   (CROP_X, CROP_Y) in a window at (WIN_X, WIN_Y), prefetch 32 lines ahead */
static void base_settings(unsigned rot, unsigned out_w, unsigned out_h)
{
    int transposed = (rot & AJG_ROT_ANGLE_MASK) % 2;

    ajg_model_reset();
    set(AJG_REG_SRC0_BASE_LO, (uint32_t)BASE_ADDR);
    set(AJG_REG_SRC0_BASE_HI, (unsigned)(BASE_ADDR >> 32));
    set(AJG_REG_PITCH, 256);
    set(AJG_REG_FMT, AJG_FMT_ARGB8888);
    set(AJG_REG_LAYOUT, AJG_LAYOUT_LINEAR);
    set(AJG_REG_ROT, rot);
    set(AJG_REG_SRC_X, CROP_X);
    set(AJG_REG_SRC_Y, CROP_Y);
    set(AJG_REG_SRC_W, transposed ? out_h : out_w);
    set(AJG_REG_SRC_H, transposed ? out_w : out_h);
    set(AJG_REG_WIN_X, WIN_X);
    set(AJG_REG_WIN_Y, WIN_Y);
    set(AJG_REG_H_TOTAL, 128);
    set(AJG_REG_H_ACTIVE_START, 8);
    set(AJG_REG_H_ACTIVE, WIN_X + out_w + 4);
    set(AJG_REG_V_TOTAL, 48 + out_h + WIN_Y);
    set(AJG_REG_V_ACTIVE_START, 40);
    set(AJG_REG_V_ACTIVE, WIN_Y + out_h + 2);
    set(AJG_REG_CADENCE_NUM, 1);
    set(AJG_REG_CADENCE_DEN, 2);
    set(AJG_REG_PREFETCH_LINE, 40 + WIN_Y - 32);
    set(AJG_REG_LATCH_LINE, 2);
    set(AJG_REG_BG_COLOR, 0x2468ACE);
}

static unsigned element_bytes(unsigned fmt)
{
    return fmt == AJG_FMT_RGB565 ? 2 : 4;
}

static unsigned overlay_pitch(unsigned fmt, int tiled, unsigned width)
{
    unsigned row = (tiled ? (width + 31) / 32 * 32 : width) * element_bytes(fmt);

    return tiled ? (row + 127) / 128 * 128 : (row + 63) / 64 * 64;
}

static void overlay_settings(unsigned fmt, int tiled, unsigned src_x, unsigned src_y, const struct rect *r,
                             unsigned plane_alpha, int premult, unsigned source_width)
{
    unsigned ctrl = AJG_OVL_CTRL_EN | (plane_alpha << AJG_OVL_CTRL_PLANE_ALPHA_SHIFT);

    if (premult)
        ctrl |= AJG_OVL_CTRL_PREMULT;
    set(AJG_REG_OVL_CTRL, ctrl);
    set(AJG_REG_OVL_BASE_LO, (uint32_t)OVERLAY_ADDR);
    set(AJG_REG_OVL_BASE_HI, (unsigned)(OVERLAY_ADDR >> 32));
    set(AJG_REG_OVL_PITCH, overlay_pitch(fmt, tiled, source_width));
    set(AJG_REG_OVL_FMT, fmt);
    set(AJG_REG_OVL_LAYOUT, tiled ? AJG_LAYOUT_TILE32 : AJG_LAYOUT_LINEAR);
    set(AJG_REG_OVL_SRC_X, src_x);
    set(AJG_REG_OVL_SRC_Y, src_y);
    set(AJG_REG_OVL_X, r->x);
    set(AJG_REG_OVL_Y, r->y);
    set(AJG_REG_OVL_W, r->w);
    set(AJG_REG_OVL_H, r->h);
}

/* INDEPENDENT OVERLAY */
/* Addressing, orientation and widening written out from the tables of the
   specification, apart from the model's own code */
static uint64_t address(unsigned fmt, int tiled, unsigned pitch, unsigned x, unsigned y)
{
    uint64_t e = element_bytes(fmt);

    if (!tiled)
        return OVERLAY_ADDR + (uint64_t)y * pitch + x * e;
    return OVERLAY_ADDR + (uint64_t)(y / 32) * 32 * pitch + (x / 32) * 1024 * e + ((y % 32) / 4) * 128 * e
         + ((x % 32) / 4) * 16 * e + (y % 4) * 4 * e + (x % 4) * e;
}

static void turn(unsigned rot, int mirror, unsigned sw, unsigned sh, unsigned u, unsigned v, unsigned *x,
                 unsigned *y)
{
    static const struct {
        int x_from_u, x_from_v, x_flip, y_from_u, y_from_v, y_flip;
    } table[8] = {
        {1, 0, 0, 0, 1, 0},  /* 0: u', v' */
        {1, 0, 1, 0, 1, 0},  /* 0 mirrored: SW - 1 - u', v' */
        {0, 1, 0, 1, 0, 1},  /* 90: v', SH - 1 - u' */
        {0, 1, 1, 1, 0, 1},  /* 90 mirrored: SW - 1 - v', SH - 1 - u' */
        {1, 0, 1, 0, 1, 1},  /* 180: SW - 1 - u', SH - 1 - v' */
        {1, 0, 0, 0, 1, 1},  /* 180 mirrored: u', SH - 1 - v' */
        {0, 1, 1, 1, 0, 0},  /* 270: SW - 1 - v', u' */
        {0, 1, 0, 1, 0, 0},  /* 270 mirrored: v', u' */
    };
    unsigned row = 2 * rot + (mirror ? 1 : 0);
    unsigned along_x = table[row].x_from_u ? u : v;
    unsigned along_y = table[row].y_from_u ? u : v;

    *x = table[row].x_flip ? sw - 1 - along_x : along_x;
    *y = table[row].y_flip ? sh - 1 - along_y : along_y;
}

static uint32_t widened(unsigned fmt, uint32_t word)
{
    unsigned r, g, b;

    switch (fmt) {
    case AJG_FMT_RGB565:
        r = (word >> 11) & 31;
        g = (word >> 5) & 63;
        b = word & 31;
        return ((r << 5 | r) << 20) | ((g << 4 | g >> 2) << 10) | (b << 5 | b);
    case AJG_FMT_ARGB8888:
        r = (word >> 16) & 255;
        g = (word >> 8) & 255;
        b = word & 255;
        return ((r << 2 | r >> 6) << 20) | ((g << 2 | g >> 6) << 10) | (b << 2 | b >> 6);
    default:
        return word & 0x3FFFFFFFu;
    }
}

/* Opaque elements with a value unique to each position, alpha at full */
static uint32_t opaque_element(unsigned fmt, unsigned x, unsigned y)
{
    uint32_t h = (x * 2654435761u) ^ (y * 40503u + 0x9E37u);

    h ^= h >> 15;
    h *= 0x2C1B3C6Du;
    h ^= h >> 12;
    switch (fmt) {
    case AJG_FMT_RGB565: return h & 0xFFFF;
    case AJG_FMT_ARGB8888: return 0xFF000000u | (h & 0xFFFFFF);
    default: return 0xC0000000u | (h & 0x3FFFFFFF);
    }
}

static void write_overlay(unsigned fmt, int tiled, unsigned pitch, unsigned width, unsigned height,
                          uint32_t (*value)(unsigned, unsigned, unsigned))
{
    unsigned x, y, i;

    for (y = 0; y < height; y++)
        for (x = 0; x < width; x++) {
            uint64_t addr = address(fmt, tiled, pitch, x, y);
            uint32_t word = value(fmt, x, y);

            for (i = 0; i < element_bytes(fmt); i++)
                ajg_mem_write8((long long)(addr + i), (int)((word >> (8 * i)) & 0xFF));
        }
}

static uint32_t transparent_element(unsigned fmt, unsigned x, unsigned y)
{
    return opaque_element(fmt, x, y) & (fmt == AJG_FMT_ARGB8888 ? 0x00FFFFFFu : 0x3FFFFFFFu);
}

/* GEOMETRY */
/* Every active pixel: the widened overlay element inside the rectangle, the
   base frame of the same settings with OVL_EN clear elsewhere */
static int check_frame(unsigned fmt, unsigned rot, int mirror, unsigned src_x, unsigned src_y,
                       const struct rect *r, const uint32_t *base)
{
    unsigned width = ajg_model_reg(AJG_REG_H_ACTIVE);
    unsigned height = ajg_model_reg(AJG_REG_V_ACTIVE);
    unsigned sw = rot % 2 ? r->h : r->w;
    unsigned sh = rot % 2 ? r->w : r->h;
    unsigned x, y, ox, oy, inside = 0;
    int wrong = 0;

    for (y = 0; y < height; y++)
        for (x = 0; x < width; x++) {
            int u = (int)x - WIN_X, v = (int)y - WIN_Y;
            uint32_t want = base[y * width + x];
            uint32_t seen = (uint32_t)ajg_model_pixel((int)x, (int)y);

            if (u >= (int)r->x && u < (int)(r->x + r->w) && v >= (int)r->y && v < (int)(r->y + r->h)) {
                turn(rot, mirror, sw, sh, (unsigned)u - r->x, (unsigned)v - r->y, &ox, &oy);
                want = widened(fmt, opaque_element(fmt, src_x + ox, src_y + oy));
                inside++;
            }
            if (seen != want) {
                if (wrong == 0)
                    printf("overlay_check: pixel (%u, %u) is 0x%08x, expected 0x%08x\n", x, y, seen, want);
                wrong++;
            }
        }
    return wrong == 0 && inside == r->w * r->h;
}

static void check_geometry(void)
{
    static const unsigned formats[3] = {AJG_FMT_RGB565, AJG_FMT_ARGB8888, AJG_FMT_ARGB2101010};
    static const char *const names[3] = {"RGB565", "ARGB8888", "ARGB2101010"};
    static uint32_t base[MAX_PIXELS];
    unsigned out_w = LONG_SIDE, out_h = SHORT_SIDE;
    struct rect rects[] = {
        {"whole window", 0, 0, out_w, out_h},
        {"left edge", 0, 5, 7, 9},
        {"right edge", out_w - 9, 4, 9, 11},
        {"top edge", 11, 0, 13, 6},
        {"bottom edge", 3, out_h - 5, 17, 5},
        {"one pixel", 20, 13, 1, 1},
        {"bottom right pixel", out_w - 1, out_h - 1, 1, 1},
        {"odd rectangle", 9, 7, 19, 13},
    };
    unsigned f, layout, rot, mirror, k;
    int runs = 0, good = 0;

    ajg_mem_clear();
    for (f = 0; f < 3; f++)
        for (layout = 0; layout < 2; layout++)
            for (rot = 0; rot < 4; rot++)
                for (mirror = 0; mirror < 2; mirror++)
                    for (k = 0; k < sizeof rects / sizeof rects[0]; k++) {
                        unsigned src_x = 3 + 29 * layout + rot, src_y = 1 + 2 * k;
                        unsigned sw = rot % 2 ? rects[k].h : rects[k].w;
                        unsigned sh = rot % 2 ? rects[k].w : rects[k].h;
                        unsigned pitch = overlay_pitch(formats[f], (int)layout, src_x + sw);
                        unsigned turned = rot | (mirror ? AJG_ROT_MIRROR : 0);
                        unsigned width, height, i;
                        int ok;
                        char what[120];

                        base_settings(turned, out_w, out_h);
                        ajg_model_fill_image((int)(rot + 4 * k));
                        width = ajg_model_reg(AJG_REG_H_ACTIVE);
                        height = ajg_model_reg(AJG_REG_V_ACTIVE);
                        overlay_settings(formats[f], (int)layout, src_x, src_y, &rects[k], 255, 0, src_x + sw);
                        set(AJG_REG_OVL_CTRL, 0xFF00);
                        for (i = 0; i < width * height; i++)
                            base[i] = (uint32_t)ajg_model_pixel((int)(i % width), (int)(i / width));
                        set(AJG_REG_OVL_CTRL, AJG_OVL_CTRL_EN | 0xFF00);
                        write_overlay(formats[f], (int)layout, pitch, src_x + sw, src_y + sh, opaque_element);
                        ok = check_frame(formats[f], rot, (int)mirror, src_x, src_y, &rects[k], base);
                        runs++;
                        good += ok;
                        if (!ok) {
                            snprintf(what, sizeof what, "%s %s ROT %u MIRROR %u, %s", names[f],
                                     layout ? "TILE32" : "LINEAR", 90 * rot, mirror, rects[k].name);
                            expect(0, what);
                        }
                    }
    printf("overlay_check: %d of %d opaque overlays placed as the independent loop places them\n", good, runs);
}

/* TRANSPARENCY */
static void check_transparent(void)
{
    static uint32_t base[MAX_PIXELS];
    struct rect whole = {"whole window", 0, 0, LONG_SIDE, SHORT_SIDE};
    unsigned fmt, width, height, i;
    int wrong_alpha = 0, wrong_plane = 0, wrong_off = 0, wrong_premult = 0;

    for (fmt = AJG_FMT_ARGB8888; fmt <= AJG_FMT_ARGB2101010; fmt++) {
        ajg_mem_clear();
        base_settings(AJG_ROT_90, LONG_SIDE, SHORT_SIDE);
        set(AJG_REG_COLOR_CTRL, 0);
        ajg_model_fill_image(11);
        width = ajg_model_reg(AJG_REG_H_ACTIVE);
        height = ajg_model_reg(AJG_REG_V_ACTIVE);
        for (i = 0; i < width * height; i++)
            base[i] = (uint32_t)ajg_model_pixel((int)(i % width), (int)(i / width));

        /* pixel alpha 0 in both modes */
        overlay_settings(fmt, 0, 0, 0, &whole, 255, 0, SHORT_SIDE);
        write_overlay(fmt, 0, overlay_pitch(fmt, 0, SHORT_SIDE), SHORT_SIDE, LONG_SIDE, transparent_element);
        for (i = 0; i < width * height; i++)
            wrong_alpha += (uint32_t)ajg_model_pixel((int)(i % width), (int)(i / width)) != base[i];
        set(AJG_REG_OVL_CTRL, AJG_OVL_CTRL_EN | AJG_OVL_CTRL_PREMULT | 0xFF00);
        for (i = 0; i < width * height; i++)
            wrong_premult += (uint32_t)ajg_model_pixel((int)(i % width), (int)(i / width)) != base[i];

        /* plane alpha 0 over an opaque overlay */
        write_overlay(fmt, 0, overlay_pitch(fmt, 0, SHORT_SIDE), SHORT_SIDE, LONG_SIDE, opaque_element);
        set(AJG_REG_OVL_CTRL, AJG_OVL_CTRL_EN);
        for (i = 0; i < width * height; i++)
            wrong_plane += (uint32_t)ajg_model_pixel((int)(i % width), (int)(i / width)) != base[i];

        /* OVL_EN clear with every other overlay register set */
        set(AJG_REG_OVL_CTRL, 0xFF00 | AJG_OVL_CTRL_PREMULT);
        for (i = 0; i < width * height; i++)
            wrong_off += (uint32_t)ajg_model_pixel((int)(i % width), (int)(i / width)) != base[i];
    }
    expect(wrong_alpha == 0, "pixel alpha 0 shows the base exactly");
    expect(wrong_premult == 0, "pixel alpha 0 in premultiplied mode shows the base exactly");
    expect(wrong_plane == 0, "plane alpha 0 shows the base exactly");
    expect(wrong_off == 0, "OVL_EN clear shows the base exactly");
}

/* The overlay is head-locked: a shift moves the base layer only */
static void check_shift(void)
{
    struct rect r = {"odd rectangle", 9, 2, 19, 15};
    unsigned band, x, y, width, height;
    int overlay_moved = 0, base_moved = 0;
    static uint32_t still[MAX_PIXELS];

    ajg_mem_clear();
    base_settings(AJG_ROT_90, LONG_SIDE, SHORT_SIDE);
    set(AJG_REG_SRC_X, 40);
    set(AJG_REG_SRC_Y, 40);
    set(AJG_REG_PITCH, 512);
    set(AJG_REG_SHIFT_CTRL, AJG_SHIFT_CTRL_EN | (32u << AJG_SHIFT_CTRL_MAX_SHIFT));
    ajg_model_fill_image(5);
    overlay_settings(AJG_FMT_ARGB8888, 1, 4, 4, &r, 255, 0, 4 + r.h);
    write_overlay(AJG_FMT_ARGB8888, 1, overlay_pitch(AJG_FMT_ARGB8888, 1, 4 + r.h), 4 + r.h, 4 + r.w,
                  opaque_element);
    width = ajg_model_reg(AJG_REG_H_ACTIVE);
    height = ajg_model_reg(AJG_REG_V_ACTIVE);
    for (y = 0; y < height; y++)
        for (x = 0; x < width; x++)
            still[y * width + x] = (uint32_t)ajg_model_pixel((int)x, (int)y);

    for (band = 0; band < 4; band++)
        ajg_model_shift_band((int)band, (int)AJG_SHIFT_PACK(7 - 5 * (int)band, 3 + 2 * (int)band));
    for (y = 0; y < height; y++)
        for (x = 0; x < width; x++) {
            int u = (int)x - WIN_X, v = (int)y - WIN_Y;
            int inside = u >= (int)r.x && u < (int)(r.x + r.w) && v >= (int)r.y && v < (int)(r.y + r.h);
            int in_window = u >= 0 && u < LONG_SIDE && v >= 0 && v < SHORT_SIDE;
            int moved = (uint32_t)ajg_model_pixel((int)x, (int)y) != still[y * width + x];

            if (inside)
                overlay_moved += moved;
            else if (in_window)
                base_moved += moved;
        }
    expect(overlay_moved == 0, "the shift leaves the overlay in place");
    expect(base_moved > 100, "the shift moves the base layer around the overlay");
}

/* COMMIT CHECKS 11 TO 15 */
static void cause_case(int want, const char *what)
{
    int cause = ajg_model_reject_cause(2160);

    if (cause != want) {
        printf("overlay_check: %s gives REJECT_CAUSE 0x%04x, expected 0x%04x\n", what, cause, want);
        failures++;
    }
}

/* ROT 90, so OVL_SW = OVL_H and OVL_SH = OVL_W */
static void overlay_good(void)
{
    struct rect r = {"inside", 4, 3, 10, 6};

    base_settings(AJG_ROT_90, LONG_SIDE, SHORT_SIDE);
    overlay_settings(AJG_FMT_ARGB8888, 0, 0, 0, &r, 255, 0, 64);
}

static void check_commit(void)
{
    unsigned first_line = 40 + WIN_Y;
    int en;

    for (en = 1; en >= 0; en--) {
        int rect = en ? AJG_REJECT_OVL_RECT : 0;
        int fmt = en ? AJG_REJECT_OVL_FMT : 0;
        int align = en ? AJG_REJECT_OVL_ALIGN : 0;
        int src = en ? AJG_REJECT_OVL_SRC : 0;
        int lead = en ? AJG_REJECT_OVL_LEAD : 0;

#define CASE(want, what, ...)                                                  \
        do {                                                                   \
            overlay_good();                                                    \
            if (!en)                                                           \
                set(AJG_REG_OVL_CTRL, 0xFF00 | AJG_OVL_CTRL_PREMULT);          \
            __VA_ARGS__;                                                       \
            cause_case(want, what);                                            \
        } while (0)

        CASE(0, "a valid overlay");
        CASE(rect, "OVL_W 0", set(AJG_REG_OVL_W, 0));
        CASE(rect, "OVL_H 0", set(AJG_REG_OVL_H, 0));
        CASE(0, "OVL_X + OVL_W at OUT_W", set(AJG_REG_OVL_X, LONG_SIDE - 10));
        CASE(rect, "OVL_X + OVL_W one past OUT_W", set(AJG_REG_OVL_X, LONG_SIDE - 9));
        CASE(0, "OVL_Y + OVL_H at OUT_H", set(AJG_REG_OVL_Y, SHORT_SIDE - 6));
        CASE(rect, "OVL_Y + OVL_H one past OUT_H", set(AJG_REG_OVL_Y, SHORT_SIDE - 5));
        CASE(0, "OVL_FMT 2", set(AJG_REG_OVL_FMT, AJG_FMT_ARGB2101010));
        CASE(fmt, "OVL_FMT 3", set(AJG_REG_OVL_FMT, AJG_FMT_NV12));
        CASE(fmt, "OVL_FMT 7", set(AJG_REG_OVL_FMT, 7));
        CASE(align, "LINEAR OVL_BASE on 32 bytes", set(AJG_REG_OVL_BASE_LO, 32));
        CASE(align, "LINEAR OVL_PITCH of 96", set(AJG_REG_OVL_PITCH, 96));
        CASE(0, "TILE32 OVL_BASE on 4 KB, OVL_PITCH 128",
             set(AJG_REG_OVL_LAYOUT, AJG_LAYOUT_TILE32); set(AJG_REG_OVL_BASE_LO, 4096); set(AJG_REG_OVL_PITCH, 128));
        CASE(align, "TILE32 OVL_BASE on 2 KB",
             set(AJG_REG_OVL_LAYOUT, AJG_LAYOUT_TILE32); set(AJG_REG_OVL_BASE_LO, 2048); set(AJG_REG_OVL_PITCH, 128));
        CASE(align, "TILE32 OVL_PITCH of 192", set(AJG_REG_OVL_LAYOUT, AJG_LAYOUT_TILE32); set(AJG_REG_OVL_PITCH, 192));
        CASE(0, "OVL_SRC_X + OVL_SW at 8,192", set(AJG_REG_OVL_SRC_X, 8192 - 6));
        CASE(src, "OVL_SRC_X + OVL_SW at 8,193", set(AJG_REG_OVL_SRC_X, 8192 - 5));
        CASE(0, "OVL_SRC_Y + OVL_SH at 8,192", set(AJG_REG_OVL_SRC_Y, 8192 - 10));
        CASE(src, "OVL_SRC_Y + OVL_SH at 8,193", set(AJG_REG_OVL_SRC_Y, 8192 - 9));
        CASE(0, "prefetch 32 lines ahead", set(AJG_REG_PREFETCH_LINE, first_line - 32));
        CASE(lead, "prefetch 31 lines ahead", set(AJG_REG_PREFETCH_LINE, first_line - 31));
        CASE(rect | fmt | lead, "three overlay checks failing",
             set(AJG_REG_OVL_W, 0); set(AJG_REG_OVL_FMT, 5); set(AJG_REG_PREFETCH_LINE, first_line - 20));
#undef CASE
    }

    /* a block built without the overlay keeps OVL_EN alone */
    overlay_good();
    ajg_model_overlay_built(0);
    expect(ajg_model_reg(AJG_REG_OVL_CTRL) == AJG_OVL_CTRL_EN && ajg_model_reg(AJG_REG_OVL_W) == 0
           && ajg_model_reg(AJG_REG_OVL_BASE_HI) == 0,
           "OVERLAY = 0 keeps OVL_EN and reads the other overlay registers as zero");
    set(AJG_REG_OVL_W, 10);
    set(AJG_REG_OVL_CTRL, 0xFFFF);
    expect(ajg_model_reg(AJG_REG_OVL_W) == 0 && ajg_model_reg(AJG_REG_OVL_CTRL) == AJG_OVL_CTRL_EN,
           "OVERLAY = 0 ignores overlay writes but OVL_EN");
    cause_case(AJG_REJECT_OVL_FMT | AJG_REJECT_OVL_RECT, "OVL_EN on a block built with OVERLAY = 0");
    set(AJG_REG_OVL_CTRL, 0);
    cause_case(0, "OVL_EN clear on a block built with OVERLAY = 0");
    ajg_model_overlay_built(1);
}

/* TEST IMAGE */
/* The overlay image must carry transparent, opaque and partial alpha */
static void check_image(void)
{
    struct rect r = {"image", 0, 0, 64, 48};
    unsigned fmt, x, y;

    for (fmt = AJG_FMT_ARGB8888; fmt <= AJG_FMT_ARGB2101010; fmt++) {
        unsigned zero = 0, full = 0, partial = 0, above = 0;
        char what[120];

        ajg_mem_clear();
        base_settings(AJG_ROT_0, 64, 48);
        overlay_settings(fmt, 1, 3, 5, &r, 255, 1, 3 + 64);
        ajg_model_fill_overlay(9, 1);
        for (y = 5; y < 5 + 48; y++)
            for (x = 3; x < 3 + 64; x++) {
                int element = (int)ajg_overlay_read(x, y);
                int a10 = ajg_overlay_alpha10((int)fmt, element);
                uint32_t pixel = (uint32_t)ajg_model_convert((int)fmt, 0, element, 512, 512);
                unsigned top = (pixel >> 20) & 1023;

                zero += a10 == 0;
                full += a10 == 1023;
                partial += a10 > 0 && a10 < 1023;
                above += (int)top > a10;
            }
        snprintf(what, sizeof what, "%s overlay image has transparent, opaque, partial and unscaled elements",
                 fmt == AJG_FMT_ARGB8888 ? "ARGB8888" : "ARGB2101010");
        expect(zero > 300 && full > 300 && partial > 300 && above > 100, what);
        printf("overlay_check: %s image, %u transparent, %u opaque, %u partial, %u with R above alpha\n",
               fmt == AJG_FMT_ARGB8888 ? "ARGB8888" : "ARGB2101010", zero, full, partial, above);
    }
}

int main(void)
{
    check_geometry();
    check_transparent();
    check_shift();
    check_commit();
    check_image();

    if (failures) {
        printf("overlay_check: FAIL, %d checks failed\n", failures);
        return 1;
    }
    printf("overlay_check: PASS\n");
    return 0;
}
