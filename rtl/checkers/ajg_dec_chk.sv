// Block accounting and handshake checks for the TILE32C decoder
module ajg_dec_chk #(
    parameter int IDS = 8
) (
    input logic         clk,
    input logic         rst_n,
    input logic         axr_beat_valid,
    input logic         dec_beat_ready,
    input logic [255:0] axr_beat_data,
    input logic [  1:0] axr_beat_resp,
    input logic [  2:0] axr_beat_index,
    input logic [ 37:0] axr_beat_desc,  // bank, plane, x, y, group, layer
    input logic [  2:0] axr_beat_id,
    input logic         dec_beat_valid,
    input logic         tbw_beat_ready,
    input logic [255:0] dec_beat_data,
    input logic [  1:0] dec_beat_resp,
    input logic [  2:0] dec_beat_index,
    input logic [ 37:0] dec_beat_desc,
    input logic         dec_idle,
    input logic         coded,
    input logic         first,
    input logic         last,
    input logic         sel_pass,
    input logic         issue,
    input logic [  3:0] issue_k,
    input logic [  3:0] issue_end,
    input logic [ 37:0] issue_desc,
    input logic         fifo_pop,
    input logic [IDS-1:0] open
);

  localparam int ID_W = (IDS > 1) ? $clog2(IDS) : 1;
  localparam int BLOCK_BEATS = 8;
  localparam int QUEUE = 8;  // issued beats not yet sent, above the pipeline and FIFO depth
  localparam int PROGRESS = 16;  // cycles a head beat can wait while tbw is ready
  localparam int DRAIN = 16;  // cycles an owed beat of a received block can wait while tbw is ready

  logic [  3:0] issued      [IDS];  // beats issued of the block now received on each ID
  logic [ 37:0] captured    [IDS];  // descriptor of that block's first beat
  logic [ID_W-1:0] work_id;
  logic [ID_W-1:0] head_id;
  logic         work_loaded;
  logic [ID_W+40:0] sent_queue[QUEUE];  // ID, index and descriptor, in issue order
  logic [  3:0] pending     [IDS];  // issued beats of each ID not yet sent
  logic [  2:0] next_out    [IDS];
  logic [IDS-1:0] receiving;  // a block is partly received, seen from the head beats
  logic [ID_W-1:0] out_id;
  logic [  3:0] queue_write;
  logic [  3:0] queue_read;
  logic [  3:0] queue_count;
  logic         take_coded;
  logic         decoded_out;

  assign head_id     = axr_beat_id[ID_W-1:0];
  assign take_coded  = axr_beat_valid && dec_beat_ready && coded;
  assign decoded_out = dec_beat_valid && tbw_beat_ready && !sel_pass;
  assign out_id      = sent_queue[queue_read[2:0]][ID_W+40:41];

  // SHADOW OF THE BLOCKS
  // Blocks of one ID are received one after the other, and the decoder
  // takes the next beat of an ID only once the previous one has issued all
  // it released, so the count of issued beats per ID is exact.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int id = 0; id < IDS; id++) begin
        issued[id]   <= 4'(BLOCK_BEATS);
        pending[id]  <= '0;
        next_out[id] <= '0;
      end
      receiving <= '0;
      work_loaded <= 1'b0;
      queue_write <= '0;
      queue_read <= '0;
      queue_count <= '0;
    end else begin
      if (issue) begin
        issued[work_id] <= issued[work_id] + 4'd1;
        sent_queue[queue_write[2:0]] <= {work_id, issue_k[2:0], issue_desc};
        queue_write <= queue_write + 4'd1;
      end

      for (int id = 0; id < IDS; id++) begin
        pending[id] <= pending[id] + 4'(issue && work_id == ID_W'(id)) -
            4'(decoded_out && out_id == ID_W'(id));
        if (decoded_out && out_id == ID_W'(id)) next_out[id] <= next_out[id] + 3'd1;
      end

      // The last beat of a block can issue in the cycle the next block's
      // first beat is taken.
      if (take_coded) begin
        receiving[head_id] <= !last;
        work_id <= head_id;
        work_loaded <= 1'b1;
        if (first) begin
          issued[head_id] <= '0;
          captured[head_id] <= axr_beat_desc;
        end
      end
      if (decoded_out) queue_read <= queue_read + 4'd1;
      queue_count <= queue_count + 4'(issue) - 4'(decoded_out);
    end
  end

  // HANDSHAKE
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    dec_beat_valid && !tbw_beat_ready |=> dec_beat_valid &&
      $stable({dec_beat_data, dec_beat_resp, dec_beat_index, dec_beat_desc}));

  // A random start state lasts until the first edge in reset, so these
  // checks need two edges in reset.
  a_no_take_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !dec_beat_ready);

  a_no_take_after_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n ##1 rst_n |-> !dec_beat_ready);

  // PASS-THROUGH
  a_pass_unchanged :
  assert property (@(posedge clk) disable iff (!rst_n)
    dec_beat_valid && sel_pass |-> axr_beat_valid && !coded &&
      {dec_beat_data, dec_beat_resp, dec_beat_index, dec_beat_desc} ==
      {axr_beat_data, axr_beat_resp, axr_beat_index, axr_beat_desc});

  a_pass_taken_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    axr_beat_valid && !coded |-> dec_beat_ready == (sel_pass && tbw_beat_ready));

  // EIGHT BEATS A BLOCK, IN ORDER
  a_block_complete_before_next :
  assert property (@(posedge clk) disable iff (!rst_n)
    take_coded && first |->
      issued[head_id] + 4'(issue && work_id == head_id) == 4'(BLOCK_BEATS));

  a_issue_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    issue |-> issued[work_id] < 4'(BLOCK_BEATS) && issue_k == issued[work_id]);

  a_issue_descriptor :
  assert property (@(posedge clk) disable iff (!rst_n)
    issue |-> issue_desc == captured[work_id]);

  a_released_issued :
  assert property (@(posedge clk) disable iff (!rst_n)
    work_loaded && issue_k == issue_end |-> issued[work_id] == issue_end);

  a_last_sends_all :
  assert property (@(posedge clk) disable iff (!rst_n)
    take_coded && last |=> issue_end == 4'(BLOCK_BEATS));

  // NOTHING LOST OR DUPLICATED AFTER THE ISSUE
  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count <= 4'(QUEUE));

  a_out_issued :
  assert property (@(posedge clk) disable iff (!rst_n)
    decoded_out |-> queue_count != '0 &&
      {dec_beat_index, dec_beat_desc} == sent_queue[queue_read[2:0]][40:0]);

  a_out_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    decoded_out |-> pending[out_id] != '0 && dec_beat_index == next_out[out_id]);

  a_pop_is_out :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_pop == decoded_out);

  // IDLE
  a_idle_owes_nothing :
  assert property (@(posedge clk) disable iff (!rst_n)
    dec_idle |-> open == '0 && issue_k == issue_end && queue_count == '0);

  generate
    for (genvar id = 0; id < IDS; id++) begin : g_id
      a_idle_blocks_done :
      assert property (@(posedge clk) disable iff (!rst_n)
        dec_idle |-> issued[id] == 4'(BLOCK_BEATS));
    end
  endgenerate

  // PROGRESS
  // With tbw ready, a head beat waits for at most the beats still owed
  // before it, through the pipeline and the FIFO.
  a_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
    (axr_beat_valid && !dec_beat_ready && tbw_beat_ready) [* PROGRESS] |=>
      !(axr_beat_valid && !dec_beat_ready && tbw_beat_ready));

  // An ID whose last block is fully received sends its next owed beat
  // within DRAIN cycles while tbw is ready.
  generate
    for (genvar id = 0; id < IDS; id++) begin : g_drain
      wire [4:0] owed = 5'(pending[id]) + 5'(BLOCK_BEATS) - 5'(issued[id]);
      wire waiting = owed != '0 && !receiving[id] && tbw_beat_ready &&
          !(decoded_out && out_id == ID_W'(id));

      a_two_blocks :
      assert property (@(posedge clk) disable iff (!rst_n) owed + 5'(next_out[id]) <= 5'd16);

      a_drain_progress :
      assert property (@(posedge clk) disable iff (!rst_n) waiting [* DRAIN] |=> !waiting);
    end
  endgenerate

endmodule
