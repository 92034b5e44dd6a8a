// AXI4 read master with 64 tags over 8 IDs
module ajg_axr (
    clk,
    rst_n,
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
    mon_qos,
    axi_arvalid,
    axi_arready,
    axi_araddr,
    axi_arid,
    axi_arlen,
    axi_arsize,
    axi_arburst,
    axi_arlock,
    axi_arcache,
    axi_arprot,
    axi_arqos,
    axi_rvalid,
    axi_rready,
    axi_rid,
    axi_rdata,
    axi_rresp,
    axi_rlast,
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
    axr_err_valid,
    axr_err_addr,
    axr_err_resp,
    axr_err_band,
    axr_idle
);

  `include "ajg_defs.vh"

  input  clk;
  input  rst_n;
  input  walk_req_valid;
  output axr_req_ready;
  input  [AJG_ADDR_W-1:0] walk_req_addr;
  input  [AJG_LEN_W-1:0] walk_req_len;
  input  walk_req_bank;
  input  walk_req_plane;
  input  [AJG_COORD_W-1:0] walk_req_x;
  input  [AJG_COORD_W-1:0] walk_req_y;
  input  [AJG_GROUP_W-1:0] walk_req_group;
  input  [AJG_BAND_W-1:0] walk_req_band;
  input  [AJG_QOS_W-1:0] mon_qos;
  output axi_arvalid;
  input  axi_arready;
  output [39:0] axi_araddr;
  output [2:0] axi_arid;
  output [7:0] axi_arlen;
  output [2:0] axi_arsize;
  output [1:0] axi_arburst;
  output axi_arlock;
  output [3:0] axi_arcache;
  output [2:0] axi_arprot;
  output [3:0] axi_arqos;
  input  axi_rvalid;
  output axi_rready;
  input  [2:0] axi_rid;
  input  [255:0] axi_rdata;
  input  [1:0] axi_rresp;
  input  axi_rlast;
  output axr_beat_valid;
  input  tbw_beat_ready;
  output [AJG_BEAT_W-1:0] axr_beat_data;
  output [1:0] axr_beat_resp;
  output [AJG_LEN_W-1:0] axr_beat_index;
  output axr_beat_bank;
  output axr_beat_plane;
  output [AJG_COORD_W-1:0] axr_beat_x;
  output [AJG_COORD_W-1:0] axr_beat_y;
  output [AJG_GROUP_W-1:0] axr_beat_group;
  output axr_err_valid;
  output [AJG_ADDR_W-1:0] axr_err_addr;
  output [1:0] axr_err_resp;
  output [AJG_BAND_W-1:0] axr_err_band;
  output axr_idle;

endmodule
