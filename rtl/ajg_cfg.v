// APB4 register file with shadow and active copies
module ajg_cfg (
    clk,
    rst_n,
    apb_psel,
    apb_penable,
    apb_pwrite,
    apb_paddr,
    apb_pwdata,
    apb_pstrb,
    apb_pprot,
    apb_pready,
    apb_prdata,
    apb_pslverr,
    tgen_running,
    tgen_latch,
    tgen_frame_end,
    tgen_locked,
    tgen_lock_lost,
    walk_idle,
    axr_idle,
    axr_err_valid,
    axr_err_addr,
    axr_err_resp,
    axr_err_band,
    out_crc_valid,
    out_crc,
    mon_frame_done,
    mon_frame_failed,
    mon_underflow,
    mon_min_slack,
    mon_first_slack,
    cfg_enable,
    cfg_valid,
    cfg_lock_mode,
    cfg_base,
    cfg_plane1_offset,
    cfg_pitch,
    cfg_fmt,
    cfg_layout,
    cfg_rot,
    cfg_mirror,
    cfg_transposed,
    cfg_csc_mode,
    cfg_src_x,
    cfg_src_y,
    cfg_src_w,
    cfg_src_h,
    cfg_win_x,
    cfg_win_y,
    cfg_out_w,
    cfg_out_h,
    cfg_band_skip,
    cfg_band_last,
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
    cfg_bg_color,
    cfg_fill_color,
    cfg_qos_level0,
    cfg_qos_level1,
    cfg_qos_level2,
    cfg_qos_wm1,
    cfg_qos_wm2,
    irq
);

  `include "ajg_defs.vh"

  parameter MAX_LINE = 2160;

  localparam SB_AW = $clog2(2 * MAX_LINE);

  input  clk;
  input  rst_n;
  input  apb_psel;
  input  apb_penable;
  input  apb_pwrite;
  input  [11:0] apb_paddr;
  input  [31:0] apb_pwdata;
  input  [3:0] apb_pstrb;
  input  [2:0] apb_pprot;
  output apb_pready;
  output [31:0] apb_prdata;
  output apb_pslverr;
  input  tgen_running;
  input  tgen_latch;
  input  tgen_frame_end;
  input  tgen_locked;
  input  tgen_lock_lost;
  input  walk_idle;
  input  axr_idle;
  input  axr_err_valid;
  input  [AJG_ADDR_W-1:0] axr_err_addr;
  input  [1:0] axr_err_resp;
  input  [AJG_BAND_W-1:0] axr_err_band;
  input  out_crc_valid;
  input  [31:0] out_crc;
  input  mon_frame_done;
  input  mon_frame_failed;
  input  mon_underflow;
  input  [AJG_SLACK_W-1:0] mon_min_slack;
  input  [AJG_SLACK_W-1:0] mon_first_slack;
  output cfg_enable;
  output cfg_valid;
  output [1:0] cfg_lock_mode;
  output [AJG_ADDR_W-1:0] cfg_base;
  output [AJG_OFFSET_W-1:0] cfg_plane1_offset;
  output [AJG_PITCH_W-1:0] cfg_pitch;
  output [2:0] cfg_fmt;
  output cfg_layout;
  output [1:0] cfg_rot;
  output cfg_mirror;
  output cfg_transposed;
  output [1:0] cfg_csc_mode;
  output [AJG_COORD_W-1:0] cfg_src_x;
  output [AJG_COORD_W-1:0] cfg_src_y;
  output [AJG_COORD_W-1:0] cfg_src_w;
  output [AJG_COORD_W-1:0] cfg_src_h;
  output [AJG_COORD_W-1:0] cfg_win_x;
  output [AJG_COORD_W-1:0] cfg_win_y;
  output [AJG_COORD_W-1:0] cfg_out_w;
  output [AJG_COORD_W-1:0] cfg_out_h;
  output [3:0] cfg_band_skip;
  output [AJG_BAND_W-1:0] cfg_band_last;
  output [AJG_COORD_W-1:0] cfg_h_total;
  output [AJG_COORD_W-1:0] cfg_h_active_start;
  output [AJG_COORD_W-1:0] cfg_h_active;
  output [AJG_COORD_W-1:0] cfg_v_total;
  output [AJG_COORD_W-1:0] cfg_v_active_start;
  output [AJG_COORD_W-1:0] cfg_v_active;
  output [AJG_CAD_W-1:0] cfg_cadence_num;
  output [AJG_CAD_W-1:0] cfg_cadence_den;
  output [AJG_COORD_W-1:0] cfg_prefetch_line;
  output [AJG_COORD_W-1:0] cfg_latch_line;
  output [AJG_COLOR_W-1:0] cfg_bg_color;
  output [AJG_COLOR_W-1:0] cfg_fill_color;
  output [AJG_QOS_W-1:0] cfg_qos_level0;
  output [AJG_QOS_W-1:0] cfg_qos_level1;
  output [AJG_QOS_W-1:0] cfg_qos_level2;
  output [AJG_WM_W-1:0] cfg_qos_wm1;
  output [AJG_WM_W-1:0] cfg_qos_wm2;
  output irq;

endmodule
