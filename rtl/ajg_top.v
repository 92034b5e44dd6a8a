// Ajuga-DPU rotating scanout engine top level
module ajg_top #(
    parameter MAX_LINE = 2160,
    parameter OVERLAY  = 1
) (
    input wire clk,
    input wire rst_n,

    // APB4 slave
    input  wire        apb_psel,
    input  wire        apb_penable,
    input  wire        apb_pwrite,
    input  wire [11:0] apb_paddr,
    input  wire [31:0] apb_pwdata,
    input  wire [ 3:0] apb_pstrb,
    input  wire [ 2:0] apb_pprot,
    output wire        apb_pready,
    output wire [31:0] apb_prdata,
    output wire        apb_pslverr,

    // AXI4 read address
    output wire        axi_arvalid,
    input  wire        axi_arready,
    output wire [39:0] axi_araddr,
    output wire [ 2:0] axi_arid,
    output wire [ 7:0] axi_arlen,
    output wire [ 2:0] axi_arsize,
    output wire [ 1:0] axi_arburst,
    output wire        axi_arlock,
    output wire [ 3:0] axi_arcache,
    output wire [ 2:0] axi_arprot,
    output wire [ 3:0] axi_arqos,

    // AXI4 read data
    input  wire         axi_rvalid,
    output wire         axi_rready,
    input  wire [  2:0] axi_rid,
    input  wire [255:0] axi_rdata,
    input  wire [  1:0] axi_rresp,
    input  wire         axi_rlast,

    // pixel stream
    output wire        pix_valid,
    output wire [59:0] pix_data,
    output wire        pix_line_start,
    output wire        pix_frame_start,

    // frame lock and interrupt
    input  wire frame_lock_in,
    output wire frame_lock_out,
    output wire irq
);

  `include "ajg_defs.vh"

  localparam SB_AW = $clog2(2 * MAX_LINE);

  // PARAMETER CHECK
  // The two-plane regions need 26 pair strides of words in a bank, which fits from
  // MAX_LINE 72 on. Any other value stops elaboration on a missing module.
  generate
    if ((MAX_LINE < 72) || (MAX_LINE % AJG_SUBBANKS != 0)) begin : g_max_line_unsupported
      ajg_max_line_unsupported u_stop ();
    end
  endgenerate

  // RESETS
  wire                               rst_sync_n;
  wire                               rst_tbl_n;  // table port, asserted on a clock edge

  // ACTIVE CONFIGURATION
  wire                               cfg_enable;
  wire                               cfg_valid;
  wire [                        1:0] cfg_lock_mode;
  wire [             AJG_ADDR_W-1:0] cfg_base;
  wire [           AJG_OFFSET_W-1:0] cfg_plane1_offset;
  wire [            AJG_PITCH_W-1:0] cfg_pitch;
  wire [                        2:0] cfg_fmt;
  wire                               cfg_layout;
  wire [                        1:0] cfg_rot;
  wire                               cfg_mirror;
  wire                               cfg_transposed;
  wire [                        1:0] cfg_csc_mode;
  wire [            AJG_COORD_W-1:0] cfg_src_x;
  wire [            AJG_COORD_W-1:0] cfg_src_y;
  wire [            AJG_COORD_W-1:0] cfg_src_w;
  wire [            AJG_COORD_W-1:0] cfg_src_h;
  wire [            AJG_COORD_W-1:0] cfg_win_x;
  wire [            AJG_COORD_W-1:0] cfg_win_y;
  wire [            AJG_COORD_W-1:0] cfg_out_w;
  wire [            AJG_COORD_W-1:0] cfg_out_h;
  wire [                        3:0] cfg_band_skip;
  wire [             AJG_BAND_W-1:0] cfg_band_last;
  wire [            AJG_COORD_W-1:0] cfg_h_total;
  wire [            AJG_COORD_W-1:0] cfg_h_active_start;
  wire [            AJG_COORD_W-1:0] cfg_h_active;
  wire [            AJG_COORD_W-1:0] cfg_v_total;
  wire [            AJG_COORD_W-1:0] cfg_v_active_start;
  wire [            AJG_COORD_W-1:0] cfg_v_active;
  wire [              AJG_CAD_W-1:0] cfg_cadence_num;
  wire [              AJG_CAD_W-1:0] cfg_cadence_den;
  wire [            AJG_COORD_W-1:0] cfg_prefetch_line;
  wire [            AJG_COORD_W-1:0] cfg_latch_line;
  wire [            AJG_COLOR_W-1:0] cfg_bg_color;
  wire [            AJG_COLOR_W-1:0] cfg_fill_color;
  wire [              AJG_QOS_W-1:0] cfg_qos_level0;
  wire [              AJG_QOS_W-1:0] cfg_qos_level1;
  wire [              AJG_QOS_W-1:0] cfg_qos_level2;
  wire [               AJG_WM_W-1:0] cfg_qos_wm1;
  wire [               AJG_WM_W-1:0] cfg_qos_wm2;

  // OVERLAY CONFIGURATION
  wire                               cfg_ovl_en;
  // Read only by the overlay converter, which OVERLAY = 0 leaves out
  /* verilator lint_off UNUSEDSIGNAL */
  wire                               cfg_ovl_premult;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [      AJG_PLANE_ALPHA_W-1:0] cfg_ovl_alpha;
  wire [             AJG_ADDR_W-1:0] cfg_ovl_base;
  wire [            AJG_PITCH_W-1:0] cfg_ovl_pitch;
  wire [                        2:0] cfg_ovl_fmt;
  wire                               cfg_ovl_layout;
  wire [            AJG_COORD_W-1:0] cfg_ovl_x;
  wire [            AJG_COORD_W-1:0] cfg_ovl_y;
  wire [            AJG_COORD_W-1:0] cfg_ovl_w;
  wire [            AJG_COORD_W-1:0] cfg_ovl_h;
  wire [            AJG_COORD_W-1:0] cfg_ovl_crop_x;
  wire [            AJG_COORD_W-1:0] cfg_ovl_crop_y;
  wire [            AJG_COORD_W-1:0] cfg_ovl_crop_w;
  wire [            AJG_COORD_W-1:0] cfg_ovl_crop_h;
  wire [        AJG_OVL_SHIFT_W-1:0] cfg_ovl_dx;
  wire [        AJG_OVL_SHIFT_W-1:0] cfg_ovl_dy;

  // COMPRESSED LAYOUT CONFIGURATION
  wire                               cfg_compressed;
  wire [             AJG_ADDR_W-1:0] cfg_hdr_base;
  wire [            AJG_PITCH_W-1:0] cfg_hdr_pitch;
  wire                               cfg_ovl_compressed;
  wire [             AJG_ADDR_W-1:0] cfg_ovl_hdr_base;
  wire [            AJG_PITCH_W-1:0] cfg_ovl_hdr_pitch;

  // TIMING EVENTS
  wire                               tgen_running;
  wire                               tgen_locked;
  wire                               tgen_lock_lost;
  wire                               tgen_frame_start;
  wire                               tgen_frame_end;
  wire [            AJG_COORD_W-1:0] tgen_line;
  wire                               tgen_latch;
  wire                               tgen_prefetch;
  wire                               tgen_band_due;
  wire [             AJG_BAND_W-1:0] tgen_band_due_band;
  wire [            AJG_COORD_W-1:0] tgen_band_due_line;
  wire                               tgen_shift_latch;
  wire                               tgen_shift_pair;
  wire [             AJG_BAND_W-1:0] tgen_shift_band;
  wire                               tgen_de;
  wire                               tgen_de_win;
  wire                               tgen_de_line_first;
  wire                               tgen_de_frame_first;
  wire                               tgen_de_frame_last;
  wire                               tgen_de_band_first;
  wire [             AJG_BAND_W-1:0] tgen_de_band;
  wire [                        1:0] tgen_de_ovl;

  // FETCH REQUESTS
  wire                               walk_req_valid;
  wire                               axr_req_ready;
  wire [             AJG_ADDR_W-1:0] walk_req_addr;
  wire [              AJG_LEN_W-1:0] walk_req_len;
  wire                               walk_req_bank;
  wire                               walk_req_plane;
  wire [            AJG_COORD_W-1:0] walk_req_x;
  wire [            AJG_COORD_W-1:0] walk_req_y;
  wire [            AJG_GROUP_W-1:0] walk_req_group;
  wire [             AJG_BAND_W-1:0] walk_req_band;
  wire                               walk_req_last;
  wire                               walk_req_layer;
  wire                               walk_req_hdr;
  wire                               walk_req_comp;
  wire [             AJG_CODE_W-1:0] walk_req_code;
  wire                               walk_band_start;
  wire                               walk_band_bank;
  wire [             AJG_BAND_W-1:0] walk_band_band;
  wire                               walk_idle;
  wire [            AJG_SHIFT_W-1:0] walk_shift_last_dx;
  wire [            AJG_SHIFT_W-1:0] walk_shift_last_dy;
  wire [     2*AJG_BANK_SHIFT_W-1:0] walk_bank_dx;
  wire [     2*AJG_BANK_SHIFT_W-1:0] walk_bank_dy;

  // RETURNED BEATS
  wire                               axr_beat_valid;
  wire                               dec_beat_ready;
  wire [             AJG_BEAT_W-1:0] axr_beat_data;
  wire [                        1:0] axr_beat_resp;
  wire [              AJG_LEN_W-1:0] axr_beat_index;
  wire                               axr_beat_bank;
  wire                               axr_beat_plane;
  wire [            AJG_COORD_W-1:0] axr_beat_x;
  wire [            AJG_COORD_W-1:0] axr_beat_y;
  wire [            AJG_GROUP_W-1:0] axr_beat_group;
  wire                               axr_beat_layer;
  wire [           AJG_AXI_ID_W-1:0] axr_beat_id;
  wire                               axr_beat_comp;
  wire [             AJG_CODE_W-1:0] axr_beat_code;
  wire [             AJG_BAND_W-1:0] axr_beat_band;
  wire [             AJG_ADDR_W-1:0] axr_beat_addr;
  wire                               axr_beat_old;
  wire                               axr_err_valid;
  wire [             AJG_ADDR_W-1:0] axr_err_addr;
  wire [                        1:0] axr_err_resp;
  wire [             AJG_BAND_W-1:0] axr_err_band;
  wire                               axr_err_old;
  wire                               axr_err_layer;
  wire                               axr_err_hdr;
  wire                               axr_idle;

  // HEADER BEATS
  wire                               axr_hdr_valid;
  wire [             AJG_BEAT_W-1:0] axr_hdr_data;
  wire [                        1:0] axr_hdr_resp;
  wire [              AJG_LEN_W-1:0] axr_hdr_index;
  wire [            AJG_COORD_W-1:0] axr_hdr_x;
  wire [            AJG_COORD_W-1:0] axr_hdr_y;
  wire [            AJG_GROUP_W-1:0] axr_hdr_group;
  wire [             AJG_BAND_W-1:0] axr_hdr_band;
  wire                               axr_hdr_layer;
  wire                               axr_hdr_old;

  // DECODED BEATS
  wire                               dec_beat_valid;
  wire                               tbw_beat_ready;
  wire [             AJG_BEAT_W-1:0] dec_beat_data;
  wire [                        1:0] dec_beat_resp;
  wire [              AJG_LEN_W-1:0] dec_beat_index;
  wire                               dec_beat_bank;
  wire                               dec_beat_plane;
  wire [            AJG_COORD_W-1:0] dec_beat_x;
  wire [            AJG_COORD_W-1:0] dec_beat_y;
  wire [            AJG_GROUP_W-1:0] dec_beat_group;
  wire                               dec_beat_layer;
  wire                               dec_err_valid;
  wire [                        1:0] dec_err_cause;
  wire [             AJG_BAND_W-1:0] dec_err_band;
  wire [             AJG_ADDR_W-1:0] dec_err_addr;
  wire                               dec_err_layer;
  wire                               dec_err_old;
  wire                               dec_idle;

  // TRANSPOSE BUFFER WRITE
  wire                               tbw_wr_bank;
  wire                               tbw_wr_layer;
  wire [           AJG_SUBBANKS-1:0] tbw_wr_en;
  wire [     AJG_SUBBANKS*SB_AW-1:0] tbw_wr_addr;
  wire [AJG_SUBBANKS*AJG_WORD_W-1:0] tbw_wr_data;
  wire                               tbw_beat_done;
  wire                               tbw_beat_bank;

  // TRANSPOSE BUFFER READ AND OWNERSHIP
  wire                               trd_rd_bank;
  wire [           AJG_SUBBANKS-1:0] trd_rd_en;
  wire [     AJG_SUBBANKS*SB_AW-1:0] trd_rd_addr;
  wire [AJG_SUBBANKS*AJG_WORD_W-1:0] tbuf_rd_data;
  wire                               trd_bank_take;
  wire                               trd_bank_release;
  wire                               trd_bank;
  wire [                        1:0] tbuf_bank_free;
  wire [                        1:0] tbuf_bank_full;
  wire                               tbuf_band_done;
  wire [             AJG_BAND_W-1:0] tbuf_band_done_band;

  // OVERLAY READ AND OWNERSHIP
  wire                               trd_ovl_rd_bank;
  wire [           AJG_SUBBANKS-1:0] trd_ovl_rd_en;
  wire [     AJG_SUBBANKS*SB_AW-1:0] trd_ovl_rd_addr;
  wire                               trd_ovl_bank_take;
  wire                               trd_ovl_bank_release;
  wire                               trd_ovl_bank;
  // Read only by the overlay reader, which OVERLAY = 0 leaves out
  /* verilator lint_off UNUSEDSIGNAL */
  wire [AJG_SUBBANKS*AJG_WORD_W-1:0] tbuf_ovl_rd_data;
  wire [                        1:0] tbuf_ovl_bank_full;
  /* verilator lint_on UNUSEDSIGNAL */

  // PIXEL PATH
  wire                               trd_pix_valid;
  wire                               trd_pix_empty;
  wire [             AJG_WORD_W-1:0] trd_pix_word0;
  wire [             AJG_WORD_W-1:0] trd_pix_word1;
  wire [           4*AJG_WORD_W-1:0] trd_pix_chroma0;
  wire [           4*AJG_WORD_W-1:0] trd_pix_chroma1;
  wire                               cfg_dg_en;
  wire                               cfg_rg_en;
  wire                               cfg_lut_en;
  wire                               cfg_color_set;
  wire                               cfg_shift_en;
  wire [            AJG_COORD_W-1:0] cfg_shift_max;
  wire [            AJG_SHIFT_W-1:0] cfg_shift_dx;
  wire [            AJG_SHIFT_W-1:0] cfg_shift_dy;
  wire                               cfg_tbl_req;
  wire                               cfg_tbl_write;
  wire [          AJG_TBL_SEL_W-1:0] cfg_tbl_sel;
  wire                               cfg_tbl_set;
  wire [        AJG_TBL_INDEX_W-1:0] cfg_tbl_index;
  wire [        AJG_LUT_ENTRY_W-1:0] cfg_tbl_wdata;
  wire                               clr_tbl_grant;
  wire [        AJG_LUT_ENTRY_W-1:0] clr_tbl_rdata;
  wire                               clr_pix_valid;
  wire                               clr_pix_empty;
  wire [            AJG_COLOR_W-1:0] clr_pix0;
  wire [            AJG_COLOR_W-1:0] clr_pix1;
  wire                               cvt_pix_valid;
  wire                               cvt_pix_empty;
  wire [            AJG_COLOR_W-1:0] cvt_pix0;
  wire [            AJG_COLOR_W-1:0] cvt_pix1;
  // The base converter widens an alpha that the base layer drops
  /* verilator lint_off UNUSEDSIGNAL */
  wire [            AJG_ALPHA_W-1:0] cvt_pix_alpha0;
  wire [            AJG_ALPHA_W-1:0] cvt_pix_alpha1;
  /* verilator lint_on UNUSEDSIGNAL */

  // OVERLAY PIXEL PATH
  wire                               trd_ovl_pix_valid;
  wire                               trd_ovl_pix_empty;
  wire [            AJG_COLOR_W-1:0] cvt_ovl_pix0;
  wire [            AJG_COLOR_W-1:0] cvt_ovl_pix1;
  wire [            AJG_ALPHA_W-1:0] cvt_ovl_alpha0;
  wire [            AJG_ALPHA_W-1:0] cvt_ovl_alpha1;
  wire                               out_crc_valid;
  wire [                       31:0] out_crc;

  // MONITOR
  wire [              AJG_QOS_W-1:0] mon_qos;
  wire                               mon_abort;
  wire [             AJG_BAND_W-1:0] mon_abort_band;
  wire                               mon_flush;
  wire                               mon_fill;
  wire                               mon_frame_done;
  wire                               mon_frame_failed;
  wire                               mon_underflow;
  wire [            AJG_SLACK_W-1:0] mon_min_slack;
  wire [            AJG_SLACK_W-1:0] mon_first_slack;

  ajg_rst_sync u_rst_sync (
      .clk              (clk),
      .rst_n_in         (rst_n),
      .rst_n_out        (rst_sync_n),
      .rst_n_clocked_out(rst_tbl_n)
  );

  ajg_cfg #(
      .MAX_LINE(MAX_LINE),
      .OVERLAY (OVERLAY)
  ) u_cfg (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .rst_tbl_n         (rst_tbl_n),
      .apb_psel          (apb_psel),
      .apb_penable       (apb_penable),
      .apb_pwrite        (apb_pwrite),
      .apb_paddr         (apb_paddr),
      .apb_pwdata        (apb_pwdata),
      .apb_pstrb         (apb_pstrb),
      .apb_pprot         (apb_pprot),
      .apb_pready        (apb_pready),
      .apb_prdata        (apb_prdata),
      .apb_pslverr       (apb_pslverr),
      .tgen_running      (tgen_running),
      .tgen_latch        (tgen_latch),
      .tgen_frame_end    (tgen_frame_end),
      .tgen_locked       (tgen_locked),
      .tgen_lock_lost    (tgen_lock_lost),
      .walk_idle         (walk_idle),
      .axr_idle          (axr_idle),
      .axr_err_valid     (axr_err_valid),
      .axr_err_addr      (axr_err_addr),
      .axr_err_resp      (axr_err_resp),
      .axr_err_band      (axr_err_band),
      .axr_err_old       (axr_err_old),
      .axr_err_layer     (axr_err_layer),
      .axr_err_hdr       (axr_err_hdr),
      .dec_err_valid     (dec_err_valid),
      .dec_err_cause     (dec_err_cause),
      .dec_err_band      (dec_err_band),
      .dec_err_addr      (dec_err_addr),
      .dec_err_layer     (dec_err_layer),
      .dec_err_old       (dec_err_old),
      .dec_idle          (dec_idle),
      .out_crc_valid     (out_crc_valid),
      .out_crc           (out_crc),
      .mon_frame_done    (mon_frame_done),
      .mon_frame_failed  (mon_frame_failed),
      .mon_underflow     (mon_underflow),
      .mon_min_slack     (mon_min_slack),
      .mon_first_slack   (mon_first_slack),
      .walk_shift_last_dx(walk_shift_last_dx),
      .walk_shift_last_dy(walk_shift_last_dy),
      .cfg_enable        (cfg_enable),
      .cfg_valid         (cfg_valid),
      .cfg_lock_mode     (cfg_lock_mode),
      .cfg_base          (cfg_base),
      .cfg_plane1_offset (cfg_plane1_offset),
      .cfg_pitch         (cfg_pitch),
      .cfg_fmt           (cfg_fmt),
      .cfg_layout        (cfg_layout),
      .cfg_rot           (cfg_rot),
      .cfg_mirror        (cfg_mirror),
      .cfg_transposed    (cfg_transposed),
      .cfg_csc_mode      (cfg_csc_mode),
      .cfg_src_x         (cfg_src_x),
      .cfg_src_y         (cfg_src_y),
      .cfg_src_w         (cfg_src_w),
      .cfg_src_h         (cfg_src_h),
      .cfg_win_x         (cfg_win_x),
      .cfg_win_y         (cfg_win_y),
      .cfg_out_w         (cfg_out_w),
      .cfg_out_h         (cfg_out_h),
      .cfg_band_skip     (cfg_band_skip),
      .cfg_band_last     (cfg_band_last),
      .cfg_h_total       (cfg_h_total),
      .cfg_h_active_start(cfg_h_active_start),
      .cfg_h_active      (cfg_h_active),
      .cfg_v_total       (cfg_v_total),
      .cfg_v_active_start(cfg_v_active_start),
      .cfg_v_active      (cfg_v_active),
      .cfg_cadence_num   (cfg_cadence_num),
      .cfg_cadence_den   (cfg_cadence_den),
      .cfg_prefetch_line (cfg_prefetch_line),
      .cfg_latch_line    (cfg_latch_line),
      .cfg_bg_color      (cfg_bg_color),
      .cfg_fill_color    (cfg_fill_color),
      .cfg_qos_level0    (cfg_qos_level0),
      .cfg_qos_level1    (cfg_qos_level1),
      .cfg_qos_level2    (cfg_qos_level2),
      .cfg_qos_wm1       (cfg_qos_wm1),
      .cfg_qos_wm2       (cfg_qos_wm2),
      .cfg_dg_en         (cfg_dg_en),
      .cfg_rg_en         (cfg_rg_en),
      .cfg_lut_en        (cfg_lut_en),
      .cfg_color_set     (cfg_color_set),
      .cfg_shift_en      (cfg_shift_en),
      .cfg_shift_max     (cfg_shift_max),
      .cfg_shift_dx      (cfg_shift_dx),
      .cfg_shift_dy      (cfg_shift_dy),
      .cfg_ovl_en        (cfg_ovl_en),
      .cfg_ovl_premult   (cfg_ovl_premult),
      .cfg_ovl_alpha     (cfg_ovl_alpha),
      .cfg_ovl_base      (cfg_ovl_base),
      .cfg_ovl_pitch     (cfg_ovl_pitch),
      .cfg_ovl_fmt       (cfg_ovl_fmt),
      .cfg_ovl_layout    (cfg_ovl_layout),
      .cfg_ovl_x         (cfg_ovl_x),
      .cfg_ovl_y         (cfg_ovl_y),
      .cfg_ovl_w         (cfg_ovl_w),
      .cfg_ovl_h         (cfg_ovl_h),
      .cfg_ovl_crop_x    (cfg_ovl_crop_x),
      .cfg_ovl_crop_y    (cfg_ovl_crop_y),
      .cfg_ovl_crop_w    (cfg_ovl_crop_w),
      .cfg_ovl_crop_h    (cfg_ovl_crop_h),
      .cfg_ovl_dx        (cfg_ovl_dx),
      .cfg_ovl_dy        (cfg_ovl_dy),
      .cfg_compressed    (cfg_compressed),
      .cfg_hdr_base      (cfg_hdr_base),
      .cfg_hdr_pitch     (cfg_hdr_pitch),
      .cfg_ovl_compressed(cfg_ovl_compressed),
      .cfg_ovl_hdr_base  (cfg_ovl_hdr_base),
      .cfg_ovl_hdr_pitch (cfg_ovl_hdr_pitch),
      .cfg_tbl_req       (cfg_tbl_req),
      .cfg_tbl_write     (cfg_tbl_write),
      .cfg_tbl_sel       (cfg_tbl_sel),
      .cfg_tbl_set       (cfg_tbl_set),
      .cfg_tbl_index     (cfg_tbl_index),
      .cfg_tbl_wdata     (cfg_tbl_wdata),
      .clr_tbl_grant     (clr_tbl_grant),
      .clr_tbl_rdata     (clr_tbl_rdata),
      .irq               (irq)
  );

  ajg_tgen u_tgen (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .cfg_enable         (cfg_enable),
      .cfg_valid          (cfg_valid),
      .cfg_lock_mode      (cfg_lock_mode),
      .cfg_h_total        (cfg_h_total),
      .cfg_h_active_start (cfg_h_active_start),
      .cfg_h_active       (cfg_h_active),
      .cfg_v_total        (cfg_v_total),
      .cfg_v_active_start (cfg_v_active_start),
      .cfg_v_active       (cfg_v_active),
      .cfg_cadence_num    (cfg_cadence_num),
      .cfg_cadence_den    (cfg_cadence_den),
      .cfg_prefetch_line  (cfg_prefetch_line),
      .cfg_latch_line     (cfg_latch_line),
      .cfg_win_x          (cfg_win_x),
      .cfg_win_y          (cfg_win_y),
      .cfg_out_w          (cfg_out_w),
      .cfg_out_h          (cfg_out_h),
      .cfg_band_skip      (cfg_band_skip),
      .cfg_band_last      (cfg_band_last),
      .cfg_ovl_en         (cfg_ovl_en),
      .cfg_ovl_x          (cfg_ovl_x),
      .cfg_ovl_y          (cfg_ovl_y),
      .cfg_ovl_w          (cfg_ovl_w),
      .cfg_ovl_h          (cfg_ovl_h),
      .frame_lock_in      (frame_lock_in),
      .frame_lock_out     (frame_lock_out),
      .tgen_running       (tgen_running),
      .tgen_locked        (tgen_locked),
      .tgen_lock_lost     (tgen_lock_lost),
      .tgen_frame_start   (tgen_frame_start),
      .tgen_frame_end     (tgen_frame_end),
      .tgen_line          (tgen_line),
      .tgen_latch         (tgen_latch),
      .tgen_prefetch      (tgen_prefetch),
      .tgen_band_due      (tgen_band_due),
      .tgen_band_due_band (tgen_band_due_band),
      .tgen_band_due_line (tgen_band_due_line),
      .tgen_shift_latch   (tgen_shift_latch),
      .tgen_shift_pair    (tgen_shift_pair),
      .tgen_shift_band    (tgen_shift_band),
      .tgen_de            (tgen_de),
      .tgen_de_win        (tgen_de_win),
      .tgen_de_line_first (tgen_de_line_first),
      .tgen_de_frame_first(tgen_de_frame_first),
      .tgen_de_frame_last (tgen_de_frame_last),
      .tgen_de_band_first (tgen_de_band_first),
      .tgen_de_band       (tgen_de_band),
      .tgen_de_ovl        (tgen_de_ovl)
  );

  ajg_walk #(
      .OVERLAY (OVERLAY),
      .MAX_LINE(MAX_LINE)
  ) u_walk (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .cfg_base          (cfg_base),
      .cfg_plane1_offset (cfg_plane1_offset),
      .cfg_pitch         (cfg_pitch),
      .cfg_fmt           (cfg_fmt),
      .cfg_layout        (cfg_layout),
      .cfg_rot           (cfg_rot),
      .cfg_mirror        (cfg_mirror),
      .cfg_transposed    (cfg_transposed),
      .cfg_src_x         (cfg_src_x),
      .cfg_src_y         (cfg_src_y),
      .cfg_src_w         (cfg_src_w),
      .cfg_src_h         (cfg_src_h),
      .cfg_band_last     (cfg_band_last),
      .cfg_shift_en      (cfg_shift_en),
      .cfg_shift_max     (cfg_shift_max),
      .cfg_shift_dx      (cfg_shift_dx),
      .cfg_shift_dy      (cfg_shift_dy),
      .cfg_ovl_en        (cfg_ovl_en),
      .cfg_ovl_base      (cfg_ovl_base),
      .cfg_ovl_pitch     (cfg_ovl_pitch),
      .cfg_ovl_fmt       (cfg_ovl_fmt),
      .cfg_ovl_layout    (cfg_ovl_layout),
      .cfg_ovl_crop_x    (cfg_ovl_crop_x),
      .cfg_ovl_crop_y    (cfg_ovl_crop_y),
      .cfg_ovl_crop_w    (cfg_ovl_crop_w),
      .cfg_ovl_crop_h    (cfg_ovl_crop_h),
      .cfg_ovl_dx        (cfg_ovl_dx),
      .cfg_ovl_dy        (cfg_ovl_dy),
      .cfg_compressed    (cfg_compressed),
      .cfg_hdr_base      (cfg_hdr_base),
      .cfg_hdr_pitch     (cfg_hdr_pitch),
      .cfg_ovl_compressed(cfg_ovl_compressed),
      .cfg_ovl_hdr_base  (cfg_ovl_hdr_base),
      .cfg_ovl_hdr_pitch (cfg_ovl_hdr_pitch),
      .tgen_frame_start  (tgen_frame_start),
      .tgen_prefetch     (tgen_prefetch),
      .tgen_shift_latch  (tgen_shift_latch),
      .tgen_shift_pair   (tgen_shift_pair),
      .tgen_shift_band   (tgen_shift_band),
      .mon_abort         (mon_abort),
      .mon_abort_band    (mon_abort_band),
      .tbuf_bank_free    (tbuf_bank_free),
      .axr_hdr_valid     (axr_hdr_valid),
      .axr_hdr_data      (axr_hdr_data),
      .axr_hdr_resp      (axr_hdr_resp),
      .axr_hdr_index     (axr_hdr_index),
      .axr_hdr_x         (axr_hdr_x),
      .axr_hdr_y         (axr_hdr_y),
      .axr_hdr_group     (axr_hdr_group),
      .axr_hdr_band      (axr_hdr_band),
      .axr_hdr_layer     (axr_hdr_layer),
      .axr_hdr_old       (axr_hdr_old),
      .walk_req_valid    (walk_req_valid),
      .axr_req_ready     (axr_req_ready),
      .walk_req_addr     (walk_req_addr),
      .walk_req_len      (walk_req_len),
      .walk_req_bank     (walk_req_bank),
      .walk_req_plane    (walk_req_plane),
      .walk_req_x        (walk_req_x),
      .walk_req_y        (walk_req_y),
      .walk_req_group    (walk_req_group),
      .walk_req_band     (walk_req_band),
      .walk_req_last     (walk_req_last),
      .walk_req_layer    (walk_req_layer),
      .walk_req_hdr      (walk_req_hdr),
      .walk_req_comp     (walk_req_comp),
      .walk_req_code     (walk_req_code),
      .walk_band_start   (walk_band_start),
      .walk_band_bank    (walk_band_bank),
      .walk_band_band    (walk_band_band),
      .walk_idle         (walk_idle),
      .walk_shift_last_dx(walk_shift_last_dx),
      .walk_shift_last_dy(walk_shift_last_dy),
      .walk_bank_dx      (walk_bank_dx),
      .walk_bank_dy      (walk_bank_dy)
  );

  ajg_axr u_axr (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .walk_req_valid  (walk_req_valid),
      .axr_req_ready   (axr_req_ready),
      .walk_req_addr   (walk_req_addr),
      .walk_req_len    (walk_req_len),
      .walk_req_bank   (walk_req_bank),
      .walk_req_plane  (walk_req_plane),
      .walk_req_x      (walk_req_x),
      .walk_req_y      (walk_req_y),
      .walk_req_group  (walk_req_group),
      .walk_req_band   (walk_req_band),
      .walk_req_layer  (walk_req_layer),
      .walk_req_hdr    (walk_req_hdr),
      .walk_req_comp   (walk_req_comp),
      .walk_req_code   (walk_req_code),
      .tgen_frame_start(tgen_frame_start),
      .mon_qos         (mon_qos),
      .axi_arvalid     (axi_arvalid),
      .axi_arready     (axi_arready),
      .axi_araddr      (axi_araddr),
      .axi_arid        (axi_arid),
      .axi_arlen       (axi_arlen),
      .axi_arsize      (axi_arsize),
      .axi_arburst     (axi_arburst),
      .axi_arlock      (axi_arlock),
      .axi_arcache     (axi_arcache),
      .axi_arprot      (axi_arprot),
      .axi_arqos       (axi_arqos),
      .axi_rvalid      (axi_rvalid),
      .axi_rready      (axi_rready),
      .axi_rid         (axi_rid),
      .axi_rdata       (axi_rdata),
      .axi_rresp       (axi_rresp),
      .axi_rlast       (axi_rlast),
      .axr_beat_valid  (axr_beat_valid),
      .dec_beat_ready  (dec_beat_ready),
      .axr_beat_data   (axr_beat_data),
      .axr_beat_resp   (axr_beat_resp),
      .axr_beat_index  (axr_beat_index),
      .axr_beat_bank   (axr_beat_bank),
      .axr_beat_plane  (axr_beat_plane),
      .axr_beat_x      (axr_beat_x),
      .axr_beat_y      (axr_beat_y),
      .axr_beat_group  (axr_beat_group),
      .axr_beat_layer  (axr_beat_layer),
      .axr_beat_id     (axr_beat_id),
      .axr_beat_comp   (axr_beat_comp),
      .axr_beat_code   (axr_beat_code),
      .axr_beat_band   (axr_beat_band),
      .axr_beat_addr   (axr_beat_addr),
      .axr_beat_old    (axr_beat_old),
      .axr_hdr_valid   (axr_hdr_valid),
      .axr_hdr_data    (axr_hdr_data),
      .axr_hdr_resp    (axr_hdr_resp),
      .axr_hdr_index   (axr_hdr_index),
      .axr_hdr_x       (axr_hdr_x),
      .axr_hdr_y       (axr_hdr_y),
      .axr_hdr_group   (axr_hdr_group),
      .axr_hdr_band    (axr_hdr_band),
      .axr_hdr_layer   (axr_hdr_layer),
      .axr_hdr_old     (axr_hdr_old),
      .axr_err_valid   (axr_err_valid),
      .axr_err_addr    (axr_err_addr),
      .axr_err_resp    (axr_err_resp),
      .axr_err_band    (axr_err_band),
      .axr_err_old     (axr_err_old),
      .axr_err_layer   (axr_err_layer),
      .axr_err_hdr     (axr_err_hdr),
      .axr_idle        (axr_idle)
  );

  ajg_dec u_dec (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .cfg_fmt       (cfg_fmt),
      .cfg_ovl_fmt   (cfg_ovl_fmt),
      .axr_beat_valid(axr_beat_valid),
      .dec_beat_ready(dec_beat_ready),
      .axr_beat_data (axr_beat_data),
      .axr_beat_resp (axr_beat_resp),
      .axr_beat_index(axr_beat_index),
      .axr_beat_bank (axr_beat_bank),
      .axr_beat_plane(axr_beat_plane),
      .axr_beat_x    (axr_beat_x),
      .axr_beat_y    (axr_beat_y),
      .axr_beat_group(axr_beat_group),
      .axr_beat_layer(axr_beat_layer),
      .axr_beat_id   (axr_beat_id),
      .axr_beat_comp (axr_beat_comp),
      .axr_beat_code (axr_beat_code),
      .axr_beat_band (axr_beat_band),
      .axr_beat_addr (axr_beat_addr),
      .axr_beat_old  (axr_beat_old),
      .dec_beat_valid(dec_beat_valid),
      .tbw_beat_ready(tbw_beat_ready),
      .dec_beat_data (dec_beat_data),
      .dec_beat_resp (dec_beat_resp),
      .dec_beat_index(dec_beat_index),
      .dec_beat_bank (dec_beat_bank),
      .dec_beat_plane(dec_beat_plane),
      .dec_beat_x    (dec_beat_x),
      .dec_beat_y    (dec_beat_y),
      .dec_beat_group(dec_beat_group),
      .dec_beat_layer(dec_beat_layer),
      .dec_err_valid (dec_err_valid),
      .dec_err_cause (dec_err_cause),
      .dec_err_band  (dec_err_band),
      .dec_err_addr  (dec_err_addr),
      .dec_err_layer (dec_err_layer),
      .dec_err_old   (dec_err_old),
      .dec_idle      (dec_idle)
  );

  ajg_tbw #(
      .MAX_LINE(MAX_LINE),
      .OVERLAY (OVERLAY)
  ) u_tbw (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .cfg_fmt       (cfg_fmt),
      .cfg_layout    (cfg_layout),
      .cfg_rot       (cfg_rot),
      .cfg_mirror    (cfg_mirror),
      .cfg_transposed(cfg_transposed),
      .cfg_src_x     (cfg_src_x),
      .cfg_src_y     (cfg_src_y),
      .cfg_src_w     (cfg_src_w),
      .cfg_src_h     (cfg_src_h),
      .cfg_ovl_en    (cfg_ovl_en),
      .cfg_ovl_fmt   (cfg_ovl_fmt),
      .cfg_ovl_layout(cfg_ovl_layout),
      .cfg_ovl_crop_x(cfg_ovl_crop_x),
      .cfg_ovl_crop_y(cfg_ovl_crop_y),
      .cfg_ovl_crop_w(cfg_ovl_crop_w),
      .cfg_ovl_crop_h(cfg_ovl_crop_h),
      .cfg_ovl_dx    (cfg_ovl_dx),
      .cfg_ovl_dy    (cfg_ovl_dy),
      .dec_beat_valid(dec_beat_valid),
      .tbw_beat_ready(tbw_beat_ready),
      .dec_beat_data (dec_beat_data),
      .dec_beat_resp (dec_beat_resp),
      .dec_beat_index(dec_beat_index),
      .dec_beat_bank (dec_beat_bank),
      .dec_beat_plane(dec_beat_plane),
      .dec_beat_x    (dec_beat_x),
      .dec_beat_y    (dec_beat_y),
      .dec_beat_group(dec_beat_group),
      .dec_beat_layer(dec_beat_layer),
      .walk_bank_dx  (walk_bank_dx),
      .walk_bank_dy  (walk_bank_dy),
      .tbw_wr_bank   (tbw_wr_bank),
      .tbw_wr_layer  (tbw_wr_layer),
      .tbw_wr_en     (tbw_wr_en),
      .tbw_wr_addr   (tbw_wr_addr),
      .tbw_wr_data   (tbw_wr_data),
      .tbw_beat_done (tbw_beat_done),
      .tbw_beat_bank (tbw_beat_bank)
  );

  ajg_tbuf #(
      .MAX_LINE(MAX_LINE),
      .OVERLAY (OVERLAY)
  ) u_tbuf (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .walk_band_start     (walk_band_start),
      .walk_band_bank      (walk_band_bank),
      .walk_band_band      (walk_band_band),
      .walk_req_valid      (walk_req_valid),
      .axr_req_ready       (axr_req_ready),
      .walk_req_bank       (walk_req_bank),
      .walk_req_len        (walk_req_len),
      .walk_req_last       (walk_req_last),
      .walk_req_hdr        (walk_req_hdr),
      .walk_req_comp       (walk_req_comp),
      .mon_abort           (mon_abort),
      .mon_abort_band      (mon_abort_band),
      .mon_flush           (mon_flush),
      .cfg_ovl_en          (cfg_ovl_en),
      .tbw_wr_bank         (tbw_wr_bank),
      .tbw_wr_layer        (tbw_wr_layer),
      .tbw_wr_en           (tbw_wr_en),
      .tbw_wr_addr         (tbw_wr_addr),
      .tbw_wr_data         (tbw_wr_data),
      .tbw_beat_done       (tbw_beat_done),
      .tbw_beat_bank       (tbw_beat_bank),
      .trd_rd_bank         (trd_rd_bank),
      .trd_rd_en           (trd_rd_en),
      .trd_rd_addr         (trd_rd_addr),
      .tbuf_rd_data        (tbuf_rd_data),
      .trd_bank_take       (trd_bank_take),
      .trd_bank_release    (trd_bank_release),
      .trd_bank            (trd_bank),
      .trd_ovl_rd_bank     (trd_ovl_rd_bank),
      .trd_ovl_rd_en       (trd_ovl_rd_en),
      .trd_ovl_rd_addr     (trd_ovl_rd_addr),
      .tbuf_ovl_rd_data    (tbuf_ovl_rd_data),
      .trd_ovl_bank_take   (trd_ovl_bank_take),
      .trd_ovl_bank_release(trd_ovl_bank_release),
      .trd_ovl_bank        (trd_ovl_bank),
      .tbuf_bank_free      (tbuf_bank_free),
      .tbuf_bank_full      (tbuf_bank_full),
      .tbuf_ovl_bank_full  (tbuf_ovl_bank_full),
      .tbuf_band_done      (tbuf_band_done),
      .tbuf_band_done_band (tbuf_band_done_band)
  );

  ajg_trd #(
      .MAX_LINE(MAX_LINE)
  ) u_trd (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .cfg_fmt         (cfg_fmt),
      .cfg_layout      (cfg_layout),
      .cfg_rot         (cfg_rot),
      .cfg_mirror      (cfg_mirror),
      .cfg_transposed  (cfg_transposed),
      .cfg_src_x       (cfg_src_x),
      .cfg_src_y       (cfg_src_y),
      .cfg_src_w       (cfg_src_w),
      .cfg_src_h       (cfg_src_h),
      .cfg_out_w       (cfg_out_w),
      .cfg_out_h       (cfg_out_h),
      .cfg_band_skip   (cfg_band_skip),
      .cfg_band_last   (cfg_band_last),
      .cfg_layer_en    (1'b1),
      .tgen_frame_start(tgen_frame_start),
      .tgen_de_win     (tgen_de_win),
      .mon_flush       (mon_flush),
      .tbuf_bank_full  (tbuf_bank_full),
      .trd_bank_take   (trd_bank_take),
      .trd_bank_release(trd_bank_release),
      .trd_bank        (trd_bank),
      .trd_rd_bank     (trd_rd_bank),
      .trd_rd_en       (trd_rd_en),
      .trd_rd_addr     (trd_rd_addr),
      .tbuf_rd_data    (tbuf_rd_data),
      .trd_pix_valid   (trd_pix_valid),
      .trd_pix_empty   (trd_pix_empty),
      .trd_pix_word0   (trd_pix_word0),
      .trd_pix_word1   (trd_pix_word1),
      .trd_pix_chroma0 (trd_pix_chroma0),
      .trd_pix_chroma1 (trd_pix_chroma1)
  );

  ajg_cvt #(
      .UNPREMULT(0)
  ) u_cvt (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .cfg_fmt        (cfg_fmt),
      .cfg_csc_mode   (cfg_csc_mode),
      .cfg_premult    (1'b0),
      .trd_pix_valid  (trd_pix_valid),
      .trd_pix_empty  (trd_pix_empty),
      .trd_pix_word0  (trd_pix_word0),
      .trd_pix_word1  (trd_pix_word1),
      .trd_pix_chroma0(trd_pix_chroma0),
      .trd_pix_chroma1(trd_pix_chroma1),
      .cvt_pix_valid  (cvt_pix_valid),
      .cvt_pix_empty  (cvt_pix_empty),
      .cvt_pix0       (cvt_pix0),
      .cvt_pix1       (cvt_pix1),
      .cvt_pix_alpha0 (cvt_pix_alpha0),
      .cvt_pix_alpha1 (cvt_pix_alpha1)
  );

  // OVERLAY READER AND CONVERTER
  // The overlay reader takes the overlay's format and layout with the base layer's geometry.
  // Without the overlay, clr and mon see a transparent overlay that is never empty.
  generate
    if (OVERLAY != 0) begin : g_overlay
      wire [  AJG_WORD_W-1:0] trd_ovl_pix_word0;
      wire [  AJG_WORD_W-1:0] trd_ovl_pix_word1;
      wire [4*AJG_WORD_W-1:0] trd_ovl_pix_chroma0;
      wire [4*AJG_WORD_W-1:0] trd_ovl_pix_chroma1;
      // The overlay pair travels with the base pair, so clr takes valid and empty from the base
      // converter alone.
      /* verilator lint_off UNUSEDSIGNAL */
      wire                    cvt_ovl_pix_valid;
      wire                    cvt_ovl_pix_empty;
      /* verilator lint_on UNUSEDSIGNAL */

      ajg_trd #(
          .MAX_LINE(MAX_LINE)
      ) u_trd_ovl (
          .clk             (clk),
          .rst_n           (rst_sync_n),
          .cfg_fmt         (cfg_ovl_fmt),
          .cfg_layout      (cfg_ovl_layout),
          .cfg_rot         (cfg_rot),
          .cfg_mirror      (cfg_mirror),
          .cfg_transposed  (cfg_transposed),
          .cfg_src_x       (cfg_src_x),
          .cfg_src_y       (cfg_src_y),
          .cfg_src_w       (cfg_src_w),
          .cfg_src_h       (cfg_src_h),
          .cfg_out_w       (cfg_out_w),
          .cfg_out_h       (cfg_out_h),
          .cfg_band_skip   (cfg_band_skip),
          .cfg_band_last   (cfg_band_last),
          .cfg_layer_en    (cfg_ovl_en),
          .tgen_frame_start(tgen_frame_start),
          .tgen_de_win     (tgen_de_win),
          .mon_flush       (mon_flush),
          .tbuf_bank_full  (tbuf_ovl_bank_full),
          .trd_bank_take   (trd_ovl_bank_take),
          .trd_bank_release(trd_ovl_bank_release),
          .trd_bank        (trd_ovl_bank),
          .trd_rd_bank     (trd_ovl_rd_bank),
          .trd_rd_en       (trd_ovl_rd_en),
          .trd_rd_addr     (trd_ovl_rd_addr),
          .tbuf_rd_data    (tbuf_ovl_rd_data),
          .trd_pix_valid   (trd_ovl_pix_valid),
          .trd_pix_empty   (trd_ovl_pix_empty),
          .trd_pix_word0   (trd_ovl_pix_word0),
          .trd_pix_word1   (trd_ovl_pix_word1),
          .trd_pix_chroma0 (trd_ovl_pix_chroma0),
          .trd_pix_chroma1 (trd_ovl_pix_chroma1)
      );

      ajg_cvt #(
          .UNPREMULT(1)
      ) u_cvt_ovl (
          .clk            (clk),
          .rst_n          (rst_sync_n),
          .cfg_fmt        (cfg_ovl_fmt),
          .cfg_csc_mode   (AJG_CSC_709_LIMITED),
          .cfg_premult    (cfg_ovl_premult),
          .trd_pix_valid  (trd_ovl_pix_valid),
          .trd_pix_empty  (trd_ovl_pix_empty),
          .trd_pix_word0  (trd_ovl_pix_word0),
          .trd_pix_word1  (trd_ovl_pix_word1),
          .trd_pix_chroma0(trd_ovl_pix_chroma0),
          .trd_pix_chroma1(trd_ovl_pix_chroma1),
          .cvt_pix_valid  (cvt_ovl_pix_valid),
          .cvt_pix_empty  (cvt_ovl_pix_empty),
          .cvt_pix0       (cvt_ovl_pix0),
          .cvt_pix1       (cvt_ovl_pix1),
          .cvt_pix_alpha0 (cvt_ovl_alpha0),
          .cvt_pix_alpha1 (cvt_ovl_alpha1)
      );
    end else begin : g_no_overlay
      assign trd_ovl_rd_bank = 1'b0;
      assign trd_ovl_rd_en = {AJG_SUBBANKS{1'b0}};
      assign trd_ovl_rd_addr = {(AJG_SUBBANKS * SB_AW) {1'b0}};
      assign trd_ovl_bank_take = 1'b0;
      assign trd_ovl_bank_release = 1'b0;
      assign trd_ovl_bank = 1'b0;
      assign trd_ovl_pix_valid = 1'b0;
      assign trd_ovl_pix_empty = 1'b0;
      assign cvt_ovl_pix0 = {AJG_COLOR_W{1'b0}};
      assign cvt_ovl_pix1 = {AJG_COLOR_W{1'b0}};
      assign cvt_ovl_alpha0 = {AJG_ALPHA_W{1'b0}};
      assign cvt_ovl_alpha1 = {AJG_ALPHA_W{1'b0}};
    end
  endgenerate

  ajg_clr #(
      .OVERLAY(OVERLAY)
  ) u_clr (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .rst_tbl_n     (rst_tbl_n),
      .cfg_dg_en     (cfg_dg_en),
      .cfg_rg_en     (cfg_rg_en),
      .cfg_lut_en    (cfg_lut_en),
      .cfg_color_set (cfg_color_set),
      .cfg_ovl_en    (cfg_ovl_en),
      .cfg_ovl_alpha (cfg_ovl_alpha),
      .cfg_tbl_req   (cfg_tbl_req),
      .cfg_tbl_write (cfg_tbl_write),
      .cfg_tbl_sel   (cfg_tbl_sel),
      .cfg_tbl_set   (cfg_tbl_set),
      .cfg_tbl_index (cfg_tbl_index),
      .cfg_tbl_wdata (cfg_tbl_wdata),
      .clr_tbl_grant (clr_tbl_grant),
      .clr_tbl_rdata (clr_tbl_rdata),
      .cvt_pix_valid (cvt_pix_valid),
      .cvt_pix_empty (cvt_pix_empty),
      .cvt_pix0      (cvt_pix0),
      .cvt_pix1      (cvt_pix1),
      .tgen_de_ovl   (tgen_de_ovl),
      .cvt_ovl_pix0  (cvt_ovl_pix0),
      .cvt_ovl_pix1  (cvt_ovl_pix1),
      .cvt_ovl_alpha0(cvt_ovl_alpha0),
      .cvt_ovl_alpha1(cvt_ovl_alpha1),
      .clr_pix_valid (clr_pix_valid),
      .clr_pix_empty (clr_pix_empty),
      .clr_pix0      (clr_pix0),
      .clr_pix1      (clr_pix1)
  );

  ajg_out u_out (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .cfg_bg_color       (cfg_bg_color),
      .cfg_fill_color     (cfg_fill_color),
      .tgen_latch         (tgen_latch),
      .tgen_de            (tgen_de),
      .tgen_de_win        (tgen_de_win),
      .tgen_de_line_first (tgen_de_line_first),
      .tgen_de_frame_first(tgen_de_frame_first),
      .tgen_de_frame_last (tgen_de_frame_last),
      .mon_fill           (mon_fill),
      .clr_pix_valid      (clr_pix_valid),
      .clr_pix_empty      (clr_pix_empty),
      .clr_pix0           (clr_pix0),
      .clr_pix1           (clr_pix1),
      .pix_valid          (pix_valid),
      .pix_data           (pix_data),
      .pix_line_start     (pix_line_start),
      .pix_frame_start    (pix_frame_start),
      .out_crc_valid      (out_crc_valid),
      .out_crc            (out_crc)
  );

  ajg_mon u_mon (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .cfg_enable         (cfg_enable),
      .cfg_v_active_start (cfg_v_active_start),
      .cfg_win_y          (cfg_win_y),
      .cfg_band_skip      (cfg_band_skip),
      .cfg_band_last      (cfg_band_last),
      .cfg_qos_level0     (cfg_qos_level0),
      .cfg_qos_level1     (cfg_qos_level1),
      .cfg_qos_level2     (cfg_qos_level2),
      .cfg_qos_wm1        (cfg_qos_wm1),
      .cfg_qos_wm2        (cfg_qos_wm2),
      .tgen_frame_start   (tgen_frame_start),
      .tgen_frame_end     (tgen_frame_end),
      .tgen_line          (tgen_line),
      .tgen_latch         (tgen_latch),
      .tgen_prefetch      (tgen_prefetch),
      .tgen_band_due      (tgen_band_due),
      .tgen_band_due_band (tgen_band_due_band),
      .tgen_band_due_line (tgen_band_due_line),
      .tgen_de            (tgen_de),
      .tgen_de_win        (tgen_de_win),
      .tgen_de_band_first (tgen_de_band_first),
      .tgen_de_band       (tgen_de_band),
      .tbuf_band_done     (tbuf_band_done),
      .tbuf_band_done_band(tbuf_band_done_band),
      .trd_pix_valid      (trd_pix_valid),
      .trd_pix_empty      (trd_pix_empty),
      .trd_ovl_pix_valid  (trd_ovl_pix_valid),
      .trd_ovl_pix_empty  (trd_ovl_pix_empty),
      .axr_err_valid      (axr_err_valid),
      .axr_err_band       (axr_err_band),
      .axr_err_old        (axr_err_old),
      .dec_err_valid      (dec_err_valid),
      .dec_err_band       (dec_err_band),
      .dec_err_old        (dec_err_old),
      .mon_qos            (mon_qos),
      .mon_abort          (mon_abort),
      .mon_abort_band     (mon_abort_band),
      .mon_flush          (mon_flush),
      .mon_fill           (mon_fill),
      .mon_frame_done     (mon_frame_done),
      .mon_frame_failed   (mon_frame_failed),
      .mon_underflow      (mon_underflow),
      .mon_min_slack      (mon_min_slack),
      .mon_first_slack    (mon_first_slack)
  );

endmodule
