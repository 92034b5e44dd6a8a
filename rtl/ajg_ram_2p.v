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

  // MACRO TILING
  // Under AJG_SYNTH_MACROS an array over 4,096 bits is tiled from
  // fakeregfile_32x46 register files, and smaller ones stay inferred.
  localparam MACRO_DEPTH = 32;
  localparam MACRO_WIDTH = 46;
  localparam MACRO_AW = 5;
  localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam PAD_W = COLS * MACRO_WIDTH - WIDTH;
`ifdef AJG_SYNTH_MACROS
  localparam MACRO_MAX_BITS = 4096;
  localparam USE_MACROS = DEPTH * WIDTH > MACRO_MAX_BITS;
`else
  localparam USE_MACROS = 0;
`endif

  input clk;
  input wr_en;
  input [AW-1:0] wr_addr;
  input [WIDTH-1:0] wr_data;
  input rd_en;
  input [AW-1:0] rd_addr;
  output [WIDTH-1:0] rd_data;

  generate
    if (USE_MACROS) begin : g_macro
      wire [ROW_W-1:0] wr_row;
      wire [ROW_W-1:0] rd_row;
      wire [MACRO_AW-1:0] wr_row_addr;
      wire [MACRO_AW-1:0] rd_row_addr;
      wire [COLS*MACRO_WIDTH-1:0] wr_data_pad;
      wire [COLS*MACRO_WIDTH-1:0] row_rd_data[0:(1<<ROW_W)-1];  // padded to a power of two
      reg [ROW_W-1:0] rd_row_q;

      // ADDRESS SPLIT
      if (ROWS > 1) begin : g_rows
        assign wr_row = wr_addr[AW-1:MACRO_AW];
        assign rd_row = rd_addr[AW-1:MACRO_AW];
        assign wr_row_addr = wr_addr[MACRO_AW-1:0];
        assign rd_row_addr = rd_addr[MACRO_AW-1:0];
      end else if (AW < MACRO_AW) begin : g_short
        assign wr_row = 1'b0;
        assign rd_row = 1'b0;
        assign wr_row_addr = {{(MACRO_AW - AW) {1'b0}}, wr_addr};
        assign rd_row_addr = {{(MACRO_AW - AW) {1'b0}}, rd_addr};
      end else begin : g_full
        assign wr_row = 1'b0;
        assign rd_row = 1'b0;
        assign wr_row_addr = wr_addr;
        assign rd_row_addr = rd_addr;
      end

      if (PAD_W > 0) begin : g_pad
        assign wr_data_pad = {{PAD_W{1'b0}}, wr_data};
      end else begin : g_no_pad
        assign wr_data_pad = wr_data;
      end

      // MACRO ARRAY
      genvar r;
      genvar c;
      for (r = 0; r < ROWS; r = r + 1) begin : g_row
        localparam [ROW_W-1:0] ROW_INDEX = r;
        wire row_wr_en = wr_en && (wr_row == ROW_INDEX);
        wire row_rd_en = rd_en && (rd_row == ROW_INDEX);
        for (c = 0; c < COLS; c = c + 1) begin : g_col
`ifdef AJG_SYNTH_MACROS
          // Enables are active high, as in the platform's behavioural model,
          // because the macro's LEF and Liberty state no polarity.
          fakeregfile_32x46 u_macro (
              .rclk     (clk),
              .ren_in   (row_rd_en),
              .raddr_in (rd_row_addr),
              .rdata_out(row_rd_data[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wclk     (clk),
              .wen_in   (row_wr_en),
              .waddr_in (wr_row_addr),
              .wdata_in (wr_data_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}})
          );
`endif
        end
      end

      for (r = ROWS; r < (1 << ROW_W); r = r + 1) begin : g_unused_row
        assign row_rd_data[r] = {(COLS * MACRO_WIDTH) {1'b0}};
      end

      // READ ROW SELECT
      always @(posedge clk) begin
        if (rd_en) begin
          rd_row_q <= rd_row;
        end
      end

      /* verilator lint_off UNUSEDSIGNAL */
      // Pad bits of the last macro column are written as zero and never read.
      wire [COLS*MACRO_WIDTH-1:0] rd_data_pad = row_rd_data[rd_row_q];
      /* verilator lint_on UNUSEDSIGNAL */
      assign rd_data = rd_data_pad[WIDTH-1:0];
    end else begin : g_array
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_q;

      always @(posedge clk) begin
        if (wr_en) begin
          mem[wr_addr] <= wr_data;
        end
      end

      // READ DATA
      // Simulation makes rd_data unknown after an edge without a read, as
      // the register files give it. Synthesis keeps the last read.
`ifdef SYNTHESIS
      always @(posedge clk) begin
        if (rd_en) begin
          rd_data_q <= mem[rd_addr];
        end
      end
`else
      always @(posedge clk) begin
        rd_data_q <= rd_en ? mem[rd_addr] : {WIDTH{1'bx}};
      end
`endif

      assign rd_data = rd_data_q;
    end
  endgenerate

endmodule
