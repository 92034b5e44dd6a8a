// Two-plane block read sequencer for the transpose buffer reader
module ajg_trd_seq (
    clk,
    rst_n,
    cfg_layout,
    cfg_transposed,
    cfg_src_x_odd,
    cfg_src_y_odd,
    cfg_out_w,
    trd_down,
    trd_ascending,
    trd_restart,
    seq_run,
    seq_load,
    seq_l_next,
    seq_next_first,
    seq_next_last,
    asm_luma_retire,
    asm_chroma_retire,
    seq_issue,
    seq_line_end,
    seq_rd_addr,
    seq_land_valid_s3,
    seq_land_chroma_s3,
    seq_land_second_s3,
    seq_land_entry_s3,
    seq_land_skew_s3
);

  `include "ajg_defs.vh"

  parameter MAX_LINE = 2160;

  `include "ajg_bank.vh"

  localparam SB_AW = $clog2(2 * MAX_LINE);
  localparam BLOCK_W = $clog2(MAX_LINE / AJG_SUBBANKS);
  localparam ENTRIES = 4;  // blocks held per stream
  localparam ENTRY_W = $clog2(ENTRIES);
  localparam COUNT_W = $clog2(ENTRIES + 1);
  localparam LUMA_ROW_T = MAX_LINE / AJG_SUBBANKS;  // address rows of a transposed luma line
  localparam PAIR_ROW = AJG_PAIR_STRIDE / AJG_SUBBANKS;  // address rows of a pair line
  localparam CHROMA_ROW = AJG_CHROMA_BASE / AJG_SUBBANKS;

  input clk;
  input rst_n;
  input cfg_layout;
  input cfg_transposed;
  input cfg_src_x_odd;
  input cfg_src_y_odd;
  input [AJG_COORD_W-1:0] cfg_out_w;
  input trd_down;
  input trd_ascending;
  input trd_restart;
  input seq_run;
  input seq_load;
  input [3:0] seq_l_next;
  input seq_next_first;
  input seq_next_last;
  input [1:0] asm_luma_retire;
  input [1:0] asm_chroma_retire;
  output seq_issue;
  output seq_line_end;
  output [SB_AW-1:0] seq_rd_addr;
  output seq_land_valid_s3;
  output seq_land_chroma_s3;
  output seq_land_second_s3;  // second chroma line of an entry
  output [ENTRY_W-1:0] seq_land_entry_s3;
  output [2:0] seq_land_skew_s3;

  // LINE BASE TABLES, in address rows
  wire [SB_AW-1:0] seq_luma_row_t[0:AJG_BANK_LINES-1];
  wire [SB_AW-1:0] seq_luma_row_n[0:AJG_BANK_LINES-1];
  wire [SB_AW-1:0] seq_chroma_row[0:AJG_BANK_LINES-1];
  genvar n;
  generate
    for (n = 0; n < AJG_BANK_LINES; n = n + 1) begin : g_row
      localparam integer LUMA_T = (n / 2) * LUMA_ROW_T;
      localparam integer LUMA_N = n * PAIR_ROW;
      localparam integer CHROMA = (n < AJG_CHROMA_LINES) ? CHROMA_ROW + n * PAIR_ROW : 0;
      assign seq_luma_row_t[n] = LUMA_T[SB_AW-1:0];
      assign seq_luma_row_n[n] = LUMA_N[SB_AW-1:0];
      assign seq_chroma_row[n] = CHROMA[SB_AW-1:0];
    end
  endgenerate

  // FRAME SETTINGS
  reg seq_transposed_q;
  reg [2:0] seq_luma_a_q;  // skew factor, one hot or zero
  reg [2:0] seq_chroma_a_q;
  // Only the block index of a line's last position is used.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [AJG_COORD_W-1:0] seq_chroma_last_q;  // last chroma position of a line
  reg [AJG_COORD_W-1:0] seq_luma_last_q;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [BLOCK_W-1:0] seq_luma_start_q;
  reg [BLOCK_W-1:0] seq_luma_end_q;
  reg [BLOCK_W-1:0] seq_chroma_start_q;
  reg [BLOCK_W-1:0] seq_chroma_end_q;

  wire [AJG_COORD_W-1:0] seq_half_last = {1'b0, cfg_out_w[AJG_COORD_W-1:1]} - 1'b1;
  wire seq_chroma_odd = cfg_transposed ? cfg_src_y_odd : cfg_src_x_odd;
  wire [BLOCK_W-1:0] seq_luma_blocks = seq_luma_last_q[BLOCK_W+2:3];
  wire [BLOCK_W-1:0] seq_chroma_blocks = seq_chroma_last_q[BLOCK_W+2:3];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_transposed_q   <= 1'b0;
      seq_luma_a_q       <= 3'd0;
      seq_chroma_a_q     <= 3'd0;
      seq_chroma_last_q  <= {AJG_COORD_W{1'b0}};
      seq_luma_last_q    <= {AJG_COORD_W{1'b0}};
      seq_luma_start_q   <= {BLOCK_W{1'b0}};
      seq_luma_end_q     <= {BLOCK_W{1'b0}};
      seq_chroma_start_q <= {BLOCK_W{1'b0}};
      seq_chroma_end_q   <= {BLOCK_W{1'b0}};
    end else begin
      seq_transposed_q <= cfg_transposed;
      case ({
        cfg_layout, cfg_transposed
      })
        {
          AJG_LAYOUT_LINEAR, 1'b1
        } : begin
          seq_luma_a_q   <= 3'd1;
          seq_chroma_a_q <= 3'd1;
        end
        {
          AJG_LAYOUT_TILE32, 1'b1
        } : begin
          seq_luma_a_q   <= 3'd4;
          seq_chroma_a_q <= 3'd2;
        end
        {
          AJG_LAYOUT_TILE32, 1'b0
        } : begin
          seq_luma_a_q   <= 3'd2;
          seq_chroma_a_q <= 3'd4;
        end
        default: begin
          seq_luma_a_q   <= 3'd0;
          seq_chroma_a_q <= 3'd0;
        end
      endcase
      seq_chroma_last_q <= seq_half_last + {{(AJG_COORD_W - 1) {1'b0}}, seq_chroma_odd};
      seq_luma_last_q <= cfg_transposed ? cfg_out_w - 1'b1 :
          seq_half_last + {{(AJG_COORD_W - 1) {1'b0}}, cfg_src_x_odd};
      seq_luma_start_q <= trd_down ? seq_luma_blocks : {BLOCK_W{1'b0}};
      seq_luma_end_q <= trd_down ? {BLOCK_W{1'b0}} : seq_luma_blocks;
      seq_chroma_start_q <= trd_down ? seq_chroma_blocks : {BLOCK_W{1'b0}};
      seq_chroma_end_q <= trd_down ? {BLOCK_W{1'b0}} : seq_chroma_blocks;
    end
  end

  // NEXT LINE
  // The first chroma line is that of i0 (transposed) or jn, and the second
  // that of i1 or jf. The second repeats the first where i1 or jf leaves
  // the crop, which happens only on the first or last line of the window.
  wire seq_low_edge = trd_ascending ? seq_next_first : seq_next_last;
  wire seq_high_edge = trd_ascending ? seq_next_last : seq_next_first;
  wire [3:0] seq_chroma_a_next = {1'b0, seq_l_next[3:1]} + 4'd1;
  reg [3:0] seq_chroma_b_next;
  always @(*) begin
    if (seq_transposed_q || seq_l_next[0]) begin
      seq_chroma_b_next = seq_chroma_a_next + {3'd0, seq_l_next[0] && !seq_high_edge};
    end else begin
      seq_chroma_b_next = seq_chroma_a_next - {3'd0, !seq_low_edge};
    end
  end
  wire [2:0] seq_luma_skew_line = seq_transposed_q ? seq_l_next[3:1] : seq_l_next[2:0];

  function [2:0] skew;
    input [2:0] factor;
    input [2:0] line;
    begin
      skew = ({3{factor[0]}} & line[2:0]) | ({3{factor[1]}} & {line[1:0], 1'b0}) |
          ({3{factor[2]}} & {line[0], 2'b00});
    end
  endfunction

  // LINE STATE
  reg [SB_AW-1:0] seq_luma_row_q;
  reg [SB_AW-1:0] seq_chroma_a_row_q;
  reg [SB_AW-1:0] seq_chroma_b_row_q;
  reg [2:0] seq_luma_skew_q;
  reg [2:0] seq_chroma_a_skew_q;
  reg [2:0] seq_chroma_b_skew_q;

  always @(posedge clk) begin
    if (seq_load) begin
      seq_luma_row_q <= seq_transposed_q ? seq_luma_row_t[seq_l_next] : seq_luma_row_n[seq_l_next];
      seq_chroma_a_row_q <= seq_chroma_row[seq_chroma_a_next];
      seq_chroma_b_row_q <= seq_chroma_row[seq_chroma_b_next];
      seq_luma_skew_q <= skew(seq_luma_a_q, seq_luma_skew_line);
      seq_chroma_a_skew_q <= skew(seq_chroma_a_q, seq_chroma_a_next[2:0]);
      seq_chroma_b_skew_q <= skew(seq_chroma_a_q, seq_chroma_b_next[2:0]);
    end
  end

  // BLOCK WALK
  reg [BLOCK_W-1:0] seq_luma_block_q;
  reg [BLOCK_W-1:0] seq_chroma_block_q;
  reg seq_luma_done_q;
  reg seq_chroma_done_q;  // first line of the last entry issued
  reg seq_second_q;  // second chroma line of an entry pending
  reg seq_prefer_luma_q;
  reg [COUNT_W-1:0] seq_luma_alloc_q;
  reg [COUNT_W-1:0] seq_chroma_alloc_q;
  reg [ENTRY_W-1:0] seq_luma_wr_q;
  reg [ENTRY_W-1:0] seq_chroma_wr_q;

  wire seq_luma_room = (seq_luma_alloc_q != ENTRIES[COUNT_W-1:0]);
  wire seq_chroma_room = (seq_chroma_alloc_q != ENTRIES[COUNT_W-1:0]);
  wire seq_luma_can = !seq_luma_done_q && seq_luma_room;
  wire seq_first_can = !seq_chroma_done_q && !seq_second_q && seq_chroma_room;
  wire seq_pick_second = seq_run && seq_second_q;
  wire seq_pick_luma = seq_run && !seq_second_q && seq_luma_can &&
      (seq_prefer_luma_q || !seq_first_can);
  wire seq_pick_first = seq_run && !seq_second_q && seq_first_can && !seq_pick_luma;
  wire seq_luma_at_end = (seq_luma_block_q == seq_luma_end_q);
  wire seq_chroma_at_end = (seq_chroma_block_q == seq_chroma_end_q);
  wire seq_luma_finished = seq_luma_done_q || (seq_pick_luma && seq_luma_at_end);
  wire seq_chroma_finished = seq_chroma_done_q && (!seq_second_q || seq_pick_second);

  assign seq_issue = seq_pick_luma || seq_pick_first || seq_pick_second;
  assign seq_line_end = seq_issue && seq_luma_finished && seq_chroma_finished;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_luma_block_q   <= {BLOCK_W{1'b0}};
      seq_chroma_block_q <= {BLOCK_W{1'b0}};
      seq_luma_done_q    <= 1'b0;
      seq_chroma_done_q  <= 1'b0;
      seq_second_q       <= 1'b0;
      seq_prefer_luma_q  <= 1'b1;
    end else if (trd_restart || seq_load) begin
      seq_luma_block_q   <= seq_luma_start_q;
      seq_chroma_block_q <= seq_chroma_start_q;
      seq_luma_done_q    <= 1'b0;
      seq_chroma_done_q  <= 1'b0;
      seq_second_q       <= 1'b0;
      seq_prefer_luma_q  <= 1'b1;
    end else begin
      if (seq_pick_luma) begin
        seq_luma_block_q  <= trd_down ? seq_luma_block_q - 1'b1 : seq_luma_block_q + 1'b1;
        seq_luma_done_q   <= seq_luma_at_end;
        seq_prefer_luma_q <= 1'b0;
      end
      if (seq_pick_first) begin
        seq_chroma_done_q <= seq_chroma_at_end;
        seq_second_q      <= 1'b1;
      end
      if (seq_pick_second) begin
        seq_chroma_block_q <= trd_down ? seq_chroma_block_q - 1'b1 : seq_chroma_block_q + 1'b1;
        seq_second_q       <= 1'b0;
        seq_prefer_luma_q  <= 1'b1;
      end
    end
  end

  // ENTRY ALLOCATION
  // An entry is allocated at the first read of it and freed when the
  // assembler retires it, so a read never lands on a block still in use.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_luma_alloc_q   <= {COUNT_W{1'b0}};
      seq_chroma_alloc_q <= {COUNT_W{1'b0}};
      seq_luma_wr_q      <= {ENTRY_W{1'b0}};
      seq_chroma_wr_q    <= {ENTRY_W{1'b0}};
    end else if (trd_restart) begin
      seq_luma_alloc_q   <= {COUNT_W{1'b0}};
      seq_chroma_alloc_q <= {COUNT_W{1'b0}};
      seq_luma_wr_q      <= {ENTRY_W{1'b0}};
      seq_chroma_wr_q    <= {ENTRY_W{1'b0}};
    end else begin
      seq_luma_alloc_q <= seq_luma_alloc_q + {{(COUNT_W - 1) {1'b0}}, seq_pick_luma} -
          {{(COUNT_W - 2) {1'b0}}, asm_luma_retire};
      seq_chroma_alloc_q <= seq_chroma_alloc_q + {{(COUNT_W - 1) {1'b0}}, seq_pick_first} -
          {{(COUNT_W - 2) {1'b0}}, asm_chroma_retire};
      if (seq_pick_luma) begin
        seq_luma_wr_q <= seq_luma_wr_q + 1'b1;
      end
      if (seq_pick_second) begin
        seq_chroma_wr_q <= seq_chroma_wr_q + 1'b1;
      end
    end
  end

  // READ ADDRESS
  wire [SB_AW-1:0] seq_row = seq_pick_luma ? seq_luma_row_q :
      (seq_second_q ? seq_chroma_b_row_q : seq_chroma_a_row_q);
  wire [BLOCK_W-1:0] seq_block = seq_pick_luma ? seq_luma_block_q : seq_chroma_block_q;

  assign seq_rd_addr = seq_row + {{(SB_AW - BLOCK_W) {1'b0}}, seq_block};

  // LANDING TAGS
  reg seq_valid_s1;
  reg seq_valid_s2;
  reg seq_valid_s3;
  reg seq_chroma_s1;
  reg seq_chroma_s2;
  reg seq_chroma_s3;
  reg seq_second_s1;
  reg seq_second_s2;
  reg seq_second_s3;
  reg [ENTRY_W-1:0] seq_entry_s1;
  reg [ENTRY_W-1:0] seq_entry_s2;
  reg [ENTRY_W-1:0] seq_entry_s3;
  reg [2:0] seq_skew_s1;
  reg [2:0] seq_skew_s2;
  reg [2:0] seq_skew_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_valid_s1 <= 1'b0;
      seq_valid_s2 <= 1'b0;
      seq_valid_s3 <= 1'b0;
    end else begin
      seq_valid_s1 <= seq_issue;
      seq_valid_s2 <= seq_valid_s1 && !trd_restart;
      seq_valid_s3 <= seq_valid_s2 && !trd_restart;
    end
  end

  always @(posedge clk) begin
    seq_chroma_s1 <= !seq_pick_luma;
    seq_second_s1 <= seq_second_q;
    seq_entry_s1 <= seq_pick_luma ? seq_luma_wr_q : seq_chroma_wr_q;
    seq_skew_s1 <= seq_pick_luma ? seq_luma_skew_q :
        (seq_second_q ? seq_chroma_b_skew_q : seq_chroma_a_skew_q);
    seq_chroma_s2 <= seq_chroma_s1;
    seq_second_s2 <= seq_second_s1;
    seq_entry_s2 <= seq_entry_s1;
    seq_skew_s2 <= seq_skew_s1;
    seq_chroma_s3 <= seq_chroma_s2;
    seq_second_s3 <= seq_second_s2;
    seq_entry_s3 <= seq_entry_s2;
    seq_skew_s3 <= seq_skew_s2;
  end

  assign seq_land_valid_s3  = seq_valid_s3;
  assign seq_land_chroma_s3 = seq_chroma_s3;
  assign seq_land_second_s3 = seq_second_s3;
  assign seq_land_entry_s3  = seq_entry_s3;
  assign seq_land_skew_s3   = seq_skew_s3;

endmodule
