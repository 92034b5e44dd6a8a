// Conversion pipeline depth, chroma filter and un-premultiply checks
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
    cr1_s2,
    premult,
    rgb0_s2,
    rgb1_s2,
    alpha0_s2,
    alpha1_s2,
    rgb0_s5,
    rgb1_s5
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
  input logic premult;
  input logic [AJG_COLOR_W-1:0] rgb0_s2;
  input logic [AJG_COLOR_W-1:0] rgb1_s2;
  input logic [AJG_ALPHA_W-1:0] alpha0_s2;
  input logic [AJG_ALPHA_W-1:0] alpha1_s2;
  input logic [AJG_COLOR_W-1:0] rgb0_s5;
  input logic [AJG_COLOR_W-1:0] rgb1_s5;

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

  // UN-PREMULTIPLY
  // Dividing by an alpha of at most one never lowers a component, and an
  // alpha of zero gives zero. Straight pixels pass unchanged.
  localparam int UNPREMULT_STAGES = 3;

  logic [4:0] rgb_valid_q;  // bit n: a pair in stage n + 1

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rgb_valid_q <= '0;
    end else begin
      rgb_valid_q <= {rgb_valid_q[3:0], trd_pix_valid};
    end
  end

  function automatic logic straight_ok(input logic [AJG_COLOR_W-1:0] stored,
                                       input logic [AJG_ALPHA_W-1:0] alpha,
                                       input logic [AJG_COLOR_W-1:0] straight);
    logic ok;
    ok = 1'b1;
    for (int c = 0; c < 3; c++) begin
      if (alpha[AJG_ALPHA_W-1-:8] == '0) ok &= straight[c*COMP_W+:COMP_W] == '0;
      else ok &= straight[c*COMP_W+:COMP_W] >= stored[c*COMP_W+:COMP_W];
    end
    return ok;
  endfunction

  a_unpremult_range :
  assert property (@(posedge clk) disable iff (!rst_n) rgb_valid_q[4] && premult |->
      straight_ok($past(rgb0_s2, UNPREMULT_STAGES), $past(alpha0_s2, UNPREMULT_STAGES), rgb0_s5) &&
      straight_ok($past(rgb1_s2, UNPREMULT_STAGES), $past(alpha1_s2, UNPREMULT_STAGES), rgb1_s5))
  else $error("un-premultiplied component below its stored value");
  a_straight_pass :
  assert property (@(posedge clk) disable iff (!rst_n) rgb_valid_q[4] && !premult |->
      rgb0_s5 == $past(rgb0_s2, UNPREMULT_STAGES) && rgb1_s5 == $past(rgb1_s2, UNPREMULT_STAGES));

endmodule
