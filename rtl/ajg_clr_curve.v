// Piecewise linear curve for one component, five register stages
module ajg_clr_curve (
    clk,
    clr_set,
    clr_in,
    clr_read_s1,
    clr_on_s4,
    clr_out_s5,
    clr_tbl_even,
    clr_tbl_odd,
    clr_tbl_we,
    clr_tbl_set,
    clr_tbl_pair,
    clr_tbl_wdata,
    clr_tbl_rdata
);

  parameter IN_W = 10;
  parameter OUT_W = 16;
  parameter POINT_W = 17;

  // SEGMENT LAYOUT
  // Inputs below 2^LINEAR_W have a segment each, and every octave above is
  // cut into 2^STEP_W segments.
  localparam LINEAR_W = 5;
  localparam STEP_W = 4;
  localparam F_W = IN_W - LINEAR_W;  // largest k
  localparam K_W = $clog2(F_W + 1);
  localparam SEG_W = K_W + STEP_W;
  localparam HALF_AW = SEG_W - 1;  // point pair within one set
  localparam RAM_AW = HALF_AW + 1;
  localparam RAM_DEPTH = 1 << RAM_AW;
  localparam [K_W-1:0] K_OFFSET = LINEAR_W - 1;
  localparam [31:0] K_LAST = F_W;
  localparam [K_W-1:0] K_MAX = K_LAST[K_W-1:0];

  // ARITHMETIC WIDTHS
  // The fraction is multiplied in two halves, each with its own product.
  localparam SLOPE_W = POINT_W + 1;
  localparam F_LO_W = F_W / 2;
  localparam F_HI_W = F_W - F_LO_W;
  localparam PROD_LO_W = SLOPE_W + F_LO_W + 1;
  localparam PROD_HI_W = SLOPE_W + F_HI_W + 1;
  localparam SUM_W = POINT_W + F_W + 2;
  localparam WHOLE_W = SUM_W - F_W;
  localparam PASS_W = (IN_W < OUT_W) ? IN_W : OUT_W;
  localparam [OUT_W-1:0] OUT_MAX = {OUT_W{1'b1}};

  input clk;
  input clr_set;
  input [IN_W-1:0] clr_in;
  input clr_read_s1;
  input clr_on_s4;
  output [OUT_W-1:0] clr_out_s5;
  input clr_tbl_even;
  input clr_tbl_odd;
  input clr_tbl_we;
  input clr_tbl_set;
  input [HALF_AW-1:0] clr_tbl_pair;  // point index >> 1
  input [POINT_W-1:0] clr_tbl_wdata;
  output [POINT_W-1:0] clr_tbl_rdata;

  // STAGE 0 SEGMENT AND ADDRESSES
  // Stage numbers count from the curve's own first cycle. The input is
  // shifted left until its top bit, or bit LINEAR_W - 1 below 2^LINEAR_W,
  // reaches the top. Above the segment bits this leaves the fraction
  // f = x mod 2^k scaled to F_W bits, so the last stage shifts by F_W
  // whatever k is.
  reg [K_W-1:0] clr_k;
  reg [K_W-1:0] clr_lead;
  integer bit_index;

  always @* begin
    clr_k = {K_W{1'b0}};
    clr_lead = K_MAX;
    for (bit_index = LINEAR_W; bit_index < IN_W; bit_index = bit_index + 1) begin
      if (clr_in[bit_index]) begin
        clr_k = bit_index[K_W-1:0] - K_OFFSET;
        clr_lead = K_MAX - clr_k;
      end
    end
  end

  wire [IN_W-1:0] clr_norm = clr_in << clr_lead;
  wire [SEG_W-1:0] clr_seg = {clr_k, {STEP_W{1'b0}}} +
      {{(SEG_W - LINEAR_W) {1'b0}}, clr_norm[IN_W-1-:LINEAR_W]};
  wire [HALF_AW-1:0] clr_seg_half = clr_seg[SEG_W-1:1];
  wire [HALF_AW-1:0] clr_seg_up = clr_seg_half + {{(HALF_AW - 1) {1'b0}}, clr_seg[0]};
  wire [F_W-1:0] clr_frac = clr_norm[F_W-1:0];

  reg [RAM_AW-1:0] clr_even_addr_s1;
  reg [RAM_AW-1:0] clr_odd_addr_s1;
  reg clr_seg_odd_s1;
  reg [F_W-1:0] clr_frac_s1;
  reg [PASS_W-1:0] clr_pass_s1;

  always @(posedge clk) begin
    clr_even_addr_s1 <= {clr_set, clr_seg_up};
    clr_odd_addr_s1 <= {clr_set, clr_seg_half};
    clr_seg_odd_s1 <= clr_seg[0];
    clr_frac_s1 <= clr_frac;
    clr_pass_s1 <= clr_in[IN_W-1-:PASS_W];
  end

  // STAGE 1 POINT RAMS
  // The even RAM holds P[2m] and the odd RAM P[2m+1] at address m, so one
  // read of each returns both end points of any segment.
  wire [RAM_AW-1:0] clr_tbl_addr = {clr_tbl_set, clr_tbl_pair};
  wire clr_even_ce = clr_read_s1 || clr_tbl_even;
  wire clr_even_we = clr_tbl_even && clr_tbl_we;
  wire clr_odd_ce = clr_read_s1 || clr_tbl_odd;
  wire clr_odd_we = clr_tbl_odd && clr_tbl_we;
  wire [POINT_W-1:0] clr_even_rdata;
  wire [POINT_W-1:0] clr_odd_rdata;

  ajg_ram_sp #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(POINT_W),
      .MACRO_ALWAYS(1),
      .KEEP_THROUGH_RESET(1)
  ) u_even (
      .clk  (clk),
      .ce   (clr_even_ce),
      .we   (clr_even_we),
      .addr (clr_read_s1 ? clr_even_addr_s1 : clr_tbl_addr),
      .wdata(clr_tbl_wdata),
      .rdata(clr_even_rdata)
  );

  ajg_ram_sp #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(POINT_W),
      .MACRO_ALWAYS(1),
      .KEEP_THROUGH_RESET(1)
  ) u_odd (
      .clk  (clk),
      .ce   (clr_odd_ce),
      .we   (clr_odd_we),
      .addr (clr_read_s1 ? clr_odd_addr_s1 : clr_tbl_addr),
      .wdata(clr_tbl_wdata),
      .rdata(clr_odd_rdata)
  );

  reg clr_seg_odd_s2;
  reg [F_W-1:0] clr_frac_s2;
  reg [PASS_W-1:0] clr_pass_s2;

  always @(posedge clk) begin
    clr_seg_odd_s2 <= clr_seg_odd_s1;
    clr_frac_s2 <= clr_frac_s1;
    clr_pass_s2 <= clr_pass_s1;
  end

  // TABLE READ BACK
  reg clr_tbl_odd_q;

  always @(posedge clk) begin
    if (clr_tbl_even || clr_tbl_odd) begin
      clr_tbl_odd_q <= clr_tbl_odd;
    end
  end

  assign clr_tbl_rdata = clr_tbl_odd_q ? clr_odd_rdata : clr_even_rdata;

  // STAGE 2 END POINTS AND SLOPE
  wire [POINT_W-1:0] clr_low = clr_seg_odd_s2 ? clr_odd_rdata : clr_even_rdata;
  wire [POINT_W-1:0] clr_high = clr_seg_odd_s2 ? clr_even_rdata : clr_odd_rdata;

  reg [POINT_W-1:0] clr_low_s3;
  reg signed [SLOPE_W-1:0] clr_slope_s3;
  reg [F_W-1:0] clr_frac_s3;
  reg [PASS_W-1:0] clr_pass_s3;

  always @(posedge clk) begin
    clr_low_s3   <= clr_low;
    clr_slope_s3 <= $signed({1'b0, clr_high} - {1'b0, clr_low});
    clr_frac_s3  <= clr_frac_s2;
    clr_pass_s3  <= clr_pass_s2;
  end

  // STAGE 3 MULTIPLY
  reg [POINT_W-1:0] clr_low_s4;
  reg signed [PROD_LO_W-1:0] clr_prod_lo_s4;
  reg signed [PROD_HI_W-1:0] clr_prod_hi_s4;
  reg [PASS_W-1:0] clr_pass_s4;

  always @(posedge clk) begin
    clr_low_s4 <= clr_low_s3;
    clr_prod_lo_s4 <= clr_slope_s3 * $signed({1'b0, clr_frac_s3[F_LO_W-1:0]});
    clr_prod_hi_s4 <= clr_slope_s3 * $signed({1'b0, clr_frac_s3[F_W-1:F_LO_W]});
    clr_pass_s4 <= clr_pass_s3;
  end

  // STAGE 4 ADD, SHIFT AND CLIP
  // The result lies between the two end points, so it is never negative and
  // only the top is clipped.
  wire signed [SUM_W-1:0] clr_base = $signed({2'b00, clr_low_s4, {F_W{1'b0}}});
  wire signed [SUM_W-1:0] clr_part_lo = {
    {(SUM_W - PROD_LO_W) {clr_prod_lo_s4[PROD_LO_W-1]}}, clr_prod_lo_s4
  };
  wire signed [SUM_W-1:0] clr_part_hi = {clr_prod_hi_s4, {F_LO_W{1'b0}}};

  // The fraction bits are dropped by the shift.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [SUM_W-1:0] clr_sum = clr_base + clr_part_hi + clr_part_lo;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [WHOLE_W-1:0] clr_whole = clr_sum[SUM_W-1:F_W];
  wire [OUT_W-1:0] clr_curve = (|clr_whole[WHOLE_W-1:OUT_W]) ? OUT_MAX : clr_whole[OUT_W-1:0];

  // The bypass keeps the fraction of full scale: the code moves to the top
  // of the wider output, or loses its low bits to the narrower one.
  wire [OUT_W-1:0] clr_pass;

  generate
    if (OUT_W > PASS_W) begin : g_pass_up
      assign clr_pass = {clr_pass_s4, {(OUT_W - PASS_W) {1'b0}}};
    end else begin : g_pass_down
      assign clr_pass = clr_pass_s4;
    end
  endgenerate

  reg [OUT_W-1:0] clr_out_q;

  always @(posedge clk) begin
    clr_out_q <= clr_on_s4 ? clr_curve : clr_pass;
  end

  assign clr_out_s5 = clr_out_q;

endmodule
