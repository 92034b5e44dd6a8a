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
    input logic [         8:0] check_cause,
    input logic                commit_accept,
    input logic                commit_reject,
    input logic                apply,
    input logic                pending,
    input logic                rejected,
    input logic [         8:0] reject_cause,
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
    input logic [        39:0] err_addr
);

  `include "ajg_regmap.vh"

  logic       access;
  logic       write_int_status;
  logic [6:0] int_clear;
  logic [6:0] int_set;

  assign access = apb_psel && apb_penable && apb_pready;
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

  // APB
  // Checked while rst_n is low, so it cannot be disabled by the reset.
  a_pready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !apb_pready);

  // The antecedent skips the edge that releases the reset, where PREADY is still sampled low.
  a_pready_high :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> apb_pready);

  a_pslverr_with_pready :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_pslverr |-> apb_psel && apb_penable && apb_pready);

  a_penable_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n) apb_penable |-> apb_psel && $past(apb_psel));

  // The registered commit checks depend on this spacing.
  a_access_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) access |=> !apb_penable);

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

endmodule
