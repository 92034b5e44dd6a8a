// TILE32C block decoder between the read master and the scatter
module ajg_dec (
    clk,
    rst_n,
    cfg_fmt,
    cfg_ovl_fmt,
    axr_beat_valid,
    dec_beat_ready,
    axr_beat_data,
    axr_beat_resp,
    axr_beat_index,
    axr_beat_bank,
    axr_beat_plane,
    axr_beat_x,
    axr_beat_y,
    axr_beat_group,
    axr_beat_layer,
    axr_beat_id,
    axr_beat_comp,
    axr_beat_code,
    axr_beat_band,
    axr_beat_addr,
    axr_beat_old,
    dec_beat_valid,
    tbw_beat_ready,
    dec_beat_data,
    dec_beat_resp,
    dec_beat_index,
    dec_beat_bank,
    dec_beat_plane,
    dec_beat_x,
    dec_beat_y,
    dec_beat_group,
    dec_beat_layer,
    dec_err_valid,
    dec_err_cause,
    dec_err_band,
    dec_err_addr,
    dec_err_layer,
    dec_err_old,
    dec_idle
);

  /* verilator lint_off UNUSEDPARAM */
  `include "ajg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input clk;
  input rst_n;
  input [2:0] cfg_fmt;
  input [2:0] cfg_ovl_fmt;
  input axr_beat_valid;
  output dec_beat_ready;
  input [AJG_BEAT_W-1:0] axr_beat_data;
  input [1:0] axr_beat_resp;
  input [AJG_LEN_W-1:0] axr_beat_index;
  input axr_beat_bank;
  input axr_beat_plane;
  input [AJG_COORD_W-1:0] axr_beat_x;
  input [AJG_COORD_W-1:0] axr_beat_y;
  input [AJG_GROUP_W-1:0] axr_beat_group;
  input axr_beat_layer;
  input [AJG_AXI_ID_W-1:0] axr_beat_id;
  input axr_beat_comp;
  input [AJG_CODE_W-1:0] axr_beat_code;
  input [AJG_BAND_W-1:0] axr_beat_band;
  input [AJG_ADDR_W-1:0] axr_beat_addr;
  input axr_beat_old;
  output dec_beat_valid;
  input tbw_beat_ready;
  output [AJG_BEAT_W-1:0] dec_beat_data;
  output [1:0] dec_beat_resp;
  output [AJG_LEN_W-1:0] dec_beat_index;
  output dec_beat_bank;
  output dec_beat_plane;
  output [AJG_COORD_W-1:0] dec_beat_x;
  output [AJG_COORD_W-1:0] dec_beat_y;
  output [AJG_GROUP_W-1:0] dec_beat_group;
  output dec_beat_layer;
  output dec_err_valid;
  output [1:0] dec_err_cause;
  output [AJG_BAND_W-1:0] dec_err_band;
  output [AJG_ADDR_W-1:0] dec_err_addr;
  output dec_err_layer;
  output dec_err_old;
  output dec_idle;

  // PASS-THROUGH
  /* verilator lint_off UNUSEDSIGNAL */
  wire dec_unused = ^{clk, rst_n, cfg_fmt, cfg_ovl_fmt, axr_beat_id, axr_beat_comp, axr_beat_code,
      axr_beat_band, axr_beat_addr, axr_beat_old};
  /* verilator lint_on UNUSEDSIGNAL */

  assign dec_beat_ready = tbw_beat_ready;
  assign dec_beat_valid = axr_beat_valid;
  assign dec_beat_data  = axr_beat_data;
  assign dec_beat_resp  = axr_beat_resp;
  assign dec_beat_index = axr_beat_index;
  assign dec_beat_bank  = axr_beat_bank;
  assign dec_beat_plane = axr_beat_plane;
  assign dec_beat_x     = axr_beat_x;
  assign dec_beat_y     = axr_beat_y;
  assign dec_beat_group = axr_beat_group;
  assign dec_beat_layer = axr_beat_layer;
  assign dec_err_valid  = 1'b0;
  assign dec_err_cause  = 2'd0;
  assign dec_err_band   = {AJG_BAND_W{1'b0}};
  assign dec_err_addr   = {AJG_ADDR_W{1'b0}};
  assign dec_err_layer  = 1'b0;
  assign dec_err_old    = 1'b0;
  assign dec_idle       = 1'b1;

endmodule
