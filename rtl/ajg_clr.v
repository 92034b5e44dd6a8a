// Color stages: degamma, overlay blend, regamma and 3D LUT on both pixel lanes
module ajg_clr (
    clk,
    rst_n,
    rst_tbl_n,
    cfg_dg_en,
    cfg_rg_en,
    cfg_lut_en,
    cfg_color_set,
    cfg_ovl_en,
    cfg_ovl_alpha,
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
    tgen_de_ovl,
    cvt_ovl_pix0,
    cvt_ovl_pix1,
    cvt_ovl_alpha0,
    cvt_ovl_alpha1,
    clr_pix_valid,
    clr_pix_empty,
    clr_pix0,
    clr_pix1
);

  // Shared constants, most of which this unit does not use.
  /* verilator lint_off UNUSEDPARAM */
  `include "ajg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter OVERLAY = 1;

  localparam LANES = 2;
  localparam COMPS = 3;
  localparam COMP_W = AJG_COLOR_W / COMPS;
  localparam SUBTABLES = 8;
  localparam DG_INDEX_W = $clog2(AJG_DG_POINTS);
  localparam RG_INDEX_W = $clog2(AJG_RG_POINTS);
  localparam NODE_INDEX_W = AJG_TBL_INDEX_W / COMPS;
  localparam HALF_W = NODE_INDEX_W - 1;
  localparam CURVES = LANES * COMPS;
  localparam LANE_LIN_W = COMPS * AJG_LIN_W;
  localparam OVL_DELAY = AJG_TRD_LAT + AJG_CVT_LAT;  // tgen_de_ovl to cycle 0

  // ENABLE PIPELINE LENGTHS
  localparam DG_ON_STAGES = 4;
  localparam RG_ON_STAGES = 4;
  localparam LUT_ON_STAGES = 6;

  input clk;
  input rst_n;
  input rst_tbl_n;  // asserted and released on clock edges
  input cfg_dg_en;
  input cfg_rg_en;
  input cfg_lut_en;
  input cfg_color_set;
  // The overlay inputs are left open in a build without the overlay.
  /* verilator lint_off UNUSEDSIGNAL */
  input cfg_ovl_en;
  input [AJG_PLANE_ALPHA_W-1:0] cfg_ovl_alpha;
  /* verilator lint_on UNUSEDSIGNAL */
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
  /* verilator lint_off UNUSEDSIGNAL */
  input [LANES-1:0] tgen_de_ovl;
  input [AJG_COLOR_W-1:0] cvt_ovl_pix0;
  input [AJG_COLOR_W-1:0] cvt_ovl_pix1;
  input [AJG_ALPHA_W-1:0] cvt_ovl_alpha0;
  input [AJG_ALPHA_W-1:0] cvt_ovl_alpha1;
  /* verilator lint_on UNUSEDSIGNAL */
  output clr_pix_valid;
  output clr_pix_empty;
  output [AJG_COLOR_W-1:0] clr_pix0;
  output [AJG_COLOR_W-1:0] clr_pix1;

  // PAIR PIPELINE
  reg [AJG_CLR_LAT-1:0] clr_valid_q;  // bit n: valid in stage n + 1
  reg [AJG_CLR_LAT-1:0] clr_empty_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clr_valid_q <= {AJG_CLR_LAT{1'b0}};
      clr_empty_q <= {AJG_CLR_LAT{1'b0}};
    end else begin
      clr_valid_q <= {clr_valid_q[AJG_CLR_LAT-2:0], cvt_pix_valid};
      clr_empty_q <= {clr_empty_q[AJG_CLR_LAT-2:0], cvt_pix_empty};
    end
  end

  // STAGE READS AND ENABLES
  // Each stage takes its enable in its first cycle, and its RAMs are read in
  // the next one. A pixel read is therefore known a cycle ahead, and both
  // the read and the bypass follow the same sample. The read flags drive the
  // RAM enables and address selects, so they take rst_tbl_n, which changes
  // only on clock edges.
  reg clr_dg_read_s1;
  reg clr_rg_read_s6;
  reg clr_lut_read_s11;
  reg [DG_ON_STAGES-1:0] clr_dg_on_q;  // stages 1 to 4
  reg [RG_ON_STAGES-1:0] clr_rg_on_q;  // stages 6 to 9
  reg [LUT_ON_STAGES-1:0] clr_lut_on_q;  // stages 11 to 16

  always @(posedge clk) begin
    if (!rst_tbl_n) begin
      clr_dg_read_s1   <= 1'b0;
      clr_rg_read_s6   <= 1'b0;
      clr_lut_read_s11 <= 1'b0;
    end else begin
      clr_dg_read_s1   <= cvt_pix_valid && cfg_dg_en;
      clr_rg_read_s6   <= clr_valid_q[AJG_CLR_RG_READ-2] && cfg_rg_en;
      clr_lut_read_s11 <= clr_valid_q[AJG_CLR_LUT_READ-2] && cfg_lut_en;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clr_dg_on_q  <= {DG_ON_STAGES{1'b0}};
      clr_rg_on_q  <= {RG_ON_STAGES{1'b0}};
      clr_lut_on_q <= {LUT_ON_STAGES{1'b0}};
    end else begin
      clr_dg_on_q  <= {clr_dg_on_q[DG_ON_STAGES-2:0], cfg_dg_en};
      clr_rg_on_q  <= {clr_rg_on_q[RG_ON_STAGES-2:0], cfg_rg_en};
      clr_lut_on_q <= {clr_lut_on_q[LUT_ON_STAGES-2:0], cfg_lut_en};
    end
  end

  // TABLE ACCESS
  // An access takes its stage's RAMs in any cycle that they are not read for
  // a pixel. The read flags are registers, so the grant is two gates from
  // the request. No access is taken in the table reset or in the cycle after
  // it, which cfg never uses because its requests start a cycle after the APB
  // access. The grant reaches the RAM enables, so no flag behind it follows
  // the asynchronous reset.
  reg clr_live_q;

  always @(posedge clk) begin
    if (!rst_tbl_n) begin
      clr_live_q <= 1'b0;
    end else begin
      clr_live_q <= 1'b1;
    end
  end

  wire clr_tbl_req = cfg_tbl_req && clr_live_q;
  wire clr_sel_dg = (cfg_tbl_sel <= AJG_TBL_DG_B);
  wire clr_sel_rg = (cfg_tbl_sel >= AJG_TBL_RG_R) && (cfg_tbl_sel <= AJG_TBL_RG_B);
  wire clr_sel_lut = (cfg_tbl_sel == AJG_TBL_LUT);
  wire clr_dg_take = clr_tbl_req && clr_sel_dg && !clr_dg_read_s1;
  wire clr_rg_take = clr_tbl_req && clr_sel_rg && !clr_rg_read_s6;
  wire clr_lut_take = clr_tbl_req && clr_sel_lut && !clr_lut_read_s11;
  wire [LANES-1:0] clr_tbl_lanes = {cfg_tbl_write, 1'b1};  // a read uses lane 0 only

  assign clr_tbl_grant = clr_dg_take || clr_rg_take || clr_lut_take;

  // RAM ENABLES FOR TABLE ACCESS
  // Index lane * 3 + component for the curves, lane * 8 + sub-table for the
  // 3D LUT. A curve point's parity picks the even or odd RAM, and a node's
  // parity on each axis the sub-table.
  wire [LANES*COMPS-1:0] clr_dg_tbl_even;
  wire [LANES*COMPS-1:0] clr_dg_tbl_odd;
  wire [LANES*COMPS-1:0] clr_rg_tbl_even;
  wire [LANES*COMPS-1:0] clr_rg_tbl_odd;
  wire [LANES*SUBTABLES-1:0] clr_lut_tbl_ce;
  wire clr_tbl_odd = cfg_tbl_index[0];
  wire [2:0] clr_tbl_sub = {
    cfg_tbl_index[0], cfg_tbl_index[NODE_INDEX_W], cfg_tbl_index[2*NODE_INDEX_W]
  };
  wire [3*HALF_W-1:0] clr_tbl_half = {
    cfg_tbl_index[3*NODE_INDEX_W-1:2*NODE_INDEX_W+1],
    cfg_tbl_index[2*NODE_INDEX_W-1:NODE_INDEX_W+1],
    cfg_tbl_index[NODE_INDEX_W-1:1]
  };

  genvar lane;
  genvar comp;
  genvar sub;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_tbl_lane
      for (comp = 0; comp < COMPS; comp = comp + 1) begin : g_tbl_comp
        localparam [AJG_TBL_SEL_W-1:0] DG_SEL = AJG_TBL_DG_R + comp;
        localparam [AJG_TBL_SEL_W-1:0] RG_SEL = AJG_TBL_RG_R + comp;
        wire dg_hit = clr_dg_take && (cfg_tbl_sel == DG_SEL) && clr_tbl_lanes[lane];
        wire rg_hit = clr_rg_take && (cfg_tbl_sel == RG_SEL) && clr_tbl_lanes[lane];
        assign clr_dg_tbl_even[lane*COMPS+comp] = dg_hit && !clr_tbl_odd;
        assign clr_dg_tbl_odd[lane*COMPS+comp]  = dg_hit && clr_tbl_odd;
        assign clr_rg_tbl_even[lane*COMPS+comp] = rg_hit && !clr_tbl_odd;
        assign clr_rg_tbl_odd[lane*COMPS+comp]  = rg_hit && clr_tbl_odd;
      end

      for (sub = 0; sub < SUBTABLES; sub = sub + 1) begin : g_tbl_sub
        localparam [2:0] SUB = sub;
        assign clr_lut_tbl_ce[lane*SUBTABLES+sub] = clr_lut_take && (clr_tbl_sub == SUB) &&
            clr_tbl_lanes[lane];
      end
    end
  endgenerate

  // OVERLAY FLAGS
  // The rectangle flags come with the DE and wait here for their pair. The
  // overlay's degamma copies take every degamma write but no table read, and
  // they read for pixels in the cycles that the base copies do, so the grant
  // rule covers them. Without the overlay these are tied off, and only the
  // checker reads them.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ LANES-1:0] clr_inside;
  wire [CURVES-1:0] clr_dg_ovl_even;
  wire [CURVES-1:0] clr_dg_ovl_odd;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    if (OVERLAY != 0) begin : g_ovl_flags
      reg [OVL_DELAY*LANES-1:0] clr_de_ovl_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          clr_de_ovl_q <= {(OVL_DELAY * LANES) {1'b0}};
        end else begin
          clr_de_ovl_q <= {clr_de_ovl_q[(OVL_DELAY-1)*LANES-1:0], tgen_de_ovl};
        end
      end

      assign clr_inside = clr_de_ovl_q[OVL_DELAY*LANES-1-:LANES] & {LANES{cfg_ovl_en}};
      assign clr_dg_ovl_even = clr_dg_tbl_even & {CURVES{cfg_tbl_write}};
      assign clr_dg_ovl_odd = clr_dg_tbl_odd & {CURVES{cfg_tbl_write}};
    end else begin : g_no_ovl_flags
      assign clr_inside = {LANES{1'b0}};
      assign clr_dg_ovl_even = {CURVES{1'b0}};
      assign clr_dg_ovl_odd = {CURVES{1'b0}};
    end
  endgenerate

  // LANES
  // Lane 1 and the overlay copies are written together with lane 0 and
  // never read back.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LANES*COMPS*AJG_DG_POINT_W-1:0] clr_dg_rdata;
  wire [LANES*COMPS*AJG_DG_POINT_W-1:0] clr_dg_ovl_rdata;
  wire [LANES*COMPS*AJG_RG_POINT_W-1:0] clr_rg_rdata;
  wire [LANES*AJG_LUT_ENTRY_W-1:0] clr_lut_rdata;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [LANES*LANE_LIN_W-1:0] clr_lin_s5;
  wire [LANES*LANE_LIN_W-1:0] clr_blend_s8;
  wire [LANES*COMPS*AJG_GAMMA_W-1:0] clr_gamma_s13;
  wire [LANES*AJG_COLOR_W-1:0] clr_lut_s20;
  wire [LANES*AJG_COLOR_W-1:0] clr_pix_in = {cvt_pix1, cvt_pix0};
  // Left unread in a build without the overlay.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LANES*LANE_LIN_W-1:0] clr_ovl_lin_s5;
  wire [LANES*AJG_COLOR_W-1:0] clr_ovl_in = {cvt_ovl_pix1, cvt_ovl_pix0};
  wire [LANES*AJG_ALPHA_W-1:0] clr_alpha_in = {cvt_ovl_alpha1, cvt_ovl_alpha0};
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      // Component 0 is R, in the top field of the pixel.
      for (comp = 0; comp < COMPS; comp = comp + 1) begin : g_comp
        localparam CURVE = lane * COMPS + comp;

        // DEGAMMA, STAGES 0 TO 4
        ajg_clr_curve #(
            .IN_W   (COMP_W),
            .OUT_W  (AJG_LIN_W),
            .POINT_W(AJG_DG_POINT_W)
        ) u_dg (
            .clk          (clk),
            .clr_set      (cfg_color_set),
            .clr_in       (clr_pix_in[lane*AJG_COLOR_W+(COMPS-1-comp)*COMP_W+:COMP_W]),
            .clr_read_s1  (clr_dg_read_s1),
            .clr_on_s4    (clr_dg_on_q[DG_ON_STAGES-1]),
            .clr_out_s5   (clr_lin_s5[CURVE*AJG_LIN_W+:AJG_LIN_W]),
            .clr_tbl_even (clr_dg_tbl_even[CURVE]),
            .clr_tbl_odd  (clr_dg_tbl_odd[CURVE]),
            .clr_tbl_we   (cfg_tbl_write),
            .clr_tbl_set  (cfg_tbl_set),
            .clr_tbl_pair (cfg_tbl_index[DG_INDEX_W-1:1]),
            .clr_tbl_wdata(cfg_tbl_wdata[AJG_DG_POINT_W-1:0]),
            .clr_tbl_rdata(clr_dg_rdata[CURVE*AJG_DG_POINT_W+:AJG_DG_POINT_W])
        );

        // OVERLAY DEGAMMA, STAGES 0 TO 4
        if (OVERLAY != 0) begin : g_ovl
          ajg_clr_curve #(
              .IN_W   (COMP_W),
              .OUT_W  (AJG_LIN_W),
              .POINT_W(AJG_DG_POINT_W)
          ) u_dg_ovl (
              .clk          (clk),
              .clr_set      (cfg_color_set),
              .clr_in       (clr_ovl_in[lane*AJG_COLOR_W+(COMPS-1-comp)*COMP_W+:COMP_W]),
              .clr_read_s1  (clr_dg_read_s1),
              .clr_on_s4    (clr_dg_on_q[DG_ON_STAGES-1]),
              .clr_out_s5   (clr_ovl_lin_s5[CURVE*AJG_LIN_W+:AJG_LIN_W]),
              .clr_tbl_even (clr_dg_ovl_even[CURVE]),
              .clr_tbl_odd  (clr_dg_ovl_odd[CURVE]),
              .clr_tbl_we   (cfg_tbl_write),
              .clr_tbl_set  (cfg_tbl_set),
              .clr_tbl_pair (cfg_tbl_index[DG_INDEX_W-1:1]),
              .clr_tbl_wdata(cfg_tbl_wdata[AJG_DG_POINT_W-1:0]),
              .clr_tbl_rdata(clr_dg_ovl_rdata[CURVE*AJG_DG_POINT_W+:AJG_DG_POINT_W])
          );
        end else begin : g_no_ovl
          assign clr_ovl_lin_s5[CURVE*AJG_LIN_W+:AJG_LIN_W] = {AJG_LIN_W{1'b0}};
          assign clr_dg_ovl_rdata[CURVE*AJG_DG_POINT_W+:AJG_DG_POINT_W] = {AJG_DG_POINT_W{1'b0}};
        end

        // REGAMMA, STAGES 8 TO 12
        ajg_clr_curve #(
            .IN_W   (AJG_LIN_W),
            .OUT_W  (AJG_GAMMA_W),
            .POINT_W(AJG_RG_POINT_W)
        ) u_rg (
            .clk          (clk),
            .clr_set      (cfg_color_set),
            .clr_in       (clr_blend_s8[CURVE*AJG_LIN_W+:AJG_LIN_W]),
            .clr_read_s1  (clr_rg_read_s6),
            .clr_on_s4    (clr_rg_on_q[RG_ON_STAGES-1]),
            .clr_out_s5   (clr_gamma_s13[CURVE*AJG_GAMMA_W+:AJG_GAMMA_W]),
            .clr_tbl_even (clr_rg_tbl_even[CURVE]),
            .clr_tbl_odd  (clr_rg_tbl_odd[CURVE]),
            .clr_tbl_we   (cfg_tbl_write),
            .clr_tbl_set  (cfg_tbl_set),
            .clr_tbl_pair (cfg_tbl_index[RG_INDEX_W-1:1]),
            .clr_tbl_wdata(cfg_tbl_wdata[AJG_RG_POINT_W-1:0]),
            .clr_tbl_rdata(clr_rg_rdata[CURVE*AJG_RG_POINT_W+:AJG_RG_POINT_W])
        );
      end

      // BLEND, STAGES 5 TO 7
      if (OVERLAY != 0) begin : g_blend
        ajg_clr_blend u_blend (
            .clk            (clk),
            .rst_n          (rst_n),
            .clr_plane_alpha(cfg_ovl_alpha),
            .clr_inside     (clr_inside[lane]),
            .clr_alpha      (clr_alpha_in[lane*AJG_ALPHA_W+:AJG_ALPHA_W]),
            .clr_base_s5    (clr_lin_s5[lane*LANE_LIN_W+:LANE_LIN_W]),
            .clr_over_s5    (clr_ovl_lin_s5[lane*LANE_LIN_W+:LANE_LIN_W]),
            .clr_out_s8     (clr_blend_s8[lane*LANE_LIN_W+:LANE_LIN_W])
        );
      end else begin : g_delay
        reg [LANE_LIN_W-1:0] clr_lin_s6;
        reg [LANE_LIN_W-1:0] clr_lin_s7;
        reg [LANE_LIN_W-1:0] clr_lin_s8;

        always @(posedge clk) begin
          clr_lin_s6 <= clr_lin_s5[lane*LANE_LIN_W+:LANE_LIN_W];
          clr_lin_s7 <= clr_lin_s6;
          clr_lin_s8 <= clr_lin_s7;
        end

        assign clr_blend_s8[lane*LANE_LIN_W+:LANE_LIN_W] = clr_lin_s8;
      end

      // 3D LUT, STAGES 13 TO 19
      localparam GAMMA_BASE = lane * COMPS * AJG_GAMMA_W;

      ajg_clr_lut u_lut (
          .clk          (clk),
          .clr_set      (cfg_color_set),
          .clr_r_s10    (clr_gamma_s13[GAMMA_BASE+:AJG_GAMMA_W]),
          .clr_g_s10    (clr_gamma_s13[GAMMA_BASE+AJG_GAMMA_W+:AJG_GAMMA_W]),
          .clr_b_s10    (clr_gamma_s13[GAMMA_BASE+2*AJG_GAMMA_W+:AJG_GAMMA_W]),
          .clr_read_s11 (clr_lut_read_s11),
          .clr_on_s16   (clr_lut_on_q[LUT_ON_STAGES-1]),
          .clr_pix_s17  (clr_lut_s20[lane*AJG_COLOR_W+:AJG_COLOR_W]),
          .clr_tbl_ce   (clr_lut_tbl_ce[lane*SUBTABLES+:SUBTABLES]),
          .clr_tbl_we   (cfg_tbl_write),
          .clr_tbl_set  (cfg_tbl_set),
          .clr_tbl_half (clr_tbl_half),
          .clr_tbl_wdata(cfg_tbl_wdata),
          .clr_tbl_rdata(clr_lut_rdata[lane*AJG_LUT_ENTRY_W+:AJG_LUT_ENTRY_W])
      );
    end
  endgenerate

  // STAGE 20 OUTPUT REGISTER
  reg [LANES*AJG_COLOR_W-1:0] clr_pair_s21;

  always @(posedge clk) begin
    clr_pair_s21 <= clr_lut_s20;
  end

  assign clr_pix_valid = clr_valid_q[AJG_CLR_LAT-1];
  assign clr_pix_empty = clr_empty_q[AJG_CLR_LAT-1];
  assign clr_pix0 = clr_pair_s21[0+:AJG_COLOR_W];
  assign clr_pix1 = clr_pair_s21[AJG_COLOR_W+:AJG_COLOR_W];

  // TABLE READ DATA
  // The entry comes straight from lane 0's RAM outputs in the cycle after the
  // grant, and a curve point is zero extended.
  localparam DG_PAD_W = AJG_LUT_ENTRY_W - AJG_DG_POINT_W;
  localparam RG_PAD_W = AJG_LUT_ENTRY_W - AJG_RG_POINT_W;

  wire [AJG_LUT_ENTRY_W-1:0] clr_tbl_entry [0:(1<<AJG_TBL_SEL_W)-1];
  reg  [  AJG_TBL_SEL_W-1:0] clr_tbl_sel_q;

  generate
    for (comp = 0; comp < COMPS; comp = comp + 1) begin : g_tbl_entry
      assign clr_tbl_entry[AJG_TBL_DG_R+comp] = {
        {DG_PAD_W{1'b0}}, clr_dg_rdata[comp*AJG_DG_POINT_W+:AJG_DG_POINT_W]
      };
      assign clr_tbl_entry[AJG_TBL_RG_R+comp] = {
        {RG_PAD_W{1'b0}}, clr_rg_rdata[comp*AJG_RG_POINT_W+:AJG_RG_POINT_W]
      };
    end
  endgenerate

  assign clr_tbl_entry[AJG_TBL_LUT]   = clr_lut_rdata[0+:AJG_LUT_ENTRY_W];
  assign clr_tbl_entry[AJG_TBL_LUT+1] = {AJG_LUT_ENTRY_W{1'b0}};  // no table 7

  always @(posedge clk) begin
    if (!rst_tbl_n) begin
      clr_tbl_sel_q <= AJG_TBL_DG_R;
    end else if (clr_tbl_grant && !cfg_tbl_write) begin
      clr_tbl_sel_q <= cfg_tbl_sel;
    end
  end

  assign clr_tbl_rdata = clr_tbl_entry[clr_tbl_sel_q];

endmodule
