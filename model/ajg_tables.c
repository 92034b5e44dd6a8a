#include <ctype.h>
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "ajg_tables.h"
#include "../sw/ajg_regs.h"

/* TRANSFER FUNCTIONS */
double ajg_curve_eotf(enum ajg_curve curve, double code)
{
    switch (curve) {
    case AJG_CURVE_SRGB:
        return code <= 0.04045 ? code / 12.92 : pow((code + 0.055) / 1.055, 2.4);
    case AJG_CURVE_GAMMA24:
        return pow(code, 2.4);
    default:
        return code;
    }
}

double ajg_curve_oetf(enum ajg_curve curve, double linear)
{
    switch (curve) {
    case AJG_CURVE_SRGB:
        return linear <= 0.0031308 ? 12.92 * linear : 1.055 * pow(linear, 1.0 / 2.4) - 0.055;
    case AJG_CURVE_GAMMA24:
        return pow(linear, 1.0 / 2.4);
    default:
        return linear;
    }
}

int ajg_curve_by_name(const char *name)
{
    if (strcmp(name, "identity") == 0)
        return AJG_CURVE_IDENTITY;
    if (strcmp(name, "srgb") == 0)
        return AJG_CURVE_SRGB;
    if (strcmp(name, "gamma24") == 0)
        return AJG_CURVE_GAMMA24;
    return -1;
}

/* CURVE TABLES */
static int round_clip(double value, int high)
{
    double r = floor(value + 0.5);

    return r < 0.0 ? 0 : r > high ? high : (int)r;
}

/* Identity loads the exact identity tables, because rounding the formula
   would give round(x_p / 16) rather than x_p >> 4 on regamma. */
void ajg_load_degamma(int set, enum ajg_curve curve)
{
    int table, p;

    for (table = AJG_TABLE_DEGAMMA_R; table <= AJG_TABLE_DEGAMMA_B; table++) {
        if (curve == AJG_CURVE_IDENTITY) {
            ajg_model_table_identity(table, set);
            continue;
        }
        for (p = 0; p < (int)AJG_DEGAMMA_POINTS; p++) {
            double x = ajg_color_point_input((unsigned)p) / 1024.0;

            ajg_model_table_write(table, set, p,
                                  round_clip(65536.0 * ajg_curve_eotf(curve, x),
                                             AJG_DEGAMMA_POINT_MASK), 0);
        }
    }
}

void ajg_load_regamma(int set, enum ajg_curve curve)
{
    int table, p;

    for (table = AJG_TABLE_REGAMMA_R; table <= AJG_TABLE_REGAMMA_B; table++) {
        if (curve == AJG_CURVE_IDENTITY) {
            ajg_model_table_identity(table, set);
            continue;
        }
        for (p = 0; p < (int)AJG_REGAMMA_POINTS; p++) {
            double y = ajg_color_point_input((unsigned)p) / 65536.0;

            ajg_model_table_write(table, set, p,
                                  round_clip(4096.0 * ajg_curve_oetf(curve, y),
                                             AJG_REGAMMA_POINT_MASK), 0);
        }
    }
}

/* CUBE FILES */
static int keyword(const char *line, const char *name)
{
    size_t length = strlen(name);

    return strncmp(line, name, length) == 0 && isspace((unsigned char)line[length]);
}

static int cube_error(const char *path, unsigned line, const char *message)
{
    fprintf(stderr, "%s:%u: %s\n", path, line, message);
    return -1;
}

int ajg_cube_read(const char *path, double values[AJG_CUBE_NODES][3])
{
    FILE *file = fopen(path, "r");
    char text[256];
    unsigned line = 0, count = 0;
    int size = 0;
    double low[3], high[3];

    if (!file)
        return cube_error(path, 0, "cannot open");

    while (fgets(text, sizeof text, file)) {
        char *start = text;

        line++;
        while (isspace((unsigned char)*start))
            start++;
        if (*start == '\0' || *start == '#' || keyword(start, "TITLE"))
            continue;

        if (keyword(start, "LUT_3D_SIZE")) {
            size = atoi(start + strlen("LUT_3D_SIZE"));
            if (size != (int)AJG_LUT3D_NODES) {
                fclose(file);
                return cube_error(path, line, "LUT_3D_SIZE must be 17");
            }
        } else if (keyword(start, "DOMAIN_MIN") || keyword(start, "DOMAIN_MAX")) {
            double *bound = keyword(start, "DOMAIN_MIN") ? low : high;
            double expected = bound == low ? 0.0 : 1.0;

            if (sscanf(start + 10, "%lf %lf %lf", &bound[0], &bound[1], &bound[2]) != 3
                || bound[0] != expected || bound[1] != expected || bound[2] != expected) {
                fclose(file);
                return cube_error(path, line, "only the domain 0 to 1 is supported");
            }
        } else if (isdigit((unsigned char)*start) || *start == '-' || *start == '.') {
            double *entry;

            if (size == 0 || count >= AJG_CUBE_NODES) {
                fclose(file);
                return cube_error(path, line, "data outside a 17-node table");
            }
            entry = values[count++];
            if (sscanf(start, "%lf %lf %lf", &entry[0], &entry[1], &entry[2]) != 3) {
                fclose(file);
                return cube_error(path, line, "expected three values");
            }
        } else {
            fclose(file);
            return cube_error(path, line, "unsupported line");
        }
    }
    fclose(file);

    if (count != AJG_CUBE_NODES)
        return cube_error(path, line, "expected 4913 entries");
    return 0;
}

/* A .cube value t loads as round(4096 t), limited to the 13-bit entry */
void ajg_cube_load(int set, double values[AJG_CUBE_NODES][3])
{
    int node;

    for (node = 0; node < (int)AJG_CUBE_NODES; node++) {
        int r = node % 17;
        int g = node / 17 % 17;
        int b = node / 289;
        int index = (r << AJG_COLOR_INDEX_R_SHIFT) | (g << AJG_COLOR_INDEX_G_SHIFT)
                  | (b << AJG_COLOR_INDEX_B_SHIFT);
        int data = (round_clip(4096.0 * values[node][0], AJG_COLOR_COMP_MASK) << AJG_COLOR_DATA_R_SHIFT)
                 | (round_clip(4096.0 * values[node][1], AJG_COLOR_COMP_MASK) << AJG_COLOR_DATA_G_SHIFT);

        ajg_model_table_write(AJG_TABLE_LUT3D, set, index, data,
                              round_clip(4096.0 * values[node][2], AJG_COLOR_COMP_MASK));
    }
}
