// Deadline, slack, QoS and failure monitor
module ajg_mon (
    clk,
    rst_n,
    cfg_enable,
    cfg_v_active_start,
    cfg_win_y,
    cfg_band_skip,
    cfg_band_last,
    cfg_qos_level0,
    cfg_qos_level1,
    cfg_qos_level2,
    cfg_qos_wm1,
    cfg_qos_wm2,
    tgen_frame_start,
    tgen_frame_end,
    tgen_line,
    tgen_band_due,
    tgen_band_due_band,
    tgen_band_due_line,
    tgen_de,
    tgen_de_band_first,
    tgen_de_band,
    tbuf_band_done,
    tbuf_band_done_band,
    trd_pix_valid,
    trd_pix_empty,
    axr_err_valid,
    axr_err_band,
    mon_qos,
    mon_abort,
    mon_fill,
    mon_frame_done,
    mon_frame_failed,
    mon_underflow,
    mon_min_slack,
    mon_first_slack
);

  `include "ajg_defs.vh"

  input  clk;
  input  rst_n;
  input  cfg_enable;
  input  [AJG_COORD_W-1:0] cfg_v_active_start;
  input  [AJG_COORD_W-1:0] cfg_win_y;
  input  [3:0] cfg_band_skip;
  input  [AJG_BAND_W-1:0] cfg_band_last;
  input  [AJG_QOS_W-1:0] cfg_qos_level0;
  input  [AJG_QOS_W-1:0] cfg_qos_level1;
  input  [AJG_QOS_W-1:0] cfg_qos_level2;
  input  [AJG_WM_W-1:0] cfg_qos_wm1;
  input  [AJG_WM_W-1:0] cfg_qos_wm2;
  input  tgen_frame_start;
  input  tgen_frame_end;
  input  [AJG_COORD_W-1:0] tgen_line;
  input  tgen_band_due;
  input  [AJG_BAND_W-1:0] tgen_band_due_band;
  input  [AJG_COORD_W-1:0] tgen_band_due_line;
  input  tgen_de;
  input  tgen_de_band_first;
  input  [AJG_BAND_W-1:0] tgen_de_band;
  input  tbuf_band_done;
  input  [AJG_BAND_W-1:0] tbuf_band_done_band;
  input  trd_pix_valid;
  input  trd_pix_empty;
  input  axr_err_valid;
  input  [AJG_BAND_W-1:0] axr_err_band;
  output [AJG_QOS_W-1:0] mon_qos;
  output mon_abort;
  output mon_fill;
  output mon_frame_done;
  output mon_frame_failed;
  output mon_underflow;
  output [AJG_SLACK_W-1:0] mon_min_slack;
  output [AJG_SLACK_W-1:0] mon_first_slack;

endmodule
