// Protocol and bookkeeping checks for the AXI read master
module ajg_axr_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         walk_req_valid,
    input logic         axr_req_ready,
    input logic         walk_req_layer,
    input logic         walk_req_hdr,
    input logic         axi_arvalid,
    input logic         axi_arready,
    input logic [ 39:0] axi_araddr,
    input logic [  2:0] axi_arid,
    input logic [  7:0] axi_arlen,
    input logic [  2:0] axi_arsize,
    input logic [  1:0] axi_arburst,
    input logic         axi_arlock,
    input logic [  3:0] axi_arcache,
    input logic [  2:0] axi_arprot,
    input logic [  3:0] axi_arqos,
    input logic         tgen_frame_start,
    input logic         axi_rvalid,
    input logic         axi_rready,
    input logic [  2:0] axi_rid,
    input logic [  1:0] axi_rresp,
    input logic         axi_rlast,
    input logic         axr_beat_valid,
    input logic         dec_beat_ready,
    input logic [255:0] axr_beat_data,
    input logic [  1:0] axr_beat_resp,
    input logic [  2:0] axr_beat_index,
    input logic         axr_beat_bank,
    input logic         axr_beat_plane,
    input logic [ 12:0] axr_beat_x,
    input logic [ 12:0] axr_beat_y,
    input logic [  8:0] axr_beat_group,
    input logic         axr_beat_layer,
    input logic [  2:0] axr_beat_id,
    input logic         axr_beat_comp,
    input logic [  3:0] axr_beat_code,
    input logic [  7:0] axr_beat_band,
    input logic [ 39:0] axr_beat_addr,
    input logic         axr_beat_old,
    input logic         axr_hdr_valid,
    input logic         axr_hdr_old,
    input logic         axr_err_hdr,
    input logic         axr_err_valid,
    input logic [  1:0] axr_err_resp,
    input logic         axr_err_old,
    input logic         axr_err_layer,
    input logic         axr_idle,
    input logic [  7:0] pick,
    input logic [  7:0] free,
    input logic [ 31:0] count,
    input logic         acc_valid_s1,
    input logic [  5:0] acc_tag_s1,
    input logic         valid_s1,
    input logic [  5:0] tag_s1,
    input logic         release_s1,
    input logic         valid_s2,
    input logic         last_s2,
    input logic [  2:0] index_s2,
    input logic [  2:0] len_s2,
    input logic [  2:0] ar_count,
    input logic [  2:0] ar_pending,
    input logic [  3:0] rcredit,
    input logic [  3:0] out_count
);

  localparam int IDS = 8;
  localparam int SLOTS = 8;
  localparam int TAGS = 64;
  localparam int AR_DEPTH = 4;
  localparam int AR_CAP = 5;
  localparam int OUT_DEPTH = 8;
  localparam int ERR_LAT = 3;  // R handshake to axr_err_valid
  localparam int BEATS = 16;  // beats between the R handshake and tbw, with room to spare

  logic               ar_fire;
  logic               r_fire;
  logic [        3:0] issued          [IDS];  // reads sent on AR and not yet ended by RLAST
  logic [   TAGS-1:0] in_flight;
  logic               r_orphan;
  logic               tag_reused;
  logic               tag_missing;
  logic [        6:0] reads_open;
  logic [       31:0] issue_stamp     [IDS];  // accept order of the newest read of each ID
  logic [       31:0] accept_count;
  logic               pick_not_oldest;

  logic [  SLOTS-1:0] read_old        [IDS];  // per ID, in acceptance order
  logic [        2:0] old_head        [IDS];
  logic [        2:0] old_tail        [IDS];
  logic               beat_old;
  logic [ERR_LAT-1:0] err_pipe;
  logic [ERR_LAT-1:0] err_old_pipe;

  logic [  SLOTS-1:0] read_layer      [IDS];  // per ID, in acceptance order
  logic               r_layer;
  logic [  BEATS-1:0] beat_layer;
  logic [        3:0] beat_write;
  logic [        3:0] beat_read;
  logic [ERR_LAT-1:0] err_layer_pipe;

  logic [  SLOTS-1:0] read_hdr        [IDS];  // per ID, in acceptance order
  logic               r_hdr;
  logic [  BEATS-1:0] beat_old_queue;
  logic [ERR_LAT-1:0] hdr_pipe;
  logic [ERR_LAT-1:0] hdr_old_pipe;

  assign ar_fire = axi_arvalid && axi_arready;
  assign r_fire  = axi_rvalid && axi_rready;

  // OLD READS
  // Reads of one ID return in acceptance order, so a ring per ID, filled at
  // acceptance and emptied at RLAST, tells which read a beat belongs to. A
  // read is old from a frame start in or after its acceptance cycle, and
  // its beats are old from that frame start on.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int id = 0; id < IDS; id++) begin
        read_old[id] <= '0;
        old_head[id] <= '0;
        old_tail[id] <= '0;
      end
      err_pipe <= '0;
      err_old_pipe <= '0;
    end else begin
      for (int id = 0; id < IDS; id++) begin
        for (int slot = 0; slot < SLOTS; slot++) begin
          if (tgen_frame_start) read_old[id][slot] <= 1'b1;
        end
        if (walk_req_valid && axr_req_ready && pick[id]) begin
          read_old[id][old_tail[id]] <= tgen_frame_start;
          old_tail[id] <= old_tail[id] + 3'd1;
        end
        if (r_fire && axi_rlast && axi_rid == 3'(id)) old_head[id] <= old_head[id] + 3'd1;
      end
      err_pipe <= {err_pipe[ERR_LAT-2:0], r_fire && axi_rresp[1]};
      err_old_pipe <= {err_old_pipe[ERR_LAT-2:0], r_fire && axi_rresp[1] && beat_old};
    end
  end

  assign beat_old = read_old[axi_rid][old_head[axi_rid]] || tgen_frame_start;

  // LAYERS AND HEADER READS
  // The ring above names the read of every R beat (r_layer is its layer,
  // r_hdr marks a header read). Header beats leave for the walker, and the
  // other beats keep their R order up to the decoder, so a queue of their
  // layers and old bits in that order is what the beat port must show.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int id = 0; id < IDS; id++) begin
        read_layer[id] <= '0;
        read_hdr[id]   <= '0;
      end
      beat_write <= '0;
      beat_read <= '0;
      err_layer_pipe <= '0;
      hdr_pipe <= '0;
      hdr_old_pipe <= '0;
    end else begin
      for (int id = 0; id < IDS; id++) begin
        if (walk_req_valid && axr_req_ready && pick[id]) begin
          read_layer[id][old_tail[id]] <= walk_req_layer;
          read_hdr[id][old_tail[id]]   <= walk_req_hdr;
        end
      end
      if (r_fire && !r_hdr) begin
        beat_layer[beat_write] <= r_layer;
        beat_old_queue[beat_write] <= beat_old;
        beat_write <= beat_write + 4'd1;
      end
      if (axr_beat_valid && dec_beat_ready) beat_read <= beat_read + 4'd1;
      err_layer_pipe <= {err_layer_pipe[ERR_LAT-2:0], r_layer};
      hdr_pipe <= {hdr_pipe[ERR_LAT-2:0], r_fire && r_hdr};
      hdr_old_pipe <= {hdr_old_pipe[ERR_LAT-2:0], r_fire && r_hdr && beat_old};
    end
  end

  assign r_layer = read_layer[axi_rid][old_head[axi_rid]];
  assign r_hdr   = read_hdr[axi_rid][old_head[axi_rid]];

  // SHADOW BOOKKEEPING
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int id = 0; id < IDS; id++) issued[id] <= '0;
      in_flight <= '0;
      for (int id = 0; id < IDS; id++) issue_stamp[id] <= 32'(id);
      accept_count <= 32'(IDS);
    end else begin
      if (walk_req_valid && axr_req_ready) begin
        accept_count <= accept_count + 1;
        for (int id = 0; id < IDS; id++) if (pick[id]) issue_stamp[id] <= accept_count;
      end
      for (int id = 0; id < IDS; id++) begin
        issued[id] <= issued[id] + 4'(ar_fire && axi_arid == 3'(id))
            - 4'(r_fire && axi_rlast && axi_rid == 3'(id));
      end
      if (acc_valid_s1) in_flight[acc_tag_s1] <= 1'b1;
      if (release_s1) in_flight[tag_s1] <= 1'b0;
    end
  end

  always_comb begin
    reads_open = '0;
    for (int id = 0; id < IDS; id++) reads_open += 7'(count[id*4+:4]);
  end

  always_comb begin
    pick_not_oldest = 1'b0;
    for (int id = 0; id < IDS; id++) begin
      for (int other = 0; other < IDS; other++) begin
        if (pick[id] && free[other] && issue_stamp[other] < issue_stamp[id]) pick_not_oldest = 1'b1;
      end
    end
  end

  assign r_orphan    = r_fire && (issued[axi_rid] == 4'd0 || count[axi_rid*4+:4] == 4'd0);
  assign tag_reused  = acc_valid_s1 && in_flight[acc_tag_s1];
  assign tag_missing = valid_s1 && !in_flight[tag_s1];

  // AR CHANNEL
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_arvalid && !axi_arready |=> axi_arvalid &&
      $stable(
      {axi_araddr, axi_arid, axi_arlen, axi_arsize, axi_arburst, axi_arlock,
               axi_arcache, axi_arprot, axi_arqos}
  ))
  else $error("AR changed while waiting for ARREADY");

  a_ar_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_arvalid |-> axi_arlen <= 8'd7 && axi_arsize == 3'b101 && axi_arburst == 2'b01 &&
      !axi_arlock && axi_arcache == 4'b0011 && axi_arprot == 3'b000 &&
      axi_araddr[4:0] == 5'd0)
  else $error("AR field out of range");

  a_ar_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_arvalid |-> {1'b0, axi_araddr[11:5]} + 8'(axi_arlen[2:0]) <= 8'd127)
  else $error("burst crosses a 4 KB boundary");

  // R CHANNEL
  a_r_owner :
  assert property (@(posedge clk) disable iff (!rst_n) !r_orphan)
  else $error("R beat on ID %0d with no read outstanding", axi_rid);

  a_rlast_len :
  assert property (@(posedge clk) disable iff (!rst_n) valid_s2 |-> last_s2 == (index_s2 == len_s2))
  else $error("RLAST at beat %0d of a burst of length %0d", index_s2, len_s2);

  a_rready_credit :
  assert property (@(posedge clk) disable iff (!rst_n) axi_rready |-> rcredit < 4'(OUT_DEPTH))
  else $error("RREADY high with the beat queue committed");

  // TAGS AND RINGS
  a_tag_reuse :
  assert property (@(posedge clk) disable iff (!rst_n) !tag_reused)
  else $error("tag %0d reused while in flight", acc_tag_s1);

  a_tag_live :
  assert property (@(posedge clk) disable iff (!rst_n) !tag_missing)
  else $error("beat looked up tag %0d, which is not in flight", tag_s1);

  a_pick_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) (|free) ? $onehot(pick) : pick == 8'd0)
  else $error("ID choice is not one-hot");

  a_pick_oldest :
  assert property (@(posedge clk) disable iff (!rst_n) !pick_not_oldest)
  else $error("ID choice is not the least recently issued free ID");

  a_pick_free :
  assert property (@(posedge clk) disable iff (!rst_n) (pick & ~free) == 8'd0)
  else $error("ID choice has no free slot");

  a_ready_free :
  assert property (@(posedge clk) disable iff (!rst_n) axr_req_ready |-> |free)
  else $error("request ready with every slot in use");

  a_reads_open :
  assert property (@(posedge clk) disable iff (!rst_n) reads_open <= 7'(TAGS))
  else $error("%0d reads open", reads_open);

  for (genvar gid = 0; gid < IDS; gid++) begin : g_ring
    a_count_max :
    assert property (@(posedge clk) disable iff (!rst_n) count[gid*4+:4] <= 4'(SLOTS))
    else $error("ID %0d ring count over %0d", gid, SLOTS);

    a_count_under :
    assert property (@(posedge clk) disable iff (!rst_n)
      release_s1 && tag_s1[5:3] == 3'(gid) |-> count[gid*4+:4] != 4'd0)
    else $error("ID %0d ring count below zero", gid);

    a_count_over :
    assert property (@(posedge clk) disable iff (!rst_n)
      walk_req_valid && axr_req_ready && pick[gid] |-> count[gid*4+:4] != 4'(SLOTS))
    else $error("ID %0d ring count over %0d", gid, SLOTS);
  end

  // QUEUES
  a_ar_queue :
  assert property (@(posedge clk) disable iff (!rst_n) ar_count <= 3'(AR_DEPTH))
  else $error("AR queue overflow");

  a_ar_pending :
  assert property (@(posedge clk) disable iff (!rst_n) ar_pending <= 3'(AR_CAP))
  else $error("AR path holds %0d requests", ar_pending);

  a_out_queue :
  assert property (@(posedge clk) disable iff (!rst_n) out_count <= 4'(OUT_DEPTH))
  else $error("beat queue overflow");

  a_out_credit :
  assert property (@(posedge clk) disable iff (!rst_n) out_count <= rcredit)
  else $error("beat queue holds more than its credits");

  // BEAT HANDSHAKE
  a_beat_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    axr_beat_valid && !dec_beat_ready |=> axr_beat_valid &&
      $stable(
      {axr_beat_data, axr_beat_resp, axr_beat_index, axr_beat_bank, axr_beat_plane,
               axr_beat_x, axr_beat_y, axr_beat_group, axr_beat_layer, axr_beat_id, axr_beat_comp,
               axr_beat_code, axr_beat_band, axr_beat_addr, axr_beat_old}
  ))
  else $error("beat changed while waiting for dec_beat_ready");

  a_beat_resp :
  assert property (@(posedge clk) disable iff (!rst_n) axr_beat_valid |-> axr_beat_resp != 2'b01)
  else $error("EXOKAY passed to tbw");

  a_err_resp :
  assert property (@(posedge clk) disable iff (!rst_n) axr_err_valid |-> axr_err_resp == 2'b10 || axr_err_resp == 2'b11)
  else $error("error pulse with an OKAY response");

  a_err_beat :
  assert property (@(posedge clk) disable iff (!rst_n) axr_err_valid == err_pipe[ERR_LAT-1])
  else
    $error(
        "error pulse %b, error beat %0d cycles before %b",
        axr_err_valid,
        ERR_LAT,
        err_pipe[ERR_LAT-1]
    );

  a_err_old :
  assert property (@(posedge clk) disable iff (!rst_n) axr_err_old == err_old_pipe[ERR_LAT-1])
  else $error("axr_err_old %b, expected %b", axr_err_old, err_old_pipe[ERR_LAT-1]);

  a_beat_layer :
  assert property (@(posedge clk) disable iff (!rst_n)
    axr_beat_valid |-> beat_read != beat_write && axr_beat_layer == beat_layer[beat_read])
  else
    $error(
        "beat of layer %b, its read was taken with layer %b", axr_beat_layer, beat_layer[beat_read]
    );

  a_err_layer :
  assert property (@(posedge clk) disable iff (!rst_n)
    axr_err_valid |-> axr_err_layer == err_layer_pipe[ERR_LAT-1])
  else $error("error beat of layer %b, expected %b", axr_err_layer, err_layer_pipe[ERR_LAT-1]);

  a_beat_old :
  assert property (@(posedge clk) disable iff (!rst_n)
    axr_beat_valid && beat_read != beat_write |-> axr_beat_old == beat_old_queue[beat_read])
  else $error("beat old bit %b, expected %b", axr_beat_old, beat_old_queue[beat_read]);

  // HEADER BEATS
  a_hdr_beat :
  assert property (@(posedge clk) disable iff (!rst_n) axr_hdr_valid == hdr_pipe[ERR_LAT-1])
  else $error("header beat %b, header R beat %0d cycles before %b", axr_hdr_valid, ERR_LAT,
              hdr_pipe[ERR_LAT-1]);

  a_hdr_old :
  assert property (@(posedge clk) disable iff (!rst_n)
    axr_hdr_valid |-> axr_hdr_old == hdr_old_pipe[ERR_LAT-1])
  else $error("header beat old bit %b, expected %b", axr_hdr_old, hdr_old_pipe[ERR_LAT-1]);

  a_err_hdr :
  assert property (@(posedge clk) disable iff (!rst_n)
    axr_err_hdr == (err_pipe[ERR_LAT-1] && hdr_pipe[ERR_LAT-1]))
  else $error("axr_err_hdr %b on an error beat %b of a header read %b", axr_err_hdr,
              err_pipe[ERR_LAT-1], hdr_pipe[ERR_LAT-1]);

  // IDLE
  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    axr_idle |-> !axi_arvalid && !axr_beat_valid && !valid_s1 && !valid_s2 &&
      count == 32'd0)
  else $error("idle with work in hand");

  // Reset holds the channels shut, so this check is not disabled by it. It
  // starts one edge into reset, because a simulation that draws random start
  // values may hold the reset low from time 0 without the edge that applies it.
  a_reset_quiet :
  assert property (@(posedge clk)
    !rst_n ##1 !rst_n |-> !axi_arvalid && !axi_rready && !axr_req_ready && !axr_beat_valid && axr_idle)
  else $error("AXI channel open in reset");

  // COVER
  c_full_ring :
  cover property (@(posedge clk) disable iff (!rst_n) count[3:0] == 4'(SLOTS));
  c_all_busy :
  cover property (@(posedge clk) disable iff (!rst_n) reads_open == 7'(TAGS));
  c_ar_stall :
  cover property (@(posedge clk) disable iff (!rst_n) ar_pending == 3'(AR_CAP));
  c_out_full :
  cover property (@(posedge clk) disable iff (!rst_n) rcredit == 4'(OUT_DEPTH));
  c_err_old :
  cover property (@(posedge clk) disable iff (!rst_n) axr_err_valid && axr_err_old);
  c_frame_start_busy :
  cover property (@(posedge clk) disable iff (!rst_n) tgen_frame_start && reads_open != 0);
  c_err_at_frame_start :
  cover property (@(posedge clk) disable iff (!rst_n) tgen_frame_start && r_fire && axi_rresp[1]);
  c_beat_overlay :
  cover property (@(posedge clk) disable iff (!rst_n)
    axr_beat_valid && dec_beat_ready && axr_beat_layer);
  c_err_overlay :
  cover property (@(posedge clk) disable iff (!rst_n) axr_err_valid && axr_err_layer);
  c_hdr_beat :
  cover property (@(posedge clk) disable iff (!rst_n) axr_hdr_valid && axr_beat_valid);
  c_err_hdr :
  cover property (@(posedge clk) disable iff (!rst_n) axr_err_valid && axr_err_hdr);

endmodule
