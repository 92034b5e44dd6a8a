// Cadence, slot and line counters and the slot flags of the timing generator
module ajg_tgen_count (
    clk,
    rst_n,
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
    cfg_ovl_en,
    cfg_ovl_x,
    cfg_ovl_y,
    cfg_ovl_w,
    cfg_ovl_h,
    tgen_run,
    tgen_begin,
    tgen_apply_q,
    tgen_rebuild,
    tgen_latch,
    tgen_frame_end,
    tgen_frame_last,
    tgen_load_line,
    tgen_next_line,
    tgen_line_q,
    tgen_line_next_q,
    tgen_n_latch_q,
    tgen_n_prefetch_q,
    tgen_n_band,
    tgen_v_band,
    tgen_due,
    tgen_due_wrap,
    tgen_early_de,
    tgen_fix_de,
    tgen_fix_slot,
    tgen_fix_ovl,
    tgen_slot_ovl,
    tgen_ovl_row
);

  `include "ajg_defs.vh"

  // WIDTHS
  localparam TGEN_ACC_W = AJG_CAD_W + 3;  // signed cadence sums
  localparam TGEN_SUM_W = AJG_COORD_W + 2;  // coordinate sums before halving
  localparam TGEN_VPOS_W = AJG_BAND_W + 4;  // window line plus skip

  `include "ajg_tgen_fields.vh"

  // HORIZONTAL FLAGS OF A SLOT FROM THE NEW COPY
  localparam TGEN_HF_W = 7;
  localparam TGEN_HF_ACT = 0;
  localparam TGEN_HF_WIN = 1;
  localparam TGEN_HF_U0 = 2;
  localparam TGEN_HF_FIRST = 3;
  localparam TGEN_HF_FINAL = 4;
  localparam TGEN_HF_OVL0 = 5;
  localparam TGEN_HF_OVL1 = 6;

  input clk;
  input rst_n;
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
  input cfg_ovl_en;
  input [AJG_COORD_W-1:0] cfg_ovl_x;
  input [AJG_COORD_W-1:0] cfg_ovl_y;
  input [AJG_COORD_W-1:0] cfg_ovl_w;
  input [AJG_COORD_W-1:0] cfg_ovl_h;
  input tgen_run;
  input tgen_begin;  // first line of the frame loads
  input tgen_apply_q;  // first cycle of a copy applied at the latch
  input tgen_rebuild;  // slot flags formed from the new copy
  input tgen_latch;
  input tgen_frame_end;
  output tgen_frame_last;
  output tgen_load_line;
  output tgen_next_line;
  output [AJG_COORD_W-1:0] tgen_line_q;
  output [AJG_COORD_W-1:0] tgen_line_next_q;
  output tgen_n_latch_q;
  output tgen_n_prefetch_q;
  output [AJG_BAND_W-1:0] tgen_n_band;  // band of the next line
  output [AJG_BAND_W-1:0] tgen_v_band;  // band of the current line
  output tgen_due;
  output tgen_due_wrap;  // the deadline falls on the next line
  output [TGEN_DE_W-1:0] tgen_early_de;
  output [TGEN_DE_W-1:0] tgen_fix_de;
  output tgen_fix_slot;
  output [1:0] tgen_fix_ovl;  // overlay columns of slot 0 from the new copy
  output [1:0] tgen_slot_ovl;  // overlay columns of the current slot
  output tgen_ovl_row;  // current line in the overlay rows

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
  reg tgen_act_seen_q;  // an active line of the frame has been seen

  // FLAGS OF THE NEXT LINE
  reg tgen_n_act_q;
  reg tgen_n_final_q;
  reg tgen_n_win_q;
  reg tgen_n_win_first_q;
  reg tgen_n_last_q;
  reg tgen_n_latch_q;
  reg tgen_n_prefetch_q;
  reg [TGEN_VPOS_W-1:0] tgen_n_vpos_q;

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
  assign tgen_frame_last = tgen_line_end && tgen_v_last_q;
  assign tgen_next_line  = tgen_line_end && !tgen_v_last_q;
  assign tgen_load_line  = tgen_begin || tgen_next_line;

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
  wire tgen_copy_before_end = (tgen_line_ext < tgen_copy_end);
  wire tgen_copy_act = (tgen_line_q >= cfg_v_active_start) && tgen_copy_before_end;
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

  wire [TGEN_HF_W-1:0] tgen_copy_zero = slot_flags(
      3'd0,
      tgen_near_act_start,
      tgen_near_act_end,
      tgen_near_win_start,
      tgen_near_win_end,
      tgen_near_ovl_start,
      tgen_near_ovl_end
  );
  wire [TGEN_HF_W-1:0] tgen_copy_here = slot_flags(
      tgen_slot_low,
      tgen_near_act_start,
      tgen_near_act_end,
      tgen_near_win_start,
      tgen_near_win_end,
      tgen_near_ovl_start,
      tgen_near_ovl_end
  );
  wire [TGEN_HF_W-1:0] tgen_copy_after = slot_flags(
      tgen_slot_low + 3'd1,
      tgen_near_act_start,
      tgen_near_act_end,
      tgen_near_win_start,
      tgen_near_win_end,
      tgen_near_ovl_start,
      tgen_near_ovl_end
  );
  wire [TGEN_HF_W-1:0] tgen_copy_next = tgen_slot ? tgen_copy_after : tgen_copy_here;

  // FRAME START AND END
  // A line is the frame's first when it is active and no earlier line was,
  // because the copy applied at the latch can move V_ACTIVE_START. When that
  // copy has no active line left, the end flag goes out alone in T + 1.
  wire tgen_copy_first = tgen_copy_act && !tgen_act_seen_q;
  wire tgen_copy_none_left = tgen_apply_q && !tgen_copy_before_end;

  // CURRENT LINE FLAGS
  wire tgen_v_act = tgen_apply_q ? tgen_copy_act : tgen_v_act_q;
  wire tgen_v_first = tgen_apply_q ? tgen_copy_first : tgen_v_first_q;
  wire tgen_v_final = tgen_apply_q ? tgen_copy_final : tgen_v_final_q;
  wire tgen_v_win = tgen_apply_q ? tgen_copy_win : tgen_v_win_q;
  wire tgen_v_band_first = tgen_apply_q ? tgen_copy_band_first : tgen_v_band_first_q;
  assign tgen_v_band = tgen_apply_q ? tgen_copy_vpos[TGEN_VPOS_W-1:4]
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
  assign tgen_due_wrap = tgen_slot && tgen_h_last_q;
  wire tgen_u0_after = tgen_rebuild ? tgen_copy_after[TGEN_HF_U0] : tgen_eq_w0_m1;
  wire tgen_due_here = tgen_slot ? (!tgen_h_last_q && tgen_u0_after && tgen_v_band_first)
                                 : (tgen_h_u0 && tgen_v_band_first);
  wire tgen_due_next = tgen_due_wrap && !tgen_v_last_q && tgen_w0_zero_q && tgen_n_band_first;
  assign tgen_due = tgen_run && tgen_slot_ahead && (tgen_due_here || tgen_due_next);

  // EARLY DE FLAGS
  assign tgen_early_de[TGEN_DE_BIT] = tgen_slot && tgen_h_act && tgen_v_act;
  assign tgen_early_de[TGEN_WIN_BIT] = tgen_slot && tgen_h_win && tgen_v_win;
  assign tgen_early_de[TGEN_LINE_FIRST_BIT] = tgen_slot && tgen_h_first && tgen_v_act;
  assign tgen_early_de[TGEN_FRAME_FIRST_BIT] = tgen_slot && tgen_h_first && tgen_v_first;
  assign tgen_early_de[TGEN_FRAME_LAST_BIT] = (tgen_slot && tgen_h_final && tgen_v_final)
      || tgen_copy_none_left;
  assign tgen_early_de[TGEN_BAND_FIRST_BIT] = tgen_slot && tgen_h_u0 && tgen_v_band_first;

  // A slot in T itself was made from the old copy. Its flags are replaced in
  // T + 1, when it is in the first stage of the DE delay line. The line
  // started in T, so the index is 1 here exactly when T held a slot.
  assign tgen_fix_slot = tgen_apply_q && tgen_slot_idx_q[0];
  assign tgen_fix_de[TGEN_DE_BIT] = tgen_copy_zero[TGEN_HF_ACT] && tgen_copy_act;
  assign tgen_fix_de[TGEN_WIN_BIT] = tgen_copy_zero[TGEN_HF_WIN] && tgen_copy_win;
  assign tgen_fix_de[TGEN_LINE_FIRST_BIT] = tgen_copy_zero[TGEN_HF_FIRST] && tgen_copy_act;
  assign tgen_fix_de[TGEN_FRAME_FIRST_BIT] = tgen_copy_zero[TGEN_HF_FIRST] && tgen_copy_first;
  assign tgen_fix_de[TGEN_FRAME_LAST_BIT] = tgen_copy_zero[TGEN_HF_FINAL] && tgen_copy_final;
  assign tgen_fix_de[TGEN_BAND_FIRST_BIT] = tgen_copy_zero[TGEN_HF_U0] && tgen_copy_band_first;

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
          tgen_h_last_q   <= tgen_eq_hs_m2;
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
      tgen_act_seen_q <= 1'b0;
    end else begin
      // The latch line holds the old copy's flags in T and T + 1, so they
      // are not counted. The flag is set from the line flag rather than at
      // the line end, which keeps it off the slot's fan-out.
      if (tgen_frame_end) begin
        tgen_act_seen_q <= 1'b0;
      end else if (tgen_v_act_q && !tgen_latch && !tgen_apply_q) begin
        tgen_act_seen_q <= 1'b1;
      end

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
        tgen_v_first_q <= tgen_n_act_q && !tgen_act_seen_q;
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

  // OVERLAY COLUMNS AND ROWS
  assign tgen_fix_ovl = {tgen_copy_zero[TGEN_HF_OVL1], tgen_copy_zero[TGEN_HF_OVL0]};
  assign tgen_slot_ovl = {tgen_h_ovl1, tgen_h_ovl0};
  assign tgen_ovl_row = cfg_ovl_en && (tgen_line_ext >= tgen_ov0_q) && (tgen_line_ext < tgen_ov1_q);

  // BAND OF THE NEXT LINE
  assign tgen_n_band = tgen_n_vpos_q[TGEN_VPOS_W-1:4];

endmodule
