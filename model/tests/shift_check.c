#include <stdio.h>
#include <string.h>

#include "../ajg_model.h"
#include "../../sw/ajg_regs.h"

#define SIDE        128  /* largest active area side */
#define ROUNDS      2    /* random frames per format, layout and orientation */
#define SWEEP_BANDS 8

struct config {
    unsigned fmt, tiled, rot, csc;
    unsigned src_x, src_y, src_w, src_h;
    unsigned win_x, win_y, active_w, active_h;
    unsigned out_h;
    int max;
    uint32_t bg;
};

static int failures;
static unsigned long frames, compared_lines;
static uint32_t random_state = 0x2545F491u;

static uint32_t shifted_frame[SIDE * SIDE];
static uint32_t reference_frame[SIDE * SIDE];
static uint32_t plain_frame[SIDE * SIDE];

static void expect(int condition, const char *what)
{
    if (!condition) {
        printf("shift_check: FAIL %s\n", what);
        failures++;
    }
}

static unsigned random_below(unsigned limit)
{
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state % limit;
}

static int random_between(int low, int high)
{
    return low + (int)random_below((unsigned)(high - low + 1));
}

static int is_two_plane(unsigned fmt)
{
    return fmt == AJG_FMT_NV12 || fmt == AJG_FMT_P010;
}

/* EXPECTED LATCHED VALUES */
static int expected_component(int raw, int enabled, int max, int two_plane)
{
    int magnitude = raw < 0 ? -raw : raw;

    if (!enabled)
        return 0;
    if (magnitude > max)
        magnitude = max;
    if (two_plane)
        magnitude &= ~1;
    return raw < 0 ? -magnitude : magnitude;
}

static uint32_t pack(int dx, int dy)
{
    return ((uint32_t)(dy & 0xFFFF) << 16) | (uint32_t)(dx & 0xFFFF);
}

static int even_toward_zero(int value)
{
    return value < 0 ? -(-value & ~1) : value & ~1;
}

/* BANDS FROM THE ORIENTATION TABLE */
static unsigned band_coordinate(const struct config *c, unsigned v)
{
    int mirror = (c->rot & AJG_ROT_MIRROR) != 0;

    switch (c->rot & AJG_ROT_ANGLE_MASK) {
    case AJG_ROT_0:
        return c->src_y + v;
    case AJG_ROT_180:
        return c->src_y + c->src_h - 1 - v;
    case AJG_ROT_90:
        return c->src_x + (mirror ? c->src_w - 1 - v : v);
    default:
        return c->src_x + (mirror ? v : c->src_w - 1 - v);
    }
}

static unsigned band_of(const struct config *c, unsigned v)
{
    unsigned first = band_coordinate(c, 0) / 16;
    unsigned here = band_coordinate(c, v) / 16;

    return here > first ? here - first : first - here;
}

/* REGISTERS AND FRAMES */
static void set_registers(const struct config *c, int src_x, int src_y, uint32_t shift_ctrl)
{
    ajg_model_set(AJG_REG_SRC0_BASE_HI, 0x40);
    ajg_model_set(AJG_REG_PLANE1_OFFSET, 0x100000);
    ajg_model_set(AJG_REG_PITCH, 1024);
    ajg_model_set(AJG_REG_FMT, (int)c->fmt);
    ajg_model_set(AJG_REG_LAYOUT, c->tiled ? AJG_LAYOUT_TILE32 : AJG_LAYOUT_LINEAR);
    ajg_model_set(AJG_REG_ROT, (int)c->rot);
    ajg_model_set(AJG_REG_CSC_MODE, (int)c->csc);
    ajg_model_set(AJG_REG_SRC_X, src_x);
    ajg_model_set(AJG_REG_SRC_Y, src_y);
    ajg_model_set(AJG_REG_SRC_W, (int)c->src_w);
    ajg_model_set(AJG_REG_SRC_H, (int)c->src_h);
    ajg_model_set(AJG_REG_WIN_X, (int)c->win_x);
    ajg_model_set(AJG_REG_WIN_Y, (int)c->win_y);
    ajg_model_set(AJG_REG_H_ACTIVE, (int)c->active_w);
    ajg_model_set(AJG_REG_V_ACTIVE, (int)c->active_h);
    ajg_model_set(AJG_REG_BG_COLOR, (int)c->bg);
    ajg_model_set(AJG_REG_SHIFT_CTRL, (int)shift_ctrl);
}

