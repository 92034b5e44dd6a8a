// Two-plane block windows and pair assembler for the transpose buffer reader
module ajg_trd_asm (
    clk,
    rst_n,
    trd_down,
    trd_restart,
    trd_credit_free,
    tbuf_rd_data,
    seq_land_valid_s3,
    seq_land_chroma_s3,
    seq_land_second_s3,
    seq_land_entry_s3,
    seq_land_skew_s3,
    plan_valid,
    plan_luma_need2,
    plan_luma_retire,
    plan_luma_index0,
    plan_luma_index1,
    plan_luma_half0,
    plan_luma_half1,
    plan_chroma_need2,
    plan_chroma_retire,
    plan_chroma_index0,
    plan_chroma_index1,
    plan_chroma_index2,
    plan_line_last,
    plan_frame_last,
    asm_take,
    asm_luma_retire,
    asm_chroma_retire,
    asm_push,
    asm_entry,
    asm_push_line_last,
    asm_push_frame_last
);

  `include "ajg_defs.vh"

  localparam ENTRIES = 4;
  localparam ENTRY_W = $clog2(ENTRIES);
  localparam COUNT_W = $clog2(ENTRIES + 1);
  localparam IDX_W = 4;
  localparam SUB_W = $clog2(AJG_SUBBANKS);
  localparam BLOCK_BITS = AJG_SUBBANKS * AJG_WORD_W;
  localparam SAMPLE_W = AJG_WORD_W / 2;  // luma sample, one half of a pair word
  localparam SLOTS = 3;  // chroma positions of a pair
  localparam FIFO_W = 2 * SAMPLE_W + 2 * SLOTS * AJG_WORD_W;

  input clk;
  input rst_n;
  input trd_down;
  input trd_restart;
  input trd_credit_free;
  input [BLOCK_BITS-1:0] tbuf_rd_data;
  input seq_land_valid_s3;
  input seq_land_chroma_s3;
  input seq_land_second_s3;
  input [ENTRY_W-1:0] seq_land_entry_s3;
  input [2:0] seq_land_skew_s3;
  input plan_valid;
  input plan_luma_need2;
  input [1:0] plan_luma_retire;
  input [IDX_W-1:0] plan_luma_index0;
  input [IDX_W-1:0] plan_luma_index1;
  input plan_luma_half0;
  input plan_luma_half1;
  input plan_chroma_need2;
  input [1:0] plan_chroma_retire;
  input [IDX_W-1:0] plan_chroma_index0;
  input [IDX_W-1:0] plan_chroma_index1;
  input [IDX_W-1:0] plan_chroma_index2;
  input plan_line_last;
  input plan_frame_last;
  output asm_take;
  output [1:0] asm_luma_retire;
  output [1:0] asm_chroma_retire;
  output asm_push;
  output [FIFO_W-1:0] asm_entry;
  output asm_push_line_last;
  output asm_push_frame_last;

  // LANDING
  // The block is rotated back by its line skew, so word k of a block is
  // position 8q + k.
  reg asm_land_s4;
  reg asm_land_chroma_s4;
  reg asm_land_second_s4;
  reg [ENTRY_W-1:0] asm_land_entry_s4;
  reg [BLOCK_BITS-1:0] asm_block_s4;

  wire [BLOCK_BITS-1:0] asm_rotated_s3;
  genvar w;
  generate
    for (w = 0; w < AJG_SUBBANKS; w = w + 1) begin : g_rotate
      localparam [SUB_W-1:0] WORD = w;
      wire [SUB_W-1:0] sub_bank = WORD + seq_land_skew_s3;
      assign asm_rotated_s3[w*AJG_WORD_W+:AJG_WORD_W] = tbuf_rd_data[sub_bank*AJG_WORD_W+:AJG_WORD_W];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      asm_land_s4 <= 1'b0;
    end else begin
      asm_land_s4 <= seq_land_valid_s3 && !trd_restart;
    end
  end

  always @(posedge clk) begin
    asm_land_chroma_s4 <= seq_land_chroma_s3;
    asm_land_second_s4 <= seq_land_second_s3;
    asm_land_entry_s4  <= seq_land_entry_s3;
    asm_block_s4       <= asm_rotated_s3;
  end

  // BLOCK WINDOWS
  reg [BLOCK_BITS-1:0] asm_luma_q[0:ENTRIES-1];
  reg [BLOCK_BITS-1:0] asm_chroma_a_q[0:ENTRIES-1];
  reg [BLOCK_BITS-1:0] asm_chroma_b_q[0:ENTRIES-1];

  always @(posedge clk) begin
    if (asm_land_s4) begin
      if (!asm_land_chroma_s4) begin
        asm_luma_q[asm_land_entry_s4] <= asm_block_s4;
      end else if (!asm_land_second_s4) begin
        asm_chroma_a_q[asm_land_entry_s4] <= asm_block_s4;
      end else begin
        asm_chroma_b_q[asm_land_entry_s4] <= asm_block_s4;
      end
    end
  end

  // An entry counts as present once its last line has landed. Blocks land
  // in the order they were allocated, so a count is enough.
  reg [COUNT_W-1:0] asm_luma_avail_q;
  reg [COUNT_W-1:0] asm_chroma_avail_q;
  reg [ENTRY_W-1:0] asm_luma_head_q;
  reg [ENTRY_W-1:0] asm_chroma_head_q;

  wire asm_luma_land = asm_land_s4 && !asm_land_chroma_s4;
  wire asm_chroma_land = asm_land_s4 && asm_land_chroma_s4 && asm_land_second_s4;
  wire [COUNT_W-1:0] asm_luma_need = {{(COUNT_W - 2) {1'b0}}, plan_luma_need2, !plan_luma_need2};
  wire [COUNT_W-1:0] asm_chroma_need = {
    {(COUNT_W - 2) {1'b0}}, plan_chroma_need2, !plan_chroma_need2
  };

  assign asm_take = plan_valid && trd_credit_free && !trd_restart &&
      (asm_luma_avail_q >= asm_luma_need) && (asm_chroma_avail_q >= asm_chroma_need);
  assign asm_luma_retire = asm_take ? plan_luma_retire : 2'd0;
  assign asm_chroma_retire = asm_take ? plan_chroma_retire : 2'd0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      asm_luma_avail_q   <= {COUNT_W{1'b0}};
      asm_chroma_avail_q <= {COUNT_W{1'b0}};
      asm_luma_head_q    <= {ENTRY_W{1'b0}};
      asm_chroma_head_q  <= {ENTRY_W{1'b0}};
    end else if (trd_restart) begin
      asm_luma_avail_q   <= {COUNT_W{1'b0}};
      asm_chroma_avail_q <= {COUNT_W{1'b0}};
      asm_luma_head_q    <= {ENTRY_W{1'b0}};
      asm_chroma_head_q  <= {ENTRY_W{1'b0}};
    end else begin
      asm_luma_avail_q <= asm_luma_avail_q + {{(COUNT_W - 1) {1'b0}}, asm_luma_land} -
          {{(COUNT_W - 2) {1'b0}}, asm_luma_retire};
      asm_chroma_avail_q <= asm_chroma_avail_q + {{(COUNT_W - 1) {1'b0}}, asm_chroma_land} -
          {{(COUNT_W - 2) {1'b0}}, asm_chroma_retire};
      asm_luma_head_q <= asm_luma_head_q + asm_luma_retire[ENTRY_W-1:0];
      asm_chroma_head_q <= asm_chroma_head_q + asm_chroma_retire[ENTRY_W-1:0];
    end
  end

  // WORD SELECTS
  // The head block holds window indices 0 to 7 when ascending and 8 to 15
  // when descending.
  function [ENTRY_W+SUB_W-1:0] locate;
    input [ENTRY_W-1:0] head;
    input [IDX_W-1:0] index;
    input down;
    begin
      locate = {head + {{(ENTRY_W - 1) {1'b0}}, index[IDX_W-1] ^ down}, index[SUB_W-1:0]};
    end
  endfunction

  reg asm_valid_s1;
  reg asm_line_last_s1;
  reg asm_frame_last_s1;
  reg [ENTRY_W+SUB_W-1:0] asm_luma_sel0_s1;
  reg [ENTRY_W+SUB_W-1:0] asm_luma_sel1_s1;
  reg asm_half0_s1;
  reg asm_half1_s1;
  reg [ENTRY_W+SUB_W-1:0] asm_chroma_sel0_s1;
  reg [ENTRY_W+SUB_W-1:0] asm_chroma_sel1_s1;
  reg [ENTRY_W+SUB_W-1:0] asm_chroma_sel2_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      asm_valid_s1 <= 1'b0;
    end else begin
      asm_valid_s1 <= asm_take;
    end
  end

  always @(posedge clk) begin
    asm_line_last_s1   <= plan_line_last;
    asm_frame_last_s1  <= plan_frame_last;
    asm_luma_sel0_s1   <= locate(asm_luma_head_q, plan_luma_index0, trd_down);
    asm_luma_sel1_s1   <= locate(asm_luma_head_q, plan_luma_index1, trd_down);
    asm_half0_s1       <= plan_luma_half0;
    asm_half1_s1       <= plan_luma_half1;
    asm_chroma_sel0_s1 <= locate(asm_chroma_head_q, plan_chroma_index0, trd_down);
    asm_chroma_sel1_s1 <= locate(asm_chroma_head_q, plan_chroma_index1, trd_down);
    asm_chroma_sel2_s1 <= locate(asm_chroma_head_q, plan_chroma_index2, trd_down);
  end

  // WORD MUXES
  function [AJG_WORD_W-1:0] word;
    input [BLOCK_BITS-1:0] block;
    input [SUB_W-1:0] index;
    begin
      word = block[index*AJG_WORD_W+:AJG_WORD_W];
    end
  endfunction

  wire [AJG_WORD_W-1:0] asm_luma0_s1 = word(
      asm_luma_q[asm_luma_sel0_s1[ENTRY_W+SUB_W-1:SUB_W]], asm_luma_sel0_s1[SUB_W-1:0]
  );
  wire [AJG_WORD_W-1:0] asm_luma1_s1 = word(
      asm_luma_q[asm_luma_sel1_s1[ENTRY_W+SUB_W-1:SUB_W]], asm_luma_sel1_s1[SUB_W-1:0]
  );
  wire [SAMPLE_W-1:0] asm_sample0_s1 = asm_half0_s1 ? asm_luma0_s1[AJG_WORD_W-1:SAMPLE_W] :
      asm_luma0_s1[SAMPLE_W-1:0];
  wire [SAMPLE_W-1:0] asm_sample1_s1 = asm_half1_s1 ? asm_luma1_s1[AJG_WORD_W-1:SAMPLE_W] :
      asm_luma1_s1[SAMPLE_W-1:0];

  wire [AJG_WORD_W-1:0] asm_a0_s1 = word(
      asm_chroma_a_q[asm_chroma_sel0_s1[ENTRY_W+SUB_W-1:SUB_W]], asm_chroma_sel0_s1[SUB_W-1:0]
  );
  wire [AJG_WORD_W-1:0] asm_a1_s1 = word(
      asm_chroma_a_q[asm_chroma_sel1_s1[ENTRY_W+SUB_W-1:SUB_W]], asm_chroma_sel1_s1[SUB_W-1:0]
  );
  wire [AJG_WORD_W-1:0] asm_a2_s1 = word(
      asm_chroma_a_q[asm_chroma_sel2_s1[ENTRY_W+SUB_W-1:SUB_W]], asm_chroma_sel2_s1[SUB_W-1:0]
  );
  wire [AJG_WORD_W-1:0] asm_b0_s1 = word(
      asm_chroma_b_q[asm_chroma_sel0_s1[ENTRY_W+SUB_W-1:SUB_W]], asm_chroma_sel0_s1[SUB_W-1:0]
  );
  wire [AJG_WORD_W-1:0] asm_b1_s1 = word(
      asm_chroma_b_q[asm_chroma_sel1_s1[ENTRY_W+SUB_W-1:SUB_W]], asm_chroma_sel1_s1[SUB_W-1:0]
  );
  wire [AJG_WORD_W-1:0] asm_b2_s1 = word(
      asm_chroma_b_q[asm_chroma_sel2_s1[ENTRY_W+SUB_W-1:SUB_W]], asm_chroma_sel2_s1[SUB_W-1:0]
  );

  // PAIR ENTRY
  reg asm_push_s2;
  reg asm_line_last_s2;
  reg asm_frame_last_s2;
  reg [FIFO_W-1:0] asm_entry_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      asm_push_s2 <= 1'b0;
    end else begin
      asm_push_s2 <= asm_valid_s1 && !trd_restart;
    end
  end

  always @(posedge clk) begin
    asm_line_last_s2 <= asm_line_last_s1;
    asm_frame_last_s2 <= asm_frame_last_s1;
    asm_entry_s2 <= {
      asm_b2_s1,
      asm_b1_s1,
      asm_b0_s1,
      asm_a2_s1,
      asm_a1_s1,
      asm_a0_s1,
      asm_sample1_s1,
      asm_sample0_s1
    };
  end

  assign asm_push = asm_push_s2;
  assign asm_entry = asm_entry_s2;
  assign asm_push_line_last = asm_line_last_s2;
  assign asm_push_frame_last = asm_frame_last_s2;

endmodule
