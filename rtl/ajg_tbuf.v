// Transpose buffer banks and their ownership
module ajg_tbuf (
    clk,
    rst_n,
    walk_band_start,
    walk_band_bank,
    walk_band_band,
    walk_req_valid,
    axr_req_ready,
    walk_req_bank,
    walk_req_len,
    walk_req_last,
    mon_abort,
    tbw_wr_bank,
    tbw_wr_en,
    tbw_wr_addr,
    tbw_wr_data,
    tbw_beat_done,
    tbw_beat_bank,
    trd_rd_bank,
    trd_rd_en,
    trd_rd_addr,
    tbuf_rd_data,
    trd_bank_take,
    trd_bank_release,
    trd_bank,
    tbuf_bank_free,
    tbuf_bank_full,
    tbuf_band_done,
    tbuf_band_done_band
);

  `include "ajg_defs.vh"

  parameter MAX_LINE = 2160;

  localparam SB_AW = $clog2(2 * MAX_LINE);

  input  clk;
  input  rst_n;
  input  walk_band_start;
  input  walk_band_bank;
  input  [AJG_BAND_W-1:0] walk_band_band;
  input  walk_req_valid;
  input  axr_req_ready;
  input  walk_req_bank;
  input  [AJG_LEN_W-1:0] walk_req_len;
  input  walk_req_last;
  input  mon_abort;
  input  tbw_wr_bank;
  input  [AJG_SUBBANKS-1:0] tbw_wr_en;
  input  [AJG_SUBBANKS*SB_AW-1:0] tbw_wr_addr;
  input  [AJG_SUBBANKS*AJG_WORD_W-1:0] tbw_wr_data;
  input  tbw_beat_done;
  input  tbw_beat_bank;
  input  trd_rd_bank;
  input  [AJG_SUBBANKS-1:0] trd_rd_en;
  input  [AJG_SUBBANKS*SB_AW-1:0] trd_rd_addr;
  output [AJG_SUBBANKS*AJG_WORD_W-1:0] tbuf_rd_data;
  input  trd_bank_take;
  input  trd_bank_release;
  input  trd_bank;
  output [1:0] tbuf_bank_free;
  output [1:0] tbuf_bank_full;
  output tbuf_band_done;
  output [AJG_BAND_W-1:0] tbuf_band_done_band;

endmodule
