#ifndef AJG_TABLES_H
#define AJG_TABLES_H

#include "ajg_model.h"

#ifdef __cplusplus
extern "C" {
#endif

#define AJG_CUBE_NODES 4913  /* 17 x 17 x 17, R fastest */

enum ajg_curve {
    AJG_CURVE_IDENTITY,
    AJG_CURVE_SRGB,
    AJG_CURVE_GAMMA24
};

/* Transfer functions on fractions of full scale, code to linear and back */
double ajg_curve_eotf(enum ajg_curve curve, double code);
double ajg_curve_oetf(enum ajg_curve curve, double linear);
int    ajg_curve_by_name(const char *name);

/* Loads R, G and B of one set with the spec's point rounding */
void ajg_load_degamma(int set, enum ajg_curve curve);
void ajg_load_regamma(int set, enum ajg_curve curve);

/* .cube tables: 0 on success, a message on stderr otherwise */
int  ajg_cube_read(const char *path, double values[AJG_CUBE_NODES][3]);
void ajg_cube_load(int set, double values[AJG_CUBE_NODES][3]);

#ifdef __cplusplus
}
#endif

#endif
