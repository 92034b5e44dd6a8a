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
    cfg_layer_en,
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

  // A two-plane entry holds the two luma samples, the three chroma positions
  // of the pair on both chroma lines, and nothing else. The pop expands it
  // to four chroma words per pixel.
  localparam SAMPLE_W = AJG_WORD_W / 2;
  localparam SLOTS = 3;
  localparam ENTRY_W = 2 * SAMPLE_W + 2 * SLOTS * AJG_WORD_W;
  localparam CHROMA_W = 4 * AJG_WORD_W;
  localparam IDX_W = 4;
  localparam ENTRY_INDEX_W = 2;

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
  // Only the low bits of the crop are needed.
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
  input cfg_layer_en;  // low: no bank taken, no read and no pop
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
  output [CHROMA_W-1:0] trd_pix_chroma0;
  output [CHROMA_W-1:0] trd_pix_chroma1;

  // FRAME SETTINGS
  reg trd_ascending_q;
  reg [3:0] trd_line_first_q;  // bank line of window line 0
  reg [1:0] trd_skew_q;
  reg [AJG_COORD_W-1:0] trd_u_last_q;  // OUT_W - 2
  reg [AJG_COORD_W-1:0] trd_v_last_q;  // OUT_H - 1
  reg [AJG_COORD_W-1:0] trd_v_penult_q;  // OUT_H - 2
  reg trd_two_plane_q;
  reg trd_down_q;  // u runs against the source position along a line
  reg trd_transposed_q;
  reg [1:0] trd_near0_q;  // chroma slot of pixel 0, jn or i0
  reg [1:0] trd_far0_q;  // jf or i1
  reg [1:0] trd_near1_q;
  reg [1:0] trd_far1_q;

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
  reg [AJG_WORD_W-1:0] trd_pix_word0_q;
  reg [AJG_WORD_W-1:0] trd_pix_word1_q;
  reg [CHROMA_W-1:0] trd_pix_chroma0_q;
  reg [CHROMA_W-1:0] trd_pix_chroma1_q;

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

  reg trd_down_next;
  always @(*) begin
    case (cfg_rot)
      AJG_ROT_0: trd_down_next = cfg_mirror;
      AJG_ROT_90: trd_down_next = 1'b1;
      AJG_ROT_180: trd_down_next = !cfg_mirror;
      default: trd_down_next = 1'b0;
    endcase
  end

  // Chroma slots of the pair's two pixels, in source order along the line.
  // Slot 0 is the pair's lowest chroma position (jn - 1 of an even first row
  // when transposed, i0 of the first column otherwise).
  reg [1:0] trd_near_lo;
  reg [1:0] trd_far_lo;
  reg [1:0] trd_near_hi;
  reg [1:0] trd_far_hi;
  always @(*) begin
    case ({
      cfg_transposed, cfg_transposed ? cfg_src_y[0] : cfg_src_x[0]
    })
      2'b10: begin
        trd_near_lo = 2'd1;
        trd_far_lo  = 2'd0;
        trd_near_hi = 2'd1;
        trd_far_hi  = 2'd2;
      end
      2'b11: begin
        trd_near_lo = 2'd0;
        trd_far_lo  = 2'd1;
        trd_near_hi = 2'd1;
        trd_far_hi  = 2'd0;
      end
      2'b01: begin
        trd_near_lo = 2'd0;
        trd_far_lo  = 2'd1;
        trd_near_hi = 2'd1;
        trd_far_hi  = 2'd1;
      end
      default: begin
        trd_near_lo = 2'd0;
        trd_far_lo  = 2'd0;
        trd_near_hi = 2'd0;
        trd_far_hi  = 2'd1;
      end
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trd_ascending_q  <= 1'b1;
      trd_line_first_q <= 4'd0;
      trd_skew_q       <= SKEW_0;
      trd_u_last_q     <= {AJG_COORD_W{1'b0}};
      trd_v_last_q     <= {AJG_COORD_W{1'b0}};
      trd_v_penult_q   <= {AJG_COORD_W{1'b0}};
      trd_two_plane_q  <= 1'b0;
      trd_down_q       <= 1'b0;
      trd_transposed_q <= 1'b0;
      trd_near0_q      <= 2'd0;
      trd_far0_q       <= 2'd0;
      trd_near1_q      <= 2'd0;
      trd_far1_q       <= 2'd0;
    end else begin
      trd_ascending_q  <= trd_ascending_next;
      trd_line_first_q <= trd_line_first_next;
      trd_skew_q       <= trd_skew_next;
      trd_u_last_q     <= cfg_out_w - {{(AJG_COORD_W - 2) {1'b0}}, 2'd2};
      trd_v_last_q     <= cfg_out_h - 1'b1;
      trd_v_penult_q   <= cfg_out_h - {{(AJG_COORD_W - 2) {1'b0}}, 2'd2};
      trd_two_plane_q  <= (cfg_fmt == AJG_FMT_NV12) || (cfg_fmt == AJG_FMT_P010);
      trd_down_q       <= trd_down_next;
      trd_transposed_q <= cfg_transposed;
      trd_near0_q      <= trd_down_next ? trd_near_hi : trd_near_lo;
      trd_far0_q       <= trd_down_next ? trd_far_hi : trd_far_lo;
      trd_near1_q      <= trd_down_next ? trd_near_lo : trd_near_hi;
      trd_far1_q       <= trd_down_next ? trd_far_lo : trd_far_hi;
    end
  end

  // LINE STEP
  wire trd_band_first = (trd_band_q == {AJG_BAND_W{1'b0}});
  wire trd_take = (trd_state_q == ST_WAIT) && tbuf_bank_full[trd_band_q[0]] && !trd_restart &&
      cfg_layer_en;
  wire trd_credit_free = (trd_credit_q != FIFO_DEPTH[CREDIT_W-1:0]);
  wire trd_issue = (trd_state_q == ST_READ) && trd_credit_free && !trd_restart && !trd_two_plane_q &&
      cfg_layer_en;
  wire trd_seq_issue;
  wire trd_seq_line_end;
  wire trd_line_end = (trd_issue && (trd_u_q == trd_u_last_q)) || trd_seq_line_end;
  wire trd_l_edge = trd_ascending_q ? (trd_l_q == 4'd15) : (trd_l_q == 4'd0);
  wire trd_band_end = trd_line_end && (trd_l_edge || (trd_v_q == trd_v_last_q));
  wire trd_drained = (trd_state_q == ST_DRAIN) && !trd_rd_valid_s1 && !trd_rd_valid_s2;
  wire trd_pop = trd_pop_q[POP_DELAY-1];
  // Read by the checker only, because the credit keeps the FIFO from filling.
  /* verilator lint_off UNUSEDSIGNAL */
  wire trd_fifo_in_ready;
  wire [CREDIT_W-1:0] trd_fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire trd_fifo_out_valid;
  wire [ENTRY_W-1:0] trd_fifo_out_data;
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

  // TWO-PLANE READER
  wire trd_plan_valid;
  wire trd_plan_luma_need2;
  wire [1:0] trd_plan_luma_retire;
  wire [IDX_W-1:0] trd_plan_luma_index0;
  wire [IDX_W-1:0] trd_plan_luma_index1;
  wire trd_plan_luma_half0;
  wire trd_plan_luma_half1;
  wire trd_plan_chroma_need2;
  wire [1:0] trd_plan_chroma_retire;
  wire [IDX_W-1:0] trd_plan_chroma_index0;
  wire [IDX_W-1:0] trd_plan_chroma_index1;
  wire [IDX_W-1:0] trd_plan_chroma_index2;
  wire trd_plan_line_last;
  wire trd_plan_frame_last;
  wire trd_asm_take;
  wire [1:0] trd_asm_luma_retire;
  wire [1:0] trd_asm_chroma_retire;
  wire trd_asm_push;
  wire [ENTRY_W-1:0] trd_asm_entry;
  // Pair order marks, read by the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire trd_asm_line_last;
  wire trd_asm_frame_last;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SB_AW-1:0] trd_seq_rd_addr;
  wire trd_land_valid_s3;
  wire trd_land_chroma_s3;
  wire trd_land_second_s3;
  wire [ENTRY_INDEX_W-1:0] trd_land_entry_s3;
  wire [2:0] trd_land_skew_s3;

  wire trd_seq_run = (trd_state_q == ST_READ) && trd_two_plane_q && !trd_restart && cfg_layer_en;
  wire trd_seq_load = (trd_take && trd_band_first) || trd_line_end;
  wire trd_seq_next_last = trd_take ? (trd_v_last_q == {AJG_COORD_W{1'b0}}) :
      (trd_v_q == trd_v_penult_q);
  wire trd_plan_start = trd_take && trd_band_first && trd_two_plane_q;

  ajg_trd_seq #(
      .MAX_LINE(MAX_LINE)
  ) u_seq (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_layout        (cfg_layout),
      .cfg_transposed    (cfg_transposed),
      .cfg_src_x_odd     (cfg_src_x[0]),
      .cfg_src_y_odd     (cfg_src_y[0]),
      .cfg_out_w         (cfg_out_w),
      .trd_down          (trd_down_q),
      .trd_ascending     (trd_ascending_q),
      .trd_restart       (trd_restart),
      .seq_run           (trd_seq_run),
      .seq_load          (trd_seq_load),
      .seq_l_next        (trd_l_next),
      .seq_next_first    (trd_take),
      .seq_next_last     (trd_seq_next_last),
      .asm_luma_retire   (trd_asm_luma_retire),
      .asm_chroma_retire (trd_asm_chroma_retire),
      .seq_issue         (trd_seq_issue),
      .seq_line_end      (trd_seq_line_end),
      .seq_rd_addr       (trd_seq_rd_addr),
      .seq_land_valid_s3 (trd_land_valid_s3),
      .seq_land_chroma_s3(trd_land_chroma_s3),
      .seq_land_second_s3(trd_land_second_s3),
      .seq_land_entry_s3 (trd_land_entry_s3),
      .seq_land_skew_s3  (trd_land_skew_s3)
  );

  ajg_trd_plan u_plan (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_transposed    (cfg_transposed),
      .cfg_src_x_odd     (cfg_src_x[0]),
      .cfg_src_y_odd     (cfg_src_y[0]),
      .cfg_out_w         (cfg_out_w),
      .trd_down          (trd_down_q),
      .trd_ascending     (trd_ascending_q),
      .trd_line_first    (trd_line_first_q),
      .trd_v_last        (trd_v_last_q),
      .trd_restart       (trd_restart),
      .plan_start        (trd_plan_start),
      .asm_take          (trd_asm_take),
      .plan_valid        (trd_plan_valid),
      .plan_luma_need2   (trd_plan_luma_need2),
      .plan_luma_retire  (trd_plan_luma_retire),
      .plan_luma_index0  (trd_plan_luma_index0),
      .plan_luma_index1  (trd_plan_luma_index1),
      .plan_luma_half0   (trd_plan_luma_half0),
      .plan_luma_half1   (trd_plan_luma_half1),
      .plan_chroma_need2 (trd_plan_chroma_need2),
      .plan_chroma_retire(trd_plan_chroma_retire),
      .plan_chroma_index0(trd_plan_chroma_index0),
      .plan_chroma_index1(trd_plan_chroma_index1),
      .plan_chroma_index2(trd_plan_chroma_index2),
      .plan_line_last    (trd_plan_line_last),
      .plan_frame_last   (trd_plan_frame_last)
  );

  ajg_trd_asm u_asm (
      .clk                (clk),
      .rst_n              (rst_n),
      .trd_down           (trd_down_q),
      .trd_restart        (trd_restart),
      .trd_credit_free    (trd_credit_free),
      .tbuf_rd_data       (tbuf_rd_data),
      .seq_land_valid_s3  (trd_land_valid_s3),
      .seq_land_chroma_s3 (trd_land_chroma_s3),
      .seq_land_second_s3 (trd_land_second_s3),
      .seq_land_entry_s3  (trd_land_entry_s3),
      .seq_land_skew_s3   (trd_land_skew_s3),
      .plan_valid         (trd_plan_valid),
      .plan_luma_need2    (trd_plan_luma_need2),
      .plan_luma_retire   (trd_plan_luma_retire),
      .plan_luma_index0   (trd_plan_luma_index0),
      .plan_luma_index1   (trd_plan_luma_index1),
      .plan_luma_half0    (trd_plan_luma_half0),
      .plan_luma_half1    (trd_plan_luma_half1),
      .plan_chroma_need2  (trd_plan_chroma_need2),
      .plan_chroma_retire (trd_plan_chroma_retire),
      .plan_chroma_index0 (trd_plan_chroma_index0),
      .plan_chroma_index1 (trd_plan_chroma_index1),
      .plan_chroma_index2 (trd_plan_chroma_index2),
      .plan_line_last     (trd_plan_line_last),
      .plan_frame_last    (trd_plan_frame_last),
      .asm_take           (trd_asm_take),
      .asm_luma_retire    (trd_asm_luma_retire),
      .asm_chroma_retire  (trd_asm_chroma_retire),
      .asm_push           (trd_asm_push),
      .asm_entry          (trd_asm_entry),
      .asm_push_line_last (trd_asm_line_last),
      .asm_push_frame_last(trd_asm_frame_last)
  );

  // FIFO CREDIT
  // A credit covers a pair from its read, or its assembly, until its pop,
  // so the FIFO never overflows.
  wire trd_credit_take = trd_issue || trd_asm_take;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trd_credit_q <= {CREDIT_W{1'b0}};
    end else if (trd_flush) begin
      trd_credit_q <= {CREDIT_W{1'b0}};
    end else if (trd_credit_take && !trd_pop_hit) begin
      trd_credit_q <= trd_credit_q + 1'b1;
    end else if (!trd_credit_take && trd_pop_hit) begin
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
  // A two-plane read takes one address row, all eight sub-banks.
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
      if (trd_issue) begin
        trd_rd_en_s1 <= trd_sub_mask;
      end else if (trd_seq_issue) begin
        trd_rd_en_s1 <= {AJG_SUBBANKS{1'b1}};
      end else begin
        trd_rd_en_s1 <= {AJG_SUBBANKS{1'b0}};
      end
      trd_rd_valid_s1 <= trd_issue || trd_seq_issue;
      trd_rd_valid_s2 <= trd_rd_valid_s1 && !trd_flush;
      trd_rd_valid_s3 <= trd_rd_valid_s2 && !trd_flush;
      trd_push_s4     <= trd_rd_valid_s3 && !trd_flush && !trd_two_plane_q;
    end
  end

  always @(posedge clk) begin
    trd_rd_addr_s1 <= trd_two_plane_q ? trd_seq_rd_addr : trd_addr_q;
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
  wire trd_fifo_push = trd_push_s4 || trd_asm_push;
  wire [ENTRY_W-1:0] trd_fifo_in_data = trd_two_plane_q ? trd_asm_entry :
      {{(ENTRY_W - PAIR_W) {1'b0}}, trd_pair_s4};

  wire trd_fifo_next = trd_pop_q[POP_DELAY-2];  // the pop of the next cycle

  ajg_fifo_ram #(
      .WIDTH(ENTRY_W),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (trd_flush),
      .in_valid (trd_fifo_push),
      .in_ready (trd_fifo_in_ready),
      .in_data  (trd_fifo_in_data),
      .out_next (trd_fifo_next),
      .out_valid(trd_fifo_out_valid),
      .out_ready(trd_pop),
      .out_data (trd_fifo_out_data),
      .count    (trd_fifo_count)
  );

  // POP
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trd_pop_q       <= {POP_DELAY{1'b0}};
      trd_pix_valid_q <= 1'b0;
      trd_pix_empty_q <= 1'b0;
    end else begin
      trd_pop_q       <= {trd_pop_q[POP_DELAY-2:0], tgen_de_win && cfg_layer_en};
      trd_pix_valid_q <= trd_pop;
      trd_pix_empty_q <= trd_pop && !trd_pop_hit;
    end
  end

  // CHROMA EXPANSION
  // Slots 0 to 2 of the first chroma line follow the two luma samples and
  // the second line follows the first. Transposed, the two lines are i0 and
  // i1 and the slots pick jn and jf; otherwise the lines are jn and jf and
  // the slots pick i0 and i1.
  function [AJG_WORD_W-1:0] slot;
    input [SLOTS*AJG_WORD_W-1:0] line;
    input [1:0] index;
    begin
      case (index)
        2'd0: slot = line[AJG_WORD_W-1:0];
        2'd1: slot = line[2*AJG_WORD_W-1:AJG_WORD_W];
        default: slot = line[3*AJG_WORD_W-1:2*AJG_WORD_W];
      endcase
    end
  endfunction

  wire [SLOTS*AJG_WORD_W-1:0] trd_line_a = trd_fifo_out_data[(SLOTS+1)*AJG_WORD_W-1:AJG_WORD_W];
  wire [SLOTS*AJG_WORD_W-1:0] trd_line_b = trd_fifo_out_data[ENTRY_W-1:(SLOTS+1)*AJG_WORD_W];
  wire [AJG_WORD_W-1:0] trd_a_near0 = slot(trd_line_a, trd_near0_q);
  wire [AJG_WORD_W-1:0] trd_a_far0 = slot(trd_line_a, trd_far0_q);
  wire [AJG_WORD_W-1:0] trd_b_near0 = slot(trd_line_b, trd_near0_q);
  wire [AJG_WORD_W-1:0] trd_b_far0 = slot(trd_line_b, trd_far0_q);
  wire [AJG_WORD_W-1:0] trd_a_near1 = slot(trd_line_a, trd_near1_q);
  wire [AJG_WORD_W-1:0] trd_a_far1 = slot(trd_line_a, trd_far1_q);
  wire [AJG_WORD_W-1:0] trd_b_near1 = slot(trd_line_b, trd_near1_q);
  wire [AJG_WORD_W-1:0] trd_b_far1 = slot(trd_line_b, trd_far1_q);

  // {C(i1, jf), C(i1, jn), C(i0, jf), C(i0, jn)}
  wire [CHROMA_W-1:0] trd_chroma0 = trd_transposed_q ?
      {trd_b_far0, trd_b_near0, trd_a_far0, trd_a_near0} :
      {trd_b_far0, trd_a_far0, trd_b_near0, trd_a_near0};
  wire [CHROMA_W-1:0] trd_chroma1 = trd_transposed_q ?
      {trd_b_far1, trd_b_near1, trd_a_far1, trd_a_near1} :
      {trd_b_far1, trd_a_far1, trd_b_near1, trd_a_near1};

  always @(posedge clk) begin
    if (trd_two_plane_q) begin
      trd_pix_word0_q <= {{(AJG_WORD_W - SAMPLE_W) {1'b0}}, trd_fifo_out_data[SAMPLE_W-1:0]};
      trd_pix_word1_q <= {
        {(AJG_WORD_W - SAMPLE_W) {1'b0}}, trd_fifo_out_data[AJG_WORD_W-1:SAMPLE_W]
      };
      trd_pix_chroma0_q <= trd_chroma0;
      trd_pix_chroma1_q <= trd_chroma1;
    end else begin
      trd_pix_word0_q   <= trd_fifo_out_data[AJG_WORD_W-1:0];
      trd_pix_word1_q   <= trd_fifo_out_data[PAIR_W-1:AJG_WORD_W];
      trd_pix_chroma0_q <= {CHROMA_W{1'b0}};
      trd_pix_chroma1_q <= {CHROMA_W{1'b0}};
    end
  end

  assign trd_bank_take = trd_take_q;
  assign trd_bank_release = trd_release_q;
  assign trd_bank = trd_bank_q;
  assign trd_pix_valid = trd_pix_valid_q;
  assign trd_pix_empty = trd_pix_empty_q;
  assign trd_pix_word0 = trd_pix_word0_q;
  assign trd_pix_word1 = trd_pix_word1_q;
  assign trd_pix_chroma0 = trd_pix_chroma0_q;
  assign trd_pix_chroma1 = trd_pix_chroma1_q;

endmodule
