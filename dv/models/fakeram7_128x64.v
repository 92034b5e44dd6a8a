// Behavioural model of the ASAP7 fakeram7_128x64 one-port SRAM macro
module fakeram7_128x64 (
    clk,
    ce_in,
    we_in,
    addr_in,
    wd_in,
    rd_out
);

  localparam DEPTH = 128;
  localparam WIDTH = 64;
  localparam AW = 7;

  input clk;
  input ce_in;
  input we_in;
  input [AW-1:0] addr_in;
  input [WIDTH-1:0] wd_in;
  output [WIDTH-1:0] rd_out;

  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [WIDTH-1:0] rd_out_q;

  // Enables are active high, as in the platform's own model. The output is
  // unknown after every edge that is not a read, so that a test shows any
  // use of read data later than the cycle after its read. The platform's
  // models of this family do so after an edge without ce_in.
  always @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out_q <= mem[addr_in];
    end else begin
      rd_out_q <= {WIDTH{1'bx}};
    end
  end

  assign rd_out = rd_out_q;

`ifdef AJG_GATES
  // PIN TIMING
  // Netlist runs only. A netlist carries no parameter to tell which RAMs
  // keep their contents through a reset, so every macro must see its pins
  // change only on a rising clock edge, and a netlist test must not drop
  // rst_n between edges. A change is judged after the other events of its
  // time step, because the cells' flops update in the same region as this
  // check. Checks start at the first edge.
  realtime edge_time = 0.0;
  reg armed = 1'b0;

  always @(posedge clk) begin
    edge_time = $realtime;
    armed = 1'b1;
  end

  always @(ce_in or we_in or addr_in or wd_in) begin
    #0;
    if (armed && $realtime != edge_time)
      $error(
          "%m: pins changed at %0t, between clock edges (last edge at %0t)", $realtime, edge_time
      );
  end
`endif

endmodule
