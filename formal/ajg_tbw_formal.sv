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
    input logic axr_beat_valid,
    input logic [255:0] axr_beat_data,
    input logic [2:0] axr_beat_index,
    input logic axr_beat_bank,
    input logic axr_beat_plane,
    input logic [12:0] axr_beat_x,
    input logic [12:0] axr_beat_y,
    input logic [8:0] axr_beat_group,
    input logic [2:0] lane_pick
);

  `include "ajg_defs.vh"

  parameter MAX_LINE = 16;
  parameter PLANAR = 0;  // NV12 and P010 instead of the RGB formats

  localparam SB_AW = $clog2(2 * MAX_LINE);
  localparam LANES = AJG_SUBBANKS;
  localparam LATENCY = 4;  // scatter cycle to write port
  localparam W = 16;  // wide enough for any position, offset or difference
  localparam PS = ((MAX_LINE / 2 + 1 + 7) / 8) * 8;  // pair stride of the two-plane regions

  wire cfg_transposed = cfg_rot[0];

  logic tbw_beat_ready;
  logic tbw_wr_bank;
  logic [AJG_SUBBANKS-1:0] tbw_wr_en;
  logic [AJG_SUBBANKS*SB_AW-1:0] tbw_wr_addr;
  logic [AJG_SUBBANKS*AJG_WORD_W-1:0] tbw_wr_data;
  logic tbw_beat_done;
  logic tbw_beat_bank;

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
      .axr_beat_valid(axr_beat_valid),
      .tbw_beat_ready(tbw_beat_ready),
      .axr_beat_data (axr_beat_data),
      .axr_beat_resp (2'b00),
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
  always_ff @(posedge clk) begin
    fmt_p <= cfg_fmt;
    layout_p <= cfg_layout;
    rot_p <= cfg_rot;
    mirror_p <= cfg_mirror;
    src_p <= {cfg_src_h, cfg_src_w, cfg_src_y, cfg_src_x};
  end

  always_comb begin
    if (started_q) begin
      assume (cfg_fmt == fmt_p && cfg_layout == layout_p && cfg_rot == rot_p &&
              cfg_mirror == mirror_p);
      assume (cfg_src_x == src_p[0] && cfg_src_y == src_p[1] && cfg_src_w == src_p[2] &&
              cfg_src_h == src_p[3]);
    end
    if (PLANAR != 0)
      assume (planar);
      else assume (rgb);
    assume (out_w != 0 && !out_w[0] && out_w <= MAX_LINE && out_h != 0);
    assume (W'(cfg_src_x) + W'(cfg_src_w) <= 8192 && W'(cfg_src_y) + W'(cfg_src_h) <= 8192);
  end

  // SCATTER CYCLES
  // tbw runs from the second cycle after reset, and a beat of RGB565 or
  // NV12 takes two scatter cycles while the beat is held.
  logic run_q;
  logic half_q;
  wire  scatter = axr_beat_valid && run_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q  <= 1'b0;
      half_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
      if (scatter) half_q <= two_cycle && !half_q;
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
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) beat_held_q <= 1'b0;
    else beat_held_q <= axr_beat_valid && !tbw_beat_ready;
  end

  always_ff @(posedge clk) begin
    data_p  <= axr_beat_data;
    index_p <= axr_beat_index;
    bank_p  <= axr_beat_bank;
    plane_p <= axr_beat_plane;
    x_p     <= axr_beat_x;
    y_p     <= axr_beat_y;
    group_p <= axr_beat_group;
  end

  // ELEMENT SIZES
  // log2 of the element bytes of a plane, from the memory format table
  function automatic logic [1:0] size_log2(input logic plane);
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
  wire  [  1:0] beat_size = size_log2(axr_beat_plane);
  wire  [W-1:0] tile_col = W'(axr_beat_x[4:0]);
  logic [W-1:0] tile_run;  // first column of the beat in the request, plus its width
  always_comb begin
    case (beat_size)
      2'd0: tile_run = 8 * W'(axr_beat_index) + 8;
      2'd1: tile_run = 4 * W'(axr_beat_index) + 4;
      default: tile_run = 4 * W'(axr_beat_index[2:1]) + 4;
    endcase
  end

  always_comb begin
    if (rst_n && beat_held_q) begin
      assume (axr_beat_valid && axr_beat_data == data_p && axr_beat_index == index_p &&
              axr_beat_bank == bank_p && axr_beat_plane == plane_p && axr_beat_x == x_p &&
              axr_beat_y == y_p && axr_beat_group == group_p);
    end
    if (cfg_layout == AJG_LAYOUT_LINEAR) begin
      case (beat_size)
        2'd0: assume (axr_beat_x[4:0] == 0);
        2'd1: assume (axr_beat_x[3:0] == 0);
        default: assume (axr_beat_x[2:0] == 0);
      endcase
    end else begin
      assume (axr_beat_x[1:0] == 0 && axr_beat_y[1:0] == 0 && tile_col + tile_run <= 32);
      if (beat_size == 2'd0) assume (!axr_beat_x[2]);
    end
  end

  // ELEMENT POSITIONS
  // Each word of the scatter cycle is placed from the byte it starts at and
  // the surface layout, independently of the unit's own arithmetic. A luma
  // word of a two-plane format holds two samples, and its position is that
  // of the even one.
  wire pair = planar && !axr_beat_plane;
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

      first_byte = two_cycle ? 16 * W'(half_q) + 2 * W'(j) : 4 * W'(j);
      offset = 32 * W'(axr_beat_index) + first_byte;
      if (cfg_layout == AJG_LAYOUT_LINEAR) begin
        x = W'(axr_beat_x) + (offset >> beat_size);
        y = W'(axr_beat_y);
      end else begin
        in_micro = offset & ((W'(16) << beat_size) - 1);
        element = in_micro >> beat_size;
        x = W'(axr_beat_x) + 4 * (offset >> (4 + beat_size)) + W'(element[1:0]);
        y = W'(axr_beat_y) + W'(element[3:2]);
      end
      x_pos[j] = x[13:0];
      y_pos[j] = y[13:0];

      bytes = axr_beat_data[8*first_byte+:16];
      if (!two_cycle) word[j] = axr_beat_data[32*j+:32];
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

  function automatic place_t place(input logic [13:0] x_in, input logic [13:0] y_in,
                                   input logic [8:0] group, input logic plane);
    logic [W-1:0] x;
    logic [W-1:0] y;
    logic [W-1:0] band_coord;
    logic [W-1:0] along;
    logic [W-1:0] word_index;
    logic [W-1:0] band_top;
    logic [2:0] a;
    place_t result;

    x = W'(x_in);
    y = W'(y_in);
    band_coord = cfg_transposed ? x : y;
    band_top = 8 * W'(group);
    if (!planar) begin
      along = cfg_transposed ? y - W'(cfg_src_y) : x - W'(cfg_src_x);
      result.u = u_down ? out_w - 1 - along : along;
      result.line = W'(band_coord[3:0]);
      result.group_hit = band_coord[W-1:4] == (W - 4)'(group);
      result.keep = !plane && x >= W'(cfg_src_x) && x - W'(cfg_src_x) < W'(cfg_src_w) &&
          y >= W'(cfg_src_y) && y - W'(cfg_src_y) < W'(cfg_src_h) && result.group_hit;
      result.line_base = result.line * MAX_LINE;
      a = skew;
    end else if (!plane) begin
      result.u = cfg_transposed ? y - W'(cfg_src_y) : (x >> 1) - (W'(cfg_src_x) >> 1);
      result.line = cfg_transposed ? W'(band_coord[3:1]) : W'(band_coord[3:0]);
      result.group_hit = band_coord[W-1:4] == (W - 4)'(group);
      result.keep = y >= W'(cfg_src_y) && y - W'(cfg_src_y) < W'(cfg_src_h) &&
          x + 1 >= W'(cfg_src_x) && x < W'(cfg_src_x) + W'(cfg_src_w) && result.group_hit;
      result.line_base = result.line * (cfg_transposed ? MAX_LINE : PS);
      a = luma_skew;
    end else begin
      result.u = cfg_transposed ? y - chroma_y_lo : x - chroma_x_lo;
      result.line = band_coord + 1 - band_top;
      result.group_hit = band_coord + 1 >= band_top + W'(cfg_transposed) &&
          band_coord + 1 <= band_top + 9;
      result.keep = x >= chroma_x_lo && x <= chroma_x_hi && y >= chroma_y_lo &&
          y <= chroma_y_hi && result.group_hit;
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
                x_pos[i], y_pos[i], axr_beat_group, axr_beat_plane
            ).sub_bank == place(
                x_pos[j], y_pos[j], axr_beat_group, axr_beat_plane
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
  logic [LATENCY-1:0] plane_d;
  logic [LATENCY-1:0][8:0] group_d;
  logic [LATENCY-1:0][LANES-1:0][13:0] x_d;
  logic [LATENCY-1:0][LANES-1:0][13:0] y_d;
  logic [LATENCY-1:0][LANES-1:0][AJG_WORD_W-1:0] word_d;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_d <= '0;
      done_d  <= '0;
    end else begin
      valid_d <= {valid_d[LATENCY-2:0], scatter};
      done_d  <= {done_d[LATENCY-2:0], scatter && (!two_cycle || half_q)};
    end
  end

  always_ff @(posedge clk) begin
    bank_d  <= {bank_d[LATENCY-2:0], axr_beat_bank};
    plane_d <= {plane_d[LATENCY-2:0], axr_beat_plane};
    group_d <= {group_d[LATENCY-2:0], axr_beat_group};
    x_d     <= {x_d[LATENCY-2:0], x_pos};
    y_d     <= {y_d[LATENCY-2:0], y_pos};
    word_d  <= {word_d[LATENCY-2:0], word};
  end

  // Placement of every lane at every stage
  place_t [LATENCY-1:0][LANES-1:0] placed;
  logic   [LATENCY-1:0][LANES-1:0] kept_lane;
  always_comb begin
    for (int s = 0; s < LATENCY; s++) begin
      for (int j = 0; j < LANES; j++) begin
        placed[s][j] = place(x_d[s][j], y_d[s][j], group_d[s], plane_d[s]);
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
      a_ready : assert (tbw_beat_ready == (run_q && (!two_cycle || half_q)));
      a_no_conflict : assert ($countones(tbw_wr_en) == kept);
      a_beat_done : assert (tbw_beat_done == done_d[LATENCY-1]);
      if (tbw_beat_done || |tbw_wr_en) a_beat_bank : assert (tbw_wr_bank == bank_d[LATENCY-1]);
    end
  end

  // One lane, picked in the reset cycle, stands for every lane.
  logic [2:0] lane;
  always_ff @(posedge clk) if (!started_q) lane <= lane_pick;

  // REACHABILITY
  always_comb begin
    if (rst_n) begin
      c_full_scatter : cover (kept == 8 && !two_cycle && !plane_d[LATENCY-1]);
      c_full_half_scatter : cover (kept == 8 && two_cycle && !plane_d[LATENCY-1]);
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

  // INDUCTION HELPERS
  // Each pipeline stage of the unit is tied to the model, so that the proof
  // needs no long unrolling. They are proved like the checks.
  logic settled;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) settled <= 1'b0;
    else settled <= 1'b1;
  end

  // RGB formats have no plane 1, and its beats are dropped
  function automatic logic written(input logic plane);
    return rgb ? !plane : planar;
  endfunction

  wire [W-1:0] u_first = cfg_transposed ? W'(cfg_src_y) : W'(cfg_src_x);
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
    end
    if (rst_n && !settled) begin
      h_reset :
      assert (!u_tbw.tbw_run_q && !u_tbw.tbw_half_q && valid_d == 0 && u_tbw.tbw_select_s3[0] == 0);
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
            plane_d[0]
        ) && u_tbw.tbw_chroma_s1 == plane_d[0] && u_tbw.tbw_pair_s1 == (planar && !plane_d[0]) &&
            u_tbw.tbw_group_s1 == group_d[0] &&
            u_tbw.tbw_group_above_s1 == 11'(group_d[0]) - 11'd1 &&
            u_tbw.tbw_group_below_s1 == 11'(group_d[0]) + 11'd1 && u_tbw.tbw_bank_s1 == bank_d[0]);
      if (valid_d[1])
        h_s2_beat :
        assert (u_tbw.tbw_write_s2 == written(
            plane_d[1]
        ) && u_tbw.tbw_bank_s2 == bank_d[1] &&
            u_tbw.tbw_skew_s2 == ((planar && !plane_d[1]) ? luma_skew : skew));
      if (valid_d[2]) h_s3_beat : assert (u_tbw.tbw_bank_s3 == bank_d[2]);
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
          if (planar && !plane_d[s]) h_pair_even : assert (!x_d[s][j][0]);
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
        if (written(plane_d[1]))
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
