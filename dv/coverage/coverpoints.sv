// Test plan cover points, bound into every ajg_top
module ajg_top_cover (
    input logic        clk,
    input logic        rst_n,
    input logic        apb_psel,
    input logic        apb_penable,
    input logic        apb_pwrite,
    input logic        apb_pready,
    input logic        apb_pslverr,
    input logic [11:0] apb_paddr,
    input logic [31:0] apb_pwdata,
    input logic [ 3:0] apb_pstrb,
    input logic        axi_arvalid,
    input logic        axi_arready,
    input logic [ 3:0] axi_arqos,
    input logic        axi_rvalid,
    input logic        axi_rready,
    input logic [ 1:0] axi_rresp,
    input logic        axi_rlast,
    input logic        cfg_enable,
    input logic [ 2:0] cfg_fmt,
    input logic        cfg_layout,
    input logic [ 1:0] cfg_rot,
    input logic        cfg_mirror,
    input logic [12:0] cfg_src_x,
    input logic [12:0] cfg_src_y,
    input logic [12:0] cfg_src_w,
    input logic [12:0] cfg_src_h,
    input logic [12:0] cfg_out_h,
    input logic [12:0] cfg_v_active_start,
    input logic [12:0] cfg_v_active,
    input logic [ 3:0] cfg_qos_level0,
    input logic [ 3:0] cfg_qos_level1,
    input logic [ 3:0] cfg_qos_level2,
    input logic        cfg_dg_en,
    input logic        cfg_rg_en,
    input logic        cfg_lut_en,
    input logic        cfg_color_set,
    input logic        tgen_running,
    input logic        tgen_latch,
    input logic        tgen_locked,
    input logic        tgen_lock_lost,
    input logic [12:0] tgen_line,
    input logic        tgen_band_due,
    input logic [ 7:0] tgen_band_due_band,
    input logic        tbuf_band_done,
    input logic [ 7:0] tbuf_band_done_band,
    input logic        mon_frame_done,
    input logic        mon_frame_failed,
    input logic        cfg_shift_en,
    input logic [12:0] cfg_shift_max,
    input logic [15:0] cfg_shift_dx,
    input logic [15:0] cfg_shift_dy,
    input logic        tgen_shift_latch,
    input logic        walk_slab_run,
    input logic        walk_slab_head,
    input logic        walk_slab_tail,
    input logic        walk_page_split,
    input logic [31:0] apb_prdata,
    input logic [12:0] cfg_out_w,
    input logic        cfg_ovl_en,
    input logic        cfg_ovl_premult,
    input logic [ 7:0] cfg_ovl_alpha,
    input logic [ 2:0] cfg_ovl_fmt,
    input logic        cfg_ovl_layout,
    input logic [12:0] cfg_ovl_x,
    input logic [12:0] cfg_ovl_y,
    input logic [12:0] cfg_ovl_w,
    input logic [12:0] cfg_ovl_h,
    input logic [14:0] cfg_ovl_dx,
    input logic [14:0] cfg_ovl_dy,
    input logic [ 1:0] tgen_de_ovl,
    input logic        cvt_pix_valid,
    input logic [ 9:0] cvt_ovl_alpha0,
    input logic [ 9:0] cvt_ovl_alpha1
);

  `include "ajg_defs.vh"
  `include "ajg_regmap.vh"

  // EVENTS
  logic apb_write;
  logic commit_write;
  logic clean_frame;
  logic in_active_lines;
  logic error_beat;

  assign apb_write = apb_psel && apb_penable && apb_pready && apb_pwrite;
  assign commit_write = apb_write && {apb_paddr[11:2], 2'b00} == AJG_REG_COMMIT && apb_pstrb[0] && apb_pwdata[0];
  assign clean_frame = mon_frame_done && !mon_frame_failed;
  assign in_active_lines = tgen_line >= cfg_v_active_start && tgen_line - cfg_v_active_start < cfg_v_active;
  assign error_beat = axi_rvalid && axi_rready && axi_rresp[1];

  // COLOR TABLE PORT
  logic [4:0] color_ctrl;  // the active COLOR_CTRL
  logic       color_data_done;
  int         color_wait;  // access cycles of the COLOR_DATA transfer so far with PREADY low

  assign color_ctrl = {cfg_color_set, 1'b0, cfg_lut_en, cfg_rg_en, cfg_dg_en};
  assign color_data_done = apb_psel && apb_penable && apb_pready && {apb_paddr[11:2], 2'b00} == AJG_REG_COLOR_DATA;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) color_wait <= 0;
    else if (apb_psel && apb_penable && {apb_paddr[11:2], 2'b00} == AJG_REG_COLOR_DATA)
      color_wait <= apb_pready ? 0 : color_wait + 1;
  end

  // PER-BAND SHIFT
  logic shift_write;
  logic shift_write_q;
  logic shift_latch_q;
  logic shift_over;  // a SHIFT component past SHIFT_MAX
  logic shift_odd;
  logic shift_two_plane;

  assign shift_write = apb_write && {apb_paddr[11:2], 2'b00} == AJG_REG_SHIFT;
  assign shift_over = $signed(cfg_shift_dx) > $signed({3'b000, cfg_shift_max}) ||
      $signed(cfg_shift_dx) < -$signed({3'b000, cfg_shift_max}) ||
      $signed(cfg_shift_dy) > $signed({3'b000, cfg_shift_max}) ||
      $signed(cfg_shift_dy) < -$signed({3'b000, cfg_shift_max});
  assign shift_odd = cfg_shift_dx[0] || cfg_shift_dy[0];
  assign shift_two_plane = cfg_fmt == AJG_FMT_NV12 || cfg_fmt == AJG_FMT_P010;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_write_q <= 1'b0;
      shift_latch_q <= 1'b0;
    end else begin
      shift_write_q <= shift_write;
      shift_latch_q <= tgen_shift_latch;
    end
  end

  // HISTORY
  logic       commit_write_q;
  logic       enable_q;
  logic       band_done_q;
  logic [7:0] band_done_band_q;
  logic       band_due_q;
  logic [7:0] band_due_band_q;
  logic       last_failed_q;  // the last frame to end failed
  logic       lock_lost_q;  // lock was lost since reset
  logic       locked_q;
  int         outstanding;  // bursts accepted on AR and not yet ended by RLAST

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_write_q <= 1'b0;
      enable_q <= 1'b0;
      band_done_q <= 1'b0;
      band_done_band_q <= '0;
      band_due_q <= 1'b0;
      band_due_band_q <= '0;
      last_failed_q <= 1'b0;
      lock_lost_q <= 1'b0;
      locked_q <= 1'b0;
      outstanding <= 0;
    end else begin
      commit_write_q <= commit_write;
      enable_q <= cfg_enable;
      band_done_q <= tbuf_band_done;
      band_done_band_q <= tbuf_band_done_band;
      band_due_q <= tgen_band_due;
      band_due_band_q <= tgen_band_due_band;
      if (mon_frame_done) last_failed_q <= mon_frame_failed;
      if (tgen_lock_lost) lock_lost_q <= 1'b1;
      locked_q <= tgen_locked;
      outstanding <= outstanding + int'(axi_arvalid && axi_arready) - int'(axi_rvalid && axi_rready && axi_rlast);
    end
  end

  // SECOND LAYER
  // The inside flags of a slot reach the converter's output with its pixels,
  // AJG_TRD_LAT + AJG_CVT_LAT cycles after the DE.
  localparam int OVL_DE_TO_CVT = AJG_TRD_LAT + AJG_CVT_LAT;

  logic [1:0] de_ovl_q[OVL_DE_TO_CVT];
  logic       ovl_frame;  // a clean frame with the overlay
  logic       ovl_aligned;
  logic       ovl_pixel0;
  logic       ovl_pixel1;
  logic       err_info_read;
  logic       frame_error_q;  // an error beat since the last frame end
  logic       frame_disabled_q;  // ENABLE fell since the last frame end
  logic       ovl_pixel_alpha_zero;
  logic       ovl_pixel_alpha_full;
  logic       ovl_pixel_alpha_partial;
  logic       ovl_plane_alpha_partial;
  logic       ovl_all_color_stages;

  assign ovl_frame = clean_frame && cfg_ovl_en;
  assign ovl_aligned = (cfg_rot[0] ? cfg_ovl_dx[3:0] : cfg_ovl_dy[3:0]) == 4'd0;
  assign ovl_pixel0 = cvt_pix_valid && de_ovl_q[OVL_DE_TO_CVT-1][0];
  assign ovl_pixel1 = cvt_pix_valid && de_ovl_q[OVL_DE_TO_CVT-1][1];
  assign ovl_pixel_alpha_zero = (ovl_pixel0 && cvt_ovl_alpha0 == 10'd0) || (ovl_pixel1 && cvt_ovl_alpha1 == 10'd0);
  assign ovl_pixel_alpha_full = (ovl_pixel0 && cvt_ovl_alpha0 == 10'd1023) ||
      (ovl_pixel1 && cvt_ovl_alpha1 == 10'd1023);
  assign ovl_pixel_alpha_partial = (ovl_pixel0 && cvt_ovl_alpha0 != 10'd0 && cvt_ovl_alpha0 != 10'd1023) ||
      (ovl_pixel1 && cvt_ovl_alpha1 != 10'd0 && cvt_ovl_alpha1 != 10'd1023);
  assign ovl_plane_alpha_partial = cfg_ovl_alpha != 8'd0 && cfg_ovl_alpha != 8'd255;
  assign ovl_all_color_stages = cfg_dg_en && cfg_rg_en && cfg_lut_en;
  assign err_info_read = apb_psel && apb_penable && apb_pready && !apb_pwrite &&
      {apb_paddr[11:2], 2'b00} == AJG_REG_ERR_INFO;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < OVL_DE_TO_CVT; i++) de_ovl_q[i] <= 2'b00;
      frame_error_q <= 1'b0;
      frame_disabled_q <= 1'b0;
    end else begin
      de_ovl_q[0] <= tgen_de_ovl;
      for (int i = 1; i < OVL_DE_TO_CVT; i++) de_ovl_q[i] <= de_ovl_q[i-1];
      if (mon_frame_done) begin
        frame_error_q <= 1'b0;
        frame_disabled_q <= 1'b0;
      end else begin
        if (error_beat) frame_error_q <= 1'b1;
        if (enable_q && !cfg_enable) frame_disabled_q <= 1'b1;
      end
    end
  end

  // BANDS OF THE RECTANGLE
  // Window line v is in band (v + band_skip) / 16.
  logic        band_rising;
  logic [12:0] band_first;  // band coordinate of window line 0
  logic [ 3:0] band_skip;
  int          first_band_lines;
  int          last_band;
  int          last_band_start;
  int          ovl_top_band;
  int          ovl_bottom_band;

  assign band_rising = cfg_rot == 2'd0 || (cfg_rot == 2'd1 && !cfg_mirror) || (cfg_rot == 2'd3 && cfg_mirror);
  assign band_first = cfg_rot[0] ? (band_rising ? cfg_src_x : cfg_src_x + cfg_src_w - 13'd1)
      : (band_rising ? cfg_src_y : cfg_src_y + cfg_src_h - 13'd1);
  assign band_skip = band_rising ? band_first[3:0] : 4'd15 - band_first[3:0];
  assign first_band_lines = 16 - int'(band_skip);
  assign last_band = (int'(cfg_out_h) - 1 + int'(band_skip)) / 16;
  assign last_band_start = 16 * last_band - int'(band_skip);
  assign ovl_top_band = (int'(cfg_ovl_y) + int'(band_skip)) / 16;
  assign ovl_bottom_band = (int'(cfg_ovl_y) + int'(cfg_ovl_h) - 1 + int'(band_skip)) / 16;

  // OVERLAY SETTING AT THE LATCH
  // The active copy changes in the cycle after the latch. A COMMIT in the
  // latch cycle is held for the next latch, so it is followed to there.
  logic [52:0] ovl_setting;
  logic [52:0] ovl_setting_q;
  logic        applied_before_q;  // this latch applied a COMMIT of the cycle before
  logic        applied_at_q;  // this latch applied a COMMIT of the previous latch cycle
  logic        commit_at_latch_held_q;

  assign ovl_setting = {cfg_ovl_en, cfg_ovl_x, cfg_ovl_y, cfg_ovl_w, cfg_ovl_h};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ovl_setting_q <= '0;
      applied_before_q <= 1'b0;
      applied_at_q <= 1'b0;
      commit_at_latch_held_q <= 1'b0;
    end else begin
      ovl_setting_q <= ovl_setting;
      applied_before_q <= tgen_running && tgen_latch && commit_write_q;
      applied_at_q <= tgen_running && tgen_latch && commit_at_latch_held_q && !commit_write_q;
      if (tgen_running && tgen_latch) commit_at_latch_held_q <= commit_write;
      else if (commit_write || !tgen_running) commit_at_latch_held_q <= 1'b0;
    end
  end

  // COMMIT AGAINST THE LATCH
  c_commit_before_latch :
  cover property (@(posedge clk) disable iff (!rst_n) tgen_running && tgen_latch && commit_write_q);

  c_commit_at_latch :
  cover property (@(posedge clk) disable iff (!rst_n) tgen_running && tgen_latch && commit_write);

  // AXI ERROR
  // The error beat's own burst is one of the outstanding reads.
  c_axi_error_outstanding :
  cover property (@(posedge clk) disable iff (!rst_n) error_beat && outstanding > 1);

  // BAND DEADLINE
  c_band_done_before_deadline :
  cover property (@(posedge clk) disable iff (!rst_n)
      tgen_band_due && band_done_q && band_done_band_q == tgen_band_due_band);

  c_band_done_at_deadline :
  cover property (@(posedge clk) disable iff (!rst_n)
      tgen_band_due && tbuf_band_done && tbuf_band_done_band == tgen_band_due_band);

  c_band_done_after_deadline :
  cover property (@(posedge clk) disable iff (!rst_n)
      band_due_q && tbuf_band_done && tbuf_band_done_band == band_due_band_q);

  // OUTPUT HEIGHT
  c_height_partial_band :
  cover property (@(posedge clk) disable iff (!rst_n) clean_frame && cfg_out_h[3:0] != 4'd0);

  // ORIENTATION
  c_rot0 :
  cover property (@(posedge clk) disable iff (!rst_n) clean_frame && cfg_rot == 2'd0 && !cfg_mirror);

  c_rot0_mirror :
  cover property (@(posedge clk) disable iff (!rst_n) clean_frame && cfg_rot == 2'd0 && cfg_mirror);

  c_rot90 :
  cover property (@(posedge clk) disable iff (!rst_n) clean_frame && cfg_rot == 2'd1 && !cfg_mirror);

  c_rot90_mirror :
  cover property (@(posedge clk) disable iff (!rst_n) clean_frame && cfg_rot == 2'd1 && cfg_mirror);

  c_rot180 :
  cover property (@(posedge clk) disable iff (!rst_n) clean_frame && cfg_rot == 2'd2 && !cfg_mirror);

  c_rot180_mirror :
  cover property (@(posedge clk) disable iff (!rst_n) clean_frame && cfg_rot == 2'd2 && cfg_mirror);

  c_rot270 :
  cover property (@(posedge clk) disable iff (!rst_n) clean_frame && cfg_rot == 2'd3 && !cfg_mirror);

  c_rot270_mirror :
  cover property (@(posedge clk) disable iff (!rst_n) clean_frame && cfg_rot == 2'd3 && cfg_mirror);

  c_rot270_mirror_nv12_odd_origin :
  cover property (@(posedge clk) disable iff (!rst_n)
      clean_frame && cfg_rot == 2'd3 && cfg_mirror && cfg_fmt == AJG_FMT_NV12 && (cfg_src_x[0] || cfg_src_y[0]));

  // LAYOUT
  c_layout_linear :
  cover property (@(posedge clk) disable iff (!rst_n) clean_frame && cfg_layout == AJG_LAYOUT_LINEAR);

  c_layout_tile32 :
  cover property (@(posedge clk) disable iff (!rst_n) clean_frame && cfg_layout == AJG_LAYOUT_TILE32);

  // PIXEL FORMAT
  c_fmt_rgb565 :
  cover property (@(posedge clk) disable iff (!rst_n) clean_frame && cfg_fmt == AJG_FMT_RGB565);

  c_fmt_argb8888 :
  cover property (@(posedge clk) disable iff (!rst_n) clean_frame && cfg_fmt == AJG_FMT_ARGB8888);

  c_fmt_argb2101010 :
  cover property (@(posedge clk) disable iff (!rst_n) clean_frame && cfg_fmt == AJG_FMT_ARGB2101010);

  c_fmt_nv12 :
  cover property (@(posedge clk) disable iff (!rst_n) clean_frame && cfg_fmt == AJG_FMT_NV12);

  c_fmt_p010 :
  cover property (@(posedge clk) disable iff (!rst_n) clean_frame && cfg_fmt == AJG_FMT_P010);

  // QOS
  // Counted only when the level's value differs from the other two, so the
  // AR value identifies the level.
  c_qos_level1 :
  cover property (@(posedge clk) disable iff (!rst_n)
      axi_arvalid && axi_arready && axi_arqos == cfg_qos_level1 && cfg_qos_level1 != cfg_qos_level0
      && cfg_qos_level1 != cfg_qos_level2);

  c_qos_level2 :
  cover property (@(posedge clk) disable iff (!rst_n)
      axi_arvalid && axi_arready && axi_arqos == cfg_qos_level2 && cfg_qos_level2 != cfg_qos_level0
      && cfg_qos_level2 != cfg_qos_level1);

  // FAILURE AND RECOVERY
  c_fail_then_clean :
  cover property (@(posedge clk) disable iff (!rst_n) clean_frame && last_failed_q);

  c_disable_midframe :
  cover property (@(posedge clk) disable iff (!rst_n) enable_q && !cfg_enable && tgen_running && in_active_lines);

  // COLOR STAGES AND SETS
  c_color_off_set_a :
  cover property (@(posedge clk) disable iff (!rst_n) clean_frame && color_ctrl == 5'h00);

  c_color_dg_set_a :
  cover property (@(posedge clk) disable iff (!rst_n) clean_frame && color_ctrl == 5'h01);

  c_color_rg_set_a :
  cover property (@(posedge clk) disable iff (!rst_n) clean_frame && color_ctrl == 5'h02);

  c_color_dg_rg_set_a :
  cover property (@(posedge clk) disable iff (!rst_n) clean_frame && color_ctrl == 5'h03);

  c_color_lut_set_a :
  cover property (@(posedge clk) disable iff (!rst_n) clean_frame && color_ctrl == 5'h04);

  c_color_dg_lut_set_a :
  cover property (@(posedge clk) disable iff (!rst_n) clean_frame && color_ctrl == 5'h05);

  c_color_rg_lut_set_a :
  cover property (@(posedge clk) disable iff (!rst_n) clean_frame && color_ctrl == 5'h06);

  c_color_all_set_a :
  cover property (@(posedge clk) disable iff (!rst_n) clean_frame && color_ctrl == 5'h07);

  c_color_off_set_b :
  cover property (@(posedge clk) disable iff (!rst_n) clean_frame && color_ctrl == 5'h10);

  c_color_dg_set_b :
  cover property (@(posedge clk) disable iff (!rst_n) clean_frame && color_ctrl == 5'h11);

  c_color_rg_set_b :
  cover property (@(posedge clk) disable iff (!rst_n) clean_frame && color_ctrl == 5'h12);

  c_color_dg_rg_set_b :
  cover property (@(posedge clk) disable iff (!rst_n) clean_frame && color_ctrl == 5'h13);

  c_color_lut_set_b :
  cover property (@(posedge clk) disable iff (!rst_n) clean_frame && color_ctrl == 5'h14);

  c_color_dg_lut_set_b :
  cover property (@(posedge clk) disable iff (!rst_n) clean_frame && color_ctrl == 5'h15);

  c_color_rg_lut_set_b :
  cover property (@(posedge clk) disable iff (!rst_n) clean_frame && color_ctrl == 5'h16);

  c_color_all_set_b :
  cover property (@(posedge clk) disable iff (!rst_n) clean_frame && color_ctrl == 5'h17);

  // COLOR TABLE PORT
  c_color_refused_write :
  cover property (@(posedge clk) disable iff (!rst_n) color_data_done && apb_pwrite && apb_pslverr);

  c_color_refused_read :
  cover property (@(posedge clk) disable iff (!rst_n) color_data_done && !apb_pwrite && apb_pslverr);

  // A write completes in A + 1 at the earliest and a read in A + 2.
  c_color_wait_write :
  cover property (@(posedge clk) disable iff (!rst_n)
      color_data_done && apb_pwrite && !apb_pslverr && color_wait >= 2);

  c_color_wait_read :
  cover property (@(posedge clk) disable iff (!rst_n)
      color_data_done && !apb_pwrite && !apb_pslverr && color_wait >= 3);

  // PER-BAND SHIFT
  c_shift_frame :
  cover property (@(posedge clk) disable iff (!rst_n) clean_frame && cfg_shift_en);

  c_shift_clamped :
  cover property (@(posedge clk) disable iff (!rst_n) tgen_shift_latch && cfg_shift_en && shift_over);

  c_shift_rounded :
  cover property (@(posedge clk) disable iff (!rst_n)
      tgen_shift_latch && cfg_shift_en && shift_two_plane && shift_odd && !shift_over);

  c_shift_write_before_latch :
  cover property (@(posedge clk) disable iff (!rst_n) tgen_shift_latch && cfg_shift_en && shift_write_q);

  c_shift_write_at_latch :
  cover property (@(posedge clk) disable iff (!rst_n) tgen_shift_latch && cfg_shift_en && shift_write);

  c_shift_write_after_latch :
  cover property (@(posedge clk) disable iff (!rst_n) shift_latch_q && cfg_shift_en && shift_write);

  // A transposed TILE32 slab run that starts in one tile and goes on in the next
  c_shift_tile_crossing_slab :
  cover property (@(posedge clk) disable iff (!rst_n)
      walk_slab_run && walk_slab_head && !walk_slab_tail && cfg_shift_en && cfg_layout == AJG_LAYOUT_TILE32);

  c_shift_4k_split :
  cover property (@(posedge clk) disable iff (!rst_n) walk_page_split);

  // SECOND LAYER
  c_ovl_coverage :
  cover property (@(posedge clk) disable iff (!rst_n) ovl_frame && !cfg_ovl_premult);

  c_ovl_premult :
  cover property (@(posedge clk) disable iff (!rst_n) ovl_frame && cfg_ovl_premult);

  c_ovl_fmt_rgb565 :
  cover property (@(posedge clk) disable iff (!rst_n) ovl_frame && cfg_ovl_fmt == AJG_FMT_RGB565);

  c_ovl_fmt_argb8888 :
  cover property (@(posedge clk) disable iff (!rst_n) ovl_frame && cfg_ovl_fmt == AJG_FMT_ARGB8888);

  c_ovl_fmt_argb2101010 :
  cover property (@(posedge clk) disable iff (!rst_n) ovl_frame && cfg_ovl_fmt == AJG_FMT_ARGB2101010);

  c_ovl_layout_linear :
  cover property (@(posedge clk) disable iff (!rst_n) ovl_frame && cfg_ovl_layout == AJG_LAYOUT_LINEAR);

  c_ovl_layout_tile32 :
  cover property (@(posedge clk) disable iff (!rst_n) ovl_frame && cfg_ovl_layout == AJG_LAYOUT_TILE32);

  // Per-pixel alpha out of the converter, after the un-premultiply
  c_ovl_coverage_alpha_zero :
  cover property (@(posedge clk) disable iff (!rst_n) ovl_pixel_alpha_zero && !cfg_ovl_premult);

  c_ovl_coverage_alpha_full :
  cover property (@(posedge clk) disable iff (!rst_n) ovl_pixel_alpha_full && !cfg_ovl_premult);

  c_ovl_coverage_alpha_partial :
  cover property (@(posedge clk) disable iff (!rst_n) ovl_pixel_alpha_partial && !cfg_ovl_premult);

  c_ovl_premult_alpha_zero :
  cover property (@(posedge clk) disable iff (!rst_n) ovl_pixel_alpha_zero && cfg_ovl_premult);

  c_ovl_premult_alpha_full :
  cover property (@(posedge clk) disable iff (!rst_n) ovl_pixel_alpha_full && cfg_ovl_premult);

  c_ovl_premult_alpha_partial :
  cover property (@(posedge clk) disable iff (!rst_n) ovl_pixel_alpha_partial && cfg_ovl_premult);

  c_ovl_coverage_plane_alpha_zero :
  cover property (@(posedge clk) disable iff (!rst_n) ovl_frame && !cfg_ovl_premult && cfg_ovl_alpha == 8'd0);

  c_ovl_coverage_plane_alpha_full :
  cover property (@(posedge clk) disable iff (!rst_n) ovl_frame && !cfg_ovl_premult && cfg_ovl_alpha == 8'd255);

  c_ovl_coverage_plane_alpha_partial :
  cover property (@(posedge clk) disable iff (!rst_n) ovl_frame && !cfg_ovl_premult && ovl_plane_alpha_partial);

  c_ovl_premult_plane_alpha_zero :
  cover property (@(posedge clk) disable iff (!rst_n) ovl_frame && cfg_ovl_premult && cfg_ovl_alpha == 8'd0);

  c_ovl_premult_plane_alpha_full :
  cover property (@(posedge clk) disable iff (!rst_n) ovl_frame && cfg_ovl_premult && cfg_ovl_alpha == 8'd255);

  c_ovl_premult_plane_alpha_partial :
  cover property (@(posedge clk) disable iff (!rst_n) ovl_frame && cfg_ovl_premult && ovl_plane_alpha_partial);

  c_ovl_premult_degamma_regamma :
  cover property (@(posedge clk) disable iff (!rst_n) ovl_frame && cfg_ovl_premult && cfg_dg_en && cfg_rg_en);

  // OVERLAY ORIENTATION
  c_ovl_rot0 :
  cover property (@(posedge clk) disable iff (!rst_n) ovl_frame && cfg_rot == 2'd0 && !cfg_mirror);

  c_ovl_rot0_mirror :
  cover property (@(posedge clk) disable iff (!rst_n) ovl_frame && cfg_rot == 2'd0 && cfg_mirror);

  c_ovl_rot90 :
  cover property (@(posedge clk) disable iff (!rst_n) ovl_frame && cfg_rot == 2'd1 && !cfg_mirror);

  c_ovl_rot90_mirror :
  cover property (@(posedge clk) disable iff (!rst_n) ovl_frame && cfg_rot == 2'd1 && cfg_mirror);

  c_ovl_rot180 :
  cover property (@(posedge clk) disable iff (!rst_n) ovl_frame && cfg_rot == 2'd2 && !cfg_mirror);

  c_ovl_rot180_mirror :
  cover property (@(posedge clk) disable iff (!rst_n) ovl_frame && cfg_rot == 2'd2 && cfg_mirror);

  c_ovl_rot270 :
  cover property (@(posedge clk) disable iff (!rst_n) ovl_frame && cfg_rot == 2'd3 && !cfg_mirror);

  c_ovl_rot270_mirror :
  cover property (@(posedge clk) disable iff (!rst_n) ovl_frame && cfg_rot == 2'd3 && cfg_mirror);

  // OVERLAY RECTANGLE
  c_ovl_rect_left :
  cover property (@(posedge clk) disable iff (!rst_n) ovl_frame && cfg_ovl_x == 13'd0 && cfg_ovl_w != cfg_out_w);

  c_ovl_rect_right :
  cover property (@(posedge clk) disable iff (!rst_n)
      ovl_frame && cfg_ovl_x != 13'd0 && cfg_ovl_x + cfg_ovl_w == cfg_out_w);

  c_ovl_rect_top :
  cover property (@(posedge clk) disable iff (!rst_n) ovl_frame && cfg_ovl_y == 13'd0 && cfg_ovl_h != cfg_out_h);

  c_ovl_rect_bottom :
  cover property (@(posedge clk) disable iff (!rst_n)
      ovl_frame && cfg_ovl_y != 13'd0 && cfg_ovl_y + cfg_ovl_h == cfg_out_h);

  c_ovl_rect_pixel :
  cover property (@(posedge clk) disable iff (!rst_n) ovl_frame && cfg_ovl_w == 13'd1 && cfg_ovl_h == 13'd1);

  c_ovl_rect_window :
  cover property (@(posedge clk) disable iff (!rst_n)
      ovl_frame && cfg_ovl_x == 13'd0 && cfg_ovl_y == 13'd0 && cfg_ovl_w == cfg_out_w && cfg_ovl_h == cfg_out_h);

  c_ovl_rect_bands :
  cover property (@(posedge clk) disable iff (!rst_n) ovl_frame && ovl_top_band != ovl_bottom_band);

  // A short band wholly inside the rectangle, in a frame of two bands or more
  c_ovl_short_first_band :
  cover property (@(posedge clk) disable iff (!rst_n)
      ovl_frame && band_skip != 4'd0 && last_band > 0 && cfg_ovl_y == 13'd0 && int'(cfg_ovl_h) >= first_band_lines);

  c_ovl_short_last_band :
  cover property (@(posedge clk) disable iff (!rst_n)
      ovl_frame && last_band > 0 && int'(cfg_out_h) - last_band_start < 16 && int'(cfg_ovl_y) <= last_band_start
      && cfg_ovl_y + cfg_ovl_h == cfg_out_h);

  c_ovl_aligned :
  cover property (@(posedge clk) disable iff (!rst_n) ovl_frame && ovl_aligned);

  c_ovl_unaligned :
  cover property (@(posedge clk) disable iff (!rst_n) ovl_frame && !ovl_aligned);

  // OVERLAY OVER OTHER FEATURES
  c_ovl_nv12_base :
  cover property (@(posedge clk) disable iff (!rst_n) ovl_frame && cfg_fmt == AJG_FMT_NV12 && ovl_all_color_stages);

  c_ovl_p010_base :
  cover property (@(posedge clk) disable iff (!rst_n) ovl_frame && cfg_fmt == AJG_FMT_P010 && ovl_all_color_stages);

  c_ovl_shift :
  cover property (@(posedge clk) disable iff (!rst_n) ovl_frame && cfg_shift_en);

  // An overlay enable or rectangle changed by the latch
  c_ovl_commit_before_latch :
  cover property (@(posedge clk) disable iff (!rst_n) applied_before_q && ovl_setting != ovl_setting_q);

  c_ovl_commit_at_latch :
  cover property (@(posedge clk) disable iff (!rst_n) applied_at_q && ovl_setting != ovl_setting_q);

  // OVERLAY FAILURES
  // The layer is seen where software sees it, in ERR_INFO
  c_ovl_error :
  cover property (@(posedge clk) disable iff (!rst_n)
      err_info_read && apb_prdata[AJG_ERR_VALID] && apb_prdata[AJG_ERR_LAYER] && !apb_prdata[AJG_ERR_OLD_FRAME]);

  // A failed frame with the overlay on, no error beat and no disable
  c_ovl_underflow :
  cover property (@(posedge clk) disable iff (!rst_n)
      mon_frame_done && mon_frame_failed && cfg_ovl_en && !frame_error_q && !error_beat && !frame_disabled_q
      && cfg_enable);

  c_ovl_disable_midframe :
  cover property (@(posedge clk) disable iff (!rst_n)
      enable_q && !cfg_enable && tgen_running && in_active_lines && cfg_ovl_en);

  c_ovl_fail_then_clean :
  cover property (@(posedge clk) disable iff (!rst_n) ovl_frame && last_failed_q);

  // FRAME LOCK
  c_lock_lost :
  cover property (@(posedge clk) disable iff (!rst_n) tgen_lock_lost);

  c_lock_recaptured :
  cover property (@(posedge clk) disable iff (!rst_n) tgen_locked && !locked_q && lock_lost_q);

endmodule

bind ajg_top ajg_top_cover u_top_cover (
    .clk                (clk),
    .rst_n              (rst_sync_n),
    .apb_psel           (apb_psel),
    .apb_penable        (apb_penable),
    .apb_pwrite         (apb_pwrite),
    .apb_pready         (apb_pready),
    .apb_pslverr        (apb_pslverr),
    .apb_paddr          (apb_paddr),
    .apb_pwdata         (apb_pwdata),
    .apb_pstrb          (apb_pstrb),
    .axi_arvalid        (axi_arvalid),
    .axi_arready        (axi_arready),
    .axi_arqos          (axi_arqos),
    .axi_rvalid         (axi_rvalid),
    .axi_rready         (axi_rready),
    .axi_rresp          (axi_rresp),
    .axi_rlast          (axi_rlast),
    .cfg_enable         (cfg_enable),
    .cfg_fmt            (cfg_fmt),
    .cfg_layout         (cfg_layout),
    .cfg_rot            (cfg_rot),
    .cfg_mirror         (cfg_mirror),
    .cfg_src_x          (cfg_src_x),
    .cfg_src_y          (cfg_src_y),
    .cfg_src_w          (cfg_src_w),
    .cfg_src_h          (cfg_src_h),
    .cfg_out_h          (cfg_out_h),
    .cfg_v_active_start (cfg_v_active_start),
    .cfg_v_active       (cfg_v_active),
    .cfg_qos_level0     (cfg_qos_level0),
    .cfg_qos_level1     (cfg_qos_level1),
    .cfg_qos_level2     (cfg_qos_level2),
    .cfg_dg_en          (cfg_dg_en),
    .cfg_rg_en          (cfg_rg_en),
    .cfg_lut_en         (cfg_lut_en),
    .cfg_color_set      (cfg_color_set),
    .tgen_running       (tgen_running),
    .tgen_latch         (tgen_latch),
    .tgen_locked        (tgen_locked),
    .tgen_lock_lost     (tgen_lock_lost),
    .tgen_line          (tgen_line),
    .tgen_band_due      (tgen_band_due),
    .tgen_band_due_band (tgen_band_due_band),
    .tbuf_band_done     (tbuf_band_done),
    .tbuf_band_done_band(tbuf_band_done_band),
    .mon_frame_done     (mon_frame_done),
    .mon_frame_failed   (mon_frame_failed),
    .cfg_shift_en       (cfg_shift_en),
    .cfg_shift_max      (cfg_shift_max),
    .cfg_shift_dx       (cfg_shift_dx),
    .cfg_shift_dy       (cfg_shift_dy),
    .tgen_shift_latch   (tgen_shift_latch),
    .walk_slab_run      (u_walk.u_luma.walk_it_valid_q && u_walk.u_luma.walk_run_ready &&
                         u_walk.u_luma.walk_plane_transposed),
    .walk_slab_head     (u_walk.u_luma.walk_it_head_q),
    .walk_slab_tail     (u_walk.u_luma.walk_it_tail),
    .walk_page_split    (u_walk.u_req.walk_adv && u_walk.u_req.walk_sp_valid_q &&
                         u_walk.u_req.walk_sp_whole && !u_walk.u_req.walk_sp_final),
    .apb_prdata         (apb_prdata),
    .cfg_out_w          (cfg_out_w),
    .cfg_ovl_en         (cfg_ovl_en),
    .cfg_ovl_premult    (cfg_ovl_premult),
    .cfg_ovl_alpha      (cfg_ovl_alpha),
    .cfg_ovl_fmt        (cfg_ovl_fmt),
    .cfg_ovl_layout     (cfg_ovl_layout),
    .cfg_ovl_x          (cfg_ovl_x),
    .cfg_ovl_y          (cfg_ovl_y),
    .cfg_ovl_w          (cfg_ovl_w),
    .cfg_ovl_h          (cfg_ovl_h),
    .cfg_ovl_dx         (cfg_ovl_dx),
    .cfg_ovl_dy         (cfg_ovl_dy),
    .tgen_de_ovl        (tgen_de_ovl),
    .cvt_pix_valid      (cvt_pix_valid),
    .cvt_ovl_alpha0     (cvt_ovl_alpha0),
    .cvt_ovl_alpha1     (cvt_ovl_alpha1)
);

// Decompression cover points, bound into every ajg_top
module ajg_comp_cover (
    input logic        clk,
    input logic        rst_n,
    input logic        walk_req_valid,
    input logic        axr_req_ready,
    input logic        walk_req_hdr,
    input logic        walk_req_comp,
    input logic        walk_req_last,
    input logic [ 7:0] walk_req_band,
    input logic        walk_req_layer,
    input logic        axr_beat_valid,
    input logic        dec_beat_ready,
    input logic [ 2:0] axr_beat_index,
    input logic [ 2:0] axr_beat_id,
    input logic        axr_beat_comp,
    input logic [ 3:0] axr_beat_code,
    input logic        axr_beat_layer,
    input logic        axr_err_valid,
    input logic        axr_err_hdr,
    input logic        axr_err_old,
    input logic        dec_err_valid,
    input logic [ 1:0] dec_err_cause,
    input logic        dec_err_old,
    input logic        mon_abort,
    input logic [ 7:0] mon_abort_band,
    input logic        cfg_shift_en,
    input logic        tbw_beat_ready,
    input logic        dec_beat_valid
);

  `include "ajg_defs.vh"

  logic       req_take;
  logic       beat_take;
  logic       block_first;
  logic       block_open;
  logic [7:0] open_q;  // ID with a compressed block partly taken
  logic       payload_open_q;  // a band's blocks are being issued
  logic [7:0] payload_band_q;

  assign req_take    = walk_req_valid && axr_req_ready;
  assign beat_take   = axr_beat_valid && dec_beat_ready;
  assign block_first = beat_take && axr_beat_comp && axr_beat_index == 3'd0;
  assign block_open  = axr_beat_code > 4'd0 && axr_beat_code < AJG_CODE_RAW;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q         <= 8'd0;
      payload_open_q <= 1'b0;
      payload_band_q <= 8'd0;
    end else begin
      if (beat_take && axr_beat_comp && axr_beat_code < AJG_CODE_RAW)
        open_q[axr_beat_id] <= axr_beat_index != axr_beat_code[2:0];
      if (req_take && !walk_req_hdr) begin
        payload_open_q <= !walk_req_last;
        payload_band_q <= walk_req_band;
      end
    end
  end

  // CODED LENGTHS
  c_comp_code0 :
  cover property (@(posedge clk) disable iff (!rst_n) block_first && axr_beat_code == 4'd0);
  c_comp_code1 :
  cover property (@(posedge clk) disable iff (!rst_n) block_first && axr_beat_code == 4'd1);
  c_comp_code2 :
  cover property (@(posedge clk) disable iff (!rst_n) block_first && axr_beat_code == 4'd2);
  c_comp_code3 :
  cover property (@(posedge clk) disable iff (!rst_n) block_first && axr_beat_code == 4'd3);
  c_comp_code4 :
  cover property (@(posedge clk) disable iff (!rst_n) block_first && axr_beat_code == 4'd4);
  c_comp_code5 :
  cover property (@(posedge clk) disable iff (!rst_n) block_first && axr_beat_code == 4'd5);
  c_comp_code6 :
  cover property (@(posedge clk) disable iff (!rst_n) block_first && axr_beat_code == 4'd6);
  c_comp_raw :
  cover property (@(posedge clk) disable iff (!rst_n) block_first && axr_beat_code == AJG_CODE_RAW);
  c_comp_overlay_block :
  cover property (@(posedge clk) disable iff (!rst_n) block_first && axr_beat_layer == AJG_LAYER_OVERLAY);

  // DECODE ERRORS
  c_comp_reserved_code :
  cover property (@(posedge clk) disable iff (!rst_n) dec_err_valid && !dec_err_old && dec_err_cause == AJG_CAUSE_RESERVED);

  c_comp_malformed :
  cover property (@(posedge clk) disable iff (!rst_n) dec_err_valid && !dec_err_old && dec_err_cause == AJG_CAUSE_FIT);

  // HEADER READS
  c_comp_header_error :
  cover property (@(posedge clk) disable iff (!rst_n) axr_err_valid && axr_err_hdr && !axr_err_old);

  // Band b + 1's headers go out while band b's blocks are still being issued
  c_comp_header_ahead :
  cover property (@(posedge clk) disable iff (!rst_n)
      req_take && walk_req_hdr && payload_open_q && walk_req_band == payload_band_q + 8'd1);

  c_comp_shift_header :
  cover property (@(posedge clk) disable iff (!rst_n) req_take && walk_req_hdr && cfg_shift_en);

  // A band ahead of the failing one still issues its blocks
  c_comp_issue_after_fail :
  cover property (@(posedge clk) disable iff (!rst_n)
      req_take && walk_req_comp && mon_abort && walk_req_band < mon_abort_band);

  // DECODER
  // A compressed beat of one ID taken while another ID holds part of a block
  c_comp_interleaved_ids :
  cover property (@(posedge clk) disable iff (!rst_n)
      beat_take && axr_beat_comp && block_open && |(open_q & ~(8'd1 << axr_beat_id)));

  c_comp_decoder_stall :
  cover property (@(posedge clk) disable iff (!rst_n) axr_beat_valid && !dec_beat_ready && tbw_beat_ready);

  c_comp_output_held :
  cover property (@(posedge clk) disable iff (!rst_n) dec_beat_valid && !tbw_beat_ready);

endmodule

bind ajg_top ajg_comp_cover u_comp_cover (
    .clk           (clk),
    .rst_n         (rst_sync_n),
    .walk_req_valid(walk_req_valid),
    .axr_req_ready (axr_req_ready),
    .walk_req_hdr  (walk_req_hdr),
    .walk_req_comp (walk_req_comp),
    .walk_req_last (walk_req_last),
    .walk_req_band (walk_req_band),
    .walk_req_layer(walk_req_layer),
    .axr_beat_valid(axr_beat_valid),
    .dec_beat_ready(dec_beat_ready),
    .axr_beat_index(axr_beat_index),
    .axr_beat_id   (axr_beat_id),
    .axr_beat_comp (axr_beat_comp),
    .axr_beat_code (axr_beat_code),
    .axr_beat_layer(axr_beat_layer),
    .axr_err_valid (axr_err_valid),
    .axr_err_hdr   (axr_err_hdr),
    .axr_err_old   (axr_err_old),
    .dec_err_valid (dec_err_valid),
    .dec_err_cause (dec_err_cause),
    .dec_err_old   (dec_err_old),
    .mon_abort     (mon_abort),
    .mon_abort_band(mon_abort_band),
    .cfg_shift_en  (cfg_shift_en),
    .tbw_beat_ready(tbw_beat_ready),
    .dec_beat_valid(dec_beat_valid)
);
