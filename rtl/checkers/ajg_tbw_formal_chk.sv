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
    input logic axr_beat_valid,
    input logic [255:0] axr_beat_data,
    input logic [2:0] axr_beat_index,
    input logic axr_beat_plane,
    input logic [12:0] axr_beat_x,
    input logic [12:0] axr_beat_y,
    input logic [8:0] axr_beat_group,
    input logic [7:0] tbw_wr_en,
    input logic [8*$clog2(2*MAX_LINE)-1:0] tbw_wr_addr,
    input logic [255:0] tbw_wr_data,
    input logic run,
    input logic half
);

  `include "ajg_defs.vh"

  localparam SB_AW = $clog2(2 * MAX_LINE);
  localparam LANES = 8;
  localparam LATENCY = 4;
  localparam W = 16;
  localparam PS = ((MAX_LINE / 2 + 1 + 7) / 8) * 8;

  wire scatter = axr_beat_valid && run;
  wire rgb = cfg_fmt == AJG_FMT_RGB565 || cfg_fmt == AJG_FMT_ARGB8888 ||
      cfg_fmt == AJG_FMT_ARGB2101010;
  wire planar = cfg_fmt == AJG_FMT_NV12 || cfg_fmt == AJG_FMT_P010;
  wire two_cycle = cfg_fmt == AJG_FMT_RGB565 || cfg_fmt == AJG_FMT_NV12;
  wire written = rgb ? !axr_beat_plane : planar;
  wire u_down = (cfg_rot == AJG_ROT_0 && cfg_mirror) || cfg_rot == AJG_ROT_90 ||
      (cfg_rot == AJG_ROT_180 && !cfg_mirror);
  wire [W-1:0] out_w = cfg_transposed ? W'(cfg_src_h) : W'(cfg_src_w);
  wire [2:0] skew = cfg_layout == AJG_LAYOUT_LINEAR ? (cfg_transposed ? 3'd1 : 3'd0) :
      (cfg_transposed ? 3'd2 : 3'd4);
  wire [2:0] luma_skew = cfg_layout == AJG_LAYOUT_LINEAR ? (cfg_transposed ? 3'd1 : 3'd0) :
      (cfg_transposed ? 3'd4 : 3'd2);
  wire [W-1:0] chroma_x_lo = W'(cfg_src_x) >> 1;
  wire [W-1:0] chroma_x_hi = (W'(cfg_src_x) + W'(cfg_src_w) - 1) >> 1;
  wire [W-1:0] chroma_y_lo = W'(cfg_src_y) >> 1;
  wire [W-1:0] chroma_y_hi = (W'(cfg_src_y) + W'(cfg_src_h) - 1) >> 1;

  // Element bytes of the beat's plane, from the memory format table
  logic [W-1:0] element_bytes;
  always_comb begin
    case (cfg_fmt)
      AJG_FMT_RGB565: element_bytes = 2;
      AJG_FMT_NV12: element_bytes = axr_beat_plane ? 2 : 1;
      AJG_FMT_P010: element_bytes = axr_beat_plane ? 4 : 2;
      default: element_bytes = 4;
    endcase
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
  // surface layout, its location from the bank mapping or region table.
  logic [LANES-1:0] keep;
  logic [LANES-1:0][2:0] sub_bank;
  logic [LANES-1:0][SB_AW-1:0] address;
  logic [LANES-1:0][31:0] word;
  logic [LANES-1:0] unique_place;  // the location gives back region, line and position
  logic [LANES-1:0] read_block;  // the words read with it sit on other sub-banks
  logic [LANES-1:0] in_range;

  always_comb begin
    for (int j = 0; j < LANES; j++) begin
      logic [W-1:0] first_byte;
      logic [W-1:0] offset;
      logic [W-1:0] element;
      logic [W-1:0] x;
      logic [W-1:0] y;
      logic [W-1:0] band_coord;
      logic [W-1:0] along;
      logic [W-1:0] u;
      logic [W-1:0] line;
      logic [W-1:0] word_index;
      logic [  2:0] a;
      logic [ 15:0] bytes;

      element = '0;
      along = '0;
      first_byte = two_cycle ? 16 * W'(half) + 2 * W'(j) : 4 * W'(j);
      offset = 32 * W'(axr_beat_index) + first_byte;
      if (cfg_layout == AJG_LAYOUT_LINEAR) begin
        x = W'(axr_beat_x) + offset / element_bytes;
        y = W'(axr_beat_y);
      end else begin
        element = (offset % (16 * element_bytes)) / element_bytes;
        x = W'(axr_beat_x) + 4 * (offset / (16 * element_bytes)) + element % 4;
        y = W'(axr_beat_y) + element / 4;
      end

      band_coord = cfg_transposed ? x : y;
      if (!planar) begin
        along = cfg_transposed ? y - W'(cfg_src_y) : x - W'(cfg_src_x);
        u = u_down ? out_w - 1 - along : along;
        line = band_coord % 16;
        keep[j] = x >= W'(cfg_src_x) && x < W'(cfg_src_x) + W'(cfg_src_w) &&
            y >= W'(cfg_src_y) && y < W'(cfg_src_y) + W'(cfg_src_h) &&
            band_coord / 16 == W'(axr_beat_group);
        word_index = line * MAX_LINE + u;
        a = skew;
      end else if (!axr_beat_plane) begin
        u = cfg_transposed ? y - W'(cfg_src_y) : x / 2 - W'(cfg_src_x) / 2;
        line = cfg_transposed ? (x % 16) / 2 : y % 16;
        keep[j] = y >= W'(cfg_src_y) && y < W'(cfg_src_y) + W'(cfg_src_h) &&
            x + 1 >= W'(cfg_src_x) && x < W'(cfg_src_x) + W'(cfg_src_w) &&
            band_coord / 16 == W'(axr_beat_group);
        word_index = line * (cfg_transposed ? MAX_LINE : PS) + u;
        a = luma_skew;
      end else begin
        u = cfg_transposed ? y - chroma_y_lo : x - chroma_x_lo;
        line = band_coord + 1 - 8 * W'(axr_beat_group);
        keep[j] = x >= chroma_x_lo && x <= chroma_x_hi && y >= chroma_y_lo && y <= chroma_y_hi &&
            band_coord + 1 >= 8 * W'(axr_beat_group) + W'(cfg_transposed) &&
            band_coord + 1 <= 8 * W'(axr_beat_group) + 9;
        word_index = 16 * PS + line * PS + u;
        a = skew;
      end
      keep[j] = keep[j] && written;
      sub_bank[j] = 3'(u + W'(a) * line);
      address[j] = SB_AW'(word_index / 8);
      in_range[j] = word_index < W'(16 * MAX_LINE);
      unique_place[j] = decodes(planar && axr_beat_plane, planar && !axr_beat_plane, a, sub_bank[j],
                                word_index / 8, line, u);
      read_block[j] = 1'b1;
      for (int r = 0; r < 8; r++) begin
        for (int q = r + 1; q < 8; q++) begin
          if (3'({u[W-1:3], 3'(r)} + W'(a) * line) == 3'({u[W-1:3], 3'(q)} + W'(a) * line))
            read_block[j] = 1'b0;
        end
      end
      read_block[j] = read_block[j] && (word_index - W'(u[2:0]) + 7) / 8 == word_index / 8;
      if (!planar) read_block[j] = read_block[j] && 3'((u ^ 1) + W'(a) * line) != sub_bank[j];

      bytes = axr_beat_data[8*first_byte+:16];
      if (!two_cycle) word[j] = axr_beat_data[32*j+:32];
      else if (planar && !axr_beat_plane) word[j] = {8'd0, bytes[15:8], 8'd0, bytes[7:0]};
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

  // DELAY TO THE WRITE PORT
  logic [LATENCY-1:0][LANES-1:0] keep_d;
  logic [LATENCY-1:0][LANES-1:0][2:0] sub_bank_d;
  logic [LATENCY-1:0][LANES-1:0][SB_AW-1:0] address_d;
  logic [LATENCY-1:0][LANES-1:0][31:0] word_d;
  logic [LATENCY-1:0][3:0] kept_d;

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
  end

endmodule
