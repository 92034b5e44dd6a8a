// Output stage with window, fill and frame CRC
module ajg_out (
    clk,
    rst_n,
    cfg_bg_color,
    cfg_fill_color,
    tgen_de,
    tgen_de_win,
    tgen_de_line_first,
    tgen_de_frame_first,
    tgen_de_frame_last,
    mon_fill,
    cvt_pix_valid,
    cvt_pix_empty,
    cvt_pix0,
    cvt_pix1,
    pix_valid,
    pix_data,
    pix_line_start,
    pix_frame_start,
    out_crc_valid,
    out_crc
);

  `include "ajg_defs.vh"

  input  clk;
  input  rst_n;
  input  [AJG_COLOR_W-1:0] cfg_bg_color;
  input  [AJG_COLOR_W-1:0] cfg_fill_color;
  input  tgen_de;
  input  tgen_de_win;
  input  tgen_de_line_first;
  input  tgen_de_frame_first;
  input  tgen_de_frame_last;
  input  mon_fill;
  input  cvt_pix_valid;
  input  cvt_pix_empty;
  input  [AJG_COLOR_W-1:0] cvt_pix0;
  input  [AJG_COLOR_W-1:0] cvt_pix1;
  output pix_valid;
  output [59:0] pix_data;
  output pix_line_start;
  output pix_frame_start;
  output out_crc_valid;
  output [31:0] out_crc;

endmodule
