// Behavioural model of the ASAP7 fakeram7_256x32 one-port SRAM macro
module fakeram7_256x32 (
    clk,
    ce_in,
    we_in,
    addr_in,
    wd_in,
    rd_out
);

  localparam DEPTH = 256;
  localparam WIDTH = 32;
  localparam AW = 8;

  input clk;
  input ce_in;
  input we_in;
  input [AW-1:0] addr_in;
  input [WIDTH-1:0] wd_in;
  output [WIDTH-1:0] rd_out;

  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [WIDTH-1:0] rd_out_q;

  // Enables are active high, as in the platform's own model. The output
  // holds on write and idle cycles.
  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end else begin
        rd_out_q <= mem[addr_in];
      end
    end
  end

  assign rd_out = rd_out_q;

endmodule
