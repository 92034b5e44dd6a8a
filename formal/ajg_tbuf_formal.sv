// Proof harness for bank ownership and beat accounting in ajg_tbuf
module ajg_tbuf_formal (
    input logic clk,
    input logic rst_n,
    input logic walk_band_start,
    input logic walk_band_bank,
    input logic [7:0] walk_band_band,
    input logic walk_req_valid,
    input logic axr_req_ready,
    input logic walk_req_bank,
    input logic [2:0] walk_req_len,
    input logic walk_req_last,
    input logic walk_req_hdr,
    input logic walk_req_comp,
    input logic mon_abort,
    input logic [7:0] mon_abort_band,
    input logic mon_flush,
    input logic cfg_ovl_en,
    input logic tbw_wr_bank,
    input logic tbw_wr_layer,
    input logic [7:0] tbw_wr_en,
    input logic tbw_beat_done,
    input logic tbw_beat_bank,
    input logic trd_rd_bank,
    input logic [7:0] trd_rd_en,
    input logic trd_bank_take,
    input logic trd_bank_release,
    input logic trd_bank,
    input logic trd_ovl_rd_bank,
    input logic [7:0] trd_ovl_rd_en,
    input logic trd_ovl_bank_take,
    input logic trd_ovl_bank_release,
    input logic trd_ovl_bank
);

  `include "ajg_defs.vh"

  parameter MAX_LINE = 16;
  parameter MAX_OUTSTANDING = 1024;  // beats, well under the 13-bit count

  localparam SB_AW = $clog2(2 * MAX_LINE);
  localparam SHADOW_W = 16;

  logic [1:0] tbuf_bank_free;
  logic [1:0] tbuf_bank_full;
  logic [1:0] tbuf_ovl_bank_full;
  logic tbuf_band_done;
  logic [AJG_BAND_W-1:0] tbuf_band_done_band;

  // UNIT
  ajg_tbuf #(
      .MAX_LINE(MAX_LINE)
  ) u_tbuf (
      .clk                 (clk),
      .rst_n               (rst_n),
      .walk_band_start     (walk_band_start),
      .walk_band_bank      (walk_band_bank),
      .walk_band_band      (walk_band_band),
      .walk_req_valid      (walk_req_valid),
      .axr_req_ready       (axr_req_ready),
      .walk_req_bank       (walk_req_bank),
      .walk_req_len        (walk_req_len),
      .walk_req_last       (walk_req_last),
      .walk_req_hdr        (walk_req_hdr),
      .walk_req_comp       (walk_req_comp),
      .mon_abort           (mon_abort),
      .mon_abort_band      (mon_abort_band),
      .mon_flush           (mon_flush),
      .cfg_ovl_en          (cfg_ovl_en),
      .tbw_wr_bank         (tbw_wr_bank),
      .tbw_wr_layer        (tbw_wr_layer),
      .tbw_wr_en           (tbw_wr_en),
      .tbw_wr_addr         ({(AJG_SUBBANKS * SB_AW) {1'b0}}),
      .tbw_wr_data         ({(AJG_SUBBANKS * AJG_WORD_W) {1'b0}}),
      .tbw_beat_done       (tbw_beat_done),
      .tbw_beat_bank       (tbw_beat_bank),
      .trd_rd_bank         (trd_rd_bank),
      .trd_rd_en           (trd_rd_en),
      .trd_rd_addr         ({(AJG_SUBBANKS * SB_AW) {1'b0}}),
      .tbuf_rd_data        (),
      .trd_bank_take       (trd_bank_take),
      .trd_bank_release    (trd_bank_release),
      .trd_bank            (trd_bank),
      .trd_ovl_rd_bank     (trd_ovl_rd_bank),
      .trd_ovl_rd_en       (trd_ovl_rd_en),
      .trd_ovl_rd_addr     ({(AJG_SUBBANKS * SB_AW) {1'b0}}),
      .tbuf_ovl_rd_data    (),
      .trd_ovl_bank_take   (trd_ovl_bank_take),
      .trd_ovl_bank_release(trd_ovl_bank_release),
      .trd_ovl_bank        (trd_ovl_bank),
      .tbuf_bank_free      (tbuf_bank_free),
      .tbuf_bank_full      (tbuf_bank_full),
      .tbuf_ovl_bank_full  (tbuf_ovl_bank_full),
      .tbuf_band_done      (tbuf_band_done),
      .tbuf_band_done_band (tbuf_band_done_band)
  );

  // UNIT STATE
  logic [1:0][1:0] state;
  logic [1:0][AJG_CNT_W-1:0] count;
  logic [1:0] issued;

  assign state[0] = u_tbuf.tbuf_state_q[0];
  assign state[1] = u_tbuf.tbuf_state_q[1];
  assign count[0] = u_tbuf.tbuf_count_q[0];
  assign count[1] = u_tbuf.tbuf_count_q[1];
  assign issued   = u_tbuf.tbuf_issued_q;

  wire  ram_wr = |u_tbuf.tbuf_wr_en_s1;
  wire  ram_rd = |u_tbuf.tbuf_rd_en_s1;
  wire  ram_wr_bank = u_tbuf.tbuf_wr_bank_s1;
  wire  ram_rd_bank = u_tbuf.tbuf_rd_bank_s1;
  wire  ram_wr_layer = u_tbuf.tbuf_wr_layer_s1;
  wire  ram_ovl_rd = |u_tbuf.tbuf_ovl_rd_en_s1;
  wire  ram_ovl_rd_bank = u_tbuf.tbuf_ovl_rd_bank_s1;

  // The first cycle is always in reset.
  logic started_q = 1'b0;
  always_ff @(posedge clk) started_q <= 1'b1;
  always_comb if (!started_q) assume (!rst_n);

  // ENVIRONMENT MODEL
  // The walker leaves a band open from its start until its last request, a
  // flush, or an abort at that band or an earlier one. Header reads may be
  // taken at any time and belong to no bank. mon_abort_band is left free. Each reader holds the bank it took until it releases
  // it or the buffer is flushed. A band that completes with the overlay
  // enabled is due to the overlay reader until that reader releases it.
  logic [1:0] walk_open_q;
  logic [1:0] trd_owned_q;
  logic [1:0] ovl_owned_q;
  logic [1:0] ovl_due_q;
  logic [1:0] base_released_q;  // the base reader released a bank that stayed READ
  logic [1:0][SHADOW_W-1:0] shadow_q;  // beats taken by axr and not yet done by tbw
  logic [1:0] drain_q;  // FILL bank that will not complete
  logic [1:0][AJG_BAND_W-1:0] band_q;

  wire req_take = walk_req_valid && axr_req_ready && !walk_req_hdr;

  // A FILL bank completes when its band is issued and counted down, while
  // no flush and no drain holds it.
  logic [1:0] tbuf_band_done_next;
  always_comb begin
    for (int b = 0; b < 2; b++) begin
      tbuf_band_done_next[b] = issued[b] && count[b] == 0 && !drain_q[b] && !mon_flush;
    end
  end
  wire [SHADOW_W-1:0] req_beats = walk_req_comp ? SHADOW_W'(AJG_BLOCK_BEATS) :
      SHADOW_W'(walk_req_len) + 1'b1;
  wire [SHADOW_W-1:0] shadow_total = shadow_q[0] + shadow_q[1];

  logic [1:0] start_hit;
  logic [1:0] req_hit;
  logic [1:0] done_hit;
  logic [1:0] take_hit;
  logic [1:0] release_hit;
  logic [1:0] ovl_take_hit;
  logic [1:0] ovl_release_hit;
  logic [1:0] open_now;
  logic [1:0] aborted_now;  // the band of the bank is at or past the failing band

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      start_hit[b] = walk_band_start && walk_band_bank == b;
      req_hit[b] = req_take && walk_req_bank == b;
      done_hit[b] = tbw_beat_done && tbw_beat_bank == b;
      take_hit[b] = trd_bank_take && trd_bank == b;
      release_hit[b] = trd_bank_release && trd_bank == b;
      ovl_take_hit[b] = trd_ovl_bank_take && trd_ovl_bank == b;
      ovl_release_hit[b] = trd_ovl_bank_release && trd_ovl_bank == b;
      open_now[b] = walk_open_q[b] || start_hit[b];
      aborted_now[b] = mon_abort && ((start_hit[b] ? walk_band_band : band_q[b]) >= mon_abort_band);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_open_q <= 2'b00;
      trd_owned_q <= 2'b00;
      ovl_owned_q <= 2'b00;
      ovl_due_q <= 2'b00;
      base_released_q <= 2'b00;
      drain_q <= 2'b00;
      shadow_q <= '0;
      band_q <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (aborted_now[b] || mon_flush || (req_hit[b] && walk_req_last)) walk_open_q[b] <= 1'b0;
        else if (start_hit[b]) walk_open_q[b] <= 1'b1;

        if (mon_flush || release_hit[b]) trd_owned_q[b] <= 1'b0;
        else if (take_hit[b]) trd_owned_q[b] <= 1'b1;

        if (mon_flush || ovl_release_hit[b]) ovl_owned_q[b] <= 1'b0;
        else if (ovl_take_hit[b]) ovl_owned_q[b] <= 1'b1;

        if (mon_flush || ovl_release_hit[b]) ovl_due_q[b] <= 1'b0;
        else if (state[b] == AJG_BANK_FILL && tbuf_band_done_next[b]) ovl_due_q[b] <= cfg_ovl_en;

        if (mon_flush || state[b] == AJG_BANK_FREE) base_released_q[b] <= 1'b0;
        else if (release_hit[b]) base_released_q[b] <= 1'b1;

        if (start_hit[b]) drain_q[b] <= aborted_now[b] || mon_flush;
        else if (state[b] != AJG_BANK_FILL) drain_q[b] <= 1'b0;
        else if (mon_flush || (aborted_now[b] && !issued[b])) drain_q[b] <= 1'b1;

        if (start_hit[b]) band_q[b] <= walk_band_band;

        shadow_q[b] <= shadow_q[b] + (req_hit[b] ? req_beats : '0) - SHADOW_W'(done_hit[b]);
      end
    end
  end

  // WALKER RULES
  always_comb begin
    if (rst_n) begin
      if (walk_band_start) assume (tbuf_bank_free[walk_band_bank]);
      if (req_take) assume (!aborted_now[walk_req_bank] && !mon_flush && open_now[walk_req_bank]);
      if (req_take) assume (shadow_total + req_beats <= MAX_OUTSTANDING);
    end
  end

  // SCATTER RULES
  // Writes and beat ends come only from beats that are still outstanding.
  always_comb begin
    if (rst_n) begin
      if (tbw_beat_done) assume (shadow_q[tbw_beat_bank] != 0);
      if (|tbw_wr_en) assume (shadow_q[tbw_wr_bank] != 0);
      if (tbw_beat_done && |tbw_wr_en) assume (tbw_wr_bank == tbw_beat_bank);
    end
  end

  // READER RULES
  always_comb begin
    if (rst_n) begin
      if (trd_bank_take) assume (!mon_flush && tbuf_bank_full[trd_bank]);
      if (trd_bank_release) assume (!mon_flush && trd_owned_q[trd_bank]);
      if (trd_ovl_bank_take) assume (!mon_flush && tbuf_ovl_bank_full[trd_ovl_bank]);
      if (trd_ovl_bank_release) assume (!mon_flush && ovl_owned_q[trd_ovl_bank]);
    end
  end

  // PREVIOUS CYCLE
  logic past_valid_q = 1'b0;
  logic [1:0][1:0] state_p;
  logic [1:0][AJG_CNT_W-1:0] count_p;
  logic [1:0] issued_p;
  logic [1:0] drain_p;
  logic [1:0] start_p;
  logic [1:0] take_p;
  logic [1:0] release_p;
  logic [1:0] ovl_release_p;
  logic [1:0] ovl_due_p;
  logic [1:0] base_released_p;
  logic [1:0] trd_owned_p;
  logic [1:0] ovl_owned_p;
  logic ovl_en_p;
  logic [1:0] aborted_p;
  logic flush_p;

  always_ff @(posedge clk) begin
    past_valid_q <= rst_n;
    state_p   <= state;
    count_p   <= count;
    issued_p  <= issued;
    drain_p   <= drain_q;
    start_p   <= start_hit;
    take_p    <= take_hit;
    release_p <= release_hit;
    ovl_release_p <= ovl_release_hit;
    ovl_due_p <= ovl_due_q;
    base_released_p <= base_released_q;
    trd_owned_p <= trd_owned_q;
    ovl_owned_p <= ovl_owned_q;
    ovl_en_p  <= cfg_ovl_en;
    aborted_p <= aborted_now;
    flush_p   <= mon_flush;
  end

  wire check_now = rst_n && past_valid_q;

  // OWNERSHIP AT THE RAMS
  always_comb begin
    if (check_now) begin
      if (ram_wr) a_ram_write_fill : assert (state[ram_wr_bank] == AJG_BANK_FILL);
      if (ram_rd)
        a_ram_read_owned :
        assert (state_p[ram_rd_bank] == AJG_BANK_READ && trd_owned_p[ram_rd_bank]);
      if (ram_ovl_rd)
        a_ram_ovl_read_owned :
        assert (ovl_owned_p[ram_ovl_rd_bank] && (state_p[ram_ovl_rd_bank] == AJG_BANK_FULL ||
                                                 state_p[ram_ovl_rd_bank] == AJG_BANK_READ));
      a_ram_one_owner : assert (!(ram_wr && ram_rd && ram_wr_bank == ram_rd_bank));
      a_ram_ovl_one_owner : assert (!(ram_wr && ram_ovl_rd && ram_wr_bank == ram_ovl_rd_bank));
    end
  end

  // COUNTS AND STATE TRANSITIONS
  for (genvar b = 0; b < 2; b++) begin : g_bank
    always_comb begin
      if (rst_n) begin
        a_beats_balanced : assert (SHADOW_W'(count[b]) == shadow_q[b]);
        a_count_only_fill : assert (count[b] == 0 || state[b] == AJG_BANK_FILL);
        if (walk_open_q[b]) a_open_band_fill : assert (state[b] == AJG_BANK_FILL);
        if (trd_owned_q[b]) a_base_owner_read : assert (state[b] == AJG_BANK_READ);
        if (ovl_owned_q[b])
          a_ovl_owner_complete : assert (state[b] == AJG_BANK_FULL || state[b] == AJG_BANK_READ);
        if (ovl_owned_q[b]) a_ovl_owner_due : assert (ovl_due_q[b]);
        a_ovl_view : assert (tbuf_ovl_bank_full[b] == (ovl_due_q[b] && !ovl_owned_q[b]));
        if (done_hit[b]) a_no_underflow : assert (count[b] != 0);
        a_no_overflow : assert (count[b] <= MAX_OUTSTANDING);
      end
    end

    always_comb begin
      if (check_now) begin
        if (state_p[b] != AJG_BANK_FILL && state[b] == AJG_BANK_FILL)
          a_enter_fill : assert (state_p[b] == AJG_BANK_FREE && start_p[b]);
        if (state_p[b] == AJG_BANK_FREE && start_p[b])
          a_start_fills : assert (state[b] == AJG_BANK_FILL);
        if (state_p[b] == AJG_BANK_FILL && state[b] != AJG_BANK_FILL)
          a_leave_fill_empty : assert (count_p[b] == 0 && shadow_q[b] == 0);
        if (state_p[b] != AJG_BANK_FULL && state[b] == AJG_BANK_FULL)
          a_enter_full :
          assert (state_p[b] == AJG_BANK_FILL && issued_p[b] && count_p[b] == 0 &&
                                 !drain_p[b] && !flush_p);
        if (state_p[b] == AJG_BANK_FILL && state[b] == AJG_BANK_FREE)
          a_fill_to_free : assert (drain_p[b] || flush_p || (aborted_p[b] && !issued_p[b]));
        if (state_p[b] == AJG_BANK_FILL && drain_p[b])
          a_drain_not_full : assert (state[b] != AJG_BANK_FULL);
        if (state_p[b] != AJG_BANK_READ && state[b] == AJG_BANK_READ)
          a_enter_read : assert (state_p[b] == AJG_BANK_FULL && take_p[b] && !flush_p);
        if (state_p[b] == AJG_BANK_FULL && take_p[b] && !flush_p)
          a_take_reads : assert (state[b] == AJG_BANK_READ);
        if ((state_p[b] == AJG_BANK_FULL || state_p[b] == AJG_BANK_READ) && flush_p)
          a_flush_frees : assert (state[b] == AJG_BANK_FREE);
        if (state_p[b] == AJG_BANK_READ && (release_p[b] || base_released_p[b]) &&
            (!ovl_due_p[b] || ovl_release_p[b]))
          a_release_frees : assert (state[b] == AJG_BANK_FREE);
        if (state_p[b] == AJG_BANK_READ && state[b] != AJG_BANK_READ)
          a_leave_read :
          assert (state[b] == AJG_BANK_FREE && (flush_p ||
                  ((release_p[b] || base_released_p[b]) && (!ovl_due_p[b] || ovl_release_p[b]))));
        if (state_p[b] == AJG_BANK_FILL && state[b] == AJG_BANK_FULL)
          a_due_at_full : assert (ovl_due_q[b] == ovl_en_p);
        if (ovl_due_p[b] && !ovl_release_p[b] && !flush_p)
          a_due_kept : assert (state[b] != AJG_BANK_FREE && ovl_due_q[b]);
        if (state_p[b] == AJG_BANK_FULL && state[b] != AJG_BANK_FULL)
          a_leave_full : assert (state[b] == AJG_BANK_READ || flush_p);
        if (state_p[b] == AJG_BANK_FREE && state[b] != AJG_BANK_FREE)
          a_leave_free : assert (state[b] == AJG_BANK_FILL);
        if (state_p[b] == AJG_BANK_FILL && state[b] == AJG_BANK_FULL)
          a_done_not_draining : assert (!drain_p[b]);
      end
    end
  end

  // BAND COMPLETION
  logic [1:0] went_full;
  always_comb begin
    for (int b = 0; b < 2; b++) begin
      went_full[b] = state_p[b] == AJG_BANK_FILL && state[b] == AJG_BANK_FULL;
    end
  end

  always_comb begin
    if (check_now) begin
      a_done_with_full : assert (tbuf_band_done == (|went_full));
      if (went_full[0]) a_done_band0 : assert (tbuf_band_done_band == band_q[0]);
      if (went_full[1]) a_done_band1 : assert (tbuf_band_done_band == band_q[1]);
    end
  end

  // REACHABILITY
  always_comb begin
    if (check_now) begin
      c_band_done : cover (tbuf_band_done);
      c_ram_write : cover (ram_wr);
      c_ram_read : cover (ram_rd);
      c_read_released :
      cover (state_p[1] == AJG_BANK_READ && state[1] == AJG_BANK_FREE && !flush_p);
      c_drain_freed :
      cover (state_p[0] == AJG_BANK_FILL && state[0] == AJG_BANK_FREE && drain_p[0] &&
                             !aborted_p[0] && !flush_p);
      c_earlier_band_full :
      cover (state_p[0] == AJG_BANK_FILL && state[0] == AJG_BANK_FULL && mon_abort &&
             band_q[0] < mon_abort_band);
      c_header_taken : cover (walk_req_valid && axr_req_ready && walk_req_hdr);
      c_block_taken : cover (req_take && walk_req_comp && walk_req_len == 3'd0);
      c_both_filling :
      cover (state[0] == AJG_BANK_FILL && state[1] == AJG_BANK_FILL && count[0] != 0 &&
                              count[1] != 0);
      c_ovl_ram_write : cover (ram_wr && ram_wr_layer);
      c_ovl_ram_read : cover (ram_ovl_rd);
      c_ovl_takes_first : cover (state[0] == AJG_BANK_FULL && ovl_owned_q[0]);
      c_ovl_releases_first : cover (state_p[1] == AJG_BANK_FULL && ovl_release_p[1] && !flush_p);
      c_base_waits :
      cover (state_p[0] == AJG_BANK_READ && state[0] == AJG_BANK_FREE && base_released_p[0] &&
             ovl_release_p[0] && !flush_p);
      c_both_release :
      cover (state_p[1] == AJG_BANK_READ && state[1] == AJG_BANK_FREE && release_p[1] &&
             ovl_release_p[1] && !flush_p);
      c_disabled_release :
      cover (state_p[0] == AJG_BANK_READ && state[0] == AJG_BANK_FREE && release_p[0] &&
             !ovl_due_p[0] && !flush_p);
    end
  end

endmodule
