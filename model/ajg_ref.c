#include <errno.h>
#include <getopt.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "ajg_model.h"
#include "ajg_tables.h"
#include "../sw/ajg_regs.h"

#define MAX_LINE       2160
#define SRC0_BASE      0x0100000000ull
#define SRC1_BASE      0x0200000000ull
#define OVL_BASE       0x0300000000ull
#define HDR0_BASE      0x0400000000ull
#define HDR1_BASE      0x0500000000ull
#define OVL_HDR_BASE   0x0600000000ull
#define H_ACTIVE_START 32
#define V_ACTIVE_START 24
#define LATCH_LINE     2
#define PREFETCH_LINE  8
#define SHIFT_LIMIT    32767

struct settings {
    unsigned fmt, layout, rot, mirror, csc, buffer;
    unsigned src_w, src_h, src_x, src_y;
    int origin_given;
    unsigned win_x, win_y;
    unsigned active_w, active_h;
    int active_given;
    uint32_t bg;
    int degamma, regamma;
    const char *cube_file;
    int seed;
    int print_crc;
    const char *rotated_file;
    const char *source_file;
    int shifted;
    int constant_shift;
    int shift_max_given;
    unsigned shift_max;
    unsigned shift_count;
    int (*shifts)[2];  /* dx, dy of each band from band 0 */
    int overlay;
    unsigned ovl_fmt, ovl_layout;
    unsigned ovl_src_x, ovl_src_y;
    unsigned ovl_x, ovl_y, ovl_w, ovl_h;
    unsigned plane_alpha;
    int premult;
    const char *overlay_file;
    const char *overlay_source_file;
    int pattern;            /* -1 for the coordinate hash */
    int print_beats;
};

static const char usage_text[] =
    "usage: ajg_ref [options]\n"
    "\n"
    "Builds the register settings below, writes the generated test image to the\n"
    "model's memory and reports the expected frame.\n"
    "\n"
    "  --fmt F              rgb565, argb8888, argb2101010, nv12 or p010 (argb8888)\n"
    "  --layout L           linear, tile32 or tile32c (linear)\n"
    "  --rot R              0, 90, 180 or 270 degrees clockwise (0)\n"
    "  --mirror             flip the crop horizontally before turning it\n"
    "  --src WxH            crop size in source pixels (required)\n"
    "  --crop-origin X,Y    crop origin in the source surface (0,0)\n"
    "  --window X,Y         window origin in the active area (0,0)\n"
    "  --active WxH         active area (window origin plus OUT_W x OUT_H)\n"
    "  --csc N              CSC_MODE 0 to 3 (0)\n"
    "  --bg RGB             BG_COLOR, 30 bits with R in 29:20 (0)\n"
    "  --seed N             test image seed (1)\n"
    "  --buf N              BUF_SEL 0 or 1 (0)\n"
    "  --degamma CURVE      load srgb, gamma24 or identity into set A and enable it\n"
    "  --regamma CURVE      the same for regamma\n"
    "  --lut3d FILE         load a 17-node .cube table into set A and enable it\n"
    "  --shift DX,DY        set SHIFT_EN and latch this SHIFT in every band\n"
    "  --shift-list FILE    set SHIFT_EN and latch one \"dx dy\" line of FILE in\n"
    "                       each band from band 0, and zero in bands past its end\n"
    "  --shift-max M        SHIFT_MAX (the largest magnitude given, up to 8191)\n"
    "  --ovl-rect X,Y,W,H   enable the overlay on this rectangle of the window\n"
    "  --ovl-fmt F          overlay format rgb565, argb8888 or argb2101010 (argb8888)\n"
    "  --ovl-layout L       overlay layout linear, tile32 or tile32c (linear)\n"
    "  --ovl-src X,Y        overlay source origin (0,0)\n"
    "  --ovl-alpha N        PLANE_ALPHA 0 to 255 (255)\n"
    "  --premult            premultiplied blend, and a premultiplied overlay image\n"
    "  --pattern N          fill both layers with test pattern N: 0 random, 1\n"
    "                       gradients, 2 solid blocks, 3 every coded length,\n"
    "                       4 a mix (argb8888 and argb2101010 only)\n"
    "  --crc                print the expected FRAME_CRC as 8 hex digits\n"
    "  --beats              print the beats of the frame's TILE32C layers: total,\n"
    "                       header, and the same blocks read as TILE32\n"
    "  --dump-source FILE   write the crop as raw elements in the source format\n"
    "  --dump-rotated FILE  write the turned crop before conversion, OUT_W x OUT_H\n"
    "                       elements in the source format\n"
    "  --dump-overlay-source FILE\n"
    "                       write the overlay's source rectangle as raw elements\n"
    "  --dump-overlay FILE  write the overlay element of every window pixel inside\n"
    "                       the rectangle, in output order (OVL_W x OVL_H)\n"
    "  --help               show this text\n"
    "\n"
    "For NV12 and P010 the dumps hold the luma plane followed by the interleaved\n"
    "chroma plane (ffmpeg's nv12 and p010le), and the crop origin and size must\n"
    "be even. The surface is exactly as large as the crop and its origin need,\n"
    "plus SHIFT_MAX on every side with a shift. A shift moves the default crop\n"
    "origin to SHIFT_MAX in both axes and takes no dump. The overlay image hashes\n"
    "the same seed with its own layer tag, and its surface is exactly as large\n"
    "as its source rectangle and origin need.\n";

