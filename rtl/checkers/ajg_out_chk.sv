// Output delay, flag alignment and CRC pulse checks
module ajg_out_chk (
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
    clr_pix_valid,
    clr_pix_empty,
    pix_valid,
    pix_data,
    pix_line_start,
    pix_frame_start,
    out_crc_valid
);

  `include "ajg_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic [AJG_COLOR_W-1:0] cfg_bg_color;
  input logic [AJG_COLOR_W-1:0] cfg_fill_color;
  input logic tgen_de;
  input logic tgen_de_win;
  input logic tgen_de_line_first;
  input logic tgen_de_frame_first;
  input logic tgen_de_frame_last;
  input logic mon_fill;
  input logic clr_pix_valid;
  input logic clr_pix_empty;
  input logic pix_valid;
  input logic [59:0] pix_data;
  input logic pix_line_start;
  input logic pix_frame_start;
  input logic out_crc_valid;

  // A pair is judged by the copy active in the cycle after its slot, which
  // is COPY_AGE cycles before the pair leaves.
  localparam int COPY_AGE = AJG_D + AJG_L - 1;

  logic [$clog2(COPY_AGE + 1)-1:0] settle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_q <= '0;
    end else if (settle_q != COPY_AGE) begin
      settle_q <= settle_q + 1'b1;
    end
  end

  wire settled = (settle_q >= AJG_D);
  wire copy_settled = (settle_q == COPY_AGE);

  // FIXED DELAY
  a_pix_delay :
  assert property (@(posedge clk) disable iff (!rst_n) settled |-> pix_valid == $past(
      tgen_de, AJG_D
  ));
  a_clr_window :
  assert property (@(posedge clk) disable iff (!rst_n) settled |-> clr_pix_valid == $past(
      tgen_de_win, AJG_TRD_LAT + AJG_CVT_LAT + AJG_CLR_LAT
  ));

  // FLAGS
  a_line_start :
  assert property (@(posedge clk) disable iff (!rst_n) settled |-> pix_line_start == $past(
      tgen_de && tgen_de_line_first, AJG_D
  ));
  a_frame_start :
  assert property (@(posedge clk) disable iff (!rst_n) settled |-> pix_frame_start == $past(
      tgen_de && tgen_de_frame_first, AJG_D
  ));
  a_crc_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) settled |-> out_crc_valid == $past(
      tgen_de_frame_last, AJG_D
  ));

  // COLORS
  a_bg_color :
  assert property (@(posedge clk) disable iff (!rst_n) copy_settled && $past(
      tgen_de && !tgen_de_win && !mon_fill, AJG_D
  ) |-> pix_data == {2{$past(
      cfg_bg_color, COPY_AGE
  )}});
  a_fill_color :
  assert property (@(posedge clk) disable iff (!rst_n) copy_settled && ($past(
      tgen_de && mon_fill, AJG_D
  ) || ($past(
      tgen_de && tgen_de_win, AJG_D
  ) && $past(
      clr_pix_empty, AJG_OUT_LAT
  ))) |-> pix_data == {2{$past(
      cfg_fill_color, COPY_AGE
  )}});
  a_empty_valid :
  assert property (@(posedge clk) disable iff (!rst_n) clr_pix_empty |-> clr_pix_valid);

endmodule
