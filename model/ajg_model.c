#include <stdlib.h>
#include <string.h>

#include "ajg_model.h"
#include "../sw/ajg_regs.h"

#define ADDR_MASK ((1ull << 40) - 1)
#define BAND_COUNT (AJG_COORD_MASK / 16 + 2)  /* bands of the tallest window, skip included */

#define OVERLAY_KEY 0xD6E8FEB86659FD93ull  /* layer tag of the overlay test image */
#define RECIPROCAL_SHIFT 19
#define OVERLAY_LEAD_LINES 32u  /* prefetch lead with OVL_EN */

static uint32_t regs[AJG_REG_SPAN / 4];
static uint32_t band_shift[BAND_COUNT];  /* raw SHIFT word taken by each band */
static int overlay_built = 1;  /* OVERLAY parameter of the block */

static uint32_t *frame;        /* expected active area, row-major */
static size_t frame_capacity;
static unsigned frame_width;
static unsigned frame_height;
static int frame_valid;
static uint32_t frame_crc;

/* REGISTERS */
static uint32_t write_mask(unsigned offset)
{
    switch (offset) {
    case AJG_REG_CTRL:
        return AJG_CTRL_ENABLE | AJG_CTRL_BUF_SEL | AJG_CTRL_LOCK_MODE_MASK;
    case AJG_REG_INT_ENABLE:
        return AJG_INT_MASK;
    case AJG_REG_SRC0_BASE_LO:
    case AJG_REG_SRC1_BASE_LO:
    case AJG_REG_PLANE1_OFFSET:
        return 0xFFFFFFFFu;
    case AJG_REG_SRC0_BASE_HI:
    case AJG_REG_SRC1_BASE_HI:
        return AJG_BASE_HI_MASK;
    case AJG_REG_PITCH:
        return AJG_PITCH_MASK;
    case AJG_REG_FMT:
        return AJG_FMT_MASK;
    case AJG_REG_LAYOUT:
        return AJG_LAYOUT_MASK;
    case AJG_REG_ROT:
        return AJG_ROT_ANGLE_MASK | AJG_ROT_MIRROR;
    case AJG_REG_CSC_MODE:
        return AJG_CSC_MODE_MASK;
    case AJG_REG_SRC_X:
    case AJG_REG_SRC_Y:
    case AJG_REG_SRC_W:
    case AJG_REG_SRC_H:
    case AJG_REG_WIN_X:
    case AJG_REG_WIN_Y:
    case AJG_REG_H_TOTAL:
    case AJG_REG_H_ACTIVE_START:
    case AJG_REG_H_ACTIVE:
    case AJG_REG_V_TOTAL:
    case AJG_REG_V_ACTIVE_START:
    case AJG_REG_V_ACTIVE:
    case AJG_REG_PREFETCH_LINE:
    case AJG_REG_LATCH_LINE:
        return AJG_COORD_MASK;
    case AJG_REG_CADENCE_NUM:
    case AJG_REG_CADENCE_DEN:
        return AJG_CADENCE_MASK;
    case AJG_REG_BG_COLOR:
    case AJG_REG_FILL_COLOR:
        return AJG_COLOR_MASK;
    case AJG_REG_QOS_LEVEL:
        return AJG_QOS_LEVEL_MASK;
    case AJG_REG_QOS_WM:
        return AJG_QOS_WM_MASK;
    case AJG_REG_COLOR_CTRL:
        return AJG_COLOR_DEGAMMA_EN | AJG_COLOR_REGAMMA_EN | AJG_COLOR_LUT3D_EN | AJG_COLOR_SET_B;
    case AJG_REG_SHIFT:
        return AJG_SHIFT_DX_MASK | AJG_SHIFT_DY_MASK;
    case AJG_REG_SHIFT_CTRL:
        return AJG_SHIFT_CTRL_EN | AJG_SHIFT_CTRL_MAX_MASK;
    case AJG_REG_OVL_CTRL:
        return AJG_OVL_CTRL_EN | AJG_OVL_CTRL_PREMULT | AJG_OVL_CTRL_PLANE_ALPHA_MASK;
    case AJG_REG_OVL_BASE_LO:
        return 0xFFFFFFFFu;
    case AJG_REG_OVL_BASE_HI:
        return AJG_BASE_HI_MASK;
    case AJG_REG_OVL_PITCH:
        return AJG_PITCH_MASK;
    case AJG_REG_OVL_FMT:
        return AJG_OVL_FMT_MASK;
    case AJG_REG_OVL_LAYOUT:
        return AJG_LAYOUT_MASK;
    case AJG_REG_OVL_SRC_X:
    case AJG_REG_OVL_SRC_Y:
    case AJG_REG_OVL_X:
    case AJG_REG_OVL_Y:
    case AJG_REG_OVL_W:
    case AJG_REG_OVL_H:
        return AJG_COORD_MASK;
    case AJG_REG_HDR0_BASE_LO:
    case AJG_REG_HDR1_BASE_LO:
    case AJG_REG_OVL_HDR_BASE_LO:
        return 0xFFFFFFFFu;
    case AJG_REG_HDR0_BASE_HI:
    case AJG_REG_HDR1_BASE_HI:
    case AJG_REG_OVL_HDR_BASE_HI:
        return AJG_BASE_HI_MASK;
    case AJG_REG_HDR_PITCH:
    case AJG_REG_OVL_HDR_PITCH:
        return AJG_PITCH_MASK;
    default:
        return 0;
    }
}

static int overlay_register(unsigned offset)
{
    return (offset >= AJG_REG_OVL_CTRL && offset <= AJG_REG_OVL_H)
        || (offset >= AJG_REG_OVL_HDR_BASE_LO && offset <= AJG_REG_OVL_HDR_PITCH);
}

/* A block built without the overlay keeps OVL_EN alone, for commit check 12 */
static uint32_t build_mask(unsigned offset)
{
    if (overlay_built || !overlay_register(offset))
        return 0xFFFFFFFFu;
    return offset == AJG_REG_OVL_CTRL ? AJG_OVL_CTRL_EN : 0;
}

uint32_t ajg_model_reg(unsigned offset)
{
    if (offset >= AJG_REG_SPAN || (offset & 3))
        return 0;
    return regs[offset / 4];
}

void ajg_model_invalidate(void)
{
    frame_valid = 0;
}

void ajg_model_reset(void)
{
    unsigned i;

    for (i = 0; i < AJG_REG_SPAN / 4; i++)
        regs[i] = 0;
    ajg_model_shift_clear();
}

void ajg_model_set(int offset, int value)
{
    unsigned word = (unsigned)offset;

    if (word < AJG_REG_SPAN && !(word & 3))
        regs[word / 4] = (uint32_t)value & write_mask(word) & build_mask(word);
    ajg_model_invalidate();
}

