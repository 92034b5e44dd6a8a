// Band planner and read request generator
module ajg_walk (
    clk,
    rst_n,
    cfg_base,
    cfg_plane1_offset,
    cfg_pitch,
    cfg_fmt,
    cfg_layout,
    cfg_rot,
    cfg_mirror,
    cfg_transposed,
    cfg_src_x,
    cfg_src_y,
    cfg_src_w,
    cfg_src_h,
    cfg_band_last,
    cfg_shift_en,
    cfg_shift_max,
    cfg_shift_dx,
    cfg_shift_dy,
    cfg_ovl_en,
    cfg_ovl_base,
    cfg_ovl_pitch,
    cfg_ovl_fmt,
    cfg_ovl_layout,
    cfg_ovl_crop_x,
    cfg_ovl_crop_y,
    cfg_ovl_crop_w,
    cfg_ovl_crop_h,
    cfg_ovl_dx,
    cfg_ovl_dy,
    cfg_compressed,
    cfg_hdr_base,
    cfg_hdr_pitch,
    cfg_ovl_compressed,
    cfg_ovl_hdr_base,
    cfg_ovl_hdr_pitch,
    tgen_frame_start,
    tgen_prefetch,
    tgen_shift_latch,
    tgen_shift_pair,
    tgen_shift_band,
    mon_abort,
    mon_abort_band,
    tbuf_bank_free,
    axr_hdr_valid,
    axr_hdr_data,
    axr_hdr_resp,
    axr_hdr_index,
    axr_hdr_x,
    axr_hdr_y,
    axr_hdr_group,
    axr_hdr_band,
    axr_hdr_layer,
    axr_hdr_old,
    walk_req_valid,
    axr_req_ready,
    walk_req_addr,
    walk_req_len,
    walk_req_bank,
    walk_req_plane,
    walk_req_x,
    walk_req_y,
    walk_req_group,
    walk_req_band,
    walk_req_last,
    walk_req_layer,
    walk_req_hdr,
    walk_req_comp,
    walk_req_code,
    walk_band_start,
    walk_band_bank,
    walk_band_band,
    walk_idle,
    walk_shift_last_dx,
    walk_shift_last_dy,
    walk_bank_dx,
    walk_bank_dy
);

  /* verilator lint_off UNUSEDPARAM */
  // Shared constants, most of them unused here
  `include "ajg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam OFFSET_W = 32;
  localparam BASE_LOW_W = OFFSET_W - 1;
  localparam START_SPLIT = 20;  // plane 1 start is added in two halves
  localparam GROUP_LOG2 = 4;
  localparam BANK_W = AJG_BANK_SHIFT_W;

  parameter OVERLAY = 1;  // 0: no overlay fetch
  parameter MAX_LINE = 2160;  // sizes the header RAM

  // CONTROL STATES
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_FRAME = 3'd1;  // frame constants settle
  localparam [2:0] ST_BAND = 3'd2;  // band geometry settles
  localparam [2:0] ST_WAIT = 3'd3;  // bank of the band not yet free
  localparam [2:0] ST_RUN = 3'd4;
  localparam [2:0] ST_SHIFT = 3'd5;  // shift of the band not yet latched

  // Settle times cover the frame stages here and in ajg_walk_plane, then the
  // band range register and the six band stages of ajg_walk_plane.
  localparam [2:0] FRAME_SETTLE = 3'd3;
  localparam [2:0] BAND_SETTLE = 3'd7;

  input clk;
  input rst_n;
  input [AJG_ADDR_W-1:0] cfg_base;
  input [AJG_OFFSET_W-1:0] cfg_plane1_offset;
  input [AJG_PITCH_W-1:0] cfg_pitch;
  input [2:0] cfg_fmt;
  input cfg_layout;
  input [1:0] cfg_rot;
  input cfg_mirror;
  input cfg_transposed;
  input [AJG_COORD_W-1:0] cfg_src_x;
  input [AJG_COORD_W-1:0] cfg_src_y;
  input [AJG_COORD_W-1:0] cfg_src_w;
  input [AJG_COORD_W-1:0] cfg_src_h;
  input [AJG_BAND_W-1:0] cfg_band_last;
  input cfg_shift_en;
  input [AJG_COORD_W-1:0] cfg_shift_max;
  input [AJG_SHIFT_W-1:0] cfg_shift_dx;  // live, signed
  input [AJG_SHIFT_W-1:0] cfg_shift_dy;
  input cfg_ovl_en;
  input [AJG_ADDR_W-1:0] cfg_ovl_base;
  input [AJG_PITCH_W-1:0] cfg_ovl_pitch;
  input [2:0] cfg_ovl_fmt;
  input cfg_ovl_layout;
  input [AJG_COORD_W-1:0] cfg_ovl_crop_x;  // footprint in the base layer's source
  input [AJG_COORD_W-1:0] cfg_ovl_crop_y;
  input [AJG_COORD_W-1:0] cfg_ovl_crop_w;
  input [AJG_COORD_W-1:0] cfg_ovl_crop_h;
  input [AJG_OVL_SHIFT_W-1:0] cfg_ovl_dx;  // overlay source minus footprint, signed
  input [AJG_OVL_SHIFT_W-1:0] cfg_ovl_dy;
  input cfg_compressed;
  input [AJG_ADDR_W-1:0] cfg_hdr_base;
  input [AJG_PITCH_W-1:0] cfg_hdr_pitch;
  input cfg_ovl_compressed;
  input [AJG_ADDR_W-1:0] cfg_ovl_hdr_base;
  input [AJG_PITCH_W-1:0] cfg_ovl_hdr_pitch;
  input tgen_frame_start;
  input tgen_prefetch;
  input tgen_shift_latch;
  input tgen_shift_pair;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the band's parity picks a pending copy.
  input [AJG_BAND_W-1:0] tgen_shift_band;
  /* verilator lint_on UNUSEDSIGNAL */
  input mon_abort;
  input [AJG_BAND_W-1:0] mon_abort_band;  // first failing band, 0 for all bands
  input [1:0] tbuf_bank_free;
  input axr_hdr_valid;
  input [AJG_BEAT_W-1:0] axr_hdr_data;
  /* verilator lint_off UNUSEDSIGNAL */
  // A header error beat fails its band in mon before any block of the band
  // reads its records, so the response is not needed here.
  input [1:0] axr_hdr_resp;
  /* verilator lint_on UNUSEDSIGNAL */
  input [AJG_LEN_W-1:0] axr_hdr_index;
  input [AJG_COORD_W-1:0] axr_hdr_x;
  input [AJG_COORD_W-1:0] axr_hdr_y;
  input [AJG_GROUP_W-1:0] axr_hdr_group;
  input [AJG_BAND_W-1:0] axr_hdr_band;
  input axr_hdr_layer;
  input axr_hdr_old;
  output walk_req_valid;
  input axr_req_ready;
  output [AJG_ADDR_W-1:0] walk_req_addr;
  output [AJG_LEN_W-1:0] walk_req_len;
  output walk_req_bank;
  output walk_req_plane;
  output [AJG_COORD_W-1:0] walk_req_x;
  output [AJG_COORD_W-1:0] walk_req_y;
  output [AJG_GROUP_W-1:0] walk_req_group;
  output [AJG_BAND_W-1:0] walk_req_band;
  output walk_req_last;
  output walk_req_layer;
  output walk_req_hdr;
  output walk_req_comp;
  output [AJG_CODE_W-1:0] walk_req_code;
  output walk_band_start;
  output walk_band_bank;
  output [AJG_BAND_W-1:0] walk_band_band;
  output walk_idle;
  output [AJG_SHIFT_W-1:0] walk_shift_last_dx;  // last latched, for SHIFT_STATUS
  output [AJG_SHIFT_W-1:0] walk_shift_last_dy;
  output [2*AJG_BANK_SHIFT_W-1:0] walk_bank_dx;  // shift of the band in each bank
  output [2*AJG_BANK_SHIFT_W-1:0] walk_bank_dy;

  // FORMAT AND ORIENTATION
  reg [1:0] walk_bpp_log2;

  always @(*) begin
    case (cfg_fmt)
      AJG_FMT_RGB565: walk_bpp_log2 = 2'd1;
      AJG_FMT_NV12:   walk_bpp_log2 = 2'd0;
      AJG_FMT_P010:   walk_bpp_log2 = 2'd1;
      default:        walk_bpp_log2 = 2'd2;
    endcase
  end

  wire walk_ascending = cfg_rot == AJG_ROT_0 || (cfg_rot == AJG_ROT_90 && !cfg_mirror) ||
      (cfg_rot == AJG_ROT_270 && cfg_mirror);

  // COMPRESSED LAYERS
  // With neither layer compressed no header read is planned and the lookup
  // stage is bypassed, so the request stream is that of TILE32.
  wire walk_base_comp = cfg_compressed;
  wire walk_ovl_comp = (OVERLAY != 0) && cfg_ovl_en && cfg_ovl_compressed;
  wire walk_comp_any = walk_base_comp || walk_ovl_comp;

  // FRAME CONSTANTS
  reg walk_two_plane_f1;
  reg [1:0] walk_luma_bpp_f1;
  reg [1:0] walk_chroma_bpp_f1;
  reg [AJG_COORD_W-1:0] walk_left_f1;  // luma crop edges, inclusive
  reg [AJG_COORD_W-1:0] walk_right_f1;
  reg [AJG_COORD_W-1:0] walk_top_f1;
  reg [AJG_COORD_W-1:0] walk_bottom_f1;
  reg [START_SPLIT:0] walk_start_low_f1;  // plane 1 start, low half and carry
  reg [AJG_ADDR_W-1:0] walk_chroma_start_f2;

  wire [AJG_ADDR_W-START_SPLIT-1:0] walk_start_high = cfg_base[AJG_ADDR_W-1:START_SPLIT] +
      {{(AJG_ADDR_W - AJG_OFFSET_W) {1'b0}}, cfg_plane1_offset[AJG_OFFSET_W-1:START_SPLIT]} +
      {{(AJG_ADDR_W - START_SPLIT - 1) {1'b0}}, walk_start_low_f1[START_SPLIT]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_two_plane_f1    <= 1'b0;
      walk_luma_bpp_f1     <= 2'd0;
      walk_chroma_bpp_f1   <= 2'd0;
      walk_left_f1         <= {AJG_COORD_W{1'b0}};
      walk_right_f1        <= {AJG_COORD_W{1'b0}};
      walk_top_f1          <= {AJG_COORD_W{1'b0}};
      walk_bottom_f1       <= {AJG_COORD_W{1'b0}};
      walk_start_low_f1    <= {(START_SPLIT + 1) {1'b0}};
      walk_chroma_start_f2 <= {AJG_ADDR_W{1'b0}};
    end else begin
      walk_two_plane_f1 <= cfg_fmt == AJG_FMT_NV12 || cfg_fmt == AJG_FMT_P010;
      walk_luma_bpp_f1 <= walk_bpp_log2;
      walk_chroma_bpp_f1 <= cfg_fmt == AJG_FMT_NV12 ? 2'd1 : 2'd2;
      walk_left_f1 <= cfg_src_x;
      walk_right_f1 <= cfg_src_x + cfg_src_w - 1'b1;
      walk_top_f1 <= cfg_src_y;
      walk_bottom_f1 <= cfg_src_y + cfg_src_h - 1'b1;
      walk_start_low_f1 <= {1'b0, cfg_base[START_SPLIT-1:0]} +
          {1'b0, cfg_plane1_offset[START_SPLIT-1:0]};
      walk_chroma_start_f2 <= {walk_start_high, walk_start_low_f1[START_SPLIT-1:0]};
    end
  end

  wire [AJG_GROUP_W-1:0] walk_group_lo = cfg_transposed ?
      walk_left_f1[AJG_COORD_W-1:GROUP_LOG2] : walk_top_f1[AJG_COORD_W-1:GROUP_LOG2];
  wire [AJG_GROUP_W-1:0] walk_group_hi = cfg_transposed ?
      walk_right_f1[AJG_COORD_W-1:GROUP_LOG2] : walk_bottom_f1[AJG_COORD_W-1:GROUP_LOG2];
  wire [AJG_GROUP_W-1:0] walk_group_first = walk_ascending ? walk_group_lo : walk_group_hi;

  // BAND RANGES
  // Chroma takes elements 8g to 8g + 8 across a transposed band and 8g - 1
  // to 8g + 8 otherwise, for the upsampling filter at the band edges.
  reg [AJG_GROUP_W-1:0] walk_group_q;
  reg [AJG_COORD_W-1:0] walk_luma_first_q;
  reg [AJG_COORD_W-1:0] walk_luma_last_q;
  reg [AJG_COORD_W-1:0] walk_chroma_first_q;
  reg [AJG_COORD_W-1:0] walk_chroma_last_q;

  wire [AJG_GROUP_W:0] walk_group_next = {1'b0, walk_group_q} + 1'b1;
  wire [AJG_GROUP_W-1:0] walk_group_prev = walk_group_q - 1'b1;
  wire walk_chroma_start_at_group = cfg_transposed || walk_group_q == {AJG_GROUP_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_luma_first_q   <= {AJG_COORD_W{1'b0}};
      walk_luma_last_q    <= {AJG_COORD_W{1'b0}};
      walk_chroma_first_q <= {AJG_COORD_W{1'b0}};
      walk_chroma_last_q  <= {AJG_COORD_W{1'b0}};
    end else begin
      walk_luma_first_q <= {walk_group_q, 4'h0};
      walk_luma_last_q <= {walk_group_q, 4'hf};
      walk_chroma_first_q <= walk_chroma_start_at_group ? {1'b0, walk_group_q, 3'b000} :
          {1'b0, walk_group_prev, 3'b111};
      walk_chroma_last_q <= {walk_group_next, 3'b000};
    end
  end

  // PLANES
  // The band shift reaches the planes in their own elements, modulo 2^13.
  // Two-plane shifts are even, so the chroma plane takes dx / 2 and dy / 2
  // exactly.
  reg [2:0] walk_state_q;
  reg [AJG_BAND_W-1:0] walk_band_q;
  reg [BANK_W-1:0] walk_band_dx_q;  // shift of the band being planned
  reg [BANK_W-1:0] walk_band_dy_q;
  wire walk_band_load;
  wire walk_luma_ready;
  wire walk_luma_valid;
  wire [OFFSET_W-1:0] walk_luma_offset;
  wire [AJG_COORD_W-1:0] walk_luma_beats_m1;
  wire [AJG_COORD_W-1:0] walk_luma_x;
  wire [AJG_COORD_W-1:0] walk_luma_y;
  wire walk_luma_last;
  wire walk_kill;
  wire walk_chroma_ready;
  wire walk_chroma_valid;
  wire [OFFSET_W-1:0] walk_chroma_offset;
  wire [AJG_COORD_W-1:0] walk_chroma_beats_m1;
  wire [AJG_COORD_W-1:0] walk_chroma_x;
  wire [AJG_COORD_W-1:0] walk_chroma_y;
  wire walk_chroma_last;

  ajg_walk_plane u_luma (
      .clk                  (clk),
      .rst_n                (rst_n),
      .walk_plane_base_low  (cfg_base[BASE_LOW_W-1:0]),
      .walk_plane_pitch     (cfg_pitch),
      .walk_plane_bpp_log2  (walk_luma_bpp_f1),
      .walk_plane_tiled     (cfg_layout),
      .walk_plane_transposed(cfg_transposed),
      .walk_plane_left      (walk_left_f1),
      .walk_plane_right     (walk_right_f1),
      .walk_plane_top       (walk_top_f1),
      .walk_plane_bottom    (walk_bottom_f1),
      .walk_band_shift_x    (walk_band_dx_q[AJG_COORD_W-1:0]),
      .walk_band_shift_y    (walk_band_dy_q[AJG_COORD_W-1:0]),
      .walk_band_first      (walk_luma_first_q),
      .walk_band_last       (walk_luma_last_q),
      .walk_band_load       (walk_band_load),
      .walk_plane_flush     (walk_kill),
      .walk_run_ready       (walk_luma_ready),
      .walk_run_valid       (walk_luma_valid),
      .walk_run_offset      (walk_luma_offset),
      .walk_run_beats_m1    (walk_luma_beats_m1),
      .walk_run_x           (walk_luma_x),
      .walk_run_y           (walk_luma_y),
      .walk_run_last        (walk_luma_last)
  );

  ajg_walk_plane u_chroma (
      .clk                  (clk),
      .rst_n                (rst_n),
      .walk_plane_base_low  (walk_chroma_start_f2[BASE_LOW_W-1:0]),
      .walk_plane_pitch     (cfg_pitch),
      .walk_plane_bpp_log2  (walk_chroma_bpp_f1),
      .walk_plane_tiled     (cfg_layout),
      .walk_plane_transposed(cfg_transposed),
      .walk_plane_left      ({1'b0, walk_left_f1[AJG_COORD_W-1:1]}),
      .walk_plane_right     ({1'b0, walk_right_f1[AJG_COORD_W-1:1]}),
      .walk_plane_top       ({1'b0, walk_top_f1[AJG_COORD_W-1:1]}),
      .walk_plane_bottom    ({1'b0, walk_bottom_f1[AJG_COORD_W-1:1]}),
      .walk_band_shift_x    (walk_band_dx_q[BANK_W-1:1]),
      .walk_band_shift_y    (walk_band_dy_q[BANK_W-1:1]),
      .walk_band_first      (walk_chroma_first_q),
      .walk_band_last       (walk_chroma_last_q),
      .walk_band_load       (walk_band_load && walk_two_plane_f1),
      .walk_plane_flush     (walk_kill),
      .walk_run_ready       (walk_chroma_ready),
      .walk_run_valid       (walk_chroma_valid),
      .walk_run_offset      (walk_chroma_offset),
      .walk_run_beats_m1    (walk_chroma_beats_m1),
      .walk_run_x           (walk_chroma_x),
      .walk_run_y           (walk_chroma_y),
      .walk_run_last        (walk_chroma_last)
  );

  // OVERLAY PLANE
  // The overlay iterator takes the base band's range, clamps it to the
  // footprint and moves it by the offset. The offset enters modulo 2^13 like
  // the band shift. That is exact, because commit check 14 keeps every
  // fetched overlay position below 8,192, so bits 14:13 are not used.
  wire walk_ovl_ready;
  wire walk_ovl_valid;
  wire [OFFSET_W-1:0] walk_ovl_offset;
  wire [AJG_COORD_W-1:0] walk_ovl_beats_m1;
  wire [AJG_COORD_W-1:0] walk_ovl_x;
  wire [AJG_COORD_W-1:0] walk_ovl_y;
  wire walk_ovl_last;
  wire [1:0] walk_ovl_bpp_log2;
  wire walk_ovl_tiled;

  generate
    if (OVERLAY != 0) begin : g_overlay
      reg [1:0] walk_ovl_bpp_f1;
      reg [AJG_COORD_W-1:0] walk_ovl_left_f1;  // footprint edges, inclusive
      reg [AJG_COORD_W-1:0] walk_ovl_right_f1;
      reg [AJG_COORD_W-1:0] walk_ovl_top_f1;
      reg [AJG_COORD_W-1:0] walk_ovl_bottom_f1;
      wire [2*(AJG_OVL_SHIFT_W-AJG_COORD_W)-1:0] walk_ovl_unused = {
        cfg_ovl_dx[AJG_OVL_SHIFT_W-1:AJG_COORD_W], cfg_ovl_dy[AJG_OVL_SHIFT_W-1:AJG_COORD_W]
      };

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          walk_ovl_bpp_f1    <= 2'd0;
          walk_ovl_left_f1   <= {AJG_COORD_W{1'b0}};
          walk_ovl_right_f1  <= {AJG_COORD_W{1'b0}};
          walk_ovl_top_f1    <= {AJG_COORD_W{1'b0}};
          walk_ovl_bottom_f1 <= {AJG_COORD_W{1'b0}};
        end else begin
          walk_ovl_bpp_f1    <= cfg_ovl_fmt == AJG_FMT_RGB565 ? 2'd1 : 2'd2;
          walk_ovl_left_f1   <= cfg_ovl_crop_x;
          walk_ovl_right_f1  <= cfg_ovl_crop_x + cfg_ovl_crop_w - 1'b1;
          walk_ovl_top_f1    <= cfg_ovl_crop_y;
          walk_ovl_bottom_f1 <= cfg_ovl_crop_y + cfg_ovl_crop_h - 1'b1;
        end
      end

      ajg_walk_plane u_overlay (
          .clk                  (clk),
          .rst_n                (rst_n),
          .walk_plane_base_low  (cfg_ovl_base[BASE_LOW_W-1:0]),
          .walk_plane_pitch     (cfg_ovl_pitch),
          .walk_plane_bpp_log2  (walk_ovl_bpp_f1),
          .walk_plane_tiled     (cfg_ovl_layout),
          .walk_plane_transposed(cfg_transposed),
          .walk_plane_left      (walk_ovl_left_f1),
          .walk_plane_right     (walk_ovl_right_f1),
          .walk_plane_top       (walk_ovl_top_f1),
          .walk_plane_bottom    (walk_ovl_bottom_f1),
          .walk_band_shift_x    (cfg_ovl_dx[AJG_COORD_W-1:0]),
          .walk_band_shift_y    (cfg_ovl_dy[AJG_COORD_W-1:0]),
          .walk_band_first      (walk_luma_first_q),
          .walk_band_last       (walk_luma_last_q),
          .walk_band_load       (walk_band_load && cfg_ovl_en),
          .walk_plane_flush     (walk_kill),
          .walk_run_ready       (walk_ovl_ready),
          .walk_run_valid       (walk_ovl_valid),
          .walk_run_offset      (walk_ovl_offset),
          .walk_run_beats_m1    (walk_ovl_beats_m1),
          .walk_run_x           (walk_ovl_x),
          .walk_run_y           (walk_ovl_y),
          .walk_run_last        (walk_ovl_last)
      );

      assign walk_ovl_bpp_log2 = walk_ovl_bpp_f1;
      assign walk_ovl_tiled    = cfg_ovl_layout;
    end else begin : g_no_overlay
      wire walk_ovl_unused = ^{
        cfg_ovl_en,
        cfg_ovl_base,
        cfg_ovl_pitch,
        cfg_ovl_fmt,
        cfg_ovl_layout,
        cfg_ovl_crop_x,
        cfg_ovl_crop_y,
        cfg_ovl_crop_w,
        cfg_ovl_crop_h,
        cfg_ovl_dx,
        cfg_ovl_dy,
        walk_ovl_ready
      };

      assign walk_ovl_valid    = 1'b0;
      assign walk_ovl_offset   = {OFFSET_W{1'b0}};
      assign walk_ovl_beats_m1 = {AJG_COORD_W{1'b0}};
      assign walk_ovl_x        = {AJG_COORD_W{1'b0}};
      assign walk_ovl_y        = {AJG_COORD_W{1'b0}};
      assign walk_ovl_last     = 1'b0;
      assign walk_ovl_bpp_log2 = 2'd0;
      assign walk_ovl_tiled    = AJG_LAYOUT_LINEAR;
    end
  endgenerate

  // REQUEST PIPELINE
  wire walk_adv;
  wire walk_look_en;
  wire walk_look_parity;
  wire walk_look_layer;
  wire [AJG_COORD_W-1:0] walk_look_x;
  wire [AJG_COORD_W-1:0] walk_look_y;
  wire [AJG_CODE_W-1:0] walk_look_code;
  wire [1:0] walk_hdr_busy;
  wire walk_band_done;
  wire walk_held;
  wire walk_hdr_req_valid;
  wire [AJG_ADDR_W-1:0] walk_hdr_req_addr;
  wire [AJG_LEN_W-1:0] walk_hdr_req_len;
  wire [AJG_COORD_W-1:0] walk_hdr_req_x;
  wire [AJG_COORD_W-1:0] walk_hdr_req_y;
  wire [AJG_GROUP_W-1:0] walk_hdr_req_group;
  wire [AJG_BAND_W-1:0] walk_hdr_req_band;
  wire walk_hdr_req_layer;
  wire walk_run_en = walk_state_q == ST_RUN;

  ajg_walk_req u_req (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg_layout          (cfg_layout),
      .cfg_transposed      (cfg_transposed),
      .cfg_shift_en        (cfg_shift_en),
      .mon_abort           (mon_abort),
      .mon_abort_band      (mon_abort_band),
      .walk_run_en         (walk_run_en),
      .walk_band_q         (walk_band_q),
      .walk_group_q        (walk_group_q),
      .walk_band_load      (walk_band_load),
      .walk_base_comp      (walk_base_comp),
      .walk_ovl_comp       (walk_ovl_comp),
      .walk_comp_any       (walk_comp_any),
      .walk_luma_bpp_f1    (walk_luma_bpp_f1),
      .walk_chroma_bpp_f1  (walk_chroma_bpp_f1),
      .walk_ovl_bpp_log2   (walk_ovl_bpp_log2),
      .walk_ovl_tiled      (walk_ovl_tiled),
      .walk_luma_high      (cfg_base[AJG_ADDR_W-1:BASE_LOW_W]),
      .walk_chroma_high    (walk_chroma_start_f2[AJG_ADDR_W-1:BASE_LOW_W]),
      .walk_ovl_high       (cfg_ovl_base[AJG_ADDR_W-1:BASE_LOW_W]),
      .walk_luma_valid     (walk_luma_valid),
      .walk_luma_ready     (walk_luma_ready),
      .walk_luma_offset    (walk_luma_offset),
      .walk_luma_beats_m1  (walk_luma_beats_m1),
      .walk_luma_x         (walk_luma_x),
      .walk_luma_y         (walk_luma_y),
      .walk_luma_last      (walk_luma_last),
      .walk_chroma_valid   (walk_chroma_valid),
      .walk_chroma_ready   (walk_chroma_ready),
      .walk_chroma_offset  (walk_chroma_offset),
      .walk_chroma_beats_m1(walk_chroma_beats_m1),
      .walk_chroma_x       (walk_chroma_x),
      .walk_chroma_y       (walk_chroma_y),
      .walk_chroma_last    (walk_chroma_last),
      .walk_ovl_valid      (walk_ovl_valid),
      .walk_ovl_ready      (walk_ovl_ready),
      .walk_ovl_offset     (walk_ovl_offset),
      .walk_ovl_beats_m1   (walk_ovl_beats_m1),
      .walk_ovl_x          (walk_ovl_x),
      .walk_ovl_y          (walk_ovl_y),
      .walk_ovl_last       (walk_ovl_last),
      .walk_hdr_req_valid  (walk_hdr_req_valid),
      .walk_hdr_req_addr   (walk_hdr_req_addr),
      .walk_hdr_req_len    (walk_hdr_req_len),
      .walk_hdr_req_x      (walk_hdr_req_x),
      .walk_hdr_req_y      (walk_hdr_req_y),
      .walk_hdr_req_group  (walk_hdr_req_group),
      .walk_hdr_req_band   (walk_hdr_req_band),
      .walk_hdr_req_layer  (walk_hdr_req_layer),
      .walk_adv            (walk_adv),
      .walk_look_en        (walk_look_en),
      .walk_look_parity    (walk_look_parity),
      .walk_look_layer     (walk_look_layer),
      .walk_look_x         (walk_look_x),
      .walk_look_y         (walk_look_y),
      .walk_look_code      (walk_look_code),
      .walk_hdr_busy       (walk_hdr_busy),
      .walk_band_done      (walk_band_done),
      .walk_held           (walk_held),
      .walk_req_valid      (walk_req_valid),
      .axr_req_ready       (axr_req_ready),
      .walk_req_addr       (walk_req_addr),
      .walk_req_len        (walk_req_len),
      .walk_req_bank       (walk_req_bank),
      .walk_req_plane      (walk_req_plane),
      .walk_req_x          (walk_req_x),
      .walk_req_y          (walk_req_y),
      .walk_req_group      (walk_req_group),
      .walk_req_band       (walk_req_band),
      .walk_req_last       (walk_req_last),
      .walk_req_layer      (walk_req_layer),
      .walk_req_hdr        (walk_req_hdr),
      .walk_req_comp       (walk_req_comp),
      .walk_req_code       (walk_req_code)
  );

  // FRAME AND BAND CONTROL
  reg [2:0] walk_settle_q;
  reg walk_pending_q;  // prefetch seen, frame not started
  reg walk_descend_q;
  reg walk_band_start_q;
  wire [1:0] walk_copy_ready;

  wire walk_hdr_ready;
  wire walk_hdr_idle;
  wire walk_frame_go = walk_state_q == ST_IDLE && walk_pending_q && !mon_abort &&
      tbuf_bank_free == 2'b11 && !walk_held && walk_hdr_idle;
  wire walk_frame_done = walk_band_done && walk_band_q == cfg_band_last;
  wire walk_frame_setup = walk_state_q == ST_FRAME && walk_settle_q == 3'd0;

  // A failure stops the failing band and every later one. Bands before it
  // finish issuing, which only happens in TILE32C, where the header reads
  // run a band ahead. Before the first band every failure stops the frame.
  wire walk_in_band = walk_state_q != ST_IDLE && walk_state_q != ST_FRAME;
  assign walk_kill = mon_abort && (!walk_in_band || walk_band_q >= mon_abort_band);

  assign walk_band_load = walk_state_q == ST_WAIT && tbuf_bank_free[walk_band_q[0]] && !walk_kill &&
      (!walk_comp_any || walk_hdr_ready);

  // With SHIFT_EN a band is planned only once its own latch event has
  // filled the pending copy of its parity. Without it nothing waits.
  wire [2:0] walk_plan_state = cfg_shift_en ? ST_SHIFT : ST_BAND;
  wire walk_shift_take = walk_state_q == ST_SHIFT && walk_copy_ready[walk_band_q[0]] && !walk_kill;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) walk_pending_q <= 1'b0;
    else if (tgen_prefetch) walk_pending_q <= 1'b1;
    else if (mon_abort || tgen_frame_start || walk_frame_go) walk_pending_q <= 1'b0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_state_q      <= ST_IDLE;
      walk_settle_q     <= 3'd0;
      walk_descend_q    <= 1'b0;
      walk_band_q       <= {AJG_BAND_W{1'b0}};
      walk_group_q      <= {AJG_GROUP_W{1'b0}};
      walk_band_start_q <= 1'b0;
    end else if (walk_kill) begin
      walk_state_q      <= ST_IDLE;
      walk_band_start_q <= 1'b0;
    end else begin
      walk_band_start_q <= walk_band_load;
      case (walk_state_q)
        ST_IDLE: begin
          if (walk_frame_go) begin
            walk_state_q  <= ST_FRAME;
            walk_settle_q <= FRAME_SETTLE;
          end
        end
        ST_FRAME: begin
          if (walk_settle_q == 3'd0) begin
            walk_state_q   <= walk_plan_state;
            walk_settle_q  <= BAND_SETTLE;
            walk_descend_q <= !walk_ascending;
            walk_band_q    <= {AJG_BAND_W{1'b0}};
            walk_group_q   <= walk_group_first;
          end else begin
            walk_settle_q <= walk_settle_q - 3'd1;
          end
        end
        ST_SHIFT: begin
          if (walk_shift_take) walk_state_q <= ST_BAND;
        end
        ST_BAND: begin
          if (walk_settle_q == 3'd0) walk_state_q <= ST_WAIT;
          else walk_settle_q <= walk_settle_q - 3'd1;
        end
        ST_WAIT: begin
          if (walk_band_load) walk_state_q <= ST_RUN;
        end
        ST_RUN: begin
          if (walk_frame_done) begin
            walk_state_q <= ST_IDLE;
          end else if (walk_band_done) begin
            walk_state_q  <= walk_plan_state;
            walk_settle_q <= BAND_SETTLE;
            walk_band_q   <= walk_band_q + 1'b1;
            walk_group_q  <= walk_descend_q ? walk_group_q - 1'b1 : walk_group_q + 1'b1;
          end
        end
        default: walk_state_q <= ST_IDLE;
      endcase
    end
  end

  // PER-BAND SHIFT
  wire [2*BANK_W-1:0] walk_copy_dx;
  wire [2*BANK_W-1:0] walk_copy_dy;
  reg  [  BANK_W-1:0] walk_bank_dx_q[0:1];
  reg  [  BANK_W-1:0] walk_bank_dy_q[0:1];

  ajg_walk_shift u_shift (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_fmt           (cfg_fmt),
      .cfg_shift_en      (cfg_shift_en),
      .cfg_shift_max     (cfg_shift_max),
      .cfg_shift_dx      (cfg_shift_dx),
      .cfg_shift_dy      (cfg_shift_dy),
      .tgen_shift_latch  (tgen_shift_latch),
      .tgen_shift_pair   (tgen_shift_pair),
      .walk_event_parity (tgen_shift_band[0]),
      .walk_shift_take   (walk_shift_take),
      .walk_take_parity  (walk_band_q[0]),
      .walk_copy_ready   (walk_copy_ready),
      .walk_copy_dx      (walk_copy_dx),
      .walk_copy_dy      (walk_copy_dy),
      .walk_shift_last_dx(walk_shift_last_dx),
      .walk_shift_last_dy(walk_shift_last_dy)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_band_dx_q <= {BANK_W{1'b0}};
      walk_band_dy_q <= {BANK_W{1'b0}};
    end else if (!cfg_shift_en) begin
      walk_band_dx_q <= {BANK_W{1'b0}};
      walk_band_dy_q <= {BANK_W{1'b0}};
    end else if (walk_shift_take) begin
      walk_band_dx_q <= walk_band_q[0] ? walk_copy_dx[2*BANK_W-1:BANK_W] : walk_copy_dx[BANK_W-1:0];
      walk_band_dy_q <= walk_band_q[0] ? walk_copy_dy[2*BANK_W-1:BANK_W] : walk_copy_dy[BANK_W-1:0];
    end
  end

  // The bank's copy changes only when its band starts, with the bank free,
  // so no beat of the bank is outstanding when ajg_tbw sees the new value.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_bank_dx_q[0] <= {BANK_W{1'b0}};
      walk_bank_dx_q[1] <= {BANK_W{1'b0}};
      walk_bank_dy_q[0] <= {BANK_W{1'b0}};
      walk_bank_dy_q[1] <= {BANK_W{1'b0}};
    end else if (walk_band_load) begin
      walk_bank_dx_q[walk_band_q[0]] <= walk_band_dx_q;
      walk_bank_dy_q[walk_band_q[0]] <= walk_band_dy_q;
    end
  end

  // HEADER PLANNING
  // Without SHIFT_EN bands 0 and 1 are planned as the frame starts and band
  // b + 1 once band b has started. With it a band is planned only after its
  // shift has been taken.
  reg walk_hdr_allow_valid_q;
  reg [AJG_BAND_W-1:0] walk_hdr_allow_band_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_hdr_allow_valid_q <= 1'b0;
      walk_hdr_allow_band_q  <= {AJG_BAND_W{1'b0}};
    end else if (walk_kill || walk_state_q == ST_IDLE) begin
      walk_hdr_allow_valid_q <= 1'b0;
    end else if (walk_frame_setup) begin
      walk_hdr_allow_valid_q <= !cfg_shift_en;
      walk_hdr_allow_band_q  <= {{(AJG_BAND_W - 1) {1'b0}}, 1'b1};
    end else if (cfg_shift_en ? walk_shift_take : walk_band_load) begin
      walk_hdr_allow_valid_q <= 1'b1;
      walk_hdr_allow_band_q  <= cfg_shift_en ? walk_band_q : walk_band_q + 1'b1;
    end
  end

  ajg_walk_hdr #(
      .MAX_LINE(MAX_LINE),
      .OVERLAY (OVERLAY)
  ) u_hdr (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg_transposed      (cfg_transposed),
      .cfg_band_last       (cfg_band_last),
      .cfg_hdr_base        (cfg_hdr_base),
      .cfg_hdr_pitch       (cfg_hdr_pitch),
      .cfg_ovl_hdr_base    (cfg_ovl_hdr_base),
      .cfg_ovl_hdr_pitch   (cfg_ovl_hdr_pitch),
      .cfg_ovl_crop_x      (cfg_ovl_crop_x),
      .cfg_ovl_crop_y      (cfg_ovl_crop_y),
      .cfg_ovl_crop_w      (cfg_ovl_crop_w),
      .cfg_ovl_crop_h      (cfg_ovl_crop_h),
      .cfg_ovl_dx          (cfg_ovl_dx[AJG_COORD_W-1:0]),
      .cfg_ovl_dy          (cfg_ovl_dy[AJG_COORD_W-1:0]),
      .walk_base_comp      (walk_base_comp),
      .walk_ovl_comp       (walk_ovl_comp),
      .walk_crop_left      (walk_left_f1),
      .walk_crop_right     (walk_right_f1),
      .walk_crop_top       (walk_top_f1),
      .walk_crop_bottom    (walk_bottom_f1),
      .walk_hdr_start      (walk_frame_setup),
      .walk_hdr_group_first(walk_group_first),
      .walk_hdr_descend    (!walk_ascending),
      .walk_hdr_allow_valid(walk_hdr_allow_valid_q),
      .walk_hdr_allow_band (walk_hdr_allow_band_q),
      .walk_hdr_dx         (walk_band_dx_q[AJG_COORD_W-1:0]),
      .walk_hdr_dy         (walk_band_dy_q[AJG_COORD_W-1:0]),
      .walk_hdr_busy       (walk_hdr_busy),
      .mon_abort           (mon_abort),
      .mon_abort_band      (mon_abort_band),
      .axr_hdr_valid       (axr_hdr_valid),
      .axr_hdr_data        (axr_hdr_data),
      .axr_hdr_index       (axr_hdr_index),
      .axr_hdr_x           (axr_hdr_x),
      .axr_hdr_y           (axr_hdr_y),
      .axr_hdr_group       (axr_hdr_group),
      .axr_hdr_band        (axr_hdr_band),
      .axr_hdr_layer       (axr_hdr_layer),
      .axr_hdr_old         (axr_hdr_old),
      .walk_hdr_req_valid  (walk_hdr_req_valid),
      .walk_hdr_req_take   (walk_adv),
      .walk_hdr_req_addr   (walk_hdr_req_addr),
      .walk_hdr_req_len    (walk_hdr_req_len),
      .walk_hdr_req_x      (walk_hdr_req_x),
      .walk_hdr_req_y      (walk_hdr_req_y),
      .walk_hdr_req_group  (walk_hdr_req_group),
      .walk_hdr_req_band   (walk_hdr_req_band),
      .walk_hdr_req_layer  (walk_hdr_req_layer),
      .walk_hdr_band       (walk_band_q),
      .walk_hdr_ready      (walk_hdr_ready),
      .walk_look_en        (walk_look_en),
      .walk_look_parity    (walk_look_parity),
      .walk_look_layer     (walk_look_layer),
      .walk_look_x         (walk_look_x),
      .walk_look_y         (walk_look_y),
      .walk_look_code      (walk_look_code),
      .walk_hdr_idle       (walk_hdr_idle)
  );

  // OUTPUTS
  assign walk_band_start = walk_band_start_q;
  assign walk_band_bank = walk_band_q[0];
  assign walk_band_band = walk_band_q;
  assign walk_idle = walk_state_q == ST_IDLE && !walk_pending_q && !walk_held && walk_hdr_idle;
  assign walk_bank_dx = {walk_bank_dx_q[1], walk_bank_dx_q[0]};
  assign walk_bank_dy = {walk_bank_dy_q[1], walk_bank_dy_q[0]};

endmodule
