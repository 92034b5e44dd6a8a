// Ownership, count and port checks for ajg_tbuf
module ajg_tbuf_chk (
    clk,
    rst_n,
    walk_band_start,
    walk_band_bank,
    walk_band_band,
    walk_req_valid,
    axr_req_ready,
    walk_req_bank,
    walk_req_len,
    walk_req_last,
    walk_req_hdr,
    walk_req_comp,
    mon_abort,
    mon_abort_band,
    mon_flush,
    cfg_ovl_en,
    tbw_wr_bank,
    tbw_wr_layer,
    tbw_wr_en,
    tbw_beat_done,
    tbw_beat_bank,
    trd_rd_bank,
    trd_rd_en,
    trd_bank_take,
    trd_bank_release,
    trd_bank,
    trd_ovl_rd_bank,
    trd_ovl_rd_en,
    trd_ovl_bank_take,
    trd_ovl_bank_release,
    trd_ovl_bank,
    tbuf_bank_free,
    tbuf_bank_full,
    tbuf_ovl_bank_full,
    tbuf_band_done,
    tbuf_band_done_band,
    state0,
    state1,
    count0,
    count1,
    band0,
    band1,
    issued,
    drain,
    ovl_owed,
    ovl_taken,
    base_done,
    ram_wr_bank,
    ram_wr_layer,
    ram_wr_en,
    ram_rd_bank,
    ram_rd_en,
    ram_ovl_rd_bank,
    ram_ovl_rd_en
);

  `include "ajg_defs.vh"

  parameter OVERLAY = 1;

  // A tag is freed at RLAST while its beats still wait in the read master's
  // beat queue, the decoder and the scatter pipeline, so the count can pass
  // tags times beats by what those hold. The decoder holds at most one block
  // an ID.
  localparam MAX_OUTSTANDING = 64 * 8 + 32 + (1 << AJG_AXI_ID_W) * AJG_BLOCK_BEATS;

  input logic clk;
  input logic rst_n;
  input logic walk_band_start;
  input logic walk_band_bank;
  input logic [AJG_BAND_W-1:0] walk_band_band;
  input logic walk_req_valid;
  input logic axr_req_ready;
  input logic walk_req_bank;
  input logic [AJG_LEN_W-1:0] walk_req_len;
  input logic walk_req_last;
  input logic walk_req_hdr;
  input logic walk_req_comp;
  input logic mon_abort;
  input logic [AJG_BAND_W-1:0] mon_abort_band;
  input logic mon_flush;
  input logic cfg_ovl_en;
  input logic tbw_wr_bank;
  input logic tbw_wr_layer;
  input logic [AJG_SUBBANKS-1:0] tbw_wr_en;
  input logic tbw_beat_done;
  input logic tbw_beat_bank;
  input logic trd_rd_bank;
  input logic [AJG_SUBBANKS-1:0] trd_rd_en;
  input logic trd_bank_take;
  input logic trd_bank_release;
  input logic trd_bank;
  input logic trd_ovl_rd_bank;
  input logic [AJG_SUBBANKS-1:0] trd_ovl_rd_en;
  input logic trd_ovl_bank_take;
  input logic trd_ovl_bank_release;
  input logic trd_ovl_bank;
  input logic [1:0] tbuf_bank_free;
  input logic [1:0] tbuf_bank_full;
  input logic [1:0] tbuf_ovl_bank_full;
  input logic tbuf_band_done;
  input logic [AJG_BAND_W-1:0] tbuf_band_done_band;
  input logic [1:0] state0;
  input logic [1:0] state1;
  input logic [AJG_CNT_W-1:0] count0;
  input logic [AJG_CNT_W-1:0] count1;
  input logic [AJG_BAND_W-1:0] band0;
  input logic [AJG_BAND_W-1:0] band1;
  input logic [1:0] issued;
  input logic [1:0] drain;
  input logic [1:0] ovl_owed;  // the overlay reader has yet to finish the band
  input logic [1:0] ovl_taken;  // the overlay reader holds the bank
  input logic [1:0] base_done;  // the base reader released, the overlay reader has not
  input logic ram_wr_bank;
  input logic ram_wr_layer;
  input logic [AJG_SUBBANKS-1:0] ram_wr_en;
  input logic ram_rd_bank;
  input logic [AJG_SUBBANKS-1:0] ram_rd_en;
  input logic ram_ovl_rd_bank;
  input logic [AJG_SUBBANKS-1:0] ram_ovl_rd_en;

  wire [1:0][1:0] state = {state1, state0};
  wire [1:0][AJG_CNT_W-1:0] count = {count1, count0};
  wire [1:0][AJG_BAND_W-1:0] band = {band1, band0};

  // Header reads touch no bank.
  wire req_take = walk_req_valid && axr_req_ready && !walk_req_hdr;
  wire [AJG_CNT_W-1:0] req_beats = walk_req_comp ? AJG_CNT_W'(AJG_BLOCK_BEATS) :
      AJG_CNT_W'(walk_req_len) + 1'b1;

  // PORT RULES
  a_start_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_band_start |-> state[walk_band_bank] == AJG_BANK_FREE);

  a_req_fill :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_take |-> (state[walk_req_bank] == AJG_BANK_FILL && !issued[walk_req_bank]) ||
                   (walk_band_start && walk_band_bank == walk_req_bank));

  a_beat_fill :
  assert property (@(posedge clk) disable iff (!rst_n)
      tbw_beat_done |-> state[tbw_beat_bank] == AJG_BANK_FILL);

  a_write_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|tbw_wr_en) |-> state[tbw_wr_bank] == AJG_BANK_FILL);

  a_read_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|trd_rd_en) |-> state[trd_rd_bank] == AJG_BANK_READ && !base_done[trd_rd_bank]);

  a_take_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      trd_bank_take |-> state[trd_bank] == AJG_BANK_FULL);

  a_release_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      trd_bank_release |-> state[trd_bank] == AJG_BANK_READ && !base_done[trd_bank]);

  // OVERLAY READER RULES
  // The overlay reader takes a bank that owes it a read, FULL or READ, and
  // reads and releases only the bank it holds.
  a_ovl_take_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      trd_ovl_bank_take |-> tbuf_ovl_bank_full[trd_ovl_bank]);

  a_ovl_release_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      trd_ovl_bank_release |-> ovl_taken[trd_ovl_bank]);

  a_ovl_read_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|trd_ovl_rd_en) |-> ovl_taken[trd_ovl_rd_bank] &&
      (state[trd_ovl_rd_bank] == AJG_BANK_FULL || state[trd_ovl_rd_bank] == AJG_BANK_READ));

  a_no_overlay_built :
  assert property (@(posedge clk) disable iff (!rst_n)
      OVERLAY == 0 |-> ovl_owed == 2'b00 && ovl_taken == 2'b00 && !ram_wr_layer &&
      ram_ovl_rd_en == '0);

  // RAM PORTS
  // Both readers' RAMs share the write port, so a write meets neither read.
  a_ram_one_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      !((|ram_wr_en) && (|ram_rd_en) && ram_wr_bank == ram_rd_bank));

  a_ram_ovl_one_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      !((|ram_wr_en) && (|ram_ovl_rd_en) && ram_wr_bank == ram_ovl_rd_bank));

  // BAND COMPLETION
  a_done_one_bank :
  assert property (@(posedge clk) disable iff (!rst_n) tbuf_band_done |-> $countones(
      tbuf_bank_full & ~$past(tbuf_bank_full)
  ) == 1);

  genvar b;
  for (b = 0; b < 2; b++) begin : g_bank
    // Bank hits are written out in full because Verilator samples a net
    // assigned inside a generate scope one cycle late in assertions.

    // COUNT
    a_no_underflow :
    assert property (@(posedge clk) disable iff (!rst_n) tbw_beat_done && tbw_beat_bank == b |-> count[b] != 0);

    a_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n) count[b] <= MAX_OUTSTANDING);

    a_count_step :
    assert property (@(posedge clk) disable iff (!rst_n) count[b] == ($past(
        walk_band_start && walk_band_bank == b
    ) ? '0 : $past(
        count[b]
    )) + ($past(
        walk_req_valid && axr_req_ready && !walk_req_hdr && walk_req_bank == b
    ) ? $past(
        req_beats
    ) : '0) - AJG_CNT_W'($past(
        tbw_beat_done && tbw_beat_bank == b
    )));

    // STATE TRANSITIONS
    a_from_free :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        state[b] == AJG_BANK_FREE
    ) |-> state[b] == AJG_BANK_FREE || (state[b] == AJG_BANK_FILL && $past(
        walk_band_start && walk_band_bank == b
    )));

    a_issued_set :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        req_take && walk_req_bank == b && walk_req_last
    ) |-> issued[b]);

    a_band_saved :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        state[b] == AJG_BANK_FREE && (walk_band_start && walk_band_bank == b)
    ) |-> band[b] == $past(
        walk_band_band
    ));

    a_fill_to_full :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        state[b] == AJG_BANK_FILL
    ) && state[b] == AJG_BANK_FULL |-> $past(
        issued[b] && count[b] == 0 && !drain[b] && !mon_flush
    ) && tbuf_band_done && tbuf_band_done_band == band[b]);

    a_fill_to_free :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        state[b] == AJG_BANK_FILL
    ) && state[b] == AJG_BANK_FREE |-> $past(
        (drain[b] || mon_flush || (mon_abort && band[b] >= mon_abort_band && !issued[b]))
        && count[b] == 0
    ));

    // A failure spares the bands below the failing one.
    a_earlier_band_spared :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        state[b] == AJG_BANK_FILL && !drain[b] && !mon_flush && mon_abort && band[b] < mon_abort_band
    ) |-> !drain[b] || $past(
        walk_band_start && walk_band_bank == b
    ));

    c_earlier_band_completes :
    cover property (@(posedge clk) disable iff (!rst_n)
        mon_abort && band[b] < mon_abort_band && state[b] == AJG_BANK_FILL ##1
        state[b] == AJG_BANK_FULL);

    a_fill_stays :
    assert property (@(posedge clk) disable iff (!rst_n)
        state[b] == AJG_BANK_FILL |=> state[b] != AJG_BANK_READ);

    a_full_moves :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        state[b] == AJG_BANK_FULL
    ) |-> (state[b] == AJG_BANK_FULL && !$past(
        mon_flush
    ) && !$past(
        trd_bank_take && trd_bank == b
    )) || (state[b] == AJG_BANK_READ && $past(
        (trd_bank_take && trd_bank == b) && !mon_flush
    )) || (state[b] == AJG_BANK_FREE && $past(
        mon_flush
    )));

    // A READ bank leaves at a flush, or once the base reader has released
    // it and the overlay reader has released it or owes nothing.
    a_read_moves :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        state[b] == AJG_BANK_READ
    ) |-> (state[b] == AJG_BANK_READ && !$past(
        mon_flush || ((base_done[b] || (trd_bank_release && trd_bank == b)) &&
                      (!ovl_owed[b] || (trd_ovl_bank_release && trd_ovl_bank == b)))
    )) || (state[b] == AJG_BANK_FREE && $past(
        mon_flush || ((base_done[b] || (trd_bank_release && trd_bank == b)) &&
                      (!ovl_owed[b] || (trd_ovl_bank_release && trd_ovl_bank == b)))
    )));

    // OVERLAY OWNERSHIP
    a_owed_at_full :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        state[b] == AJG_BANK_FILL
    ) && state[b] == AJG_BANK_FULL |-> ovl_owed[b] == (OVERLAY != 0 && $past(
        cfg_ovl_en
    )) && !ovl_taken[b]);

    a_owed_kept :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        ovl_owed[b] && !mon_flush && !(trd_ovl_bank_release && trd_ovl_bank == b)
    ) |-> ovl_owed[b]);

    a_owed_only_complete :
    assert property (@(posedge clk) disable iff (!rst_n)
        ovl_owed[b] |-> state[b] == AJG_BANK_FULL || state[b] == AJG_BANK_READ);

    a_taken_owed :
    assert property (@(posedge clk) disable iff (!rst_n) ovl_taken[b] |-> ovl_owed[b]);

    a_base_done_waits :
    assert property (@(posedge clk) disable iff (!rst_n)
        base_done[b] |-> state[b] == AJG_BANK_READ && ovl_owed[b]);

    a_ovl_full_flag :
    assert property (@(posedge clk) disable iff (!rst_n)
        tbuf_ovl_bank_full[b] == (ovl_owed[b] && !ovl_taken[b]));

    // Nothing lost: a band owed to the overlay reader stays until that reader
    // releases it or the buffer is flushed.
    a_owed_not_freed :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        ovl_owed[b] && !mon_flush && !(trd_ovl_bank_release && trd_ovl_bank == b)
    ) |-> state[b] != AJG_BANK_FREE);

    c_ovl_takes_first :
    cover property (@(posedge clk) disable iff (!rst_n) state[b] == AJG_BANK_FULL && ovl_taken[b]);

    c_ovl_releases_first :
    cover property (@(posedge clk) disable iff (!rst_n)
        state[b] == AJG_BANK_FULL && ovl_owed[b] ##1 state[b] == AJG_BANK_FULL && !ovl_owed[b]);

    c_base_waits :
    cover property (@(posedge clk) disable iff (!rst_n) base_done[b] ##1 state[b] == AJG_BANK_FREE);

    c_both_release :
    cover property (@(posedge clk) disable iff (!rst_n)
        trd_bank_release && trd_bank == b && trd_ovl_bank_release && trd_ovl_bank == b);

    a_drain_only_fill :
    assert property (@(posedge clk) disable iff (!rst_n) drain[b] |-> state[b] == AJG_BANK_FILL);

    a_flush_clears :
    assert property (@(posedge clk) disable iff (!rst_n)
        mon_flush && (state[b] == AJG_BANK_FULL || state[b] == AJG_BANK_READ) |=>
            state[b] == AJG_BANK_FREE);

    // STATUS OUTPUTS
    a_free_flag :
    assert property (@(posedge clk) disable iff (!rst_n)
        tbuf_bank_free[b] == (state[b] == AJG_BANK_FREE));

    a_full_flag :
    assert property (@(posedge clk) disable iff (!rst_n)
        tbuf_bank_full[b] == (state[b] == AJG_BANK_FULL));

    c_drain_to_free :
    cover property (@(posedge clk) disable iff (!rst_n) drain[b] ##1 state[b] == AJG_BANK_FREE);

    c_band_done :
    cover property (@(posedge clk) disable iff (!rst_n)
        state[b] == AJG_BANK_FILL ##1 state[b] == AJG_BANK_FULL);
  end

endmodule
