#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "../ajg_tables.h"
#include "../../sw/ajg_regs.h"

#define NODES        17
#define CODE_MAX     1023
#define SAMPLES      1000000
#define LIMIT        1.0

/* Fractions at every node of each axis, ties included */
static const unsigned node_fractions[] = {0, 1, 2, 64, 127, 128, 129, 200, 254, 255};

/* The ffmpeg colors: five places in every cell and the top code */
static const unsigned ffmpeg_fractions[] = {0, 37, 128, 201, 255};
#define FFMPEG_AXIS (16 * 5 + 1)
#define FFMPEG_SIDE 729  /* 81 x 81 x 81 pixels as a square image */

static double cube[AJG_CUBE_NODES][3];

/* DOUBLE-PRECISION REFERENCE */

/* Tetrahedral interpolation written as a walk from the cell's low corner
   along the axes in the order of falling fraction. Ties need no rule here,
   because the interpolation is continuous across the tetrahedra. */
static void reference(const unsigned z[3], double out[3])
{
    unsigned cell[3], order[3], node, c, i, j;
    double f[3], weight[4];
    unsigned corner[4];

    for (i = 0; i < 3; i++) {
        double position = z[i] / 256.0;

        cell[i] = (unsigned)position;
        if (cell[i] > NODES - 2)
            cell[i] = NODES - 2;
        f[i] = position - cell[i];
        order[i] = i;
    }
    for (i = 0; i < 3; i++)
        for (j = i + 1; j < 3; j++)
            if (f[order[j]] > f[order[i]]) {
                unsigned t = order[i];

                order[i] = order[j];
                order[j] = t;
            }

    node = (cell[2] * NODES + cell[1]) * NODES + cell[0];
    corner[0] = node;
    for (i = 0; i < 3; i++) {
        unsigned axis = order[i];

        node += axis == 0 ? 1 : axis == 1 ? NODES : NODES * NODES;
        corner[i + 1] = node;
    }
    weight[0] = 1.0 - f[order[0]];
    weight[1] = f[order[0]] - f[order[1]];
    weight[2] = f[order[1]] - f[order[2]];
    weight[3] = f[order[2]];

    for (c = 0; c < 3; c++) {
        out[c] = 0.0;
        for (i = 0; i < 4; i++)
            out[c] += weight[i] * cube[corner[i]][c];
    }
}

/* A fraction t of full scale is 1024 t at 10 bits, limited to the codes */
static double ten_bit(double t)
{
    double value = 1024.0 * t;

    return value < 0.0 ? 0.0 : value > CODE_MAX ? CODE_MAX : value;
}

static unsigned component(int packed, unsigned c)
{
    return ((unsigned)packed >> (20 - 10 * c)) & CODE_MAX;
}

struct worst {
    double difference;
    unsigned z[3];
};

static void compare(struct worst *worst, const unsigned z[3], const double expected[3])
{
    int model = ajg_color_lut3d(0, (int)z[0], (int)z[1], (int)z[2]);
    unsigned c;

    for (c = 0; c < 3; c++) {
        double difference = fabs(component(model, c) - expected[c]);

        if (difference > worst->difference) {
            worst->difference = difference;
            memcpy(worst->z, z, sizeof worst->z);
        }
    }
}

static int load(const char *path)
{
    if (ajg_cube_read(path, cube) != 0)
        return -1;
    ajg_cube_load(0, cube);
    return 0;
}

static const char *base_name(const char *path)
{
    const char *slash = strrchr(path, '/');

    return slash ? slash + 1 : path;
}

static int report(const char *what, const char *path, const struct worst *worst, unsigned long count)
{
    int pass = worst->difference <= LIMIT;

    printf("lut3d_check: %s %-22s %8lu inputs, worst %.3f LSB at (%u, %u, %u)%s\n", what,
           base_name(path), count, worst->difference, worst->z[0], worst->z[1], worst->z[2],
           pass ? "" : " FAIL");
    return pass ? 0 : 1;
}

static uint32_t random_state = 0x2545F491u;

static unsigned random_code(void)
{
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state & 4095;
}

static int check_double(const char *path)
{
    enum { AXIS = 16 * (sizeof node_fractions / sizeof node_fractions[0]) };
    unsigned values[AXIS + 1];
    struct worst worst = {0.0, {0, 0, 0}};
    unsigned long count = 0;
    unsigned n, i, r, g, b, c;
    unsigned z[3];
    double out[3];

    if (load(path) != 0)
        return 1;

    for (n = 0; n < 16; n++)
        for (i = 0; i < sizeof node_fractions / sizeof node_fractions[0]; i++)
            values[n * (AXIS / 16) + i] = n * 256 + node_fractions[i];
    values[AXIS] = 4095;

    for (b = 0; b <= AXIS; b++) {
        for (g = 0; g <= AXIS; g++) {
            for (r = 0; r <= AXIS; r++) {
                z[0] = values[r];
                z[1] = values[g];
                z[2] = values[b];
                reference(z, out);
                for (c = 0; c < 3; c++)
                    out[c] = ten_bit(out[c]);
                compare(&worst, z, out);
                count++;
            }
        }
    }

    for (i = 0; i < SAMPLES; i++) {
        for (c = 0; c < 3; c++)
            z[c] = random_code();
        reference(z, out);
        for (c = 0; c < 3; c++)
            out[c] = ten_bit(out[c]);
        compare(&worst, z, out);
        count++;
    }
    return report("double", path, &worst, count);
}

