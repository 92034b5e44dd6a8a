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
  localparam COVER_W = AJG_ALPHA_W + AJG_PLANE_ALPHA_W;  // n, up to 1023 * 255
  localparam K_LO_W = 16;
  localparam K_HI_W = 31 - K_LO_W;
  localparam PROD_LO_W = COVER_W + K_LO_W;
  localparam PROD_HI_W = COVER_W + K_HI_W;
  localparam SCALED_W = PROD_HI_W + K_LO_W;
  localparam [K_LO_W-1:0] K_LO = AJG_BLEND_K[K_LO_W-1:0];
  localparam [K_HI_W-1:0] K_HI = AJG_BLEND_K[30:K_LO_W];
  localparam [SCALED_W-1:0] K_ROUND = {{(SCALED_W - 1) {1'b0}}, 1'b1} << (AJG_BLEND_K_SHIFT - 1);

  // BLEND WIDTHS
  // A weight of 65,536 is the only one with bit 16 set, so the multiply
  // takes the low 16 bits and a full weight selects the shifted difference.
  localparam LIN_W = AJG_LIN_W;
  localparam DIFF_W = LIN_W + 1;
  localparam W_LO_W = AJG_WEIGHT_W - 1;
  localparam PROD_W = DIFF_W + W_LO_W + 1;
  localparam SUM_W = PROD_W;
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

  // CYCLE 0 COVERAGE
  reg [COVER_W-1:0] clr_cover_s1;

  always @(posedge clk) begin
    clr_cover_s1 <= clr_inside ? clr_alpha * clr_plane_alpha : {COVER_W{1'b0}};
  end

  // CYCLE 1 COVERAGE TIMES K IN TWO HALVES
  reg [PROD_LO_W-1:0] clr_scaled_lo_s2;
  reg [PROD_HI_W-1:0] clr_scaled_hi_s2;

  always @(posedge clk) begin
    clr_scaled_lo_s2 <= clr_cover_s1 * K_LO;
    clr_scaled_hi_s2 <= clr_cover_s1 * K_HI;
  end

  // CYCLE 2 WEIGHT
  // The bits below the shift are dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SCALED_W-1:0] clr_scaled = {clr_scaled_hi_s2, {K_LO_W{1'b0}}} +
      {{(SCALED_W - PROD_LO_W) {1'b0}}, clr_scaled_lo_s2} + K_ROUND;
  /* verilator lint_on UNUSEDSIGNAL */

  reg [AJG_WEIGHT_W-1:0] clr_weight_s3;
  reg [AJG_WEIGHT_W-1:0] clr_weight_s4;
  reg [AJG_WEIGHT_W-1:0] clr_weight_s5;

  always @(posedge clk) begin
    clr_weight_s3 <= clr_scaled[AJG_BLEND_K_SHIFT+:AJG_WEIGHT_W];
    clr_weight_s4 <= clr_weight_s3;
    clr_weight_s5 <= clr_weight_s4;
  end

  // CYCLE 5 DIFFERENCE
  reg clr_full_s6;
  reg [W_LO_W-1:0] clr_weight_s6;
  reg [COMPS*DIFF_W-1:0] clr_diff_s6;
  reg [COMPS*LIN_W-1:0] clr_base_s6;
  integer d;

  always @(posedge clk) begin
    clr_full_s6   <= clr_weight_s5[AJG_WEIGHT_W-1];
    clr_weight_s6 <= clr_weight_s5[W_LO_W-1:0];
    clr_base_s6   <= clr_base_s5;
    for (d = 0; d < COMPS; d = d + 1) begin
      clr_diff_s6[d*DIFF_W+:DIFF_W] <= clr_inside_q[INSIDE_STAGES-1] ?
          {1'b0, clr_over_s5[d*LIN_W+:LIN_W]} - {1'b0, clr_base_s5[d*LIN_W+:LIN_W]} :
          {DIFF_W{1'b0}};
    end
  end

  // CYCLE 6 MULTIPLY
  function signed [PROD_W-1:0] product;
    input signed [DIFF_W-1:0] diff;
    input full;
    input [W_LO_W-1:0] weight;
    begin
      if (full) begin
        product = {{(PROD_W - DIFF_W - W_LO_W) {diff[DIFF_W-1]}}, diff, {W_LO_W{1'b0}}};
      end else begin
        product = diff * $signed({1'b0, weight});
      end
    end
  endfunction

  reg [COMPS*PROD_W-1:0] clr_prod_s7;
  reg [COMPS*LIN_W-1:0] clr_base_s7;
  integer m;

  always @(posedge clk) begin
    clr_base_s7 <= clr_base_s6;
    for (m = 0; m < COMPS; m = m + 1) begin
      clr_prod_s7[m*PROD_W+:PROD_W] <=
          product(clr_diff_s6[m*DIFF_W+:DIFF_W], clr_full_s6, clr_weight_s6);
    end
  end

  // CYCLE 7 ADD, ROUND AND SHIFT
  // The sum lies in 0 to 2^32 - 1 because the result lies between the two
  // layers' values, so its low 16 bits and its top bits are dropped.
  function [LIN_W-1:0] blend;
    input [LIN_W-1:0] base;
    input [PROD_W-1:0] prod;
    // Only the whole part of the sum is kept.
    /* verilator lint_off UNUSEDSIGNAL */
    reg [SUM_W-1:0] sum;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      sum   = {{(SUM_W - 2 * LIN_W) {1'b0}}, base, {LIN_W{1'b0}}} + prod + ROUND;
      blend = sum[LIN_W+:LIN_W];
    end
  endfunction

  reg [COMPS*LIN_W-1:0] clr_out_q;
  integer b;

  always @(posedge clk) begin
    for (b = 0; b < COMPS; b = b + 1) begin
      clr_out_q[b*LIN_W+:LIN_W] <=
          blend(clr_base_s7[b*LIN_W+:LIN_W], clr_prod_s7[b*PROD_W+:PROD_W]);
    end
  end

  assign clr_out_s8 = clr_out_q;

endmodule
