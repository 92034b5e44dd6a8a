// APB, commit and status checks for the register block
module ajg_cfg_chk #(
    parameter int ACTIVE_W = 441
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
    input logic [        10:0] check_cause,
    input logic                commit_accept,
    input logic                commit_reject,
    input logic                apply,
    input logic                pending,
    input logic                rejected,
    input logic [        10:0] reject_cause,
    input logic [ACTIVE_W-1:0] active,
    input logic [ACTIVE_W-1:0] active_next,
    input logic [         6:0] int_status,
    input logic [         6:0] int_enable,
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
    input logic [        15:0] walk_shift_last_dy
);

  `include "ajg_defs.vh"
  `include "ajg_regmap.vh"

  logic       access;
  logic       write_int_status;
  logic [6:0] int_clear;
  logic [6:0] int_set;
  logic       color_access;

  assign access = apb_psel && apb_penable && apb_pready;
  assign color_access = apb_psel && apb_penable && {apb_paddr[11:2], 2'b00} == AJG_REG_COLOR_DATA;
  assign write_int_status = access && apb_pwrite && {apb_paddr[11:2], 2'b00} == AJG_REG_INT_STATUS;
  assign int_clear = write_int_status ? apb_pwdata[6:0] & {7{apb_pstrb[0]}} : '0;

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
    int_set[AJG_INT_IDLE] = !tgen_running && walk_idle && axr_idle && !idle;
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
  assert property (@(posedge clk) disable iff (!rst_n)
      port_decide && refused |=> $stable(color_index) && $stable(color_data_b));

  // COLOR CONTROL
  a_color_active_changes :
  assert property (@(posedge clk) disable iff (!rst_n)
      !$stable({cfg_color_set, cfg_lut_en, cfg_rg_en, cfg_dg_en}) |-> $past(
      pending && (tgen_latch || !tgen_running)
  ));

  a_color_active_loads :
  assert property (@(posedge clk) disable iff (!rst_n)
      apply |=> {cfg_color_set, cfg_lut_en, cfg_rg_en, cfg_dg_en} == $past(
      {color_ctrl[AJG_COLOR_SET], color_ctrl[AJG_COLOR_LUT_EN:AJG_COLOR_DG_EN]}
  ));

  // COMMIT
  a_commit_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(commit_accept && commit_reject));

  a_reject_cause_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) commit_reject |-> check_cause != '0);

  a_reject_not_pending :
  assert property (@(posedge clk) disable iff (!rst_n) commit_reject |=> !$rose(pending));

  a_reject_status :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_reject |=> rejected && reject_cause == $past(
      check_cause
  ) && int_status[AJG_INT_COMMIT_REJECT]);

  a_accept_status :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_accept |=> pending && !rejected && reject_cause == '0);

  a_rejected_matches_cause :
  assert property (@(posedge clk) disable iff (!rst_n) rejected == (reject_cause != '0));

  a_pending_rises_on_accept :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(pending) |-> $past(commit_accept));

  // APPLY
  a_apply_when_allowed :
  assert property (@(posedge clk) disable iff (!rst_n)
      apply == (pending && (tgen_latch || !tgen_running)));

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
      write_shift |=> {cfg_shift_dy, cfg_shift_dx} == $past(shift_merged));

  a_shift_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      !write_shift |=> $stable({cfg_shift_dy, cfg_shift_dx}));

  a_shift_active_changes :
  assert property (@(posedge clk) disable iff (!rst_n)
      !$stable({cfg_shift_en, cfg_shift_max}) |-> $past(apply));

  a_shift_active_loads :
  assert property (@(posedge clk) disable iff (!rst_n)
      apply |=> {cfg_shift_en, cfg_shift_max} == $past({shadow_shift_en, shadow_shift_max}));

  // INTERRUPTS
  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(int_status & int_enable));

  a_set_frame_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_end |=> int_status[AJG_INT_FRAME_END]);

  a_set_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      mon_underflow |=> int_status[AJG_INT_UNDERFLOW]);

  a_set_axi_error :
  assert property (@(posedge clk) disable iff (!rst_n)
      axr_err_valid |=> int_status[AJG_INT_AXI_ERROR]);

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
      !tgen_running && walk_idle && axr_idle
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
      err_valid && !(err_clear && axr_err_valid) |=> $stable(err_addr));

  a_err_captured :
  assert property (@(posedge clk) disable iff (!rst_n) axr_err_valid |=> err_valid);

  // COVERAGE
  c_apply_at_latch :
  cover property (@(posedge clk) disable iff (!rst_n) apply && tgen_latch && tgen_running);

  c_apply_stopped :
  cover property (@(posedge clk) disable iff (!rst_n) apply && !tgen_running);

  c_commit_at_latch :
  cover property (@(posedge clk) disable iff (!rst_n) commit_accept && tgen_latch && pending);

  c_reject_while_pending :
  cover property (@(posedge clk) disable iff (!rst_n) commit_reject && pending);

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

  c_color_set_flip :
  cover property (@(posedge clk) disable iff (!rst_n) !$stable(cfg_color_set) && $past(tgen_running));

endmodule
