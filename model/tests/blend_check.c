#include <math.h>
#include <stdio.h>

#include "../ajg_tables.h"
#include "../../sw/ajg_regs.h"

#define CODE_MAX     1023
#define LINEAR_MAX   65535
#define WEIGHT_FULL  65536
#define N_MAX        (1023 * 255)
#define ALPHA_CODES  (256 + 4 + 1)
#define EXTRA_VALUES 12

struct alpha_code {
    const char *format;
    int a10;
    int a8;
};

static int failures;
static struct alpha_code codes[ALPHA_CODES];
static int linear_values[32];
static int linear_count;

static void expect(int condition, const char *what)
{
    if (!condition) {
        printf("blend_check: FAIL %s\n", what);
        failures++;
    }
}

static void verdict(const char *what, double worst, double limit)
{
    int pass = worst <= limit;

    printf("blend_check: %-58s worst %.4f LSB%s\n", what, worst, pass ? "" : " FAIL");
    if (!pass)
        failures++;
}

static unsigned random_state = 0x2545F491u;

static unsigned random_word(void)
{
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state;
}

/* ALPHA CODES */
/* Every alpha each overlay format can carry, through the model's widening,
   with the widening itself checked against the bit replication rule */
static void collect_codes(void)
{
    unsigned a, count = 0;
    int wrong = 0;

    for (a = 0; a < 256; a++) {
        int element = (int)((a << 24) | 0x123456u);
        int a10 = ajg_overlay_alpha10(AJG_FMT_ARGB8888, element);
        int a8 = ajg_overlay_alpha8(AJG_FMT_ARGB8888, element);

        wrong += a10 != (int)((a << 2) | (a >> 6)) || a8 != (int)a;
        codes[count++] = (struct alpha_code){"ARGB8888", a10, a8};
    }
    for (a = 0; a < 4; a++) {
        int element = (int)((a << 30) | 0x0ABCDEFu);
        int a10 = ajg_overlay_alpha10(AJG_FMT_ARGB2101010, element);
        int a8 = ajg_overlay_alpha8(AJG_FMT_ARGB2101010, element);
        unsigned five = (a << 8) | (a << 6) | (a << 4) | (a << 2) | a;
        unsigned four = (a << 6) | (a << 4) | (a << 2) | a;

        wrong += a10 != (int)five || a8 != (int)four;
        codes[count++] = (struct alpha_code){"ARGB2101010", a10, a8};
    }
    codes[count++] = (struct alpha_code){"RGB565", ajg_overlay_alpha10(AJG_FMT_RGB565, 0xFFFF),
                                         ajg_overlay_alpha8(AJG_FMT_RGB565, 0xFFFF)};
    wrong += codes[count - 1].a10 != CODE_MAX || codes[count - 1].a8 != 255;
    expect(wrong == 0, "alpha widening by bit replication");
    printf("blend_check: %u alpha codes from the three overlay formats\n", count);
}

static void collect_values(void)
{
    static const int fixed[] = {0, 1, 2, 63, 64, 255, 4096, 32767, 32768, 32769, 65471, 65472, 65534,
                                LINEAR_MAX};
    unsigned i;

    for (i = 0; i < sizeof fixed / sizeof fixed[0]; i++)
        linear_values[linear_count++] = fixed[i];
    for (i = 0; i < EXTRA_VALUES; i++)
        linear_values[linear_count++] = (int)(random_word() % (LINEAR_MAX + 1));
}

/* WEIGHT */
/* w must be 65536 n / (1023 * 255) rounded half up for every n that a 10-bit
   alpha and a plane alpha can make. Two products that no pair makes
   (122,784 and 127,883) lie within 2e-5 of a half and round down. */
static void check_weight(void)
{
    static unsigned char made[N_MAX + 1];
    long long n;
    int a10, plane_alpha, wrong = 0, unmade_off = 0;

    for (a10 = 0; a10 <= CODE_MAX; a10++)
        for (plane_alpha = 0; plane_alpha < 256; plane_alpha++)
            made[a10 * plane_alpha] = 1;
    for (n = 0; n <= N_MAX; n++) {
        long long exact = (2 * WEIGHT_FULL * n + N_MAX) / (2 * N_MAX);

        if (ajg_blend_weight((int)n) == exact)
            continue;
        if (made[n])
            wrong++;
        else
            unmade_off++;
    }
    expect(wrong == 0, "weight equals 65536 n / 260865 rounded half up for every alpha product");
    expect(ajg_blend_weight(0) == 0 && ajg_blend_weight(N_MAX) == WEIGHT_FULL, "weight ends at 0 and 65536");
    printf("blend_check: weight exact for every product a10 * PLANE_ALPHA, %d wrong, "
           "%d values of n that no product makes round the other way\n", wrong, unmade_off);
}

/* BLEND AGAINST DOUBLE PRECISION */
static double blend_double(int overlay, int base, int a10, int plane_alpha)
{
    return base + (overlay - base) * (a10 / 1023.0) * (plane_alpha / 255.0);
}

/* One blend: returns its error and checks the exact extremes */
static double blend_error(int overlay, int base, int a10, int plane_alpha, int *extreme_wrong)
{
    int n = a10 * plane_alpha;
    int y = ajg_blend_linear(overlay, base, ajg_blend_weight(n));

    if (n == 0 && y != base)
        (*extreme_wrong)++;
    if (a10 == CODE_MAX && plane_alpha == 255 && y != overlay)
        (*extreme_wrong)++;
    if (y < 0 || y > LINEAR_MAX)
        (*extreme_wrong)++;
    return fabs(y - blend_double(overlay, base, a10, plane_alpha));
}

