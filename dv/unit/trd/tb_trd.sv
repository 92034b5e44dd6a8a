// Unit testbench for the reader on the real transpose buffer banks

module tb;

  `include "ajg_defs.vh"

  parameter MAX_LINE = 128;
  parameter ITERATIONS = 40;

  `include "ajg_bank.vh"

  localparam SB_AW = $clog2(2 * MAX_LINE);
  localparam TIMEOUT = 4000000;
  localparam LEAD = AJG_L;  // band done to the DE of its first pair
  localparam REPORT_LIMIT = 10;

  // DUT SIGNALS
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic [2:0] cfg_fmt = AJG_FMT_NV12;
  logic cfg_layout = 1'b0;
  logic [1:0] cfg_rot = 2'd0;
  logic cfg_mirror = 1'b0;
  logic cfg_transposed = 1'b0;
  logic [AJG_COORD_W-1:0] cfg_src_x = '0;
  logic [AJG_COORD_W-1:0] cfg_src_y = '0;
  logic [AJG_COORD_W-1:0] cfg_src_w = 13'd2;
  logic [AJG_COORD_W-1:0] cfg_src_h = 13'd2;
  logic [AJG_COORD_W-1:0] cfg_out_w = 13'd2;
  logic [AJG_COORD_W-1:0] cfg_out_h = 13'd2;
  logic [3:0] cfg_band_skip = '0;
  logic [AJG_BAND_W-1:0] cfg_band_last = '0;
  logic cfg_layer_en = 1'b1;
  logic tgen_frame_start = 1'b0;
  logic tgen_de_win = 1'b0;
  logic mon_flush = 1'b0;
  logic mon_abort = 1'b0;

  logic walk_band_start = 1'b0;
  logic walk_band_bank = 1'b0;
  logic [AJG_BAND_W-1:0] walk_band_band = '0;
  logic walk_req_valid = 1'b0;
  logic axr_req_ready = 1'b0;
  logic walk_req_bank = 1'b0;
  logic [AJG_LEN_W-1:0] walk_req_len = '0;
  logic walk_req_last = 1'b0;
  logic tbw_wr_bank = 1'b0;
  logic [AJG_SUBBANKS-1:0] tbw_wr_en = '0;
  logic [AJG_SUBBANKS*SB_AW-1:0] tbw_wr_addr = '0;
  logic [AJG_SUBBANKS*AJG_WORD_W-1:0] tbw_wr_data = '0;
  logic tbw_beat_done = 1'b0;
  logic tbw_beat_bank = 1'b0;

  wire trd_rd_bank;
  wire [AJG_SUBBANKS-1:0] trd_rd_en;
  wire [AJG_SUBBANKS*SB_AW-1:0] trd_rd_addr;
  wire [AJG_SUBBANKS*AJG_WORD_W-1:0] tbuf_rd_data;
  wire trd_bank_take;
  wire trd_bank_release;
  wire trd_bank;
  wire [1:0] tbuf_bank_free;
  wire [1:0] tbuf_bank_full;
  wire tbuf_band_done;
  wire [AJG_BAND_W-1:0] tbuf_band_done_band;
  // The overlay side of the banks stays idle, so every bank is the base
  // reader's alone.
  wire [AJG_SUBBANKS*AJG_WORD_W-1:0] tbuf_ovl_rd_data;
  wire [1:0] tbuf_ovl_bank_full;
  wire trd_pix_valid;
  wire trd_pix_empty;
  wire [AJG_WORD_W-1:0] trd_pix_word0;
  wire [AJG_WORD_W-1:0] trd_pix_word1;
  wire [4*AJG_WORD_W-1:0] trd_pix_chroma0;
  wire [4*AJG_WORD_W-1:0] trd_pix_chroma1;

  always #1 clk = !clk;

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
      .walk_req_hdr       (1'b0),
      .walk_req_comp      (1'b0),
      .mon_abort          (mon_abort),
      .mon_abort_band     ('0),
      .mon_flush          (mon_flush),
      .cfg_ovl_en         (1'b0),
      .tbw_wr_bank        (tbw_wr_bank),
      .tbw_wr_layer       (AJG_LAYER_BASE),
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
      .trd_ovl_rd_bank    (1'b0),
      .trd_ovl_rd_en      ({AJG_SUBBANKS{1'b0}}),
      .trd_ovl_rd_addr    ({(AJG_SUBBANKS * SB_AW) {1'b0}}),
      .tbuf_ovl_rd_data   (tbuf_ovl_rd_data),
      .trd_ovl_bank_take  (1'b0),
      .trd_ovl_bank_release(1'b0),
      .trd_ovl_bank       (1'b0),
      .tbuf_bank_free     (tbuf_bank_free),
      .tbuf_bank_full     (tbuf_bank_full),
      .tbuf_ovl_bank_full (tbuf_ovl_bank_full),
      .tbuf_band_done     (tbuf_band_done),
      .tbuf_band_done_band(tbuf_band_done_band)
  );

  ajg_trd #(
      .MAX_LINE(MAX_LINE)
  ) u_trd (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_fmt         (cfg_fmt),
      .cfg_layout      (cfg_layout),
      .cfg_rot         (cfg_rot),
      .cfg_mirror      (cfg_mirror),
      .cfg_transposed  (cfg_transposed),
      .cfg_src_x       (cfg_src_x),
      .cfg_src_y       (cfg_src_y),
      .cfg_src_w       (cfg_src_w),
      .cfg_src_h       (cfg_src_h),
      .cfg_out_w       (cfg_out_w),
      .cfg_out_h       (cfg_out_h),
      .cfg_band_skip   (cfg_band_skip),
      .cfg_band_last   (cfg_band_last),
      .cfg_layer_en    (cfg_layer_en),
      .tgen_frame_start(tgen_frame_start),
      .tgen_de_win     (tgen_de_win),
      .mon_flush       (mon_flush),
      .tbuf_bank_full  (tbuf_bank_full),
      .trd_bank_take   (trd_bank_take),
      .trd_bank_release(trd_bank_release),
      .trd_bank        (trd_bank),
      .trd_rd_bank     (trd_rd_bank),
      .trd_rd_en       (trd_rd_en),
      .trd_rd_addr     (trd_rd_addr),
      .tbuf_rd_data    (tbuf_rd_data),
      .trd_pix_valid   (trd_pix_valid),
      .trd_pix_empty   (trd_pix_empty),
      .trd_pix_word0   (trd_pix_word0),
      .trd_pix_word1   (trd_pix_word1),
      .trd_pix_chroma0 (trd_pix_chroma0),
      .trd_pix_chroma1 (trd_pix_chroma1)
  );

  // TEST STATE
  typedef struct {
    int index;  // word index within the bank
    int line;  // region line, for the skew
    int pos;
    int skew;
    logic [31:0] data;
  } word_t;

  typedef struct {
    int u;
    int v;
  } pair_t;

  int errors = 0;
  int cycle = 0;
  int salt;
  int pairs_checked = 0;
  int frames_run = 0;
  int flushes = 0;
  int races = 0;
  int race_empty_pops = 0;
  int held_restarts = 0;
  int cleared_pops = 0;
  int longest_wait = 0;
  int off_frames = 0;
  int off_des = 0;  // window DEs sent with the layer off
  int off_full_banks = 0;  // cycles with a full bank while the layer is off

  // frame geometry
  bit ascending;
  bit down;
  int out_w;
  int out_h;
  int first_coord;
  int band_last;
  int done_cycle[int];
  bit flushed;
  bit fill_stop;
  bit race;  // band 0 is displayed a few cycles after its take
  int race_delay;
  int race_empty;  // empty pops of this frame, whose pairs stay queued
  bit take_seen;
  logic empty_only = 1'b0;  // every pop must find the FIFO empty
  logic layer_off = 1'b0;  // no take, read or pop may happen

  pair_t expect_q[$];

  always @(posedge clk) cycle <= cycle + 1;

  // SOURCE IMAGE
  function automatic logic [31:0] hash(int x, int y, int plane);
    logic [31:0] h;
    h = (x * 32'h9E3779B1) ^ (y * 32'h85EBCA77) ^ salt ^ (plane * 32'h5BD1E995);
    h = h ^ (h >> 15);
    h = h * 32'h2C1B3C6D;
    return h ^ (h >> 13);
  endfunction

  function automatic bit planar();
    return cfg_fmt == AJG_FMT_NV12 || cfg_fmt == AJG_FMT_P010;
  endfunction

  function automatic logic [15:0] luma(int x, int y);
    logic [31:0] h = hash(x, y, 0);
    return (cfg_fmt == AJG_FMT_NV12) ? {8'd0, h[7:0]} : h[15:0];
  endfunction

  function automatic logic [31:0] chroma(int i, int j);
    logic [31:0] h = hash(i, j, 1);
    return (cfg_fmt == AJG_FMT_NV12) ? {16'd0, h[15:0]} : h;
  endfunction

  function automatic logic [31:0] rgb(int x, int y);
    return hash(x, y, 2);
  endfunction

  // ORIENTATION, from the interface specification
  function automatic void source(input int u, input int v, output int x, output int y);
    int w = cfg_src_w;
    int h = cfg_src_h;
    case ({
      cfg_rot, cfg_mirror
    })
      3'b000: begin
        x = u;
        y = v;
      end
      3'b001: begin
        x = w - 1 - u;
        y = v;
      end
      3'b010: begin
        x = v;
        y = h - 1 - u;
      end
      3'b011: begin
        x = w - 1 - v;
        y = h - 1 - u;
      end
      3'b100: begin
        x = w - 1 - u;
        y = h - 1 - v;
      end
      3'b101: begin
        x = u;
        y = h - 1 - v;
      end
      3'b110: begin
        x = w - 1 - v;
        y = u;
      end
      default: begin
        x = v;
        y = u;
      end
    endcase
    x += cfg_src_x;
    y += cfg_src_y;
  endfunction

  function automatic int clamp(int value, int low, int high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  // EXPECTED PIXEL, from the upsampling rule
  function automatic void expected(input int u, input int v, output logic [31:0] word,
                                   output logic [127:0] chroma_words);
    int x, y, i0, i1, jn, jf;
    int i_low = cfg_src_x / 2;
    int i_high = (cfg_src_x + cfg_src_w - 1) / 2;
    int j_low = cfg_src_y / 2;
    int j_high = (cfg_src_y + cfg_src_h - 1) / 2;
    source(u, v, x, y);
    if (!planar()) begin
      word = rgb(x, y);
      chroma_words = '0;
      return;
    end
    word = {16'd0, luma(x, y)};
    i0 = (x % 2 == 0) ? x / 2 : (x - 1) / 2;
    i1 = (x % 2 == 0) ? x / 2 : (x + 1) / 2;
    jn = (y % 2 == 0) ? y / 2 : (y - 1) / 2;
    jf = (y % 2 == 0) ? y / 2 - 1 : (y + 1) / 2;
    i0 = clamp(i0, i_low, i_high);
    i1 = clamp(i1, i_low, i_high);
    jn = clamp(jn, j_low, j_high);
    jf = clamp(jf, j_low, j_high);
    chroma_words = {chroma(i1, jf), chroma(i1, jn), chroma(i0, jf), chroma(i0, jn)};
  endfunction

  // BANK REGIONS, from the microarchitecture note
  function automatic int rgb_skew();
    if (cfg_layout == AJG_LAYOUT_LINEAR) return cfg_transposed ? 1 : 0;
    return cfg_transposed ? 2 : 4;
  endfunction

  function automatic int luma_skew();
    if (cfg_layout == AJG_LAYOUT_LINEAR) return cfg_transposed ? 1 : 0;
    return cfg_transposed ? 4 : 2;
  endfunction

  function automatic int chroma_skew();
    if (cfg_layout == AJG_LAYOUT_LINEAR) return cfg_transposed ? 1 : 0;
    return cfg_transposed ? 2 : 4;
  endfunction

  function automatic word_t region_word(int base, int stride, int line, int pos, int skew,
                                        logic [31:0] data);
    word_t w;
    w.index = base + line * stride + pos;
    w.line  = line;
    w.pos   = pos;
    w.skew  = skew;
    w.data  = data;
    return w;
  endfunction

  // Words of band b, as the scatter leaves them
  function automatic void band_words(input int b, ref word_t words[$]);
    int group = ascending ? first_coord / 16 + b : first_coord / 16 - b;
    int c_low = group * 16;
    int c_high = group * 16 + 15;
    words.delete();
    if (!planar()) begin
      for (int v = 0; v < out_h; v++) begin
        int c = ascending ? first_coord + v : first_coord - v;
        if (c / 16 != group) continue;
        for (int u = 0; u < out_w; u++) begin
          int x, y;
          source(u, v, x, y);
          words.push_back(region_word(0, MAX_LINE, c % 16, u, rgb_skew(), rgb(x, y)));
        end
      end
    end else if (cfg_transposed) begin
      int x_low = (c_low > cfg_src_x) ? c_low : cfg_src_x;
      int x_high = (c_high < cfg_src_x + cfg_src_w - 1) ? c_high : cfg_src_x + cfg_src_w - 1;
      int i_low = cfg_src_x / 2;
      int i_high = (cfg_src_x + cfg_src_w - 1) / 2;
      for (int m = x_low / 2; m <= x_high / 2; m++) begin
        for (int y = cfg_src_y; y < cfg_src_y + cfg_src_h; y++) begin
          words.push_back(region_word(
                          0,
                          MAX_LINE,
                          (2 * m % 16) / 2,
                          y - cfg_src_y,
                          luma_skew(),
                          {
                            luma(2 * m + 1, y), luma(2 * m, y)
                          }
                          ));
        end
      end
      for (int i = 8 * group; i <= 8 * group + 8; i++) begin
        if (i < i_low || i > i_high) continue;
        for (int j = cfg_src_y / 2; j <= (cfg_src_y + cfg_src_h - 1) / 2; j++) begin
          words.push_back(region_word(
                          AJG_CHROMA_BASE,
                          AJG_PAIR_STRIDE,
                          i - 8 * group + 1,
                          j - cfg_src_y / 2,
                          chroma_skew(),
                          chroma(
                              i, j)
                          ));
        end
      end
    end else begin
      int y_low = (c_low > cfg_src_y) ? c_low : cfg_src_y;
      int y_high = (c_high < cfg_src_y + cfg_src_h - 1) ? c_high : cfg_src_y + cfg_src_h - 1;
      int j_low = cfg_src_y / 2;
      int j_high = (cfg_src_y + cfg_src_h - 1) / 2;
      for (int y = y_low; y <= y_high; y++) begin
        for (int m = cfg_src_x / 2; m <= (cfg_src_x + cfg_src_w - 1) / 2; m++) begin
          words.push_back(region_word(
                          0,
                          AJG_PAIR_STRIDE,
                          y % 16,
                          m - cfg_src_x / 2,
                          luma_skew(),
                          {
                            luma(2 * m + 1, y), luma(2 * m, y)
                          }
                          ));
        end
      end
      for (int j = 8 * group - 1; j <= 8 * group + 8; j++) begin
        if (j < j_low || j > j_high) continue;
        for (int i = cfg_src_x / 2; i <= (cfg_src_x + cfg_src_w - 1) / 2; i++) begin
          words.push_back(region_word(
                          AJG_CHROMA_BASE,
                          AJG_PAIR_STRIDE,
                          j - 8 * group + 1,
                          i - cfg_src_x / 2,
                          chroma_skew(),
                          chroma(
                              i, j)
                          ));
        end
      end
    end
  endfunction

  // FILL
  // Each band is written into its bank through the write port, up to 8
  // words a cycle in distinct sub-banks, then completed as a one-beat band.
  task automatic fill_band(int b);
    word_t words[$];
    bit bank = b[0];
    band_words(b, words);
    while (!tbuf_bank_free[bank] && !fill_stop) @(posedge clk);
    if (fill_stop) return;
    walk_band_start <= 1'b1;
    walk_band_bank  <= bank;
    walk_band_band  <= b[AJG_BAND_W-1:0];
    walk_req_valid  <= 1'b1;
    axr_req_ready   <= 1'b1;
    walk_req_bank   <= bank;
    walk_req_len    <= '0;
    walk_req_last   <= 1'b1;
    @(posedge clk);
    walk_band_start <= 1'b0;
    walk_req_valid  <= 1'b0;
    axr_req_ready   <= 1'b0;
    walk_req_last   <= 1'b0;
    while (words.size() != 0) begin
      logic [AJG_SUBBANKS-1:0] used = '0;
      logic [AJG_SUBBANKS*SB_AW-1:0] addr = '0;
      logic [AJG_SUBBANKS*AJG_WORD_W-1:0] data = '0;
      while (words.size() != 0) begin
        word_t w = words[0];
        int sub = (w.pos + w.skew * w.line) % AJG_SUBBANKS;
        if (used[sub]) break;
        used[sub] = 1'b1;
        addr[sub*SB_AW+:SB_AW] = SB_AW'(w.index / AJG_SUBBANKS);
        data[sub*AJG_WORD_W+:AJG_WORD_W] = w.data;
        void'(words.pop_front());
      end
      tbw_wr_bank <= bank;
      tbw_wr_en   <= used;
      tbw_wr_addr <= addr;
      tbw_wr_data <= data;
      @(posedge clk);
    end
    tbw_wr_en     <= '0;
    tbw_beat_done <= 1'b1;
    tbw_beat_bank <= bank;
    @(posedge clk);
    tbw_beat_done <= 1'b0;
  endtask

  task automatic fill_frame();
    for (int b = 0; b <= band_last; b++) begin
      if (fill_stop) break;
      fill_band(b);
    end
  endtask

  always @(posedge clk) begin
    if (tbuf_band_done) done_cycle[tbuf_band_done_band] = cycle;
  end

  // DISPLAY
  // Every band is due LEAD cycles before the DE of its first pair, as the
  // deadline rule allows. Inside a line a pair is due every cycle.
  // A race frame starts its first line race_delay cycles after band 0 is
  // taken, before its pairs can all be in the FIFO, so some pops find it
  // empty and others take a pair pushed in the cycle before.
  task automatic display_frame(int blank_min, int blank_max, int flush_line, int flush_pair);
    int skip = cfg_band_skip;
    int band = -1;
    for (int v = 0; v < out_h; v++) begin
      int b = (v + skip) >> 4;
      if (b != band) begin
        int start = cycle;
        if (race && band < 0) begin
          while (!take_seen) @(posedge clk);
          repeat (race_delay) @(posedge clk);
        end else begin
          while (!done_cycle.exists(b)) @(posedge clk);
          while (cycle < done_cycle[b] + LEAD) @(posedge clk);
        end
        if (cycle - start > longest_wait) longest_wait = cycle - start;
        band = b;
      end
      for (int p = 0; p < out_w / 2; p++) begin
        pair_t e;
        if (v == flush_line && p == flush_pair) begin
          flush_probe();
          return;
        end
        e.u = 2 * p;
        e.v = v;
        expect_q.push_back(e);
        tgen_de_win <= 1'b1;
        @(posedge clk);
      end
      tgen_de_win <= 1'b0;
      repeat ($urandom_range(blank_min, blank_max)) @(posedge clk);
    end
  endtask

  // FLUSH
  // The flush comes in mid-band while the FIFO holds pairs read ahead. Every
  // pop from the flush cycle on must find the FIFO empty, because no band is
  // filled after it.
  task automatic flush_probe();
    flushed   = 1'b1;
    fill_stop = 1'b1;
    tgen_de_win <= 1'b0;
    mon_flush   <= 1'b1;
    @(posedge clk);
    mon_flush  <= 1'b0;
    empty_only <= 1'b1;
    flushes++;
    probe_pops($urandom_range(1, 8));
  endtask

  task automatic probe_pops(int count);
    for (int i = 0; i < count; i++) begin
      tgen_de_win <= 1'b1;
      @(posedge clk);
      tgen_de_win <= 1'b0;
      repeat ($urandom_range(0, 3)) @(posedge clk);
    end
  endtask

  always @(posedge clk) begin
    if (trd_bank_take) take_seen = 1'b1;
  end

  // LAYER OFF
  always @(posedge clk) begin
    if (rst_n && layer_off) begin
      if (trd_bank_take || (|trd_rd_en) || trd_pix_valid) begin
        errors++;
        if (errors <= REPORT_LIMIT)
          $display("[%0d] ERROR: layer off, take %b read %b pop %b", cycle, trd_bank_take,
                   |trd_rd_en, trd_pix_valid);
      end
      if (|tbuf_bank_full) off_full_banks++;
    end
  end

  // CHECK
  always @(posedge clk) begin
    if (rst_n && trd_pix_valid && empty_only) begin
      if (!trd_pix_empty) begin
        errors++;
        if (errors <= REPORT_LIMIT)
          $display("[%0d] ERROR: pop after a flush or restart found an entry", cycle);
      end
      cleared_pops++;
    end else if (rst_n && trd_pix_valid && race && trd_pix_empty) begin
      race_empty++;
      race_empty_pops++;
    end else if (rst_n && trd_pix_valid) begin
      if (expect_q.size() == 0) begin
        errors++;
        $display("[%0d] ERROR: pair with none expected", cycle);
      end else begin
        automatic pair_t e = expect_q.pop_front();
        automatic logic [31:0] word0, word1;
        automatic logic [127:0] chroma0, chroma1;
        expected(e.u, e.v, word0, chroma0);
        expected(e.u + 1, e.v, word1, chroma1);
        if (trd_pix_empty) begin
          errors++;
          if (errors <= REPORT_LIMIT)
            $display("[%0d] ERROR: empty pop at u %0d v %0d", cycle, e.u, e.v);
        end else if (trd_pix_word0 !== word0 || trd_pix_word1 !== word1 ||
                     trd_pix_chroma0 !== chroma0 || trd_pix_chroma1 !== chroma1) begin
          errors++;
          if (errors <= REPORT_LIMIT) begin
            $display("[%0d] ERROR: u %0d v %0d", cycle, e.u, e.v);
            $display("  word   seen %h %h expected %h %h", trd_pix_word0, trd_pix_word1, word0,
                     word1);
            $display("  chroma0 seen %h expected %h", trd_pix_chroma0, chroma0);
            $display("  chroma1 seen %h expected %h", trd_pix_chroma1, chroma1);
          end
        end
        pairs_checked++;
      end
    end
  end

  // SETTINGS
  task automatic pick_settings(int iteration);
    int kind = iteration % 8;
    // The RGB formats stand for the overlay reader too, whose words are
    // read in the same way.
    case ($urandom_range(0, 9))
      0: cfg_fmt = AJG_FMT_ARGB8888;
      1: cfg_fmt = AJG_FMT_RGB565;
      2: cfg_fmt = AJG_FMT_ARGB2101010;
      3, 4, 5: cfg_fmt = AJG_FMT_NV12;
      default: cfg_fmt = AJG_FMT_P010;
    endcase
    cfg_layout = kind[0];
    cfg_transposed = kind[1];
    cfg_rot = cfg_transposed ? ($urandom_range(0, 1) ? AJG_ROT_90 : AJG_ROT_270) :
        ($urandom_range(0, 1) ? AJG_ROT_0 : AJG_ROT_180);
    cfg_mirror = kind[2];
    cfg_src_x = $urandom_range(0, 70);
    cfg_src_y = $urandom_range(0, 70);
    case ($urandom_range(
        0, 3
    ))
      0: out_w = 2 * $urandom_range(1, 4);
      1: out_w = MAX_LINE - 2 * $urandom_range(0, 3);
      default: out_w = 2 * $urandom_range(1, MAX_LINE / 2);
    endcase
    out_h = ($urandom_range(0, 3) == 0) ? $urandom_range(1, 4) : $urandom_range(5, 48);
    if (cfg_transposed) begin
      cfg_src_h = out_w;
      cfg_src_w = out_h;
    end else begin
      cfg_src_w = out_w;
      cfg_src_h = out_h;
    end
    cfg_out_w = out_w;
    cfg_out_h = out_h;
    ascending = (cfg_rot == AJG_ROT_0) || (cfg_rot == AJG_ROT_90 && !cfg_mirror) ||
        (cfg_rot == AJG_ROT_270 && cfg_mirror);
    down = (cfg_rot == AJG_ROT_0 && cfg_mirror) || (cfg_rot == AJG_ROT_90) ||
        (cfg_rot == AJG_ROT_180 && !cfg_mirror);
    if (cfg_transposed) first_coord = ascending ? cfg_src_x : cfg_src_x + cfg_src_w - 1;
    else first_coord = ascending ? cfg_src_y : cfg_src_y + cfg_src_h - 1;
    cfg_band_skip = ascending ? first_coord % 16 : 15 - first_coord % 16;
    band_last = (out_h - 1 + cfg_band_skip) >> 4;
    cfg_band_last = band_last[AJG_BAND_W-1:0];
  endtask

  // LAYER OFF FRAME
  // The bands of the frame fill both banks and every window DE is sent, but
  // the reader takes nothing, reads nothing and pops nothing. The flush that
  // starts the next frame frees the banks, as the monitor's does.
  task automatic off_frame();
    int bands = (band_last < 1) ? band_last + 1 : 2;
    layer_off <= 1'b1;
    for (int b = 0; b < bands; b++) fill_band(b);
    for (int v = 0; v < out_h; v++) begin
      for (int p = 0; p < out_w / 2; p++) begin
        tgen_de_win <= 1'b1;
        off_des++;
        @(posedge clk);
      end
      tgen_de_win <= 1'b0;
      repeat ($urandom_range(2, 6)) @(posedge clk);
    end
    repeat (AJG_TRD_LAT + 4) @(posedge clk);
    layer_off <= 1'b0;
    if (tbuf_bank_full != ((bands == 2) ? 2'b11 : 2'b01)) begin
      errors++;
      $display("[%0d] ERROR: banks %b full after a frame with the layer off", cycle,
               tbuf_bank_full);
    end
    mon_flush <= 1'b1;
    @(posedge clk);
    mon_flush <= 1'b0;
    off_frames++;
  endtask

  // FRAME
  // The settings change after the reader's frame restart, as they do at the
  // latch line. The restart comes AJG_L + AJG_TRD_LAT cycles after the frame
  // start and drops the pairs that a race frame left in the FIFO, so the
  // pops that follow it must find the FIFO empty.
  task automatic run_frame(int iteration, bit new_settings, bit off);
    int flush_line = -1;
    int flush_pair = 0;
    int blank_min = 2;
    int blank_max = 40;
    tgen_frame_start <= 1'b1;
    @(posedge clk);
    tgen_frame_start <= 1'b0;
    repeat (AJG_L + AJG_TRD_LAT + 4) @(posedge clk);
    empty_only <= 1'b1;
    probe_pops($urandom_range(1, 6));
    repeat (AJG_TRD_LAT + 2) @(posedge clk);
    empty_only <= 1'b0;
    if (new_settings) begin
      pick_settings(iteration);
      $display(
          "[%0d] frame %0d: fmt %0d layout %0d rot %0d mirror %0d src %0d,%0d %0dx%0d out %0dx%0d",
          cycle, iteration, cfg_fmt, cfg_layout, cfg_rot * 90, cfg_mirror, cfg_src_x, cfg_src_y,
          cfg_src_w, cfg_src_h, out_w, out_h);
      repeat (4) @(posedge clk);
    end
    cfg_layer_en = !off;
    salt = $urandom();
    if ($urandom_range(0, 7) == 0) begin
      flush_line = $urandom_range(0, out_h - 1);
      flush_pair = $urandom_range(0, out_w / 2 - 1);
    end
    if ($urandom_range(0, 2) == 0) blank_max = 4;
    race = !off && ($urandom_range(0, 4) == 0);
    race_delay = $urandom_range(0, 8);
    race_empty = 0;
    take_seen = 1'b0;
    done_cycle.delete();
    expect_q.delete();
    flushed   = 1'b0;
    fill_stop = 1'b0;
    if (race) races++;
    if (off) begin
      off_frame();
    end else begin
      fork
        fill_frame();
        display_frame(blank_min, blank_max, flush_line, flush_pair);
      join
    end
    repeat (AJG_TRD_LAT + 4) @(posedge clk);
    if (!flushed && expect_q.size() != race_empty) begin
      errors++;
      $display("[%0d] ERROR: %0d pairs never left", cycle, expect_q.size() - race_empty);
    end
    if (!flushed && race_empty != 0) held_restarts++;
    repeat (40) @(posedge clk);
    if (tbuf_bank_free != 2'b11) begin
      errors++;
      $display("[%0d] ERROR: banks not free after frame %0d", cycle, iteration);
    end
    empty_only <= 1'b0;
    frames_run++;
  endtask

  initial begin
    int frames;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);
    for (int iteration = 0; iteration < ITERATIONS; iteration++) begin
      frames = $urandom_range(1, 2);
      for (int f = 0; f < frames; f++)
        run_frame(iteration, f == 0, iteration == 1 || $urandom_range(0, 7) == 0);
      if (errors > REPORT_LIMIT) break;
    end
    $display("pairs checked %0d, frames %0d, flushes %0d", pairs_checked, frames_run, flushes);
    $display("race frames %0d with %0d empty pops, restarts over held pairs %0d", races,
             race_empty_pops, held_restarts);
    $display("pops checked empty after a flush or restart %0d", cleared_pops);
    $display("frames with the layer off %0d, with %0d DEs and %0d cycles of a full bank",
             off_frames, off_des, off_full_banks);
    if (off_frames == 0 || off_full_banks == 0) begin
      errors++;
      $display("ERROR: no frame with the layer off met a full bank");
    end
    if (errors == 0) $display("PASS trd");
    else $display("FAIL trd: %0d errors", errors);
    $finish;
  end

  initial begin
    #(TIMEOUT);
    $display("FAIL trd: timeout");
    $finish;
  end

  // ERROR LIMIT
  // A frame that stalls after its errors would run on to the timeout, so the
  // run ends soon after the report limit is passed.
  initial begin
    wait (errors > REPORT_LIMIT);
    repeat (100) @(posedge clk);
    $display("FAIL trd: %0d errors", errors);
    $finish;
  end

endmodule