static void fail(const char *message, const char *value)
{
    fprintf(stderr, "ajg_ref: %s%s%s\n", message, value ? ": " : "", value ? value : "");
    exit(2);
}

/* OPTION PARSING */
static unsigned parse_number(const char *text, unsigned limit)
{
    char *end;
    unsigned long value = strtoul(text, &end, 0);

    if (*text == '\0' || *end != '\0' || value > limit)
        fail("bad number", text);
    return (unsigned)value;
}

static void parse_pair(const char *text, char separator, unsigned *first, unsigned *second)
{
    char *end;
    unsigned long a = strtoul(text, &end, 10);
    unsigned long b;

    if (end == text || *end != separator)
        fail("bad pair", text);
    text = end + 1;
    b = strtoul(text, &end, 10);
    if (end == text || *end != '\0' || a > AJG_COORD_MASK || b > AJG_COORD_MASK)
        fail("bad pair", text);
    *first = (unsigned)a;
    *second = (unsigned)b;
}

static void parse_rect(const char *text, struct settings *s)
{
    unsigned long values[4];
    const char *next = text;
    char *end;
    int i;

    for (i = 0; i < 4; i++) {
        values[i] = strtoul(next, &end, 10);
        if (end == next || *end != (i < 3 ? ',' : '\0') || values[i] > AJG_COORD_MASK)
            fail("bad rectangle", text);
        next = end + 1;
    }
    s->ovl_x = (unsigned)values[0];
    s->ovl_y = (unsigned)values[1];
    s->ovl_w = (unsigned)values[2];
    s->ovl_h = (unsigned)values[3];
    s->overlay = 1;
}

static int parse_signed(const char *text, char **end)
{
    long value;

    errno = 0;
    value = strtol(text, end, 10);
    if (*end == text || errno || value < -SHIFT_LIMIT - 1 || value > SHIFT_LIMIT)
        fail("bad shift", text);
    return (int)value;
}

static void add_shift(struct settings *s, int dx, int dy)
{
    int (*grown)[2] = realloc(s->shifts, (s->shift_count + 1) * sizeof *s->shifts);

    if (!grown)
        fail("out of memory", NULL);
    s->shifts = grown;
    s->shifts[s->shift_count][0] = dx;
    s->shifts[s->shift_count][1] = dy;
    s->shift_count++;
}

static void parse_shift(const char *text, struct settings *s)
{
    char *end;
    int dx = parse_signed(text, &end);
    int dy;

    if (*end != ',')
        fail("bad shift", text);
    dy = parse_signed(end + 1, &end);
    if (*end != '\0')
        fail("bad shift", text);
    add_shift(s, dx, dy);
}

static void read_shift_list(const char *path, struct settings *s)
{
    FILE *file = fopen(path, "r");
    char line[256];

    if (!file)
        fail("cannot open", path);
    while (fgets(line, sizeof line, file)) {
        char *end;
        int dx, dy;

        line[strcspn(line, "\r\n")] = '\0';
        dx = parse_signed(line, &end);
        dy = parse_signed(end, &end);
        while (*end == ' ' || *end == '\t')
            end++;
        if (*end != '\0')
            fail("bad shift line", line);
        add_shift(s, dx, dy);
    }
    if (ferror(file) || s->shift_count == 0)
        fail("no shifts in", path);
    fclose(file);
}

