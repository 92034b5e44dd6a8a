// Proof harness for block accounting and progress in ajg_dec
module ajg_dec_formal (
    input logic clk,
    input logic rst_n,
    input logic axr_beat_valid,
    input logic [255:0] axr_beat_data,
    input logic [2:0] axr_beat_index,
    input logic [37:0] axr_beat_desc,
    input logic axr_beat_id,
    input logic axr_beat_comp,
    input logic [3:0] axr_beat_code,
    input logic tbw_beat_ready
);

  localparam IDS = 2;
  localparam BLOCK_BEATS = 8;
  localparam PROGRESS = 16;  // cycles a head beat can wait while tbw is ready
  localparam DRAIN = 16;  // cycles owed beats can wait while tbw is ready and no block is partly received

  logic dec_beat_ready;
  logic dec_beat_valid;
  logic [2:0] dec_beat_index;
  logic [37:0] dec_beat_desc;
  logic dec_idle;

  // UNIT
  // The payload is free. Only its widths steer the decoder, and the data
  // path behind them has no output here.
  ajg_dec #(
      .IDS(IDS)
  ) u_dec (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_fmt       (3'd1),
      .cfg_ovl_fmt   (3'd2),
      .axr_beat_valid(axr_beat_valid),
      .dec_beat_ready(dec_beat_ready),
      .axr_beat_data (axr_beat_data),
      .axr_beat_resp (2'd0),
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
      .dec_beat_data (),
      .dec_beat_resp (),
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

  logic started_q = 1'b0;
  always_ff @(posedge clk) started_q <= 1'b1;
  always_comb begin
    if (!started_q) assume (!rst_n);
    else assume (rst_n);
  end

  // BEAT CLASSES
  // Bit 0 of y marks the beats of an expanded block (codes 0 to 6), and
  // bit 0 of x the ID of such a block, so that an output beat names its
  // block. Every other descriptor bit is free.
  wire coded = axr_beat_comp && !axr_beat_code[3] && axr_beat_code[2:0] != 3'd7;
  wire take = axr_beat_valid && dec_beat_ready;
  wire take_coded = take && coded;
  wire out = dec_beat_valid && tbw_beat_ready;
  wire out_coded = out && dec_beat_desc[10];
  wire out_id = dec_beat_desc[23];

  always_comb begin
    if (axr_beat_valid) begin
      assume (axr_beat_desc[10] == coded);
      if (coded) assume (axr_beat_desc[23] == axr_beat_id);
    end
  end

  // READ MASTER HEAD
  // A beat stays until it is taken, and the beats of a block come in order
  // on its ID with its code, as the read master's queue returns them.
  logic head_held;
  logic [255:0] held_data;
  logic [2:0] held_index;
  logic [37:0] held_desc;
  logic held_id;
  logic held_comp;
  logic [3:0] held_code;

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
    held_data <= axr_beat_data;
    held_index <= axr_beat_index;
    held_desc <= axr_beat_desc;
    held_id <= axr_beat_id;
    held_comp <= axr_beat_comp;
    held_code <= axr_beat_code;
  end

  always_comb begin
    if (rst_n && head_held) begin
      assume (axr_beat_valid);
      assume (axr_beat_data == held_data && axr_beat_index == held_index);
      assume (axr_beat_desc == held_desc && axr_beat_id == held_id);
      assume (axr_beat_comp == held_comp && axr_beat_code == held_code);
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
  // Each ID keeps the descriptors of the blocks whose beats are owed, at
  // most one being received and one being sent.
  logic [3:0] owed[IDS];
  logic [2:0] next_out[IDS];
  logic [37:0] desc_queue[IDS][2];
  logic [1:0] desc_count[IDS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int id = 0; id < IDS; id++) begin
        owed[id] <= '0;
        next_out[id] <= '0;
        desc_count[id] <= '0;
      end
    end else begin
      for (int id = 0; id < IDS; id++) begin
        logic first_in;
        logic one_out;
        first_in = take_coded && axr_beat_id == id && axr_beat_index == 3'd0;
        one_out = out_coded && out_id == id;
        owed[id] <= owed[id] + (first_in ? 4'd8 : 4'd0) - 4'(one_out);
        if (one_out) next_out[id] <= next_out[id] + 3'd1;
        if (one_out && dec_beat_index == 3'd7) desc_queue[id][0] <= desc_queue[id][1];
        if (first_in) desc_queue[id][desc_count[id] - 2'(one_out && dec_beat_index == 3'd7)] <= axr_beat_desc;
        desc_count[id] <= desc_count[id] + 2'(first_in) - 2'(one_out && dec_beat_index == 3'd7);
      end
    end
  end

  // PROGRESS COUNTERS
  logic [4:0] head_wait;
  logic [4:0] drain_wait;
  // beats owed when no block is partly received
  wire drain_owed = (owed[0] != 0 || owed[1] != 0) && open == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_wait  <= '0;
      drain_wait <= '0;
    end else begin
      head_wait  <= (axr_beat_valid && !dec_beat_ready && tbw_beat_ready) ? head_wait + 5'd1 : 5'd0;
      drain_wait <= (drain_owed && tbw_beat_ready && !out_coded) ? drain_wait + 5'd1 : 5'd0;
    end
  end

  // OUTPUT HELD UNDER A LOW READY
  logic head_held_out;
  logic [2:0] out_index_q;
  logic [37:0] out_desc_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) head_held_out <= 1'b0;
    else head_held_out <= dec_beat_valid && !tbw_beat_ready;
  end

  always_ff @(posedge clk) begin
    out_index_q <= dec_beat_index;
    out_desc_q  <= dec_beat_desc;
  end

  // PROPERTIES
  always_comb begin
    if (rst_n && started_q) begin
      // exactly 8 beats a block, in index order, with the first beat's descriptor
      if (out_coded) begin
        assert (owed[out_id] != 0);
        assert (dec_beat_index == next_out[out_id]);
        assert (desc_count[out_id] != 0);
        assert (dec_beat_desc == desc_queue[out_id][0]);
      end
      for (int id = 0; id < IDS; id++) begin
        assert (owed[id] <= 4'd15);
        assert (desc_count[id] <= 2'd2);
        if (take_coded && axr_beat_id == id && axr_beat_index == 3'd0) assert (owed[id] <= 4'd7);
      end

      // handshake
      if (head_held_out) begin
        assert (dec_beat_valid);
        assert (dec_beat_index == out_index_q && dec_beat_desc == out_desc_q);
      end

      // idle
      if (dec_idle) assert (owed[0] == 0 && owed[1] == 0 && open == '0);

      // progress
      assert (head_wait <= 5'(PROGRESS));
      assert (drain_wait <= 5'(DRAIN));

      // reachability
      cover (out_coded && dec_beat_index == 3'd7 && next_out[out_id] == 3'd7);
      cover (take_coded && open[!axr_beat_id] && owed[!axr_beat_id] != 0);
      cover (head_held_out && out_coded);
      cover (out && !dec_beat_desc[10] && (owed[0] != 0 || owed[1] != 0));
      cover (take_coded && axr_beat_index == 3'd6 && axr_beat_code == 4'd6);
    end
  end

endmodule
