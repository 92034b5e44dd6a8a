// Control and base layer shadow registers of the register block
module ajg_cfg_base (
    clk,
    rst_n,
    cfg_write,
    cfg_addr,
    cfg_wset,
    cfg_wkeep,
    cfg_enable,
    cfg_shadow_buf_sel,
    cfg_shadow_lock_mode,
    cfg_shadow_src0_lo,
    cfg_shadow_src0_hi,
    cfg_shadow_src1_lo,
    cfg_shadow_src1_hi,
    cfg_shadow_plane1_offset,
    cfg_shadow_pitch,
    cfg_shadow_fmt,
    cfg_shadow_layout,
    cfg_shadow_rot,
    cfg_shadow_mirror,
    cfg_shadow_csc_mode,
    cfg_shadow_src_x,
    cfg_shadow_src_y,
    cfg_shadow_src_w,
    cfg_shadow_src_h,
    cfg_shadow_win_x,
    cfg_shadow_win_y,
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
    cfg_shadow_qos_wm,
    cfg_shadow_hdr0_lo,
    cfg_shadow_hdr0_hi,
    cfg_shadow_hdr1_lo,
    cfg_shadow_hdr1_hi,
    cfg_shadow_hdr_pitch,
    cfg_staged_base,
    cfg_staged_hdr_base,
    cfg_staged_transposed,
    cfg_staged_out_w,
    cfg_staged_out_h,
    cfg_staged_band_skip
);

  /* verilator lint_off UNUSEDPARAM */
  // Shared constants, most of them unused here
  `include "ajg_defs.vh"
  `include "ajg_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam WORD_W = 32;
  localparam BASE_HI_W = AJG_ADDR_W - WORD_W;
  localparam LOCK_W = 2;
  localparam FMT_W = 3;
  localparam LAYOUT_W = 2;
  localparam ROT_W = 2;
  localparam CSC_W = 2;
  localparam SKIP_W = 4;
  localparam QOS_LEVEL_W = 3 * AJG_QOS_W;
  localparam QOS_WM_W = 2 * AJG_WM_W;

  input clk;
  input rst_n;
  input cfg_write;
  input [11:0] cfg_addr;
  input [WORD_W-1:0] cfg_wset;
  input [WORD_W-1:0] cfg_wkeep;
  output cfg_enable;
  output cfg_shadow_buf_sel;
  output [LOCK_W-1:0] cfg_shadow_lock_mode;
  output [WORD_W-1:0] cfg_shadow_src0_lo;
  output [BASE_HI_W-1:0] cfg_shadow_src0_hi;
  output [WORD_W-1:0] cfg_shadow_src1_lo;
  output [BASE_HI_W-1:0] cfg_shadow_src1_hi;
  output [AJG_OFFSET_W-1:0] cfg_shadow_plane1_offset;
  output [AJG_PITCH_W-1:0] cfg_shadow_pitch;
  output [FMT_W-1:0] cfg_shadow_fmt;
  output [LAYOUT_W-1:0] cfg_shadow_layout;
  output [ROT_W-1:0] cfg_shadow_rot;
  output cfg_shadow_mirror;
  output [CSC_W-1:0] cfg_shadow_csc_mode;
  output [AJG_COORD_W-1:0] cfg_shadow_src_x;
  output [AJG_COORD_W-1:0] cfg_shadow_src_y;
  output [AJG_COORD_W-1:0] cfg_shadow_src_w;
  output [AJG_COORD_W-1:0] cfg_shadow_src_h;
  output [AJG_COORD_W-1:0] cfg_shadow_win_x;
  output [AJG_COORD_W-1:0] cfg_shadow_win_y;
  output [AJG_COORD_W-1:0] cfg_shadow_h_total;
  output [AJG_COORD_W-1:0] cfg_shadow_h_active_start;
  output [AJG_COORD_W-1:0] cfg_shadow_h_active;
  output [AJG_COORD_W-1:0] cfg_shadow_v_total;
  output [AJG_COORD_W-1:0] cfg_shadow_v_active_start;
  output [AJG_COORD_W-1:0] cfg_shadow_v_active;
  output [AJG_CAD_W-1:0] cfg_shadow_cadence_num;
  output [AJG_CAD_W-1:0] cfg_shadow_cadence_den;
  output [AJG_COORD_W-1:0] cfg_shadow_prefetch_line;
  output [AJG_COORD_W-1:0] cfg_shadow_latch_line;
  output [AJG_COLOR_W-1:0] cfg_shadow_bg_color;
  output [AJG_COLOR_W-1:0] cfg_shadow_fill_color;
  output [QOS_LEVEL_W-1:0] cfg_shadow_qos_level;
  output [QOS_WM_W-1:0] cfg_shadow_qos_wm;
  output [WORD_W-1:0] cfg_shadow_hdr0_lo;
  output [BASE_HI_W-1:0] cfg_shadow_hdr0_hi;
  output [WORD_W-1:0] cfg_shadow_hdr1_lo;
  output [BASE_HI_W-1:0] cfg_shadow_hdr1_hi;
  output [AJG_PITCH_W-1:0] cfg_shadow_hdr_pitch;
  output [AJG_ADDR_W-1:0] cfg_staged_base;
  output [AJG_ADDR_W-1:0] cfg_staged_hdr_base;
  output cfg_staged_transposed;
  output [AJG_COORD_W-1:0] cfg_staged_out_w;
  output [AJG_COORD_W-1:0] cfg_staged_out_h;
  output [SKIP_W-1:0] cfg_staged_band_skip;

  // APB DECODE
  wire cfg_wr_ctrl = cfg_write && (cfg_addr == AJG_REG_CTRL);
  wire cfg_wr_src0_lo = cfg_write && (cfg_addr == AJG_REG_SRC0_BASE_LO);
  wire cfg_wr_src0_hi = cfg_write && (cfg_addr == AJG_REG_SRC0_BASE_HI);
  wire cfg_wr_src1_lo = cfg_write && (cfg_addr == AJG_REG_SRC1_BASE_LO);
  wire cfg_wr_src1_hi = cfg_write && (cfg_addr == AJG_REG_SRC1_BASE_HI);
  wire cfg_wr_plane1_offset = cfg_write && (cfg_addr == AJG_REG_PLANE1_OFFSET);
  wire cfg_wr_pitch = cfg_write && (cfg_addr == AJG_REG_PITCH);
  wire cfg_wr_fmt = cfg_write && (cfg_addr == AJG_REG_FMT);
  wire cfg_wr_layout = cfg_write && (cfg_addr == AJG_REG_LAYOUT);
  wire cfg_wr_rot = cfg_write && (cfg_addr == AJG_REG_ROT);
  wire cfg_wr_csc_mode = cfg_write && (cfg_addr == AJG_REG_CSC_MODE);
  wire cfg_wr_src_x = cfg_write && (cfg_addr == AJG_REG_SRC_X);
  wire cfg_wr_src_y = cfg_write && (cfg_addr == AJG_REG_SRC_Y);
  wire cfg_wr_src_w = cfg_write && (cfg_addr == AJG_REG_SRC_W);
  wire cfg_wr_src_h = cfg_write && (cfg_addr == AJG_REG_SRC_H);
  wire cfg_wr_win_x = cfg_write && (cfg_addr == AJG_REG_WIN_X);
  wire cfg_wr_win_y = cfg_write && (cfg_addr == AJG_REG_WIN_Y);
  wire cfg_wr_h_total = cfg_write && (cfg_addr == AJG_REG_H_TOTAL);
  wire cfg_wr_h_active_start = cfg_write && (cfg_addr == AJG_REG_H_ACTIVE_START);
  wire cfg_wr_h_active = cfg_write && (cfg_addr == AJG_REG_H_ACTIVE);
  wire cfg_wr_v_total = cfg_write && (cfg_addr == AJG_REG_V_TOTAL);
  wire cfg_wr_v_active_start = cfg_write && (cfg_addr == AJG_REG_V_ACTIVE_START);
  wire cfg_wr_v_active = cfg_write && (cfg_addr == AJG_REG_V_ACTIVE);
  wire cfg_wr_cadence_num = cfg_write && (cfg_addr == AJG_REG_CADENCE_NUM);
  wire cfg_wr_cadence_den = cfg_write && (cfg_addr == AJG_REG_CADENCE_DEN);
  wire cfg_wr_prefetch_line = cfg_write && (cfg_addr == AJG_REG_PREFETCH_LINE);
  wire cfg_wr_latch_line = cfg_write && (cfg_addr == AJG_REG_LATCH_LINE);
  wire cfg_wr_bg_color = cfg_write && (cfg_addr == AJG_REG_BG_COLOR);
  wire cfg_wr_fill_color = cfg_write && (cfg_addr == AJG_REG_FILL_COLOR);
  wire cfg_wr_qos_level = cfg_write && (cfg_addr == AJG_REG_QOS_LEVEL);
  wire cfg_wr_qos_wm = cfg_write && (cfg_addr == AJG_REG_QOS_WM);
  wire cfg_wr_hdr0_lo = cfg_write && (cfg_addr == AJG_REG_HDR0_BASE_LO);
  wire cfg_wr_hdr0_hi = cfg_write && (cfg_addr == AJG_REG_HDR0_BASE_HI);
  wire cfg_wr_hdr1_lo = cfg_write && (cfg_addr == AJG_REG_HDR1_BASE_LO);
  wire cfg_wr_hdr1_hi = cfg_write && (cfg_addr == AJG_REG_HDR1_BASE_HI);
  wire cfg_wr_hdr_pitch = cfg_write && (cfg_addr == AJG_REG_HDR_PITCH);

  // CONTROL AND SHADOW REGISTERS
  reg cfg_enable_q;
  reg cfg_shadow_buf_sel_q;
  reg [LOCK_W-1:0] cfg_shadow_lock_mode_q;
  reg [WORD_W-1:0] cfg_shadow_src0_lo_q;
  reg [BASE_HI_W-1:0] cfg_shadow_src0_hi_q;
  reg [WORD_W-1:0] cfg_shadow_src1_lo_q;
  reg [BASE_HI_W-1:0] cfg_shadow_src1_hi_q;
  reg [AJG_OFFSET_W-1:0] cfg_shadow_plane1_offset_q;
  reg [AJG_PITCH_W-1:0] cfg_shadow_pitch_q;
  reg [FMT_W-1:0] cfg_shadow_fmt_q;
  reg [LAYOUT_W-1:0] cfg_shadow_layout_q;
  reg [ROT_W-1:0] cfg_shadow_rot_q;
  reg cfg_shadow_mirror_q;
  reg [CSC_W-1:0] cfg_shadow_csc_mode_q;
  reg [AJG_COORD_W-1:0] cfg_shadow_src_x_q;
  reg [AJG_COORD_W-1:0] cfg_shadow_src_y_q;
  reg [AJG_COORD_W-1:0] cfg_shadow_src_w_q;
  reg [AJG_COORD_W-1:0] cfg_shadow_src_h_q;
  reg [AJG_COORD_W-1:0] cfg_shadow_win_x_q;
  reg [AJG_COORD_W-1:0] cfg_shadow_win_y_q;
  reg [AJG_COORD_W-1:0] cfg_shadow_h_total_q;
  reg [AJG_COORD_W-1:0] cfg_shadow_h_active_start_q;
  reg [AJG_COORD_W-1:0] cfg_shadow_h_active_q;
  reg [AJG_COORD_W-1:0] cfg_shadow_v_total_q;
  reg [AJG_COORD_W-1:0] cfg_shadow_v_active_start_q;
  reg [AJG_COORD_W-1:0] cfg_shadow_v_active_q;
  reg [AJG_CAD_W-1:0] cfg_shadow_cadence_num_q;
  reg [AJG_CAD_W-1:0] cfg_shadow_cadence_den_q;
  reg [AJG_COORD_W-1:0] cfg_shadow_prefetch_line_q;
  reg [AJG_COORD_W-1:0] cfg_shadow_latch_line_q;
  reg [AJG_COLOR_W-1:0] cfg_shadow_bg_color_q;
  reg [AJG_COLOR_W-1:0] cfg_shadow_fill_color_q;
  reg [QOS_LEVEL_W-1:0] cfg_shadow_qos_level_q;
  reg [QOS_WM_W-1:0] cfg_shadow_qos_wm_q;
  reg [WORD_W-1:0] cfg_shadow_hdr0_lo_q;
  reg [BASE_HI_W-1:0] cfg_shadow_hdr0_hi_q;
  reg [WORD_W-1:0] cfg_shadow_hdr1_lo_q;
  reg [BASE_HI_W-1:0] cfg_shadow_hdr1_hi_q;
  reg [AJG_PITCH_W-1:0] cfg_shadow_hdr_pitch_q;

  // NEXT VALUES UNDER THE BYTE STROBES
  wire cfg_enable_d = cfg_wr_ctrl ?
      (cfg_enable_q & cfg_wkeep[AJG_CTRL_ENABLE]) | cfg_wset[AJG_CTRL_ENABLE] : cfg_enable_q;
  wire cfg_shadow_buf_sel_d = cfg_wr_ctrl ?
      (cfg_shadow_buf_sel_q & cfg_wkeep[AJG_CTRL_BUF_SEL]) | cfg_wset[AJG_CTRL_BUF_SEL] :
      cfg_shadow_buf_sel_q;
  wire [LOCK_W-1:0] cfg_shadow_lock_mode_d = cfg_wr_ctrl ?
      (cfg_shadow_lock_mode_q & cfg_wkeep[AJG_CTRL_LOCK_MSB:AJG_CTRL_LOCK_LSB])
      | cfg_wset[AJG_CTRL_LOCK_MSB:AJG_CTRL_LOCK_LSB] : cfg_shadow_lock_mode_q;
  wire [WORD_W-1:0] cfg_shadow_src0_lo_d = cfg_wr_src0_lo ?
      (cfg_shadow_src0_lo_q & cfg_wkeep) | cfg_wset : cfg_shadow_src0_lo_q;
  wire [BASE_HI_W-1:0] cfg_shadow_src0_hi_d = cfg_wr_src0_hi ?
      (cfg_shadow_src0_hi_q & cfg_wkeep[BASE_HI_W-1:0]) | cfg_wset[BASE_HI_W-1:0] :
      cfg_shadow_src0_hi_q;
  wire [WORD_W-1:0] cfg_shadow_src1_lo_d = cfg_wr_src1_lo ?
      (cfg_shadow_src1_lo_q & cfg_wkeep) | cfg_wset : cfg_shadow_src1_lo_q;
  wire [BASE_HI_W-1:0] cfg_shadow_src1_hi_d = cfg_wr_src1_hi ?
      (cfg_shadow_src1_hi_q & cfg_wkeep[BASE_HI_W-1:0]) | cfg_wset[BASE_HI_W-1:0] :
      cfg_shadow_src1_hi_q;
  wire [AJG_OFFSET_W-1:0] cfg_shadow_plane1_offset_d = cfg_wr_plane1_offset ?
      (cfg_shadow_plane1_offset_q & cfg_wkeep[AJG_OFFSET_W-1:0]) | cfg_wset[AJG_OFFSET_W-1:0] :
      cfg_shadow_plane1_offset_q;
  wire [AJG_PITCH_W-1:0] cfg_shadow_pitch_d = cfg_wr_pitch ?
      (cfg_shadow_pitch_q & cfg_wkeep[AJG_PITCH_W-1:0]) | cfg_wset[AJG_PITCH_W-1:0] :
      cfg_shadow_pitch_q;
  wire [FMT_W-1:0] cfg_shadow_fmt_d = cfg_wr_fmt ?
      (cfg_shadow_fmt_q & cfg_wkeep[FMT_W-1:0]) | cfg_wset[FMT_W-1:0] : cfg_shadow_fmt_q;
  wire [LAYOUT_W-1:0] cfg_shadow_layout_d = cfg_wr_layout ?
      (cfg_shadow_layout_q & cfg_wkeep[LAYOUT_W-1:0]) | cfg_wset[LAYOUT_W-1:0] :
      cfg_shadow_layout_q;
  wire [ROT_W-1:0] cfg_shadow_rot_d = cfg_wr_rot ?
      (cfg_shadow_rot_q & cfg_wkeep[AJG_ROT_MSB:AJG_ROT_LSB]) | cfg_wset[AJG_ROT_MSB:AJG_ROT_LSB] :
      cfg_shadow_rot_q;
  wire cfg_shadow_mirror_d = cfg_wr_rot ?
      (cfg_shadow_mirror_q & cfg_wkeep[AJG_ROT_MIRROR]) | cfg_wset[AJG_ROT_MIRROR] :
      cfg_shadow_mirror_q;
  wire [CSC_W-1:0] cfg_shadow_csc_mode_d = cfg_wr_csc_mode ?
      (cfg_shadow_csc_mode_q & cfg_wkeep[CSC_W-1:0]) | cfg_wset[CSC_W-1:0] : cfg_shadow_csc_mode_q;
  wire [AJG_COORD_W-1:0] cfg_shadow_src_x_d = cfg_wr_src_x ?
      (cfg_shadow_src_x_q & cfg_wkeep[AJG_COORD_W-1:0]) | cfg_wset[AJG_COORD_W-1:0] :
      cfg_shadow_src_x_q;
  wire [AJG_COORD_W-1:0] cfg_shadow_src_y_d = cfg_wr_src_y ?
      (cfg_shadow_src_y_q & cfg_wkeep[AJG_COORD_W-1:0]) | cfg_wset[AJG_COORD_W-1:0] :
      cfg_shadow_src_y_q;
  wire [AJG_COORD_W-1:0] cfg_shadow_src_w_d = cfg_wr_src_w ?
      (cfg_shadow_src_w_q & cfg_wkeep[AJG_COORD_W-1:0]) | cfg_wset[AJG_COORD_W-1:0] :
      cfg_shadow_src_w_q;
  wire [AJG_COORD_W-1:0] cfg_shadow_src_h_d = cfg_wr_src_h ?
      (cfg_shadow_src_h_q & cfg_wkeep[AJG_COORD_W-1:0]) | cfg_wset[AJG_COORD_W-1:0] :
      cfg_shadow_src_h_q;
  wire [AJG_COORD_W-1:0] cfg_shadow_win_x_d = cfg_wr_win_x ?
      (cfg_shadow_win_x_q & cfg_wkeep[AJG_COORD_W-1:0]) | cfg_wset[AJG_COORD_W-1:0] :
      cfg_shadow_win_x_q;
  wire [AJG_COORD_W-1:0] cfg_shadow_win_y_d = cfg_wr_win_y ?
      (cfg_shadow_win_y_q & cfg_wkeep[AJG_COORD_W-1:0]) | cfg_wset[AJG_COORD_W-1:0] :
      cfg_shadow_win_y_q;
  wire [AJG_COORD_W-1:0] cfg_shadow_h_total_d = cfg_wr_h_total ?
      (cfg_shadow_h_total_q & cfg_wkeep[AJG_COORD_W-1:0]) | cfg_wset[AJG_COORD_W-1:0] :
      cfg_shadow_h_total_q;
  wire [AJG_COORD_W-1:0] cfg_shadow_h_active_start_d = cfg_wr_h_active_start ?
      (cfg_shadow_h_active_start_q & cfg_wkeep[AJG_COORD_W-1:0]) | cfg_wset[AJG_COORD_W-1:0] :
      cfg_shadow_h_active_start_q;
  wire [AJG_COORD_W-1:0] cfg_shadow_h_active_d = cfg_wr_h_active ?
      (cfg_shadow_h_active_q & cfg_wkeep[AJG_COORD_W-1:0]) | cfg_wset[AJG_COORD_W-1:0] :
      cfg_shadow_h_active_q;
  wire [AJG_COORD_W-1:0] cfg_shadow_v_total_d = cfg_wr_v_total ?
      (cfg_shadow_v_total_q & cfg_wkeep[AJG_COORD_W-1:0]) | cfg_wset[AJG_COORD_W-1:0] :
      cfg_shadow_v_total_q;
  wire [AJG_COORD_W-1:0] cfg_shadow_v_active_start_d = cfg_wr_v_active_start ?
      (cfg_shadow_v_active_start_q & cfg_wkeep[AJG_COORD_W-1:0]) | cfg_wset[AJG_COORD_W-1:0] :
      cfg_shadow_v_active_start_q;
  wire [AJG_COORD_W-1:0] cfg_shadow_v_active_d = cfg_wr_v_active ?
      (cfg_shadow_v_active_q & cfg_wkeep[AJG_COORD_W-1:0]) | cfg_wset[AJG_COORD_W-1:0] :
      cfg_shadow_v_active_q;
  wire [AJG_CAD_W-1:0] cfg_shadow_cadence_num_d = cfg_wr_cadence_num ?
      (cfg_shadow_cadence_num_q & cfg_wkeep[AJG_CAD_W-1:0]) | cfg_wset[AJG_CAD_W-1:0] :
      cfg_shadow_cadence_num_q;
  wire [AJG_CAD_W-1:0] cfg_shadow_cadence_den_d = cfg_wr_cadence_den ?
      (cfg_shadow_cadence_den_q & cfg_wkeep[AJG_CAD_W-1:0]) | cfg_wset[AJG_CAD_W-1:0] :
      cfg_shadow_cadence_den_q;
  wire [AJG_COORD_W-1:0] cfg_shadow_prefetch_line_d = cfg_wr_prefetch_line ?
      (cfg_shadow_prefetch_line_q & cfg_wkeep[AJG_COORD_W-1:0]) | cfg_wset[AJG_COORD_W-1:0] :
      cfg_shadow_prefetch_line_q;
  wire [AJG_COORD_W-1:0] cfg_shadow_latch_line_d = cfg_wr_latch_line ?
      (cfg_shadow_latch_line_q & cfg_wkeep[AJG_COORD_W-1:0]) | cfg_wset[AJG_COORD_W-1:0] :
      cfg_shadow_latch_line_q;
  wire [AJG_COLOR_W-1:0] cfg_shadow_bg_color_d = cfg_wr_bg_color ?
      (cfg_shadow_bg_color_q & cfg_wkeep[AJG_COLOR_W-1:0]) | cfg_wset[AJG_COLOR_W-1:0] :
      cfg_shadow_bg_color_q;
  wire [AJG_COLOR_W-1:0] cfg_shadow_fill_color_d = cfg_wr_fill_color ?
      (cfg_shadow_fill_color_q & cfg_wkeep[AJG_COLOR_W-1:0]) | cfg_wset[AJG_COLOR_W-1:0] :
      cfg_shadow_fill_color_q;
  wire [QOS_LEVEL_W-1:0] cfg_shadow_qos_level_d = cfg_wr_qos_level ?
      (cfg_shadow_qos_level_q & cfg_wkeep[QOS_LEVEL_W-1:0]) | cfg_wset[QOS_LEVEL_W-1:0] :
      cfg_shadow_qos_level_q;
  wire [QOS_WM_W-1:0] cfg_shadow_qos_wm_d = cfg_wr_qos_wm ?
      (cfg_shadow_qos_wm_q & cfg_wkeep[QOS_WM_W-1:0]) | cfg_wset[QOS_WM_W-1:0] :
      cfg_shadow_qos_wm_q;
  wire [WORD_W-1:0] cfg_shadow_hdr0_lo_d = cfg_wr_hdr0_lo ?
      (cfg_shadow_hdr0_lo_q & cfg_wkeep) | cfg_wset : cfg_shadow_hdr0_lo_q;
  wire [BASE_HI_W-1:0] cfg_shadow_hdr0_hi_d = cfg_wr_hdr0_hi ?
      (cfg_shadow_hdr0_hi_q & cfg_wkeep[BASE_HI_W-1:0]) | cfg_wset[BASE_HI_W-1:0] :
      cfg_shadow_hdr0_hi_q;
  wire [WORD_W-1:0] cfg_shadow_hdr1_lo_d = cfg_wr_hdr1_lo ?
      (cfg_shadow_hdr1_lo_q & cfg_wkeep) | cfg_wset : cfg_shadow_hdr1_lo_q;
  wire [BASE_HI_W-1:0] cfg_shadow_hdr1_hi_d = cfg_wr_hdr1_hi ?
      (cfg_shadow_hdr1_hi_q & cfg_wkeep[BASE_HI_W-1:0]) | cfg_wset[BASE_HI_W-1:0] :
      cfg_shadow_hdr1_hi_q;
  wire [AJG_PITCH_W-1:0] cfg_shadow_hdr_pitch_d = cfg_wr_hdr_pitch ?
      (cfg_shadow_hdr_pitch_q & cfg_wkeep[AJG_PITCH_W-1:0]) | cfg_wset[AJG_PITCH_W-1:0] :
      cfg_shadow_hdr_pitch_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_enable_q                <= 1'b0;
      cfg_shadow_buf_sel_q        <= 1'b0;
      cfg_shadow_lock_mode_q      <= {LOCK_W{1'b0}};
      cfg_shadow_src0_lo_q        <= {WORD_W{1'b0}};
      cfg_shadow_src0_hi_q        <= {BASE_HI_W{1'b0}};
      cfg_shadow_src1_lo_q        <= {WORD_W{1'b0}};
      cfg_shadow_src1_hi_q        <= {BASE_HI_W{1'b0}};
      cfg_shadow_plane1_offset_q  <= {AJG_OFFSET_W{1'b0}};
      cfg_shadow_pitch_q          <= {AJG_PITCH_W{1'b0}};
      cfg_shadow_fmt_q            <= {FMT_W{1'b0}};
      cfg_shadow_layout_q         <= {LAYOUT_W{1'b0}};
      cfg_shadow_rot_q            <= {ROT_W{1'b0}};
      cfg_shadow_mirror_q         <= 1'b0;
      cfg_shadow_csc_mode_q       <= {CSC_W{1'b0}};
      cfg_shadow_src_x_q          <= {AJG_COORD_W{1'b0}};
      cfg_shadow_src_y_q          <= {AJG_COORD_W{1'b0}};
      cfg_shadow_src_w_q          <= {AJG_COORD_W{1'b0}};
      cfg_shadow_src_h_q          <= {AJG_COORD_W{1'b0}};
      cfg_shadow_win_x_q          <= {AJG_COORD_W{1'b0}};
      cfg_shadow_win_y_q          <= {AJG_COORD_W{1'b0}};
      cfg_shadow_h_total_q        <= {AJG_COORD_W{1'b0}};
      cfg_shadow_h_active_start_q <= {AJG_COORD_W{1'b0}};
      cfg_shadow_h_active_q       <= {AJG_COORD_W{1'b0}};
      cfg_shadow_v_total_q        <= {AJG_COORD_W{1'b0}};
      cfg_shadow_v_active_start_q <= {AJG_COORD_W{1'b0}};
      cfg_shadow_v_active_q       <= {AJG_COORD_W{1'b0}};
      cfg_shadow_cadence_num_q    <= {AJG_CAD_W{1'b0}};
      cfg_shadow_cadence_den_q    <= {AJG_CAD_W{1'b0}};
      cfg_shadow_prefetch_line_q  <= {AJG_COORD_W{1'b0}};
      cfg_shadow_latch_line_q     <= {AJG_COORD_W{1'b0}};
      cfg_shadow_bg_color_q       <= {AJG_COLOR_W{1'b0}};
      cfg_shadow_fill_color_q     <= {AJG_COLOR_W{1'b0}};
      cfg_shadow_qos_level_q      <= {QOS_LEVEL_W{1'b0}};
      cfg_shadow_qos_wm_q         <= {QOS_WM_W{1'b0}};
      cfg_shadow_hdr0_lo_q        <= {WORD_W{1'b0}};
      cfg_shadow_hdr0_hi_q        <= {BASE_HI_W{1'b0}};
      cfg_shadow_hdr1_lo_q        <= {WORD_W{1'b0}};
      cfg_shadow_hdr1_hi_q        <= {BASE_HI_W{1'b0}};
      cfg_shadow_hdr_pitch_q      <= {AJG_PITCH_W{1'b0}};
    end else begin
      cfg_enable_q                <= cfg_enable_d;
      cfg_shadow_buf_sel_q        <= cfg_shadow_buf_sel_d;
      cfg_shadow_lock_mode_q      <= cfg_shadow_lock_mode_d;
      cfg_shadow_src0_lo_q        <= cfg_shadow_src0_lo_d;
      cfg_shadow_src0_hi_q        <= cfg_shadow_src0_hi_d;
      cfg_shadow_src1_lo_q        <= cfg_shadow_src1_lo_d;
      cfg_shadow_src1_hi_q        <= cfg_shadow_src1_hi_d;
      cfg_shadow_plane1_offset_q  <= cfg_shadow_plane1_offset_d;
      cfg_shadow_pitch_q          <= cfg_shadow_pitch_d;
      cfg_shadow_fmt_q            <= cfg_shadow_fmt_d;
      cfg_shadow_layout_q         <= cfg_shadow_layout_d;
      cfg_shadow_rot_q            <= cfg_shadow_rot_d;
      cfg_shadow_mirror_q         <= cfg_shadow_mirror_d;
      cfg_shadow_csc_mode_q       <= cfg_shadow_csc_mode_d;
      cfg_shadow_src_x_q          <= cfg_shadow_src_x_d;
      cfg_shadow_src_y_q          <= cfg_shadow_src_y_d;
      cfg_shadow_src_w_q          <= cfg_shadow_src_w_d;
      cfg_shadow_src_h_q          <= cfg_shadow_src_h_d;
      cfg_shadow_win_x_q          <= cfg_shadow_win_x_d;
      cfg_shadow_win_y_q          <= cfg_shadow_win_y_d;
      cfg_shadow_h_total_q        <= cfg_shadow_h_total_d;
      cfg_shadow_h_active_start_q <= cfg_shadow_h_active_start_d;
      cfg_shadow_h_active_q       <= cfg_shadow_h_active_d;
      cfg_shadow_v_total_q        <= cfg_shadow_v_total_d;
      cfg_shadow_v_active_start_q <= cfg_shadow_v_active_start_d;
      cfg_shadow_v_active_q       <= cfg_shadow_v_active_d;
      cfg_shadow_cadence_num_q    <= cfg_shadow_cadence_num_d;
      cfg_shadow_cadence_den_q    <= cfg_shadow_cadence_den_d;
      cfg_shadow_prefetch_line_q  <= cfg_shadow_prefetch_line_d;
      cfg_shadow_latch_line_q     <= cfg_shadow_latch_line_d;
      cfg_shadow_bg_color_q       <= cfg_shadow_bg_color_d;
      cfg_shadow_fill_color_q     <= cfg_shadow_fill_color_d;
      cfg_shadow_qos_level_q      <= cfg_shadow_qos_level_d;
      cfg_shadow_qos_wm_q         <= cfg_shadow_qos_wm_d;
      cfg_shadow_hdr0_lo_q        <= cfg_shadow_hdr0_lo_d;
      cfg_shadow_hdr0_hi_q        <= cfg_shadow_hdr0_hi_d;
      cfg_shadow_hdr1_lo_q        <= cfg_shadow_hdr1_lo_d;
      cfg_shadow_hdr1_hi_q        <= cfg_shadow_hdr1_hi_d;
      cfg_shadow_hdr_pitch_q      <= cfg_shadow_hdr_pitch_d;
    end
  end

  // STAGED VALUES
  // The staged values are computed from the next shadow state, not the current one, so that a
  // shadow write completing in the cycle before the latch is still taken by a plain transfer.
  reg [AJG_ADDR_W-1:0] cfg_staged_base_q;
  reg [AJG_ADDR_W-1:0] cfg_staged_hdr_base_q;
  reg cfg_staged_transposed_q;
  reg [AJG_COORD_W-1:0] cfg_staged_out_w_q;
  reg [AJG_COORD_W-1:0] cfg_staged_out_h_q;

  wire [AJG_ADDR_W-1:0] cfg_base_d = cfg_shadow_buf_sel_d ?
      {cfg_shadow_src1_hi_d, cfg_shadow_src1_lo_d} : {cfg_shadow_src0_hi_d, cfg_shadow_src0_lo_d};
  wire [AJG_ADDR_W-1:0] cfg_hdr_base_d = cfg_shadow_buf_sel_d ?
      {cfg_shadow_hdr1_hi_d, cfg_shadow_hdr1_lo_d} : {cfg_shadow_hdr0_hi_d, cfg_shadow_hdr0_lo_d};
  wire cfg_transposed_d = (cfg_shadow_rot_d == AJG_ROT_90) || (cfg_shadow_rot_d == AJG_ROT_270);
  wire [AJG_COORD_W-1:0] cfg_out_w_d = cfg_transposed_d ? cfg_shadow_src_h_d : cfg_shadow_src_w_d;
  wire [AJG_COORD_W-1:0] cfg_out_h_d = cfg_transposed_d ? cfg_shadow_src_w_d : cfg_shadow_src_h_d;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_staged_base_q       <= {AJG_ADDR_W{1'b0}};
      cfg_staged_hdr_base_q   <= {AJG_ADDR_W{1'b0}};
      cfg_staged_transposed_q <= 1'b0;
      cfg_staged_out_w_q      <= {AJG_COORD_W{1'b0}};
      cfg_staged_out_h_q      <= {AJG_COORD_W{1'b0}};
    end else begin
      cfg_staged_base_q       <= cfg_base_d;
      cfg_staged_hdr_base_q   <= cfg_hdr_base_d;
      cfg_staged_transposed_q <= cfg_transposed_d;
      cfg_staged_out_w_q      <= cfg_out_w_d;
      cfg_staged_out_h_q      <= cfg_out_h_d;
    end
  end

  // BAND SKIP
  // The skip is formed from the shadow registers, which gives the same value
  // as a staged copy of the next shadow state. Staging it put the write data
  // path from the APB inputs through the rotation decode and the add.
  wire cfg_band_rising = (cfg_shadow_rot_q == AJG_ROT_0)
      || ((cfg_shadow_rot_q == AJG_ROT_90) && !cfg_shadow_mirror_q)
      || ((cfg_shadow_rot_q == AJG_ROT_270) && cfg_shadow_mirror_q);

  // Only the low four bits of the band coordinate of window line 0 set the skip.
  wire [SKIP_W-1:0] cfg_band_origin = cfg_staged_transposed_q ?
      cfg_shadow_src_x_q[SKIP_W-1:0] : cfg_shadow_src_y_q[SKIP_W-1:0];
  wire [SKIP_W-1:0] cfg_band_size = cfg_staged_transposed_q ?
      cfg_shadow_src_w_q[SKIP_W-1:0] : cfg_shadow_src_h_q[SKIP_W-1:0];
  wire [SKIP_W-1:0] cfg_band_far = cfg_band_origin + cfg_band_size - 1'b1;

  // OUTPUTS
  assign cfg_enable = cfg_enable_q;
  assign cfg_shadow_buf_sel = cfg_shadow_buf_sel_q;
  assign cfg_shadow_lock_mode = cfg_shadow_lock_mode_q;
  assign cfg_shadow_src0_lo = cfg_shadow_src0_lo_q;
  assign cfg_shadow_src0_hi = cfg_shadow_src0_hi_q;
  assign cfg_shadow_src1_lo = cfg_shadow_src1_lo_q;
  assign cfg_shadow_src1_hi = cfg_shadow_src1_hi_q;
  assign cfg_shadow_plane1_offset = cfg_shadow_plane1_offset_q;
  assign cfg_shadow_pitch = cfg_shadow_pitch_q;
  assign cfg_shadow_fmt = cfg_shadow_fmt_q;
  assign cfg_shadow_layout = cfg_shadow_layout_q;
  assign cfg_shadow_rot = cfg_shadow_rot_q;
  assign cfg_shadow_mirror = cfg_shadow_mirror_q;
  assign cfg_shadow_csc_mode = cfg_shadow_csc_mode_q;
  assign cfg_shadow_src_x = cfg_shadow_src_x_q;
  assign cfg_shadow_src_y = cfg_shadow_src_y_q;
  assign cfg_shadow_src_w = cfg_shadow_src_w_q;
  assign cfg_shadow_src_h = cfg_shadow_src_h_q;
  assign cfg_shadow_win_x = cfg_shadow_win_x_q;
  assign cfg_shadow_win_y = cfg_shadow_win_y_q;
  assign cfg_shadow_h_total = cfg_shadow_h_total_q;
  assign cfg_shadow_h_active_start = cfg_shadow_h_active_start_q;
  assign cfg_shadow_h_active = cfg_shadow_h_active_q;
  assign cfg_shadow_v_total = cfg_shadow_v_total_q;
  assign cfg_shadow_v_active_start = cfg_shadow_v_active_start_q;
  assign cfg_shadow_v_active = cfg_shadow_v_active_q;
  assign cfg_shadow_cadence_num = cfg_shadow_cadence_num_q;
  assign cfg_shadow_cadence_den = cfg_shadow_cadence_den_q;
  assign cfg_shadow_prefetch_line = cfg_shadow_prefetch_line_q;
  assign cfg_shadow_latch_line = cfg_shadow_latch_line_q;
  assign cfg_shadow_bg_color = cfg_shadow_bg_color_q;
  assign cfg_shadow_fill_color = cfg_shadow_fill_color_q;
  assign cfg_shadow_qos_level = cfg_shadow_qos_level_q;
  assign cfg_shadow_qos_wm = cfg_shadow_qos_wm_q;
  assign cfg_shadow_hdr0_lo = cfg_shadow_hdr0_lo_q;
  assign cfg_shadow_hdr0_hi = cfg_shadow_hdr0_hi_q;
  assign cfg_shadow_hdr1_lo = cfg_shadow_hdr1_lo_q;
  assign cfg_shadow_hdr1_hi = cfg_shadow_hdr1_hi_q;
  assign cfg_shadow_hdr_pitch = cfg_shadow_hdr_pitch_q;
  assign cfg_staged_base = cfg_staged_base_q;
  assign cfg_staged_hdr_base = cfg_staged_hdr_base_q;
  assign cfg_staged_transposed = cfg_staged_transposed_q;
  assign cfg_staged_out_w = cfg_staged_out_w_q;
  assign cfg_staged_out_h = cfg_staged_out_h_q;
  assign cfg_staged_band_skip = cfg_band_rising ? cfg_band_origin : ~cfg_band_far;

endmodule
