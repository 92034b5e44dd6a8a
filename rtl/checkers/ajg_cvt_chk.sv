// Conversion pipeline depth checks
module ajg_cvt_chk (
    clk,
    rst_n,
    trd_pix_valid,
    trd_pix_empty,
    cvt_pix_valid,
    cvt_pix_empty
);

  `include "ajg_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic trd_pix_valid;
  input logic trd_pix_empty;
  input logic cvt_pix_valid;
  input logic cvt_pix_empty;

  logic [3:0] settle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_q <= '0;
    end else if (settle_q != AJG_CVT_LAT) begin
      settle_q <= settle_q + 1'b1;
    end
  end

  wire settled = (settle_q == AJG_CVT_LAT);

  a_valid_delay :
  assert property (@(posedge clk) disable iff (!rst_n) settled |-> cvt_pix_valid == $past(
      trd_pix_valid, AJG_CVT_LAT
  ));
  a_empty_delay :
  assert property (@(posedge clk) disable iff (!rst_n) settled |-> cvt_pix_empty == $past(
      trd_pix_empty, AJG_CVT_LAT
  ));
  a_empty_valid :
  assert property (@(posedge clk) disable iff (!rst_n) cvt_pix_empty |-> cvt_pix_valid);

endmodule
