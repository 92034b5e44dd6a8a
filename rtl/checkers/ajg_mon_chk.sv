// Assertions on the deadline monitor
module ajg_mon_chk (
    input logic        clk,
    input logic        rst_n,
    input logic [12:0] cfg_v_active_start,
    input logic [12:0] cfg_win_y,
    input logic [ 3:0] cfg_band_skip,
    input logic [ 7:0] cfg_band_last,
    input logic [ 3:0] cfg_qos_level0,
    input logic [ 3:0] cfg_qos_level1,
    input logic [ 3:0] cfg_qos_level2,
    input logic        tgen_frame_start,
    input logic        tgen_frame_end,
    input logic        tgen_band_due,
    input logic [ 7:0] tgen_band_due_band,
    input logic [12:0] tgen_band_due_line,
    input logic        tgen_de,
    input logic        tgen_de_band_first,
    input logic [ 7:0] tgen_de_band,
    input logic        tbuf_band_done,
    input logic [ 7:0] tbuf_band_done_band,
    input logic [ 3:0] mon_qos,
    input logic        mon_abort,
    input logic        mon_fill,
    input logic        mon_frame_done,
    input logic        mon_underflow,
    input logic        mon_dis_q,
    input logic        mon_fail_q,
    input logic        mon_fill_q,
    input logic        mon_arm_q,
    input logic        mon_de_start,
    input logic        mon_first_fail,
    input logic        mon_first_underflow,
    input logic [ 8:0] mon_next_band_q,
    input logic        mon_ahead_q,
    input logic        trd_ovl_pix_valid,
    input logic        trd_ovl_pix_empty,
    input logic        mon_pop_cur_q,
    input logic [ 7:0] mon_abort_band,
    input logic        mon_fail_event,
    input logic        mon_band_event,
    input logic [ 7:0] mon_event_band,
    input logic        mon_all_bands,
    input logic        mon_pref_q,
    input logic        tgen_prefetch,
    input logic        axr_err_valid,
    input logic        axr_err_old,
    input logic [ 7:0] axr_err_band,
    input logic        dec_err_valid,
    input logic        dec_err_old,
    input logic [ 7:0] dec_err_band
);

  // The QoS register loads its first level one cycle after reset.
  logic warm_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) warm_q <= 1'b0;
    else warm_q <= 1'b1;
  end

  // BANDS DONE
  // Bands fill two at a time, so a band can complete one ahead of the next.
  a_done_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      tbuf_band_done |-> ({1'b0, tbuf_band_done_band} == mon_next_band_q) ||
      ({1'b0, tbuf_band_done_band} == mon_next_band_q + 9'd1));

  a_done_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      tbuf_band_done |-> ({1'b0, tbuf_band_done_band} >= mon_next_band_q) &&
      !(mon_ahead_q && {1'b0, tbuf_band_done_band} == mon_next_band_q + 9'd1));

  a_done_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      tbuf_band_done |-> (tbuf_band_done_band <= cfg_band_last));

  // The count of the last frame stays until the next frame start clears it, and a copy applied
  // while stopped can lower BAND_LAST beneath it. The limit is checked again from that start.
  logic [7:0] band_last_q;
  logic count_stale_q;

  wire count_stale = count_stale_q || ((cfg_band_last != band_last_q) && (mon_next_band_q != 9'd0));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      band_last_q   <= 8'd0;
      count_stale_q <= 1'b0;
    end else begin
      band_last_q   <= cfg_band_last;
      count_stale_q <= count_stale && !tgen_frame_start;
    end
  end

  a_next_band_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      !count_stale |-> mon_next_band_q <= {1'b0, cfg_band_last} + 9'd1);

  // DEADLINES
  a_due_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      tgen_band_due |-> ({1'b0, tgen_band_due_line} == {1'b0, cfg_v_active_start} + {1'b0, cfg_win_y}
      + ((tgen_band_due_band == 8'd0) ? 14'd0 : {2'b00, tgen_band_due_band, 4'd0} - {10'd0, cfg_band_skip})));

  a_done_at_display :
  assert property (@(posedge clk) disable iff (!rst_n)
      tgen_de_band_first |-> ((mon_next_band_q > {1'b0, tgen_de_band}) || mon_fail_q));

  // FAILURE AND FILL
  a_abort_clears :
  assert property (@(posedge clk) disable iff (!rst_n) tgen_frame_start |=> (mon_abort == $past(
      mon_dis_q
  )));

  a_fill_clears :
  assert property (@(posedge clk) disable iff (!rst_n)
      mon_de_start |=> (!mon_fill_q && !mon_arm_q));

  a_fill_on_de :
  assert property (@(posedge clk) disable iff (!rst_n) mon_fill |-> tgen_de);

  a_first_fail_once :
  assert property (@(posedge clk) disable iff (!rst_n) mon_first_fail |=> mon_fail_q);

  a_underflow_once :
  assert property (@(posedge clk) disable iff (!rst_n) mon_underflow |-> $past(
      mon_first_underflow
  ));

  a_fail_aborts :
  assert property (@(posedge clk) disable iff (!rst_n) mon_fail_q |-> mon_abort);

  // FAILING BAND
  // mon_abort_band names the smallest band failed in the frame, 0 after a disable or an empty
  // pop, and never rises while the frame is failed.
  a_abort_band_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) tgen_frame_start |=> mon_abort_band == 8'd0);

  a_abort_band_all :
  assert property (@(posedge clk) disable iff (!rst_n)
      mon_all_bands && !tgen_frame_start |=> mon_abort_band == 8'd0);

  a_abort_band_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      mon_band_event && !tgen_frame_start |=> mon_abort_band <= $past(
      mon_event_band
  ));

  a_abort_band_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      mon_first_fail && !mon_all_bands |=> mon_abort_band == $past(
      mon_event_band
  ));

  a_abort_band_never_rises :
  assert property (@(posedge clk) disable iff (!rst_n)
      mon_fail_q && !tgen_frame_start |=> mon_abort_band <= $past(
      mon_abort_band
  ));

  a_abort_band_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      mon_fail_q && !mon_fail_event && !tgen_frame_start |=> $stable(
      mon_abort_band
  ));

  // The error band is the smaller of the two sources when both report in one cycle.
  a_event_band_errors :
  assert property (@(posedge clk) disable iff (!rst_n)
      mon_band_event && (mon_pref_q || tgen_prefetch) |->
      (!(axr_err_valid && !axr_err_old) || mon_event_band <= axr_err_band)
      && (!(dec_err_valid && !dec_err_old) || mon_event_band <= dec_err_band));

  a_dec_err_fails :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_err_valid && !dec_err_old && (mon_pref_q || tgen_prefetch) && !tgen_frame_start
      |=> mon_abort);

  c_dec_err_fail :
  cover property (@(posedge clk) disable iff (!rst_n)
      dec_err_valid && !dec_err_old && mon_first_fail);

  c_abort_band_lowered :
  cover property (@(posedge clk) disable iff (!rst_n)
      mon_fail_q && mon_band_event && mon_event_band < mon_abort_band && !tgen_frame_start);

  // RESULTS AND QOS
  a_frame_done :
  assert property (@(posedge clk) disable iff (!rst_n) mon_frame_done |-> $past(tgen_frame_end));

  a_qos_level :
  assert property (@(posedge clk) disable iff (!rst_n) warm_q |-> ((mon_qos == $past(
      cfg_qos_level0
  )) || (mon_qos == $past(
      cfg_qos_level1
  )) || (mon_qos == $past(
      cfg_qos_level2
  ))));

  // OVERLAY READER
  // An empty overlay pop of the current frame fails it and fills from that pair.
  a_ovl_empty_fails :
  assert property (@(posedge clk) disable iff (!rst_n)
      trd_ovl_pix_valid && trd_ovl_pix_empty && mon_pop_cur_q && !tgen_frame_start
      |=> mon_fail_q && mon_fill_q);

  c_ovl_empty :
  cover property (@(posedge clk) disable iff (!rst_n)
      trd_ovl_pix_valid && trd_ovl_pix_empty && mon_pop_cur_q);

  c_underflow :
  cover property (@(posedge clk) disable iff (!rst_n) mon_underflow);
  c_fill :
  cover property (@(posedge clk) disable iff (!rst_n) mon_fill);

endmodule
