#include "ajg_model.h"
#include "../sw/ajg_regs.h"

#define SETS          2
#define COMPONENTS    3
#define NODES         AJG_LUT3D_NODES
#define NODE_COUNT    (NODES * NODES * NODES)
#define DEGAMMA_LAST  (AJG_DEGAMMA_POINTS - 1)
#define REGAMMA_LAST  (AJG_REGAMMA_POINTS - 1)
#define LINEAR_MAX    65535
#define GAMMA_MAX     4095
#define CODE_MAX      1023
#define WEIGHT_FULL   65536
#define WEIGHT_K      1079006293ull  /* 2^48 / (1023 * 255), rounded */
#define WEIGHT_N_MAX  (1023 * 255)

/* Tables start as zeros and survive ajg_model_reset, as in the hardware */
static uint32_t degamma[SETS][COMPONENTS][AJG_DEGAMMA_POINTS];
static uint32_t regamma[SETS][COMPONENTS][AJG_REGAMMA_POINTS];
static uint16_t lut3d[SETS][NODE_COUNT][COMPONENTS];

/* ARITHMETIC */
static int64_t floor_shift(int64_t value, unsigned shift)
{
    int64_t step = (int64_t)1 << shift;

    return value >= 0 ? value / step : -((-value + step - 1) / step);
}

static int clip(int64_t value, int high)
{
    return value < 0 ? 0 : value > high ? high : (int)value;
}

static unsigned msb(unsigned value)
{
    unsigned position = 0;

    while (value >>= 1)
        position++;
    return position;
}

/* Input at point p, one point per code below 32 and then 16 to each power of two */
unsigned ajg_color_point_input(unsigned p)
{
    unsigned j;

    if (p < 32)
        return p;
    j = (p >> 4) - 1;
    return (p - 16 * j) << j;
}

static int curve(const uint32_t *points, unsigned x, int high)
{
    unsigned k = x < 32 ? 0 : msb(x) - 4;
    unsigned p = 16 * k + (x >> k);
    unsigned f = x & ((1u << k) - 1);
    int64_t slope = (int64_t)points[p + 1] - (int64_t)points[p];

    return clip((int64_t)points[p] + floor_shift(slope * f, k), high);
}

/* TABLE ACCESS */
static unsigned node_of(int index)
{
    unsigned word = (unsigned)index;
    unsigned r = (word >> AJG_COLOR_INDEX_R_SHIFT) & AJG_COLOR_INDEX_NODE_MASK;
    unsigned g = (word >> AJG_COLOR_INDEX_G_SHIFT) & AJG_COLOR_INDEX_NODE_MASK;
    unsigned b = (word >> AJG_COLOR_INDEX_B_SHIFT) & AJG_COLOR_INDEX_NODE_MASK;

    if (r >= NODES || g >= NODES || b >= NODES)
        return NODE_COUNT;
    return (b * NODES + g) * NODES + r;
}

static unsigned point_of(int index, unsigned last)
{
    unsigned point = (unsigned)index & AJG_COLOR_INDEX_POINT_MASK;

    return point <= last ? point : last + 1;
}

void ajg_model_table_write(int table, int set, int index, int data, int data_b)
{
    unsigned which = (unsigned)table & AJG_COLOR_TABLE_MASK;
    unsigned s = (unsigned)set & 1;
    uint32_t word = (uint32_t)data;
    unsigned point, node;

    if (which <= AJG_TABLE_DEGAMMA_B) {
        point = point_of(index, DEGAMMA_LAST);
        if (point <= DEGAMMA_LAST)
            degamma[s][which][point] = word & AJG_DEGAMMA_POINT_MASK;
    } else if (which <= AJG_TABLE_REGAMMA_B) {
        point = point_of(index, REGAMMA_LAST);
        if (point <= REGAMMA_LAST)
            regamma[s][which - AJG_TABLE_REGAMMA_R][point] = word & AJG_REGAMMA_POINT_MASK;
    } else if (which == AJG_TABLE_LUT3D) {
        node = node_of(index);
        if (node < NODE_COUNT) {
            lut3d[s][node][0] = (uint16_t)((word >> AJG_COLOR_DATA_R_SHIFT) & AJG_COLOR_COMP_MASK);
            lut3d[s][node][1] = (uint16_t)((word >> AJG_COLOR_DATA_G_SHIFT) & AJG_COLOR_COMP_MASK);
            lut3d[s][node][2] = (uint16_t)((uint32_t)data_b & AJG_COLOR_COMP_MASK);
        }
    }
    ajg_model_invalidate();
}

