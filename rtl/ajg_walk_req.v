// Run arbiter, burst splitter and request register of the walker
module ajg_walk_req (
    clk,
    rst_n,
    cfg_layout,
    cfg_transposed,
    cfg_shift_en,
    mon_abort,
    mon_abort_band,
    walk_run_en,
    walk_band_q,
    walk_group_q,
    walk_band_load,
    walk_base_comp,
    walk_ovl_comp,
    walk_comp_any,
    walk_luma_bpp_f1,
    walk_chroma_bpp_f1,
    walk_ovl_bpp_log2,
    walk_ovl_tiled,
    walk_luma_high,
    walk_chroma_high,
    walk_ovl_high,
    walk_luma_valid,
    walk_luma_ready,
    walk_luma_offset,
    walk_luma_beats_m1,
    walk_luma_x,
    walk_luma_y,
    walk_luma_last,
    walk_chroma_valid,
    walk_chroma_ready,
    walk_chroma_offset,
    walk_chroma_beats_m1,
    walk_chroma_x,
    walk_chroma_y,
    walk_chroma_last,
    walk_ovl_valid,
    walk_ovl_ready,
    walk_ovl_offset,
    walk_ovl_beats_m1,
    walk_ovl_x,
    walk_ovl_y,
    walk_ovl_last,
    walk_hdr_req_valid,
    walk_hdr_req_addr,
    walk_hdr_req_len,
    walk_hdr_req_x,
    walk_hdr_req_y,
    walk_hdr_req_group,
    walk_hdr_req_band,
    walk_hdr_req_layer,
    walk_adv,
    walk_look_en,
    walk_look_parity,
    walk_look_layer,
    walk_look_x,
    walk_look_y,
    walk_look_code,
    walk_hdr_busy,
    walk_band_done,
    walk_held,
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
    walk_req_code
);

  /* verilator lint_off UNUSEDPARAM */
  // Shared constants, most of them unused here
  `include "ajg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam OFFSET_W = 32;
  localparam BASE_LOW_W = OFFSET_W - 1;
  localparam BASE_HIGH_W = AJG_ADDR_W - BASE_LOW_W;
  localparam PLANE_LUMA = 1'b0;
  localparam PLANE_CHROMA = 1'b1;
  localparam PAGE_ROOM_W = 7;  // beats to the next 4 KB boundary, minus one

  input clk;
  input rst_n;
  input cfg_layout;
  input cfg_transposed;
  input cfg_shift_en;
  input mon_abort;
  input [AJG_BAND_W-1:0] mon_abort_band;
  input walk_run_en;
  input [AJG_BAND_W-1:0] walk_band_q;
  input [AJG_GROUP_W-1:0] walk_group_q;
  input walk_band_load;
  input walk_base_comp;
  input walk_ovl_comp;
  input walk_comp_any;
  input [1:0] walk_luma_bpp_f1;
  input [1:0] walk_chroma_bpp_f1;
  input [1:0] walk_ovl_bpp_log2;
  input walk_ovl_tiled;
  input [BASE_HIGH_W-1:0] walk_luma_high;  // plane starts above bit 30
  input [BASE_HIGH_W-1:0] walk_chroma_high;
  input [BASE_HIGH_W-1:0] walk_ovl_high;
  input walk_luma_valid;
  output walk_luma_ready;
  input [OFFSET_W-1:0] walk_luma_offset;
  input [AJG_COORD_W-1:0] walk_luma_beats_m1;
  input [AJG_COORD_W-1:0] walk_luma_x;
  input [AJG_COORD_W-1:0] walk_luma_y;
  input walk_luma_last;
  input walk_chroma_valid;
  output walk_chroma_ready;
  input [OFFSET_W-1:0] walk_chroma_offset;
  input [AJG_COORD_W-1:0] walk_chroma_beats_m1;
  input [AJG_COORD_W-1:0] walk_chroma_x;
  input [AJG_COORD_W-1:0] walk_chroma_y;
  input walk_chroma_last;
  input walk_ovl_valid;
  output walk_ovl_ready;
  input [OFFSET_W-1:0] walk_ovl_offset;
  input [AJG_COORD_W-1:0] walk_ovl_beats_m1;
  input [AJG_COORD_W-1:0] walk_ovl_x;
  input [AJG_COORD_W-1:0] walk_ovl_y;
  input walk_ovl_last;
  input walk_hdr_req_valid;
  input [AJG_ADDR_W-1:0] walk_hdr_req_addr;
  input [AJG_LEN_W-1:0] walk_hdr_req_len;
  input [AJG_COORD_W-1:0] walk_hdr_req_x;
  input [AJG_COORD_W-1:0] walk_hdr_req_y;
  input [AJG_GROUP_W-1:0] walk_hdr_req_group;
  input [AJG_BAND_W-1:0] walk_hdr_req_band;
  input walk_hdr_req_layer;
  output walk_adv;
  output walk_look_en;
  output walk_look_parity;
  output walk_look_layer;
  output [AJG_COORD_W-1:0] walk_look_x;
  output [AJG_COORD_W-1:0] walk_look_y;
  input [AJG_CODE_W-1:0] walk_look_code;
  output [1:0] walk_hdr_busy;  // pieces of this parity still to look up
  output walk_band_done;
  output walk_held;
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

  // RUN ARBITER
  // Runs alternate between the planes while both have some left, and between
  // the layers in the same way. The band's last run is the one taken when no
  // other iterator has any left.
  reg  walk_turn_q;  // plane whose run goes first when both are waiting
  reg  walk_layer_turn_q;  // the same between the layers
  reg  walk_sp_valid_q;
  reg  walk_out_valid_q;
  wire walk_sp_final;

  reg  walk_c1_valid_q;
  wire walk_out_kill;

  // Header reads go ahead of the payload into the request register, and the
  // payload stages wait for them. A request withdrawn by a failure leaves
  // the register free a cycle later, which keeps the band compare off the
  // advance.
  reg  walk_out_stop_q;
  assign walk_adv = !walk_out_valid_q || walk_out_stop_q || axr_req_ready;
  wire walk_pipe_adv = walk_adv && !walk_hdr_req_valid;
  wire walk_run_take = walk_run_en && walk_pipe_adv && (!walk_sp_valid_q || walk_sp_final);
  wire walk_pick_chroma = walk_chroma_valid && (!walk_luma_valid || walk_turn_q == PLANE_CHROMA);
  wire walk_base_valid = walk_luma_valid || walk_chroma_valid;
  wire walk_pick_ovl = walk_ovl_valid &&
      (!walk_base_valid || walk_layer_turn_q == AJG_LAYER_OVERLAY);
  wire walk_run_valid = walk_base_valid || walk_ovl_valid;
  wire walk_run_fire = walk_run_take && walk_run_valid;
  wire walk_base_last = walk_pick_chroma ? walk_chroma_last && !walk_luma_valid :
      walk_luma_last && !walk_chroma_valid;
  wire walk_run_last = walk_pick_ovl ? walk_ovl_last && !walk_base_valid :
      walk_base_last && !walk_ovl_valid;
  wire [OFFSET_W-1:0] walk_base_offset = walk_pick_chroma ? walk_chroma_offset : walk_luma_offset;
  wire [AJG_COORD_W-1:0] walk_base_beats_m1 = walk_pick_chroma ? walk_chroma_beats_m1 :
      walk_luma_beats_m1;
  wire [AJG_COORD_W-1:0] walk_base_x = walk_pick_chroma ? walk_chroma_x : walk_luma_x;
  wire [AJG_COORD_W-1:0] walk_base_y = walk_pick_chroma ? walk_chroma_y : walk_luma_y;
  wire [OFFSET_W-1:0] walk_run_offset = walk_pick_ovl ? walk_ovl_offset : walk_base_offset;
  wire [AJG_COORD_W-1:0] walk_run_beats_m1 = walk_pick_ovl ? walk_ovl_beats_m1 : walk_base_beats_m1;
  wire [AJG_COORD_W-1:0] walk_run_x = walk_pick_ovl ? walk_ovl_x : walk_base_x;
  wire [AJG_COORD_W-1:0] walk_run_y = walk_pick_ovl ? walk_ovl_y : walk_base_y;

  assign walk_luma_ready   = walk_run_take && !walk_pick_ovl && !walk_pick_chroma;
  assign walk_chroma_ready = walk_run_take && !walk_pick_ovl && walk_pick_chroma;
  assign walk_ovl_ready    = walk_run_take && walk_pick_ovl;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) walk_turn_q <= PLANE_LUMA;
    else if (walk_band_load) walk_turn_q <= PLANE_LUMA;
    else if (walk_run_fire && !walk_pick_ovl) walk_turn_q <= !walk_pick_chroma;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) walk_layer_turn_q <= AJG_LAYER_BASE;
    else if (walk_band_load) walk_layer_turn_q <= AJG_LAYER_BASE;
    else if (walk_run_fire) walk_layer_turn_q <= walk_pick_ovl ? AJG_LAYER_BASE : AJG_LAYER_OVERLAY;
  end
  assign walk_band_done = walk_run_fire && walk_run_last;
  assign walk_held = walk_sp_valid_q || walk_c1_valid_q || walk_out_valid_q;

  // BURST SPLITTER
  reg [OFFSET_W-1:0] walk_sp_off_q;
  reg [AJG_COORD_W-1:0] walk_sp_left_q;  // beats of the run still to issue, minus one
  reg [AJG_COORD_W-1:0] walk_sp_x_q;
  reg [AJG_COORD_W-1:0] walk_sp_y_q;
  reg [AJG_GROUP_W-1:0] walk_sp_group_q;
  reg [AJG_BAND_W-1:0] walk_sp_band_q;
  reg walk_sp_plane_q;
  reg walk_sp_layer_q;
  reg walk_sp_whole_q;
  reg walk_sp_run_last_q;
  reg walk_sp_comp_q;  // blocks of a TILE32C layer
  wire walk_sp_kill = mon_abort && walk_sp_band_q >= mon_abort_band;

  // A TILE32C run is widened to whole blocks: it starts at the first block's
  // slot and covers one block or two, each then read on its own.
  wire walk_run_comp = walk_pick_ovl ? walk_ovl_comp : walk_base_comp;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [4:0] walk_run_block_end = {2'b00, walk_run_offset[7:5]} + {1'b0, walk_run_beats_m1[3:0]};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [OFFSET_W-1:0] walk_run_block_offset = {walk_run_offset[OFFSET_W-1:8], 8'h00};
  wire [AJG_COORD_W-1:0] walk_run_block_beats_m1 = walk_run_block_end[4:3] != 2'b00 ? 13'd15 :
      13'd7;
  wire [AJG_COORD_W-1:0] walk_run_block_x = {walk_run_x[AJG_COORD_W-1:4], 4'h0};

  // Pieces end on 256-byte boundaries, so a piece never crosses 4 KB. A
  // transposed LINEAR run of the overlay, or of a base layer with SHIFT_EN,
  // holds at most 3 beats and is cut only at 4 KB, because a row moved off
  // the 64-byte grid would often take two reads. The choice is registered
  // with the run to keep the layer select off the run take path.
  wire walk_run_whole = cfg_transposed && (walk_pick_ovl ? walk_ovl_tiled == AJG_LAYOUT_LINEAR :
      cfg_shift_en && cfg_layout == AJG_LAYOUT_LINEAR);
  wire walk_sp_whole = walk_sp_whole_q;
  wire walk_sp_tiled = walk_sp_layer_q == AJG_LAYER_OVERLAY ? walk_ovl_tiled : cfg_layout;
  wire [PAGE_ROOM_W-1:0] walk_sp_room_m1 = walk_sp_whole ? ~walk_sp_off_q[11:5] :
      {{(PAGE_ROOM_W - 3) {1'b0}}, ~walk_sp_off_q[7:5]};
  assign walk_sp_final = walk_sp_left_q <= {{(AJG_COORD_W - PAGE_ROOM_W) {1'b0}}, walk_sp_room_m1};
  wire [AJG_LEN_W-1:0] walk_sp_len = walk_sp_final ? walk_sp_left_q[2:0] : walk_sp_room_m1[2:0];
  wire [3:0] walk_sp_room = {1'b0, walk_sp_room_m1[2:0]} + 4'd1;
  wire [1:0] walk_sp_bpp_log2 = walk_sp_layer_q == AJG_LAYER_OVERLAY ? walk_ovl_bpp_log2 :
      walk_sp_plane_q ? walk_chroma_bpp_f1 : walk_luma_bpp_f1;
  wire [2:0] walk_sp_x_shift = walk_sp_tiled == AJG_LAYOUT_TILE32 ?
      3'd3 - {1'b0, walk_sp_bpp_log2} : 3'd5 - {1'b0, walk_sp_bpp_log2};
  wire [AJG_COORD_W-1:0] walk_sp_x_step = {{(AJG_COORD_W - 4) {1'b0}}, walk_sp_room} <<
      walk_sp_x_shift;
  wire [OFFSET_W-9:0] walk_sp_block_next = walk_sp_off_q[OFFSET_W-1:8] + 1'b1;
  wire [OFFSET_W-13:0] walk_sp_page_next = walk_sp_off_q[OFFSET_W-1:12] + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_sp_valid_q    <= 1'b0;
      walk_sp_off_q      <= {OFFSET_W{1'b0}};
      walk_sp_left_q     <= {AJG_COORD_W{1'b0}};
      walk_sp_x_q        <= {AJG_COORD_W{1'b0}};
      walk_sp_y_q        <= {AJG_COORD_W{1'b0}};
      walk_sp_group_q    <= {AJG_GROUP_W{1'b0}};
      walk_sp_band_q     <= {AJG_BAND_W{1'b0}};
      walk_sp_plane_q    <= PLANE_LUMA;
      walk_sp_layer_q    <= AJG_LAYER_BASE;
      walk_sp_whole_q    <= 1'b0;
      walk_sp_run_last_q <= 1'b0;
      walk_sp_comp_q     <= 1'b0;
    end else if (walk_sp_kill) begin
      walk_sp_valid_q <= 1'b0;
    end else if (walk_pipe_adv) begin
      if (!walk_sp_valid_q || walk_sp_final) begin
        walk_sp_valid_q    <= walk_run_fire;
        walk_sp_off_q      <= walk_run_comp ? walk_run_block_offset : walk_run_offset;
        walk_sp_left_q     <= walk_run_comp ? walk_run_block_beats_m1 : walk_run_beats_m1;
        walk_sp_x_q        <= walk_run_comp ? walk_run_block_x : walk_run_x;
        walk_sp_comp_q     <= walk_run_comp;
        walk_sp_y_q        <= walk_run_y;
        walk_sp_group_q    <= walk_group_q;
        walk_sp_band_q     <= walk_band_q;
        walk_sp_plane_q    <= !walk_pick_ovl && walk_pick_chroma;
        walk_sp_layer_q    <= walk_pick_ovl ? AJG_LAYER_OVERLAY : AJG_LAYER_BASE;
        walk_sp_whole_q    <= walk_run_whole;
        walk_sp_run_last_q <= walk_run_last;
      end else begin
        walk_sp_off_q <= walk_sp_whole ? {walk_sp_page_next, 12'h000} : {walk_sp_block_next, 8'h00};
        walk_sp_left_q <= walk_sp_left_q - {{(AJG_COORD_W - 4) {1'b0}}, walk_sp_room};
        walk_sp_x_q <= walk_sp_x_q + walk_sp_x_step;
      end
    end
  end

  // LOOKUP STAGE
  // With a compressed layer every piece passes one more stage, in which the
  // header RAM is read for a block. The request register then takes the
  // block's code and sets the burst length from it.
  reg [AJG_ADDR_W-1:0] walk_c1_addr_q;
  reg [AJG_LEN_W-1:0] walk_c1_len_q;
  reg [AJG_COORD_W-1:0] walk_c1_x_q;
  reg [AJG_COORD_W-1:0] walk_c1_y_q;
  reg [AJG_GROUP_W-1:0] walk_c1_group_q;
  reg [AJG_BAND_W-1:0] walk_c1_band_q;
  reg walk_c1_plane_q;
  reg walk_c1_layer_q;
  reg walk_c1_last_q;
  reg walk_c1_comp_q;
  wire walk_c1_kill = mon_abort && walk_c1_band_q >= mon_abort_band;
  assign walk_look_en = walk_comp_any && walk_pipe_adv && walk_sp_valid_q && walk_sp_comp_q;

  // Offsets carry the plane start's bits 30:0 and their carry, so only the top bits add here.
  wire [BASE_HIGH_W-1:0] walk_plane_high = walk_sp_layer_q == AJG_LAYER_OVERLAY ?
      walk_ovl_high : walk_sp_plane_q ? walk_chroma_high : walk_luma_high;
  wire [BASE_HIGH_W-1:0] walk_out_addr_high = walk_plane_high +
      {{(BASE_HIGH_W - 1) {1'b0}}, walk_sp_off_q[OFFSET_W-1]};
  wire [AJG_ADDR_W-1:0] walk_sp_addr = {walk_out_addr_high, walk_sp_off_q[BASE_LOW_W-1:0]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_c1_valid_q <= 1'b0;
      walk_c1_addr_q  <= {AJG_ADDR_W{1'b0}};
      walk_c1_len_q   <= {AJG_LEN_W{1'b0}};
      walk_c1_x_q     <= {AJG_COORD_W{1'b0}};
      walk_c1_y_q     <= {AJG_COORD_W{1'b0}};
      walk_c1_group_q <= {AJG_GROUP_W{1'b0}};
      walk_c1_band_q  <= {AJG_BAND_W{1'b0}};
      walk_c1_plane_q <= PLANE_LUMA;
      walk_c1_layer_q <= AJG_LAYER_BASE;
      walk_c1_last_q  <= 1'b0;
      walk_c1_comp_q  <= 1'b0;
    end else if (walk_c1_kill) begin
      walk_c1_valid_q <= 1'b0;
    end else if (walk_pipe_adv) begin
      walk_c1_valid_q <= walk_comp_any && walk_sp_valid_q && !walk_sp_kill;
      walk_c1_addr_q  <= walk_sp_addr;
      walk_c1_len_q   <= walk_sp_len;
      walk_c1_x_q     <= walk_sp_x_q;
      walk_c1_y_q     <= walk_sp_y_q;
      walk_c1_group_q <= walk_sp_group_q;
      walk_c1_band_q  <= walk_sp_band_q;
      walk_c1_plane_q <= walk_sp_plane_q;
      walk_c1_layer_q <= walk_sp_layer_q;
      walk_c1_last_q  <= walk_sp_final && walk_sp_run_last_q;
      walk_c1_comp_q  <= walk_sp_comp_q;
    end
  end

  // REQUEST REGISTER
  reg walk_out_valid_next;
  reg [AJG_ADDR_W-1:0] walk_out_addr_next;
  reg [AJG_LEN_W-1:0] walk_out_len_next;
  reg [AJG_COORD_W-1:0] walk_out_x_next;
  reg [AJG_COORD_W-1:0] walk_out_y_next;
  reg [AJG_GROUP_W-1:0] walk_out_group_next;
  reg [AJG_BAND_W-1:0] walk_out_band_next;
  reg walk_out_plane_next;
  reg walk_out_layer_next;
  reg walk_out_last_next;
  reg walk_out_hdr_next;
  reg walk_out_comp_next;
  reg [AJG_CODE_W-1:0] walk_out_code_next;

  reg [AJG_ADDR_W-1:0] walk_out_addr_q;
  reg [AJG_LEN_W-1:0] walk_out_len_q;
  reg [AJG_COORD_W-1:0] walk_out_x_q;
  reg [AJG_COORD_W-1:0] walk_out_y_q;
  reg [AJG_GROUP_W-1:0] walk_out_group_q;
  reg [AJG_BAND_W-1:0] walk_out_band_q;
  reg walk_out_plane_q;
  reg walk_out_layer_q;
  reg walk_out_last_q;
  reg walk_out_hdr_q;
  reg walk_out_comp_q;
  reg [AJG_CODE_W-1:0] walk_out_code_q;

  assign walk_out_kill = mon_abort && walk_out_band_q >= mon_abort_band;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) walk_out_stop_q <= 1'b0;
    else walk_out_stop_q <= walk_out_valid_q && walk_out_kill && !walk_adv;
  end

  // Codes 0 to 6 read code + 1 beats, and raw and reserved blocks 8 beats.
  wire [AJG_LEN_W-1:0] walk_look_len = walk_look_code[3] ? 3'd7 : walk_look_code[2:0];

  always @(*) begin
    if (walk_hdr_req_valid) begin
      walk_out_valid_next = 1'b1;
      walk_out_addr_next  = walk_hdr_req_addr;
      walk_out_len_next   = walk_hdr_req_len;
      walk_out_x_next     = walk_hdr_req_x;
      walk_out_y_next     = walk_hdr_req_y;
      walk_out_group_next = walk_hdr_req_group;
      walk_out_band_next  = walk_hdr_req_band;
      walk_out_plane_next = PLANE_LUMA;
      walk_out_layer_next = walk_hdr_req_layer;
      walk_out_last_next  = 1'b0;
      walk_out_hdr_next   = 1'b1;
      walk_out_comp_next  = 1'b0;
      walk_out_code_next  = AJG_CODE_RAW;
    end else if (walk_comp_any) begin
      walk_out_valid_next = walk_c1_valid_q && !walk_c1_kill;
      walk_out_addr_next  = walk_c1_addr_q;
      walk_out_len_next   = walk_c1_comp_q ? walk_look_len : walk_c1_len_q;
      walk_out_x_next     = walk_c1_x_q;
      walk_out_y_next     = walk_c1_y_q;
      walk_out_group_next = walk_c1_group_q;
      walk_out_band_next  = walk_c1_band_q;
      walk_out_plane_next = walk_c1_plane_q;
      walk_out_layer_next = walk_c1_layer_q;
      walk_out_last_next  = walk_c1_last_q;
      walk_out_hdr_next   = 1'b0;
      walk_out_comp_next  = walk_c1_comp_q;
      walk_out_code_next  = walk_c1_comp_q ? walk_look_code : AJG_CODE_RAW;
    end else begin
      walk_out_valid_next = walk_sp_valid_q && !walk_sp_kill;
      walk_out_addr_next  = walk_sp_addr;
      walk_out_len_next   = walk_sp_len;
      walk_out_x_next     = walk_sp_x_q;
      walk_out_y_next     = walk_sp_y_q;
      walk_out_group_next = walk_sp_group_q;
      walk_out_band_next  = walk_sp_band_q;
      walk_out_plane_next = walk_sp_plane_q;
      walk_out_layer_next = walk_sp_layer_q;
      walk_out_last_next  = walk_sp_final && walk_sp_run_last_q;
      walk_out_hdr_next   = 1'b0;
      walk_out_comp_next  = 1'b0;
      walk_out_code_next  = AJG_CODE_RAW;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_out_valid_q <= 1'b0;
      walk_out_addr_q  <= {AJG_ADDR_W{1'b0}};
      walk_out_len_q   <= {AJG_LEN_W{1'b0}};
      walk_out_x_q     <= {AJG_COORD_W{1'b0}};
      walk_out_y_q     <= {AJG_COORD_W{1'b0}};
      walk_out_group_q <= {AJG_GROUP_W{1'b0}};
      walk_out_band_q  <= {AJG_BAND_W{1'b0}};
      walk_out_plane_q <= PLANE_LUMA;
      walk_out_layer_q <= AJG_LAYER_BASE;
      walk_out_last_q  <= 1'b0;
      walk_out_hdr_q   <= 1'b0;
      walk_out_comp_q  <= 1'b0;
      walk_out_code_q  <= AJG_CODE_RAW;
    end else if (walk_adv) begin
      walk_out_valid_q <= walk_out_valid_next;
      walk_out_addr_q  <= walk_out_addr_next;
      walk_out_len_q   <= walk_out_len_next;
      walk_out_x_q     <= walk_out_x_next;
      walk_out_y_q     <= walk_out_y_next;
      walk_out_group_q <= walk_out_group_next;
      walk_out_band_q  <= walk_out_band_next;
      walk_out_plane_q <= walk_out_plane_next;
      walk_out_layer_q <= walk_out_layer_next;
      walk_out_last_q  <= walk_out_last_next;
      walk_out_hdr_q   <= walk_out_hdr_next;
      walk_out_comp_q  <= walk_out_comp_next;
      walk_out_code_q  <= walk_out_code_next;
    end
  end

  // A parity's records are rewritten only once no piece of that parity is
  // still to read them.
  assign walk_hdr_busy[0] = (walk_sp_valid_q && walk_sp_comp_q && !walk_sp_band_q[0]) ||
      (walk_c1_valid_q && walk_c1_comp_q && !walk_c1_band_q[0]);
  assign walk_hdr_busy[1] = (walk_sp_valid_q && walk_sp_comp_q && walk_sp_band_q[0]) ||
      (walk_c1_valid_q && walk_c1_comp_q && walk_c1_band_q[0]);

  // OUTPUTS
  // A held request of a failed band is withdrawn in the cycle mon_abort
  // rises, because axr must not take a read for a band that has failed.
  assign walk_req_valid = walk_out_valid_q && !walk_out_kill;
  assign walk_req_addr = walk_out_addr_q;
  assign walk_req_len = walk_out_len_q;
  assign walk_req_bank = walk_out_band_q[0];
  assign walk_req_plane = walk_out_plane_q;
  assign walk_req_x = walk_out_x_q;
  assign walk_req_y = walk_out_y_q;
  assign walk_req_group = walk_out_group_q;
  assign walk_req_band = walk_out_band_q;
  assign walk_req_last = walk_out_last_q;
  assign walk_req_layer = walk_out_layer_q;
  assign walk_req_hdr = walk_out_hdr_q;
  assign walk_req_comp = walk_out_comp_q;
  assign walk_req_code = walk_out_code_q;
  assign walk_look_parity = walk_sp_band_q[0];
  assign walk_look_layer = walk_sp_layer_q;
  assign walk_look_x = walk_sp_x_q;
  assign walk_look_y = walk_sp_y_q;

endmodule
