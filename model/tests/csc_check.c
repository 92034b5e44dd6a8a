#include <math.h>
#include <stdio.h>
#include <stdlib.h>

#include "../ajg_model.h"

struct standard {
    const char *name;
    double kr, kb;
    int limited;
};

struct sweep {
    const char *name;
    int luma_low, luma_high, luma_step;
    int chroma_low, chroma_high, chroma_step;
};

static const struct standard standards[4] = {
    {"BT.709 limited", 0.2126, 0.0722, 1},
    {"BT.709 full", 0.2126, 0.0722, 0},
    {"BT.2020 limited", 0.2627, 0.0593, 1},
    {"BT.2020 full", 0.2627, 0.0593, 0},
};

static int grid(int low, int high, int step, int *values)
{
    int count = 0;
    int value;

    for (value = low; value < high; value += step)
        values[count++] = value;
    values[count++] = high;
    return count;
}

static int round_clip(double value)
{
    double r = floor(value + 0.5);

    return r < 0.0 ? 0 : r > 1023.0 ? 1023 : (int)r;
}

static int distance(int a, int b)
{
    return a > b ? a - b : b - a;
}

static int run(unsigned mode, const struct sweep *sweep)
{
    static int lumas[1025], chromas[1025];
    const struct standard *s = &standards[mode];
    double kg = 1.0 - s->kr - s->kb;
    double rv = 2.0 * (1.0 - s->kr);
    double bu = 2.0 * (1.0 - s->kb);
    double gu = 2.0 * s->kb * (1.0 - s->kb) / kg;
    double gv = 2.0 * s->kr * (1.0 - s->kr) / kg;
    double luma_scale = s->limited ? 1023.0 / 876.0 : 1.0;
    double chroma_scale = s->limited ? 1023.0 / 896.0 : 1.0;
    int luma_offset = s->limited ? 64 : 0;
    int luma_count = grid(sweep->luma_low, sweep->luma_high, sweep->luma_step, lumas);
    int chroma_count = grid(sweep->chroma_low, sweep->chroma_high, sweep->chroma_step, chromas);
    int worst = 0, worst_y = 0, worst_cb = 0, worst_cr = 0;
    int i, j, k;

    for (i = 0; i < luma_count; i++) {
        double luma = (lumas[i] - luma_offset) * luma_scale;

        for (j = 0; j < chroma_count; j++) {
            double u = (chromas[j] - 512) * chroma_scale;

            for (k = 0; k < chroma_count; k++) {
                double v = (chromas[k] - 512) * chroma_scale;
                int r, g, b, d;

                ajg_csc(mode, lumas[i], chromas[j], chromas[k], &r, &g, &b);
                d = distance(r, round_clip(luma + rv * v));
                if (distance(g, round_clip(luma - gu * u - gv * v)) > d)
                    d = distance(g, round_clip(luma - gu * u - gv * v));
                if (distance(b, round_clip(luma + bu * u)) > d)
                    d = distance(b, round_clip(luma + bu * u));
                if (d > worst) {
                    worst = d;
                    worst_y = lumas[i];
                    worst_cb = chromas[j];
                    worst_cr = chromas[k];
                }
            }
        }
    }

    printf("csc_check: CSC_MODE %u %-15s %-10s %4d x %4d x %4d points, worst %d LSB (Y %d, Cb %d, Cr %d)\n",
           mode, s->name, sweep->name, luma_count, chroma_count, chroma_count,
           worst, worst_y, worst_cb, worst_cr);
    return worst;
}

int main(int argc, char **argv)
{
    int chroma_step = argc > 1 ? atoi(argv[1]) : 4;
    int worst = 0;
    unsigned mode;

    if (chroma_step < 1)
        chroma_step = 1;

    for (mode = 0; mode < 4; mode++) {
        int limited = standards[mode].limited;
        struct sweep legal = {"legal", limited ? 64 : 0, limited ? 940 : 1023, 1,
                              limited ? 64 : 0, limited ? 960 : 1023, chroma_step};
        struct sweep codes = {"all codes", 0, 1023, 4, 0, 1023, 4};
        int d;

        d = run(mode, &legal);
        if (d > worst)
            worst = d;
        d = run(mode, &codes);
        if (d > worst)
            worst = d;
    }

    printf("csc_check: %s, worst difference %d LSB at 10 bits (limit 1)\n",
           worst <= 1 ? "PASS" : "FAIL", worst);
    return worst <= 1 ? 0 : 1;
}
