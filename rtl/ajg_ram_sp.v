// Single-port RAM wrapper, one cycle read latency, no write mask
module ajg_ram_sp (
    clk,
    ce,
    we,
    addr,
    wdata,
    rdata
);

  parameter DEPTH = 256;
  parameter WIDTH = 32;

  localparam AW = $clog2(DEPTH);

  input clk;
  input ce;
  input we;
  input [AW-1:0] addr;
  input [WIDTH-1:0] wdata;
  output [WIDTH-1:0] rdata;

endmodule
