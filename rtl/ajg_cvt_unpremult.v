// Un-premultiply of one RGB pixel by its alpha, three register stages
module ajg_cvt_unpremult (
    clk,
    cvt_premult,
    cvt_rgb_s2,
    cvt_alpha_s2,
    cvt_rgb_s5
);

  // Shared constants, most of which this unit does not use.
  /* verilator lint_off UNUSEDPARAM */
  `include "ajg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam COMPS = 3;
  localparam COMP_W = AJG_COLOR_W / COMPS;
  localparam ALPHA8_W = 8;  // table index, the top bits of the widened alpha
  localparam RECIP_W = 27;
  localparam PROD_W = COMP_W + RECIP_W;
  localparam [PROD_W-1:0] ROUND = 1 << (AJG_UNPREMULT_SHIFT - 1);
  localparam [COMP_W-1:0] COMP_MAX = {COMP_W{1'b1}};

  input clk;
  input cvt_premult;
  input [AJG_COLOR_W-1:0] cvt_rgb_s2;
  // Only the top 8 bits index the table.
  /* verilator lint_off UNUSEDSIGNAL */
  input [AJG_ALPHA_W-1:0] cvt_alpha_s2;
  /* verilator lint_on UNUSEDSIGNAL */
  output [AJG_COLOR_W-1:0] cvt_rgb_s5;

  // STAGE 3 RECIPROCAL
  wire [RECIP_W-1:0] cvt_recip;

  ajg_cvt_recip u_recip (
      .cvt_alpha(cvt_alpha_s2[AJG_ALPHA_W-1-:ALPHA8_W]),
      .cvt_recip(cvt_recip)
  );

  reg [AJG_COLOR_W-1:0] cvt_rgb_s3;
  reg [RECIP_W-1:0] cvt_recip_s3;

  always @(posedge clk) begin
    cvt_rgb_s3   <= cvt_rgb_s2;
    cvt_recip_s3 <= cvt_recip;
  end

  // STAGE 4 MULTIPLY
  reg [AJG_COLOR_W-1:0] cvt_rgb_s4;
  reg [COMPS*PROD_W-1:0] cvt_prod_s4;
  integer p;

  always @(posedge clk) begin
    cvt_rgb_s4 <= cvt_rgb_s3;
    for (p = 0; p < COMPS; p = p + 1) begin
      cvt_prod_s4[p*PROD_W+:PROD_W] <= {{RECIP_W{1'b0}}, cvt_rgb_s3[p*COMP_W+:COMP_W]} *
          {{COMP_W{1'b0}}, cvt_recip_s3};
    end
  end

  // STAGE 5 ROUND AND LIMIT
  function [COMP_W-1:0] limit;
    input [PROD_W-1:0] product;
    reg [PROD_W-1:0] rounded;
    begin
      rounded = (product + ROUND) >> AJG_UNPREMULT_SHIFT;
      limit   = (|rounded[PROD_W-1:COMP_W]) ? COMP_MAX : rounded[COMP_W-1:0];
    end
  endfunction

  reg [AJG_COLOR_W-1:0] cvt_straight;
  integer c;

  always @(*) begin
    for (c = 0; c < COMPS; c = c + 1) begin
      cvt_straight[c*COMP_W+:COMP_W] = limit(cvt_prod_s4[c*PROD_W+:PROD_W]);
    end
  end

  reg [AJG_COLOR_W-1:0] cvt_rgb_q;

  always @(posedge clk) begin
    cvt_rgb_q <= cvt_premult ? cvt_straight : cvt_rgb_s4;
  end

  assign cvt_rgb_s5 = cvt_rgb_q;

endmodule
