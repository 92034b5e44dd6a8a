// Assertions on the timing generator
module ajg_tgen_chk (
    input logic        clk,
    input logic        rst_n,
    input logic [ 1:0] cfg_lock_mode,
    input logic [12:0] cfg_h_total,
    input logic [12:0] cfg_v_total,
    input logic [15:0] cfg_cadence_num,
    input logic [15:0] cfg_cadence_den,
    input logic        frame_lock_out,
    input logic        tgen_running,
    input logic        tgen_locked,
    input logic        tgen_lock_lost,
    input logic        tgen_frame_start,
    input logic        tgen_frame_end,
    input logic        tgen_load_line,
    input logic        tgen_latch,
    input logic        tgen_prefetch,
    input logic        tgen_band_due,
    input logic [ 7:0] tgen_band_due_band,
    input logic [ 7:0] cfg_band_last,
    input logic        tgen_shift_latch,
    input logic        tgen_shift_pair,
    input logic [ 7:0] tgen_shift_band,
    input logic        tgen_de,
    input logic        tgen_de_win,
    input logic        tgen_de_line_first,
    input logic        tgen_de_frame_first,
    input logic        tgen_de_frame_last,
    input logic        tgen_de_band_first,
    input logic [ 7:0] tgen_de_band,
    input logic [ 2:0] tgen_state_q,
    input logic [ 1:0] tgen_gap_q,
    input logic        tgen_slot,
    input logic        tgen_frame_last,
    input logic [15:0] tgen_acc_q,
    input logic [12:0] tgen_slot_idx_q,
    input logic [12:0] tgen_line_q,
    input logic        tgen_latched_q,
    input logic        tgen_apply_q,
    input logic        tgen_rebuild,
    input logic        tgen_fix_slot,
    input logic        tgen_hold_expired_q,
    input logic        tgen_seen_q,
    input logic        tgen_decide_q,
    input logic [12:0] cfg_h_active_start,
    input logic [12:0] cfg_h_active,
    input logic [12:0] cfg_v_active_start,
    input logic [12:0] cfg_v_active,
    input logic [12:0] cfg_win_x,
    input logic [12:0] cfg_win_y,
    input logic [12:0] cfg_out_w,
    input logic [12:0] cfg_out_h,
    input logic [ 3:0] cfg_band_skip,
    input logic        cfg_ovl_en,
    input logic [12:0] cfg_ovl_x,
    input logic [12:0] cfg_ovl_y,
    input logic [12:0] cfg_ovl_w,
    input logic [12:0] cfg_ovl_h,
    input logic [ 1:0] tgen_de_ovl
);

  `include "ajg_defs.vh"

  localparam logic [2:0] STOP = 3'd0;
  localparam logic [2:0] GAP = 3'd1;
  localparam logic [2:0] RUN = 3'd2;
  localparam logic [2:0] HOLD = 3'd3;
  localparam logic [2:0] DRAIN = 3'd4;

  // LINE START
  logic tgen_line_start;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) tgen_line_start <= 1'b0;
    else tgen_line_start <= tgen_load_line;
  end

  // Delayed compares wait until the DE pipeline holds only values from after reset.
  logic [4:0] warm_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) warm_q <= '0;
    else if (warm_q != 5'd31) warm_q <= warm_q + 5'd1;
  end
  wire warm = (warm_q > AJG_L);

  // STATES AND COUNTERS
  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n) tgen_state_q <= DRAIN);

  a_slot_idx_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      tgen_slot |-> ({tgen_slot_idx_q, 1'b0} < {1'b0, cfg_h_total}));

  a_line_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      (tgen_state_q == RUN) |-> (tgen_line_q < cfg_v_total));

  a_slot_only_running :
  assert property (@(posedge clk) disable iff (!rst_n) tgen_slot |-> (tgen_state_q == RUN));

  // The slot test is registered a cycle ahead. It must still follow the
  // accumulator rule with the cadence of the cycle before.
  logic [15:0] cadence_num_q;
  logic [15:0] cadence_den_q;
  always_ff @(posedge clk) begin
    cadence_num_q <= cfg_cadence_num;
    cadence_den_q <= cfg_cadence_den;
  end

  a_slot_cadence :
  assert property (@(posedge clk) disable iff (!rst_n)
      tgen_slot == ((tgen_state_q == RUN)
      && ({1'b0, tgen_acc_q} + {1'b0, cadence_num_q} >= {1'b0, cadence_den_q})));

  // FRAME EVENTS
  a_start_after_gap :
  assert property (@(posedge clk) disable iff (!rst_n) tgen_frame_start |-> $past(
      tgen_state_q == GAP && tgen_gap_q == 2'd3
  ));

  a_end_after_last_slot :
  assert property (@(posedge clk) disable iff (!rst_n) tgen_frame_end |-> $past(tgen_frame_last));

  a_start_is_line_start :
  assert property (@(posedge clk) disable iff (!rst_n) tgen_frame_start |-> tgen_line_start);

  a_latch_on_line_start :
  assert property (@(posedge clk) disable iff (!rst_n) tgen_latch |-> tgen_line_start);

  a_prefetch_after_latch :
  assert property (@(posedge clk) disable iff (!rst_n)
      tgen_prefetch |-> (tgen_line_start && tgen_latched_q && !tgen_latch));

  a_running_with_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      (tgen_frame_start || tgen_line_start) |-> tgen_running);

  // DE TIMELINE
  a_due_lead :
  assert property (@(posedge clk) disable iff (!rst_n)
      (warm && tgen_band_due) |-> ##AJG_L (tgen_de_band_first && (tgen_de_band == $past(
      tgen_band_due_band, AJG_L
  ))));

  a_win_is_active :
  assert property (@(posedge clk) disable iff (!rst_n) tgen_de_win |-> tgen_de);

  // ONE LATCH AND ONE PREFETCH A FRAME
  logic latch_seen_q;
  logic prefetch_seen_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      latch_seen_q <= 1'b0;
      prefetch_seen_q <= 1'b0;
    end else if (tgen_frame_start) begin
      latch_seen_q <= tgen_latch;
      prefetch_seen_q <= tgen_prefetch;
    end else begin
      latch_seen_q <= latch_seen_q || tgen_latch;
      prefetch_seen_q <= prefetch_seen_q || tgen_prefetch;
    end
  end

  a_latch_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      tgen_latch && !tgen_frame_start |-> !latch_seen_q);

  a_prefetch_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      tgen_prefetch && !tgen_frame_start |-> !prefetch_seen_q);

  // SLOT FLAGS
  // A slot is judged by the copy active in the cycle after it. That is the
  // copy of its own cycle, except for a slot in the latch cycle, which the
  // new copy judges along with the rest of its line.
  logic        slot_d;
  logic [12:0] slot_idx_d;
  logic [12:0] line_d;
  logic        apply_d;
  always_ff @(posedge clk) begin
    slot_d <= tgen_slot;
    slot_idx_d <= tgen_slot_idx_q;
    line_d <= tgen_line_q;
    apply_d <= tgen_apply_q;
  end

  int slot_x;
  int slot_y;
  int slot_u;
  int slot_v;
  logic expect_act;
  logic act_seen_q;  // an earlier slot of the frame was active
  logic expect_win;
  logic [5:0] expect_de;
  logic [1:0] expect_ovl;

  assign slot_x = 2 * int'(slot_idx_d) - int'(cfg_h_active_start);
  assign slot_y = int'(line_d) - int'(cfg_v_active_start);
  assign slot_u = slot_x - int'(cfg_win_x);
  assign slot_v = slot_y - int'(cfg_win_y);

  always_comb begin
    expect_act = slot_d && slot_x >= 0 && slot_x < int'(cfg_h_active) && slot_y >= 0
        && slot_y < int'(cfg_v_active);
    expect_win = expect_act && slot_u >= 0 && slot_u < int'(cfg_out_w) && slot_v >= 0
        && slot_v < int'(cfg_out_h);
    expect_de[0] = expect_act;
    expect_de[1] = expect_win;
    expect_de[2] = expect_act && slot_x == 0;
    expect_de[3] = expect_act && slot_x == 0 && !act_seen_q;
    expect_de[4] = (expect_act && slot_x + 2 == int'(cfg_h_active) && slot_y + 1 == int'(cfg_v_active))
        || (apply_d && slot_y >= int'(cfg_v_active));
    expect_de[5] = expect_win && slot_u == 0 && (slot_v == 0 || (slot_v + int'(cfg_band_skip)) % 16 == 0);
    for (int i = 0; i < 2; i++) begin
      expect_ovl[i] = cfg_ovl_en && expect_win && slot_u + i >= int'(cfg_ovl_x)
          && slot_u + i < int'(cfg_ovl_x) + int'(cfg_ovl_w) && slot_v >= int'(cfg_ovl_y)
          && slot_v < int'(cfg_ovl_y) + int'(cfg_ovl_h);
    end
  end

  // The frame start goes with the first active slot of the frame, whichever
  // copy judged it. The frame end goes with the last active slot of the new
  // copy, or alone in the cycle after the latch when that copy has no active
  // line from the latch line on.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) act_seen_q <= 1'b0;
    else if (tgen_frame_end) act_seen_q <= 1'b0;
    else if (expect_act) act_seen_q <= 1'b1;
  end

  a_de_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      warm |-> {tgen_de_band_first, tgen_de_frame_last, tgen_de_frame_first, tgen_de_line_first, tgen_de_win,
      tgen_de} == $past(
      expect_de, AJG_L - 1
  ));

  // ONE START AND ONE END A FRAME
  // The DE flags of a frame leave by its end E plus the lead, and those of
  // the next frame come at least four cycles later.
  logic [AJG_L-1:0] end_pipe_q;
  logic de_bound;
  logic de_seen_q;
  logic de_last_seen_q;
  assign de_bound = end_pipe_q[AJG_L-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) end_pipe_q <= '0;
    else end_pipe_q <= {end_pipe_q[AJG_L-2:0], tgen_frame_end};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      de_seen_q <= 1'b0;
      de_last_seen_q <= 1'b0;
    end else if (de_bound) begin
      de_seen_q <= 1'b0;
      de_last_seen_q <= 1'b0;
    end else begin
      de_seen_q <= de_seen_q || tgen_de;
      de_last_seen_q <= de_last_seen_q || tgen_de_frame_last;
    end
  end

  a_frame_first_de :
  assert property (@(posedge clk) disable iff (!rst_n)
      warm && tgen_de |-> tgen_de_frame_first == !de_seen_q);

  a_frame_first_only_de :
  assert property (@(posedge clk) disable iff (!rst_n) tgen_de_frame_first |-> tgen_de);

  a_frame_last_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      warm && tgen_de_frame_last |-> !de_last_seen_q);

  a_no_de_after_last :
  assert property (@(posedge clk) disable iff (!rst_n) warm && tgen_de |-> !de_last_seen_q);

  a_frame_last_each_frame :
  assert property (@(posedge clk) disable iff (!rst_n) warm && de_bound |-> de_last_seen_q);

  c_frame_last_alone :
  cover property (@(posedge clk) disable iff (!rst_n) tgen_de_frame_last && !tgen_de);

  // OVERLAY RECTANGLE
  a_ovl_at_de :
  assert property (@(posedge clk) disable iff (!rst_n) warm |-> tgen_de_ovl == $past(expect_ovl, AJG_L - 1));

  a_ovl_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      tgen_de_ovl != 2'b00 |-> tgen_de && tgen_de_win && cfg_ovl_en);

  // LATCH LINE
  // The new copy's horizontal flags are formed for slots 0 to 5 only.
  a_rebuild_early :
  assert property (@(posedge clk) disable iff (!rst_n)
      tgen_rebuild |-> tgen_slot_idx_q <= 13'd4 && (!tgen_apply_q || tgen_slot_idx_q <= 13'd1));

  c_latch_slot_fixed :
  cover property (@(posedge clk) disable iff (!rst_n) tgen_fix_slot);

  // SHIFT LATCH EVENTS
  // A late prefetch can fall on the deadline of band 1 or later. Its own event is then the only
  // one raised, and it can sit next to a band event.
  logic due_shift;
  assign due_shift = tgen_band_due && tgen_band_due_band != 8'd0
      && tgen_band_due_band < cfg_band_last;

  a_shift_at_prefetch :
  assert property (@(posedge clk) disable iff (!rst_n)
      tgen_prefetch |-> tgen_shift_latch && tgen_shift_pair && tgen_shift_band == 8'd0);

  a_shift_pair_only_prefetch :
  assert property (@(posedge clk) disable iff (!rst_n)
      tgen_shift_pair |-> tgen_shift_latch && tgen_prefetch);

  a_shift_at_deadline :
  assert property (@(posedge clk) disable iff (!rst_n)
      due_shift && !tgen_prefetch |-> tgen_shift_latch && !tgen_shift_pair
      && tgen_shift_band == tgen_band_due_band + 8'd1);

  a_shift_band_follows_due :
  assert property (@(posedge clk) disable iff (!rst_n)
      tgen_shift_latch && !tgen_shift_pair |-> tgen_band_due
      && tgen_band_due_band == tgen_shift_band - 8'd1);

  a_shift_band_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      tgen_shift_latch && !tgen_shift_pair |-> tgen_shift_band >= 8'd2
      && tgen_shift_band <= cfg_band_last);

  a_shift_latch_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      tgen_shift_latch |=> !tgen_shift_latch || tgen_shift_pair != $past(
      tgen_shift_pair
  ));

  a_shift_running :
  assert property (@(posedge clk) disable iff (!rst_n) tgen_shift_latch |-> tgen_running);

  // FRAME LOCK
  a_lock_out_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_lock_out |-> ##AJG_LOCK_DELAY tgen_frame_start);

  a_lock_out_not_slave :
  assert property (@(posedge clk) disable iff (!rst_n) frame_lock_out |-> ($past(
      cfg_lock_mode
  ) != AJG_LOCK_SLAVE));

  a_locked_only_slave :
  assert property (@(posedge clk) disable iff (!rst_n) tgen_locked |-> ($past(
      cfg_lock_mode
  ) == AJG_LOCK_SLAVE));

  a_lost_from_locked :
  assert property (@(posedge clk) disable iff (!rst_n) tgen_lock_lost |-> ($past(
      tgen_locked
  ) && !tgen_locked));

  a_hold_needs_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) ($past(
      tgen_state_q
  ) == GAP && tgen_state_q == HOLD) |-> $past(
      tgen_seen_q && tgen_decide_q
  ));

  a_start_decides :
  assert property (@(posedge clk) disable iff (!rst_n) ($past(
      tgen_state_q
  ) == STOP && tgen_state_q == GAP) |-> tgen_decide_q == ($past(
      cfg_lock_mode
  ) == AJG_LOCK_SLAVE));

  a_start_nothing_seen :
  assert property (@(posedge clk) disable iff (!rst_n) ($past(
      tgen_state_q
  ) == STOP && tgen_state_q == GAP) |=> !tgen_seen_q);

  a_hold_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      (tgen_state_q == HOLD && tgen_hold_expired_q) |=> (tgen_state_q != HOLD));

  // COVERAGE
  c_hold :
  cover property (@(posedge clk) disable iff (!rst_n) tgen_state_q == HOLD);
  c_lock_lost :
  cover property (@(posedge clk) disable iff (!rst_n) tgen_lock_lost);
  c_shift_pair :
  cover property (@(posedge clk) disable iff (!rst_n) tgen_shift_latch && tgen_shift_pair);
  c_shift_band_last :
  cover property (@(posedge clk) disable iff (!rst_n)
      tgen_shift_latch && !tgen_shift_pair && tgen_shift_band == cfg_band_last);
  c_ovl_pair :
  cover property (@(posedge clk) disable iff (!rst_n) tgen_de_ovl == 2'b11);
  c_ovl_pixel0_only :
  cover property (@(posedge clk) disable iff (!rst_n) tgen_de_ovl == 2'b01);
  c_ovl_pixel1_only :
  cover property (@(posedge clk) disable iff (!rst_n) tgen_de_ovl == 2'b10);
  c_drain :
  cover property (@(posedge clk) disable iff (!rst_n) tgen_state_q == DRAIN);

endmodule