void ajg_model_overlay_built(int built)
{
    unsigned offset;

    overlay_built = built != 0;
    for (offset = AJG_REG_OVL_CTRL; offset < AJG_REG_SPAN; offset += 4)
        regs[offset / 4] &= build_mask(offset);
    ajg_model_invalidate();
}

static unsigned reg_field(unsigned offset, uint32_t mask, unsigned shift)
{
    return (ajg_model_reg(offset) & mask) >> shift;
}

/* GEOMETRY */
static unsigned rotation(void)
{
    return reg_field(AJG_REG_ROT, AJG_ROT_ANGLE_MASK, AJG_ROT_ANGLE_SHIFT);
}

static int mirrored(void)
{
    return (ajg_model_reg(AJG_REG_ROT) & AJG_ROT_MIRROR) != 0;
}

static int transposed(void)
{
    return rotation() == AJG_ROT_90 || rotation() == AJG_ROT_270;
}

unsigned ajg_model_out_w(void)
{
    return ajg_model_reg(transposed() ? AJG_REG_SRC_H : AJG_REG_SRC_W);
}

unsigned ajg_model_out_h(void)
{
    return ajg_model_reg(transposed() ? AJG_REG_SRC_W : AJG_REG_SRC_H);
}

void ajg_map_window(unsigned rot, int mirror, unsigned width, unsigned height,
                    unsigned u, unsigned v, unsigned *x, unsigned *y)
{
    switch (rot & 3) {
    case AJG_ROT_0:
        *x = mirror ? width - 1 - u : u;
        *y = v;
        break;
    case AJG_ROT_90:
        *x = mirror ? width - 1 - v : v;
        *y = height - 1 - u;
        break;
    case AJG_ROT_180:
        *x = mirror ? u : width - 1 - u;
        *y = height - 1 - v;
        break;
    default:
        *x = mirror ? v : width - 1 - v;
        *y = u;
        break;
    }
}

/* OVERLAY GEOMETRY */
static int overlay_active(void)
{
    return overlay_built && (ajg_model_reg(AJG_REG_OVL_CTRL) & AJG_OVL_CTRL_EN) != 0;
}

unsigned ajg_model_overlay_src_w(void)
{
    return ajg_model_reg(transposed() ? AJG_REG_OVL_H : AJG_REG_OVL_W);
}

unsigned ajg_model_overlay_src_h(void)
{
    return ajg_model_reg(transposed() ? AJG_REG_OVL_W : AJG_REG_OVL_H);
}

int ajg_overlay_source(unsigned u, unsigned v, unsigned *x, unsigned *y)
{
    unsigned left = ajg_model_reg(AJG_REG_OVL_X);
    unsigned top = ajg_model_reg(AJG_REG_OVL_Y);

    if (!overlay_active() || u < left || u >= left + ajg_model_reg(AJG_REG_OVL_W) || v < top
        || v >= top + ajg_model_reg(AJG_REG_OVL_H))
        return 0;
    ajg_map_window(rotation(), mirrored(), ajg_model_overlay_src_w(), ajg_model_overlay_src_h(),
                   u - left, v - top, x, y);
    *x += ajg_model_reg(AJG_REG_OVL_SRC_X);
    *y += ajg_model_reg(AJG_REG_OVL_SRC_Y);
    return 1;
}

/* ELEMENTS */
static unsigned format(void)
{
    return ajg_model_reg(AJG_REG_FMT);
}

static int two_plane(unsigned fmt)
{
    return fmt == AJG_FMT_NV12 || fmt == AJG_FMT_P010;
}

static int compressible(unsigned fmt)
{
    return fmt == AJG_FMT_ARGB8888 || fmt == AJG_FMT_ARGB2101010;
}

unsigned ajg_element_bytes(unsigned fmt, unsigned plane)
{
    switch (fmt) {
    case AJG_FMT_RGB565:
        return 2;
    case AJG_FMT_NV12:
        return plane ? 2 : 1;
    case AJG_FMT_P010:
        return plane ? 4 : 2;
    default:
        return 4;
    }
}

static uint64_t plane_start(unsigned plane)
{
    int buffer = (ajg_model_reg(AJG_REG_CTRL) & AJG_CTRL_BUF_SEL) != 0;
    unsigned lo = buffer ? AJG_REG_SRC1_BASE_LO : AJG_REG_SRC0_BASE_LO;
    unsigned hi = buffer ? AJG_REG_SRC1_BASE_HI : AJG_REG_SRC0_BASE_HI;
    uint64_t base = ((uint64_t)ajg_model_reg(hi) << 32) | ajg_model_reg(lo);

    if (plane)
        base += ajg_model_reg(AJG_REG_PLANE1_OFFSET);
    return base & ADDR_MASK;
}

/* SURFACES */
struct surface {
    uint64_t start;
    uint64_t pitch;
    unsigned bytes;  /* element size */
    int tiled;
    int compressed;
    struct ajg_comp_surface comp;
};

static uint64_t reg_address(unsigned lo, unsigned hi)
{
    return (((uint64_t)ajg_model_reg(hi) << 32) | ajg_model_reg(lo)) & ADDR_MASK;
}

static uint64_t header_base(void)
{
    if (ajg_model_reg(AJG_REG_CTRL) & AJG_CTRL_BUF_SEL)
        return reg_address(AJG_REG_HDR1_BASE_LO, AJG_REG_HDR1_BASE_HI);
    return reg_address(AJG_REG_HDR0_BASE_LO, AJG_REG_HDR0_BASE_HI);
}

static struct surface base_surface(unsigned plane)
{
    unsigned layout = ajg_model_reg(AJG_REG_LAYOUT);
    struct surface s;

    s.start = plane_start(plane);
    s.pitch = ajg_model_reg(AJG_REG_PITCH);
    s.bytes = ajg_element_bytes(format(), plane);
    s.tiled = layout == AJG_LAYOUT_TILE32 || layout == AJG_LAYOUT_TILE32C;
    s.compressed = layout == AJG_LAYOUT_TILE32C && compressible(format());
    s.comp.start = s.start;
    s.comp.pitch = s.pitch;
    s.comp.header = header_base();
    s.comp.header_pitch = ajg_model_reg(AJG_REG_HDR_PITCH);
    s.comp.fmt = format();
    return s;
}

static struct surface overlay_surface(void)
{
    unsigned layout = ajg_model_reg(AJG_REG_OVL_LAYOUT);
    struct surface s;

