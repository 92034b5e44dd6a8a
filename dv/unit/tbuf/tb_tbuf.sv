// Unit testbench for the beat scatter and the transpose buffer
`timescale 1ns / 1ps

module tb;

  `include "ajg_defs.vh"

  parameter MAX_LINE = 512;
  parameter ITERATIONS = 64;

  localparam SB_AW = $clog2(2 * MAX_LINE);
  localparam SB_WORDS = 2 * MAX_LINE;
  localparam TIMEOUT = 200000;
  localparam KEY_SUB = 65536;  // location key: sub-bank * KEY_SUB + address

  // Pair stride of the two-plane regions, MAX_LINE / 2 + 1 rounded up to 8
  localparam PS = ((MAX_LINE / 2 + 1 + 7) / 8) * 8;
  localparam CHROMA_BASE = 16 * PS;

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
  logic cfg_ovl_en;
  logic [2:0] cfg_ovl_fmt;
  logic cfg_ovl_layout;
  logic [AJG_COORD_W-1:0] cfg_ovl_crop_x;
  logic [AJG_COORD_W-1:0] cfg_ovl_crop_y;
  logic [AJG_COORD_W-1:0] cfg_ovl_crop_w;
  logic [AJG_COORD_W-1:0] cfg_ovl_crop_h;
  logic [AJG_OVL_SHIFT_W-1:0] cfg_ovl_dx;
  logic [AJG_OVL_SHIFT_W-1:0] cfg_ovl_dy;

  logic dec_beat_valid;
  wire tbw_beat_ready;
  logic [AJG_BEAT_W-1:0] dec_beat_data;
  logic [1:0] dec_beat_resp;
  logic [AJG_LEN_W-1:0] dec_beat_index;
  logic dec_beat_bank;
  logic dec_beat_plane;
  logic [AJG_COORD_W-1:0] dec_beat_x;
  logic [AJG_COORD_W-1:0] dec_beat_y;
  logic [AJG_GROUP_W-1:0] dec_beat_group;
  logic dec_beat_layer;
  logic [2*AJG_BANK_SHIFT_W-1:0] walk_bank_dx;
  logic [2*AJG_BANK_SHIFT_W-1:0] walk_bank_dy;

  wire tbw_wr_bank;
  wire tbw_wr_layer;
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
  logic walk_req_hdr;
  logic walk_req_comp;
  logic mon_abort;
  logic [AJG_BAND_W-1:0] mon_abort_band;
  logic mon_flush;
  logic trd_rd_bank;
  logic [AJG_SUBBANKS-1:0] trd_rd_en;
  logic [AJG_SUBBANKS*SB_AW-1:0] trd_rd_addr;
  wire [AJG_SUBBANKS*AJG_WORD_W-1:0] tbuf_rd_data;
  logic trd_bank_take;
  logic trd_bank_release;
  logic trd_bank;
  logic trd_ovl_rd_bank;
  logic [AJG_SUBBANKS-1:0] trd_ovl_rd_en;
  logic [AJG_SUBBANKS*SB_AW-1:0] trd_ovl_rd_addr;
  wire [AJG_SUBBANKS*AJG_WORD_W-1:0] tbuf_ovl_rd_data;
  logic trd_ovl_bank_take;
  logic trd_ovl_bank_release;
  logic trd_ovl_bank;
  wire [1:0] tbuf_bank_free;
  wire [1:0] tbuf_bank_full;
  wire [1:0] tbuf_ovl_bank_full;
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
      .cfg_ovl_en    (cfg_ovl_en),
      .cfg_ovl_fmt   (cfg_ovl_fmt),
      .cfg_ovl_layout(cfg_ovl_layout),
      .cfg_ovl_crop_x(cfg_ovl_crop_x),
      .cfg_ovl_crop_y(cfg_ovl_crop_y),
      .cfg_ovl_crop_w(cfg_ovl_crop_w),
      .cfg_ovl_crop_h(cfg_ovl_crop_h),
      .cfg_ovl_dx    (cfg_ovl_dx),
      .cfg_ovl_dy    (cfg_ovl_dy),
      .dec_beat_valid(dec_beat_valid),
      .tbw_beat_ready(tbw_beat_ready),
      .dec_beat_data (dec_beat_data),
      .dec_beat_resp (dec_beat_resp),
      .dec_beat_index(dec_beat_index),
      .dec_beat_bank (dec_beat_bank),
      .dec_beat_plane(dec_beat_plane),
      .dec_beat_x    (dec_beat_x),
      .dec_beat_y    (dec_beat_y),
      .dec_beat_group(dec_beat_group),
      .dec_beat_layer(dec_beat_layer),
      .walk_bank_dx  (walk_bank_dx),
      .walk_bank_dy  (walk_bank_dy),
      .tbw_wr_bank   (tbw_wr_bank),
      .tbw_wr_layer  (tbw_wr_layer),
      .tbw_wr_en     (tbw_wr_en),
      .tbw_wr_addr   (tbw_wr_addr),
      .tbw_wr_data   (tbw_wr_data),
      .tbw_beat_done (tbw_beat_done),
      .tbw_beat_bank (tbw_beat_bank)
  );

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
      .tbw_wr_addr         (tbw_wr_addr),
      .tbw_wr_data         (tbw_wr_data),
      .tbw_beat_done       (tbw_beat_done),
      .tbw_beat_bank       (tbw_beat_bank),
      .trd_rd_bank         (trd_rd_bank),
      .trd_rd_en           (trd_rd_en),
      .trd_rd_addr         (trd_rd_addr),
      .tbuf_rd_data        (tbuf_rd_data),
      .trd_bank_take       (trd_bank_take),
      .trd_bank_release    (trd_bank_release),
      .trd_bank            (trd_bank),
      .trd_ovl_rd_bank     (trd_ovl_rd_bank),
      .trd_ovl_rd_en       (trd_ovl_rd_en),
      .trd_ovl_rd_addr     (trd_ovl_rd_addr),
      .tbuf_ovl_rd_data    (tbuf_ovl_rd_data),
      .trd_ovl_bank_take   (trd_ovl_bank_take),
      .trd_ovl_bank_release(trd_ovl_bank_release),
      .trd_ovl_bank        (trd_ovl_bank),
      .tbuf_bank_free      (tbuf_bank_free),
      .tbuf_bank_full      (tbuf_bank_full),
      .tbuf_ovl_bank_full  (tbuf_ovl_bank_full),
      .tbuf_band_done      (tbuf_band_done),
      .tbuf_band_done_band (tbuf_band_done_band)
  );

  // TEST STATE
  typedef struct {
    int x;
    int y;
    int beats;
    bit layer;
    bit plane;
    bit bank;
    bit last;
  } request_t;

  int errors = 0;
  int cycle = 0;
  int seed_mix;

  request_t req_list[$];  // in issue order, both banks interleaved
  request_t flight[$];  // accepted, beats still to return
  int flight_next[$];  // next beat index of each flight entry

  // Indexed by layer, then bank
  int unsigned expect_word[2][2][int];  // location key to expected word
  bit written[2][2][int];
  int unsigned shadow[2][2][int];  // bank contents last read back, by location key
  int band_index[2] = '{-1, -1};  // -1 while the bank holds no band
  int group_of[2];
  int shift_x[2];  // latched shift of the band in each bank
  int shift_y[2];
  int shift_mode;  // 0 none, 1 random, 2 toward the source origin, 3 away from it
  int shift_limit;  // SHIFT_MAX of the iteration, at most SRC_X and SRC_Y
  int beats_sent[2];
  int beats_done[2];
  int done_seen[2];
  bit last_taken[2];
  int last_beat_cycle[2];  // cycle in which the bank's latest beat was offered
  int last_beat_kind[2];  // FMT of that beat, or 5 + OVL_FMT for an overlay beat
  int done_delay[8];  // fewest cycles from the offer of a band's last beat to band_done, by kind
  int words_checked[2];
  int edge_beats;  // beats whose first element lies left of or above the unshifted source origin

  // Overlay settings as software writes them: the rectangle in window
  // coordinates and the overlay's source origin
  int ovl_x;
  int ovl_y;
  int ovl_w;
  int ovl_h;
  int ovl_src_x;
  int ovl_src_y;
  int ovl_words;  // overlay words expected over the run
  int ovl_beats;
  int ovl_seen[3][2][4][2];  // overlay bands by OVL_FMT, OVL_LAYOUT, ROT and MIRROR
  int release_seen[5];  // two-reader release orders run
  int header_reads;  // header reads taken, which belong to no bank
  int block_reads;  // 8-beat requests taken as compressed blocks
  int block_codes[8];  // those blocks by coded length minus one

  always @(posedge clk) cycle <= cycle + 1;

  // FORMATS
  function automatic bit planar();
    return cfg_fmt == AJG_FMT_NV12 || cfg_fmt == AJG_FMT_P010;
  endfunction

  // Element size in bytes, from the memory format table. The overlay is one
  // plane of OVL_FMT.
  function automatic int element_bytes(bit layer, bit plane);
    if (layer) return (cfg_ovl_fmt == AJG_FMT_RGB565) ? 2 : 4;
    case (cfg_fmt)
      AJG_FMT_RGB565: return 2;
      AJG_FMT_NV12: return plane ? 2 : 1;
      AJG_FMT_P010: return plane ? 4 : 2;
      default: return 4;
    endcase
  endfunction

  // SOURCE IMAGE
  function automatic int unsigned hash(int x, int y, bit layer, bit plane);
    int unsigned h;
    h = (x * 32'h9E3779B1) ^ (y * 32'h85EBCA77) ^ seed_mix ^ (plane ? 32'h5BD1E995 : 0) ^
        (layer ? 32'hC2B2AE35 : 0);
    h = h ^ (h >> 15);
    h = h * 32'h2C1B3C6D;
    return h ^ (h >> 13);
  endfunction

  // Element (x, y) of a plane as stored, in its low bytes
  function automatic int unsigned stored(bit layer, bit plane, int x, int y);
    case (element_bytes(
        layer, plane
    ))
      1: return hash(x, y, layer, plane) & 32'hFF;
      2: return hash(x, y, layer, plane) & 32'hFFFF;
      default: return hash(x, y, layer, plane);
    endcase
  endfunction

  // Byte b of beat k of a request: the element it belongs to and the byte
  // within the element, from the LINEAR and TILE32 addressing rules. A
  // TILE32 request stays in one micro-tile row of one tile.
  function automatic void element_of_byte(request_t r, int k, int b, output int x, output int y,
                                          output int byte_in);
    int e = element_bytes(r.layer, r.plane);
    int offset = 32 * k + b;
    if ((r.layer ? cfg_ovl_layout : cfg_layout) == AJG_LAYOUT_LINEAR) begin
      x = r.x + offset / e;
      y = r.y;
      byte_in = offset % e;
    end else begin
      int micro = offset / (16 * e);
      int in_micro = offset % (16 * e);
      int element = in_micro / e;
      x = r.x + 4 * micro + element % 4;
      y = r.y + element / 4;
      byte_in = in_micro % e;
    end
  endfunction

  // BANK MAPPING
  function automatic int skew();
    if (cfg_transposed) return (cfg_layout == AJG_LAYOUT_TILE32) ? 2 : 1;
    return (cfg_layout == AJG_LAYOUT_TILE32) ? 4 : 0;
  endfunction

  function automatic int luma_skew();
    if (cfg_transposed) return (cfg_layout == AJG_LAYOUT_TILE32) ? 4 : 1;
    return (cfg_layout == AJG_LAYOUT_TILE32) ? 2 : 0;
  endfunction

  // The overlay takes the RGB rows with its own layout.
  function automatic int ovl_skew();
    if (cfg_transposed) return (cfg_ovl_layout == AJG_LAYOUT_TILE32) ? 2 : 1;
    return (cfg_ovl_layout == AJG_LAYOUT_TILE32) ? 4 : 0;
  endfunction

  function automatic int location(bit layer, int l, int u);
    int sub_bank;
    int addr;
    sub_bank = (u + (layer ? ovl_skew() : skew()) * l) % 8;
    addr = (l * MAX_LINE + u) / 8;
    return sub_bank * KEY_SUB + addr;
  endfunction

  // Two-plane region word: index base + line * stride + pos
  function automatic int region_location(bit chroma, int line, int pos);
    int base = chroma ? CHROMA_BASE : 0;
    int stride = (!chroma && cfg_transposed) ? MAX_LINE : PS;
    int a = chroma ? skew() : luma_skew();
    int index = base + line * stride + pos;
    if (pos < 0 || pos >= stride) begin
      $error("region position %0d outside stride %0d", pos, stride);
      errors++;
    end
    return ((pos + a * line) % 8) * KEY_SUB + index / 8;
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

  // OVERLAY GEOMETRY
  function automatic bit in_rect(int u, int v);
    return u >= ovl_x && u < ovl_x + ovl_w && v >= ovl_y && v < ovl_y + ovl_h;
  endfunction

  // Overlay element shown at window position (u, v) inside the rectangle,
  // from the overlay geometry table
  function automatic void ovl_source_of(int u, int v, output int x, output int y);
    int du = u - ovl_x;
    int dv = v - ovl_y;
    int sw = cfg_transposed ? ovl_h : ovl_w;
    int sh = cfg_transposed ? ovl_w : ovl_h;
    case ({
      cfg_rot, cfg_mirror
    })
      {
        AJG_ROT_0, 1'b0
      } : begin
        x = du;
        y = dv;
      end
      {
        AJG_ROT_0, 1'b1
      } : begin
        x = sw - 1 - du;
        y = dv;
      end
      {
        AJG_ROT_90, 1'b0
      } : begin
        x = dv;
        y = sh - 1 - du;
      end
      {
        AJG_ROT_90, 1'b1
      } : begin
        x = sw - 1 - dv;
        y = sh - 1 - du;
      end
      {
        AJG_ROT_180, 1'b0
      } : begin
        x = sw - 1 - du;
        y = sh - 1 - dv;
      end
      {
        AJG_ROT_180, 1'b1
      } : begin
        x = du;
        y = sh - 1 - dv;
      end
      {
        AJG_ROT_270, 1'b0
      } : begin
        x = sw - 1 - dv;
        y = du;
      end
      default: begin
        x = dv;
        y = du;
      end
    endcase
    x = x + ovl_src_x;
    y = y + ovl_src_y;
  endfunction

  // The footprint and offset that the register block derives, as the
  // microarchitecture note defines them: the footprint starts at the base
  // layer position of the rectangle's corner with the smallest x and y.
  task automatic derive_footprint();
    int x0 = 1 << 30;
    int y0 = 1 << 30;
    int x;
    int y;
    for (int c = 0; c < 4; c++) begin
      source_of(c[0] ? ovl_x + ovl_w - 1 : ovl_x, c[1] ? ovl_y + ovl_h - 1 : ovl_y, x, y);
      x0 = min2(x0, x);
      y0 = min2(y0, y);
    end
    cfg_ovl_crop_x = x0;
    cfg_ovl_crop_y = y0;
    cfg_ovl_crop_w = cfg_transposed ? ovl_h : ovl_w;
    cfg_ovl_crop_h = cfg_transposed ? ovl_w : ovl_h;
    cfg_ovl_dx = ovl_src_x - x0;
    cfg_ovl_dy = ovl_src_y - y0;
  endtask

  function automatic int out_w();
    return cfg_transposed ? cfg_src_h : cfg_src_w;
  endfunction

  function automatic int out_h();
    return cfg_transposed ? cfg_src_w : cfg_src_h;
  endfunction

  function automatic int max2(int a, int b);
    return a > b ? a : b;
  endfunction

  function automatic int min2(int a, int b);
    return a < b ? a : b;
  endfunction

  // Crop chroma range, SRC / 2 to (SRC + size - 1) / 2
  function automatic void chroma_range(output int i_lo, output int i_hi, output int j_lo,
                                       output int j_hi);
    i_lo = cfg_src_x / 2;
    i_hi = (cfg_src_x + cfg_src_w - 1) / 2;
    j_lo = cfg_src_y / 2;
    j_hi = (cfg_src_y + cfg_src_h - 1) / 2;
  endfunction

  // EXPECTED BANK CONTENTS
  task automatic expect_at(bit layer, bit bank, int key, int unsigned word);
    if (expect_word[layer][bank].exists(key)) begin
      $error("mapping puts two band words on sub-bank %0d address %0d", key / KEY_SUB,
             key % KEY_SUB);
      errors++;
    end
    if (key % KEY_SUB >= SB_WORDS) begin
      $error("mapping puts a word at address %0d, past the sub-bank", key % KEY_SUB);
      errors++;
    end
    expect_word[layer][bank][key] = word;
  endtask

  // Window pixels of the band, placed by the orientation table. A word sits
  // where its unshifted position goes and holds the element the band's
  // shift moves there.
  task automatic expect_rgb(bit bank, int g);
    int x;
    int y;
    int band_coord;
    for (int v = 0; v < out_h(); v++) begin
      for (int u = 0; u < out_w(); u++) begin
        source_of(u, v, x, y);
        band_coord = cfg_transposed ? x : y;
        if (band_coord / 16 == g) begin
          int unsigned word = stored(0, 0, x + shift_x[bank], y + shift_y[bank]);
          expect_at(0, bank, location(0, band_coord % 16, u), word);
        end
      end
    end
  endtask

  // Luma pairs and chroma elements of the band, placed by the region table
  task automatic expect_planar(bit bank, int g);
    int i_lo;
    int i_hi;
    int j_lo;
    int j_hi;
    int dx = shift_x[bank];
    int dy = shift_y[bank];
    chroma_range(i_lo, i_hi, j_lo, j_hi);

    for (int y = cfg_src_y; y < cfg_src_y + cfg_src_h; y++) begin
      for (int m = cfg_src_x / 2; m <= (cfg_src_x + cfg_src_w - 1) / 2; m++) begin
        int x = 2 * m;
        int band_coord = cfg_transposed ? x : y;
        int unsigned word;
        int line;
        int pos;
        if (band_coord / 16 != g) continue;
        word = (stored(0, 0, x + dx + 1, y + dy) << 16) | stored(0, 0, x + dx, y + dy);
        line = cfg_transposed ? (x % 16) / 2 : y % 16;
        pos  = cfg_transposed ? y - cfg_src_y : m - cfg_src_x / 2;
        expect_at(0, bank, region_location(1'b0, line, pos), word);
      end
    end

    for (int j = j_lo; j <= j_hi; j++) begin
      for (int i = i_lo; i <= i_hi; i++) begin
        int k = (cfg_transposed ? i : j) - 8 * g + 1;
        int pos = cfg_transposed ? j - j_lo : i - i_lo;
        if (k < (cfg_transposed ? 1 : 0) || k > 9) continue;
        expect_at(0, bank, region_location(1'b1, k, pos), stored(0, 1, i + dx / 2, j + dy / 2));
      end
    end
  endtask

  // Window pixels of the band inside the rectangle show the overlay element
  // of the overlay geometry table, at the word (l, u) of the pixel. The
  // band's shift does not move the overlay.
  task automatic expect_overlay(bit bank, int g);
    for (int v = ovl_y; v < ovl_y + ovl_h; v++) begin
      for (int u = ovl_x; u < ovl_x + ovl_w; u++) begin
        int x;
        int y;
        int band_coord;
        source_of(u, v, x, y);
        band_coord = cfg_transposed ? x : y;
        if (band_coord / 16 == g) begin
          int ox;
          int oy;
          ovl_source_of(u, v, ox, oy);
          expect_at(1, bank, location(1, band_coord % 16, u), stored(1, 0, ox, oy));
        end
      end
    end
    ovl_words += expect_word[1][bank].size();
  endtask

  task automatic plan_expect(bit bank, int g);
    for (int layer = 0; layer < 2; layer++) begin
      expect_word[layer][bank].delete();
      written[layer][bank].delete();
    end
    if (planar()) expect_planar(bank, g);
    else expect_rgb(bank, g);
    if (cfg_ovl_en) expect_overlay(bank, g);
  endtask

  // REQUESTS OF A BAND
  // Blocks (LINEAR) or micro-tiles (TILE32) that cover an element rectangle
  // of one plane, in requests of up to 8 beats.
  function automatic void cover_blocks(bit bank, bit layer, bit plane, int x_lo, int x_hi, int y_lo,
                                       int y_hi, ref request_t list[$]);
    int e = element_bytes(layer, plane);
    request_t r;
    if (x_lo > x_hi || y_lo > y_hi) return;
    r.bank  = bank;
    r.layer = layer;
    r.plane = plane;
    r.last  = 1'b0;
    if ((layer ? cfg_ovl_layout : cfg_layout) == AJG_LAYOUT_LINEAR) begin
      int per_beat = 32 / e;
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
      // a beat holds two micro-tiles of 1-byte elements, half of one of
      // 4-byte elements, and one otherwise
      int columns = (e == 1) ? 8 : 4;
      int beats_per_step = (e == 4) ? 2 : 1;
      for (int y = y_lo - y_lo % 4; y <= y_hi; y += 4) begin
        int x = x_lo - x_lo % columns;
        while (x <= x_hi) begin
          int steps = $urandom_range(1, 8 / beats_per_step);
          int left = (x_hi - x) / columns + 1;
          int to_tile_end = (32 - x % 32) / columns;
          if (steps > left) steps = left;
          if (steps > to_tile_end) steps = to_tile_end;
          r.x = x;
          r.y = y;
          r.beats = steps * beats_per_step;
          list.push_back(r);
          x += steps * columns;
        end
      end
    end
  endfunction

  // The band's ranges are those of the unshifted crop, then moved by the
  // band's shift (half of it for chroma).
  function automatic void plan_requests(bit bank, int g, ref request_t list[$]);
    request_t luma[$];
    request_t chroma[$];
    request_t overlay[$];
    int band_lo;
    int band_hi;
    int lo = cfg_transposed ? cfg_src_x : cfg_src_y;
    int hi = lo + (cfg_transposed ? cfg_src_w : cfg_src_h) - 1;
    int x_lo = cfg_src_x + shift_x[bank];
    int y_lo = cfg_src_y + shift_y[bank];
    int x_hi = x_lo + cfg_src_w - 1;
    int y_hi = y_lo + cfg_src_h - 1;
    int dx = shift_x[bank];
    int dy = shift_y[bank];
    band_lo = max2(g * 16, lo);
    band_hi = min2(g * 16 + 15, hi);
    list.delete();
    if (cfg_transposed)
      cover_blocks(bank, 1'b0, 1'b0, band_lo + dx, band_hi + dx, y_lo, y_hi, luma);
    else cover_blocks(bank, 1'b0, 1'b0, x_lo, x_hi, band_lo + dy, band_hi + dy, luma);

    // chroma columns 8g to 8g + 8, or rows 8g - 1 to 8g + 8, in the crop
    if (planar()) begin
      int i_lo;
      int i_hi;
      int j_lo;
      int j_hi;
      chroma_range(i_lo, i_hi, j_lo, j_hi);
      if (cfg_transposed) begin
        int column_lo = max2(8 * g, i_lo) + dx / 2;
        int column_hi = min2(8 * g + 8, i_hi) + dx / 2;
        cover_blocks(bank, 1'b0, 1'b1, column_lo, column_hi, j_lo + dy / 2, j_hi + dy / 2, chroma);
      end else begin
        int row_lo = max2(8 * g - 1, j_lo) + dy / 2;
        int row_hi = min2(8 * g + 8, j_hi) + dy / 2;
        cover_blocks(bank, 1'b0, 1'b1, i_lo + dx / 2, i_hi + dx / 2, row_lo, row_hi, chroma);
      end
    end

    // overlay elements of the band's window lines inside the rectangle
    if (cfg_ovl_en) begin
      int ox_lo = 1 << 30;
      int ox_hi = -1;
      int oy_lo = 1 << 30;
      int oy_hi = -1;
      for (int v = ovl_y; v < ovl_y + ovl_h; v++) begin
        int x;
        int y;
        source_of(ovl_x, v, x, y);
        if ((cfg_transposed ? x : y) / 16 != g) continue;
        for (int c = 0; c < 2; c++) begin
          int ox;
          int oy;
          ovl_source_of(c ? ovl_x + ovl_w - 1 : ovl_x, v, ox, oy);
          ox_lo = min2(ox_lo, ox);
          ox_hi = max2(ox_hi, ox);
          oy_lo = min2(oy_lo, oy);
          oy_hi = max2(oy_hi, oy);
        end
      end
      cover_blocks(bank, 1'b1, 1'b0, ox_lo, ox_hi, oy_lo, oy_hi, overlay);
    end

    while (luma.size() != 0 || chroma.size() != 0 || overlay.size() != 0) begin
      int pick = $urandom_range(0, 2);
      if (pick == 2 && overlay.size() != 0) begin
        list.push_back(overlay.pop_front());
      end else if (chroma.size() == 0 || (luma.size() != 0 && pick == 0)) begin
        if (luma.size() != 0) list.push_back(luma.pop_front());
        else list.push_back(overlay.pop_front());
      end else begin
        list.push_back(chroma.pop_front());
      end
    end
    list[list.size()-1].last = 1'b1;
  endfunction

  // STIMULUS TASKS
  task automatic idle_inputs();
    dec_beat_valid = 1'b0;
    dec_beat_data = '0;
    dec_beat_resp = AJG_RESP_OKAY;
    dec_beat_index = '0;
    dec_beat_bank = 1'b0;
    dec_beat_plane = 1'b0;
    dec_beat_x = '0;
    dec_beat_y = '0;
    dec_beat_group = '0;
    dec_beat_layer = 1'b0;
    walk_bank_dx = '0;
    walk_bank_dy = '0;
    walk_band_start = 1'b0;
    walk_band_bank = 1'b0;
    walk_band_band = '0;
    walk_req_valid = 1'b0;
    axr_req_ready = 1'b0;
    walk_req_bank = 1'b0;
    walk_req_len = '0;
    walk_req_last = 1'b0;
    walk_req_hdr = 1'b0;
    walk_req_comp = 1'b0;
    mon_abort = 1'b0;
    mon_abort_band = '0;
    mon_flush = 1'b0;
    trd_rd_bank = 1'b0;
    trd_rd_en = '0;
    trd_rd_addr = '0;
    trd_bank_take = 1'b0;
    trd_bank_release = 1'b0;
    trd_bank = 1'b0;
    trd_ovl_rd_bank = 1'b0;
    trd_ovl_rd_en = '0;
    trd_ovl_rd_addr = '0;
    trd_ovl_bank_take = 1'b0;
    trd_ovl_bank_release = 1'b0;
    trd_ovl_bank = 1'b0;
  endtask

  // The walker loads a band's shift into the bank's copy at band start,
  // while the bank is free.
  task automatic start_band(bit bank, int band);
    @(negedge clk);
    walk_band_start = 1'b1;
    walk_band_bank = bank;
    walk_band_band = band[AJG_BAND_W-1:0];
    walk_bank_dx[bank*AJG_BANK_SHIFT_W+:AJG_BANK_SHIFT_W] = shift_x[bank][AJG_BANK_SHIFT_W-1:0];
    walk_bank_dy[bank*AJG_BANK_SHIFT_W+:AJG_BANK_SHIFT_W] = shift_y[bank][AJG_BANK_SHIFT_W-1:0];
    band_index[bank] = band;
    beats_sent[bank] = 0;
    beats_done[bank] = 0;
    done_seen[bank] = 0;
    last_taken[bank] = 1'b0;
    @(negedge clk);
    walk_band_start = 1'b0;
  endtask

  // Requests are offered in order with random stalls on both sides. Header
  // reads, with random bank, length and last flag, are mixed in and must
  // leave every bank count alone. An 8-beat request is offered as a
  // compressed block of a random coded length about half the time, and its
  // 8 scatter beats must close the count.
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
      ready_now = ($urandom_range(0, 3) != 0);
      axr_req_ready = ready_now;
      if ($urandom_range(0, 7) == 0) begin
        walk_req_valid = 1'b1;
        walk_req_hdr   = 1'b1;
        walk_req_comp  = 1'b0;
        walk_req_bank  = 1'($urandom);
        walk_req_len   = AJG_LEN_W'($urandom);
        walk_req_last  = 1'($urandom);
        if (ready_now) header_reads++;
        @(negedge clk);
        walk_req_hdr = 1'b0;
        continue;
      end
      walk_req_valid = ($urandom_range(0, 3) != 0);
      walk_req_bank  = r.bank;
      walk_req_comp  = (r.beats == AJG_BLOCK_BEATS) && ($urandom_range(0, 1) != 0);
      walk_req_len   = walk_req_comp ? AJG_LEN_W'($urandom_range(0, 6)) : AJG_LEN_W'(r.beats - 1);
      walk_req_last  = r.last;
      if (walk_req_valid && ready_now) begin
        void'(req_list.pop_front());
        flight.push_back(r);
        flight_next.push_back(0);
        if (r.last) last_taken[r.bank] = 1'b1;
        if (walk_req_comp) begin
          block_reads++;
          block_codes[walk_req_len]++;
        end
        issued++;
      end
      @(negedge clk);
    end
    walk_req_valid = 1'b0;
    walk_req_comp  = 1'b0;
    axr_req_ready  = 1'b0;
  endtask

  task automatic send_beat(request_t r, int k, int group);
    logic [AJG_BEAT_W-1:0] data;
    int x;
    int y;
    int byte_in;
    for (int b = 0; b < 32; b++) begin
      element_of_byte(r, k, b, x, y, byte_in);
      data[8*b+:8] = stored(r.layer, r.plane, x, y) >> (8 * byte_in);
    end
    dec_beat_valid = 1'b1;
    dec_beat_data = data;
    dec_beat_resp = ($urandom_range(0, 31) == 0) ? AJG_RESP_SLVERR : AJG_RESP_OKAY;
    dec_beat_index = k[AJG_LEN_W-1:0];
    dec_beat_bank = r.bank;
    dec_beat_plane = r.plane;
    dec_beat_x = r.x[AJG_COORD_W-1:0];
    dec_beat_y = r.y[AJG_COORD_W-1:0];
    dec_beat_group = group[AJG_GROUP_W-1:0];
    dec_beat_layer = r.layer;
    last_beat_cycle[r.bank] = cycle;
    last_beat_kind[r.bank] = r.layer ? 5 + cfg_ovl_fmt : cfg_fmt;
    if (r.layer) ovl_beats++;
    element_of_byte(r, k, 0, x, y, byte_in);
    if (r.layer) begin
      x = 0;
      y = 0;
    end else if (r.plane) begin
      x -= shift_x[r.bank] / 2;
      y -= shift_y[r.bank] / 2;
    end else begin
      x -= shift_x[r.bank];
      y -= shift_y[r.bank];
    end
    if (x < 0 || y < 0) edge_beats++;
    // tbw_beat_ready depends on the beat's layer, so it is sampled once the
    // new beat has settled.
    forever begin
      bit took;
      #0.1;
      took = tbw_beat_ready;
      @(negedge clk);
      if (took) break;
    end
    beats_sent[r.bank]++;
    dec_beat_valid = 1'b0;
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
        send_beat(r, k, group_of[r.bank]);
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
  // Each layer has its own read port, and both can read in one cycle.
  typedef struct {
    int stamp;
    bit layer;
    bit bank;
    bit sweep;  // every sub-bank at one address
    logic [AJG_SUBBANKS-1:0] enable;
    int addr[AJG_SUBBANKS];
  } read_t;

  read_t reads[2][$];

  task automatic drive_read(bit layer, bit bank, logic [AJG_SUBBANKS-1:0] enable,
                            logic [AJG_SUBBANKS*SB_AW-1:0] addr);
    if (layer) begin
      trd_ovl_rd_bank = bank;
      trd_ovl_rd_en   = enable;
      trd_ovl_rd_addr = addr;
    end else begin
      trd_rd_bank = bank;
      trd_rd_en   = enable;
      trd_rd_addr = addr;
    end
  endtask

  task automatic issue_read(read_t rd);
    logic [AJG_SUBBANKS*SB_AW-1:0] addr = '0;
    rd.stamp = cycle;
    for (int s = 0; s < AJG_SUBBANKS; s++) begin
      if (rd.enable[s]) addr[s*SB_AW+:SB_AW] = rd.addr[s];
    end
    drive_read(rd.layer, rd.bank, rd.enable, addr);
    reads[rd.layer].push_back(rd);
    @(negedge clk);
  endtask

  // RGB reads as trd makes them, two words of one line at u and u + 1
  task automatic read_pairs(bit layer, bit bank, int g);
    int lo = cfg_transposed ? cfg_src_x : cfg_src_y;
    int hi = lo + (cfg_transposed ? cfg_src_w : cfg_src_h) - 1;
    for (int c = max2(g * 16, lo); c <= min2(g * 16 + 15, hi); c++) begin
      for (int u = 0; u < out_w(); u += 2) begin
        read_t rd;
        int key0 = location(layer, c % 16, u);
        int key1 = location(layer, c % 16, u + 1);
        rd.layer = layer;
        rd.bank = bank;
        rd.sweep = 1'b0;
        rd.enable = '0;
        rd.enable[key0/KEY_SUB] = 1'b1;
        rd.enable[key1/KEY_SUB] = 1'b1;
        rd.addr[key0/KEY_SUB] = key0 % KEY_SUB;
        rd.addr[key1/KEY_SUB] = key1 % KEY_SUB;
        issue_read(rd);
      end
    end
  endtask

  // Every address of every sub-bank, which also shows that nothing outside
  // the band changed since the last sweep
  task automatic sweep_bank(bit layer, bit bank);
    for (int a = 0; a < SB_WORDS; a++) begin
      read_t rd;
      rd.layer  = layer;
      rd.bank   = bank;
      rd.sweep  = 1'b1;
      rd.enable = '1;
      for (int s = 0; s < AJG_SUBBANKS; s++) rd.addr[s] = a;
      issue_read(rd);
    end
    drive_read(layer, 1'b0, '0, '0);
    repeat (3) @(negedge clk);
  endtask

  task automatic read_bank(bit layer, bit bank, int g);
    words_checked[layer] = 0;
    if (layer || !planar()) read_pairs(layer, bank, g);
    sweep_bank(layer, bank);
    check(words_checked[layer] >= expect_word[layer][bank].size(), $sformatf(
          "layer %0d bank %0d: %0d band words read back of %0d",
          layer,
          bank,
          words_checked[layer],
          expect_word[layer][bank].size()
          ));
  endtask

  // MONITORS
  always @(negedge clk) begin
    if (rst_n) begin
      // read data of both ports, AJG_TBUF_RD_LAT after the enable
      for (int layer = 0; layer < 2; layer++) begin
        while (reads[layer].size() != 0 && reads[layer][0].stamp + AJG_TBUF_RD_LAT == cycle) begin
          automatic read_t rd = reads[layer].pop_front();
          for (int s = 0; s < AJG_SUBBANKS; s++) begin
            automatic int key = s * KEY_SUB + rd.addr[s];
            automatic
            int unsigned
            got = layer ? tbuf_ovl_rd_data[s*32+:32] : tbuf_rd_data[s*32+:32];
            if (!rd.enable[s]) continue;
            if (expect_word[layer][rd.bank].exists(key)) begin
              words_checked[layer]++;
              if (got != expect_word[layer][rd.bank][key]) begin
                if (errors < 10) begin
                  $error("layer %0d bank %0d sub-bank %0d address %0d read %08x, expected %08x",
                         layer, rd.bank, s, rd.addr[s], got, expect_word[layer][rd.bank][key]);
                end
                errors++;
              end
            end else if (!rd.sweep && layer == 0) begin
              $error("read of a location outside the band");
              errors++;
            end else if (shadow[layer][rd.bank].exists(
                    key
                ) && got != shadow[layer][rd.bank][key]) begin
              if (errors < 10) begin
                $error("layer %0d bank %0d sub-bank %0d address %0d outside the band changed %s",
                       layer, rd.bank, s, rd.addr[s], $sformatf("from %08x to %08x",
                                                                shadow[layer][rd.bank][key], got));
              end
              errors++;
            end
            if (rd.sweep) shadow[layer][rd.bank][key] = got;
          end
        end
      end

      // scatter writes, each band word once with its own element
      for (int s = 0; s < AJG_SUBBANKS; s++) begin
        if (tbw_wr_en[s]) begin
          automatic int key = s * KEY_SUB + tbw_wr_addr[s*SB_AW+:SB_AW];
          automatic int unsigned word = tbw_wr_data[s*32+:32];
          automatic bit layer = tbw_wr_layer;
          if (!expect_word[layer][tbw_wr_bank].exists(key)) begin
            if (errors < 10) begin
              $error("write of %08x to layer %0d sub-bank %0d address %0d outside the band", word,
                     layer, s, key % KEY_SUB);
            end
            errors++;
          end else if (written[layer][tbw_wr_bank].exists(key)) begin
            $error("layer %0d sub-bank %0d address %0d written twice", layer, s, key % KEY_SUB);
            errors++;
          end else if (word != expect_word[layer][tbw_wr_bank][key]) begin
            if (errors < 10) begin
              $error("layer %0d sub-bank %0d address %0d written %08x, expected %08x", layer, s,
                     key % KEY_SUB, word, expect_word[layer][tbw_wr_bank][key]);
            end
            errors++;
          end
          written[layer][tbw_wr_bank][key] = 1'b1;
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
          automatic int kind = last_beat_kind[b];
          done_seen[b]++;
          done_delay[kind] = min2(done_delay[kind], cycle - last_beat_cycle[b]);
          if (!last_taken[b] || beats_done[b] != beats_sent[b] || flight_has(b)) begin
            $error("band %0d done early", tbuf_band_done_band);
            errors++;
          end
          for (int layer = 0; layer < 2; layer++) begin
            if (written[layer][b].size() != expect_word[layer][b].size()) begin
              $error("band %0d done with %0d of %0d words of layer %0d written",
                     tbuf_band_done_band, written[layer][b].size(), expect_word[layer][b].size(),
                     layer);
              errors++;
            end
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

  // READERS
  // Takes and releases of either reader, alone or in one cycle
  task automatic reader_step(bit base_take, bit base_release, bit ovl_take, bit ovl_release,
                             bit bank);
    trd_bank_take = base_take;
    trd_bank_release = base_release;
    trd_bank = bank;
    trd_ovl_bank_take = ovl_take;
    trd_ovl_bank_release = ovl_release;
    trd_ovl_bank = bank;
    @(negedge clk);
    trd_bank_take = 1'b0;
    trd_bank_release = 1'b0;
    trd_ovl_bank_take = 1'b0;
    trd_ovl_bank_release = 1'b0;
  endtask

  task automatic take_bank(bit bank);
    reader_step(1'b1, 1'b0, 1'b0, 1'b0, bank);
    check(!tbuf_bank_full[bank] && !tbuf_bank_free[bank], "taken bank is not READ");
  endtask

  task automatic release_bank(bit bank);
    reader_step(1'b0, 1'b1, 1'b0, 1'b0, bank);
    band_index[bank] = -1;
    check(tbuf_bank_free[bank], "released bank is not FREE");
  endtask

  task automatic ovl_take_bank(bit bank);
    reader_step(1'b0, 1'b0, 1'b1, 1'b0, bank);
    check(!tbuf_ovl_bank_full[bank] && !tbuf_bank_free[bank], "overlay take left the bank offered");
  endtask

  task automatic read_both(bit bank);
    fork
      read_bank(1'b0, bank, group_of[bank]);
      read_bank(1'b1, bank, group_of[bank]);
    join
  endtask

  // Both readers finish a band, in one of five orders taken in turn. The
  // bank goes FREE only once both have released it, and at the base
  // reader's release alone while the overlay is disabled.
  int release_turn = 0;

  task automatic read_out(bit bank);
    int g = group_of[bank];
    if (!cfg_ovl_en) begin
      check(!tbuf_ovl_bank_full[bank], "the bank owes the disabled overlay a read");
      take_bank(bank);
      read_bank(1'b0, bank, g);
      release_bank(bank);
      return;
    end

    check(tbuf_ovl_bank_full[bank], "a complete band owes the overlay reader no read");
    release_seen[release_turn]++;
    case (release_turn)
      0: begin
        take_bank(bank);
        check(tbuf_ovl_bank_full[bank], "base take withdrew the overlay's offer");
        read_bank(1'b0, bank, g);
        reader_step(1'b0, 1'b1, 1'b0, 1'b0, bank);
        check(!tbuf_bank_free[bank], "bank freed before the overlay reader took it");
        check(tbuf_ovl_bank_full[bank], "base release withdrew the overlay's offer");
        ovl_take_bank(bank);
        read_bank(1'b1, bank, g);
        reader_step(1'b0, 1'b0, 1'b0, 1'b1, bank);
      end
      1: begin
        ovl_take_bank(bank);
        check(tbuf_bank_full[bank], "overlay take moved the bank out of FULL");
        read_bank(1'b1, bank, g);
        reader_step(1'b0, 1'b0, 1'b0, 1'b1, bank);
        check(tbuf_bank_full[bank] && !tbuf_ovl_bank_full[bank],
              "overlay release before the base take");
        take_bank(bank);
        read_bank(1'b0, bank, g);
        reader_step(1'b0, 1'b1, 1'b0, 1'b0, bank);
      end
      2: begin
        ovl_take_bank(bank);
        take_bank(bank);
        read_both(bank);
        reader_step(1'b0, 1'b1, 1'b0, 1'b0, bank);
        check(!tbuf_bank_free[bank], "bank freed while the overlay reader holds it");
        reader_step(1'b0, 1'b0, 1'b0, 1'b1, bank);
      end
      3: begin
        take_bank(bank);
        ovl_take_bank(bank);
        read_both(bank);
        reader_step(1'b0, 1'b0, 1'b0, 1'b1, bank);
        check(!tbuf_bank_free[bank], "bank freed while the base reader holds it");
        reader_step(1'b0, 1'b1, 1'b0, 1'b0, bank);
      end
      default: begin
        reader_step(1'b1, 1'b0, 1'b1, 1'b0, bank);
        check(!tbuf_bank_full[bank] && !tbuf_ovl_bank_full[bank] && !tbuf_bank_free[bank],
              "takes in one cycle");
        read_both(bank);
        reader_step(1'b0, 1'b1, 1'b0, 1'b1, bank);
      end
    endcase
    check(tbuf_bank_free[bank] && !tbuf_ovl_bank_full[bank], $sformatf(
          "bank %0d not FREE after both readers released it (order %0d)", bank, release_turn));
    band_index[bank] = -1;
    release_turn = (release_turn + 1) % 5;
  endtask

  // BAND SHIFTS
  // Two-plane shifts are latched even, rounded toward zero.
  function automatic int latched(int value);
    if (planar() && value % 2 != 0) return value > 0 ? value - 1 : value + 1;
    return value;
  endfunction

  // The edge band of modes 2 and 3 moves by the whole SHIFT_MAX in both
  // axes, which puts the shifted crop on the source's left or top edge or,
  // from a small origin, starts its first blocks before the unshifted crop.
  task automatic pick_shift(bit bank, bit edge_band);
    int dx = $urandom_range(0, 2 * shift_limit);
    int dy = $urandom_range(0, 2 * shift_limit);
    dx -= shift_limit;
    dy -= shift_limit;
    if (edge_band && shift_mode == 2) begin
      dx = -shift_limit;
      dy = -shift_limit;
    end else if (edge_band && shift_mode == 3) begin
      dx = shift_limit;
      dy = shift_limit;
    end
    shift_x[bank] = latched(dx);
    shift_y[bank] = latched(dy);
  endtask

  task automatic no_shift();
    shift_mode = 0;
    shift_limit = 0;
    shift_x = '{0, 0};
    shift_y = '{0, 0};
  endtask

  // SCENARIOS
  // combo bits: 0 layout, 1 transposed, 3:2 format (ARGB, RGB565, NV12,
  // P010); variant bits: 0 odd SRC_X, 1 odd SRC_Y; orient bits: 0 the second
  // rotation of the pair (90 or 270, 0 or 180), 1 mirror
  task automatic random_config(int combo, int variant, int mode, int orient);
    cfg_layout = combo[0];
    cfg_transposed = combo[1];
    case (combo[3:2])
      2'd0: cfg_fmt = ($urandom_range(0, 3) == 0) ? AJG_FMT_ARGB2101010 : AJG_FMT_ARGB8888;
      2'd1: cfg_fmt = AJG_FMT_RGB565;
      2'd2: cfg_fmt = AJG_FMT_NV12;
      default: cfg_fmt = AJG_FMT_P010;
    endcase
    if (cfg_transposed) cfg_rot = orient[0] ? AJG_ROT_270 : AJG_ROT_90;
    else cfg_rot = orient[0] ? AJG_ROT_180 : AJG_ROT_0;
    cfg_mirror = orient[1];
    if (mode >= 2) begin
      int base = $urandom_range(0, 4);
      cfg_src_x = 2 * base + variant[0];
      cfg_src_y = 2 * base + variant[1];
    end else begin
      cfg_src_x = 2 * $urandom_range(0, 100) + variant[0];
      cfg_src_y = 2 * $urandom_range(0, 100) + variant[1];
    end
    shift_mode  = mode;
    shift_limit = (mode == 0) ? 0 : min2(min2(cfg_src_x, cfg_src_y), 64);
    if (cfg_transposed) begin
      cfg_src_h = 2 * $urandom_range(1, MAX_LINE / 2);
      cfg_src_w = $urandom_range(1, 40);
    end else begin
      cfg_src_w = 2 * $urandom_range(1, MAX_LINE / 2);
      cfg_src_h = $urandom_range(1, 40);
    end
    repeat (3) @(negedge clk);
  endtask

  // The overlay of an iteration: every format and layout in turn, a
  // rectangle of the whole window, of one pixel or random, and a source
  // origin near the surface's corner or anywhere, so the offset takes
  // either sign. One iteration in eight leaves the overlay disabled.
  task automatic random_overlay(int i);
    int sw;
    int sh;
    cfg_ovl_en = (i % 8) != 7;
    cfg_ovl_fmt = i % 3;
    cfg_ovl_layout = (i / 3) % 2;
    case ($urandom_range(
        0, 3
    ))
      0: begin
        ovl_w = out_w();
        ovl_h = out_h();
      end
      1: begin
        ovl_w = 1;
        ovl_h = 1;
      end
      default: begin
        ovl_w = $urandom_range(1, out_w());
        ovl_h = $urandom_range(1, out_h());
      end
    endcase
    ovl_x = $urandom_range(0, out_w() - ovl_w);
    ovl_y = $urandom_range(0, out_h() - ovl_h);
    sw = cfg_transposed ? ovl_h : ovl_w;
    sh = cfg_transposed ? ovl_w : ovl_h;
    if ($urandom_range(0, 1)) begin
      ovl_src_x = $urandom_range(0, 40);
      ovl_src_y = $urandom_range(0, 40);
    end else begin
      ovl_src_x = $urandom_range(0, 8192 - sw);
      ovl_src_y = $urandom_range(0, 8192 - sh);
    end
    derive_footprint();
    repeat (3) @(negedge clk);
  endtask

  task automatic set_overlay(bit en, int x, int y, int w, int h);
    cfg_ovl_en = en;
    cfg_ovl_fmt = AJG_FMT_ARGB8888;
    cfg_ovl_layout = AJG_LAYOUT_LINEAR;
    ovl_x = x;
    ovl_y = y;
    ovl_w = w;
    ovl_h = h;
    ovl_src_x = 100;
    ovl_src_y = 200;
    derive_footprint();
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
    pick_shift(first_bank, 1'b1);
    pick_shift(!first_bank, 1'b0);
    plan_expect(first_bank, g);
    plan_requests(first_bank, g, list0);
    if (bands == 2) begin
      plan_expect(!first_bank, g + 1);
      plan_requests(!first_bank, g + 1, list1);
    end
    if (cfg_ovl_en && expect_word[1][first_bank].size() != 0) begin
      ovl_seen[cfg_ovl_fmt][cfg_ovl_layout][cfg_rot][cfg_mirror]++;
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
      read_out(bank);
    end
  endtask

  // A band whose only beat lies outside it writes nothing, so the sweep
  // learns what the bank holds.
  task automatic learn_bank(bit bank, int band);
    request_t r;
    no_shift();
    cfg_fmt = AJG_FMT_ARGB8888;
    cfg_layout = AJG_LAYOUT_LINEAR;
    cfg_rot = AJG_ROT_0;
    cfg_mirror = 1'b0;
    cfg_transposed = 1'b0;
    cfg_src_x = 0;
    cfg_src_y = 0;
    cfg_src_w = 8;
    cfg_src_h = 1;
    set_overlay(1'b1, 0, 0, 1, 1);
    for (int layer = 0; layer < 2; layer++) begin
      expect_word[layer][bank].delete();
      written[layer][bank].delete();
      shadow[layer][bank].delete();
    end
    r.x = 0;
    r.y = 0;
    r.beats = 1;
    r.layer = 1'b0;
    r.plane = 1'b0;
    r.bank = bank;
    r.last = 1'b1;
    group_of[bank] = 1;
    req_list.delete();
    req_list.push_back(r);
    start_band(bank, band);
    fork
      issue_requests(-1);
      return_beats(-1);
    join
    wait_full(bank);
    reader_step(1'b1, 1'b0, 1'b1, 1'b0, bank);
    fork
      sweep_bank(1'b0, bank);
      sweep_bank(1'b1, bank);
    join
    reader_step(1'b0, 1'b1, 1'b0, 1'b1, bank);
    band_index[bank] = -1;
    check(tbuf_bank_free[bank], "learned bank is not FREE");
  endtask

  task automatic abort_scenario();
    request_t list[$];
    int guard;
    no_shift();

    cfg_layout = AJG_LAYOUT_LINEAR;
    cfg_transposed = 1'b1;
    cfg_fmt = AJG_FMT_ARGB8888;
    cfg_rot = AJG_ROT_90;
    cfg_mirror = 1'b0;
    cfg_src_x = 16;
    cfg_src_y = 0;
    cfg_src_w = 32;
    cfg_src_h = 32;
    set_overlay(1'b1, 3, 5, 20, 17);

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
    band_index = '{-1, -1};

    // a flush frees a bank that waits for the overlay reader, that the
    // overlay reader holds, or that both readers hold
    for (int k = 0; k < 3; k++) begin
      plan_expect(0, 1);
      plan_requests(0, 1, list);
      req_list = list;
      start_band(0, 105 + k);
      fork
        issue_requests(-1);
        return_beats(-1);
      join
      wait_full(0);
      case (k)
        0: begin
          take_bank(0);
          reader_step(1'b0, 1'b1, 1'b0, 1'b0, 0);
          check(!tbuf_bank_free[0] && tbuf_ovl_bank_full[0], "bank freed before the overlay read");
        end
        1: ovl_take_bank(0);
        default: reader_step(1'b1, 1'b0, 1'b1, 1'b0, 0);
      endcase
      mon_abort = 1'b1;
      mon_flush = 1'b1;
      @(negedge clk);
      mon_abort = 1'b0;
      mon_flush = 1'b0;
      check(tbuf_bank_free[0] && !tbuf_ovl_bank_full[0], "flush left a bank held by a reader");
      band_index[0] = -1;
    end

    abort_by_band();
  endtask

  // A failure at a band stops only that band and later ones. Band 110 in bank
  // 0 and band 111 in bank 1 are both partly issued when the frame fails at
  // band 111: bank 1 drains once its beats are back, and bank 0 goes on
  // taking requests and completes. A second failure then lowers the band to
  // 112 for a band started during the abort, which drains at once.
  task automatic abort_by_band();
    request_t list0[$];
    request_t list1[$];
    int guard;
    set_overlay(1'b0, 0, 0, 0, 0);
    plan_expect(0, 1);
    plan_expect(1, 2);
    plan_requests(0, 1, list0);
    plan_requests(1, 2, list1);
    check(list0.size() >= 2 && list1.size() >= 2, "abort by band: bands too small");
    start_band(0, 110);
    start_band(1, 111);
    req_list = list0;
    issue_requests(list0.size() / 2);
    list0 = req_list;
    req_list = list1;
    issue_requests(1);
    req_list.delete();

    mon_abort = 1'b1;
    mon_abort_band = 8'd111;
    return_beats(-1);
    guard = 0;
    while (!tbuf_bank_free[1] && guard < 20) begin
      @(negedge clk);
      guard++;
    end
    check(tbuf_bank_free[1], "abort by band: failing band not drained");
    check(!tbuf_bank_free[0], "abort by band: earlier band drained");

    req_list = list0;
    fork
      issue_requests(-1);
      return_beats(-1);
    join
    wait_full(0);
    check(done_seen[0] == 1 && done_seen[1] == 0, "abort by band: band_done of the wrong band");

    // a band started at the failing band drains at once, an earlier one is kept
    mon_abort_band = 8'd112;
    start_band(1, 112);
    repeat (2) @(negedge clk);
    check(tbuf_bank_free[1], "abort by band: band started at the failing band not drained");
    check(tbuf_bank_full[0], "abort by band: complete earlier band lost");
    // the bank was last written by flushed bands, so only the band's words are known
    shadow[0][0].delete();
    shadow[1][0].delete();
    read_out(0);
    mon_abort = 1'b0;
    mon_abort_band = '0;
    band_index = '{-1, -1};
  endtask

  task automatic reset_scenario();
    request_t list[$];
    random_config(2, 0, 0, $urandom_range(0, 3));
    no_shift();
    cfg_src_w = 16;
    cfg_src_h = 128;
    cfg_src_x = 32;
    random_overlay(4);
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
    check(tbuf_bank_free == 2'b11 && tbuf_bank_full == 2'b00 && tbuf_ovl_bank_full == 2'b00,
          "banks not FREE in reset");
    check(tbw_wr_en == '0 && !tbw_wr_layer && !tbw_beat_done && !tbuf_band_done,
          "activity in reset");
    rst_n = 1'b1;
    #0;
    check(!tbw_beat_ready, "tbw_beat_ready high in the first cycle after reset");
    @(negedge clk);
    check(tbw_beat_ready, "tbw_beat_ready low after reset");
    flight.delete();
    flight_next.delete();
    req_list.delete();
    reads[0].delete();
    reads[1].delete();
    band_index = '{-1, -1};
    @(negedge clk);
  endtask

  // MAIN
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    seed_mix = seed * 32'h01000193;
    process::self().srandom(seed);
    done_delay = '{default: 1000};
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
    cfg_ovl_en = 1'b0;
    cfg_ovl_fmt = AJG_FMT_ARGB8888;
    cfg_ovl_layout = AJG_LAYOUT_LINEAR;
    cfg_ovl_crop_x = '0;
    cfg_ovl_crop_y = '0;
    cfg_ovl_crop_w = '0;
    cfg_ovl_crop_h = '0;
    cfg_ovl_dx = '0;
    cfg_ovl_dy = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    learn_bank(0, 250);
    learn_bank(1, 251);

    // Every combination meets every shift mode and every orientation once in
    // 64 iterations.
    for (int i = 0; i < ITERATIONS; i++) begin
      random_config(i % 16, (i / 16) % 4, (i + i / 16) % 4, (i / 16 + i / 4) % 4);
      random_overlay(i);
      fill_and_check(2 * i);
      $display("iteration %0d: fmt %0d layout %0d rot %0d mirror %0d crop %0d,%0d %0dx%0d done", i,
               cfg_fmt, cfg_layout, cfg_rot, cfg_mirror, cfg_src_x, cfg_src_y, cfg_src_w,
               cfg_src_h);
      $display("  shifts of banks 0 and 1: %0d,%0d %0d,%0d", shift_x[0], shift_y[0], shift_x[1],
               shift_y[1]);
      if (cfg_ovl_en) begin
        $display("  overlay fmt %0d layout %0d rectangle %0d,%0d %0dx%0d source %0d,%0d %s",
                 cfg_ovl_fmt, cfg_ovl_layout, ovl_x, ovl_y, ovl_w, ovl_h, ovl_src_x, ovl_src_y,
                 $sformatf("offset %0d,%0d", $signed(cfg_ovl_dx), $signed(cfg_ovl_dy)));
      end
    end

    abort_scenario();
    $display("abort and drain done");
    for (int layer = 0; layer < 2; layer++) begin
      shadow[layer][0].delete();
      shadow[layer][1].delete();
    end
    reset_scenario();
    random_config(7, 3, 1, $urandom_range(0, 3));
    random_overlay(1);
    fill_and_check(200);
    random_config(15, 3, 3, $urandom_range(0, 3));
    random_overlay(2);
    fill_and_check(202);
    $display("reset under traffic done");

    // Every overlay format, layout and orientation placed words, and every
    // release order ran.
    begin
      int by_fmt[3];
      int by_layout[2];
      int by_orient[4][2];
      by_fmt = '{default: 0};
      by_layout = '{default: 0};
      by_orient = '{default: 0};
      foreach (ovl_seen[f, l, r, m]) begin
        by_fmt[f] += ovl_seen[f][l][r][m];
        by_layout[l] += ovl_seen[f][l][r][m];
        by_orient[r][m] += ovl_seen[f][l][r][m];
      end
      foreach (by_fmt[f]) check(by_fmt[f] != 0, $sformatf("no overlay band of OVL_FMT %0d", f));
      foreach (by_layout[l]) begin
        check(by_layout[l] != 0, $sformatf("no overlay band of OVL_LAYOUT %0d", l));
      end
      foreach (by_orient[r, m]) begin
        check(by_orient[r][m] != 0, $sformatf("no overlay band at ROT %0d MIRROR %0d", r, m));
      end
    end
    foreach (release_seen[k])
    check(release_seen[k] != 0, $sformatf("release order %0d not run", k));

    $display("band done after the last beat is offered, cycles by FMT 0 to 4: %0d %0d %0d %0d %0d",
             done_delay[0], done_delay[1], done_delay[2], done_delay[3], done_delay[4]);
    $display("  and after an overlay beat, by OVL_FMT 0 to 2: %0d %0d %0d", done_delay[5],
             done_delay[6], done_delay[7]);
    $display("overlay words %0d in %0d beats, release orders %0d %0d %0d %0d %0d", ovl_words,
             ovl_beats, release_seen[0], release_seen[1], release_seen[2], release_seen[3],
             release_seen[4]);
    $display("beats starting before the unshifted source origin: %0d", edge_beats);
    $display(
        "header reads %0d, compressed blocks %0d, by coded length 1 to 7: %0d %0d %0d %0d %0d %0d %0d",
        header_reads, block_reads, block_codes[0], block_codes[1], block_codes[2], block_codes[3],
        block_codes[4], block_codes[5], block_codes[6]);
    check(header_reads != 0 && block_reads != 0, "no header read or compressed block taken");
    if (errors == 0) $display("PASS tb_tbuf seed %0d", seed);
    else $error("FAIL tb_tbuf seed %0d: %0d errors", seed, errors);
    $finish;
  end

  initial begin
    #(2 * TIMEOUT * 1000);
    $error("timeout");
    $finish;
  end

endmodule
