// Beat scatter into the skewed transpose buffer
module ajg_tbw (
    clk,
    rst_n,
    cfg_fmt,
    cfg_layout,
    cfg_rot,
    cfg_mirror,
    cfg_transposed,
    cfg_src_x,
    cfg_src_y,
    cfg_src_w,
    cfg_src_h,
    axr_beat_valid,
    tbw_beat_ready,
    axr_beat_data,
    axr_beat_resp,
    axr_beat_index,
    axr_beat_bank,
    axr_beat_plane,
    axr_beat_x,
    axr_beat_y,
    axr_beat_group,
    tbw_wr_bank,
    tbw_wr_en,
    tbw_wr_addr,
    tbw_wr_data,
    tbw_beat_done,
    tbw_beat_bank
);

  `include "ajg_defs.vh"

  parameter MAX_LINE = 2160;

  localparam SB_AW = $clog2(2 * MAX_LINE);

  input  clk;
  input  rst_n;
  input  [2:0] cfg_fmt;
  input  cfg_layout;
  input  [1:0] cfg_rot;
  input  cfg_mirror;
  input  cfg_transposed;
  input  [AJG_COORD_W-1:0] cfg_src_x;
  input  [AJG_COORD_W-1:0] cfg_src_y;
  input  [AJG_COORD_W-1:0] cfg_src_w;
  input  [AJG_COORD_W-1:0] cfg_src_h;
  input  axr_beat_valid;
  output tbw_beat_ready;
  input  [AJG_BEAT_W-1:0] axr_beat_data;
  input  [1:0] axr_beat_resp;
  input  [AJG_LEN_W-1:0] axr_beat_index;
  input  axr_beat_bank;
  input  axr_beat_plane;
  input  [AJG_COORD_W-1:0] axr_beat_x;
  input  [AJG_COORD_W-1:0] axr_beat_y;
  input  [AJG_GROUP_W-1:0] axr_beat_group;
  output tbw_wr_bank;
  output [AJG_SUBBANKS-1:0] tbw_wr_en;
  output [AJG_SUBBANKS*SB_AW-1:0] tbw_wr_addr;
  output [AJG_SUBBANKS*AJG_WORD_W-1:0] tbw_wr_data;
  output tbw_beat_done;
  output tbw_beat_bank;

endmodule
