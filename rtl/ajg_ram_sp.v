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
  // Read only where macros are mapped.
  /* verilator lint_off UNUSEDPARAM */
  parameter MACRO_ALWAYS = 0;  // 1: a macro even at 4,096 bits or fewer
  /* verilator lint_on UNUSEDPARAM */
  // The pins of a RAM whose contents survive a reset may change only on a
  // clock edge, and the bound checker holds such RAMs alone to that. The
  // others follow the asynchronous reset at their pins, which is harmless
  // because their contents are dropped. A netlist carries no parameters, so
  // there the macro models check every macro.
  /* verilator lint_off UNUSEDPARAM */
  parameter KEEP_THROUGH_RESET = 0;  // 1: contents survive a reset
  /* verilator lint_on UNUSEDPARAM */

  localparam AW = $clog2(DEPTH);

  // MACRO CHOICE
  // Under AJG_SYNTH_MACROS an array over 4,096 bits, or any array with
  // MACRO_ALWAYS set, goes to the smallest platform macro that holds it in
  // one piece, and larger arrays are tiled from fakeram7_2048x39.
  localparam [1:0] KIND_2048X39 = 2'd0;
  localparam [1:0] KIND_128X64 = 2'd1;
  localparam [1:0] KIND_256X32 = 2'd2;
  localparam [1:0] MACRO_KIND = ((DEPTH <= 128) && (WIDTH <= 64)) ? KIND_128X64 :
      ((DEPTH <= 256) && (WIDTH <= 32)) ? KIND_256X32 : KIND_2048X39;

  // MACRO TILING
  localparam MACRO_DEPTH = (MACRO_KIND == KIND_128X64) ? 128 :
      (MACRO_KIND == KIND_256X32) ? 256 : 2048;
  localparam MACRO_WIDTH = (MACRO_KIND == KIND_128X64) ? 64 : (MACRO_KIND == KIND_256X32) ? 32 : 39;
  localparam MACRO_AW = $clog2(MACRO_DEPTH);
  localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam PAD_W = COLS * MACRO_WIDTH - WIDTH;
`ifdef AJG_SYNTH_MACROS
  localparam MACRO_MAX_BITS = 4096;
  localparam USE_MACROS = (MACRO_ALWAYS != 0) || (DEPTH * WIDTH > MACRO_MAX_BITS);
`else
  localparam USE_MACROS = 0;
`endif

  input clk;
  input ce;
  input we;
  input [AW-1:0] addr;
  input [WIDTH-1:0] wdata;
  output [WIDTH-1:0] rdata;

  generate
    if (USE_MACROS) begin : g_macro
      wire [ROW_W-1:0] row;
      wire [MACRO_AW-1:0] row_addr;
      wire [COLS*MACRO_WIDTH-1:0] wdata_pad;
      wire [COLS*MACRO_WIDTH-1:0] row_rdata[0:(1<<ROW_W)-1];  // padded to a power of two
      reg [ROW_W-1:0] row_q;

      // ADDRESS SPLIT
      if (ROWS > 1) begin : g_rows
        assign row = addr[AW-1:MACRO_AW];
        assign row_addr = addr[MACRO_AW-1:0];
      end else if (AW < MACRO_AW) begin : g_short
        assign row = 1'b0;
        assign row_addr = {{(MACRO_AW - AW) {1'b0}}, addr};
      end else begin : g_full
        assign row = 1'b0;
        assign row_addr = addr;
      end

      if (PAD_W > 0) begin : g_pad
        assign wdata_pad = {{PAD_W{1'b0}}, wdata};
      end else begin : g_no_pad
        assign wdata_pad = wdata;
      end

      // MACRO ARRAY
      genvar r;
      genvar c;
      for (r = 0; r < ROWS; r = r + 1) begin : g_row
        localparam [ROW_W-1:0] ROW_INDEX = r;
        wire row_ce = ce && (row == ROW_INDEX);
        for (c = 0; c < COLS; c = c + 1) begin : g_col
`ifdef AJG_SYNTH_MACROS
          // Enables are active high, as in the platform's behavioural model,
          // because the macro's LEF and Liberty state no polarity.
          if (MACRO_KIND == KIND_128X64) begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk),
                .ce_in  (row_ce),
                .we_in  (we),
                .addr_in(row_addr),
                .wd_in  (wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end else if (MACRO_KIND == KIND_256X32) begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk),
                .ce_in  (row_ce),
                .we_in  (we),
                .addr_in(row_addr),
                .wd_in  (wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end else begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (row_ce),
                .we_in  (we),
                .addr_in(row_addr),
                .wd_in  (wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
`endif
        end
      end

      for (r = ROWS; r < (1 << ROW_W); r = r + 1) begin : g_unused_row
        assign row_rdata[r] = {(COLS * MACRO_WIDTH) {1'b0}};
      end

      // READ ROW SELECT
      // The select follows reads only. rdata is valid only in the cycle
      // after a read, because a macro's output is unknown after an edge
      // without one.
      always @(posedge clk) begin
        if (ce && !we) begin
          row_q <= row;
        end
      end

      /* verilator lint_off UNUSEDSIGNAL */
      // Pad bits of the last macro column are written as zero and never read.
      wire [COLS*MACRO_WIDTH-1:0] rdata_pad = row_rdata[row_q];
      /* verilator lint_on UNUSEDSIGNAL */
      assign rdata = rdata_pad[WIDTH-1:0];
    end else begin : g_array
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_q;

      always @(posedge clk) begin
        if (ce && we) begin
          mem[addr] <= wdata;
        end
      end

      // READ DATA
      // Simulation makes rdata unknown after an edge without a read, as the
      // macros give it, so that a test shows any use of stale read data.
      // Synthesis keeps the last read.
`ifdef SYNTHESIS
      always @(posedge clk) begin
        if (ce && !we) begin
          rdata_q <= mem[addr];
        end
      end
`else
      always @(posedge clk) begin
        rdata_q <= (ce && !we) ? mem[addr] : {WIDTH{1'bx}};
      end
`endif

      assign rdata = rdata_q;
    end
  endgenerate

endmodule
