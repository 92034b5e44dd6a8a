// APB4 register file with shadow and active copies
module ajg_cfg (
    clk,
    rst_n,
    rst_tbl_n,
    apb_psel,
    apb_penable,
    apb_pwrite,
    apb_paddr,
    apb_pwdata,
    apb_pstrb,
    apb_pprot,
    apb_pready,
    apb_prdata,
    apb_pslverr,
    tgen_running,
    tgen_latch,
    tgen_frame_end,
    tgen_locked,
    tgen_lock_lost,
    walk_idle,
    axr_idle,
    axr_err_valid,
    axr_err_addr,
    axr_err_resp,
    axr_err_band,
    axr_err_old,
    axr_err_layer,
    axr_err_hdr,
    dec_err_valid,
    dec_err_cause,
    dec_err_band,
    dec_err_addr,
    dec_err_layer,
    dec_err_old,
    dec_idle,
    out_crc_valid,
    out_crc,
    mon_frame_done,
    mon_frame_failed,
    mon_underflow,
    mon_min_slack,
    mon_first_slack,
    walk_shift_last_dx,
    walk_shift_last_dy,
    cfg_enable,
    cfg_valid,
    cfg_lock_mode,
    cfg_base,
    cfg_plane1_offset,
    cfg_pitch,
    cfg_fmt,
    cfg_layout,
    cfg_rot,
    cfg_mirror,
    cfg_transposed,
    cfg_csc_mode,
    cfg_src_x,
    cfg_src_y,
    cfg_src_w,
    cfg_src_h,
    cfg_win_x,
    cfg_win_y,
    cfg_out_w,
    cfg_out_h,
    cfg_band_skip,
    cfg_band_last,
    cfg_h_total,
    cfg_h_active_start,
    cfg_h_active,
    cfg_v_total,
    cfg_v_active_start,
    cfg_v_active,
    cfg_cadence_num,
    cfg_cadence_den,
    cfg_prefetch_line,
    cfg_latch_line,
    cfg_bg_color,
    cfg_fill_color,
    cfg_qos_level0,
    cfg_qos_level1,
    cfg_qos_level2,
    cfg_qos_wm1,
    cfg_qos_wm2,
    cfg_dg_en,
    cfg_rg_en,
    cfg_lut_en,
    cfg_color_set,
    cfg_shift_en,
    cfg_shift_max,
    cfg_shift_dx,
    cfg_shift_dy,
    cfg_ovl_en,
    cfg_ovl_premult,
    cfg_ovl_alpha,
    cfg_ovl_base,
    cfg_ovl_pitch,
    cfg_ovl_fmt,
    cfg_ovl_layout,
    cfg_ovl_x,
    cfg_ovl_y,
    cfg_ovl_w,
    cfg_ovl_h,
    cfg_ovl_crop_x,
    cfg_ovl_crop_y,
    cfg_ovl_crop_w,
    cfg_ovl_crop_h,
    cfg_ovl_dx,
    cfg_ovl_dy,
    cfg_compressed,
    cfg_hdr_base,
    cfg_hdr_pitch,
    cfg_ovl_compressed,
    cfg_ovl_hdr_base,
    cfg_ovl_hdr_pitch,
    cfg_tbl_req,
    cfg_tbl_write,
    cfg_tbl_sel,
    cfg_tbl_set,
    cfg_tbl_index,
    cfg_tbl_wdata,
    clr_tbl_grant,
    clr_tbl_rdata,
    irq
);

  /* verilator lint_off UNUSEDPARAM */
  // Shared constants, most of them unused here
  `include "ajg_defs.vh"
  `include "ajg_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter MAX_LINE = 2160;
  parameter OVERLAY = 1;

  localparam WORD_W = 32;
  localparam BASE_HI_W = AJG_ADDR_W - WORD_W;
  localparam LOCK_W = 2;
  localparam FMT_W = 3;
  localparam LAYOUT_W = 2;
  localparam ROT_W = 2;
  localparam CSC_W = 2;
  localparam RESP_W = 2;
  localparam CAUSE_W = 2;
  localparam SKIP_W = 4;
  localparam QOS_LEVEL_W = 3 * AJG_QOS_W;
  localparam QOS_WM_W = 2 * AJG_WM_W;
  localparam UNDERFLOW_W = 16;
  localparam TILE_ALIGN_W = 12;
  localparam TILE_PITCH_W = 7;
  localparam BAND_SUM_W = AJG_BAND_W + SKIP_W;
  localparam HDR_ALIGN_W = AJG_HDR_ALIGN_LOG2;
  localparam ACTIVE_W = LOCK_W + 1 + AJG_ADDR_W + AJG_OFFSET_W + AJG_PITCH_W + FMT_W + 1 + 1
      + AJG_ADDR_W + AJG_PITCH_W + ROT_W + 1 + 1 + CSC_W + 16 * AJG_COORD_W + SKIP_W + 2 * AJG_CAD_W + 2 * AJG_COLOR_W
      + QOS_LEVEL_W + QOS_WM_W;

  input clk;
  input rst_n;
  input rst_tbl_n;  // table port only
  input apb_psel;
  input apb_penable;
  input apb_pwrite;
  /* verilator lint_off UNUSEDSIGNAL */
  input [11:0] apb_paddr;  // bits 1:0 ignored
  /* verilator lint_on UNUSEDSIGNAL */
  input [31:0] apb_pwdata;
  input [3:0] apb_pstrb;
  /* verilator lint_off UNUSEDSIGNAL */
  input [2:0] apb_pprot;  // protection is not checked
  /* verilator lint_on UNUSEDSIGNAL */
  output apb_pready;
  output [31:0] apb_prdata;
  output apb_pslverr;
  input tgen_running;
  input tgen_latch;
  /* verilator lint_off UNUSEDSIGNAL */
  input tgen_frame_end;  // frame results arrive through out and mon
  /* verilator lint_on UNUSEDSIGNAL */
  input tgen_locked;
  input tgen_lock_lost;
  input walk_idle;
  input axr_idle;
  input axr_err_valid;
  input [AJG_ADDR_W-1:0] axr_err_addr;
  input [1:0] axr_err_resp;
  input [AJG_BAND_W-1:0] axr_err_band;
  input axr_err_old;
  input axr_err_layer;
  input axr_err_hdr;
  input dec_err_valid;
  input [1:0] dec_err_cause;
  input [AJG_BAND_W-1:0] dec_err_band;
  input [AJG_ADDR_W-1:0] dec_err_addr;
  input dec_err_layer;
  input dec_err_old;
  input dec_idle;
  input out_crc_valid;
  input [31:0] out_crc;
  input mon_frame_done;
  input mon_frame_failed;
  input mon_underflow;
  input [AJG_SLACK_W-1:0] mon_min_slack;
  input [AJG_SLACK_W-1:0] mon_first_slack;
  input [AJG_SHIFT_W-1:0] walk_shift_last_dx;
  input [AJG_SHIFT_W-1:0] walk_shift_last_dy;
  output cfg_enable;
  output cfg_valid;
  output [1:0] cfg_lock_mode;
  output [AJG_ADDR_W-1:0] cfg_base;
  output [AJG_OFFSET_W-1:0] cfg_plane1_offset;
  output [AJG_PITCH_W-1:0] cfg_pitch;
  output [2:0] cfg_fmt;
  output cfg_layout;
  output [1:0] cfg_rot;
  output cfg_mirror;
  output cfg_transposed;
  output [1:0] cfg_csc_mode;
  output [AJG_COORD_W-1:0] cfg_src_x;
  output [AJG_COORD_W-1:0] cfg_src_y;
  output [AJG_COORD_W-1:0] cfg_src_w;
  output [AJG_COORD_W-1:0] cfg_src_h;
  output [AJG_COORD_W-1:0] cfg_win_x;
  output [AJG_COORD_W-1:0] cfg_win_y;
  output [AJG_COORD_W-1:0] cfg_out_w;
  output [AJG_COORD_W-1:0] cfg_out_h;
  output [3:0] cfg_band_skip;
  output [AJG_BAND_W-1:0] cfg_band_last;
  output [AJG_COORD_W-1:0] cfg_h_total;
  output [AJG_COORD_W-1:0] cfg_h_active_start;
  output [AJG_COORD_W-1:0] cfg_h_active;
  output [AJG_COORD_W-1:0] cfg_v_total;
  output [AJG_COORD_W-1:0] cfg_v_active_start;
  output [AJG_COORD_W-1:0] cfg_v_active;
  output [AJG_CAD_W-1:0] cfg_cadence_num;
  output [AJG_CAD_W-1:0] cfg_cadence_den;
  output [AJG_COORD_W-1:0] cfg_prefetch_line;
  output [AJG_COORD_W-1:0] cfg_latch_line;
  output [AJG_COLOR_W-1:0] cfg_bg_color;
  output [AJG_COLOR_W-1:0] cfg_fill_color;
  output [AJG_QOS_W-1:0] cfg_qos_level0;
  output [AJG_QOS_W-1:0] cfg_qos_level1;
  output [AJG_QOS_W-1:0] cfg_qos_level2;
  output [AJG_WM_W-1:0] cfg_qos_wm1;
  output [AJG_WM_W-1:0] cfg_qos_wm2;
  output cfg_dg_en;
  output cfg_rg_en;
  output cfg_lut_en;
  output cfg_color_set;
  output cfg_shift_en;
  output [AJG_COORD_W-1:0] cfg_shift_max;
  output [AJG_SHIFT_W-1:0] cfg_shift_dx;  // live
  output [AJG_SHIFT_W-1:0] cfg_shift_dy;
  output cfg_ovl_en;
  output cfg_ovl_premult;
  output [AJG_PLANE_ALPHA_W-1:0] cfg_ovl_alpha;
  output [AJG_ADDR_W-1:0] cfg_ovl_base;
  output [AJG_PITCH_W-1:0] cfg_ovl_pitch;
  output [2:0] cfg_ovl_fmt;
  output cfg_ovl_layout;
  output [AJG_COORD_W-1:0] cfg_ovl_x;
  output [AJG_COORD_W-1:0] cfg_ovl_y;
  output [AJG_COORD_W-1:0] cfg_ovl_w;
  output [AJG_COORD_W-1:0] cfg_ovl_h;
  output [AJG_COORD_W-1:0] cfg_ovl_crop_x;  // footprint in the base layer's source
  output [AJG_COORD_W-1:0] cfg_ovl_crop_y;
  output [AJG_COORD_W-1:0] cfg_ovl_crop_w;
  output [AJG_COORD_W-1:0] cfg_ovl_crop_h;
  output [AJG_OVL_SHIFT_W-1:0] cfg_ovl_dx;  // overlay source minus footprint, signed
  output [AJG_OVL_SHIFT_W-1:0] cfg_ovl_dy;
  output cfg_compressed;  // base layer in TILE32C, with cfg_layout set
  output [AJG_ADDR_W-1:0] cfg_hdr_base;  // header base of the selected buffer
  output [AJG_PITCH_W-1:0] cfg_hdr_pitch;
  output cfg_ovl_compressed;
  output [AJG_ADDR_W-1:0] cfg_ovl_hdr_base;
  output [AJG_PITCH_W-1:0] cfg_ovl_hdr_pitch;
  output cfg_tbl_req;
  output cfg_tbl_write;
  output [AJG_TBL_SEL_W-1:0] cfg_tbl_sel;
  output cfg_tbl_set;
  output [AJG_TBL_INDEX_W-1:0] cfg_tbl_index;
  output [AJG_LUT_ENTRY_W-1:0] cfg_tbl_wdata;
  input clr_tbl_grant;
  input [AJG_LUT_ENTRY_W-1:0] clr_tbl_rdata;
  output irq;

  // APB ACCESS
  wire [11:0] cfg_addr = {apb_paddr[11:2], 2'b00};
  wire cfg_write = apb_psel && apb_penable && apb_pwrite;
  wire [WORD_W-1:0] cfg_wmask = {
    {8{apb_pstrb[3]}}, {8{apb_pstrb[2]}}, {8{apb_pstrb[1]}}, {8{apb_pstrb[0]}}
  };
  wire [WORD_W-1:0] cfg_wset = apb_pwdata & cfg_wmask;
  wire [WORD_W-1:0] cfg_wkeep = ~cfg_wmask;

  wire cfg_wr_commit = cfg_write && (cfg_addr == AJG_REG_COMMIT);
  wire cfg_wr_int_status = cfg_write && (cfg_addr == AJG_REG_INT_STATUS);
  wire cfg_wr_int_enable = cfg_write && (cfg_addr == AJG_REG_INT_ENABLE);
  wire cfg_wr_err_info = cfg_write && (cfg_addr == AJG_REG_ERR_INFO);
  wire cfg_wr_underflow_count = cfg_write && (cfg_addr == AJG_REG_UNDERFLOW_COUNT);

  wire cfg_commit = cfg_wr_commit && cfg_wset[0];

  // INTERRUPT ENABLE
  reg [AJG_INTS-1:0] cfg_int_enable_q;

  wire [AJG_INTS-1:0] cfg_int_enable_d = cfg_wr_int_enable ?
      (cfg_int_enable_q & cfg_wkeep[AJG_INTS-1:0]) | cfg_wset[AJG_INTS-1:0] : cfg_int_enable_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_int_enable_q <= {AJG_INTS{1'b0}};
    end else begin
      cfg_int_enable_q <= cfg_int_enable_d;
    end
  end

  // CONTROL AND BASE LAYER SHADOW REGISTERS
  wire cfg_shadow_buf_sel;
  wire [LOCK_W-1:0] cfg_shadow_lock_mode;
  wire [WORD_W-1:0] cfg_shadow_src0_lo;
  wire [BASE_HI_W-1:0] cfg_shadow_src0_hi;
  wire [WORD_W-1:0] cfg_shadow_src1_lo;
  wire [BASE_HI_W-1:0] cfg_shadow_src1_hi;
  wire [AJG_OFFSET_W-1:0] cfg_shadow_plane1_offset;
  wire [AJG_PITCH_W-1:0] cfg_shadow_pitch;
  wire [FMT_W-1:0] cfg_shadow_fmt;
  wire [LAYOUT_W-1:0] cfg_shadow_layout;
  wire [ROT_W-1:0] cfg_shadow_rot;
  wire cfg_shadow_mirror;
  wire [CSC_W-1:0] cfg_shadow_csc_mode;
  wire [AJG_COORD_W-1:0] cfg_shadow_src_x;
  wire [AJG_COORD_W-1:0] cfg_shadow_src_y;
  wire [AJG_COORD_W-1:0] cfg_shadow_src_w;
  wire [AJG_COORD_W-1:0] cfg_shadow_src_h;
  wire [AJG_COORD_W-1:0] cfg_shadow_win_x;
  wire [AJG_COORD_W-1:0] cfg_shadow_win_y;
  wire [AJG_COORD_W-1:0] cfg_shadow_h_total;
  wire [AJG_COORD_W-1:0] cfg_shadow_h_active_start;
  wire [AJG_COORD_W-1:0] cfg_shadow_h_active;
  wire [AJG_COORD_W-1:0] cfg_shadow_v_total;
  wire [AJG_COORD_W-1:0] cfg_shadow_v_active_start;
  wire [AJG_COORD_W-1:0] cfg_shadow_v_active;
  wire [AJG_CAD_W-1:0] cfg_shadow_cadence_num;
  wire [AJG_CAD_W-1:0] cfg_shadow_cadence_den;
  wire [AJG_COORD_W-1:0] cfg_shadow_prefetch_line;
  wire [AJG_COORD_W-1:0] cfg_shadow_latch_line;
  wire [AJG_COLOR_W-1:0] cfg_shadow_bg_color;
  wire [AJG_COLOR_W-1:0] cfg_shadow_fill_color;
  wire [QOS_LEVEL_W-1:0] cfg_shadow_qos_level;
  wire [QOS_WM_W-1:0] cfg_shadow_qos_wm;
  wire [WORD_W-1:0] cfg_shadow_hdr0_lo;
  wire [BASE_HI_W-1:0] cfg_shadow_hdr0_hi;
  wire [WORD_W-1:0] cfg_shadow_hdr1_lo;
  wire [BASE_HI_W-1:0] cfg_shadow_hdr1_hi;
  wire [AJG_PITCH_W-1:0] cfg_shadow_hdr_pitch;
  wire [AJG_ADDR_W-1:0] cfg_staged_base;
  wire [AJG_ADDR_W-1:0] cfg_staged_hdr_base;
  wire cfg_staged_transposed;
  wire [AJG_COORD_W-1:0] cfg_staged_out_w;
  wire [AJG_COORD_W-1:0] cfg_staged_out_h;
  wire [SKIP_W-1:0] cfg_staged_band_skip;

  ajg_cfg_base u_base (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .cfg_write                (cfg_write),
      .cfg_addr                 (cfg_addr),
      .cfg_wset                 (cfg_wset),
      .cfg_wkeep                (cfg_wkeep),
      .cfg_enable               (cfg_enable),
      .cfg_shadow_buf_sel       (cfg_shadow_buf_sel),
      .cfg_shadow_lock_mode     (cfg_shadow_lock_mode),
      .cfg_shadow_src0_lo       (cfg_shadow_src0_lo),
      .cfg_shadow_src0_hi       (cfg_shadow_src0_hi),
      .cfg_shadow_src1_lo       (cfg_shadow_src1_lo),
      .cfg_shadow_src1_hi       (cfg_shadow_src1_hi),
      .cfg_shadow_plane1_offset (cfg_shadow_plane1_offset),
      .cfg_shadow_pitch         (cfg_shadow_pitch),
      .cfg_shadow_fmt           (cfg_shadow_fmt),
      .cfg_shadow_layout        (cfg_shadow_layout),
      .cfg_shadow_rot           (cfg_shadow_rot),
      .cfg_shadow_mirror        (cfg_shadow_mirror),
      .cfg_shadow_csc_mode      (cfg_shadow_csc_mode),
      .cfg_shadow_src_x         (cfg_shadow_src_x),
      .cfg_shadow_src_y         (cfg_shadow_src_y),
      .cfg_shadow_src_w         (cfg_shadow_src_w),
      .cfg_shadow_src_h         (cfg_shadow_src_h),
      .cfg_shadow_win_x         (cfg_shadow_win_x),
      .cfg_shadow_win_y         (cfg_shadow_win_y),
      .cfg_shadow_h_total       (cfg_shadow_h_total),
      .cfg_shadow_h_active_start(cfg_shadow_h_active_start),
      .cfg_shadow_h_active      (cfg_shadow_h_active),
      .cfg_shadow_v_total       (cfg_shadow_v_total),
      .cfg_shadow_v_active_start(cfg_shadow_v_active_start),
      .cfg_shadow_v_active      (cfg_shadow_v_active),
      .cfg_shadow_cadence_num   (cfg_shadow_cadence_num),
      .cfg_shadow_cadence_den   (cfg_shadow_cadence_den),
      .cfg_shadow_prefetch_line (cfg_shadow_prefetch_line),
      .cfg_shadow_latch_line    (cfg_shadow_latch_line),
      .cfg_shadow_bg_color      (cfg_shadow_bg_color),
      .cfg_shadow_fill_color    (cfg_shadow_fill_color),
      .cfg_shadow_qos_level     (cfg_shadow_qos_level),
      .cfg_shadow_qos_wm        (cfg_shadow_qos_wm),
      .cfg_shadow_hdr0_lo       (cfg_shadow_hdr0_lo),
      .cfg_shadow_hdr0_hi       (cfg_shadow_hdr0_hi),
      .cfg_shadow_hdr1_lo       (cfg_shadow_hdr1_lo),
      .cfg_shadow_hdr1_hi       (cfg_shadow_hdr1_hi),
      .cfg_shadow_hdr_pitch     (cfg_shadow_hdr_pitch),
      .cfg_staged_base          (cfg_staged_base),
      .cfg_staged_hdr_base      (cfg_staged_hdr_base),
      .cfg_staged_transposed    (cfg_staged_transposed),
      .cfg_staged_out_w         (cfg_staged_out_w),
      .cfg_staged_out_h         (cfg_staged_out_h),
      .cfg_staged_band_skip     (cfg_staged_band_skip)
  );

  // SHIFT SHADOW SETTINGS
  wire cfg_shadow_shift_en;
  wire [AJG_COORD_W-1:0] cfg_shadow_shift_max;

  // OVERLAY SHADOW SETTINGS
  wire cfg_shadow_ovl_en;
  wire [FMT_W-1:0] cfg_shadow_ovl_fmt;
  wire [LAYOUT_W-1:0] cfg_shadow_ovl_layout;
  wire [TILE_ALIGN_W-1:0] cfg_shadow_ovl_base_low;
  wire [HDR_ALIGN_W-1:0] cfg_shadow_ovl_hdr_base_low;
  wire [HDR_ALIGN_W-1:0] cfg_shadow_ovl_hdr_pitch_low;
  wire [TILE_PITCH_W-1:0] cfg_shadow_ovl_pitch_low;
  wire [AJG_COORD_W-1:0] cfg_shadow_ovl_src_x;
  wire [AJG_COORD_W-1:0] cfg_shadow_ovl_src_y;
  wire [AJG_COORD_W-1:0] cfg_shadow_ovl_x;
  wire [AJG_COORD_W-1:0] cfg_shadow_ovl_y;
  wire [AJG_COORD_W-1:0] cfg_shadow_ovl_w;
  wire [AJG_COORD_W-1:0] cfg_shadow_ovl_h;

  // COMMIT CHECKS
  wire [AJG_CHECKS-1:0] cfg_check_current;
  wire [AJG_CHECKS-1:0] cfg_check_cause;

  ajg_cfg_check #(
      .MAX_LINE(MAX_LINE),
      .OVERLAY (OVERLAY)
  ) u_check (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .cfg_shadow_buf_sel          (cfg_shadow_buf_sel),
      .cfg_shadow_lock_mode        (cfg_shadow_lock_mode),
      .cfg_shadow_src0_low         (cfg_shadow_src0_lo[TILE_ALIGN_W-1:0]),
      .cfg_shadow_src1_low         (cfg_shadow_src1_lo[TILE_ALIGN_W-1:0]),
      .cfg_shadow_plane1_low       (cfg_shadow_plane1_offset[TILE_ALIGN_W-1:0]),
      .cfg_shadow_pitch_low        (cfg_shadow_pitch[TILE_PITCH_W-1:0]),
      .cfg_shadow_hdr0_low         (cfg_shadow_hdr0_lo[HDR_ALIGN_W-1:0]),
      .cfg_shadow_hdr1_low         (cfg_shadow_hdr1_lo[HDR_ALIGN_W-1:0]),
      .cfg_shadow_hdr_pitch_low    (cfg_shadow_hdr_pitch[HDR_ALIGN_W-1:0]),
      .cfg_shadow_fmt              (cfg_shadow_fmt),
      .cfg_shadow_layout           (cfg_shadow_layout),
      .cfg_shadow_transposed       (cfg_staged_transposed),
      .cfg_shadow_out_w            (cfg_staged_out_w),
      .cfg_shadow_out_h            (cfg_staged_out_h),
      .cfg_shadow_src_x            (cfg_shadow_src_x),
      .cfg_shadow_src_y            (cfg_shadow_src_y),
      .cfg_shadow_src_w            (cfg_shadow_src_w),
      .cfg_shadow_src_h            (cfg_shadow_src_h),
      .cfg_shadow_win_x            (cfg_shadow_win_x),
      .cfg_shadow_win_y            (cfg_shadow_win_y),
      .cfg_shadow_h_total          (cfg_shadow_h_total),
      .cfg_shadow_h_active_start   (cfg_shadow_h_active_start),
      .cfg_shadow_h_active         (cfg_shadow_h_active),
      .cfg_shadow_v_total          (cfg_shadow_v_total),
      .cfg_shadow_v_active_start   (cfg_shadow_v_active_start),
      .cfg_shadow_v_active         (cfg_shadow_v_active),
      .cfg_shadow_cadence_num      (cfg_shadow_cadence_num),
      .cfg_shadow_cadence_den      (cfg_shadow_cadence_den),
      .cfg_shadow_prefetch_line    (cfg_shadow_prefetch_line),
      .cfg_shadow_latch_line       (cfg_shadow_latch_line),
      .cfg_shadow_shift_en         (cfg_shadow_shift_en),
      .cfg_shadow_shift_max        (cfg_shadow_shift_max),
      .cfg_shadow_ovl_en           (cfg_shadow_ovl_en),
      .cfg_shadow_ovl_fmt          (cfg_shadow_ovl_fmt),
      .cfg_shadow_ovl_layout       (cfg_shadow_ovl_layout),
      .cfg_shadow_ovl_base_low     (cfg_shadow_ovl_base_low),
      .cfg_shadow_ovl_pitch_low    (cfg_shadow_ovl_pitch_low),
      .cfg_shadow_ovl_hdr_base_low (cfg_shadow_ovl_hdr_base_low),
      .cfg_shadow_ovl_hdr_pitch_low(cfg_shadow_ovl_hdr_pitch_low),
      .cfg_shadow_ovl_src_x        (cfg_shadow_ovl_src_x),
      .cfg_shadow_ovl_src_y        (cfg_shadow_ovl_src_y),
      .cfg_shadow_ovl_x            (cfg_shadow_ovl_x),
      .cfg_shadow_ovl_y            (cfg_shadow_ovl_y),
      .cfg_shadow_ovl_w            (cfg_shadow_ovl_w),
      .cfg_shadow_ovl_h            (cfg_shadow_ovl_h),
      .cfg_check_current           (cfg_check_current),
      .cfg_check_cause             (cfg_check_cause)
  );

  // COMMIT AND APPLY
  // Units see a tiled flag, shared by TILE32 and TILE32C, and a compressed flag. The reserved
  // code never reaches them, because check 5 rejects it.
  wire cfg_shadow_tiled = (cfg_shadow_layout == AJG_LAYOUT_CODE_TILE32)
      || (cfg_shadow_layout == AJG_LAYOUT_CODE_TILE32C);
  wire cfg_shadow_compressed = (cfg_shadow_layout == AJG_LAYOUT_CODE_TILE32C);

  wire [ACTIVE_W-1:0] cfg_active_d = {
    cfg_shadow_lock_mode,
    cfg_shadow_buf_sel,
    cfg_staged_base,
    cfg_shadow_plane1_offset,
    cfg_shadow_pitch,
    cfg_shadow_fmt,
    cfg_shadow_tiled,
    cfg_shadow_compressed,
    cfg_staged_hdr_base,
    cfg_shadow_hdr_pitch,
    cfg_shadow_rot,
    cfg_shadow_mirror,
    cfg_staged_transposed,
    cfg_shadow_csc_mode,
    cfg_shadow_src_x,
    cfg_shadow_src_y,
    cfg_shadow_src_w,
    cfg_shadow_src_h,
    cfg_shadow_win_x,
    cfg_shadow_win_y,
    cfg_staged_out_w,
    cfg_staged_out_h,
    cfg_staged_band_skip,
    cfg_shadow_h_total,
    cfg_shadow_h_active_start,
    cfg_shadow_h_active,
    cfg_shadow_v_total,
    cfg_shadow_v_active_start,
    cfg_shadow_v_active,
    cfg_shadow_cadence_num,
    cfg_shadow_cadence_den,
    cfg_shadow_prefetch_line,
    cfg_shadow_latch_line,
    cfg_shadow_bg_color,
    cfg_shadow_fill_color,
    cfg_shadow_qos_level,
    cfg_shadow_qos_wm
  };

  wire cfg_apply;
  wire cfg_commit_reject;
  wire cfg_pending;
  wire cfg_rejected;
  wire [AJG_CHECKS-1:0] cfg_reject_cause;
  wire [ACTIVE_W-1:0] cfg_active;

  ajg_cfg_commit #(
      .ACTIVE_W(ACTIVE_W)
  ) u_commit (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_commit       (cfg_commit),
      .tgen_running     (tgen_running),
      .tgen_latch       (tgen_latch),
      .cfg_check_current(cfg_check_current),
      .cfg_check_cause  (cfg_check_cause),
      .cfg_active_d     (cfg_active_d),
      .cfg_commit_reject(cfg_commit_reject),
      .cfg_apply        (cfg_apply),
      .cfg_pending      (cfg_pending),
      .cfg_rejected     (cfg_rejected),
      .cfg_reject_cause (cfg_reject_cause),
      .cfg_valid        (cfg_valid),
      .cfg_active       (cfg_active)
  );

  // ACTIVE OUTPUTS
  wire cfg_active_buf_sel;

  assign {
    cfg_lock_mode,
    cfg_active_buf_sel,
    cfg_base,
    cfg_plane1_offset,
    cfg_pitch,
    cfg_fmt,
    cfg_layout,
    cfg_compressed,
    cfg_hdr_base,
    cfg_hdr_pitch,
    cfg_rot,
    cfg_mirror,
    cfg_transposed,
    cfg_csc_mode,
    cfg_src_x,
    cfg_src_y,
    cfg_src_w,
    cfg_src_h,
    cfg_win_x,
    cfg_win_y,
    cfg_out_w,
    cfg_out_h,
    cfg_band_skip,
    cfg_h_total,
    cfg_h_active_start,
    cfg_h_active,
    cfg_v_total,
    cfg_v_active_start,
    cfg_v_active,
    cfg_cadence_num,
    cfg_cadence_den,
    cfg_prefetch_line,
    cfg_latch_line,
    cfg_bg_color,
    cfg_fill_color,
    cfg_qos_level2,
    cfg_qos_level1,
    cfg_qos_level0,
    cfg_qos_wm2,
    cfg_qos_wm1
  } = cfg_active;

  // LAST BAND
  // Taken from the active copy a cycle after it changes, which keeps the add off the APB write
  // path. Nothing reads it before prefetch, which is at least a line after the latch.
  reg [AJG_BAND_W-1:0] cfg_band_last_q;

  /* verilator lint_off UNUSEDSIGNAL */
  wire [BAND_SUM_W-1:0] cfg_band_span = cfg_out_h[BAND_SUM_W-1:0]
      + {{(BAND_SUM_W - SKIP_W) {1'b0}}, cfg_band_skip} - 1'b1;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_band_last_q <= {AJG_BAND_W{1'b0}};
    end else begin
      cfg_band_last_q <= cfg_band_span[BAND_SUM_W-1:SKIP_W];
    end
  end

  assign cfg_band_last = cfg_band_last_q;

  // FRAME RESULTS AND INTERRUPTS
  wire cfg_idle;
  wire cfg_frame_failed;
  wire [AJG_SLACK_W-1:0] cfg_min_slack;
  wire [AJG_SLACK_W-1:0] cfg_first_slack;
  wire [WORD_W-1:0] cfg_frame_count;
  wire [WORD_W-1:0] cfg_frame_crc;
  wire [UNDERFLOW_W-1:0] cfg_underflow_count;
  wire cfg_err_valid;
  wire [RESP_W-1:0] cfg_err_resp;
  wire [AJG_BAND_W-1:0] cfg_err_band;
  wire cfg_err_old;
  wire cfg_err_layer;
  wire [CAUSE_W-1:0] cfg_err_cause;
  wire [AJG_ADDR_W-1:0] cfg_err_addr;
  wire [AJG_INTS-1:0] cfg_int_status;

  wire [AJG_INTS-1:0] cfg_int_clear = cfg_wr_int_status ? cfg_wset[AJG_INTS-1:0] : {AJG_INTS{1'b0}};
  wire cfg_err_clear = cfg_wr_err_info && cfg_wset[AJG_ERR_VALID];

  ajg_cfg_status u_status (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg_apply          (cfg_apply),
      .cfg_commit_reject  (cfg_commit_reject),
      .cfg_int_clear      (cfg_int_clear),
      .cfg_int_enable_d   (cfg_int_enable_d),
      .cfg_err_clear      (cfg_err_clear),
      .cfg_count_clear    (cfg_wr_underflow_count),
      .tgen_running       (tgen_running),
      .tgen_lock_lost     (tgen_lock_lost),
      .walk_idle          (walk_idle),
      .axr_idle           (axr_idle),
      .axr_err_valid      (axr_err_valid),
      .axr_err_addr       (axr_err_addr),
      .axr_err_resp       (axr_err_resp),
      .axr_err_band       (axr_err_band),
      .axr_err_old        (axr_err_old),
      .axr_err_layer      (axr_err_layer),
      .axr_err_hdr        (axr_err_hdr),
      .dec_err_valid      (dec_err_valid),
      .dec_err_cause      (dec_err_cause),
      .dec_err_band       (dec_err_band),
      .dec_err_addr       (dec_err_addr),
      .dec_err_layer      (dec_err_layer),
      .dec_err_old        (dec_err_old),
      .dec_idle           (dec_idle),
      .out_crc_valid      (out_crc_valid),
      .out_crc            (out_crc),
      .mon_frame_done     (mon_frame_done),
      .mon_frame_failed   (mon_frame_failed),
      .mon_underflow      (mon_underflow),
      .mon_min_slack      (mon_min_slack),
      .mon_first_slack    (mon_first_slack),
      .cfg_idle           (cfg_idle),
      .cfg_frame_failed   (cfg_frame_failed),
      .cfg_min_slack      (cfg_min_slack),
      .cfg_first_slack    (cfg_first_slack),
      .cfg_frame_count    (cfg_frame_count),
      .cfg_frame_crc      (cfg_frame_crc),
      .cfg_underflow_count(cfg_underflow_count),
      .cfg_err_valid      (cfg_err_valid),
      .cfg_err_resp       (cfg_err_resp),
      .cfg_err_band       (cfg_err_band),
      .cfg_err_old        (cfg_err_old),
      .cfg_err_layer      (cfg_err_layer),
      .cfg_err_cause      (cfg_err_cause),
      .cfg_err_addr       (cfg_err_addr),
      .cfg_int_status     (cfg_int_status),
      .irq                (irq)
  );

  // SHIFT REGISTERS
  wire [WORD_W-1:0] cfg_shift_word;
  wire [WORD_W-1:0] cfg_shift_ctrl_word;

  ajg_cfg_shift u_shift (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg_write           (cfg_write),
      .cfg_addr            (cfg_addr),
      .cfg_wset            (cfg_wset),
      .cfg_wkeep           (cfg_wkeep),
      .cfg_apply           (cfg_apply),
      .cfg_shadow_shift_en (cfg_shadow_shift_en),
      .cfg_shadow_shift_max(cfg_shadow_shift_max),
      .cfg_shift_en        (cfg_shift_en),
      .cfg_shift_max       (cfg_shift_max),
      .cfg_shift_dx        (cfg_shift_dx),
      .cfg_shift_dy        (cfg_shift_dy),
      .cfg_shift_word      (cfg_shift_word),
      .cfg_shift_ctrl_word (cfg_shift_ctrl_word)
  );

  // OVERLAY REGISTERS
  wire [WORD_W-1:0] cfg_ovl_word;

  ajg_cfg_ovl #(
      .OVERLAY(OVERLAY)
  ) u_ovl (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .cfg_write                   (cfg_write),
      .cfg_addr                    (cfg_addr),
      .cfg_wset                    (cfg_wset),
      .cfg_wkeep                   (cfg_wkeep),
      .cfg_apply                   (cfg_apply),
      .cfg_rot                     (cfg_rot),
      .cfg_mirror                  (cfg_mirror),
      .cfg_transposed              (cfg_transposed),
      .cfg_src_x                   (cfg_src_x),
      .cfg_src_y                   (cfg_src_y),
      .cfg_src_w                   (cfg_src_w),
      .cfg_src_h                   (cfg_src_h),
      .cfg_shadow_ovl_en           (cfg_shadow_ovl_en),
      .cfg_shadow_ovl_fmt          (cfg_shadow_ovl_fmt),
      .cfg_shadow_ovl_layout       (cfg_shadow_ovl_layout),
      .cfg_shadow_ovl_base_low     (cfg_shadow_ovl_base_low),
      .cfg_shadow_ovl_pitch_low    (cfg_shadow_ovl_pitch_low),
      .cfg_shadow_ovl_hdr_base_low (cfg_shadow_ovl_hdr_base_low),
      .cfg_shadow_ovl_hdr_pitch_low(cfg_shadow_ovl_hdr_pitch_low),
      .cfg_shadow_ovl_src_x        (cfg_shadow_ovl_src_x),
      .cfg_shadow_ovl_src_y        (cfg_shadow_ovl_src_y),
      .cfg_shadow_ovl_x            (cfg_shadow_ovl_x),
      .cfg_shadow_ovl_y            (cfg_shadow_ovl_y),
      .cfg_shadow_ovl_w            (cfg_shadow_ovl_w),
      .cfg_shadow_ovl_h            (cfg_shadow_ovl_h),
      .cfg_ovl_en                  (cfg_ovl_en),
      .cfg_ovl_premult             (cfg_ovl_premult),
      .cfg_ovl_alpha               (cfg_ovl_alpha),
      .cfg_ovl_base                (cfg_ovl_base),
      .cfg_ovl_pitch               (cfg_ovl_pitch),
      .cfg_ovl_fmt                 (cfg_ovl_fmt),
      .cfg_ovl_layout              (cfg_ovl_layout),
      .cfg_ovl_compressed          (cfg_ovl_compressed),
      .cfg_ovl_hdr_base            (cfg_ovl_hdr_base),
      .cfg_ovl_hdr_pitch           (cfg_ovl_hdr_pitch),
      .cfg_ovl_x                   (cfg_ovl_x),
      .cfg_ovl_y                   (cfg_ovl_y),
      .cfg_ovl_w                   (cfg_ovl_w),
      .cfg_ovl_h                   (cfg_ovl_h),
      .cfg_ovl_crop_x              (cfg_ovl_crop_x),
      .cfg_ovl_crop_y              (cfg_ovl_crop_y),
      .cfg_ovl_crop_w              (cfg_ovl_crop_w),
      .cfg_ovl_crop_h              (cfg_ovl_crop_h),
      .cfg_ovl_dx                  (cfg_ovl_dx),
      .cfg_ovl_dy                  (cfg_ovl_dy),
      .cfg_ovl_word                (cfg_ovl_word)
  );

  // COLOR REGISTERS AND TABLE PORT
  wire [WORD_W-1:0] cfg_color_ctrl_word;
  wire [WORD_W-1:0] cfg_color_table_word;
  wire [WORD_W-1:0] cfg_color_index_word;
  wire [WORD_W-1:0] cfg_color_data_word;
  wire [WORD_W-1:0] cfg_color_data_b_word;
  wire cfg_color_wait;
  wire cfg_color_refused;

  ajg_cfg_color u_color (
      .clk                  (clk),
      .rst_n                (rst_n),
      .rst_tbl_n            (rst_tbl_n),
      .apb_psel             (apb_psel),
      .apb_penable          (apb_penable),
      .apb_pwrite           (apb_pwrite),
      .apb_pwdata           (apb_pwdata),
      .cfg_addr             (cfg_addr),
      .cfg_wset             (cfg_wset),
      .cfg_wkeep            (cfg_wkeep),
      .cfg_apply            (cfg_apply),
      .clr_tbl_grant        (clr_tbl_grant),
      .clr_tbl_rdata        (clr_tbl_rdata),
      .cfg_dg_en            (cfg_dg_en),
      .cfg_rg_en            (cfg_rg_en),
      .cfg_lut_en           (cfg_lut_en),
      .cfg_color_set        (cfg_color_set),
      .cfg_tbl_req          (cfg_tbl_req),
      .cfg_tbl_write        (cfg_tbl_write),
      .cfg_tbl_sel          (cfg_tbl_sel),
      .cfg_tbl_set          (cfg_tbl_set),
      .cfg_tbl_index        (cfg_tbl_index),
      .cfg_tbl_wdata        (cfg_tbl_wdata),
      .cfg_color_ctrl_word  (cfg_color_ctrl_word),
      .cfg_color_table_word (cfg_color_table_word),
      .cfg_color_index_word (cfg_color_index_word),
      .cfg_color_data_word  (cfg_color_data_word),
      .cfg_color_data_b_word(cfg_color_data_b_word),
      .cfg_color_wait       (cfg_color_wait),
      .cfg_color_refused    (cfg_color_refused)
  );

  // READ WORDS AND MUX
  wire [WORD_W-1:0] cfg_read_word;
  wire cfg_read_mapped;

  ajg_cfg_read #(
      .MAX_LINE(MAX_LINE),
      .OVERLAY (OVERLAY)
  ) u_read (
      .cfg_addr                 (cfg_addr),
      .tgen_running             (tgen_running),
      .tgen_locked              (tgen_locked),
      .walk_shift_last_dx       (walk_shift_last_dx),
      .walk_shift_last_dy       (walk_shift_last_dy),
      .cfg_enable               (cfg_enable),
      .cfg_int_enable           (cfg_int_enable_q),
      .cfg_active_buf_sel       (cfg_active_buf_sel),
      .cfg_pending              (cfg_pending),
      .cfg_rejected             (cfg_rejected),
      .cfg_reject_cause         (cfg_reject_cause),
      .cfg_shadow_buf_sel       (cfg_shadow_buf_sel),
      .cfg_shadow_lock_mode     (cfg_shadow_lock_mode),
      .cfg_shadow_src0_lo       (cfg_shadow_src0_lo),
      .cfg_shadow_src0_hi       (cfg_shadow_src0_hi),
      .cfg_shadow_src1_lo       (cfg_shadow_src1_lo),
      .cfg_shadow_src1_hi       (cfg_shadow_src1_hi),
      .cfg_shadow_plane1_offset (cfg_shadow_plane1_offset),
      .cfg_shadow_pitch         (cfg_shadow_pitch),
      .cfg_shadow_fmt           (cfg_shadow_fmt),
      .cfg_shadow_layout        (cfg_shadow_layout),
      .cfg_shadow_rot           (cfg_shadow_rot),
      .cfg_shadow_mirror        (cfg_shadow_mirror),
      .cfg_shadow_csc_mode      (cfg_shadow_csc_mode),
      .cfg_shadow_src_x         (cfg_shadow_src_x),
      .cfg_shadow_src_y         (cfg_shadow_src_y),
      .cfg_shadow_src_w         (cfg_shadow_src_w),
      .cfg_shadow_src_h         (cfg_shadow_src_h),
      .cfg_shadow_win_x         (cfg_shadow_win_x),
      .cfg_shadow_win_y         (cfg_shadow_win_y),
      .cfg_shadow_h_total       (cfg_shadow_h_total),
      .cfg_shadow_h_active_start(cfg_shadow_h_active_start),
      .cfg_shadow_h_active      (cfg_shadow_h_active),
      .cfg_shadow_v_total       (cfg_shadow_v_total),
      .cfg_shadow_v_active_start(cfg_shadow_v_active_start),
      .cfg_shadow_v_active      (cfg_shadow_v_active),
      .cfg_shadow_cadence_num   (cfg_shadow_cadence_num),
      .cfg_shadow_cadence_den   (cfg_shadow_cadence_den),
      .cfg_shadow_prefetch_line (cfg_shadow_prefetch_line),
      .cfg_shadow_latch_line    (cfg_shadow_latch_line),
      .cfg_shadow_bg_color      (cfg_shadow_bg_color),
      .cfg_shadow_fill_color    (cfg_shadow_fill_color),
      .cfg_shadow_qos_level     (cfg_shadow_qos_level),
      .cfg_shadow_qos_wm        (cfg_shadow_qos_wm),
      .cfg_shadow_hdr0_lo       (cfg_shadow_hdr0_lo),
      .cfg_shadow_hdr0_hi       (cfg_shadow_hdr0_hi),
      .cfg_shadow_hdr1_lo       (cfg_shadow_hdr1_lo),
      .cfg_shadow_hdr1_hi       (cfg_shadow_hdr1_hi),
      .cfg_shadow_hdr_pitch     (cfg_shadow_hdr_pitch),
      .cfg_idle                 (cfg_idle),
      .cfg_frame_failed         (cfg_frame_failed),
      .cfg_min_slack            (cfg_min_slack),
      .cfg_first_slack          (cfg_first_slack),
      .cfg_frame_count          (cfg_frame_count),
      .cfg_frame_crc            (cfg_frame_crc),
      .cfg_underflow_count      (cfg_underflow_count),
      .cfg_err_valid            (cfg_err_valid),
      .cfg_err_resp             (cfg_err_resp),
      .cfg_err_band             (cfg_err_band),
      .cfg_err_old              (cfg_err_old),
      .cfg_err_layer            (cfg_err_layer),
      .cfg_err_cause            (cfg_err_cause),
      .cfg_err_addr             (cfg_err_addr),
      .cfg_int_status           (cfg_int_status),
      .cfg_color_ctrl_word      (cfg_color_ctrl_word),
      .cfg_color_table_word     (cfg_color_table_word),
      .cfg_color_index_word     (cfg_color_index_word),
      .cfg_color_data_word      (cfg_color_data_word),
      .cfg_color_data_b_word    (cfg_color_data_b_word),
      .cfg_shift_word           (cfg_shift_word),
      .cfg_shift_ctrl_word      (cfg_shift_ctrl_word),
      .cfg_ovl_word             (cfg_ovl_word),
      .cfg_read_word            (cfg_read_word),
      .cfg_read_mapped          (cfg_read_mapped)
  );

  // APB RESPONSE
  // PREADY follows the synchronized reset itself, so that a transfer held in reset completes
  // in the first cycle after the reset ends. A register would add a cycle. Only a COLOR_DATA
  // access waits. PSLVERR is formed without the wait, which keeps the table grant off its path.
  assign apb_pready  = rst_n && !cfg_color_wait;
  assign apb_prdata  = cfg_read_word;
  assign apb_pslverr = apb_psel && apb_penable && rst_n && (!cfg_read_mapped || cfg_color_refused);

endmodule
