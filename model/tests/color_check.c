#include <math.h>
#include <stdio.h>
#include <stdlib.h>

#include "../ajg_tables.h"
#include "../../sw/ajg_regs.h"

#define CODE_MAX    1023
#define STAGES      (AJG_COLOR_DEGAMMA_EN | AJG_COLOR_REGAMMA_EN | AJG_COLOR_LUT3D_EN)
#define SAMPLES     1000000
#define DARK_GAMMA  13  /* first gamma 2.4 code that survives 16-bit linear light */

static int failures;

static void expect(int condition, const char *what)
{
    if (!condition) {
        printf("color_check: FAIL %s\n", what);
        failures++;
    }
}

static void verdict(const char *what, double worst, double limit)
{
    int pass = worst <= limit;

    printf("color_check: %-44s worst %.3f LSB at 10 bits%s\n", what, worst, pass ? "" : " FAIL");
    if (!pass)
        failures++;
}

static uint32_t random_state = 0x9E3779B9u;

static uint32_t random_word(void)
{
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state;
}

static int pack(unsigned r, unsigned g, unsigned b)
{
    return (int)((r << AJG_COLOR_R_SHIFT) | (g << AJG_COLOR_G_SHIFT) | (b << AJG_COLOR_B_SHIFT));
}

static unsigned component(int pixel, unsigned c)
{
    return ((unsigned)pixel >> (20 - 10 * c)) & CODE_MAX;
}

static int node_index(unsigned r, unsigned g, unsigned b)
{
    return (int)((r << AJG_COLOR_INDEX_R_SHIFT) | (g << AJG_COLOR_INDEX_G_SHIFT)
               | (b << AJG_COLOR_INDEX_B_SHIFT));
}

static void clear_lut(int set)
{
    unsigned r, g, b;

    for (b = 0; b < AJG_LUT3D_NODES; b++)
        for (g = 0; g < AJG_LUT3D_NODES; g++)
            for (r = 0; r < AJG_LUT3D_NODES; r++)
                ajg_model_table_write(AJG_TABLE_LUT3D, set, node_index(r, g, b), 0, 0);
}

