// Timing generator with rational cadence and frame lock
module ajg_tgen (
    clk,
    rst_n,
    cfg_enable,
    cfg_valid,
    cfg_lock_mode,
    cfg_h_total,
    cfg_h_active_start,
    cfg_h_active,
    cfg_v_total,
    cfg_v_active_start,
    cfg_v_active,
    cfg_cadence_num,
    cfg_cadence_den,
    cfg_prefetch_line,
    cfg_latch_line,
    cfg_win_x,
    cfg_win_y,
    cfg_out_w,
    cfg_out_h,
    cfg_band_skip,
    cfg_band_last,
    cfg_ovl_en,
    cfg_ovl_x,
    cfg_ovl_y,
    cfg_ovl_w,
    cfg_ovl_h,
    frame_lock_in,
    frame_lock_out,
    tgen_running,
    tgen_locked,
    tgen_lock_lost,
    tgen_frame_start,
    tgen_frame_end,
    tgen_line,
    tgen_latch,
    tgen_prefetch,
    tgen_band_due,
    tgen_band_due_band,
    tgen_band_due_line,
    tgen_shift_latch,
    tgen_shift_pair,
    tgen_shift_band,
    tgen_de,
    tgen_de_win,
    tgen_de_line_first,
    tgen_de_frame_first,
    tgen_de_frame_last,
    tgen_de_band_first,
    tgen_de_band,
    tgen_de_ovl
);

  `include "ajg_defs.vh"

  input clk;
  input rst_n;
  input cfg_enable;
  input cfg_valid;
  input [1:0] cfg_lock_mode;
  input [AJG_COORD_W-1:0] cfg_h_total;
  input [AJG_COORD_W-1:0] cfg_h_active_start;
  input [AJG_COORD_W-1:0] cfg_h_active;
  input [AJG_COORD_W-1:0] cfg_v_total;
  input [AJG_COORD_W-1:0] cfg_v_active_start;
  input [AJG_COORD_W-1:0] cfg_v_active;
  input [AJG_CAD_W-1:0] cfg_cadence_num;
  input [AJG_CAD_W-1:0] cfg_cadence_den;
  input [AJG_COORD_W-1:0] cfg_prefetch_line;
  input [AJG_COORD_W-1:0] cfg_latch_line;
  input [AJG_COORD_W-1:0] cfg_win_x;
  input [AJG_COORD_W-1:0] cfg_win_y;
  input [AJG_COORD_W-1:0] cfg_out_w;
  input [AJG_COORD_W-1:0] cfg_out_h;
  input [3:0] cfg_band_skip;
  input [AJG_BAND_W-1:0] cfg_band_last;
  input cfg_ovl_en;
  input [AJG_COORD_W-1:0] cfg_ovl_x;
  input [AJG_COORD_W-1:0] cfg_ovl_y;
  input [AJG_COORD_W-1:0] cfg_ovl_w;
  input [AJG_COORD_W-1:0] cfg_ovl_h;
  input frame_lock_in;
  output frame_lock_out;
  output tgen_running;
  output tgen_locked;
  output tgen_lock_lost;
  output tgen_frame_start;
  output tgen_frame_end;
  output [AJG_COORD_W-1:0] tgen_line;
  output tgen_latch;
  output tgen_prefetch;
  output tgen_band_due;
  output [AJG_BAND_W-1:0] tgen_band_due_band;
  output [AJG_COORD_W-1:0] tgen_band_due_line;
  output tgen_shift_latch;  // shift latch event of band tgen_shift_band
  output tgen_shift_pair;  // the event also latches band 1
  output [AJG_BAND_W-1:0] tgen_shift_band;
  output tgen_de;
  output tgen_de_win;
  output tgen_de_line_first;
  output tgen_de_frame_first;
  output tgen_de_frame_last;
  output tgen_de_band_first;
  output [AJG_BAND_W-1:0] tgen_de_band;
  output [1:0] tgen_de_ovl;  // pixel 1 and pixel 0 inside the overlay rectangle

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
  localparam TGEN_ACC_W = AJG_CAD_W + 3;  // signed cadence sums
  localparam TGEN_CYC_W = 32;  // frame length in cycles, saturating
  localparam [TGEN_CYC_W-1:0] TGEN_CYC_MAX = {TGEN_CYC_W{1'b1}};
  localparam TGEN_SUM_W = AJG_COORD_W + 2;  // coordinate sums before halving
  localparam TGEN_VPOS_W = AJG_BAND_W + 4;  // window line plus skip
  localparam TGEN_DRAIN_W = $clog2(AJG_L + AJG_D);
  localparam [TGEN_DRAIN_W-1:0] TGEN_DRAIN_LAST = AJG_L + AJG_D - 1;

  // DE PIPELINE FIELDS
  localparam TGEN_DE_W = 6;
  localparam TGEN_DE_BIT = 0;
  localparam TGEN_WIN_BIT = 1;
  localparam TGEN_LINE_FIRST_BIT = 2;
  localparam TGEN_FRAME_FIRST_BIT = 3;
  localparam TGEN_FRAME_LAST_BIT = 4;
  localparam TGEN_BAND_FIRST_BIT = 5;
  localparam TGEN_PIPE_W = TGEN_DE_W * AJG_L;
  localparam TGEN_OUT_LSB = TGEN_DE_W * (AJG_L - 1);
  localparam TGEN_PRE_LSB = TGEN_DE_W * (AJG_L - 2);

  // HORIZONTAL FLAGS OF A SLOT FROM THE NEW COPY
  localparam TGEN_HF_W = 7;
  localparam TGEN_HF_ACT = 0;
  localparam TGEN_HF_WIN = 1;
  localparam TGEN_HF_U0 = 2;
  localparam TGEN_HF_FIRST = 3;
  localparam TGEN_HF_FINAL = 4;
  localparam TGEN_HF_OVL0 = 5;
  localparam TGEN_HF_OVL1 = 6;
  localparam TGEN_LATE_W = 3;  // T + 2 to T + 4, until the registered slot limits hold the new copy

  // OVERLAY DELAY LINE
  localparam TGEN_OVL_EARLY = 4;  // stages before the row flag is applied
  localparam TGEN_OVL_EARLY_W = 3 * TGEN_OVL_EARLY;  // column flags and line tag
  localparam TGEN_OVL_PIPE_W = 2 * (AJG_L - 1 - TGEN_OVL_EARLY);

  // SEQUENCER AND LOCK
  reg [TGEN_ST_W-1:0] tgen_state_q;
  reg [TGEN_GAP_W-1:0] tgen_gap_q;
  reg tgen_decide_q;  // gap follows a frame end in slave mode
  reg tgen_lock_in_q;
  reg tgen_lock_out_q;
  reg tgen_locked_q;
  reg tgen_lock_lost_q;
  reg tgen_seen_q;  // pulse seen since the last decision
  reg [TGEN_CYC_W-1:0] tgen_cyc_q;
  reg [TGEN_CYC_W-1:0] tgen_hold_left_q;
  reg tgen_hold_expired_q;
  reg [TGEN_DRAIN_W-1:0] tgen_drain_q;

  // CADENCE AND COUNTERS
  reg [AJG_CAD_W-1:0] tgen_acc_q;
  reg [AJG_COORD_W-1:0] tgen_slot_idx_q;
  reg [AJG_COORD_W-1:0] tgen_line_q;
  reg [AJG_COORD_W-1:0] tgen_line_next_q;

  // FLAGS OF THE NEXT SLOT OF THE LINE
  reg tgen_h_last_q;
  reg tgen_h_act_q;
  reg tgen_h_win_q;
  reg tgen_h_u0_q;
  reg tgen_h_first_q;
  reg tgen_h_final_q;
  reg tgen_h_ovl0_q;
  reg tgen_h_ovl1_q;

  // FLAGS OF THE CURRENT LINE
  reg tgen_v_act_q;
  reg tgen_v_first_q;
  reg tgen_v_final_q;
  reg tgen_v_win_q;
  reg tgen_v_band_first_q;
  reg tgen_v_last_q;
  reg [TGEN_VPOS_W-1:0] tgen_vpos_q;

  // FLAGS OF THE NEXT LINE
  reg tgen_n_act_q;
  reg tgen_n_first_q;
  reg tgen_n_final_q;
  reg tgen_n_win_q;
  reg tgen_n_win_first_q;
  reg tgen_n_last_q;
  reg tgen_n_latch_q;
  reg tgen_n_prefetch_q;
  reg [TGEN_VPOS_W-1:0] tgen_n_vpos_q;

  // FRAME EVENTS
  reg tgen_latched_q;
  reg tgen_prefetched_q;
  reg tgen_frame_start_q;
  reg tgen_frame_end_q;
  reg tgen_latch_q;
  reg tgen_apply_q;  // first cycle of a copy applied at the latch
  reg [TGEN_LATE_W-1:0] tgen_apply_late_q;
  reg tgen_prefetch_q;
  reg tgen_band_due_q;
  reg [AJG_BAND_W-1:0] tgen_band_due_band_q;
  reg [AJG_COORD_W-1:0] tgen_band_due_line_q;

  // DE TIMELINE
  reg [TGEN_PIPE_W-1:0] tgen_de_pipe_q;
  reg [AJG_BAND_W-1:0] tgen_de_band_q;

  // HORIZONTAL AND VERTICAL LIMITS
  reg [AJG_COORD_W-1:0] tgen_hs_m2_q;
  reg [AJG_COORD_W-1:0] tgen_ha0_m1_q;
  reg [AJG_COORD_W-1:0] tgen_ha1_m1_q;
  reg [AJG_COORD_W-1:0] tgen_ha1_m2_q;
  reg tgen_ha0_zero_q;
  reg tgen_ha1_one_q;
  reg [TGEN_SUM_W-1:0] tgen_hw0_q;
  reg [AJG_COORD_W-1:0] tgen_w0_m1_q;
  reg [AJG_COORD_W-1:0] tgen_w1_m1_q;
  reg tgen_w0_zero_q;
  reg [TGEN_SUM_W-1:0] tgen_v_end_q;
  reg [TGEN_SUM_W-1:0] tgen_v_fin_q;
  reg [TGEN_SUM_W-1:0] tgen_wv0_q;
  reg [TGEN_SUM_W-1:0] tgen_wv1_q;
  reg [AJG_COORD_W-1:0] tgen_vt_m1_q;

  // OVERLAY LIMITS
  // Pixel 0 of slot s is at 2s - H_ACTIVE_START - WIN_X, so with A and B the rectangle's ends
  // plus H_ACTIVE_START + WIN_X, pixel 0 is inside for ceil(A/2) <= s < ceil(B/2) and pixel 1
  // for floor(A/2) <= s < floor(B/2).
  reg [TGEN_SUM_W-1:0] tgen_oa_q;
  reg [TGEN_SUM_W-1:0] tgen_ob_q;
  reg [AJG_COORD_W-1:0] tgen_o0s_m1_q;
  reg [AJG_COORD_W-1:0] tgen_o0e_m1_q;
  reg [AJG_COORD_W-1:0] tgen_o1s_m1_q;
  reg [AJG_COORD_W-1:0] tgen_o1e_m1_q;
  reg tgen_o0_zero_q;  // pixel 0 of slot 0 inside
  reg tgen_o1_zero_q;
  reg [TGEN_SUM_W-1:0] tgen_ov0_q;
  reg [TGEN_SUM_W-1:0] tgen_ov1_q;

  wire tgen_slave = (cfg_lock_mode == AJG_LOCK_SLAVE);
  wire tgen_run = (tgen_state_q == TGEN_RUN);
  wire tgen_start = (tgen_state_q == TGEN_STOP) && cfg_enable && cfg_valid;

  // CADENCE
  // The cadence differences are registered, so the look-ahead is one
  // two-input sum. A new cadence therefore takes effect a cycle after the
  // rest of the active copy.
  wire [TGEN_ACC_W-1:0] tgen_num_ext = {3'b000, cfg_cadence_num};
  wire [TGEN_ACC_W-1:0] tgen_den_ext = {3'b000, cfg_cadence_den};
  wire [TGEN_ACC_W-1:0] tgen_over_next = tgen_num_ext - tgen_den_ext;
  reg [AJG_CAD_W-1:0] tgen_cad_num_q;
  reg [AJG_CAD_W-1:0] tgen_cad_over_q;  // NUM - DEN, low bits
  reg [TGEN_ACC_W-1:0] tgen_cad_idle_q;  // 2 NUM - DEN
  reg [TGEN_ACC_W-1:0] tgen_cad_slot_q;  // 2 NUM - 2 DEN

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tgen_cad_num_q  <= {AJG_CAD_W{1'b0}};
      tgen_cad_over_q <= {AJG_CAD_W{1'b0}};
      tgen_cad_idle_q <= {TGEN_ACC_W{1'b0}};
      tgen_cad_slot_q <= {TGEN_ACC_W{1'b0}};
    end else begin
      tgen_cad_num_q <= cfg_cadence_num;
      tgen_cad_over_q <= tgen_over_next[AJG_CAD_W-1:0];
      tgen_cad_idle_q <= {tgen_num_ext[TGEN_ACC_W-2:0], 1'b0} - tgen_den_ext;
      tgen_cad_slot_q <= {tgen_num_ext[TGEN_ACC_W-2:0], 1'b0} - {tgen_den_ext[TGEN_ACC_W-2:0], 1'b0};
    end
  end

  wire [TGEN_ACC_W-1:0] tgen_acc_ext = {3'b000, tgen_acc_q};
  wire [TGEN_ACC_W-1:0] tgen_ahead_idle = tgen_acc_ext + tgen_cad_idle_q;
  wire [TGEN_ACC_W-1:0] tgen_ahead_slot = tgen_acc_ext + tgen_cad_slot_q;
  reg tgen_fits_q;  // acc + NUM >= DEN in this cycle
  wire tgen_slot = tgen_run && tgen_fits_q;
  wire tgen_slot_ahead = tgen_slot ? !tgen_ahead_slot[TGEN_ACC_W-1]
                                   : !tgen_ahead_idle[TGEN_ACC_W-1];

  // NEXT SLOT TEST
  // The slot test is registered, because the slot fans out to every line
  // flag enable. Each of the three next accumulator values is summed with
  // the next cadence difference in parallel. The accumulator keeps only its
  // low AJG_CAD_W bits, so a carry out of them takes 2^AJG_CAD_W off a sum.
  wire [AJG_CAD_W:0] tgen_low_over = {1'b0, tgen_acc_q} + {1'b0, tgen_cad_over_q};
  wire [AJG_CAD_W:0] tgen_low_sum = {1'b0, tgen_acc_q} + {1'b0, tgen_cad_num_q};
  wire [TGEN_ACC_W-1:0] tgen_next_over = tgen_acc_ext + {3'b000, tgen_cad_over_q} + tgen_over_next;
  wire [TGEN_ACC_W-1:0] tgen_next_sum = tgen_acc_ext + {3'b000, tgen_cad_num_q} + tgen_over_next;
  wire tgen_fits_zero = !tgen_over_next[TGEN_ACC_W-1];
  wire tgen_fits_over = !tgen_next_over[TGEN_ACC_W-1]
      && !(tgen_low_over[AJG_CAD_W] && (tgen_next_over[TGEN_ACC_W-2:AJG_CAD_W] == 2'b00));
  wire tgen_fits_sum = !tgen_next_sum[TGEN_ACC_W-1]
      && !(tgen_low_sum[AJG_CAD_W] && (tgen_next_sum[TGEN_ACC_W-2:AJG_CAD_W] == 2'b00));

  // LINE AND FRAME BOUNDARIES
  wire tgen_line_end = tgen_slot && tgen_h_last_q;
  wire tgen_frame_last = tgen_line_end && tgen_v_last_q;
  wire tgen_next_line = tgen_line_end && !tgen_v_last_q;
  wire tgen_begin = (tgen_state_q == TGEN_GAP) && (tgen_gap_q == TGEN_GAP_LAST);
  wire tgen_load_line = tgen_begin || tgen_next_line;
  wire tgen_prefetch_fire = tgen_next_line && tgen_latched_q && tgen_n_prefetch_q
      && !tgen_prefetched_q;

  // SLOT COMPARES FOR THE INDEX AFTER THIS ONE
  wire tgen_eq_hs_m2 = (tgen_slot_idx_q == tgen_hs_m2_q);
  wire tgen_eq_ha0_m1 = (tgen_slot_idx_q == tgen_ha0_m1_q);
  wire tgen_eq_ha1_m1 = (tgen_slot_idx_q == tgen_ha1_m1_q);
  wire tgen_eq_ha1_m2 = (tgen_slot_idx_q == tgen_ha1_m2_q);
  wire tgen_eq_w0_m1 = (tgen_slot_idx_q == tgen_w0_m1_q);
  wire tgen_eq_w1_m1 = (tgen_slot_idx_q == tgen_w1_m1_q);
  wire tgen_eq_o0s_m1 = (tgen_slot_idx_q == tgen_o0s_m1_q);
  wire tgen_eq_o0e_m1 = (tgen_slot_idx_q == tgen_o0e_m1_q);
  wire tgen_eq_o1s_m1 = (tgen_slot_idx_q == tgen_o1s_m1_q);
  wire tgen_eq_o1e_m1 = (tgen_slot_idx_q == tgen_o1e_m1_q);

  // LATCH LINE FROM THE NEW COPY
  // The line that starts in the latch cycle took its flags from the old
  // copy. In the next cycle its vertical flags are rebuilt from the new one,
  // which drives that cycle directly and is registered for the rest of the
  // line.
  wire [TGEN_SUM_W-1:0] tgen_line_ext = {2'b00, tgen_line_q};
  wire [TGEN_SUM_W-1:0] tgen_copy_end = {2'b00, cfg_v_active_start} + {2'b00, cfg_v_active};
  wire [TGEN_SUM_W-1:0] tgen_copy_wv0 = {2'b00, cfg_v_active_start} + {2'b00, cfg_win_y};
  wire [TGEN_SUM_W-1:0] tgen_copy_wv1 = tgen_copy_wv0 + {2'b00, cfg_out_h};
  wire [TGEN_VPOS_W-1:0] tgen_copy_vpos = tgen_line_q[TGEN_VPOS_W-1:0]
      - tgen_copy_wv0[TGEN_VPOS_W-1:0] + {{(TGEN_VPOS_W - 4) {1'b0}}, cfg_band_skip};
  wire tgen_copy_act = (tgen_line_q >= cfg_v_active_start) && (tgen_line_ext < tgen_copy_end);
  wire tgen_copy_first = (tgen_line_q == cfg_v_active_start);
  wire tgen_copy_final = (tgen_line_ext + 15'd1 == tgen_copy_end);
  wire tgen_copy_win = (tgen_line_ext >= tgen_copy_wv0) && (tgen_line_ext < tgen_copy_wv1);
  wire tgen_copy_band_first = tgen_copy_win
      && ((tgen_line_ext == tgen_copy_wv0) || (tgen_copy_vpos[3:0] == 4'd0));
  wire tgen_copy_last = (tgen_line_next_q >= cfg_v_total);

  // Its horizontal flags come from the new copy until the registered slot
  // limits hold it, in T + 1 to T + 4. The line has had at most five slots by
  // then, so the limits are needed only up to pixel 12. Each is summed on
  // four bits and saturates at 15, which keeps the compares exact.
  function [3:0] near_sum;
    input [3:0] base;
    input [AJG_COORD_W-1:0] value;
    reg [4:0] sum;
    begin
      sum = {1'b0, base} + {1'b0, value[3:0]};
      near_sum = ((value[AJG_COORD_W-1:4] != {(AJG_COORD_W - 4) {1'b0}}) || (sum > 5'd14)) ? 4'd15
          : sum[3:0];
    end
  endfunction

  function [TGEN_HF_W-1:0] slot_flags;
    input [2:0] slot;
    input [3:0] act_start;
    input [3:0] act_end;
    input [3:0] win_start;
    input [3:0] win_end;
    input [3:0] ovl_start;
    input [3:0] ovl_end;
    reg [4:0] pixel;
    begin
      pixel = {1'b0, slot, 1'b0};
      slot_flags[TGEN_HF_ACT] = ({1'b0, act_start} <= pixel) && ({1'b0, act_end} > pixel);
      slot_flags[TGEN_HF_WIN] = ({1'b0, win_start} <= pixel) && ({1'b0, win_end} > pixel);
      slot_flags[TGEN_HF_U0] = ({1'b0, win_start} == pixel);
      slot_flags[TGEN_HF_FIRST] = ({1'b0, act_start} == pixel);
      slot_flags[TGEN_HF_FINAL] = ({1'b0, act_end} == pixel + 5'd2);
      slot_flags[TGEN_HF_OVL0] = ({1'b0, ovl_start} <= pixel) && ({1'b0, ovl_end} > pixel);
      slot_flags[TGEN_HF_OVL1] = ({1'b0, ovl_start} <= pixel + 5'd1) && ({1'b0, ovl_end} > pixel + 5'd1);
    end
  endfunction

  wire [3:0] tgen_near_act_start = near_sum(4'd0, cfg_h_active_start);
  wire [3:0] tgen_near_act_end = near_sum(tgen_near_act_start, cfg_h_active);
  wire [3:0] tgen_near_win_start = near_sum(tgen_near_act_start, cfg_win_x);
  wire [3:0] tgen_near_win_end = near_sum(tgen_near_win_start, cfg_out_w);
  wire [3:0] tgen_near_ovl_start = near_sum(tgen_near_win_start, cfg_ovl_x);
  wire [3:0] tgen_near_ovl_end = near_sum(tgen_near_ovl_start, cfg_ovl_w);
  wire [2:0] tgen_slot_low = tgen_slot_idx_q[2:0];

  wire [TGEN_HF_W-1:0] tgen_copy_zero = slot_flags(3'd0, tgen_near_act_start, tgen_near_act_end,
      tgen_near_win_start, tgen_near_win_end, tgen_near_ovl_start, tgen_near_ovl_end);
  wire [TGEN_HF_W-1:0] tgen_copy_here = slot_flags(tgen_slot_low, tgen_near_act_start, tgen_near_act_end,
      tgen_near_win_start, tgen_near_win_end, tgen_near_ovl_start, tgen_near_ovl_end);
  wire [TGEN_HF_W-1:0] tgen_copy_after = slot_flags(tgen_slot_low + 3'd1, tgen_near_act_start,
      tgen_near_act_end, tgen_near_win_start, tgen_near_win_end, tgen_near_ovl_start, tgen_near_ovl_end);
  wire [TGEN_HF_W-1:0] tgen_copy_next = tgen_slot ? tgen_copy_after : tgen_copy_here;
  wire tgen_rebuild = tgen_apply_q || (tgen_apply_late_q != {TGEN_LATE_W{1'b0}});

  // CURRENT LINE FLAGS
  wire tgen_v_act = tgen_apply_q ? tgen_copy_act : tgen_v_act_q;
  wire tgen_v_first = tgen_apply_q ? tgen_copy_first : tgen_v_first_q;
  wire tgen_v_final = tgen_apply_q ? tgen_copy_final : tgen_v_final_q;
  wire tgen_v_win = tgen_apply_q ? tgen_copy_win : tgen_v_win_q;
  wire tgen_v_band_first = tgen_apply_q ? tgen_copy_band_first : tgen_v_band_first_q;
  wire [AJG_BAND_W-1:0] tgen_v_band = tgen_apply_q ? tgen_copy_vpos[TGEN_VPOS_W-1:4]
      : tgen_vpos_q[TGEN_VPOS_W-1:4];

  // CURRENT SLOT FLAGS
  wire tgen_h_act = tgen_apply_q ? tgen_copy_here[TGEN_HF_ACT] : tgen_h_act_q;
  wire tgen_h_win = tgen_apply_q ? tgen_copy_here[TGEN_HF_WIN] : tgen_h_win_q;
  wire tgen_h_u0 = tgen_apply_q ? tgen_copy_here[TGEN_HF_U0] : tgen_h_u0_q;
  wire tgen_h_first = tgen_apply_q ? tgen_copy_here[TGEN_HF_FIRST] : tgen_h_first_q;
  wire tgen_h_final = tgen_apply_q ? tgen_copy_here[TGEN_HF_FINAL] : tgen_h_final_q;
  wire tgen_h_ovl0 = tgen_apply_q ? tgen_copy_here[TGEN_HF_OVL0] : tgen_h_ovl0_q;
  wire tgen_h_ovl1 = tgen_apply_q ? tgen_copy_here[TGEN_HF_OVL1] : tgen_h_ovl1_q;

  // BAND DEADLINE LOOK-AHEAD
  wire tgen_n_band_first = tgen_n_win_q && (tgen_n_win_first_q || (tgen_n_vpos_q[3:0] == 4'd0));
  wire tgen_due_wrap = tgen_slot && tgen_h_last_q;
  wire tgen_u0_after = tgen_rebuild ? tgen_copy_after[TGEN_HF_U0] : tgen_eq_w0_m1;
  wire tgen_due_here = tgen_slot ? (!tgen_h_last_q && tgen_u0_after && tgen_v_band_first)
                                 : (tgen_h_u0 && tgen_v_band_first);
  wire tgen_due_next = tgen_due_wrap && !tgen_v_last_q && tgen_w0_zero_q && tgen_n_band_first;
  wire tgen_due = tgen_run && tgen_slot_ahead && (tgen_due_here || tgen_due_next);

  // EARLY DE FLAGS
  wire [TGEN_DE_W-1:0] tgen_early_de;
  assign tgen_early_de[TGEN_DE_BIT] = tgen_slot && tgen_h_act && tgen_v_act;
  assign tgen_early_de[TGEN_WIN_BIT] = tgen_slot && tgen_h_win && tgen_v_win;
  assign tgen_early_de[TGEN_LINE_FIRST_BIT] = tgen_slot && tgen_h_first && tgen_v_act;
  assign tgen_early_de[TGEN_FRAME_FIRST_BIT] = tgen_slot && tgen_h_first && tgen_v_first;
  assign tgen_early_de[TGEN_FRAME_LAST_BIT] = tgen_slot && tgen_h_final && tgen_v_final;
  assign tgen_early_de[TGEN_BAND_FIRST_BIT] = tgen_slot && tgen_h_u0 && tgen_v_band_first;

  // A slot in T itself was made from the old copy. Its flags are replaced in
  // T + 1, when it is in the first stage of the DE delay line. The line
  // started in T, so the index is 1 here exactly when T held a slot.
  wire tgen_fix_slot = tgen_apply_q && tgen_slot_idx_q[0];
  wire [TGEN_DE_W-1:0] tgen_fix_de;
  assign tgen_fix_de[TGEN_DE_BIT] = tgen_copy_zero[TGEN_HF_ACT] && tgen_copy_act;
  assign tgen_fix_de[TGEN_WIN_BIT] = tgen_copy_zero[TGEN_HF_WIN] && tgen_copy_win;
  assign tgen_fix_de[TGEN_LINE_FIRST_BIT] = tgen_copy_zero[TGEN_HF_FIRST] && tgen_copy_act;
  assign tgen_fix_de[TGEN_FRAME_FIRST_BIT] = tgen_copy_zero[TGEN_HF_FIRST] && tgen_copy_first;
  assign tgen_fix_de[TGEN_FRAME_LAST_BIT] = tgen_copy_zero[TGEN_HF_FINAL] && tgen_copy_final;
  assign tgen_fix_de[TGEN_BAND_FIRST_BIT] = tgen_copy_zero[TGEN_HF_U0] && tgen_copy_band_first;
  wire [TGEN_DE_W-1:0] tgen_de_first = tgen_fix_slot ? tgen_fix_de : tgen_de_pipe_q[TGEN_DE_W-1:0];

  // LIMIT ARITHMETIC
  wire [TGEN_SUM_W-1:0] tgen_h_total_ext = {2'b00, cfg_h_total};
  wire [TGEN_SUM_W-1:0] tgen_h_start_ext = {2'b00, cfg_h_active_start};
  wire [TGEN_SUM_W-1:0] tgen_h_active_ext = {2'b00, cfg_h_active};
  wire [TGEN_SUM_W-1:0] tgen_win_x_ext = {2'b00, cfg_win_x};
  wire [TGEN_SUM_W-1:0] tgen_out_w_ext = {2'b00, cfg_out_w};
  // Bit 0 of a doubled limit is always zero and the top bit is only a borrow.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TGEN_SUM_W-1:0] tgen_hs_m2 = tgen_h_total_ext - 15'd4;
  wire [TGEN_SUM_W-1:0] tgen_ha0_m1 = tgen_h_start_ext - 15'd2;
  wire [TGEN_SUM_W-1:0] tgen_ha1_m1 = tgen_h_start_ext + tgen_h_active_ext - 15'd2;
  wire [TGEN_SUM_W-1:0] tgen_ha1_m2 = tgen_h_start_ext + tgen_h_active_ext - 15'd4;
  wire [TGEN_SUM_W-1:0] tgen_w0_m1 = tgen_hw0_q - 15'd2;
  wire [TGEN_SUM_W-1:0] tgen_w1_m1 = tgen_hw0_q + tgen_out_w_ext - 15'd2;
  wire [TGEN_SUM_W-1:0] tgen_o0s_m1 = tgen_oa_q - 15'd1;
  wire [TGEN_SUM_W-1:0] tgen_o0e_m1 = tgen_ob_q - 15'd1;
  wire [TGEN_SUM_W-1:0] tgen_o1s_m1 = tgen_oa_q - 15'd2;
  wire [TGEN_SUM_W-1:0] tgen_o1e_m1 = tgen_ob_q - 15'd2;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [TGEN_SUM_W-1:0] tgen_line_next_ext = {2'b00, tgen_line_next_q};

  // LIMITS
  // Halved limits are compared with the slot index; a limit below zero
  // becomes all ones, which the index never reaches.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tgen_hs_m2_q <= {AJG_COORD_W{1'b0}};
      tgen_ha0_m1_q <= {AJG_COORD_W{1'b0}};
      tgen_ha1_m1_q <= {AJG_COORD_W{1'b0}};
      tgen_ha1_m2_q <= {AJG_COORD_W{1'b0}};
      tgen_ha0_zero_q <= 1'b0;
      tgen_ha1_one_q <= 1'b0;
      tgen_hw0_q <= {TGEN_SUM_W{1'b0}};
      tgen_w0_m1_q <= {AJG_COORD_W{1'b0}};
      tgen_w1_m1_q <= {AJG_COORD_W{1'b0}};
      tgen_w0_zero_q <= 1'b0;
      tgen_v_end_q <= {TGEN_SUM_W{1'b0}};
      tgen_v_fin_q <= {TGEN_SUM_W{1'b0}};
      tgen_wv0_q <= {TGEN_SUM_W{1'b0}};
      tgen_wv1_q <= {TGEN_SUM_W{1'b0}};
      tgen_vt_m1_q <= {AJG_COORD_W{1'b0}};
      tgen_oa_q <= {TGEN_SUM_W{1'b0}};
      tgen_ob_q <= {TGEN_SUM_W{1'b0}};
      tgen_o0s_m1_q <= {AJG_COORD_W{1'b0}};
      tgen_o0e_m1_q <= {AJG_COORD_W{1'b0}};
      tgen_o1s_m1_q <= {AJG_COORD_W{1'b0}};
      tgen_o1e_m1_q <= {AJG_COORD_W{1'b0}};
      tgen_o0_zero_q <= 1'b0;
      tgen_o1_zero_q <= 1'b0;
      tgen_ov0_q <= {TGEN_SUM_W{1'b0}};
      tgen_ov1_q <= {TGEN_SUM_W{1'b0}};
    end else begin
      tgen_hs_m2_q <= tgen_hs_m2[AJG_COORD_W:1];
      tgen_ha0_m1_q <= tgen_ha0_m1[AJG_COORD_W:1];
      tgen_ha1_m1_q <= tgen_ha1_m1[AJG_COORD_W:1];
      tgen_ha1_m2_q <= tgen_ha1_m2[AJG_COORD_W:1];
      tgen_ha0_zero_q <= (cfg_h_active_start[AJG_COORD_W-1:1] == {(AJG_COORD_W - 1) {1'b0}});
      tgen_ha1_one_q <= (tgen_h_start_ext + tgen_h_active_ext == 15'd2);
      tgen_hw0_q <= tgen_h_start_ext + tgen_win_x_ext;
      tgen_w0_m1_q <= tgen_w0_m1[AJG_COORD_W:1];
      tgen_w1_m1_q <= tgen_w1_m1[AJG_COORD_W:1];
      tgen_w0_zero_q <= (tgen_hw0_q == {TGEN_SUM_W{1'b0}});
      tgen_v_end_q <= {2'b00, cfg_v_active_start} + {2'b00, cfg_v_active};
      tgen_v_fin_q <= tgen_v_end_q - 15'd1;
      tgen_wv0_q <= {2'b00, cfg_v_active_start} + {2'b00, cfg_win_y};
      tgen_wv1_q <= tgen_wv0_q + {2'b00, cfg_out_h};
      tgen_vt_m1_q <= (cfg_v_total == {AJG_COORD_W{1'b0}}) ? {AJG_COORD_W{1'b0}}
          : cfg_v_total - 13'd1;
      tgen_oa_q <= tgen_hw0_q + {2'b00, cfg_ovl_x};
      tgen_ob_q <= tgen_oa_q + {2'b00, cfg_ovl_w};
      tgen_o0s_m1_q <= tgen_o0s_m1[AJG_COORD_W:1];
      tgen_o0e_m1_q <= tgen_o0e_m1[AJG_COORD_W:1];
      tgen_o1s_m1_q <= tgen_o1s_m1[AJG_COORD_W:1];
      tgen_o1e_m1_q <= tgen_o1e_m1[AJG_COORD_W:1];
      tgen_o0_zero_q <= (tgen_oa_q == {TGEN_SUM_W{1'b0}}) && (tgen_ob_q != {TGEN_SUM_W{1'b0}});
      tgen_o1_zero_q <= (tgen_oa_q[TGEN_SUM_W-1:1] == {(TGEN_SUM_W - 1) {1'b0}})
          && (tgen_ob_q[TGEN_SUM_W-1:1] != {(TGEN_SUM_W - 1) {1'b0}});
      tgen_ov0_q <= tgen_wv0_q + {2'b00, cfg_ovl_y};
      tgen_ov1_q <= tgen_ov0_q + {2'b00, cfg_ovl_h};
    end
  end

  // NEXT LINE FLAGS
  // Recomputed every cycle from the live copy, so a line that starts after
  // the latch line sees the new values.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tgen_n_act_q <= 1'b0;
      tgen_n_first_q <= 1'b0;
      tgen_n_final_q <= 1'b0;
      tgen_n_win_q <= 1'b0;
      tgen_n_win_first_q <= 1'b0;
      tgen_n_last_q <= 1'b0;
      tgen_n_latch_q <= 1'b0;
      tgen_n_prefetch_q <= 1'b0;
      tgen_n_vpos_q <= {TGEN_VPOS_W{1'b0}};
    end else begin
      tgen_n_act_q <= (tgen_line_next_q >= cfg_v_active_start)
          && (tgen_line_next_ext < tgen_v_end_q);
      tgen_n_first_q <= (tgen_line_next_q == cfg_v_active_start);
      tgen_n_final_q <= (tgen_line_next_ext == tgen_v_fin_q);
      tgen_n_win_q <= (tgen_line_next_ext >= tgen_wv0_q) && (tgen_line_next_ext < tgen_wv1_q);
      tgen_n_win_first_q <= (tgen_line_next_ext == tgen_wv0_q);
      tgen_n_last_q <= (tgen_line_next_q >= tgen_vt_m1_q);
      tgen_n_latch_q <= (tgen_line_next_q == cfg_latch_line);
      tgen_n_prefetch_q <= (tgen_line_next_q >= cfg_prefetch_line);
      tgen_n_vpos_q <= tgen_n_win_first_q ? {{(TGEN_VPOS_W - 4) {1'b0}}, cfg_band_skip}
          : tgen_vpos_q + {{(TGEN_VPOS_W - 1) {1'b0}}, 1'b1};
    end
  end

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
  // The hold budget is the length of the frame that just ended, counted
  // from the cycle that played the part of its E.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tgen_lock_in_q <= 1'b0;
      tgen_hold_left_q <= {TGEN_CYC_W{1'b0}};
      tgen_hold_expired_q <= 1'b0;
    end else begin
      tgen_lock_in_q <= frame_lock_in;
      tgen_hold_expired_q <= (tgen_hold_left_q == {TGEN_CYC_W{1'b0}});
      if (tgen_frame_last) begin
        tgen_hold_left_q <= tgen_cyc_q;
      end else if (tgen_hold_left_q != {TGEN_CYC_W{1'b0}}) begin
        tgen_hold_left_q <= tgen_hold_left_q - {{(TGEN_CYC_W - 1) {1'b0}}, 1'b1};
      end
    end
  end

  // ACCUMULATOR AND SLOT INDEX
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tgen_acc_q <= {AJG_CAD_W{1'b0}};
      tgen_fits_q <= 1'b1;
      tgen_slot_idx_q <= {AJG_COORD_W{1'b0}};
      tgen_h_last_q <= 1'b0;
      tgen_h_act_q <= 1'b0;
      tgen_h_win_q <= 1'b0;
      tgen_h_u0_q <= 1'b0;
      tgen_h_first_q <= 1'b0;
      tgen_h_final_q <= 1'b0;
      tgen_h_ovl0_q <= 1'b0;
      tgen_h_ovl1_q <= 1'b0;
    end else begin
      if (!tgen_run || tgen_frame_last) begin
        tgen_acc_q  <= {AJG_CAD_W{1'b0}};
        tgen_fits_q <= tgen_fits_zero;
      end else if (tgen_slot) begin
        tgen_acc_q  <= tgen_low_over[AJG_CAD_W-1:0];
        tgen_fits_q <= tgen_fits_over;
      end else begin
        tgen_acc_q  <= tgen_low_sum[AJG_CAD_W-1:0];
        tgen_fits_q <= tgen_fits_sum;
      end

      if (tgen_begin || tgen_line_end) begin
        tgen_slot_idx_q <= {AJG_COORD_W{1'b0}};
        tgen_h_last_q <= 1'b0;
        tgen_h_act_q <= tgen_ha0_zero_q;
        tgen_h_win_q <= tgen_w0_zero_q;
        tgen_h_u0_q <= tgen_w0_zero_q;
        tgen_h_first_q <= tgen_ha0_zero_q;
        tgen_h_final_q <= tgen_ha1_one_q;
        tgen_h_ovl0_q <= tgen_o0_zero_q;
        tgen_h_ovl1_q <= tgen_o1_zero_q;
      end else if (tgen_rebuild) begin
        if (tgen_slot) begin
          tgen_slot_idx_q <= tgen_slot_idx_q + {{(AJG_COORD_W - 1) {1'b0}}, 1'b1};
          tgen_h_last_q <= tgen_eq_hs_m2;
        end
        tgen_h_act_q <= tgen_copy_next[TGEN_HF_ACT];
        tgen_h_win_q <= tgen_copy_next[TGEN_HF_WIN];
        tgen_h_u0_q <= tgen_copy_next[TGEN_HF_U0];
        tgen_h_first_q <= tgen_copy_next[TGEN_HF_FIRST];
        tgen_h_final_q <= tgen_copy_next[TGEN_HF_FINAL];
        tgen_h_ovl0_q <= tgen_copy_next[TGEN_HF_OVL0];
        tgen_h_ovl1_q <= tgen_copy_next[TGEN_HF_OVL1];
      end else if (tgen_slot) begin
        tgen_slot_idx_q <= tgen_slot_idx_q + {{(AJG_COORD_W - 1) {1'b0}}, 1'b1};
        tgen_h_last_q <= tgen_eq_hs_m2;
        tgen_h_act_q <= tgen_eq_ha0_m1 || (tgen_h_act_q && !tgen_eq_ha1_m1);
        tgen_h_win_q <= tgen_eq_w0_m1 || (tgen_h_win_q && !tgen_eq_w1_m1);
        tgen_h_u0_q <= tgen_eq_w0_m1;
        tgen_h_first_q <= tgen_eq_ha0_m1;
        tgen_h_final_q <= tgen_eq_ha1_m2;
        // An empty range starts and ends on the same slot and never sets the flag.
        tgen_h_ovl0_q <= (tgen_eq_o0s_m1 || tgen_h_ovl0_q) && !tgen_eq_o0e_m1;
        tgen_h_ovl1_q <= (tgen_eq_o1s_m1 || tgen_h_ovl1_q) && !tgen_eq_o1e_m1;
      end
    end
  end

  // LINE COUNTER AND LINE FLAGS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tgen_line_q <= {AJG_COORD_W{1'b0}};
      tgen_line_next_q <= {AJG_COORD_W{1'b0}};
      tgen_v_act_q <= 1'b0;
      tgen_v_first_q <= 1'b0;
      tgen_v_final_q <= 1'b0;
      tgen_v_win_q <= 1'b0;
      tgen_v_band_first_q <= 1'b0;
      tgen_v_last_q <= 1'b0;
      tgen_vpos_q <= {TGEN_VPOS_W{1'b0}};
    end else begin
      if (!tgen_run && !tgen_begin) begin
        tgen_line_q <= {AJG_COORD_W{1'b0}};
        tgen_line_next_q <= {AJG_COORD_W{1'b0}};
      end else if (tgen_frame_last) begin
        tgen_line_q <= {AJG_COORD_W{1'b0}};
        tgen_line_next_q <= {AJG_COORD_W{1'b0}};
      end else if (tgen_load_line) begin
        tgen_line_q <= tgen_line_next_q;
        tgen_line_next_q <= tgen_line_next_q + {{(AJG_COORD_W - 1) {1'b0}}, 1'b1};
      end

      if (tgen_load_line) begin
        tgen_v_act_q <= tgen_n_act_q;
        tgen_v_first_q <= tgen_n_first_q;
        tgen_v_final_q <= tgen_n_final_q;
        tgen_v_win_q <= tgen_n_win_q;
        tgen_v_band_first_q <= tgen_n_band_first;
        tgen_v_last_q <= tgen_n_last_q;
        if (tgen_n_win_q) begin
          tgen_vpos_q <= tgen_n_vpos_q;
        end
      end else if (tgen_frame_last) begin
        tgen_v_act_q <= 1'b0;
        tgen_v_first_q <= 1'b0;
        tgen_v_final_q <= 1'b0;
        tgen_v_win_q <= 1'b0;
        tgen_v_band_first_q <= 1'b0;
        tgen_v_last_q <= 1'b0;
      end else if (tgen_apply_q) begin
        tgen_v_act_q <= tgen_copy_act;
        tgen_v_first_q <= tgen_copy_first;
        tgen_v_final_q <= tgen_copy_final;
        tgen_v_win_q <= tgen_copy_win;
        tgen_v_band_first_q <= tgen_copy_band_first;
        tgen_v_last_q <= tgen_copy_last;
        if (tgen_copy_win) begin
          tgen_vpos_q <= tgen_copy_vpos;
        end
      end
    end
  end

  // EARLY TIMELINE EVENTS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tgen_latched_q <= 1'b0;
      tgen_prefetched_q <= 1'b0;
      tgen_frame_start_q <= 1'b0;
      tgen_frame_end_q <= 1'b0;
      tgen_latch_q <= 1'b0;
      tgen_apply_q <= 1'b0;
      tgen_apply_late_q <= {TGEN_LATE_W{1'b0}};
      tgen_prefetch_q <= 1'b0;
      tgen_band_due_q <= 1'b0;
      tgen_band_due_band_q <= {AJG_BAND_W{1'b0}};
      tgen_band_due_line_q <= {AJG_COORD_W{1'b0}};
    end else begin
      tgen_frame_start_q <= tgen_begin;
      tgen_frame_end_q <= tgen_frame_last;
      tgen_latch_q <= tgen_load_line && tgen_n_latch_q;
      tgen_apply_q <= tgen_latch_q;
      tgen_apply_late_q <= {tgen_apply_late_q[TGEN_LATE_W-2:0], tgen_apply_q};
      tgen_prefetch_q <= tgen_prefetch_fire;
      if (tgen_begin) begin
        tgen_latched_q <= tgen_n_latch_q;
        tgen_prefetched_q <= 1'b0;
      end else begin
        tgen_latched_q <= tgen_latched_q || (tgen_next_line && tgen_n_latch_q);
        tgen_prefetched_q <= tgen_prefetched_q || tgen_prefetch_fire;
      end

      tgen_band_due_q <= tgen_due;
      if (tgen_due) begin
        if (tgen_due_wrap) begin
          tgen_band_due_band_q <= tgen_n_vpos_q[TGEN_VPOS_W-1:4];
          tgen_band_due_line_q <= tgen_line_next_q;
        end else begin
          tgen_band_due_band_q <= tgen_v_band;
          tgen_band_due_line_q <= tgen_line_q;
        end
      end
    end
  end

  // DE TIMELINE
  // Flags travel AJG_L cycles. The band index is not carried along. It is
  // taken from the deadline, which falls on the cycle of the band's first
  // slot, one stage before the end. The next deadline is at least a line of
  // 64 cycles later, so the register still holds it.
  wire tgen_pre_band_first = tgen_de_pipe_q[TGEN_PRE_LSB+TGEN_BAND_FIRST_BIT];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tgen_de_pipe_q <= {TGEN_PIPE_W{1'b0}};
      tgen_de_band_q <= {AJG_BAND_W{1'b0}};
    end else begin
      tgen_de_pipe_q <= {tgen_de_pipe_q[TGEN_PIPE_W-TGEN_DE_W-1:TGEN_DE_W], tgen_de_first, tgen_early_de};
      if (tgen_pre_band_first) begin
        tgen_de_band_q <= tgen_band_due_band_q;
      end
    end
  end

  // OVERLAY FLAGS
  // The window flag of the delay line's first stage and the slot's column
  // flags join a cycle after the slot, which keeps them off the cadence path.
  // The row flag of the slot's line is applied TGEN_OVL_EARLY stages later,
  // so that on the latch line it is formed from row limits that already hold
  // the new copy. A toggle tags the lines, and the row flag of the last line
  // of each tag is kept for the slots still before that stage.
  reg tgen_line_odd_q;
  reg tgen_ovl_odd_q;  // tag of the slot's line
  reg [1:0] tgen_ovl_slot_q;
  reg [1:0] tgen_ovl_rows_q;  // line in the rectangle's rows, for each tag
  reg [TGEN_OVL_EARLY_W-1:0] tgen_ovl_early_q;
  reg [TGEN_OVL_PIPE_W-1:0] tgen_ovl_pipe_q;

  wire [1:0] tgen_ovl_cols = tgen_fix_slot ? {tgen_copy_zero[TGEN_HF_OVL1], tgen_copy_zero[TGEN_HF_OVL0]}
      : tgen_ovl_slot_q;
  wire [2:0] tgen_ovl_first = {tgen_ovl_odd_q, {2{tgen_de_first[TGEN_WIN_BIT]}} & tgen_ovl_cols};
  wire [2:0] tgen_ovl_late = tgen_ovl_early_q[TGEN_OVL_EARLY_W-1-:3];
  wire [1:0] tgen_ovl_masked = {2{tgen_ovl_rows_q[tgen_ovl_late[2]]}} & tgen_ovl_late[1:0];
  wire tgen_ovl_row = cfg_ovl_en && (tgen_line_ext >= tgen_ov0_q) && (tgen_line_ext < tgen_ov1_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tgen_line_odd_q  <= 1'b0;
      tgen_ovl_odd_q   <= 1'b0;
      tgen_ovl_slot_q  <= 2'b00;
      tgen_ovl_rows_q  <= 2'b00;
      tgen_ovl_early_q <= {TGEN_OVL_EARLY_W{1'b0}};
      tgen_ovl_pipe_q  <= {TGEN_OVL_PIPE_W{1'b0}};
    end else begin
      tgen_line_odd_q <= tgen_line_odd_q ^ tgen_load_line;
      tgen_ovl_odd_q <= tgen_line_odd_q;
      tgen_ovl_slot_q <= {tgen_h_ovl1, tgen_h_ovl0};
      // Only while running, because the line counter is cleared at the
      // frame end before the tag changes.
      if (tgen_run) begin
        tgen_ovl_rows_q[tgen_line_odd_q] <= tgen_ovl_row;
      end
      tgen_ovl_early_q <= {tgen_ovl_early_q[TGEN_OVL_EARLY_W-4:0], tgen_ovl_first};
      tgen_ovl_pipe_q <= {tgen_ovl_pipe_q[TGEN_OVL_PIPE_W-3:0], tgen_ovl_masked};
    end
  end

  // OUTPUTS
  assign frame_lock_out = tgen_lock_out_q;
  assign tgen_running = (tgen_state_q != TGEN_STOP);
  assign tgen_locked = tgen_locked_q;
  assign tgen_lock_lost = tgen_lock_lost_q;
  assign tgen_frame_start = tgen_frame_start_q;
  assign tgen_frame_end = tgen_frame_end_q;
  assign tgen_line = tgen_line_q;
  assign tgen_latch = tgen_latch_q;
  assign tgen_prefetch = tgen_prefetch_q;
  assign tgen_band_due = tgen_band_due_q;
  assign tgen_band_due_band = tgen_band_due_band_q;
  assign tgen_band_due_line = tgen_band_due_line_q;
  assign tgen_de = tgen_de_pipe_q[TGEN_OUT_LSB+TGEN_DE_BIT];
  assign tgen_de_win = tgen_de_pipe_q[TGEN_OUT_LSB+TGEN_WIN_BIT];
  assign tgen_de_line_first = tgen_de_pipe_q[TGEN_OUT_LSB+TGEN_LINE_FIRST_BIT];
  assign tgen_de_frame_first = tgen_de_pipe_q[TGEN_OUT_LSB+TGEN_FRAME_FIRST_BIT];
  assign tgen_de_frame_last = tgen_de_pipe_q[TGEN_OUT_LSB+TGEN_FRAME_LAST_BIT];
  assign tgen_de_band_first = tgen_de_pipe_q[TGEN_OUT_LSB+TGEN_BAND_FIRST_BIT];
  assign tgen_de_band = tgen_de_band_q;
  assign tgen_de_ovl = tgen_ovl_pipe_q[TGEN_OVL_PIPE_W-1-:2];

  // SHIFT LATCH EVENTS
  // Decoded after the prefetch and deadline registers, which keeps the band compare off the
  // cadence path. A late prefetch that falls on the deadline of band 1 or later raises only its
  // own event. It latches both bank parities from the same SHIFT value, which covers that band.
  wire tgen_due_shift = tgen_band_due_q && (tgen_band_due_band_q != {AJG_BAND_W{1'b0}})
      && (tgen_band_due_band_q < cfg_band_last);

  assign tgen_shift_latch = tgen_prefetch_q || tgen_due_shift;
  assign tgen_shift_pair = tgen_prefetch_q;
  assign tgen_shift_band = tgen_prefetch_q ? {AJG_BAND_W{1'b0}}
      : tgen_band_due_band_q + {{(AJG_BAND_W - 1) {1'b0}}, 1'b1};

endmodule
