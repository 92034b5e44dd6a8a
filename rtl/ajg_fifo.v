// Synchronous flop FIFO with valid and ready on both sides
module ajg_fifo (
    clk,
    rst_n,
    flush,
    in_valid,
    in_ready,
    in_data,
    out_valid,
    out_ready,
    out_data,
    count
);

  parameter WIDTH = 32;
  parameter DEPTH = 4;

  localparam PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam CNT_W = $clog2(DEPTH + 1);

  input clk;
  input rst_n;
  input flush;
  input in_valid;
  output in_ready;
  input [WIDTH-1:0] in_data;
  output out_valid;
  input out_ready;
  output [WIDTH-1:0] out_data;
  output [CNT_W-1:0] count;

  reg [WIDTH-1:0] mem_q[0:DEPTH-1];
  reg [PTR_W-1:0] wr_ptr_q;
  reg [PTR_W-1:0] rd_ptr_q;
  reg [CNT_W-1:0] count_q;

  wire push = in_valid && in_ready;
  wire pop = out_valid && out_ready;

  assign in_ready = (count_q != DEPTH[CNT_W-1:0]);
  assign out_valid = (count_q != {CNT_W{1'b0}});
  assign out_data = mem_q[rd_ptr_q];
  assign count = count_q;

  // POINTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= {PTR_W{1'b0}};
      rd_ptr_q <= {PTR_W{1'b0}};
      count_q  <= {CNT_W{1'b0}};
    end else if (flush) begin
      wr_ptr_q <= {PTR_W{1'b0}};
      rd_ptr_q <= {PTR_W{1'b0}};
      count_q  <= {CNT_W{1'b0}};
    end else begin
      if (push) begin
        wr_ptr_q <= (wr_ptr_q == DEPTH[PTR_W-1:0] - 1'b1) ? {PTR_W{1'b0}} : wr_ptr_q + 1'b1;
      end
      if (pop) begin
        rd_ptr_q <= (rd_ptr_q == DEPTH[PTR_W-1:0] - 1'b1) ? {PTR_W{1'b0}} : rd_ptr_q + 1'b1;
      end
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // STORAGE
  always @(posedge clk) begin
    if (push) begin
      mem_q[wr_ptr_q] <= in_data;
    end
  end

endmodule
