// Output-order transpose buffer reader
module ajg_trd (
    clk,
    rst_n,
    cfg_fmt,
    cfg_layout,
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
    mon_flush,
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

  // Shared constants, most of which this unit does not use.
  /* verilator lint_off UNUSEDPARAM */
  `include "ajg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter MAX_LINE = 2160;

  localparam SB_AW = $clog2(2 * MAX_LINE);

  // FIFO AND PIPELINE
  localparam FIFO_DEPTH = 32;  // pairs
  localparam CREDIT_W = $clog2(FIFO_DEPTH + 1);
  localparam PAIR_W = 2 * AJG_WORD_W;
  localparam SUB_W = $clog2(AJG_SUBBANKS);
  localparam LINE_WORDS = MAX_LINE / AJG_SUBBANKS;  // sub-bank words per bank line
  localparam POP_DELAY = AJG_TRD_LAT - 1;

  // The frame restart waits until the last DE of the previous frame has popped.
  localparam RESTART_DELAY = AJG_L + AJG_TRD_LAT;

  // READER STATES
  localparam [1:0] ST_WAIT = 2'd0;  // waiting for the band's bank to be full
  localparam [1:0] ST_READ = 2'd1;
  localparam [1:0] ST_DRAIN = 2'd2;  // last read issued, data still returning
  localparam [1:0] ST_DONE = 2'd3;

  // SKEW CODES, a = 0, 1, 2 or 4
  localparam [1:0] SKEW_0 = 2'd0;
  localparam [1:0] SKEW_1 = 2'd1;
  localparam [1:0] SKEW_2 = 2'd2;
  localparam [1:0] SKEW_4 = 2'd3;

  input clk;
  input rst_n;
  // Only the low bits of the crop are needed, and the format matters only once two-plane
  // formats are read.
  /* verilator lint_off UNUSEDSIGNAL */
  input [2:0] cfg_fmt;
  input cfg_layout;
  input [1:0] cfg_rot;
  input cfg_mirror;
  input cfg_transposed;
  input [AJG_COORD_W-1:0] cfg_src_x;
  input [AJG_COORD_W-1:0] cfg_src_y;
  input [AJG_COORD_W-1:0] cfg_src_w;
  input [AJG_COORD_W-1:0] cfg_src_h;
  input [AJG_COORD_W-1:0] cfg_out_w;
  input [AJG_COORD_W-1:0] cfg_out_h;
  // Band skip is implied by the crop origin, and only the checker compares the two.
  input [3:0] cfg_band_skip;
  /* verilator lint_on UNUSEDSIGNAL */
  input [AJG_BAND_W-1:0] cfg_band_last;
  input tgen_frame_start;
  input tgen_de_win;
  input mon_flush;
  input [1:0] tbuf_bank_full;
  output trd_bank_take;
  output trd_bank_release;
  output trd_bank;
  output trd_rd_bank;
  output [AJG_SUBBANKS-1:0] trd_rd_en;
  output [AJG_SUBBANKS*SB_AW-1:0] trd_rd_addr;
  input [AJG_SUBBANKS*AJG_WORD_W-1:0] tbuf_rd_data;
  output trd_pix_valid;
  output trd_pix_empty;
  output [AJG_WORD_W-1:0] trd_pix_word0;
  output [AJG_WORD_W-1:0] trd_pix_word1;
  output [4*AJG_WORD_W-1:0] trd_pix_chroma0;
  output [4*AJG_WORD_W-1:0] trd_pix_chroma1;

  // FRAME SETTINGS
  reg trd_ascending_q;
  reg [3:0] trd_line_first_q;  // bank line of window line 0
  reg [1:0] trd_skew_q;
  reg [AJG_COORD_W-1:0] trd_u_last_q;  // OUT_W - 2
  reg [AJG_COORD_W-1:0] trd_v_last_q;  // OUT_H - 1

  // WALK STATE
  reg [1:0] trd_state_q;
  reg [AJG_BAND_W-1:0] trd_band_q;
  reg trd_bank_q;
  reg trd_take_q;
  reg trd_release_q;
  reg [3:0] trd_l_q;
  reg [AJG_COORD_W-1:0] trd_u_q;
  reg [AJG_COORD_W-1:0] trd_v_q;
  reg [SB_AW-1:0] trd_addr_q;  // sub-bank word of (l, u)
  reg [SUB_W-1:0] trd_line_skew_q;
  reg [CREDIT_W-1:0] trd_credit_q;
  reg [RESTART_DELAY-1:0] trd_restart_q;

  // READ PIPELINE
  reg [AJG_SUBBANKS-1:0] trd_rd_en_s1;
  reg [SB_AW-1:0] trd_rd_addr_s1;
  reg trd_rd_valid_s1;
  reg trd_rd_valid_s2;
  reg trd_rd_valid_s3;
  reg [SUB_W-1:0] trd_sel_s1;
  reg [SUB_W-1:0] trd_sel_s2;
  reg [SUB_W-1:0] trd_sel_s3;
  reg trd_push_s4;
  reg [PAIR_W-1:0] trd_pair_s4;

  // POP PIPELINE
  reg [POP_DELAY-1:0] trd_pop_q;
  reg trd_pix_valid_q;
  reg trd_pix_empty_q;
  reg [PAIR_W-1:0] trd_pix_pair_q;

  wire trd_restart = trd_restart_q[RESTART_DELAY-1] || mon_flush;
  wire trd_flush = trd_restart;

  // FRAME SETTINGS
  wire trd_ascending_next = (cfg_rot == AJG_ROT_0) ||
      ((cfg_rot == AJG_ROT_90) && !cfg_mirror) ||
      ((cfg_rot == AJG_ROT_270) && cfg_mirror);
  wire [3:0] trd_coord_lo = cfg_transposed ? cfg_src_x[3:0] : cfg_src_y[3:0];
  wire [3:0] trd_size_lo = cfg_transposed ? cfg_src_w[3:0] : cfg_src_h[3:0];
  wire [3:0] trd_line_first_next = trd_ascending_next ? trd_coord_lo :
      trd_coord_lo + trd_size_lo - 4'd1;

  reg [1:0] trd_skew_next;
  always @(*) begin
    if (cfg_layout == AJG_LAYOUT_TILE32) begin
      trd_skew_next = cfg_transposed ? SKEW_2 : SKEW_4;
    end else begin
      trd_skew_next = cfg_transposed ? SKEW_1 : SKEW_0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trd_ascending_q  <= 1'b1;
      trd_line_first_q <= 4'd0;
      trd_skew_q       <= SKEW_0;
      trd_u_last_q     <= {AJG_COORD_W{1'b0}};
      trd_v_last_q     <= {AJG_COORD_W{1'b0}};
    end else begin
      trd_ascending_q  <= trd_ascending_next;
      trd_line_first_q <= trd_line_first_next;
      trd_skew_q       <= trd_skew_next;
      trd_u_last_q     <= cfg_out_w - {{(AJG_COORD_W - 2) {1'b0}}, 2'd2};
      trd_v_last_q     <= cfg_out_h - 1'b1;
    end
  end

  // LINE STEP
  wire trd_band_first = (trd_band_q == {AJG_BAND_W{1'b0}});
  wire trd_take = (trd_state_q == ST_WAIT) && tbuf_bank_full[trd_band_q[0]] && !trd_restart;
  wire trd_credit_free = (trd_credit_q != FIFO_DEPTH[CREDIT_W-1:0]);
  wire trd_issue = (trd_state_q == ST_READ) && trd_credit_free && !trd_restart;
  wire trd_line_end = trd_issue && (trd_u_q == trd_u_last_q);
  wire trd_l_edge = trd_ascending_q ? (trd_l_q == 4'd15) : (trd_l_q == 4'd0);
  wire trd_band_end = trd_line_end && (trd_l_edge || (trd_v_q == trd_v_last_q));
  wire trd_drained = (trd_state_q == ST_DRAIN) && !trd_rd_valid_s1 && !trd_rd_valid_s2;
  wire trd_pop = trd_pop_q[POP_DELAY-1];
  // Read by the checker only, because the credit keeps the FIFO from filling.
  /* verilator lint_off UNUSEDSIGNAL */
  wire trd_fifo_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire trd_fifo_out_valid;
  wire [PAIR_W-1:0] trd_fifo_out_data;
  wire trd_pop_hit = trd_pop && trd_fifo_out_valid && !trd_flush;

  reg [3:0] trd_l_next;
  always @(*) begin
    if (trd_take) begin
      trd_l_next = trd_line_first_q;
    end else if (trd_ascending_q) begin
      trd_l_next = trd_l_q + 4'd1;
    end else begin
      trd_l_next = trd_l_q - 4'd1;
    end
  end

  reg [SUB_W-1:0] trd_l_skew_next;
  always @(*) begin
    case (trd_skew_q)
      SKEW_1:  trd_l_skew_next = trd_l_next[SUB_W-1:0];
      SKEW_2:  trd_l_skew_next = {trd_l_next[SUB_W-2:0], 1'b0};
      SKEW_4:  trd_l_skew_next = {trd_l_next[0], 2'b00};
      default: trd_l_skew_next = {SUB_W{1'b0}};
    endcase
  end

  wire [SB_AW-1:0] trd_line_base_next = trd_l_next * LINE_WORDS[SB_AW-1:0];

  // BAND SEQUENCE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trd_state_q   <= ST_WAIT;
      trd_band_q    <= {AJG_BAND_W{1'b0}};
      trd_bank_q    <= 1'b0;
      trd_take_q    <= 1'b0;
      trd_release_q <= 1'b0;
    end else begin
      trd_take_q    <= trd_take;
      trd_release_q <= trd_drained && !trd_restart;
      if (trd_restart) begin
        trd_state_q <= ST_WAIT;
        trd_band_q  <= {AJG_BAND_W{1'b0}};
      end else begin
        case (trd_state_q)
          ST_WAIT: begin
            if (trd_take) begin
              trd_state_q <= ST_READ;
              trd_bank_q  <= trd_band_q[0];
            end
          end
          ST_READ: begin
            if (trd_band_end) begin
              trd_state_q <= ST_DRAIN;
            end
          end
          ST_DRAIN: begin
            if (trd_drained) begin
              trd_state_q <= (trd_band_q == cfg_band_last) ? ST_DONE : ST_WAIT;
              trd_band_q  <= trd_band_q + 1'b1;
            end
          end
          default: begin
            trd_state_q <= ST_DONE;
          end
        endcase
      end
    end
  end

  // LINE WALK
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trd_l_q         <= 4'd0;
      trd_u_q         <= {AJG_COORD_W{1'b0}};
      trd_v_q         <= {AJG_COORD_W{1'b0}};
      trd_addr_q      <= {SB_AW{1'b0}};
      trd_line_skew_q <= {SUB_W{1'b0}};
    end else if (trd_take && trd_band_first) begin
      trd_l_q         <= trd_l_next;
      trd_u_q         <= {AJG_COORD_W{1'b0}};
      trd_v_q         <= {AJG_COORD_W{1'b0}};
      trd_addr_q      <= trd_line_base_next;
      trd_line_skew_q <= trd_l_skew_next;
    end else if (trd_line_end) begin
      trd_l_q         <= trd_l_next;
      trd_u_q         <= {AJG_COORD_W{1'b0}};
      trd_v_q         <= trd_v_q + 1'b1;
      trd_addr_q      <= trd_line_base_next;
      trd_line_skew_q <= trd_l_skew_next;
    end else if (trd_issue) begin
      trd_u_q <= trd_u_q + {{(AJG_COORD_W - 2) {1'b0}}, 2'd2};
      if (trd_u_q[SUB_W-1:1] == {(SUB_W - 1) {1'b1}}) begin
        trd_addr_q <= trd_addr_q + 1'b1;
      end
    end
  end

  // FIFO CREDIT
  // A credit covers a pair from its read until its pop, so the FIFO never overflows.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trd_credit_q <= {CREDIT_W{1'b0}};
    end else if (trd_flush) begin
      trd_credit_q <= {CREDIT_W{1'b0}};
    end else if (trd_issue && !trd_pop_hit) begin
      trd_credit_q <= trd_credit_q + 1'b1;
    end else if (!trd_issue && trd_pop_hit) begin
      trd_credit_q <= trd_credit_q - 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trd_restart_q <= {RESTART_DELAY{1'b0}};
    end else begin
      trd_restart_q <= {trd_restart_q[RESTART_DELAY-2:0], tgen_frame_start};
    end
  end

  // READ ISSUE
  wire [SUB_W-1:0] trd_sub0 = trd_u_q[SUB_W-1:0] + trd_line_skew_q;
  wire [SUB_W-1:0] trd_sub1 = trd_sub0 + 1'b1;
  wire [AJG_SUBBANKS-1:0] trd_sub_mask = ({{(AJG_SUBBANKS - 1) {1'b0}}, 1'b1} << trd_sub0) |
      ({{(AJG_SUBBANKS - 1) {1'b0}}, 1'b1} << trd_sub1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trd_rd_en_s1    <= {AJG_SUBBANKS{1'b0}};
      trd_rd_valid_s1 <= 1'b0;
      trd_rd_valid_s2 <= 1'b0;
      trd_rd_valid_s3 <= 1'b0;
      trd_push_s4     <= 1'b0;
    end else begin
      trd_rd_en_s1    <= trd_issue ? trd_sub_mask : {AJG_SUBBANKS{1'b0}};
      trd_rd_valid_s1 <= trd_issue;
      trd_rd_valid_s2 <= trd_rd_valid_s1 && !trd_flush;
      trd_rd_valid_s3 <= trd_rd_valid_s2 && !trd_flush;
      trd_push_s4     <= trd_rd_valid_s3 && !trd_flush;
    end
  end

  always @(posedge clk) begin
    trd_rd_addr_s1 <= trd_addr_q;
    trd_sel_s1     <= trd_sub0;
    trd_sel_s2     <= trd_sel_s1;
    trd_sel_s3     <= trd_sel_s2;
  end

  assign trd_rd_en   = trd_rd_en_s1;
  assign trd_rd_addr = {AJG_SUBBANKS{trd_rd_addr_s1}};
  assign trd_rd_bank = trd_bank_q;

  // UNSKEW
  // Both words share one address, so only the sub-bank select travels with the read.
  wire [SUB_W-1:0] trd_sel1_s3 = trd_sel_s3 + 1'b1;
  wire [AJG_WORD_W-1:0] trd_word0_s3 = tbuf_rd_data[trd_sel_s3*AJG_WORD_W+:AJG_WORD_W];
  wire [AJG_WORD_W-1:0] trd_word1_s3 = tbuf_rd_data[trd_sel1_s3*AJG_WORD_W+:AJG_WORD_W];

  always @(posedge clk) begin
    trd_pair_s4 <= {trd_word1_s3, trd_word0_s3};
  end

  // LOOK-AHEAD FIFO
  /* verilator lint_off PINCONNECTEMPTY */
  ajg_fifo #(
      .WIDTH(PAIR_W),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .flush(trd_flush),
      .in_valid(trd_push_s4),
      .in_ready(trd_fifo_in_ready),
      .in_data(trd_pair_s4),
      .out_valid(trd_fifo_out_valid),
      .out_ready(trd_pop),
      .out_data(trd_fifo_out_data),
      .count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // POP
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trd_pop_q       <= {POP_DELAY{1'b0}};
      trd_pix_valid_q <= 1'b0;
      trd_pix_empty_q <= 1'b0;
    end else begin
      trd_pop_q       <= {trd_pop_q[POP_DELAY-2:0], tgen_de_win};
      trd_pix_valid_q <= trd_pop;
      trd_pix_empty_q <= trd_pop && !trd_pop_hit;
    end
  end

  always @(posedge clk) begin
    trd_pix_pair_q <= trd_fifo_out_data;
  end

  assign trd_bank_take = trd_take_q;
  assign trd_bank_release = trd_release_q;
  assign trd_bank = trd_bank_q;
  assign trd_pix_valid = trd_pix_valid_q;
  assign trd_pix_empty = trd_pix_empty_q;
  assign trd_pix_word0 = trd_pix_pair_q[AJG_WORD_W-1:0];
  assign trd_pix_word1 = trd_pix_pair_q[PAIR_W-1:AJG_WORD_W];
  assign trd_pix_chroma0 = {4 * AJG_WORD_W{1'b0}};
  assign trd_pix_chroma1 = {4 * AJG_WORD_W{1'b0}};

endmodule
