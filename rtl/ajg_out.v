// Output stage with window, fill and frame CRC
module ajg_out (
    clk,
    rst_n,
    cfg_bg_color,
    cfg_fill_color,
    tgen_latch,
    tgen_de,
    tgen_de_win,
    tgen_de_line_first,
    tgen_de_frame_first,
    tgen_de_frame_last,
    mon_fill,
    clr_pix_valid,
    clr_pix_empty,
    clr_pix0,
    clr_pix1,
    pix_valid,
    pix_data,
    pix_line_start,
    pix_frame_start,
    out_crc_valid,
    out_crc
);

  // Shared constants, most of which this unit does not use.
  /* verilator lint_off UNUSEDPARAM */
  `include "ajg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ALIGN = AJG_TRD_LAT + AJG_CVT_LAT + AJG_CLR_LAT;  // DE to clr output
  localparam PAIR_W = 2 * AJG_COLOR_W;
  localparam HOLD = AJG_L + ALIGN - 2;  // color loads skipped after a latch
  localparam HOLD_W = $clog2(HOLD + 1);

  // SLOT FLAGS
  localparam FLAG_DE = 0;
  localparam FLAG_WIN = 1;
  localparam FLAG_LINE_FIRST = 2;
  localparam FLAG_FRAME_FIRST = 3;
  localparam FLAG_FRAME_LAST = 4;
  localparam FLAG_FILL = 5;
  localparam FLAGS = 6;

  input clk;
  input rst_n;
  input [AJG_COLOR_W-1:0] cfg_bg_color;
  input [AJG_COLOR_W-1:0] cfg_fill_color;
  input tgen_latch;
  input tgen_de;
  input tgen_de_win;
  input tgen_de_line_first;
  input tgen_de_frame_first;
  input tgen_de_frame_last;
  input mon_fill;
  // The slot flags already say which cycles carry a window pair.
  /* verilator lint_off UNUSEDSIGNAL */
  input clr_pix_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  input clr_pix_empty;
  input [AJG_COLOR_W-1:0] clr_pix0;
  input [AJG_COLOR_W-1:0] clr_pix1;
  output pix_valid;
  output [59:0] pix_data;
  output pix_line_start;
  output pix_frame_start;
  output out_crc_valid;
  output [31:0] out_crc;

  // SLOT DELAY
  wire [FLAGS-1:0] out_flags_in;
  reg [FLAGS-1:0] out_flags_q[0:ALIGN-1];
  integer stage;

  assign out_flags_in[FLAG_DE] = tgen_de;
  assign out_flags_in[FLAG_WIN] = tgen_de_win;
  assign out_flags_in[FLAG_LINE_FIRST] = tgen_de_line_first;
  assign out_flags_in[FLAG_FRAME_FIRST] = tgen_de_frame_first;
  assign out_flags_in[FLAG_FRAME_LAST] = tgen_de_frame_last;
  assign out_flags_in[FLAG_FILL] = mon_fill && tgen_de;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (stage = 0; stage < ALIGN; stage = stage + 1) begin
        out_flags_q[stage] <= {FLAGS{1'b0}};
      end
    end else begin
      out_flags_q[0] <= out_flags_in;
      for (stage = 1; stage < ALIGN; stage = stage + 1) begin
        out_flags_q[stage] <= out_flags_q[stage-1];
      end
    end
  end

  wire [FLAGS-1:0] out_flags_s0 = out_flags_q[ALIGN-1];

  // COPY COLORS
  // A copy applied at the latch T is active from T + 1, while pairs of the
  // slots before T reach the select until T + AJG_L + ALIGN - 1. The color
  // registers skip their loads for HOLD cycles after each latch, so those
  // pairs keep the old colors and the pair of slot T gets the new ones.
  reg [HOLD_W-1:0] out_hold_q;
  reg [AJG_COLOR_W-1:0] out_bg_color_q;
  reg [AJG_COLOR_W-1:0] out_fill_color_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_hold_q <= {HOLD_W{1'b0}};
    end else if (tgen_latch) begin
      out_hold_q <= HOLD[HOLD_W-1:0];
    end else if (out_hold_q != {HOLD_W{1'b0}}) begin
      out_hold_q <= out_hold_q - {{(HOLD_W - 1) {1'b0}}, 1'b1};
    end
  end

  always @(posedge clk) begin
    if (out_hold_q == {HOLD_W{1'b0}}) begin
      out_bg_color_q   <= cfg_bg_color;
      out_fill_color_q <= cfg_fill_color;
    end
  end

  // PIXEL SELECT
  reg [PAIR_W-1:0] out_pair_next;
  always @(*) begin
    if (out_flags_s0[FLAG_FILL]) begin
      out_pair_next = {out_fill_color_q, out_fill_color_q};
    end else if (!out_flags_s0[FLAG_WIN]) begin
      out_pair_next = {out_bg_color_q, out_bg_color_q};
    end else if (clr_pix_empty) begin
      out_pair_next = {out_fill_color_q, out_fill_color_q};
    end else begin
      out_pair_next = {clr_pix1, clr_pix0};
    end
  end

  // OUTPUT PIPELINE
  reg out_valid_s1;
  reg out_valid_s2;
  reg out_valid_s3;
  reg out_valid_s4;
  reg out_line_first_s1;
  reg out_line_first_s2;
  reg out_line_first_s3;
  reg out_line_first_s4;
  reg out_frame_first_s1;
  reg out_frame_first_s2;
  reg out_frame_first_s3;
  reg out_frame_first_s4;
  reg out_frame_last_s1;
  reg out_frame_last_s2;
  reg [PAIR_W-1:0] out_pair_s1;
  reg [PAIR_W-1:0] out_pair_s2;
  reg [PAIR_W-1:0] out_pair_s3;
  reg [PAIR_W-1:0] out_pair_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_s1       <= 1'b0;
      out_valid_s2       <= 1'b0;
      out_valid_s3       <= 1'b0;
      out_valid_s4       <= 1'b0;
      out_line_first_s1  <= 1'b0;
      out_line_first_s2  <= 1'b0;
      out_line_first_s3  <= 1'b0;
      out_line_first_s4  <= 1'b0;
      out_frame_first_s1 <= 1'b0;
      out_frame_first_s2 <= 1'b0;
      out_frame_first_s3 <= 1'b0;
      out_frame_first_s4 <= 1'b0;
      out_frame_last_s1  <= 1'b0;
      out_frame_last_s2  <= 1'b0;
    end else begin
      out_valid_s1       <= out_flags_s0[FLAG_DE];
      out_valid_s2       <= out_valid_s1;
      out_valid_s3       <= out_valid_s2;
      out_valid_s4       <= out_valid_s3;
      out_line_first_s1  <= out_flags_s0[FLAG_DE] && out_flags_s0[FLAG_LINE_FIRST];
      out_line_first_s2  <= out_line_first_s1;
      out_line_first_s3  <= out_line_first_s2;
      out_line_first_s4  <= out_line_first_s3;
      out_frame_first_s1 <= out_flags_s0[FLAG_DE] && out_flags_s0[FLAG_FRAME_FIRST];
      out_frame_first_s2 <= out_frame_first_s1;
      out_frame_first_s3 <= out_frame_first_s2;
      out_frame_first_s4 <= out_frame_first_s3;
      out_frame_last_s1  <= out_flags_s0[FLAG_FRAME_LAST];
      out_frame_last_s2  <= out_frame_last_s1;
    end
  end

  always @(posedge clk) begin
    out_pair_s1 <= out_pair_next;
    out_pair_s2 <= out_pair_s1;
    out_pair_s3 <= out_pair_s2;
    out_pair_s4 <= out_pair_s3;
  end

  // FRAME CRC
  // Each pixel enters the CRC as the little-endian word {2'b00, R, G, B}, pixel 0 first.
  wire [63:0] out_crc_data_s2 = {
    2'b00, out_pair_s2[PAIR_W-1:AJG_COLOR_W], 2'b00, out_pair_s2[AJG_COLOR_W-1:0]
  };

  ajg_out_crc u_crc (
      .clk(clk),
      .rst_n(rst_n),
      .out_valid_s2(out_valid_s2),
      .out_first_s2(out_frame_first_s2),
      .out_last_s2(out_frame_last_s2),
      .out_data_s2(out_crc_data_s2),
      .out_crc_valid(out_crc_valid),
      .out_crc(out_crc)
  );

  assign pix_valid = out_valid_s4;
  assign pix_data = out_pair_s4;
  assign pix_line_start = out_line_first_s4;
  assign pix_frame_start = out_frame_first_s4;

endmodule
