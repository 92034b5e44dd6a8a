// Reader ownership, FIFO, read shape and pair order checks
module ajg_trd_chk (
    clk,
    rst_n,
    cfg_out_w,
    cfg_out_h,
    cfg_band_skip,
    cfg_transposed,
    cfg_src_x,
    cfg_src_y,
    cfg_layer_en,
    tbuf_bank_full,
    tgen_de_win,
    trd_bank_take,
    trd_bank_release,
    trd_bank,
    trd_rd_bank,
    trd_rd_en,
    trd_rd_addr,
    trd_pix_valid,
    trd_pix_empty,
    trd_pix_chroma0,
    trd_pix_chroma1,
    trd_push_s4,
    trd_fifo_push,
    trd_fifo_in_ready,
    trd_fifo_in_data,
    trd_fifo_next,
    trd_pop,
    trd_fifo_out_valid,
    trd_fifo_out_data,
    trd_fifo_count,
    trd_credit_q,
    trd_restart,
    trd_line_end,
    trd_rd_valid_s2,
    trd_rd_valid_s3,
    trd_ascending_q,
    trd_line_first_q,
    trd_band_q,
    trd_two_plane_q,
    trd_asm_take,
    trd_asm_push,
    trd_asm_line_last,
    trd_asm_frame_last
);

  `include "ajg_defs.vh"

  parameter MAX_LINE = 2160;
  parameter FIFO_DEPTH = 32;
  parameter CREDIT_W = 6;
  parameter ENTRY_W = 224;

  `include "ajg_bank.vh"

  localparam SB_AW = $clog2(2 * MAX_LINE);
  localparam LUMA_ROWS_T = MAX_LINE / AJG_SUBBANKS;
  localparam PAIR_ROWS = AJG_PAIR_STRIDE / AJG_SUBBANKS;
  localparam CHROMA_ROW = AJG_CHROMA_BASE / AJG_SUBBANKS;

  input logic clk;
  input logic rst_n;
  input logic [AJG_COORD_W-1:0] cfg_out_w;
  input logic [AJG_COORD_W-1:0] cfg_out_h;
  input logic [3:0] cfg_band_skip;
  input logic cfg_transposed;
  input logic [AJG_COORD_W-1:0] cfg_src_x;
  input logic [AJG_COORD_W-1:0] cfg_src_y;
  input logic cfg_layer_en;
  input logic [1:0] tbuf_bank_full;
  input logic tgen_de_win;
  input logic trd_bank_take;
  input logic trd_bank_release;
  input logic trd_bank;
  input logic trd_rd_bank;
  input logic [AJG_SUBBANKS-1:0] trd_rd_en;
  input logic [AJG_SUBBANKS*SB_AW-1:0] trd_rd_addr;
  input logic trd_pix_valid;
  input logic trd_pix_empty;
  input logic [4*AJG_WORD_W-1:0] trd_pix_chroma0;
  input logic [4*AJG_WORD_W-1:0] trd_pix_chroma1;
  input logic trd_push_s4;
  input logic trd_fifo_push;
  input logic trd_fifo_in_ready;
  input logic [ENTRY_W-1:0] trd_fifo_in_data;
  input logic trd_fifo_next;
  input logic trd_pop;
  input logic trd_fifo_out_valid;
  input logic [ENTRY_W-1:0] trd_fifo_out_data;
  input logic [CREDIT_W-1:0] trd_fifo_count;
  input logic [CREDIT_W-1:0] trd_credit_q;
  input logic trd_restart;
  input logic trd_line_end;
  input logic trd_rd_valid_s2;
  input logic trd_rd_valid_s3;
  input logic trd_ascending_q;
  input logic [3:0] trd_line_first_q;
  input logic [AJG_BAND_W-1:0] trd_band_q;
  input logic trd_two_plane_q;
  input logic trd_asm_take;
  input logic trd_asm_push;
  input logic trd_asm_line_last;
  input logic trd_asm_frame_last;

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
  wire rgb = !trd_two_plane_q;

  // FIFO
  a_fifo_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) trd_push_s4 |-> trd_fifo_in_ready);
  a_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) trd_credit_q <= FIFO_DEPTH);
  a_assembled_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) trd_asm_push |-> trd_fifo_in_ready);
  a_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(trd_push_s4 && trd_asm_push));

  // FIFO MODEL
  // A plain array of the entries held, written on every push that lands,
  // gives the entry that each pop must read and the count.
  localparam PTR_W = $clog2(FIFO_DEPTH);

  logic [ENTRY_W-1:0] model_q[FIFO_DEPTH];
  logic [PTR_W-1:0] model_wr_q;
  logic [PTR_W-1:0] model_rd_q;
  logic [CREDIT_W-1:0] model_count_q;
  logic model_pushed_q;  // an entry landed in the last cycle
  logic [PTR_W-1:0] model_last_q;  // and this is its slot

  wire model_push = trd_fifo_push && trd_fifo_in_ready && !trd_restart;
  wire model_pop = trd_pop && trd_fifo_out_valid && !trd_restart;

  function automatic logic [PTR_W-1:0] slot_after(logic [PTR_W-1:0] slot);
    return (slot == PTR_W'(FIFO_DEPTH - 1)) ? '0 : slot + 1'b1;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_wr_q     <= '0;
      model_rd_q     <= '0;
      model_count_q  <= '0;
      model_pushed_q <= 1'b0;
      model_last_q   <= '0;
    end else if (trd_restart) begin
      model_wr_q     <= '0;
      model_rd_q     <= '0;
      model_count_q  <= '0;
      model_pushed_q <= 1'b0;
    end else begin
      if (model_push) model_wr_q <= slot_after(model_wr_q);
      if (model_pop) model_rd_q <= slot_after(model_rd_q);
      model_count_q  <= model_count_q + CREDIT_W'(model_push) - CREDIT_W'(model_pop);
      model_pushed_q <= model_push;
      model_last_q   <= model_wr_q;
    end
  end

  always_ff @(posedge clk) begin
    if (model_push) model_q[model_wr_q] <= trd_fifo_in_data;
  end

  // FIFO HANDSHAKE
  // The RAM is read in the cycle before a pop, so a pop without out_next
  // in the cycle before it would take stale read data.
  a_fifo_read_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) trd_pop |-> $past(trd_fifo_next));
  a_fifo_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) trd_fifo_push |-> trd_fifo_in_ready);
  a_fifo_flush_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      trd_restart |=> (trd_fifo_count == '0) && !trd_fifo_out_valid);
  a_fifo_count :
  assert property (@(posedge clk) disable iff (!rst_n) trd_fifo_count == model_count_q);
  a_fifo_valid :
  assert property (@(posedge clk) disable iff (!rst_n) trd_fifo_out_valid == (model_count_q != '0));
  a_fifo_within_credit :
  assert property (@(posedge clk) disable iff (!rst_n) trd_fifo_count <= trd_credit_q);
  a_fifo_pop_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      model_pop |-> trd_fifo_out_data == model_q[model_rd_q]);

  // A pop of the entry pushed in the cycle before, which only the write
  // bypass can return, and a flush that drops held entries.
  c_fifo_bypass :
  cover property (@(posedge clk) disable iff (!rst_n)
      model_pop && model_pushed_q && (model_rd_q == model_last_q));
  c_fifo_flush_held :
  cover property (@(posedge clk) disable iff (!rst_n) trd_restart && (trd_fifo_count != '0));
  c_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n) trd_fifo_count == CREDIT_W'(FIFO_DEPTH));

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

  // RGB READ SHAPE
  a_read_pair :
  assert property (@(posedge clk) disable iff (!rst_n) rgb && (|trd_rd_en) |-> ($countones(
      trd_rd_en
  ) == 2) && (|(trd_rd_en &{trd_rd_en[0], trd_rd_en[AJG_SUBBANKS-1:1]})));
  a_reads_per_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      rgb && line_end_q |-> (|trd_rd_en) && (reads_q + 1'b1 == pairs_per_line));
  a_reads_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      rgb && (|trd_rd_en) |-> reads_q < pairs_per_line);

  // TWO-PLANE READ SHAPE
  // Every read is one address row, so one aligned block of 8 positions of
  // one region line, and the block holds a position of the crop.
  logic [SB_AW-1:0] row;
  logic rows_equal;
  logic [AJG_COORD_W-1:0] half_last;
  logic [AJG_COORD_W-1:0] luma_last;
  logic [AJG_COORD_W-1:0] chroma_last;
  logic luma_row;
  logic chroma_row;
  logic [AJG_COORD_W-1:0] block;

  always_comb begin
    row = trd_rd_addr[SB_AW-1:0];
    rows_equal = 1'b1;
    for (int i = 1; i < AJG_SUBBANKS; i++) begin
      if (trd_rd_addr[i*SB_AW+:SB_AW] != row) rows_equal = 1'b0;
    end
    half_last = (cfg_out_w >> 1) - 1'b1;
    chroma_last = half_last + AJG_COORD_W'(cfg_transposed ? cfg_src_y[0] : cfg_src_x[0]);
    luma_last = cfg_transposed ? cfg_out_w - 1'b1 : half_last + AJG_COORD_W'(cfg_src_x[0]);
    luma_row = cfg_transposed ? (row < 8 * LUMA_ROWS_T) : (row < AJG_BANK_LINES * PAIR_ROWS);
    chroma_row = (row >= CHROMA_ROW) && (row < CHROMA_ROW + AJG_CHROMA_LINES * PAIR_ROWS) &&
        (!cfg_transposed || (row >= CHROMA_ROW + PAIR_ROWS));
    if (luma_row) begin
      block = cfg_transposed ? AJG_COORD_W'(row % LUMA_ROWS_T) : AJG_COORD_W'(row % PAIR_ROWS);
    end else begin
      block = AJG_COORD_W'((32'(row) - CHROMA_ROW) % PAIR_ROWS);
    end
  end

  a_block_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      trd_two_plane_q && (|trd_rd_en) |-> (&trd_rd_en) && rows_equal);
  a_block_in_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      trd_two_plane_q && (|trd_rd_en) |->
      (luma_row && (block <= (luma_last >> 3))) || (chroma_row && (block <= (chroma_last >> 3))));

  // PAIR ORDER
  // Pairs leave the assembler line by line, OUT_W / 2 to a line and
  // OUT_H lines to a frame.
  logic [AJG_COORD_W-1:0] pushed_q;
  logic [AJG_COORD_W-1:0] lines_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushed_q <= '0;
      lines_q  <= '0;
    end else if (trd_restart) begin
      pushed_q <= '0;
      lines_q  <= '0;
    end else if (trd_asm_push) begin
      if (trd_asm_line_last) begin
        pushed_q <= '0;
        lines_q  <= lines_q + 1'b1;
      end else begin
        pushed_q <= pushed_q + 1'b1;
      end
    end
  end

  a_assembled_two_plane :
  assert property (@(posedge clk) disable iff (!rst_n)
      trd_asm_take || trd_asm_push |-> trd_two_plane_q);
  a_pairs_per_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      trd_asm_push |-> (trd_asm_line_last ? (pushed_q + 1'b1 == pairs_per_line) :
      (pushed_q + 1'b1 < pairs_per_line)));
  a_lines_per_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      trd_asm_push |-> (lines_q < cfg_out_h) &&
      (trd_asm_frame_last == (trd_asm_line_last && (lines_q + 1'b1 == cfg_out_h))));

  // POP TIMING
  a_pop_delay :
  assert property (@(posedge clk) disable iff (!rst_n) settled |-> trd_pix_valid == $past(
      tgen_de_win && cfg_layer_en, AJG_TRD_LAT
  ));
  a_empty_valid :
  assert property (@(posedge clk) disable iff (!rst_n) trd_pix_empty |-> trd_pix_valid);
  // LAYER DISABLED
  a_off_no_take :
  assert property (@(posedge clk) disable iff (!rst_n) settled && !$past(cfg_layer_en) |->
      !trd_bank_take);
  a_off_no_read :
  assert property (@(posedge clk) disable iff (!rst_n) settled && !$past(cfg_layer_en) |->
      !(|trd_rd_en));
  c_off_full_bank :
  cover property (@(posedge clk) disable iff (!rst_n) !cfg_layer_en && (|tbuf_bank_full));
  c_off_de :
  cover property (@(posedge clk) disable iff (!rst_n) !cfg_layer_en && tgen_de_win);

  a_rgb_no_chroma :
  assert property (@(posedge clk) disable iff (!rst_n) trd_pix_valid && rgb && $past(
      rgb
  ) |-> (trd_pix_chroma0 == '0) && (trd_pix_chroma1 == '0));

endmodule
