// Header read planning, header RAM and code lookup for TILE32C bands
module ajg_walk_hdr (
    clk,
    rst_n,
    cfg_transposed,
    cfg_band_last,
    cfg_hdr_base,
    cfg_hdr_pitch,
    cfg_ovl_hdr_base,
    cfg_ovl_hdr_pitch,
    cfg_ovl_crop_x,
    cfg_ovl_crop_y,
    cfg_ovl_crop_w,
    cfg_ovl_crop_h,
    cfg_ovl_dx,
    cfg_ovl_dy,
    walk_base_comp,
    walk_ovl_comp,
    walk_crop_left,
    walk_crop_right,
    walk_crop_top,
    walk_crop_bottom,
    walk_hdr_start,
    walk_hdr_group_first,
    walk_hdr_descend,
    walk_hdr_allow_valid,
    walk_hdr_allow_band,
    walk_hdr_dx,
    walk_hdr_dy,
    walk_hdr_busy,
    mon_abort,
    mon_abort_band,
    axr_hdr_valid,
    axr_hdr_data,
    axr_hdr_index,
    axr_hdr_x,
    axr_hdr_y,
    axr_hdr_group,
    axr_hdr_band,
    axr_hdr_layer,
    axr_hdr_old,
    walk_hdr_req_valid,
    walk_hdr_req_take,
    walk_hdr_req_addr,
    walk_hdr_req_len,
    walk_hdr_req_x,
    walk_hdr_req_y,
    walk_hdr_req_group,
    walk_hdr_req_band,
    walk_hdr_req_layer,
    walk_hdr_band,
    walk_hdr_ready,
    walk_look_en,
    walk_look_parity,
    walk_look_layer,
    walk_look_x,
    walk_look_y,
    walk_look_code,
    walk_hdr_idle
);

  /* verilator lint_off UNUSEDPARAM */
  // Shared constants, most of them unused here
  `include "ajg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter MAX_LINE = 2160;
  parameter OVERLAY = 1;

  localparam TILE_LOG2 = 5;
  localparam TILE_W = AJG_COORD_W - TILE_LOG2;  // tile column or row index
  localparam ROW4_W = TILE_W - 2;  // header beat row, four tile rows
  localparam BEATS_W = 9;  // header beats of one band, both layers
  localparam FIRST_LOW_W = TILE_W + AJG_PITCH_W;  // first header offset
  localparam HIGH_W = AJG_ADDR_W - FIRST_LOW_W;
  localparam PAGE_W = AJG_ADDR_W - 12;  // 4 KB page index
  localparam RECORD_W = 64;
  localparam LANES = 4;  // records of one header beat
  localparam LAYERS = (OVERLAY != 0) ? 2 : 1;

  // A band spans at most MAX_LINE elements across, so a non-transposed band
  // has at most this many tile columns of one or two tile rows, and a
  // transposed band two tile columns of this many header beat rows. A
  // non-transposed band keeps a pair of columns at one index, so both kinds
  // fill about the same depth.
  localparam SPAN_COLS = (MAX_LINE - 1) / 32 + 2;
  localparam SPAN_PAIRS = (SPAN_COLS + 1) / 2;
  localparam SPAN_ROWS = 2 * ((MAX_LINE - 1) / 128 + 2);
  localparam SPAN = (SPAN_PAIRS > SPAN_ROWS) ? SPAN_PAIRS : SPAN_ROWS;
  localparam IDX_W = $clog2(SPAN);
  localparam RAM_AW = $clog2(LAYERS * SPAN);
  localparam RAM_DEPTH = 1 << RAM_AW;  // every address in range
  localparam RAMS = 2 * LANES;  // per bank parity and lane

  // PLANNER STATES
  localparam [1:0] HS_IDLE = 2'd0;
  localparam [1:0] HS_GEOM = 2'd1;  // layer geometry settles
  localparam [1:0] HS_ISSUE = 2'd2;
  localparam [2:0] GEOM_SETTLE = 3'd5;  // stages g1 to g5

  input clk;
  input rst_n;
  input cfg_transposed;
  input [AJG_BAND_W-1:0] cfg_band_last;
  input [AJG_ADDR_W-1:0] cfg_hdr_base;
  input [AJG_PITCH_W-1:0] cfg_hdr_pitch;
  input [AJG_ADDR_W-1:0] cfg_ovl_hdr_base;
  input [AJG_PITCH_W-1:0] cfg_ovl_hdr_pitch;
  input [AJG_COORD_W-1:0] cfg_ovl_crop_x;
  input [AJG_COORD_W-1:0] cfg_ovl_crop_y;
  input [AJG_COORD_W-1:0] cfg_ovl_crop_w;
  input [AJG_COORD_W-1:0] cfg_ovl_crop_h;
  input [AJG_COORD_W-1:0] cfg_ovl_dx;  // signed, modulo 2^13
  input [AJG_COORD_W-1:0] cfg_ovl_dy;
  input walk_base_comp;
  input walk_ovl_comp;
  input [AJG_COORD_W-1:0] walk_crop_left;  // base layer crop edges, inclusive
  input [AJG_COORD_W-1:0] walk_crop_right;
  input [AJG_COORD_W-1:0] walk_crop_top;
  input [AJG_COORD_W-1:0] walk_crop_bottom;
  input walk_hdr_start;
  input [AJG_GROUP_W-1:0] walk_hdr_group_first;
  input walk_hdr_descend;
  input walk_hdr_allow_valid;
  input [AJG_BAND_W-1:0] walk_hdr_allow_band;  // newest band that may be planned
  input [AJG_COORD_W-1:0] walk_hdr_dx;  // base layer shift of the band planned next
  input [AJG_COORD_W-1:0] walk_hdr_dy;
  input [1:0] walk_hdr_busy;  // pieces of this parity have yet to read the RAM
  input mon_abort;
  input [AJG_BAND_W-1:0] mon_abort_band;
  input axr_hdr_valid;
  input [AJG_BEAT_W-1:0] axr_hdr_data;
  input [AJG_LEN_W-1:0] axr_hdr_index;
  input [AJG_COORD_W-1:0] axr_hdr_x;
  input [AJG_COORD_W-1:0] axr_hdr_y;
  input [AJG_GROUP_W-1:0] axr_hdr_group;
  input [AJG_BAND_W-1:0] axr_hdr_band;
  input axr_hdr_layer;
  input axr_hdr_old;
  output walk_hdr_req_valid;
  input walk_hdr_req_take;
  output [AJG_ADDR_W-1:0] walk_hdr_req_addr;
  output [AJG_LEN_W-1:0] walk_hdr_req_len;
  output [AJG_COORD_W-1:0] walk_hdr_req_x;
  output [AJG_COORD_W-1:0] walk_hdr_req_y;
  output [AJG_GROUP_W-1:0] walk_hdr_req_group;
  output [AJG_BAND_W-1:0] walk_hdr_req_band;
  output walk_hdr_req_layer;
  input [AJG_BAND_W-1:0] walk_hdr_band;  // band the walker would start next
  output walk_hdr_ready;
  input walk_look_en;
  input walk_look_parity;
  input walk_look_layer;
  input [AJG_COORD_W-1:0] walk_look_x;  // first element of the block
  input [AJG_COORD_W-1:0] walk_look_y;
  output [AJG_CODE_W-1:0] walk_look_code;
  output walk_hdr_idle;

  integer i;
  integer k;
  genvar gp;
  genvar gn;

  // OVERLAY FOOTPRINT
  reg [AJG_COORD_W-1:0] hdr_ovl_left_f1;
  reg [AJG_COORD_W-1:0] hdr_ovl_right_f1;
  reg [AJG_COORD_W-1:0] hdr_ovl_top_f1;
  reg [AJG_COORD_W-1:0] hdr_ovl_bottom_f1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_ovl_left_f1   <= {AJG_COORD_W{1'b0}};
      hdr_ovl_right_f1  <= {AJG_COORD_W{1'b0}};
      hdr_ovl_top_f1    <= {AJG_COORD_W{1'b0}};
      hdr_ovl_bottom_f1 <= {AJG_COORD_W{1'b0}};
    end else begin
      hdr_ovl_left_f1   <= cfg_ovl_crop_x;
      hdr_ovl_right_f1  <= cfg_ovl_crop_x + cfg_ovl_crop_w - 1'b1;
      hdr_ovl_top_f1    <= cfg_ovl_crop_y;
      hdr_ovl_bottom_f1 <= cfg_ovl_crop_y + cfg_ovl_crop_h - 1'b1;
    end
  end

  // PLANNER CONTROL
  reg [1:0] hdr_state_q;
  reg [2:0] hdr_settle_q;
  reg [AJG_BAND_W:0] hdr_next_q;  // next band to plan
  reg [AJG_GROUP_W-1:0] hdr_next_group_q;
  reg [AJG_BAND_W-1:0] hdr_band_q;  // band being planned
  reg [AJG_GROUP_W-1:0] hdr_group_q;
  reg hdr_layer_q;
  reg [AJG_COORD_W-1:0] hdr_dx_q;
  reg [AJG_COORD_W-1:0] hdr_dy_q;

  wire hdr_parity = hdr_next_q[0];
  wire [1:0] hdr_plan_slot = (OVERLAY != 0) ? {hdr_band_q[0], hdr_layer_q} : {1'b0, hdr_band_q[0]};
  wire hdr_any_comp = walk_base_comp || walk_ovl_comp;
  reg hdr_stop_q;  // the band being planned has failed
  wire hdr_next_kill = mon_abort && (hdr_next_q >= {1'b0, mon_abort_band});
  wire hdr_plan_go = hdr_state_q == HS_IDLE && hdr_any_comp && walk_hdr_allow_valid &&
      hdr_next_q <= {1'b0, walk_hdr_allow_band} && hdr_next_q <= {1'b0, cfg_band_last} &&
      !walk_hdr_busy[hdr_parity] && !hdr_next_kill && !walk_hdr_start;

  // LAYER GEOMETRY
  // The band range is clamped to the layer's crop and moved by its shift,
  // exactly as the plane iterators do, so the records cover every block
  // that the payload reads.
  reg [AJG_COORD_W-1:0] hdr_xa_g1;
  reg [AJG_COORD_W-1:0] hdr_xb_g1;
  reg [AJG_COORD_W-1:0] hdr_ya_g1;
  reg [AJG_COORD_W-1:0] hdr_yb_g1;
  reg hdr_miss_g1;
  reg [AJG_PITCH_W-1:0] hdr_pitch_g1;  // the layer's header pitch and base
  reg [AJG_ADDR_W-1:0] hdr_base_g1;

  wire [AJG_COORD_W-1:0] hdr_left = hdr_layer_q ? hdr_ovl_left_f1 : walk_crop_left;
  wire [AJG_COORD_W-1:0] hdr_right = hdr_layer_q ? hdr_ovl_right_f1 : walk_crop_right;
  wire [AJG_COORD_W-1:0] hdr_top = hdr_layer_q ? hdr_ovl_top_f1 : walk_crop_top;
  wire [AJG_COORD_W-1:0] hdr_bottom = hdr_layer_q ? hdr_ovl_bottom_f1 : walk_crop_bottom;
  wire [AJG_COORD_W-1:0] hdr_band_lo = cfg_transposed ? hdr_left : hdr_top;
  wire [AJG_COORD_W-1:0] hdr_band_hi = cfg_transposed ? hdr_right : hdr_bottom;
  wire [AJG_COORD_W-1:0] hdr_cross_lo = cfg_transposed ? hdr_top : hdr_left;
  wire [AJG_COORD_W-1:0] hdr_cross_hi = cfg_transposed ? hdr_bottom : hdr_right;
  wire [AJG_COORD_W-1:0] hdr_first = {hdr_group_q, 4'h0};
  wire [AJG_COORD_W-1:0] hdr_last = {hdr_group_q, 4'hf};
  wire [AJG_COORD_W-1:0] hdr_start = hdr_first < hdr_band_lo ? hdr_band_lo : hdr_first;
  wire [AJG_COORD_W-1:0] hdr_end = hdr_last > hdr_band_hi ? hdr_band_hi : hdr_last;
  wire [AJG_COORD_W-1:0] hdr_sx = hdr_layer_q ? cfg_ovl_dx : hdr_dx_q;
  wire [AJG_COORD_W-1:0] hdr_sy = hdr_layer_q ? cfg_ovl_dy : hdr_dy_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_xa_g1 <= {AJG_COORD_W{1'b0}};
      hdr_xb_g1 <= {AJG_COORD_W{1'b0}};
      hdr_ya_g1 <= {AJG_COORD_W{1'b0}};
      hdr_yb_g1 <= {AJG_COORD_W{1'b0}};
      hdr_miss_g1 <= 1'b0;
      hdr_pitch_g1 <= {AJG_PITCH_W{1'b0}};
      hdr_base_g1 <= {AJG_ADDR_W{1'b0}};
    end else begin
      hdr_xa_g1 <= (cfg_transposed ? hdr_start : hdr_cross_lo) + hdr_sx;
      hdr_xb_g1 <= (cfg_transposed ? hdr_end : hdr_cross_hi) + hdr_sx;
      hdr_ya_g1 <= (cfg_transposed ? hdr_cross_lo : hdr_start) + hdr_sy;
      hdr_yb_g1 <= (cfg_transposed ? hdr_cross_hi : hdr_end) + hdr_sy;
      hdr_miss_g1 <= hdr_first > hdr_band_hi || hdr_last < hdr_band_lo;
      hdr_pitch_g1 <= hdr_layer_q ? cfg_ovl_hdr_pitch : cfg_hdr_pitch;
      hdr_base_g1 <= hdr_layer_q ? cfg_ovl_hdr_base : cfg_hdr_base;
    end
  end

  // TILES AND HEADER BEATS
  reg [TILE_W-1:0] hdr_tx0_g2;
  reg [TILE_W-1:0] hdr_cols_m1_g2;
  reg [ROW4_W-1:0] hdr_j0_g2;  // first header beat row
  reg [ROW4_W-1:0] hdr_beats_m1_g2;  // header beats of a column, minus one
  reg [1:0] hdr_phase_g2;  // first tile row within its header beat
  reg [TILE_W-1:0] hdr_rows_m1_g2;
  reg hdr_miss_g2;
  reg [TILE_W+AJG_PITCH_W-1:0] hdr_col_off_g2;
  reg [FIRST_LOW_W-1:0] hdr_first_off_g3;
  reg [FIRST_LOW_W:0] hdr_first_low_g4;  // low address bits and their carry
  reg [AJG_ADDR_W-1:0] hdr_first_addr_g5;
  reg [FIRST_LOW_W+1:0] hdr_next_low_g4;  // the same for the second column
  reg [AJG_ADDR_W-1:0] hdr_next_addr_g5;

  wire [TILE_W-1:0] hdr_tx1 = hdr_xb_g1[AJG_COORD_W-1:TILE_LOG2];
  wire [TILE_W-1:0] hdr_tx0 = hdr_xa_g1[AJG_COORD_W-1:TILE_LOG2];
  wire [TILE_W-1:0] hdr_ty0 = hdr_ya_g1[AJG_COORD_W-1:TILE_LOG2];
  wire [TILE_W-1:0] hdr_ty1 = hdr_yb_g1[AJG_COORD_W-1:TILE_LOG2];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_tx0_g2        <= {TILE_W{1'b0}};
      hdr_cols_m1_g2    <= {TILE_W{1'b0}};
      hdr_j0_g2         <= {ROW4_W{1'b0}};
      hdr_beats_m1_g2   <= {ROW4_W{1'b0}};
      hdr_phase_g2      <= 2'd0;
      hdr_rows_m1_g2    <= {TILE_W{1'b0}};
      hdr_miss_g2       <= 1'b0;
      hdr_col_off_g2    <= {(TILE_W + AJG_PITCH_W) {1'b0}};
      hdr_first_off_g3  <= {FIRST_LOW_W{1'b0}};
      hdr_first_low_g4  <= {(FIRST_LOW_W + 1) {1'b0}};
      hdr_first_addr_g5 <= {AJG_ADDR_W{1'b0}};
      hdr_next_low_g4   <= {(FIRST_LOW_W + 2) {1'b0}};
      hdr_next_addr_g5  <= {AJG_ADDR_W{1'b0}};
    end else begin
      hdr_tx0_g2 <= hdr_tx0;
      hdr_cols_m1_g2 <= hdr_tx1 - hdr_tx0;
      hdr_j0_g2 <= hdr_ty0[TILE_W-1:2];
      hdr_beats_m1_g2 <= hdr_ty1[TILE_W-1:2] - hdr_ty0[TILE_W-1:2];
      hdr_phase_g2 <= hdr_ty0[1:0];
      hdr_rows_m1_g2 <= hdr_ty1 - hdr_ty0;
      hdr_miss_g2 <= hdr_miss_g1;
      hdr_col_off_g2 <= hdr_tx0 * hdr_pitch_g1;
      hdr_first_off_g3  <= hdr_col_off_g2 +
          {{(TILE_W + AJG_PITCH_W - ROW4_W - 5) {1'b0}}, hdr_j0_g2, 5'd0};

      // The first address takes two stages, the low bits and then the
      // carry into the base's top bits, to meet the clock. The base holds
      // still through the settle time, so both stages read the same value.
      hdr_first_low_g4 <= {1'b0, hdr_base_g1[FIRST_LOW_W-1:0]} + {1'b0, hdr_first_off_g3};
      hdr_first_addr_g5 <= {
        hdr_base_g1[AJG_ADDR_W-1:FIRST_LOW_W] +
            {{(AJG_ADDR_W - FIRST_LOW_W - 1) {1'b0}}, hdr_first_low_g4[FIRST_LOW_W]},
        hdr_first_low_g4[FIRST_LOW_W-1:0]
      };
      hdr_next_low_g4 <= {2'b00, hdr_base_g1[FIRST_LOW_W-1:0]} + {2'b00, hdr_first_off_g3} +
          {{(FIRST_LOW_W + 2 - AJG_PITCH_W) {1'b0}}, hdr_pitch_g1};
      hdr_next_addr_g5 <= {
        hdr_base_g1[AJG_ADDR_W-1:FIRST_LOW_W] +
            {{(AJG_ADDR_W - FIRST_LOW_W - 2) {1'b0}}, hdr_next_low_g4[FIRST_LOW_W+1:FIRST_LOW_W]},
        hdr_next_low_g4[FIRST_LOW_W-1:0]
      };
    end
  end

  // HEADER READ ITERATOR
  // Each tile column of the layer gets one run of header beats, cut into
  // bursts of at most 8 beats that end at 4 KB boundaries. The first beat
  // of the next column is kept a column ahead. A column step adds the pitch
  // to its low bits only and registers the carry, which picks the top bits
  // from a copy held incremented at the next read, so no carry chain and no
  // wide select follow the add. The burst address keeps its next 4 KB page
  // in the same way.
  reg [FIRST_LOW_W-1:0] hdr_col_low_q;
  reg [HIGH_W-1:0] hdr_col_high_q;
  reg [HIGH_W-1:0] hdr_col_high_inc_q;  // hdr_col_high_q + 1
  reg hdr_col_carry_q;  // the top bits are hdr_col_high_inc_q
  reg [AJG_ADDR_W-1:0] hdr_addr_q;
  reg [PAGE_W-1:0] hdr_page_inc_q;  // 4 KB page of hdr_addr_q, plus one
  reg [TILE_W-1:0] hdr_col_q;
  reg [TILE_W-1:0] hdr_cols_m1_q;
  reg [ROW4_W-1:0] hdr_row_q;  // beat row of the next burst, from the first
  reg [ROW4_W-1:0] hdr_left_q;  // beats of the column still to read, minus one
  reg [ROW4_W-1:0] hdr_beats_m1_q;
  reg [1:0] hdr_phase_q;
  reg [TILE_W-1:0] hdr_rows_m1_q;

  wire [6:0] hdr_room_m1 = ~hdr_addr_q[11:5];  // beats to the next 4 KB boundary, minus one
  wire [AJG_LEN_W-1:0] hdr_cap_m1 = hdr_room_m1 < 7'd7 ? hdr_room_m1[2:0] : 3'd7;
  wire hdr_col_end = {{(7 - ROW4_W) {1'b0}}, hdr_left_q} <= {4'd0, hdr_cap_m1};
  wire [AJG_LEN_W-1:0] hdr_len = hdr_col_end ? hdr_left_q[2:0] : hdr_cap_m1;
  wire hdr_layer_end = hdr_col_end && hdr_col_q == hdr_cols_m1_q;
  wire [3:0] hdr_beats = {1'b0, hdr_len} + 4'd1;
  wire [12:0] hdr_low_next = {1'b0, hdr_addr_q[11:0]} + {4'd0, hdr_beats, 5'd0};
  wire [AJG_ADDR_W-1:0] hdr_addr_next = {
    hdr_low_next[12] ? hdr_page_inc_q : hdr_addr_q[AJG_ADDR_W-1:12], hdr_low_next[11:0]
  };
  wire [FIRST_LOW_W:0] hdr_col_low_step = {1'b0, hdr_col_low_q} +
      {{(FIRST_LOW_W + 1 - AJG_PITCH_W) {1'b0}}, hdr_pitch_g1};
  wire [HIGH_W-1:0] hdr_col_high = hdr_col_carry_q ? hdr_col_high_inc_q : hdr_col_high_q;
  wire [HIGH_W-1:0] hdr_col_high_inc = hdr_col_carry_q ? hdr_col_high_inc_q + 1'b1 :
      hdr_col_high_inc_q;
  wire [11:0] hdr_col_page_low = hdr_col_low_q[FIRST_LOW_W-1:12];
  wire [PAGE_W-1:0] hdr_col_page_inc = {
    &hdr_col_page_low ? hdr_col_high_inc : hdr_col_high, hdr_col_page_low + 1'b1
  };
  wire hdr_issue = hdr_state_q == HS_ISSUE && !hdr_stop_q;
  wire hdr_take = hdr_issue && walk_hdr_req_take;
  wire hdr_more_ovl = !hdr_layer_q && walk_ovl_comp && (OVERLAY != 0);

  // Per parity: the band planned, the header beats asked for and received,
  // and whether every read of the band has been issued.
  reg [AJG_BAND_W-1:0] hdr_plan_band_q[0:1];
  reg [BEATS_W-1:0] hdr_expect_q[0:1];
  reg [BEATS_W-1:0] hdr_got_q[0:1];
  reg [1:0] hdr_planned_q;
  reg [TILE_W-1:0] hdr_tx0_q[0:3];  // per parity and layer, for the lookup
  reg [TILE_W-1:0] hdr_ty0_q[0:3];

  reg hdr_wr_valid_q;
  reg hdr_wr_parity_q;

  // The stop is registered to keep the band compare off the request
  // pipeline's advance. A header read offered in the cycle mon_abort rises
  // is withdrawn by the walker's request register, so none is issued.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) hdr_stop_q <= 1'b0;
    else hdr_stop_q <= mon_abort && hdr_band_q >= mon_abort_band;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_state_q        <= HS_IDLE;
      hdr_settle_q       <= 3'd0;
      hdr_next_q         <= {(AJG_BAND_W + 1) {1'b0}};
      hdr_next_group_q   <= {AJG_GROUP_W{1'b0}};
      hdr_band_q         <= {AJG_BAND_W{1'b0}};
      hdr_group_q        <= {AJG_GROUP_W{1'b0}};
      hdr_layer_q        <= AJG_LAYER_BASE;
      hdr_dx_q           <= {AJG_COORD_W{1'b0}};
      hdr_dy_q           <= {AJG_COORD_W{1'b0}};
      hdr_col_low_q      <= {FIRST_LOW_W{1'b0}};
      hdr_col_high_q     <= {HIGH_W{1'b0}};
      hdr_col_high_inc_q <= {HIGH_W{1'b0}};
      hdr_col_carry_q    <= 1'b0;
      hdr_addr_q         <= {AJG_ADDR_W{1'b0}};
      hdr_page_inc_q     <= {PAGE_W{1'b0}};
      hdr_col_q          <= {TILE_W{1'b0}};
      hdr_cols_m1_q      <= {TILE_W{1'b0}};
      hdr_row_q          <= {ROW4_W{1'b0}};
      hdr_left_q         <= {ROW4_W{1'b0}};
      hdr_beats_m1_q     <= {ROW4_W{1'b0}};
      hdr_phase_q        <= 2'd0;
      hdr_rows_m1_q      <= {TILE_W{1'b0}};
      hdr_planned_q      <= 2'b00;
      for (i = 0; i < 2; i = i + 1) begin
        hdr_plan_band_q[i] <= {AJG_BAND_W{1'b0}};
        hdr_expect_q[i]    <= {BEATS_W{1'b0}};
        hdr_got_q[i]       <= {BEATS_W{1'b0}};
      end
      for (i = 0; i < 4; i = i + 1) begin
        hdr_tx0_q[i] <= {TILE_W{1'b0}};
        hdr_ty0_q[i] <= {TILE_W{1'b0}};
      end
    end else begin
      if (hdr_wr_valid_q) begin
        hdr_got_q[hdr_wr_parity_q] <= hdr_got_q[hdr_wr_parity_q] + 1'b1;
      end

      if (walk_hdr_start) begin
        hdr_state_q      <= HS_IDLE;
        hdr_next_q       <= {(AJG_BAND_W + 1) {1'b0}};
        hdr_next_group_q <= walk_hdr_group_first;
        hdr_planned_q    <= 2'b00;
      end else if (hdr_stop_q && hdr_state_q != HS_IDLE) begin
        hdr_state_q <= HS_IDLE;
      end else begin
        case (hdr_state_q)
          HS_IDLE: begin
            if (hdr_plan_go) begin
              hdr_state_q <= HS_GEOM;
              hdr_settle_q <= GEOM_SETTLE;
              hdr_band_q <= hdr_next_q[AJG_BAND_W-1:0];
              hdr_group_q <= hdr_next_group_q;
              hdr_layer_q <= walk_base_comp ? AJG_LAYER_BASE : AJG_LAYER_OVERLAY;
              hdr_dx_q <= walk_hdr_dx;
              hdr_dy_q <= walk_hdr_dy;
              hdr_next_q <= hdr_next_q + 1'b1;
              hdr_next_group_q            <= walk_hdr_descend ? hdr_next_group_q - 1'b1 :
                  hdr_next_group_q + 1'b1;
              hdr_plan_band_q[hdr_parity] <= hdr_next_q[AJG_BAND_W-1:0];
              hdr_expect_q[hdr_parity] <= {BEATS_W{1'b0}};
              hdr_got_q[hdr_parity] <= {BEATS_W{1'b0}};
              hdr_planned_q[hdr_parity] <= 1'b0;
            end
          end
          HS_GEOM: begin
            if (hdr_settle_q != 3'd0) begin
              hdr_settle_q <= hdr_settle_q - 3'd1;
            end else if (hdr_miss_g2 && hdr_more_ovl) begin
              hdr_layer_q  <= AJG_LAYER_OVERLAY;
              hdr_settle_q <= GEOM_SETTLE;
            end else if (hdr_miss_g2) begin
              hdr_state_q <= HS_IDLE;
              hdr_planned_q[hdr_band_q[0]] <= 1'b1;
            end else begin
              hdr_state_q <= HS_ISSUE;
              hdr_col_low_q <= hdr_next_addr_g5[FIRST_LOW_W-1:0];
              hdr_col_high_q <= hdr_next_addr_g5[AJG_ADDR_W-1:FIRST_LOW_W];
              hdr_col_high_inc_q <= hdr_next_addr_g5[AJG_ADDR_W-1:FIRST_LOW_W] + 1'b1;
              hdr_col_carry_q <= 1'b0;
              hdr_addr_q <= hdr_first_addr_g5;
              hdr_page_inc_q <= hdr_first_addr_g5[AJG_ADDR_W-1:12] + 1'b1;
              hdr_col_q <= {TILE_W{1'b0}};
              hdr_cols_m1_q <= hdr_cols_m1_g2;
              hdr_row_q <= {ROW4_W{1'b0}};
              hdr_left_q <= hdr_beats_m1_g2;
              hdr_beats_m1_q <= hdr_beats_m1_g2;
              hdr_phase_q <= hdr_phase_g2;
              hdr_rows_m1_q <= hdr_rows_m1_g2;
              hdr_tx0_q[hdr_plan_slot] <= hdr_tx0_g2;
              hdr_ty0_q[hdr_plan_slot] <= {hdr_j0_g2, hdr_phase_g2};
            end
          end
          HS_ISSUE: begin
            if (hdr_take) begin
              hdr_expect_q[hdr_band_q[0]] <= hdr_expect_q[hdr_band_q[0]] +
                  {{(BEATS_W - 4) {1'b0}}, hdr_beats};
              if (hdr_layer_end && hdr_more_ovl) begin
                hdr_state_q  <= HS_GEOM;
                hdr_settle_q <= GEOM_SETTLE;
                hdr_layer_q  <= AJG_LAYER_OVERLAY;
              end else if (hdr_layer_end) begin
                hdr_state_q <= HS_IDLE;
                hdr_planned_q[hdr_band_q[0]] <= 1'b1;
              end else if (hdr_col_end) begin
                hdr_col_q          <= hdr_col_q + 1'b1;
                hdr_col_low_q      <= hdr_col_low_step[FIRST_LOW_W-1:0];
                hdr_col_high_q     <= hdr_col_high;
                hdr_col_high_inc_q <= hdr_col_high_inc;
                hdr_col_carry_q    <= hdr_col_low_step[FIRST_LOW_W];
                hdr_addr_q         <= {hdr_col_high, hdr_col_low_q};
                hdr_page_inc_q     <= hdr_col_page_inc;
                hdr_row_q          <= {ROW4_W{1'b0}};
                hdr_left_q         <= hdr_beats_m1_q;
              end else begin
                hdr_addr_q <= hdr_addr_next;
                hdr_page_inc_q <= hdr_page_inc_q + {{(PAGE_W - 1) {1'b0}}, hdr_low_next[12]};
                hdr_row_q <= hdr_row_q + {{(ROW4_W - 4) {1'b0}}, hdr_beats};
                hdr_left_q <= hdr_left_q - {{(ROW4_W - 4) {1'b0}}, hdr_beats};
              end
            end
          end
          default: hdr_state_q <= HS_IDLE;
        endcase
      end
    end
  end

  // The records of a burst are placed by the column, beat row, phase and
  // tile row count carried in the request's position fields.
  assign walk_hdr_req_valid = hdr_issue;
  assign walk_hdr_req_addr = hdr_addr_q;
  assign walk_hdr_req_len = hdr_len;
  assign walk_hdr_req_x = {{(AJG_COORD_W - TILE_W - 2) {1'b0}}, hdr_phase_q, hdr_col_q};
  assign walk_hdr_req_y = {{(AJG_COORD_W - ROW4_W) {1'b0}}, hdr_row_q};
  assign walk_hdr_req_group = {{(AJG_GROUP_W - TILE_W) {1'b0}}, hdr_rows_m1_q};
  assign walk_hdr_req_band = hdr_band_q;
  assign walk_hdr_req_layer = hdr_layer_q;

  // Ready is registered, a cycle after the last record is written. The
  // walker's band moves on only through several settle cycles, so the flag
  // has followed it before the walker looks.
  reg hdr_ready_q;
  wire hdr_parity_ready = hdr_planned_q[walk_hdr_band[0]] &&
      hdr_plan_band_q[walk_hdr_band[0]] == walk_hdr_band &&
      hdr_got_q[walk_hdr_band[0]] == hdr_expect_q[walk_hdr_band[0]];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) hdr_ready_q <= 1'b0;
    else hdr_ready_q <= hdr_parity_ready && !walk_hdr_start;
  end

  assign walk_hdr_ready = hdr_ready_q;

  // RECORD WRITES
  // A transposed band keeps beat row j of tile column c at index 2j + c,
  // a record a lane. A non-transposed band keeps tile column c at index
  // c / 2, in lane 2 * (c % 2) + r for its tile row r (0 or 1), and the two
  // rows can come from two beats. Old beats belong to an earlier frame and
  // are dropped.
  //
  // Error beats are counted and written like any other, so a band never
  // waits for them. Their records are never read, because mon fails the band
  // in the cycle after the beat, two cycles before the count can start the
  // band, and keeps it failed to the next frame start.
  reg hdr_wr_layer_q;
  reg [IDX_W-1:0] hdr_wr_idx_q;
  reg [LANES-1:0] hdr_wr_lanes_q;
  reg [AJG_BEAT_W-1:0] hdr_wr_data_q;

  wire [ROW4_W-1:0] hdr_in_row = axr_hdr_y[ROW4_W-1:0] +
      {{(ROW4_W - AJG_LEN_W) {1'b0}}, axr_hdr_index};
  wire [TILE_W-1:0] hdr_in_col = axr_hdr_x[TILE_W-1:0];
  wire [1:0] hdr_in_phase = axr_hdr_x[TILE_W+1:TILE_W];
  wire [TILE_W-1:0] hdr_in_rows_m1 = axr_hdr_group[TILE_W-1:0];
  wire [TILE_W-1:0] hdr_in_idx_wide = cfg_transposed ?
      {{(TILE_W - ROW4_W - 1) {1'b0}}, hdr_in_row, hdr_in_col[0]} :
      {1'b0, hdr_in_col[TILE_W-1:1]};
  wire hdr_in_take = axr_hdr_valid && !axr_hdr_old;
  wire [LANES-1:0] hdr_in_lanes;
  wire [AJG_BEAT_W-1:0] hdr_in_data;

  generate
    for (gn = 0; gn < LANES; gn = gn + 1) begin : g_in_lane
      localparam [TILE_W-1:0] LANE = gn;
      localparam [TILE_W-1:0] ROW = gn % 2;
      localparam COL = gn / 2;

      // transposed: the lane's tile row lies in the band's range
      wire [TILE_W-1:0] tile_row = {hdr_in_row, 2'b00} + LANE;
      wire [TILE_W-1:0] phase = {{(TILE_W - 2) {1'b0}}, hdr_in_phase};
      wire across = tile_row >= phase && tile_row - phase <= hdr_in_rows_m1;

      // non-transposed: tile row ROW of the band, counted from the first
      // beat row, is in this beat
      wire [2:0] row_at = {1'b0, hdr_in_phase} + ROW[2:0];
      wire row_used = !ROW[0] || hdr_in_rows_m1 != {TILE_W{1'b0}};
      wire along = hdr_in_col[0] == COL[0] && row_used &&
          hdr_in_row == {{(ROW4_W - 1) {1'b0}}, row_at[2]};

      assign hdr_in_lanes[gn] = cfg_transposed ? across : along;
      assign hdr_in_data[gn*RECORD_W+:RECORD_W] = cfg_transposed ?
          axr_hdr_data[gn*RECORD_W+:RECORD_W] : axr_hdr_data[{row_at[1:0], 6'd0}+:RECORD_W];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_wr_valid_q  <= 1'b0;
      hdr_wr_parity_q <= 1'b0;
      hdr_wr_layer_q  <= AJG_LAYER_BASE;
      hdr_wr_idx_q    <= {IDX_W{1'b0}};
      hdr_wr_lanes_q  <= {LANES{1'b0}};
    end else begin
      hdr_wr_valid_q  <= hdr_in_take;
      hdr_wr_parity_q <= axr_hdr_band[0];
      hdr_wr_layer_q  <= axr_hdr_layer;
      hdr_wr_idx_q    <= hdr_in_idx_wide[IDX_W-1:0];
      hdr_wr_lanes_q  <= hdr_in_take ? hdr_in_lanes : {LANES{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (hdr_in_take) hdr_wr_data_q <= hdr_in_data;
  end

  // CODE LOOKUP
  // A block's record is read as its piece enters the walker's lookup stage,
  // and the code is picked from it in the next cycle. A RAM's read data is
  // valid only in that cycle, so the code is kept in a register then and
  // replaces the RAMs while the piece waits.
  wire [TILE_W-1:0] hdr_look_tx = walk_look_x[AJG_COORD_W-1:TILE_LOG2];
  wire [TILE_W-1:0] hdr_look_ty = walk_look_y[AJG_COORD_W-1:TILE_LOG2];
  wire [1:0] hdr_look_slot = (OVERLAY != 0) ? {walk_look_parity, walk_look_layer} :
      {1'b0, walk_look_parity};
  wire [TILE_W-1:0] hdr_look_ty0 = hdr_ty0_q[hdr_look_slot];
  wire [TILE_W-1:0] hdr_look_col = hdr_look_tx - hdr_tx0_q[hdr_look_slot];
  wire [ROW4_W-1:0] hdr_look_row = hdr_look_ty[TILE_W-1:2] - hdr_look_ty0[TILE_W-1:2];
  wire [TILE_W-1:0] hdr_look_idx_wide = cfg_transposed ?
      {{(TILE_W - ROW4_W - 1) {1'b0}}, hdr_look_row, hdr_look_col[0]} :
      {1'b0, hdr_look_col[TILE_W-1:1]};
  wire [IDX_W-1:0] hdr_look_idx = hdr_look_idx_wide[IDX_W-1:0];
  wire [1:0] hdr_look_lane = cfg_transposed ? hdr_look_ty[1:0] :
      {hdr_look_col[0], hdr_look_ty[0] ^ hdr_look_ty0[0]};
  reg [RAMS-1:0] hdr_look_sel_q;  // RAM read in the last cycle
  reg [3:0] hdr_look_block_q;  // block within the tile
  reg hdr_look_held_q;  // no read in the last cycle
  reg [AJG_CODE_W-1:0] hdr_look_code_q;  // code of the piece in the lookup stage
  wire [RAMS-1:0] hdr_ram_wr;
  wire [RAMS-1:0] hdr_ram_rd;
  reg [AJG_CODE_W-1:0] hdr_look_code;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_look_sel_q   <= {RAMS{1'b0}};
      hdr_look_block_q <= 4'd0;
      hdr_look_held_q  <= 1'b1;
      hdr_look_code_q  <= {AJG_CODE_W{1'b0}};
    end else begin
      hdr_look_sel_q  <= hdr_ram_rd;
      hdr_look_held_q <= !walk_look_en;
      if (walk_look_en) begin
        hdr_look_block_q <= {walk_look_y[4:2], walk_look_x[4]};
      end
      if (!hdr_look_held_q) begin
        hdr_look_code_q <= hdr_look_code;
      end
    end
  end

  // HEADER RAM
  // One RAM per bank parity and lane holds both layers. The records of
  // band b + 1 are written to the other parity from the one band b reads,
  // so one-port RAMs serve both.
  wire [RECORD_W-1:0] hdr_rdata[0:RAMS-1];
  wire [RAM_AW-1:0] hdr_wr_addr;
  wire [RAM_AW-1:0] hdr_rd_addr;

  generate
    if (LAYERS > 1) begin : g_layer_addr
      assign hdr_wr_addr = {hdr_wr_idx_q, hdr_wr_layer_q};
      assign hdr_rd_addr = {hdr_look_idx, walk_look_layer};
    end else begin : g_base_addr
      assign hdr_wr_addr = hdr_wr_idx_q;
      assign hdr_rd_addr = hdr_look_idx;
    end

    for (gp = 0; gp < 2; gp = gp + 1) begin : g_parity
      for (gn = 0; gn < LANES; gn = gn + 1) begin : g_lane
        localparam RAM = gp * LANES + gn;
        assign hdr_ram_wr[RAM] = hdr_wr_lanes_q[gn] && hdr_wr_parity_q == gp;
        assign hdr_ram_rd[RAM] = walk_look_en && walk_look_parity == gp && hdr_look_lane == gn;

        // An array of exactly 4,096 bits, the base layer alone at full size,
        // goes to a macro too, which is far smaller than 32,768 flops.
        ajg_ram_sp #(
            .DEPTH       (RAM_DEPTH),
            .WIDTH       (RECORD_W),
            .MACRO_ALWAYS(RAM_DEPTH * RECORD_W >= 4096)
        ) u_ram (
            .clk  (clk),
            .ce   (hdr_ram_wr[RAM] || hdr_ram_rd[RAM]),
            .we   (hdr_ram_wr[RAM]),
            .addr (hdr_ram_wr[RAM] ? hdr_wr_addr : hdr_rd_addr),
            .wdata(hdr_wr_data_q[gn*RECORD_W+:RECORD_W]),
            .rdata(hdr_rdata[RAM])
        );
      end
    end
  endgenerate

  // CODE SELECT
  // Each RAM's code is picked before the RAMs meet, so only four bits a
  // RAM reach the one-hot merge, in which the kept code is one more input.
  always @(*) begin
    hdr_look_code = {AJG_CODE_W{hdr_look_held_q}} & hdr_look_code_q;
    for (k = 0; k < RAMS; k = k + 1) begin
      hdr_look_code = hdr_look_code |
          ({AJG_CODE_W{hdr_look_sel_q[k]}} & hdr_rdata[k][{hdr_look_block_q, 2'b00}+:AJG_CODE_W]);
    end
  end

  assign walk_look_code = hdr_look_code;

  assign walk_hdr_idle  = hdr_state_q == HS_IDLE && !hdr_wr_valid_q;

  // Bits that place nothing: the records need only the tile index, the
  // beat positions only the fields packed by the iterator.
  /* verilator lint_off UNUSEDSIGNAL */
  wire hdr_unused = ^{axr_hdr_x, axr_hdr_y, axr_hdr_group, axr_hdr_band,
      walk_look_x[3:0], walk_look_y[1:0], hdr_xa_g1[4:0], hdr_xb_g1[4:0], hdr_ya_g1[4:0],
      hdr_yb_g1[4:0], hdr_in_idx_wide, hdr_look_idx_wide, hdr_look_ty0[1], hdr_wr_layer_q};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