static uint32_t shift_on(const struct config *c)
{
    return AJG_SHIFT_CTRL_EN | ((uint32_t)c->max << AJG_SHIFT_CTRL_MAX_SHIFT);
}

static uint32_t capture(const struct config *c, uint32_t *pixels)
{
    unsigned x, y;

    for (y = 0; y < c->active_h; y++)
        for (x = 0; x < c->active_w; x++)
            pixels[y * SIDE + x] = (uint32_t)ajg_model_pixel((int)x, (int)y);
    frames++;
    return (uint32_t)ajg_model_frame_crc();
}

static int same_line(const struct config *c, const uint32_t *a, const uint32_t *b, unsigned y)
{
    return memcmp(&a[y * SIDE], &b[y * SIDE], c->active_w * sizeof *a) == 0;
}

static int same_frame(const struct config *c, const uint32_t *a, const uint32_t *b)
{
    unsigned y;

    for (y = 0; y < c->active_h; y++)
        if (!same_line(c, a, b, y))
            return 0;
    return 1;
}

/* The unshifted frame with the crop origin moved by (dx, dy). SHIFT_MAX stays,
   so a model that ignored SHIFT_EN would shift it again. */
static uint32_t moved_crop(const struct config *c, int dx, int dy, uint32_t *pixels)
{
    set_registers(c, (int)c->src_x + dx, (int)c->src_y + dy, shift_on(c) & ~AJG_SHIFT_CTRL_EN);
    return capture(c, pixels);
}

static uint32_t constant_shift(const struct config *c, uint32_t raw, uint32_t *pixels)
{
    unsigned band;

    set_registers(c, (int)c->src_x, (int)c->src_y, shift_on(c));
    ajg_model_shift_clear();
    for (band = 0; band <= band_of(c, c->out_h - 1); band++)
        ajg_model_shift_band((int)band, (int)raw);
    return capture(c, pixels);
}

static void describe(const struct config *c, char *text, size_t size, const char *what)
{
    snprintf(text, size, "FMT %u %s ROT %u MIRROR %u crop %ux%u at (%u, %u) SHIFT_MAX %d: %s",
             c->fmt, c->tiled ? "TILE32" : "LINEAR", (c->rot & AJG_ROT_ANGLE_MASK) * 90,
             (c->rot & AJG_ROT_MIRROR) ? 1 : 0, c->src_w, c->src_h, c->src_x, c->src_y, c->max,
             what);
}

/* RANDOM CONFIGURATION */
static void draw_config(struct config *c, unsigned fmt, int tiled, unsigned rot, int seed)
{
    int transposed = (rot & AJG_ROT_ANGLE_MASK) == AJG_ROT_90
                  || (rot & AJG_ROT_ANGLE_MASK) == AJG_ROT_270;
    unsigned out_w;

    memset(c, 0, sizeof *c);
    c->fmt = fmt;
    c->tiled = (unsigned)tiled;
    c->rot = rot;
    c->csc = random_below(4);
    c->max = random_between(1, 12);
    c->src_w = (unsigned)random_between(4, transposed ? 56 : 40);
    c->src_h = (unsigned)random_between(4, transposed ? 40 : 56);
    if (transposed)
        c->src_h &= ~1u;
    else
        c->src_w &= ~1u;
    c->src_x = (unsigned)(c->max + random_between(0, 40));
    c->src_y = (unsigned)(c->max + random_between(0, 40));
    out_w = transposed ? c->src_h : c->src_w;
    c->out_h = transposed ? c->src_w : c->src_h;
    c->win_x = 2 * random_below(4);
    c->win_y = random_below(6);
    c->active_w = c->win_x + out_w + 2 * random_below(3);
    c->active_h = c->win_y + c->out_h + random_below(4);
    c->bg = random_below(AJG_COLOR_MASK);

    ajg_model_reset();
    ajg_mem_clear();
    set_registers(c, (int)c->src_x, (int)c->src_y, shift_on(c));
    ajg_model_fill_image(seed);
}

static int draw_shift(const struct config *c)
{
    int value = random_between(-c->max, c->max);

    return is_two_plane(c->fmt) ? even_toward_zero(value) : value;
}

