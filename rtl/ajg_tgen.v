// Timing generator with rational cadence and frame lock
module ajg_tgen (
    clk,
    rst_n,
    cfg_enable,
    cfg_valid,
    cfg_lock_mode,
    cfg_h_total,
    cfg_h_active_start,
    cfg_h_active,
    cfg_v_total,
    cfg_v_active_start,
    cfg_v_active,
    cfg_cadence_num,
    cfg_cadence_den,
    cfg_prefetch_line,
    cfg_latch_line,
    cfg_win_x,
    cfg_win_y,
    cfg_out_w,
    cfg_out_h,
    cfg_band_skip,
    frame_lock_in,
    frame_lock_out,
    tgen_running,
    tgen_locked,
    tgen_lock_lost,
    tgen_frame_start,
    tgen_frame_end,
    tgen_line_start,
    tgen_line,
    tgen_latch,
    tgen_prefetch,
    tgen_band_due,
    tgen_band_due_band,
    tgen_band_due_line,
    tgen_de,
    tgen_de_win,
    tgen_de_line_first,
    tgen_de_frame_first,
    tgen_de_frame_last,
    tgen_de_band_first,
    tgen_de_band
);

  `include "ajg_defs.vh"

  input  clk;
  input  rst_n;
  input  cfg_enable;
  input  cfg_valid;
  input  [1:0] cfg_lock_mode;
  input  [AJG_COORD_W-1:0] cfg_h_total;
  input  [AJG_COORD_W-1:0] cfg_h_active_start;
  input  [AJG_COORD_W-1:0] cfg_h_active;
  input  [AJG_COORD_W-1:0] cfg_v_total;
  input  [AJG_COORD_W-1:0] cfg_v_active_start;
  input  [AJG_COORD_W-1:0] cfg_v_active;
  input  [AJG_CAD_W-1:0] cfg_cadence_num;
  input  [AJG_CAD_W-1:0] cfg_cadence_den;
  input  [AJG_COORD_W-1:0] cfg_prefetch_line;
  input  [AJG_COORD_W-1:0] cfg_latch_line;
  input  [AJG_COORD_W-1:0] cfg_win_x;
  input  [AJG_COORD_W-1:0] cfg_win_y;
  input  [AJG_COORD_W-1:0] cfg_out_w;
  input  [AJG_COORD_W-1:0] cfg_out_h;
  input  [3:0] cfg_band_skip;
  input  frame_lock_in;
  output frame_lock_out;
  output tgen_running;
  output tgen_locked;
  output tgen_lock_lost;
  output tgen_frame_start;
  output tgen_frame_end;
  output tgen_line_start;
  output [AJG_COORD_W-1:0] tgen_line;
  output tgen_latch;
  output tgen_prefetch;
  output tgen_band_due;
  output [AJG_BAND_W-1:0] tgen_band_due_band;
  output [AJG_COORD_W-1:0] tgen_band_due_line;
  output tgen_de;
  output tgen_de_win;
  output tgen_de_line_first;
  output tgen_de_frame_first;
  output tgen_de_frame_last;
  output tgen_de_band_first;
  output [AJG_BAND_W-1:0] tgen_de_band;

endmodule
