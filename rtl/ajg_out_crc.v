// Frame CRC-32 over two pixels a cycle
module ajg_out_crc (
    clk,
    rst_n,
    out_valid_s2,
    out_first_s2,
    out_last_s2,
    out_data_s2,
    out_crc_valid,
    out_crc
);

  localparam DATA_W = 64;
  localparam CRC_W = 32;
  localparam [CRC_W-1:0] POLY = 32'hEDB88320;  // IEEE 802.3, reflected
  localparam [CRC_W-1:0] ALL_ONES = {CRC_W{1'b1}};

  input clk;
  input rst_n;
  input out_valid_s2;
  input out_first_s2;
  input out_last_s2;  // frame end, with or without a pair
  input [DATA_W-1:0] out_data_s2;
  output out_crc_valid;
  output [CRC_W-1:0] out_crc;

  // Bit i of the data is the i-th bit on the wire, LSB of byte 0 first.
  function [CRC_W-1:0] crc_serial;
    input [CRC_W-1:0] crc_in;
    input [DATA_W-1:0] data;
    integer i;
    reg [CRC_W-1:0] crc;
    begin
      crc = crc_in;
      for (i = 0; i < DATA_W; i = i + 1) begin
        crc = (crc >> 1) ^ ((crc[0] ^ data[i]) ? POLY : {CRC_W{1'b0}});
      end
      crc_serial = crc;
    end
  endfunction

  // PARITY MASKS
  // Bit b of a step is the parity of the state and data bits in mask b.
  function [CRC_W*CRC_W-1:0] state_masks;
    input integer bits;
    integer b;
    integer k;
    reg [CRC_W-1:0] column;
    begin
      state_masks = {(CRC_W * CRC_W) {1'b0}};
      for (k = 0; k < bits; k = k + 1) begin
        column = crc_serial({{(CRC_W - 1) {1'b0}}, 1'b1} << k, {DATA_W{1'b0}});
        for (b = 0; b < CRC_W; b = b + 1) begin
          state_masks[b*CRC_W+k] = column[b];
        end
      end
    end
  endfunction

  function [CRC_W*DATA_W-1:0] data_masks;
    input integer bits;
    integer b;
    integer k;
    reg [CRC_W-1:0] column;
    begin
      data_masks = {(CRC_W * DATA_W) {1'b0}};
      for (k = 0; k < bits; k = k + 1) begin
        column = crc_serial({CRC_W{1'b0}}, {{(DATA_W - 1) {1'b0}}, 1'b1} << k);
        for (b = 0; b < CRC_W; b = b + 1) begin
          data_masks[b*DATA_W+k] = column[b];
        end
      end
    end
  endfunction

  localparam [CRC_W*CRC_W-1:0] STATE_MASKS = state_masks(CRC_W);
  localparam [CRC_W*DATA_W-1:0] DATA_MASKS = data_masks(DATA_W);

  // Each bit is a flat parity, because the synthesis kept the serial form
  // as a deep chain of XOR gates.
  function [CRC_W-1:0] crc_step;
    input [CRC_W-1:0] crc_in;
    input [DATA_W-1:0] data;
    integer b;
    begin
      for (b = 0; b < CRC_W; b = b + 1) begin
        crc_step[b] = ^(crc_in & STATE_MASKS[b*CRC_W+:CRC_W])
            ^ ^(data & DATA_MASKS[b*DATA_W+:DATA_W]);
      end
    end
  endfunction

  localparam [CRC_W-1:0] START_TERM = crc_step(ALL_ONES, {DATA_W{1'b0}});

  // DATA TERM
  // The data term has no feedback, so it is taken a stage ahead of the state update.
  reg out_valid_s3;
  reg out_first_s3;
  reg out_last_s3;
  reg [CRC_W-1:0] out_term_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_s3 <= 1'b0;
      out_first_s3 <= 1'b0;
      out_last_s3  <= 1'b0;
    end else begin
      out_valid_s3 <= out_valid_s2;
      out_first_s3 <= out_valid_s2 && out_first_s2;
      out_last_s3  <= out_last_s2;
    end
  end

  always @(posedge clk) begin
    out_term_s3 <= crc_step({CRC_W{1'b0}}, out_data_s2);
  end

  // STATE UPDATE
  reg [CRC_W-1:0] out_state_q;
  reg out_crc_valid_q;
  reg [CRC_W-1:0] out_crc_q;

  wire [CRC_W-1:0] out_state_term = out_first_s3 ? START_TERM : crc_step(
      out_state_q, {DATA_W{1'b0}}
  );
  wire [CRC_W-1:0] out_state_next = out_state_term ^ out_term_s3;

  // The frame end can come without a pair when the copy applied at the latch
  // has no active line left. The state restarts at every frame end, so a frame
  // without active pixels gives the CRC of an empty message.
  wire [CRC_W-1:0] out_state_last = out_valid_s3 ? out_state_next : out_state_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_state_q     <= ALL_ONES;
      out_crc_valid_q <= 1'b0;
      out_crc_q       <= {CRC_W{1'b0}};
    end else begin
      out_crc_valid_q <= out_last_s3;
      if (out_last_s3) begin
        out_state_q <= ALL_ONES;
        out_crc_q   <= ~out_state_last;
      end else if (out_valid_s3) begin
        out_state_q <= out_state_next;
      end
    end
  end

  assign out_crc_valid = out_crc_valid_q;
  assign out_crc = out_crc_q;

endmodule
