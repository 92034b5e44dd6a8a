// Word placement checks kept in step with the tbw proof
module ajg_tbw_formal_chk #(
    parameter MAX_LINE = 2160
) (
    input logic clk,
    input logic rst_n,
    input logic [2:0] cfg_fmt,
    input logic cfg_layout,
    input logic [1:0] cfg_rot,
    input logic cfg_mirror,
    input logic cfg_transposed,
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
    input logic [27:0] walk_bank_dx,
    input logic [27:0] walk_bank_dy,
    input logic tbw_wr_bank,
    input logic tbw_wr_layer,
    input logic [7:0] tbw_wr_en,
    input logic [8*$clog2(2*MAX_LINE)-1:0] tbw_wr_addr,
    input logic [255:0] tbw_wr_data,
    input logic run,
    input logic half,
    input logic [63:0] select_flat  // one-hot sub-bank of each lane in stage 3
);

  `include "ajg_defs.vh"

  localparam SB_AW = $clog2(2 * MAX_LINE);
  localparam LANES = 8;
  localparam LATENCY = 4;
  localparam W = 18;
  localparam PS = ((MAX_LINE / 2 + 1 + 7) / 8) * 8;

  // An overlay beat is an RGB beat of the overlay's format and layout, with
  // the footprint as its crop and the offset as its shift.
  wire scatter = dec_beat_valid && run;
  wire overlay = cfg_ovl_en && dec_beat_layer;
  wire rgb = cfg_fmt == AJG_FMT_RGB565 || cfg_fmt == AJG_FMT_ARGB8888 ||
      cfg_fmt == AJG_FMT_ARGB2101010;
  wire planar = !overlay && (cfg_fmt == AJG_FMT_NV12 || cfg_fmt == AJG_FMT_P010);
  wire plane = dec_beat_plane && !overlay;
  wire [2:0] fmt = overlay ? cfg_ovl_fmt : cfg_fmt;
  wire layout = overlay ? cfg_ovl_layout : cfg_layout;
  wire two_cycle = fmt == AJG_FMT_RGB565 || fmt == AJG_FMT_NV12;
  wire written = overlay || (rgb ? !dec_beat_plane : planar);
  wire u_down = (cfg_rot == AJG_ROT_0 && cfg_mirror) || cfg_rot == AJG_ROT_90 ||
      (cfg_rot == AJG_ROT_180 && !cfg_mirror);
  wire [W-1:0] out_w = cfg_transposed ? W'(cfg_src_h) : W'(cfg_src_w);
  wire [2:0] skew = layout == AJG_LAYOUT_LINEAR ? (cfg_transposed ? 3'd1 : 3'd0) :
      (cfg_transposed ? 3'd2 : 3'd4);
  wire [2:0] luma_skew = cfg_layout == AJG_LAYOUT_LINEAR ? (cfg_transposed ? 3'd1 : 3'd0) :
      (cfg_transposed ? 3'd4 : 3'd2);
  wire [W-1:0] chroma_x_lo = W'(cfg_src_x) >> 1;
  wire [W-1:0] chroma_x_hi = (W'(cfg_src_x) + W'(cfg_src_w) - 1) >> 1;
  wire [W-1:0] chroma_y_lo = W'(cfg_src_y) >> 1;
  wire [W-1:0] chroma_y_hi = (W'(cfg_src_y) + W'(cfg_src_h) - 1) >> 1;
  wire [W-1:0] crop_x = overlay ? W'(cfg_ovl_crop_x) : W'(cfg_src_x);
  wire [W-1:0] crop_y = overlay ? W'(cfg_ovl_crop_y) : W'(cfg_src_y);
  wire [W-1:0] crop_w = overlay ? W'(cfg_ovl_crop_w) : W'(cfg_src_w);
  wire [W-1:0] crop_h = overlay ? W'(cfg_ovl_crop_h) : W'(cfg_src_h);

  // Element bytes of the beat's plane, from the memory format table
  logic [W-1:0] element_bytes;
  always_comb begin
    case (fmt)
      AJG_FMT_RGB565: element_bytes = 2;
      AJG_FMT_NV12: element_bytes = plane ? 2 : 1;
      AJG_FMT_P010: element_bytes = plane ? 4 : 2;
      default: element_bytes = 4;
    endcase
  end

  // BAND SHIFT
  // The band's shift in source elements of the beat's plane, chroma taking
  // half the luma shift
  logic [ 13:0] bank_dx;
  logic [ 13:0] bank_dy;
  logic [W-1:0] shift_x;
  logic [W-1:0] shift_y;
  always_comb begin
    bank_dx = dec_beat_bank ? walk_bank_dx[27:14] : walk_bank_dx[13:0];
    bank_dy = dec_beat_bank ? walk_bank_dy[27:14] : walk_bank_dy[13:0];
    shift_x = overlay ? W'($signed(cfg_ovl_dx)) : W'($signed(bank_dx));
    shift_y = overlay ? W'($signed(cfg_ovl_dy)) : W'($signed(bank_dy));
    if (planar && plane) begin
      shift_x = {shift_x[W-1], shift_x[W-1:1]};
      shift_y = {shift_y[W-1], shift_y[W-1:1]};
    end
  end

  // The region, line and position of a word, recovered from its sub-bank and
  // address alone, which shows that no other word shares the location
  function automatic logic decodes(input logic chroma, input logic pair, input logic [2:0] a,
                                   input logic [2:0] sub, input logic [W-1:0] address_in,
                                   input logic [W-1:0] line, input logic [W-1:0] pos);
    logic [W-1:0] index;
    logic [W-1:0] base;
    logic [W-1:0] stride;
    logic [W-1:0] line_back;
    logic [W-1:0] pos_back;
    index = 8 * address_in;
    if (!chroma && !pair) begin
      base   = 0;
      stride = MAX_LINE;
    end else if (index >= 16 * PS) begin
      base   = 16 * PS;
      stride = PS;
    end else begin
      base   = 0;
      stride = cfg_transposed ? MAX_LINE : PS;
    end
    line_back = (index - base) / stride;
    pos_back  = (index - base) % stride + W'(3'(sub - 3'(a * line_back)));
    return (chroma == (base != 0)) && line_back == line && pos_back == pos;
  endfunction

  // EXPECTED WORDS
  // A word is placed from the byte it starts at: its element from the
  // surface layout, its unshifted position by taking off the band's shift,
  // and its location from the bank mapping or region table. A negative
  // position lies outside the crop.
  logic [LANES-1:0] keep;
  logic [LANES-1:0][2:0] sub_bank;
  logic [LANES-1:0][SB_AW-1:0] address;
  logic [LANES-1:0][31:0] word;
  logic [LANES-1:0][29:0] element;  // layer, plane and fetched position
  logic [LANES-1:0] unique_place;  // the location gives back region, line and position
  logic [LANES-1:0] read_block;  // the words read with it sit on other sub-banks
  logic [LANES-1:0] in_range;

  always_comb begin
    for (int j = 0; j < LANES; j++) begin
      logic [W-1:0] first_byte;
      logic [W-1:0] offset;
      logic [W-1:0] in_micro;
      logic [W-1:0] fetched_x;
      logic [W-1:0] fetched_y;
      logic [W-1:0] x;
      logic [W-1:0] y;
      logic [W-1:0] band_coord;
      logic [W-1:0] along;
      logic [W-1:0] u;
      logic [W-1:0] line;
      logic [W-1:0] word_index;
      logic [  2:0] a;
      logic [ 15:0] bytes;

      in_micro = '0;
      along = '0;
      first_byte = two_cycle ? 16 * W'(half) + 2 * W'(j) : 4 * W'(j);
      offset = 32 * W'(dec_beat_index) + first_byte;
      if (layout == AJG_LAYOUT_LINEAR) begin
        fetched_x = W'(dec_beat_x) + offset / element_bytes;
        fetched_y = W'(dec_beat_y);
      end else begin
        in_micro  = (offset % (16 * element_bytes)) / element_bytes;
        fetched_x = W'(dec_beat_x) + 4 * (offset / (16 * element_bytes)) + in_micro % 4;
        fetched_y = W'(dec_beat_y) + in_micro / 4;
      end
      element[j] = {overlay, plane, fetched_x[13:0], fetched_y[13:0]};
      x = fetched_x - shift_x;
      y = fetched_y - shift_y;

      band_coord = cfg_transposed ? x : y;
      if (!planar) begin
        along = cfg_transposed ? y - W'(cfg_src_y) : x - W'(cfg_src_x);
        u = u_down ? out_w - 1 - along : along;
        line = band_coord % 16;
        keep[j] = x >= crop_x && x < crop_x + crop_w && y >= crop_y && y < crop_y + crop_h &&
            band_coord / 16 == W'(dec_beat_group);
        word_index = line * MAX_LINE + u;
        a = skew;
      end else if (!plane) begin
        u = cfg_transposed ? y - W'(cfg_src_y) : x / 2 - W'(cfg_src_x) / 2;
        line = cfg_transposed ? (x % 16) / 2 : y % 16;
        keep[j] = y >= W'(cfg_src_y) && y < W'(cfg_src_y) + W'(cfg_src_h) &&
            x + 1 >= W'(cfg_src_x) && x < W'(cfg_src_x) + W'(cfg_src_w) &&
            band_coord / 16 == W'(dec_beat_group);
        word_index = line * (cfg_transposed ? MAX_LINE : PS) + u;
        a = luma_skew;
      end else begin
        u = cfg_transposed ? y - chroma_y_lo : x - chroma_x_lo;
        line = band_coord + 1 - 8 * W'(dec_beat_group);
        keep[j] = x >= chroma_x_lo && x <= chroma_x_hi && y >= chroma_y_lo && y <= chroma_y_hi &&
            band_coord + 1 >= 8 * W'(dec_beat_group) + W'(cfg_transposed) &&
            band_coord + 1 <= 8 * W'(dec_beat_group) + 9;
        word_index = 16 * PS + line * PS + u;
        a = skew;
      end
      keep[j] = keep[j] && written && !x[W-1] && !y[W-1];
      sub_bank[j] = 3'(u + W'(a) * line);
      address[j] = SB_AW'(word_index / 8);
      in_range[j] = word_index < W'(16 * MAX_LINE);
      unique_place[j] =
          decodes(planar && plane, planar && !plane, a, sub_bank[j], word_index / 8, line, u);
      read_block[j] = 1'b1;
      for (int r = 0; r < 8; r++) begin
        for (int q = r + 1; q < 8; q++) begin
          if (3'({u[W-1:3], 3'(r)} + W'(a) * line) == 3'({u[W-1:3], 3'(q)} + W'(a) * line))
            read_block[j] = 1'b0;
        end
      end
      read_block[j] = read_block[j] && (word_index - W'(u[2:0]) + 7) / 8 == word_index / 8;
      if (!planar) read_block[j] = read_block[j] && 3'((u ^ 1) + W'(a) * line) != sub_bank[j];

      bytes = dec_beat_data[8*first_byte+:16];
      if (!two_cycle) word[j] = dec_beat_data[32*j+:32];
      else if (planar && !plane) word[j] = {8'd0, bytes[15:8], 8'd0, bytes[7:0]};
      else word[j] = {16'd0, bytes};
    end
  end

  logic mapping_clash;
  logic [3:0] kept;
  always_comb begin
    mapping_clash = 1'b0;
    kept = '0;
    for (int i = 0; i < LANES; i++) begin
      kept += 4'(keep[i]);
      for (int j = i + 1; j < LANES; j++) begin
        if (sub_bank[i] == sub_bank[j]) mapping_clash = 1'b1;
      end
    end
  end

  // BANDS
  // A bank's band is known by the frame settings, its group and its shift,
  // which change only while the bank has no beat outstanding. Words of
  // different bands of a bank are numbered apart.
  localparam KEY_W = 7 + 4 * 13 + 9 + 2 * 14 + 5 + 4 * 13 + 2 * 15;
  logic [KEY_W-1:0] band_key;
  logic [1:0][KEY_W-1:0] band_key_q;
  int band_number_q[2];
  int band_number;

  assign band_key = {
    cfg_fmt,
    cfg_layout,
    cfg_rot,
    cfg_mirror,
    cfg_src_x,
    cfg_src_y,
    cfg_src_w,
    cfg_src_h,
    dec_beat_group,
    bank_dx,
    bank_dy,
    cfg_ovl_en,
    cfg_ovl_fmt,
    cfg_ovl_layout,
    cfg_ovl_crop_x,
    cfg_ovl_crop_y,
    cfg_ovl_crop_w,
    cfg_ovl_crop_h,
    cfg_ovl_dx,
    cfg_ovl_dy
  };
  assign band_number = band_number_q[dec_beat_bank] +
      ((band_key != band_key_q[dec_beat_bank]) ? 1 : 0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      band_key_q <= '0;
      band_number_q <= '{default: 0};
    end else if (scatter) begin
      band_key_q[dec_beat_bank] <= band_key;
      band_number_q[dec_beat_bank] <= band_number;
    end
  end

  // DELAY TO THE WRITE PORT
  logic [LATENCY-1:0][LANES-1:0] keep_d;
  logic [LATENCY-1:0][LANES-1:0][2:0] sub_bank_d;
  logic [LATENCY-1:0][LANES-1:0][SB_AW-1:0] address_d;
  logic [LATENCY-1:0][LANES-1:0][31:0] word_d;
  logic [LATENCY-1:0][LANES-1:0][29:0] element_d;
  logic [LATENCY-1:0][3:0] kept_d;
  logic [LATENCY-1:0] bank_d;
  int band_number_d[LATENCY];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      keep_d <= '0;
      kept_d <= '0;
    end else begin
      keep_d <= {keep_d[LATENCY-2:0], scatter ? keep : {LANES{1'b0}}};
      kept_d <= {kept_d[LATENCY-2:0], scatter ? kept : 4'd0};
    end
  end

  always_ff @(posedge clk) begin
    sub_bank_d <= {sub_bank_d[LATENCY-2:0], sub_bank};
    address_d <= {address_d[LATENCY-2:0], address};
    word_d <= {word_d[LATENCY-2:0], word};
    element_d <= {element_d[LATENCY-2:0], element};
    bank_d <= {bank_d[LATENCY-2:0], dec_beat_bank};
    band_number_d[0] <= band_number;
    for (int s = 1; s < LATENCY; s++) band_number_d[s] <= band_number_d[s-1];
  end

  // ONE ELEMENT A WORD
  // Every location written since reset keeps the band number and source
  // element of its last write. A block read twice writes the same element
  // again. The table is a dynamic array, so the clash is found in the
  // clocked block and checked a cycle later.
  int owner_band[int];
  logic [29:0] owner_element[int];
  logic [LANES-1:0] word_clash_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner_band.delete();
      owner_element.delete();
      word_clash_q <= '0;
    end else begin
      for (int j = 0; j < LANES; j++) begin
        logic [2:0] sb;
        int key;
        sb  = sub_bank_d[LATENCY-1][j];
        key = int'({tbw_wr_layer, tbw_wr_bank, sb, tbw_wr_addr[sb*SB_AW+:SB_AW]});
        word_clash_q[j] <= keep_d[LATENCY-1][j] && owner_band.exists(
            key
        ) && owner_band[key] == band_number_d[LATENCY-1] &&
            owner_element[key] != element_d[LATENCY-1][j];
        if (keep_d[LATENCY-1][j]) begin
          owner_band[key] = band_number_d[LATENCY-1];
          owner_element[key] = element_d[LATENCY-1][j];
        end
      end
    end
  end

  // MAPPING
  a_mapping_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) scatter && written |-> !mapping_clash);

  a_no_conflict :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(tbw_wr_en) == kept_d[LATENCY-1]);

  for (genvar j = 0; j < LANES; j++) begin : g_lane
    wire [2:0] sb = sub_bank_d[LATENCY-1][j];

    a_location_unique :
    assert property (@(posedge clk) disable iff (!rst_n) scatter && keep[j] |->
        unique_place[j] && in_range[j]);

    a_read_distinct :
    assert property (@(posedge clk) disable iff (!rst_n) scatter && keep[j] |-> read_block[j]);

    a_lane_placed :
    assert property (@(posedge clk) disable iff (!rst_n) keep_d[LATENCY-1][j] |->
        tbw_wr_en[sb] && tbw_wr_addr[sb*SB_AW+:SB_AW] == address_d[LATENCY-1][j] &&
        tbw_wr_data[sb*32+:32] == word_d[LATENCY-1][j]);

    // An overlay word goes to the overlay RAM set of its beat's bank, and a
    // base word to the base set.
    a_lane_layer :
    assert property (@(posedge clk) disable iff (!rst_n) keep_d[LATENCY-1][j] |->
        tbw_wr_layer == element_d[LATENCY-1][j][29] && tbw_wr_bank == bank_d[LATENCY-1]);

    // A lane the unit keeps lies inside the unshifted crop and the band.
    a_kept_inside :
    assert property (@(posedge clk) disable iff (!rst_n)
        select_flat[j*8+:8] != 0 |-> keep_d[LATENCY-2][j]);

    a_word_once :
    assert property (@(posedge clk) disable iff (!rst_n) !word_clash_q[j]);
  end

endmodule
