// Pixel unpack, chroma upsampling and color matrix
module ajg_cvt (
    clk,
    rst_n,
    cfg_fmt,
    cfg_csc_mode,
    cfg_premult,
    trd_pix_valid,
    trd_pix_empty,
    trd_pix_word0,
    trd_pix_word1,
    trd_pix_chroma0,
    trd_pix_chroma1,
    cvt_pix_valid,
    cvt_pix_empty,
    cvt_pix0,
    cvt_pix1,
    cvt_pix_alpha0,
    cvt_pix_alpha1
);

  // Shared constants, most of which this unit does not use.
  /* verilator lint_off UNUSEDPARAM */
  `include "ajg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter UNPREMULT = 1;  // 0: no un-premultiply, cfg_premult ignored

  // PIPELINE
  localparam STAGES = AJG_CVT_LAT;
  localparam COMP_W = 10;  // output component
  localparam COEF_W = 15;  // coefficient with a zero sign bit
  localparam LUMA_W = 16;  // stored luma sample

  // ALPHA
  localparam ALPHA8_W = 8;  // stored ARGB8888 alpha
  localparam [AJG_ALPHA_W-1:0] ALPHA_OPAQUE = {AJG_ALPHA_W{1'b1}};
  localparam ALPHA_DELAY_W = (STAGES - 2) * AJG_ALPHA_W;

  // CHROMA FILTER
  localparam ELEMENTS = 4;  // chroma elements behind one pixel
  localparam SAMPLES_W = ELEMENTS * COMP_W;
  localparam FILTER_W = COMP_W + 3;  // weights sum to 8
  localparam FILTER_PAD = FILTER_W - COMP_W;
  localparam [FILTER_W-1:0] FILTER_ROUND = 13'd4;

  // CHROMA ELEMENT FIELDS
  localparam NV12_CB_LSB = 0;
  localparam NV12_CR_LSB = 8;
  localparam P010_CB_LSB = 6;
  localparam P010_CR_LSB = 22;

  // COLOR MATRICES, 12 fractional bits
  localparam [COEF_W-1:0] KY_LIMITED = 15'd4783;
  localparam [COEF_W-1:0] KY_FULL = 15'd4096;
  localparam [COEF_W-1:0] KRV_709_LIMITED = 15'd7365;
  localparam [COEF_W-1:0] KGU_709_LIMITED = 15'd876;
  localparam [COEF_W-1:0] KGV_709_LIMITED = 15'd2189;
  localparam [COEF_W-1:0] KBU_709_LIMITED = 15'd8678;
  localparam [COEF_W-1:0] KRV_709_FULL = 15'd6450;
  localparam [COEF_W-1:0] KGU_709_FULL = 15'd767;
  localparam [COEF_W-1:0] KGV_709_FULL = 15'd1917;
  localparam [COEF_W-1:0] KBU_709_FULL = 15'd7601;
  localparam [COEF_W-1:0] KRV_2020_LIMITED = 15'd6896;
  localparam [COEF_W-1:0] KGU_2020_LIMITED = 15'd770;
  localparam [COEF_W-1:0] KGV_2020_LIMITED = 15'd2672;
  localparam [COEF_W-1:0] KBU_2020_LIMITED = 15'd8799;
  localparam [COEF_W-1:0] KRV_2020_FULL = 15'd6040;
  localparam [COEF_W-1:0] KGU_2020_FULL = 15'd674;
  localparam [COEF_W-1:0] KGV_2020_FULL = 15'd2340;
  localparam [COEF_W-1:0] KBU_2020_FULL = 15'd7706;
  localparam [COMP_W-1:0] Y_OFFSET_LIMITED = 10'd64;

  input clk;
  input rst_n;
  input [2:0] cfg_fmt;
  input [1:0] cfg_csc_mode;
  input cfg_premult;
  input trd_pix_valid;
  input trd_pix_empty;
  // The bits above an NV12 element and the low bits of P010 chroma are dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  input [AJG_WORD_W-1:0] trd_pix_word0;
  input [AJG_WORD_W-1:0] trd_pix_word1;
  input [4*AJG_WORD_W-1:0] trd_pix_chroma0;
  input [4*AJG_WORD_W-1:0] trd_pix_chroma1;
  /* verilator lint_on UNUSEDSIGNAL */
  output cvt_pix_valid;
  output cvt_pix_empty;
  output [AJG_COLOR_W-1:0] cvt_pix0;
  output [AJG_COLOR_W-1:0] cvt_pix1;
  output [AJG_ALPHA_W-1:0] cvt_pix_alpha0;
  output [AJG_ALPHA_W-1:0] cvt_pix_alpha1;

  // FRAME SETTINGS
  reg [2:0] cvt_fmt_q;
  // Held low without the un-premultiply, where only the checker reads it.
  /* verilator lint_off UNUSEDSIGNAL */
  reg cvt_premult_q;
  /* verilator lint_on UNUSEDSIGNAL */
  reg cvt_yuv_q;
  reg cvt_nv12_q;
  reg [COMP_W-1:0] cvt_y_offset_q;
  reg [COEF_W-1:0] cvt_ky_q;
  reg [COEF_W-1:0] cvt_krv_q;
  reg [COEF_W-1:0] cvt_kgu_q;
  reg [COEF_W-1:0] cvt_kgv_q;
  reg [COEF_W-1:0] cvt_kbu_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cvt_fmt_q      <= AJG_FMT_ARGB8888;
      cvt_premult_q  <= 1'b0;
      cvt_yuv_q      <= 1'b0;
      cvt_nv12_q     <= 1'b0;
      cvt_y_offset_q <= Y_OFFSET_LIMITED;
      cvt_ky_q       <= KY_LIMITED;
      cvt_krv_q      <= KRV_709_LIMITED;
      cvt_kgu_q      <= KGU_709_LIMITED;
      cvt_kgv_q      <= KGV_709_LIMITED;
      cvt_kbu_q      <= KBU_709_LIMITED;
    end else begin
      cvt_fmt_q     <= cfg_fmt;
      cvt_premult_q <= cfg_premult && (UNPREMULT != 0);
      cvt_yuv_q     <= (cfg_fmt == AJG_FMT_NV12) || (cfg_fmt == AJG_FMT_P010);
      cvt_nv12_q    <= cfg_fmt == AJG_FMT_NV12;
      case (cfg_csc_mode)
        AJG_CSC_709_FULL: begin
          cvt_y_offset_q <= {COMP_W{1'b0}};
          cvt_ky_q       <= KY_FULL;
          cvt_krv_q      <= KRV_709_FULL;
          cvt_kgu_q      <= KGU_709_FULL;
          cvt_kgv_q      <= KGV_709_FULL;
          cvt_kbu_q      <= KBU_709_FULL;
        end
        AJG_CSC_2020_LIMITED: begin
          cvt_y_offset_q <= Y_OFFSET_LIMITED;
          cvt_ky_q       <= KY_LIMITED;
          cvt_krv_q      <= KRV_2020_LIMITED;
          cvt_kgu_q      <= KGU_2020_LIMITED;
          cvt_kgv_q      <= KGV_2020_LIMITED;
          cvt_kbu_q      <= KBU_2020_LIMITED;
        end
        AJG_CSC_2020_FULL: begin
          cvt_y_offset_q <= {COMP_W{1'b0}};
          cvt_ky_q       <= KY_FULL;
          cvt_krv_q      <= KRV_2020_FULL;
          cvt_kgu_q      <= KGU_2020_FULL;
          cvt_kgv_q      <= KGV_2020_FULL;
          cvt_kbu_q      <= KBU_2020_FULL;
        end
        default: begin
          cvt_y_offset_q <= Y_OFFSET_LIMITED;
          cvt_ky_q       <= KY_LIMITED;
          cvt_krv_q      <= KRV_709_LIMITED;
          cvt_kgu_q      <= KGU_709_LIMITED;
          cvt_kgv_q      <= KGV_709_LIMITED;
          cvt_kbu_q      <= KBU_709_LIMITED;
        end
      endcase
    end
  end

  // VALID AND EMPTY
  reg [STAGES-1:0] cvt_valid_q;
  reg [STAGES-1:0] cvt_empty_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cvt_valid_q <= {STAGES{1'b0}};
      cvt_empty_q <= {STAGES{1'b0}};
    end else begin
      cvt_valid_q <= {cvt_valid_q[STAGES-2:0], trd_pix_valid};
      cvt_empty_q <= {cvt_empty_q[STAGES-2:0], trd_pix_empty};
    end
  end

  // UNPACK RULES
  function [AJG_COLOR_W-1:0] unpack_rgb;
    input [2:0] fmt;
    input [AJG_COLOR_W-1:0] word;
    begin
      case (fmt)
        AJG_FMT_RGB565:
        unpack_rgb = {word[15:11], word[15:11], word[10:5], word[10:7], word[4:0], word[4:0]};
        AJG_FMT_ARGB8888:
        unpack_rgb = {word[23:16], word[23:22], word[15:8], word[15:14], word[7:0], word[7:6]};
        default: unpack_rgb = word[AJG_COLOR_W-1:0];
      endcase
    end
  endfunction

  // Formats without alpha are opaque.
  function [AJG_ALPHA_W-1:0] unpack_alpha;
    input [2:0] fmt;
    input [ALPHA8_W-1:0] top;
    begin
      case (fmt)
        AJG_FMT_ARGB8888: unpack_alpha = {top, top[7:6]};
        AJG_FMT_ARGB2101010: unpack_alpha = {5{top[7:6]}};
        default: unpack_alpha = ALPHA_OPAQUE;
      endcase
    end
  endfunction

  function [COMP_W-1:0] unpack_luma;
    input [2:0] fmt;
    input [LUMA_W-1:0] word;
    begin
      if (fmt == AJG_FMT_NV12) begin
        unpack_luma = {word[7:0], 2'b00};
      end else begin
        unpack_luma = word[15:6];
      end
    end
  endfunction

  function [COMP_W-1:0] unpack_chroma;
    input nv12;
    input [7:0] sample8;
    input [COMP_W-1:0] sample10;
    begin
      unpack_chroma = nv12 ? {sample8, 2'b00} : sample10;
    end
  endfunction

  // Samples from bit 0: C(i0, jn), C(i0, jf), C(i1, jn), C(i1, jf)
  function [COMP_W-1:0] upsample;
    input [SAMPLES_W-1:0] samples;
    reg [FILTER_W-1:0] near;
    reg [FILTER_W-1:0] far;
    // The rounding bits are dropped by the shift.
    /* verilator lint_off UNUSEDSIGNAL */
    reg [FILTER_W-1:0] sum;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      near = {{FILTER_PAD{1'b0}}, samples[0+:COMP_W]} +
          {{FILTER_PAD{1'b0}}, samples[2*COMP_W+:COMP_W]};
      far = {{FILTER_PAD{1'b0}}, samples[COMP_W+:COMP_W]} +
          {{FILTER_PAD{1'b0}}, samples[3*COMP_W+:COMP_W]};
      sum = (near << 1) + near + far + FILTER_ROUND;
      upsample = sum[FILTER_W-1:FILTER_PAD];
    end
  endfunction

  // STAGE 1 INPUT AND CHROMA UNPACK
  reg [AJG_COLOR_W-1:0] cvt_word0_s1;
  reg [AJG_COLOR_W-1:0] cvt_word1_s1;
  reg [ALPHA8_W-1:0] cvt_top0_s1;
  reg [ALPHA8_W-1:0] cvt_top1_s1;
  reg [SAMPLES_W-1:0] cvt_cb0_s1;
  reg [SAMPLES_W-1:0] cvt_cb1_s1;
  reg [SAMPLES_W-1:0] cvt_cr0_s1;
  reg [SAMPLES_W-1:0] cvt_cr1_s1;
  integer k;

  always @(posedge clk) begin
    cvt_word0_s1 <= trd_pix_word0[AJG_COLOR_W-1:0];
    cvt_word1_s1 <= trd_pix_word1[AJG_COLOR_W-1:0];
    cvt_top0_s1  <= trd_pix_word0[AJG_WORD_W-1-:ALPHA8_W];
    cvt_top1_s1  <= trd_pix_word1[AJG_WORD_W-1-:ALPHA8_W];
    for (k = 0; k < ELEMENTS; k = k + 1) begin
      cvt_cb0_s1[k*COMP_W+:COMP_W] <= unpack_chroma(
          cvt_nv12_q,
          trd_pix_chroma0[k*AJG_WORD_W+NV12_CB_LSB+:8],
          trd_pix_chroma0[k*AJG_WORD_W+P010_CB_LSB+:COMP_W]
      );
      cvt_cr0_s1[k*COMP_W+:COMP_W] <= unpack_chroma(
          cvt_nv12_q,
          trd_pix_chroma0[k*AJG_WORD_W+NV12_CR_LSB+:8],
          trd_pix_chroma0[k*AJG_WORD_W+P010_CR_LSB+:COMP_W]
      );
      cvt_cb1_s1[k*COMP_W+:COMP_W] <= unpack_chroma(
          cvt_nv12_q,
          trd_pix_chroma1[k*AJG_WORD_W+NV12_CB_LSB+:8],
          trd_pix_chroma1[k*AJG_WORD_W+P010_CB_LSB+:COMP_W]
      );
      cvt_cr1_s1[k*COMP_W+:COMP_W] <= unpack_chroma(
          cvt_nv12_q,
          trd_pix_chroma1[k*AJG_WORD_W+NV12_CR_LSB+:8],
          trd_pix_chroma1[k*AJG_WORD_W+P010_CR_LSB+:COMP_W]
      );
    end
  end

  // STAGE 2 UNPACK AND CHROMA FILTER
  reg [AJG_COLOR_W-1:0] cvt_rgb0_s2;
  reg [AJG_COLOR_W-1:0] cvt_rgb1_s2;
  reg [AJG_ALPHA_W-1:0] cvt_alpha0_s2;
  reg [AJG_ALPHA_W-1:0] cvt_alpha1_s2;
  reg [COMP_W-1:0] cvt_y0_s2;
  reg [COMP_W-1:0] cvt_y1_s2;
  reg [COMP_W-1:0] cvt_cb0_s2;
  reg [COMP_W-1:0] cvt_cb1_s2;
  reg [COMP_W-1:0] cvt_cr0_s2;
  reg [COMP_W-1:0] cvt_cr1_s2;

  always @(posedge clk) begin
    cvt_rgb0_s2 <= unpack_rgb(cvt_fmt_q, cvt_word0_s1);
    cvt_rgb1_s2 <= unpack_rgb(cvt_fmt_q, cvt_word1_s1);
    cvt_alpha0_s2 <= unpack_alpha(cvt_fmt_q, cvt_top0_s1);
    cvt_alpha1_s2 <= unpack_alpha(cvt_fmt_q, cvt_top1_s1);
    cvt_y0_s2 <= unpack_luma(cvt_fmt_q, cvt_word0_s1[LUMA_W-1:0]);
    cvt_y1_s2 <= unpack_luma(cvt_fmt_q, cvt_word1_s1[LUMA_W-1:0]);
    cvt_cb0_s2 <= upsample(cvt_cb0_s1);
    cvt_cb1_s2 <= upsample(cvt_cb1_s1);
    cvt_cr0_s2 <= upsample(cvt_cr0_s1);
    cvt_cr1_s2 <= upsample(cvt_cr1_s1);
  end

  // RGB DELAY AND UN-PREMULTIPLY
  // RGB formats skip the matrix and wait here so that every format has the
  // same depth. Premultiplied pixels are divided by alpha on the way.
  wire [AJG_COLOR_W-1:0] cvt_rgb0_s5;
  wire [AJG_COLOR_W-1:0] cvt_rgb1_s5;
  reg  [AJG_COLOR_W-1:0] cvt_rgb0_s6;
  reg  [AJG_COLOR_W-1:0] cvt_rgb1_s6;
  reg  [AJG_COLOR_W-1:0] cvt_rgb0_s7;
  reg  [AJG_COLOR_W-1:0] cvt_rgb1_s7;

  generate
    if (UNPREMULT != 0) begin : g_unpremult
      ajg_cvt_unpremult u_unpremult0 (
          .clk         (clk),
          .cvt_premult (cvt_premult_q),
          .cvt_rgb_s2  (cvt_rgb0_s2),
          .cvt_alpha_s2(cvt_alpha0_s2),
          .cvt_rgb_s5  (cvt_rgb0_s5)
      );

      ajg_cvt_unpremult u_unpremult1 (
          .clk         (clk),
          .cvt_premult (cvt_premult_q),
          .cvt_rgb_s2  (cvt_rgb1_s2),
          .cvt_alpha_s2(cvt_alpha1_s2),
          .cvt_rgb_s5  (cvt_rgb1_s5)
      );
    end else begin : g_rgb_delay
      reg [AJG_COLOR_W-1:0] cvt_rgb0_s3;
      reg [AJG_COLOR_W-1:0] cvt_rgb1_s3;
      reg [AJG_COLOR_W-1:0] cvt_rgb0_s4;
      reg [AJG_COLOR_W-1:0] cvt_rgb1_s4;
      reg [AJG_COLOR_W-1:0] cvt_rgb0_q;
      reg [AJG_COLOR_W-1:0] cvt_rgb1_q;

      always @(posedge clk) begin
        cvt_rgb0_s3 <= cvt_rgb0_s2;
        cvt_rgb1_s3 <= cvt_rgb1_s2;
        cvt_rgb0_s4 <= cvt_rgb0_s3;
        cvt_rgb1_s4 <= cvt_rgb1_s3;
        cvt_rgb0_q  <= cvt_rgb0_s4;
        cvt_rgb1_q  <= cvt_rgb1_s4;
      end

      assign cvt_rgb0_s5 = cvt_rgb0_q;
      assign cvt_rgb1_s5 = cvt_rgb1_q;
    end
  endgenerate

  always @(posedge clk) begin
    cvt_rgb0_s6 <= cvt_rgb0_s5;
    cvt_rgb1_s6 <= cvt_rgb1_s5;
    cvt_rgb0_s7 <= cvt_rgb0_s6;
    cvt_rgb1_s7 <= cvt_rgb1_s6;
  end

  // ALPHA DELAY, STAGES 3 TO 8
  reg [ALPHA_DELAY_W-1:0] cvt_alpha0_q;
  reg [ALPHA_DELAY_W-1:0] cvt_alpha1_q;

  always @(posedge clk) begin
    cvt_alpha0_q <= {cvt_alpha0_q[ALPHA_DELAY_W-AJG_ALPHA_W-1:0], cvt_alpha0_s2};
    cvt_alpha1_q <= {cvt_alpha1_q[ALPHA_DELAY_W-AJG_ALPHA_W-1:0], cvt_alpha1_s2};
  end

  // STAGES 3 TO 7 COLOR MATRIX
  wire [AJG_COLOR_W-1:0] cvt_csc0_s7;
  wire [AJG_COLOR_W-1:0] cvt_csc1_s7;

  ajg_cvt_csc u_csc0 (
      .clk(clk),
      .cvt_y_offset(cvt_y_offset_q),
      .cvt_ky(cvt_ky_q),
      .cvt_krv(cvt_krv_q),
      .cvt_kgu(cvt_kgu_q),
      .cvt_kgv(cvt_kgv_q),
      .cvt_kbu(cvt_kbu_q),
      .cvt_y_s2(cvt_y0_s2),
      .cvt_cb_s2(cvt_cb0_s2),
      .cvt_cr_s2(cvt_cr0_s2),
      .cvt_rgb_s7(cvt_csc0_s7)
  );

  ajg_cvt_csc u_csc1 (
      .clk(clk),
      .cvt_y_offset(cvt_y_offset_q),
      .cvt_ky(cvt_ky_q),
      .cvt_krv(cvt_krv_q),
      .cvt_kgu(cvt_kgu_q),
      .cvt_kgv(cvt_kgv_q),
      .cvt_kbu(cvt_kbu_q),
      .cvt_y_s2(cvt_y1_s2),
      .cvt_cb_s2(cvt_cb1_s2),
      .cvt_cr_s2(cvt_cr1_s2),
      .cvt_rgb_s7(cvt_csc1_s7)
  );

  // STAGE 8 OUTPUT
  reg [AJG_COLOR_W-1:0] cvt_pix0_s8;
  reg [AJG_COLOR_W-1:0] cvt_pix1_s8;

  always @(posedge clk) begin
    cvt_pix0_s8 <= cvt_yuv_q ? cvt_csc0_s7 : cvt_rgb0_s7;
    cvt_pix1_s8 <= cvt_yuv_q ? cvt_csc1_s7 : cvt_rgb1_s7;
  end

  assign cvt_pix_valid = cvt_valid_q[STAGES-1];
  assign cvt_pix_empty = cvt_empty_q[STAGES-1];
  assign cvt_pix0 = cvt_pix0_s8;
  assign cvt_pix1 = cvt_pix1_s8;
  assign cvt_pix_alpha0 = cvt_alpha0_q[ALPHA_DELAY_W-1-:AJG_ALPHA_W];
  assign cvt_pix_alpha1 = cvt_alpha1_q[ALPHA_DELAY_W-1-:AJG_ALPHA_W];

endmodule
