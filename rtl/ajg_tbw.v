// Beat scatter into the skewed transpose buffer
module ajg_tbw (
    clk,
    rst_n,
    cfg_fmt,
    cfg_layout,
    cfg_rot,
    cfg_mirror,
    cfg_transposed,
    cfg_src_x,
    cfg_src_y,
    cfg_src_w,
    cfg_src_h,
    cfg_ovl_en,
    cfg_ovl_fmt,
    cfg_ovl_layout,
    cfg_ovl_crop_x,
    cfg_ovl_crop_y,
    cfg_ovl_crop_w,
    cfg_ovl_crop_h,
    cfg_ovl_dx,
    cfg_ovl_dy,
    dec_beat_valid,
    tbw_beat_ready,
    dec_beat_data,
    dec_beat_resp,
    dec_beat_index,
    dec_beat_bank,
    dec_beat_plane,
    dec_beat_x,
    dec_beat_y,
    dec_beat_group,
    dec_beat_layer,
    walk_bank_dx,
    walk_bank_dy,
    tbw_wr_bank,
    tbw_wr_layer,
    tbw_wr_en,
    tbw_wr_addr,
    tbw_wr_data,
    tbw_beat_done,
    tbw_beat_bank
);

  `include "ajg_defs.vh"

  parameter MAX_LINE = 2160;
  parameter OVERLAY = 1;  // 0: overlay beats are not placed

  `include "ajg_bank.vh"

  localparam SB_AW = $clog2(2 * MAX_LINE);

  localparam LANES = AJG_SUBBANKS;  // words written per scatter cycle
  localparam PLANES = 2;
  localparam POS_W = AJG_COORD_W + 1;  // fetched element position, beat origin plus offset
  localparam REL_W = AJG_COORD_W + 3;  // signed position relative to a shifted base
  localparam U_W = $clog2(MAX_LINE);
  localparam WORD_ADDR_W = $clog2(AJG_BANK_LINES * MAX_LINE);
  localparam HALF_W = 16;  // RGB565 and NV12 chroma element
  localparam BYTE_W = 8;
  localparam OFFSET_X_W = 8;
  localparam OFFSET_Y_W = 2;
  localparam PS_LINES = 2 * AJG_BANK_LINES;  // luma and chroma lines on the pair stride
  localparam [REL_W-2:0] CHROMA_LAST = 8;  // chroma element 8g + 8, line 9

  input clk;
  input rst_n;
  input [2:0] cfg_fmt;
  input cfg_layout;
  input [1:0] cfg_rot;
  input cfg_mirror;
  input cfg_transposed;
  input [AJG_COORD_W-1:0] cfg_src_x;
  input [AJG_COORD_W-1:0] cfg_src_y;
  input [AJG_COORD_W-1:0] cfg_src_w;
  input [AJG_COORD_W-1:0] cfg_src_h;
  input cfg_ovl_en;
  input [2:0] cfg_ovl_fmt;
  input cfg_ovl_layout;
  input [AJG_COORD_W-1:0] cfg_ovl_crop_x;  // footprint in the base layer's source
  input [AJG_COORD_W-1:0] cfg_ovl_crop_y;
  input [AJG_COORD_W-1:0] cfg_ovl_crop_w;
  input [AJG_COORD_W-1:0] cfg_ovl_crop_h;
  input [AJG_OVL_SHIFT_W-1:0] cfg_ovl_dx;  // overlay source minus footprint position
  input [AJG_OVL_SHIFT_W-1:0] cfg_ovl_dy;
  input dec_beat_valid;
  output tbw_beat_ready;
  input [AJG_BEAT_W-1:0] dec_beat_data;
  /* verilator lint_off UNUSEDSIGNAL */
  // Error beats are scattered and counted like any other.
  input [1:0] dec_beat_resp;
  /* verilator lint_on UNUSEDSIGNAL */
  input [AJG_LEN_W-1:0] dec_beat_index;
  input dec_beat_bank;
  input dec_beat_plane;
  input [AJG_COORD_W-1:0] dec_beat_x;
  input [AJG_COORD_W-1:0] dec_beat_y;
  input [AJG_GROUP_W-1:0] dec_beat_group;
  input dec_beat_layer;
  input [2*AJG_BANK_SHIFT_W-1:0] walk_bank_dx;  // shift of the band in each bank
  input [2*AJG_BANK_SHIFT_W-1:0] walk_bank_dy;
  output tbw_wr_bank;
  output tbw_wr_layer;
  output [AJG_SUBBANKS-1:0] tbw_wr_en;
  output [AJG_SUBBANKS*SB_AW-1:0] tbw_wr_addr;
  output [AJG_SUBBANKS*AJG_WORD_W-1:0] tbw_wr_data;
  output tbw_beat_done;
  output tbw_beat_bank;

  // DERIVED CONFIGURATION
  // Entry 0 of the per-plane arrays serves RGB and luma, entry 1 chroma.
  reg tbw_cfg_two_cycle_q;  // RGB565 and NV12, 16 bytes a scatter cycle
  reg tbw_cfg_rgb_q;
  reg tbw_cfg_planar_q;  // NV12 and P010
  reg tbw_cfg_down_q;  // u falls as the source position rises
  reg [2:0] tbw_cfg_skew_q;  // RGB and chroma
  reg [2:0] tbw_cfg_luma_skew_q;
  reg [POS_W-1:0] tbw_cfg_u_last_q;
  reg [AJG_COORD_W-1:0] tbw_cfg_u_first_q[0:PLANES-1];
  reg [AJG_COORD_W-1:0] tbw_cfg_origin_x_q[0:PLANES-1];
  reg [AJG_COORD_W-1:0] tbw_cfg_origin_y_q[0:PLANES-1];
  reg [POS_W-1:0] tbw_cfg_extent_x_q[0:PLANES-1];
  reg [POS_W-1:0] tbw_cfg_extent_y_q[0:PLANES-1];

  wire tbw_rgb = (cfg_fmt == AJG_FMT_RGB565) || (cfg_fmt == AJG_FMT_ARGB8888) ||
      (cfg_fmt == AJG_FMT_ARGB2101010);
  wire tbw_planar = (cfg_fmt == AJG_FMT_NV12) || (cfg_fmt == AJG_FMT_P010);
  wire [AJG_COORD_W-1:0] tbw_half_x = {1'b0, cfg_src_x[AJG_COORD_W-1:1]};
  wire [AJG_COORD_W-1:0] tbw_half_y = {1'b0, cfg_src_y[AJG_COORD_W-1:1]};
  wire [AJG_COORD_W-1:0] tbw_u_first = cfg_transposed ? cfg_src_y : cfg_src_x;
  wire [AJG_COORD_W-1:0] tbw_u_extent = cfg_transposed ? cfg_src_h : cfg_src_w;

  // A crop with an odd origin covers one more chroma element, and one more
  // luma pair, than half its size.
  wire [POS_W-1:0] tbw_pairs_x = {1'b0, cfg_src_w} + {{AJG_COORD_W{1'b0}}, cfg_src_x[0]};
  wire [POS_W-1:0] tbw_pairs_y = {1'b0, cfg_src_h} + {{AJG_COORD_W{1'b0}}, cfg_src_y[0]};
  wire [POS_W-1:0] tbw_chroma_w = (tbw_pairs_x + 1'b1) >> 1;
  wire [POS_W-1:0] tbw_chroma_h = (tbw_pairs_y + 1'b1) >> 1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbw_cfg_two_cycle_q   <= 1'b0;
      tbw_cfg_rgb_q         <= 1'b0;
      tbw_cfg_planar_q      <= 1'b0;
      tbw_cfg_down_q        <= 1'b0;
      tbw_cfg_skew_q        <= 3'd0;
      tbw_cfg_luma_skew_q   <= 3'd0;
      tbw_cfg_u_last_q      <= {POS_W{1'b0}};
      tbw_cfg_u_first_q[0]  <= {AJG_COORD_W{1'b0}};
      tbw_cfg_u_first_q[1]  <= {AJG_COORD_W{1'b0}};
      tbw_cfg_origin_x_q[0] <= {AJG_COORD_W{1'b0}};
      tbw_cfg_origin_x_q[1] <= {AJG_COORD_W{1'b0}};
      tbw_cfg_origin_y_q[0] <= {AJG_COORD_W{1'b0}};
      tbw_cfg_origin_y_q[1] <= {AJG_COORD_W{1'b0}};
      tbw_cfg_extent_x_q[0] <= {POS_W{1'b0}};
      tbw_cfg_extent_x_q[1] <= {POS_W{1'b0}};
      tbw_cfg_extent_y_q[0] <= {POS_W{1'b0}};
      tbw_cfg_extent_y_q[1] <= {POS_W{1'b0}};
    end else begin
      tbw_cfg_two_cycle_q <= (cfg_fmt == AJG_FMT_RGB565) || (cfg_fmt == AJG_FMT_NV12);
      tbw_cfg_rgb_q <= tbw_rgb;
      tbw_cfg_planar_q <= tbw_planar;

      // Two-plane positions always rise with the source position.
      if (tbw_planar) begin
        tbw_cfg_down_q <= 1'b0;
      end else begin
        case (cfg_rot)
          AJG_ROT_0: tbw_cfg_down_q <= cfg_mirror;
          AJG_ROT_90: tbw_cfg_down_q <= 1'b1;
          AJG_ROT_180: tbw_cfg_down_q <= !cfg_mirror;
          default: tbw_cfg_down_q <= 1'b0;
        endcase
      end

      case ({
        cfg_layout, cfg_transposed
      })
        {
          AJG_LAYOUT_LINEAR, 1'b1
        } : begin
          tbw_cfg_skew_q      <= 3'd1;
          tbw_cfg_luma_skew_q <= 3'd1;
        end
        {
          AJG_LAYOUT_TILE32, 1'b1
        } : begin
          tbw_cfg_skew_q      <= 3'd2;
          tbw_cfg_luma_skew_q <= 3'd4;
        end
        {
          AJG_LAYOUT_TILE32, 1'b0
        } : begin
          tbw_cfg_skew_q      <= 3'd4;
          tbw_cfg_luma_skew_q <= 3'd2;
        end
        default: begin
          tbw_cfg_skew_q      <= 3'd0;
          tbw_cfg_luma_skew_q <= 3'd0;
        end
      endcase

      tbw_cfg_u_last_q <= {1'b0, tbw_u_first} + {1'b0, tbw_u_extent} - 1'b1;
      tbw_cfg_u_first_q[0] <= (tbw_planar && !cfg_transposed) ? tbw_half_x : tbw_u_first;
      tbw_cfg_u_first_q[1] <= cfg_transposed ? tbw_half_y : tbw_half_x;

      tbw_cfg_origin_x_q[0] <= {cfg_src_x[AJG_COORD_W-1:1], cfg_src_x[0] && !tbw_planar};
      tbw_cfg_origin_y_q[0] <= cfg_src_y;
      tbw_cfg_extent_x_q[0] <= tbw_planar ? tbw_pairs_x : {1'b0, cfg_src_w};
      tbw_cfg_extent_y_q[0] <= {1'b0, cfg_src_h};
      tbw_cfg_origin_x_q[1] <= tbw_half_x;
      tbw_cfg_origin_y_q[1] <= tbw_half_y;
      tbw_cfg_extent_x_q[1] <= tbw_chroma_w;
      tbw_cfg_extent_y_q[1] <= tbw_chroma_h;
    end
  end

  // OVERLAY CONFIGURATION
  // An overlay word takes the (l, u) of the base position it covers, so u
  // counts from the base crop whatever the base format. The footprint and
  // the offset are frame constants, so the overlay's bases are formed here.
  wire tbw_ovl_en;
  wire tbw_ovl_two_cycle;
  wire tbw_ovl_down;
  wire [2:0] tbw_ovl_skew;
  wire [REL_W-1:0] tbw_ovl_origin_x;  // footprint origin plus the offset
  wire [REL_W-1:0] tbw_ovl_origin_y;
  wire [REL_W-1:0] tbw_ovl_band_shift;  // offset along the band coordinate
  wire [REL_W-1:0] tbw_ovl_u_base;
  wire [POS_W-1:0] tbw_ovl_extent_x;
  wire [POS_W-1:0] tbw_ovl_extent_y;

  generate
    if (OVERLAY != 0) begin : g_ovl_cfg
      reg tbw_cfg_ovl_en_q;
      reg tbw_cfg_ovl_two_cycle_q;
      reg tbw_cfg_ovl_down_q;
      reg [2:0] tbw_cfg_ovl_skew_q;
      reg [REL_W-1:0] tbw_cfg_ovl_origin_x_q;
      reg [REL_W-1:0] tbw_cfg_ovl_origin_y_q;
      reg [REL_W-1:0] tbw_cfg_ovl_band_shift_q;
      reg [REL_W-1:0] tbw_cfg_ovl_u_base_q;
      reg [POS_W-1:0] tbw_cfg_ovl_extent_x_q;
      reg [POS_W-1:0] tbw_cfg_ovl_extent_y_q;
      reg down;

      wire [REL_W-1:0] dx = {
        {(REL_W - AJG_OVL_SHIFT_W) {cfg_ovl_dx[AJG_OVL_SHIFT_W-1]}}, cfg_ovl_dx
      };
      wire [REL_W-1:0] dy = {
        {(REL_W - AJG_OVL_SHIFT_W) {cfg_ovl_dy[AJG_OVL_SHIFT_W-1]}}, cfg_ovl_dy
      };
      wire [REL_W-1:0] u_first = {{(REL_W - AJG_COORD_W) {1'b0}}, tbw_u_first};
      wire [REL_W-1:0] u_last = u_first + {{(REL_W - AJG_COORD_W) {1'b0}}, tbw_u_extent} - 1'b1;

      always @(*) begin
        case (cfg_rot)
          AJG_ROT_0: down = cfg_mirror;
          AJG_ROT_90: down = 1'b1;
          AJG_ROT_180: down = !cfg_mirror;
          default: down = 1'b0;
        endcase
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          tbw_cfg_ovl_en_q         <= 1'b0;
          tbw_cfg_ovl_two_cycle_q  <= 1'b0;
          tbw_cfg_ovl_down_q       <= 1'b0;
          tbw_cfg_ovl_skew_q       <= 3'd0;
          tbw_cfg_ovl_origin_x_q   <= {REL_W{1'b0}};
          tbw_cfg_ovl_origin_y_q   <= {REL_W{1'b0}};
          tbw_cfg_ovl_band_shift_q <= {REL_W{1'b0}};
          tbw_cfg_ovl_u_base_q     <= {REL_W{1'b0}};
          tbw_cfg_ovl_extent_x_q   <= {POS_W{1'b0}};
          tbw_cfg_ovl_extent_y_q   <= {POS_W{1'b0}};
        end else begin
          tbw_cfg_ovl_en_q <= cfg_ovl_en;
          tbw_cfg_ovl_two_cycle_q <= (cfg_ovl_fmt == AJG_FMT_RGB565);
          tbw_cfg_ovl_down_q <= down;
          case ({
            cfg_ovl_layout, cfg_transposed
          })
            {AJG_LAYOUT_LINEAR, 1'b1} : tbw_cfg_ovl_skew_q <= 3'd1;
            {AJG_LAYOUT_TILE32, 1'b1} : tbw_cfg_ovl_skew_q <= 3'd2;
            {AJG_LAYOUT_TILE32, 1'b0} : tbw_cfg_ovl_skew_q <= 3'd4;
            default: tbw_cfg_ovl_skew_q <= 3'd0;
          endcase
          tbw_cfg_ovl_origin_x_q <= {{(REL_W - AJG_COORD_W) {1'b0}}, cfg_ovl_crop_x} + dx;
          tbw_cfg_ovl_origin_y_q <= {{(REL_W - AJG_COORD_W) {1'b0}}, cfg_ovl_crop_y} + dy;
          tbw_cfg_ovl_band_shift_q <= cfg_transposed ? dx : dy;
          tbw_cfg_ovl_u_base_q <= (down ? u_last : u_first) + (cfg_transposed ? dy : dx);
          tbw_cfg_ovl_extent_x_q <= {1'b0, cfg_ovl_crop_w};
          tbw_cfg_ovl_extent_y_q <= {1'b0, cfg_ovl_crop_h};
        end
      end

      assign tbw_ovl_en = tbw_cfg_ovl_en_q;
      assign tbw_ovl_two_cycle = tbw_cfg_ovl_two_cycle_q;
      assign tbw_ovl_down = tbw_cfg_ovl_down_q;
      assign tbw_ovl_skew = tbw_cfg_ovl_skew_q;
      assign tbw_ovl_origin_x = tbw_cfg_ovl_origin_x_q;
      assign tbw_ovl_origin_y = tbw_cfg_ovl_origin_y_q;
      assign tbw_ovl_band_shift = tbw_cfg_ovl_band_shift_q;
      assign tbw_ovl_u_base = tbw_cfg_ovl_u_base_q;
      assign tbw_ovl_extent_x = tbw_cfg_ovl_extent_x_q;
      assign tbw_ovl_extent_y = tbw_cfg_ovl_extent_y_q;
    end else begin : g_no_ovl_cfg
      wire unused_ovl = ^{
        cfg_ovl_en,
        cfg_ovl_fmt,
        cfg_ovl_layout,
        cfg_ovl_crop_x,
        cfg_ovl_crop_y,
        cfg_ovl_crop_w,
        cfg_ovl_crop_h,
        cfg_ovl_dx,
        cfg_ovl_dy,
        dec_beat_layer
      };

      assign tbw_ovl_en = 1'b0;
      assign tbw_ovl_two_cycle = 1'b0;
      assign tbw_ovl_down = 1'b0;
      assign tbw_ovl_skew = 3'd0;
      assign tbw_ovl_origin_x = {REL_W{1'b0}};
      assign tbw_ovl_origin_y = {REL_W{1'b0}};
      assign tbw_ovl_band_shift = {REL_W{1'b0}};
      assign tbw_ovl_u_base = {REL_W{1'b0}};
      assign tbw_ovl_extent_x = {POS_W{1'b0}};
      assign tbw_ovl_extent_y = {POS_W{1'b0}};
    end
  endgenerate

  // BEAT LAYER
  // A beat is an overlay beat only while the overlay is enabled. A late one
  // from a failed frame can only reach a draining bank, so placing it as a
  // base beat is harmless and keeps the base path as it was.
  wire tbw_layer_s0 = tbw_ovl_en && dec_beat_layer;
  wire tbw_two_cycle_s0 = tbw_layer_s0 ? tbw_ovl_two_cycle : tbw_cfg_two_cycle_q;
  wire tbw_layout_s0 = tbw_layer_s0 ? cfg_ovl_layout : cfg_layout;
  wire tbw_chroma_s0 = dec_beat_plane && !tbw_layer_s0;

  // BEAT HANDSHAKE
  reg  tbw_run_q;
  reg  tbw_half_q;  // second scatter cycle of a two-cycle beat

  wire tbw_take_s0 = dec_beat_valid && tbw_run_q;
  wire tbw_last_s0 = !tbw_two_cycle_s0 || tbw_half_q;
  wire tbw_pair_s0 = tbw_cfg_planar_q && !dec_beat_plane && !tbw_layer_s0;  // two luma samples

  assign tbw_beat_ready = tbw_run_q && tbw_last_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbw_run_q  <= 1'b0;
      tbw_half_q <= 1'b0;
    end else begin
      tbw_run_q <= 1'b1;
      if (tbw_take_s0) begin
        tbw_half_q <= tbw_two_cycle_s0 && !tbw_half_q;
      end
    end
  end

  // BAND SHIFT OF THE BEAT'S BANK
  // Chroma moves by half the luma shift, which is exact because two-plane
  // shifts are even. Luma pair words take the luma shift.
  wire [AJG_BANK_SHIFT_W-1:0] tbw_dx_s0 = dec_beat_bank ?
      walk_bank_dx[AJG_BANK_SHIFT_W+:AJG_BANK_SHIFT_W] : walk_bank_dx[0+:AJG_BANK_SHIFT_W];
  wire [AJG_BANK_SHIFT_W-1:0] tbw_dy_s0 = dec_beat_bank ?
      walk_bank_dy[AJG_BANK_SHIFT_W+:AJG_BANK_SHIFT_W] : walk_bank_dy[0+:AJG_BANK_SHIFT_W];
  wire tbw_dx_sign_s0 = tbw_dx_s0[AJG_BANK_SHIFT_W-1];
  wire tbw_dy_sign_s0 = tbw_dy_s0[AJG_BANK_SHIFT_W-1];
  wire [REL_W-1:0] tbw_shift_x_s0 = dec_beat_plane ?
      {{(REL_W - AJG_BANK_SHIFT_W + 1) {tbw_dx_sign_s0}}, tbw_dx_s0[AJG_BANK_SHIFT_W-1:1]} :
      {{(REL_W - AJG_BANK_SHIFT_W) {tbw_dx_sign_s0}}, tbw_dx_s0};
  wire [REL_W-1:0] tbw_shift_y_s0 = dec_beat_plane ?
      {{(REL_W - AJG_BANK_SHIFT_W + 1) {tbw_dy_sign_s0}}, tbw_dy_s0[AJG_BANK_SHIFT_W-1:1]} :
      {{(REL_W - AJG_BANK_SHIFT_W) {tbw_dy_sign_s0}}, tbw_dy_s0};
  wire [REL_W-1:0] tbw_shift_band_s0 = tbw_layer_s0 ? tbw_ovl_band_shift :
      cfg_transposed ? tbw_shift_x_s0 : tbw_shift_y_s0;
  wire [REL_W-1:0] tbw_shift_along_s0 = cfg_transposed ? tbw_shift_y_s0 :
      tbw_pair_s0 ? {tbw_shift_x_s0[REL_W-1], tbw_shift_x_s0[REL_W-1:1]} : tbw_shift_x_s0;

  // SHIFTED BASES OF THE BEAT
  // The lanes keep their fetched positions, and the band's shift goes into
  // the bases they are measured from. This keeps the shift off the lane
  // adders, which sit behind the read master's beat queue.
  wire [POS_W-1:0] tbw_u_zero_s0 = tbw_cfg_down_q ? tbw_cfg_u_last_q :
      {1'b0, tbw_cfg_u_first_q[dec_beat_plane]};
  wire [REL_W-1:0] tbw_band_top_s0 = tbw_chroma_s0 ?
      {{(REL_W - AJG_GROUP_W - 3) {1'b0}}, dec_beat_group, 3'd0} :
      {{(REL_W - AJG_GROUP_W - 4) {1'b0}}, dec_beat_group, 4'd0};

  // STAGE 1: ELEMENT POSITIONS
  reg tbw_valid_s1;
  reg tbw_last_s1;
  reg tbw_bank_s1;
  reg tbw_layer_s1;
  reg tbw_write_s1;
  reg tbw_chroma_s1;
  reg tbw_pair_s1;
  reg [REL_W-1:0] tbw_band_base_s1;  // first band coordinate, 16g or 8g, plus the shift
  reg [REL_W-1:0] tbw_origin_x_s1;  // crop origin plus the shift
  reg [REL_W-1:0] tbw_origin_y_s1;
  reg [REL_W-1:0] tbw_u_base_s1;  // position of u = 0, or of the last u when u falls
  reg [POS_W-1:0] tbw_x_s1[0:LANES-1];
  reg [POS_W-1:0] tbw_y_s1[0:LANES-1];
  reg [AJG_WORD_W-1:0] tbw_data_s1[0:LANES-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbw_valid_s1 <= 1'b0;
      tbw_last_s1  <= 1'b0;
      tbw_bank_s1  <= 1'b0;
      tbw_layer_s1 <= 1'b0;
      tbw_write_s1 <= 1'b0;
    end else begin
      tbw_valid_s1 <= tbw_take_s0;
      tbw_last_s1  <= tbw_last_s0;
      tbw_bank_s1  <= dec_beat_bank;
      tbw_layer_s1 <= tbw_layer_s0;
      tbw_write_s1 <= tbw_layer_s0 || (tbw_cfg_rgb_q ? !dec_beat_plane : tbw_cfg_planar_q);
    end
  end

  always @(posedge clk) begin
    tbw_chroma_s1 <= tbw_chroma_s0;
    tbw_pair_s1 <= tbw_pair_s0;
    tbw_band_base_s1 <= tbw_band_top_s0 + tbw_shift_band_s0;
    tbw_origin_x_s1 <= tbw_layer_s0 ? tbw_ovl_origin_x :
        {{(REL_W - AJG_COORD_W) {1'b0}}, tbw_cfg_origin_x_q[dec_beat_plane]} + tbw_shift_x_s0;
    tbw_origin_y_s1 <= tbw_layer_s0 ? tbw_ovl_origin_y :
        {{(REL_W - AJG_COORD_W) {1'b0}}, tbw_cfg_origin_y_q[dec_beat_plane]} + tbw_shift_y_s0;
    tbw_u_base_s1 <= tbw_layer_s0 ? tbw_ovl_u_base :
        {{(REL_W - POS_W) {1'b0}}, tbw_u_zero_s0} + tbw_shift_along_s0;
  end

  genvar j;
  generate
    for (j = 0; j < LANES; j = j + 1) begin : g_lane_s1
      localparam [2:0] LANE = j;
      reg [OFFSET_X_W-1:0] offset_x;
      reg [OFFSET_Y_W-1:0] offset_y;
      wire [HALF_W-1:0] half_word = dec_beat_data[(LANES*tbw_half_q+j)*HALF_W+:HALF_W];

      // Lane offsets are bit fields of the beat index, lane and half, so no
      // adder is needed before the position add.
      always @(*) begin
        case ({
          tbw_layout_s0, tbw_pair_s0, tbw_two_cycle_s0
        })
          {
            AJG_LAYOUT_LINEAR, 2'b00
          } : begin
            offset_x = {2'd0, dec_beat_index, LANE};
            offset_y = 2'd0;
          end
          {
            AJG_LAYOUT_LINEAR, 2'b01
          } : begin
            offset_x = {1'd0, dec_beat_index, tbw_half_q, LANE};
            offset_y = 2'd0;
          end
          {
            AJG_LAYOUT_LINEAR, 2'b10
          } : begin
            offset_x = {1'd0, dec_beat_index, LANE, 1'b0};
            offset_y = 2'd0;
          end
          {
            AJG_LAYOUT_LINEAR, 2'b11
          } : begin
            offset_x = {dec_beat_index, tbw_half_q, LANE, 1'b0};
            offset_y = 2'd0;
          end
          {
            AJG_LAYOUT_TILE32, 2'b00
          } : begin
            offset_x = {4'd0, dec_beat_index[2:1], LANE[1:0]};
            offset_y = {dec_beat_index[0], LANE[2]};
          end
          {
            AJG_LAYOUT_TILE32, 2'b01
          } : begin
            offset_x = {3'd0, dec_beat_index, LANE[1:0]};
            offset_y = {tbw_half_q, LANE[2]};
          end
          {
            AJG_LAYOUT_TILE32, 2'b10
          } : begin
            offset_x = {3'd0, dec_beat_index, LANE[0], 1'b0};
            offset_y = LANE[2:1];
          end
          default: begin
            offset_x = {2'd0, dec_beat_index, tbw_half_q, LANE[0], 1'b0};
            offset_y = LANE[2:1];
          end
        endcase
      end

      always @(posedge clk) begin
        tbw_x_s1[j] <= {1'b0, dec_beat_x} + {{(POS_W - OFFSET_X_W) {1'b0}}, offset_x};
        tbw_y_s1[j] <= {1'b0, dec_beat_y} + {{(POS_W - OFFSET_Y_W) {1'b0}}, offset_y};
        if (!tbw_two_cycle_s0) begin
          tbw_data_s1[j] <= dec_beat_data[j*AJG_WORD_W+:AJG_WORD_W];
        end else if (tbw_pair_s0) begin
          tbw_data_s1[j] <= {
            {BYTE_W{1'b0}}, half_word[HALF_W-1:BYTE_W], {BYTE_W{1'b0}}, half_word[BYTE_W-1:0]
          };
        end else begin
          tbw_data_s1[j] <= {{(AJG_WORD_W - HALF_W) {1'b0}}, half_word};
        end
      end
    end
  endgenerate

  // STAGE 2: CROP OFFSETS, LINE AND POSITION
  reg tbw_valid_s2;
  reg tbw_last_s2;
  reg tbw_bank_s2;
  reg tbw_layer_s2;
  reg tbw_write_s2;
  reg [2:0] tbw_skew_s2;
  reg [POS_W-1:0] tbw_extent_x_s2;
  reg [POS_W-1:0] tbw_extent_y_s2;
  reg [REL_W-1:0] tbw_rel_x_s2[0:LANES-1];
  reg [REL_W-1:0] tbw_rel_y_s2[0:LANES-1];
  reg [REL_W-1:0] tbw_u_s2[0:LANES-1];
  reg [2:0] tbw_line_s2[0:LANES-1];  // region line mod 8, for the skew
  reg [LANES-1:0] tbw_group_hit_s2;
  reg [WORD_ADDR_W-1:0] tbw_line_base_s2[0:LANES-1];
  reg [AJG_WORD_W-1:0] tbw_data_s2[0:LANES-1];

  // Line starts as constant tables: l * MAX_LINE for RGB and transposed luma,
  // n * AJG_PAIR_STRIDE for the other luma lines (n = l) and the chroma lines
  // (n = 16 + k).
  wire [WORD_ADDR_W-1:0] tbw_line_base[0:AJG_BANK_LINES-1];
  wire [WORD_ADDR_W-1:0] tbw_pair_base[0:PS_LINES-1];
  genvar n;
  generate
    for (n = 0; n < AJG_BANK_LINES; n = n + 1) begin : g_line_base
      localparam integer LINE_BASE = n * MAX_LINE;
      assign tbw_line_base[n] = LINE_BASE[WORD_ADDR_W-1:0];
    end
    for (n = 0; n < PS_LINES; n = n + 1) begin : g_pair_base
      localparam integer PAIR_BASE = n * AJG_PAIR_STRIDE;
      assign tbw_pair_base[n] = PAIR_BASE[WORD_ADDR_W-1:0];
    end
  endgenerate

  wire tbw_on_pair_stride = tbw_cfg_planar_q && !tbw_layer_s1 && (tbw_chroma_s1 || !cfg_transposed);
  wire tbw_down_s1 = tbw_layer_s1 ? tbw_ovl_down : tbw_cfg_down_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbw_valid_s2 <= 1'b0;
      tbw_last_s2  <= 1'b0;
      tbw_bank_s2  <= 1'b0;
      tbw_layer_s2 <= 1'b0;
      tbw_write_s2 <= 1'b0;
    end else begin
      tbw_valid_s2 <= tbw_valid_s1;
      tbw_last_s2  <= tbw_last_s1;
      tbw_bank_s2  <= tbw_bank_s1;
      tbw_layer_s2 <= tbw_layer_s1;
      tbw_write_s2 <= tbw_write_s1;
    end
  end

  always @(posedge clk) begin
    tbw_skew_s2 <= tbw_layer_s1 ? tbw_ovl_skew : tbw_pair_s1 ? tbw_cfg_luma_skew_q : tbw_cfg_skew_q;
    tbw_extent_x_s2 <= tbw_layer_s1 ? tbw_ovl_extent_x : tbw_cfg_extent_x_q[tbw_chroma_s1];
    tbw_extent_y_s2 <= tbw_layer_s1 ? tbw_ovl_extent_y : tbw_cfg_extent_y_q[tbw_chroma_s1];
  end

  generate
    for (j = 0; j < LANES; j = j + 1) begin : g_lane_s2
      wire [POS_W-1:0] along = cfg_transposed ? tbw_y_s1[j] :
          tbw_pair_s1 ? {1'b0, tbw_x_s1[j][POS_W-1:1]} : tbw_x_s1[j];
      wire [REL_W-1:0] along_wide = {{(REL_W - POS_W) {1'b0}}, along};
      wire [REL_W-1:0] minuend = tbw_down_s1 ? tbw_u_base_s1 : along_wide;
      wire [REL_W-1:0] subtrahend = tbw_down_s1 ? along_wide : tbw_u_base_s1;

      // Chroma line k = c - 8g + 1 is kept from 0 to 9 (1 to 9 transposed).
      // The band offset, its hit and its line are formed for both
      // orientations, and the orientation picks one of them last. This keeps
      // its wide fan-out off the subtractors.
      wire [REL_W-1:0] offset_x = {{(REL_W - POS_W) {1'b0}}, tbw_x_s1[j]} - tbw_band_base_s1;
      wire [REL_W-1:0] offset_y = {{(REL_W - POS_W) {1'b0}}, tbw_y_s1[j]} - tbw_band_base_s1;
      wire group_hit_x = (offset_x[REL_W-1:4] == {(REL_W - 4) {1'b0}});
      wire group_hit_y = (offset_y[REL_W-1:4] == {(REL_W - 4) {1'b0}});
      wire chroma_hit_x = !offset_x[REL_W-1] && (offset_x[REL_W-2:0] <= CHROMA_LAST);
      wire chroma_hit_y = (!offset_y[REL_W-1] && (offset_y[REL_W-2:0] <= CHROMA_LAST)) ||
          (&offset_y);
      wire hit_x = tbw_chroma_s1 ? chroma_hit_x : group_hit_x;
      wire hit_y = tbw_chroma_s1 ? chroma_hit_y : group_hit_y;

      reg [3:0] line_x;
      reg [3:0] line_y;
      always @(*) begin
        if (tbw_chroma_s1) begin
          line_x = offset_x[3:0] + 1'b1;
          line_y = offset_y[3:0] + 1'b1;
        end else if (tbw_pair_s1) begin
          line_x = {1'b0, offset_x[3:1]};
          line_y = offset_y[3:0];
        end else begin
          line_x = offset_x[3:0];
          line_y = offset_y[3:0];
        end
      end

      wire [3:0] line = cfg_transposed ? line_x : line_y;

      always @(posedge clk) begin
        tbw_rel_x_s2[j] <= {{(REL_W - POS_W) {1'b0}}, tbw_x_s1[j]} - tbw_origin_x_s1;
        tbw_rel_y_s2[j] <= {{(REL_W - POS_W) {1'b0}}, tbw_y_s1[j]} - tbw_origin_y_s1;
        tbw_u_s2[j] <= minuend - subtrahend;
        tbw_line_s2[j] <= line[2:0];
        tbw_group_hit_s2[j] <= cfg_transposed ? hit_x : hit_y;
        tbw_line_base_s2[j] <= tbw_on_pair_stride ? tbw_pair_base[{tbw_chroma_s1, line}] :
            tbw_line_base[line];
        tbw_data_s2[j] <= tbw_data_s1[j];
      end
    end
  endgenerate

  // STAGE 3: MASK, SUB-BANK AND ADDRESS
  reg tbw_valid_s3;
  reg tbw_last_s3;
  reg tbw_bank_s3;
  reg tbw_layer_s3;
  reg [AJG_SUBBANKS-1:0] tbw_select_s3[0:LANES-1];  // one-hot sub-bank of a kept lane
  reg [SB_AW-1:0] tbw_addr_s3[0:LANES-1];
  reg [AJG_WORD_W-1:0] tbw_data_s3[0:LANES-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbw_valid_s3 <= 1'b0;
      tbw_last_s3  <= 1'b0;
      tbw_bank_s3  <= 1'b0;
      tbw_layer_s3 <= 1'b0;
    end else begin
      tbw_valid_s3 <= tbw_valid_s2;
      tbw_last_s3  <= tbw_last_s2;
      tbw_bank_s3  <= tbw_bank_s2;
      tbw_layer_s3 <= tbw_layer_s2;
    end
  end

  generate
    for (j = 0; j < LANES; j = j + 1) begin : g_lane_s3
      wire [REL_W-1:0] rel_x = tbw_rel_x_s2[j];
      wire [REL_W-1:0] rel_y = tbw_rel_y_s2[j];
      wire in_x = !rel_x[REL_W-1] &&
          (rel_x[REL_W-2:0] < {{(REL_W - 1 - POS_W) {1'b0}}, tbw_extent_x_s2});
      wire in_y = !rel_y[REL_W-1] &&
          (rel_y[REL_W-2:0] < {{(REL_W - 1 - POS_W) {1'b0}}, tbw_extent_y_s2});
      wire keep = tbw_valid_s2 && tbw_write_s2 && in_x && in_y && tbw_group_hit_s2[j];
      wire [2:0] line = tbw_line_s2[j];
      wire [2:0] skew = ({3{tbw_skew_s2[0]}} & line[2:0]) |
          ({3{tbw_skew_s2[1]}} & {line[1:0], 1'b0}) | ({3{tbw_skew_s2[2]}} & {line[0], 2'b00});
      wire [2:0] sub_bank = tbw_u_s2[j][2:0] + skew;
      /* verilator lint_off UNUSEDSIGNAL */
      // The low three bits select the sub-bank, not the word.
      wire [WORD_ADDR_W-1:0] word_addr = tbw_line_base_s2[j] +
          {{(WORD_ADDR_W - U_W) {1'b0}}, tbw_u_s2[j][U_W-1:0]};
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          tbw_select_s3[j] <= {AJG_SUBBANKS{1'b0}};
        end else begin
          tbw_select_s3[j] <= {{(AJG_SUBBANKS - 1) {1'b0}}, keep} << sub_bank;
        end
      end

      always @(posedge clk) begin
        tbw_addr_s3[j] <= word_addr[WORD_ADDR_W-1:3];
        tbw_data_s3[j] <= tbw_data_s2[j];
      end
    end
  endgenerate

  // STAGE 4: SUB-BANK CROSSBAR
  reg tbw_beat_done_s4;
  reg tbw_bank_s4;
  reg tbw_layer_s4;
  reg [AJG_SUBBANKS-1:0] tbw_wr_en_s4;
  reg [AJG_SUBBANKS*SB_AW-1:0] tbw_wr_addr_s4;
  reg [AJG_SUBBANKS*AJG_WORD_W-1:0] tbw_wr_data_s4;

  reg [AJG_SUBBANKS-1:0] tbw_wr_en_c;
  reg [AJG_SUBBANKS*SB_AW-1:0] tbw_wr_addr_c;
  reg [AJG_SUBBANKS*AJG_WORD_W-1:0] tbw_wr_data_c;
  integer sb;
  integer lane;

  // The mapping puts the kept lanes of a cycle on distinct sub-banks, so
  // the crossbar is a plain AND-OR of one-hot selects.
  always @(*) begin
    tbw_wr_en_c   = {AJG_SUBBANKS{1'b0}};
    tbw_wr_addr_c = {(AJG_SUBBANKS * SB_AW) {1'b0}};
    tbw_wr_data_c = {(AJG_SUBBANKS * AJG_WORD_W) {1'b0}};
    for (sb = 0; sb < AJG_SUBBANKS; sb = sb + 1) begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        tbw_wr_en_c[sb] = tbw_wr_en_c[sb] | tbw_select_s3[lane][sb];
        tbw_wr_addr_c[sb*SB_AW+:SB_AW] = tbw_wr_addr_c[sb*SB_AW+:SB_AW] |
            ({SB_AW{tbw_select_s3[lane][sb]}} & tbw_addr_s3[lane]);
        tbw_wr_data_c[sb*AJG_WORD_W+:AJG_WORD_W] = tbw_wr_data_c[sb*AJG_WORD_W+:AJG_WORD_W] |
            ({AJG_WORD_W{tbw_select_s3[lane][sb]}} & tbw_data_s3[lane]);
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbw_beat_done_s4 <= 1'b0;
      tbw_bank_s4      <= 1'b0;
      tbw_layer_s4     <= 1'b0;
      tbw_wr_en_s4     <= {AJG_SUBBANKS{1'b0}};
    end else begin
      tbw_beat_done_s4 <= tbw_valid_s3 && tbw_last_s3;
      tbw_bank_s4      <= tbw_bank_s3;
      tbw_layer_s4     <= tbw_layer_s3;
      tbw_wr_en_s4     <= tbw_wr_en_c;
    end
  end

  always @(posedge clk) begin
    tbw_wr_addr_s4 <= tbw_wr_addr_c;
    tbw_wr_data_s4 <= tbw_wr_data_c;
  end

  assign tbw_wr_bank = tbw_bank_s4;
  assign tbw_wr_layer = tbw_layer_s4;
  assign tbw_wr_en = tbw_wr_en_s4;
  assign tbw_wr_addr = tbw_wr_addr_s4;
  assign tbw_wr_data = tbw_wr_data_s4;
  assign tbw_beat_done = tbw_beat_done_s4;
  assign tbw_beat_bank = tbw_bank_s4;

endmodule
