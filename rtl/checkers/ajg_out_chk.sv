// Output delay, flag alignment and CRC pulse checks
module ajg_out_chk (
    clk,
    rst_n,
    tgen_de,
    tgen_de_win,
    tgen_de_line_first,
    tgen_de_frame_first,
    tgen_de_frame_last,
    clr_pix_valid,
    clr_pix_empty,
    pix_valid,
    pix_line_start,
    pix_frame_start,
    out_crc_valid
);

  `include "ajg_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic tgen_de;
  input logic tgen_de_win;
  input logic tgen_de_line_first;
  input logic tgen_de_frame_first;
  input logic tgen_de_frame_last;
  input logic clr_pix_valid;
  input logic clr_pix_empty;
  input logic pix_valid;
  input logic pix_line_start;
  input logic pix_frame_start;
  input logic out_crc_valid;

  logic [$clog2(AJG_D + 1)-1:0] settle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_q <= '0;
    end else if (settle_q != AJG_D) begin
      settle_q <= settle_q + 1'b1;
    end
  end

  wire settled = (settle_q == AJG_D);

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
  a_empty_valid :
  assert property (@(posedge clk) disable iff (!rst_n) clr_pix_empty |-> clr_pix_valid);

endmodule
