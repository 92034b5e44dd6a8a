#ifndef AJG_MODEL_H
#define AJG_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* DPI-C */
void ajg_mem_clear(void);
void ajg_mem_write8(long long addr, int value);
int  ajg_mem_read32(long long addr);
void ajg_model_reset(void);
void ajg_model_set(int offset, int value);
void ajg_model_fill_image(int seed);
int  ajg_model_pixel(int x, int y);
int  ajg_model_frame_crc(void);
unsigned int ajg_crc_pixel(unsigned int state, int pixel);

/* Per-band shift. Each band takes a raw SHIFT word (dy in 31:16, dx in 15:0,
   signed), and the model applies SHIFT_EN, SHIFT_MAX and FMT of its own
   registers to it. A band never given a word takes zero, as does every band
   after ajg_model_reset, and the SHIFT register itself has no effect on the
   frame. ajg_model_shift_latched returns
   the word that SHIFT_STATUS shows for a raw SHIFT word. */
void ajg_model_shift_clear(void);
void ajg_model_shift_band(int band, int shift);
int  ajg_model_shift_latched(int shift);

/* Commit checks on the model's register values, as STATUS.REJECT_CAUSE */
int ajg_model_reject_cause(int max_line);

/* Second layer. ajg_model_overlay_built(0) models a block built with
   OVERLAY = 0, whose overlay registers keep OVL_EN alone. The overlay test
   image covers the source rectangle of the overlay registers, and premult
   scales most of its elements by their alpha. */
void ajg_model_overlay_built(int built);
void ajg_model_fill_overlay(int seed, int premult);
int  ajg_overlay_alpha10(int fmt, int element);
int  ajg_overlay_alpha8(int fmt, int element);
int  ajg_overlay_unpremultiply(int c, int a8);
int  ajg_overlay_convert(int fmt, int premult, int element);
int  ajg_blend_weight(int n);
int  ajg_blend_linear(int overlay, int base, int weight);
int  ajg_color_blend(int ctrl, int base, int overlay, int n);

/* Compressed layout (TILE32C). ajg_comp_encode writes the smallest encoding
   of 64 elements into a 256-byte slot and returns its code (7 for raw).
   ajg_comp_decode expands a slot of the given code into 64 elements and
   returns 0, or the ERR_INFO cause of its decode error (2 reserved code, 3
   not well formed), leaving the elements as the slot's raw words then. */
int ajg_comp_encode(unsigned fmt, const uint32_t element[64], uint8_t slot[256]);
int ajg_comp_decode(unsigned fmt, unsigned code, const uint8_t slot[256], uint32_t element[64]);

/* Test content and surfaces. ajg_model_fill_pattern fills the base layer's
   source (layer 0) or the overlay's (layer 1) with a pattern: 0 random
   (incompressible), 1 smooth gradients, 2 solid blocks, 3 blocks of every
   coded length in turn, 4 a random mix of the others. A TILE32C layer is
   written compressed with its header records, which cover every tile the
   layer's crop touches plus a margin of one tile on every side. The margin
   is left out where the pitch or the header pitch has no room for it.
   Layers in other formats than ARGB8888 and ARGB2101010 take the image of
   ajg_model_fill_image or ajg_model_fill_overlay instead. */
void ajg_model_fill_pattern(int layer, int seed, int pattern);
long long ajg_comp_header_addr(int layer, int tx, int ty);
int  ajg_comp_code(int layer, int tx, int ty, int block);
void ajg_comp_set_code(int layer, int tx, int ty, int block, int code);
/* Rewrites the block's payload so that it is not well formed for its code:
   kind 0 a width above its component's, kind 1 widths too wide for the
   coded length. The code is kept, and a raw or reserved block is left as it
   is. */
void ajg_comp_break_block(int layer, int tx, int ty, int block, int kind);

/* Beats a frame reads at the AXI port with the current registers and band
   shifts, by the reads of the specification's Compressed fetch section.
   Only TILE32C layers are counted, and a failed frame reads fewer. */
long long ajg_comp_frame_beats(void);
long long ajg_comp_header_beats(void);
/* Beats the frame's layers would read as TILE32 blocks, 8 for every block
   read, for the savings report */
long long ajg_comp_raw_beats(void);

/* 64 elements whose smallest encoding has exactly the given code (0 to 7),
   drawn from the seed. Returns the code, or -1 for a code out of range. */
int ajg_comp_block_for_code(unsigned fmt, uint64_t seed, unsigned code, uint32_t element[64]);

