// Ownership and beat balance checks kept in step with the tbuf proof
module ajg_tbuf_formal_chk (
    input logic clk,
    input logic rst_n,
    input logic walk_req_valid,
    input logic axr_req_ready,
    input logic walk_req_bank,
    input logic [2:0] walk_req_len,
    input logic walk_req_hdr,
    input logic walk_req_comp,
    input logic tbw_beat_done,
    input logic tbw_beat_bank,
    input logic [1:0] state0,
    input logic [1:0] state1,
    input logic [1:0] ovl_taken,
    input logic [1:0] base_done,
    input logic [12:0] count0,
    input logic [12:0] count1,
    input logic ram_wr_bank,
    input logic [7:0] ram_wr_en,
    input logic ram_rd_bank,
    input logic [7:0] ram_rd_en,
    input logic ram_ovl_rd_bank,
    input logic [7:0] ram_ovl_rd_en
);

  `include "ajg_defs.vh"

  wire [1:0][1:0] state = {state1, state0};
  wire [1:0][AJG_CNT_W-1:0] count = {count1, count0};

  // Beats taken by axr and not yet done by tbw, counted since reset
  logic [1:0][15:0] shadow;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        logic req_hit;
        req_hit = walk_req_valid && axr_req_ready && !walk_req_hdr && walk_req_bank == b;
        shadow[b] <= shadow[b] + (req_hit ? (walk_req_comp ? 16'(AJG_BLOCK_BEATS) :
            16'(walk_req_len) + 16'd1) : 16'd0) -
            16'(tbw_beat_done && tbw_beat_bank == b);
      end
    end
  end

  // OWNERSHIP AT THE RAMS
  a_ram_write_fill :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|ram_wr_en) |-> state[ram_wr_bank] == AJG_BANK_FILL);

  // The index is sampled now and the state in the cycle the read was
  // presented, hence the selects outside $past.
  a_ram_read_owned :
  assert property (@(posedge clk) disable iff (!rst_n) (|ram_rd_en) |-> (ram_rd_bank ? $past(
      state1 == AJG_BANK_READ && !base_done[1]
  ) : $past(
      state0 == AJG_BANK_READ && !base_done[0]
  )));

  a_ram_ovl_read_owned :
  assert property (@(posedge clk) disable iff (!rst_n) (|ram_ovl_rd_en) |-> (ram_ovl_rd_bank ? $past(
      ovl_taken[1] && (state1 == AJG_BANK_FULL || state1 == AJG_BANK_READ)
  ) : $past(
      ovl_taken[0] && (state0 == AJG_BANK_FULL || state0 == AJG_BANK_READ)
  )));

  for (genvar b = 0; b < 2; b++) begin : g_bank
    // BEAT ACCOUNTING
    a_beats_balanced :
    assert property (@(posedge clk) disable iff (!rst_n) 16'(count[b]) == shadow[b]);

    a_count_only_fill :
    assert property (@(posedge clk) disable iff (!rst_n)
        count[b] != 0 |-> state[b] == AJG_BANK_FILL);
  end

endmodule
