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

  wire scatter = axr_beat_valid && run;
  wire two_cycle = cfg_fmt == AJG_FMT_RGB565;
  wire rgb = cfg_fmt == AJG_FMT_RGB565 || cfg_fmt == AJG_FMT_ARGB8888 ||
      cfg_fmt == AJG_FMT_ARGB2101010;
  wire u_down = (cfg_rot == AJG_ROT_0 && cfg_mirror) || cfg_rot == AJG_ROT_90 ||
      (cfg_rot == AJG_ROT_180 && !cfg_mirror);
  wire [W-1:0] out_w = cfg_transposed ? W'(cfg_src_h) : W'(cfg_src_w);
  wire [2:0] skew = cfg_layout == AJG_LAYOUT_LINEAR ? (cfg_transposed ? 3'd1 : 3'd0) :
      (cfg_transposed ? 3'd2 : 3'd4);

  // EXPECTED WORDS
  logic [LANES-1:0] keep;
  logic [LANES-1:0][2:0] sub_bank;
  logic [LANES-1:0][SB_AW-1:0] address;
  logic [LANES-1:0][31:0] word;

  always_comb begin
    for (int j = 0; j < LANES; j++) begin
      logic [W-1:0] element;
      logic [W-1:0] x;
      logic [W-1:0] y;
      logic [W-1:0] band_coord;
      logic [W-1:0] along;
      logic [W-1:0] u;
      logic [W-1:0] line;
      logic [W-1:0] word_index;

      element = two_cycle ? W'(8 * half + j) : W'(j);
      if (cfg_layout == AJG_LAYOUT_LINEAR) begin
        x = W'(axr_beat_x) + (two_cycle ? 16 : 8) * W'(axr_beat_index) + element;
        y = W'(axr_beat_y);
      end else if (two_cycle) begin
        x = W'(axr_beat_x) + 4 * W'(axr_beat_index) + element % 4;
        y = W'(axr_beat_y) + element / 4;
      end else begin
        x = W'(axr_beat_x) + 4 * W'(axr_beat_index[2:1]) + element % 4;
        y = W'(axr_beat_y) + 2 * W'(axr_beat_index[0]) + element / 4;
      end

      band_coord = cfg_transposed ? x : y;
      along = cfg_transposed ? y - W'(cfg_src_y) : x - W'(cfg_src_x);
      u = u_down ? out_w - 1 - along : along;
      line = band_coord % 16;
      keep[j] = rgb && !axr_beat_plane && x >= W'(cfg_src_x) && x < W'(cfg_src_x) + W'(cfg_src_w) &&
          y >= W'(cfg_src_y) && y < W'(cfg_src_y) + W'(cfg_src_h) &&
          band_coord / 16 == W'(axr_beat_group);
      sub_bank[j] = 3'((u + W'(skew) * line) % 8);
      word_index = line * MAX_LINE + u;
      address[j] = SB_AW'(word_index / 8);
      word[j] = two_cycle ? 32'(axr_beat_data[16*element+:16]) : axr_beat_data[32*j+:32];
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
  assert property (@(posedge clk) disable iff (!rst_n)
      scatter && rgb && !axr_beat_plane |-> !mapping_clash);

  a_no_conflict :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(tbw_wr_en) == kept_d[LATENCY-1]);

  for (genvar j = 0; j < LANES; j++) begin : g_lane
    wire [2:0] sb = sub_bank_d[LATENCY-1][j];

    a_lane_placed :
    assert property (@(posedge clk) disable iff (!rst_n) keep_d[LATENCY-1][j] |->
        tbw_wr_en[sb] && tbw_wr_addr[sb*SB_AW+:SB_AW] == address_d[LATENCY-1][j] &&
        tbw_wr_data[sb*32+:32] == word_d[LATENCY-1][j]);
  end

endmodule
