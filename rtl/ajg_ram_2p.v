// Two-port RAM wrapper, one write and one read port, one cycle read latency
module ajg_ram_2p (
    clk,
    wr_en,
    wr_addr,
    wr_data,
    rd_en,
    rd_addr,
    rd_data
);

  parameter DEPTH = 32;
  parameter WIDTH = 46;

  localparam AW = $clog2(DEPTH);

  input clk;
  input wr_en;
  input [AW-1:0] wr_addr;
  input [WIDTH-1:0] wr_data;
  input rd_en;
  input [AW-1:0] rd_addr;
  output [WIDTH-1:0] rd_data;

  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [WIDTH-1:0] rd_data_q;

  always @(posedge clk) begin
    if (wr_en) begin
      mem[wr_addr] <= wr_data;
    end
    if (rd_en) begin
      rd_data_q <= mem[rd_addr];
    end
  end

  assign rd_data = rd_data_q;

endmodule