/* CONSTANT SHIFT, CLAMP AND ROUNDING */
static void check_constant(const struct config *c)
{
    static const int raw_values[] = {-32768, 32767, -13, 13, -3, 3, -1, 1};
    int dx = draw_shift(c), dy = draw_shift(c);
    int raw_dx, raw_dy, want_dx, want_dy;
    int two_plane = is_two_plane(c->fmt);
    uint32_t shifted, reference, plain;
    char what[200], detail[80];
    unsigned band;

    /* SHIFT_EN clear ignores every latched word */
    ajg_model_shift_clear();
    plain = moved_crop(c, 0, 0, plain_frame);
    for (band = 0; band < SWEEP_BANDS; band++)
        ajg_model_shift_band((int)band, (int)random_below(0xFFFFFFFFu));
    describe(c, what, sizeof what, "SHIFT_EN clear ignores the latched shifts");
    expect(moved_crop(c, 0, 0, reference_frame) == plain
           && same_frame(c, plain_frame, reference_frame), what);

    /* SHIFT_EN set with a zero shift */
    describe(c, what, sizeof what, "a zero shift keeps the frame");
    expect(constant_shift(c, 0, shifted_frame) == plain
           && same_frame(c, plain_frame, shifted_frame), what);

    /* a valid constant shift moves the crop */
    shifted = constant_shift(c, pack(dx, dy), shifted_frame);
    reference = moved_crop(c, dx, dy, reference_frame);
    snprintf(detail, sizeof detail, "constant shift (%d, %d) equals the moved crop", dx, dy);
    describe(c, what, sizeof what, detail);
    expect(shifted == reference && same_frame(c, shifted_frame, reference_frame), what);
    if (dx || dy) {
        describe(c, what, sizeof what, "a nonzero shift changes the frame");
        expect(shifted != plain && !same_frame(c, shifted_frame, plain_frame), what);
    }

    /* a raw word past SHIFT_MAX or odd on two-plane formats */
    raw_dx = raw_values[random_below(8)];
    raw_dy = raw_values[random_below(8)];
    want_dx = expected_component(raw_dx, 1, c->max, two_plane);
    want_dy = expected_component(raw_dy, 1, c->max, two_plane);
    shifted = constant_shift(c, pack(raw_dx, raw_dy), shifted_frame);
    reference = moved_crop(c, want_dx, want_dy, reference_frame);
    snprintf(detail, sizeof detail, "raw shift (%d, %d) latches (%d, %d)", raw_dx, raw_dy, want_dx,
             want_dy);
    describe(c, what, sizeof what, detail);
    expect(shifted == reference && same_frame(c, shifted_frame, reference_frame), what);
}

/* PER-BAND SHIFT LIST */
static void check_band_list(const struct config *c)
{
    int dx[SWEEP_BANDS], dy[SWEEP_BANDS];
    unsigned bands = band_of(c, c->out_h - 1) + 1;
    unsigned given = bands;
    unsigned band, v, y;
    char what[200], detail[80];

    if (bands > 1 && random_below(4) == 0)
        given = bands - 1;

    set_registers(c, (int)c->src_x, (int)c->src_y, shift_on(c));
    ajg_model_shift_clear();
    for (band = 0; band < bands; band++) {
        dx[band] = band < given ? draw_shift(c) : 0;
        dy[band] = band < given ? draw_shift(c) : 0;
        if (band < given)
            ajg_model_shift_band((int)band, (int)pack(dx[band], dy[band]));
    }
    capture(c, shifted_frame);

    for (band = 0; band < bands; band++) {
        int good = 1;

        moved_crop(c, dx[band], dy[band], reference_frame);
        for (v = 0; v < c->out_h; v++) {
            if (band_of(c, v) != band)
                continue;
            good &= same_line(c, shifted_frame, reference_frame, c->win_y + v);
            compared_lines++;
        }
        snprintf(detail, sizeof detail, "band %u of %u%s, shift (%d, %d), equals the moved crop",
                 band, bands, band < given ? "" : " (never given)", dx[band], dy[band]);
        describe(c, what, sizeof what, detail);
        expect(good, what);
    }

    for (y = 0; y < c->active_h; y++) {
        if (y >= c->win_y && y < c->win_y + c->out_h)
            continue;
        describe(c, what, sizeof what, "lines outside the window are unchanged");
        expect(same_line(c, shifted_frame, plain_frame, y), what);
    }
}

