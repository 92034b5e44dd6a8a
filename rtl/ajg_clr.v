// Color stages: degamma, regamma and 3D LUT on both pixel lanes
module ajg_clr (
    clk,
    rst_n,
    cfg_dg_en,
    cfg_rg_en,
    cfg_lut_en,
    cfg_color_set,
    cfg_tbl_req,
    cfg_tbl_write,
    cfg_tbl_sel,
    cfg_tbl_set,
    cfg_tbl_index,
    cfg_tbl_wdata,
    clr_tbl_grant,
    clr_tbl_rdata,
    cvt_pix_valid,
    cvt_pix_empty,
    cvt_pix0,
    cvt_pix1,
    clr_pix_valid,
    clr_pix_empty,
    clr_pix0,
    clr_pix1
);

  // Shared constants, most of which this unit does not use.
  /* verilator lint_off UNUSEDPARAM */
  `include "ajg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input clk;
  input rst_n;
  input cfg_dg_en;
  input cfg_rg_en;
  input cfg_lut_en;
  input cfg_color_set;
  input cfg_tbl_req;
  input cfg_tbl_write;
  input [AJG_TBL_SEL_W-1:0] cfg_tbl_sel;
  input cfg_tbl_set;
  input [AJG_TBL_INDEX_W-1:0] cfg_tbl_index;
  input [AJG_LUT_ENTRY_W-1:0] cfg_tbl_wdata;
  output clr_tbl_grant;
  output [AJG_LUT_ENTRY_W-1:0] clr_tbl_rdata;
  input cvt_pix_valid;
  input cvt_pix_empty;
  input [AJG_COLOR_W-1:0] cvt_pix0;
  input [AJG_COLOR_W-1:0] cvt_pix1;
  output clr_pix_valid;
  output clr_pix_empty;
  output [AJG_COLOR_W-1:0] clr_pix0;
  output [AJG_COLOR_W-1:0] clr_pix1;

  // Placeholder until the stages land: every stage off.
  /* verilator lint_off UNUSEDSIGNAL */
  wire clr_unused = cfg_dg_en ^ cfg_rg_en ^ cfg_lut_en ^ cfg_color_set ^ cfg_tbl_write ^
      cfg_tbl_set ^ (^cfg_tbl_sel) ^ (^cfg_tbl_index) ^ (^cfg_tbl_wdata);
  /* verilator lint_on UNUSEDSIGNAL */

  reg [AJG_CLR_LAT-1:0] clr_valid_q;
  reg [AJG_CLR_LAT-1:0] clr_empty_q;
  reg [2*AJG_COLOR_W-1:0] clr_pair_q[0:AJG_CLR_LAT-1];
  integer stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clr_valid_q <= {AJG_CLR_LAT{1'b0}};
      clr_empty_q <= {AJG_CLR_LAT{1'b0}};
    end else begin
      clr_valid_q <= {clr_valid_q[AJG_CLR_LAT-2:0], cvt_pix_valid};
      clr_empty_q <= {clr_empty_q[AJG_CLR_LAT-2:0], cvt_pix_empty};
    end
  end

  always @(posedge clk) begin
    clr_pair_q[0] <= {cvt_pix1, cvt_pix0};
    for (stage = 1; stage < AJG_CLR_LAT; stage = stage + 1) begin
      clr_pair_q[stage] <= clr_pair_q[stage-1];
    end
  end

  assign clr_tbl_grant = cfg_tbl_req;
  assign clr_tbl_rdata = {AJG_LUT_ENTRY_W{1'b0}};
  assign clr_pix_valid = clr_valid_q[AJG_CLR_LAT-1];
  assign clr_pix_empty = clr_empty_q[AJG_CLR_LAT-1];
  assign clr_pix0 = clr_pair_q[AJG_CLR_LAT-1][AJG_COLOR_W-1:0];
  assign clr_pix1 = clr_pair_q[AJG_CLR_LAT-1][2*AJG_COLOR_W-1:AJG_COLOR_W];

endmodule
