// Overlay weight and blend of one pixel lane in linear light
module ajg_clr_blend (
    clk,
    rst_n,
    clr_plane_alpha,
    clr_inside,
    clr_alpha,
    clr_base_s5,
    clr_over_s5,
    clr_out_s8
);

  // Shared constants, most of which this unit does not use.
  /* verilator lint_off UNUSEDPARAM */
  `include "ajg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam COMPS = 3;
  localparam INSIDE_STAGES = AJG_CLR_BLEND;  // cycles 0 to 4

  // WEIGHT WIDTHS
  // A whole 10 x 8 or 18 x 31 bit multiply misses the clock after synthesis,
  // so both products of the weight are split into parts with a product
  // each, and the next cycle adds the parts.
  localparam COVER_W = AJG_ALPHA_W + AJG_PLANE_ALPHA_W;  // n, up to 1023 * 255
  localparam PLANE_PART_W = AJG_PLANE_ALPHA_W / 2;
  localparam COVER_PART_W = AJG_ALPHA_W + PLANE_PART_W;
  localparam K_W = 31;
  localparam K_PART_W = 8;
  localparam K_PARTS = (K_W + K_PART_W - 1) / K_PART_W;
  localparam K_PAD_W = K_PARTS * K_PART_W;
  localparam SCALED_PART_W = COVER_W + K_PART_W;
  localparam SCALED_W = COVER_W + K_PAD_W;
  localparam [K_PAD_W-1:0] K_PAD = {{(K_PAD_W - K_W) {1'b0}}, AJG_BLEND_K};
  localparam [SCALED_W-1:0] K_ROUND = {{(SCALED_W - 1) {1'b0}}, 1'b1} << (AJG_BLEND_K_SHIFT - 1);

  // BLEND WIDTHS
  // The weight is multiplied in parts of W_PART_W bits for the same reason,
  // and cycle 7 adds the parts. The sum lies in 0 to 2^32 - 1, so it is
  // formed modulo 2^SUM_W.
  localparam LIN_W = AJG_LIN_W;
  localparam DIFF_W = LIN_W + 1;
  localparam W_PART_W = 6;
  localparam W_PARTS = (AJG_WEIGHT_W + W_PART_W - 1) / W_PART_W;
  localparam W_PAD_W = W_PARTS * W_PART_W;
  localparam PART_PROD_W = DIFF_W + W_PART_W + 1;
  localparam SUM_W = 2 * LIN_W + 2;
  localparam [SUM_W-1:0] ROUND = 1 << (LIN_W - 1);

  input clk;
  input rst_n;
  input [AJG_PLANE_ALPHA_W-1:0] clr_plane_alpha;
  input clr_inside;  // cycle 0: inside the rectangle with OVL_EN set
  input [AJG_ALPHA_W-1:0] clr_alpha;  // cycle 0
  input [COMPS*LIN_W-1:0] clr_base_s5;
  input [COMPS*LIN_W-1:0] clr_over_s5;
  output [COMPS*LIN_W-1:0] clr_out_s8;

  // INSIDE FLAG
  // Outside the rectangle the overlay lanes may hold anything, unknown
  // values in simulation included, so the difference is forced to zero
  // there rather than left to the zero weight.
  reg [INSIDE_STAGES-1:0] clr_inside_q;  // bit n: the flag in cycle n + 1

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clr_inside_q <= {INSIDE_STAGES{1'b0}};
    end else begin
      clr_inside_q <= {clr_inside_q[INSIDE_STAGES-2:0], clr_inside};
    end
  end

  // CYCLE 0 COVERAGE IN TWO PARTS
  reg [COVER_PART_W-1:0] clr_cover_lo_s1;
  reg [COVER_PART_W-1:0] clr_cover_hi_s1;

  always @(posedge clk) begin
    if (clr_inside) begin
      clr_cover_lo_s1 <= clr_alpha * clr_plane_alpha[PLANE_PART_W-1:0];
      clr_cover_hi_s1 <= clr_alpha * clr_plane_alpha[AJG_PLANE_ALPHA_W-1:PLANE_PART_W];
    end else begin
      clr_cover_lo_s1 <= {COVER_PART_W{1'b0}};
      clr_cover_hi_s1 <= {COVER_PART_W{1'b0}};
    end
  end

  // CYCLE 1 COVERAGE
  reg [COVER_W-1:0] clr_cover_s2;

  always @(posedge clk) begin
    clr_cover_s2 <= {{(COVER_W - COVER_PART_W) {1'b0}}, clr_cover_lo_s1} +
        {clr_cover_hi_s1, {PLANE_PART_W{1'b0}}};
  end

  // CYCLE 2 COVERAGE TIMES K IN PARTS
  reg [K_PARTS*SCALED_PART_W-1:0] clr_scaled_s3;
  integer j;

  always @(posedge clk) begin
    for (j = 0; j < K_PARTS; j = j + 1) begin
      clr_scaled_s3[j*SCALED_PART_W+:SCALED_PART_W] <= clr_cover_s2 * K_PAD[j*K_PART_W+:K_PART_W];
    end
  end

  // CYCLE 3 WEIGHT
  function [AJG_WEIGHT_W-1:0] weight;
    input [K_PARTS*SCALED_PART_W-1:0] parts;
    // The bits below the shift and the top bits, which stay zero, are dropped.
    /* verilator lint_off UNUSEDSIGNAL */
    reg [SCALED_W-1:0] sum;
    /* verilator lint_on UNUSEDSIGNAL */
    integer p;
    begin
      sum = K_ROUND;
      for (p = 0; p < K_PARTS; p = p + 1) begin
        sum = sum + ({{(SCALED_W - SCALED_PART_W) {1'b0}}, parts[p*SCALED_PART_W+:SCALED_PART_W]} <<
            (p * K_PART_W));
      end
      weight = sum[AJG_BLEND_K_SHIFT+:AJG_WEIGHT_W];
    end
  endfunction

  reg [AJG_WEIGHT_W-1:0] clr_weight_s4;
  reg [AJG_WEIGHT_W-1:0] clr_weight_s5;

  always @(posedge clk) begin
    clr_weight_s4 <= weight(clr_scaled_s3);
    clr_weight_s5 <= clr_weight_s4;
  end

  // CYCLE 5 DIFFERENCE
  reg [AJG_WEIGHT_W-1:0] clr_weight_s6;
  reg [COMPS*DIFF_W-1:0] clr_diff_s6;
  reg [COMPS*LIN_W-1:0] clr_base_s6;
  integer d;

  always @(posedge clk) begin
    clr_weight_s6 <= clr_weight_s5;
    clr_base_s6   <= clr_base_s5;
    for (d = 0; d < COMPS; d = d + 1) begin
      clr_diff_s6[d*DIFF_W+:DIFF_W] <= clr_inside_q[INSIDE_STAGES-1] ?
          {1'b0, clr_over_s5[d*LIN_W+:LIN_W]} - {1'b0, clr_base_s5[d*LIN_W+:LIN_W]} :
          {DIFF_W{1'b0}};
    end
  end

  // CYCLE 6 MULTIPLY IN PARTS
  localparam PARTS_W = W_PARTS * PART_PROD_W;

  wire [W_PAD_W-1:0] clr_weight_pad = {{(W_PAD_W - AJG_WEIGHT_W) {1'b0}}, clr_weight_s6};
  reg [COMPS*PARTS_W-1:0] clr_prod_s7;
  reg [COMPS*LIN_W-1:0] clr_base_s7;
  integer m;
  integer k;

  always @(posedge clk) begin
    clr_base_s7 <= clr_base_s6;
    for (m = 0; m < COMPS; m = m + 1) begin
      for (k = 0; k < W_PARTS; k = k + 1) begin
        clr_prod_s7[m*PARTS_W+k*PART_PROD_W+:PART_PROD_W] <= $signed(
            clr_diff_s6[m*DIFF_W+:DIFF_W]) * $signed({1'b0, clr_weight_pad[k*W_PART_W+:W_PART_W]});
      end
    end
  end

  // CYCLE 7 SUM, ROUND AND SHIFT
  // The result lies between the two layers' values, so only bits 31:16 of
  // the sum are kept.
  function [LIN_W-1:0] blend;
    input [LIN_W-1:0] base;
    input [PARTS_W-1:0] parts;
    reg [PART_PROD_W-1:0] part;
    // Only the whole part of the sum is kept.
    /* verilator lint_off UNUSEDSIGNAL */
    reg [SUM_W-1:0] sum;
    /* verilator lint_on UNUSEDSIGNAL */
    integer p;
    begin
      sum = {{(SUM_W - 2 * LIN_W) {1'b0}}, base, {LIN_W{1'b0}}} + ROUND;
      for (p = 0; p < W_PARTS; p = p + 1) begin
        part = parts[p*PART_PROD_W+:PART_PROD_W];
        sum  = sum + ({{(SUM_W - PART_PROD_W) {part[PART_PROD_W-1]}}, part} << (p * W_PART_W));
      end
      blend = sum[LIN_W+:LIN_W];
    end
  endfunction

  reg [COMPS*LIN_W-1:0] clr_out_q;
  integer b;

  always @(posedge clk) begin
    for (b = 0; b < COMPS; b = b + 1) begin
      clr_out_q[b*LIN_W+:LIN_W] <=
          blend(clr_base_s7[b*LIN_W+:LIN_W], clr_prod_s7[b*PARTS_W+:PARTS_W]);
    end
  end

  assign clr_out_s8 = clr_out_q;

endmodule