    s.start = reg_address(AJG_REG_OVL_BASE_LO, AJG_REG_OVL_BASE_HI);
    s.pitch = ajg_model_reg(AJG_REG_OVL_PITCH);
    s.bytes = ajg_element_bytes(ajg_model_reg(AJG_REG_OVL_FMT), 0);
    s.tiled = layout == AJG_LAYOUT_TILE32 || layout == AJG_LAYOUT_TILE32C;
    s.compressed = layout == AJG_LAYOUT_TILE32C && compressible(ajg_model_reg(AJG_REG_OVL_FMT));
    s.comp.start = s.start;
    s.comp.pitch = s.pitch;
    s.comp.header = reg_address(AJG_REG_OVL_HDR_BASE_LO, AJG_REG_OVL_HDR_BASE_HI);
    s.comp.header_pitch = ajg_model_reg(AJG_REG_OVL_HDR_PITCH);
    s.comp.fmt = ajg_model_reg(AJG_REG_OVL_FMT);
    return s;
}

int ajg_comp_layer(int layer, struct ajg_comp_surface *s)
{
    struct surface surface = layer ? overlay_surface() : base_surface(0);

    *s = surface.comp;
    return surface.compressed && (layer == 0 || overlay_active());
}

static uint64_t surface_addr(const struct surface *s, unsigned x, unsigned y)
{
    uint64_t bytes = s->bytes;
    uint64_t offset;

    if (!s->tiled)
        offset = (uint64_t)y * s->pitch + (uint64_t)x * bytes;
    else
        offset = (uint64_t)(y / 32) * 32 * s->pitch
               + (uint64_t)(x / 32) * 1024 * bytes
               + (uint64_t)((y % 32) / 4) * 128 * bytes
               + (uint64_t)((x % 32) / 4) * 16 * bytes
               + (uint64_t)(y % 4) * 4 * bytes
               + (uint64_t)(x % 4) * bytes;
    return (s->start + offset) & ADDR_MASK;
}

static uint32_t surface_read(const struct surface *s, unsigned x, unsigned y)
{
    uint64_t addr = surface_addr(s, x, y);
    uint32_t value = 0;
    unsigned i;

    if (s->compressed)
        return ajg_comp_element(&s->comp, x, y);

    for (i = s->bytes; i > 0; i--)
        value = (value << 8) | ajg_mem_peek(addr + i - 1);
    return value;
}

uint64_t ajg_element_addr(unsigned plane, unsigned x, unsigned y)
{
    struct surface s = base_surface(plane);

    return surface_addr(&s, x, y);
}

uint32_t ajg_element_read(unsigned plane, unsigned x, unsigned y)
{
    struct surface s = base_surface(plane);

    return surface_read(&s, x, y);
}

uint64_t ajg_overlay_addr(unsigned x, unsigned y)
{
    struct surface s = overlay_surface();

    return surface_addr(&s, x, y);
}

uint32_t ajg_overlay_read(unsigned x, unsigned y)
{
    struct surface s = overlay_surface();

    return surface_read(&s, x, y);
}

/* PER-BAND SHIFT */
static int shift_enabled(void)
{
    return (ajg_model_reg(AJG_REG_SHIFT_CTRL) & AJG_SHIFT_CTRL_EN) != 0;
}

static int shift_max(void)
{
    return (int)reg_field(AJG_REG_SHIFT_CTRL, AJG_SHIFT_CTRL_MAX_MASK, AJG_SHIFT_CTRL_MAX_SHIFT);
}

static int latched_component(uint32_t word, unsigned lsb)
{
    int value = (int)((word >> lsb) & 0xFFFF);
    int limit = shift_max();

    if (!shift_enabled())
        return 0;
    if (value & 0x8000)
        value -= 0x10000;
    if (value > limit)
        value = limit;
    if (value < -limit)
        value = -limit;

    /* C division truncates, so this rounds toward zero */
    if (two_plane(format()))
        value -= value % 2;
    return value;
}

void ajg_model_shift_clear(void)
{
    memset(band_shift, 0, sizeof band_shift);
    ajg_model_invalidate();
}

void ajg_model_shift_band(int band, int shift)
{
    if (band >= 0 && (unsigned)band < BAND_COUNT)
        band_shift[band] = (uint32_t)shift;
    ajg_model_invalidate();
}

int ajg_model_shift_latched(int shift)
{
    uint32_t word = (uint32_t)shift;

    return (int)AJG_SHIFT_PACK(latched_component(word, AJG_SHIFT_DX_SHIFT),
                               latched_component(word, AJG_SHIFT_DY_SHIFT));
}

/* Bands stay on the grid of the unshifted crop */
static unsigned band_skip(void)
{
    unsigned rot = rotation();
    int mirror = mirrored();
    int rising = rot == AJG_ROT_0 || (rot == AJG_ROT_90 && !mirror)
              || (rot == AJG_ROT_270 && mirror);
    unsigned x, y, first;

    ajg_map_window(rot, mirror, ajg_model_reg(AJG_REG_SRC_W), ajg_model_reg(AJG_REG_SRC_H),
                   0, 0, &x, &y);
    first = transposed() ? ajg_model_reg(AJG_REG_SRC_X) + x : ajg_model_reg(AJG_REG_SRC_Y) + y;
    return rising ? first % 16 : 15 - first % 16;
}

static unsigned band_of_line(unsigned v)
{
    return (v + band_skip()) / 16;
}

static void line_shift(unsigned v, int *dx, int *dy)
{
    unsigned band = band_of_line(v);
    uint32_t word = band < BAND_COUNT ? band_shift[band] : 0;

    *dx = latched_component(word, AJG_SHIFT_DX_SHIFT);
    *dy = latched_component(word, AJG_SHIFT_DY_SHIFT);
}

/* BAND FETCH */
unsigned ajg_model_band_count(void)
{
    unsigned out_h = ajg_model_out_h();

    return out_h && ajg_model_out_w() ? band_of_line(out_h - 1) + 1 : 0;
}

static void box_add(int box[4], int x, int y, int first)
{
    if (first || x < box[0])
        box[0] = x;
    if (first || x > box[1])
        box[1] = x;
    if (first || y < box[2])
        box[2] = y;
    if (first || y > box[3])
        box[3] = y;
}

/* The source positions of a rectangle of window pixels are bounded by those
   of its corners, because the orientation maps are affine. */
