// Proof harness for the color, shift and overlay settings and the table port of ajg_cfg
module ajg_cfg_formal (
    input logic clk,
    input logic rst_n,
    input logic apb_psel,
    input logic apb_penable,
    input logic apb_pwrite,
    input logic [11:0] apb_paddr,
    input logic [31:0] apb_pwdata,
    input logic [3:0] apb_pstrb,
    input logic [2:0] apb_pprot,
    input logic tgen_running,
    input logic tgen_latch,
    input logic tgen_locked,
    input logic tgen_lock_lost,
    input logic walk_idle,
    input logic axr_idle,
    input logic dec_idle,
    input logic clr_tbl_grant,
    input logic [38:0] clr_tbl_rdata,
    input logic [15:0] walk_shift_last_dx,
    input logic [15:0] walk_shift_last_dy
);

  `include "ajg_defs.vh"
  `include "ajg_regmap.vh"

  localparam logic [7:0] DG_LAST = AJG_DG_POINTS - 1;
  localparam logic [7:0] RG_LAST = AJG_RG_POINTS - 1;
  localparam logic [4:0] NODE_LAST = AJG_LUT_NODES - 1;

  logic apb_pready;
  logic [31:0] apb_prdata;
  logic apb_pslverr;
  logic cfg_dg_en;
  logic cfg_rg_en;
  logic cfg_lut_en;
  logic cfg_color_set;
  logic cfg_tbl_req;
  logic cfg_tbl_write;
  logic [AJG_TBL_SEL_W-1:0] cfg_tbl_sel;
  logic cfg_tbl_set;
  logic [AJG_TBL_INDEX_W-1:0] cfg_tbl_index;
  logic [AJG_LUT_ENTRY_W-1:0] cfg_tbl_wdata;
  logic cfg_shift_en;
  logic [AJG_COORD_W-1:0] cfg_shift_max;
  logic [AJG_SHIFT_W-1:0] cfg_shift_dx;
  logic [AJG_SHIFT_W-1:0] cfg_shift_dy;
  logic cfg_ovl_en;
  logic cfg_ovl_premult;
  logic [AJG_PLANE_ALPHA_W-1:0] cfg_ovl_alpha;
  logic rst_sync_n;
  logic rst_tbl_n;

  // RESETS
  // Both come from the block's synchronizer, so the table port runs on for
  // two edges after the reset falls and is released with the rest.
  ajg_rst_sync u_rst_sync (
      .clk              (clk),
      .rst_n_in         (rst_n),
      .rst_n_out        (rst_sync_n),
      .rst_n_clocked_out(rst_tbl_n)
  );

  // UNIT
  // Frame results, AXI errors and decode errors are held quiet, because nothing proved here
  // depends on them.
  ajg_cfg #(
      .MAX_LINE(512)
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
      .tgen_frame_end    (1'b0),
      .tgen_locked       (tgen_locked),
      .tgen_lock_lost    (tgen_lock_lost),
      .walk_idle         (walk_idle),
      .axr_idle          (axr_idle),
      .axr_err_valid     (1'b0),
      .axr_err_addr      ('0),
      .axr_err_resp      (2'b00),
      .axr_err_band      ('0),
      .axr_err_old       (1'b0),
      .axr_err_layer     (1'b0),
      .axr_err_hdr       (1'b0),
      .dec_err_valid     (1'b0),
      .dec_err_cause     (2'b00),
      .dec_err_band      ('0),
      .dec_err_addr      ('0),
      .dec_err_layer     (1'b0),
      .dec_err_old       (1'b0),
      .dec_idle          (dec_idle),
      .out_crc_valid     (1'b0),
      .out_crc           ('0),
      .mon_frame_done    (1'b0),
      .mon_frame_failed  (1'b0),
      .mon_underflow     (1'b0),
      .mon_min_slack     ('0),
      .mon_first_slack   ('0),
      .walk_shift_last_dx(walk_shift_last_dx),
      .walk_shift_last_dy(walk_shift_last_dy),
      .cfg_enable        (),
      .cfg_valid         (),
      .cfg_lock_mode     (),
      .cfg_base          (),
      .cfg_plane1_offset (),
      .cfg_pitch         (),
      .cfg_fmt           (),
      .cfg_layout        (),
      .cfg_rot           (),
      .cfg_mirror        (),
      .cfg_transposed    (),
      .cfg_csc_mode      (),
      .cfg_src_x         (),
      .cfg_src_y         (),
      .cfg_src_w         (),
      .cfg_src_h         (),
      .cfg_win_x         (),
      .cfg_win_y         (),
      .cfg_out_w         (),
      .cfg_out_h         (),
      .cfg_band_skip     (),
      .cfg_band_last     (),
      .cfg_h_total       (),
      .cfg_h_active_start(),
      .cfg_h_active      (),
      .cfg_v_total       (),
      .cfg_v_active_start(),
      .cfg_v_active      (),
      .cfg_cadence_num   (),
      .cfg_cadence_den   (),
      .cfg_prefetch_line (),
      .cfg_latch_line    (),
      .cfg_bg_color      (),
      .cfg_fill_color    (),
      .cfg_qos_level0    (),
      .cfg_qos_level1    (),
      .cfg_qos_level2    (),
      .cfg_qos_wm1       (),
      .cfg_qos_wm2       (),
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
      .cfg_ovl_base      (),
      .cfg_ovl_pitch     (),
      .cfg_ovl_fmt       (),
      .cfg_ovl_layout    (),
      .cfg_ovl_x         (),
      .cfg_ovl_y         (),
      .cfg_ovl_w         (),
      .cfg_ovl_h         (),
      .cfg_ovl_crop_x    (),
      .cfg_ovl_crop_y    (),
      .cfg_ovl_crop_w    (),
      .cfg_ovl_crop_h    (),
      .cfg_ovl_dx        (),
      .cfg_ovl_dy        (),
      .cfg_compressed    (),
      .cfg_hdr_base      (),
      .cfg_hdr_pitch     (),
      .cfg_ovl_compressed(),
      .cfg_ovl_hdr_base  (),
      .cfg_ovl_hdr_pitch (),
      .cfg_tbl_req       (cfg_tbl_req),
      .cfg_tbl_write     (cfg_tbl_write),
      .cfg_tbl_sel       (cfg_tbl_sel),
      .cfg_tbl_set       (cfg_tbl_set),
      .cfg_tbl_index     (cfg_tbl_index),
      .cfg_tbl_wdata     (cfg_tbl_wdata),
      .clr_tbl_grant     (clr_tbl_grant),
      .clr_tbl_rdata     (clr_tbl_rdata),
      .irq               ()
  );

  // The commit state and the free check results are taken from the unit. Everything else is
  // modelled from the ports.
  wire pending = u_cfg.cfg_pending;
  wire [AJG_CHECKS-1:0] check_current = u_cfg.cfg_check_current;
  wire accept = u_cfg.u_commit.cfg_commit_accept;
  wire latched = u_cfg.cfg_int_status[AJG_INT_LATCHED];
  wire rejected_int = u_cfg.cfg_int_status[AJG_INT_COMMIT_REJECT];

  // The first cycle is always in reset.
  logic started_q = 1'b0;
  always_ff @(posedge clk) started_q <= 1'b1;
  always_comb if (!started_q) assume (!rst_n);

  // PREVIOUS CYCLE
  logic past_valid_q = 1'b0;
  logic rst_sync_n_p;
  logic psel_p;
  logic penable_p;
  logic pready_p;
  logic pwrite_p;
  logic [11:0] paddr_p;
  logic [31:0] pwdata_p;
  logic [3:0] pstrb_p;
  logic running_p;
  logic latch_p;
  logic pending_p;
  logic [AJG_CHECKS-1:0] check_current_p;
  logic accept_p;
  logic latched_p;
  logic [3:0] active_p;
  logic [3:0] shadow_p;
  logic req_p;
  logic grant_p;
  logic [AJG_TBL_INDEX_W+AJG_TBL_SEL_W+2:0] fields_p;
  logic [AJG_LUT_ENTRY_W-1:0] wdata_p;
  logic [13:0] shift_active_p;
  logic [13:0] shift_shadow_p;
  logic [9:0] ovl_active_p;
  logic [9:0] ovl_shadow_p;

  wire [3:0] active = {cfg_color_set, cfg_lut_en, cfg_rg_en, cfg_dg_en};
  wire [AJG_TBL_INDEX_W+AJG_TBL_SEL_W+2:0] fields = {
    cfg_tbl_write, cfg_tbl_sel, cfg_tbl_set, cfg_tbl_index
  };
  logic [3:0] shadow_q;
  logic [13:0] shift_shadow_q;  // {SHIFT_MAX, SHIFT_EN}
  wire [13:0] shift_active = {cfg_shift_max, cfg_shift_en};
  logic [9:0] ovl_shadow_q;  // {PLANE_ALPHA, PREMULT, OVL_EN}
  wire [9:0] ovl_active = {cfg_ovl_alpha, cfg_ovl_premult, cfg_ovl_en};

  always_ff @(posedge clk) begin
    past_valid_q <= 1'b1;
    rst_sync_n_p <= rst_sync_n;
    psel_p <= apb_psel;
    penable_p <= apb_penable;
    pready_p <= apb_pready;
    pwrite_p <= apb_pwrite;
    paddr_p <= apb_paddr;
    pwdata_p <= apb_pwdata;
    pstrb_p <= apb_pstrb;
    running_p <= tgen_running;
    latch_p <= tgen_latch;
    pending_p <= pending;
    check_current_p <= check_current;
    accept_p <= accept;
    latched_p <= latched;
    active_p <= active;
    shadow_p <= shadow_q;
    req_p <= cfg_tbl_req;
    grant_p <= clr_tbl_grant;
    fields_p <= fields;
    wdata_p <= cfg_tbl_wdata;
    shift_active_p <= shift_active;
    shift_shadow_p <= shift_shadow_q;
    ovl_active_p <= ovl_active;
    ovl_shadow_p <= ovl_shadow_q;
  end

  // APB MASTER RULES
  // A setup cycle is followed by the access phase, and the access phase holds its transfer
  // until PREADY, also through a reset.
  wire hold_p = psel_p && (!penable_p || !pready_p);

  always_comb begin
    if (!past_valid_q) begin
      assume (!apb_penable);
    end else begin
      if (apb_penable) assume (apb_psel && hold_p);
      if (hold_p) begin
        assume (apb_psel && apb_penable);
        assume (apb_pwrite == pwrite_p && apb_paddr == paddr_p);
        assume (apb_pwdata == pwdata_p && apb_pstrb == pstrb_p);
      end
    end
  end

  // clr grants only a presented access.
  always_comb if (clr_tbl_grant) assume (cfg_tbl_req);

  // REGISTER MODELS
  wire [11:0] word_addr = {apb_paddr[11:2], 2'b00};
  wire done = apb_psel && apb_penable && apb_pready;
  wire color_access = apb_psel && apb_penable && word_addr == AJG_REG_COLOR_DATA;
  wire [31:0] wmask = {{8{apb_pstrb[3]}}, {8{apb_pstrb[2]}}, {8{apb_pstrb[1]}}, {8{apb_pstrb[0]}}};
  wire [31:0] wset = apb_pwdata & wmask;

  logic [2:0] table_q;
  logic table_set_q;
  logic [31:0] index_q;  // bits 7:0, 12:8 and 20:16
  logic [12:0] data_b_q;
  logic [31:0] shift_q;
  logic port_wait_q;  // the access phase was already running last cycle
  logic port_read_q;  // a read was granted last cycle
  logic out_of_reset_q;  // low in the first cycle after a reset
  logic port_held_q;  // the access was held through a reset

  wire write_done = done && apb_pwrite;
  wire [3:0] ctrl_bits = {
    apb_pwdata[AJG_COLOR_SET],
    apb_pwdata[AJG_COLOR_LUT_EN],
    apb_pwdata[AJG_COLOR_RG_EN],
    apb_pwdata[AJG_COLOR_DG_EN]
  };
  wire [31:0] index_mask = 32'h001F1FFF & wmask;

  wire table_dg = table_q <= AJG_TBL_DG_B;
  wire table_rg = table_q >= AJG_TBL_RG_R && table_q <= AJG_TBL_RG_B;
  wire table_lut = table_q == AJG_TBL_LUT;
  wire [7:0] point = index_q[7:0];
  wire [4:0] node_r = index_q[4:0];
  wire [4:0] node_g = index_q[12:8];
  wire [4:0] node_b = index_q[20:16];

  logic index_bad;
  always_comb begin
    if (table_lut) index_bad = node_r > NODE_LAST || node_g > NODE_LAST || node_b > NODE_LAST;
    else if (table_dg) index_bad = point > DG_LAST;
    else if (table_rg) index_bad = point > RG_LAST;
    else index_bad = 1'b1;
  end

  wire stage_on = (table_dg && cfg_dg_en) || (table_rg && cfg_rg_en) || (table_lut && cfg_lut_en);
  wire refused = index_bad || port_held_q || (table_set_q == cfg_color_set && stage_on);
  wire port_first = color_access && !port_wait_q;

  logic [31:0] index_next;
  always_comb begin
    index_next = index_q;
    if (table_lut) begin
      index_next[4:0] = node_r == NODE_LAST ? 5'd0 : node_r + 5'd1;
      if (node_r == NODE_LAST) index_next[12:8] = node_g == NODE_LAST ? 5'd0 : node_g + 5'd1;
      if (node_r == NODE_LAST && node_g == NODE_LAST)
        index_next[20:16] = node_b == NODE_LAST ? 5'd0 : node_b + 5'd1;
    end else begin
      index_next[7:0] = point == (table_rg ? RG_LAST : DG_LAST) ? 8'd0 : point + 8'd1;
    end
  end

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      shadow_q <= 4'd0;
      table_q <= 3'd0;
      table_set_q <= 1'b0;
      index_q <= 32'd0;
      data_b_q <= 13'd0;
      shift_q <= 32'd0;
      shift_shadow_q <= 14'd0;
      ovl_shadow_q <= 10'd0;
      port_wait_q <= 1'b0;
      port_read_q <= 1'b0;
      out_of_reset_q <= 1'b0;
      port_held_q <= 1'b0;
    end else begin
      if (write_done && word_addr == AJG_REG_COLOR_CTRL && apb_pstrb[0]) shadow_q <= ctrl_bits;
      if (write_done && word_addr == AJG_REG_SHIFT) shift_q <= (shift_q & ~wmask) | wset;
      if (write_done && word_addr == AJG_REG_SHIFT_CTRL) begin
        if (apb_pstrb[0]) shift_shadow_q[0] <= apb_pwdata[AJG_SHIFT_CTRL_EN];
        if (apb_pstrb[2]) shift_shadow_q[8:1] <= apb_pwdata[23:16];
        if (apb_pstrb[3]) shift_shadow_q[13:9] <= apb_pwdata[28:24];
      end
      if (write_done && word_addr == AJG_REG_OVL_CTRL) begin
        if (apb_pstrb[0]) ovl_shadow_q[1:0] <= apb_pwdata[1:0];
        if (apb_pstrb[1]) ovl_shadow_q[9:2] <= apb_pwdata[15:8];
      end
      if (write_done && word_addr == AJG_REG_COLOR_TABLE) begin
        if (apb_pstrb[0]) table_q <= apb_pwdata[2:0];
        if (apb_pstrb[1]) table_set_q <= apb_pwdata[AJG_COLOR_TABLE_SET];
      end
      if (write_done && word_addr == AJG_REG_COLOR_INDEX) begin
        index_q <= (index_q & ~index_mask) | (apb_pwdata & index_mask);
      end else if (color_access && apb_pready && !apb_pslverr) begin
        index_q <= index_next;
      end
      if (write_done && word_addr == AJG_REG_COLOR_DATA_B) begin
        if (apb_pstrb[0]) data_b_q[7:0] <= apb_pwdata[7:0];
        if (apb_pstrb[1]) data_b_q[12:8] <= apb_pwdata[12:8];
      end else if (port_read_q && table_lut) begin
        data_b_q <= clr_tbl_rdata[38:26];
      end
      port_wait_q <= color_access && !apb_pready;
      port_read_q <= cfg_tbl_req && clr_tbl_grant && !cfg_tbl_write;
      out_of_reset_q <= 1'b1;
      port_held_q <= port_first && !out_of_reset_q;
    end
  end

  // ENTRY LAYOUT
  logic [38:0] entry_written;
  logic [31:0] entry_read;
  logic [31:0] register_read;

  always_comb begin
    entry_written = '0;
    entry_read = '0;
    if (table_lut) begin
      entry_written = {data_b_q, apb_pwdata[28:16], apb_pwdata[12:0]};
      entry_read = {3'd0, clr_tbl_rdata[25:13], 3'd0, clr_tbl_rdata[12:0]};
    end else if (table_rg) begin
      entry_written[12:0] = apb_pwdata[12:0];
      entry_read[12:0] = clr_tbl_rdata[12:0];
    end else begin
      entry_written[16:0] = apb_pwdata[16:0];
      entry_read[16:0] = clr_tbl_rdata[16:0];
    end

    case (word_addr)
      AJG_REG_COLOR_CTRL: register_read = {27'd0, shadow_q[3], 1'b0, shadow_q[2:0]};
      AJG_REG_COLOR_TABLE: register_read = {23'd0, table_set_q, 5'd0, table_q};
      AJG_REG_COLOR_INDEX: register_read = index_q;
      AJG_REG_COLOR_DATA_B: register_read = {19'd0, data_b_q};
      AJG_REG_SHIFT: register_read = shift_q;
      AJG_REG_SHIFT_CTRL: register_read = {3'd0, shift_shadow_q[13:1], 15'd0, shift_shadow_q[0]};
      AJG_REG_SHIFT_STATUS: register_read = {walk_shift_last_dy, walk_shift_last_dx};
      AJG_REG_OVL_CTRL: register_read = {16'd0, ovl_shadow_q[9:2], 6'd0, ovl_shadow_q[1:0]};
      default: register_read = apb_prdata;
    endcase
  end

  wire port_decide = color_access && port_wait_q && !port_read_q;
  wire [14:0] index_packed = table_lut ? {node_b, node_g, node_r} : {7'd0, point};

  wire check_now = rst_sync_n && past_valid_q;
  wire due_p = rst_sync_n_p && pending_p && (latch_p || !running_p);
  wire apply_p = due_p && check_current_p == '0;
  wire fail_p = due_p && check_current_p != '0;

  // FAILED APPLY
  // A commit whose checks fail at the apply changes no setting, sets no LATCHED and is reported
  // as rejected with the failed checks.
  always_comb begin
    if (check_now && fail_p) begin
      a_fail_keeps_settings :
      assert (active == active_p && shift_active == shift_active_p && ovl_active == ovl_active_p);
      a_fail_not_pending : assert (!pending || accept_p);
      a_fail_no_latched : assert (!latched || latched_p);
      a_fail_reported :
      assert (u_cfg.cfg_rejected && u_cfg.cfg_reject_cause == check_current_p && rejected_int);
    end
  end

  // COLOR SETTINGS
  // The enables and SET change only in the cycle after an apply, and then take the shadow
  // value, so a frame always runs on one set.
  always_comb begin
    if (check_now) begin
      if (active != active_p) a_active_changes_at_apply : assert (apply_p);
      if (apply_p) a_active_takes_shadow : assert (active == shadow_p);
      if (running_p && !(latch_p && pending_p))
        a_active_held_in_frame : assert (active == active_p);
    end
  end

  // SHIFT REGISTERS
  // SHIFT acts from the cycle after its write, and SHIFT_CTRL reaches the unit only through an
  // apply, like the color settings.
  always_comb begin
    if (rst_sync_n) a_shift_live : assert ({cfg_shift_dy, cfg_shift_dx} == shift_q);
    if (check_now) begin
      if (shift_active != shift_active_p) a_shift_changes_at_apply : assert (apply_p);
      if (apply_p) a_shift_takes_shadow : assert (shift_active == shift_shadow_p);
    end
    if (rst_sync_n && done && word_addr >= AJG_REG_SHIFT && word_addr <= AJG_REG_SHIFT_STATUS)
      a_shift_mapped : assert (!apb_pslverr);
    if (rst_sync_n && done && word_addr >= AJG_REG_OVL_CTRL && word_addr <= AJG_REG_OVL_H)
      a_ovl_mapped : assert (!apb_pslverr);
    if (rst_sync_n && done && word_addr > AJG_REG_SHIFT_STATUS && word_addr < AJG_REG_OVL_CTRL)
      a_gap_unmapped : assert (apb_pslverr);
    if (rst_sync_n && done && word_addr >= AJG_REG_HDR0_BASE_LO && word_addr <= AJG_REG_OVL_HDR_PITCH)
      a_hdr_mapped : assert (!apb_pslverr);
    if (rst_sync_n && done && word_addr > AJG_REG_OVL_HDR_PITCH) a_past_map : assert (apb_pslverr);
  end

  // OVERLAY CONTROL
  // OVL_CTRL reaches the unit only through an apply, like the color settings, so a frame keeps
  // one overlay enable, mode and plane alpha.
  always_comb begin
    if (check_now) begin
      if (ovl_active != ovl_active_p) a_ovl_changes_at_apply : assert (apply_p);
      if (apply_p) a_ovl_takes_shadow : assert (ovl_active == ovl_shadow_p);
    end
  end

  // TABLE PORT
  always_comb begin
    if (rst_sync_n) begin
      if (cfg_tbl_req) a_req_not_refused : assert (!refused);
      if (cfg_tbl_req) a_req_in_decision : assert (port_decide);
      if (!color_access) a_no_wait_elsewhere : assert (apb_pready);
      if (apb_pslverr) a_pslverr_with_pready : assert (apb_psel && apb_penable && apb_pready);
      if (port_first) a_first_waits : assert (!apb_pready && !cfg_tbl_req);
      if (port_decide && refused)
        a_refused_done : assert (apb_pready && apb_pslverr && !cfg_tbl_req);
      if (port_decide && !refused) a_presented : assert (cfg_tbl_req);
      if (cfg_tbl_req)
        a_write_done : assert (apb_pready == (clr_tbl_grant && cfg_tbl_write) && !apb_pslverr);
      if (port_read_q) a_read_done : assert (color_access && apb_pready && !apb_pslverr);
      if (cfg_tbl_req) begin
        a_req_fields :
        assert (cfg_tbl_write == apb_pwrite && cfg_tbl_sel == table_q &&
                cfg_tbl_set == table_set_q && cfg_tbl_index == index_packed);
      end
    end
    if (check_now && rst_sync_n_p && req_p && !grant_p)
      a_req_held : assert (cfg_tbl_req || apb_pslverr);
    if (check_now && rst_sync_n_p && req_p && !grant_p && cfg_tbl_req)
      a_req_stable : assert (fields == fields_p && cfg_tbl_wdata == wdata_p);
    if (rst_sync_n && cfg_tbl_req && cfg_tbl_write)
      a_req_wdata : assert (cfg_tbl_wdata == entry_written);
    if (rst_sync_n && port_read_q) a_read_data : assert (apb_prdata == entry_read);
    if (rst_sync_n && done && !apb_pwrite) a_read_registers : assert (apb_prdata == register_read);
    if (!rst_sync_n) a_pready_in_reset : assert (!apb_pready);
    // Only an access granted in the cycle in which the reset falls reaches the RAMs.
    if (past_valid_q && !rst_sync_n && !rst_sync_n_p) a_no_req_in_reset : assert (!cfg_tbl_req);
  end

  // REACHABILITY
  always_comb begin
    if (check_now) begin
      c_refused_enabled : cover (port_decide && !index_bad && !port_held_q && refused);
      c_refused_index : cover (port_decide && table_rg && point == RG_LAST + 8'd1);
      c_wait_then_write :
      cover (req_p && !grant_p && cfg_tbl_req && clr_tbl_grant && cfg_tbl_write);
      c_read_done : cover (port_read_q && table_lut);
      c_lut_carry :
      cover (color_access && apb_pready && !apb_pslverr && table_lut && node_r == NODE_LAST &&
             node_g == NODE_LAST);
      c_set_flip_at_latch : cover (active[3] != active_p[3] && running_p);
      c_held_refused : cover (port_decide && port_held_q);
      c_shift_partial : cover (write_done && word_addr == AJG_REG_SHIFT && apb_pstrb == 4'b0110);
      c_shift_en_in_frame : cover (shift_active[0] && !shift_active_p[0] && running_p);
      c_ovl_en_in_frame : cover (ovl_active[0] && !ovl_active_p[0] && running_p);
      c_fail_at_latch : cover (fail_p && running_p && shadow_p != active_p);
    end
  end

endmodule
