// Output-order transpose buffer reader
module ajg_trd (
    clk,
    rst_n,
    cfg_fmt,
    cfg_rot,
    cfg_mirror,
    cfg_transposed,
    cfg_src_x,
    cfg_src_y,
    cfg_src_w,
    cfg_src_h,
    cfg_out_w,
    cfg_out_h,
    cfg_band_skip,
    cfg_band_last,
    tgen_frame_start,
    tgen_de_win,
    mon_abort,
    tbuf_bank_full,
    trd_bank_take,
    trd_bank_release,
    trd_bank,
    trd_rd_bank,
    trd_rd_en,
    trd_rd_addr,
    tbuf_rd_data,
    trd_pix_valid,
    trd_pix_empty,
    trd_pix_word0,
    trd_pix_word1,
    trd_pix_chroma0,
    trd_pix_chroma1
);

  `include "ajg_defs.vh"

  parameter MAX_LINE = 2160;

  localparam SB_AW = $clog2(2 * MAX_LINE);

  input  clk;
  input  rst_n;
  input  [2:0] cfg_fmt;
  input  [1:0] cfg_rot;
  input  cfg_mirror;
  input  cfg_transposed;
  input  [AJG_COORD_W-1:0] cfg_src_x;
  input  [AJG_COORD_W-1:0] cfg_src_y;
  input  [AJG_COORD_W-1:0] cfg_src_w;
  input  [AJG_COORD_W-1:0] cfg_src_h;
  input  [AJG_COORD_W-1:0] cfg_out_w;
  input  [AJG_COORD_W-1:0] cfg_out_h;
  input  [3:0] cfg_band_skip;
  input  [AJG_BAND_W-1:0] cfg_band_last;
  input  tgen_frame_start;
  input  tgen_de_win;
  input  mon_abort;
  input  [1:0] tbuf_bank_full;
  output trd_bank_take;
  output trd_bank_release;
  output trd_bank;
  output trd_rd_bank;
  output [AJG_SUBBANKS-1:0] trd_rd_en;
  output [AJG_SUBBANKS*SB_AW-1:0] trd_rd_addr;
  input  [AJG_SUBBANKS*AJG_WORD_W-1:0] tbuf_rd_data;
  output trd_pix_valid;
  output trd_pix_empty;
  output [AJG_WORD_W-1:0] trd_pix_word0;
  output [AJG_WORD_W-1:0] trd_pix_word1;
  output [4*AJG_WORD_W-1:0] trd_pix_chroma0;
  output [4*AJG_WORD_W-1:0] trd_pix_chroma1;

endmodule