static void check_coverage(void)
{
    double worst = 0.0;
    int extreme_wrong = 0;
    unsigned code, i, j;
    int plane_alpha;

    for (code = 0; code < ALPHA_CODES; code++)
        for (plane_alpha = 0; plane_alpha < 256; plane_alpha++)
            for (i = 0; i < (unsigned)linear_count; i++)
                for (j = 0; j < (unsigned)linear_count; j++) {
                    double error = blend_error(linear_values[i], linear_values[j], codes[code].a10,
                                               plane_alpha, &extreme_wrong);
                    if (error > worst)
                        worst = error;
                }
    verdict("coverage blend against double precision", worst, 1.0);
    expect(extreme_wrong == 0, "coverage: zero weight gives the base, full alpha the overlay");
    printf("blend_check: coverage extremes %s over %d x %d linear values\n",
           extreme_wrong ? "WRONG" : "exact", linear_count, linear_count);
}

/* UN-PREMULTIPLY */
static void check_unpremultiply(void)
{
    int c, a8, wrong = 0;

    for (a8 = 0; a8 < 256; a8++)
        for (c = 0; c <= CODE_MAX; c++) {
            double exact = a8 ? floor(c * 255.0 / a8 + 0.5) : 0.0;
            int want = exact > CODE_MAX ? CODE_MAX : (int)exact;

            if (ajg_overlay_unpremultiply(c, a8) != want) {
                if (wrong < 4)
                    printf("blend_check: un-premultiply of %d at alpha %d gives %d, double gives %d\n", c, a8,
                           ajg_overlay_unpremultiply(c, a8), want);
                wrong++;
            }
        }
    expect(wrong == 0, "un-premultiply equals c * 255 / a8 rounded half up, limited to 1023");
    printf("blend_check: un-premultiply exact for every code and 8-bit alpha, %d wrong\n", wrong);
}

/* Premultiplied blend: the overlay's linear value is that of its
   un-premultiplied code, through identity or sRGB degamma */
static void check_premultiplied(void)
{
    static const int stored[] = {0, 1, 2, 100, 511, 512, 700, 1000, 1022, CODE_MAX};
    double worst = 0.0;
    int extreme_wrong = 0;
    unsigned code, i, j, curve;
    int plane_alpha;

    ajg_load_degamma(1, AJG_CURVE_SRGB);
    for (curve = 0; curve < 2; curve++)
        for (code = 0; code < ALPHA_CODES; code++)
            for (plane_alpha = 0; plane_alpha < 256; plane_alpha++)
                for (i = 0; i < sizeof stored / sizeof stored[0] + 2; i++) {
                    int c = i < sizeof stored / sizeof stored[0] ? stored[i] : (int)(random_word() % 1024);
                    int straight = ajg_overlay_unpremultiply(c, codes[code].a8);
                    int overlay = curve ? ajg_color_degamma(1, 0, straight) : straight << 6;

                    for (j = 0; j < (unsigned)linear_count; j++) {
                        double error = blend_error(overlay, linear_values[j], codes[code].a10, plane_alpha,
                                                   &extreme_wrong);
                        if (error > worst)
                            worst = error;
                    }
                }
    verdict("premultiplied blend against double precision", worst, 1.0);
    expect(extreme_wrong == 0, "premultiplied: zero weight gives the base, full alpha the overlay");
    printf("blend_check: premultiplied extremes %s\n", extreme_wrong ? "WRONG" : "exact");
}

/* PIXEL PATH */
/* The 10-bit pixel of ajg_color_blend against the linear steps, with every
   stage off (y = c << 6, then y >> 4 and (z + 2) >> 2) */
static unsigned component(int pixel, unsigned c)
{
    return ((unsigned)pixel >> (20 - 10 * c)) & CODE_MAX;
}

static void check_pixel_path(void)
{
    int wrong = 0, transparent_wrong = 0, opaque_wrong = 0;
    unsigned i, c;

    for (i = 0; i < 200000; i++) {
        int base = (int)(random_word() & AJG_COLOR_MASK);
        int overlay = (int)(random_word() & AJG_COLOR_MASK);
        int n = (int)(random_word() % (N_MAX + 1));
        int weight = ajg_blend_weight(n);
        int pixel = ajg_color_blend(0, base, overlay, n);

        for (c = 0; c < 3; c++) {
            int y = ajg_blend_linear((int)component(overlay, c) << 6, (int)component(base, c) << 6, weight);
            int code = ((y >> 4) + 2) >> 2;

            wrong += (int)component(pixel, c) != (code > CODE_MAX ? CODE_MAX : code);
        }
        transparent_wrong += ajg_color_blend(0, base, overlay, 0) != base;
        opaque_wrong += ajg_color_blend(0, base, overlay, N_MAX) != overlay;
    }
    expect(wrong == 0, "pixel blend with the stages off follows the linear steps");
    expect(transparent_wrong == 0, "a transparent overlay passes the base pixel on");
    expect(opaque_wrong == 0, "an opaque overlay with the stages off shows its own pixel");
}

int main(void)
{
    collect_codes();
    collect_values();
    check_weight();
    check_coverage();
    check_unpremultiply();
    check_premultiplied();
    check_pixel_path();

    if (failures) {
        printf("blend_check: FAIL, %d checks failed\n", failures);
        return 1;
    }
    printf("blend_check: PASS\n");
    return 0;
}
