// Assertions on the walker's request and band interfaces
module ajg_walk_chk (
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
    tgen_frame_start,
    tgen_shift_latch,
    tgen_shift_pair,
    tgen_shift_band,
    mon_abort,
    mon_abort_band,
    tbuf_bank_free,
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
    walk_bank_dy,
    walk_state_q,
    walk_settle_q,
    walk_sp_valid_q,
    walk_sp_left_q,
    walk_sp_final,
    walk_out_valid_q,
    walk_band_load,
    walk_luma_valid,
    walk_chroma_valid,
    walk_ovl_valid,
    walk_shift_take,
    walk_band_dx_q,
    walk_band_dy_q,
    walk_sp_whole,
    walk_comp_any,
    walk_look_en,
    walk_look_band,
    hdr_planned,
    hdr_plan_band_0,
    hdr_plan_band_1,
    hdr_expect_0,
    hdr_expect_1,
    hdr_got_0,
    hdr_got_1,
    hdr_ram_wr,
    hdr_ram_rd,
    axr_hdr_valid,
    axr_hdr_resp,
    axr_hdr_band,
    axr_hdr_old,
    hdr_plan_go,
    hdr_plan_parity
);

  /* verilator lint_off UNUSEDPARAM */
  // Shared constants, most of them unused here
  `include "ajg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [2:0] ST_FRAME = 3'd1;
  localparam [2:0] ST_BAND = 3'd2;
  localparam [2:0] ST_SHIFT = 3'd5;
  localparam [2:0] FRAME_SETTLE = 3'd3;
  localparam [AJG_COORD_W-1:0] RUN_BEATS_MAX = 13'd1024;  // widest LINEAR row in beats
  localparam int BAND_COUNT_W = AJG_BAND_W + 1;
  localparam int BANK_W = AJG_BANK_SHIFT_W;

  parameter OVERLAY = 1;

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
  input [AJG_SHIFT_W-1:0] cfg_shift_dx;
  input [AJG_SHIFT_W-1:0] cfg_shift_dy;
  input cfg_ovl_en;
  input [AJG_ADDR_W-1:0] cfg_ovl_base;
  input [AJG_PITCH_W-1:0] cfg_ovl_pitch;
  input [2:0] cfg_ovl_fmt;
  input cfg_ovl_layout;
  input [AJG_COORD_W-1:0] cfg_ovl_crop_x;
  input [AJG_COORD_W-1:0] cfg_ovl_crop_y;
  input [AJG_COORD_W-1:0] cfg_ovl_crop_w;
  input [AJG_COORD_W-1:0] cfg_ovl_crop_h;
  input [AJG_OVL_SHIFT_W-1:0] cfg_ovl_dx;
  input [AJG_OVL_SHIFT_W-1:0] cfg_ovl_dy;
  input tgen_frame_start;
  input tgen_shift_latch;
  input tgen_shift_pair;
  input [AJG_BAND_W-1:0] tgen_shift_band;
  input mon_abort;
  input [AJG_BAND_W-1:0] mon_abort_band;
  input [1:0] tbuf_bank_free;
  input walk_req_valid;
  input axr_req_ready;
  input [AJG_ADDR_W-1:0] walk_req_addr;
  input [AJG_LEN_W-1:0] walk_req_len;
  input walk_req_bank;
  input walk_req_plane;
  input [AJG_COORD_W-1:0] walk_req_x;
  input [AJG_COORD_W-1:0] walk_req_y;
  input [AJG_GROUP_W-1:0] walk_req_group;
  input [AJG_BAND_W-1:0] walk_req_band;
  input walk_req_last;
  input walk_req_layer;
  input walk_req_hdr;
  input walk_req_comp;
  input [AJG_CODE_W-1:0] walk_req_code;
  input walk_band_start;
  input walk_band_bank;
  input [AJG_BAND_W-1:0] walk_band_band;
  input walk_idle;
  input [AJG_SHIFT_W-1:0] walk_shift_last_dx;
  input [AJG_SHIFT_W-1:0] walk_shift_last_dy;
  input [2*BANK_W-1:0] walk_bank_dx;
  input [2*BANK_W-1:0] walk_bank_dy;
  input [2:0] walk_state_q;
  input [2:0] walk_settle_q;
  input walk_sp_valid_q;
  input [AJG_COORD_W-1:0] walk_sp_left_q;
  input walk_sp_final;
  input walk_out_valid_q;
  input walk_band_load;
  input walk_luma_valid;
  input walk_chroma_valid;
  input walk_ovl_valid;
  input walk_shift_take;
  input [BANK_W-1:0] walk_band_dx_q;
  input [BANK_W-1:0] walk_band_dy_q;
  input walk_sp_whole;
  input walk_comp_any;
  input walk_look_en;  // header RAM read for a block of walk_look_band
  input [AJG_BAND_W-1:0] walk_look_band;
  input [1:0] hdr_planned;
  input [AJG_BAND_W-1:0] hdr_plan_band_0;
  input [AJG_BAND_W-1:0] hdr_plan_band_1;
  input [8:0] hdr_expect_0;
  input [8:0] hdr_expect_1;
  input [8:0] hdr_got_0;
  input [8:0] hdr_got_1;
  input [7:0] hdr_ram_wr;  // header RAM enables, per bank parity and lane
  input [7:0] hdr_ram_rd;
  input axr_hdr_valid;
  input [1:0] axr_hdr_resp;
  input [AJG_BAND_W-1:0] axr_hdr_band;
  input axr_hdr_old;
  input hdr_plan_go;  // the header unit starts a band
  input hdr_plan_parity;

  wire chk_req_fire = walk_req_valid && axr_req_ready;
  wire chk_pay_valid = walk_req_valid && !walk_req_hdr;  // a payload request
  wire chk_pay_fire = chk_req_fire && !walk_req_hdr;
  wire chk_band_failed = mon_abort && walk_req_band >= mon_abort_band;


  // GEOMETRY OF THE FRAME
  wire chk_two_plane = cfg_fmt == AJG_FMT_NV12 || cfg_fmt == AJG_FMT_P010;
  wire chk_ascending = cfg_rot == AJG_ROT_0 || (cfg_rot == AJG_ROT_90 && !cfg_mirror) ||
      (cfg_rot == AJG_ROT_270 && cfg_mirror);
  int chk_left;
  int chk_right;
  int chk_top;
  int chk_bottom;
  int chk_group_first;

  int chk_ovl_left;  // overlay footprint in the base layer's source
  int chk_ovl_right;
  int chk_ovl_top;
  int chk_ovl_bottom;

  always_comb begin
    chk_ovl_left = int'(cfg_ovl_crop_x);
    chk_ovl_right = int'(cfg_ovl_crop_x) + int'(cfg_ovl_crop_w) - 1;
    chk_ovl_top = int'(cfg_ovl_crop_y);
    chk_ovl_bottom = int'(cfg_ovl_crop_y) + int'(cfg_ovl_crop_h) - 1;
  end

  always_comb begin
    chk_left = int'(cfg_src_x);
    chk_right = int'(cfg_src_x) + int'(cfg_src_w) - 1;
    chk_top = int'(cfg_src_y);
    chk_bottom = int'(cfg_src_y) + int'(cfg_src_h) - 1;
    if (cfg_transposed) chk_group_first = (chk_ascending ? chk_left : chk_right) / 16;
    else chk_group_first = (chk_ascending ? chk_top : chk_bottom) / 16;
  end

  // LATCHED SHIFT
  // Clamp and rounding worked in integers
  function automatic int chk_limit(int value, int max, bit enable, bit even);
    int limited;
    limited = value;
    if (limited > max) limited = max;
    if (limited < -max) limited = -max;
    if (even && limited % 2 != 0) limited = limited > 0 ? limited - 1 : limited + 1;
    return enable ? limited : 0;
  endfunction

  int chk_expect_dx;  // value an event in this cycle latches
  int chk_expect_dy;

  always_comb begin
    chk_expect_dx =
        chk_limit(int'($signed(cfg_shift_dx)), int'(cfg_shift_max), cfg_shift_en, chk_two_plane);
    chk_expect_dy =
        chk_limit(int'($signed(cfg_shift_dy)), int'(cfg_shift_max), cfg_shift_en, chk_two_plane);
  end

  function automatic int chk_bank_value(logic [2*BANK_W-1:0] pair, logic bank);
    logic [BANK_W-1:0] value;
    value = bank ? pair[2*BANK_W-1:BANK_W] : pair[BANK_W-1:0];
    return int'($signed(value));
  endfunction

  // Per bank parity: the band and value of the newest event, whether that
  // band has yet to start, and whether the event is two cycles old.
  int chk_event_dx_q[2];
  int chk_event_dy_q[2];
  reg [AJG_BAND_W-1:0] chk_event_band_q[2];
  reg chk_event_open_q[2];
  reg chk_event_old_q[2];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < 2; p++) begin
        chk_event_dx_q[p]   <= 0;
        chk_event_dy_q[p]   <= 0;
        chk_event_band_q[p] <= '0;
        chk_event_open_q[p] <= 1'b0;
        chk_event_old_q[p]  <= 1'b0;
      end
    end else begin
      for (int p = 0; p < 2; p++) begin
        chk_event_old_q[p] <= 1'b1;
        if (walk_band_load && walk_band_band[0] == p[0]) chk_event_open_q[p] <= 1'b0;
        if (tgen_shift_latch && (tgen_shift_pair || tgen_shift_band[0] == p[0])) begin
          chk_event_dx_q[p]   <= chk_expect_dx;
          chk_event_dy_q[p]   <= chk_expect_dy;
          chk_event_band_q[p] <= tgen_shift_pair ? AJG_BAND_W'(p) : tgen_shift_band;
          chk_event_open_q[p] <= 1'b1;
          chk_event_old_q[p]  <= 1'b0;
        end
      end
    end
  end

  wire chk_load_parity = walk_band_band[0];
  wire chk_req_parity = walk_req_band[0];

  // GEOMETRY OF THE REQUEST
  // An overlay request is measured on the overlay's surface, its band range
  // clamped to the footprint and moved by the overlay offset.
  int chk_elem_log2;  // element size of the request's plane
  bit chk_tiled;  // layout of the request's surface
  longint chk_plane_start;
  longint chk_expect_addr;  // address of the element at walk_req_x, walk_req_y
  int chk_beat_span;  // elements of a row or micro-tile row covered by one beat
  int chk_span_lo;  // request extent in the band coordinate
  int chk_span_hi;
  int chk_cross_lo;  // request extent across the band
  int chk_cross_hi;
  int chk_band_lo;  // the band's range in the request's plane, clamped to the crop
  int chk_band_hi;
  int chk_crop_lo;
  int chk_crop_hi;
  int chk_first_beat_hi;  // band coordinate extent of the first and last beat
  int chk_last_beat_lo;
  longint chk_tile_first;  // TILE32 tile of the first and last byte
  longint chk_tile_last;
  int chk_x_last;  // last element of the request along x
  int chk_need_x_lo;  // elements the band needs, in source x and y
  int chk_need_x_hi;
  int chk_need_y_lo;
  int chk_need_y_hi;

  always_comb begin
    int x;
    int y;
    longint x_wide;
    longint y_wide;
    int g;
    int lo;
    int hi;
    int cross_lo;
    int cross_hi;
    int beats;
    int cols;
    int rows;
    int shift_x;
    int shift_y;
    longint tile_bytes_log2;
    longint pitch;
    int micro_bytes;
    int head_bytes;
    x = int'(walk_req_x);
    y = int'(walk_req_y);
    g = int'(walk_req_group);
    beats = walk_req_comp ? 8 : int'(walk_req_len) + 1;
    if (walk_req_layer) chk_elem_log2 = cfg_ovl_fmt == AJG_FMT_RGB565 ? 1 : 2;
    else if (walk_req_plane) chk_elem_log2 = cfg_fmt == AJG_FMT_NV12 ? 1 : 2;
    else if (cfg_fmt == AJG_FMT_NV12) chk_elem_log2 = 0;
    else if (cfg_fmt == AJG_FMT_RGB565 || cfg_fmt == AJG_FMT_P010) chk_elem_log2 = 1;
    else chk_elem_log2 = 2;
    chk_tiled = walk_req_layer ? cfg_ovl_layout == AJG_LAYOUT_TILE32 :
        cfg_layout == AJG_LAYOUT_TILE32;
    pitch = longint'(walk_req_layer ? cfg_ovl_pitch : cfg_pitch);
    if (walk_req_layer) chk_plane_start = longint'(cfg_ovl_base);
    else chk_plane_start = longint'(cfg_base) + (walk_req_plane ? longint'(cfg_plane1_offset) : 0);
    tile_bytes_log2 = 10 + chk_elem_log2;
    chk_tile_first = (longint'(walk_req_addr) - chk_plane_start) >> tile_bytes_log2;
    chk_tile_last = (longint'(walk_req_addr) + 32 * beats - 1 - chk_plane_start) >> tile_bytes_log2;

    // shift of the request's bank, in the plane's own elements
    shift_x = chk_bank_value(walk_bank_dx, walk_req_bank);
    shift_y = chk_bank_value(walk_bank_dy, walk_req_bank);
    if (walk_req_plane) begin
      shift_x = shift_x >>> 1;
      shift_y = shift_y >>> 1;
    end
    if (walk_req_layer) begin
      shift_x = int'($signed(cfg_ovl_dx));
      shift_y = int'($signed(cfg_ovl_dy));
    end

    // element address by the memory layout formula
    x_wide = longint'(walk_req_x);
    y_wide = longint'(walk_req_y);
    if (chk_tiled)
      chk_expect_addr = chk_plane_start + y_wide / 32 * 32 * pitch +
          (x_wide / 32 << (10 + chk_elem_log2)) + (y_wide % 32 / 4 << (7 + chk_elem_log2)) +
          (x_wide % 32 / 4 << (4 + chk_elem_log2)) + (y_wide % 4 << (2 + chk_elem_log2)) +
          (x_wide % 4 << chk_elem_log2);
    else chk_expect_addr = chk_plane_start + y_wide * pitch + (x_wide << chk_elem_log2);

    // extent in elements: a LINEAR request is one row, a TILE32 request one micro-tile row
    micro_bytes = 16 << chk_elem_log2;
    head_bytes  = int'(longint'(walk_req_addr) - chk_expect_addr);
    if (chk_tiled) begin
      chk_beat_span = chk_elem_log2 == 0 ? 8 : 4;
      cols = chk_elem_log2 == 2 ? 4 * ((beats + 1) / 2) : beats * chk_beat_span;
      rows = 4;
      chk_x_last = x + 4 * ((head_bytes + 32 * beats + micro_bytes - 1) / micro_bytes) - 1;
    end else begin
      chk_beat_span = 32 >> chk_elem_log2;
      cols = beats * chk_beat_span;
      rows = 1;
      chk_x_last = x + cols - 1;
    end
    if (cfg_transposed) begin
      chk_span_lo = x;
      chk_span_hi = x + cols - 1;
      chk_cross_lo = y;
      chk_cross_hi = y + rows - 1;
      chk_first_beat_hi = x + chk_beat_span - 1;
      chk_last_beat_lo = chk_span_hi - chk_beat_span + 1;
    end else begin
      chk_span_lo = y;
      chk_span_hi = y + rows - 1;
      chk_cross_lo = x;
      chk_cross_hi = x + cols - 1;
      chk_first_beat_hi = chk_span_hi;
      chk_last_beat_lo = chk_span_lo;
    end

    // band range and crop in the request's plane
    lo = cfg_transposed ? chk_left : chk_top;
    hi = cfg_transposed ? chk_right : chk_bottom;
    cross_lo = cfg_transposed ? chk_top : chk_left;
    cross_hi = cfg_transposed ? chk_bottom : chk_right;
    if (walk_req_layer) begin
      lo = cfg_transposed ? chk_ovl_left : chk_ovl_top;
      hi = cfg_transposed ? chk_ovl_right : chk_ovl_bottom;
      cross_lo = cfg_transposed ? chk_ovl_top : chk_ovl_left;
      cross_hi = cfg_transposed ? chk_ovl_bottom : chk_ovl_right;
    end
    if (walk_req_plane) begin
      lo = lo / 2;
      hi = hi / 2;
      cross_lo = cross_lo / 2;
      cross_hi = cross_hi / 2;
      chk_band_lo = cfg_transposed ? 8 * g : 8 * g - 1;
      chk_band_hi = 8 * g + 8;
    end else begin
      chk_band_lo = 16 * g;
      chk_band_hi = 16 * g + 15;
    end
    if (chk_band_lo < lo) chk_band_lo = lo;
    if (chk_band_hi > hi) chk_band_hi = hi;
    chk_crop_lo = cross_lo;
    chk_crop_hi = cross_hi;

    // clamped to the unshifted crop, then moved by the band's shift
    chk_band_lo += cfg_transposed ? shift_x : shift_y;
    chk_band_hi += cfg_transposed ? shift_x : shift_y;
    chk_crop_lo += cfg_transposed ? shift_y : shift_x;
    chk_crop_hi += cfg_transposed ? shift_y : shift_x;
    chk_need_x_lo = cfg_transposed ? chk_band_lo : chk_crop_lo;
    chk_need_x_hi = cfg_transposed ? chk_band_hi : chk_crop_hi;
    chk_need_y_lo = cfg_transposed ? chk_crop_lo : chk_band_lo;
    chk_need_y_hi = cfg_transposed ? chk_crop_hi : chk_band_hi;
  end

  // Every read lies in the needed elements widened to whole 32-byte blocks
  // of a row (LINEAR), to whole micro-tiles (TILE32) or to whole 16 x 4
  // blocks (TILE32C).
  function automatic bit chk_inside(int first, int last, int need_lo, int need_hi, int unit);
    return need_lo <= need_hi && first >= need_lo - need_lo % unit &&
        last <= need_hi - need_hi % unit + unit - 1;
  endfunction

  bit chk_ovl_inside;

  always_comb begin
    int unit_x;
    int unit_y;
    bit inside_x;
    bit inside_y;
    unit_x = walk_req_comp ? 16 : chk_tiled ? 4 : chk_beat_span;
    unit_y = chk_tiled ? 4 : 1;
    inside_x = chk_inside(int'(walk_req_x), chk_x_last, chk_need_x_lo, chk_need_x_hi, unit_x);
    inside_y = chk_inside(int'(walk_req_y), int'(walk_req_y) + unit_y - 1, chk_need_y_lo,
                          chk_need_y_hi, unit_y);
    chk_ovl_inside = inside_x && inside_y;
  end

  // BAND AND REQUEST ORDER TRACKING
  // The record runs through a failure, because bands before the failing one
  // go on issuing, and restarts with the frame.
  reg [AJG_BAND_W-1:0] chk_started_q;  // newest band started
  reg chk_started_any_q;
  reg [AJG_BAND_W-1:0] chk_req_band_q;  // band of the newest accepted request
  reg chk_req_open_q;  // that band still expects requests
  reg [BAND_COUNT_W-1:0] chk_starts_q;  // bands started in the frame
  reg [BAND_COUNT_W-1:0] chk_lasts_q;  // requests with walk_req_last taken in the frame

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_started_q     <= {AJG_BAND_W{1'b0}};
      chk_started_any_q <= 1'b0;
      chk_req_band_q    <= {AJG_BAND_W{1'b0}};
      chk_req_open_q    <= 1'b0;
      chk_starts_q      <= {BAND_COUNT_W{1'b0}};
      chk_lasts_q       <= {BAND_COUNT_W{1'b0}};
    end else if (tgen_frame_start) begin
      chk_started_any_q <= 1'b0;
      chk_req_open_q    <= 1'b0;
      chk_starts_q      <= {BAND_COUNT_W{1'b0}};
      chk_lasts_q       <= {BAND_COUNT_W{1'b0}};
    end else begin
      if (walk_band_start) begin
        chk_started_q     <= walk_band_band;
        chk_started_any_q <= 1'b1;
      end
      if (chk_pay_fire) begin
        chk_req_band_q <= walk_req_band;
        chk_req_open_q <= !walk_req_last;
      end
      if (walk_band_start && walk_band_band == 8'd0) chk_starts_q <= 1;
      else if (walk_band_start) chk_starts_q <= chk_starts_q + 1'b1;
      if (walk_band_start && walk_band_band == 8'd0) chk_lasts_q <= {BAND_COUNT_W{1'b0}};
      else if (chk_req_fire && walk_req_last) chk_lasts_q <= chk_lasts_q + 1'b1;
    end
  end

  // REQUEST HANDSHAKE
  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_req_valid && !axr_req_ready |=> chk_band_failed || (walk_req_valid &&
      $stable(
      walk_req_addr
  ) && $stable(
      walk_req_len
  ) && $stable(
      walk_req_bank
  ) && $stable(
      walk_req_plane
  ) && $stable(
      walk_req_x
  ) && $stable(
      walk_req_y
  ) && $stable(
      walk_req_group
  ) && $stable(
      walk_req_band
  ) && $stable(
      walk_req_last
  ) && $stable(
      walk_req_layer
  ) && $stable(
      {walk_req_hdr, walk_req_comp, walk_req_code}
  )));

  // Bands before the failing one go on issuing.
  a_req_quiet_in_abort :
  assert property (@(posedge clk) disable iff (!rst_n) chk_band_failed |-> !walk_req_valid);

  a_req_abort_band_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_req_valid && mon_abort && !walk_comp_any |-> 1'b0);

  // A frame's reads are all taken after its first cycle, so none can escape the
  // read master's old-frame mark.
  a_req_quiet_at_frame_start :
  assert property (@(posedge clk) disable iff (!rst_n) tgen_frame_start |-> !walk_req_valid);

  a_idle_holds_nothing :
  assert property (@(posedge clk) disable iff (!rst_n) walk_idle |-> !walk_req_valid);

  // REQUEST SHAPE
  // The port is 3 bits wide, so the 8-beat limit is checked before truncation.
  a_req_len :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_sp_valid_q && walk_sp_final |-> walk_sp_left_q <= 13'd7);

  a_req_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_req_valid |-> walk_req_addr[4:0] == 5'd0);

  a_req_no_4k_cross :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_req_valid |-> {1'b0, walk_req_addr[11:5]} + {5'd0, walk_req_len} <= 8'd127);

  a_req_no_tile_cross :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_pay_valid && chk_tiled |-> chk_tile_first == chk_tile_last);

  a_req_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_req_valid |-> walk_req_bank == walk_req_band[0]);

  a_req_band_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_req_valid |-> walk_req_band <= cfg_band_last);

  // PLANE AND ELEMENT SIZE
  a_req_plane_format :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_pay_valid && walk_req_plane |-> chk_two_plane);

  // The address is that of the element at (x, y) in the plane's own element
  // size, or the second beat of that micro-tile when it holds two.
  a_req_position :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_pay_valid |-> longint'(walk_req_addr) == chk_expect_addr ||
      (chk_tiled && chk_elem_log2 == 2 && longint'(walk_req_addr) == chk_expect_addr + 32));

  // ONE BAND PER REQUEST
  a_req_group :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_pay_valid |-> int'(walk_req_group) ==
      (chk_ascending ? chk_group_first + int'(walk_req_band) :
                       chk_group_first - int'(walk_req_band)));

  a_req_in_band :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_pay_valid |-> chk_band_lo <= chk_band_hi && (walk_req_comp ?
      chk_span_hi >= chk_band_lo && chk_span_lo <= chk_band_hi :
      chk_first_beat_hi >= chk_band_lo && chk_last_beat_lo <= chk_band_hi));

  a_req_in_crop :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_pay_valid |-> chk_cross_hi >= chk_crop_lo && chk_cross_lo <= chk_crop_hi);

  // REQUEST ORDER
  a_req_band_started :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_pay_valid |-> chk_started_any_q &&
      (walk_req_band == chk_started_q || walk_req_band + 1'b1 == chk_started_q));

  a_req_same_band :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_pay_fire && chk_req_open_q |-> walk_req_band == chk_req_band_q);

  a_req_next_band :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_pay_fire && !chk_req_open_q |->
      walk_req_band == 8'd0 || walk_req_band == chk_req_band_q + 1'b1);

  // LAST REQUEST OF A BAND
  a_last_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_req_fire && walk_req_last |-> chk_lasts_q < chk_starts_q);

  a_last_before_next_band :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_band_start && walk_band_band != 8'd0 |-> chk_starts_q - chk_lasts_q <= 1);

  a_runs_drained_at_load :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_band_load |-> !walk_luma_valid && !walk_chroma_valid && !walk_ovl_valid);

  a_runs_drained_at_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_idle |-> !walk_luma_valid && !walk_chroma_valid && !walk_ovl_valid);

  a_chroma_two_plane :
  assert property (@(posedge clk) disable iff (!rst_n) walk_chroma_valid |-> chk_two_plane);

  // A failed band is cut short and never sends its last request.
  a_last_every_band :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_idle && !mon_abort |-> chk_starts_q == chk_lasts_q);

  // BAND START
  a_band_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_band_start |-> tbuf_bank_free[walk_band_bank]);

  a_band_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_band_start |-> walk_band_bank == walk_band_band[0]);

  a_band_first_both_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_band_start && walk_band_band == 8'd0 |-> tbuf_bank_free == 2'b11);

  a_band_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_band_start && walk_band_band != 8'd0 |->
      chk_started_any_q && walk_band_band == chk_started_q + 1'b1);

  a_band_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_band_start |-> walk_band_band <= cfg_band_last);

  a_band_single_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) walk_band_start |=> !walk_band_start);

  // INTERNAL LIMITS
  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n) walk_state_q <= ST_SHIFT);

  a_settle_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_state_q == ST_FRAME |-> walk_settle_q <= FRAME_SETTLE);

  a_run_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_sp_valid_q |-> walk_sp_left_q < RUN_BEATS_MAX);

  a_idle_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_idle |-> !walk_sp_valid_q && !walk_out_valid_q);

  // PER-BAND SHIFT
  a_shift_status :
  assert property (@(posedge clk) disable iff (!rst_n) tgen_shift_latch |-> ##2 int'($signed(
      walk_shift_last_dx
  )) == $past(
      chk_expect_dx, 2
  ) && int'($signed(
      walk_shift_last_dy
  )) == $past(
      chk_expect_dy, 2
  ));

  a_shift_status_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      tgen_shift_latch, 2
  ) |-> $stable(
      walk_shift_last_dx
  ) && $stable(
      walk_shift_last_dy
  ));

  // A band with SHIFT_EN starts no earlier than the cycle after its event.
  a_shift_band_latched :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_band_load && cfg_shift_en |-> chk_event_open_q[chk_load_parity] &&
      chk_event_band_q[chk_load_parity] == walk_band_band);

  a_shift_planned_after_take :
  assert property (@(posedge clk) disable iff (!rst_n) walk_state_q == ST_BAND && $past(
      walk_state_q
  ) != ST_BAND && cfg_shift_en |-> $past(
      walk_shift_take
  ));

  a_shift_zero_when_off :
  assert property (@(posedge clk) disable iff (!rst_n)
      !cfg_shift_en |=> walk_band_dx_q == '0 && walk_band_dy_q == '0);

  // The bank copy is the value latched by the band's own event.
  a_shift_bank_value :
  assert property (@(posedge clk) disable iff (!rst_n) walk_band_start |-> chk_bank_value(
      walk_bank_dx, walk_band_bank
  ) == (cfg_shift_en ? chk_event_dx_q[walk_band_bank] : 0) && chk_bank_value(
      walk_bank_dy, walk_band_bank
  ) == (cfg_shift_en ? chk_event_dy_q[walk_band_bank] : 0));

  a_shift_bank_limit :
  assert property (@(posedge clk) disable iff (!rst_n) walk_band_start |-> chk_bank_value(
      walk_bank_dx, walk_band_bank
  ) <= int'(cfg_shift_max) && chk_bank_value(
      walk_bank_dx, walk_band_bank
  ) >= -int'(cfg_shift_max) && chk_bank_value(
      walk_bank_dy, walk_band_bank
  ) <= int'(cfg_shift_max) && chk_bank_value(
      walk_bank_dy, walk_band_bank
  ) >= -int'(cfg_shift_max) && (!chk_two_plane || (walk_bank_dx[walk_band_bank*BANK_W] == 1'b0 &&
                                                   walk_bank_dy[walk_band_bank*BANK_W] == 1'b0)));

  a_shift_bank_0_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(walk_band_start && walk_band_bank == 1'b0) |->
      $stable(
      walk_bank_dx[BANK_W-1:0]
  ) && $stable(
      walk_bank_dy[BANK_W-1:0]
  ));

  a_shift_bank_1_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(walk_band_start && walk_band_bank == 1'b1) |->
      $stable(
      walk_bank_dx[2*BANK_W-1:BANK_W]
  ) && $stable(
      walk_bank_dy[2*BANK_W-1:BANK_W]
  ));

  a_shift_req_after_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_req_valid && cfg_shift_en |-> chk_event_old_q[chk_req_parity] &&
      chk_event_band_q[chk_req_parity] == walk_req_band);

  // Cutting only at 4 KB is safe because such a run holds at most 3 beats.
  a_shift_whole_run_short :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_sp_valid_q && walk_sp_whole |-> walk_sp_left_q <= 13'd2);

  // OVERLAY
  a_ovl_built :
  assert property (@(posedge clk) disable iff (!rst_n)
      OVERLAY == 0 |-> !walk_req_layer && !walk_ovl_valid);

  a_ovl_enabled :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_req_valid && walk_req_layer |-> cfg_ovl_en);

  a_ovl_plane :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_req_valid && walk_req_layer |-> !walk_req_plane);

  a_ovl_inside :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_pay_valid && walk_req_layer |-> chk_ovl_inside);

  // COMPRESSED LAYERS
  bit chk_hdr_ready[2];

  always_comb begin
    chk_hdr_ready[0] = hdr_planned[0] && hdr_plan_band_0 == walk_look_band &&
        hdr_got_0 == hdr_expect_0;
    chk_hdr_ready[1] = hdr_planned[1] && hdr_plan_band_1 == walk_look_band &&
        hdr_got_1 == hdr_expect_1;
  end

  // A block is read whole from its slot, in code + 1 beats, or 8 for raw
  // and reserved codes.
  a_block_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_req_valid && walk_req_comp |-> chk_tiled && !walk_req_hdr && !walk_req_plane &&
      (longint'(walk_req_addr) - chk_plane_start) % 256 == 0 &&
      walk_req_x % 16 == 0 && walk_req_y % 4 == 0);

  a_block_len :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_req_valid && walk_req_comp |->
      walk_req_len == (walk_req_code[3] ? 3'd7 : walk_req_code[2:0]));

  a_hdr_not_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_req_valid && walk_req_hdr |-> !walk_req_last && !walk_req_comp && walk_comp_any);

  a_hdr_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_req_valid && walk_req_hdr |-> walk_req_band <= cfg_band_last);

  // The records of a band are read only once all its header beats are in.
  a_hdr_read_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_look_en |-> chk_hdr_ready[walk_look_band[0]]);

  // Each header RAM has one port, so a read and a write in one cycle
  // would lose the read.
  a_hdr_ram_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) (hdr_ram_wr & hdr_ram_rd) == 8'd0);

  // HEADER ERROR BEATS
  // The records of an error beat are written unchanged. The band must fail
  // before any of its blocks is issued, and it stays failed until a later
  // plan of the same parity rewrites the records.
  bit chk_hdr_err_q[2];
  logic [AJG_BAND_W-1:0] chk_hdr_err_band_q[2];
  wire chk_hdr_err_beat = axr_hdr_valid && !axr_hdr_old && axr_hdr_resp[1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_hdr_err_q[0] <= 1'b0;
      chk_hdr_err_q[1] <= 1'b0;
      chk_hdr_err_band_q[0] <= '0;
      chk_hdr_err_band_q[1] <= '0;
    end else begin
      for (int p = 0; p < 2; p++) begin
        if (hdr_plan_go && hdr_plan_parity == p) begin
          chk_hdr_err_q[p] <= 1'b0;
        end else if (chk_hdr_err_beat && axr_hdr_band[0] == p) begin
          chk_hdr_err_q[p] <= 1'b1;
          chk_hdr_err_band_q[p] <= axr_hdr_band;
        end
      end
    end
  end

  a_hdr_error_unread :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_req_fire && walk_req_comp && chk_hdr_err_q[walk_req_band[0]] |->
      walk_req_band != chk_hdr_err_band_q[walk_req_band[0]]);

  c_hdr_error_beat :
  cover property (@(posedge clk) disable iff (!rst_n) chk_hdr_err_beat);

  c_hdr_req :
  cover property (@(posedge clk) disable iff (!rst_n) chk_req_fire && walk_req_hdr);

  c_block_short :
  cover property (@(posedge clk) disable iff (!rst_n)
      chk_req_fire && walk_req_comp && walk_req_len < 3'd7);

  c_issue_past_failure :
  cover property (@(posedge clk) disable iff (!rst_n) chk_req_fire && mon_abort);

  // COVERAGE
  c_req_stall :
  cover property (@(posedge clk) disable iff (!rst_n) walk_req_valid && !axr_req_ready);

  c_split_run :
  cover property (@(posedge clk) disable iff (!rst_n) walk_sp_valid_q && !walk_sp_final);

  c_abort_held :
  cover property (@(posedge clk) disable iff (!rst_n) mon_abort && walk_out_valid_q);

  c_chroma_req :
  cover property (@(posedge clk) disable iff (!rst_n) chk_req_fire && walk_req_plane);

  c_chroma_last :
  cover property (@(posedge clk) disable iff (!rst_n)
      chk_req_fire && walk_req_plane && walk_req_last);

  c_shift_wait :
  cover property (@(posedge clk) disable iff (!rst_n) walk_state_q == ST_SHIFT && !walk_shift_take);

  c_shift_negative :
  cover property (@(posedge clk) disable iff (!rst_n) walk_band_start && chk_bank_value(
      walk_bank_dx, walk_band_bank
  ) < 0 && chk_bank_value(
      walk_bank_dy, walk_band_bank
  ) < 0);

  c_shift_clamped :
  cover property (@(posedge clk) disable iff (!rst_n)
      tgen_shift_latch && cfg_shift_en && int'($signed(
      cfg_shift_dx
  )) > int'(cfg_shift_max));

  c_shift_whole_split :
  cover property (@(posedge clk) disable iff (!rst_n)
      walk_sp_valid_q && walk_sp_whole && !walk_sp_final);

  c_ovl_req :
  cover property (@(posedge clk) disable iff (!rst_n) chk_req_fire && walk_req_layer);

  c_ovl_last :
  cover property (@(posedge clk) disable iff (!rst_n)
      chk_req_fire && walk_req_layer && walk_req_last);

  c_ovl_stall :
  cover property (@(posedge clk) disable iff (!rst_n)
      walk_req_valid && walk_req_layer && !axr_req_ready);

  // A band that the overlay's footprint misses
  c_ovl_band_miss :
  cover property (@(posedge clk) disable iff (!rst_n)
      walk_band_start && cfg_ovl_en && !walk_ovl_valid);

  c_ovl_chroma :
  cover property (@(posedge clk) disable iff (!rst_n)
      chk_req_fire && walk_req_layer && chk_two_plane);

  c_luma_last_two_plane :
  cover property (@(posedge clk) disable iff (!rst_n)
      chk_req_fire && !walk_req_plane && walk_req_last && chk_two_plane);

endmodule
