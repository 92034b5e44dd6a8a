// Descriptor scoreboard kept in step with the axr proof
module ajg_axr_formal_chk (
    input logic clk,
    input logic rst_n,
    input logic walk_req_valid,
    input logic axr_req_ready,
    input logic [2:0] walk_req_len,
    input logic walk_req_bank,
    input logic walk_req_plane,
    input logic [12:0] walk_req_x,
    input logic [12:0] walk_req_y,
    input logic [8:0] walk_req_group,
    input logic walk_req_layer,
    input logic walk_req_hdr,
    input logic axi_arvalid,
    input logic axi_arready,
    input logic [2:0] axi_arid,
    input logic [7:0] axi_arlen,
    input logic axi_rvalid,
    input logic axi_rready,
    input logic [2:0] axi_rid,
    input logic axi_rlast,
    input logic axr_beat_valid,
    input logic dec_beat_ready,
    input logic [2:0] axr_beat_index,
    input logic axr_beat_bank,
    input logic axr_beat_plane,
    input logic [12:0] axr_beat_x,
    input logic [12:0] axr_beat_y,
    input logic [8:0] axr_beat_group,
    input logic axr_beat_layer
);

  localparam IDS = 8;

  typedef struct packed {
    logic        hdr;
    logic [2:0]  len;
    logic        layer;
    logic        bank;
    logic        plane;
    logic [12:0] x;
    logic [12:0] y;
    logic [8:0]  group;
  } read_t;

  typedef struct packed {
    read_t      read;
    logic [2:0] index;
  } beat_t;

  wire req_fire = walk_req_valid && axr_req_ready;
  wire ar_fire = axi_arvalid && axi_arready;
  wire r_fire = axi_rvalid && axi_rready;
  wire beat_take = axr_beat_valid && dec_beat_ready;

  // SCOREBOARD
  // Requests go to AR in the order they were taken, and each ID returns its
  // reads in AR order.
  read_t accepted[$];
  read_t open_read[IDS][$];
  beat_t returned[$];
  logic [2:0] burst_beat[IDS];
  read_t ar_read;
  beat_t head_beat;
  logic accepted_any;
  logic open_any;
  logic returned_any;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted.delete();
      returned.delete();
      for (int id = 0; id < IDS; id++) begin
        open_read[id].delete();
        burst_beat[id] <= '0;
      end
    end else begin
      if (beat_take && returned.size() != 0) void'(returned.pop_front());

      // Header beats leave for the walker and never reach the beat port.
      if (r_fire && open_read[axi_rid].size() != 0) begin
        if (!open_read[axi_rid][0].hdr)
          returned.push_back('{open_read[axi_rid][0], burst_beat[axi_rid]});
        burst_beat[axi_rid] <= axi_rlast ? 3'd0 : burst_beat[axi_rid] + 3'd1;
        if (axi_rlast) void'(open_read[axi_rid].pop_front());
      end

      if (ar_fire && accepted.size() != 0) open_read[axi_arid].push_back(accepted.pop_front());

      if (req_fire) begin
        accepted.push_back('{walk_req_hdr, walk_req_len, walk_req_layer, walk_req_bank, walk_req_plane,
                           walk_req_x, walk_req_y, walk_req_group});
      end
    end
  end

  always_comb begin
    accepted_any = accepted.size() != 0;
    open_any = open_read[axi_rid].size() != 0;
    returned_any = returned.size() != 0;
    ar_read = accepted_any ? accepted[0] : '0;
    head_beat = returned_any ? returned[0] : '0;
  end

  // ORDER AND DESCRIPTORS
  a_ar_from_request :
  assert property (@(posedge clk) disable iff (!rst_n) ar_fire |-> accepted_any);

  a_ar_len :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_fire && accepted_any |-> axi_arlen == 8'(ar_read.len));

  a_r_on_open_read :
  assert property (@(posedge clk) disable iff (!rst_n) r_fire |-> open_any);

  a_beat_returned :
  assert property (@(posedge clk) disable iff (!rst_n) beat_take |-> returned_any);

  a_beat_descriptor :
  assert property (@(posedge clk) disable iff (!rst_n) beat_take && returned_any |->
      {axr_beat_layer, axr_beat_bank, axr_beat_plane, axr_beat_x, axr_beat_y, axr_beat_group,
       axr_beat_index} ==
      {head_beat.read.layer, head_beat.read.bank, head_beat.read.plane, head_beat.read.x,
       head_beat.read.y, head_beat.read.group, head_beat.index});

endmodule
