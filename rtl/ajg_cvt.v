// Pixel unpack, chroma upsampling and color matrix
module ajg_cvt (
    clk,
    rst_n,
    cfg_fmt,
    cfg_csc_mode,
    trd_pix_valid,
    trd_pix_empty,
    trd_pix_word0,
    trd_pix_word1,
    trd_pix_chroma0,
    trd_pix_chroma1,
    cvt_pix_valid,
    cvt_pix_empty,
    cvt_pix0,
    cvt_pix1
);

  `include "ajg_defs.vh"

  input  clk;
  input  rst_n;
  input  [2:0] cfg_fmt;
  input  [1:0] cfg_csc_mode;
  input  trd_pix_valid;
  input  trd_pix_empty;
  input  [AJG_WORD_W-1:0] trd_pix_word0;
  input  [AJG_WORD_W-1:0] trd_pix_word1;
  input  [4*AJG_WORD_W-1:0] trd_pix_chroma0;
  input  [4*AJG_WORD_W-1:0] trd_pix_chroma1;
  output cvt_pix_valid;
  output cvt_pix_empty;
  output [AJG_COLOR_W-1:0] cvt_pix0;
  output [AJG_COLOR_W-1:0] cvt_pix1;

endmodule
