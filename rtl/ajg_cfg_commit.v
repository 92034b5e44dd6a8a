// Commit, latch and active copy of the base layer registers
module ajg_cfg_commit (
    clk,
    rst_n,
    cfg_commit,
    tgen_running,
    tgen_latch,
    cfg_check_current,
    cfg_check_cause,
    cfg_active_d,
    cfg_commit_reject,
    cfg_apply,
    cfg_pending,
    cfg_rejected,
    cfg_reject_cause,
    cfg_valid,
    cfg_active
);

  /* verilator lint_off UNUSEDPARAM */
  // Shared constants, most of them unused here
  `include "ajg_defs.vh"
  `include "ajg_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter ACTIVE_W = 1;

  input clk;
  input rst_n;
  input cfg_commit;
  input tgen_running;
  input tgen_latch;
  input [AJG_CHECKS-1:0] cfg_check_current;
  input [AJG_CHECKS-1:0] cfg_check_cause;
  input [ACTIVE_W-1:0] cfg_active_d;
  output cfg_commit_reject;
  output cfg_apply;
  output cfg_pending;
  output cfg_rejected;
  output [AJG_CHECKS-1:0] cfg_reject_cause;
  output cfg_valid;
  output [ACTIVE_W-1:0] cfg_active;

  // COMMIT AND APPLY
  // The registered check result is one cycle behind the shadow registers. APB completes two
  // writes at least two cycles apart, so in the COMMIT cycle it always reflects the current
  // shadow copy. A shadow write can complete in the cycle before an apply, so the apply is
  // judged on the unregistered result, which covers exactly the values the active copy takes.
  reg cfg_pending_q;
  reg cfg_rejected_q;
  reg [AJG_CHECKS-1:0] cfg_reject_cause_q;
  reg cfg_valid_q;
  reg [ACTIVE_W-1:0] cfg_active_q;

  wire cfg_commit_accept = cfg_commit && (cfg_check_cause == {AJG_CHECKS{1'b0}});
  wire cfg_write_reject = cfg_commit && (cfg_check_cause != {AJG_CHECKS{1'b0}});
  wire cfg_apply_due = cfg_pending_q && (tgen_latch || !tgen_running);
  wire cfg_apply_reject = cfg_apply_due && (cfg_check_current != {AJG_CHECKS{1'b0}});

  assign cfg_apply = cfg_apply_due && (cfg_check_current == {AJG_CHECKS{1'b0}});
  assign cfg_commit_reject = cfg_write_reject || cfg_apply_reject;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_pending_q      <= 1'b0;
      cfg_rejected_q     <= 1'b0;
      cfg_reject_cause_q <= {AJG_CHECKS{1'b0}};
      cfg_valid_q        <= 1'b0;
      cfg_active_q       <= {ACTIVE_W{1'b0}};
    end else begin
      cfg_pending_q <= cfg_commit_accept || (cfg_pending_q && !cfg_apply_due);
      if (cfg_apply_reject) begin
        cfg_rejected_q     <= 1'b1;
        cfg_reject_cause_q <= cfg_check_current;
      end else if (cfg_write_reject) begin
        cfg_rejected_q     <= 1'b1;
        cfg_reject_cause_q <= cfg_check_cause;
      end else if (cfg_commit_accept) begin
        cfg_rejected_q     <= 1'b0;
        cfg_reject_cause_q <= {AJG_CHECKS{1'b0}};
      end
      if (cfg_apply) begin
        cfg_valid_q  <= 1'b1;
        cfg_active_q <= cfg_active_d;
      end
    end
  end

  // OUTPUTS
  assign cfg_pending = cfg_pending_q;
  assign cfg_rejected = cfg_rejected_q;
  assign cfg_reject_cause = cfg_reject_cause_q;
  assign cfg_valid = cfg_valid_q;
  assign cfg_active = cfg_active_q;

endmodule
