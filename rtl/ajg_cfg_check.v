// Commit checks on the shadow registers
module ajg_cfg_check (
    clk,
    rst_n,
    cfg_shadow_buf_sel,
    cfg_shadow_lock_mode,
    cfg_shadow_src0_low,
    cfg_shadow_src1_low,
    cfg_shadow_plane1_low,
    cfg_shadow_pitch_low,
    cfg_shadow_hdr0_low,
    cfg_shadow_hdr1_low,
    cfg_shadow_hdr_pitch_low,
    cfg_shadow_fmt,
    cfg_shadow_layout,
    cfg_shadow_transposed,
    cfg_shadow_out_w,
    cfg_shadow_out_h,
    cfg_shadow_src_x,
    cfg_shadow_src_y,
    cfg_shadow_src_w,
    cfg_shadow_src_h,
    cfg_shadow_win_x,
    cfg_shadow_win_y,
    cfg_shadow_h_total,
    cfg_shadow_h_active_start,
    cfg_shadow_h_active,
    cfg_shadow_v_total,
    cfg_shadow_v_active_start,
    cfg_shadow_v_active,
    cfg_shadow_cadence_num,
    cfg_shadow_cadence_den,
    cfg_shadow_prefetch_line,
    cfg_shadow_latch_line,
    cfg_shadow_shift_en,
    cfg_shadow_shift_max,
    cfg_shadow_ovl_en,
    cfg_shadow_ovl_fmt,
    cfg_shadow_ovl_layout,
    cfg_shadow_ovl_base_low,
    cfg_shadow_ovl_pitch_low,
    cfg_shadow_ovl_hdr_base_low,
    cfg_shadow_ovl_hdr_pitch_low,
    cfg_shadow_ovl_src_x,
    cfg_shadow_ovl_src_y,
    cfg_shadow_ovl_x,
    cfg_shadow_ovl_y,
    cfg_shadow_ovl_w,
    cfg_shadow_ovl_h,
    cfg_check_current,
    cfg_check_cause
);

  /* verilator lint_off UNUSEDPARAM */
  // Shared constants, most of them unused here
  `include "ajg_defs.vh"
  `include "ajg_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter MAX_LINE = 2160;
  parameter OVERLAY = 1;

  localparam TILE_ALIGN_W = 12;  // TILE32 bases on 4 KB
  localparam LINEAR_ALIGN_W = 6;  // LINEAR bases and pitch on 64 bytes
  localparam TILE_PITCH_W = 7;  // TILE32 pitch on 128 bytes
  localparam HDR_ALIGN_W = AJG_HDR_ALIGN_LOG2;  // header bases and pitches on 32 bytes
  localparam LAYOUT_W = 2;
  localparam SUM_W = AJG_COORD_W + 1;
  localparam EDGE_W = AJG_COORD_W + 2;  // origin, size and margin
  localparam [AJG_COORD_W-1:0] MAX_OUT_W = MAX_LINE[AJG_COORD_W-1:0];
  localparam [AJG_COORD_W-1:0] MAX_OUT_H = AJG_MAX_OUT_H[AJG_COORD_W-1:0];
  localparam [AJG_COORD_W-1:0] MIN_H_TOTAL = AJG_MIN_H_TOTAL;
  localparam [AJG_COORD_W-1:0] MIN_H_ACTIVE = 2;
  localparam [1:0] LOCK_RESERVED = 2'd3;
  localparam [EDGE_W-1:0] COORD_LIMIT = 1 << AJG_COORD_W;
  localparam [SUM_W-1:0] SHIFT_LEAD = AJG_SHIFT_LEAD;
  localparam [SUM_W-1:0] OVL_LEAD = AJG_OVL_LEAD;
  localparam [2:0] OVL_FMT_LAST = AJG_FMT_ARGB2101010;
  localparam BUILT = (OVERLAY != 0);

  // Causes of the reset values, so that a COMMIT held through reset is
  // rejected as it would be a cycle later
  localparam [AJG_CHECKS-1:0] RESET_CAUSE = (1 << AJG_CHECK_OUT_W) | (1 << AJG_CHECK_OUT_H)
      | (1 << AJG_CHECK_LINES) | (1 << AJG_CHECK_TIMING);

  input clk;
  input rst_n;
  input cfg_shadow_buf_sel;
  input [1:0] cfg_shadow_lock_mode;
  input [TILE_ALIGN_W-1:0] cfg_shadow_src0_low;
  input [TILE_ALIGN_W-1:0] cfg_shadow_src1_low;
  input [TILE_ALIGN_W-1:0] cfg_shadow_plane1_low;
  input [TILE_PITCH_W-1:0] cfg_shadow_pitch_low;
  input [HDR_ALIGN_W-1:0] cfg_shadow_hdr0_low;
  input [HDR_ALIGN_W-1:0] cfg_shadow_hdr1_low;
  input [HDR_ALIGN_W-1:0] cfg_shadow_hdr_pitch_low;
  input [2:0] cfg_shadow_fmt;
  input [LAYOUT_W-1:0] cfg_shadow_layout;
  input cfg_shadow_transposed;
  input [AJG_COORD_W-1:0] cfg_shadow_out_w;  // staged, so no rotation mux sits before the adds
  input [AJG_COORD_W-1:0] cfg_shadow_out_h;
  input [AJG_COORD_W-1:0] cfg_shadow_src_x;
  input [AJG_COORD_W-1:0] cfg_shadow_src_y;
  input [AJG_COORD_W-1:0] cfg_shadow_src_w;
  input [AJG_COORD_W-1:0] cfg_shadow_src_h;
  input [AJG_COORD_W-1:0] cfg_shadow_win_x;
  input [AJG_COORD_W-1:0] cfg_shadow_win_y;
  input [AJG_COORD_W-1:0] cfg_shadow_h_total;
  input [AJG_COORD_W-1:0] cfg_shadow_h_active_start;
  input [AJG_COORD_W-1:0] cfg_shadow_h_active;
  input [AJG_COORD_W-1:0] cfg_shadow_v_total;
  input [AJG_COORD_W-1:0] cfg_shadow_v_active_start;
  input [AJG_COORD_W-1:0] cfg_shadow_v_active;
  input [AJG_CAD_W-1:0] cfg_shadow_cadence_num;
  input [AJG_CAD_W-1:0] cfg_shadow_cadence_den;
  input [AJG_COORD_W-1:0] cfg_shadow_prefetch_line;
  input [AJG_COORD_W-1:0] cfg_shadow_latch_line;
  input cfg_shadow_shift_en;
  input [AJG_COORD_W-1:0] cfg_shadow_shift_max;
  input cfg_shadow_ovl_en;
  input [2:0] cfg_shadow_ovl_fmt;
  input [LAYOUT_W-1:0] cfg_shadow_ovl_layout;
  input [TILE_ALIGN_W-1:0] cfg_shadow_ovl_base_low;
  input [TILE_PITCH_W-1:0] cfg_shadow_ovl_pitch_low;
  input [HDR_ALIGN_W-1:0] cfg_shadow_ovl_hdr_base_low;
  input [HDR_ALIGN_W-1:0] cfg_shadow_ovl_hdr_pitch_low;
  input [AJG_COORD_W-1:0] cfg_shadow_ovl_src_x;
  input [AJG_COORD_W-1:0] cfg_shadow_ovl_src_y;
  input [AJG_COORD_W-1:0] cfg_shadow_ovl_x;
  input [AJG_COORD_W-1:0] cfg_shadow_ovl_y;
  input [AJG_COORD_W-1:0] cfg_shadow_ovl_w;
  input [AJG_COORD_W-1:0] cfg_shadow_ovl_h;
  output [AJG_CHECKS-1:0] cfg_check_current;  // shadow values of this cycle
  output [AJG_CHECKS-1:0] cfg_check_cause;  // shadow values of the last cycle

  reg [AJG_CHECKS-1:0] cfg_check_cause_q;

  // OUTPUT SIZE AND WINDOW
  wire [AJG_COORD_W-1:0] cfg_check_out_w = cfg_shadow_out_w;
  wire [AJG_COORD_W-1:0] cfg_check_out_h = cfg_shadow_out_h;
  wire [SUM_W-1:0] cfg_check_win_right = {1'b0, cfg_shadow_win_x} + {1'b0, cfg_check_out_w};
  wire [SUM_W-1:0] cfg_check_win_bottom = {1'b0, cfg_shadow_win_y} + {1'b0, cfg_check_out_h};
  wire [SUM_W-1:0] cfg_check_first_line = {1'b0, cfg_shadow_v_active_start} + {1'b0, cfg_shadow_win_y};

  // FRAME TIMING
  wire [SUM_W-1:0] cfg_check_h_end = {1'b0, cfg_shadow_h_active_start} + {1'b0, cfg_shadow_h_active};
  wire [SUM_W-1:0] cfg_check_v_end = {1'b0, cfg_shadow_v_active_start} + {1'b0, cfg_shadow_v_active};

  // SHIFT MARGIN AND LEAD
  wire [EDGE_W-1:0] cfg_check_shift_right = {2'b00, cfg_shadow_src_x} + {2'b00, cfg_shadow_src_w}
      + {2'b00, cfg_shadow_shift_max};
  wire [EDGE_W-1:0] cfg_check_shift_bottom = {2'b00, cfg_shadow_src_y} + {2'b00, cfg_shadow_src_h}
      + {2'b00, cfg_shadow_shift_max};
  wire [SUM_W-1:0] cfg_check_lead_line = {1'b0, cfg_shadow_prefetch_line} + SHIFT_LEAD;

  // OVERLAY RECTANGLE AND SOURCE
  // Each is one add and one compare, no deeper than the window and shift checks.
  wire [AJG_COORD_W-1:0] cfg_check_ovl_sw = cfg_shadow_transposed ? cfg_shadow_ovl_h : cfg_shadow_ovl_w;
  wire [AJG_COORD_W-1:0] cfg_check_ovl_sh = cfg_shadow_transposed ? cfg_shadow_ovl_w : cfg_shadow_ovl_h;
  wire [SUM_W-1:0] cfg_check_ovl_right = {1'b0, cfg_shadow_ovl_x} + {1'b0, cfg_shadow_ovl_w};
  wire [SUM_W-1:0] cfg_check_ovl_bottom = {1'b0, cfg_shadow_ovl_y} + {1'b0, cfg_shadow_ovl_h};
  wire [EDGE_W-1:0] cfg_check_ovl_src_right = {2'b00, cfg_shadow_ovl_src_x} + {2'b00, cfg_check_ovl_sw};
  wire [EDGE_W-1:0] cfg_check_ovl_src_bottom = {2'b00, cfg_shadow_ovl_src_y} + {2'b00, cfg_check_ovl_sh};
  wire [SUM_W-1:0] cfg_check_ovl_lead_line = {1'b0, cfg_shadow_prefetch_line} + OVL_LEAD;
  wire cfg_check_ovl_tile_bad = (cfg_shadow_ovl_base_low != {TILE_ALIGN_W{1'b0}})
      || (cfg_shadow_ovl_pitch_low != {TILE_PITCH_W{1'b0}});
  wire cfg_check_ovl_hdr_bad = (cfg_shadow_ovl_hdr_base_low != {HDR_ALIGN_W{1'b0}})
      || (cfg_shadow_ovl_hdr_pitch_low != {HDR_ALIGN_W{1'b0}});
  wire cfg_check_ovl_linear_bad = (cfg_shadow_ovl_base_low[LINEAR_ALIGN_W-1:0] != {LINEAR_ALIGN_W{1'b0}})
      || (cfg_shadow_ovl_pitch_low[LINEAR_ALIGN_W-1:0] != {LINEAR_ALIGN_W{1'b0}});

  // LAYOUT CODES
  // TILE32C holds only the two 32-bit formats.
  wire cfg_check_tiled = (cfg_shadow_layout == AJG_LAYOUT_CODE_TILE32)
      || (cfg_shadow_layout == AJG_LAYOUT_CODE_TILE32C);
  wire cfg_check_compressed = (cfg_shadow_layout == AJG_LAYOUT_CODE_TILE32C);
  wire cfg_check_word_fmt = (cfg_shadow_fmt == AJG_FMT_ARGB8888)
      || (cfg_shadow_fmt == AJG_FMT_ARGB2101010);
  wire cfg_check_ovl_tiled = (cfg_shadow_ovl_layout == AJG_LAYOUT_CODE_TILE32)
      || (cfg_shadow_ovl_layout == AJG_LAYOUT_CODE_TILE32C);
  wire cfg_check_ovl_compressed = (cfg_shadow_ovl_layout == AJG_LAYOUT_CODE_TILE32C);
  wire cfg_check_ovl_word_fmt = (cfg_shadow_ovl_fmt == AJG_FMT_ARGB8888)
      || (cfg_shadow_ovl_fmt == AJG_FMT_ARGB2101010);

  // SURFACE ALIGNMENT
  // The second plane is judged by PLANE1_OFFSET alone. It decides only where the base itself is
  // aligned, and there base + PLANE1_OFFSET has the offset's low bits, so no add is needed.
  wire [TILE_ALIGN_W-1:0] cfg_check_base = cfg_shadow_buf_sel ? cfg_shadow_src1_low : cfg_shadow_src0_low;
  wire [TILE_ALIGN_W-1:0] cfg_check_plane1 = cfg_shadow_plane1_low;
  wire cfg_check_two_plane = (cfg_shadow_fmt == AJG_FMT_NV12) || (cfg_shadow_fmt == AJG_FMT_P010);
  wire cfg_check_tile_bad = (cfg_check_base != {TILE_ALIGN_W{1'b0}})
      || (cfg_check_two_plane && (cfg_check_plane1 != {TILE_ALIGN_W{1'b0}}))
      || (cfg_shadow_pitch_low != {TILE_PITCH_W{1'b0}});
  wire cfg_check_linear_bad = (cfg_check_base[LINEAR_ALIGN_W-1:0] != {LINEAR_ALIGN_W{1'b0}})
      || (cfg_check_two_plane && (cfg_check_plane1[LINEAR_ALIGN_W-1:0] != {LINEAR_ALIGN_W{1'b0}}))
      || (cfg_shadow_pitch_low[LINEAR_ALIGN_W-1:0] != {LINEAR_ALIGN_W{1'b0}});
  wire [HDR_ALIGN_W-1:0] cfg_check_hdr_base = cfg_shadow_buf_sel ? cfg_shadow_hdr1_low : cfg_shadow_hdr0_low;
  wire cfg_check_hdr_bad = (cfg_check_hdr_base != {HDR_ALIGN_W{1'b0}})
      || (cfg_shadow_hdr_pitch_low != {HDR_ALIGN_W{1'b0}});

  // CHECKS
  reg [AJG_CHECKS-1:0] cfg_check_cause_d;

  always @(*) begin
    cfg_check_cause_d = {AJG_CHECKS{1'b0}};

    cfg_check_cause_d[AJG_CHECK_OUT_W] = cfg_check_out_w[0]
        || (cfg_check_out_w == {AJG_COORD_W{1'b0}})
        || (cfg_check_out_w > MAX_OUT_W);

    cfg_check_cause_d[AJG_CHECK_OUT_H] = (cfg_check_out_h == {AJG_COORD_W{1'b0}});

    cfg_check_cause_d[AJG_CHECK_OUT_H_MAX] = (cfg_check_out_h > MAX_OUT_H);

    cfg_check_cause_d[AJG_CHECK_WINDOW] = cfg_shadow_win_x[0]
        || (cfg_check_win_right > {1'b0, cfg_shadow_h_active})
        || (cfg_check_win_bottom > {1'b0, cfg_shadow_v_active});

    cfg_check_cause_d[AJG_CHECK_LINES] = (cfg_shadow_latch_line == {AJG_COORD_W{1'b0}})
        || (cfg_shadow_latch_line >= cfg_shadow_prefetch_line)
        || ({1'b0, cfg_shadow_prefetch_line} >= cfg_check_first_line);

    cfg_check_cause_d[AJG_CHECK_TIMING] = cfg_shadow_h_total[0]
        || cfg_shadow_h_active_start[0]
        || cfg_shadow_h_active[0]
        || (cfg_shadow_h_total < MIN_H_TOTAL)
        || (cfg_shadow_h_active < MIN_H_ACTIVE)
        || (cfg_check_h_end > {1'b0, cfg_shadow_h_total})
        || (cfg_shadow_v_active == {AJG_COORD_W{1'b0}})
        || (cfg_check_v_end > {1'b0, cfg_shadow_v_total})
        || (cfg_shadow_cadence_num == {AJG_CAD_W{1'b0}})
        || (cfg_shadow_cadence_num > cfg_shadow_cadence_den);

    cfg_check_cause_d[AJG_CHECK_CODES] = (cfg_shadow_fmt > AJG_FMT_P010)
        || (cfg_shadow_layout > AJG_LAYOUT_CODE_TILE32C)
        || (cfg_check_compressed && !cfg_check_word_fmt);

    // The reserved layout code takes the LINEAR rule here, and check 5 rejects it anyway.
    cfg_check_cause_d[AJG_CHECK_ALIGN] = cfg_check_tiled ?
        (cfg_check_tile_bad || (cfg_check_compressed && cfg_check_hdr_bad)) : cfg_check_linear_bad;

    cfg_check_cause_d[AJG_CHECK_LOCK] = (cfg_shadow_lock_mode == LOCK_RESERVED);

    cfg_check_cause_d[AJG_CHECK_SHIFT_MAX] = cfg_shadow_shift_en
        && ((cfg_shadow_src_x < cfg_shadow_shift_max)
        || (cfg_shadow_src_y < cfg_shadow_shift_max)
        || (cfg_check_shift_right > COORD_LIMIT)
        || (cfg_check_shift_bottom > COORD_LIMIT));

    cfg_check_cause_d[AJG_CHECK_SHIFT_LEAD] = cfg_shadow_shift_en
        && (cfg_check_lead_line > cfg_check_first_line);

    cfg_check_cause_d[AJG_CHECK_OVL_RECT] = cfg_shadow_ovl_en
        && ((cfg_shadow_ovl_w == {AJG_COORD_W{1'b0}})
        || (cfg_shadow_ovl_h == {AJG_COORD_W{1'b0}})
        || (cfg_check_ovl_right > {1'b0, cfg_check_out_w})
        || (cfg_check_ovl_bottom > {1'b0, cfg_check_out_h}));

    // Without the overlay the other overlay registers stay zero, so check 11 fails beside this
    // one whenever OVL_EN is set.
    cfg_check_cause_d[AJG_CHECK_OVL_FMT] = cfg_shadow_ovl_en
        && (!BUILT || (cfg_shadow_ovl_fmt > OVL_FMT_LAST)
        || (cfg_shadow_ovl_layout > AJG_LAYOUT_CODE_TILE32C)
        || (cfg_check_ovl_compressed && !cfg_check_ovl_word_fmt));

    cfg_check_cause_d[AJG_CHECK_OVL_ALIGN] = cfg_shadow_ovl_en
        && (cfg_check_ovl_tiled ?
        (cfg_check_ovl_tile_bad || (cfg_check_ovl_compressed && cfg_check_ovl_hdr_bad)) :
        cfg_check_ovl_linear_bad);

    cfg_check_cause_d[AJG_CHECK_OVL_SRC] = cfg_shadow_ovl_en
        && ((cfg_check_ovl_src_right > COORD_LIMIT)
        || (cfg_check_ovl_src_bottom > COORD_LIMIT));

    cfg_check_cause_d[AJG_CHECK_OVL_LEAD] = cfg_shadow_ovl_en
        && (cfg_check_ovl_lead_line > cfg_check_first_line);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_check_cause_q <= RESET_CAUSE;
    end else begin
      cfg_check_cause_q <= cfg_check_cause_d;
    end
  end

  assign cfg_check_current = cfg_check_cause_d;
  assign cfg_check_cause   = cfg_check_cause_q;

endmodule