/* TABLE PORT */
static void check_table_port(void)
{
    int before;

    ajg_model_table_write(AJG_TABLE_DEGAMMA_G, 0, 7, (int)0xFFFFFFFFu, 0);
    expect(ajg_model_table_read(AJG_TABLE_DEGAMMA_G, 0, 7) == 0x1FFFF,
           "a degamma point keeps 17 bits");
    ajg_model_table_write(AJG_TABLE_REGAMMA_B, 1, 208, (int)0xFFFFFFFFu, 0);
    expect(ajg_model_table_read(AJG_TABLE_REGAMMA_B, 1, 208) == 0x1FFF,
           "a regamma point keeps 13 bits, the last point included");
    expect(ajg_model_table_read(AJG_TABLE_REGAMMA_B, 0, 208) == 0,
           "set A is apart from set B");

    ajg_model_table_write(AJG_TABLE_LUT3D, 1, node_index(16, 3, 9), (int)0xFFFFFFFFu,
                          (int)0xFFFFFFFFu);
    expect(ajg_model_table_read(AJG_TABLE_LUT3D, 1, node_index(16, 3, 9)) == 0x1FFF1FFF,
           "a 3D LUT entry reads R in 12:0 and G in 28:16");
    expect(ajg_model_table_read_b(AJG_TABLE_LUT3D, 1, node_index(16, 3, 9)) == 0x1FFF,
           "a 3D LUT entry keeps B in 12:0");
    ajg_model_table_write(AJG_TABLE_LUT3D, 1, node_index(2, 0, 0), 0x0ABC0123, 0x0456);
    expect(ajg_model_table_read(AJG_TABLE_LUT3D, 1, node_index(2, 0, 0)) == 0x0ABC0123
           && ajg_model_table_read_b(AJG_TABLE_LUT3D, 1, node_index(2, 0, 0)) == 0x0456,
           "3D LUT components land in their fields");
    expect(ajg_model_table_read(AJG_TABLE_LUT3D, 1, node_index(16, 3, 9)) == 0x1FFF1FFF,
           "the node index takes R, G and B from their own fields");

    before = ajg_model_table_read(AJG_TABLE_DEGAMMA_R, 0, 112);
    ajg_model_table_write(AJG_TABLE_DEGAMMA_R, 0, 113, 0x1234, 0);
    expect(ajg_model_table_read(AJG_TABLE_DEGAMMA_R, 0, 112) == before
           && ajg_model_table_read(AJG_TABLE_DEGAMMA_R, 0, 113) == 0,
           "a degamma point above 112 is ignored");
    ajg_model_table_write(AJG_TABLE_REGAMMA_R, 0, 209, 0x1234, 0);
    expect(ajg_model_table_read(AJG_TABLE_REGAMMA_R, 0, 209) == 0,
           "a regamma point above 208 is ignored");
    before = ajg_model_table_read(AJG_TABLE_LUT3D, 1, node_index(16, 16, 16));
    ajg_model_table_write(AJG_TABLE_LUT3D, 1, node_index(17, 16, 16), 0x00010001, 1);
    ajg_model_table_write(AJG_TABLE_LUT3D, 1, node_index(16, 31, 16), 0x00010001, 1);
    expect(ajg_model_table_read(AJG_TABLE_LUT3D, 1, node_index(16, 16, 16)) == before,
           "a node component above 16 is ignored");
    ajg_model_table_write(7, 0, 0, 0x55, 0x55);
    expect(ajg_model_table_read(7, 0, 0) == 0 && ajg_model_table_read(AJG_TABLE_DEGAMMA_R, 0, 0) != 0x55,
           "table 7 holds nothing");

    ajg_model_table_write(AJG_TABLE_DEGAMMA_B, 3, 1, 77, 0);
    expect(ajg_model_table_read(AJG_TABLE_DEGAMMA_B, 1, 1) == 77, "the set is masked to one bit");

    ajg_model_table_identity(AJG_TABLE_DEGAMMA_R, 0);
    ajg_model_table_identity(AJG_TABLE_REGAMMA_R, 0);
    ajg_model_table_identity(AJG_TABLE_LUT3D, 0);
    expect(ajg_model_table_read(AJG_TABLE_DEGAMMA_R, 0, 31) == 31 << 6
           && ajg_model_table_read(AJG_TABLE_DEGAMMA_R, 0, 48) == 64 << 6
           && ajg_model_table_read(AJG_TABLE_DEGAMMA_R, 0, 112) == 65536,
           "identity degamma points are x_p << 6, 65,536 at point 112");
    expect(ajg_model_table_read(AJG_TABLE_REGAMMA_R, 0, 15) == 0
           && ajg_model_table_read(AJG_TABLE_REGAMMA_R, 0, 16) == 1
           && ajg_model_table_read(AJG_TABLE_REGAMMA_R, 0, 208) == 4096,
           "identity regamma points are x_p >> 4, 4,096 at point 208");
    expect(ajg_model_table_read(AJG_TABLE_LUT3D, 0, node_index(3, 16, 5)) == (768 | 4096 << 16)
           && ajg_model_table_read_b(AJG_TABLE_LUT3D, 0, node_index(3, 16, 5)) == 1280,
           "identity 3D LUT node (i, j, k) holds (256 i, 256 j, 256 k)");

    ajg_model_set(AJG_REG_COLOR_CTRL, 0x17);
    ajg_model_reset();
    expect(ajg_model_reg(AJG_REG_COLOR_CTRL) == 0, "reset clears COLOR_CTRL");
    expect(ajg_model_table_read(AJG_TABLE_DEGAMMA_B, 1, 1) == 77
           && ajg_model_table_read(AJG_TABLE_LUT3D, 0, node_index(16, 16, 16)) == 0x10001000,
           "reset keeps the tables");
    ajg_model_set(AJG_REG_COLOR_CTRL, (int)0xFFFFFFFFu);
    expect(ajg_model_reg(AJG_REG_COLOR_CTRL) == 0x17, "COLOR_CTRL keeps bits 4 and 2:0");
    ajg_model_reset();
}

/* CURVE ARITHMETIC
 * Expected values are worked by hand from the segment rule. */