static unsigned magnitude(int value)
{
    return value < 0 ? (unsigned)-value : (unsigned)value;
}

static unsigned parse_choice(const char *text, const char *const *names, unsigned count)
{
    unsigned i;

    for (i = 0; i < count; i++)
        if (strcmp(text, names[i]) == 0)
            return i;
    fail("unknown value", text);
    return 0;
}

static int parse_curve(const char *text)
{
    int curve = ajg_curve_by_name(text);

    if (curve < 0)
        fail("unknown curve", text);
    return curve;
}

static void parse_options(int argc, char **argv, struct settings *s)
{
    static const char *const formats[] = {"rgb565", "argb8888", "argb2101010", "nv12", "p010"};
    static const char *const layouts[] = {"linear", "tile32", "tile32c"};
    static const char *const rotations[] = {"0", "90", "180", "270"};
    static const struct option options[] = {
        {"fmt", required_argument, NULL, 'f'},
        {"layout", required_argument, NULL, 'l'},
        {"rot", required_argument, NULL, 'r'},
        {"mirror", no_argument, NULL, 'm'},
        {"src", required_argument, NULL, 's'},
        {"crop-origin", required_argument, NULL, 'o'},
        {"window", required_argument, NULL, 'w'},
        {"active", required_argument, NULL, 'a'},
        {"csc", required_argument, NULL, 'c'},
        {"bg", required_argument, NULL, 'b'},
        {"seed", required_argument, NULL, 'e'},
        {"buf", required_argument, NULL, 'u'},
        {"degamma", required_argument, NULL, 'd'},
        {"regamma", required_argument, NULL, 'g'},
        {"lut3d", required_argument, NULL, 'L'},
        {"shift", required_argument, NULL, 'x'},
        {"shift-list", required_argument, NULL, 'X'},
        {"shift-max", required_argument, NULL, 'M'},
        {"ovl-rect", required_argument, NULL, 'q'},
        {"ovl-fmt", required_argument, NULL, 'F'},
        {"ovl-layout", required_argument, NULL, 'Y'},
        {"ovl-src", required_argument, NULL, 'O'},
        {"ovl-alpha", required_argument, NULL, 'A'},
        {"premult", no_argument, NULL, 'P'},
        {"dump-overlay", required_argument, NULL, 'V'},
        {"dump-overlay-source", required_argument, NULL, 'W'},
        {"crc", no_argument, NULL, 'C'},
        {"pattern", required_argument, NULL, 'T'},
        {"beats", no_argument, NULL, 'B'},
        {"dump-source", required_argument, NULL, 'S'},
        {"dump-rotated", required_argument, NULL, 'R'},
        {"help", no_argument, NULL, 'h'},
        {NULL, 0, NULL, 0},
    };
    const char *shift_file = NULL;
    unsigned band;
    int option;

    memset(s, 0, sizeof *s);
    s->fmt = AJG_FMT_ARGB8888;
    s->seed = 1;
    s->degamma = -1;
    s->regamma = -1;
    s->ovl_fmt = AJG_FMT_ARGB8888;
    s->plane_alpha = 255;
    s->pattern = -1;

    while ((option = getopt_long(argc, argv, "", options, NULL)) != -1) {
        switch (option) {
        case 'f': s->fmt = parse_choice(optarg, formats, 5); break;
        case 'l': s->layout = parse_choice(optarg, layouts, 3); break;
        case 'r': s->rot = parse_choice(optarg, rotations, 4); break;
        case 'm': s->mirror = 1; break;
        case 's': parse_pair(optarg, 'x', &s->src_w, &s->src_h); break;
        case 'o':
            parse_pair(optarg, ',', &s->src_x, &s->src_y);
            s->origin_given = 1;
            break;
        case 'w': parse_pair(optarg, ',', &s->win_x, &s->win_y); break;
        case 'a':
            parse_pair(optarg, 'x', &s->active_w, &s->active_h);
            s->active_given = 1;
            break;
        case 'c': s->csc = parse_number(optarg, 3); break;
        case 'b': s->bg = parse_number(optarg, AJG_COLOR_MASK); break;
        case 'e': s->seed = (int)parse_number(optarg, 0xFFFFFFFFu); break;
        case 'u': s->buffer = parse_number(optarg, 1); break;
        case 'd': s->degamma = parse_curve(optarg); break;
        case 'g': s->regamma = parse_curve(optarg); break;
        case 'L': s->cube_file = optarg; break;
        case 'x':
            if (s->shifted)
                fail("give one --shift or --shift-list", NULL);
            parse_shift(optarg, s);
            s->shifted = 1;
            s->constant_shift = 1;
            break;
        case 'X':
            if (s->shifted)
                fail("give one --shift or --shift-list", NULL);
            shift_file = optarg;
            s->shifted = 1;
            break;
        case 'M':
            s->shift_max = parse_number(optarg, AJG_COORD_MASK);
            s->shift_max_given = 1;
            break;
        case 'q': parse_rect(optarg, s); break;
        case 'F': s->ovl_fmt = parse_choice(optarg, formats, 3); break;
        case 'Y': s->ovl_layout = parse_choice(optarg, layouts, 3); break;
        case 'O': parse_pair(optarg, ',', &s->ovl_src_x, &s->ovl_src_y); break;
        case 'A': s->plane_alpha = parse_number(optarg, 255); break;
        case 'P': s->premult = 1; break;
        case 'V': s->overlay_file = optarg; break;
        case 'W': s->overlay_source_file = optarg; break;
        case 'C': s->print_crc = 1; break;
        case 'T': s->pattern = (int)parse_number(optarg, 4); break;
        case 'B': s->print_beats = 1; break;
        case 'S': s->source_file = optarg; break;
        case 'R': s->rotated_file = optarg; break;
        case 'h':
            fputs(usage_text, stdout);
            exit(0);
        default:
            fputs(usage_text, stderr);
            exit(2);
        }
    }
    if (optind != argc)
        fail("unexpected argument", argv[optind]);
    if (s->src_w == 0 || s->src_h == 0)
        fail("--src WxH is required and nonzero", NULL);
    if (!s->print_crc && !s->print_beats && !s->rotated_file && !s->source_file && !s->overlay_file
        && !s->overlay_source_file)
        fail("nothing to do, give --crc or a dump", NULL);
    if ((s->overlay_file || s->overlay_source_file) && !s->overlay)
        fail("an overlay dump needs --ovl-rect", NULL);
    if (s->shift_max_given && !s->shifted)
        fail("--shift-max needs --shift or --shift-list", NULL);
    if (!s->shifted)
        return;

    if (s->rotated_file || s->source_file)
        fail("a dump takes no shift", NULL);
    if (shift_file)
        read_shift_list(shift_file, s);
    for (band = 0; band < s->shift_count && !s->shift_max_given; band++) {
        if (magnitude(s->shifts[band][0]) > s->shift_max)
            s->shift_max = magnitude(s->shifts[band][0]);
        if (magnitude(s->shifts[band][1]) > s->shift_max)
            s->shift_max = magnitude(s->shifts[band][1]);
    }
    if (s->shift_max > AJG_COORD_MASK)
        s->shift_max = AJG_COORD_MASK;
    if (!s->origin_given)
        s->src_x = s->src_y = s->shift_max;
}

