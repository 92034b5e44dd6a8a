// Synchronous FIFO in a two-port RAM that is read one cycle ahead of the pop
module ajg_fifo_ram (
    clk,
    rst_n,
    flush,
    in_valid,
    in_ready,
    in_data,
    out_next,
    out_valid,
    out_ready,
    out_data,
    count
);

  parameter WIDTH = 32;
  parameter DEPTH = 32;

  localparam PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam CNT_W = $clog2(DEPTH + 1);

  input clk;
  input rst_n;
  input flush;
  input in_valid;
  output in_ready;
  input [WIDTH-1:0] in_data;
  input out_next;  // a pop may come in the next cycle
  output out_valid;
  input out_ready;
  output [WIDTH-1:0] out_data;
  output [CNT_W-1:0] count;

  reg [PTR_W-1:0] wr_ptr_q;
  reg [PTR_W-1:0] rd_ptr_q;
  reg [CNT_W-1:0] count_q;
  reg bypass_q;
  reg [WIDTH-1:0] bypass_data_q;

  wire push = in_valid && in_ready;
  wire pop = out_valid && out_ready;

  assign in_ready = (count_q != DEPTH[CNT_W-1:0]);
  assign out_valid = (count_q != {CNT_W{1'b0}});
  assign count = count_q;

  // POINTERS
  wire [PTR_W-1:0] wr_ptr_step = (wr_ptr_q == DEPTH[PTR_W-1:0] - 1'b1) ? {PTR_W{1'b0}} :
      wr_ptr_q + 1'b1;
  wire [PTR_W-1:0] rd_ptr_step = (rd_ptr_q == DEPTH[PTR_W-1:0] - 1'b1) ? {PTR_W{1'b0}} :
      rd_ptr_q + 1'b1;

  reg [PTR_W-1:0] rd_ptr_next;
  always @(*) begin
    if (flush) begin
      rd_ptr_next = {PTR_W{1'b0}};
    end else if (pop) begin
      rd_ptr_next = rd_ptr_step;
    end else begin
      rd_ptr_next = rd_ptr_q;
    end
  end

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
        wr_ptr_q <= wr_ptr_step;
      end
      rd_ptr_q <= rd_ptr_next;
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // STORAGE
  // The head of the next cycle is read in this one, so out_data is valid
  // in a cycle that follows one with out_next high.
  wire [WIDTH-1:0] ram_rd_data;

  ajg_ram_2p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk    (clk),
      .wr_en  (push),
      .wr_addr(wr_ptr_q),
      .wr_data(in_data),
      .rd_en  (out_next),
      .rd_addr(rd_ptr_next),
      .rd_data(ram_rd_data)
  );

  // WRITE BYPASS
  // An entry pushed to the word being read is not in the read data, because
  // the RAM returns unknown data for a word written at the edge that reads
  // it. Its data is kept here and replaces the read data.
  wire bypass_hit = push && !flush && (wr_ptr_q == rd_ptr_next);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bypass_q <= 1'b0;
    end else if (out_next) begin
      bypass_q <= bypass_hit;
    end
  end

  always @(posedge clk) begin
    if (out_next && bypass_hit) begin
      bypass_data_q <= in_data;
    end
  end

  assign out_data = bypass_q ? bypass_data_q : ram_rd_data;

endmodule