/* Decoder unit test: one block in a scratch slot. ajg_comp_scratch_fill
   writes a block whose smallest encoding has the wanted code (a random code
   for any value outside 0 to 7), with random bits past a compressed stream,
   and returns its code. Until ajg_comp_scratch_decode, ajg_comp_scratch_element
   returns the block's own elements, after it the decoded ones. */
int  ajg_comp_scratch_fill(int fmt, int seed, int code_wanted);
int  ajg_comp_scratch_word(int index);
void ajg_comp_scratch_set_word(int index, int word);
int  ajg_comp_scratch_decode(int fmt, int code);
int  ajg_comp_scratch_element(int index);

/* One pixel through the converter, from its plane 0 element as stored (an RGB
   pixel or a luma sample) and its upsampled 10-bit Cb and Cr, which the RGB
   formats ignore */
int ajg_model_convert(int fmt, int csc_mode, int element, int cb, int cr);

/* Color tables and stages in the COLOR_TABLE, COLOR_INDEX and COLOR_DATA
   layouts. Fields are masked to their widths, and an index outside the table
   is ignored. */
void ajg_model_table_write(int table, int set, int index, int data, int data_b);
int  ajg_model_table_read(int table, int set, int index);
int  ajg_model_table_read_b(int table, int set, int index);
void ajg_model_table_identity(int table, int set);
int  ajg_color_degamma(int set, int comp, int code);
int  ajg_color_regamma(int set, int comp, int lin);
int  ajg_color_lut3d(int set, int r, int g, int b);
int  ajg_color_pixel(int ctrl, int pixel);

/* Drops the cached frame after any change to registers, memory, tables or shifts */
void ajg_model_invalidate(void);

/* MEMORY */
uint8_t  ajg_mem_peek(uint64_t addr);
void     ajg_mem_poke(uint64_t addr, uint8_t value);
uint64_t ajg_mem_version(void);  /* changes with every write and clear */

/* GEOMETRY */
uint32_t ajg_model_reg(unsigned offset);
unsigned ajg_model_out_w(void);
unsigned ajg_model_out_h(void);
void     ajg_map_window(unsigned rot, int mirror, unsigned width, unsigned height,
                        unsigned u, unsigned v, unsigned *x, unsigned *y);
unsigned ajg_model_overlay_src_w(void);
unsigned ajg_model_overlay_src_h(void);
int      ajg_overlay_source(unsigned u, unsigned v, unsigned *x, unsigned *y);

/* ELEMENTS */
unsigned ajg_element_bytes(unsigned fmt, unsigned plane);
uint64_t ajg_element_addr(unsigned plane, unsigned x, unsigned y);
uint32_t ajg_element_read(unsigned plane, unsigned x, unsigned y);
uint64_t ajg_overlay_addr(unsigned x, unsigned y);
uint32_t ajg_overlay_read(unsigned x, unsigned y);

/* TILE32C SURFACES */
struct ajg_comp_surface {
    uint64_t start;         /* TILE32 base */
    uint64_t pitch;
    uint64_t header;        /* header base */
    uint64_t header_pitch;
    unsigned fmt;
};

/* Fills s for layer 0 (base) or 1 (overlay) and returns 1 when that layer
   is enabled in TILE32C. A TILE32C layer in a format that commit checks 5
   and 12 refuse is read as TILE32. */
int      ajg_comp_layer(int layer, struct ajg_comp_surface *s);
uint32_t ajg_comp_element(const struct ajg_comp_surface *s, unsigned x, unsigned y);
/* Block (bx, by) holds the 16 x 4 elements from (16 bx, 4 by). Element i of
   the block lies at x = 16 bx + 4 (i / 16) + i % 4, y = 4 by + (i / 4) % 4. */
void     ajg_comp_write_block(const struct ajg_comp_surface *s, unsigned bx, unsigned by,
                              const uint32_t element[64]);
/* Test pattern block (see ajg_model_fill_pattern) of a layer's key */
void     ajg_comp_pattern_block(unsigned fmt, uint64_t key, int pattern, unsigned bx, unsigned by,
                                uint32_t element[64]);
/* Bands of the frame, and the box of elements that band b needs in a layer,
   in surface coordinates, or 0 when it needs none */
unsigned ajg_model_band_count(void);
int      ajg_model_band_box(int layer, unsigned band, int box[4]);

/* CONVERSION */
void     ajg_csc(unsigned mode, int y, int cb, int cr, int *r, int *g, int *b);
uint32_t ajg_source_pixel(unsigned x, unsigned y);

/* COLOR TABLES */
unsigned ajg_color_point_input(unsigned point);

/* CRC */
uint32_t ajg_crc_bytes(uint32_t state, const uint8_t *data, unsigned length);

#ifdef __cplusplus
}
#endif

#endif