/* REGISTER SETTINGS */
static void program_color(const struct settings *s)
{
    static double cube[AJG_CUBE_NODES][3];
    unsigned ctrl = 0;

    if (s->degamma >= 0) {
        ajg_load_degamma(0, (enum ajg_curve)s->degamma);
        ctrl |= AJG_COLOR_DEGAMMA_EN;
    }
    if (s->regamma >= 0) {
        ajg_load_regamma(0, (enum ajg_curve)s->regamma);
        ctrl |= AJG_COLOR_REGAMMA_EN;
    }
    if (s->cube_file) {
        if (ajg_cube_read(s->cube_file, cube) != 0)
            fail("cannot load", s->cube_file);
        ajg_cube_load(0, cube);
        ctrl |= AJG_COLOR_LUT3D_EN;
    }
    ajg_model_set(AJG_REG_COLOR_CTRL, (int)ctrl);
}

static unsigned round_up(unsigned value, unsigned step)
{
    return (value + step - 1) / step * step;
}

/* SHIFT_CTRL and the word that each band latches */
static void program_shift(const struct settings *s, unsigned out_h)
{
    unsigned bands = (out_h + 15) / 16 + 1;
    unsigned band;

    if (!s->shifted)
        return;
    ajg_model_set(AJG_REG_SHIFT_CTRL,
                  (int)(AJG_SHIFT_CTRL_EN | (s->shift_max << AJG_SHIFT_CTRL_MAX_SHIFT)));
    for (band = 0; band < bands; band++) {
        unsigned entry = s->constant_shift ? 0 : band;

        if (entry < s->shift_count)
            ajg_model_shift_band((int)band,
                                 (int)AJG_SHIFT_PACK(s->shifts[entry][0], s->shifts[entry][1]));
    }
}

