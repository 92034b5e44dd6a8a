// Color matrix for one pixel, five register stages
module ajg_cvt_csc (
    clk,
    cvt_y_offset,
    cvt_ky,
    cvt_krv,
    cvt_kgu,
    cvt_kgv,
    cvt_kbu,
    cvt_y_s2,
    cvt_cb_s2,
    cvt_cr_s2,
    cvt_rgb_s7
);

  // Shared constants, most of which this unit does not use.
  /* verilator lint_off UNUSEDPARAM */
  `include "ajg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam COMP_W = 10;
  localparam DIFF_W = COMP_W + 1;  // offset sample, signed
  localparam COEF_W = 15;  // coefficient with a zero sign bit
  localparam PROD_W = COEF_W + DIFF_W;
  localparam SUM_W = PROD_W + 1;
  localparam FRAC_W = 12;
  localparam SHIFT_W = SUM_W - FRAC_W;
  localparam [COMP_W:0] CHROMA_OFFSET = 11'd512;
  localparam signed [SUM_W-1:0] ROUND = 1 <<< (FRAC_W - 1);
  localparam [COMP_W-1:0] COMP_MAX = {COMP_W{1'b1}};

  input clk;
  input [COMP_W-1:0] cvt_y_offset;
  input [COEF_W-1:0] cvt_ky;
  input [COEF_W-1:0] cvt_krv;
  input [COEF_W-1:0] cvt_kgu;
  input [COEF_W-1:0] cvt_kgv;
  input [COEF_W-1:0] cvt_kbu;
  input [COMP_W-1:0] cvt_y_s2;
  input [COMP_W-1:0] cvt_cb_s2;
  input [COMP_W-1:0] cvt_cr_s2;
  output [AJG_COLOR_W-1:0] cvt_rgb_s7;

  // STAGE 3 OFFSETS
  reg signed [DIFF_W-1:0] cvt_y_s3;
  reg signed [DIFF_W-1:0] cvt_cb_s3;
  reg signed [DIFF_W-1:0] cvt_cr_s3;

  always @(posedge clk) begin
    cvt_y_s3  <= $signed({1'b0, cvt_y_s2} - {1'b0, cvt_y_offset});
    cvt_cb_s3 <= $signed({1'b0, cvt_cb_s2} - CHROMA_OFFSET);
    cvt_cr_s3 <= $signed({1'b0, cvt_cr_s2} - CHROMA_OFFSET);
  end

  // STAGE 4 MULTIPLY
  reg signed [PROD_W-1:0] cvt_ky_s4;
  reg signed [PROD_W-1:0] cvt_krv_s4;
  reg signed [PROD_W-1:0] cvt_kgu_s4;
  reg signed [PROD_W-1:0] cvt_kgv_s4;
  reg signed [PROD_W-1:0] cvt_kbu_s4;

  always @(posedge clk) begin
    cvt_ky_s4  <= $signed(cvt_ky) * cvt_y_s3;
    cvt_krv_s4 <= $signed(cvt_krv) * cvt_cr_s3;
    cvt_kgu_s4 <= $signed(cvt_kgu) * cvt_cb_s3;
    cvt_kgv_s4 <= $signed(cvt_kgv) * cvt_cr_s3;
    cvt_kbu_s4 <= $signed(cvt_kbu) * cvt_cb_s3;
  end

  // STAGE 5 FIRST ADD
  // The rounding constant rides on the G term here so that G still needs one adder per stage.
  reg signed [SUM_W-1:0] cvt_r_s5;
  reg signed [SUM_W-1:0] cvt_g_s5;
  reg signed [SUM_W-1:0] cvt_gv_s5;
  reg signed [SUM_W-1:0] cvt_b_s5;

  always @(posedge clk) begin
    cvt_r_s5  <= cvt_ky_s4 + cvt_krv_s4;
    cvt_g_s5  <= cvt_ky_s4 - cvt_kgu_s4;
    cvt_gv_s5 <= cvt_kgv_s4 - ROUND;
    cvt_b_s5  <= cvt_ky_s4 + cvt_kbu_s4;
  end

  // STAGE 6 SECOND ADD
  reg signed [SUM_W-1:0] cvt_r_s6;
  reg signed [SUM_W-1:0] cvt_g_s6;
  reg signed [SUM_W-1:0] cvt_b_s6;

  always @(posedge clk) begin
    cvt_r_s6 <= cvt_r_s5 + ROUND;
    cvt_g_s6 <= cvt_g_s5 - cvt_gv_s5;
    cvt_b_s6 <= cvt_b_s5 + ROUND;
  end

  // STAGE 7 SHIFT AND CLIP
  function [COMP_W-1:0] clip;
    // The fraction bits are dropped by the shift.
    /* verilator lint_off UNUSEDSIGNAL */
    input signed [SUM_W-1:0] sum;
    /* verilator lint_on UNUSEDSIGNAL */
    reg [SHIFT_W-1:0] whole;
    begin
      whole = sum[SUM_W-1:FRAC_W];
      if (whole[SHIFT_W-1]) begin
        clip = {COMP_W{1'b0}};
      end else if (|whole[SHIFT_W-2:COMP_W]) begin
        clip = COMP_MAX;
      end else begin
        clip = whole[COMP_W-1:0];
      end
    end
  endfunction

  reg [AJG_COLOR_W-1:0] cvt_rgb_q;

  always @(posedge clk) begin
    cvt_rgb_q <= {clip(cvt_r_s6), clip(cvt_g_s6), clip(cvt_b_s6)};
  end

  assign cvt_rgb_s7 = cvt_rgb_q;

endmodule