int ajg_model_band_box(int layer, unsigned band, int box[4])
{
    unsigned out_w = ajg_model_out_w();
    unsigned out_h = ajg_model_out_h();
    unsigned skip = band_skip();
    unsigned v0 = 16 * band > skip ? 16 * band - skip : 0;
    unsigned v1 = 16 * band + 15 - skip;
    unsigned u0 = 0, u1 = out_w - 1;
    unsigned corner, x, y;
    uint32_t word = band < BAND_COUNT ? band_shift[band] : 0;
    int dx = latched_component(word, AJG_SHIFT_DX_SHIFT);
    int dy = latched_component(word, AJG_SHIFT_DY_SHIFT);

    if (out_w == 0 || out_h == 0 || band >= ajg_model_band_count())
        return 0;
    if (v1 > out_h - 1)
        v1 = out_h - 1;

    if (layer) {
        unsigned top = ajg_model_reg(AJG_REG_OVL_Y);
        unsigned bottom = top + ajg_model_reg(AJG_REG_OVL_H) - 1;

        if (!overlay_active() || ajg_model_reg(AJG_REG_OVL_W) == 0 || ajg_model_reg(AJG_REG_OVL_H) == 0
            || v1 < top || v0 > bottom)
            return 0;
        v0 = v0 > top ? v0 : top;
        v1 = v1 < bottom ? v1 : bottom;
        u0 = ajg_model_reg(AJG_REG_OVL_X);
        u1 = u0 + ajg_model_reg(AJG_REG_OVL_W) - 1;
        for (corner = 0; corner < 4; corner++) {
            if (!ajg_overlay_source(corner & 1 ? u1 : u0, corner & 2 ? v1 : v0, &x, &y))
                return 0;
            box_add(box, (int)x, (int)y, corner == 0);
        }
        return 1;
    }

    for (corner = 0; corner < 4; corner++) {
        ajg_map_window(rotation(), mirrored(), ajg_model_reg(AJG_REG_SRC_W), ajg_model_reg(AJG_REG_SRC_H),
                       corner & 1 ? u1 : u0, corner & 2 ? v1 : v0, &x, &y);
        box_add(box, (int)(ajg_model_reg(AJG_REG_SRC_X) + x) + dx, (int)(ajg_model_reg(AJG_REG_SRC_Y) + y) + dy,
                corner == 0);
    }
    return 1;
}

/* TEST IMAGE */
static uint64_t mix64(uint64_t h)
{
    h += 0x9E3779B97F4A7C15ull;
    h = (h ^ (h >> 30)) * 0xBF58476D1CE4E5B9ull;
    h = (h ^ (h >> 27)) * 0x94D049BB133111EBull;
    return h ^ (h >> 31);
}

static uint64_t element_key(int seed, unsigned buffer, unsigned plane, int x, int y)
{
    return ((uint64_t)(uint32_t)seed << 32)
         | ((uint64_t)(buffer & 1) << 31)
         | ((uint64_t)(plane & 1) << 30)
         | ((uint64_t)((uint32_t)x & 0x7FFF) << 15)
         | ((uint64_t)(uint32_t)y & 0x7FFF);
}

static uint32_t element_hash(int seed, unsigned buffer, unsigned plane, int x, int y)
{
    return (uint32_t)mix64(element_key(seed, buffer, plane, x, y));
}

/*
 * An overlay element hashes its coordinate with the layer tag. The upper
 * half of the hash picks the alpha: a quarter of the elements are
 * transparent, a quarter opaque and the rest random. Premultiplied images
 * scale three quarters of their elements by alpha and leave the rest as
 * drawn, so that un-premultiply also meets components above alpha.
 */
static unsigned scale_by(unsigned c, unsigned alpha, unsigned full)
{
    return (c * alpha + full / 2) / full;
}

static uint32_t overlay_value(int seed, unsigned fmt, int premult, int x, int y)
{
    uint64_t h = mix64(element_key(seed, 0, 0, x, y) ^ OVERLAY_KEY);
    uint32_t color = (uint32_t)h;
    uint32_t pick = (uint32_t)(h >> 32);
    unsigned kind = pick & 3;
    int scaled = premult && ((pick >> 8) & 3) != 0;
    unsigned a8, a2, r, g, b;

    switch (fmt) {
    case AJG_FMT_ARGB8888:
        a8 = kind == 0 ? 0 : kind == 1 ? 255 : (pick >> 16) & 0xFF;
        r = (color >> 16) & 0xFF;
        g = (color >> 8) & 0xFF;
        b = color & 0xFF;
        if (scaled) {
            r = scale_by(r, a8, 255);
            g = scale_by(g, a8, 255);
            b = scale_by(b, a8, 255);
        }
        return (a8 << 24) | (r << 16) | (g << 8) | b;
    case AJG_FMT_ARGB2101010:
        a2 = kind == 0 ? 0 : kind == 1 ? 3 : (pick >> 16) & 3;
        r = (color >> 20) & 0x3FF;
        g = (color >> 10) & 0x3FF;
        b = color & 0x3FF;
        if (scaled) {
            r = scale_by(r, a2, 3);
            g = scale_by(g, a2, 3);
            b = scale_by(b, a2, 3);
        }
        return (a2 << 30) | (r << 20) | (g << 10) | b;
    default:
        return color & 0xFFFF;
    }
}

struct image {
    struct surface surface;
    int seed;
    unsigned buffer;
    unsigned plane;
    int overlay;
    unsigned fmt;
    int premult;
    int pattern;            /* -1 for the coordinate hash */
    uint64_t pattern_key;
    int block_x, block_y;   /* block held in block_elements */
    uint32_t block_elements[64];
};

/* Pattern images are made a block at a time, so the block last made is kept */
static uint32_t image_value(struct image *im, int x, int y)
{
    int bx = x >> 4;
    int by = y >> 2;

    if (im->pattern >= 0) {
        if (bx != im->block_x || by != im->block_y) {
            ajg_comp_pattern_block(im->fmt, im->pattern_key, im->pattern, (unsigned)bx, (unsigned)by,
                                   im->block_elements);
            im->block_x = bx;
            im->block_y = by;
        }
        return im->block_elements[((x & 15) >> 2) * 16 + (y & 3) * 4 + (x & 3)];
    }
    if (im->overlay)
        return overlay_value(im->seed, im->fmt, im->premult, x, y);
    return element_hash(im->seed, im->buffer, im->plane, x, y);
}

static void write_element(uint64_t addr, uint32_t value, unsigned bytes)
{
    unsigned i;

    for (i = 0; i < bytes; i++)
        ajg_mem_poke(addr + i, (uint8_t)(value >> (8 * i)));
}

/*
 * LINEAR rows are filled in whole 64-byte blocks. A byte of a block outside
 * the crop takes the value of the element that would hold it in the same
 * row, so a stray read sees a plausible but distinct value.
 */
static void fill_linear_row(struct image *im, unsigned x0, unsigned x1, unsigned y)
{
    unsigned bytes = im->surface.bytes;
    uint64_t row = im->surface.start + (uint64_t)y * im->surface.pitch;
    uint64_t first = (row + (uint64_t)x0 * bytes) & ~63ull;
    uint64_t last = (row + (uint64_t)(x1 + 1) * bytes + 63) & ~63ull;
    uint64_t addr;

    for (addr = first; addr < last; addr++) {
        int64_t offset = (int64_t)(addr - row);
        int64_t x = offset >= 0 ? offset / bytes : -((-offset + bytes - 1) / bytes);
        unsigned byte = (unsigned)(offset - x * bytes);
        uint32_t value = image_value(im, (int)x, (int)y);

        ajg_mem_poke(addr, (uint8_t)(value >> (8 * byte)));
    }
}

