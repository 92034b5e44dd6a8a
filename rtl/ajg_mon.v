// Deadline, slack, QoS and failure monitor
module ajg_mon (
    clk,
    rst_n,
    cfg_enable,
    cfg_v_active_start,
    cfg_win_y,
    cfg_band_skip,
    cfg_band_last,
    cfg_qos_level0,
    cfg_qos_level1,
    cfg_qos_level2,
    cfg_qos_wm1,
    cfg_qos_wm2,
    tgen_frame_start,
    tgen_frame_end,
    tgen_line,
    tgen_latch,
    tgen_prefetch,
    tgen_band_due,
    tgen_band_due_band,
    tgen_band_due_line,
    tgen_de,
    tgen_de_win,
    tgen_de_band_first,
    tgen_de_band,
    tbuf_band_done,
    tbuf_band_done_band,
    trd_pix_valid,
    trd_pix_empty,
    trd_ovl_pix_valid,
    trd_ovl_pix_empty,
    axr_err_valid,
    axr_err_band,
    axr_err_old,
    dec_err_valid,
    dec_err_band,
    dec_err_old,
    mon_qos,
    mon_abort,
    mon_abort_band,
    mon_flush,
    mon_fill,
    mon_frame_done,
    mon_frame_failed,
    mon_underflow,
    mon_min_slack,
    mon_first_slack
);

  `include "ajg_defs.vh"

  input clk;
  input rst_n;
  input cfg_enable;
  input [AJG_COORD_W-1:0] cfg_v_active_start;
  input [AJG_COORD_W-1:0] cfg_win_y;
  input [3:0] cfg_band_skip;
  input [AJG_BAND_W-1:0] cfg_band_last;
  input [AJG_QOS_W-1:0] cfg_qos_level0;
  input [AJG_QOS_W-1:0] cfg_qos_level1;
  input [AJG_QOS_W-1:0] cfg_qos_level2;
  input [AJG_WM_W-1:0] cfg_qos_wm1;
  input [AJG_WM_W-1:0] cfg_qos_wm2;
  input tgen_frame_start;
  input tgen_frame_end;
  input [AJG_COORD_W-1:0] tgen_line;
  input tgen_latch;
  input tgen_prefetch;
  input tgen_band_due;
  input [AJG_BAND_W-1:0] tgen_band_due_band;
  // The slack target is rebuilt from the band index before the deadline;
  // the checker compares the two.
  /* verilator lint_off UNUSEDSIGNAL */
  input [AJG_COORD_W-1:0] tgen_band_due_line;
  /* verilator lint_on UNUSEDSIGNAL */
  input tgen_de;
  input tgen_de_win;
  // Only the checker reads this, to check deadlines at the display.
  /* verilator lint_off UNUSEDSIGNAL */
  input tgen_de_band_first;
  /* verilator lint_on UNUSEDSIGNAL */
  input [AJG_BAND_W-1:0] tgen_de_band;
  input tbuf_band_done;
  input [AJG_BAND_W-1:0] tbuf_band_done_band;
  input trd_pix_valid;
  input trd_pix_empty;
  input trd_ovl_pix_valid;
  input trd_ovl_pix_empty;
  input axr_err_valid;
  input [AJG_BAND_W-1:0] axr_err_band;
  input axr_err_old;
  input dec_err_valid;
  input [AJG_BAND_W-1:0] dec_err_band;
  input dec_err_old;
  output [AJG_QOS_W-1:0] mon_qos;
  output mon_abort;
  output [AJG_BAND_W-1:0] mon_abort_band;  // first failing band, 0 for all bands
  output mon_flush;
  output mon_fill;
  output mon_frame_done;
  output mon_frame_failed;
  output mon_underflow;
  output [AJG_SLACK_W-1:0] mon_min_slack;
  output [AJG_SLACK_W-1:0] mon_first_slack;

  // WIDTHS AND CONSTANTS
  localparam MON_NEXT_W = AJG_BAND_W + 1;  // bands done, up to one past the last
  localparam MON_LINE_W = AJG_COORD_W + 1;
  localparam MON_FS_W = AJG_L + AJG_TRD_LAT;
  localparam MON_DE_START_BIT = AJG_L - 2;  // clears take effect with the first DE of the frame
  localparam MON_POP_START_BIT = AJG_L + AJG_TRD_LAT - 2;
  localparam [AJG_SLACK_W-1:0] MON_SLACK_NONE = {1'b0, {(AJG_SLACK_W - 1) {1'b1}}};
  localparam [AJG_SLACK_W-1:0] MON_SLACK_MISS = {AJG_SLACK_W{1'b1}};

  // FRAME STATE
  reg mon_dis_q;  // enable seen low
  reg mon_dis_frame_q;  // enable seen low in this frame
  reg mon_fail_q;
  reg mon_pref_q;
  reg [1:0] mon_latch_q;  // latch seen, until the new window start is registered
  reg mon_overdue_q;
  reg [MON_NEXT_W-1:0] mon_next_band_q;
  reg mon_ahead_q;  // the band after the next one is already done
  reg mon_underflow_q;
  reg [MON_FS_W-1:0] mon_fs_pipe_q;
  reg mon_pop_cur_q;  // empty pops now belong to this frame
  reg [AJG_BAND_W-1:0] mon_abort_band_q;  // smallest failed band, 0 for all bands

  // FILL STATE
  reg mon_arm_q;
  reg [AJG_BAND_W-1:0] mon_arm_band_q;
  reg mon_fill_q;
  reg mon_dis_fill_q;
  reg [AJG_TRD_LAT-2:0] mon_flush_pipe_q;  // fill level on its way to the pop stage
  reg mon_flush_q;

  // SLACK PIPELINE
  reg [MON_LINE_W-1:0] mon_base_q;  // frame line of window line 0
  reg mon_sl1_valid_q;
  reg mon_sl1_first_q;
  reg [AJG_BAND_W-1:0] mon_sl1_band_q;
  reg [AJG_COORD_W-1:0] mon_sl1_line_q;
  reg mon_sl2_valid_q;
  reg mon_sl2_first_q;
  reg [MON_LINE_W-1:0] mon_sl2_offset_q;
  reg [AJG_COORD_W-1:0] mon_sl2_line_q;
  reg mon_sl3_valid_q;
  reg mon_sl3_first_q;
  reg [MON_LINE_W-1:0] mon_sl3_target_q;
  reg [AJG_COORD_W-1:0] mon_sl3_line_q;
  reg mon_sl4_valid_q;
  reg mon_sl4_first_q;
  reg [AJG_SLACK_W-1:0] mon_sl4_slack_q;
  reg mon_miss_q;
  reg mon_miss_first_q;
  reg [AJG_SLACK_W-1:0] mon_min_q;
  reg [AJG_SLACK_W-1:0] mon_first_q;

  // FRAME RESULTS
  reg mon_frame_done_q;
  reg mon_frame_failed_q;
  reg [AJG_SLACK_W-1:0] mon_min_slack_q;
  reg [AJG_SLACK_W-1:0] mon_first_slack_q;

  // QOS PIPELINE
  reg mon_q1_filling_q;
  reg [MON_LINE_W-1:0] mon_q1_offset_q;
  reg mon_q2_filling_q;
  reg [MON_LINE_W-1:0] mon_q2_target_q;
  reg mon_q3_filling_q;
  reg [AJG_SLACK_W-1:0] mon_q3_left_q;
  reg [AJG_QOS_W-1:0] mon_qos_q;

  // FAILURE EVENTS
  wire [MON_NEXT_W-1:0] mon_due_band = {1'b0, tgen_band_due_band};
  // Two bands fill at once, so the second can complete before the first.
  wire [MON_NEXT_W-1:0] mon_after_next = mon_next_band_q + {{(MON_NEXT_W - 1) {1'b0}}, 1'b1};
  wire mon_done_next = tbuf_band_done && ({1'b0, tbuf_band_done_band} == mon_next_band_q);
  wire mon_done_after = tbuf_band_done && ({1'b0, tbuf_band_done_band} == mon_after_next);
  wire mon_due_done = (mon_next_band_q > mon_due_band)
      || (mon_ahead_q && (mon_after_next == mon_due_band))
      || (tbuf_band_done && (tbuf_band_done_band == tgen_band_due_band));
  // A copy applied at the latch can put the window start at or before the
  // latch line. Band 0 is then lost, which counts as its missed deadline.
  wire mon_miss = (tgen_band_due && !mon_due_done) || mon_overdue_q;
  wire [AJG_BAND_W-1:0] mon_miss_band = mon_overdue_q ? {AJG_BAND_W{1'b0}} : tgen_band_due_band;
  // Both readers pop in the same cycle, and an empty pop of either fails the pair.
  wire mon_pop_empty = (trd_pix_valid && trd_pix_empty) || (trd_ovl_pix_valid && trd_ovl_pix_empty);
  wire mon_pop_fail = mon_pop_empty && mon_pop_cur_q && !tgen_frame_start;
  wire mon_axr_err = axr_err_valid && !axr_err_old && (mon_pref_q || tgen_prefetch);
  wire mon_dec_err = dec_err_valid && !dec_err_old && (mon_pref_q || tgen_prefetch);
  wire mon_err = mon_axr_err || mon_dec_err;
  wire mon_fail_event = mon_miss || mon_pop_fail || mon_err || mon_dis_q;
  wire mon_first_fail = mon_fail_event && !mon_fail_q;
  wire mon_first_underflow = mon_first_fail && (mon_miss || mon_pop_fail);
  wire mon_de_start = mon_fs_pipe_q[MON_DE_START_BIT];
  wire mon_pop_start = mon_fs_pipe_q[MON_POP_START_BIT];

  // FAILING BAND
  // Header reads run a band ahead in TILE32C, so a band below the first failing one can still
  // fail later. The fill and the stop of new reads follow the smallest band failed so far. A
  // disable or an empty pop stops every band.
  wire mon_err_dec_lower = mon_dec_err && (!mon_axr_err || (dec_err_band < axr_err_band));
  wire [AJG_BAND_W-1:0] mon_err_band = mon_err_dec_lower ? dec_err_band : axr_err_band;
  wire mon_band_err_lower = mon_err && (!mon_miss || (mon_err_band < mon_miss_band));
  wire [AJG_BAND_W-1:0] mon_event_band = mon_band_err_lower ? mon_err_band : mon_miss_band;
  wire mon_all_bands = mon_pop_fail || mon_dis_q;
  wire mon_band_event = mon_miss || mon_err;
  wire mon_abort_lower = mon_fail_q && mon_band_event && (mon_event_band < mon_abort_band_q);
  wire mon_arm_lower = mon_arm_q && mon_band_event && (mon_event_band < mon_arm_band_q);

  // SLACK MINIMUM
  wire [AJG_SLACK_W-1:0] mon_min_done = (mon_sl4_valid_q && ($signed(
      mon_sl4_slack_q
  ) < $signed(
      mon_min_q
  ))) ? mon_sl4_slack_q : mon_min_q;
  wire [AJG_SLACK_W-1:0] mon_min_next = (mon_miss_q && !mon_min_done[AJG_SLACK_W-1])
      ? MON_SLACK_MISS : mon_min_done;

  // FILL
  wire mon_arm_hit = mon_arm_q && tgen_de_win && (tgen_de_band >= mon_arm_band_q);
  wire mon_fill_now = mon_fill_q || mon_dis_fill_q || mon_dis_q || mon_arm_hit;

  // DISPLAY SIDE
  // Fill state follows the DE timeline, so it is cleared AJG_L cycles after
  // the frame start, when the previous frame's last DE has passed.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mon_dis_q <= 1'b0;
      mon_fs_pipe_q <= {MON_FS_W{1'b0}};
      mon_pop_cur_q <= 1'b0;
      mon_fill_q <= 1'b0;
      mon_dis_fill_q <= 1'b0;
    end else begin
      mon_dis_q <= !cfg_enable;
      mon_fs_pipe_q <= {mon_fs_pipe_q[MON_FS_W-2:0], tgen_frame_start};
      if (tgen_frame_start) begin
        mon_pop_cur_q <= 1'b0;
      end else if (mon_pop_start) begin
        mon_pop_cur_q <= 1'b1;
      end

      if (mon_de_start) begin
        mon_fill_q <= 1'b0;
        mon_dis_fill_q <= mon_dis_frame_q || mon_dis_q;
      end else begin
        mon_fill_q <= mon_fill_q || mon_pop_empty || (mon_arm_hit && tgen_de);
        mon_dis_fill_q <= mon_dis_fill_q || mon_dis_q;
      end
    end
  end

  // BUFFER FLUSH
  // The flush reaches the reader once the first filled slot has been popped,
  // so no pair ahead of the fill is lost. The pulse at the pop-stage frame
  // start clears any bank still left from the previous frame.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mon_flush_pipe_q <= {(AJG_TRD_LAT - 1) {1'b0}};
      mon_flush_q <= 1'b0;
    end else begin
      mon_flush_pipe_q <= {mon_flush_pipe_q[AJG_TRD_LAT-3:0], mon_fill_q || mon_dis_fill_q};
      mon_flush_q <= mon_flush_pipe_q[AJG_TRD_LAT-2] || mon_pop_start;
    end
  end

  // FRAME FAILURE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mon_dis_frame_q <= 1'b0;
      mon_fail_q <= 1'b0;
      mon_pref_q <= 1'b0;
      mon_latch_q <= 2'b00;
      mon_overdue_q <= 1'b0;
      mon_next_band_q <= {MON_NEXT_W{1'b0}};
      mon_ahead_q <= 1'b0;
      mon_underflow_q <= 1'b0;
      mon_arm_q <= 1'b0;
      mon_arm_band_q <= {AJG_BAND_W{1'b0}};
      mon_abort_band_q <= {AJG_BAND_W{1'b0}};
    end else begin
      mon_underflow_q <= mon_first_underflow;
      mon_latch_q <= {mon_latch_q[0], tgen_latch};
      mon_overdue_q <= mon_latch_q[1] && ({1'b0, tgen_line} >= mon_base_q);
      if (tgen_frame_start) begin
        mon_abort_band_q <= {AJG_BAND_W{1'b0}};
      end else if (mon_all_bands) begin
        mon_abort_band_q <= {AJG_BAND_W{1'b0}};
      end else if (mon_first_fail || mon_abort_lower) begin
        mon_abort_band_q <= mon_event_band;
      end

      if (tgen_frame_start) begin
        mon_dis_frame_q <= mon_dis_q;
        mon_fail_q <= mon_dis_q;
        mon_pref_q <= 1'b0;
        mon_next_band_q <= {MON_NEXT_W{1'b0}};
        mon_ahead_q <= 1'b0;
      end else begin
        mon_dis_frame_q <= mon_dis_frame_q || mon_dis_q;
        mon_fail_q <= mon_fail_q || mon_fail_event;
        mon_pref_q <= mon_pref_q || tgen_prefetch;
        if (mon_done_next) begin
          mon_next_band_q <= mon_ahead_q ? mon_after_next + {{(MON_NEXT_W - 1) {1'b0}}, 1'b1} :
              mon_after_next;
          mon_ahead_q <= 1'b0;
        end else if (mon_done_after) begin
          mon_ahead_q <= 1'b1;
        end
      end

      // Deadline and error failures arm the fill directly: the failing band
      // is never on display yet, so no DE of it can be missed.
      if (mon_de_start) begin
        mon_arm_q <= 1'b0;
      end else if (mon_first_fail && (mon_miss || mon_err)) begin
        mon_arm_q <= 1'b1;
        mon_arm_band_q <= mon_event_band;
      end else if (mon_arm_lower) begin
        mon_arm_band_q <= mon_event_band;
      end
    end
  end

  // SLACK
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mon_base_q <= {MON_LINE_W{1'b0}};
      mon_sl1_valid_q <= 1'b0;
      mon_sl1_first_q <= 1'b0;
      mon_sl1_band_q <= {AJG_BAND_W{1'b0}};
      mon_sl1_line_q <= {AJG_COORD_W{1'b0}};
      mon_sl2_valid_q <= 1'b0;
      mon_sl2_first_q <= 1'b0;
      mon_sl2_offset_q <= {MON_LINE_W{1'b0}};
      mon_sl2_line_q <= {AJG_COORD_W{1'b0}};
      mon_sl3_valid_q <= 1'b0;
      mon_sl3_first_q <= 1'b0;
      mon_sl3_target_q <= {MON_LINE_W{1'b0}};
      mon_sl3_line_q <= {AJG_COORD_W{1'b0}};
      mon_sl4_valid_q <= 1'b0;
      mon_sl4_first_q <= 1'b0;
      mon_sl4_slack_q <= {AJG_SLACK_W{1'b0}};
      mon_miss_q <= 1'b0;
      mon_miss_first_q <= 1'b0;
      mon_min_q <= MON_SLACK_NONE;
      mon_first_q <= MON_SLACK_NONE;
    end else begin
      mon_base_q <= {1'b0, cfg_v_active_start} + {1'b0, cfg_win_y};

      mon_sl1_valid_q <= tbuf_band_done && !mon_fail_q;
      mon_sl1_first_q <= (tbuf_band_done_band == {AJG_BAND_W{1'b0}});
      mon_sl1_band_q <= tbuf_band_done_band;
      mon_sl1_line_q <= tgen_line;

      mon_sl2_valid_q <= mon_sl1_valid_q;
      mon_sl2_first_q <= mon_sl1_first_q;
      mon_sl2_offset_q <= mon_sl1_first_q ? {MON_LINE_W{1'b0}}
          : {2'b00, mon_sl1_band_q, 4'd0} - {{(MON_LINE_W - 4) {1'b0}}, cfg_band_skip};
      mon_sl2_line_q <= mon_sl1_line_q;

      mon_sl3_valid_q <= mon_sl2_valid_q;
      mon_sl3_first_q <= mon_sl2_first_q;
      mon_sl3_target_q <= mon_base_q + mon_sl2_offset_q;
      mon_sl3_line_q <= mon_sl2_line_q;

      mon_sl4_valid_q <= mon_sl3_valid_q;
      mon_sl4_first_q <= mon_sl3_first_q;
      mon_sl4_slack_q <= {{(AJG_SLACK_W - MON_LINE_W) {mon_sl3_target_q[MON_LINE_W-1]}}, mon_sl3_target_q}
          - {{(AJG_SLACK_W - AJG_COORD_W) {1'b0}}, mon_sl3_line_q};

      // A missed band counts -1 and joins at the last stage.
      mon_miss_q <= mon_first_fail && mon_miss;
      mon_miss_first_q <= (mon_miss_band == {AJG_BAND_W{1'b0}});

      if (tgen_frame_start) begin
        mon_min_q   <= MON_SLACK_NONE;
        mon_first_q <= MON_SLACK_NONE;
      end else begin
        mon_min_q <= mon_min_next;
        if (mon_sl4_valid_q && mon_sl4_first_q) begin
          mon_first_q <= mon_sl4_slack_q;
        end else if (mon_miss_q && mon_miss_first_q) begin
          mon_first_q <= MON_SLACK_MISS;
        end
      end
    end
  end

  // FRAME RESULTS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mon_frame_done_q <= 1'b0;
      mon_frame_failed_q <= 1'b0;
      mon_min_slack_q <= MON_SLACK_NONE;
      mon_first_slack_q <= MON_SLACK_NONE;
    end else begin
      mon_frame_done_q <= tgen_frame_end;
      if (tgen_frame_end) begin
        mon_frame_failed_q <= mon_fail_q || mon_fail_event;
        mon_min_slack_q <= mon_min_q;
        mon_first_slack_q <= mon_first_q;
      end
    end
  end

  // QUALITY OF SERVICE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mon_q1_filling_q <= 1'b0;
      mon_q1_offset_q <= {MON_LINE_W{1'b0}};
      mon_q2_filling_q <= 1'b0;
      mon_q2_target_q <= {MON_LINE_W{1'b0}};
      mon_q3_filling_q <= 1'b0;
      mon_q3_left_q <= {AJG_SLACK_W{1'b0}};
      mon_qos_q <= {AJG_QOS_W{1'b0}};
    end else begin
      mon_q1_filling_q <= mon_pref_q && !mon_fail_q && (mon_next_band_q <= {1'b0, cfg_band_last});
      mon_q1_offset_q <= (mon_next_band_q == {MON_NEXT_W{1'b0}}) ? {MON_LINE_W{1'b0}}
          : {1'b0, mon_next_band_q, 4'd0} - {{(MON_LINE_W - 4) {1'b0}}, cfg_band_skip};

      mon_q2_filling_q <= mon_q1_filling_q;
      mon_q2_target_q <= mon_base_q + mon_q1_offset_q;

      mon_q3_filling_q <= mon_q2_filling_q;
      mon_q3_left_q <= {{(AJG_SLACK_W - MON_LINE_W) {mon_q2_target_q[MON_LINE_W-1]}}, mon_q2_target_q}
          - {{(AJG_SLACK_W - AJG_COORD_W) {1'b0}}, tgen_line};

      if (!mon_q3_filling_q) begin
        mon_qos_q <= cfg_qos_level0;
      end else if ($signed(
              mon_q3_left_q
          ) < $signed(
              {{(AJG_SLACK_W - AJG_WM_W) {1'b0}}, cfg_qos_wm2}
          )) begin
        mon_qos_q <= cfg_qos_level2;
      end else if ($signed(
              mon_q3_left_q
          ) < $signed(
              {{(AJG_SLACK_W - AJG_WM_W) {1'b0}}, cfg_qos_wm1}
          )) begin
        mon_qos_q <= cfg_qos_level1;
      end else begin
        mon_qos_q <= cfg_qos_level0;
      end
    end
  end

  // OUTPUTS
  assign mon_abort_band = mon_abort_band_q;
  assign mon_qos = mon_qos_q;
  assign mon_abort = mon_fail_q;
  assign mon_flush = mon_flush_q;
  assign mon_fill = tgen_de && mon_fill_now;
  assign mon_frame_done = mon_frame_done_q;
  assign mon_frame_failed = mon_frame_failed_q;
  assign mon_underflow = mon_underflow_q;
  assign mon_min_slack = mon_min_slack_q;
  assign mon_first_slack = mon_first_slack_q;

endmodule