static void check_curve_points(void)
{
    unsigned p;
    int spaced = 1;

    for (p = 0; p < 32; p++)
        spaced &= ajg_color_point_input(p) == p;
    for (p = 32; p < AJG_REGAMMA_POINTS; p++)
        spaced &= ajg_color_point_input(p) - ajg_color_point_input(p - 1)
                  == 1u << ((p - 1) / 16 - 1);
    expect(spaced, "points are one code apart below 32, then 16 to every power of two");
    expect(ajg_color_point_input(112) == 1024 && ajg_color_point_input(208) == 65536,
           "the last points lie at 1,024 and 65,536");

    /* degamma x = 33: k = 1, p = 32, f = 1, (1 - 100) >>> 1 = -50 */
    ajg_model_table_write(AJG_TABLE_DEGAMMA_G, 1, 32, 100, 0);
    ajg_model_table_write(AJG_TABLE_DEGAMMA_G, 1, 33, 1, 0);
    expect(ajg_color_degamma(1, 1, 32) == 100, "degamma at a point is the point");
    expect(ajg_color_degamma(1, 1, 33) == 50, "a falling segment is floored, not truncated");

    /* degamma x = 1000: k = 5, p = 111, f = 8 */
    ajg_model_table_write(AJG_TABLE_DEGAMMA_R, 1, 111, 60000, 0);
    ajg_model_table_write(AJG_TABLE_DEGAMMA_R, 1, 112, 131071, 0);
    expect(ajg_color_degamma(1, 0, 1000) == 65535, "degamma clips to 65,535");
    expect(ajg_color_degamma(1, 0, 993) == 62220, "degamma 993 is 60000 + (71071 >> 5)");

    /* regamma x = 40000: k = 11, p = 195, f = 1088, 2000 * 1088 >> 11 = 1062 */
    ajg_model_table_write(AJG_TABLE_REGAMMA_G, 1, 195, 1000, 0);
    ajg_model_table_write(AJG_TABLE_REGAMMA_G, 1, 196, 3000, 0);
    expect(ajg_color_regamma(1, 1, 40000) == 2062, "regamma 40000 is 1000 + 1062");
    ajg_model_table_write(AJG_TABLE_REGAMMA_G, 1, 196, 0, 0);
    expect(ajg_color_regamma(1, 1, 40000) == 468, "regamma 40000 falling is 1000 - 532");
    ajg_model_table_write(AJG_TABLE_REGAMMA_G, 1, 195, 8191, 0);
    ajg_model_table_write(AJG_TABLE_REGAMMA_G, 1, 196, 8191, 0);
    expect(ajg_color_regamma(1, 1, 40000) == 4095, "regamma clips to 4,095");
    expect(ajg_color_regamma(1, 1, 65535 + 0x10000) == ajg_color_regamma(1, 1, 65535),
           "regamma takes 16 bits of its input");
}

/* RANDOM TABLES
 * Each curve is evaluated again from its point positions alone: the last
 * point at or below x, and the floored share of the step to the next. */
static void random_tables(int set)
{
    unsigned r, g, b;
    int table, p;

    for (table = AJG_TABLE_DEGAMMA_R; table <= AJG_TABLE_DEGAMMA_B; table++)
        for (p = 0; p < (int)AJG_DEGAMMA_POINTS; p++)
            ajg_model_table_write(table, set, p, (int)(random_word() % 0x20000u), 0);
    for (table = AJG_TABLE_REGAMMA_R; table <= AJG_TABLE_REGAMMA_B; table++)
        for (p = 0; p < (int)AJG_REGAMMA_POINTS; p++)
            ajg_model_table_write(table, set, p, (int)(random_word() % 0x2000u), 0);
    for (b = 0; b < AJG_LUT3D_NODES; b++)
        for (g = 0; g < AJG_LUT3D_NODES; g++)
            for (r = 0; r < AJG_LUT3D_NODES; r++)
                ajg_model_table_write(AJG_TABLE_LUT3D, set, node_index(r, g, b),
                                      (int)(random_word() & 0x1FFF1FFFu), (int)(random_word() & 0x1FFF));
}

static int curve_by_points(int table, int set, unsigned x, unsigned points, long high)
{
    unsigned p = points - 2;
    long start, step, width, value;

    while (ajg_color_point_input(p) > x)
        p--;
    start = ajg_model_table_read(table, set, (int)p);
    step = ajg_model_table_read(table, set, (int)p + 1) - start;
    width = (long)(ajg_color_point_input(p + 1) - ajg_color_point_input(p));
    value = step * (long)(x - ajg_color_point_input(p));
    value = start + (value >= 0 ? value / width : -((-value + width - 1) / width));
    return value < 0 ? 0 : value > high ? (int)high : (int)value;
}