/*
 * A TILE32C surface is written a block at a time, over the tiles of the
 * region and one tile more on every side where the pitches leave room, so
 * that reads past the region meet well-formed blocks and records.
 */
static void fill_compressed(struct image *im, unsigned x0, unsigned x1, unsigned y0, unsigned y1)
{
    const struct ajg_comp_surface *s = &im->surface.comp;
    uint64_t columns = s->pitch / 128;
    uint64_t rows = s->header_pitch / 8;
    unsigned tx0 = x0 / 32 ? x0 / 32 - 1 : 0;
    unsigned ty0 = y0 / 32 ? y0 / 32 - 1 : 0;
    unsigned tx1 = x1 / 32;
    unsigned ty1 = y1 / 32;
    uint32_t element[64];
    unsigned bx, by, i;

    if (tx1 + 1 < columns)
        tx1++;
    if (ty1 + 1 < rows)
        ty1++;
    for (by = ty0 * 8; by < ty1 * 8 + 8; by++)
        for (bx = tx0 * 2; bx < tx1 * 2 + 2; bx++) {
            for (i = 0; i < 64; i++)
                element[i] = image_value(im, (int)(16 * bx + 4 * (i / 16) + i % 4),
                                         (int)(4 * by + (i / 4) % 4));
            ajg_comp_write_block(s, bx, by, element);
        }
}

static void fill_surface(struct image *im, unsigned x0, unsigned x1, unsigned y0, unsigned y1)
{
    unsigned x, y;

    if (im->surface.compressed) {
        fill_compressed(im, x0, x1, y0, y1);
        return;
    }
    if (!im->surface.tiled) {
        for (y = y0; y <= y1; y++)
            fill_linear_row(im, x0, x1, y);
        return;
    }

    for (y = y0 & ~31u; y <= (y1 | 31u); y++)
        for (x = x0 & ~31u; x <= (x1 | 31u); x++)
            write_element(surface_addr(&im->surface, x, y), image_value(im, (int)x, (int)y),
                          im->surface.bytes);
}

static void fill_plane(int seed, unsigned buffer, unsigned plane,
                       unsigned x0, unsigned x1, unsigned y0, unsigned y1)
{
    struct image im;

    memset(&im, 0, sizeof im);
    im.surface = base_surface(plane);
    im.pattern = -1;
    im.seed = seed;
    im.buffer = buffer;
    im.plane = plane;
    fill_surface(&im, x0, x1, y0, y1);
}

/* Source region of every shifted crop, or 0 when the crop is empty */
static int crop_region(unsigned *x0, unsigned *x1, unsigned *y0, unsigned *y1)
{
    unsigned src_x = ajg_model_reg(AJG_REG_SRC_X);
    unsigned src_y = ajg_model_reg(AJG_REG_SRC_Y);
    unsigned src_w = ajg_model_reg(AJG_REG_SRC_W);
    unsigned src_h = ajg_model_reg(AJG_REG_SRC_H);
    unsigned margin = shift_enabled() ? (unsigned)shift_max() : 0;

    *x0 = src_x > margin ? src_x - margin : 0;
    *y0 = src_y > margin ? src_y - margin : 0;
    *x1 = src_x + src_w - 1 + margin;
    *y1 = src_y + src_h - 1 + margin;
    return src_w != 0 && src_h != 0;
}

static int overlay_region(unsigned *x0, unsigned *x1, unsigned *y0, unsigned *y1)
{
    unsigned width = ajg_model_overlay_src_w();
    unsigned height = ajg_model_overlay_src_h();

    *x0 = ajg_model_reg(AJG_REG_OVL_SRC_X);
    *y0 = ajg_model_reg(AJG_REG_OVL_SRC_Y);
    *x1 = *x0 + width - 1;
    *y1 = *y0 + height - 1;
    return width != 0 && height != 0;
}

void ajg_model_fill_image(int seed)
{
    unsigned buffer = (ajg_model_reg(AJG_REG_CTRL) & AJG_CTRL_BUF_SEL) ? 1 : 0;
    unsigned x0, x1, y0, y1;

    ajg_model_invalidate();
    if (!crop_region(&x0, &x1, &y0, &y1))
        return;

    fill_plane(seed, buffer, 0, x0, x1, y0, y1);
    if (two_plane(format()))
        fill_plane(seed, buffer, 1, x0 / 2, x1 / 2, y0 / 2, y1 / 2);
}

void ajg_model_fill_pattern(int layer, int seed, int pattern)
{
    unsigned fmt = layer ? ajg_model_reg(AJG_REG_OVL_FMT) : format();
    unsigned x0, x1, y0, y1;
    struct image im;

    if (!compressible(fmt)) {
        if (layer)
            ajg_model_fill_overlay(seed, 0);
        else
            ajg_model_fill_image(seed);
        return;
    }

    ajg_model_invalidate();
    if (!(layer ? overlay_region(&x0, &x1, &y0, &y1) : crop_region(&x0, &x1, &y0, &y1)))
        return;
    memset(&im, 0, sizeof im);
    im.surface = layer ? overlay_surface() : base_surface(0);
    im.seed = seed;
    im.overlay = layer != 0;
    im.fmt = fmt;
    im.pattern = pattern;
    im.pattern_key = mix64(element_key(seed, 0, 0, 0, 0) ^ (layer ? OVERLAY_KEY : 0));
    im.block_x = im.block_y = -1;
    fill_surface(&im, x0, x1, y0, y1);
}

void ajg_model_fill_overlay(int seed, int premult)
{
    unsigned x0, x1, y0, y1;
    struct image im;

    ajg_model_invalidate();
    if (!overlay_region(&x0, &x1, &y0, &y1))
        return;

    memset(&im, 0, sizeof im);
    im.surface = overlay_surface();
    im.pattern = -1;
    im.seed = seed;
    im.overlay = 1;
    im.fmt = ajg_model_reg(AJG_REG_OVL_FMT);
    im.premult = premult;
    fill_surface(&im, x0, x1, y0, y1);
}

/* CONVERSION */
struct csc_matrix {
    int ky, krv, kgu, kgv, kbu;
    int limited;
};

static const struct csc_matrix csc_table[4] = {
    {4783, 7365, 876, 2189, 8678, 1},  /* BT.709 limited */
    {4096, 6450, 767, 1917, 7601, 0},  /* BT.709 full */
    {4783, 6896, 770, 2672, 8799, 1},  /* BT.2020 limited */
    {4096, 6040, 674, 2340, 7706, 0},  /* BT.2020 full */
};

static int clip10(int value)
{
    return value < 0 ? 0 : value > 1023 ? 1023 : value;
}

