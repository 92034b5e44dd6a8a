// Tetrahedral 3D LUT for one pixel lane, seven register stages
module ajg_clr_lut (
    clk,
    clr_set,
    clr_r_s10,
    clr_g_s10,
    clr_b_s10,
    clr_read_s11,
    clr_on_s16,
    clr_pix_s17,
    clr_tbl_ce,
    clr_tbl_we,
    clr_tbl_set,
    clr_tbl_half,
    clr_tbl_wdata,
    clr_tbl_rdata
);

  // Shared constants, most of which this unit does not use.
  /* verilator lint_off UNUSEDPARAM */
  `include "ajg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam COMP_W = AJG_COLOR_W / 3;
  localparam IN_W = AJG_GAMMA_W;
  localparam FRAC_W = 8;
  localparam NODE_W = IN_W - FRAC_W;
  localparam HALF_W = NODE_W;  // half node index, 0 to 8
  localparam NODE_AW = 10;  // 729 nodes of one sub-table and set
  localparam RAM_AW = NODE_AW + 1;
  localparam RAM_DEPTH = 1 << RAM_AW;
  localparam SUBTABLES = 8;
  localparam ENTRY_W = AJG_LUT_ENTRY_W;
  localparam ENTRY_COMP_W = AJG_LUT_COMP_W;

  // ARITHMETIC WIDTHS
  localparam DIFF_W = ENTRY_COMP_W + 1;
  localparam W_HALF_W = FRAC_W / 2;  // weights are multiplied in two halves
  localparam PROD_W = DIFF_W + W_HALF_W + 1;
  localparam SUM_W = 24;
  localparam SHIFT = 10;
  localparam WHOLE_W = SUM_W - SHIFT;
  localparam signed [SUM_W-1:0] ROUND = 1 <<< (SHIFT - 1);
  localparam [COMP_W-1:0] COMP_MAX = {COMP_W{1'b1}};

  // AXIS MASKS, BIT 2 R, BIT 1 G, BIT 0 B
  localparam [2:0] AXIS_R = 3'b100;
  localparam [2:0] AXIS_G = 3'b010;
  localparam [2:0] AXIS_B = 3'b001;

  input clk;
  input clr_set;
  input [IN_W-1:0] clr_r_s10;
  input [IN_W-1:0] clr_g_s10;
  input [IN_W-1:0] clr_b_s10;
  input clr_read_s11;
  input clr_on_s16;
  output [AJG_COLOR_W-1:0] clr_pix_s17;
  input [SUBTABLES-1:0] clr_tbl_ce;
  input clr_tbl_we;
  input clr_tbl_set;
  input [3*HALF_W-1:0] clr_tbl_half;  // {B, G, R} node index >> 1
  input [ENTRY_W-1:0] clr_tbl_wdata;
  output [ENTRY_W-1:0] clr_tbl_rdata;

  // Node (i, j, k) of sub-table (i % 2, j % 2, k % 2), from half indices
  function [NODE_AW-1:0] node_addr;
    input [HALF_W-1:0] half_r;
    input [HALF_W-1:0] half_g;
    input [HALF_W-1:0] half_b;
    reg [NODE_AW-1:0] wide_r;
    reg [NODE_AW-1:0] wide_g;
    reg [NODE_AW-1:0] wide_b;
    begin
      wide_r = {{(NODE_AW - HALF_W) {1'b0}}, half_r};
      wide_g = {{(NODE_AW - HALF_W) {1'b0}}, half_g};
      wide_b = {{(NODE_AW - HALF_W) {1'b0}}, half_b};
      node_addr = (wide_r << 6) + (wide_r << 4) + wide_r + (wide_g << 3) + wide_g + wide_b;
    end
  endfunction

  // Fraction of the one axis in a one-hot mask
  function [FRAC_W-1:0] pick;
    input [2:0] axis;
    input [FRAC_W-1:0] frac_r;
    input [FRAC_W-1:0] frac_g;
    input [FRAC_W-1:0] frac_b;
    begin
      pick = ({FRAC_W{axis[2]}} & frac_r) | ({FRAC_W{axis[1]}} & frac_g) |
          ({FRAC_W{axis[0]}} & frac_b);
    end
  endfunction

  function signed [SUM_W-1:0] widen;
    input signed [PROD_W-1:0] product;
    begin
      widen = {{(SUM_W - PROD_W) {product[PROD_W-1]}}, product};
    end
  endfunction

  // STAGE 10 NODE, FRACTIONS AND TETRAHEDRON
  wire [NODE_W-1:0] clr_node_r = clr_r_s10[IN_W-1:FRAC_W];
  wire [NODE_W-1:0] clr_node_g = clr_g_s10[IN_W-1:FRAC_W];
  wire [NODE_W-1:0] clr_node_b = clr_b_s10[IN_W-1:FRAC_W];
  wire [FRAC_W-1:0] clr_frac_r = clr_r_s10[FRAC_W-1:0];
  wire [FRAC_W-1:0] clr_frac_g = clr_g_s10[FRAC_W-1:0];
  wire [FRAC_W-1:0] clr_frac_b = clr_b_s10[FRAC_W-1:0];
  wire [2:0] clr_parity = {clr_node_r[0], clr_node_g[0], clr_node_b[0]};

  // The tetrahedron is named by its first axis, whose corner is CA, and its
  // last axis, which CB leaves out. Ties fall as in the specification.
  wire clr_r_gt_g = clr_frac_r > clr_frac_g;
  wire clr_g_gt_b = clr_frac_g > clr_frac_b;
  wire clr_r_gt_b = clr_frac_r > clr_frac_b;
  wire clr_b_gt_g = clr_frac_b > clr_frac_g;
  wire clr_b_gt_r = clr_frac_b > clr_frac_r;

  reg [2:0] clr_first;
  reg [2:0] clr_last;

  always @* begin
    if (clr_r_gt_g && clr_g_gt_b) begin
      clr_first = AXIS_R;
      clr_last  = AXIS_B;
    end else if (clr_r_gt_g && clr_r_gt_b) begin
      clr_first = AXIS_R;
      clr_last  = AXIS_G;
    end else if (clr_r_gt_g) begin
      clr_first = AXIS_B;
      clr_last  = AXIS_G;
    end else if (clr_b_gt_g) begin
      clr_first = AXIS_B;
      clr_last  = AXIS_R;
    end else if (clr_b_gt_r) begin
      clr_first = AXIS_G;
      clr_last  = AXIS_R;
    end else begin
      clr_first = AXIS_G;
      clr_last  = AXIS_B;
    end
  end

  // SUB-TABLE ADDRESSES
  // Sub-table (a, b, c) holds the corner whose node has that parity. On an
  // axis with an odd node it is the upper corner, one half index on.
  wire [SUBTABLES*RAM_AW-1:0] clr_addr;

  genvar q;
  generate
    for (q = 0; q < SUBTABLES; q = q + 1) begin : g_addr
      localparam [2:0] SUB = q;
      wire [HALF_W-1:0] half_r = {1'b0, clr_node_r[NODE_W-1:1]} +
          {{(HALF_W - 1) {1'b0}}, clr_parity[2] && !SUB[2]};
      wire [HALF_W-1:0] half_g = {1'b0, clr_node_g[NODE_W-1:1]} +
          {{(HALF_W - 1) {1'b0}}, clr_parity[1] && !SUB[1]};
      wire [HALF_W-1:0] half_b = {1'b0, clr_node_b[NODE_W-1:1]} +
          {{(HALF_W - 1) {1'b0}}, clr_parity[0] && !SUB[0]};
      assign clr_addr[q*RAM_AW+:RAM_AW] = {clr_set, node_addr(half_r, half_g, half_b)};
    end
  endgenerate

  // The stage-off value, min(1023, (z + 2) >> 2), is formed here and carried
  // to the last stage.
  localparam [IN_W:0] PASS_ROUND = 2;

  function [COMP_W-1:0] pass;
    input [IN_W-1:0] code;
    // The two bits below the result are dropped.
    /* verilator lint_off UNUSEDSIGNAL */
    reg [IN_W:0] rounded;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      rounded = {1'b0, code} + PASS_ROUND;
      pass = rounded[IN_W] ? COMP_MAX : rounded[IN_W-1:2];
    end
  endfunction

  reg [SUBTABLES*RAM_AW-1:0] clr_addr_s11;
  reg [2:0] clr_sub_c000_s11;
  reg [2:0] clr_sub_ca_s11;
  reg [2:0] clr_sub_cb_s11;
  reg [2:0] clr_sub_c111_s11;
  reg [3*FRAC_W-1:0] clr_frac_s11;
  reg [2:0] clr_first_s11;
  reg [2:0] clr_last_s11;
  reg [AJG_COLOR_W-1:0] clr_pass_s11;

  always @(posedge clk) begin
    clr_addr_s11 <= clr_addr;
    clr_sub_c000_s11 <= clr_parity;
    clr_sub_ca_s11 <= clr_parity ^ clr_first;
    clr_sub_cb_s11 <= clr_parity ^ ~clr_last;
    clr_sub_c111_s11 <= ~clr_parity;
    clr_frac_s11 <= {clr_frac_r, clr_frac_g, clr_frac_b};
    clr_first_s11 <= clr_first;
    clr_last_s11 <= clr_last;
    clr_pass_s11 <= {pass(clr_r_s10), pass(clr_g_s10), pass(clr_b_s10)};
  end

  // TABLE ADDRESS
  wire [HALF_W-1:0] clr_tbl_half_r = clr_tbl_half[0+:HALF_W];
  wire [HALF_W-1:0] clr_tbl_half_g = clr_tbl_half[HALF_W+:HALF_W];
  wire [HALF_W-1:0] clr_tbl_half_b = clr_tbl_half[2*HALF_W+:HALF_W];
  wire [RAM_AW-1:0] clr_tbl_addr = {
    clr_tbl_set, node_addr(clr_tbl_half_r, clr_tbl_half_g, clr_tbl_half_b)
  };

  // STAGE 11 SUB-TABLE RAMS
  wire [ENTRY_W-1:0] clr_entry[0:SUBTABLES-1];

  generate
    for (q = 0; q < SUBTABLES; q = q + 1) begin : g_sub
      wire clr_ram_ce = clr_read_s11 || clr_tbl_ce[q];
      wire clr_ram_we = clr_tbl_ce[q] && clr_tbl_we;

      ajg_ram_sp #(
          .DEPTH(RAM_DEPTH),
          .WIDTH(ENTRY_W),
          .KEEP_THROUGH_RESET(1)
      ) u_ram (
          .clk  (clk),
          .ce   (clr_ram_ce),
          .we   (clr_ram_we),
          .addr (clr_read_s11 ? clr_addr_s11[q*RAM_AW+:RAM_AW] : clr_tbl_addr),
          .wdata(clr_tbl_wdata),
          .rdata(clr_entry[q])
      );
    end
  endgenerate

  reg [2:0] clr_sub_c000_s12;
  reg [2:0] clr_sub_ca_s12;
  reg [2:0] clr_sub_cb_s12;
  reg [2:0] clr_sub_c111_s12;
  reg [3*FRAC_W-1:0] clr_frac_s12;
  reg [2:0] clr_first_s12;
  reg [2:0] clr_last_s12;
  reg [AJG_COLOR_W-1:0] clr_pass_s12;

  always @(posedge clk) begin
    clr_sub_c000_s12 <= clr_sub_c000_s11;
    clr_sub_ca_s12 <= clr_sub_ca_s11;
    clr_sub_cb_s12 <= clr_sub_cb_s11;
    clr_sub_c111_s12 <= clr_sub_c111_s11;
    clr_frac_s12 <= clr_frac_s11;
    clr_first_s12 <= clr_first_s11;
    clr_last_s12 <= clr_last_s11;
    clr_pass_s12 <= clr_pass_s11;
  end

  // TABLE READ BACK
  reg [SUBTABLES-1:0] clr_tbl_sub_q;
  reg [ENTRY_W-1:0] clr_tbl_entry;
  integer sub_index;

  always @(posedge clk) begin
    if (|clr_tbl_ce) begin
      clr_tbl_sub_q <= clr_tbl_ce;
    end
  end

  always @* begin
    clr_tbl_entry = {ENTRY_W{1'b0}};
    for (sub_index = 0; sub_index < SUBTABLES; sub_index = sub_index + 1) begin
      clr_tbl_entry = clr_tbl_entry | ({ENTRY_W{clr_tbl_sub_q[sub_index]}} & clr_entry[sub_index]);
    end
  end

  assign clr_tbl_rdata = clr_tbl_entry;

  // STAGE 12 VERTICES
  reg [ENTRY_W-1:0] clr_c000_s13;
  reg [ENTRY_W-1:0] clr_ca_s13;
  reg [ENTRY_W-1:0] clr_cb_s13;
  reg [ENTRY_W-1:0] clr_c111_s13;
  reg [3*FRAC_W-1:0] clr_frac_s13;
  reg [2:0] clr_first_s13;
  reg [2:0] clr_last_s13;
  reg [AJG_COLOR_W-1:0] clr_pass_s13;

  always @(posedge clk) begin
    clr_c000_s13 <= clr_entry[clr_sub_c000_s12];
    clr_ca_s13 <= clr_entry[clr_sub_ca_s12];
    clr_cb_s13 <= clr_entry[clr_sub_cb_s12];
    clr_c111_s13 <= clr_entry[clr_sub_c111_s12];
    clr_frac_s13 <= clr_frac_s12;
    clr_first_s13 <= clr_first_s12;
    clr_last_s13 <= clr_last_s12;
    clr_pass_s13 <= clr_pass_s12;
  end

  // STAGE 13 ORDERED WEIGHTS
  wire [FRAC_W-1:0] clr_frac_r_s13 = clr_frac_s13[2*FRAC_W+:FRAC_W];
  wire [FRAC_W-1:0] clr_frac_g_s13 = clr_frac_s13[FRAC_W+:FRAC_W];
  wire [FRAC_W-1:0] clr_frac_b_s13 = clr_frac_s13[0+:FRAC_W];
  wire [2:0] clr_middle_s13 = ~(clr_first_s13 | clr_last_s13);

  reg [FRAC_W-1:0] clr_w1_s14;
  reg [FRAC_W-1:0] clr_w2_s14;
  reg [FRAC_W-1:0] clr_w3_s14;
  reg [AJG_COLOR_W-1:0] clr_pass_s14;
  reg [AJG_COLOR_W-1:0] clr_pass_s15;
  reg [AJG_COLOR_W-1:0] clr_pass_s16;

  always @(posedge clk) begin
    clr_w1_s14   <= pick(clr_first_s13, clr_frac_r_s13, clr_frac_g_s13, clr_frac_b_s13);
    clr_w2_s14   <= pick(clr_middle_s13, clr_frac_r_s13, clr_frac_g_s13, clr_frac_b_s13);
    clr_w3_s14   <= pick(clr_last_s13, clr_frac_r_s13, clr_frac_g_s13, clr_frac_b_s13);
    clr_pass_s14 <= clr_pass_s13;
    clr_pass_s15 <= clr_pass_s14;
    clr_pass_s16 <= clr_pass_s15;
  end

  // PER COMPONENT, ENTRY FIELD E TO PIXEL FIELD 2 - E
  genvar e;
  generate
    for (e = 0; e < 3; e = e + 1) begin : g_comp
      wire [ENTRY_COMP_W-1:0] c000 = clr_c000_s13[e*ENTRY_COMP_W+:ENTRY_COMP_W];
      wire [ENTRY_COMP_W-1:0] ca = clr_ca_s13[e*ENTRY_COMP_W+:ENTRY_COMP_W];
      wire [ENTRY_COMP_W-1:0] cb = clr_cb_s13[e*ENTRY_COMP_W+:ENTRY_COMP_W];
      wire [ENTRY_COMP_W-1:0] c111 = clr_c111_s13[e*ENTRY_COMP_W+:ENTRY_COMP_W];

      // STAGE 13 DIFFERENCES
      reg [ENTRY_COMP_W-1:0] c000_s14;
      reg signed [DIFF_W-1:0] diff1_s14;
      reg signed [DIFF_W-1:0] diff2_s14;
      reg signed [DIFF_W-1:0] diff3_s14;

      always @(posedge clk) begin
        c000_s14  <= c000;
        diff1_s14 <= $signed({1'b0, ca} - {1'b0, c000});
        diff2_s14 <= $signed({1'b0, cb} - {1'b0, ca});
        diff3_s14 <= $signed({1'b0, c111} - {1'b0, cb});
      end

      // STAGE 14 MULTIPLY, LOW AND HIGH WEIGHT HALVES
      reg [ENTRY_COMP_W-1:0] c000_s15;
      reg signed [PROD_W-1:0] low1_s15;
      reg signed [PROD_W-1:0] high1_s15;
      reg signed [PROD_W-1:0] low2_s15;
      reg signed [PROD_W-1:0] high2_s15;
      reg signed [PROD_W-1:0] low3_s15;
      reg signed [PROD_W-1:0] high3_s15;

      always @(posedge clk) begin
        c000_s15  <= c000_s14;
        low1_s15  <= $signed({1'b0, clr_w1_s14[W_HALF_W-1:0]}) * diff1_s14;
        high1_s15 <= $signed({1'b0, clr_w1_s14[FRAC_W-1:W_HALF_W]}) * diff1_s14;
        low2_s15  <= $signed({1'b0, clr_w2_s14[W_HALF_W-1:0]}) * diff2_s14;
        high2_s15 <= $signed({1'b0, clr_w2_s14[FRAC_W-1:W_HALF_W]}) * diff2_s14;
        low3_s15  <= $signed({1'b0, clr_w3_s14[W_HALF_W-1:0]}) * diff3_s14;
        high3_s15 <= $signed({1'b0, clr_w3_s14[FRAC_W-1:W_HALF_W]}) * diff3_s14;
      end

      // STAGE 15 SUM
      wire signed [SUM_W-1:0] base = $signed(
          {{(SUM_W - ENTRY_COMP_W - FRAC_W) {1'b0}}, c000_s15, {FRAC_W{1'b0}}}
      );
      wire signed [SUM_W-1:0] low_sum = widen(low1_s15) + widen(low2_s15) + widen(low3_s15);
      wire signed [SUM_W-1:0] high_sum = widen(high1_s15) + widen(high2_s15) + widen(high3_s15);
      reg signed [SUM_W-1:0] sum_s16;

      always @(posedge clk) begin
        sum_s16 <= base + low_sum + (high_sum <<< W_HALF_W);
      end

      // STAGE 16 ROUND, SHIFT AND CLIP
      // The weights of the four vertices are never negative and sum to 256,
      // so the sum is never negative and only the top is clipped. The
      // fraction bits are dropped by the shift.
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [SUM_W-1:0] rounded = sum_s16 + ROUND;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [WHOLE_W-1:0] whole = rounded[SUM_W-1:SHIFT];
      wire [COMP_W-1:0] clipped = (|whole[WHOLE_W-1:COMP_W]) ? COMP_MAX : whole[COMP_W-1:0];
      wire [COMP_W-1:0] passed = clr_pass_s16[(2-e)*COMP_W+:COMP_W];
      reg [COMP_W-1:0] out_s17;

      always @(posedge clk) begin
        out_s17 <= clr_on_s16 ? clipped : passed;
      end

      assign clr_pix_s17[(2-e)*COMP_W+:COMP_W] = out_s17;
    end
  endgenerate

endmodule