static void check_random_curves(void)
{
    int set, c, wrong = 0;
    unsigned x;

    for (set = 0; set < 2; set++) {
        random_tables(set);
        for (c = 0; c < 3; c++) {
            for (x = 0; x <= CODE_MAX; x++)
                wrong += ajg_color_degamma(set, c, (int)x)
                         != curve_by_points(AJG_TABLE_DEGAMMA_R + c, set, x, AJG_DEGAMMA_POINTS, 65535);
            for (x = 0; x <= 65535; x++)
                wrong += ajg_color_regamma(set, c, (int)x)
                         != curve_by_points(AJG_TABLE_REGAMMA_R + c, set, x, AJG_REGAMMA_POINTS, 4095);
        }
    }
    expect(wrong == 0, "random curves follow their points over every input");
}

/* Stages in order, and each stage that is off passes y = c << 6,
   z = y >> 4 or min(1023, (z + 2) >> 2) */
static void check_stage_order(void)
{
    int set, ctrl, wrong = 0;
    unsigned i, c;

    random_tables(0);
    random_tables(1);
    for (set = 0; set < 2; set++) {
        for (ctrl = 0; ctrl <= (int)STAGES; ctrl++) {
            int setting = ctrl | (set ? (int)AJG_COLOR_SET_B : 0);

            for (i = 0; i < SAMPLES / 16; i++) {
                int pixel = (int)(random_word() & AJG_COLOR_MASK);
                int gamma[3], expected;

                for (c = 0; c < 3; c++) {
                    int code = (int)component(pixel, c);
                    int linear = ctrl & AJG_COLOR_DEGAMMA_EN ? ajg_color_degamma(set, (int)c, code)
                                                             : code << 6;

                    gamma[c] = ctrl & AJG_COLOR_REGAMMA_EN ? ajg_color_regamma(set, (int)c, linear)
                                                           : linear >> 4;
                }
                if (ctrl & AJG_COLOR_LUT3D_EN) {
                    expected = ajg_color_lut3d(set, gamma[0], gamma[1], gamma[2]);
                } else {
                    unsigned out[3];

                    for (c = 0; c < 3; c++)
                        out[c] = (unsigned)((gamma[c] + 2) >> 2) > CODE_MAX ? CODE_MAX
                                                                          : (unsigned)((gamma[c] + 2) >> 2);
                    expected = pack(out[0], out[1], out[2]);
                }
                wrong += ajg_color_pixel(setting, pixel) != expected;
            }
        }
    }
    expect(wrong == 0, "random tables pass through the enabled stages of the chosen set in order");
}

/* 3D LUT ARITHMETIC
 * With one corner of the cell at 4096 and the rest at zero, the output is
 * 4 times that corner's tetrahedral weight, limited to 1,023. The weight
 * is the smallest fraction of the corner's set axes minus the largest of its
 * clear axes (256 and 0 when there are none), or zero when that is negative. */
static int corner_weight(unsigned corner, const unsigned f[3])
{
    int low = 256, high = 0;
    unsigned axis;

    for (axis = 0; axis < 3; axis++) {
        if (corner >> axis & 1) {
            if ((int)f[axis] < low)
                low = (int)f[axis];
        } else if ((int)f[axis] > high) {
            high = (int)f[axis];
        }
    }
    return low > high ? low - high : 0;
}

