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
    tgen_frame_start,
    mon_abort,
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
    walk_band_start,
    walk_band_bank,
    walk_band_band,
    walk_idle,
    walk_state_q,
    walk_settle_q,
    walk_sp_valid_q,
    walk_sp_left_q,
    walk_sp_final,
    walk_out_valid_q,
    walk_band_load,
    walk_luma_valid,
    walk_chroma_valid
);

  /* verilator lint_off UNUSEDPARAM */
  // Shared constants, most of them unused here
  `include "ajg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [2:0] ST_FRAME = 3'd1;
  localparam [2:0] ST_RUN = 3'd4;
  localparam [2:0] FRAME_SETTLE = 3'd3;
  localparam [AJG_COORD_W-1:0] RUN_BEATS_MAX = 13'd1024;  // widest LINEAR row in beats
  localparam int BAND_COUNT_W = AJG_BAND_W + 1;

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
  input tgen_frame_start;
  input mon_abort;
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
  input walk_band_start;
  input walk_band_bank;
  input [AJG_BAND_W-1:0] walk_band_band;
  input walk_idle;
  input [2:0] walk_state_q;
  input [2:0] walk_settle_q;
  input walk_sp_valid_q;
  input [AJG_COORD_W-1:0] walk_sp_left_q;
  input walk_sp_final;
  input walk_out_valid_q;
  input walk_band_load;
  input walk_luma_valid;
  input walk_chroma_valid;

  wire chk_req_fire = walk_req_valid && axr_req_ready;

  // GEOMETRY OF THE FRAME
  wire chk_two_plane = cfg_fmt == AJG_FMT_NV12 || cfg_fmt == AJG_FMT_P010;
  wire chk_ascending = cfg_rot == AJG_ROT_0 || (cfg_rot == AJG_ROT_90 && !cfg_mirror) ||
      (cfg_rot == AJG_ROT_270 && cfg_mirror);
  int chk_left;
  int chk_right;
  int chk_top;
  int chk_bottom;
  int chk_group_first;

  always_comb begin
    chk_left = int'(cfg_src_x);
    chk_right = int'(cfg_src_x) + int'(cfg_src_w) - 1;
    chk_top = int'(cfg_src_y);
    chk_bottom = int'(cfg_src_y) + int'(cfg_src_h) - 1;
    if (cfg_transposed) chk_group_first = (chk_ascending ? chk_left : chk_right) / 16;
    else chk_group_first = (chk_ascending ? chk_top : chk_bottom) / 16;
  end

  // GEOMETRY OF THE REQUEST
  int chk_elem_log2;  // element size of the request's plane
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
    x = int'(walk_req_x);
    y = int'(walk_req_y);
    g = int'(walk_req_group);
    beats = int'(walk_req_len) + 1;
    if (walk_req_plane) chk_elem_log2 = cfg_fmt == AJG_FMT_NV12 ? 1 : 2;
    else if (cfg_fmt == AJG_FMT_NV12) chk_elem_log2 = 0;
    else if (cfg_fmt == AJG_FMT_RGB565 || cfg_fmt == AJG_FMT_P010) chk_elem_log2 = 1;
    else chk_elem_log2 = 2;
    chk_plane_start = longint'(cfg_base) + (walk_req_plane ? longint'(cfg_plane1_offset) : 0);

    // element address by the memory layout formula
    x_wide = longint'(walk_req_x);
    y_wide = longint'(walk_req_y);
    if (cfg_layout == AJG_LAYOUT_TILE32)
      chk_expect_addr = chk_plane_start + y_wide / 32 * 32 * longint'(cfg_pitch) +
          (x_wide / 32 << (10 + chk_elem_log2)) + (y_wide % 32 / 4 << (7 + chk_elem_log2)) +
          (x_wide % 32 / 4 << (4 + chk_elem_log2)) + (y_wide % 4 << (2 + chk_elem_log2)) +
          (x_wide % 4 << chk_elem_log2);
    else
      chk_expect_addr = chk_plane_start + y_wide * longint'(cfg_pitch) + (x_wide << chk_elem_log2);

    // extent in elements: a LINEAR request is one row, a TILE32 request one micro-tile row
    if (cfg_layout == AJG_LAYOUT_TILE32) begin
      chk_beat_span = chk_elem_log2 == 0 ? 8 : 4;
      cols = chk_elem_log2 == 2 ? 4 * ((beats + 1) / 2) : beats * chk_beat_span;
      rows = 4;
    end else begin
      chk_beat_span = 32 >> chk_elem_log2;
      cols = beats * chk_beat_span;
      rows = 1;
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
  end

  // BAND AND REQUEST ORDER TRACKING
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
    end else if (mon_abort) begin
      chk_started_any_q <= 1'b0;
      chk_req_open_q    <= 1'b0;
      chk_starts_q      <= {BAND_COUNT_W{1'b0}};
      chk_lasts_q       <= {BAND_COUNT_W{1'b0}};
    end else begin
      if (walk_band_start) begin
        chk_started_q     <= walk_band_band;
        chk_started_any_q <= 1'b1;
      end
      if (chk_req_fire) begin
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
      walk_req_valid && !axr_req_ready |=> mon_abort || (walk_req_valid &&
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
  )));

  a_req_quiet_in_abort :
  assert property (@(posedge clk) disable iff (!rst_n) mon_abort |-> !walk_req_valid);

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

  a_req_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_req_valid |-> walk_req_bank == walk_req_band[0]);

  a_req_band_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_req_valid |-> walk_req_band <= cfg_band_last);

  // PLANE AND ELEMENT SIZE
  a_req_plane_format :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_req_valid && walk_req_plane |-> chk_two_plane);

  // The address is that of the element at (x, y) in the plane's own element
  // size, or the second beat of that micro-tile when it holds two.
  a_req_position :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_req_valid |-> longint'(walk_req_addr) == chk_expect_addr ||
      (cfg_layout == AJG_LAYOUT_TILE32 && chk_elem_log2 == 2 &&
       longint'(walk_req_addr) == chk_expect_addr + 32));

  // ONE BAND PER REQUEST
  a_req_group :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_req_valid |-> int'(walk_req_group) ==
      (chk_ascending ? chk_group_first + int'(walk_req_band) :
                       chk_group_first - int'(walk_req_band)));

  a_req_in_band :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_req_valid |-> chk_band_lo <= chk_band_hi && chk_first_beat_hi >= chk_band_lo &&
      chk_last_beat_lo <= chk_band_hi);

  a_req_in_crop :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_req_valid |-> chk_cross_hi >= chk_crop_lo && chk_cross_lo <= chk_crop_hi);

  // REQUEST ORDER
  a_req_band_started :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_req_valid |-> chk_started_any_q &&
      (walk_req_band == chk_started_q || walk_req_band + 1'b1 == chk_started_q));

  a_req_same_band :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_req_fire && chk_req_open_q |-> walk_req_band == chk_req_band_q);

  a_req_next_band :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_req_fire && !chk_req_open_q |->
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
      walk_band_load |-> !walk_luma_valid && !walk_chroma_valid);

  a_runs_drained_at_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_idle |-> !walk_luma_valid && !walk_chroma_valid);

  a_chroma_two_plane :
  assert property (@(posedge clk) disable iff (!rst_n) walk_chroma_valid |-> chk_two_plane);

  a_last_every_band :
  assert property (@(posedge clk) disable iff (!rst_n) walk_idle |-> chk_starts_q == chk_lasts_q);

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
  assert property (@(posedge clk) disable iff (!rst_n) walk_state_q <= ST_RUN);

  a_settle_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_state_q == ST_FRAME |-> walk_settle_q <= FRAME_SETTLE);

  a_run_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_sp_valid_q |-> walk_sp_left_q < RUN_BEATS_MAX);

  a_idle_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_idle |-> !walk_sp_valid_q && !walk_out_valid_q);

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

  c_luma_last_two_plane :
  cover property (@(posedge clk) disable iff (!rst_n)
      chk_req_fire && !walk_req_plane && walk_req_last && chk_two_plane);

endmodule
