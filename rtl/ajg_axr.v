// AXI4 read master with 64 tags over 8 IDs
module ajg_axr (
    clk,
    rst_n,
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
    walk_req_layer,
    walk_req_hdr,
    walk_req_comp,
    walk_req_code,
    tgen_frame_start,
    mon_qos,
    axi_arvalid,
    axi_arready,
    axi_araddr,
    axi_arid,
    axi_arlen,
    axi_arsize,
    axi_arburst,
    axi_arlock,
    axi_arcache,
    axi_arprot,
    axi_arqos,
    axi_rvalid,
    axi_rready,
    axi_rid,
    axi_rdata,
    axi_rresp,
    axi_rlast,
    axr_beat_valid,
    dec_beat_ready,
    axr_beat_data,
    axr_beat_resp,
    axr_beat_index,
    axr_beat_bank,
    axr_beat_plane,
    axr_beat_x,
    axr_beat_y,
    axr_beat_group,
    axr_beat_layer,
    axr_beat_id,
    axr_beat_comp,
    axr_beat_code,
    axr_beat_band,
    axr_beat_addr,
    axr_beat_old,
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
    axr_err_valid,
    axr_err_addr,
    axr_err_resp,
    axr_err_band,
    axr_err_old,
    axr_err_layer,
    axr_err_hdr,
    axr_idle
);

  // Shared constants, most of which this unit does not use.
  /* verilator lint_off UNUSEDPARAM */
  `include "ajg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input clk;
  input rst_n;
  input walk_req_valid;
  output axr_req_ready;
  input [AJG_ADDR_W-1:0] walk_req_addr;
  input [AJG_LEN_W-1:0] walk_req_len;
  input walk_req_bank;
  input walk_req_plane;
  input [AJG_COORD_W-1:0] walk_req_x;
  input [AJG_COORD_W-1:0] walk_req_y;
  input [AJG_GROUP_W-1:0] walk_req_group;
  input [AJG_BAND_W-1:0] walk_req_band;
  input walk_req_layer;
  input walk_req_hdr;
  input walk_req_comp;
  input [AJG_CODE_W-1:0] walk_req_code;
  input tgen_frame_start;
  input [AJG_QOS_W-1:0] mon_qos;
  output axi_arvalid;
  input axi_arready;
  output [39:0] axi_araddr;
  output [2:0] axi_arid;
  output [7:0] axi_arlen;
  output [2:0] axi_arsize;
  output [1:0] axi_arburst;
  output axi_arlock;
  output [3:0] axi_arcache;
  output [2:0] axi_arprot;
  output [3:0] axi_arqos;
  input axi_rvalid;
  output axi_rready;
  input [2:0] axi_rid;
  input [255:0] axi_rdata;
  input [1:0] axi_rresp;
  input axi_rlast;
  output axr_beat_valid;
  input dec_beat_ready;
  output [AJG_BEAT_W-1:0] axr_beat_data;
  output [1:0] axr_beat_resp;
  output [AJG_LEN_W-1:0] axr_beat_index;
  output axr_beat_bank;
  output axr_beat_plane;
  output [AJG_COORD_W-1:0] axr_beat_x;
  output [AJG_COORD_W-1:0] axr_beat_y;
  output [AJG_GROUP_W-1:0] axr_beat_group;
  output axr_beat_layer;
  output [AJG_AXI_ID_W-1:0] axr_beat_id;
  output axr_beat_comp;
  output [AJG_CODE_W-1:0] axr_beat_code;
  output [AJG_BAND_W-1:0] axr_beat_band;
  output [AJG_ADDR_W-1:0] axr_beat_addr;
  output axr_beat_old;
  output axr_hdr_valid;
  output [AJG_BEAT_W-1:0] axr_hdr_data;
  output [1:0] axr_hdr_resp;
  output [AJG_LEN_W-1:0] axr_hdr_index;
  output [AJG_COORD_W-1:0] axr_hdr_x;
  output [AJG_COORD_W-1:0] axr_hdr_y;
  output [AJG_GROUP_W-1:0] axr_hdr_group;
  output [AJG_BAND_W-1:0] axr_hdr_band;
  output axr_hdr_layer;
  output axr_hdr_old;
  output axr_err_valid;
  output [AJG_ADDR_W-1:0] axr_err_addr;
  output [1:0] axr_err_resp;
  output [AJG_BAND_W-1:0] axr_err_band;
  output axr_err_old;
  output axr_err_layer;
  output axr_err_hdr;
  output axr_idle;

  // TAGS
  localparam AXR_IDS = 1 << AJG_AXI_ID_W;
  localparam AXR_SLOT_W = AJG_TAG_W - AJG_AXI_ID_W;
  localparam AXR_TAGS = 1 << AJG_TAG_W;
  localparam AXR_CNT_W = AXR_SLOT_W + 1;  // 0 to 8 slots in use
  localparam [AXR_CNT_W-1:0] AXR_CNT_FULL = 1 << AXR_SLOT_W;
  localparam AXR_PAIRS = AXR_IDS * (AXR_IDS - 1) / 2;

  // DESCRIPTOR FIELDS
  localparam AXR_POS_W = 3 + 2 * AJG_COORD_W + AJG_GROUP_W;  // layer, bank, plane, x, y, group
  localparam AXR_KIND_W = 2 + AJG_CODE_W;  // header, compressed, code
  localparam AXR_DESC_W = AXR_KIND_W + AJG_LEN_W + AXR_POS_W;
  localparam AXR_INFO_W = AJG_ADDR_W + AJG_BAND_W;  // burst address and band
  localparam AXR_POS_GROUP_LSB = 0;
  localparam AXR_POS_Y_LSB = AXR_POS_GROUP_LSB + AJG_GROUP_W;
  localparam AXR_POS_X_LSB = AXR_POS_Y_LSB + AJG_COORD_W;
  localparam AXR_POS_PLANE_BIT = AXR_POS_X_LSB + AJG_COORD_W;
  localparam AXR_POS_BANK_BIT = AXR_POS_PLANE_BIT + 1;
  localparam AXR_POS_LAYER_BIT = AXR_POS_BANK_BIT + 1;
  localparam AXR_DESC_LEN_LSB = AXR_POS_W;
  localparam AXR_DESC_CODE_LSB = AXR_DESC_LEN_LSB + AJG_LEN_W;
  localparam AXR_DESC_COMP_BIT = AXR_DESC_CODE_LSB + AJG_CODE_W;
  localparam AXR_DESC_HDR_BIT = AXR_DESC_COMP_BIT + 1;

  // AR QUEUE
  localparam AXR_AR_DEPTH = 4;
  localparam AXR_AR_PTR_W = 2;
  localparam AXR_AR_CNT_W = 3;
  localparam [AXR_AR_CNT_W-1:0] AXR_AR_CAP = AXR_AR_DEPTH + 1;  // queue and AR register
  localparam AXR_AR_ENTRY_W = AJG_AXI_ID_W + AJG_ADDR_W + AJG_LEN_W;

  // BEAT QUEUE
  localparam AXR_OUT_PTR_W = 3;
  localparam AXR_OUT_CNT_W = AXR_OUT_PTR_W + 1;
  localparam [AXR_OUT_CNT_W-1:0] AXR_OUT_DEPTH = 1 << AXR_OUT_PTR_W;
  localparam AXR_OUT_ROUTE_W = 1 + AJG_ADDR_W + AJG_BAND_W + AJG_CODE_W + 1 + AJG_AXI_ID_W;
  localparam AXR_OUT_ENTRY_W = AXR_OUT_ROUTE_W + AXR_POS_W + AJG_LEN_W + 2 + AJG_BEAT_W;
  localparam AXR_OUT_POS_LSB = AJG_LEN_W + 2 + AJG_BEAT_W;
  localparam AXR_OUT_ROUTE_LSB = AXR_OUT_POS_LSB + AXR_POS_W;

  integer i;
  genvar gi;
  genvar gj;

  // REQUEST SIDE
  wire axr_req_fire;
  wire [AXR_IDS-1:0] axr_free;
  wire [AXR_IDS*AXR_IDS-1:0] axr_beats;  // row i, bit j: ID i may be taken over ID j
  wire [AXR_IDS-1:0] axr_pick;
  reg [AJG_AXI_ID_W-1:0] axr_pick_id;
  reg [AXR_PAIRS-1:0] axr_older_q;  // pair (i, j), i < j: ID i last issued before ID j
  wire [AXR_PAIRS-1:0] axr_older_d;
  wire [AXR_IDS*AXR_CNT_W-1:0] axr_count;
  wire [AXR_IDS*AXR_SLOT_W-1:0] axr_tail;
  wire [AXR_IDS*AXR_SLOT_W-1:0] axr_head;
  wire [AXR_IDS*AJG_LEN_W-1:0] axr_index;

  reg axr_acc_valid_s1;
  reg [AJG_TAG_W-1:0] axr_acc_tag_s1;
  reg [AJG_ADDR_W-1:0] axr_acc_addr_s1;
  reg [AXR_DESC_W-1:0] axr_acc_desc_s1;
  reg [AJG_BAND_W-1:0] axr_acc_band_s1;

  reg [AXR_DESC_W-1:0] axr_desc_mem[0:AXR_TAGS-1];
  reg [AXR_INFO_W-1:0] axr_info_mem[0:AXR_TAGS-1];

  // OLD READS
  reg [AXR_TAGS-1:0] axr_old_q;  // read taken up to the last frame start
  reg [AXR_TAGS-1:0] axr_old_d;
  reg [1:0] axr_mark_q;  // frame start, delayed to line up with stage 1

  // AR PATH
  reg [AXR_AR_ENTRY_W-1:0] axr_ar_mem[0:AXR_AR_DEPTH-1];
  reg [AXR_AR_PTR_W-1:0] axr_ar_wr_ptr_q;
  reg [AXR_AR_PTR_W-1:0] axr_ar_rd_ptr_q;
  reg [AXR_AR_CNT_W-1:0] axr_ar_count_q;
  reg [AXR_AR_CNT_W-1:0] axr_ar_pending_q;  // accepted and not yet through AR
  reg [AXR_AR_CNT_W-1:0] axr_ar_pending_d;
  reg axr_ar_room_q;
  wire axr_ar_load;
  wire axr_ar_fire;
  wire [AXR_AR_ENTRY_W-1:0] axr_ar_head;
  reg axr_arvalid_q;
  reg [AJG_AXI_ID_W-1:0] axr_arid_q;
  reg [AJG_ADDR_W-1:0] axr_araddr_q;
  reg [AJG_LEN_W-1:0] axr_arlen_q;
  reg [AJG_QOS_W-1:0] axr_arqos_q;

  // R PATH
  wire axr_r_fire;
  reg axr_rready_q;
  reg [AXR_OUT_CNT_W-1:0] axr_rcredit_q;  // beats from R handshake to beat handshake
  reg [AXR_OUT_CNT_W-1:0] axr_rcredit_d;

  reg axr_valid_s0;
  reg [AJG_AXI_ID_W-1:0] axr_id_s0;
  reg [AJG_BEAT_W-1:0] axr_data_s0;
  reg [1:0] axr_resp_s0;
  reg axr_last_s0;

  reg axr_valid_s1;
  reg [AJG_TAG_W-1:0] axr_tag_s1;
  reg [AJG_LEN_W-1:0] axr_index_s1;
  reg [AJG_BEAT_W-1:0] axr_data_s1;
  reg [1:0] axr_resp_s1;
  reg axr_last_s1;
  wire [AJG_AXI_ID_W-1:0] axr_id_s1;
  wire axr_release_s1;

  reg axr_valid_s2;
  reg axr_err_valid_s2;
  reg axr_old_s2;  // beat of a read taken up to the last frame start
  reg [AJG_AXI_ID_W-1:0] axr_id_s2;
  wire axr_hdr_s2;
  wire axr_queue_s2;
  reg [AXR_DESC_W-1:0] axr_desc_s2;
  reg [AXR_INFO_W-1:0] axr_info_s2;
  reg [AJG_LEN_W-1:0] axr_index_s2;
  reg [AJG_BEAT_W-1:0] axr_data_s2;
  reg [1:0] axr_resp_s2;
  // The bound checker compares RLAST with the stored length.
  /* verilator lint_off UNUSEDSIGNAL */
  reg axr_last_s2;
  wire [AJG_LEN_W-1:0] axr_len_s2;
  /* verilator lint_on UNUSEDSIGNAL */

  reg [AXR_OUT_ENTRY_W-1:0] axr_out_mem[0:AXR_OUT_DEPTH-1];
  reg [AXR_OUT_ENTRY_W-1:0] axr_out_head_q;  // copy of the entry at the read pointer
  reg [AXR_OUT_PTR_W-1:0] axr_out_wr_ptr_q;
  reg [AXR_OUT_PTR_W-1:0] axr_out_rd_ptr_q;
  reg [AXR_OUT_CNT_W-1:0] axr_out_count_q;
  wire axr_out_pop;
  wire [AXR_OUT_ENTRY_W-1:0] axr_out_entry;
  wire [AXR_OUT_PTR_W-1:0] axr_out_rd_next;
  wire [AXR_OUT_ENTRY_W-1:0] axr_out_head;
  wire [AXR_POS_W-1:0] axr_out_pos;
  wire [AXR_OUT_ROUTE_W-1:0] axr_out_route;

  // ID CHOICE
  // An ID wins when every other ID with a free slot was issued to more
  // recently, so the pick is one-hot whenever any slot is free.
  generate
    for (gi = 0; gi < AXR_IDS; gi = gi + 1) begin : g_pick
      assign axr_free[gi] = axr_count[gi*AXR_CNT_W+:AXR_CNT_W] != AXR_CNT_FULL;
      assign axr_pick[gi] = axr_free[gi] & (&axr_beats[gi*AXR_IDS+:AXR_IDS]);
      for (gj = 0; gj < AXR_IDS; gj = gj + 1) begin : g_col
        if (gi == gj) begin : g_self
          assign axr_beats[gi*AXR_IDS+gj] = 1'b1;
        end else if (gi < gj) begin : g_upper
          localparam PAIR = gi * (2 * AXR_IDS - gi - 1) / 2 + gj - gi - 1;
          assign axr_beats[gi*AXR_IDS+gj] = axr_older_q[PAIR] | ~axr_free[gj];
          assign axr_older_d[PAIR] = (axr_req_fire & axr_pick[gi]) ? 1'b0 :
              (axr_req_fire & axr_pick[gj]) ? 1'b1 : axr_older_q[PAIR];
        end else begin : g_lower
          localparam PAIR = gj * (2 * AXR_IDS - gj - 1) / 2 + gi - gj - 1;
          assign axr_beats[gi*AXR_IDS+gj] = ~axr_older_q[PAIR] | ~axr_free[gj];
        end
      end
    end
  endgenerate

  always @(*) begin
    axr_pick_id = {AJG_AXI_ID_W{1'b0}};
    for (i = 0; i < AXR_IDS; i = i + 1) begin
      if (axr_pick[i]) begin
        axr_pick_id = axr_pick_id | i[AJG_AXI_ID_W-1:0];
      end
    end
  end

  // Reset order: ID 0 is the oldest.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axr_older_q <= {AXR_PAIRS{1'b1}};
    end else begin
      axr_older_q <= axr_older_d;
    end
  end

  assign axr_req_ready = (|axr_free) & axr_ar_room_q;
  assign axr_req_fire  = walk_req_valid & axr_req_ready;

  // PER-ID RINGS
  generate
    for (gi = 0; gi < AXR_IDS; gi = gi + 1) begin : g_ring
      localparam [AJG_AXI_ID_W-1:0] ID = gi;
      reg  [ AXR_CNT_W-1:0] axr_count_q;
      reg  [AXR_SLOT_W-1:0] axr_tail_q;
      reg  [AXR_SLOT_W-1:0] axr_head_q;
      reg  [ AJG_LEN_W-1:0] axr_index_q;
      wire                  axr_alloc;
      wire                  axr_retire;
      wire                  axr_beat;

      assign axr_alloc  = axr_req_fire & axr_pick[gi];
      assign axr_retire = axr_release_s1 & (axr_id_s1 == ID);
      assign axr_beat   = axr_valid_s0 & (axr_id_s0 == ID);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          axr_count_q <= {AXR_CNT_W{1'b0}};
          axr_tail_q  <= {AXR_SLOT_W{1'b0}};
          axr_head_q  <= {AXR_SLOT_W{1'b0}};
          axr_index_q <= {AJG_LEN_W{1'b0}};
        end else begin
          if (axr_alloc & ~axr_retire) begin
            axr_count_q <= axr_count_q + 1'b1;
          end else if (axr_retire & ~axr_alloc) begin
            axr_count_q <= axr_count_q - 1'b1;
          end

          if (axr_alloc) begin
            axr_tail_q <= axr_tail_q + 1'b1;
          end

          if (axr_beat & axr_last_s0) begin
            axr_head_q  <= axr_head_q + 1'b1;
            axr_index_q <= {AJG_LEN_W{1'b0}};
          end else if (axr_beat) begin
            axr_index_q <= axr_index_q + 1'b1;
          end
        end
      end

      assign axr_count[gi*AXR_CNT_W+:AXR_CNT_W]  = axr_count_q;
      assign axr_tail[gi*AXR_SLOT_W+:AXR_SLOT_W] = axr_tail_q;
      assign axr_head[gi*AXR_SLOT_W+:AXR_SLOT_W] = axr_head_q;
      assign axr_index[gi*AJG_LEN_W+:AJG_LEN_W]  = axr_index_q;
    end
  endgenerate

  // REQUEST STAGE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axr_acc_valid_s1 <= 1'b0;
    end else begin
      axr_acc_valid_s1 <= axr_req_fire;
    end
  end

  always @(posedge clk) begin
    if (axr_req_fire) begin
      axr_acc_tag_s1 <= {axr_pick_id, axr_tail[axr_pick_id*AXR_SLOT_W+:AXR_SLOT_W]};
      axr_acc_addr_s1 <= walk_req_addr;
      axr_acc_desc_s1 <= {
        walk_req_hdr,
        walk_req_comp,
        walk_req_code,
        walk_req_len,
        walk_req_layer,
        walk_req_bank,
        walk_req_plane,
        walk_req_x,
        walk_req_y,
        walk_req_group
      };
      axr_acc_band_s1 <= walk_req_band;
    end
  end

  // TAG STORAGE
  // Two arrays keep each under the 4,096-bit limit for inferred storage. A
  // freed slot is rewritten no earlier than two cycles after its last read in
  // stage 1, because the ring count drops one cycle after that read.
  always @(posedge clk) begin
    if (axr_acc_valid_s1) begin
      axr_desc_mem[axr_acc_tag_s1] <= axr_acc_desc_s1;
      axr_info_mem[axr_acc_tag_s1] <= {axr_acc_addr_s1, axr_acc_band_s1};
    end
  end

  // OLD MARKS
  // A frame start marks every tag and each allocation clears its own tag, so
  // only reads taken up to the frame start stay marked. The mark is applied
  // two cycles late, when beats that reached R in the frame start cycle meet
  // it in stage 1, and a beat that reached R earlier is not old.
  always @(*) begin
    axr_old_d = axr_mark_q[1] ? {AXR_TAGS{1'b1}} : axr_old_q;
    if (axr_acc_valid_s1) begin
      axr_old_d[axr_acc_tag_s1] = 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axr_mark_q <= 2'b00;
      axr_old_q  <= {AXR_TAGS{1'b0}};
    end else begin
      axr_mark_q <= {axr_mark_q[0], tgen_frame_start};
      axr_old_q  <= axr_old_d;
    end
  end

  // AR QUEUE
  assign axr_ar_head = axr_ar_mem[axr_ar_rd_ptr_q];
  assign axr_ar_load = (axr_ar_count_q != {AXR_AR_CNT_W{1'b0}}) & (~axr_arvalid_q | axi_arready);
  assign axr_ar_fire = axr_arvalid_q & axi_arready;

  always @(posedge clk) begin
    if (axr_acc_valid_s1) begin
      axr_ar_mem[axr_ar_wr_ptr_q] <= {
        axr_acc_tag_s1[AJG_TAG_W-1:AXR_SLOT_W],
        axr_acc_addr_s1,
        axr_acc_desc_s1[AXR_DESC_LEN_LSB+:AJG_LEN_W]
      };
    end
  end

  always @(*) begin
    axr_ar_pending_d = axr_ar_pending_q;
    if (axr_req_fire & ~axr_ar_fire) begin
      axr_ar_pending_d = axr_ar_pending_q + 1'b1;
    end else if (axr_ar_fire & ~axr_req_fire) begin
      axr_ar_pending_d = axr_ar_pending_q - 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axr_ar_wr_ptr_q  <= {AXR_AR_PTR_W{1'b0}};
      axr_ar_rd_ptr_q  <= {AXR_AR_PTR_W{1'b0}};
      axr_ar_count_q   <= {AXR_AR_CNT_W{1'b0}};
      axr_ar_pending_q <= {AXR_AR_CNT_W{1'b0}};
      axr_ar_room_q    <= 1'b0;
    end else begin
      if (axr_acc_valid_s1) begin
        axr_ar_wr_ptr_q <= axr_ar_wr_ptr_q + 1'b1;
      end

      if (axr_ar_load) begin
        axr_ar_rd_ptr_q <= axr_ar_rd_ptr_q + 1'b1;
      end

      if (axr_acc_valid_s1 & ~axr_ar_load) begin
        axr_ar_count_q <= axr_ar_count_q + 1'b1;
      end else if (axr_ar_load & ~axr_acc_valid_s1) begin
        axr_ar_count_q <= axr_ar_count_q - 1'b1;
      end

      axr_ar_pending_q <= axr_ar_pending_d;
      axr_ar_room_q    <= axr_ar_pending_d < AXR_AR_CAP;
    end
  end

  // AR REGISTER
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axr_arvalid_q <= 1'b0;
      axr_arid_q    <= {AJG_AXI_ID_W{1'b0}};
      axr_araddr_q  <= {AJG_ADDR_W{1'b0}};
      axr_arlen_q   <= {AJG_LEN_W{1'b0}};
      axr_arqos_q   <= {AJG_QOS_W{1'b0}};
    end else if (~axr_arvalid_q | axi_arready) begin
      axr_arvalid_q <= axr_ar_load;
      if (axr_ar_load) begin
        {axr_arid_q, axr_araddr_q, axr_arlen_q} <= axr_ar_head;
        axr_arqos_q <= mon_qos;
      end
    end
  end

  assign axi_arvalid = axr_arvalid_q;
  assign axi_araddr  = axr_araddr_q;
  assign axi_arid    = axr_arid_q;
  assign axi_arlen   = {{(8 - AJG_LEN_W) {1'b0}}, axr_arlen_q};
  assign axi_arsize  = AJG_ARSIZE_32B;
  assign axi_arburst = AJG_BURST_INCR;
  assign axi_arlock  = 1'b0;
  assign axi_arcache = AJG_ARCACHE;
  assign axi_arprot  = 3'b000;
  assign axi_arqos   = axr_arqos_q;

  // R CREDITS
  // A credit is held for every beat from its R handshake until the decoder
  // takes it, or until it leaves stage 2 for the walker when it is a header
  // beat, and RREADY is registered from the count. The beat queue then never
  // overflows, and RREADY does not depend on dec_beat_ready in the same cycle.
  assign axr_r_fire  = axi_rvalid & axr_rready_q;
  assign axr_out_pop = axr_beat_valid & dec_beat_ready;

  always @(*) begin
    axr_rcredit_d = axr_rcredit_q + {{(AXR_OUT_CNT_W - 1) {1'b0}}, axr_r_fire} -
        {{(AXR_OUT_CNT_W - 1) {1'b0}}, axr_out_pop} - {{(AXR_OUT_CNT_W - 1) {1'b0}}, axr_hdr_s2};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axr_rcredit_q <= {AXR_OUT_CNT_W{1'b0}};
      axr_rready_q  <= 1'b0;
    end else begin
      axr_rcredit_q <= axr_rcredit_d;
      axr_rready_q  <= axr_rcredit_d < AXR_OUT_DEPTH;
    end
  end

  assign axi_rready = axr_rready_q;

  // R INPUT STAGE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axr_valid_s0 <= 1'b0;
    end else begin
      axr_valid_s0 <= axr_r_fire;
    end
  end

  // EXOKAY is folded into OKAY here.
  always @(posedge clk) begin
    if (axr_r_fire) begin
      axr_id_s0   <= axi_rid;
      axr_data_s0 <= axi_rdata;
      axr_resp_s0 <= axi_rresp[1] ? axi_rresp : AJG_RESP_OKAY;
      axr_last_s0 <= axi_rlast;
    end
  end

  // HEAD LOOKUP
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axr_valid_s1 <= 1'b0;
    end else begin
      axr_valid_s1 <= axr_valid_s0;
    end
  end

  always @(posedge clk) begin
    if (axr_valid_s0) begin
      axr_tag_s1   <= {axr_id_s0, axr_head[axr_id_s0*AXR_SLOT_W+:AXR_SLOT_W]};
      axr_index_s1 <= axr_index[axr_id_s0*AJG_LEN_W+:AJG_LEN_W];
      axr_data_s1  <= axr_data_s0;
      axr_resp_s1  <= axr_resp_s0;
      axr_last_s1  <= axr_last_s0;
    end
  end

  assign axr_id_s1      = axr_tag_s1[AJG_TAG_W-1:AXR_SLOT_W];
  assign axr_release_s1 = axr_valid_s1 & axr_last_s1;

  // DESCRIPTOR READ
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axr_valid_s2     <= 1'b0;
      axr_err_valid_s2 <= 1'b0;
      axr_old_s2       <= 1'b0;
    end else begin
      axr_valid_s2     <= axr_valid_s1;
      axr_err_valid_s2 <= axr_valid_s1 & axr_resp_s1[1];
      axr_old_s2       <= axr_valid_s1 & (axr_old_q[axr_tag_s1] | axr_mark_q[1]);
    end
  end

  always @(posedge clk) begin
    if (axr_valid_s1) begin
      axr_id_s2    <= axr_id_s1;
      axr_desc_s2  <= axr_desc_mem[axr_tag_s1];
      axr_info_s2  <= axr_info_mem[axr_tag_s1];
      axr_index_s2 <= axr_index_s1;
      axr_data_s2  <= axr_data_s1;
      axr_resp_s2  <= axr_resp_s1;
      axr_last_s2  <= axr_last_s1;
    end
  end

  assign axr_len_s2 = axr_desc_s2[AXR_DESC_LEN_LSB+:AJG_LEN_W];
  assign axr_hdr_s2 = axr_valid_s2 & axr_desc_s2[AXR_DESC_HDR_BIT];
  assign axr_queue_s2 = axr_valid_s2 & ~axr_desc_s2[AXR_DESC_HDR_BIT];

  assign axr_err_valid = axr_err_valid_s2;
  assign axr_err_addr = axr_info_s2[AXR_INFO_W-1:AJG_BAND_W];
  assign axr_err_resp = axr_resp_s2;
  assign axr_err_band = axr_info_s2[AJG_BAND_W-1:0];
  assign axr_err_old = axr_err_valid_s2 & axr_old_s2;
  assign axr_err_layer = axr_desc_s2[AXR_POS_LAYER_BIT];
  assign axr_err_hdr = axr_err_valid_s2 & axr_desc_s2[AXR_DESC_HDR_BIT];

  // HEADER BEATS
  // Header beats go to the walker from stage 2, which takes every one.
  assign axr_hdr_valid = axr_hdr_s2;
  assign axr_hdr_data = axr_data_s2;
  assign axr_hdr_resp = axr_resp_s2;
  assign axr_hdr_index = axr_index_s2;
  assign axr_hdr_x = axr_desc_s2[AXR_POS_X_LSB+:AJG_COORD_W];
  assign axr_hdr_y = axr_desc_s2[AXR_POS_Y_LSB+:AJG_COORD_W];
  assign axr_hdr_group = axr_desc_s2[AXR_POS_GROUP_LSB+:AJG_GROUP_W];
  assign axr_hdr_band = axr_info_s2[AJG_BAND_W-1:0];
  assign axr_hdr_layer = axr_desc_s2[AXR_POS_LAYER_BIT];
  assign axr_hdr_old = axr_old_s2;

  // BEAT QUEUE
  // The head register is loaded with the entry that the read pointer will
  // select in the next cycle, taking a write to that entry as it happens.
  // The beat fields then leave from flops, and the scatter's first stage
  // does not wait for the read pointer's select.
  assign axr_out_entry = {
    axr_old_s2,
    axr_info_s2,
    axr_desc_s2[AXR_DESC_CODE_LSB+:AJG_CODE_W],
    axr_desc_s2[AXR_DESC_COMP_BIT],
    axr_id_s2,
    axr_desc_s2[AXR_POS_W-1:0],
    axr_index_s2,
    axr_resp_s2,
    axr_data_s2
  };
  assign axr_out_rd_next = axr_out_rd_ptr_q + {{(AXR_OUT_PTR_W - 1) {1'b0}}, axr_out_pop};

  always @(posedge clk) begin
    if (axr_queue_s2) begin
      axr_out_mem[axr_out_wr_ptr_q] <= axr_out_entry;
    end

    if (axr_queue_s2 && (axr_out_wr_ptr_q == axr_out_rd_next)) begin
      axr_out_head_q <= axr_out_entry;
    end else begin
      axr_out_head_q <= axr_out_mem[axr_out_rd_next];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axr_out_wr_ptr_q <= {AXR_OUT_PTR_W{1'b0}};
      axr_out_rd_ptr_q <= {AXR_OUT_PTR_W{1'b0}};
      axr_out_count_q  <= {AXR_OUT_CNT_W{1'b0}};
    end else begin
      if (axr_queue_s2) begin
        axr_out_wr_ptr_q <= axr_out_wr_ptr_q + 1'b1;
      end

      if (axr_out_pop) begin
        axr_out_rd_ptr_q <= axr_out_rd_ptr_q + 1'b1;
      end

      if (axr_queue_s2 & ~axr_out_pop) begin
        axr_out_count_q <= axr_out_count_q + 1'b1;
      end else if (axr_out_pop & ~axr_queue_s2) begin
        axr_out_count_q <= axr_out_count_q - 1'b1;
      end
    end
  end

  assign axr_out_head = axr_out_head_q;
  assign axr_out_pos = axr_out_head[AXR_OUT_POS_LSB+:AXR_POS_W];
  assign axr_out_route = axr_out_head[AXR_OUT_ROUTE_LSB+:AXR_OUT_ROUTE_W];

  assign axr_beat_valid = axr_out_count_q != {AXR_OUT_CNT_W{1'b0}};
  assign axr_beat_data = axr_out_head[AJG_BEAT_W-1:0];
  assign axr_beat_resp = axr_out_head[AJG_BEAT_W+:2];
  assign axr_beat_index = axr_out_head[AJG_BEAT_W+2+:AJG_LEN_W];
  assign axr_beat_bank = axr_out_pos[AXR_POS_BANK_BIT];
  assign axr_beat_plane = axr_out_pos[AXR_POS_PLANE_BIT];
  assign axr_beat_x = axr_out_pos[AXR_POS_X_LSB+:AJG_COORD_W];
  assign axr_beat_y = axr_out_pos[AXR_POS_Y_LSB+:AJG_COORD_W];
  assign axr_beat_group = axr_out_pos[AXR_POS_GROUP_LSB+:AJG_GROUP_W];
  assign axr_beat_layer = axr_out_pos[AXR_POS_LAYER_BIT];

  // Route fields: {old, address, band, code, comp, ID}
  assign axr_beat_id = axr_out_route[0+:AJG_AXI_ID_W];
  assign axr_beat_comp = axr_out_route[AJG_AXI_ID_W];
  assign axr_beat_code = axr_out_route[AJG_AXI_ID_W+1+:AJG_CODE_W];
  assign axr_beat_band = axr_out_route[AJG_AXI_ID_W+1+AJG_CODE_W+:AJG_BAND_W];
  assign axr_beat_addr = axr_out_route[AJG_AXI_ID_W+1+AJG_CODE_W+AJG_BAND_W+:AJG_ADDR_W];
  assign axr_beat_old = axr_out_route[AXR_OUT_ROUTE_W-1];

  // IDLE
  assign axr_idle = ~(|axr_count) & (axr_ar_pending_q == {AXR_AR_CNT_W{1'b0}}) &
      (axr_rcredit_q == {AXR_OUT_CNT_W{1'b0}});

endmodule