static void check_lut_corners(void)
{
    static const unsigned fractions[] = {0, 1, 17, 100, 127, 128, 200, 254, 255};
    enum { COUNT = sizeof fractions / sizeof fractions[0] };
    static const unsigned cells[2] = {0, 15};
    unsigned corner, cell, c, i, j, k;
    int wrong = 0;

    for (cell = 0; cell < 2; cell++) {
        unsigned n = cells[cell];

        for (corner = 0; corner < 8; corner++) {
            for (c = 0; c < 3; c++) {
                int data = c == 0 ? 4096 : c == 1 ? 4096 << 16 : 0;

                clear_lut(1);
                ajg_model_table_write(AJG_TABLE_LUT3D, 1,
                                      node_index(n + (corner & 1), n + (corner >> 1 & 1),
                                                 n + (corner >> 2 & 1)),
                                      data, c == 2 ? 4096 : 0);
                for (i = 0; i < COUNT; i++) {
                    for (j = 0; j < COUNT; j++) {
                        for (k = 0; k < COUNT; k++) {
                            unsigned f[3] = {fractions[i], fractions[j], fractions[k]};
                            int out = ajg_color_lut3d(1, (int)(n * 256 + f[0]), (int)(n * 256 + f[1]),
                                                      (int)(n * 256 + f[2]));
                            unsigned level = 4 * (unsigned)corner_weight(corner, f);
                            unsigned weight = level > CODE_MAX ? CODE_MAX : level;
                            int expected = pack(c == 0 ? weight : 0, c == 1 ? weight : 0,
                                                c == 2 ? weight : 0);

                            wrong += out != expected;
                        }
                    }
                }
            }
        }
    }
    expect(wrong == 0, "every corner of a cell takes its tetrahedral weight, ties included");

    /* v = 256 * 8191 rounds to 2048 and clips */
    for (i = 0; i < AJG_LUT3D_NODES; i++)
        for (j = 0; j < AJG_LUT3D_NODES; j++)
            for (k = 0; k < AJG_LUT3D_NODES; k++)
                ajg_model_table_write(AJG_TABLE_LUT3D, 1, node_index(i, j, k), 0x1FFF1FFF, 0x1FFF);
    expect(ajg_color_lut3d(1, 4095, 0, 2000) == pack(1023, 1023, 1023), "the 3D LUT clips to 1,023");

    /* one node at 2 gives (2 w + 512) >> 10 */
    clear_lut(1);
    ajg_model_table_write(AJG_TABLE_LUT3D, 1, node_index(0, 0, 0), 2, 0);
    expect(component(ajg_color_lut3d(1, 0, 0, 0), 0) == 1, "(512 + 512) >> 10 rounds up to 1");
    ajg_model_table_write(AJG_TABLE_LUT3D, 1, node_index(0, 0, 0), 1, 0);
    expect(component(ajg_color_lut3d(1, 0, 0, 0), 0) == 0, "(256 + 512) >> 10 rounds down to 0");
}

/* STANDARD CURVES AGAINST DOUBLE PRECISION */
static void check_curves(enum ajg_curve curve, const char *name)
{
    char what[64];
    double worst_degamma = 0.0, worst_regamma = 0.0;
    unsigned c, x;

    ajg_load_degamma(0, curve);
    ajg_load_regamma(0, curve);

    for (c = 0; c < 3; c++) {
        for (x = 0; x <= CODE_MAX; x++) {
            double expected = 1024.0 * ajg_curve_eotf(curve, x / 1024.0);
            double difference = fabs(ajg_color_degamma(0, (int)c, (int)x) / 64.0 - expected);

            if (difference > worst_degamma)
                worst_degamma = difference;
        }
        for (x = 0; x <= 65535; x++) {
            double expected = 1024.0 * ajg_curve_oetf(curve, x / 65536.0);
            double difference = fabs(ajg_color_regamma(0, (int)c, (int)x) / 4.0 - expected);

            if (difference > worst_regamma)
                worst_regamma = difference;
        }
    }
    snprintf(what, sizeof what, "%s degamma, 1,024 codes", name);
    verdict(what, worst_degamma, 1.0);
    snprintf(what, sizeof what, "%s regamma, 65,536 inputs", name);
    verdict(what, worst_regamma, 1.0);
}

