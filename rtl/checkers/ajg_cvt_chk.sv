// Conversion pipeline depth and chroma filter checks
module ajg_cvt_chk (
    clk,
    rst_n,
    trd_pix_valid,
    trd_pix_empty,
    cvt_pix_valid,
    cvt_pix_empty,
    cb0_s1,
    cb1_s1,
    cr0_s1,
    cr1_s1,
    cb0_s2,
    cb1_s2,
    cr0_s2,
    cr1_s2
);

  `include "ajg_defs.vh"

  localparam int COMP_W = 10;
  localparam int ELEMENTS = 4;
  localparam int SAMPLES_W = ELEMENTS * COMP_W;

  input logic clk;
  input logic rst_n;
  input logic trd_pix_valid;
  input logic trd_pix_empty;
  input logic cvt_pix_valid;
  input logic cvt_pix_empty;
  input logic [SAMPLES_W-1:0] cb0_s1;
  input logic [SAMPLES_W-1:0] cb1_s1;
  input logic [SAMPLES_W-1:0] cr0_s1;
  input logic [SAMPLES_W-1:0] cr1_s1;
  input logic [COMP_W-1:0] cb0_s2;
  input logic [COMP_W-1:0] cb1_s2;
  input logic [COMP_W-1:0] cr0_s2;
  input logic [COMP_W-1:0] cr1_s2;

  logic [3:0] settle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_q <= '0;
    end else if (settle_q != AJG_CVT_LAT) begin
      settle_q <= settle_q + 1'b1;
    end
  end

  wire settled = (settle_q == AJG_CVT_LAT);

  a_valid_delay :
  assert property (@(posedge clk) disable iff (!rst_n) settled |-> cvt_pix_valid == $past(
      trd_pix_valid, AJG_CVT_LAT
  ));
  a_empty_delay :
  assert property (@(posedge clk) disable iff (!rst_n) settled |-> cvt_pix_empty == $past(
      trd_pix_empty, AJG_CVT_LAT
  ));
  a_empty_valid :
  assert property (@(posedge clk) disable iff (!rst_n) cvt_pix_empty |-> cvt_pix_valid);

  // CHROMA FILTER RANGE
  // The weights sum to the divisor, so an upsampled value never leaves the
  // range of its four samples.
  function automatic logic [2*COMP_W-1:0] bounds(input logic [SAMPLES_W-1:0] samples);
    logic [COMP_W-1:0] low;
    logic [COMP_W-1:0] high;
    low  = samples[0+:COMP_W];
    high = samples[0+:COMP_W];
    for (int e = 1; e < ELEMENTS; e++) begin
      if (samples[e*COMP_W+:COMP_W] < low) low = samples[e*COMP_W+:COMP_W];
      if (samples[e*COMP_W+:COMP_W] > high) high = samples[e*COMP_W+:COMP_W];
    end
    return {high, low};
  endfunction

  function automatic logic inside_bounds(input logic [COMP_W-1:0] value,
                                         input logic [2*COMP_W-1:0] range);
    return value >= range[0+:COMP_W] && value <= range[COMP_W+:COMP_W];
  endfunction

  logic [2*COMP_W-1:0] cb0_range_q;
  logic [2*COMP_W-1:0] cb1_range_q;
  logic [2*COMP_W-1:0] cr0_range_q;
  logic [2*COMP_W-1:0] cr1_range_q;
  logic [1:0] filter_valid_q;  // a pair in stage 1, then in stage 2

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filter_valid_q <= '0;
    end else begin
      filter_valid_q <= {filter_valid_q[0], trd_pix_valid};
    end
  end

  always_ff @(posedge clk) begin
    cb0_range_q <= bounds(cb0_s1);
    cb1_range_q <= bounds(cb1_s1);
    cr0_range_q <= bounds(cr0_s1);
    cr1_range_q <= bounds(cr1_s1);
  end

  logic chroma_in_range;

  always_comb begin
    chroma_in_range = inside_bounds(cb0_s2, cb0_range_q);
    chroma_in_range &= inside_bounds(cb1_s2, cb1_range_q);
    chroma_in_range &= inside_bounds(cr0_s2, cr0_range_q);
    chroma_in_range &= inside_bounds(cr1_s2, cr1_range_q);
  end

  a_chroma_range :
  assert property (@(posedge clk) disable iff (!rst_n) filter_valid_q[1] |-> chroma_in_range)
  else $error("upsampled chroma outside the range of its samples");

endmodule
