// APB, commit and status checks for the register block
module ajg_cfg_chk #(
    parameter int ACTIVE_W = 441,
    parameter int OVERLAY  = 1
) (
    input logic                clk,
    input logic                rst_n,
    input logic                apb_psel,
    input logic                apb_penable,
    input logic                apb_pwrite,
    input logic [        11:0] apb_paddr,
    input logic [        31:0] apb_pwdata,
    input logic [         3:0] apb_pstrb,
    input logic                apb_pready,
    input logic                apb_pslverr,
    input logic                tgen_running,
    input logic                tgen_latch,
    input logic                tgen_lock_lost,
    input logic                walk_idle,
    input logic                axr_idle,
    input logic                axr_err_valid,
    input logic                out_crc_valid,
    input logic                mon_frame_done,
    input logic                mon_underflow,
    input logic                irq,
    input logic                cfg_valid,
    input logic [        15:0] check_current,
    input logic [        15:0] check_cause,
    input logic                commit_accept,
    input logic                commit_reject,
    input logic                apply,
    input logic                pending,
    input logic                rejected,
    input logic [        15:0] reject_cause,
    input logic [ACTIVE_W-1:0] active,
    input logic [ACTIVE_W-1:0] active_next,
    input logic [         7:0] int_status,
    input logic [         7:0] int_enable,
    input logic                idle,
    input logic                count_clear,
    input logic [        15:0] underflow_count,
    input logic [        31:0] frame_count,
    input logic                err_clear,
    input logic                err_valid,
    input logic [        39:0] err_addr,
    input logic [        31:0] apb_prdata,
    input logic                cfg_dg_en,
    input logic                cfg_rg_en,
    input logic                cfg_lut_en,
    input logic                cfg_color_set,
    input logic                cfg_tbl_req,
    input logic                cfg_tbl_write,
    input logic [         2:0] cfg_tbl_sel,
    input logic                cfg_tbl_set,
    input logic [        14:0] cfg_tbl_index,
    input logic [        38:0] cfg_tbl_wdata,
    input logic                clr_tbl_grant,
    input logic [        38:0] clr_tbl_rdata,
    input logic [        31:0] color_ctrl,
    input logic [        31:0] color_table,
    input logic [        31:0] color_index,
    input logic [        31:0] color_data_b,
    input logic                shadow_shift_en,
    input logic [        12:0] shadow_shift_max,
    input logic                cfg_shift_en,
    input logic [        12:0] cfg_shift_max,
    input logic [        15:0] cfg_shift_dx,
    input logic [        15:0] cfg_shift_dy,
    input logic [        15:0] walk_shift_last_dx,
    input logic [        15:0] walk_shift_last_dy,
    input logic                axr_err_layer,
    input logic                err_layer,
    input logic                axr_err_hdr,
    input logic [         1:0] axr_err_resp,
    input logic [         7:0] axr_err_band,
    input logic                dec_err_valid,
    input logic [         1:0] dec_err_cause,
    input logic [         7:0] dec_err_band,
    input logic [        39:0] dec_err_addr,
    input logic                dec_err_layer,
    input logic                dec_err_old,
    input logic                dec_idle,
    input logic [         1:0] err_cause,
    input logic [         1:0] err_resp,
    input logic [         7:0] err_band,
    input logic                err_old,
    input logic                shadow_transposed,
    input logic [        12:0] shadow_src_w,
    input logic [        12:0] shadow_src_h,
    input logic [        12:0] shadow_v_active_start,
    input logic [        12:0] shadow_win_y,
    input logic [        12:0] shadow_prefetch_line,
    input logic [         1:0] cfg_rot,
    input logic                cfg_mirror,
    input logic [        12:0] cfg_src_x,
    input logic [        12:0] cfg_src_y,
    input logic [        12:0] cfg_src_w,
    input logic [        12:0] cfg_src_h,
    input logic                cfg_ovl_en,
    input logic                cfg_ovl_premult,
    input logic [         7:0] cfg_ovl_alpha,
    input logic [        39:0] cfg_ovl_base,
    input logic [        15:0] cfg_ovl_pitch,
    input logic [         2:0] cfg_ovl_fmt,
    input logic                cfg_ovl_layout,
    input logic [        12:0] cfg_ovl_x,
    input logic [        12:0] cfg_ovl_y,
    input logic [        12:0] cfg_ovl_w,
    input logic [        12:0] cfg_ovl_h,
    input logic [        12:0] cfg_ovl_crop_x,
    input logic [        12:0] cfg_ovl_crop_y,
    input logic [        12:0] cfg_ovl_crop_w,
    input logic [        12:0] cfg_ovl_crop_h,
    input logic [        14:0] cfg_ovl_dx,
    input logic [        14:0] cfg_ovl_dy,
    input logic                cfg_ovl_compressed,
    input logic [        39:0] cfg_ovl_hdr_base,
    input logic [        15:0] cfg_ovl_hdr_pitch,
    input logic                cfg_compressed,
    input logic                cfg_layout,
    input logic                buf_sel_shadow,
    input logic [         1:0] layout_shadow,
    input logic [        39:0] cfg_hdr_base,
    input logic [        15:0] cfg_hdr_pitch
);

  `include "ajg_defs.vh"
  `include "ajg_regmap.vh"

  logic       access;
  logic       write_int_status;
  logic [7:0] int_clear;
  logic [7:0] int_set;
  logic       err_any;
  logic       color_access;

  assign access = apb_psel && apb_penable && apb_pready;
  assign color_access = apb_psel && apb_penable && {apb_paddr[11:2], 2'b00} == AJG_REG_COLOR_DATA;
  assign write_int_status = access && apb_pwrite && {apb_paddr[11:2], 2'b00} == AJG_REG_INT_STATUS;
  assign int_clear = write_int_status ? apb_pwdata[7:0] & {8{apb_pstrb[0]}} : '0;
  assign err_any = axr_err_valid || dec_err_valid;

  // Frame end waits for both the CRC and the frame results.
  logic crc_seen_q;
  logic stats_seen_q;
  logic frame_end;

  assign frame_end = (crc_seen_q || out_crc_valid) && (stats_seen_q || mon_frame_done);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_seen_q   <= 1'b0;
      stats_seen_q <= 1'b0;
    end else begin
      crc_seen_q   <= (crc_seen_q || out_crc_valid) && !frame_end;
      stats_seen_q <= (stats_seen_q || mon_frame_done) && !frame_end;
    end
  end

  always_comb begin
    int_set = '0;
    int_set[AJG_INT_FRAME_END] = frame_end;
    int_set[AJG_INT_LATCHED] = apply;
    int_set[AJG_INT_COMMIT_REJECT] = commit_reject;
    int_set[AJG_INT_UNDERFLOW] = mon_underflow;
    int_set[AJG_INT_AXI_ERROR] = axr_err_valid;
    int_set[AJG_INT_LOCK_LOST] = tgen_lock_lost;
    int_set[AJG_INT_IDLE] = !tgen_running && walk_idle && axr_idle && dec_idle && !idle;
    int_set[AJG_INT_DECODE_ERROR] = dec_err_valid;
  end


  // TABLE PORT MODEL
  // An access waits from its first access cycle A and is decided from A + 1 on. A granted read
  // completes in the cycle after the grant. An access held through a reset is refused in A + 1.
  localparam logic [7:0] DG_LAST = AJG_DG_POINTS - 1;
  localparam logic [7:0] RG_LAST = AJG_RG_POINTS - 1;
  localparam logic [4:0] NODE_LAST = AJG_LUT_NODES - 1;

  logic [2:0] table_sel;
  logic table_set;
  logic table_dg;
  logic table_rg;
  logic table_lut;
  logic [7:0] point;
  logic [4:0] node_r;
  logic [4:0] node_g;
  logic [4:0] node_b;
  logic index_bad;
  logic stage_on;
  logic refused;
  logic port_wait_q;
  logic port_read_q;
  logic out_of_reset_q;
  logic port_held_q;
  logic port_first;
  logic port_decide;
  logic port_grant;
  logic [14:0] index_packed;
  logic [38:0] entry_written;
  logic [31:0] entry_read;

  assign table_sel = color_table[AJG_COLOR_TABLE_MSB:AJG_COLOR_TABLE_LSB];
  assign table_set = color_table[AJG_COLOR_TABLE_SET];
  assign table_dg = table_sel inside {AJG_TBL_DG_R, AJG_TBL_DG_G, AJG_TBL_DG_B};
  assign table_rg = table_sel inside {AJG_TBL_RG_R, AJG_TBL_RG_G, AJG_TBL_RG_B};
  assign table_lut = table_sel == AJG_TBL_LUT;
  assign point = color_index[7:0];
  assign node_r = color_index[AJG_COLOR_INDEX_R_LSB+:5];
  assign node_g = color_index[AJG_COLOR_INDEX_G_LSB+:5];
  assign node_b = color_index[AJG_COLOR_INDEX_B_LSB+:5];

  always_comb begin
    if (table_lut) index_bad = node_r > NODE_LAST || node_g > NODE_LAST || node_b > NODE_LAST;
    else if (table_dg) index_bad = point > DG_LAST;
    else if (table_rg) index_bad = point > RG_LAST;
    else index_bad = 1'b1;
  end

  assign stage_on = (table_dg && cfg_dg_en) || (table_rg && cfg_rg_en) || (table_lut && cfg_lut_en);
  assign refused = index_bad || port_held_q || (table_set == cfg_color_set && stage_on);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_wait_q <= 1'b0;
      port_read_q <= 1'b0;
      out_of_reset_q <= 1'b0;
      port_held_q <= 1'b0;
    end else begin
      port_wait_q <= color_access && !apb_pready;
      port_read_q <= port_grant && !cfg_tbl_write;
      out_of_reset_q <= 1'b1;
      port_held_q <= port_first && !out_of_reset_q;
    end
  end

  assign port_first   = color_access && !port_wait_q;
  assign port_decide  = color_access && port_wait_q && !port_read_q;
  assign port_grant   = cfg_tbl_req && clr_tbl_grant;
  assign index_packed = table_lut ? {node_b, node_g, node_r} : {7'd0, point};

  always_comb begin
    entry_written = '0;
    entry_read = '0;
    if (table_lut) begin
      entry_written = {
        color_data_b[12:0],
        apb_pwdata[AJG_COLOR_DATA_G_LSB+:13],
        apb_pwdata[AJG_COLOR_DATA_R_LSB+:13]
      };
      entry_read[AJG_COLOR_DATA_R_LSB+:13] = clr_tbl_rdata[12:0];
      entry_read[AJG_COLOR_DATA_G_LSB+:13] = clr_tbl_rdata[25:13];
    end else if (table_rg) begin
      entry_written[12:0] = apb_pwdata[12:0];
      entry_read[12:0] = clr_tbl_rdata[12:0];
    end else begin
      entry_written[16:0] = apb_pwdata[16:0];
      entry_read[16:0] = clr_tbl_rdata[16:0];
    end
  end

  function automatic logic [31:0] index_step(input logic [31:0] index, input logic [2:0] sel);
    logic [31:0] next;
    logic [ 4:0] r;
    logic [ 4:0] g;
    logic [ 4:0] b;
    next = index;
    r = index[4:0];
    g = index[12:8];
    b = index[20:16];
    if (sel == AJG_TBL_LUT) begin
      next[4:0] = r == NODE_LAST ? 5'd0 : r + 5'd1;
      if (r == NODE_LAST) next[12:8] = g == NODE_LAST ? 5'd0 : g + 5'd1;
      if (r == NODE_LAST && g == NODE_LAST) next[20:16] = b == NODE_LAST ? 5'd0 : b + 5'd1;
    end else if (sel inside {AJG_TBL_RG_R, AJG_TBL_RG_G, AJG_TBL_RG_B}) begin
      next[7:0] = index[7:0] == RG_LAST ? 8'd0 : index[7:0] + 8'd1;
    end else begin
      next[7:0] = index[7:0] == DG_LAST ? 8'd0 : index[7:0] + 8'd1;
    end
    return next;
  endfunction

  // APB
  // Checked while rst_n is low, so it cannot be disabled by the reset.
  a_pready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !apb_pready);

  // The antecedent skips the edge that releases the reset, where PREADY is still sampled low.
  a_pready_high :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && !color_access |-> apb_pready);

  a_pslverr_with_pready :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_pslverr |-> apb_psel && apb_penable && apb_pready);

  a_penable_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n) apb_penable |-> apb_psel && $past(apb_psel));

  // The registered commit checks depend on this spacing.
  a_access_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) access |=> !apb_penable);

  // TABLE PORT
  a_port_first_waits :
  assert property (@(posedge clk) disable iff (!rst_n) port_first |-> !apb_pready && !cfg_tbl_req);

  a_port_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      port_decide && refused |-> apb_pready && apb_pslverr && !cfg_tbl_req);

  a_port_presented :
  assert property (@(posedge clk) disable iff (!rst_n) port_decide && !refused |-> cfg_tbl_req);

  a_port_write_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      port_decide && cfg_tbl_req |-> apb_pready == (clr_tbl_grant && cfg_tbl_write) && !apb_pslverr);

  a_port_read_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      port_read_q |-> color_access && apb_pready && !apb_pslverr && !cfg_tbl_req);

  a_req_in_decision :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_tbl_req |-> port_decide);

  a_req_not_refused :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_tbl_req |-> !refused);

  a_grant_with_req :
  assert property (@(posedge clk) disable iff (!rst_n) clr_tbl_grant |-> cfg_tbl_req);

  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_tbl_req && !clr_tbl_grant |=> apb_pslverr || (cfg_tbl_req && $stable(
      {cfg_tbl_write, cfg_tbl_sel, cfg_tbl_set, cfg_tbl_index, cfg_tbl_wdata}
  )));

  a_req_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_tbl_req |-> cfg_tbl_write == apb_pwrite && cfg_tbl_sel == table_sel
      && cfg_tbl_set == table_set && cfg_tbl_index == index_packed);

  a_req_wdata :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_tbl_req && cfg_tbl_write |-> cfg_tbl_wdata == entry_written);

  a_read_data :
  assert property (@(posedge clk) disable iff (!rst_n) port_read_q |-> apb_prdata == entry_read);

  a_read_loads_b :
  assert property (@(posedge clk) disable iff (!rst_n)
      port_read_q && table_lut |=> color_data_b == {19'd0, $past(
      clr_tbl_rdata[38:26]
  )});

  a_index_steps :
  assert property (@(posedge clk) disable iff (!rst_n) port_grant |=> color_index == index_step(
      $past(color_index), $past(table_sel)
  ));

  // Only an access granted in the cycle in which the reset falls reaches the RAMs. A random start
  // can begin in reset, so the check needs a reset seen falling at an edge.
  logic rst_n_q = 1'b0;
  logic reset_fell_q = 1'b0;

  always_ff @(posedge clk) begin
    rst_n_q <= rst_n;
    reset_fell_q <= !rst_n && (rst_n_q || reset_fell_q);
  end

  a_no_req_in_reset :
  assert property (@(posedge clk) !rst_n && reset_fell_q |-> !cfg_tbl_req);

  a_refused_no_change :
  assert property (@(posedge clk) disable iff (!rst_n) port_decide && refused |=> $stable(
      color_index
  ) && $stable(
      color_data_b
  ));

  // COLOR CONTROL
  a_color_active_changes :
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(
      {cfg_color_set, cfg_lut_en, cfg_rg_en, cfg_dg_en}
  ) |-> $past(
      apply
  ));

  a_color_active_loads :
  assert property (@(posedge clk) disable iff (!rst_n)
      apply |=> {cfg_color_set, cfg_lut_en, cfg_rg_en, cfg_dg_en} == $past(
      {color_ctrl[AJG_COLOR_SET], color_ctrl[AJG_COLOR_LUT_EN:AJG_COLOR_DG_EN]}
  ));

  // COMMIT
  // A COMMIT write is judged on the registered checks and an apply on the current ones. An
  // apply that fails reports a rejection and leaves the active copy as it was.
  logic commit_write;
  logic apply_due;
  logic apply_fails;

  assign commit_write = access && apb_pwrite && {apb_paddr[11:2], 2'b00} == AJG_REG_COMMIT
      && apb_pstrb[0] && apb_pwdata[0];
  assign apply_due = pending && (tgen_latch || !tgen_running);
  assign apply_fails = apply_due && check_current != '0;

  a_commit_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(commit_accept && commit_reject));

  a_commit_verdict :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_write |-> commit_accept == (check_cause == '0));

  a_reject_when :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_reject == ((commit_write && check_cause != '0) || apply_fails));

  a_reject_not_pending :
  assert property (@(posedge clk) disable iff (!rst_n) commit_reject |=> !$rose(pending));

  a_reject_status :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_reject |=> rejected && reject_cause == $past(
      apply_fails ? check_current : check_cause
  ) && int_status[AJG_INT_COMMIT_REJECT]);

  a_accept_status :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_accept && !apply_fails |=> pending && !rejected && reject_cause == '0);

  a_rejected_matches_cause :
  assert property (@(posedge clk) disable iff (!rst_n) rejected == (reject_cause != '0));

  a_pending_rises_on_accept :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(pending) |-> $past(commit_accept));

  // APPLY
  a_apply_when_allowed :
  assert property (@(posedge clk) disable iff (!rst_n) apply == (apply_due && check_current == '0));

  a_apply_fails_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
      apply_fails && !commit_accept |=> !pending && $stable(
      active
  ) && !$rose(
      int_status[AJG_INT_LATCHED]
  ));

  a_active_changes_on_apply :
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(active) |-> $past(apply));

  a_active_loads :
  assert property (@(posedge clk) disable iff (!rst_n) apply |=> active == $past(active_next));

  a_pending_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) apply && !commit_accept |=> !pending);

  a_latched_set :
  assert property (@(posedge clk) disable iff (!rst_n) apply |=> int_status[AJG_INT_LATCHED]);

  a_valid_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_valid |=> cfg_valid);

  a_valid_on_apply :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(cfg_valid) |-> $past(apply));

  // PER-BAND SHIFT
  logic [11:0] word_addr;
  logic [31:0] wmask;
  logic        read_done;
  logic        write_shift;
  logic [31:0] shift_merged;

  assign word_addr = {apb_paddr[11:2], 2'b00};
  assign wmask = {{8{apb_pstrb[3]}}, {8{apb_pstrb[2]}}, {8{apb_pstrb[1]}}, {8{apb_pstrb[0]}}};
  assign read_done = access && !apb_pwrite;
  assign write_shift = access && apb_pwrite && word_addr == AJG_REG_SHIFT;
  assign shift_merged = ({cfg_shift_dy, cfg_shift_dx} & ~wmask) | (apb_pwdata & wmask);

  a_shift_status_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_done && word_addr == AJG_REG_SHIFT_STATUS
      |-> apb_prdata == {walk_shift_last_dy, walk_shift_last_dx});

  a_shift_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_done && word_addr == AJG_REG_SHIFT |-> apb_prdata == {cfg_shift_dy, cfg_shift_dx});

  a_shift_ctrl_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_done && word_addr == AJG_REG_SHIFT_CTRL
      |-> apb_prdata == {3'd0, shadow_shift_max, 15'd0, shadow_shift_en});

  a_shift_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_shift |=> {cfg_shift_dy, cfg_shift_dx} == $past(
      shift_merged
  ));

  a_shift_held :
  assert property (@(posedge clk) disable iff (!rst_n) !write_shift |=> $stable(
      {cfg_shift_dy, cfg_shift_dx}
  ));

  a_shift_active_changes :
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(
      {cfg_shift_en, cfg_shift_max}
  ) |-> $past(
      apply
  ));

  a_shift_active_loads :
  assert property (@(posedge clk) disable iff (!rst_n)
      apply |=> {cfg_shift_en, cfg_shift_max} == $past(
      {shadow_shift_en, shadow_shift_max}
  ));

  // INTERRUPTS
  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(int_status & int_enable));

  a_set_frame_end :
  assert property (@(posedge clk) disable iff (!rst_n) frame_end |=> int_status[AJG_INT_FRAME_END]);

  a_set_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      mon_underflow |=> int_status[AJG_INT_UNDERFLOW]);

  a_set_axi_error :
  assert property (@(posedge clk) disable iff (!rst_n)
      axr_err_valid |=> int_status[AJG_INT_AXI_ERROR]);

  a_set_decode_error :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_err_valid |=> int_status[AJG_INT_DECODE_ERROR]);

  a_set_lock_lost :
  assert property (@(posedge clk) disable iff (!rst_n)
      tgen_lock_lost |=> int_status[AJG_INT_LOCK_LOST]);

  a_set_idle :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(idle) |-> int_status[AJG_INT_IDLE]);

  a_int_next :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> int_status == (($past(
      int_status
  ) & ~$past(
      int_clear
  )) | $past(
      int_set
  )));

  // STATUS AND COUNTERS
  a_idle_follows :
  assert property (@(posedge clk) disable iff (!rst_n) idle == $past(
      !tgen_running && walk_idle && axr_idle && dec_idle
  ));

  a_underflow_saturates :
  assert property (@(posedge clk) disable iff (!rst_n)
      underflow_count == 16'hffff && !count_clear |=> underflow_count == 16'hffff);

  a_underflow_counts :
  assert property (@(posedge clk) disable iff (!rst_n)
      !count_clear && underflow_count != 16'hffff |=>
      underflow_count == $past(
      underflow_count
  ) + 16'($past(
      mon_underflow
  )));

  a_underflow_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) count_clear |=> underflow_count == 16'($past(
      mon_underflow
  )));

  a_frame_count :
  assert property (@(posedge clk) disable iff (!rst_n) mon_frame_done |=> frame_count == $past(
      frame_count
  ) + 32'd1);

  a_err_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      err_valid && !(err_clear && err_any) |=> $stable(
      {err_addr, err_cause, err_resp, err_band, err_old}
  ));

  a_err_captured :
  assert property (@(posedge clk) disable iff (!rst_n) err_any |=> err_valid);

  // An AXI error beat wins over a decode error in the same cycle.
  a_err_axr_captured :
  assert property (@(posedge clk) disable iff (!rst_n)
      axr_err_valid && (!err_valid || err_clear) |=>
      err_cause == ($past(
      axr_err_hdr
  ) ? AJG_CAUSE_HEADER : AJG_CAUSE_AXI) && err_resp == $past(
      axr_err_resp
  ) && err_band == $past(
      axr_err_band
  ));

  a_err_dec_captured :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_err_valid && !axr_err_valid && (!err_valid || err_clear) |=>
      err_cause == $past(
      dec_err_cause
  ) && err_resp == 2'b00 && err_band == $past(
      dec_err_band
  ) && err_addr == $past(
      dec_err_addr
  ) && err_layer == $past(
      dec_err_layer
  ) && err_old == $past(
      dec_err_old
  ));

  a_dec_cause_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_err_valid |-> dec_err_cause inside {AJG_CAUSE_RESERVED, AJG_CAUSE_FIT});

  a_err_cause_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_done && word_addr == AJG_REG_ERR_INFO
      |-> apb_prdata[AJG_ERR_CAUSE_MSB:AJG_ERR_CAUSE_LSB] == err_cause);

  a_err_layer_captured :
  assert property (@(posedge clk) disable iff (!rst_n)
      axr_err_valid && (!err_valid || err_clear) |=> err_layer == $past(
      axr_err_layer
  ));

  a_err_layer_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      err_valid && !(err_clear && err_any) |=> $stable(
      err_layer
  ));

  a_err_layer_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_done && word_addr == AJG_REG_ERR_INFO |-> apb_prdata[AJG_ERR_LAYER] == err_layer);

  // OVERLAY REGISTERS
  // The checker keeps its own copy of every overlay register as written. A block built without
  // the overlay keeps OVL_EN alone, for the commit checks, and reads every register as zero.
  localparam int OVL_REGS = 12;
  localparam logic BUILT = OVERLAY != 0;
  localparam logic [31:0] COORD_MASK = 32'h0000_1FFF;
  localparam logic [31:0] HDR_FIELDS[3] = '{32'hFFFF_FFFF, 32'h0000_00FF, 32'h0000_FFFF};
  localparam logic [31:0] OVL_FIELDS[OVL_REGS] = '{
      32'h0000_FF03,
      32'hFFFF_FFFF,
      32'h0000_00FF,
      32'h0000_FFFF,
      32'h0000_0007,
      32'h0000_0003,
      COORD_MASK,
      COORD_MASK,
      COORD_MASK,
      COORD_MASK,
      COORD_MASK,
      COORD_MASK
  };

  logic [31:0] ovl_q[OVL_REGS];
  logic [31:0] ovl_hdr_q[3];  // OVL_HDR_BASE_LO, OVL_HDR_BASE_HI, OVL_HDR_PITCH
  logic [31:0] hdr_q[5];  // HDR0_BASE_LO to HDR_PITCH
  logic ovl_hdr_write;
  logic ovl_hdr_read;
  logic hdr_write;
  logic hdr_read;
  int ovl_hdr_index;
  int hdr_index;
  logic [31:0] ovl_src_x_active_q;
  logic [31:0] ovl_src_y_active_q;
  logic [2:0] applied_q;
  logic ovl_write;
  logic ovl_read;
  int ovl_index;

  assign ovl_index = (int'(word_addr) - int'(AJG_REG_OVL_CTRL)) / 4;
  assign ovl_write = access && apb_pwrite && word_addr >= AJG_REG_OVL_CTRL
      && word_addr <= AJG_REG_OVL_H;
  assign ovl_read = read_done && word_addr >= AJG_REG_OVL_CTRL && word_addr <= AJG_REG_OVL_H;
  assign ovl_hdr_index = (int'(word_addr) - int'(AJG_REG_OVL_HDR_BASE_LO)) / 4;
  assign ovl_hdr_write = access && apb_pwrite && word_addr >= AJG_REG_OVL_HDR_BASE_LO
      && word_addr <= AJG_REG_OVL_HDR_PITCH;
  assign ovl_hdr_read = read_done && word_addr >= AJG_REG_OVL_HDR_BASE_LO
      && word_addr <= AJG_REG_OVL_HDR_PITCH;
  assign hdr_index = (int'(word_addr) - int'(AJG_REG_HDR0_BASE_LO)) / 4;
  assign hdr_write = access && apb_pwrite && word_addr >= AJG_REG_HDR0_BASE_LO
      && word_addr <= AJG_REG_HDR_PITCH;
  assign hdr_read = read_done && word_addr >= AJG_REG_HDR0_BASE_LO && word_addr <= AJG_REG_HDR_PITCH;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < OVL_REGS; i++) ovl_q[i] <= '0;
      for (int i = 0; i < 3; i++) ovl_hdr_q[i] <= '0;
      for (int i = 0; i < 5; i++) hdr_q[i] <= '0;
      ovl_src_x_active_q <= '0;
      ovl_src_y_active_q <= '0;
      applied_q <= '0;
    end else begin
      if (ovl_write)
        ovl_q[ovl_index] <= ((ovl_q[ovl_index] & ~wmask) | (apb_pwdata & wmask))
            & (BUILT ? OVL_FIELDS[ovl_index] : (ovl_index == 0 ? 32'd1 : 32'd0));
      if (ovl_hdr_write && BUILT)
        ovl_hdr_q[ovl_hdr_index] <= ((ovl_hdr_q[ovl_hdr_index] & ~wmask) | (apb_pwdata & wmask))
            & HDR_FIELDS[ovl_hdr_index];
      if (hdr_write)
        hdr_q[hdr_index] <= ((hdr_q[hdr_index] & ~wmask) | (apb_pwdata & wmask))
            & HDR_FIELDS[hdr_index == 4 ? 2 : hdr_index % 2];
      if (apply) begin
        ovl_src_x_active_q <= ovl_q[6];
        ovl_src_y_active_q <= ovl_q[7];
      end
      applied_q <= {applied_q[1:0], apply};
    end
  end

  logic        model_ovl_en;
  logic [12:0] model_ovl_src_x;
  logic [12:0] model_ovl_src_y;
  logic [12:0] model_ovl_x;
  logic [12:0] model_ovl_y;
  logic [12:0] model_ovl_w;
  logic [12:0] model_ovl_h;
  logic        model_ovl_tile;
  logic        model_ovl_comp;
  logic        model_ovl_word_fmt;

  assign model_ovl_en = ovl_q[0][AJG_OVL_CTRL_EN];
  assign model_ovl_tile = ovl_q[5][1:0] inside {AJG_LAYOUT_CODE_TILE32, AJG_LAYOUT_CODE_TILE32C};
  assign model_ovl_comp = ovl_q[5][1:0] == AJG_LAYOUT_CODE_TILE32C;
  assign model_ovl_word_fmt = ovl_q[4][2:0] inside {AJG_FMT_ARGB8888, AJG_FMT_ARGB2101010};
  assign model_ovl_src_x = ovl_q[6][12:0];
  assign model_ovl_src_y = ovl_q[7][12:0];
  assign model_ovl_x = ovl_q[8][12:0];
  assign model_ovl_y = ovl_q[9][12:0];
  assign model_ovl_w = ovl_q[10][12:0];
  assign model_ovl_h = ovl_q[11][12:0];

  a_ovl_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      ovl_read |-> apb_prdata == (BUILT ? ovl_q[ovl_index] : 32'd0) && !apb_pslverr);

  a_ovl_hdr_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      ovl_hdr_read |-> apb_prdata == (BUILT ? ovl_hdr_q[ovl_hdr_index] : 32'd0) && !apb_pslverr);

  a_hdr_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      hdr_read |-> apb_prdata == hdr_q[hdr_index] && !apb_pslverr);

  a_caps_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_done && word_addr == AJG_REG_CAPS |-> apb_prdata[AJG_CAPS_OVERLAY] == BUILT);

  // Active copy in the order of the registers
  localparam int OVL_ACTIVE_W = 1 + 1 + 8 + 40 + 16 + 3 + 1 + 4 * 13;

  logic [OVL_ACTIVE_W-1:0] ovl_active;
  logic [OVL_ACTIVE_W-1:0] ovl_written;

  assign ovl_active = {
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
    cfg_ovl_h
  };
  assign ovl_written = {
    model_ovl_en,
    ovl_q[0][AJG_OVL_CTRL_PREMULT],
    ovl_q[0][AJG_OVL_CTRL_ALPHA_MSB:AJG_OVL_CTRL_ALPHA_LSB],
    ovl_q[2][7:0],
    ovl_q[1],
    ovl_q[3][15:0],
    ovl_q[4][2:0],
    model_ovl_tile,
    model_ovl_x,
    model_ovl_y,
    model_ovl_w,
    model_ovl_h
  };

  // HEADER SETTINGS
  // The base layer's header base follows BUF_SEL as the surface base does.
  // The expected copies are packed first, because Verilator takes no
  // unpacked array element inside $past.
  logic [39:0] hdr_selected;
  logic [56:0] hdr_expected;
  logic [56:0] ovl_hdr_expected;

  assign hdr_selected = buf_sel_shadow ? {hdr_q[3][7:0], hdr_q[2]} : {hdr_q[1][7:0], hdr_q[0]};
  assign hdr_expected = {layout_shadow == AJG_LAYOUT_CODE_TILE32C, hdr_selected, hdr_q[4][15:0]};
  assign ovl_hdr_expected = {model_ovl_comp, ovl_hdr_q[1][7:0], ovl_hdr_q[0], ovl_hdr_q[2][15:0]};

  a_hdr_active_loads :
  assert property (@(posedge clk) disable iff (!rst_n)
      apply |=> {cfg_compressed, cfg_hdr_base, cfg_hdr_pitch} == $past(hdr_expected));

  a_ovl_hdr_active_loads :
  assert property (@(posedge clk) disable iff (!rst_n)
      apply |=> {cfg_ovl_compressed, cfg_ovl_hdr_base, cfg_ovl_hdr_pitch} == $past(ovl_hdr_expected));

  a_hdr_active_changes :
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(
      {
        cfg_compressed,
        cfg_hdr_base,
        cfg_hdr_pitch,
        cfg_ovl_compressed,
        cfg_ovl_hdr_base,
        cfg_ovl_hdr_pitch
      }
  ) |-> $past(
      apply
  ));

  a_compressed_tiled :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!cfg_compressed || cfg_layout) && (!cfg_ovl_compressed || cfg_ovl_layout));

  a_ovl_active_changes :
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(ovl_active) |-> $past(apply));

  // OVERLAY COMMIT CHECKS
  // Recomputed from the checker's copy, which a write two cycles before the COMMIT has already
  // reached, as it has the check stage.
  logic [12:0] model_out_w;
  logic [12:0] model_out_h;
  logic [12:0] model_ovl_sw;
  logic [12:0] model_ovl_sh;
  logic [ 4:0] model_ovl_cause;
  logic [31:0] model_ovl_base_lo;
  logic [15:0] model_ovl_pitch;
  logic        model_ovl_on;

  assign model_out_w = shadow_transposed ? shadow_src_h : shadow_src_w;
  assign model_out_h = shadow_transposed ? shadow_src_w : shadow_src_h;
  assign model_ovl_sw = shadow_transposed ? model_ovl_h : model_ovl_w;
  assign model_ovl_sh = shadow_transposed ? model_ovl_w : model_ovl_h;
  assign model_ovl_base_lo = ovl_q[1];
  assign model_ovl_pitch = ovl_q[3][15:0];
  assign model_ovl_on = model_ovl_en;

  always_comb begin
    model_ovl_cause = '0;
    model_ovl_cause[0] = model_ovl_on && (model_ovl_w == 0 || model_ovl_h == 0
        || 32'(model_ovl_x) + 32'(model_ovl_w) > 32'(model_out_w)
        || 32'(model_ovl_y) + 32'(model_ovl_h) > 32'(model_out_h));
    model_ovl_cause[1] = model_ovl_en && (!BUILT || ovl_q[4][2:0] > 3'd2
        || ovl_q[5][1:0] == 2'd3 || (model_ovl_comp && !model_ovl_word_fmt));
    model_ovl_cause[2] = model_ovl_on && (model_ovl_tile ?
        (model_ovl_base_lo % 4096 != 0 || model_ovl_pitch % 128 != 0
        || (model_ovl_comp && (ovl_hdr_q[0] % 32 != 0 || ovl_hdr_q[2] % 32 != 0))) :
        (model_ovl_base_lo % 64 != 0 || model_ovl_pitch % 64 != 0));
    model_ovl_cause[3] = model_ovl_on && (32'(model_ovl_src_x) + 32'(model_ovl_sw) > 8192
        || 32'(model_ovl_src_y) + 32'(model_ovl_sh) > 8192);
    model_ovl_cause[4] = model_ovl_on && 32'(shadow_prefetch_line) + AJG_OVL_LEAD
        > 32'(shadow_v_active_start) + 32'(shadow_win_y);
  end

  a_ovl_commit_checks :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_write |-> check_cause[AJG_CHECK_OVL_LEAD:AJG_CHECK_OVL_RECT] == model_ovl_cause);

  a_ovl_apply_checks :
  assert property (@(posedge clk) disable iff (!rst_n)
      apply_due |-> check_current[AJG_CHECK_OVL_LEAD:AJG_CHECK_OVL_RECT] == model_ovl_cause);

  // OVERLAY FOOTPRINT
  // Formed here from the two corners of the rectangle through the orientation table. It must
  // hold from the third cycle after the active copy changes.
  function automatic logic [25:0] crop_position(input logic [1:0] rot, input logic mirror,
                                                input int u, input int v, input int w, input int h);
    int x;
    int y;
    case ({
      rot, mirror
    })
      3'b000: begin
        x = u;
        y = v;
      end
      3'b001: begin
        x = w - 1 - u;
        y = v;
      end
      3'b010: begin
        x = v;
        y = h - 1 - u;
      end
      3'b011: begin
        x = w - 1 - v;
        y = h - 1 - u;
      end
      3'b100: begin
        x = w - 1 - u;
        y = h - 1 - v;
      end
      3'b101: begin
        x = u;
        y = h - 1 - v;
      end
      3'b110: begin
        x = w - 1 - v;
        y = u;
      end
      default: begin
        x = v;
        y = u;
      end
    endcase
    return {13'(y), 13'(x)};
  endfunction

  logic [25:0] corner_first;
  logic [25:0] corner_last;
  logic [12:0] expect_crop_x;
  logic [12:0] expect_crop_y;
  logic [14:0] expect_dx;
  logic [14:0] expect_dy;
  logic        transposed_active;

  assign transposed_active = cfg_rot[0];
  assign corner_first = crop_position(
      cfg_rot, cfg_mirror, cfg_ovl_x, cfg_ovl_y, cfg_src_w, cfg_src_h
  );
  assign corner_last = crop_position(
      cfg_rot,
      cfg_mirror,
      cfg_ovl_x + cfg_ovl_w - 1,
      cfg_ovl_y + cfg_ovl_h - 1,
      cfg_src_w,
      cfg_src_h
  );
  assign expect_crop_x = cfg_src_x + ((corner_first[12:0] < corner_last[12:0]) ?
      corner_first[12:0] : corner_last[12:0]);
  assign expect_crop_y = cfg_src_y + ((corner_first[25:13] < corner_last[25:13]) ?
      corner_first[25:13] : corner_last[25:13]);
  assign expect_dx = 15'(ovl_src_x_active_q) - 15'(expect_crop_x);
  assign expect_dy = 15'(ovl_src_y_active_q) - 15'(expect_crop_y);

  // Active copy and footprint of each build
  generate
    if (OVERLAY == 0) begin : g_unbuilt
      a_ovl_off_unbuilt :
      assert property (@(posedge clk) disable iff (!rst_n) !cfg_ovl_en);
    end else begin : g_built
      a_ovl_active_loads :
      assert property (@(posedge clk) disable iff (!rst_n) apply |=> ovl_active == $past(
          ovl_written
      ));

      a_ovl_footprint :
      assert property (@(posedge clk) disable iff (!rst_n)
          cfg_ovl_en && applied_q == 3'b000 && !apply |->
          cfg_ovl_crop_x == expect_crop_x && cfg_ovl_crop_y == expect_crop_y
          && cfg_ovl_crop_w == (transposed_active ? cfg_ovl_h : cfg_ovl_w)
          && cfg_ovl_crop_h == (transposed_active ? cfg_ovl_w : cfg_ovl_h)
          && cfg_ovl_dx == expect_dx && cfg_ovl_dy == expect_dy);
    end
  endgenerate

  // COVERAGE
  c_apply_at_latch :
  cover property (@(posedge clk) disable iff (!rst_n) apply && tgen_latch && tgen_running);

  c_apply_stopped :
  cover property (@(posedge clk) disable iff (!rst_n) apply && !tgen_running);

  c_commit_at_latch :
  cover property (@(posedge clk) disable iff (!rst_n) commit_accept && tgen_latch && pending);

  c_reject_while_pending :
  cover property (@(posedge clk) disable iff (!rst_n) commit_reject && pending);

  c_apply_fails_at_latch :
  cover property (@(posedge clk) disable iff (!rst_n) apply_fails && tgen_latch && tgen_running);

  c_apply_fails_stopped :
  cover property (@(posedge clk) disable iff (!rst_n) apply_fails && !tgen_running);

  c_clear_meets_count :
  cover property (@(posedge clk) disable iff (!rst_n) count_clear && mon_underflow);

  c_port_refused :
  cover property (@(posedge clk) disable iff (!rst_n) port_decide && refused);

  c_port_held :
  cover property (@(posedge clk) disable iff (!rst_n) port_decide && port_held_q);

  c_port_waits :
  cover property (@(posedge clk) disable iff (!rst_n) cfg_tbl_req && !clr_tbl_grant);

  c_port_read :
  cover property (@(posedge clk) disable iff (!rst_n) port_read_q && table_lut);

  c_lut_carry :
  cover property (@(posedge clk) disable iff (!rst_n)
      port_grant && table_lut && node_r == NODE_LAST && node_g == NODE_LAST);

  c_shift_en_at_latch :
  cover property (@(posedge clk) disable iff (!rst_n)
      apply && tgen_latch && tgen_running && shadow_shift_en && !cfg_shift_en);

  c_shift_write_partial :
  cover property (@(posedge clk) disable iff (!rst_n) write_shift && apb_pstrb != 4'hf);

  c_ovl_rect_reject :
  cover property (@(posedge clk) disable iff (!rst_n)
      commit_reject && check_cause[AJG_CHECK_OVL_RECT]);

  c_ovl_fmt_reject :
  cover property (@(posedge clk) disable iff (!rst_n)
      commit_reject && check_cause[AJG_CHECK_OVL_FMT]);

  c_ovl_align_reject :
  cover property (@(posedge clk) disable iff (!rst_n)
      commit_reject && check_cause[AJG_CHECK_OVL_ALIGN]);

  c_ovl_src_reject :
  cover property (@(posedge clk) disable iff (!rst_n)
      commit_reject && check_cause[AJG_CHECK_OVL_SRC]);

  c_ovl_lead_reject :
  cover property (@(posedge clk) disable iff (!rst_n)
      commit_reject && check_cause[AJG_CHECK_OVL_LEAD]);

  c_ovl_accept :
  cover property (@(posedge clk) disable iff (!rst_n) commit_accept && model_ovl_on);

  c_ovl_on_at_latch :
  cover property (@(posedge clk) disable iff (!rst_n) apply && tgen_latch && tgen_running
      && model_ovl_en && !cfg_ovl_en);

  c_err_layer_overlay :
  cover property (@(posedge clk) disable iff (!rst_n)
      axr_err_valid && axr_err_layer && (!err_valid || err_clear));

  c_err_decode_captured :
  cover property (@(posedge clk) disable iff (!rst_n)
      dec_err_valid && !axr_err_valid && (!err_valid || err_clear));

  c_err_header_captured :
  cover property (@(posedge clk) disable iff (!rst_n)
      axr_err_valid && axr_err_hdr && (!err_valid || err_clear));

  c_err_both_sources :
  cover property (@(posedge clk) disable iff (!rst_n) axr_err_valid && dec_err_valid);

  c_color_set_flip :
  cover property (@(posedge clk) disable iff (!rst_n) !$stable(
      cfg_color_set
  ) && $past(
      tgen_running
  ));

endmodule
