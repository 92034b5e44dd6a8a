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
  localparam RECIP_PART_W = 7;  // the reciprocal is multiplied in parts
  localparam RECIP_PARTS = (RECIP_W + RECIP_PART_W - 1) / RECIP_PART_W;
  localparam RECIP_PAD_W = RECIP_PARTS * RECIP_PART_W - RECIP_W;
  localparam PART_W = COMP_W + RECIP_PART_W;
  localparam PARTS_W = RECIP_PARTS * PART_W;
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
  reg [RECIP_PARTS*RECIP_PART_W-1:0] cvt_recip_s3;

  always @(posedge clk) begin
    cvt_rgb_s3   <= cvt_rgb_s2;
    cvt_recip_s3 <= {{RECIP_PAD_W{1'b0}}, cvt_recip};
  end

  // STAGE 4 MULTIPLY
  // A whole 10 x 27 bit multiply misses the clock after synthesis, so each
  // part of the reciprocal has its own product and stage 5 adds them.
  reg [AJG_COLOR_W-1:0] cvt_rgb_s4;
  reg [COMPS*PARTS_W-1:0] cvt_part_s4;
  integer m;
  integer k;

  always @(posedge clk) begin
    cvt_rgb_s4 <= cvt_rgb_s3;
    for (m = 0; m < COMPS; m = m + 1) begin
      for (k = 0; k < RECIP_PARTS; k = k + 1) begin
        cvt_part_s4[m*PARTS_W+k*PART_W+:PART_W] <= cvt_rgb_s3[m*COMP_W+:COMP_W] *
            cvt_recip_s3[k*RECIP_PART_W+:RECIP_PART_W];
      end
    end
  end

  // STAGE 5 SUM, ROUND AND LIMIT
  function [COMP_W-1:0] limit;
    input [PARTS_W-1:0] parts;
    reg [PROD_W-1:0] sum;
    integer p;
    begin
      sum = ROUND;
      for (p = 0; p < RECIP_PARTS; p = p + 1) begin
        sum = sum + ({{(PROD_W - PART_W) {1'b0}}, parts[p*PART_W+:PART_W]} << (p * RECIP_PART_W));
      end
      sum   = sum >> AJG_UNPREMULT_SHIFT;
      limit = (|sum[PROD_W-1:COMP_W]) ? COMP_MAX : sum[COMP_W-1:0];
    end
  endfunction

  reg [AJG_COLOR_W-1:0] cvt_straight;
  integer c;

  always @(*) begin
    for (c = 0; c < COMPS; c = c + 1) begin
      cvt_straight[c*COMP_W+:COMP_W] = limit(cvt_part_s4[c*PARTS_W+:PARTS_W]);
    end
  end

  reg [AJG_COLOR_W-1:0] cvt_rgb_q;

  always @(posedge clk) begin
    cvt_rgb_q <= cvt_premult ? cvt_straight : cvt_rgb_s4;
  end

  assign cvt_rgb_s5 = cvt_rgb_q;

endmodule