int ajg_model_table_read(int table, int set, int index)
{
    unsigned which = (unsigned)table & AJG_COLOR_TABLE_MASK;
    unsigned s = (unsigned)set & 1;
    unsigned point, node;

    if (which <= AJG_TABLE_DEGAMMA_B) {
        point = point_of(index, DEGAMMA_LAST);
        return point <= DEGAMMA_LAST ? (int)degamma[s][which][point] : 0;
    }
    if (which <= AJG_TABLE_REGAMMA_B) {
        point = point_of(index, REGAMMA_LAST);
        return point <= REGAMMA_LAST ? (int)regamma[s][which - AJG_TABLE_REGAMMA_R][point] : 0;
    }
    if (which == AJG_TABLE_LUT3D) {
        node = node_of(index);
        if (node < NODE_COUNT)
            return (int)(((uint32_t)lut3d[s][node][0] << AJG_COLOR_DATA_R_SHIFT)
                       | ((uint32_t)lut3d[s][node][1] << AJG_COLOR_DATA_G_SHIFT));
    }
    return 0;
}

int ajg_model_table_read_b(int table, int set, int index)
{
    unsigned node = node_of(index);

    if (((unsigned)table & AJG_COLOR_TABLE_MASK) != AJG_TABLE_LUT3D || node >= NODE_COUNT)
        return 0;
    return lut3d[(unsigned)set & 1][node][2];
}

void ajg_model_table_identity(int table, int set)
{
    unsigned which = (unsigned)table & AJG_COLOR_TABLE_MASK;
    unsigned s = (unsigned)set & 1;
    unsigned p, r, g, b;

    if (which <= AJG_TABLE_DEGAMMA_B) {
        for (p = 0; p <= DEGAMMA_LAST; p++)
            degamma[s][which][p] = ajg_color_point_input(p) << 6;
    } else if (which <= AJG_TABLE_REGAMMA_B) {
        for (p = 0; p <= REGAMMA_LAST; p++)
            regamma[s][which - AJG_TABLE_REGAMMA_R][p] = ajg_color_point_input(p) >> 4;
    } else if (which == AJG_TABLE_LUT3D) {
        for (b = 0; b < NODES; b++) {
            for (g = 0; g < NODES; g++) {
                for (r = 0; r < NODES; r++) {
                    uint16_t *entry = lut3d[s][(b * NODES + g) * NODES + r];

                    entry[0] = (uint16_t)(r << 8);
                    entry[1] = (uint16_t)(g << 8);
                    entry[2] = (uint16_t)(b << 8);
                }
            }
        }
    }
    ajg_model_invalidate();
}

/* STAGES */
int ajg_color_degamma(int set, int comp, int code)
{
    unsigned c = (unsigned)comp < COMPONENTS ? (unsigned)comp : 0;

    return curve(degamma[set & 1][c], (unsigned)code & CODE_MAX, LINEAR_MAX);
}

int ajg_color_regamma(int set, int comp, int lin)
{
    unsigned c = (unsigned)comp < COMPONENTS ? (unsigned)comp : 0;

    return curve(regamma[set & 1][c], (unsigned)lin & LINEAR_MAX, GAMMA_MAX);
}