static void check_frames(void)
{
    unsigned fmt, rot, round;
    int tiled;

    for (fmt = AJG_FMT_RGB565; fmt <= AJG_FMT_P010; fmt++) {
        for (tiled = 0; tiled < 2; tiled++) {
            for (rot = 0; rot < 8; rot++) {
                for (round = 0; round < ROUNDS; round++) {
                    struct config c;
                    unsigned angle = rot & 3;
                    unsigned mirror = rot >= 4 ? AJG_ROT_MIRROR : 0;

                    draw_config(&c, fmt, tiled, angle | mirror, (int)(fmt * 100 + rot * 10 + round));
                    check_constant(&c);
                    check_band_list(&c);
                }
            }
        }
    }
}

/* LATCHED WORD */
static void check_latched_table(void)
{
    static const struct {
        unsigned fmt;
        int enabled, max;
        int dx, dy, want_dx, want_dy;
    } cases[] = {
        {AJG_FMT_ARGB8888, 1, 64, 3, -5, 3, -5},
        {AJG_FMT_ARGB8888, 1, 64, 65, -65, 64, -64},
        {AJG_FMT_ARGB8888, 1, 64, -32768, 32767, -64, 64},
        {AJG_FMT_RGB565, 1, 7, 8, -8, 7, -7},
        {AJG_FMT_ARGB2101010, 1, 0, 5, -5, 0, 0},
        {AJG_FMT_ARGB8888, 1, 8191, -32768, 32767, -8191, 8191},
        {AJG_FMT_NV12, 1, 64, 3, -5, 2, -4},
        {AJG_FMT_NV12, 1, 64, 1, -1, 0, 0},
        {AJG_FMT_NV12, 1, 64, -2, 7, -2, 6},
        {AJG_FMT_P010, 1, 7, 9, -9, 6, -6},
        {AJG_FMT_P010, 1, 7, -32768, 32767, -6, 6},
        {AJG_FMT_P010, 1, 8191, -32768, 32767, -8190, 8190},
        {AJG_FMT_NV12, 1, 1, 1, -32768, 0, 0},
        {AJG_FMT_ARGB8888, 0, 64, 3, -5, 0, 0},
        {AJG_FMT_NV12, 0, 8191, -32768, 32767, 0, 0},
    };
    char what[120];
    unsigned k;

    for (k = 0; k < sizeof cases / sizeof cases[0]; k++) {
        ajg_model_reset();
        ajg_model_set(AJG_REG_FMT, (int)cases[k].fmt);
        ajg_model_set(AJG_REG_SHIFT_CTRL, (cases[k].enabled ? 1 : 0) | cases[k].max << 16);
        snprintf(what, sizeof what, "FMT %u SHIFT_EN %d SHIFT_MAX %d: (%d, %d) latches (%d, %d)",
                 cases[k].fmt, cases[k].enabled, cases[k].max, cases[k].dx, cases[k].dy,
                 cases[k].want_dx, cases[k].want_dy);
        expect((uint32_t)ajg_model_shift_latched((int)pack(cases[k].dx, cases[k].dy))
               == pack(cases[k].want_dx, cases[k].want_dy), what);
    }

    ajg_model_set(AJG_REG_SHIFT_CTRL, -1);
    expect(ajg_model_reg(AJG_REG_SHIFT_CTRL) == 0x1FFF0001u, "SHIFT_CTRL keeps bits 0 and 28:16");
}

