// Per-band shift latch with one pending copy for each bank parity
module ajg_walk_shift (
    clk,
    rst_n,
    cfg_fmt,
    cfg_shift_en,
    cfg_shift_max,
    cfg_shift_dx,
    cfg_shift_dy,
    tgen_shift_latch,
    tgen_shift_pair,
    walk_event_parity,
    walk_shift_take,
    walk_take_parity,
    walk_copy_ready,
    walk_copy_dx,
    walk_copy_dy,
    walk_shift_last_dx,
    walk_shift_last_dy
);

  /* verilator lint_off UNUSEDPARAM */
  // Shared constants, most of them unused here
  `include "ajg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam WIDE_W = AJG_SHIFT_W + 1;  // SHIFT component against the negated maximum
  localparam BANK_W = AJG_BANK_SHIFT_W;

  input clk;
  input rst_n;
  input [2:0] cfg_fmt;
  input cfg_shift_en;
  input [AJG_COORD_W-1:0] cfg_shift_max;
  input [AJG_SHIFT_W-1:0] cfg_shift_dx;
  input [AJG_SHIFT_W-1:0] cfg_shift_dy;
  input tgen_shift_latch;
  input tgen_shift_pair;
  input walk_event_parity;  // bank parity of the band latched
  input walk_shift_take;
  input walk_take_parity;
  output [1:0] walk_copy_ready;
  output [2*BANK_W-1:0] walk_copy_dx;  // [13:0] parity 0, [27:14] parity 1
  output [2*BANK_W-1:0] walk_copy_dy;
  output [AJG_SHIFT_W-1:0] walk_shift_last_dx;
  output [AJG_SHIFT_W-1:0] walk_shift_last_dy;

  // EVENT CAPTURE
  // SHIFT and the settings are taken on the edge that ends the event cycle,
  // so a write completing in that same cycle is left for the next event.
  reg walk_event_q;
  reg walk_event_pair_q;
  reg walk_event_parity_q;
  reg walk_event_en_q;
  reg walk_event_even_q;  // two-plane format, shift rounded to even
  reg [AJG_COORD_W-1:0] walk_event_max_q;
  reg [AJG_SHIFT_W-1:0] walk_event_dx_q;
  reg [AJG_SHIFT_W-1:0] walk_event_dy_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_event_q        <= 1'b0;
      walk_event_pair_q   <= 1'b0;
      walk_event_parity_q <= 1'b0;
      walk_event_en_q     <= 1'b0;
      walk_event_even_q   <= 1'b0;
      walk_event_max_q    <= {AJG_COORD_W{1'b0}};
      walk_event_dx_q     <= {AJG_SHIFT_W{1'b0}};
      walk_event_dy_q     <= {AJG_SHIFT_W{1'b0}};
    end else begin
      walk_event_q <= tgen_shift_latch;
      if (tgen_shift_latch) begin
        walk_event_pair_q   <= tgen_shift_pair;
        walk_event_parity_q <= walk_event_parity;
        walk_event_en_q     <= cfg_shift_en;
        walk_event_even_q   <= cfg_fmt == AJG_FMT_NV12 || cfg_fmt == AJG_FMT_P010;
        walk_event_max_q    <= cfg_shift_max;
        walk_event_dx_q     <= cfg_shift_dx;
        walk_event_dy_q     <= cfg_shift_dy;
      end
    end
  end

  // CLAMP AND ROUND
  wire [WIDE_W-1:0] walk_max_wide = {{(WIDE_W - AJG_COORD_W) {1'b0}}, walk_event_max_q};
  wire [BANK_W-1:0] walk_max_bank = {1'b0, walk_event_max_q};

  function [BANK_W-1:0] walk_limit;
    input [AJG_SHIFT_W-1:0] value;
    input [WIDE_W-1:0] max_wide;
    input [BANK_W-1:0] max_bank;
    input enable;
    input even;
    reg [WIDE_W-1:0] value_wide;
    reg [WIDE_W-1:0] margin;  // value + max, negative below the lower bound
    reg [BANK_W-1:0] clamped;
    begin
      value_wide = {value[AJG_SHIFT_W-1], value};
      margin = value_wide + max_wide;
      if (!value[AJG_SHIFT_W-1] && value_wide > max_wide) clamped = max_bank;
      else if (margin[WIDE_W-1]) clamped = -max_bank;
      else clamped = value[BANK_W-1:0];
      // Toward zero: an odd positive value drops its low bit, an odd
      // negative one adds one.
      if (even && clamped[0] && clamped[BANK_W-1]) clamped = clamped + 1'b1;
      else if (even) clamped[0] = 1'b0;
      walk_limit = enable ? clamped : {BANK_W{1'b0}};
    end
  endfunction

  wire [BANK_W-1:0] walk_limit_dx = walk_limit(
      walk_event_dx_q, walk_max_wide, walk_max_bank, walk_event_en_q, walk_event_even_q
  );
  wire [BANK_W-1:0] walk_limit_dy = walk_limit(
      walk_event_dy_q, walk_max_wide, walk_max_bank, walk_event_en_q, walk_event_even_q
  );

  // PENDING COPIES
  reg walk_ready_q[0:1];
  reg [BANK_W-1:0] walk_copy_dx_q[0:1];
  reg [BANK_W-1:0] walk_copy_dy_q[0:1];
  reg [AJG_SHIFT_W-1:0] walk_last_dx_q;
  reg [AJG_SHIFT_W-1:0] walk_last_dy_q;

  genvar parity;
  generate
    for (parity = 0; parity < 2; parity = parity + 1) begin : g_pending
      wire walk_write = walk_event_q && (walk_event_pair_q || walk_event_parity_q == parity);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          walk_ready_q[parity]   <= 1'b0;
          walk_copy_dx_q[parity] <= {BANK_W{1'b0}};
          walk_copy_dy_q[parity] <= {BANK_W{1'b0}};
        end else if (walk_write) begin
          walk_ready_q[parity]   <= 1'b1;
          walk_copy_dx_q[parity] <= walk_limit_dx;
          walk_copy_dy_q[parity] <= walk_limit_dy;
        end else if (walk_shift_take && walk_take_parity == parity) begin
          walk_ready_q[parity] <= 1'b0;
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_last_dx_q <= {AJG_SHIFT_W{1'b0}};
      walk_last_dy_q <= {AJG_SHIFT_W{1'b0}};
    end else if (walk_event_q) begin
      walk_last_dx_q <= {{(AJG_SHIFT_W - BANK_W) {walk_limit_dx[BANK_W-1]}}, walk_limit_dx};
      walk_last_dy_q <= {{(AJG_SHIFT_W - BANK_W) {walk_limit_dy[BANK_W-1]}}, walk_limit_dy};
    end
  end

  // OUTPUTS
  assign walk_copy_ready = {walk_ready_q[1], walk_ready_q[0]};
  assign walk_copy_dx = {walk_copy_dx_q[1], walk_copy_dx_q[0]};
  assign walk_copy_dy = {walk_copy_dy_q[1], walk_copy_dy_q[0]};
  assign walk_shift_last_dx = walk_last_dx_q;
  assign walk_shift_last_dy = walk_last_dy_q;

endmodule