/* FFMPEG COMPARISON
 *
 * Our LUT puts a 12-bit input z at grid position z / 256 and scales an
 * output fraction t to 1024 t at 10 bits. The ffmpeg lut3d filter on
 * rgb48le puts a 16-bit input v at position 16 v / 65535 and writes an
 * output fraction t as the truncated 65535 t. Each z is therefore sent as
 * v = round(65535 z / 4096), which puts the two positions within 0.00013 of
 * a node (printed below), and an ffmpeg output word o is compared on our
 * scale as 1024 o / 65535, limited to 1023. */
static unsigned ffmpeg_code(unsigned index)
{
    unsigned count = sizeof ffmpeg_fractions / sizeof ffmpeg_fractions[0];

    if (index == 16 * count)
        return 4095;
    return index / count * 256 + ffmpeg_fractions[index % count];
}

static unsigned ffmpeg_word(unsigned z)
{
    return (unsigned)floor(65535.0 * z / 4096.0 + 0.5);
}

static int write_ffmpeg_input(const char *path)
{
    FILE *file = fopen(path, "wb");
    unsigned pixel, c;

    if (!file) {
        fprintf(stderr, "lut3d_check: cannot open %s\n", path);
        return 1;
    }
    for (pixel = 0; pixel < FFMPEG_AXIS * FFMPEG_AXIS * FFMPEG_AXIS; pixel++) {
        unsigned index[3] = {pixel % FFMPEG_AXIS, pixel / FFMPEG_AXIS % FFMPEG_AXIS,
                             pixel / (FFMPEG_AXIS * FFMPEG_AXIS)};

        for (c = 0; c < 3; c++) {
            unsigned word = ffmpeg_word(ffmpeg_code(index[c]));

            fputc((int)(word & 0xFF), file);
            fputc((int)(word >> 8), file);
        }
    }
    if (fclose(file) != 0) {
        fprintf(stderr, "lut3d_check: cannot write %s\n", path);
        return 1;
    }
    printf("%ux%u\n", FFMPEG_SIDE, FFMPEG_SIDE);
    return 0;
}

static int check_ffmpeg(const char *cube_path, const char *output_path)
{
    FILE *file;
    struct worst worst = {0.0, {0, 0, 0}};
    double offset = 0.0;
    unsigned pixel, c, i;
    unsigned z[3];
    double expected[3];
    unsigned char bytes[6];

    if (load(cube_path) != 0)
        return 1;

    for (i = 0; i < FFMPEG_AXIS; i++) {
        unsigned code = ffmpeg_code(i);
        double apart = fabs(16.0 * ffmpeg_word(code) / 65535.0 - code / 256.0);

        if (apart > offset)
            offset = apart;
    }

    file = fopen(output_path, "rb");
    if (!file) {
        fprintf(stderr, "lut3d_check: cannot open %s\n", output_path);
        return 1;
    }
    for (pixel = 0; pixel < FFMPEG_AXIS * FFMPEG_AXIS * FFMPEG_AXIS; pixel++) {
        if (fread(bytes, 1, sizeof bytes, file) != sizeof bytes) {
            fprintf(stderr, "lut3d_check: %s ends at pixel %u\n", output_path, pixel);
            fclose(file);
            return 1;
        }
        z[0] = ffmpeg_code(pixel % FFMPEG_AXIS);
        z[1] = ffmpeg_code(pixel / FFMPEG_AXIS % FFMPEG_AXIS);
        z[2] = ffmpeg_code(pixel / (FFMPEG_AXIS * FFMPEG_AXIS));
        for (c = 0; c < 3; c++)
            expected[c] = ten_bit((bytes[2 * c] | bytes[2 * c + 1] << 8) / 65535.0);
        compare(&worst, z, expected);
    }
    if (fgetc(file) != EOF) {
        fprintf(stderr, "lut3d_check: %s is longer than the input\n", output_path);
        fclose(file);
        return 1;
    }
    fclose(file);

    printf("lut3d_check: positions agree within %.6f of a node\n", offset);
    return report("ffmpeg", cube_path, &worst, (unsigned long)pixel);
}

int main(int argc, char **argv)
{
    int status = 0;
    int i;

    if (argc == 3 && strcmp(argv[1], "--ffmpeg-input") == 0)
        return write_ffmpeg_input(argv[2]);
    if (argc == 4 && strcmp(argv[1], "--ffmpeg-compare") == 0)
        return check_ffmpeg(argv[2], argv[3]);
    if (argc < 2 || argv[1][0] == '-') {
        fprintf(stderr, "usage: lut3d_check CUBE... | --ffmpeg-input RAW | --ffmpeg-compare CUBE RAW\n");
        return 2;
    }

    for (i = 1; i < argc; i++)
        status |= check_double(argv[i]);
    printf("lut3d_check: %s, %d tables against double precision (limit %.0f LSB at 10 bits)\n",
           status ? "FAIL" : "PASS", argc - 1, LIMIT);
    return status;
}
