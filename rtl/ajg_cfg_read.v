// Read words and read mux of the register block
module ajg_cfg_read (
    cfg_addr,
    tgen_running,
    tgen_locked,
    walk_shift_last_dx,
    walk_shift_last_dy,
    cfg_enable,
    cfg_int_enable,
    cfg_active_buf_sel,
    cfg_pending,
    cfg_rejected,
    cfg_reject_cause,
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
    cfg_idle,
    cfg_frame_failed,
    cfg_min_slack,
    cfg_first_slack,
    cfg_frame_count,
    cfg_frame_crc,
    cfg_underflow_count,
    cfg_err_valid,
    cfg_err_resp,
    cfg_err_band,
    cfg_err_old,
    cfg_err_layer,
    cfg_err_cause,
    cfg_err_addr,
    cfg_int_status,
    cfg_color_ctrl_word,
    cfg_color_table_word,
    cfg_color_index_word,
    cfg_color_data_word,
    cfg_color_data_b_word,
    cfg_shift_word,
    cfg_shift_ctrl_word,
    cfg_ovl_word,
    cfg_read_word,
    cfg_read_mapped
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
  localparam QOS_LEVEL_W = 3 * AJG_QOS_W;
  localparam QOS_WM_W = 2 * AJG_WM_W;
  localparam UNDERFLOW_W = 16;
  localparam CAPS_W = 16;
  localparam SHIFT_DX_MSB = AJG_SHIFT_DX_LSB + AJG_SHIFT_W - 1;
  localparam SHIFT_DY_MSB = AJG_SHIFT_DY_LSB + AJG_SHIFT_W - 1;
  localparam [CAPS_W-1:0] CAPS_MAX_LINE = MAX_LINE[CAPS_W-1:0];
  localparam CAPS_OVERLAY = (OVERLAY != 0);

  input [11:0] cfg_addr;
  input tgen_running;
  input tgen_locked;
  input [AJG_SHIFT_W-1:0] walk_shift_last_dx;
  input [AJG_SHIFT_W-1:0] walk_shift_last_dy;
  input cfg_enable;
  input [AJG_INTS-1:0] cfg_int_enable;
  input cfg_active_buf_sel;
  input cfg_pending;
  input cfg_rejected;
  input [AJG_CHECKS-1:0] cfg_reject_cause;
  input cfg_shadow_buf_sel;
  input [LOCK_W-1:0] cfg_shadow_lock_mode;
  input [WORD_W-1:0] cfg_shadow_src0_lo;
  input [BASE_HI_W-1:0] cfg_shadow_src0_hi;
  input [WORD_W-1:0] cfg_shadow_src1_lo;
  input [BASE_HI_W-1:0] cfg_shadow_src1_hi;
  input [AJG_OFFSET_W-1:0] cfg_shadow_plane1_offset;
  input [AJG_PITCH_W-1:0] cfg_shadow_pitch;
  input [FMT_W-1:0] cfg_shadow_fmt;
  input [LAYOUT_W-1:0] cfg_shadow_layout;
  input [ROT_W-1:0] cfg_shadow_rot;
  input cfg_shadow_mirror;
  input [CSC_W-1:0] cfg_shadow_csc_mode;
  input [AJG_COORD_W-1:0] cfg_shadow_src_x;
  input [AJG_COORD_W-1:0] cfg_shadow_src_y;
  input [AJG_COORD_W-1:0] cfg_shadow_src_w;
  input [AJG_COORD_W-1:0] cfg_shadow_src_h;
  input [AJG_COORD_W-1:0] cfg_shadow_win_x;
  input [AJG_COORD_W-1:0] cfg_shadow_win_y;
  input [AJG_COORD_W-1:0] cfg_shadow_h_total;
  input [AJG_COORD_W-1:0] cfg_shadow_h_active_start;
  input [AJG_COORD_W-1:0] cfg_shadow_h_active;
  input [AJG_COORD_W-1:0] cfg_shadow_v_total;
  input [AJG_COORD_W-1:0] cfg_shadow_v_active_start;
  input [AJG_COORD_W-1:0] cfg_shadow_v_active;
  input [AJG_CAD_W-1:0] cfg_shadow_cadence_num;
  input [AJG_CAD_W-1:0] cfg_shadow_cadence_den;
  input [AJG_COORD_W-1:0] cfg_shadow_prefetch_line;
  input [AJG_COORD_W-1:0] cfg_shadow_latch_line;
  input [AJG_COLOR_W-1:0] cfg_shadow_bg_color;
  input [AJG_COLOR_W-1:0] cfg_shadow_fill_color;
  input [QOS_LEVEL_W-1:0] cfg_shadow_qos_level;
  input [QOS_WM_W-1:0] cfg_shadow_qos_wm;
  input [WORD_W-1:0] cfg_shadow_hdr0_lo;
  input [BASE_HI_W-1:0] cfg_shadow_hdr0_hi;
  input [WORD_W-1:0] cfg_shadow_hdr1_lo;
  input [BASE_HI_W-1:0] cfg_shadow_hdr1_hi;
  input [AJG_PITCH_W-1:0] cfg_shadow_hdr_pitch;
  input cfg_idle;
  input cfg_frame_failed;
  input [AJG_SLACK_W-1:0] cfg_min_slack;
  input [AJG_SLACK_W-1:0] cfg_first_slack;
  input [WORD_W-1:0] cfg_frame_count;
  input [WORD_W-1:0] cfg_frame_crc;
  input [UNDERFLOW_W-1:0] cfg_underflow_count;
  input cfg_err_valid;
  input [RESP_W-1:0] cfg_err_resp;
  input [AJG_BAND_W-1:0] cfg_err_band;
  input cfg_err_old;
  input cfg_err_layer;
  input [CAUSE_W-1:0] cfg_err_cause;
  input [AJG_ADDR_W-1:0] cfg_err_addr;
  input [AJG_INTS-1:0] cfg_int_status;
  input [WORD_W-1:0] cfg_color_ctrl_word;
  input [WORD_W-1:0] cfg_color_table_word;
  input [WORD_W-1:0] cfg_color_index_word;
  input [WORD_W-1:0] cfg_color_data_word;
  input [WORD_W-1:0] cfg_color_data_b_word;
  input [WORD_W-1:0] cfg_shift_word;
  input [WORD_W-1:0] cfg_shift_ctrl_word;
  input [WORD_W-1:0] cfg_ovl_word;
  output [WORD_W-1:0] cfg_read_word;
  output cfg_read_mapped;

  // READ WORDS
  reg [WORD_W-1:0] cfg_ctrl_word;
  reg [WORD_W-1:0] cfg_status_word;
  reg [WORD_W-1:0] cfg_err_info_word;
  reg [WORD_W-1:0] cfg_rot_word;
  reg [WORD_W-1:0] cfg_shift_status_word;

  always @(*) begin
    cfg_ctrl_word = {WORD_W{1'b0}};
    cfg_ctrl_word[AJG_CTRL_ENABLE] = cfg_enable;
    cfg_ctrl_word[AJG_CTRL_BUF_SEL] = cfg_shadow_buf_sel;
    cfg_ctrl_word[AJG_CTRL_LOCK_MSB:AJG_CTRL_LOCK_LSB] = cfg_shadow_lock_mode;

    cfg_status_word = {WORD_W{1'b0}};
    cfg_status_word[AJG_STATUS_ACTIVE_BUF] = cfg_active_buf_sel;
    cfg_status_word[AJG_STATUS_COMMIT_PENDING] = cfg_pending;
    cfg_status_word[AJG_STATUS_COMMIT_REJECT] = cfg_rejected;
    cfg_status_word[AJG_STATUS_IDLE] = cfg_idle;
    cfg_status_word[AJG_STATUS_LOCKED] = tgen_locked;
    cfg_status_word[AJG_STATUS_FRAME_FAILED] = cfg_frame_failed;
    cfg_status_word[AJG_STATUS_RUNNING] = tgen_running;
    cfg_status_word[AJG_STATUS_CAUSE_MSB:AJG_STATUS_CAUSE_LSB] = cfg_reject_cause;

    cfg_err_info_word = {WORD_W{1'b0}};
    cfg_err_info_word[AJG_ERR_RESP_MSB:AJG_ERR_RESP_LSB] = cfg_err_resp;
    cfg_err_info_word[AJG_ERR_BAND_MSB:AJG_ERR_BAND_LSB] = cfg_err_band;
    cfg_err_info_word[AJG_ERR_OLD_FRAME] = cfg_err_old;
    cfg_err_info_word[AJG_ERR_LAYER] = cfg_err_layer;
    cfg_err_info_word[AJG_ERR_CAUSE_MSB:AJG_ERR_CAUSE_LSB] = cfg_err_cause;
    cfg_err_info_word[AJG_ERR_VALID] = cfg_err_valid;

    cfg_rot_word = {WORD_W{1'b0}};
    cfg_rot_word[AJG_ROT_MSB:AJG_ROT_LSB] = cfg_shadow_rot;
    cfg_rot_word[AJG_ROT_MIRROR] = cfg_shadow_mirror;

    cfg_shift_status_word = {WORD_W{1'b0}};
    cfg_shift_status_word[SHIFT_DX_MSB:AJG_SHIFT_DX_LSB] = walk_shift_last_dx;
    cfg_shift_status_word[SHIFT_DY_MSB:AJG_SHIFT_DY_LSB] = walk_shift_last_dy;
  end

  // READ MUX
  reg [WORD_W-1:0] cfg_read_data;
  reg cfg_mapped;

  always @(*) begin
    cfg_read_data = {WORD_W{1'b0}};
    cfg_mapped = 1'b1;
    case (cfg_addr)
      AJG_REG_ID: cfg_read_data = {AJG_ID_MAGIC, AJG_ID_VERSION};
      AJG_REG_CAPS: begin
        cfg_read_data[CAPS_W-1:0] = CAPS_MAX_LINE;
        cfg_read_data[AJG_CAPS_OVERLAY] = CAPS_OVERLAY;
      end
      AJG_REG_CTRL: cfg_read_data = cfg_ctrl_word;
      AJG_REG_COMMIT: cfg_read_data[0] = cfg_pending;
      AJG_REG_STATUS: cfg_read_data = cfg_status_word;
      AJG_REG_INT_STATUS: cfg_read_data[AJG_INTS-1:0] = cfg_int_status;
      AJG_REG_INT_ENABLE: cfg_read_data[AJG_INTS-1:0] = cfg_int_enable;
      AJG_REG_ERR_INFO: cfg_read_data = cfg_err_info_word;
      AJG_REG_ERR_ADDR_LO: cfg_read_data = cfg_err_addr[WORD_W-1:0];
      AJG_REG_ERR_ADDR_HI: cfg_read_data[BASE_HI_W-1:0] = cfg_err_addr[AJG_ADDR_W-1:WORD_W];
      AJG_REG_FRAME_CRC: cfg_read_data = cfg_frame_crc;
      AJG_REG_UNDERFLOW_COUNT: cfg_read_data[UNDERFLOW_W-1:0] = cfg_underflow_count;
      AJG_REG_MIN_SLACK: cfg_read_data[AJG_SLACK_W-1:0] = cfg_min_slack;
      AJG_REG_FIRST_SLACK: cfg_read_data[AJG_SLACK_W-1:0] = cfg_first_slack;
      AJG_REG_FRAME_COUNT: cfg_read_data = cfg_frame_count;
      AJG_REG_SRC0_BASE_LO: cfg_read_data = cfg_shadow_src0_lo;
      AJG_REG_SRC0_BASE_HI: cfg_read_data[BASE_HI_W-1:0] = cfg_shadow_src0_hi;
      AJG_REG_SRC1_BASE_LO: cfg_read_data = cfg_shadow_src1_lo;
      AJG_REG_SRC1_BASE_HI: cfg_read_data[BASE_HI_W-1:0] = cfg_shadow_src1_hi;
      AJG_REG_PLANE1_OFFSET: cfg_read_data[AJG_OFFSET_W-1:0] = cfg_shadow_plane1_offset;
      AJG_REG_PITCH: cfg_read_data[AJG_PITCH_W-1:0] = cfg_shadow_pitch;
      AJG_REG_FMT: cfg_read_data[FMT_W-1:0] = cfg_shadow_fmt;
      AJG_REG_LAYOUT: cfg_read_data[LAYOUT_W-1:0] = cfg_shadow_layout;
      AJG_REG_ROT: cfg_read_data = cfg_rot_word;
      AJG_REG_CSC_MODE: cfg_read_data[CSC_W-1:0] = cfg_shadow_csc_mode;
      AJG_REG_SRC_X: cfg_read_data[AJG_COORD_W-1:0] = cfg_shadow_src_x;
      AJG_REG_SRC_Y: cfg_read_data[AJG_COORD_W-1:0] = cfg_shadow_src_y;
      AJG_REG_SRC_W: cfg_read_data[AJG_COORD_W-1:0] = cfg_shadow_src_w;
      AJG_REG_SRC_H: cfg_read_data[AJG_COORD_W-1:0] = cfg_shadow_src_h;
      AJG_REG_WIN_X: cfg_read_data[AJG_COORD_W-1:0] = cfg_shadow_win_x;
      AJG_REG_WIN_Y: cfg_read_data[AJG_COORD_W-1:0] = cfg_shadow_win_y;
      AJG_REG_H_TOTAL: cfg_read_data[AJG_COORD_W-1:0] = cfg_shadow_h_total;
      AJG_REG_H_ACTIVE_START: cfg_read_data[AJG_COORD_W-1:0] = cfg_shadow_h_active_start;
      AJG_REG_H_ACTIVE: cfg_read_data[AJG_COORD_W-1:0] = cfg_shadow_h_active;
      AJG_REG_V_TOTAL: cfg_read_data[AJG_COORD_W-1:0] = cfg_shadow_v_total;
      AJG_REG_V_ACTIVE_START: cfg_read_data[AJG_COORD_W-1:0] = cfg_shadow_v_active_start;
      AJG_REG_V_ACTIVE: cfg_read_data[AJG_COORD_W-1:0] = cfg_shadow_v_active;
      AJG_REG_CADENCE_NUM: cfg_read_data[AJG_CAD_W-1:0] = cfg_shadow_cadence_num;
      AJG_REG_CADENCE_DEN: cfg_read_data[AJG_CAD_W-1:0] = cfg_shadow_cadence_den;
      AJG_REG_PREFETCH_LINE: cfg_read_data[AJG_COORD_W-1:0] = cfg_shadow_prefetch_line;
      AJG_REG_LATCH_LINE: cfg_read_data[AJG_COORD_W-1:0] = cfg_shadow_latch_line;
      AJG_REG_BG_COLOR: cfg_read_data[AJG_COLOR_W-1:0] = cfg_shadow_bg_color;
      AJG_REG_FILL_COLOR: cfg_read_data[AJG_COLOR_W-1:0] = cfg_shadow_fill_color;
      AJG_REG_QOS_LEVEL: cfg_read_data[QOS_LEVEL_W-1:0] = cfg_shadow_qos_level;
      AJG_REG_QOS_WM: cfg_read_data[QOS_WM_W-1:0] = cfg_shadow_qos_wm;
      AJG_REG_COLOR_CTRL: cfg_read_data = cfg_color_ctrl_word;
      AJG_REG_COLOR_TABLE: cfg_read_data = cfg_color_table_word;
      AJG_REG_COLOR_INDEX: cfg_read_data = cfg_color_index_word;
      AJG_REG_COLOR_DATA: cfg_read_data = cfg_color_data_word;
      AJG_REG_COLOR_DATA_B: cfg_read_data = cfg_color_data_b_word;
      AJG_REG_SHIFT: cfg_read_data = cfg_shift_word;
      AJG_REG_SHIFT_CTRL: cfg_read_data = cfg_shift_ctrl_word;
      AJG_REG_SHIFT_STATUS: cfg_read_data = cfg_shift_status_word;
      AJG_REG_OVL_CTRL: cfg_read_data = cfg_ovl_word;
      AJG_REG_OVL_BASE_LO: cfg_read_data = cfg_ovl_word;
      AJG_REG_OVL_BASE_HI: cfg_read_data = cfg_ovl_word;
      AJG_REG_OVL_PITCH: cfg_read_data = cfg_ovl_word;
      AJG_REG_OVL_FMT: cfg_read_data = cfg_ovl_word;
      AJG_REG_OVL_LAYOUT: cfg_read_data = cfg_ovl_word;
      AJG_REG_OVL_SRC_X: cfg_read_data = cfg_ovl_word;
      AJG_REG_OVL_SRC_Y: cfg_read_data = cfg_ovl_word;
      AJG_REG_OVL_X: cfg_read_data = cfg_ovl_word;
      AJG_REG_OVL_Y: cfg_read_data = cfg_ovl_word;
      AJG_REG_OVL_W: cfg_read_data = cfg_ovl_word;
      AJG_REG_OVL_H: cfg_read_data = cfg_ovl_word;
      AJG_REG_HDR0_BASE_LO: cfg_read_data = cfg_shadow_hdr0_lo;
      AJG_REG_HDR0_BASE_HI: cfg_read_data[BASE_HI_W-1:0] = cfg_shadow_hdr0_hi;
      AJG_REG_HDR1_BASE_LO: cfg_read_data = cfg_shadow_hdr1_lo;
      AJG_REG_HDR1_BASE_HI: cfg_read_data[BASE_HI_W-1:0] = cfg_shadow_hdr1_hi;
      AJG_REG_HDR_PITCH: cfg_read_data[AJG_PITCH_W-1:0] = cfg_shadow_hdr_pitch;
      AJG_REG_OVL_HDR_BASE_LO: cfg_read_data = cfg_ovl_word;
      AJG_REG_OVL_HDR_BASE_HI: cfg_read_data = cfg_ovl_word;
      AJG_REG_OVL_HDR_PITCH: cfg_read_data = cfg_ovl_word;
      default: cfg_mapped = 1'b0;
    endcase
  end

  // OUTPUTS
  assign cfg_read_word   = cfg_read_data;
  assign cfg_read_mapped = cfg_mapped;

endmodule
