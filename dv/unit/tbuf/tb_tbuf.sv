// Unit testbench for the beat scatter and the transpose buffer
`timescale 1ns / 1ps

module tb;

  `include "ajg_defs.vh"

  parameter MAX_LINE = 512;
  parameter ITERATIONS = 24;

  localparam SB_AW = $clog2(2 * MAX_LINE);
  localparam TIMEOUT = 200000;

  // DUT SIGNALS
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic [2:0] cfg_fmt;
  logic cfg_layout;
  logic [1:0] cfg_rot;
  logic cfg_mirror;
  logic cfg_transposed;
  logic [AJG_COORD_W-1:0] cfg_src_x;
  logic [AJG_COORD_W-1:0] cfg_src_y;
  logic [AJG_COORD_W-1:0] cfg_src_w;
  logic [AJG_COORD_W-1:0] cfg_src_h;

  logic axr_beat_valid;
  wire tbw_beat_ready;
  logic [AJG_BEAT_W-1:0] axr_beat_data;
  logic [1:0] axr_beat_resp;
  logic [AJG_LEN_W-1:0] axr_beat_index;
  logic axr_beat_bank;
  logic axr_beat_plane;
  logic [AJG_COORD_W-1:0] axr_beat_x;
  logic [AJG_COORD_W-1:0] axr_beat_y;
  logic [AJG_GROUP_W-1:0] axr_beat_group;

  wire tbw_wr_bank;
  wire [AJG_SUBBANKS-1:0] tbw_wr_en;
  wire [AJG_SUBBANKS*SB_AW-1:0] tbw_wr_addr;
  wire [AJG_SUBBANKS*AJG_WORD_W-1:0] tbw_wr_data;
  wire tbw_beat_done;
  wire tbw_beat_bank;

  logic walk_band_start;
  logic walk_band_bank;
  logic [AJG_BAND_W-1:0] walk_band_band;
  logic walk_req_valid;
  logic axr_req_ready;
  logic walk_req_bank;
  logic [AJG_LEN_W-1:0] walk_req_len;
  logic walk_req_last;
  logic mon_abort;
  logic mon_flush;
  logic trd_rd_bank;
  logic [AJG_SUBBANKS-1:0] trd_rd_en;
  logic [AJG_SUBBANKS*SB_AW-1:0] trd_rd_addr;
  wire [AJG_SUBBANKS*AJG_WORD_W-1:0] tbuf_rd_data;
  logic trd_bank_take;
  logic trd_bank_release;
  logic trd_bank;
  wire [1:0] tbuf_bank_free;
  wire [1:0] tbuf_bank_full;
  wire tbuf_band_done;
  wire [AJG_BAND_W-1:0] tbuf_band_done_band;

  always #1 clk = !clk;

  ajg_tbw #(
      .MAX_LINE(MAX_LINE)
  ) u_tbw (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_fmt       (cfg_fmt),
      .cfg_layout    (cfg_layout),
      .cfg_rot       (cfg_rot),
      .cfg_mirror    (cfg_mirror),
      .cfg_transposed(cfg_transposed),
      .cfg_src_x     (cfg_src_x),
      .cfg_src_y     (cfg_src_y),
      .cfg_src_w     (cfg_src_w),
      .cfg_src_h     (cfg_src_h),
      .axr_beat_valid(axr_beat_valid),
      .tbw_beat_ready(tbw_beat_ready),
      .axr_beat_data (axr_beat_data),
      .axr_beat_resp (axr_beat_resp),
      .axr_beat_index(axr_beat_index),
      .axr_beat_bank (axr_beat_bank),
      .axr_beat_plane(axr_beat_plane),
      .axr_beat_x    (axr_beat_x),
      .axr_beat_y    (axr_beat_y),
      .axr_beat_group(axr_beat_group),
      .tbw_wr_bank   (tbw_wr_bank),
      .tbw_wr_en     (tbw_wr_en),
      .tbw_wr_addr   (tbw_wr_addr),
      .tbw_wr_data   (tbw_wr_data),
      .tbw_beat_done (tbw_beat_done),
      .tbw_beat_bank (tbw_beat_bank)
  );

  ajg_tbuf #(
      .MAX_LINE(MAX_LINE)
  ) u_tbuf (
      .clk                (clk),
      .rst_n              (rst_n),
      .walk_band_start    (walk_band_start),
      .walk_band_bank     (walk_band_bank),
      .walk_band_band     (walk_band_band),
      .walk_req_valid     (walk_req_valid),
      .axr_req_ready      (axr_req_ready),
      .walk_req_bank      (walk_req_bank),
      .walk_req_len       (walk_req_len),
      .walk_req_last      (walk_req_last),
      .mon_abort          (mon_abort),
      .mon_flush          (mon_flush),
      .tbw_wr_bank        (tbw_wr_bank),
      .tbw_wr_en          (tbw_wr_en),
      .tbw_wr_addr        (tbw_wr_addr),
      .tbw_wr_data        (tbw_wr_data),
      .tbw_beat_done      (tbw_beat_done),
      .tbw_beat_bank      (tbw_beat_bank),
      .trd_rd_bank        (trd_rd_bank),
      .trd_rd_en          (trd_rd_en),
      .trd_rd_addr        (trd_rd_addr),
      .tbuf_rd_data       (tbuf_rd_data),
      .trd_bank_take      (trd_bank_take),
      .trd_bank_release   (trd_bank_release),
      .trd_bank           (trd_bank),
      .tbuf_bank_free     (tbuf_bank_free),
      .tbuf_bank_full     (tbuf_bank_full),
      .tbuf_band_done     (tbuf_band_done),
      .tbuf_band_done_band(tbuf_band_done_band)
  );

  // TEST STATE
  typedef struct {
    int x;
    int y;
    int beats;
    bit bank;
    bit last;
  } request_t;

  int errors = 0;
  int cycle = 0;
  int seed_mix;

  request_t req_list[$];  // in issue order, both banks interleaved
  request_t flight[$];  // accepted, beats still to return
  int flight_next[$];  // next beat index of each flight entry

  int expect_word[2][int];  // (sub-bank, address) key to expected word
  bit written[2][int];
  int band_index[2] = '{-1, -1};  // -1 while the bank holds no band
  int group_of[2];
  int beats_sent[2];
  int beats_done[2];
  int done_seen[2];
  bit last_taken[2];

  always @(posedge clk) cycle <= cycle + 1;

  // SOURCE IMAGE
  function automatic int unsigned pixel(int x, int y);
    int unsigned h;
    h = (x * 32'h9E3779B1) ^ (y * 32'h85EBCA77) ^ seed_mix;
    h = h ^ (h >> 15);
    h = h * 32'h2C1B3C6D;
    return h ^ (h >> 13);
  endfunction

  function automatic int unsigned stored(int x, int y);
    if (cfg_fmt == AJG_FMT_RGB565) return pixel(x, y) & 32'hFFFF;
    return pixel(x, y);
  endfunction

  function automatic int elements_per_beat();
    return (cfg_fmt == AJG_FMT_RGB565) ? 16 : 8;
  endfunction

  // Element e of beat k of a request, as the memory formats define it
  function automatic void element_position(request_t r, int k, int e, output int x, output int y);
    if (cfg_layout == AJG_LAYOUT_LINEAR) begin
      x = r.x + k * elements_per_beat() + e;
      y = r.y;
    end else if (cfg_fmt == AJG_FMT_RGB565) begin
      x = r.x + 4 * k + (e % 4);
      y = r.y + e / 4;
    end else begin
      x = r.x + 4 * (k / 2) + (e % 4);
      y = r.y + 2 * (k % 2) + e / 4;
    end
  endfunction

  // BANK MAPPING
  function automatic int skew();
    if (cfg_transposed) return (cfg_layout == AJG_LAYOUT_TILE32) ? 2 : 1;
    return (cfg_layout == AJG_LAYOUT_TILE32) ? 4 : 0;
  endfunction

  function automatic int location(int l, int u);
    int sub_bank;
    int addr;
    sub_bank = (u + skew() * l) % 8;
    addr = (l * MAX_LINE + u) / 8;
    return sub_bank * 65536 + addr;
  endfunction

  // Source pixel of window position (u, v), from the orientation table
  function automatic void source_of(int u, int v, output int x, output int y);
    int w;
    int h;
    w = cfg_src_w;
    h = cfg_src_h;
    case ({
      cfg_rot, cfg_mirror
    })
      {
        AJG_ROT_0, 1'b0
      } : begin
        x = u;
        y = v;
      end
      {
        AJG_ROT_0, 1'b1
      } : begin
        x = w - 1 - u;
        y = v;
      end
      {
        AJG_ROT_90, 1'b0
      } : begin
        x = v;
        y = h - 1 - u;
      end
      {
        AJG_ROT_90, 1'b1
      } : begin
        x = w - 1 - v;
        y = h - 1 - u;
      end
      {
        AJG_ROT_180, 1'b0
      } : begin
        x = w - 1 - u;
        y = h - 1 - v;
      end
      {
        AJG_ROT_180, 1'b1
      } : begin
        x = u;
        y = h - 1 - v;
      end
      {
        AJG_ROT_270, 1'b0
      } : begin
        x = w - 1 - v;
        y = u;
      end
      default: begin
        x = v;
        y = u;
      end
    endcase
    x = x + cfg_src_x;
    y = y + cfg_src_y;
  endfunction

  function automatic int out_w();
    return cfg_transposed ? cfg_src_h : cfg_src_w;
  endfunction

  function automatic int out_h();
    return cfg_transposed ? cfg_src_w : cfg_src_h;
  endfunction

  // Expected contents of a bank holding 16-group g
  function automatic void plan_expect(bit bank, int g);
    int x;
    int y;
    int band_coord;
    expect_word[bank].delete();
    written[bank].delete();
    for (int v = 0; v < out_h(); v++) begin
      for (int u = 0; u < out_w(); u++) begin
        source_of(u, v, x, y);
        band_coord = cfg_transposed ? x : y;
        if (band_coord / 16 == g) begin
          int key;
          key = location(band_coord % 16, u);
          if (expect_word[bank].exists(key)) begin
            $error("mapping puts two band words on sub-bank %0d address %0d", key / 65536,
                   key % 65536);
            errors++;
          end
          expect_word[bank][key] = stored(x, y);
        end
      end
    end
  endfunction

  // REQUESTS OF A BAND
  function automatic void plan_requests(bit bank, int g, ref request_t list[$]);
    int band_lo;
    int band_hi;
    int x_lo;
    int x_hi;
    int y_lo;
    int y_hi;
    int per_beat;
    request_t r;
    if (cfg_transposed) begin
      band_lo = (g * 16 > cfg_src_x) ? g * 16 : cfg_src_x;
      band_hi = (g * 16 + 15 < cfg_src_x + cfg_src_w - 1) ? g * 16 + 15 : cfg_src_x + cfg_src_w - 1;
      x_lo = band_lo;
      x_hi = band_hi;
      y_lo = cfg_src_y;
      y_hi = cfg_src_y + cfg_src_h - 1;
    end else begin
      band_lo = (g * 16 > cfg_src_y) ? g * 16 : cfg_src_y;
      band_hi = (g * 16 + 15 < cfg_src_y + cfg_src_h - 1) ? g * 16 + 15 : cfg_src_y + cfg_src_h - 1;
      y_lo = band_lo;
      y_hi = band_hi;
      x_lo = cfg_src_x;
      x_hi = cfg_src_x + cfg_src_w - 1;
    end
    list.delete();
    r.bank   = bank;
    r.last   = 1'b0;
    per_beat = elements_per_beat();
    if (cfg_layout == AJG_LAYOUT_LINEAR) begin
      for (int y = y_lo; y <= y_hi; y++) begin
        int x = x_lo - x_lo % per_beat;
        while (x <= x_hi) begin
          int left = (x_hi - x) / per_beat + 1;
          r.x = x;
          r.y = y;
          r.beats = $urandom_range(1, 8);
          if (r.beats > left) r.beats = left;
          list.push_back(r);
          x += r.beats * per_beat;
        end
      end
    end else begin
      int tiles_per_request = (cfg_fmt == AJG_FMT_RGB565) ? 8 : 4;
      int beats_per_tile = (cfg_fmt == AJG_FMT_RGB565) ? 1 : 2;
      for (int y = y_lo - y_lo % 4; y <= y_hi; y += 4) begin
        int x = x_lo - x_lo % 4;
        while (x <= x_hi) begin
          int tiles = $urandom_range(1, tiles_per_request);
          int left = (x_hi - x) / 4 + 1;
          int to_tile_end = (32 - x % 32) / 4;
          if (tiles > left) tiles = left;
          if (tiles > to_tile_end) tiles = to_tile_end;
          r.x = x;
          r.y = y;
          r.beats = tiles * beats_per_tile;
          list.push_back(r);
          x += tiles * 4;
        end
      end
    end
    list[list.size()-1].last = 1'b1;
  endfunction

  // STIMULUS TASKS
  task automatic idle_inputs();
    axr_beat_valid = 1'b0;
    axr_beat_data = '0;
    axr_beat_resp = AJG_RESP_OKAY;
    axr_beat_index = '0;
    axr_beat_bank = 1'b0;
    axr_beat_plane = 1'b0;
    axr_beat_x = '0;
    axr_beat_y = '0;
    axr_beat_group = '0;
    walk_band_start = 1'b0;
    walk_band_bank = 1'b0;
    walk_band_band = '0;
    walk_req_valid = 1'b0;
    axr_req_ready = 1'b0;
    walk_req_bank = 1'b0;
    walk_req_len = '0;
    walk_req_last = 1'b0;
    mon_abort = 1'b0;
    mon_flush = 1'b0;
    trd_rd_bank = 1'b0;
    trd_rd_en = '0;
    trd_rd_addr = '0;
    trd_bank_take = 1'b0;
    trd_bank_release = 1'b0;
    trd_bank = 1'b0;
  endtask

  task automatic start_band(bit bank, int band);
    @(negedge clk);
    walk_band_start  = 1'b1;
    walk_band_bank   = bank;
    walk_band_band   = band[AJG_BAND_W-1:0];
    band_index[bank] = band;
    beats_sent[bank] = 0;
    beats_done[bank] = 0;
    done_seen[bank]  = 0;
    last_taken[bank] = 1'b0;
    @(negedge clk);
    walk_band_start = 1'b0;
  endtask

  // Requests are offered in order with random stalls on both sides.
  task automatic issue_requests(int stop_after);
    int issued = 0;
    while (req_list.size() != 0 && issued != stop_after) begin
      request_t r = req_list[0];
      bit ready_now;
      // axr holds at most 64 reads
      if (flight.size() >= 64) begin
        walk_req_valid = 1'b0;
        @(negedge clk);
        continue;
      end
      walk_req_valid = ($urandom_range(0, 3) != 0);
      walk_req_bank = r.bank;
      walk_req_len = r.beats - 1;
      walk_req_last = r.last;
      ready_now = ($urandom_range(0, 3) != 0);
      axr_req_ready = ready_now;
      if (walk_req_valid && ready_now) begin
        void'(req_list.pop_front());
        flight.push_back(r);
        flight_next.push_back(0);
        if (r.last) last_taken[r.bank] = 1'b1;
        issued++;
      end
      @(negedge clk);
    end
    walk_req_valid = 1'b0;
    axr_req_ready  = 1'b0;
  endtask

  task automatic send_beat(request_t r, int k);
    logic [AJG_BEAT_W-1:0] data;
    int x;
    int y;
    int per_beat = elements_per_beat();
    data = '0;
    for (int e = 0; e < per_beat; e++) begin
      element_position(r, k, e, x, y);
      if (per_beat == 16) data[e*16+:16] = pixel(x, y) & 32'hFFFF;
      else data[e*32+:32] = pixel(x, y);
    end
    axr_beat_valid = 1'b1;
    axr_beat_data = data;
    axr_beat_resp = ($urandom_range(0, 31) == 0) ? AJG_RESP_SLVERR : AJG_RESP_OKAY;
    axr_beat_index = k[AJG_LEN_W-1:0];
    axr_beat_bank = r.bank;
    axr_beat_plane = 1'b0;
    axr_beat_x = r.x[AJG_COORD_W-1:0];
    axr_beat_y = r.y[AJG_COORD_W-1:0];
    axr_beat_group = group_of[r.bank][AJG_GROUP_W-1:0];
    forever begin
      bit took = tbw_beat_ready;
      @(negedge clk);
      if (took) break;
    end
    beats_sent[r.bank]++;
    axr_beat_valid = 1'b0;
  endtask

  // Beats of accepted requests return in random order with random gaps.
  task automatic return_beats(int limit);
    int sent = 0;
    while ((flight.size() != 0 || req_list.size() != 0) && sent != limit) begin
      if (flight.size() == 0) begin
        @(negedge clk);
        continue;
      end
      begin
        int pick = $urandom_range(0, flight.size() - 1);
        request_t r = flight[pick];
        int k = flight_next[pick];
        if ($urandom_range(0, 4) == 0) @(negedge clk);
        send_beat(r, k);
        sent++;
        if (k + 1 == r.beats) begin
          flight.delete(pick);
          flight_next.delete(pick);
        end else begin
          flight_next[pick] = k + 1;
        end
      end
    end
  endtask

  // READ BACK
  typedef struct {
    int stamp;
    bit bank;
    int key0;
    int key1;
    int sub0;
    int sub1;
  } read_t;

  read_t reads[$];

  task automatic read_bank(bit bank, int g);
    int band_lo;
    int band_hi;
    int lo = cfg_transposed ? cfg_src_x : cfg_src_y;
    int hi = lo + (cfg_transposed ? cfg_src_w : cfg_src_h) - 1;
    band_lo = (g * 16 > lo) ? g * 16 : lo;
    band_hi = (g * 16 + 15 < hi) ? g * 16 + 15 : hi;
    for (int c = band_lo; c <= band_hi; c++) begin
      for (int u = 0; u < out_w(); u += 2) begin
        read_t rd;
        rd.key0 = location(c % 16, u);
        rd.key1 = location(c % 16, u + 1);
        rd.sub0 = rd.key0 / 65536;
        rd.sub1 = rd.key1 / 65536;
        rd.bank = bank;
        rd.stamp = cycle;
        trd_rd_bank = bank;
        trd_rd_en = '0;
        trd_rd_en[rd.sub0] = 1'b1;
        trd_rd_en[rd.sub1] = 1'b1;
        trd_rd_addr = '0;
        trd_rd_addr[rd.sub0*SB_AW+:SB_AW] = rd.key0 % 65536;
        trd_rd_addr[rd.sub1*SB_AW+:SB_AW] = rd.key1 % 65536;
        reads.push_back(rd);
        @(negedge clk);
      end
    end
    trd_rd_en = '0;
    repeat (3) @(negedge clk);
  endtask

  // MONITORS
  always @(negedge clk) begin
    if (rst_n) begin
      // read data, AJG_TBUF_RD_LAT after the enable
      while (reads.size() != 0 && reads[0].stamp + AJG_TBUF_RD_LAT == cycle) begin
        automatic read_t rd = reads.pop_front();
        automatic int unsigned got0 = tbuf_rd_data[rd.sub0*32+:32];
        automatic int unsigned got1 = tbuf_rd_data[rd.sub1*32+:32];
        if (!expect_word[rd.bank].exists(rd.key0) || !expect_word[rd.bank].exists(rd.key1)) begin
          $error("read of a location outside the band");
          errors++;
        end else if (got0 != expect_word[rd.bank][rd.key0] ||
                     got1 != expect_word[rd.bank][rd.key1]) begin
          if (errors < 10) begin
            $error("bank %0d read %08x %08x, expected %08x %08x (sub-banks %0d %0d)", rd.bank,
                   got0, got1, expect_word[rd.bank][rd.key0], expect_word[rd.bank][rd.key1],
                   rd.sub0, rd.sub1);
          end
          errors++;
        end
      end

      // scatter writes, each band word once with its own pixel
      for (int s = 0; s < AJG_SUBBANKS; s++) begin
        if (tbw_wr_en[s]) begin
          automatic int key = s * 65536 + tbw_wr_addr[s*SB_AW+:SB_AW];
          automatic int unsigned word = tbw_wr_data[s*32+:32];
          if (!expect_word[tbw_wr_bank].exists(key)) begin
            $error("write to sub-bank %0d address %0d outside the band", s, key % 65536);
            errors++;
          end else if (written[tbw_wr_bank].exists(key)) begin
            $error("sub-bank %0d address %0d written twice", s, key % 65536);
            errors++;
          end else if (word != expect_word[tbw_wr_bank][key]) begin
            if (errors < 10) begin
              $error("sub-bank %0d address %0d written %08x, expected %08x", s, key % 65536, word,
                     expect_word[tbw_wr_bank][key]);
            end
            errors++;
          end
          written[tbw_wr_bank][key] = 1'b1;
        end
      end

      // lanes per sub-bank in one scatter cycle
      for (int s = 0; s < AJG_SUBBANKS; s++) begin
        automatic int lanes = 0;
        for (int j = 0; j < AJG_SUBBANKS; j++) lanes += u_tbw.tbw_select_s3[j][s];
        if (lanes > 1) begin
          $error("scatter cycle puts %0d lanes on sub-bank %0d", lanes, s);
          errors++;
        end
      end

      if (tbw_beat_done) beats_done[tbw_beat_bank]++;

      if (tbuf_band_done) begin
        automatic int b = -1;
        for (int i = 0; i < 2; i++) begin
          if (band_index[i] >= 0 && band_index[i][AJG_BAND_W-1:0] == tbuf_band_done_band) b = i;
        end
        if (b < 0) begin
          $error("band_done for unknown band %0d", tbuf_band_done_band);
          errors++;
        end else begin
          done_seen[b]++;
          if (!last_taken[b] || beats_done[b] != beats_sent[b] || flight_has(b)) begin
            $error("band %0d done early", tbuf_band_done_band);
            errors++;
          end
          if (written[b].size() != expect_word[b].size()) begin
            $error("band %0d done with %0d of %0d words written", tbuf_band_done_band,
                   written[b].size(), expect_word[b].size());
            errors++;
          end
        end
      end
    end
  end

  function automatic bit flight_has(int bank);
    foreach (flight[i]) if (flight[i].bank == bank) return 1'b1;
    foreach (req_list[i]) if (req_list[i].bank == bank) return 1'b1;
    return 1'b0;
  endfunction

  task automatic check(bit condition, string what);
    if (!condition) begin
      $error("%s", what);
      errors++;
    end
  endtask

  task automatic wait_full(bit bank);
    int waited = 0;
    while (!tbuf_bank_full[bank] && waited < 200) begin
      @(negedge clk);
      waited++;
    end
    check(tbuf_bank_full[bank], $sformatf("bank %0d never became FULL", bank));
    // let the monitor see the band_done of this cycle
    @(negedge clk);
  endtask

  task automatic take_bank(bit bank);
    trd_bank_take = 1'b1;
    trd_bank = bank;
    @(negedge clk);
    trd_bank_take = 1'b0;
    check(!tbuf_bank_full[bank] && !tbuf_bank_free[bank], "taken bank is not READ");
  endtask

  task automatic release_bank(bit bank);
    trd_bank_release = 1'b1;
    trd_bank = bank;
    @(negedge clk);
    trd_bank_release = 1'b0;
    band_index[bank] = -1;
    check(tbuf_bank_free[bank], "released bank is not FREE");
  endtask

  // SCENARIOS
  task automatic random_config(int combo);
    cfg_layout = combo[0];
    cfg_transposed = combo[1];
    if (combo[2]) cfg_fmt = AJG_FMT_RGB565;
    else cfg_fmt = ($urandom_range(0, 3) == 0) ? AJG_FMT_ARGB2101010 : AJG_FMT_ARGB8888;
    if (cfg_transposed) cfg_rot = $urandom_range(0, 1) ? AJG_ROT_90 : AJG_ROT_270;
    else cfg_rot = $urandom_range(0, 1) ? AJG_ROT_0 : AJG_ROT_180;
    cfg_mirror = $urandom_range(0, 1);
    cfg_src_x  = $urandom_range(0, 200);
    cfg_src_y  = $urandom_range(0, 200);
    if (cfg_transposed) begin
      cfg_src_h = 2 * $urandom_range(1, MAX_LINE / 2);
      cfg_src_w = $urandom_range(1, 40);
    end else begin
      cfg_src_w = 2 * $urandom_range(1, MAX_LINE / 2);
      cfg_src_h = $urandom_range(1, 40);
    end
    repeat (3) @(negedge clk);
  endtask

  // Two neighbouring bands fill both banks at once, then each is read back.
  task automatic fill_and_check(int first_band);
    request_t list0[$];
    request_t list1[$];
    int lo = cfg_transposed ? cfg_src_x : cfg_src_y;
    int hi = lo + (cfg_transposed ? cfg_src_w : cfg_src_h) - 1;
    int g = $urandom_range(lo / 16, hi / 16);
    int bands = (g + 1 <= hi / 16) ? 2 : 1;
    bit first_bank = $urandom_range(0, 1);

    group_of[first_bank]  = g;
    group_of[!first_bank] = g + 1;
    plan_expect(first_bank, g);
    plan_requests(first_bank, g, list0);
    if (bands == 2) begin
      plan_expect(!first_bank, g + 1);
      plan_requests(!first_bank, g + 1, list1);
    end

    req_list.delete();
    while (list0.size() != 0 || list1.size() != 0) begin
      if (list1.size() == 0 || (list0.size() != 0 && $urandom_range(0, 1))) begin
        req_list.push_back(list0.pop_front());
      end else begin
        req_list.push_back(list1.pop_front());
      end
    end

    start_band(first_bank, first_band);
    if (bands == 2) start_band(!first_bank, first_band + 1);
    fork
      issue_requests(-1);
      return_beats(-1);
    join

    for (int i = 0; i < bands; i++) begin
      bit bank = (i == 0) ? first_bank : !first_bank;
      wait_full(bank);
      check(done_seen[bank] == 1, $sformatf("bank %0d: %0d band_done pulses", bank, done_seen[bank]
            ));
      check(beats_done[bank] == beats_sent[bank], "beat_done count differs from beats sent");
      take_bank(bank);
      read_bank(bank, group_of[bank]);
      release_bank(bank);
    end
  endtask

  task automatic abort_scenario();
    request_t list[$];
    int guard;

    cfg_layout = AJG_LAYOUT_LINEAR;
    cfg_transposed = 1'b1;
    cfg_fmt = AJG_FMT_ARGB8888;
    cfg_rot = AJG_ROT_90;
    cfg_mirror = 1'b0;
    cfg_src_x = 16;
    cfg_src_y = 0;
    cfg_src_w = 32;
    cfg_src_h = 32;
    repeat (3) @(negedge clk);

    // bank 0 full and taken, bank 1 half filled
    group_of[0] = 1;
    group_of[1] = 2;
    plan_expect(0, 1);
    plan_expect(1, 2);
    plan_requests(0, 1, list);
    req_list = list;
    start_band(0, 100);
    fork
      issue_requests(-1);
      return_beats(-1);
    join
    wait_full(0);
    take_bank(0);

    plan_requests(1, 2, list);
    req_list = list;
    start_band(1, 101);
    issue_requests(-1);
    return_beats(20);
    repeat (8) @(negedge clk);

    // abort alone keeps the bank on display and the fully issued band
    mon_abort = 1'b1;
    @(negedge clk);
    check(!tbuf_bank_free[0], "READ bank freed by abort without flush");
    check(!tbuf_bank_free[1], "filling bank freed with beats outstanding");

    mon_flush = 1'b1;
    @(negedge clk);
    check(tbuf_bank_free[0], "READ bank not freed by flush");
    check(!tbuf_bank_free[1], "filling bank freed with beats outstanding");
    @(negedge clk);
    mon_abort = 1'b0;
    mon_flush = 1'b0;
    repeat (4) @(negedge clk);
    check(!tbuf_bank_free[1], "draining bank freed with beats outstanding");
    return_beats(-1);
    guard = 0;
    while (!tbuf_bank_free[1] && guard < 20) begin
      @(negedge clk);
      guard++;
    end
    check(tbuf_bank_free[1], "draining bank not freed at count zero");
    check(done_seen[1] == 0, "draining bank pulsed band_done");

    // FULL bank freed by abort
    plan_expect(0, 1);
    plan_requests(0, 1, list);
    req_list = list;
    start_band(0, 102);
    fork
      issue_requests(-1);
      return_beats(-1);
    join
    wait_full(0);
    mon_abort = 1'b1;
    @(negedge clk);
    check(!tbuf_bank_free[0], "FULL bank freed by abort without flush");
    mon_flush = 1'b1;
    @(negedge clk);
    mon_abort = 1'b0;
    mon_flush = 1'b0;
    check(tbuf_bank_free[0], "FULL bank not freed by flush");

    // empty FILL bank freed by abort, and a band started during abort
    start_band(1, 103);
    check(!tbuf_bank_free[1], "started bank is not FILL");
    mon_abort = 1'b1;
    repeat (2) @(negedge clk);
    check(tbuf_bank_free[1], "empty FILL bank not freed by abort");
    walk_band_start = 1'b1;
    walk_band_bank  = 1'b0;
    walk_band_band  = 8'd104;
    @(negedge clk);
    walk_band_start = 1'b0;
    repeat (2) @(negedge clk);
    mon_abort = 1'b0;
    check(tbuf_bank_free[0], "band started during abort not freed");
    check(done_seen[0] == 1 && done_seen[1] == 0, "band_done during abort");
  endtask

  task automatic reset_scenario();
    request_t list[$];
    random_config(2);
    cfg_src_w = 16;
    cfg_src_h = 128;
    cfg_src_x = 32;
    @(negedge clk);
    group_of[0] = 2;
    plan_expect(0, 2);
    plan_requests(0, 2, list);
    req_list = list;
    start_band(0, 7);
    fork
      issue_requests(-1);
      return_beats(-1);
    join_none
    repeat (40) @(negedge clk);
    rst_n = 1'b0;
    disable fork;
    idle_inputs();
    @(negedge clk);
    check(!tbw_beat_ready, "tbw_beat_ready high in reset");
    check(tbuf_bank_free == 2'b11 && tbuf_bank_full == 2'b00, "banks not FREE in reset");
    check(tbw_wr_en == '0 && !tbw_beat_done && !tbuf_band_done, "activity in reset");
    rst_n = 1'b1;
    #0;
    check(!tbw_beat_ready, "tbw_beat_ready high in the first cycle after reset");
    @(negedge clk);
    check(tbw_beat_ready, "tbw_beat_ready low after reset");
    flight.delete();
    flight_next.delete();
    req_list.delete();
    reads.delete();
    @(negedge clk);
  endtask

  // MAIN
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    seed_mix = seed * 32'h01000193;
    process::self().srandom(seed);
    idle_inputs();
    cfg_fmt = AJG_FMT_ARGB8888;
    cfg_layout = AJG_LAYOUT_LINEAR;
    cfg_rot = AJG_ROT_0;
    cfg_mirror = 1'b0;
    cfg_transposed = 1'b0;
    cfg_src_x = 0;
    cfg_src_y = 0;
    cfg_src_w = 8;
    cfg_src_h = 1;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    for (int i = 0; i < ITERATIONS; i++) begin
      random_config(i % 8);
      fill_and_check(2 * i);
      $display("iteration %0d: fmt %0d layout %0d rot %0d mirror %0d crop %0d,%0d %0dx%0d done", i,
               cfg_fmt, cfg_layout, cfg_rot, cfg_mirror, cfg_src_x, cfg_src_y, cfg_src_w,
               cfg_src_h);
    end

    abort_scenario();
    $display("abort and drain done");
    reset_scenario();
    random_config(7);
    fill_and_check(200);
    $display("reset under traffic done");

    if (errors == 0) $display("PASS tb_tbuf seed %0d", seed);
    else $error("FAIL tb_tbuf seed %0d: %0d errors", seed, errors);
    $finish;
  end

  initial begin
    #(2 * TIMEOUT * 100);
    $error("timeout");
    $finish;
  end

endmodule
