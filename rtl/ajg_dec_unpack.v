// Field select and base add of one decoded TILE32C beat
module ajg_dec_unpack (
    clk,
    rst_n,
    dec_issue_w,
    dec_window_w,
    dec_offset_w,
    dec_base_w,
    dec_widths_w,
    dec_sum_w,
    dec_fmt10_w,
    dec_index_w,
    dec_desc_w,
    dec_resp_w,
    dec_valid_d1,
    dec_data_d2,
    dec_index_d1,
    dec_desc_d1,
    dec_resp_d1
);

  /* verilator lint_off UNUSEDPARAM */
  `include "ajg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam DESC_W = 2 + 2 * AJG_COORD_W + AJG_GROUP_W + 1;
  localparam WINDOW_W = 2 * AJG_BEAT_W;
  localparam FIELD_W = 216;  // 8 elements at the largest well-formed sum of widths, 27
  localparam COMP_W = 10;  // widest component
  localparam ELEMENTS = AJG_BEAT_W / AJG_WORD_W;
  localparam OFFSET_W = 8;

  input clk;
  input rst_n;
  input dec_issue_w;
  input [WINDOW_W-1:0] dec_window_w;
  input [8:0] dec_offset_w;  // first stream bit of the beat within the window
  input [AJG_WORD_W-1:0] dec_base_w;
  input [15:0] dec_widths_w;
  input [4:0] dec_sum_w;
  input dec_fmt10_w;
  input [AJG_LEN_W-1:0] dec_index_w;
  input [DESC_W-1:0] dec_desc_w;
  input [1:0] dec_resp_w;
  output dec_valid_d1;
  output [AJG_BEAT_W-1:0] dec_data_d2;
  output [AJG_LEN_W-1:0] dec_index_d1;
  output [DESC_W-1:0] dec_desc_d1;
  output [1:0] dec_resp_d1;

  integer i;
  integer c;

  // WINDOW SELECT
  wire [WINDOW_W+FIELD_W-1:0] dec_window_pad = {{FIELD_W{1'b0}}, dec_window_w};
  wire [FIELD_W-1:0] dec_field_w = dec_window_pad[{1'b0, dec_offset_w}+:FIELD_W];

  // FIELD OFFSETS
  // Element j, component c starts at bit j * S + w_0 + ... + w_(c-1) of the
  // beat's field, the same for every beat of the block.
  wire [OFFSET_W-1:0] dec_prefix_w[0:3];
  wire [OFFSET_W-1:0] dec_offsets_w[0:ELEMENTS*4-1];
  wire [COMP_W-1:0] dec_masks_w[0:3];
  wire [COMP_W-1:0] dec_bases_w[0:3];

  genvar gj;
  genvar gc;
  generate
    for (gc = 0; gc < 4; gc = gc + 1) begin : g_comp_w
      if (gc == 0) begin : g_first
        assign dec_prefix_w[gc] = {OFFSET_W{1'b0}};
      end else begin : g_next
        assign dec_prefix_w[gc] = dec_prefix_w[gc-1] +
            {{(OFFSET_W - 4) {1'b0}}, dec_widths_w[4*(gc-1)+:4]};
      end
      assign dec_masks_w[gc] = ~({COMP_W{1'b1}} << dec_widths_w[4*gc+:4]);
    end

    for (gj = 0; gj < ELEMENTS; gj = gj + 1) begin : g_offset_w
      localparam [OFFSET_W-1:0] J = gj;
      wire [OFFSET_W-1:0] start = J * {3'd0, dec_sum_w};
      for (gc = 0; gc < 4; gc = gc + 1) begin : g_comp
        assign dec_offsets_w[4*gj+gc] = start + dec_prefix_w[gc];
      end
    end
  endgenerate

  assign dec_bases_w[0] = dec_fmt10_w ? dec_base_w[9:0] : {2'd0, dec_base_w[7:0]};
  assign dec_bases_w[1] = dec_fmt10_w ? dec_base_w[19:10] : {2'd0, dec_base_w[15:8]};
  assign dec_bases_w[2] = dec_fmt10_w ? dec_base_w[29:20] : {2'd0, dec_base_w[23:16]};
  assign dec_bases_w[3] = dec_fmt10_w ? {8'd0, dec_base_w[31:30]} : {2'd0, dec_base_w[31:24]};

  // STAGE 1
  reg dec_valid_q;
  reg [FIELD_W-1:0] dec_field_q;
  reg [OFFSET_W-1:0] dec_offsets_q[0:ELEMENTS*4-1];
  reg [COMP_W-1:0] dec_masks_q[0:3];
  reg [COMP_W-1:0] dec_bases_q[0:3];
  reg dec_fmt10_q;
  reg [AJG_LEN_W-1:0] dec_index_q;
  reg [DESC_W-1:0] dec_desc_q;
  reg [1:0] dec_resp_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_valid_q <= 1'b0;
    end else begin
      dec_valid_q <= dec_issue_w;
    end
  end

  always @(posedge clk) begin
    if (dec_issue_w) begin
      dec_field_q <= dec_field_w;
      for (i = 0; i < ELEMENTS * 4; i = i + 1) begin
        dec_offsets_q[i] <= dec_offsets_w[i];
      end
      for (c = 0; c < 4; c = c + 1) begin
        dec_masks_q[c] <= dec_masks_w[c];
        dec_bases_q[c] <= dec_bases_w[c];
      end
      dec_fmt10_q <= dec_fmt10_w;
      dec_index_q <= dec_index_w;
      dec_desc_q  <= dec_desc_w;
      dec_resp_q  <= dec_resp_w;
    end
  end

  // FIELD SELECT AND BASE ADD
  // Padded to every value of an 8-bit offset. Offsets stay below 217 in
  // every block, because the widths are zero in a block that is not well
  // formed.
  localparam PAD_W = (1 << OFFSET_W) + COMP_W - 1;
  wire [PAD_W-1:0] dec_field_pad = {{(PAD_W - FIELD_W) {1'b0}}, dec_field_q};
  wire [AJG_BEAT_W-1:0] dec_data;

  generate
    for (gj = 0; gj < ELEMENTS; gj = gj + 1) begin : g_element
      wire [COMP_W-1:0] value[0:3];
      for (gc = 0; gc < 4; gc = gc + 1) begin : g_comp
        wire [COMP_W-1:0] part = dec_field_pad[{1'b0, dec_offsets_q[4*gj+gc]}+:COMP_W];
        assign value[gc] = dec_bases_q[gc] + (part & dec_masks_q[gc]);
      end
      assign dec_data[AJG_WORD_W*gj+:AJG_WORD_W] = dec_fmt10_q ?
          {value[3][1:0], value[2], value[1], value[0]} :
          {value[3][7:0], value[2][7:0], value[1][7:0], value[0][7:0]};
    end
  endgenerate

  assign dec_valid_d1 = dec_valid_q;
  assign dec_data_d2  = dec_data;
  assign dec_index_d1 = dec_index_q;
  assign dec_desc_d1  = dec_desc_q;
  assign dec_resp_d1  = dec_resp_q;

endmodule
