// Proof harness for the skewed bank mapping of ajg_tbw
module ajg_tbw_formal (
    input logic clk,
    input logic rst_n,
    input logic [2:0] cfg_fmt,
    input logic cfg_layout,
    input logic [1:0] cfg_rot,
    input logic cfg_mirror,
    input logic [12:0] cfg_src_x,
    input logic [12:0] cfg_src_y,
    input logic [12:0] cfg_src_w,
    input logic [12:0] cfg_src_h,
    input logic cfg_ovl_en,
    input logic [2:0] cfg_ovl_fmt,
    input logic cfg_ovl_layout,
    input logic [12:0] cfg_ovl_crop_x,
    input logic [12:0] cfg_ovl_crop_y,
    input logic [12:0] cfg_ovl_crop_w,
    input logic [12:0] cfg_ovl_crop_h,
    input logic [14:0] cfg_ovl_dx,
    input logic [14:0] cfg_ovl_dy,
    input logic dec_beat_valid,
    input logic [255:0] dec_beat_data,
    input logic [2:0] dec_beat_index,
    input logic dec_beat_bank,
    input logic dec_beat_plane,
    input logic [12:0] dec_beat_x,
    input logic [12:0] dec_beat_y,
    input logic [8:0] dec_beat_group,
    input logic dec_beat_layer,
    input logic [1:0] band_load,
    input logic [13:0] load_dx,
    input logic [13:0] load_dy,
    input logic [8:0] load_group,
    input logic watch_pick,
    input logic [2:0] watch_lane,
    input logic [2:0] lane_pick
);

  `include "ajg_defs.vh"

  parameter MAX_LINE = 16;
  parameter PLANAR = 0;  // NV12 and P010 instead of the RGB formats
  parameter OVERLAY_BEATS = 1;  // 0: base beats only
  parameter TRANSPOSED = -1;  // 0: ROT 0 and 180 only, 1: ROT 90 and 270 only, -1: any

  localparam SB_AW = $clog2(2 * MAX_LINE);
  localparam LANES = AJG_SUBBANKS;
  localparam LATENCY = 4;  // scatter cycle to write port
  localparam W = 18;  // wide enough for any position, shift, offset or difference
  localparam SHIFT_W = 14;
  localparam PS = ((MAX_LINE / 2 + 1 + 7) / 8) * 8;  // pair stride of the two-plane regions

  wire cfg_transposed = cfg_rot[0];

  logic tbw_beat_ready;
  logic tbw_wr_bank;
  logic tbw_wr_layer;
  logic [AJG_SUBBANKS-1:0] tbw_wr_en;
  logic [AJG_SUBBANKS*SB_AW-1:0] tbw_wr_addr;
  logic [AJG_SUBBANKS*AJG_WORD_W-1:0] tbw_wr_data;
  logic tbw_beat_done;
  logic tbw_beat_bank;
  logic [1:0][SHIFT_W-1:0] bank_dx_q;
  logic [1:0][SHIFT_W-1:0] bank_dy_q;

  // UNIT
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
      .dec_beat_resp (2'b00),
      .dec_beat_index(dec_beat_index),
      .dec_beat_bank (dec_beat_bank),
      .dec_beat_plane(dec_beat_plane),
      .dec_beat_x    (dec_beat_x),
      .dec_beat_y    (dec_beat_y),
      .dec_beat_group(dec_beat_group),
      .dec_beat_layer(dec_beat_layer),
      .walk_bank_dx  (bank_dx_q),
      .walk_bank_dy  (bank_dy_q),
      .tbw_wr_bank   (tbw_wr_bank),
      .tbw_wr_layer  (tbw_wr_layer),
      .tbw_wr_en     (tbw_wr_en),
      .tbw_wr_addr   (tbw_wr_addr),
      .tbw_wr_data   (tbw_wr_data),
      .tbw_beat_done (tbw_beat_done),
      .tbw_beat_bank (tbw_beat_bank)
  );

  logic started_q = 1'b0;
  always_ff @(posedge clk) started_q <= 1'b1;
  always_comb if (!started_q) assume (!rst_n);

  // FRAME SETTINGS
  // The active copy is static within a frame, and the proof holds one frame.
  wire rgb = cfg_fmt == AJG_FMT_RGB565 || cfg_fmt == AJG_FMT_ARGB8888 ||
      cfg_fmt == AJG_FMT_ARGB2101010;
  wire planar = cfg_fmt == AJG_FMT_NV12 || cfg_fmt == AJG_FMT_P010;
  wire two_cycle = cfg_fmt == AJG_FMT_RGB565 || cfg_fmt == AJG_FMT_NV12;
  wire [W-1:0] out_w = cfg_transposed ? W'(cfg_src_h) : W'(cfg_src_w);
  wire [W-1:0] out_h = cfg_transposed ? W'(cfg_src_w) : W'(cfg_src_h);

  logic [2:0] fmt_p;
  logic layout_p;
  logic [1:0] rot_p;
  logic mirror_p;
  logic [3:0][12:0] src_p;
  logic [5:0] ovl_p;
  logic [3:0][12:0] ovl_crop_p;
  logic [1:0][14:0] ovl_offset_p;
  always_ff @(posedge clk) begin
    fmt_p <= cfg_fmt;
    layout_p <= cfg_layout;
    rot_p <= cfg_rot;
    mirror_p <= cfg_mirror;
    src_p <= {cfg_src_h, cfg_src_w, cfg_src_y, cfg_src_x};
    ovl_p <= {1'b0, cfg_ovl_en, cfg_ovl_fmt, cfg_ovl_layout};
    ovl_crop_p <= {cfg_ovl_crop_h, cfg_ovl_crop_w, cfg_ovl_crop_y, cfg_ovl_crop_x};
    ovl_offset_p <= {cfg_ovl_dy, cfg_ovl_dx};
  end

  // The footprint lies in the base crop, because the rectangle lies in the
  // window, and moved by the offset it lies in the overlay's 13-bit source
  // coordinates, as the commit checks require.
  wire [W-1:0] ovl_dx = W'($signed(cfg_ovl_dx));
  wire [W-1:0] ovl_dy = W'($signed(cfg_ovl_dy));
  wire [W-1:0] ovl_src_x = W'(cfg_ovl_crop_x) + ovl_dx;
  wire [W-1:0] ovl_src_y = W'(cfg_ovl_crop_y) + ovl_dy;

  always_comb begin
    if (started_q) begin
      assume (cfg_fmt == fmt_p && cfg_layout == layout_p && cfg_rot == rot_p &&
              cfg_mirror == mirror_p);
      assume (cfg_src_x == src_p[0] && cfg_src_y == src_p[1] && cfg_src_w == src_p[2] &&
              cfg_src_h == src_p[3]);
    end
    if (started_q) begin
      assume (ovl_p == {1'b0, cfg_ovl_en, cfg_ovl_fmt, cfg_ovl_layout});
      assume (ovl_crop_p == {cfg_ovl_crop_h, cfg_ovl_crop_w, cfg_ovl_crop_y, cfg_ovl_crop_x});
      assume (ovl_offset_p == {cfg_ovl_dy, cfg_ovl_dx});
    end
    if (PLANAR != 0)
      assume (planar);
      else assume (rgb);

    // The orientation is static, so tasks that split it between them cover
    // every frame together.
    if (TRANSPOSED >= 0) assume (cfg_transposed == TRANSPOSED[0]);

    assume (out_w != 0 && !out_w[0] && out_w <= MAX_LINE && out_h != 0);
    assume (W'(cfg_src_x) + W'(cfg_src_w) <= 8192 && W'(cfg_src_y) + W'(cfg_src_h) <= 8192);
    assume (cfg_ovl_fmt == AJG_FMT_RGB565 || cfg_ovl_fmt == AJG_FMT_ARGB8888 ||
            cfg_ovl_fmt == AJG_FMT_ARGB2101010);
    assume (cfg_ovl_crop_w != 0 && cfg_ovl_crop_h != 0);
    assume (cfg_ovl_crop_x >= cfg_src_x && cfg_ovl_crop_y >= cfg_src_y);
    assume (W'(cfg_ovl_crop_x) + W'(cfg_ovl_crop_w) <= W'(cfg_src_x) + W'(cfg_src_w));
    assume (W'(cfg_ovl_crop_y) + W'(cfg_ovl_crop_h) <= W'(cfg_src_y) + W'(cfg_src_h));
    assume (!ovl_src_x[W-1] && !ovl_src_y[W-1]);
    assume (ovl_src_x + W'(cfg_ovl_crop_w) <= 8192 && ovl_src_y + W'(cfg_ovl_crop_h) <= 8192);
  end

  // BEAT LAYER
  // A beat is placed as an overlay beat when it carries the overlay layer
  // while the overlay is enabled, and then has the overlay's format and
  // layout.
  wire overlay = cfg_ovl_en && dec_beat_layer;

  always_comb if (OVERLAY_BEATS == 0) assume (!overlay);
  wire beat_two_cycle = overlay ? cfg_ovl_fmt == AJG_FMT_RGB565 : two_cycle;
  wire beat_layout = overlay ? cfg_ovl_layout : cfg_layout;
  wire [2:0] ovl_skew = cfg_ovl_layout == AJG_LAYOUT_LINEAR ? (cfg_transposed ? 3'd1 : 3'd0) :
      (cfg_transposed ? 3'd2 : 3'd4);

  // SCATTER CYCLES
  // tbw runs from the second cycle after reset, and a beat of RGB565 or
  // NV12 takes two scatter cycles while the beat is held.
  logic run_q;
  logic half_q;
  wire scatter = dec_beat_valid && run_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q  <= 1'b0;
      half_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
      if (scatter) half_q <= beat_two_cycle && !half_q;
    end
  end

  logic beat_held_q;
  logic [255:0] data_p;
  logic [2:0] index_p;
  logic bank_p;
  logic plane_p;
  logic [12:0] x_p;
  logic [12:0] y_p;
  logic [8:0] group_p;
  logic layer_p;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) beat_held_q <= 1'b0;
    else beat_held_q <= dec_beat_valid && !tbw_beat_ready;
  end

  always_ff @(posedge clk) begin
    data_p  <= dec_beat_data;
    index_p <= dec_beat_index;
    bank_p  <= dec_beat_bank;
    plane_p <= dec_beat_plane;
    x_p     <= dec_beat_x;
    y_p     <= dec_beat_y;
    group_p <= dec_beat_group;
    layer_p <= dec_beat_layer;
  end

  // ELEMENT SIZES
  // log2 of the element bytes of a plane, from the memory format table
  function automatic logic [1:0] size_log2(input logic plane);
    if (overlay) return cfg_ovl_fmt == AJG_FMT_RGB565 ? 2'd1 : 2'd2;
    case (cfg_fmt)
      AJG_FMT_RGB565: return 2'd1;
      AJG_FMT_NV12: return plane ? 2'd1 : 2'd0;
      AJG_FMT_P010: return plane ? 2'd2 : 2'd1;
      default: return 2'd2;
    endcase
  endfunction

  // BEAT RULES
  // A LINEAR request starts on a 32-byte block. A TILE32 request starts on
  // a micro-tile (two of 1-byte elements) and stays in one micro-tile row of
  // one tile, as the walker issues them.
  wire  [  1:0] beat_size = size_log2(dec_beat_plane);
  wire  [W-1:0] tile_col = W'(dec_beat_x[4:0]);
  logic [W-1:0] tile_run;  // first column of the beat in the request, plus its width
  always_comb begin
    case (beat_size)
      2'd0: tile_run = 8 * W'(dec_beat_index) + 8;
      2'd1: tile_run = 4 * W'(dec_beat_index) + 4;
      default: tile_run = 4 * W'(dec_beat_index[2:1]) + 4;
    endcase
  end

  always_comb begin
    if (rst_n && beat_held_q) begin
      assume (dec_beat_valid && dec_beat_data == data_p && dec_beat_index == index_p &&
              dec_beat_bank == bank_p && dec_beat_plane == plane_p && dec_beat_x == x_p &&
              dec_beat_y == y_p && dec_beat_group == group_p && dec_beat_layer == layer_p);
    end
    if (beat_layout == AJG_LAYOUT_LINEAR) begin
      case (beat_size)
        2'd0: assume (dec_beat_x[4:0] == 0);
        2'd1: assume (dec_beat_x[3:0] == 0);
        default: assume (dec_beat_x[2:0] == 0);
      endcase
    end else begin
      assume (dec_beat_x[1:0] == 0 && dec_beat_y[1:0] == 0 && tile_col + tile_run <= 32);
      if (beat_size == 2'd0) assume (!dec_beat_x[2]);
    end
  end

  // ELEMENT POSITIONS
  // Each word of the scatter cycle is placed from the byte it starts at and
  // the surface layout, independently of the unit's own arithmetic. A luma
  // word of a two-plane format holds two samples, and its position is that
  // of the even one. The word then goes where its unshifted position, the
  // fetched one less the band's shift, would go.
  wire pair = planar && !dec_beat_plane && !overlay;

  // Chroma moves by half the luma shift, exactly, since two-plane shifts are
  // even.
  function automatic logic [W-1:0] shift_of(input logic [SHIFT_W-1:0] value, input logic plane);
    logic [W-1:0] wide;
    wide = W'($signed(value));
    return plane ? {wide[W-1], wide[W-1:1]} : wide;
  endfunction

  // An overlay beat takes the offset in place of its bank's shift.
  wire [W-1:0] shift_x = overlay ? ovl_dx : shift_of(bank_dx_q[dec_beat_bank], dec_beat_plane);
  wire [W-1:0] shift_y = overlay ? ovl_dy : shift_of(bank_dy_q[dec_beat_bank], dec_beat_plane);
  logic [LANES-1:0][13:0] x_pos;
  logic [LANES-1:0][13:0] y_pos;
  logic [LANES-1:0][AJG_WORD_W-1:0] word;

  always_comb begin
    for (int j = 0; j < LANES; j++) begin
      logic [W-1:0] first_byte;
      logic [W-1:0] offset;
      logic [W-1:0] in_micro;
      logic [W-1:0] element;
      logic [W-1:0] x;
      logic [W-1:0] y;
      logic [ 15:0] bytes;

      first_byte = beat_two_cycle ? 16 * W'(half_q) + 2 * W'(j) : 4 * W'(j);
      offset = 32 * W'(dec_beat_index) + first_byte;
      if (beat_layout == AJG_LAYOUT_LINEAR) begin
        x = W'(dec_beat_x) + (offset >> beat_size);
        y = W'(dec_beat_y);
      end else begin
        in_micro = offset & ((W'(16) << beat_size) - 1);
        element = in_micro >> beat_size;
        x = W'(dec_beat_x) + 4 * (offset >> (4 + beat_size)) + W'(element[1:0]);
        y = W'(dec_beat_y) + W'(element[3:2]);
      end
      x_pos[j] = x[13:0];
      y_pos[j] = y[13:0];

      bytes = dec_beat_data[8*first_byte+:16];
      if (!beat_two_cycle) word[j] = dec_beat_data[32*j+:32];
      else if (pair) word[j] = {8'd0, bytes[15:8], 8'd0, bytes[7:0]};
      else word[j] = {16'd0, bytes};
    end
  end

  // WORD LOCATIONS
  // RGB words take u from the orientation table and (l, u) from the bank
  // mapping table. Two-plane words take their region line and position
  // from the region table, and their skew from the scatter table.
  wire u_down = (cfg_rot == AJG_ROT_0 && cfg_mirror) || cfg_rot == AJG_ROT_90 ||
      (cfg_rot == AJG_ROT_180 && !cfg_mirror);
  wire [2:0] skew = cfg_layout == AJG_LAYOUT_LINEAR ? (cfg_transposed ? 3'd1 : 3'd0) :
      (cfg_transposed ? 3'd2 : 3'd4);
  wire [2:0] luma_skew = cfg_layout == AJG_LAYOUT_LINEAR ? (cfg_transposed ? 3'd1 : 3'd0) :
      (cfg_transposed ? 3'd4 : 3'd2);
  wire [W-1:0] chroma_x_lo = W'(cfg_src_x) >> 1;
  wire [W-1:0] chroma_x_hi = (W'(cfg_src_x) + W'(cfg_src_w) - 1) >> 1;
  wire [W-1:0] chroma_y_lo = W'(cfg_src_y) >> 1;
  wire [W-1:0] chroma_y_hi = (W'(cfg_src_y) + W'(cfg_src_h) - 1) >> 1;

  typedef struct packed {
    logic keep;
    logic group_hit;
    logic [W-1:0] u;
    logic [W-1:0] line;
    logic [W-1:0] line_base;
    logic [2:0] sub_bank;
    logic [SB_AW-1:0] address;
  } place_t;

  // A fetched position is measured from the band's shifted crop origin and
  // shifted first band coordinate, as the interface specification words the
  // shift. The differences wrap, so a position before the origin compares
  // as far beyond the crop. An overlay element is measured from the
  // footprint moved by the offset, and goes to the word of the base layer
  // position that it covers, by the RGB row of the bank mapping table for
  // the overlay's layout.
  function automatic place_t place(input logic [W-1:0] x, input logic [W-1:0] y,
                                   input logic [W-1:0] dx, input logic [W-1:0] dy,
                                   input logic [8:0] group, input logic plane, input logic ovl);
    logic [W-1:0] first_x;
    logic [W-1:0] first_y;
    logic [W-1:0] column;
    logic [W-1:0] row;
    logic [W-1:0] pair_column;  // column of the pair's odd sample
    logic [W-1:0] band_offset;
    logic [W-1:0] u_first;
    logic [W-1:0] u_last;
    logic [W-1:0] word_index;
    logic [W-1:0] along;  // fetched position along the window line
    logic [2:0] a;
    place_t result;

    if (PLANAR != 0 && planar && plane && !ovl) begin
      first_x = chroma_x_lo + dx;
      first_y = chroma_y_lo + dy;
      band_offset = (cfg_transposed ? x : y) - (8 * W'(group) + (cfg_transposed ? dx : dy));
    end else begin
      first_x = (ovl ? W'(cfg_ovl_crop_x) : W'(cfg_src_x)) + dx;
      first_y = (ovl ? W'(cfg_ovl_crop_y) : W'(cfg_src_y)) + dy;
      band_offset = (cfg_transposed ? x : y) - (16 * W'(group) + (cfg_transposed ? dx : dy));
    end
    column = x - first_x;
    row = y - first_y;
    pair_column = column + 1;

    // RGB words of either layer count u from the base crop. The two-plane
    // rows are left out of the RGB proof.
    if (ovl || PLANAR == 0 || !planar) begin
      u_first = cfg_transposed ? W'(cfg_src_y) : W'(cfg_src_x);
      u_last  = u_first + out_w - 1;
      along   = cfg_transposed ? y : x;
      if (u_down) result.u = (u_last + (cfg_transposed ? dy : dx)) - along;
      else result.u = along - (u_first + (cfg_transposed ? dy : dx));
      result.line = W'(band_offset[3:0]);
      result.group_hit = band_offset[W-1:4] == 0;
      result.keep = (ovl || !plane) && column < (ovl ? W'(cfg_ovl_crop_w) : W'(cfg_src_w)) &&
          row < (ovl ? W'(cfg_ovl_crop_h) : W'(cfg_src_h)) && result.group_hit;
      result.line_base = result.line * MAX_LINE;
      a = ovl ? ovl_skew : skew;
    end else if (!plane) begin
      if (cfg_transposed) result.u = row;
      else result.u = (x >> 1) - ((W'(cfg_src_x) >> 1) + {dx[W-1], dx[W-1:1]});
      result.line = cfg_transposed ? W'(band_offset[3:1]) : W'(band_offset[3:0]);
      result.group_hit = band_offset[W-1:4] == 0;
      result.keep = row < W'(cfg_src_h) && pair_column <= W'(cfg_src_w) && result.group_hit;
      result.line_base = result.line * (cfg_transposed ? MAX_LINE : PS);
      a = luma_skew;
    end else begin
      result.u = cfg_transposed ? row : column;
      result.line = band_offset + 1;
      result.group_hit = result.line >= W'(cfg_transposed) && result.line <= 9;
      result.keep = column <= chroma_x_hi - chroma_x_lo && row <= chroma_y_hi - chroma_y_lo &&
          result.group_hit;
      result.line_base = 16 * PS + result.line * PS;
      a = skew;
    end
    result.sub_bank = 3'(result.u + W'(a) * result.line);
    word_index = result.line_base + result.u;
    result.address = SB_AW'(word_index[W-1:3]);
    return result;
  endfunction

  // The mapping itself puts the eight words of a scatter cycle on distinct
  // sub-banks, whether or not they are kept.
  logic mapping_clash;
  always_comb begin
    mapping_clash = 1'b0;
    for (int i = 0; i < LANES; i++) begin
      for (int j = i + 1; j < LANES; j++) begin
        if (place(
                W'(x_pos[i]),
                W'(y_pos[i]),
                shift_x,
                shift_y,
                dec_beat_group,
                dec_beat_plane,
                overlay
            ).sub_bank == place(
                W'(x_pos[j]),
                W'(y_pos[j]),
                shift_x,
                shift_y,
                dec_beat_group,
                dec_beat_plane,
                overlay
            ).sub_bank)
          mapping_clash = 1'b1;
      end
    end
  end

  always_comb if (rst_n && scatter) a_mapping_distinct : assert (!mapping_clash);

  // ELEMENTS ON THEIR WAY TO THE WRITE PORT
  logic [LATENCY-1:0] valid_d;
  logic [LATENCY-1:0] done_d;
  logic [LATENCY-1:0] bank_d;
  logic [LATENCY-1:0] plane_d;  // an overlay beat has no plane
  logic [LATENCY-1:0] layer_d;  // placed as an overlay beat
  logic [LATENCY-1:0][8:0] group_d;
  logic [LATENCY-1:0][LANES-1:0][13:0] x_d;  // fetched positions
  logic [LATENCY-1:0][LANES-1:0][13:0] y_d;
  logic [LATENCY-1:0][W-1:0] shift_x_d;
  logic [LATENCY-1:0][W-1:0] shift_y_d;
  logic [LATENCY-1:0][LANES-1:0][AJG_WORD_W-1:0] word_d;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_d <= '0;
      done_d  <= '0;
    end else begin
      valid_d <= {valid_d[LATENCY-2:0], scatter};
      done_d  <= {done_d[LATENCY-2:0], scatter && (!beat_two_cycle || half_q)};
    end
  end

  always_ff @(posedge clk) begin
    bank_d    <= {bank_d[LATENCY-2:0], dec_beat_bank};
    plane_d   <= {plane_d[LATENCY-2:0], dec_beat_plane && !overlay};
    layer_d   <= {layer_d[LATENCY-2:0], overlay};
    group_d   <= {group_d[LATENCY-2:0], dec_beat_group};
    x_d       <= {x_d[LATENCY-2:0], x_pos};
    y_d       <= {y_d[LATENCY-2:0], y_pos};
    shift_x_d <= {shift_x_d[LATENCY-2:0], shift_x};
    shift_y_d <= {shift_y_d[LATENCY-2:0], shift_y};
    word_d    <= {word_d[LATENCY-2:0], word};
  end

  // BANDS
  // A band loads its shift and group into a bank while no beat of that bank
  // is offered or in the unit, as the walker does at band start. Every beat
  // carries the group of its bank's band.
  logic [1:0][8:0] bank_group_q;
  logic [1:0] busy;
  always_comb begin
    for (int k = 0; k < 2; k++) begin
      busy[k] = dec_beat_valid && dec_beat_bank == 1'(k);
      for (int s = 0; s < LATENCY; s++) busy[k] |= valid_d[s] && bank_d[s] == 1'(k);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_dx_q <= '0;
      bank_dy_q <= '0;
      bank_group_q <= '0;
    end else begin
      for (int k = 0; k < 2; k++) begin
        if (band_load[k]) begin
          bank_dx_q[k] <= load_dx;
          bank_dy_q[k] <= load_dy;
          bank_group_q[k] <= load_group;
        end
      end
    end
  end

  always_comb begin
    for (int k = 0; k < 2; k++) if (band_load[k]) assume (!busy[k]);
    if (planar && band_load != 0) assume (!load_dx[0] && !load_dy[0]);
    if (dec_beat_valid) assume (dec_beat_group == bank_group_q[dec_beat_bank]);
  end

  // Placement of every lane at every stage
  place_t [LATENCY-1:0][LANES-1:0] placed;
  logic   [LATENCY-1:0][LANES-1:0] kept_lane;
  always_comb begin
    for (int s = 0; s < LATENCY; s++) begin
      for (int j = 0; j < LANES; j++) begin
        placed[s][j] = place(
          W'(x_d[s][j]),
          W'(y_d[s][j]),
          shift_x_d[s],
          shift_y_d[s],
          group_d[s],
          plane_d[s],
          layer_d[s]
        );
        kept_lane[s][j] = valid_d[s] && placed[s][j].keep;
      end
    end
  end

  // CHECKS AT THE WRITE PORT
  wire [LANES-1:0] keep_out = kept_lane[LATENCY-1];
  logic [3:0] kept;
  always_comb begin
    kept = '0;
    for (int j = 0; j < LANES; j++) kept += 4'(keep_out[j]);
  end

  always_comb begin
    if (rst_n) begin
      a_run : assert (u_tbw.tbw_run_q == run_q);
      a_half : assert (u_tbw.tbw_half_q == half_q);
      a_ready : assert (tbw_beat_ready == (run_q && (!beat_two_cycle || half_q)));
      a_no_conflict : assert ($countones(tbw_wr_en) == kept);
      a_beat_done : assert (tbw_beat_done == done_d[LATENCY-1]);
      if (tbw_beat_done || |tbw_wr_en) a_beat_bank : assert (tbw_wr_bank == bank_d[LATENCY-1]);
      if (tbw_beat_done || |tbw_wr_en) a_beat_layer : assert (tbw_wr_layer == layer_d[LATENCY-1]);
    end
  end

  // One lane, picked in the reset cycle, stands for every lane.
  logic [2:0] lane;
  always_ff @(posedge clk) if (!started_q) lane <= lane_pick;

  // REACHABILITY
  always_comb begin
    if (rst_n) begin
      c_full_scatter :
      cover (kept == 8 && !two_cycle && !plane_d[LATENCY-1] && !layer_d[LATENCY-1]);
      c_full_half_scatter :
      cover (kept == 8 && two_cycle && !plane_d[LATENCY-1] && !layer_d[LATENCY-1]);
      c_full_overlay : cover (kept == 8 && layer_d[LATENCY-1] && cfg_ovl_fmt != AJG_FMT_RGB565);
      c_full_half_overlay :
      cover (kept == 8 && layer_d[LATENCY-1] && cfg_ovl_fmt == AJG_FMT_RGB565);
      c_beat_done : cover (tbw_beat_done && tbw_wr_en != 0);
      if (PLANAR != 0) begin
        c_full_chroma : cover (kept == 8 && plane_d[LATENCY-1]);
        c_chroma_top :
        cover (kept_lane[LATENCY-1][lane] && plane_d[LATENCY-1] &&
                              placed[LATENCY-1][lane].line == 0);
        c_chroma_bottom :
        cover (kept_lane[LATENCY-1][lane] && plane_d[LATENCY-1] &&
                                 placed[LATENCY-1][lane].line == 9);
      end
    end
  end

  wire [2:0] lane_sub_bank = placed[LATENCY-1][lane].sub_bank;

  always_comb begin
    if (rst_n && keep_out[lane]) begin
      a_lane_sub_bank : assert (tbw_wr_en[lane_sub_bank]);
      a_lane_address :
      assert (tbw_wr_addr[lane_sub_bank*SB_AW+:SB_AW] == placed[LATENCY-1][lane].address);
      a_lane_word :
      assert (tbw_wr_data[lane_sub_bank*AJG_WORD_W+:AJG_WORD_W] == word_d[LATENCY-1][lane]);
    end
  end

  // ONE ELEMENT A WORD
  // A kept word of any lane, picked while no word is watched, is followed
  // until its bank loads the next band. Any later write of that band to the
  // same sub-bank and address must carry the same source element, which a
  // block read twice may give.
  logic watch_q;
  logic watch_bank_q;
  logic watch_plane_q;
  logic watch_layer_q;
  logic [2:0] watch_sub_bank_q;
  logic [SB_AW-1:0] watch_address_q;
  logic [13:0] watch_x_q;
  logic [13:0] watch_y_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) watch_q <= 1'b0;
    else if (watch_q) watch_q <= !band_load[watch_bank_q];
    else watch_q <= watch_pick && keep_out[watch_lane];
  end

  always_ff @(posedge clk) begin
    if (!watch_q) begin
      watch_bank_q <= bank_d[LATENCY-1];
      watch_plane_q <= plane_d[LATENCY-1];
      watch_layer_q <= layer_d[LATENCY-1];
      watch_sub_bank_q <= placed[LATENCY-1][watch_lane].sub_bank;
      watch_address_q <= placed[LATENCY-1][watch_lane].address;
      watch_x_q <= x_d[LATENCY-1][watch_lane];
      watch_y_q <= y_d[LATENCY-1][watch_lane];
    end
  end

  // The watched word placed again with its band's shift and group, for the
  // induction
  wire [W-1:0] watch_dx = watch_layer_q ? ovl_dx : shift_of(bank_dx_q[watch_bank_q], watch_plane_q);
  wire [W-1:0] watch_dy = watch_layer_q ? ovl_dy : shift_of(bank_dy_q[watch_bank_q], watch_plane_q);
  place_t watch_place;
  always_comb begin
    watch_place = place(
      W'(watch_x_q),
      W'(watch_y_q),
      watch_dx,
      watch_dy,
      bank_group_q[watch_bank_q],
      watch_plane_q,
      watch_layer_q
    );
  end

  wire [SB_AW-1:0] lane_address = tbw_wr_addr[lane_sub_bank*SB_AW+:SB_AW];
  wire watch_hit = watch_q && keep_out[lane] && tbw_wr_bank == watch_bank_q &&
      tbw_wr_layer == watch_layer_q && lane_sub_bank == watch_sub_bank_q &&
      lane_address == watch_address_q;

  always_comb begin
    if (rst_n && watch_hit) begin
      a_word_once :
      assert (x_d[LATENCY-1][lane] == watch_x_q && y_d[LATENCY-1][lane] == watch_y_q &&
              plane_d[LATENCY-1] == watch_plane_q && layer_d[LATENCY-1] == watch_layer_q);
    end
  end

  // SHIFT REACHABILITY
  logic negative_lane;  // a lane whose unshifted column is negative
  always_comb begin
    negative_lane = 1'b0;
    for (int j = 0; j < LANES; j++) begin
      logic [W-1:0] column;
      column = W'(x_d[LATENCY-1][j]) - shift_x_d[LATENCY-1];
      negative_lane |= column[W-1];
    end
  end

  always_comb begin
    if (rst_n) begin
      c_word_again : cover (watch_hit);
      c_source_edge : cover (kept != 0 && valid_d[LATENCY-1] && negative_lane);
      c_shifted_both :
      cover (kept == 8 && !layer_d[LATENCY-1] && shift_x_d[LATENCY-1] != 0 &&
             shift_y_d[LATENCY-1] != 0);
      c_overlay_offset_edge :
      cover (kept != 0 && valid_d[LATENCY-1] && layer_d[LATENCY-1] && negative_lane &&
             shift_y_d[LATENCY-1] != 0);
      if (PLANAR != 0)
        c_shifted_chroma :
        cover (kept != 0 && plane_d[LATENCY-1] && shift_x_d[LATENCY-1] != 0 &&
               shift_y_d[LATENCY-1] != 0);
    end
  end

  // INDUCTION HELPERS
  // Each pipeline stage of the unit is tied to the model, so that the proof
  // needs no long unrolling. They are proved like the checks.
  logic settled;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) settled <= 1'b0;
    else settled <= 1'b1;
  end

  // RGB formats have no plane 1, and its beats are dropped. Overlay beats
  // are always written.
  function automatic logic written(input logic plane, input logic ovl);
    return ovl || (rgb ? !plane : planar);
  endfunction

  wire [W-1:0] u_first = cfg_transposed ? W'(cfg_src_y) : W'(cfg_src_x);

  // Shifted bases of the beat in stage 1, from the unit's frame settings,
  // which h_cfg ties to the model. The shift along the line is halved for
  // luma pairs, whose positions count pairs.
  // An overlay beat's bases come from the footprint and the base crop.
  wire chroma_d0 = plane_d[0] && !layer_d[0];
  wire [W-1:0] shift_along_d0 = cfg_transposed ? shift_y_d[0] :
      (planar && !plane_d[0] && !layer_d[0]) ? {shift_x_d[0][W-1], shift_x_d[0][W-1:1]} :
      shift_x_d[0];
  wire [W-1:0] band_base_d0 = (chroma_d0 ? W'(8) : W'(16)) * W'(group_d[0]) +
      (cfg_transposed ? shift_x_d[0] : shift_y_d[0]);
  wire [W-1:0] origin_x_d0 = (layer_d[0] ? W'(cfg_ovl_crop_x) :
      W'(u_tbw.tbw_cfg_origin_x_q[plane_d[0]])) + shift_x_d[0];
  wire [W-1:0] origin_y_d0 = (layer_d[0] ? W'(cfg_ovl_crop_y) :
      W'(u_tbw.tbw_cfg_origin_y_q[plane_d[0]])) + shift_y_d[0];
  wire [W-1:0] u_zero_d0 = layer_d[0] ? (u_down ? u_first + out_w - 1 : u_first) :
      u_tbw.tbw_cfg_down_q ? W'(u_tbw.tbw_cfg_u_last_q) : W'(u_tbw.tbw_cfg_u_first_q[plane_d[0]]);
  wire [W-1:0] u_base_d0 = u_zero_d0 + shift_along_d0;
  wire [W-1:0] ovl_u_base = (u_down ? u_first + out_w - 1 : u_first) +
      (cfg_transposed ? ovl_dy : ovl_dx);
  wire [W-1:0] unit_band_base = W'($signed(u_tbw.tbw_band_base_s1));
  wire [W-1:0] unit_origin_x = W'($signed(u_tbw.tbw_origin_x_s1));
  wire [W-1:0] unit_origin_y = W'($signed(u_tbw.tbw_origin_y_s1));
  wire [W-1:0] unit_u_base = W'($signed(u_tbw.tbw_u_base_s1));
  wire [W-1:0] pairs_x = W'(cfg_src_w) + W'(cfg_src_x[0]);

  always_comb begin
    if (rst_n && settled) begin
      h_cfg :
      assert (u_tbw.tbw_cfg_two_cycle_q == two_cycle && u_tbw.tbw_cfg_rgb_q == rgb &&
                      u_tbw.tbw_cfg_planar_q == planar &&
                      u_tbw.tbw_cfg_down_q == (u_down && !planar) &&
                      u_tbw.tbw_cfg_skew_q == skew && u_tbw.tbw_cfg_luma_skew_q == luma_skew &&
                      W'(u_tbw.tbw_cfg_u_last_q) == u_first + out_w - 1);
      h_cfg_main :
      assert (W'(u_tbw.tbw_cfg_u_first_q[0]) ==
                           ((planar && !cfg_transposed) ? chroma_x_lo : u_first) &&
                           W'(u_tbw.tbw_cfg_origin_x_q[0]) ==
                           (planar ? chroma_x_lo * 2 : W'(cfg_src_x)) &&
                           u_tbw.tbw_cfg_origin_y_q[0] == cfg_src_y &&
                           W'(u_tbw.tbw_cfg_extent_x_q[0]) == (planar ? pairs_x : W'(cfg_src_w)) &&
                           W'(u_tbw.tbw_cfg_extent_y_q[0]) == W'(cfg_src_h));
      h_cfg_chroma :
      assert (W'(u_tbw.tbw_cfg_u_first_q[1]) ==
                             (cfg_transposed ? chroma_y_lo : chroma_x_lo) &&
                             W'(u_tbw.tbw_cfg_origin_x_q[1]) == chroma_x_lo &&
                             W'(u_tbw.tbw_cfg_origin_y_q[1]) == chroma_y_lo &&
                             W'(u_tbw.tbw_cfg_extent_x_q[1]) == chroma_x_hi - chroma_x_lo + 1 &&
                             W'(u_tbw.tbw_cfg_extent_y_q[1]) == chroma_y_hi - chroma_y_lo + 1);
      h_cfg_overlay :
      assert (u_tbw.g_ovl_cfg.tbw_cfg_ovl_en_q == cfg_ovl_en &&
              u_tbw.g_ovl_cfg.tbw_cfg_ovl_two_cycle_q == (cfg_ovl_fmt == AJG_FMT_RGB565) &&
              u_tbw.g_ovl_cfg.tbw_cfg_ovl_down_q == u_down &&
              u_tbw.g_ovl_cfg.tbw_cfg_ovl_skew_q == ovl_skew &&
              W'($signed(
          u_tbw.g_ovl_cfg.tbw_cfg_ovl_origin_x_q
      )) == ovl_src_x && W'($signed(
          u_tbw.g_ovl_cfg.tbw_cfg_ovl_origin_y_q
      )) == ovl_src_y && W'($signed(
          u_tbw.g_ovl_cfg.tbw_cfg_ovl_band_shift_q
      )) == (cfg_transposed ? ovl_dx : ovl_dy) && W'($signed(
          u_tbw.g_ovl_cfg.tbw_cfg_ovl_u_base_q
      )) == ovl_u_base && W'(u_tbw.g_ovl_cfg.tbw_cfg_ovl_extent_x_q) == W'(cfg_ovl_crop_w) &&
          W'(u_tbw.g_ovl_cfg.tbw_cfg_ovl_extent_y_q) == W'(cfg_ovl_crop_h));
    end
    if (rst_n && !settled) begin
      h_reset :
      assert (!u_tbw.tbw_run_q && !u_tbw.tbw_half_q && valid_d == 0 && u_tbw.tbw_select_s3[0] == 0);
    end
    if (rst_n && planar) begin
      h_even_shift :
      assert (!bank_dx_q[0][0] && !bank_dy_q[0][0] && !bank_dx_q[1][0] && !bank_dy_q[1][0]);
    end
    if (rst_n && watch_q) begin
      h_watch :
      assert (watch_place.keep && watch_place.sub_bank == watch_sub_bank_q &&
              watch_place.address == watch_address_q && watch_x_q < 14'd8448 &&
              watch_y_q < 14'd8448 && (!planar || watch_plane_q || watch_layer_q || !watch_x_q[0]) &&
              (!watch_layer_q || (OVERLAY_BEATS != 0 && cfg_ovl_en && !watch_plane_q)));
    end
    if (rst_n) begin
      h_valid :
      assert (u_tbw.tbw_valid_s1 == valid_d[0] && u_tbw.tbw_valid_s2 == valid_d[1] &&
                        u_tbw.tbw_valid_s3 == valid_d[2]);
      h_done :
      assert ((u_tbw.tbw_valid_s1 && u_tbw.tbw_last_s1) == done_d[0] &&
                       (u_tbw.tbw_valid_s2 && u_tbw.tbw_last_s2) == done_d[1] &&
                       (u_tbw.tbw_valid_s3 && u_tbw.tbw_last_s3) == done_d[2]);
      if (valid_d[0])
        h_s1_beat :
        assert (u_tbw.tbw_write_s1 == written(
            plane_d[0], layer_d[0]
        ) && u_tbw.tbw_chroma_s1 == chroma_d0 &&
            u_tbw.tbw_pair_s1 == (planar && !plane_d[0] && !layer_d[0]) &&
            u_tbw.tbw_bank_s1 == bank_d[0] && u_tbw.tbw_layer_s1 == layer_d[0]);
      if (valid_d[0])
        h_s1_bases :
        assert (unit_band_base == band_base_d0 && unit_origin_x == origin_x_d0 &&
                unit_origin_y == origin_y_d0 && unit_u_base == u_base_d0);
      if (valid_d[1])
        h_s2_beat :
        assert (u_tbw.tbw_write_s2 == written(
            plane_d[1], layer_d[1]
        ) && u_tbw.tbw_bank_s2 == bank_d[1] && u_tbw.tbw_layer_s2 == layer_d[1] && u_tbw.tbw_skew_s2
            == (layer_d[1] ? ovl_skew : (planar && !plane_d[1]) ? luma_skew : skew));
      if (valid_d[2])
        h_s3_beat : assert (u_tbw.tbw_bank_s3 == bank_d[2] && u_tbw.tbw_layer_s3 == layer_d[2]);
    end
  end

  for (genvar s = 0; s < LATENCY; s++) begin : g_stage_helpers
    logic clash;
    always_comb begin
      clash = 1'b0;
      for (int i = 0; i < LANES; i++) begin
        for (int j = i + 1; j < LANES; j++) begin
          if (placed[s][i].sub_bank == placed[s][j].sub_bank) clash = 1'b1;
        end
      end
      if (rst_n && valid_d[s]) h_distinct : assert (!clash);
    end

    // Positions stay below 8192 + 256, and luma pairs start on even columns.
    for (genvar j = 0; j < LANES; j++) begin : g_lane
      always_comb begin
        if (rst_n && valid_d[s]) begin
          h_range : assert (x_d[s][j] < 14'd8448 && y_d[s][j] < 14'd8448);
          h_layer : assert (!layer_d[s] || (OVERLAY_BEATS != 0 && cfg_ovl_en && !plane_d[s]));
          h_band :
          assert (shift_x_d[s] == (layer_d[s] ? ovl_dx : shift_of(
              bank_dx_q[bank_d[s]], plane_d[s]
          )) && shift_y_d[s] == (layer_d[s] ? ovl_dy : shift_of(
              bank_dy_q[bank_d[s]], plane_d[s]
          )) && group_d[s] == bank_group_q[bank_d[s]]);
          if (planar && !plane_d[s] && !layer_d[s]) h_pair_even : assert (!x_d[s][j][0]);
        end
      end
    end
  end

  for (genvar j = 0; j < LANES; j++) begin : g_lane_helpers
    always_comb begin
      if (rst_n && valid_d[0]) begin
        h_s1_lane :
        assert (u_tbw.tbw_x_s1[j] == x_d[0][j] && u_tbw.tbw_y_s1[j] == y_d[0][j] &&
                            u_tbw.tbw_data_s1[j] == word_d[0][j]);
      end
      if (rst_n && valid_d[1]) begin
        h_s2_lane :
        assert (u_tbw.tbw_data_s2[j] == word_d[1][j] && u_tbw.g_lane_s3[j].keep == kept_lane[1][j]);
        if (written(plane_d[1], layer_d[1]))
          h_s2_hit : assert (u_tbw.tbw_group_hit_s2[j] == placed[1][j].group_hit);
        if (kept_lane[1][j])
          h_s2_kept :
          assert (W'(u_tbw.tbw_u_s2[j]) == placed[1][j].u &&
                              u_tbw.tbw_line_s2[j] == placed[1][j].line[2:0] &&
                              W'(u_tbw.tbw_line_base_s2[j]) == placed[1][j].line_base);
      end
      if (rst_n) begin
        h_s3_select :
        assert (u_tbw.tbw_select_s3[j] == (kept_lane[2][j] ? 8'd1 << placed[2][j].sub_bank : 8'd0));
        if (kept_lane[2][j])
          h_s3_kept :
          assert (u_tbw.tbw_addr_s3[j] == placed[2][j].address &&
                              u_tbw.tbw_data_s3[j] == word_d[2][j]);
      end
    end
  end

endmodule
