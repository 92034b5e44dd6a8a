// Band planner and read request generator
module ajg_walk (
    clk,
    rst_n,
    cfg_base,
    cfg_plane1_offset,
    cfg_pitch,
    cfg_fmt,
    cfg_layout,
    cfg_rot,
    cfg_mirror,
    cfg_transposed,
    cfg_src_x,
    cfg_src_y,
    cfg_src_w,
    cfg_src_h,
    cfg_band_last,
    tgen_frame_start,
    tgen_prefetch,
    mon_abort,
    tbuf_bank_free,
    walk_req_valid,
    axr_req_ready,
    walk_req_addr,
    walk_req_len,
    walk_req_bank,
    walk_req_plane,
    walk_req_x,
    walk_req_y,
    walk_req_group,
    walk_req_band,
    walk_req_last,
    walk_band_start,
    walk_band_bank,
    walk_band_band,
    walk_idle
);

  `include "ajg_defs.vh"

  input  clk;
  input  rst_n;
  input  [AJG_ADDR_W-1:0] cfg_base;
  input  [AJG_OFFSET_W-1:0] cfg_plane1_offset;
  input  [AJG_PITCH_W-1:0] cfg_pitch;
  input  [2:0] cfg_fmt;
  input  cfg_layout;
  input  [1:0] cfg_rot;
  input  cfg_mirror;
  input  cfg_transposed;
  input  [AJG_COORD_W-1:0] cfg_src_x;
  input  [AJG_COORD_W-1:0] cfg_src_y;
  input  [AJG_COORD_W-1:0] cfg_src_w;
  input  [AJG_COORD_W-1:0] cfg_src_h;
  input  [AJG_BAND_W-1:0] cfg_band_last;
  input  tgen_frame_start;
  input  tgen_prefetch;
  input  mon_abort;
  input  [1:0] tbuf_bank_free;
  output walk_req_valid;
  input  axr_req_ready;
  output [AJG_ADDR_W-1:0] walk_req_addr;
  output [AJG_LEN_W-1:0] walk_req_len;
  output walk_req_bank;
  output walk_req_plane;
  output [AJG_COORD_W-1:0] walk_req_x;
  output [AJG_COORD_W-1:0] walk_req_y;
  output [AJG_GROUP_W-1:0] walk_req_group;
  output [AJG_BAND_W-1:0] walk_req_band;
  output walk_req_last;
  output walk_band_start;
  output walk_band_bank;
  output [AJG_BAND_W-1:0] walk_band_band;
  output walk_idle;

endmodule