static void check_latched_sweep(void)
{
    static const int values[] = {
        -32768, -32767, -8192, -8191, -8190, -65, -64, -63, -3, -2, -1, 0,
        1, 2, 3, 63, 64, 65, 8190, 8191, 8192, 32766, 32767,
    };
    static const int maxima[] = {0, 1, 2, 5, 64, 4095, 8190, 8191};
    unsigned count = sizeof values / sizeof values[0];
    unsigned fmt, m, i, j, wrong = 0, tried = 0;
    int enabled;
    char what[120];

    for (fmt = AJG_FMT_RGB565; fmt <= AJG_FMT_P010; fmt++) {
        for (enabled = 0; enabled < 2; enabled++) {
            for (m = 0; m < sizeof maxima / sizeof maxima[0]; m++) {
                ajg_model_reset();
                ajg_model_set(AJG_REG_FMT, (int)fmt);
                ajg_model_set(AJG_REG_SHIFT_CTRL, enabled | maxima[m] << 16);
                for (i = 0; i < count; i++) {
                    for (j = 0; j < count; j++) {
                        int two_plane = is_two_plane(fmt);
                        uint32_t want = pack(expected_component(values[i], enabled, maxima[m], two_plane),
                                             expected_component(values[j], enabled, maxima[m], two_plane));

                        wrong += (uint32_t)ajg_model_shift_latched((int)pack(values[i], values[j])) != want;
                        tried++;
                    }
                }
            }
        }
    }
    snprintf(what, sizeof what, "%u of %u latched words differ from the clamp and rounding rule",
             wrong, tried);
    expect(wrong == 0, what);
}

/* API */
static void check_api(void)
{
    struct config c;
    uint32_t plain, crc;

    draw_config(&c, AJG_FMT_ARGB8888, 0, AJG_ROT_90, 5);
    ajg_model_shift_clear();
    plain = moved_crop(&c, 0, 0, plain_frame);

    set_registers(&c, (int)c.src_x, (int)c.src_y, shift_on(&c));
    ajg_model_shift_band(-1, (int)pack(2, 2));
    ajg_model_shift_band(100000, (int)pack(2, 2));
    expect(capture(&c, shifted_frame) == plain, "bands out of range are ignored");

    ajg_model_shift_band(0, (int)pack(1, 0));
    expect(capture(&c, shifted_frame) != plain, "a latched shift drops the cached frame");
    ajg_model_shift_clear();
    expect(capture(&c, shifted_frame) == plain, "clearing the shifts drops the cached frame");

    constant_shift(&c, pack(1, 0), shifted_frame);
    ajg_model_set(AJG_REG_SHIFT, (int)pack(3, 3));
    crc = capture(&c, shifted_frame);
    ajg_model_reset();
    set_registers(&c, (int)c.src_x, (int)c.src_y, shift_on(&c));
    expect(capture(&c, reference_frame) == plain, "reset clears the latched shifts");
    expect(crc == moved_crop(&c, 1, 0, reference_frame), "the SHIFT register does not move the frame");
}

/* TEST IMAGE AROUND THE CROP */
static void check_fill(void)
{
    static const struct {
        unsigned fmt, plane;
        int tiled;
    } cases[3] = {
        {AJG_FMT_ARGB8888, 0, 0},
        {AJG_FMT_ARGB8888, 0, 1},
        {AJG_FMT_P010, 1, 0},
    };
    unsigned k, x, y, scale, empty;
    char what[120];

    for (k = 0; k < 3; k++) {
        struct config c;
        int margin;

        draw_config(&c, cases[k].fmt, cases[k].tiled, AJG_ROT_0, 9);
        margin = c.max;
        scale = cases[k].plane ? 2 : 1;
        empty = 0;
        for (y = (c.src_y - (unsigned)margin) / scale; y <= (c.src_y + c.src_h - 1 + (unsigned)margin) / scale; y++)
            for (x = (c.src_x - (unsigned)margin) / scale; x <= (c.src_x + c.src_w - 1 + (unsigned)margin) / scale; x++)
                empty += ajg_element_read(cases[k].plane, x, y) == 0xA5A5A5A5u;
        snprintf(what, sizeof what, "FMT %u %s plane %u: test image covers SHIFT_MAX around the crop",
                 cases[k].fmt, cases[k].tiled ? "TILE32" : "LINEAR", cases[k].plane);
        expect(empty == 0, what);
    }
}