/* Right shifts of negative values are written as floor divisions so the
   result does not depend on the compiler's choice for signed shifts. */
static int shift12(int value)
{
    return value >= 0 ? value >> 12 : -((-value + 4095) >> 12);
}

void ajg_csc(unsigned mode, int y, int cb, int cr, int *r, int *g, int *b)
{
    const struct csc_matrix *m = &csc_table[mode & 3];
    int luma = m->limited ? y - 64 : y;
    int u = cb - 512;
    int v = cr - 512;

    *r = clip10(shift12(m->ky * luma + m->krv * v + 2048));
    *g = clip10(shift12(m->ky * luma - m->kgu * u - m->kgv * v + 2048));
    *b = clip10(shift12(m->ky * luma + m->kbu * u + 2048));
}

static uint32_t pack_rgb(unsigned r, unsigned g, unsigned b)
{
    return (r << AJG_COLOR_R_SHIFT) | (g << AJG_COLOR_G_SHIFT) | (b << AJG_COLOR_B_SHIFT);
}

static unsigned widen5(unsigned c) { return (c << 5) | c; }
static unsigned widen6(unsigned c) { return (c << 4) | (c >> 2); }
static unsigned widen8(unsigned c) { return (c << 2) | (c >> 6); }

int ajg_model_convert(int fmt, int csc_mode, int element, int cb, int cr)
{
    uint32_t word = (uint32_t)element;
    unsigned luma;
    int r, g, b;

    switch ((unsigned)fmt) {
    case AJG_FMT_RGB565:
        return (int)pack_rgb(widen5((word >> 11) & 0x1F), widen6((word >> 5) & 0x3F),
                             widen5(word & 0x1F));
    case AJG_FMT_ARGB8888:
        return (int)pack_rgb(widen8((word >> 16) & 0xFF), widen8((word >> 8) & 0xFF),
                             widen8(word & 0xFF));
    case AJG_FMT_ARGB2101010:
        return (int)(word & AJG_COLOR_MASK);
    case AJG_FMT_NV12:
    case AJG_FMT_P010:
        luma = fmt == AJG_FMT_NV12 ? (word & 0xFF) << 2 : (word >> 6) & 0x3FF;
        ajg_csc((unsigned)csc_mode, (int)luma, cb, cr, &r, &g, &b);
        return (int)pack_rgb((unsigned)r, (unsigned)g, (unsigned)b);
    default:
        return 0;  /* rejected at commit */
    }
}

/* OVERLAY CONVERSION */
int ajg_overlay_alpha10(int fmt, int element)
{
    uint32_t word = (uint32_t)element;

    switch ((unsigned)fmt) {
    case AJG_FMT_ARGB8888:
        return (int)widen8(word >> 24);
    case AJG_FMT_ARGB2101010:
        return (int)((word >> 30) * 0x155u);  /* five copies of the 2-bit code */
    default:
        return 1023;
    }
}

int ajg_overlay_alpha8(int fmt, int element)
{
    uint32_t word = (uint32_t)element;

    switch ((unsigned)fmt) {
    case AJG_FMT_ARGB8888:
        return (int)(word >> 24);
    case AJG_FMT_ARGB2101010:
        return (int)((word >> 30) * 0x55u);
    default:
        return 255;
    }
}

static uint32_t reciprocal(unsigned a8)
{
    static uint32_t table[256];
    static int ready;
    unsigned a;

    if (!ready) {
        table[0] = 0;
        for (a = 1; a < 256; a++)
            table[a] = (uint32_t)(((255u << RECIPROCAL_SHIFT) + a - 1) / a);
        ready = 1;
    }
    return table[a8 & 0xFF];
}

int ajg_overlay_unpremultiply(int c, int a8)
{
    uint64_t value = ((uint64_t)(unsigned)c * reciprocal((unsigned)a8) + (1u << (RECIPROCAL_SHIFT - 1)))
                   >> RECIPROCAL_SHIFT;

    return value > 1023 ? 1023 : (int)value;
}

int ajg_overlay_convert(int fmt, int premult, int element)
{
    uint32_t pixel;
    int a8 = ajg_overlay_alpha8(fmt, element);
    unsigned r, g, b;

    if ((unsigned)fmt > AJG_FMT_ARGB2101010)
        return 0;  /* rejected at commit */
    pixel = (uint32_t)ajg_model_convert(fmt, 0, element, 512, 512);
    if (!premult)
        return (int)pixel;
    r = (unsigned)ajg_overlay_unpremultiply((int)((pixel >> AJG_COLOR_R_SHIFT) & AJG_COMPONENT_MASK), a8);
    g = (unsigned)ajg_overlay_unpremultiply((int)((pixel >> AJG_COLOR_G_SHIFT) & AJG_COMPONENT_MASK), a8);
    b = (unsigned)ajg_overlay_unpremultiply((int)((pixel >> AJG_COLOR_B_SHIFT) & AJG_COMPONENT_MASK), a8);
    return (int)pack_rgb(r, g, b);
}

static unsigned clamp_index(int index, unsigned low, unsigned high)
{
    if (index < (int)low)
        return low;
    if (index > (int)high)
        return high;
    return (unsigned)index;
}

static void chroma_sample(unsigned fmt, unsigned i, unsigned j, unsigned *cb, unsigned *cr)
{
    uint32_t element = ajg_element_read(1, i, j);

    if (fmt == AJG_FMT_NV12) {
        *cb = (element & 0xFF) << 2;
        *cr = ((element >> 8) & 0xFF) << 2;
    } else {
        *cb = (element >> 6) & 0x3FF;
        *cr = (element >> 22) & 0x3FF;
    }
}

static uint32_t yuv_pixel(unsigned fmt, unsigned x, unsigned y, unsigned src_x, unsigned src_y)
{
    unsigned i_low = src_x / 2;
    unsigned i_high = (src_x + ajg_model_reg(AJG_REG_SRC_W) - 1) / 2;
    unsigned j_low = src_y / 2;
    unsigned j_high = (src_y + ajg_model_reg(AJG_REG_SRC_H) - 1) / 2;
    int i0, i1, jn, jf;
    unsigned cb[4], cr[4];

    /* chroma neighbours, MPEG-2 siting */
    if (x % 2 == 0) {
        i0 = i1 = (int)x / 2;
    } else {
        i0 = ((int)x - 1) / 2;
        i1 = ((int)x + 1) / 2;
    }
    if (y % 2 == 0) {
        jn = (int)y / 2;
        jf = (int)y / 2 - 1;
    } else {
        jn = ((int)y - 1) / 2;
        jf = ((int)y + 1) / 2;
    }

    chroma_sample(fmt, clamp_index(i0, i_low, i_high), clamp_index(jn, j_low, j_high), &cb[0], &cr[0]);
    chroma_sample(fmt, clamp_index(i0, i_low, i_high), clamp_index(jf, j_low, j_high), &cb[1], &cr[1]);
    chroma_sample(fmt, clamp_index(i1, i_low, i_high), clamp_index(jn, j_low, j_high), &cb[2], &cr[2]);
    chroma_sample(fmt, clamp_index(i1, i_low, i_high), clamp_index(jf, j_low, j_high), &cb[3], &cr[3]);

    return (uint32_t)ajg_model_convert((int)fmt, (int)ajg_model_reg(AJG_REG_CSC_MODE),
                                       (int)ajg_element_read(0, x, y),
                                       (int)((3 * cb[0] + cb[1] + 3 * cb[2] + cb[3] + 4) >> 3),
                                       (int)((3 * cr[0] + cr[1] + 3 * cr[2] + cr[3] + 4) >> 3));
}

