// Handshake, pipeline and conflict checks for ajg_tbw
module ajg_tbw_chk (
    clk,
    rst_n,
    dec_beat_valid,
    tbw_beat_ready,
    dec_beat_data,
    dec_beat_index,
    dec_beat_bank,
    dec_beat_plane,
    dec_beat_x,
    dec_beat_y,
    dec_beat_group,
    dec_beat_layer,
    walk_bank_dx,
    walk_bank_dy,
    tbw_wr_layer,
    tbw_wr_en,
    tbw_wr_addr,
    tbw_beat_done,
    tbw_beat_bank,
    run,
    half,
    two_cycle,
    layer,
    stage_valid,
    stage_bank,
    select_valid,
    select_flat
);

  `include "ajg_defs.vh"

  parameter MAX_LINE = 2160;

  localparam SB_AW = $clog2(2 * MAX_LINE);
  localparam LANES = AJG_SUBBANKS;
  localparam LATENCY = 4;  // accepted beat to tbw_beat_done

  input logic clk;
  input logic rst_n;
  input logic dec_beat_valid;
  input logic tbw_beat_ready;
  input logic [AJG_BEAT_W-1:0] dec_beat_data;
  input logic [AJG_LEN_W-1:0] dec_beat_index;
  input logic dec_beat_bank;
  input logic dec_beat_plane;
  input logic [AJG_COORD_W-1:0] dec_beat_x;
  input logic [AJG_COORD_W-1:0] dec_beat_y;
  input logic [AJG_GROUP_W-1:0] dec_beat_group;
  input logic dec_beat_layer;
  input logic [2*AJG_BANK_SHIFT_W-1:0] walk_bank_dx;
  input logic [2*AJG_BANK_SHIFT_W-1:0] walk_bank_dy;
  input logic tbw_wr_layer;
  input logic [AJG_SUBBANKS-1:0] tbw_wr_en;
  input logic [AJG_SUBBANKS*SB_AW-1:0] tbw_wr_addr;
  input logic tbw_beat_done;
  input logic tbw_beat_bank;
  input logic run;
  input logic half;
  input logic two_cycle;  // of the beat offered
  input logic layer;  // the beat offered is placed as an overlay beat
  input logic [2:0] stage_valid;  // stages 1 to 3
  input logic [2:0] stage_bank;
  input logic select_valid;
  input logic [LANES*AJG_SUBBANKS-1:0] select_flat;

  wire beat_take = dec_beat_valid && tbw_beat_ready;

  // BEAT HANDSHAKE
  a_beat_hold :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      dec_beat_valid && !tbw_beat_ready
  ) |-> dec_beat_valid && $stable(
      dec_beat_data
  ) && $stable(
      dec_beat_index
  ) && $stable(
      dec_beat_bank
  ) && $stable(
      dec_beat_plane
  ) && $stable(
      dec_beat_x
  ) && $stable(
      dec_beat_y
  ) && $stable(
      dec_beat_group
  ) && $stable(
      dec_beat_layer
  ));

  a_ready_reason :
  assert property (@(posedge clk) disable iff (!rst_n)
      !tbw_beat_ready |-> !run || (two_cycle && !half));

  a_second_half :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_beat_valid && run && two_cycle && !half |=> half && tbw_beat_ready);

  // ONE DONE PER BEAT
  // Cycles since reset, so that $past never looks back across a reset
  logic [2:0] settle_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) settle_q <= '0;
    else if (settle_q != LATENCY) settle_q <= settle_q + 1'b1;
  end

  a_done_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
      settle_q == LATENCY |-> tbw_beat_done == $past(
      dec_beat_valid && tbw_beat_ready, LATENCY
  ));

  a_done_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      settle_q == LATENCY && tbw_beat_done |-> tbw_beat_bank == $past(
      dec_beat_bank, LATENCY
  ));

  // LAYER
  // A scatter cycle writes one layer, that of the beat it came from, and a
  // beat is an overlay beat only while the overlay is enabled.
  a_layer_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
      settle_q == LATENCY && (tbw_beat_done || (|tbw_wr_en)) |-> tbw_wr_layer == $past(
      layer, LATENCY
  ));

  a_layer_from_beat :
  assert property (@(posedge clk) disable iff (!rst_n) layer |-> dec_beat_layer);

  // SCATTER CONFLICTS
  genvar s;
  for (s = 0; s < AJG_SUBBANKS; s++) begin : g_sub
    wire [LANES-1:0] lanes_on_sub;
    genvar j;
    for (j = 0; j < LANES; j++) begin : g_lane
      assign lanes_on_sub[j] = select_flat[j*AJG_SUBBANKS+s];
    end

    a_one_lane :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(lanes_on_sub));

    a_addr_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        tbw_wr_en[s] |-> tbw_wr_addr[s*SB_AW+:SB_AW] < 2 * MAX_LINE);
  end

  a_select_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (|select_flat) |-> select_valid);

  // BAND SHIFT
  // The walker loads a bank's shift only while the bank is free, so it holds
  // while any beat of the bank waits at the input or moves through stages 1
  // to 3. The previous values are kept in explicit registers, because the
  // $stable form of this check fired under Verilator in runs that the
  // register form and the event simulator both pass.
  genvar k;
  for (k = 0; k < 2; k++) begin : g_bank
    wire beat_in = dec_beat_valid && dec_beat_bank == k;
    wire staged = |(stage_valid & ~(stage_bank ^{3{k == 1}}));
    wire [2*AJG_BANK_SHIFT_W-1:0] shift = {
      walk_bank_dy[k*AJG_BANK_SHIFT_W+:AJG_BANK_SHIFT_W],
      walk_bank_dx[k*AJG_BANK_SHIFT_W+:AJG_BANK_SHIFT_W]
    };
    logic busy_q;
    logic [2*AJG_BANK_SHIFT_W-1:0] shift_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        busy_q  <= 1'b0;
        shift_q <= '0;
      end else begin
        busy_q  <= beat_in || staged;
        shift_q <= shift;
      end
    end

    a_shift_held :
    assert property (@(posedge clk) disable iff (!rst_n) busy_q |-> shift == shift_q);
  end

  c_two_cycle_beat :
  cover property (@(posedge clk) disable iff (!rst_n) beat_take && two_cycle);

  c_overlay_beat :
  cover property (@(posedge clk) disable iff (!rst_n) beat_take && layer && !two_cycle);

  c_overlay_two_cycle_beat :
  cover property (@(posedge clk) disable iff (!rst_n) beat_take && layer && two_cycle);

endmodule
