// Proof harness for tag use and beat descriptors in ajg_axr
module ajg_axr_formal (
    input logic clk,
    input logic rst_n,
    input logic walk_req_valid,
    input logic [2:0] walk_req_len,
    input logic walk_req_layer,
    input logic watch_request,
    input logic [5:0] tag_pick,
    input logic tgen_frame_start,
    input logic axi_arready,
    input logic axi_rvalid,
    input logic [2:0] axi_rid,
    input logic [1:0] axi_rresp,
    input logic axi_rlast,
    input logic dec_beat_ready
);

  localparam IDS = 8;
  localparam SLOTS = 8;
  localparam QUEUE = 16;  // beats between the R handshake and tbw, with room to spare

  logic axr_req_ready;
  logic axi_arvalid;
  logic [2:0] axi_arid;
  logic [7:0] axi_arlen;
  logic axi_rready;
  logic axr_beat_valid;
  logic [2:0] axr_beat_index;
  logic axr_beat_bank;
  logic axr_beat_layer;
  logic axr_err_valid;
  logic axr_err_old;
  logic axr_err_layer;

  // The layer is free and every other descriptor field except the bank is
  // held constant. The bank marks the one watched read. The unit moves
  // descriptors without looking at them, so one marked read stands for any
  // read. Header reads, which leave for the walker instead, are left to the
  // unit testbench and the bound checker.
  wire walk_req_bank;

  // UNIT
  ajg_axr u_axr (
      .clk             (clk),
      .rst_n           (rst_n),
      .walk_req_valid  (walk_req_valid),
      .axr_req_ready   (axr_req_ready),
      .walk_req_addr   (40'd0),
      .walk_req_len    (walk_req_len),
      .walk_req_bank   (walk_req_bank),
      .walk_req_plane  (1'b0),
      .walk_req_x      (13'd0),
      .walk_req_y      (13'd0),
      .walk_req_group  (9'd0),
      .walk_req_band   (8'd0),
      .walk_req_layer  (walk_req_layer),
      .walk_req_hdr    (1'b0),
      .walk_req_comp   (1'b0),
      .walk_req_code   (4'd7),
      .tgen_frame_start(tgen_frame_start),
      .mon_qos         (4'd0),
      .axi_arvalid     (axi_arvalid),
      .axi_arready     (axi_arready),
      .axi_araddr      (),
      .axi_arid        (axi_arid),
      .axi_arlen       (axi_arlen),
      .axi_arsize      (),
      .axi_arburst     (),
      .axi_arlock      (),
      .axi_arcache     (),
      .axi_arprot      (),
      .axi_arqos       (),
      .axi_rvalid      (axi_rvalid),
      .axi_rready      (axi_rready),
      .axi_rid         (axi_rid),
      .axi_rdata       (256'd0),
      .axi_rresp       (axi_rresp),
      .axi_rlast       (axi_rlast),
      .axr_beat_valid  (axr_beat_valid),
      .dec_beat_ready  (dec_beat_ready),
      .axr_beat_data   (),
      .axr_beat_resp   (),
      .axr_beat_index  (axr_beat_index),
      .axr_beat_bank   (axr_beat_bank),
      .axr_beat_plane  (),
      .axr_beat_x      (),
      .axr_beat_y      (),
      .axr_beat_group  (),
      .axr_beat_layer  (axr_beat_layer),
      .axr_err_valid   (axr_err_valid),
      .axr_err_addr    (),
      .axr_err_resp    (),
      .axr_err_band    (),
      .axr_err_old     (axr_err_old),
      .axr_err_layer   (axr_err_layer),
      .axr_idle        ()
  );

  // UNIT STATE
  wire acc_valid = u_axr.axr_acc_valid_s1;
  wire [5:0] acc_tag = u_axr.axr_acc_tag_s1;
  wire lookup_valid = u_axr.axr_valid_s1;
  wire [5:0] lookup_tag = u_axr.axr_tag_s1;
  wire release_valid = u_axr.axr_release_s1;
  wire [IDS*4-1:0] ring_count = u_axr.axr_count;

  logic started_q = 1'b0;
  always_ff @(posedge clk) started_q <= 1'b1;
  always_comb if (!started_q) assume (!rst_n);

  wire req_fire = walk_req_valid && axr_req_ready;
  wire ar_fire = axi_arvalid && axi_arready;
  wire r_fire = axi_rvalid && axi_rready;
  wire beat_take = axr_beat_valid && dec_beat_ready;

  // SLAVE MODEL
  // Reads sent on AR and not yet ended by RLAST, and the beat count within
  // the burst now returning on each ID.
  logic [IDS-1:0][3:0] open_reads;
  logic [IDS-1:0][2:0] burst_beat;
  logic [3:0] requests_waiting;  // accepted and not yet sent on AR

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_reads <= '0;
      burst_beat <= '0;
      requests_waiting <= '0;
    end else begin
      for (int id = 0; id < IDS; id++) begin
        open_reads[id] <= open_reads[id] + 4'(ar_fire && axi_arid == id) -
            4'(r_fire && axi_rlast && axi_rid == id);
        if (r_fire && axi_rid == id) burst_beat[id] <= axi_rlast ? 3'd0 : burst_beat[id] + 3'd1;
      end
      requests_waiting <= requests_waiting + 4'(req_fire) - 4'(ar_fire);
    end
  end

  // Per-ID order: a beat returns only on an ID with an open read.
  always_comb if (rst_n && axi_rvalid) assume (open_reads[axi_rid] != 0);

  // WATCHED READ
  localparam [1:0] WATCH_IDLE = 2'd0;
  localparam [1:0] WATCH_QUEUED = 2'd1;  // accepted, not yet on AR
  localparam [1:0] WATCH_ISSUED = 2'd2;  // on AR, beats returning
  localparam [1:0] WATCH_RETURNED = 2'd3;  // RLAST taken

  logic [1:0] watch_state;
  logic watch_new;  // cycle after the acceptance
  logic [2:0] watch_len;
  logic watch_layer;
  logic [5:0] watch_tag;
  logic [2:0] watch_id;
  logic [3:0] watch_ar_ahead;  // accepted requests still to go on AR before it
  logic [3:0] watch_r_ahead;  // open reads on its ID that return before it
  logic [2:0] watch_beats;

  wire watch_take = req_fire && watch_request && watch_state == WATCH_IDLE;
  assign walk_req_bank = watch_take;

  wire watch_ar = watch_state == WATCH_QUEUED && ar_fire && watch_ar_ahead == 0;
  wire watch_r_turn = watch_state == WATCH_ISSUED && axi_rid == watch_id && watch_r_ahead == 0;
  wire watch_beat = r_fire && watch_r_turn;
  wire watch_live = watch_state == WATCH_QUEUED || watch_state == WATCH_ISSUED;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_state <= WATCH_IDLE;
      watch_new <= 1'b0;
      watch_len <= '0;
      watch_layer <= 1'b0;
      watch_tag <= '0;
      watch_id <= '0;
      watch_ar_ahead <= '0;
      watch_r_ahead <= '0;
      watch_beats <= '0;
    end else begin
      watch_new <= watch_take;
      if (watch_take) begin
        watch_state <= WATCH_QUEUED;
        watch_len <= walk_req_len;
        watch_layer <= walk_req_layer;
        watch_ar_ahead <= requests_waiting - 4'(ar_fire);
        watch_beats <= '0;
      end

      if (watch_new) watch_tag <= acc_tag;

      if (watch_state == WATCH_QUEUED && ar_fire) begin
        if (watch_ar_ahead == 0) begin
          watch_state <= WATCH_ISSUED;
          watch_id <= axi_arid;
          watch_r_ahead <= open_reads[axi_arid] - 4'(r_fire && axi_rlast && axi_rid == axi_arid);
        end else begin
          watch_ar_ahead <= watch_ar_ahead - 1'b1;
        end
      end

      if (watch_state == WATCH_ISSUED && r_fire && axi_rid == watch_id) begin
        if (watch_r_ahead != 0) begin
          if (axi_rlast) watch_r_ahead <= watch_r_ahead - 1'b1;
        end else begin
          watch_beats <= watch_beats + 1'b1;
          if (axi_rlast) watch_state <= WATCH_RETURNED;
        end
      end
    end
  end

  // The watched burst returns exactly ARLEN + 1 beats.
  always_comb begin
    if (rst_n && axi_rvalid && watch_r_turn) assume (axi_rlast == (watch_beats == watch_len));
  end

  // BEATS ON THEIR WAY TO TBW
  logic [QUEUE-1:0][3:0] queue_beat;  // {watched, index}
  logic [3:0] queue_write;
  logic [3:0] queue_read;
  logic [4:0] queue_count;
  wire [3:0] queue_head = queue_beat[queue_read];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_write <= '0;
      queue_read  <= '0;
      queue_count <= '0;
    end else begin
      queue_write <= queue_write + 4'(r_fire);
      queue_read  <= queue_read + 4'(beat_take);
      queue_count <= queue_count + 5'(r_fire) - 5'(beat_take);
    end
  end

  always_ff @(posedge clk) begin
    if (r_fire) queue_beat[queue_write] <= {watch_beat, burst_beat[axi_rid]};
  end

  // LOOKUPS OF THE WATCHED READ
  logic [1:0] watch_beat_d;
  logic [1:0] watch_last_d;
  logic [1:0] other_beat_d;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_beat_d <= '0;
      watch_last_d <= '0;
      other_beat_d <= '0;
    end else begin
      watch_beat_d <= {watch_beat_d[0], watch_beat};
      watch_last_d <= {watch_last_d[0], watch_beat && axi_rlast};
      other_beat_d <= {other_beat_d[0], r_fire && !watch_beat && watch_live && !watch_new};
    end
  end

  // OLD FRAME
  // A frame start in or after the acceptance cycle of the watched read makes
  // its beats from that cycle on old. The unit marks the tag two cycles late.
  wire watch_start = tgen_frame_start && (watch_take || watch_live);
  logic watch_old;  // a frame start since the acceptance, this cycle excluded
  logic watch_marked;  // the same, two cycles late
  logic [1:0] start_d;
  logic [1:0] watch_start_d;
  logic [2:0] watch_err_d;
  logic [2:0] watch_err_old_d;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_old <= 1'b0;
      watch_marked <= 1'b0;
      start_d <= '0;
      watch_start_d <= '0;
      watch_err_d <= '0;
      watch_err_old_d <= '0;
    end else begin
      watch_old <= watch_old || watch_start;
      watch_marked <= watch_marked || watch_start_d[1];
      start_d <= {start_d[0], tgen_frame_start};
      watch_start_d <= {watch_start_d[0], watch_start};
      watch_err_d <= {watch_err_d[1:0], watch_beat && axi_rresp[1]};
      watch_err_old_d <= {
        watch_err_old_d[1:0], watch_beat && axi_rresp[1] && (watch_old || tgen_frame_start)
      };
    end
  end

  // ANY ONE TAG
  logic [5:0] tag;
  always_ff @(posedge clk) if (!started_q) tag <= tag_pick;
  logic tag_in_flight;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) tag_in_flight <= 1'b0;
    else if (acc_valid && acc_tag == tag) tag_in_flight <= 1'b1;
    else if (release_valid && lookup_tag == tag) tag_in_flight <= 1'b0;
  end

  // CHECKS
  always_comb begin
    if (rst_n) begin
      if (ar_fire) a_ar_from_request : assert (requests_waiting != 0);
      if (acc_valid && acc_tag == tag) a_tag_free : assert (!tag_in_flight);
      if (lookup_valid && lookup_tag == tag) a_tag_live : assert (tag_in_flight);
      if (release_valid) a_release_lookup : assert (lookup_valid);

      if (watch_new) a_watch_tagged : assert (acc_valid);
      if (watch_live && !watch_new && acc_valid) a_watch_tag_kept : assert (acc_tag != watch_tag);
      if (watch_ar) a_watch_ar_len : assert (axi_arlen == 8'(watch_len));
      if (watch_ar) a_watch_ar_id : assert (axi_arid == watch_tag[5:3]);
      if (watch_beat_d[1]) a_watch_lookup : assert (lookup_valid && lookup_tag == watch_tag);
      if (other_beat_d[1]) a_other_lookup : assert (lookup_valid && lookup_tag != watch_tag);

      if (r_fire && !beat_take) a_queue_room : assert (queue_count < QUEUE);
      if (beat_take) a_beat_returned : assert (queue_count != 0);
      if (beat_take) a_beat_descriptor : assert (axr_beat_bank == queue_head[3]);
      if (beat_take) a_beat_index : assert (axr_beat_index == queue_head[2:0]);
      if (beat_take && queue_head[3]) a_watch_beat_layer : assert (axr_beat_layer == watch_layer);
      if (watch_err_d[2]) a_watch_err_layer : assert (axr_err_layer == watch_layer);
      if (watch_err_d[2])
        a_watch_err_old : assert (axr_err_valid && axr_err_old == watch_err_old_d[2]);
      if (!axr_err_valid) a_old_pulse : assert (!axr_err_old);
    end
  end

  // REACHABILITY
  always_comb begin
    if (rst_n) begin
      c_watch_last_taken :
      cover (beat_take && queue_head[3] && queue_head[2:0] == watch_len && watch_len == 3'd1);
      c_out_of_order :
      cover (watch_state == WATCH_ISSUED && r_fire && axi_rid != watch_id && watch_beats != 0);
      c_watch_err_old : cover (watch_err_d[2] && watch_err_old_d[2]);
      c_watch_err_new : cover (watch_err_d[2] && !watch_err_old_d[2] && watch_old);
      c_watch_overlay : cover (beat_take && queue_head[3] && axr_beat_layer);
      c_watch_err_overlay : cover (watch_err_d[2] && axr_err_layer);
    end
  end

  for (genvar id = 0; id < IDS; id++) begin : g_ring
    always_comb begin
      if (rst_n) a_ring_count : assert (ring_count[id*4+:4] <= SLOTS);
    end
  end

  // INDUCTION HELPERS
  // These tie the unit's rings, queues and tag storage to the models above,
  // so that the checks become inductive. They are proved like the checks.
  localparam AR_ID_LSB = 43;  // AR queue entry {id, address, length}
  localparam DESC_BANK_BIT = 36;  // descriptor {length, layer, bank, plane, x, y, group}
  localparam DESC_LAYER_BIT = 37;
  localparam DESC_HDR_BIT = 46;
  localparam OUT_BANK_BIT = 297;  // beat queue entry {position, index, response, data}
  localparam OUT_LAYER_BIT = 298;
  localparam OUT_INDEX_LSB = 258;

  wire [1:0] ar_read_ptr = u_axr.axr_ar_rd_ptr_q;
  wire [2:0] ar_count = u_axr.axr_ar_count_q;
  wire ar_reg_valid = u_axr.axr_arvalid_q;
  wire [2:0] ar_reg_id = u_axr.axr_arid_q;
  wire s0_valid = u_axr.axr_valid_s0;
  wire [2:0] s0_id = u_axr.axr_id_s0;
  wire s0_last = u_axr.axr_last_s0;
  wire s1_last = u_axr.axr_last_s1;
  wire [2:0] s1_index = u_axr.axr_index_s1;
  wire s2_valid = u_axr.axr_valid_s2;
  wire s2_bank = u_axr.axr_desc_s2[DESC_BANK_BIT];
  wire s2_layer = u_axr.axr_desc_s2[DESC_LAYER_BIT];
  wire [2:0] s2_index = u_axr.axr_index_s2;
  wire [3:0] out_count = u_axr.axr_out_count_q;
  wire [2:0] out_read = u_axr.axr_out_rd_ptr_q;
  wire [2:0] out_write = u_axr.axr_out_wr_ptr_q;
  wire [3:0] credit = u_axr.axr_rcredit_q;
  wire watch_owned = (watch_live && !watch_new) || (|watch_last_d);

  // RREADY and the AR room flag are registered, so they follow the counts
  // from the second cycle after reset.
  logic settled;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) settled <= 1'b0;
    else settled <= 1'b1;
  end

  logic [IDS-1:0][3:0] count_q;
  logic [IDS-1:0][2:0] tail_q;
  logic [IDS-1:0][2:0] head_q;
  logic [IDS-1:0][2:0] index_q;
  logic [IDS-1:0][2:0] head_now;  // head less a last beat already counted off it
  logic [IDS-1:0][4:0] expected_count;
  logic [3:0][2:0] ar_entry_id;
  logic [3:0][2:0] ar_entry_len;

  for (genvar id = 0; id < IDS; id++) begin : g_ring_state
    assign count_q[id] = u_axr.g_ring[id].axr_count_q;
    assign tail_q[id]  = u_axr.g_ring[id].axr_tail_q;
    assign head_q[id]  = u_axr.g_ring[id].axr_head_q;
    assign index_q[id] = u_axr.g_ring[id].axr_index_q;
  end

  for (genvar k = 0; k < 4; k++) begin : g_ar_entry
    wire [45:0] entry = u_axr.axr_ar_mem[2'(ar_read_ptr+k)];
    assign ar_entry_id[k]  = entry[AR_ID_LSB+:3];
    assign ar_entry_len[k] = entry[2:0];
  end

  always_comb begin
    for (int id = 0; id < IDS; id++) begin
      logic [4:0] waiting;
      waiting = 5'(acc_valid && acc_tag[5:3] == id) + 5'(ar_reg_valid && ar_reg_id == id);
      for (int k = 0; k < 4; k++) waiting += 5'(k < ar_count && ar_entry_id[k] == id);
      expected_count[id] = waiting + 5'(open_reads[id]) + 5'(s0_valid && s0_last && s0_id == id) +
          5'(lookup_valid && s1_last && lookup_tag[5:3] == id);
      head_now[id] = head_q[id] - 3'(lookup_valid && s1_last && lookup_tag[5:3] == id);
    end
  end

  // The watched tag is still in stage 1 in the cycle after the acceptance.
  wire  [5:0] watch_tag_next = watch_new ? acc_tag : watch_tag;
  logic [2:0] watch_same_ahead;  // reads of its ID ahead of it on the AR path
  always_comb begin
    watch_same_ahead = 3'(ar_reg_valid && ar_reg_id == watch_tag_next[5:3] && watch_ar_ahead != 0);
    for (int k = 0; k < 4; k++) begin
      if (4'(k) + 4'(ar_reg_valid) < watch_ar_ahead && ar_entry_id[k] == watch_tag_next[5:3])
        watch_same_ahead += 3'd1;
    end
  end

  function automatic logic in_window(input logic [5:0] t, input logic [2:0] first,
                                     input logic [3:0] count);
    return 4'(3'(t[2:0] - first)) < count;
  endfunction

  always_comb begin
    if (rst_n) begin
      h_ar_pending : assert (u_axr.axr_ar_pending_q == 3'(acc_valid) + ar_count + 3'(ar_reg_valid));
      h_ar_waiting : assert (4'(u_axr.axr_ar_pending_q) == requests_waiting);
      h_ar_count : assert (ar_count <= 4);
      h_ar_pointers : assert (u_axr.axr_ar_wr_ptr_q == 2'(ar_read_ptr + ar_count));
      if (settled) h_ar_room : assert (u_axr.axr_ar_room_q == (u_axr.axr_ar_pending_q < 5));
      if (!settled) h_reset_shut : assert (!u_axr.axr_ar_room_q && !axi_rready);
      if (acc_valid) h_acc_tail : assert (acc_tag[2:0] == tail_q[acc_tag[5:3]] - 3'd1);
      h_tag_window :
      assert ((tag_in_flight || (acc_valid && acc_tag == tag)) == in_window(
          tag, head_now[tag[5:3]], count_q[tag[5:3]]
      ));
      if (lookup_valid) h_lookup_head : assert (lookup_tag[2:0] == head_now[lookup_tag[5:3]]);
      if (lookup_valid && !s1_last)
        h_lookup_open :
        assert (open_reads[lookup_tag[5:3]] +
                                4'(s0_valid && s0_last && s0_id == lookup_tag[5:3]) != 0);
      if (s0_valid && !s0_last) h_s0_open : assert (open_reads[s0_id] != 0);

      // Watched read on its way to AR
      if (watch_new) h_watch_new : assert (watch_ar_ahead == 4'(ar_reg_valid) + 4'(ar_count));
      if (watch_state == WATCH_QUEUED && !watch_new) begin
        h_watch_queued : assert (watch_ar_ahead < 4'(ar_reg_valid) + 4'(ar_count));
        if (ar_reg_valid && watch_ar_ahead == 0) begin
          h_watch_ar_reg : assert (ar_reg_id == watch_tag[5:3] && u_axr.axr_arlen_q == watch_len);
        end else begin
          h_watch_ar_queue :
          assert (
              ar_entry_id[2'(watch_ar_ahead - 4'(ar_reg_valid))] == watch_tag[5:3] &&
              ar_entry_len[2'(watch_ar_ahead - 4'(ar_reg_valid))] == watch_len);
        end
      end

      if (watch_state == WATCH_QUEUED) begin
        h_watch_queued_slot :
        assert (watch_tag_next[2:0] == head_q[watch_tag_next[5:3]] +
            3'(s0_valid && s0_last && s0_id == watch_tag_next[5:3]) +
            3'(open_reads[watch_tag_next[5:3]]) + watch_same_ahead);
      end

      // Watched read returning
      if (watch_state == WATCH_QUEUED || (watch_state == WATCH_ISSUED && watch_r_ahead != 0))
        h_watch_no_beats : assert (watch_beats == 0);
      if (watch_state == WATCH_ISSUED) begin
        h_watch_id : assert (watch_id == watch_tag[5:3]);
        h_watch_open : assert (watch_r_ahead < open_reads[watch_id]);
        h_watch_slot :
        assert (watch_tag[2:0] == head_q[watch_id] +
                               3'(s0_valid && s0_last && s0_id == watch_id) + 3'(watch_r_ahead));
        h_watch_beats : assert (watch_beats <= watch_len);
        if (watch_r_ahead == 0) h_watch_index : assert (burst_beat[watch_id] == watch_beats);
      end
      if (watch_last_d[0])
        h_watch_last_s0 :
        assert (watch_tag[2:0] == head_q[watch_tag[5:3]] && s0_valid && s0_last &&
                s0_id == watch_tag[5:3]);
      if (watch_last_d[1])
        h_watch_last_s1 :
        assert (watch_tag[2:0] == head_now[watch_tag[5:3]] && lookup_valid && s1_last &&
                lookup_tag == watch_tag);
      if (watch_owned)
        h_watch_window :
        assert (in_window(watch_tag, head_now[watch_tag[5:3]], count_q[watch_tag[5:3]]));
      h_acc_data : assert (!u_axr.axr_acc_desc_s1[DESC_HDR_BIT]);
      if (s2_valid) h_s2_data : assert (!u_axr.axr_desc_s2[DESC_HDR_BIT]);
      if (lookup_valid) h_s1_data : assert (!u_axr.axr_desc_mem[lookup_tag][DESC_HDR_BIT]);
      if (acc_valid) h_acc_marker : assert (u_axr.axr_acc_desc_s1[DESC_BANK_BIT] == watch_new);
      if (watch_new) h_acc_layer : assert (u_axr.axr_acc_desc_s1[DESC_LAYER_BIT] == watch_layer);

      // Old marks
      h_mark_pipe : assert (u_axr.axr_mark_q == start_d);
      h_watch_old : assert (watch_old == (watch_marked || (|watch_start_d)));
      if (watch_state == WATCH_IDLE)
        h_watch_idle_marks : assert (!watch_old && !watch_marked && watch_start_d == 0);
      if (watch_new) h_watch_new_marks : assert (!watch_marked && !watch_start_d[1]);
      if (watch_live) h_watch_start_d0 : assert (watch_start_d[0] == start_d[0]);
      if (watch_owned) h_watch_start_d1 : assert (watch_start_d[1] == start_d[1]);
      if (watch_err_d[0])
        h_watch_err_s0 : assert (watch_beat_d[0] && s0_valid && u_axr.axr_resp_s0[1]);
      if (watch_err_d[1]) begin
        h_watch_err_s1 : assert (watch_beat_d[1] && u_axr.axr_resp_s1[1]);
        h_watch_err_old_s1 : assert (watch_err_old_d[1] == (watch_marked || start_d[1]));
      end
      if (!watch_err_d[1]) h_watch_err_old_clear : assert (!watch_err_old_d[1]);
      if (watch_owned) h_watch_marked : assert (u_axr.axr_old_q[watch_tag] == watch_marked);

      // Beats between the R handshake and tbw
      h_queue_count :
      assert (5'(queue_count) == 5'(out_count) + 5'(s2_valid) + 5'(lookup_valid) + 5'(s0_valid));
      h_queue_pointers : assert (queue_write == 4'(queue_read + 4'(queue_count)));
      h_credit : assert (5'(credit) == queue_count);
      h_credit_max : assert (credit <= 8);
      if (settled) h_ready : assert (axi_rready == (credit < 8));
      h_out_pointers : assert (out_write == 3'(out_read + 3'(out_count)));
      h_out_count : assert (out_count <= 8);
      if (s2_valid)
        h_s2_beat : assert ({s2_bank, s2_index} == queue_beat[4'(queue_read+out_count)]);
      if (s2_valid && s2_bank) begin
        h_s2_watched : assert (watch_state == WATCH_ISSUED || watch_state == WATCH_RETURNED);
        h_s2_layer : assert (s2_layer == watch_layer);
      end
      if (lookup_valid)
        h_s1_beat :
        assert (
          {u_axr.axr_desc_mem[lookup_tag][DESC_BANK_BIT], s1_index} ==
          queue_beat[4'(queue_read + out_count + 4'(s2_valid))]);
      if (s0_valid)
        h_s0_beat :
        assert (
          {watch_owned && {s0_id, head_q[s0_id]} == watch_tag, index_q[s0_id]} ==
          queue_beat[4'(queue_read + out_count + 4'(s2_valid) + 4'(lookup_valid))]);
    end
  end

  for (genvar id = 0; id < IDS; id++) begin : g_ring_helpers
    always_comb begin
      if (rst_n) begin
        h_ring_count : assert (5'(count_q[id]) == expected_count[id]);
        h_ring_tail : assert (tail_q[id] == head_now[id] + 3'(count_q[id]));
        if (open_reads[id] == 0) h_burst_idle : assert (burst_beat[id] == 0);
        if (s0_valid && s0_id == id)
          h_index_s0 :
          assert (burst_beat[id] == (s0_last ? 3'd0 : index_q[id] + 3'd1));
          else h_index : assert (burst_beat[id] == index_q[id]);
      end
    end
  end

  // The ID order is a strict total order, so one free ID is always oldest.
  wire [27:0] older = u_axr.axr_older_q;

  function automatic logic issued_before(input int a, input int b);
    if (a < b) return older[a*(2*IDS-a-1)/2+b-a-1];
    else return !older[b*(2*IDS-b-1)/2+a-b-1];
  endfunction

  for (genvar a = 0; a < IDS; a++) begin : g_order_a
    for (genvar b = 0; b < IDS; b++) begin : g_order_b
      for (genvar c = 0; c < IDS; c++) begin : g_order_c
        if (a != b && b != c && a != c) begin : g_triple
          always_comb begin
            if (rst_n && issued_before(a, b) && issued_before(b, c))
              h_order : assert (issued_before(a, c));
          end
        end
      end
    end
  end

  // The head register holds the entry at the read pointer from the first
  // clock edge on.
  always_comb begin
    if (settled) h_out_head : assert (u_axr.axr_out_head_q == u_axr.axr_out_mem[out_read]);
  end

  for (genvar k = 0; k < 8; k++) begin : g_out_entry
    wire [355:0] entry = u_axr.axr_out_mem[3'(out_read+k)];
    always_comb begin
      if (rst_n && k < out_count) begin
        h_out_beat :
        assert ({entry[OUT_BANK_BIT], entry[OUT_INDEX_LSB+:3]} == queue_beat[4'(queue_read+k)]);
        if (entry[OUT_BANK_BIT]) begin
          h_out_watched : assert (watch_state == WATCH_ISSUED || watch_state == WATCH_RETURNED);
          h_out_layer : assert (entry[OUT_LAYER_BIT] == watch_layer);
        end
      end
    end
  end

  for (genvar t = 0; t < 64; t++) begin : g_tag_entry
    always_comb begin
      if (rst_n && in_window(
              6'(t), head_now[t/8], count_q[t/8]
          ) && !(acc_valid && acc_tag == t)) begin
        h_desc_data : assert (!u_axr.axr_desc_mem[t][DESC_HDR_BIT]);
        h_desc_marker :
        assert (u_axr.axr_desc_mem[t][DESC_BANK_BIT] == (watch_owned && watch_tag == t));
        if (watch_owned && watch_tag == t)
          h_desc_layer : assert (u_axr.axr_desc_mem[t][DESC_LAYER_BIT] == watch_layer);
      end
    end
  end

endmodule
