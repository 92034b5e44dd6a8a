// Frame sequencer and frame lock of the timing generator
module ajg_tgen_lock (
    clk,
    rst_n,
    cfg_enable,
    cfg_valid,
    cfg_lock_mode,
    frame_lock_in,
    tgen_frame_last,
    frame_lock_out,
    tgen_running,
    tgen_locked,
    tgen_lock_lost,
    tgen_run,
    tgen_begin
);

  `include "ajg_defs.vh"

  input clk;
  input rst_n;
  input cfg_enable;
  input cfg_valid;
  input [1:0] cfg_lock_mode;
  input frame_lock_in;
  input tgen_frame_last;  // last slot of the frame
  output frame_lock_out;
  output tgen_running;
  output tgen_locked;
  output tgen_lock_lost;
  output tgen_run;
  output tgen_begin;  // first line of the frame loads

  // SEQUENCER STATES
  localparam TGEN_ST_W = 3;
  localparam [TGEN_ST_W-1:0] TGEN_STOP = 3'd0;
  localparam [TGEN_ST_W-1:0] TGEN_GAP = 3'd1;
  localparam [TGEN_ST_W-1:0] TGEN_RUN = 3'd2;
  localparam [TGEN_ST_W-1:0] TGEN_HOLD = 3'd3;
  localparam [TGEN_ST_W-1:0] TGEN_DRAIN = 3'd4;

  // WIDTHS AND LIMITS
  localparam TGEN_GAP_W = 2;
  localparam TGEN_GAP_LAST_I = AJG_LOCK_DELAY - 1;
  localparam [TGEN_GAP_W-1:0] TGEN_GAP_LAST = TGEN_GAP_LAST_I[TGEN_GAP_W-1:0];
  localparam [TGEN_GAP_W-1:0] TGEN_GAP_DECIDE = 2'd1;  // slave looks at the pulse of cycle E
  localparam [TGEN_GAP_W-1:0] TGEN_GAP_PULSE = 2'd2;  // resume point after a pulse seen in hold
  localparam TGEN_CYC_W = 32;  // frame length in cycles, saturating
  localparam [TGEN_CYC_W-1:0] TGEN_CYC_MAX = {TGEN_CYC_W{1'b1}};
  localparam TGEN_DRAIN_W = $clog2(AJG_L + AJG_D);
  localparam [TGEN_DRAIN_W-1:0] TGEN_DRAIN_LAST = AJG_L + AJG_D - 1;

  // SEQUENCER AND LOCK
  reg [TGEN_ST_W-1:0] tgen_state_q;
  reg [TGEN_GAP_W-1:0] tgen_gap_q;
  reg tgen_decide_q;  // gap follows a start or a frame end in slave mode
  reg tgen_lock_in_q;
  reg tgen_lock_out_q;
  reg tgen_locked_q;
  reg tgen_lock_lost_q;
  reg tgen_seen_q;  // pulse seen since the last decision
  reg [TGEN_CYC_W-1:0] tgen_cyc_q;
  reg [TGEN_CYC_W-1:0] tgen_hold_left_q;
  reg tgen_hold_expired_q;
  reg [TGEN_DRAIN_W-1:0] tgen_drain_q;

  wire tgen_slave = (cfg_lock_mode == AJG_LOCK_SLAVE);
  wire tgen_start = (tgen_state_q == TGEN_STOP) && cfg_enable && cfg_valid;

  assign tgen_run   = (tgen_state_q == TGEN_RUN);
  assign tgen_begin = (tgen_state_q == TGEN_GAP) && (tgen_gap_q == TGEN_GAP_LAST);

  // SEQUENCER
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tgen_state_q <= TGEN_STOP;
      tgen_gap_q <= {TGEN_GAP_W{1'b0}};
      tgen_decide_q <= 1'b0;
      tgen_lock_out_q <= 1'b0;
      tgen_locked_q <= 1'b0;
      tgen_lock_lost_q <= 1'b0;
      tgen_seen_q <= 1'b0;
      tgen_cyc_q <= {TGEN_CYC_W{1'b0}};
      tgen_drain_q <= {TGEN_DRAIN_W{1'b0}};
    end else begin
      tgen_lock_out_q <= 1'b0;
      tgen_lock_lost_q <= 1'b0;
      tgen_decide_q <= 1'b0;
      tgen_gap_q <= tgen_gap_q + {{(TGEN_GAP_W - 1) {1'b0}}, 1'b1};
      tgen_drain_q <= tgen_drain_q - {{(TGEN_DRAIN_W - 1) {1'b0}}, 1'b1};
      if (tgen_cyc_q != TGEN_CYC_MAX) begin
        tgen_cyc_q <= tgen_cyc_q + {{(TGEN_CYC_W - 1) {1'b0}}, 1'b1};
      end
      if (tgen_slave) begin
        tgen_seen_q <= tgen_seen_q || tgen_lock_in_q;
      end else begin
        tgen_seen_q   <= 1'b0;
        tgen_locked_q <= 1'b0;
      end

      case (tgen_state_q)
        TGEN_STOP: begin
          tgen_locked_q <= 1'b0;
          tgen_seen_q   <= 1'b0;
          if (tgen_start) begin
            tgen_state_q <= TGEN_GAP;
            tgen_gap_q <= {TGEN_GAP_W{1'b0}};
            tgen_cyc_q <= {TGEN_CYC_W{1'b0}};
            tgen_lock_out_q <= !tgen_slave;
            tgen_decide_q <= tgen_slave;
          end
        end

        TGEN_GAP: begin
          if (tgen_begin) begin
            tgen_state_q <= TGEN_RUN;
          end
          // Slave decision one cycle after E, from the registered pulse
          tgen_decide_q <= tgen_decide_q && (tgen_gap_q != TGEN_GAP_DECIDE);
          if (tgen_decide_q && (tgen_gap_q == TGEN_GAP_DECIDE)) begin
            tgen_seen_q <= 1'b0;
            if (tgen_locked_q) begin
              tgen_locked_q <= tgen_lock_in_q;
              tgen_lock_lost_q <= !tgen_lock_in_q;
            end else if (tgen_lock_in_q) begin
              tgen_locked_q <= 1'b1;
            end else if (tgen_seen_q) begin
              tgen_state_q <= TGEN_HOLD;
            end
          end
        end

        TGEN_RUN: begin
          if (tgen_frame_last) begin
            tgen_gap_q <= {TGEN_GAP_W{1'b0}};
            tgen_cyc_q <= {TGEN_CYC_W{1'b0}};
            if (cfg_enable) begin
              tgen_state_q <= TGEN_GAP;
              tgen_lock_out_q <= !tgen_slave;
              tgen_decide_q <= tgen_slave;
            end else begin
              tgen_state_q  <= TGEN_DRAIN;
              tgen_drain_q  <= TGEN_DRAIN_LAST;
              tgen_locked_q <= 1'b0;
            end
          end
        end

        TGEN_HOLD: begin
          tgen_seen_q <= 1'b0;
          if (!cfg_enable) begin
            tgen_state_q <= TGEN_DRAIN;
            tgen_drain_q <= TGEN_DRAIN_LAST;
          end else if (tgen_lock_in_q) begin
            tgen_state_q <= TGEN_GAP;
            tgen_gap_q <= TGEN_GAP_PULSE;
            tgen_cyc_q <= {{(TGEN_CYC_W - TGEN_GAP_W) {1'b0}}, TGEN_GAP_PULSE};
            tgen_locked_q <= 1'b1;
          end else if (tgen_hold_expired_q) begin
            tgen_state_q <= TGEN_GAP;
            tgen_gap_q   <= TGEN_GAP_DECIDE;
            tgen_cyc_q   <= {{(TGEN_CYC_W - TGEN_GAP_W) {1'b0}}, TGEN_GAP_DECIDE};
          end
        end

        TGEN_DRAIN: begin
          if (tgen_drain_q == {TGEN_DRAIN_W{1'b0}}) begin
            tgen_state_q <= TGEN_STOP;
          end
        end

        default: begin
          tgen_state_q <= TGEN_STOP;
        end
      endcase
    end
  end

  // LOCK INPUT AND HOLD LIMIT
  // A pulse is dropped in a cycle in which the generator is stopped, so the
  // pulse of the cycle before a start never counts for the first frame.
  // The hold budget is the length of the frame that just ended, counted
  // from the cycle that played the part of its E.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tgen_lock_in_q <= 1'b0;
      tgen_hold_left_q <= {TGEN_CYC_W{1'b0}};
      tgen_hold_expired_q <= 1'b0;
    end else begin
      tgen_lock_in_q <= frame_lock_in && tgen_running;
      tgen_hold_expired_q <= (tgen_hold_left_q == {TGEN_CYC_W{1'b0}});
      if (tgen_frame_last) begin
        tgen_hold_left_q <= tgen_cyc_q;
      end else if (tgen_hold_left_q != {TGEN_CYC_W{1'b0}}) begin
        tgen_hold_left_q <= tgen_hold_left_q - {{(TGEN_CYC_W - 1) {1'b0}}, 1'b1};
      end
    end
  end

  // OUTPUTS
  assign frame_lock_out = tgen_lock_out_q;
  assign tgen_running = (tgen_state_q != TGEN_STOP);
  assign tgen_locked = tgen_locked_q;
  assign tgen_lock_lost = tgen_lock_lost_q;

endmodule
