// TILE32C block decoder between the read master and the scatter
module ajg_dec #(
    parameter IDS = 8  // block states, one for each AXI ID in use
) (
    clk,
    rst_n,
    cfg_fmt,
    cfg_ovl_fmt,
    axr_beat_valid,
    dec_beat_ready,
    axr_beat_data,
    axr_beat_resp,
    axr_beat_index,
    axr_beat_bank,
    axr_beat_plane,
    axr_beat_x,
    axr_beat_y,
    axr_beat_group,
    axr_beat_layer,
    axr_beat_id,
    axr_beat_comp,
    axr_beat_code,
    axr_beat_band,
    axr_beat_addr,
    axr_beat_old,
    dec_beat_valid,
    tbw_beat_ready,
    dec_beat_data,
    dec_beat_resp,
    dec_beat_index,
    dec_beat_bank,
    dec_beat_plane,
    dec_beat_x,
    dec_beat_y,
    dec_beat_group,
    dec_beat_layer,
    dec_err_valid,
    dec_err_cause,
    dec_err_band,
    dec_err_addr,
    dec_err_layer,
    dec_err_old,
    dec_idle
);

  /* verilator lint_off UNUSEDPARAM */
  `include "ajg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input clk;
  input rst_n;
  input [2:0] cfg_fmt;
  input [2:0] cfg_ovl_fmt;
  input axr_beat_valid;
  output dec_beat_ready;
  input [AJG_BEAT_W-1:0] axr_beat_data;
  input [1:0] axr_beat_resp;
  input [AJG_LEN_W-1:0] axr_beat_index;
  input axr_beat_bank;
  input axr_beat_plane;
  input [AJG_COORD_W-1:0] axr_beat_x;
  input [AJG_COORD_W-1:0] axr_beat_y;
  input [AJG_GROUP_W-1:0] axr_beat_group;
  input axr_beat_layer;
  input [AJG_AXI_ID_W-1:0] axr_beat_id;
  input axr_beat_comp;
  input [AJG_CODE_W-1:0] axr_beat_code;
  input [AJG_BAND_W-1:0] axr_beat_band;
  input [AJG_ADDR_W-1:0] axr_beat_addr;
  input axr_beat_old;
  output dec_beat_valid;
  input tbw_beat_ready;
  output [AJG_BEAT_W-1:0] dec_beat_data;
  output [1:0] dec_beat_resp;
  output [AJG_LEN_W-1:0] dec_beat_index;
  output dec_beat_bank;
  output dec_beat_plane;
  output [AJG_COORD_W-1:0] dec_beat_x;
  output [AJG_COORD_W-1:0] dec_beat_y;
  output [AJG_GROUP_W-1:0] dec_beat_group;
  output dec_beat_layer;
  output dec_err_valid;
  output [1:0] dec_err_cause;
  output [AJG_BAND_W-1:0] dec_err_band;
  output [AJG_ADDR_W-1:0] dec_err_addr;
  output dec_err_layer;
  output dec_err_old;
  output dec_idle;

  localparam ID_W = (IDS > 1) ? $clog2(IDS) : 1;
  localparam DESC_W = 2 + 2 * AJG_COORD_W + AJG_GROUP_W + 1;
  localparam HDR_W = AJG_WORD_W + 16 + 5 + 1;  // base, widths, sum of widths, 10-bit format
  localparam KEEP_W = 4;  // output beat index 0 to 8
  localparam FIFO_DEPTH = 4;
  localparam FIFO_PTR_W = 2;
  localparam FIFO_ENTRY_W = 2 + AJG_LEN_W + DESC_W + AJG_BEAT_W;
  localparam [8:0] WINDOW_FIRST = 9'd304;  // bit 48 of beat 0, seen from the start of the window

  // HEAD BEAT CLASS
  // Only codes 0 to 6 of a compressed read are expanded. A raw block and a
  // reserved code pass through like any other beat.
  wire [ID_W-1:0] dec_id_s0 = axr_beat_id[ID_W-1:0];
  wire dec_coded_s0 = axr_beat_comp && !axr_beat_code[3] && (axr_beat_code[2:0] != 3'd7);
  wire dec_first_s0 = axr_beat_index == {AJG_LEN_W{1'b0}};
  wire dec_last_s0 = axr_beat_index == axr_beat_code[AJG_LEN_W-1:0];
  wire dec_reserved_end_s0 = axr_beat_comp && axr_beat_code[3] && (axr_beat_index == 3'd7);
  wire [DESC_W-1:0] dec_head_desc_s0 = {
    axr_beat_bank, axr_beat_plane, axr_beat_x, axr_beat_y, axr_beat_group, axr_beat_layer
  };

  // PER-ID BLOCK STATE
  reg [IDS-1:0] dec_open_q;  // a block is partly received
  reg [KEEP_W-1:0] dec_next_k_q[0:IDS-1];  // first output beat still owed
  reg [IDS-1:0] dec_bad_q;  // block is not well formed
  reg [DESC_W-1:0] dec_desc_q[0:IDS-1];
  reg [HDR_W-1:0] dec_hdr_q[0:IDS-1];
  reg [AJG_BEAT_W-1:0] dec_prev_q[0:IDS-1];

  // BLOCK HEADER OF A FIRST BEAT
  wire dec_fmt10_s0 = (axr_beat_layer ? cfg_ovl_fmt : cfg_fmt) == AJG_FMT_ARGB2101010;
  wire [3:0] dec_width_s0[0:3];
  assign dec_width_s0[0] = axr_beat_data[35:32];
  assign dec_width_s0[1] = axr_beat_data[39:36];
  assign dec_width_s0[2] = axr_beat_data[43:40];
  assign dec_width_s0[3] = axr_beat_data[47:44];
  wire [5:0] dec_sum_raw_s0 = {2'd0, dec_width_s0[0]} + {2'd0, dec_width_s0[1]} +
      {2'd0, dec_width_s0[2]} + {2'd0, dec_width_s0[3]};
  wire dec_wide_s0 = dec_fmt10_s0 ?
      (dec_width_s0[0] > 4'd10) || (dec_width_s0[1] > 4'd10) || (dec_width_s0[2] > 4'd10) ||
      (dec_width_s0[3] > 4'd2) :
      (dec_width_s0[0] > 4'd8) || (dec_width_s0[1] > 4'd8) || (dec_width_s0[2] > 4'd8) ||
      (dec_width_s0[3] > 4'd8);

  // 48 + 64 S <= 256 (code + 1) reduces to S <= 4 code + 3.
  wire dec_long_s0 = dec_sum_raw_s0 > {1'b0, axr_beat_code[AJG_LEN_W-1:0], 2'b11};
  wire dec_bad_new_s0 = dec_wide_s0 || dec_long_s0;

  // A block that is not well formed is expanded with every width at zero,
  // so all 8 beats leave after its first beat and hold the bases.
  wire [15:0] dec_widths_new_s0 = dec_bad_new_s0 ? 16'd0 : axr_beat_data[47:32];
  wire [4:0] dec_sum_new_s0 = dec_bad_new_s0 ? 5'd0 : dec_sum_raw_s0[4:0];
  wire [HDR_W-1:0] dec_hdr_new_s0 = {
    axr_beat_data[AJG_WORD_W-1:0], dec_widths_new_s0, dec_sum_new_s0, dec_fmt10_s0
  };

  wire [HDR_W-1:0] dec_hdr_s0 = dec_first_s0 ? dec_hdr_new_s0 : dec_hdr_q[dec_id_s0];
  wire [DESC_W-1:0] dec_desc_s0 = dec_first_s0 ? dec_head_desc_s0 : dec_desc_q[dec_id_s0];
  wire dec_bad_s0 = dec_first_s0 ? dec_bad_new_s0 : dec_bad_q[dec_id_s0];

  // OUTPUT BEATS RELEASED BY THE HEAD BEAT
  // Output beat k ends at stream bit 48 + 8 (k + 1) S - 1, so it is complete
  // in beat i when (k + 1) S <= 32 (i + 1) - 6, that is when S is at most a
  // constant of i and k. A first beat compares the sum of its own widths, so
  // the well-formed test stays off this path, and a block that is not well
  // formed, like the last beat, releases every beat still owed.
  wire [5:0] dec_sum_cmp_s0 = dec_first_s0 ? dec_sum_raw_s0 : {1'b0, dec_hdr_q[dec_id_s0][5:1]};
  wire dec_all_s0 = dec_last_s0 || (dec_first_s0 && dec_bad_new_s0);
  wire [7:0] dec_done_s0;

  genvar gk;
  genvar gi;
  generate
    for (gk = 0; gk < AJG_BLOCK_BEATS; gk = gk + 1) begin : g_done
      wire [8*AJG_BLOCK_BEATS-1:0] limits;
      for (gi = 0; gi < AJG_BLOCK_BEATS; gi = gi + 1) begin : g_limit
        localparam integer LIMIT = (32 * (gi + 1) - 6) / (gk + 1);
        assign limits[8*gi+:8] = LIMIT[7:0];
      end
      assign dec_done_s0[gk] = {2'd0, dec_sum_cmp_s0} <= limits[8*axr_beat_index+:8];
    end
  endgenerate

  // Beat k + 1 is never complete before beat k, so the count is the
  // position of the highest complete beat.
  reg [KEEP_W-1:0] dec_count_s0;
  integer m;

  always @(*) begin
    dec_count_s0 = {KEEP_W{1'b0}};
    for (m = 0; m < AJG_BLOCK_BEATS; m = m + 1) begin
      if (dec_done_s0[m]) dec_count_s0 = m[KEEP_W-1:0] + 1'b1;
    end
  end

  wire [KEEP_W-1:0] dec_end_s0 = dec_all_s0 ? AJG_BLOCK_BEATS[KEEP_W-1:0] : dec_count_s0;
  wire [KEEP_W-1:0] dec_start_s0 = dec_first_s0 ? {KEEP_W{1'b0}} : dec_next_k_q[dec_id_s0];

  // WORK STAGE
  reg [KEEP_W-1:0] dec_k_w;  // next output beat to issue
  reg [KEEP_W-1:0] dec_end_w;  // issue up to, not including, this beat
  reg dec_odd_w;  // input beat index is odd
  reg [AJG_BEAT_W-1:0] dec_data_w;
  reg [AJG_BEAT_W-1:0] dec_prev_w;
  reg [HDR_W-1:0] dec_hdr_w;
  reg [DESC_W-1:0] dec_desc_w;
  reg [1:0] dec_resp_w;

  reg [2:0] dec_credit_q;  // free FIFO entries not yet promised to an issued beat
  wire dec_left_w = dec_k_w != dec_end_w;
  wire dec_issue_w = dec_left_w && (dec_credit_q != 3'd0);
  wire dec_free_w = !dec_left_w || (dec_issue_w && (dec_k_w + 4'd1 == dec_end_w));

  // OUTPUT SELECT
  // The FIFO of decoded beats goes first. A pass-through beat that tbw has
  // not yet taken stays selected, so the beat on the port never changes
  // under a low ready.
  // The empty flag is registered, because the select drives every bit of
  // the beat and tbw's position adds follow it in the same cycle.
  reg [FIFO_PTR_W:0] dec_fifo_count_q;
  reg dec_fifo_empty_q;
  reg dec_hold_pass_q;
  wire dec_sel_pass = dec_hold_pass_q || dec_fifo_empty_q;
  // No beat is taken or shown in reset or in the first cycle after it, as in
  // tbw.
  reg dec_run_q;
  wire dec_pass_valid = dec_run_q && axr_beat_valid && !dec_coded_s0;
  wire dec_fifo_pop = !dec_sel_pass && tbw_beat_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_run_q <= 1'b0;
    end else begin
      dec_run_q <= 1'b1;
    end
  end

  assign dec_beat_ready = dec_run_q && (dec_coded_s0 ? dec_free_w : dec_sel_pass && tbw_beat_ready);

  wire dec_take = axr_beat_valid && dec_beat_ready;
  wire dec_take_coded = dec_take && dec_coded_s0;

  // BLOCK STATE UPDATE
  integer n;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_open_q <= {IDS{1'b0}};
      dec_bad_q  <= {IDS{1'b0}};
      for (n = 0; n < IDS; n = n + 1) begin
        dec_next_k_q[n] <= {KEEP_W{1'b0}};
      end
    end else if (dec_take_coded) begin
      dec_open_q[dec_id_s0]   <= !dec_last_s0;
      dec_bad_q[dec_id_s0]    <= dec_bad_s0;
      dec_next_k_q[dec_id_s0] <= dec_end_s0;
    end
  end

  always @(posedge clk) begin
    if (dec_take_coded) begin
      dec_prev_q[dec_id_s0] <= axr_beat_data;
      if (dec_first_s0) begin
        dec_desc_q[dec_id_s0] <= dec_head_desc_s0;
        dec_hdr_q[dec_id_s0]  <= dec_hdr_new_s0;
      end
    end
  end

  // WORK STAGE LOAD AND ISSUE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_k_w   <= {KEEP_W{1'b0}};
      dec_end_w <= {KEEP_W{1'b0}};
    end else if (dec_take_coded) begin
      dec_k_w   <= dec_start_s0;
      dec_end_w <= dec_end_s0;
    end else if (dec_issue_w) begin
      dec_k_w <= dec_k_w + 4'd1;
    end
  end

  always @(posedge clk) begin
    if (dec_take_coded) begin
      dec_odd_w  <= axr_beat_index[0];
      dec_data_w <= axr_beat_data;
      dec_prev_w <= dec_prev_q[dec_id_s0];
      dec_hdr_w  <= dec_hdr_s0;
      dec_desc_w <= dec_desc_s0;
      dec_resp_w <= axr_beat_resp;
    end
  end

  // Beat k starts at stream bit 48 + 8 k S, and the window begins with the
  // previous input beat at stream bit 256 (i - 1). Only the low 9 bits
  // matter, because a released beat lies inside the window.
  wire [4:0] dec_sum_w = dec_hdr_w[5:1];
  wire [8:0] dec_skip_w = {dec_k_w[2:0], 3'd0} * {4'd0, dec_sum_w};
  wire [8:0] dec_offset_w = WINDOW_FIRST + dec_skip_w - {dec_odd_w, 8'd0};

  // EXPAND PIPELINE
  wire dec_valid_d1;
  wire [AJG_BEAT_W-1:0] dec_data_d2;
  wire [AJG_LEN_W-1:0] dec_index_d1;
  wire [DESC_W-1:0] dec_desc_d1;
  wire [1:0] dec_resp_d1;

  ajg_dec_unpack u_unpack (
      .clk         (clk),
      .rst_n       (rst_n),
      .dec_issue_w (dec_issue_w),
      .dec_window_w({dec_data_w, dec_prev_w}),
      .dec_offset_w(dec_offset_w),
      .dec_base_w  (dec_hdr_w[HDR_W-1:HDR_W-AJG_WORD_W]),
      .dec_widths_w(dec_hdr_w[21:6]),
      .dec_sum_w   (dec_sum_w),
      .dec_fmt10_w (dec_hdr_w[0]),
      .dec_index_w (dec_k_w[AJG_LEN_W-1:0]),
      .dec_desc_w  (dec_desc_w),
      .dec_resp_w  (dec_resp_w),
      .dec_valid_d1(dec_valid_d1),
      .dec_data_d2 (dec_data_d2),
      .dec_index_d1(dec_index_d1),
      .dec_desc_d1 (dec_desc_d1),
      .dec_resp_d1 (dec_resp_d1)
  );

  // OUTPUT FIFO
  // An issue takes a credit and a pop returns one, so the pipeline never
  // stalls and the FIFO cannot overflow.
  reg [FIFO_ENTRY_W-1:0] dec_fifo_mem[0:FIFO_DEPTH-1];
  reg [FIFO_PTR_W-1:0] dec_fifo_wr_q;
  reg [FIFO_PTR_W-1:0] dec_fifo_rd_q;
  reg [FIFO_ENTRY_W-1:0] dec_fifo_head_q;  // copy of the entry at the read pointer

  wire [FIFO_ENTRY_W-1:0] dec_fifo_in = {dec_resp_d1, dec_index_d1, dec_desc_d1, dec_data_d2};
  wire dec_fifo_to_head = dec_valid_d1 &&
      (dec_fifo_empty_q || (dec_fifo_pop && dec_fifo_count_q == {{FIFO_PTR_W{1'b0}}, 1'b1}));

  always @(posedge clk) begin
    if (dec_valid_d1) begin
      dec_fifo_mem[dec_fifo_wr_q] <= dec_fifo_in;
    end
  end

  // The head is kept in a register of its own, so the beat on the port
  // comes from no pointer-selected entry in the cycle that tbw's position
  // adds follow. A new entry goes straight to the head when the FIFO is
  // left empty by this cycle's pop.
  always @(posedge clk) begin
    if (dec_fifo_to_head) begin
      dec_fifo_head_q <= dec_fifo_in;
    end else if (dec_fifo_pop) begin
      dec_fifo_head_q <= dec_fifo_mem[dec_fifo_rd_q+1'b1];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_fifo_wr_q    <= {FIFO_PTR_W{1'b0}};
      dec_fifo_rd_q    <= {FIFO_PTR_W{1'b0}};
      dec_fifo_count_q <= {(FIFO_PTR_W + 1) {1'b0}};
      dec_fifo_empty_q <= 1'b1;
      dec_credit_q     <= FIFO_DEPTH[2:0];
      dec_hold_pass_q  <= 1'b0;
    end else begin
      if (dec_valid_d1) begin
        dec_fifo_wr_q <= dec_fifo_wr_q + 1'b1;
      end

      if (dec_fifo_pop) begin
        dec_fifo_rd_q <= dec_fifo_rd_q + 1'b1;
      end

      if (dec_valid_d1 && !dec_fifo_pop) begin
        dec_fifo_count_q <= dec_fifo_count_q + 1'b1;
        dec_fifo_empty_q <= 1'b0;
      end else if (dec_fifo_pop && !dec_valid_d1) begin
        dec_fifo_count_q <= dec_fifo_count_q - 1'b1;
        dec_fifo_empty_q <= (dec_fifo_count_q == {{FIFO_PTR_W{1'b0}}, 1'b1});
      end

      if (dec_issue_w && !dec_fifo_pop) begin
        dec_credit_q <= dec_credit_q - 1'b1;
      end else if (dec_fifo_pop && !dec_issue_w) begin
        dec_credit_q <= dec_credit_q + 1'b1;
      end

      dec_hold_pass_q <= dec_sel_pass && dec_pass_valid && !tbw_beat_ready;
    end
  end

  wire [FIFO_ENTRY_W-1:0] dec_fifo_head = dec_fifo_head_q;
  wire [DESC_W-1:0] dec_out_desc = dec_sel_pass ? dec_head_desc_s0 :
      dec_fifo_head[AJG_BEAT_W+:DESC_W];

  assign dec_beat_valid = dec_sel_pass ? dec_pass_valid : 1'b1;
  assign dec_beat_data = dec_sel_pass ? axr_beat_data : dec_fifo_head[AJG_BEAT_W-1:0];
  assign dec_beat_index = dec_sel_pass ? axr_beat_index :
      dec_fifo_head[AJG_BEAT_W+DESC_W+:AJG_LEN_W];
  assign dec_beat_resp = dec_sel_pass ? axr_beat_resp : dec_fifo_head[FIFO_ENTRY_W-1-:2];
  assign {dec_beat_bank, dec_beat_plane, dec_beat_x, dec_beat_y, dec_beat_group, dec_beat_layer} =
      dec_out_desc;

  // DECODE ERRORS
  // Reported from the block's last beat, which carries its band, burst
  // address, layer and old bit.
  reg dec_err_valid_q;
  reg [1:0] dec_err_cause_q;
  reg [AJG_BAND_W-1:0] dec_err_band_q;
  reg [AJG_ADDR_W-1:0] dec_err_addr_q;
  reg dec_err_layer_q;
  reg dec_err_old_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_err_valid_q <= 1'b0;
    end else begin
      dec_err_valid_q <= dec_take && ((dec_coded_s0 && dec_last_s0 && dec_bad_s0) ||
          dec_reserved_end_s0);
    end
  end

  always @(posedge clk) begin
    if (dec_take) begin
      dec_err_cause_q <= dec_coded_s0 ? AJG_CAUSE_FIT : AJG_CAUSE_RESERVED;
      dec_err_band_q  <= axr_beat_band;
      dec_err_addr_q  <= axr_beat_addr;
      dec_err_layer_q <= axr_beat_layer;
      dec_err_old_q   <= axr_beat_old;
    end
  end

  assign dec_err_valid = dec_err_valid_q;
  assign dec_err_cause = dec_err_cause_q;
  assign dec_err_band = dec_err_band_q;
  assign dec_err_addr = dec_err_addr_q;
  assign dec_err_layer = dec_err_layer_q;
  assign dec_err_old = dec_err_old_q;

  // IDLE
  assign dec_idle = !(|dec_open_q) && !dec_left_w && !dec_valid_d1 &&
      dec_fifo_empty_q && !dec_err_valid_q;

endmodule