/* Header records for every tile row, and one more for the fill's margin */
static unsigned header_pitch(unsigned height)
{
    return round_up((round_up(height, 32) / 32 + 1) * 8, 32);
}

/* OVERLAY REGISTERS */
static void program_overlay(const struct settings *s, int transposed)
{
    int tiled = s->ovl_layout != AJG_LAYOUT_LINEAR;
    unsigned width = s->ovl_src_x + (transposed ? s->ovl_h : s->ovl_w);
    unsigned height = s->ovl_src_y + (transposed ? s->ovl_w : s->ovl_h);
    unsigned row = (tiled ? round_up(width, 32) : width) * ajg_element_bytes(s->ovl_fmt, 0);
    unsigned ctrl = AJG_OVL_CTRL_EN | (s->plane_alpha << AJG_OVL_CTRL_PLANE_ALPHA_SHIFT);

    if (!s->overlay)
        return;
    if (s->premult)
        ctrl |= AJG_OVL_CTRL_PREMULT;
    ajg_model_set(AJG_REG_OVL_CTRL, (int)ctrl);
    ajg_model_set(AJG_REG_OVL_BASE_LO, (int)(uint32_t)OVL_BASE);
    ajg_model_set(AJG_REG_OVL_BASE_HI, (int)(OVL_BASE >> 32));
    ajg_model_set(AJG_REG_OVL_PITCH, (int)round_up(row, tiled ? 128 : 64));
    ajg_model_set(AJG_REG_OVL_FMT, (int)s->ovl_fmt);
    ajg_model_set(AJG_REG_OVL_LAYOUT, (int)s->ovl_layout);
    ajg_model_set(AJG_REG_OVL_SRC_X, (int)s->ovl_src_x);
    ajg_model_set(AJG_REG_OVL_SRC_Y, (int)s->ovl_src_y);
    ajg_model_set(AJG_REG_OVL_X, (int)s->ovl_x);
    ajg_model_set(AJG_REG_OVL_Y, (int)s->ovl_y);
    ajg_model_set(AJG_REG_OVL_W, (int)s->ovl_w);
    ajg_model_set(AJG_REG_OVL_H, (int)s->ovl_h);
    ajg_model_set(AJG_REG_OVL_HDR_BASE_LO, (int)(uint32_t)OVL_HDR_BASE);
    ajg_model_set(AJG_REG_OVL_HDR_BASE_HI, (int)(OVL_HDR_BASE >> 32));
    ajg_model_set(AJG_REG_OVL_HDR_PITCH, (int)header_pitch(height));
}

