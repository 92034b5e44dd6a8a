// Proof harness for block accounting, pass-through and progress in ajg_dec
module ajg_dec_formal (
    input logic clk,
    input logic rst_n,
    input logic [2:0] cfg_fmt,
    input logic [2:0] cfg_ovl_fmt,
    input logic axr_beat_valid,
    input logic [255:0] axr_beat_data,
    input logic [1:0] axr_beat_resp,
    input logic [2:0] axr_beat_index,
    input logic [37:0] axr_beat_desc,
    input logic axr_beat_id,
    input logic axr_beat_comp,
    input logic [3:0] axr_beat_code,
    input logic tbw_beat_ready
);

  localparam IDS = 2;
  localparam PROGRESS = 16;  // cycles a head beat can wait while tbw is ready
  localparam DRAIN = 16;  // cycles the owed beats of a received block can wait while tbw is ready
  localparam PASS_WAIT = 12;  // a pass-through head beat, from the helpers
  localparam CODED_WAIT = 8;  // a compressed head beat, from the helpers
  localparam OWED_WAIT = 4;  // the next owed beat of a received block, from the helpers

  // Bit 0 of y marks the beats of an expanded block (codes 0 to 6), and
  // bit 0 of x the ID of such a block, so that an output beat names its
  // block. Every other descriptor bit is free.
  localparam MARK_CODED = 10;
  localparam MARK_ID = 23;

  logic dec_beat_ready;
  logic dec_beat_valid;
  logic [255:0] dec_beat_data;
  logic [1:0] dec_beat_resp;
  logic [2:0] dec_beat_index;
  logic [37:0] dec_beat_desc;
  logic dec_idle;

  // UNIT
  ajg_dec #(
      .IDS(IDS)
  ) u_dec (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_fmt       (cfg_fmt),
      .cfg_ovl_fmt   (cfg_ovl_fmt),
      .axr_beat_valid(axr_beat_valid),
      .dec_beat_ready(dec_beat_ready),
      .axr_beat_data (axr_beat_data),
      .axr_beat_resp (axr_beat_resp),
      .axr_beat_index(axr_beat_index),
      .axr_beat_bank (axr_beat_desc[37]),
      .axr_beat_plane(axr_beat_desc[36]),
      .axr_beat_x    (axr_beat_desc[35:23]),
      .axr_beat_y    (axr_beat_desc[22:10]),
      .axr_beat_group(axr_beat_desc[9:1]),
      .axr_beat_layer(axr_beat_desc[0]),
      .axr_beat_id   ({2'd0, axr_beat_id}),
      .axr_beat_comp (axr_beat_comp),
      .axr_beat_code (axr_beat_code),
      .axr_beat_band (8'd0),
      .axr_beat_addr (40'd0),
      .axr_beat_old  (1'b0),
      .dec_beat_valid(dec_beat_valid),
      .tbw_beat_ready(tbw_beat_ready),
      .dec_beat_data (dec_beat_data),
      .dec_beat_resp (dec_beat_resp),
      .dec_beat_index(dec_beat_index),
      .dec_beat_bank (dec_beat_desc[37]),
      .dec_beat_plane(dec_beat_desc[36]),
      .dec_beat_x    (dec_beat_desc[35:23]),
      .dec_beat_y    (dec_beat_desc[22:10]),
      .dec_beat_group(dec_beat_desc[9:1]),
      .dec_beat_layer(dec_beat_desc[0]),
      .dec_err_valid (),
      .dec_err_cause (),
      .dec_err_band  (),
      .dec_err_addr  (),
      .dec_err_layer (),
      .dec_err_old   (),
      .dec_idle      (dec_idle)
  );

  // RESET
  // Reset is low in the first cycle only, and ran_q is low in reset and in
  // the cycle after it.
  logic started_q = 1'b0;
  always_ff @(posedge clk) started_q <= 1'b1;
  always_comb begin
    if (!started_q) assume (!rst_n);
    else assume (rst_n);
  end

  logic ran_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ran_q <= 1'b0;
    else ran_q <= 1'b1;
  end

  // BEAT CLASSES
  wire coded = axr_beat_comp && !axr_beat_code[3] && axr_beat_code[2:0] != 3'd7;
  wire take = axr_beat_valid && dec_beat_ready;
  wire take_coded = take && coded;
  wire take_pass = take && !coded;
  wire out = dec_beat_valid && tbw_beat_ready;
  wire out_coded = out && dec_beat_desc[MARK_CODED];
  wire out_pass = out && !dec_beat_desc[MARK_CODED];
  wire out_id = dec_beat_desc[MARK_ID];

  always_comb begin
    if (axr_beat_valid) begin
      assume (axr_beat_desc[MARK_CODED] == coded);
      if (coded) assume (axr_beat_desc[MARK_ID] == axr_beat_id);
    end
  end

  // READ MASTER HEAD
  // A beat stays until it is taken, and the beats of a block come in order
  // on its ID with its code, as the read master's queue returns them.
  logic head_held;
  logic [255:0] held_data;
  logic [1:0] held_resp;
  logic [2:0] held_index;
  logic [37:0] held_desc;
  logic held_id;
  logic held_comp;
  logic [3:0] held_code;
  wire held_coded = held_comp && !held_code[3] && held_code[2:0] != 3'd7;

  logic [IDS-1:0] open;
  logic [2:0] next_index[IDS];
  logic [3:0] open_code[IDS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_held <= 1'b0;
      open <= '0;
      for (int id = 0; id < IDS; id++) next_index[id] <= '0;
    end else begin
      head_held <= axr_beat_valid && !dec_beat_ready;
      if (take_coded) begin
        open[axr_beat_id] <= axr_beat_index != axr_beat_code[2:0];
        next_index[axr_beat_id] <= axr_beat_index + 3'd1;
        open_code[axr_beat_id] <= axr_beat_code;
      end
    end
  end

  always_ff @(posedge clk) begin
    held_data  <= axr_beat_data;
    held_resp  <= axr_beat_resp;
    held_index <= axr_beat_index;
    held_desc  <= axr_beat_desc;
    held_id    <= axr_beat_id;
    held_comp  <= axr_beat_comp;
    held_code  <= axr_beat_code;
  end

  always_comb begin
    if (rst_n && head_held) begin
      assume (axr_beat_valid);
      assume (axr_beat_data == held_data && axr_beat_resp == held_resp);
      assume (axr_beat_index == held_index && axr_beat_desc == held_desc);
      assume (axr_beat_id == held_id && axr_beat_comp == held_comp && axr_beat_code == held_code);
    end
    if (axr_beat_valid) begin
      if (open[axr_beat_id]) begin
        assume (coded && axr_beat_code == open_code[axr_beat_id]);
        assume (axr_beat_index == next_index[axr_beat_id]);
      end else if (coded) begin
        assume (axr_beat_index == 3'd0);
      end
    end
  end

  // OWED BEATS AND ORDER
  // Each ID keeps the descriptors of its last two blocks, indexed by block
  // parity. A block is counted as 8 owed beats from its first beat on.
  logic [3:0] owed[IDS];
  logic [2:0] next_out[IDS];
  logic [IDS-1:0] in_block;  // parity of the next block to start
  logic [IDS-1:0] out_block;  // parity of the block now being sent
  logic [37:0] block_desc[IDS][2];
  logic [IDS-1:0] first_in;
  logic [IDS-1:0] one_out;

  always_comb begin
    for (int id = 0; id < IDS; id++) begin
      first_in[id] = take_coded && axr_beat_id == id && axr_beat_index == 3'd0;
      one_out[id]  = out_coded && out_id == id;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_block  <= '0;
      out_block <= '0;
      for (int id = 0; id < IDS; id++) begin
        owed[id] <= '0;
        next_out[id] <= '0;
      end
    end else begin
      for (int id = 0; id < IDS; id++) begin
        owed[id] <= owed[id] + (first_in[id] ? 4'd8 : 4'd0) - 4'(one_out[id]);
        if (first_in[id]) in_block[id] <= !in_block[id];
        if (one_out[id]) next_out[id] <= next_out[id] + 3'd1;
        if (one_out[id] && next_out[id] == 3'd7) out_block[id] <= !out_block[id];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int id = 0; id < IDS; id++) begin
      if (first_in[id]) block_desc[id][in_block[id]] <= axr_beat_desc;
    end
  end

  // PROGRESS COUNTERS
  logic [4:0] head_wait;
  logic [4:0] drain_wait[IDS];  // an ID whose last block is received and owes beats

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_wait <= '0;
      for (int id = 0; id < IDS; id++) drain_wait[id] <= '0;
    end else begin
      head_wait <= (axr_beat_valid && !dec_beat_ready && tbw_beat_ready) ? head_wait + 5'd1 : 5'd0;
      for (int id = 0; id < IDS; id++) begin
        drain_wait[id] <= (owed[id] != 0 && !open[id] && tbw_beat_ready &&
            !(out_coded && out_id == id)) ? drain_wait[id] + 5'd1 : 5'd0;
      end
    end
  end

  // OUTPUT HELD UNDER A LOW READY
  logic head_held_out;
  logic [255:0] out_data_q;
  logic [1:0] out_resp_q;
  logic [2:0] out_index_q;
  logic [37:0] out_desc_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) head_held_out <= 1'b0;
    else head_held_out <= dec_beat_valid && !tbw_beat_ready;
  end

  always_ff @(posedge clk) begin
    out_data_q  <= dec_beat_data;
    out_resp_q  <= dec_beat_resp;
    out_index_q <= dec_beat_index;
    out_desc_q  <= dec_beat_desc;
  end

  // PROPERTIES
  wire checking = rst_n && started_q;

  always_comb begin
    if (!rst_n || !ran_q) a_no_take_in_reset : assert (!dec_beat_ready);

    if (checking) begin
      // exactly 8 beats a block, in index order, with the first beat's descriptor
      if (out_coded) begin
        a_out_owed : assert (owed[out_id] != 0);
        a_out_order : assert (dec_beat_index == next_out[out_id]);
        a_out_desc : assert (dec_beat_desc == block_desc[out_id][out_block[out_id]]);
      end
      if (take_coded && axr_beat_index == 3'd0)
        a_previous_almost_sent : assert (owed[axr_beat_id] <= 4'd7);

      // pass-through beats leave unchanged in the cycle they are taken
      a_pass_taken_out : assert (take_pass == out_pass);
      if (out_pass) begin
        a_pass_unchanged :
        assert (dec_beat_data == axr_beat_data && dec_beat_resp == axr_beat_resp &&
            dec_beat_index == axr_beat_index && dec_beat_desc == axr_beat_desc);
      end

      // handshake
      if (head_held_out) begin
        a_out_held : assert (dec_beat_valid);
        a_out_stable :
        assert (dec_beat_data == out_data_q && dec_beat_resp == out_resp_q &&
            dec_beat_index == out_index_q && dec_beat_desc == out_desc_q);
      end

      // idle
      if (dec_idle) a_idle : assert (owed[0] == 0 && owed[1] == 0 && open == '0);

      // progress
      a_head_progress : assert (head_wait <= 5'(PROGRESS));
    end
  end

  generate
    for (genvar id = 0; id < IDS; id++) begin : g_id_check
      always_comb begin
        if (checking) begin
          a_two_blocks : assert (5'(owed[id]) + 5'(next_out[id]) <= 5'd16);
          a_drain_progress : assert (drain_wait[id] <= 5'(DRAIN));
        end
      end
    end
  endgenerate

  // UNIT STATE
  localparam ENTRY_DESC = 256;  // FIFO entry is response, index, descriptor and data
  localparam ENTRY_INDEX = 256 + 38;

  wire [3:0] work_k = u_dec.dec_k_w;
  wire [3:0] work_end = u_dec.dec_end_w;
  wire [3:0] work_left = work_end - work_k;
  wire [37:0] work_desc = u_dec.dec_desc_w;
  wire work_id = work_desc[MARK_ID];
  wire stage_valid = u_dec.u_unpack.dec_valid_q;
  wire [2:0] stage_index = u_dec.u_unpack.dec_index_q;
  wire [37:0] stage_desc = u_dec.u_unpack.dec_desc_q;
  wire stage_id = stage_desc[MARK_ID];
  wire [2:0] fifo_count = u_dec.dec_fifo_count_q;
  wire [1:0] fifo_read = u_dec.dec_fifo_rd_q;
  wire [2:0] credit = u_dec.dec_credit_q;
  wire hold_pass = u_dec.dec_hold_pass_q;

  logic [37:0] fifo_desc[4];
  logic [2:0] fifo_index[4];
  logic [3:0] next_k[IDS];
  logic [4:0] header_sum[IDS];
  logic [37:0] open_desc[IDS];

  always_comb begin
    for (int p = 0; p < 4; p++) begin
      fifo_desc[p]  = u_dec.dec_fifo_mem[2'(fifo_read+2'(p))][ENTRY_DESC+:38];
      fifo_index[p] = u_dec.dec_fifo_mem[2'(fifo_read+2'(p))][ENTRY_INDEX+:3];
    end
    for (int id = 0; id < IDS; id++) begin
      next_k[id] = u_dec.dec_next_k_q[id];
      header_sum[id] = u_dec.dec_hdr_q[id][5:1];
      open_desc[id] = u_dec.dec_desc_q[id];
    end
  end

  // Output beats of a block with sum of widths S that are complete once
  // input beat i has arrived: those with (k + 1) S <= 32 (i + 1) - 6.
  function automatic logic [3:0] released(input logic [4:0] sum, input logic [2:0] index);
    released = '0;
    for (int k = 0; k < 8; k++) begin
      if ((k + 1) * int'(sum) + 6 <= 32 * (int'(index) + 1)) released = released + 4'd1;
    end
  endfunction

  // Block of a beat with this many beats of its ID ahead of it, 1 for the
  // block after the one being sent.
  function automatic logic block_of(input logic [2:0] first, input logic [4:0] ahead);
    block_of = 5'(first) + ahead >= 5'd8;
  endfunction

  // BEATS IN FLIGHT
  // The unit sends its beats in the order FIFO, unpack stage, work stage,
  // and then the beats not yet released of each block being received. For
  // each place the scan gives the number of beats of the same ID ahead of
  // it, which fixes the index and block that the place must hold, and the
  // cycles until the first beat of each ID leaves while tbw is ready.
  logic [4:0] fifo_ahead[4];
  logic [4:0] stage_ahead;
  logic [4:0] work_ahead;
  logic [4:0] open_ahead[IDS];
  logic [4:0] in_flight[IDS];
  logic [3:0] wait_left[IDS];

  always_comb begin
    logic [IDS-1:0] found;
    logic entry_id;
    logic [3:0] wait_work;

    found = '0;
    for (int id = 0; id < IDS; id++) begin
      in_flight[id] = '0;
      wait_left[id] = '0;
    end

    for (int p = 0; p < 4; p++) begin
      entry_id = fifo_desc[p][MARK_ID];
      fifo_ahead[p] = in_flight[entry_id];
      if (p < fifo_count) begin
        if (!found[entry_id]) wait_left[entry_id] = 4'(p) + 4'(hold_pass);
        found[entry_id] = 1'b1;
        in_flight[entry_id] = in_flight[entry_id] + 5'd1;
      end
    end

    stage_ahead = in_flight[stage_id];
    if (stage_valid) begin
      if (!found[stage_id]) begin
        wait_left[stage_id] = (fifo_count == 0 && !hold_pass) ? 4'd1 :
            4'(fifo_count) + 4'(hold_pass);
      end
      found[stage_id] = 1'b1;
      in_flight[stage_id] = in_flight[stage_id] + 5'd1;
    end

    // A beat still in the work stage needs two cycles to reach the FIFO.
    work_ahead = in_flight[work_id];
    wait_work  = 4'(fifo_count) + 4'(stage_valid) + 4'(hold_pass);
    if (work_left != 0) begin
      if (!found[work_id]) wait_left[work_id] = (wait_work < 4'd2) ? 4'd2 : wait_work;
      found[work_id] = 1'b1;
      in_flight[work_id] = in_flight[work_id] + 5'(work_left);
    end

    for (int id = 0; id < IDS; id++) begin
      open_ahead[id] = in_flight[id];
      if (open[id]) in_flight[id] = in_flight[id] + 5'd8 - 5'(next_k[id]);
    end
  end

  // HELPERS
  // The h_ assertions tie the per-ID block state, the work stage, the
  // unpack stage, the output FIFO and its credits to the owed beats of the
  // harness, so that the induction closes. The wait helpers give the exact
  // cycles left from each state while tbw stays ready.
  always_comb begin
    if (checking) begin
      h_run : assert (u_dec.dec_run_q == ran_q);
      if (!ran_q) begin
        h_reset_wait : assert (head_wait == 0 && drain_wait[0] == 0 && drain_wait[1] == 0);
        h_reset_empty : assert (fifo_count == 0 && !stage_valid && work_left == 0 && !hold_pass);
      end

      // credits, FIFO and work stage
      h_credit : assert (4'(credit) + 4'(stage_valid) + 4'(fifo_count) == 4'd4);
      h_fifo_count : assert (fifo_count <= 3'd4);
      h_fifo_empty : assert (u_dec.dec_fifo_empty_q == (fifo_count == 0));
      if (fifo_count != 0) h_fifo_head : assert (u_dec.dec_fifo_head_q == u_dec.dec_fifo_mem[fifo_read]);
      h_fifo_pointers : assert (2'(u_dec.dec_fifo_wr_q - fifo_read) == fifo_count[1:0]);
      h_work_range : assert (work_k <= work_end && work_end <= 4'd8);
      if (hold_pass) h_hold_pass : assert (head_held && !held_coded);
      h_open : assert (u_dec.dec_open_q == open);

      if (stage_valid) begin
        h_stage_index : assert (stage_index == next_out[stage_id] + stage_ahead[2:0]);
        h_stage_desc :
        assert (stage_desc ==
            block_desc[stage_id][out_block[stage_id] ^ block_of(next_out[stage_id], stage_ahead)]);
      end

      if (work_left != 0) begin
        h_work_index : assert (work_k[2:0] == next_out[work_id] + work_ahead[2:0]);
        h_work_desc :
        assert (work_desc ==
            block_desc[work_id][out_block[work_id] ^ block_of(next_out[work_id], work_ahead)]);
      end

      // waits
      if (head_wait != 0) begin
        h_head_same : assert (head_held);
        if (held_coded) begin
          h_coded_wait :
          assert (head_wait + ((work_left == 0) ? 5'd0 : 5'(work_left) - 5'd1 + 5'(credit == 0)) <=
              5'(CODED_WAIT));
        end else begin
          h_pass_wait :
          assert (head_wait + 5'(fifo_count) + 5'(stage_valid) + 5'(work_left) <= 5'(PASS_WAIT));
        end
      end
    end
  end

  generate
    for (genvar p = 0; p < 4; p++) begin : g_fifo_check
      wire id = fifo_desc[p][MARK_ID];
      always_comb begin
        if (checking && p < fifo_count) begin
          h_fifo_index : assert (fifo_index[p] == next_out[id] + fifo_ahead[p][2:0]);
          h_fifo_desc :
          assert (fifo_desc[p] ==
              block_desc[id][out_block[id] ^ block_of(next_out[id], fifo_ahead[p])]);
        end
      end
    end

    for (genvar id = 0; id < IDS; id++) begin : g_id_helper
      wire [4:0] blocks = 5'(owed[id]) + 5'(next_out[id]);  // 8 times the blocks with beats owed
      always_comb begin
        if (checking) begin
          h_blocks : assert (blocks == 5'd0 || blocks == 5'd8 || blocks == 5'd16);
          h_parity : assert (in_block[id] == (out_block[id] ^ (blocks == 5'd8)));
          if (owed[id] != 0) begin
            h_live_sent :
            assert (block_desc[id][out_block[id]][MARK_CODED] &&
                block_desc[id][out_block[id]][MARK_ID] == id);
          end
          if (blocks == 5'd16) begin
            h_live_next :
            assert (block_desc[id][!out_block[id]][MARK_CODED] &&
                block_desc[id][!out_block[id]][MARK_ID] == id);
          end
          if (open[id]) begin
            h_open_code : assert (!open_code[id][3] && open_code[id][2:0] != 3'd7);
            h_open_index : assert (next_index[id] != 0 && next_index[id] <= open_code[id][2:0]);
            h_open_released :
            assert (next_k[id] == released(header_sum[id], next_index[id] - 3'd1));
            h_open_next : assert (next_k[id][2:0] == next_out[id] + open_ahead[id][2:0]);
            h_open_desc : assert (open_desc[id] == block_desc[id][!in_block[id]]);
            h_open_live :
            assert (block_desc[id][!in_block[id]][MARK_CODED] &&
                block_desc[id][!in_block[id]][MARK_ID] == id);
          end
          h_owed : assert (5'(owed[id]) == in_flight[id]);
          if (owed[id] != 0 && !open[id]) begin
            h_drain_wait : assert (drain_wait[id] + 5'(wait_left[id]) <= 5'(OWED_WAIT));
          end
        end
      end
    end
  endgenerate

  // REACHABILITY
  always_comb begin
    if (checking) begin
      c_eighth_out : cover (out_coded && dec_beat_index == 3'd7 && next_out[out_id] == 3'd7);
      c_first_while_other_open :
      cover (take_coded && axr_beat_index == 3'd0 && open[!axr_beat_id] && owed[!axr_beat_id] != 0);
      c_coded_held : cover (head_held_out && out_coded);
      c_pass_while_owed : cover (out_pass && (owed[0] != 0 || owed[1] != 0));
      c_code6_last : cover (take_coded && axr_beat_index == 3'd6 && axr_beat_code == 4'd6);
      c_pass_wait_max : cover (take_pass && head_wait == 5'(PASS_WAIT));
      c_coded_wait_max : cover (take_coded && head_wait == 5'(CODED_WAIT));
      c_owed_wait_max : cover (one_out[0] && drain_wait[0] == 5'(OWED_WAIT));
    end
  end

endmodule