/* COMMIT CHECKS */
static void commit_settings(unsigned src_x, unsigned src_y, unsigned src_w, unsigned src_h,
                            uint32_t shift_ctrl, unsigned prefetch)
{
    ajg_model_reset();
    ajg_model_set(AJG_REG_PITCH, 16384);
    ajg_model_set(AJG_REG_FMT, AJG_FMT_ARGB8888);
    ajg_model_set(AJG_REG_SRC_X, (int)src_x);
    ajg_model_set(AJG_REG_SRC_Y, (int)src_y);
    ajg_model_set(AJG_REG_SRC_W, (int)src_w);
    ajg_model_set(AJG_REG_SRC_H, (int)src_h);
    ajg_model_set(AJG_REG_H_TOTAL, 2200);
    ajg_model_set(AJG_REG_H_ACTIVE_START, 32);
    ajg_model_set(AJG_REG_H_ACTIVE, 2160);
    ajg_model_set(AJG_REG_V_TOTAL, 4200);
    ajg_model_set(AJG_REG_V_ACTIVE_START, 60);
    ajg_model_set(AJG_REG_V_ACTIVE, 4100);
    ajg_model_set(AJG_REG_WIN_Y, 4);
    ajg_model_set(AJG_REG_CADENCE_NUM, 1);
    ajg_model_set(AJG_REG_CADENCE_DEN, 1);
    ajg_model_set(AJG_REG_LATCH_LINE, 1);
    ajg_model_set(AJG_REG_PREFETCH_LINE, (int)prefetch);
    ajg_model_set(AJG_REG_SHIFT_CTRL, (int)shift_ctrl);
}

static void check_commit(void)
{
    uint32_t on = AJG_SHIFT_CTRL_EN | 64u << AJG_SHIFT_CTRL_MAX_SHIFT;
    uint32_t off = 64u << AJG_SHIFT_CTRL_MAX_SHIFT;

    commit_settings(64, 64, 2160, 100, on, 32);
    expect(ajg_model_reject_cause(2160) == 0, "SHIFT_MAX at the crop origin, prefetch 32 lines ahead");
    commit_settings(63, 64, 2160, 100, on, 32);
    expect(ajg_model_reject_cause(2160) == AJG_REJECT_SHIFT_MAX, "SRC_X one below SHIFT_MAX");
    commit_settings(64, 63, 2160, 100, on, 32);
    expect(ajg_model_reject_cause(2160) == AJG_REJECT_SHIFT_MAX, "SRC_Y one below SHIFT_MAX");
    commit_settings(63, 63, 2160, 100, off, 33);
    expect(ajg_model_reject_cause(2160) == 0, "SHIFT_EN clear skips bits 9 and 10");

    commit_settings(5968, 64, 2160, 100, on, 32);
    expect(ajg_model_reject_cause(2160) == 0, "SRC_X + SRC_W + SHIFT_MAX at 8,192");
    commit_settings(5969, 64, 2160, 100, on, 32);
    expect(ajg_model_reject_cause(2160) == AJG_REJECT_SHIFT_MAX, "SRC_X + SRC_W + SHIFT_MAX at 8,193");
    commit_settings(64, 8028, 2160, 100, on, 32);
    expect(ajg_model_reject_cause(2160) == 0, "SRC_Y + SRC_H + SHIFT_MAX at 8,192");
    commit_settings(64, 8029, 2160, 100, on, 32);
    expect(ajg_model_reject_cause(2160) == AJG_REJECT_SHIFT_MAX, "SRC_Y + SRC_H + SHIFT_MAX at 8,193");

    commit_settings(64, 64, 2160, 100, on, 33);
    expect(ajg_model_reject_cause(2160) == AJG_REJECT_SHIFT_LEAD, "prefetch 31 lines ahead");
    commit_settings(63, 64, 2160, 100, on, 33);
    expect(ajg_model_reject_cause(2160) == (AJG_REJECT_SHIFT_MAX | AJG_REJECT_SHIFT_LEAD),
           "bits 9 and 10 together");

    commit_settings(0, 0, 2160, AJG_MAX_OUT_H, 0, 32);
    expect(ajg_model_reject_cause(2160) == 0, "OUT_H at 4,080");
    commit_settings(0, 0, 2160, AJG_MAX_OUT_H + 1, 0, 32);
    expect(ajg_model_reject_cause(2160) == AJG_REJECT_OUT_H_MAX, "OUT_H at 4,081");
}

int main(void)
{
    check_latched_table();
    check_latched_sweep();
    check_commit();
    check_fill();
    check_api();
    check_frames();

    printf("shift_check: %lu frames, %lu band lines compared\n", frames, compared_lines);
    printf("shift_check: %s, %d failures\n", failures ? "FAIL" : "PASS", failures);
    return failures ? 1 : 0;
}