/* DEGAMMA, REGAMMA, LUT OFF */
static void check_round_trip(enum ajg_curve curve, const char *name, unsigned first)
{
    char what[64];
    int worst = 0, worst_dark = 0;
    unsigned x;

    ajg_load_degamma(1, curve);
    ajg_load_regamma(1, curve);
    for (x = 0; x <= CODE_MAX; x++) {
        int pixel = pack(x, CODE_MAX - x, (x * 7 + 3) & CODE_MAX);
        int out = ajg_color_pixel((int)(AJG_COLOR_SET_B | AJG_COLOR_DEGAMMA_EN | AJG_COLOR_REGAMMA_EN),
                                  pixel);
        unsigned c;

        for (c = 0; c < 3; c++) {
            int in = (int)component(pixel, c);
            int error = abs((int)component(out, c) - in);

            if (in >= (int)first && error > worst)
                worst = error;
            if (in < (int)first && error > worst_dark)
                worst_dark = error;
        }
    }
    snprintf(what, sizeof what, "%s round trip, codes %u to 1023", name, first);
    verdict(what, worst, 1.0);
    if (first > 0) {
        snprintf(what, sizeof what, "%s round trip, codes 0 to %u", name, first - 1);
        printf("color_check: %-44s worst %d.000 LSB at 10 bits (no limit)\n", what, worst_dark);
    }
}

/* IDENTITY TABLES */
static void check_identity(void)
{
    int set, ctrl, table;
    unsigned x, i;
    int wrong = 0;

    for (set = 0; set < 2; set++)
        for (table = AJG_TABLE_DEGAMMA_R; table <= AJG_TABLE_LUT3D; table++)
            ajg_model_table_identity(table, set);

    for (set = 0; set < 2; set++) {
        for (ctrl = 0; ctrl <= (int)STAGES; ctrl++) {
            int setting = ctrl | (set ? (int)AJG_COLOR_SET_B : 0);

            for (x = 0; x <= CODE_MAX; x++) {
                int pixel = pack(x, (x * 7 + 3) & CODE_MAX, CODE_MAX - x);

                wrong += ajg_color_pixel(setting, pixel) != pixel;
            }
            if (!(ctrl & AJG_COLOR_LUT3D_EN))
                continue;
            for (i = 0; i < SAMPLES / 4; i++) {
                int pixel = (int)(random_word() & AJG_COLOR_MASK);

                wrong += ajg_color_pixel(setting, pixel) != pixel;
            }
        }
    }
    printf("color_check: identity tables, 8 stage settings x 2 sets, %d outputs differ\n", wrong);
    expect(wrong == 0, "identity tables give the stage-off output");
}

/* PIXEL PATH
 * An ARGB2101010 crop inside a larger active area, so the window pixels are
 * the stored words and the background shows around them. */
static void frame_setup(void)
{
    ajg_model_reset();
    ajg_model_set(AJG_REG_SRC0_BASE_HI, 0x40);
    ajg_model_set(AJG_REG_PITCH, 128);
    ajg_model_set(AJG_REG_FMT, AJG_FMT_ARGB2101010);
    ajg_model_set(AJG_REG_LAYOUT, AJG_LAYOUT_LINEAR);
    ajg_model_set(AJG_REG_ROT, AJG_ROT_90);
    ajg_model_set(AJG_REG_SRC_W, 12);
    ajg_model_set(AJG_REG_SRC_H, 20);
    ajg_model_set(AJG_REG_WIN_X, 4);
    ajg_model_set(AJG_REG_WIN_Y, 3);
    ajg_model_set(AJG_REG_H_ACTIVE, 28);
    ajg_model_set(AJG_REG_V_ACTIVE, 17);
    ajg_model_set(AJG_REG_BG_COLOR, 0x12345678);
    ajg_mem_clear();
    ajg_model_fill_image(9);
}

static int in_window(unsigned x, unsigned y)
{
    return x >= 4 && x < 24 && y >= 3 && y < 15;
}

