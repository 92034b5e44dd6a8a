// Band geometry and run iterator for one plane of the source surface
module ajg_walk_plane (
    clk,
    rst_n,
    walk_plane_base_low,
    walk_plane_pitch,
    walk_plane_bpp_log2,
    walk_plane_tiled,
    walk_plane_transposed,
    walk_plane_left,
    walk_plane_right,
    walk_plane_top,
    walk_plane_bottom,
    walk_band_shift_x,
    walk_band_shift_y,
    walk_band_first,
    walk_band_last,
    walk_band_load,
    walk_plane_flush,
    walk_run_ready,
    walk_run_valid,
    walk_run_offset,
    walk_run_beats_m1,
    walk_run_x,
    walk_run_y,
    walk_run_last
);

  /* verilator lint_off UNUSEDPARAM */
  // Shared constants, most of them unused here
  `include "ajg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam OFFSET_W = 32;  // base bits 30:0 plus the byte offset in the surface
  localparam BASE_LOW_W = OFFSET_W - 1;
  localparam HALF_W = OFFSET_W / 2;
  localparam MUL_A_W = 4;  // the row count is multiplied in four slices
  localparam MUL_B_W = 3;
  localparam MUL_C_W = 3;
  localparam MUL_D_W = AJG_COORD_W - MUL_A_W - MUL_B_W - MUL_C_W;
  localparam MUL_B_SHIFT = MUL_A_W;
  localparam MUL_C_SHIFT = MUL_B_SHIFT + MUL_B_W;
  localparam MUL_D_SHIFT = MUL_C_SHIFT + MUL_C_W;
  localparam BEAT_LOG2 = 5;
  localparam TILE_LOG2 = 5;
  localparam MICRO_LOG2 = 2;
  localparam TILE_INDEX_W = AJG_COORD_W - TILE_LOG2;
  localparam SLAB_INDEX_W = AJG_COORD_W - MICRO_LOG2;
  localparam TILE_BEAT_W = 4;  // beat index inside a micro-tile row of a tile
  localparam [2:0] LAST_SLAB_OF_TILE = 3'd7;
  localparam [2:0] NEXT_TO_LAST_SLAB = 3'd6;
  localparam [AJG_COORD_W-1:0] TILE_SIZE = 13'd32;
  localparam [AJG_COORD_W-1:0] MICRO_SIZE = 13'd4;
  localparam [AJG_COORD_W-1:0] ROW_STEP = 13'd1;

  input clk;
  input rst_n;
  input [BASE_LOW_W-1:0] walk_plane_base_low;
  input [AJG_PITCH_W-1:0] walk_plane_pitch;
  input [1:0] walk_plane_bpp_log2;
  input walk_plane_tiled;
  input walk_plane_transposed;
  input [AJG_COORD_W-1:0] walk_plane_left;  // crop edges, inclusive
  input [AJG_COORD_W-1:0] walk_plane_right;
  input [AJG_COORD_W-1:0] walk_plane_top;
  input [AJG_COORD_W-1:0] walk_plane_bottom;
  input [AJG_COORD_W-1:0] walk_band_shift_x;  // signed, modulo 2^13
  input [AJG_COORD_W-1:0] walk_band_shift_y;
  input [AJG_COORD_W-1:0] walk_band_first;  // band range before the crop clamp
  input [AJG_COORD_W-1:0] walk_band_last;
  input walk_band_load;
  input walk_plane_flush;
  input walk_run_ready;
  output walk_run_valid;
  output [OFFSET_W-1:0] walk_run_offset;
  output [AJG_COORD_W-1:0] walk_run_beats_m1;
  output [AJG_COORD_W-1:0] walk_run_x;
  output [AJG_COORD_W-1:0] walk_run_y;
  output walk_run_last;

  // FRAME CONSTANTS
  reg [AJG_COORD_W-1:0] walk_band_lo_f1;  // crop edges in the band coordinate
  reg [AJG_COORD_W-1:0] walk_band_hi_f1;
  reg [AJG_COORD_W-1:0] walk_cross_lo_f1;  // crop edges across the band
  reg [AJG_COORD_W-1:0] walk_cross_hi_f1;
  reg [OFFSET_W-1:0] walk_tile_row_step_f1;
  reg [OFFSET_W-1:0] walk_tile_step_f1;
  reg [OFFSET_W-1:0] walk_line_step_f1;  // next row or next slab within the tile

  wire [OFFSET_W-1:0] walk_pitch_wide = {{(OFFSET_W - AJG_PITCH_W) {1'b0}}, walk_plane_pitch};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_band_lo_f1       <= {AJG_COORD_W{1'b0}};
      walk_band_hi_f1       <= {AJG_COORD_W{1'b0}};
      walk_cross_lo_f1      <= {AJG_COORD_W{1'b0}};
      walk_cross_hi_f1      <= {AJG_COORD_W{1'b0}};
      walk_tile_row_step_f1 <= {OFFSET_W{1'b0}};
      walk_tile_step_f1     <= {OFFSET_W{1'b0}};
      walk_line_step_f1     <= {OFFSET_W{1'b0}};
    end else begin
      walk_band_lo_f1       <= walk_plane_transposed ? walk_plane_left : walk_plane_top;
      walk_band_hi_f1       <= walk_plane_transposed ? walk_plane_right : walk_plane_bottom;
      walk_cross_lo_f1      <= walk_plane_transposed ? walk_plane_top : walk_plane_left;
      walk_cross_hi_f1      <= walk_plane_transposed ? walk_plane_bottom : walk_plane_right;
      // From the last slab of a tile row to the first of the next one.
      walk_tile_row_step_f1 <= (walk_pitch_wide << TILE_LOG2) - (32'd896 << walk_plane_bpp_log2);
      walk_tile_step_f1     <= 32'd1024 << walk_plane_bpp_log2;
      walk_line_step_f1     <= walk_plane_tiled ? 32'd128 << walk_plane_bpp_log2 : walk_pitch_wide;
    end
  end

  // BAND EDGES
  // The band is clamped to the unshifted crop and then moved by the band
  // shift, so every coordinate from here on is a fetched source position.
  // The commit checks keep it within 0 to 8191, so the sum needs no carry
  // out.
  reg [AJG_COORD_W-1:0] walk_xa_s1;
  reg [AJG_COORD_W-1:0] walk_xb_s1;
  reg [AJG_COORD_W-1:0] walk_ya_s1;
  reg [AJG_COORD_W-1:0] walk_yb_s1;
  reg walk_band_miss_s1;  // band range outside the crop, no run

  wire [AJG_COORD_W-1:0] walk_band_start_coord = walk_band_first < walk_band_lo_f1 ?
      walk_band_lo_f1 : walk_band_first;
  wire [AJG_COORD_W-1:0] walk_band_end_coord = walk_band_last > walk_band_hi_f1 ?
      walk_band_hi_f1 : walk_band_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_xa_s1 <= {AJG_COORD_W{1'b0}};
      walk_xb_s1 <= {AJG_COORD_W{1'b0}};
      walk_ya_s1 <= {AJG_COORD_W{1'b0}};
      walk_yb_s1 <= {AJG_COORD_W{1'b0}};
    end else begin
      walk_xa_s1 <= (walk_plane_transposed ? walk_band_start_coord : walk_cross_lo_f1) +
          walk_band_shift_x;
      walk_xb_s1 <= (walk_plane_transposed ? walk_band_end_coord : walk_cross_hi_f1) +
          walk_band_shift_x;
      walk_ya_s1 <= (walk_plane_transposed ? walk_cross_lo_f1 : walk_band_start_coord) +
          walk_band_shift_y;
      walk_yb_s1 <= (walk_plane_transposed ? walk_cross_hi_f1 : walk_band_end_coord) +
          walk_band_shift_y;
    end
  end

  // Only the overlay's footprint can miss a band. A base crop meets every
  // band of its frame.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) walk_band_miss_s1 <= 1'b0;
    else walk_band_miss_s1 <= walk_band_first > walk_band_hi_f1 || walk_band_last < walk_band_lo_f1;
  end

  // BEATS, TILES AND SLABS
  reg [AJG_COORD_W-1:0] walk_col_first_s2;  // LINEAR beat index within the row
  reg [AJG_COORD_W-1:0] walk_col_last_s2;
  reg [TILE_INDEX_W-1:0] walk_tile_first_s2;
  reg [TILE_INDEX_W-1:0] walk_tile_last_s2;
  reg [2:0] walk_micro_first_s2;
  reg [2:0] walk_micro_last_s2;
  reg [SLAB_INDEX_W-1:0] walk_slab_first_s2;
  reg [SLAB_INDEX_W-1:0] walk_slab_last_s2;
  reg [AJG_COORD_W-1:0] walk_row_first_s2;
  reg [AJG_COORD_W-1:0] walk_row_last_s2;
  reg [AJG_COORD_W-1:0] walk_mul_rows_s2;

  wire [2:0] walk_beat_shift = 3'd5 - {1'b0, walk_plane_bpp_log2};  // elements per beat, log2

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_col_first_s2   <= {AJG_COORD_W{1'b0}};
      walk_col_last_s2    <= {AJG_COORD_W{1'b0}};
      walk_tile_first_s2  <= {TILE_INDEX_W{1'b0}};
      walk_tile_last_s2   <= {TILE_INDEX_W{1'b0}};
      walk_micro_first_s2 <= 3'd0;
      walk_micro_last_s2  <= 3'd0;
      walk_slab_first_s2  <= {SLAB_INDEX_W{1'b0}};
      walk_slab_last_s2   <= {SLAB_INDEX_W{1'b0}};
      walk_row_first_s2   <= {AJG_COORD_W{1'b0}};
      walk_row_last_s2    <= {AJG_COORD_W{1'b0}};
      walk_mul_rows_s2    <= {AJG_COORD_W{1'b0}};
    end else begin
      walk_col_first_s2 <= walk_xa_s1 >> walk_beat_shift;
      walk_col_last_s2 <= walk_xb_s1 >> walk_beat_shift;
      walk_tile_first_s2 <= walk_xa_s1[AJG_COORD_W-1:TILE_LOG2];
      walk_tile_last_s2 <= walk_xb_s1[AJG_COORD_W-1:TILE_LOG2];
      walk_micro_first_s2 <= walk_xa_s1[TILE_LOG2-1:MICRO_LOG2];
      walk_micro_last_s2 <= walk_xb_s1[TILE_LOG2-1:MICRO_LOG2];
      walk_slab_first_s2 <= walk_ya_s1[AJG_COORD_W-1:MICRO_LOG2];
      walk_slab_last_s2 <= walk_yb_s1[AJG_COORD_W-1:MICRO_LOG2];
      walk_row_first_s2 <= walk_ya_s1;
      walk_row_last_s2 <= walk_yb_s1;
      walk_mul_rows_s2    <= walk_plane_tiled ?
          {{TILE_LOG2{1'b0}}, walk_ya_s1[AJG_COORD_W-1:TILE_LOG2]} : walk_ya_s1;
    end
  end

  // RUN SHAPES AND ROW PRODUCT
  // Rows (LINEAR) or tile rows (TILE32) times PITCH, as four partial products
  reg [MUL_A_W+AJG_PITCH_W-1:0] walk_product_a_s3;
  reg [MUL_B_W+AJG_PITCH_W-1:0] walk_product_b_s3;
  reg [MUL_C_W+AJG_PITCH_W-1:0] walk_product_c_s3;
  reg [MUL_D_W+AJG_PITCH_W-1:0] walk_product_d_s3;
  reg [OFFSET_W-1:0] walk_col_part_s3;
  reg [AJG_COORD_W-1:0] walk_lines_m1_s3;
  reg [TILE_INDEX_W-1:0] walk_tiles_m1_s3;
  reg [AJG_COORD_W-1:0] walk_linear_beats_m1_s3;
  reg [TILE_BEAT_W-1:0] walk_tile_both_m1_s3;  // run beats minus one by tile position
  reg [TILE_BEAT_W-1:0] walk_tile_head_m1_s3;
  reg [TILE_BEAT_W-1:0] walk_tile_tail_m1_s3;
  reg [TILE_BEAT_W-1:0] walk_tile_full_m1_s3;
  reg [TILE_BEAT_W-1:0] walk_tile_head_beat_s3;
  reg [AJG_COORD_W-1:0] walk_x_first_s3;
  reg [AJG_COORD_W-1:0] walk_tile_x_first_s3;
  reg [AJG_COORD_W-1:0] walk_y_first_s3;
  reg [2:0] walk_slab_phase_s3;

  // A micro-tile is 16 << bpp_log2 bytes, so a beat holds two micro-tiles
  // (NV12 luma), one, or half of one.
  reg [TILE_BEAT_W-1:0] walk_head_beat;
  reg [TILE_BEAT_W-1:0] walk_tail_beat;
  reg [TILE_BEAT_W-1:0] walk_full_beat;
  reg [TILE_LOG2-1:0] walk_head_x_in_tile;

  always @(*) begin
    case (walk_plane_bpp_log2)
      2'd0: begin
        walk_head_beat      = {2'b00, walk_micro_first_s2[2:1]};
        walk_tail_beat      = {2'b00, walk_micro_last_s2[2:1]};
        walk_full_beat      = 4'd3;
        walk_head_x_in_tile = {walk_micro_first_s2[2:1], 3'b000};
      end
      2'd1: begin
        walk_head_beat      = {1'b0, walk_micro_first_s2};
        walk_tail_beat      = {1'b0, walk_micro_last_s2};
        walk_full_beat      = 4'd7;
        walk_head_x_in_tile = {walk_micro_first_s2, 2'b00};
      end
      default: begin
        walk_head_beat      = {walk_micro_first_s2, 1'b0};
        walk_tail_beat      = {walk_micro_last_s2, 1'b1};
        walk_full_beat      = 4'd15;
        walk_head_x_in_tile = {walk_micro_first_s2, 2'b00};
      end
    endcase
  end

  wire [AJG_COORD_W-1:0] walk_tile_x_first = {walk_tile_first_s2, {TILE_LOG2{1'b0}}};
  wire [AJG_COORD_W-1:0] walk_linear_x = walk_col_first_s2 << walk_beat_shift;
  wire [OFFSET_W-1:0] walk_tile_col_bytes = {{(OFFSET_W - TILE_INDEX_W) {1'b0}}, walk_tile_first_s2}
      << ({2'b00, walk_plane_bpp_log2} + 4'd10);
  wire [OFFSET_W-1:0] walk_slab_bytes = {{(OFFSET_W - 3) {1'b0}}, walk_slab_first_s2[2:0]} <<
      ({2'b00, walk_plane_bpp_log2} + 4'd7);
  wire [OFFSET_W-1:0] walk_col_part = walk_plane_tiled ? (walk_tile_col_bytes | walk_slab_bytes) :
      {{(OFFSET_W - AJG_COORD_W - BEAT_LOG2) {1'b0}}, walk_col_first_s2, {BEAT_LOG2{1'b0}}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_product_a_s3       <= {(MUL_A_W + AJG_PITCH_W) {1'b0}};
      walk_product_b_s3       <= {(MUL_B_W + AJG_PITCH_W) {1'b0}};
      walk_product_c_s3       <= {(MUL_C_W + AJG_PITCH_W) {1'b0}};
      walk_product_d_s3       <= {(MUL_D_W + AJG_PITCH_W) {1'b0}};
      walk_col_part_s3        <= {OFFSET_W{1'b0}};
      walk_lines_m1_s3        <= {AJG_COORD_W{1'b0}};
      walk_tiles_m1_s3        <= {TILE_INDEX_W{1'b0}};
      walk_linear_beats_m1_s3 <= {AJG_COORD_W{1'b0}};
      walk_tile_both_m1_s3    <= {TILE_BEAT_W{1'b0}};
      walk_tile_head_m1_s3    <= {TILE_BEAT_W{1'b0}};
      walk_tile_tail_m1_s3    <= {TILE_BEAT_W{1'b0}};
      walk_tile_full_m1_s3    <= {TILE_BEAT_W{1'b0}};
      walk_tile_head_beat_s3  <= {TILE_BEAT_W{1'b0}};
      walk_x_first_s3         <= {AJG_COORD_W{1'b0}};
      walk_tile_x_first_s3    <= {AJG_COORD_W{1'b0}};
      walk_y_first_s3         <= {AJG_COORD_W{1'b0}};
      walk_slab_phase_s3      <= 3'd0;
    end else begin
      walk_product_a_s3 <= walk_mul_rows_s2[MUL_A_W-1:0] * walk_plane_pitch;
      walk_product_b_s3 <= walk_mul_rows_s2[MUL_C_SHIFT-1:MUL_B_SHIFT] * walk_plane_pitch;
      walk_product_c_s3 <= walk_mul_rows_s2[MUL_D_SHIFT-1:MUL_C_SHIFT] * walk_plane_pitch;
      walk_product_d_s3 <= walk_mul_rows_s2[AJG_COORD_W-1:MUL_D_SHIFT] * walk_plane_pitch;
      walk_col_part_s3 <= walk_col_part;
      walk_lines_m1_s3 <= walk_plane_tiled ?
          {2'b00, walk_slab_last_s2 - walk_slab_first_s2} : walk_row_last_s2 - walk_row_first_s2;
      walk_tiles_m1_s3 <= walk_plane_tiled ? walk_tile_last_s2 - walk_tile_first_s2 :
          {TILE_INDEX_W{1'b0}};
      walk_linear_beats_m1_s3 <= walk_col_last_s2 - walk_col_first_s2;
      walk_tile_both_m1_s3 <= walk_tail_beat - walk_head_beat;
      walk_tile_head_m1_s3 <= walk_full_beat - walk_head_beat;
      walk_tile_tail_m1_s3 <= walk_tail_beat;
      walk_tile_full_m1_s3 <= walk_full_beat;
      walk_tile_head_beat_s3 <= walk_head_beat;
      walk_x_first_s3 <= walk_plane_tiled ? {walk_tile_first_s2, walk_head_x_in_tile} :
          walk_linear_x;
      walk_tile_x_first_s3 <= walk_tile_x_first;
      walk_y_first_s3 <= walk_plane_tiled ? {walk_slab_first_s2, {MICRO_LOG2{1'b0}}} :
          walk_row_first_s2;
      walk_slab_phase_s3 <= walk_slab_first_s2[2:0];
    end
  end

  // FIRST LINE OFFSET
  // The partial products, the column part and the base are reduced to a sum
  // and a carry word without carry propagation, and the final add is split
  // across two stages at bit 16.
  reg [OFFSET_W-1:0] walk_sum_s4;
  reg [OFFSET_W-1:0] walk_carry_s4;
  reg [HALF_W-1:0] walk_init_low_s5;
  reg walk_init_carry_s5;
  reg [HALF_W-1:0] walk_sum_high_s5;
  reg [HALF_W-1:0] walk_carry_high_s5;
  reg [OFFSET_W-1:0] walk_line_init_s6;

  wire [OFFSET_W-1:0] walk_product_a_wide = {
    {(OFFSET_W - MUL_A_W - AJG_PITCH_W) {1'b0}}, walk_product_a_s3
  };
  wire [OFFSET_W-1:0] walk_product_b_wide = {
    {(OFFSET_W - MUL_B_W - AJG_PITCH_W) {1'b0}}, walk_product_b_s3
  } << MUL_B_SHIFT;
  wire [OFFSET_W-1:0] walk_product_c_wide = {
    {(OFFSET_W - MUL_C_W - AJG_PITCH_W) {1'b0}}, walk_product_c_s3
  } << MUL_C_SHIFT;
  wire [OFFSET_W-1:0] walk_product_d_wide = {
    {(OFFSET_W - MUL_D_W - AJG_PITCH_W) {1'b0}}, walk_product_d_s3
  } << MUL_D_SHIFT;
  wire [OFFSET_W-1:0] walk_term_a = walk_plane_tiled ? walk_product_a_wide << TILE_LOG2 :
      walk_product_a_wide;
  wire [OFFSET_W-1:0] walk_term_b = walk_plane_tiled ? walk_product_b_wide << TILE_LOG2 :
      walk_product_b_wide;
  wire [OFFSET_W-1:0] walk_term_c = walk_plane_tiled ? walk_product_c_wide << TILE_LOG2 :
      walk_product_c_wide;
  wire [OFFSET_W-1:0] walk_term_d = walk_plane_tiled ? walk_product_d_wide << TILE_LOG2 :
      walk_product_d_wide;
  wire [OFFSET_W-1:0] walk_term_base = {1'b0, walk_plane_base_low};

  // Carry-save tree, three rows of full adders deep
  wire [OFFSET_W-1:0] walk_csa_sum_1 = walk_term_a ^ walk_term_b ^ walk_term_c;
  wire [OFFSET_W-1:0] walk_csa_carry_1 = ((walk_term_a & walk_term_b) |
      (walk_term_a & walk_term_c) | (walk_term_b & walk_term_c)) << 1;
  wire [OFFSET_W-1:0] walk_csa_sum_2 = walk_term_d ^ walk_col_part_s3 ^ walk_term_base;
  wire [OFFSET_W-1:0] walk_csa_carry_2 = ((walk_term_d & walk_col_part_s3) |
      (walk_term_d & walk_term_base) | (walk_col_part_s3 & walk_term_base)) << 1;
  wire [OFFSET_W-1:0] walk_csa_sum_3 = walk_csa_sum_1 ^ walk_csa_carry_1 ^ walk_csa_sum_2;
  wire [OFFSET_W-1:0] walk_csa_carry_3 = ((walk_csa_sum_1 & walk_csa_carry_1) |
      (walk_csa_sum_1 & walk_csa_sum_2) | (walk_csa_carry_1 & walk_csa_sum_2)) << 1;
  wire [OFFSET_W-1:0] walk_csa_sum_4 = walk_csa_sum_3 ^ walk_csa_carry_3 ^ walk_csa_carry_2;
  wire [OFFSET_W-1:0] walk_csa_carry_4 = ((walk_csa_sum_3 & walk_csa_carry_3) |
      (walk_csa_sum_3 & walk_csa_carry_2) | (walk_csa_carry_3 & walk_csa_carry_2)) << 1;

  wire [HALF_W:0] walk_init_low = {1'b0, walk_sum_s4[HALF_W-1:0]} +
      {1'b0, walk_carry_s4[HALF_W-1:0]};
  wire [HALF_W-1:0] walk_init_high = walk_sum_high_s5 + walk_carry_high_s5 +
      {{(HALF_W - 1) {1'b0}}, walk_init_carry_s5};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_sum_s4        <= {OFFSET_W{1'b0}};
      walk_carry_s4      <= {OFFSET_W{1'b0}};
      walk_init_low_s5   <= {HALF_W{1'b0}};
      walk_init_carry_s5 <= 1'b0;
      walk_sum_high_s5   <= {HALF_W{1'b0}};
      walk_carry_high_s5 <= {HALF_W{1'b0}};
      walk_line_init_s6  <= {OFFSET_W{1'b0}};
    end else begin
      walk_sum_s4        <= walk_csa_sum_4;
      walk_carry_s4      <= walk_csa_carry_4;
      walk_init_low_s5   <= walk_init_low[HALF_W-1:0];
      walk_init_carry_s5 <= walk_init_low[HALF_W];
      walk_sum_high_s5   <= walk_sum_s4[OFFSET_W-1:HALF_W];
      walk_carry_high_s5 <= walk_carry_s4[OFFSET_W-1:HALF_W];
      walk_line_init_s6  <= {walk_init_high, walk_init_low_s5};
    end
  end

  // RUN ITERATOR
  // Line and tile offsets are held as two 16-bit halves and the carry out of
  // the low half, which the high half adds at the next step. A full 32-bit
  // carry chain in this loop does not meet the clock, and synthesis merges a
  // carry-select form back into one chain.
  reg walk_it_valid_q;
  reg [HALF_W-1:0] walk_it_line_low_q;
  reg [HALF_W-1:0] walk_it_line_high_q;
  reg walk_it_line_carry_q;
  reg [HALF_W-1:0] walk_it_tile_low_q;
  reg [HALF_W-1:0] walk_it_tile_high_q;
  reg walk_it_tile_carry_q;
  reg [AJG_COORD_W-1:0] walk_it_lines_left_q;
  reg [TILE_INDEX_W-1:0] walk_it_tiles_left_q;
  reg [AJG_COORD_W-1:0] walk_it_tile_x_q;
  reg [AJG_COORD_W-1:0] walk_it_y_q;
  reg [2:0] walk_it_phase_q;
  reg walk_it_head_q;  // first tile of the line

  wire walk_it_tail = walk_it_tiles_left_q == {TILE_INDEX_W{1'b0}};
  wire walk_it_line_end = walk_it_lines_left_q == {AJG_COORD_W{1'b0}};
  wire walk_it_take = walk_it_valid_q && walk_run_ready;
  // The next line's step is registered with the slab phase, so the offset adder takes it
  // straight from a register.
  reg [OFFSET_W-1:0] walk_it_step_q;

  wire [HALF_W:0] walk_it_line_low_next = {1'b0, walk_it_line_low_q} +
      {1'b0, walk_it_step_q[HALF_W-1:0]};
  wire [HALF_W-1:0] walk_it_line_high_next = walk_it_line_high_q +
      walk_it_step_q[OFFSET_W-1:HALF_W] + {{(HALF_W - 1) {1'b0}}, walk_it_line_carry_q};
  wire [HALF_W:0] walk_it_tile_low_next = {1'b0, walk_it_tile_low_q} +
      {1'b0, walk_tile_step_f1[HALF_W-1:0]};
  wire [HALF_W-1:0] walk_it_tile_high_next = walk_it_tile_high_q +
      walk_tile_step_f1[OFFSET_W-1:HALF_W] + {{(HALF_W - 1) {1'b0}}, walk_it_tile_carry_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_it_valid_q      <= 1'b0;
      walk_it_line_low_q   <= {HALF_W{1'b0}};
      walk_it_line_high_q  <= {HALF_W{1'b0}};
      walk_it_line_carry_q <= 1'b0;
      walk_it_tile_low_q   <= {HALF_W{1'b0}};
      walk_it_tile_high_q  <= {HALF_W{1'b0}};
      walk_it_tile_carry_q <= 1'b0;
      walk_it_lines_left_q <= {AJG_COORD_W{1'b0}};
      walk_it_tiles_left_q <= {TILE_INDEX_W{1'b0}};
      walk_it_tile_x_q     <= {AJG_COORD_W{1'b0}};
      walk_it_y_q          <= {AJG_COORD_W{1'b0}};
      walk_it_phase_q      <= 3'd0;
      walk_it_step_q       <= {OFFSET_W{1'b0}};
      walk_it_head_q       <= 1'b0;
    end else if (walk_plane_flush) begin
      walk_it_valid_q <= 1'b0;
    end else if (walk_band_load) begin
      walk_it_valid_q <= !walk_band_miss_s1;
      walk_it_line_low_q <= walk_line_init_s6[HALF_W-1:0];
      walk_it_line_high_q <= walk_line_init_s6[OFFSET_W-1:HALF_W];
      walk_it_line_carry_q <= 1'b0;
      walk_it_tile_low_q <= walk_line_init_s6[HALF_W-1:0];
      walk_it_tile_high_q <= walk_line_init_s6[OFFSET_W-1:HALF_W];
      walk_it_tile_carry_q <= 1'b0;
      walk_it_lines_left_q <= walk_lines_m1_s3;
      walk_it_tiles_left_q <= walk_tiles_m1_s3;
      walk_it_tile_x_q <= walk_tile_x_first_s3;
      walk_it_y_q <= walk_y_first_s3;
      walk_it_phase_q <= walk_slab_phase_s3;
      walk_it_step_q       <= (walk_plane_tiled && (walk_slab_phase_s3 == LAST_SLAB_OF_TILE)) ?
          walk_tile_row_step_f1 : walk_line_step_f1;
      walk_it_head_q <= 1'b1;
    end else if (walk_it_take) begin
      if (!walk_it_tail) begin
        walk_it_tiles_left_q <= walk_it_tiles_left_q - 1'b1;
        walk_it_tile_low_q   <= walk_it_tile_low_next[HALF_W-1:0];
        walk_it_tile_high_q  <= walk_it_tile_high_next;
        walk_it_tile_carry_q <= walk_it_tile_low_next[HALF_W];
        walk_it_tile_x_q     <= walk_it_tile_x_q + TILE_SIZE;
        walk_it_head_q       <= 1'b0;
      end else if (!walk_it_line_end) begin
        walk_it_lines_left_q <= walk_it_lines_left_q - 1'b1;
        walk_it_line_low_q <= walk_it_line_low_next[HALF_W-1:0];
        walk_it_line_high_q <= walk_it_line_high_next;
        walk_it_line_carry_q <= walk_it_line_low_next[HALF_W];
        walk_it_tile_low_q <= walk_it_line_low_next[HALF_W-1:0];
        walk_it_tile_high_q <= walk_it_line_high_next;
        walk_it_tile_carry_q <= walk_it_line_low_next[HALF_W];
        walk_it_tiles_left_q <= walk_tiles_m1_s3;
        walk_it_tile_x_q <= walk_tile_x_first_s3;
        walk_it_y_q <= walk_it_y_q + (walk_plane_tiled ? MICRO_SIZE : ROW_STEP);
        walk_it_phase_q <= walk_it_phase_q + 1'b1;
        walk_it_step_q       <= (walk_plane_tiled && (walk_it_phase_q == NEXT_TO_LAST_SLAB)) ?
            walk_tile_row_step_f1 : walk_line_step_f1;
        walk_it_head_q <= 1'b1;
      end else begin
        walk_it_valid_q <= 1'b0;
      end
    end
  end

  // RUN OUTPUT
  reg [TILE_BEAT_W-1:0] walk_run_tile_beats_m1;

  always @(*) begin
    case ({
      walk_it_head_q, walk_it_tail
    })
      2'b11:   walk_run_tile_beats_m1 = walk_tile_both_m1_s3;
      2'b10:   walk_run_tile_beats_m1 = walk_tile_head_m1_s3;
      2'b01:   walk_run_tile_beats_m1 = walk_tile_tail_m1_s3;
      default: walk_run_tile_beats_m1 = walk_tile_full_m1_s3;
    endcase
  end

  // Tile offsets are aligned to a micro-tile row, so the head beat is ORed in.
  wire [HALF_W-1:0] walk_run_head_bytes = walk_it_head_q ?
      {{(HALF_W - BEAT_LOG2 - TILE_BEAT_W) {1'b0}}, walk_tile_head_beat_s3, {BEAT_LOG2{1'b0}}} :
      {HALF_W{1'b0}};
  wire [HALF_W-1:0] walk_run_line_high = walk_it_line_high_q +
      {{(HALF_W - 1) {1'b0}}, walk_it_line_carry_q};
  wire [HALF_W-1:0] walk_run_tile_high = walk_it_tile_high_q +
      {{(HALF_W - 1) {1'b0}}, walk_it_tile_carry_q};

  assign walk_run_valid = walk_it_valid_q;
  assign walk_run_offset = walk_plane_tiled ?
      {walk_run_tile_high, walk_it_tile_low_q | walk_run_head_bytes} :
      {walk_run_line_high, walk_it_line_low_q};
  assign walk_run_beats_m1 = walk_plane_tiled ?
      {{(AJG_COORD_W - TILE_BEAT_W) {1'b0}}, walk_run_tile_beats_m1} : walk_linear_beats_m1_s3;
  assign walk_run_x = walk_it_head_q ? walk_x_first_s3 : walk_it_tile_x_q;
  assign walk_run_y = walk_it_y_q;
  assign walk_run_last = walk_it_tail && walk_it_line_end;

endmodule