static void program(const struct settings *s)
{
    int tiled = s->layout != AJG_LAYOUT_LINEAR;
    unsigned luma_bytes = ajg_element_bytes(s->fmt, 0);
    unsigned chroma_bytes = ajg_element_bytes(s->fmt, 1);
    unsigned margin = s->shifted ? s->shift_max : 0;
    unsigned width = s->src_x + s->src_w + margin;
    unsigned height = s->src_y + s->src_h + margin;
    unsigned luma_row = (tiled ? round_up(width, 32) : width) * luma_bytes;
    unsigned chroma_row = (tiled ? round_up((width + 1) / 2, 32) : (width + 1) / 2) * chroma_bytes;
    unsigned pitch = round_up(luma_row > chroma_row ? luma_row : chroma_row, tiled ? 128 : 64);
    unsigned rows = tiled ? round_up(height, 32) : height;
    unsigned plane1_offset = round_up(rows * pitch, 4096);
    int transposed = s->rot == AJG_ROT_90 || s->rot == AJG_ROT_270;
    unsigned out_w = transposed ? s->src_h : s->src_w;
    unsigned out_h = transposed ? s->src_w : s->src_h;
    unsigned active_w = s->active_given ? s->active_w : s->win_x + out_w;
    unsigned active_h = s->active_given ? s->active_h : s->win_y + out_h;
    unsigned h_total = round_up(H_ACTIVE_START + active_w + 32, 2);
    unsigned v_start = s->shifted || s->overlay ? PREFETCH_LINE + AJG_SHIFT_LEAD_LINES : V_ACTIVE_START;
    int cause;

    if (h_total < 128)
        h_total = 128;

    ajg_model_reset();
    ajg_model_set(AJG_REG_CTRL, (int)(s->buffer ? AJG_CTRL_BUF_SEL : 0));
    ajg_model_set(AJG_REG_SRC0_BASE_LO, (int)(uint32_t)SRC0_BASE);
    ajg_model_set(AJG_REG_SRC0_BASE_HI, (int)(SRC0_BASE >> 32));
    ajg_model_set(AJG_REG_SRC1_BASE_LO, (int)(uint32_t)SRC1_BASE);
    ajg_model_set(AJG_REG_SRC1_BASE_HI, (int)(SRC1_BASE >> 32));
    ajg_model_set(AJG_REG_PLANE1_OFFSET, (int)plane1_offset);
    ajg_model_set(AJG_REG_PITCH, (int)pitch);
    ajg_model_set(AJG_REG_HDR0_BASE_LO, (int)(uint32_t)HDR0_BASE);
    ajg_model_set(AJG_REG_HDR0_BASE_HI, (int)(HDR0_BASE >> 32));
    ajg_model_set(AJG_REG_HDR1_BASE_LO, (int)(uint32_t)HDR1_BASE);
    ajg_model_set(AJG_REG_HDR1_BASE_HI, (int)(HDR1_BASE >> 32));
    ajg_model_set(AJG_REG_HDR_PITCH, (int)header_pitch(height));
    ajg_model_set(AJG_REG_FMT, (int)s->fmt);
    ajg_model_set(AJG_REG_LAYOUT, (int)s->layout);
    ajg_model_set(AJG_REG_ROT, (int)(s->rot | (s->mirror ? AJG_ROT_MIRROR : 0)));
    ajg_model_set(AJG_REG_CSC_MODE, (int)s->csc);
    ajg_model_set(AJG_REG_SRC_X, (int)s->src_x);
    ajg_model_set(AJG_REG_SRC_Y, (int)s->src_y);
    ajg_model_set(AJG_REG_SRC_W, (int)s->src_w);
    ajg_model_set(AJG_REG_SRC_H, (int)s->src_h);
    ajg_model_set(AJG_REG_WIN_X, (int)s->win_x);
    ajg_model_set(AJG_REG_WIN_Y, (int)s->win_y);
    ajg_model_set(AJG_REG_H_TOTAL, (int)h_total);
    ajg_model_set(AJG_REG_H_ACTIVE_START, H_ACTIVE_START);
    ajg_model_set(AJG_REG_H_ACTIVE, (int)active_w);
    ajg_model_set(AJG_REG_V_TOTAL, (int)(v_start + active_h + 4));
    ajg_model_set(AJG_REG_V_ACTIVE_START, (int)v_start);
    ajg_model_set(AJG_REG_V_ACTIVE, (int)active_h);
    ajg_model_set(AJG_REG_CADENCE_NUM, 1);
    ajg_model_set(AJG_REG_CADENCE_DEN, 1);
    ajg_model_set(AJG_REG_PREFETCH_LINE, PREFETCH_LINE);
    ajg_model_set(AJG_REG_LATCH_LINE, LATCH_LINE);
    ajg_model_set(AJG_REG_BG_COLOR, (int)s->bg);
    program_color(s);
    program_shift(s, out_h);
    program_overlay(s, transposed);

    /* the frame is still computed, but the block would refuse these settings */
    cause = ajg_model_reject_cause(MAX_LINE);
    if (cause)
        fprintf(stderr, "ajg_ref: warning: a commit of these settings is rejected, "
                        "REJECT_CAUSE 0x%02x\n", cause);
}

/* DUMPS */
static void write_element(FILE *file, unsigned plane, unsigned x, unsigned y)
{
    uint32_t value = ajg_element_read(plane, x, y);
    unsigned bytes = ajg_element_bytes(ajg_model_reg(AJG_REG_FMT), plane);
    unsigned i;

    for (i = 0; i < bytes; i++)
        fputc((int)((value >> (8 * i)) & 0xFF), file);
}