/* A pixel of the crop that starts at (src_x, src_y), which sets the chroma clamp */
static uint32_t crop_pixel(unsigned x, unsigned y, unsigned src_x, unsigned src_y)
{
    unsigned fmt = format();

    if (two_plane(fmt))
        return yuv_pixel(fmt, x, y, src_x, src_y);
    return (uint32_t)ajg_model_convert((int)fmt, 0, (int)ajg_element_read(0, x, y), 512, 512);
}

uint32_t ajg_source_pixel(unsigned x, unsigned y)
{
    return crop_pixel(x, y, ajg_model_reg(AJG_REG_SRC_X), ajg_model_reg(AJG_REG_SRC_Y));
}

/* OUTPUT */
static uint32_t compute_pixel(unsigned x, unsigned y)
{
    unsigned win_x = ajg_model_reg(AJG_REG_WIN_X);
    unsigned win_y = ajg_model_reg(AJG_REG_WIN_Y);
    unsigned out_w = ajg_model_out_w();
    unsigned out_h = ajg_model_out_h();
    uint32_t color_ctrl = ajg_model_reg(AJG_REG_COLOR_CTRL);
    uint32_t ovl_ctrl = ajg_model_reg(AJG_REG_OVL_CTRL);
    uint32_t pixel;
    unsigned sx, sy, origin_x, origin_y, ox, oy;
    int dx, dy;

    if (x < win_x || x >= win_x + out_w || y < win_y || y >= win_y + out_h)
        return ajg_model_reg(AJG_REG_BG_COLOR);

    line_shift(y - win_y, &dx, &dy);
    origin_x = ajg_model_reg(AJG_REG_SRC_X) + (unsigned)dx;
    origin_y = ajg_model_reg(AJG_REG_SRC_Y) + (unsigned)dy;
    ajg_map_window(rotation(), mirrored(), ajg_model_reg(AJG_REG_SRC_W),
                   ajg_model_reg(AJG_REG_SRC_H), x - win_x, y - win_y, &sx, &sy);
    pixel = crop_pixel(origin_x + sx, origin_y + sy, origin_x, origin_y);

    /* the shift moves the base layer only */
    if (ajg_overlay_source(x - win_x, y - win_y, &ox, &oy)) {
        int fmt = (int)ajg_model_reg(AJG_REG_OVL_FMT);
        int element = (int)ajg_overlay_read(ox, oy);
        int plane_alpha = (int)((ovl_ctrl & AJG_OVL_CTRL_PLANE_ALPHA_MASK) >> AJG_OVL_CTRL_PLANE_ALPHA_SHIFT);
        int overlay = ajg_overlay_convert(fmt, (ovl_ctrl & AJG_OVL_CTRL_PREMULT) != 0, element);

        return (uint32_t)ajg_color_blend((int)color_ctrl, (int)pixel, overlay,
                                         ajg_overlay_alpha10(fmt, element) * plane_alpha);
    }

    if (color_ctrl & (AJG_COLOR_DEGAMMA_EN | AJG_COLOR_REGAMMA_EN | AJG_COLOR_LUT3D_EN))
        pixel = (uint32_t)ajg_color_pixel((int)color_ctrl, (int)pixel);
    return pixel;
}

static void build_frame(void)
{
    unsigned width = ajg_model_reg(AJG_REG_H_ACTIVE);
    unsigned height = ajg_model_reg(AJG_REG_V_ACTIVE);
    uint32_t state = 0xFFFFFFFFu;
    unsigned x, y;

    if (frame_valid)
        return;
    if ((size_t)width * height + 1 > frame_capacity) {
        free(frame);
        frame_capacity = (size_t)width * height + 1;
        frame = (uint32_t *)malloc(frame_capacity * sizeof *frame);
        if (!frame)
            abort();
    }
    frame_width = width;
    frame_height = height;

    for (y = 0; y < height; y++) {
        for (x = 0; x < width; x++) {
            uint32_t pixel = compute_pixel(x, y);

            frame[(size_t)y * width + x] = pixel;
            state = ajg_crc_pixel(state, (int)pixel);
        }
    }
    frame_crc = ~state;
    frame_valid = 1;
}

int ajg_model_pixel(int x, int y)
{
    build_frame();
    if (x >= 0 && y >= 0 && (unsigned)x < frame_width && (unsigned)y < frame_height)
        return (int)frame[(size_t)y * frame_width + (unsigned)x];
    return (int)compute_pixel((unsigned)x, (unsigned)y);
}

int ajg_model_frame_crc(void)
{
    build_frame();
    return (int)frame_crc;
}

/* CRC */
uint32_t ajg_crc_bytes(uint32_t state, const uint8_t *data, unsigned length)
{
    static uint32_t table[256];
    static int ready;
    unsigned i, k;

    if (!ready) {
        for (i = 0; i < 256; i++) {
            uint32_t c = i;

            for (k = 0; k < 8; k++)
                c = (c & 1) ? (c >> 1) ^ 0xEDB88320u : c >> 1;
            table[i] = c;
        }
        ready = 1;
    }

    for (i = 0; i < length; i++)
        state = table[(state ^ data[i]) & 0xFF] ^ (state >> 8);
    return state;
}

unsigned int ajg_crc_pixel(unsigned int state, int pixel)
{
    uint32_t word = (uint32_t)pixel & AJG_COLOR_MASK;
    uint8_t bytes[4];

    bytes[0] = (uint8_t)word;
    bytes[1] = (uint8_t)(word >> 8);
    bytes[2] = (uint8_t)(word >> 16);
    bytes[3] = (uint8_t)(word >> 24);
    return ajg_crc_bytes(state, bytes, 4);
}

/* COMMIT CHECKS */

/* Checks 11 to 15, which apply with OVL_EN set. A block built without the
   overlay reads its other overlay registers as zero, so check 11 fails
   with check 12 there. */
