// Frame results, AXI error capture and interrupts of the register block
module ajg_cfg_status (
    clk,
    rst_n,
    cfg_apply,
    cfg_commit_reject,
    cfg_int_clear,
    cfg_int_enable_d,
    cfg_err_clear,
    cfg_count_clear,
    tgen_running,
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
    irq
);

  /* verilator lint_off UNUSEDPARAM */
  // Shared constants, most of them unused here
  `include "ajg_defs.vh"
  `include "ajg_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam WORD_W = 32;
  localparam RESP_W = 2;
  localparam CAUSE_W = 2;
  localparam [RESP_W-1:0] RESP_OKAY = 2'b00;
  localparam UNDERFLOW_W = 16;
  localparam [UNDERFLOW_W-1:0] UNDERFLOW_MAX = {UNDERFLOW_W{1'b1}};
  localparam [UNDERFLOW_W-1:0] UNDERFLOW_ONE = 1;
  localparam [WORD_W-1:0] FRAME_COUNT_ONE = 1;

  input clk;
  input rst_n;
  input cfg_apply;
  input cfg_commit_reject;
  input [AJG_INTS-1:0] cfg_int_clear;
  input [AJG_INTS-1:0] cfg_int_enable_d;
  input cfg_err_clear;
  input cfg_count_clear;
  input tgen_running;
  input tgen_lock_lost;
  input walk_idle;
  input axr_idle;
  input axr_err_valid;
  input [AJG_ADDR_W-1:0] axr_err_addr;
  input [RESP_W-1:0] axr_err_resp;
  input [AJG_BAND_W-1:0] axr_err_band;
  input axr_err_old;
  input axr_err_layer;
  input axr_err_hdr;
  input dec_err_valid;
  input [CAUSE_W-1:0] dec_err_cause;
  input [AJG_BAND_W-1:0] dec_err_band;
  input [AJG_ADDR_W-1:0] dec_err_addr;
  input dec_err_layer;
  input dec_err_old;
  input dec_idle;
  input out_crc_valid;
  input [WORD_W-1:0] out_crc;
  input mon_frame_done;
  input mon_frame_failed;
  input mon_underflow;
  input [AJG_SLACK_W-1:0] mon_min_slack;
  input [AJG_SLACK_W-1:0] mon_first_slack;
  output cfg_idle;
  output cfg_frame_failed;
  output [AJG_SLACK_W-1:0] cfg_min_slack;
  output [AJG_SLACK_W-1:0] cfg_first_slack;
  output [WORD_W-1:0] cfg_frame_count;
  output [WORD_W-1:0] cfg_frame_crc;
  output [UNDERFLOW_W-1:0] cfg_underflow_count;
  output cfg_err_valid;
  output [RESP_W-1:0] cfg_err_resp;
  output [AJG_BAND_W-1:0] cfg_err_band;
  output cfg_err_old;
  output cfg_err_layer;
  output [CAUSE_W-1:0] cfg_err_cause;
  output [AJG_ADDR_W-1:0] cfg_err_addr;
  output [AJG_INTS-1:0] cfg_int_status;
  output irq;

  // FRAME RESULTS
  reg cfg_idle_q;
  reg cfg_frame_failed_q;
  reg [AJG_SLACK_W-1:0] cfg_min_slack_q;
  reg [AJG_SLACK_W-1:0] cfg_first_slack_q;
  reg [WORD_W-1:0] cfg_frame_count_q;
  reg [WORD_W-1:0] cfg_frame_crc_q;
  reg [UNDERFLOW_W-1:0] cfg_underflow_count_q;

  wire cfg_idle_d = !tgen_running && walk_idle && axr_idle && dec_idle;
  wire cfg_underflow_full = (cfg_underflow_count_q == UNDERFLOW_MAX);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_idle_q            <= 1'b1;
      cfg_frame_failed_q    <= 1'b0;
      cfg_min_slack_q       <= {AJG_SLACK_W{1'b0}};
      cfg_first_slack_q     <= {AJG_SLACK_W{1'b0}};
      cfg_frame_count_q     <= {WORD_W{1'b0}};
      cfg_frame_crc_q       <= {WORD_W{1'b0}};
      cfg_underflow_count_q <= {UNDERFLOW_W{1'b0}};
    end else begin
      cfg_idle_q <= cfg_idle_d;
      if (mon_frame_done) begin
        cfg_frame_failed_q <= mon_frame_failed;
        cfg_min_slack_q    <= mon_min_slack;
        cfg_first_slack_q  <= mon_first_slack;
        cfg_frame_count_q  <= cfg_frame_count_q + FRAME_COUNT_ONE;
      end
      if (out_crc_valid) begin
        cfg_frame_crc_q <= out_crc;
      end

      // A count in the same cycle as the clearing write survives it.
      if (cfg_count_clear) begin
        cfg_underflow_count_q <= mon_underflow ? UNDERFLOW_ONE : {UNDERFLOW_W{1'b0}};
      end else if (mon_underflow && !cfg_underflow_full) begin
        cfg_underflow_count_q <= cfg_underflow_count_q + UNDERFLOW_ONE;
      end
    end
  end

  // FRAME END
  // The CRC and the frame results can arrive in either order, so the
  // interrupt waits for both.
  reg  cfg_crc_seen_q;
  reg  cfg_stats_seen_q;

  wire cfg_crc_seen = cfg_crc_seen_q || out_crc_valid;
  wire cfg_stats_seen = cfg_stats_seen_q || mon_frame_done;
  wire cfg_frame_end = cfg_crc_seen && cfg_stats_seen;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_crc_seen_q   <= 1'b0;
      cfg_stats_seen_q <= 1'b0;
    end else begin
      cfg_crc_seen_q   <= cfg_crc_seen && !cfg_frame_end;
      cfg_stats_seen_q <= cfg_stats_seen && !cfg_frame_end;
    end
  end

  // ERROR CAPTURE
  reg cfg_err_valid_q;
  reg [RESP_W-1:0] cfg_err_resp_q;
  reg [AJG_BAND_W-1:0] cfg_err_band_q;
  reg cfg_err_old_q;
  reg cfg_err_layer_q;
  reg [CAUSE_W-1:0] cfg_err_cause_q;
  reg [AJG_ADDR_W-1:0] cfg_err_addr_q;

  // An AXI error beat takes precedence over a decode error reported in the same cycle. An error
  // that meets the clear of VALID is kept rather than lost.
  wire cfg_err_any = axr_err_valid || dec_err_valid;
  wire cfg_err_capture = cfg_err_any && (!cfg_err_valid_q || cfg_err_clear);
  wire [CAUSE_W-1:0] cfg_err_axr_cause = axr_err_hdr ? AJG_CAUSE_HEADER : AJG_CAUSE_AXI;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_err_valid_q <= 1'b0;
      cfg_err_resp_q  <= {RESP_W{1'b0}};
      cfg_err_band_q  <= {AJG_BAND_W{1'b0}};
      cfg_err_old_q   <= 1'b0;
      cfg_err_layer_q <= 1'b0;
      cfg_err_cause_q <= {CAUSE_W{1'b0}};
      cfg_err_addr_q  <= {AJG_ADDR_W{1'b0}};
    end else begin
      cfg_err_valid_q <= cfg_err_capture || (cfg_err_valid_q && !cfg_err_clear);
      if (cfg_err_capture && axr_err_valid) begin
        cfg_err_resp_q  <= axr_err_resp;
        cfg_err_band_q  <= axr_err_band;
        cfg_err_old_q   <= axr_err_old;
        cfg_err_layer_q <= axr_err_layer;
        cfg_err_cause_q <= cfg_err_axr_cause;
        cfg_err_addr_q  <= axr_err_addr;
      end else if (cfg_err_capture) begin
        cfg_err_resp_q  <= RESP_OKAY;
        cfg_err_band_q  <= dec_err_band;
        cfg_err_old_q   <= dec_err_old;
        cfg_err_layer_q <= dec_err_layer;
        cfg_err_cause_q <= dec_err_cause;
        cfg_err_addr_q  <= dec_err_addr;
      end
    end
  end

  // INTERRUPTS
  reg [AJG_INTS-1:0] cfg_int_status_q;
  reg cfg_irq_q;
  reg [AJG_INTS-1:0] cfg_int_set;

  always @(*) begin
    cfg_int_set = {AJG_INTS{1'b0}};
    cfg_int_set[AJG_INT_FRAME_END] = cfg_frame_end;
    cfg_int_set[AJG_INT_LATCHED] = cfg_apply;
    cfg_int_set[AJG_INT_COMMIT_REJECT] = cfg_commit_reject;
    cfg_int_set[AJG_INT_UNDERFLOW] = mon_underflow;
    cfg_int_set[AJG_INT_AXI_ERROR] = axr_err_valid;
    cfg_int_set[AJG_INT_LOCK_LOST] = tgen_lock_lost;
    cfg_int_set[AJG_INT_IDLE] = cfg_idle_d && !cfg_idle_q;
    cfg_int_set[AJG_INT_DECODE_ERROR] = dec_err_valid;
  end

  wire [AJG_INTS-1:0] cfg_int_status_d = (cfg_int_status_q & ~cfg_int_clear) | cfg_int_set;

  // The interrupt is taken from next-state values so that it tracks the registers without lag.
  // The commit outcome arrives late from the checks of the apply, so it joins the OR last.
  reg  [AJG_INTS-1:0] cfg_int_early;

  always @(*) begin
    cfg_int_early = cfg_int_status_d;
    cfg_int_early[AJG_INT_LATCHED] = cfg_int_status_q[AJG_INT_LATCHED]
        && !cfg_int_clear[AJG_INT_LATCHED];
    cfg_int_early[AJG_INT_COMMIT_REJECT] = cfg_int_status_q[AJG_INT_COMMIT_REJECT]
        && !cfg_int_clear[AJG_INT_COMMIT_REJECT];
  end

  wire cfg_irq_d = |(cfg_int_early & cfg_int_enable_d)
      || (cfg_apply && cfg_int_enable_d[AJG_INT_LATCHED])
      || (cfg_commit_reject && cfg_int_enable_d[AJG_INT_COMMIT_REJECT]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_int_status_q <= {AJG_INTS{1'b0}};
      cfg_irq_q        <= 1'b0;
    end else begin
      cfg_int_status_q <= cfg_int_status_d;
      cfg_irq_q        <= cfg_irq_d;
    end
  end

  // RESULTS
  assign cfg_idle            = cfg_idle_q;
  assign cfg_frame_failed    = cfg_frame_failed_q;
  assign cfg_min_slack       = cfg_min_slack_q;
  assign cfg_first_slack     = cfg_first_slack_q;
  assign cfg_frame_count     = cfg_frame_count_q;
  assign cfg_frame_crc       = cfg_frame_crc_q;
  assign cfg_underflow_count = cfg_underflow_count_q;
  assign cfg_err_valid       = cfg_err_valid_q;
  assign cfg_err_resp        = cfg_err_resp_q;
  assign cfg_err_band        = cfg_err_band_q;
  assign cfg_err_old         = cfg_err_old_q;
  assign cfg_err_layer       = cfg_err_layer_q;
  assign cfg_err_cause       = cfg_err_cause_q;
  assign cfg_err_addr        = cfg_err_addr_q;
  assign cfg_int_status      = cfg_int_status_q;
  assign irq                 = cfg_irq_q;

endmodule