static void write_plane(FILE *file, unsigned plane, unsigned scale, int rotated)
{
    unsigned src_x = ajg_model_reg(AJG_REG_SRC_X) / scale;
    unsigned src_y = ajg_model_reg(AJG_REG_SRC_Y) / scale;
    unsigned src_w = ajg_model_reg(AJG_REG_SRC_W) / scale;
    unsigned src_h = ajg_model_reg(AJG_REG_SRC_H) / scale;
    unsigned rot = ajg_model_reg(AJG_REG_ROT) & AJG_ROT_ANGLE_MASK;
    int mirror = (ajg_model_reg(AJG_REG_ROT) & AJG_ROT_MIRROR) != 0;
    unsigned out_w = rotated ? ajg_model_out_w() / scale : src_w;
    unsigned out_h = rotated ? ajg_model_out_h() / scale : src_h;
    unsigned u, v, x, y;

    for (v = 0; v < out_h; v++) {
        for (u = 0; u < out_w; u++) {
            if (rotated) {
                ajg_map_window(rot, mirror, src_w, src_h, u, v, &x, &y);
            } else {
                x = u;
                y = v;
            }
            write_element(file, plane, src_x + x, src_y + y);
        }
    }
}

static void dump(const char *path, int rotated)
{
    unsigned fmt = ajg_model_reg(AJG_REG_FMT);
    int two_plane = fmt == AJG_FMT_NV12 || fmt == AJG_FMT_P010;
    FILE *file;

    if (two_plane && ((ajg_model_reg(AJG_REG_SRC_X) | ajg_model_reg(AJG_REG_SRC_Y)
                       | ajg_model_reg(AJG_REG_SRC_W) | ajg_model_reg(AJG_REG_SRC_H)) & 1))
        fail("a two-plane dump needs an even crop origin and size", path);

    file = fopen(path, "wb");
    if (!file)
        fail("cannot open", path);
    write_plane(file, 0, 1, rotated);
    if (two_plane)
        write_plane(file, 1, 2, rotated);
    if (fclose(file) != 0)
        fail("cannot write", path);
}

static void write_overlay_element(FILE *file, unsigned x, unsigned y)
{
    uint32_t value = ajg_overlay_read(x, y);
    unsigned bytes = ajg_element_bytes(ajg_model_reg(AJG_REG_OVL_FMT), 0);
    unsigned i;

    for (i = 0; i < bytes; i++)
        fputc((int)((value >> (8 * i)) & 0xFF), file);
}

/* The source rectangle as stored, or the element the frame shows at each
   window pixel inside the rectangle */
static void dump_overlay(const char *path, int shown)
{
    unsigned src_x = ajg_model_reg(AJG_REG_OVL_SRC_X);
    unsigned src_y = ajg_model_reg(AJG_REG_OVL_SRC_Y);
    unsigned u, v, x, y;
    FILE *file = fopen(path, "wb");

    if (!file)
        fail("cannot open", path);
    if (shown) {
        for (v = 0; v < ajg_model_out_h(); v++)
            for (u = 0; u < ajg_model_out_w(); u++)
                if (ajg_overlay_source(u, v, &x, &y))
                    write_overlay_element(file, x, y);
    } else {
        for (y = 0; y < ajg_model_overlay_src_h(); y++)
            for (x = 0; x < ajg_model_overlay_src_w(); x++)
                write_overlay_element(file, src_x + x, src_y + y);
    }
    if (fclose(file) != 0)
        fail("cannot write", path);
}

int main(int argc, char **argv)
{
    struct settings s;

    parse_options(argc, argv, &s);
    program(&s);
    ajg_mem_clear();
    if (s.pattern >= 0) {
        ajg_model_fill_pattern(0, s.seed, s.pattern);
        if (s.overlay)
            ajg_model_fill_pattern(1, s.seed, s.pattern);
    } else {
        ajg_model_fill_image(s.seed);
        if (s.overlay)
            ajg_model_fill_overlay(s.seed, s.premult);
    }

    if (s.source_file)
        dump(s.source_file, 0);
    if (s.rotated_file)
        dump(s.rotated_file, 1);
    if (s.overlay_source_file)
        dump_overlay(s.overlay_source_file, 0);
    if (s.overlay_file)
        dump_overlay(s.overlay_file, 1);
    if (s.print_crc)
        printf("%08x\n", (unsigned)ajg_model_frame_crc());
    if (s.print_beats)
        printf("%lld %lld %lld\n", ajg_comp_frame_beats(), ajg_comp_header_beats(), ajg_comp_raw_beats());
    return 0;
}