static int overlay_cause(unsigned out_w, unsigned out_h, unsigned prefetch, unsigned first_line)
{
    unsigned ovl_x = ajg_model_reg(AJG_REG_OVL_X);
    unsigned ovl_y = ajg_model_reg(AJG_REG_OVL_Y);
    unsigned ovl_w = ajg_model_reg(AJG_REG_OVL_W);
    unsigned ovl_h = ajg_model_reg(AJG_REG_OVL_H);
    unsigned coord_span = AJG_COORD_MASK + 1;
    unsigned fmt = ajg_model_reg(AJG_REG_OVL_FMT);
    unsigned layout = ajg_model_reg(AJG_REG_OVL_LAYOUT);
    int tiled = layout == AJG_LAYOUT_TILE32 || layout == AJG_LAYOUT_TILE32C;
    uint64_t base = reg_address(AJG_REG_OVL_BASE_LO, AJG_REG_OVL_BASE_HI);
    uint64_t header = reg_address(AJG_REG_OVL_HDR_BASE_LO, AJG_REG_OVL_HDR_BASE_HI);
    int cause = 0;

    if (ovl_w < 1 || ovl_h < 1 || ovl_x + ovl_w > out_w || ovl_y + ovl_h > out_h)
        cause |= AJG_REJECT_OVL_RECT;
    if (fmt > AJG_FMT_ARGB2101010 || layout > AJG_LAYOUT_TILE32C
        || (layout == AJG_LAYOUT_TILE32C && !compressible(fmt)) || !overlay_built)
        cause |= AJG_REJECT_OVL_FMT;
    if (base % (tiled ? 4096 : 64) || ajg_model_reg(AJG_REG_OVL_PITCH) % (tiled ? 128 : 64)
        || (layout == AJG_LAYOUT_TILE32C
            && (header % AJG_HDR_ALIGN || ajg_model_reg(AJG_REG_OVL_HDR_PITCH) % AJG_HDR_ALIGN)))
        cause |= AJG_REJECT_OVL_ALIGN;
    if (ajg_model_reg(AJG_REG_OVL_SRC_X) + ajg_model_overlay_src_w() > coord_span
        || ajg_model_reg(AJG_REG_OVL_SRC_Y) + ajg_model_overlay_src_h() > coord_span)
        cause |= AJG_REJECT_OVL_SRC;
    if (prefetch + OVERLAY_LEAD_LINES > first_line)
        cause |= AJG_REJECT_OVL_LEAD;
    return cause;
}

int ajg_model_reject_cause(int max_line)
{
    unsigned out_w = ajg_model_out_w();
    unsigned out_h = ajg_model_out_h();
    unsigned win_x = ajg_model_reg(AJG_REG_WIN_X);
    unsigned win_y = ajg_model_reg(AJG_REG_WIN_Y);
    unsigned h_total = ajg_model_reg(AJG_REG_H_TOTAL);
    unsigned h_start = ajg_model_reg(AJG_REG_H_ACTIVE_START);
    unsigned h_active = ajg_model_reg(AJG_REG_H_ACTIVE);
    unsigned v_total = ajg_model_reg(AJG_REG_V_TOTAL);
    unsigned v_start = ajg_model_reg(AJG_REG_V_ACTIVE_START);
    unsigned v_active = ajg_model_reg(AJG_REG_V_ACTIVE);
    unsigned num = ajg_model_reg(AJG_REG_CADENCE_NUM);
    unsigned den = ajg_model_reg(AJG_REG_CADENCE_DEN);
    unsigned latch = ajg_model_reg(AJG_REG_LATCH_LINE);
    unsigned prefetch = ajg_model_reg(AJG_REG_PREFETCH_LINE);
    unsigned src_x = ajg_model_reg(AJG_REG_SRC_X);
    unsigned src_y = ajg_model_reg(AJG_REG_SRC_Y);
    unsigned src_w = ajg_model_reg(AJG_REG_SRC_W);
    unsigned src_h = ajg_model_reg(AJG_REG_SRC_H);
    unsigned margin = (unsigned)shift_max();
    unsigned coord_span = AJG_COORD_MASK + 1;
    unsigned fmt = format();
    unsigned layout = ajg_model_reg(AJG_REG_LAYOUT);
    int tiled = layout == AJG_LAYOUT_TILE32 || layout == AJG_LAYOUT_TILE32C;
    uint64_t header = header_base();
    uint64_t base_align = tiled ? 4096 : 64;
    unsigned pitch_align = tiled ? 128 : 64;
    int cause = 0;

    if (out_w % 2 || out_w == 0 || out_w > (unsigned)max_line)
        cause |= AJG_REJECT_OUT_W;
    if (out_h == 0)
        cause |= AJG_REJECT_OUT_H;
    if (win_x % 2 || win_x + out_w > h_active || win_y + out_h > v_active)
        cause |= AJG_REJECT_WINDOW;
    if (latch < 1 || latch >= prefetch || prefetch >= v_start + win_y)
        cause |= AJG_REJECT_LINES;
    if (h_total % 2 || h_start % 2 || h_active % 2 || h_total < 128 || h_active < 2
        || h_start + h_active > h_total || v_active < 1 || v_start + v_active > v_total
        || num < 1 || num > den)
        cause |= AJG_REJECT_TIMING;
    if (fmt > AJG_FMT_P010 || layout > AJG_LAYOUT_TILE32C
        || (layout == AJG_LAYOUT_TILE32C && !compressible(fmt)))
        cause |= AJG_REJECT_CODES;
    if (plane_start(0) % base_align || (two_plane(fmt) && plane_start(1) % base_align)
        || ajg_model_reg(AJG_REG_PITCH) % pitch_align
        || (layout == AJG_LAYOUT_TILE32C
            && (header % AJG_HDR_ALIGN || ajg_model_reg(AJG_REG_HDR_PITCH) % AJG_HDR_ALIGN)))
        cause |= AJG_REJECT_ALIGN;
    if (reg_field(AJG_REG_CTRL, AJG_CTRL_LOCK_MODE_MASK, AJG_CTRL_LOCK_MODE_SHIFT)
        == AJG_LOCK_MODE_RESERVED)
        cause |= AJG_REJECT_LOCK;
    if (out_h > AJG_MAX_OUT_H)
        cause |= AJG_REJECT_OUT_H_MAX;
    if (shift_enabled() && (src_x < margin || src_y < margin || src_x + src_w + margin > coord_span
                            || src_y + src_h + margin > coord_span))
        cause |= AJG_REJECT_SHIFT_MAX;
    if (shift_enabled() && prefetch + AJG_SHIFT_LEAD_LINES > v_start + win_y)
        cause |= AJG_REJECT_SHIFT_LEAD;
    if (ajg_model_reg(AJG_REG_OVL_CTRL) & AJG_OVL_CTRL_EN)
        cause |= overlay_cause(out_w, out_h, prefetch, v_start + win_y);
    return cause;
}
