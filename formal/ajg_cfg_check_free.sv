// Commit checks left free for the register block proofs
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
  localparam TILE_PITCH_W = 7;  // TILE32 pitch on 128 bytes
  localparam HDR_ALIGN_W = AJG_HDR_ALIGN_LOG2;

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
  input [1:0] cfg_shadow_layout;
  input cfg_shadow_transposed;
  input [AJG_COORD_W-1:0] cfg_shadow_out_w;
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
  input [1:0] cfg_shadow_ovl_layout;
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
  output [AJG_CHECKS-1:0] cfg_check_current;
  output [AJG_CHECKS-1:0] cfg_check_cause;

  // The verdict of every commit and every apply is left to the solver, which covers the
  // real checks and lets a cover reach an accepted commit in a few cycles.
  (* anyseq *) reg [AJG_CHECKS-1:0] cfg_check_current_free;
  (* anyseq *) reg [AJG_CHECKS-1:0] cfg_check_cause_free;

  // Read by its hierarchical name, a free value seen by the proof harness differed from the
  // one the unit used. A register holding the free value reads alike from both sides and is
  // still free in every cycle.
  reg [AJG_CHECKS-1:0] cfg_check_current_q;

  always @(posedge clk) cfg_check_current_q <= cfg_check_current_free;

  assign cfg_check_current = cfg_check_current_q;
  assign cfg_check_cause = cfg_check_cause_free;

endmodule
