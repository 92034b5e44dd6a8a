// Assertions on the walker's request and band interfaces
module ajg_walk_chk (
    clk,
    rst_n,
    cfg_band_last,
    mon_abort,
    tbuf_bank_free,
    walk_req_valid,
    axr_req_ready,
    walk_req_addr,
    walk_req_len,
    walk_req_bank,
    walk_req_plane,
    walk_req_x,
    walk_req_y,
    walk_req_group,
    walk_req_band,
    walk_req_last,
    walk_band_start,
    walk_band_bank,
    walk_band_band,
    walk_idle,
    walk_state_q,
    walk_settle_q,
    walk_sp_valid_q,
    walk_sp_left_q,
    walk_sp_final,
    walk_out_valid_q
);

  /* verilator lint_off UNUSEDPARAM */
  // Shared constants, most of them unused here
  `include "ajg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [2:0] ST_RUN = 3'd4;
  localparam [2:0] SETTLE_MAX = 3'd5;
  localparam [AJG_COORD_W-1:0] RUN_BEATS_MAX = 13'd1024;  // widest LINEAR row in beats

  input clk;
  input rst_n;
  input [AJG_BAND_W-1:0] cfg_band_last;
  input mon_abort;
  input [1:0] tbuf_bank_free;
  input walk_req_valid;
  input axr_req_ready;
  input [AJG_ADDR_W-1:0] walk_req_addr;
  input [AJG_LEN_W-1:0] walk_req_len;
  input walk_req_bank;
  input walk_req_plane;
  input [AJG_COORD_W-1:0] walk_req_x;
  input [AJG_COORD_W-1:0] walk_req_y;
  input [AJG_GROUP_W-1:0] walk_req_group;
  input [AJG_BAND_W-1:0] walk_req_band;
  input walk_req_last;
  input walk_band_start;
  input walk_band_bank;
  input [AJG_BAND_W-1:0] walk_band_band;
  input walk_idle;
  input [2:0] walk_state_q;
  input [2:0] walk_settle_q;
  input walk_sp_valid_q;
  input [AJG_COORD_W-1:0] walk_sp_left_q;
  input walk_sp_final;
  input walk_out_valid_q;

  wire chk_req_fire = walk_req_valid && axr_req_ready;

  // BAND AND REQUEST ORDER TRACKING
  reg [AJG_BAND_W-1:0] chk_started_q;  // newest band started
  reg chk_started_any_q;
  reg [AJG_BAND_W-1:0] chk_req_band_q;  // band of the newest accepted request
  reg chk_req_open_q;  // that band still expects requests

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_started_q     <= {AJG_BAND_W{1'b0}};
      chk_started_any_q <= 1'b0;
      chk_req_band_q    <= {AJG_BAND_W{1'b0}};
      chk_req_open_q    <= 1'b0;
    end else if (mon_abort) begin
      chk_started_any_q <= 1'b0;
      chk_req_open_q    <= 1'b0;
    end else begin
      if (walk_band_start) begin
        chk_started_q     <= walk_band_band;
        chk_started_any_q <= 1'b1;
      end
      if (chk_req_fire) begin
        chk_req_band_q <= walk_req_band;
        chk_req_open_q <= !walk_req_last;
      end
    end
  end

  // REQUEST HANDSHAKE
  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_req_valid && !axr_req_ready |=> mon_abort || (walk_req_valid &&
      $stable(
      walk_req_addr
  ) && $stable(
      walk_req_len
  ) && $stable(
      walk_req_bank
  ) && $stable(
      walk_req_plane
  ) && $stable(
      walk_req_x
  ) && $stable(
      walk_req_y
  ) && $stable(
      walk_req_group
  ) && $stable(
      walk_req_band
  ) && $stable(
      walk_req_last
  )));

  a_req_quiet_in_abort :
  assert property (@(posedge clk) disable iff (!rst_n) mon_abort |-> !walk_req_valid);

  a_idle_holds_nothing :
  assert property (@(posedge clk) disable iff (!rst_n) walk_idle |-> !walk_req_valid);

  // REQUEST SHAPE
  // The port is 3 bits wide, so the 8-beat limit is checked before truncation.
  a_req_len :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_sp_valid_q && walk_sp_final |-> walk_sp_left_q <= 13'd7);

  a_req_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_req_valid |-> walk_req_addr[4:0] == 5'd0);

  a_req_no_4k_cross :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_req_valid |-> {1'b0, walk_req_addr[11:5]} + {5'd0, walk_req_len} <= 8'd127);

  a_req_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_req_valid |-> walk_req_bank == walk_req_band[0]);

  a_req_luma_only :
  assert property (@(posedge clk) disable iff (!rst_n) walk_req_valid |-> walk_req_plane == 1'b0);

  a_req_band_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_req_valid |-> walk_req_band <= cfg_band_last);

  // REQUEST ORDER
  a_req_band_started :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_req_valid |-> chk_started_any_q &&
      (walk_req_band == chk_started_q || walk_req_band + 1'b1 == chk_started_q));

  a_req_same_band :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_req_fire && chk_req_open_q |-> walk_req_band == chk_req_band_q);

  a_req_next_band :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_req_fire && !chk_req_open_q |->
      walk_req_band == 8'd0 || walk_req_band == chk_req_band_q + 1'b1);

  // BAND START
  a_band_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_band_start |-> tbuf_bank_free[walk_band_bank]);

  a_band_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_band_start |-> walk_band_bank == walk_band_band[0]);

  a_band_first_both_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_band_start && walk_band_band == 8'd0 |-> tbuf_bank_free == 2'b11);

  a_band_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_band_start && walk_band_band != 8'd0 |->
      chk_started_any_q && walk_band_band == chk_started_q + 1'b1);

  a_band_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_band_start |-> walk_band_band <= cfg_band_last);

  a_band_single_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) walk_band_start |=> !walk_band_start);

  // INTERNAL LIMITS
  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n) walk_state_q <= ST_RUN);

  a_settle_limit :
  assert property (@(posedge clk) disable iff (!rst_n) walk_settle_q <= SETTLE_MAX);

  a_run_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_sp_valid_q |-> walk_sp_left_q < RUN_BEATS_MAX);

  a_idle_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_idle |-> !walk_sp_valid_q && !walk_out_valid_q);

  // COVERAGE
  c_req_stall :
  cover property (@(posedge clk) disable iff (!rst_n) walk_req_valid && !axr_req_ready);

  c_split_run :
  cover property (@(posedge clk) disable iff (!rst_n) walk_sp_valid_q && !walk_sp_final);

  c_abort_held :
  cover property (@(posedge clk) disable iff (!rst_n) mon_abort && walk_out_valid_q);

endmodule
