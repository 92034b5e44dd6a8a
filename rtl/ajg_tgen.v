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
    cfg_band_last,
    cfg_ovl_en,
    cfg_ovl_x,
    cfg_ovl_y,
    cfg_ovl_w,
    cfg_ovl_h,
    frame_lock_in,
    frame_lock_out,
    tgen_running,
    tgen_locked,
    tgen_lock_lost,
    tgen_frame_start,
    tgen_frame_end,
    tgen_line,
    tgen_latch,
    tgen_prefetch,
    tgen_band_due,
    tgen_band_due_band,
    tgen_band_due_line,
    tgen_shift_latch,
    tgen_shift_pair,
    tgen_shift_band,
    tgen_de,
    tgen_de_win,
    tgen_de_line_first,
    tgen_de_frame_first,
    tgen_de_frame_last,
    tgen_de_band_first,
    tgen_de_band,
    tgen_de_ovl
);

  `include "ajg_defs.vh"

  input clk;
  input rst_n;
  input cfg_enable;
  input cfg_valid;
  input [1:0] cfg_lock_mode;
  input [AJG_COORD_W-1:0] cfg_h_total;
  input [AJG_COORD_W-1:0] cfg_h_active_start;
  input [AJG_COORD_W-1:0] cfg_h_active;
  input [AJG_COORD_W-1:0] cfg_v_total;
  input [AJG_COORD_W-1:0] cfg_v_active_start;
  input [AJG_COORD_W-1:0] cfg_v_active;
  input [AJG_CAD_W-1:0] cfg_cadence_num;
  input [AJG_CAD_W-1:0] cfg_cadence_den;
  input [AJG_COORD_W-1:0] cfg_prefetch_line;
  input [AJG_COORD_W-1:0] cfg_latch_line;
  input [AJG_COORD_W-1:0] cfg_win_x;
  input [AJG_COORD_W-1:0] cfg_win_y;
  input [AJG_COORD_W-1:0] cfg_out_w;
  input [AJG_COORD_W-1:0] cfg_out_h;
  input [3:0] cfg_band_skip;
  input [AJG_BAND_W-1:0] cfg_band_last;
  input cfg_ovl_en;
  input [AJG_COORD_W-1:0] cfg_ovl_x;
  input [AJG_COORD_W-1:0] cfg_ovl_y;
  input [AJG_COORD_W-1:0] cfg_ovl_w;
  input [AJG_COORD_W-1:0] cfg_ovl_h;
  input frame_lock_in;
  output frame_lock_out;
  output tgen_running;
  output tgen_locked;
  output tgen_lock_lost;
  output tgen_frame_start;
  output tgen_frame_end;
  output [AJG_COORD_W-1:0] tgen_line;
  output tgen_latch;
  output tgen_prefetch;
  output tgen_band_due;
  output [AJG_BAND_W-1:0] tgen_band_due_band;
  output [AJG_COORD_W-1:0] tgen_band_due_line;
  output tgen_shift_latch;  // shift latch event of band tgen_shift_band
  output tgen_shift_pair;  // the event also latches band 1
  output [AJG_BAND_W-1:0] tgen_shift_band;
  output tgen_de;
  output tgen_de_win;
  output tgen_de_line_first;
  output tgen_de_frame_first;
  output tgen_de_frame_last;
  output tgen_de_band_first;
  output [AJG_BAND_W-1:0] tgen_de_band;
  output [1:0] tgen_de_ovl;  // pixel 1 and pixel 0 inside the overlay rectangle

  localparam TGEN_DE_W = 6;  // DE flags of a slot

  // INTERNAL NETS
  wire tgen_run;
  wire tgen_begin;
  wire tgen_frame_last;
  wire tgen_load_line;
  wire tgen_next_line;
  wire [AJG_COORD_W-1:0] tgen_line_q;
  wire [AJG_COORD_W-1:0] tgen_line_next_q;
  wire tgen_n_latch_q;
  wire tgen_n_prefetch_q;
  wire [AJG_BAND_W-1:0] tgen_n_band;
  wire [AJG_BAND_W-1:0] tgen_v_band;
  wire tgen_due;
  wire tgen_due_wrap;
  wire [TGEN_DE_W-1:0] tgen_early_de;
  wire [TGEN_DE_W-1:0] tgen_fix_de;
  wire tgen_fix_slot;
  wire [1:0] tgen_fix_ovl;
  wire [1:0] tgen_slot_ovl;
  wire tgen_ovl_row;
  wire tgen_apply_q;
  wire tgen_rebuild;

  // SEQUENCER AND FRAME LOCK
  ajg_tgen_lock u_lock (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_enable     (cfg_enable),
      .cfg_valid      (cfg_valid),
      .cfg_lock_mode  (cfg_lock_mode),
      .frame_lock_in  (frame_lock_in),
      .tgen_frame_last(tgen_frame_last),
      .frame_lock_out (frame_lock_out),
      .tgen_running   (tgen_running),
      .tgen_locked    (tgen_locked),
      .tgen_lock_lost (tgen_lock_lost),
      .tgen_run       (tgen_run),
      .tgen_begin     (tgen_begin)
  );

  // CADENCE AND LINE COUNTERS
  ajg_tgen_count u_count (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_h_total       (cfg_h_total),
      .cfg_h_active_start(cfg_h_active_start),
      .cfg_h_active      (cfg_h_active),
      .cfg_v_total       (cfg_v_total),
      .cfg_v_active_start(cfg_v_active_start),
      .cfg_v_active      (cfg_v_active),
      .cfg_cadence_num   (cfg_cadence_num),
      .cfg_cadence_den   (cfg_cadence_den),
      .cfg_prefetch_line (cfg_prefetch_line),
      .cfg_latch_line    (cfg_latch_line),
      .cfg_win_x         (cfg_win_x),
      .cfg_win_y         (cfg_win_y),
      .cfg_out_w         (cfg_out_w),
      .cfg_out_h         (cfg_out_h),
      .cfg_band_skip     (cfg_band_skip),
      .cfg_ovl_en        (cfg_ovl_en),
      .cfg_ovl_x         (cfg_ovl_x),
      .cfg_ovl_y         (cfg_ovl_y),
      .cfg_ovl_w         (cfg_ovl_w),
      .cfg_ovl_h         (cfg_ovl_h),
      .tgen_run          (tgen_run),
      .tgen_begin        (tgen_begin),
      .tgen_apply_q      (tgen_apply_q),
      .tgen_rebuild      (tgen_rebuild),
      .tgen_latch        (tgen_latch),
      .tgen_frame_end    (tgen_frame_end),
      .tgen_frame_last   (tgen_frame_last),
      .tgen_load_line    (tgen_load_line),
      .tgen_next_line    (tgen_next_line),
      .tgen_line_q       (tgen_line_q),
      .tgen_line_next_q  (tgen_line_next_q),
      .tgen_n_latch_q    (tgen_n_latch_q),
      .tgen_n_prefetch_q (tgen_n_prefetch_q),
      .tgen_n_band       (tgen_n_band),
      .tgen_v_band       (tgen_v_band),
      .tgen_due          (tgen_due),
      .tgen_due_wrap     (tgen_due_wrap),
      .tgen_early_de     (tgen_early_de),
      .tgen_fix_de       (tgen_fix_de),
      .tgen_fix_slot     (tgen_fix_slot),
      .tgen_fix_ovl      (tgen_fix_ovl),
      .tgen_slot_ovl     (tgen_slot_ovl),
      .tgen_ovl_row      (tgen_ovl_row)
  );

  // EVENTS AND DE TIMELINE
  ajg_tgen_event u_event (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg_band_last      (cfg_band_last),
      .tgen_run           (tgen_run),
      .tgen_begin         (tgen_begin),
      .tgen_frame_last    (tgen_frame_last),
      .tgen_load_line     (tgen_load_line),
      .tgen_next_line     (tgen_next_line),
      .tgen_line_q        (tgen_line_q),
      .tgen_line_next_q   (tgen_line_next_q),
      .tgen_n_latch_q     (tgen_n_latch_q),
      .tgen_n_prefetch_q  (tgen_n_prefetch_q),
      .tgen_n_band        (tgen_n_band),
      .tgen_v_band        (tgen_v_band),
      .tgen_due           (tgen_due),
      .tgen_due_wrap      (tgen_due_wrap),
      .tgen_early_de      (tgen_early_de),
      .tgen_fix_de        (tgen_fix_de),
      .tgen_fix_slot      (tgen_fix_slot),
      .tgen_fix_ovl       (tgen_fix_ovl),
      .tgen_slot_ovl      (tgen_slot_ovl),
      .tgen_ovl_row       (tgen_ovl_row),
      .tgen_apply_q       (tgen_apply_q),
      .tgen_rebuild       (tgen_rebuild),
      .tgen_frame_start   (tgen_frame_start),
      .tgen_frame_end     (tgen_frame_end),
      .tgen_latch         (tgen_latch),
      .tgen_prefetch      (tgen_prefetch),
      .tgen_band_due      (tgen_band_due),
      .tgen_band_due_band (tgen_band_due_band),
      .tgen_band_due_line (tgen_band_due_line),
      .tgen_shift_latch   (tgen_shift_latch),
      .tgen_shift_pair    (tgen_shift_pair),
      .tgen_shift_band    (tgen_shift_band),
      .tgen_de            (tgen_de),
      .tgen_de_win        (tgen_de_win),
      .tgen_de_line_first (tgen_de_line_first),
      .tgen_de_frame_first(tgen_de_frame_first),
      .tgen_de_frame_last (tgen_de_frame_last),
      .tgen_de_band_first (tgen_de_band_first),
      .tgen_de_band       (tgen_de_band),
      .tgen_de_ovl        (tgen_de_ovl)
  );

  assign tgen_line = tgen_line_q;

endmodule