static void check_pixel_path(const char *cases)
{
    char path[512];
    static double cube[AJG_CUBE_NODES][3];
    static uint32_t plain[28 * 17];
    uint32_t plain_crc, state;
    unsigned x, y;
    int ctrl, set, table, wrong = 0, crc_wrong = 0, entries_wrong = 0;

    ajg_load_degamma(0, AJG_CURVE_SRGB);
    ajg_load_regamma(0, AJG_CURVE_GAMMA24);
    ajg_load_degamma(1, AJG_CURVE_GAMMA24);
    ajg_load_regamma(1, AJG_CURVE_SRGB);
    snprintf(path, sizeof path, "%s/lut3d_grade.cube", cases);
    if (ajg_cube_read(path, cube) != 0) {
        expect(0, "lut3d_grade.cube loads");
        return;
    }
    ajg_cube_load(0, cube);
    snprintf(path, sizeof path, "%s/lut3d_warp.cube", cases);
    if (ajg_cube_read(path, cube) != 0) {
        expect(0, "lut3d_warp.cube loads");
        return;
    }
    ajg_cube_load(1, cube);

    frame_setup();
    for (y = 0; y < 17; y++)
        for (x = 0; x < 28; x++)
            plain[y * 28 + x] = (uint32_t)ajg_model_pixel((int)x, (int)y);
    plain_crc = (uint32_t)ajg_model_frame_crc();

    for (set = 0; set < 2; set++) {
        for (ctrl = 1; ctrl <= (int)STAGES; ctrl++) {
            int setting = ctrl | (set ? (int)AJG_COLOR_SET_B : 0);

            ajg_model_set(AJG_REG_COLOR_CTRL, setting);
            state = 0xFFFFFFFFu;
            for (y = 0; y < 17; y++) {
                for (x = 0; x < 28; x++) {
                    uint32_t before = plain[y * 28 + x];
                    uint32_t expected = in_window(x, y) ? (uint32_t)ajg_color_pixel(setting, (int)before)
                                                        : before;

                    wrong += (uint32_t)ajg_model_pixel((int)x, (int)y) != expected;
                    state = ajg_crc_pixel(state, (int)expected);
                }
            }
            crc_wrong += (uint32_t)ajg_model_frame_crc() != ~state;
        }
    }
    expect(wrong == 0, "window pixels pass the enabled stages of the chosen set, background does not");
    expect(crc_wrong == 0, "the frame CRC covers the color stages");

    ajg_model_set(AJG_REG_COLOR_CTRL, 0);
    expect((uint32_t)ajg_model_frame_crc() == plain_crc, "COLOR_CTRL 0 leaves the frame as it was");

    snprintf(path, sizeof path, "%s/lut3d_identity.cube", cases);
    if (ajg_cube_read(path, cube) != 0) {
        expect(0, "lut3d_identity.cube loads");
        return;
    }
    ajg_cube_load(1, cube);
    ajg_model_table_identity(AJG_TABLE_LUT3D, 0);
    for (x = 0; x < AJG_CUBE_NODES; x++) {
        int index = node_index(x % 17, x / 17 % 17, x / 289);

        entries_wrong += ajg_model_table_read(AJG_TABLE_LUT3D, 0, index)
                         != ajg_model_table_read(AJG_TABLE_LUT3D, 1, index)
                      || ajg_model_table_read_b(AJG_TABLE_LUT3D, 0, index)
                         != ajg_model_table_read_b(AJG_TABLE_LUT3D, 1, index);
    }
    expect(entries_wrong == 0, "lut3d_identity.cube loads as the identity table");

    ajg_model_set(AJG_REG_COLOR_CTRL, (int)AJG_COLOR_LUT3D_EN);
    (void)ajg_model_frame_crc();
    ajg_model_table_identity(AJG_TABLE_LUT3D, 0);
    expect((uint32_t)ajg_model_pixel(5, 4) == plain[4 * 28 + 5],
           "a table write drops the cached frame");

    for (set = 0; set < 2; set++)
        for (table = AJG_TABLE_DEGAMMA_R; table <= AJG_TABLE_LUT3D; table++)
            ajg_model_table_identity(table, set);
    ajg_model_set(AJG_REG_COLOR_CTRL, (int)(STAGES | AJG_COLOR_SET_B));
    expect((uint32_t)ajg_model_frame_crc() == plain_crc,
           "identity tables with every stage on leave the frame CRC as it was");
    ajg_model_reset();
}

int main(int argc, char **argv)
{
    const char *cases = argc > 1 ? argv[1] : "dv/tests/cases";

    check_table_port();
    check_curve_points();
    check_random_curves();
    check_stage_order();
    check_lut_corners();
    check_curves(AJG_CURVE_SRGB, "sRGB");
    check_curves(AJG_CURVE_GAMMA24, "gamma 2.4");
    check_round_trip(AJG_CURVE_SRGB, "sRGB", 0);
    check_round_trip(AJG_CURVE_GAMMA24, "gamma 2.4", DARK_GAMMA);
    check_identity();
    check_pixel_path(cases);

    printf("color_check: %s, %d failures\n", failures ? "FAIL" : "PASS", failures);
    return failures ? 1 : 0;
}