int ajg_color_lut3d(int set, int r, int g, int b)
{
    unsigned zr = (unsigned)r & GAMMA_MAX;
    unsigned zg = (unsigned)g & GAMMA_MAX;
    unsigned zb = (unsigned)b & GAMMA_MAX;
    unsigned fr = zr & 255, fg = zg & 255, fb = zb & 255;
    unsigned base = ((zb >> 8) * NODES + (zg >> 8)) * NODES + (zr >> 8);
    unsigned step_r = 1, step_g = NODES, step_b = NODES * NODES;
    unsigned node_a, node_b, w1, w2, w3;
    uint16_t (*table)[COMPONENTS] = lut3d[set & 1];
    uint32_t result = 0;
    unsigned c;

    /* six tetrahedra by the order of the fractions */
    if (fr > fg) {
        if (fg > fb) {
            node_a = step_r;
            node_b = step_r + step_g;
            w1 = fr;
            w2 = fg;
            w3 = fb;
        } else if (fr > fb) {
            node_a = step_r;
            node_b = step_r + step_b;
            w1 = fr;
            w2 = fb;
            w3 = fg;
        } else {
            node_a = step_b;
            node_b = step_r + step_b;
            w1 = fb;
            w2 = fr;
            w3 = fg;
        }
    } else {
        if (fb > fg) {
            node_a = step_b;
            node_b = step_g + step_b;
            w1 = fb;
            w2 = fg;
            w3 = fr;
        } else if (fb > fr) {
            node_a = step_g;
            node_b = step_g + step_b;
            w1 = fg;
            w2 = fb;
            w3 = fr;
        } else {
            node_a = step_g;
            node_b = step_r + step_g;
            w1 = fg;
            w2 = fr;
            w3 = fb;
        }
    }

    for (c = 0; c < COMPONENTS; c++) {
        int64_t c000 = table[base][c];
        int64_t ca = table[base + node_a][c];
        int64_t cb = table[base + node_b][c];
        int64_t c111 = table[base + step_r + step_g + step_b][c];
        int64_t v = 256 * c000 + w1 * (ca - c000) + w2 * (cb - ca) + w3 * (c111 - cb);

        result = (result << 10) | (uint32_t)clip(floor_shift(v + 512, 10), CODE_MAX);
    }
    return (int)result;
}

/* BLEND */
int ajg_blend_weight(int n)
{
    uint64_t coverage = n < 0 ? 0 : n > WEIGHT_N_MAX ? WEIGHT_N_MAX : (uint64_t)n;

    return (int)((coverage * WEIGHT_K + (1ull << 31)) >> 32);
}

int ajg_blend_linear(int overlay, int base, int weight)
{
    uint64_t w = (uint64_t)weight;

    return (int)(((uint64_t)overlay * w + (uint64_t)base * (WEIGHT_FULL - w) + WEIGHT_FULL / 2) >> 16);
}

int ajg_color_blend(int ctrl, int base, int overlay, int n)
{
    static const unsigned shifts[COMPONENTS] = {
        AJG_COLOR_R_SHIFT, AJG_COLOR_G_SHIFT, AJG_COLOR_B_SHIFT
    };
    unsigned enables = (unsigned)ctrl;
    int set = (enables & AJG_COLOR_SET_B) ? 1 : 0;
    int weight = ajg_blend_weight(n);
    int gamma[COMPONENTS];
    uint32_t result = 0;
    unsigned c;

    for (c = 0; c < COMPONENTS; c++) {
        int code = (int)(((uint32_t)base >> shifts[c]) & AJG_COMPONENT_MASK);
        int over = (int)(((uint32_t)overlay >> shifts[c]) & AJG_COMPONENT_MASK);
        int linear, linear_over;

        /* both layers take the same degamma curves */
        if (enables & AJG_COLOR_DEGAMMA_EN) {
            linear = ajg_color_degamma(set, (int)c, code);
            linear_over = ajg_color_degamma(set, (int)c, over);
        } else {
            linear = code << 6;
            linear_over = over << 6;
        }
        linear = ajg_blend_linear(linear_over, linear, weight);

        gamma[c] = (enables & AJG_COLOR_REGAMMA_EN) ? ajg_color_regamma(set, (int)c, linear)
                                                    : linear >> 4;
    }

    if (enables & AJG_COLOR_LUT3D_EN)
        return ajg_color_lut3d(set, gamma[0], gamma[1], gamma[2]);

    for (c = 0; c < COMPONENTS; c++) {
        int code = (gamma[c] + 2) >> 2;

        result |= (uint32_t)(code > CODE_MAX ? CODE_MAX : code) << shifts[c];
    }
    return (int)result;
}

int ajg_color_pixel(int ctrl, int pixel)
{
    return ajg_color_blend(ctrl, pixel, 0, 0);
}
