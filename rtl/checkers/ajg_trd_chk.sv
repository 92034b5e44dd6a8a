// Reader ownership, FIFO and read-count checks
module ajg_trd_chk (
    clk,
    rst_n,
    cfg_out_w,
    cfg_band_skip,
    tbuf_bank_full,
    tgen_de_win,
    trd_bank_take,
    trd_bank_release,
    trd_bank,
    trd_rd_bank,
    trd_rd_en,
    trd_pix_valid,
    trd_pix_empty,
    trd_push_s4,
    trd_fifo_in_ready,
    trd_credit_q,
    trd_restart,
    trd_line_end,
    trd_rd_valid_s2,
    trd_rd_valid_s3,
    trd_ascending_q,
    trd_line_first_q,
    trd_band_q
);

  `include "ajg_defs.vh"

  parameter FIFO_DEPTH = 32;
  parameter CREDIT_W = 6;

  input logic clk;
  input logic rst_n;
  input logic [AJG_COORD_W-1:0] cfg_out_w;
  input logic [3:0] cfg_band_skip;
  input logic [1:0] tbuf_bank_full;
  input logic tgen_de_win;
  input logic trd_bank_take;
  input logic trd_bank_release;
  input logic trd_bank;
  input logic trd_rd_bank;
  input logic [AJG_SUBBANKS-1:0] trd_rd_en;
  input logic trd_pix_valid;
  input logic trd_pix_empty;
  input logic trd_push_s4;
  input logic trd_fifo_in_ready;
  input logic [CREDIT_W-1:0] trd_credit_q;
  input logic trd_restart;
  input logic trd_line_end;
  input logic trd_rd_valid_s2;
  input logic trd_rd_valid_s3;
  input logic trd_ascending_q;
  input logic [3:0] trd_line_first_q;
  input logic [AJG_BAND_W-1:0] trd_band_q;

  // OWNERSHIP MODEL
  logic held_q;
  logic held_bank_q;
  logic [AJG_COORD_W-1:0] reads_q;
  logic line_end_q;
  logic [2:0] settle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q      <= 1'b0;
      held_bank_q <= 1'b0;
      reads_q     <= '0;
      line_end_q  <= 1'b0;
      settle_q    <= '0;
    end else begin
      if (trd_bank_take) begin
        held_q      <= 1'b1;
        held_bank_q <= trd_bank;
      end else if (trd_bank_release || trd_restart) begin
        held_q <= 1'b0;
      end
      line_end_q <= trd_line_end;
      if (trd_bank_take && (trd_band_q == '0)) begin
        reads_q <= '0;
      end else if (line_end_q) begin
        reads_q <= '0;
      end else if (|trd_rd_en) begin
        reads_q <= reads_q + 1'b1;
      end
      if (settle_q != 3'd7) begin
        settle_q <= settle_q + 1'b1;
      end
    end
  end

  wire settled = (settle_q == 3'd7);
  wire [AJG_COORD_W-1:0] pairs_per_line = cfg_out_w >> 1;

  // FIFO
  a_fifo_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) trd_push_s4 |-> trd_fifo_in_ready);
  a_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) trd_credit_q <= FIFO_DEPTH);

  // BANK OWNERSHIP
  a_take_full :
  assert property (@(posedge clk) disable iff (!rst_n) trd_bank_take |-> tbuf_bank_full[trd_bank]);
  a_take_once :
  assert property (@(posedge clk) disable iff (!rst_n) trd_bank_take |-> !held_q);
  a_release_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      trd_bank_release |-> held_q && (trd_bank == held_bank_q));
  a_release_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
      trd_bank_release |-> !(|trd_rd_en) && !trd_rd_valid_s2 && !trd_rd_valid_s3);
  a_read_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|trd_rd_en) |-> held_q && (trd_rd_bank == held_bank_q));
  a_first_line_skip :
  assert property (@(posedge clk) disable iff (!rst_n)
      trd_bank_take && (trd_band_q == '0) |->
      cfg_band_skip == (trd_ascending_q ? trd_line_first_q : 4'd15 - trd_line_first_q));

  // READ SHAPE
  a_read_pair :
  assert property (@(posedge clk) disable iff (!rst_n) (|trd_rd_en) |-> ($countones(
      trd_rd_en
  ) == 2) && (|(trd_rd_en &{trd_rd_en[0], trd_rd_en[AJG_SUBBANKS-1:1]})));
  a_reads_per_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      line_end_q |-> (|trd_rd_en) && (reads_q + 1'b1 == pairs_per_line));
  a_reads_bound :
  assert property (@(posedge clk) disable iff (!rst_n) (|trd_rd_en) |-> reads_q < pairs_per_line);

  // POP TIMING
  a_pop_delay :
  assert property (@(posedge clk) disable iff (!rst_n) settled |-> trd_pix_valid == $past(
      tgen_de_win, AJG_TRD_LAT
  ));
  a_empty_valid :
  assert property (@(posedge clk) disable iff (!rst_n) trd_pix_empty |-> trd_pix_valid);

endmodule
