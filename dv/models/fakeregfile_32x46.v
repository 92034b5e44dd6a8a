// Behavioural model of the ASAP7 fakeregfile_32x46 1R1W register file
module fakeregfile_32x46 (
    rclk,
    ren_in,
    raddr_in,
    rdata_out,
    wclk,
    wen_in,
    waddr_in,
    wdata_in,
    wmask_in
);

  localparam DEPTH = 32;
  localparam WIDTH = 46;
  localparam AW = 5;

  input rclk;
  input ren_in;
  input [AW-1:0] raddr_in;
  output [WIDTH-1:0] rdata_out;
  input wclk;
  input wen_in;
  input [AW-1:0] waddr_in;
  input [WIDTH-1:0] wdata_in;
  input [WIDTH-1:0] wmask_in;

  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [WIDTH-1:0] rdata_out_q;
  integer i;

  // WRITE PORT
  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // READ PORT
  // Enables are taken as active high. A bit read at the edge that writes
  // it returns X, and the output is unknown after an edge without a read,
  // as in the platform's model. The collision is judged from the write
  // port's inputs at the read edge, which is exact only while both clocks
  // share one edge.
  always @(posedge rclk) begin
    if (ren_in) begin
      for (i = 0; i < WIDTH; i = i + 1) begin
        if (wen_in && (waddr_in == raddr_in) && wmask_in[i]) begin
          rdata_out_q[i] <= 1'bx;
        end else begin
          rdata_out_q[i] <= mem[raddr_in][i];
        end
      end
    end else begin
      rdata_out_q <= {WIDTH{1'bx}};
    end
  end

  assign rdata_out = rdata_out_q;

`ifdef AJG_GATES
  // PIN TIMING
  // Netlist runs only. A netlist carries no parameter to tell which RAMs
  // keep their contents through a reset, so every macro must see its pins
  // change only on a rising edge of their port's clock, and a netlist test
  // must not drop rst_n between edges. A change is judged after the other
  // events of its time step, because the cells' flops update in the same
  // region as this check. Checks start at the first edge.
  realtime read_edge_time = 0.0;
  realtime write_edge_time = 0.0;
  reg read_armed = 1'b0;
  reg write_armed = 1'b0;

  always @(posedge rclk) begin
    read_edge_time = $realtime;
    read_armed = 1'b1;
  end

  always @(posedge wclk) begin
    write_edge_time = $realtime;
    write_armed = 1'b1;
  end

  always @(ren_in or raddr_in) begin
    #0;
    if (read_armed && $realtime != read_edge_time)
      $error(
          "%m: read pins changed at %0t, between clock edges (last edge at %0t)",
          $realtime,
          read_edge_time
      );
  end

  always @(wen_in or waddr_in or wdata_in or wmask_in) begin
    #0;
    if (write_armed && $realtime != write_edge_time)
      $error(
          "%m: write pins changed at %0t, between clock edges (last edge at %0t)",
          $realtime,
          write_edge_time
      );
  end
`endif

endmodule
