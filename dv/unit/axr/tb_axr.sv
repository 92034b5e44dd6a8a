// Random traffic testbench for the AXI read master
module tb_axr;

  localparam int IDS = 8;
  localparam int TAGS = 64;
  localparam int PHASE = 3000;
  localparam int DRAIN_LIMIT = 20000;

  // DUT PORTS
  logic         clk = 1'b0;
  logic         rst_n = 1'b1;
  logic         walk_req_valid = 1'b0;
  logic         axr_req_ready;
  logic [ 39:0] walk_req_addr = '0;
  logic [  2:0] walk_req_len = '0;
  logic         walk_req_bank = 1'b0;
  logic         walk_req_plane = 1'b0;
  logic [ 12:0] walk_req_x = '0;
  logic [ 12:0] walk_req_y = '0;
  logic [  8:0] walk_req_group = '0;
  logic [  7:0] walk_req_band = '0;
  logic         walk_req_layer = 1'b0;
  logic         walk_req_hdr = 1'b0;
  logic         walk_req_comp = 1'b0;
  logic [  3:0] walk_req_code = 4'd7;
  logic         tgen_frame_start = 1'b0;
  logic [  3:0] mon_qos = '0;
  logic         axi_arvalid;
  logic         axi_arready = 1'b0;
  logic [ 39:0] axi_araddr;
  logic [  2:0] axi_arid;
  logic [  7:0] axi_arlen;
  logic [  2:0] axi_arsize;
  logic [  1:0] axi_arburst;
  logic         axi_arlock;
  logic [  3:0] axi_arcache;
  logic [  2:0] axi_arprot;
  logic [  3:0] axi_arqos;
  logic         axi_rvalid = 1'b0;
  logic         axi_rready;
  logic [  2:0] axi_rid = '0;
  logic [255:0] axi_rdata = '0;
  logic [  1:0] axi_rresp = '0;
  logic         axi_rlast = 1'b0;
  logic         axr_beat_valid;
  logic         dec_beat_ready = 1'b0;
  logic [255:0] axr_beat_data;
  logic [  1:0] axr_beat_resp;
  logic [  2:0] axr_beat_index;
  logic         axr_beat_bank;
  logic         axr_beat_plane;
  logic [ 12:0] axr_beat_x;
  logic [ 12:0] axr_beat_y;
  logic [  8:0] axr_beat_group;
  logic         axr_beat_layer;
  logic [  2:0] axr_beat_id;
  logic         axr_beat_comp;
  logic [  3:0] axr_beat_code;
  logic [  7:0] axr_beat_band;
  logic [ 39:0] axr_beat_addr;
  logic         axr_beat_old;
  logic         axr_hdr_valid;
  logic [255:0] axr_hdr_data;
  logic [  1:0] axr_hdr_resp;
  logic [  2:0] axr_hdr_index;
  logic [ 12:0] axr_hdr_x;
  logic [ 12:0] axr_hdr_y;
  logic [  8:0] axr_hdr_group;
  logic [  7:0] axr_hdr_band;
  logic         axr_hdr_layer;
  logic         axr_hdr_old;
  logic         axr_err_hdr;
  logic         axr_err_valid;
  logic [ 39:0] axr_err_addr;
  logic [  1:0] axr_err_resp;
  logic [  7:0] axr_err_band;
  logic         axr_err_old;
  logic         axr_err_layer;
  logic         axr_idle;

  always #5 clk = ~clk;

  ajg_axr u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .walk_req_valid  (walk_req_valid),
      .axr_req_ready   (axr_req_ready),
      .walk_req_addr   (walk_req_addr),
      .walk_req_len    (walk_req_len),
      .walk_req_bank   (walk_req_bank),
      .walk_req_plane  (walk_req_plane),
      .walk_req_x      (walk_req_x),
      .walk_req_y      (walk_req_y),
      .walk_req_group  (walk_req_group),
      .walk_req_band   (walk_req_band),
      .walk_req_layer  (walk_req_layer),
      .walk_req_hdr    (walk_req_hdr),
      .walk_req_comp   (walk_req_comp),
      .walk_req_code   (walk_req_code),
      .tgen_frame_start(tgen_frame_start),
      .mon_qos         (mon_qos),
      .axi_arvalid     (axi_arvalid),
      .axi_arready     (axi_arready),
      .axi_araddr      (axi_araddr),
      .axi_arid        (axi_arid),
      .axi_arlen       (axi_arlen),
      .axi_arsize      (axi_arsize),
      .axi_arburst     (axi_arburst),
      .axi_arlock      (axi_arlock),
      .axi_arcache     (axi_arcache),
      .axi_arprot      (axi_arprot),
      .axi_arqos       (axi_arqos),
      .axi_rvalid      (axi_rvalid),
      .axi_rready      (axi_rready),
      .axi_rid         (axi_rid),
      .axi_rdata       (axi_rdata),
      .axi_rresp       (axi_rresp),
      .axi_rlast       (axi_rlast),
      .axr_beat_valid  (axr_beat_valid),
      .dec_beat_ready  (dec_beat_ready),
      .axr_beat_data   (axr_beat_data),
      .axr_beat_resp   (axr_beat_resp),
      .axr_beat_index  (axr_beat_index),
      .axr_beat_bank   (axr_beat_bank),
      .axr_beat_plane  (axr_beat_plane),
      .axr_beat_x      (axr_beat_x),
      .axr_beat_y      (axr_beat_y),
      .axr_beat_group  (axr_beat_group),
      .axr_beat_layer  (axr_beat_layer),
      .axr_beat_id     (axr_beat_id),
      .axr_beat_comp   (axr_beat_comp),
      .axr_beat_code   (axr_beat_code),
      .axr_beat_band   (axr_beat_band),
      .axr_beat_addr   (axr_beat_addr),
      .axr_beat_old    (axr_beat_old),
      .axr_hdr_valid   (axr_hdr_valid),
      .axr_hdr_data    (axr_hdr_data),
      .axr_hdr_resp    (axr_hdr_resp),
      .axr_hdr_index   (axr_hdr_index),
      .axr_hdr_x       (axr_hdr_x),
      .axr_hdr_y       (axr_hdr_y),
      .axr_hdr_group   (axr_hdr_group),
      .axr_hdr_band    (axr_hdr_band),
      .axr_hdr_layer   (axr_hdr_layer),
      .axr_hdr_old     (axr_hdr_old),
      .axr_err_valid   (axr_err_valid),
      .axr_err_addr    (axr_err_addr),
      .axr_err_resp    (axr_err_resp),
      .axr_err_band    (axr_err_band),
      .axr_err_old     (axr_err_old),
      .axr_err_layer   (axr_err_layer),
      .axr_err_hdr     (axr_err_hdr),
      .axr_idle        (axr_idle)
  );

  // RANDOM NUMBERS
  // A private xorshift generator gives the same traffic in every simulator.
  int unsigned rng_state;

  function automatic int unsigned rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic bit chance(int unsigned percent);
    return (rnd() % 100) < percent;
  endfunction

  function automatic int unsigned pick(int unsigned low, int unsigned high);
    return low + rnd() % (high - low + 1);
  endfunction

  // SCOREBOARD STATE
  typedef struct {
    int unsigned serial;
    logic [39:0] addr;
    logic [2:0]  len;
    logic        bank;
    logic        plane;
    logic [12:0] x;
    logic [12:0] y;
    logic [8:0]  group;
    logic [7:0]  band;
    logic        layer;
    logic        hdr;
    logic        comp;
    logic [3:0]  code;
    longint      accept_cycle;
  } req_t;

  typedef struct {
    int unsigned serial;
    logic [2:0]  len;
    int unsigned beat;
    longint      ready_cycle;
  } burst_t;

  typedef struct {
    logic [39:0] addr;
    logic [1:0]  resp;
    logic [7:0]  band;
    logic        layer;
    logic        hdr;
    bit          old;
  } err_t;

  // What the walker must see of a header beat, and when
  typedef struct {
    int unsigned serial;
    int unsigned beat;
    logic [1:0]  resp;
    bit          old;
    longint      due_cycle;
  } hdr_beat_t;

  // What the decoder must see of a payload beat beyond its descriptor
  typedef struct {
    logic [1:0] resp;
    logic [2:0] id;
    bit         old;
  } beat_t;

  req_t current;
  req_t ar_expect_q[$];
  req_t req_table[int unsigned];
  burst_t slave_q[IDS][$];
  beat_t beat_expect[longint];
  hdr_beat_t hdr_q[$];
  err_t err_q[$];
  logic [3:0] qos_log[longint];

  // Reads taken from the walker whose RLAST has not been seen, and the reads
  // that a frame start found there or that were taken in its cycle.
  bit open_read[int unsigned];
  bit old_read[int unsigned];

  longint cycle = 0;
  int unsigned serial_next = 1;
  int open_accepted = 0;  // taken from the walker, RLAST not yet seen
  int open_ar = 0;  // through AR, RLAST not yet seen
  int peak_open = 0;
  int accept_run = 0;
  int peak_accept_run = 0;
  int beat_run = 0;
  int peak_beat_run = 0;
  int count_req = 0;
  int count_beat = 0;
  int count_err = 0;
  int count_reset = 0;
  int count_frame_start = 0;
  int count_busy_start = 0;  // frame starts with reads open
  int count_accept_at_start = 0;  // requests taken in a frame start cycle
  int count_err_old = 0;
  int count_err_new = 0;  // error beats of reads taken after a frame start
  int count_err_at_start = 0;  // error beats on R in a frame start cycle
  int count_err_before_start = 0;  // error beats on R in the three cycles before one
  longint last_err_cycle = -100;
  longint last_start_cycle = -1;
  longint next_start = 0;
  longint start_cycles[$];
  int count_err_edge_accept = 0;  // error beats of reads taken within two cycles of a frame start
  int count_beat_overlay = 0;
  int count_err_overlay = 0;
  int count_hdr_beat = 0;
  int count_hdr_old = 0;
  int count_err_hdr = 0;
  int count_beat_old = 0;
  int count_beat_comp = 0;
  int count_hdr_with_beat = 0;  // header and payload beats leaving in one cycle
  int failures = 0;
  bit draining = 1'b0;
  bit reset_check = 1'b0;

  // KNOBS
  int unsigned p_req = 100;
  int unsigned p_arready = 100;
  int unsigned p_rvalid = 100;
  int unsigned p_tbw = 100;
  int unsigned lat_low = 1;
  int unsigned lat_high = 10;

  function automatic bit near_start(longint at);
    foreach (start_cycles[i])
    if (at >= start_cycles[i] - 2 && at <= start_cycles[i] + 2) return 1'b1;
    return 1'b0;
  endfunction

  // Frame starts come at random gaps, now and then on consecutive cycles.
  function automatic int unsigned frame_gap();
    int unsigned roll;
    roll = pick(0, 9);
    if (roll == 0) return pick(1, 3);
    if (roll < 3) return pick(10, 200);
    return pick(300, 2500);
  endfunction

  task automatic fail(input string text);
    failures++;
    $error("cycle %0d: %s", cycle, text);
  endtask

  function automatic logic [255:0] beat_data(int unsigned serial, int unsigned beat);
    logic [255:0] data;
    int unsigned mix;
    mix = serial * 32'h9e3779b1 ^ beat * 32'h85ebca6b;
    for (int word = 2; word < 8; word++) begin
      mix ^= mix << 7;
      mix ^= mix >> 9;
      mix += 32'h7f4a7c15;
      data[word*32+:32] = mix;
    end
    data[31:0]  = serial;
    data[63:32] = beat;
    return data;
  endfunction

  // New walker request. The address never crosses a 4 KB boundary.
  task automatic new_request();
    current.serial = serial_next++;
    current.len = 3'(pick(0, 7));
    current.addr = {8'(rnd()), 20'(rnd()), 7'(pick(0, 127 - 32'(current.len))), 5'd0};
    current.bank = 1'(rnd());
    current.plane = 1'(rnd());
    current.x = 13'(rnd());
    current.y = 13'(rnd());
    current.group = 9'(rnd());
    current.band = 8'(rnd());
    current.layer = 1'(rnd());
    current.hdr = chance(15);
    current.comp = !current.hdr && chance(50);
    current.code = 4'(rnd());
    walk_req_valid <= 1'b1;
    walk_req_addr <= current.addr;
    walk_req_len <= current.len;
    walk_req_bank <= current.bank;
    walk_req_plane <= current.plane;
    walk_req_x <= current.x;
    walk_req_y <= current.y;
    walk_req_group <= current.group;
    walk_req_band <= current.band;
    walk_req_layer <= current.layer;
    walk_req_hdr <= current.hdr;
    walk_req_comp <= current.comp;
    walk_req_code <= current.code;
  endtask

  task automatic new_phase();
    int unsigned shape;
    shape = pick(0, 5);
    p_req = (shape == 0) ? 100 : pick(20, 100);
    p_arready = (shape == 0) ? 100 : pick(15, 100);
    p_rvalid = (shape == 0) ? 100 : pick(20, 100);
    p_tbw = (shape == 0) ? 100 : (shape == 1) ? 50 : pick(30, 100);
    case (pick(
        0, 2
    ))
      0: begin
        lat_low  = 1;
        lat_high = 12;
      end
      1: begin
        lat_low  = 20;
        lat_high = 150;
      end
      default: begin
        lat_low  = 150;
        lat_high = 700;
      end
    endcase
  endtask

  // Only R beats whose burst latency has elapsed are offered.
  task automatic drive_r();
    int unsigned       ready_ids[$];
    int unsigned       id;
    burst_t            burst;
    logic        [1:0] resp;
    int unsigned       roll;
    for (int i = 0; i < IDS; i++) begin
      if (slave_q[i].size() != 0 && slave_q[i][0].ready_cycle <= cycle) ready_ids.push_back(i);
    end
    if (ready_ids.size() == 0 || !chance(p_rvalid)) begin
      axi_rvalid <= 1'b0;
      return;
    end
    id = ready_ids[rnd()%ready_ids.size()];
    burst = slave_q[id][0];
    // Error responses are frequent around a frame start, so that beats on
    // both sides of it carry errors, and on reads taken close to one.
    roll = pick(0, 99);
    if (next_start - cycle <= 4 || cycle - last_start_cycle <= 2) roll = roll / 8;
    if (near_start(req_table[burst.serial].accept_cycle)) roll = roll / 4;
    resp = (roll < 4) ? 2'b10 : (roll < 7) ? 2'b11 : (roll < 9) ? 2'b01 : 2'b00;
    axi_rvalid <= 1'b1;
    axi_rid <= 3'(id);
    axi_rdata <= beat_data(burst.serial, burst.beat);
    axi_rresp <= resp;
    axi_rlast <= burst.beat == 32'(burst.len);
  endtask

  // MONITOR AND DRIVERS
  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      ar_expect_q.delete();
      req_table.delete();
      for (int i = 0; i < IDS; i++) slave_q[i].delete();
      beat_expect.delete();
      hdr_q.delete();
      err_q.delete();
      open_read.delete();
      old_read.delete();
      tgen_frame_start <= 1'b0;
      open_accepted = 0;
      open_ar = 0;
      accept_run = 0;
      beat_run = 0;
      axi_arready <= 1'b0;
      axi_rvalid <= 1'b0;
      dec_beat_ready <= 1'b0;
      if (!walk_req_valid && !draining) new_request();
      if (axi_arvalid || axi_rready || axr_req_ready || axr_beat_valid) begin
        fail("channel open in reset");
      end
      if (axr_err_valid || axr_err_old || axr_err_hdr) fail("error pulse in reset");
      if (axr_hdr_valid) fail("header beat in reset");
    end else begin
      qos_log[cycle] = mon_qos;

      if (reset_check) begin
        reset_check = 1'b0;
        if (!axr_idle || axi_arvalid || axr_beat_valid) fail("not idle after reset");
      end

      // Frame start: every read open now is old, and so is one taken in
      // this cycle.
      if (tgen_frame_start) begin
        count_frame_start++;
        if (open_read.size() != 0) count_busy_start++;
        if (cycle - last_err_cycle <= 3) count_err_before_start++;
        foreach (open_read[serial]) old_read[serial] = 1'b1;
        last_start_cycle = cycle;
        start_cycles.push_back(cycle);
      end

      // Walker handshake
      if (walk_req_valid && axr_req_ready) begin
        current.accept_cycle = cycle;
        ar_expect_q.push_back(current);
        req_table[current.serial] = current;
        open_read[current.serial] = 1'b1;
        old_read[current.serial]  = tgen_frame_start;
        if (tgen_frame_start) count_accept_at_start++;
        open_accepted++;
        count_req++;
        accept_run++;
        if (accept_run > peak_accept_run) peak_accept_run = accept_run;
        if (open_accepted > peak_open) peak_open = open_accepted;
        if (open_accepted > TAGS) fail($sformatf("%0d reads accepted and open", open_accepted));
      end else begin
        accept_run = 0;
      end

      // AR handshake
      if (axi_arvalid && axi_arready) begin
        if (ar_expect_q.size() == 0) begin
          fail("AR with no request behind it");
        end else begin
          req_t   expected;
          burst_t burst;
          bit     qos_seen;
          expected = ar_expect_q.pop_front();
          if (axi_araddr !== expected.addr || axi_arlen !== {5'd0, expected.len}) begin
            fail($sformatf(
                 "AR %h len %0d, expected %h len %0d",
                 axi_araddr,
                 axi_arlen,
                 expected.addr,
                 expected.len
                 ));
          end
          qos_seen = 1'b0;
          for (longint c = expected.accept_cycle + 1; c <= cycle; c++) begin
            if (qos_log.exists(c) && qos_log[c] == axi_arqos) qos_seen = 1'b1;
          end
          if (!qos_seen) fail($sformatf("ARQOS %0d was not offered after the accept", axi_arqos));
          burst.serial = expected.serial;
          burst.len = expected.len;
          burst.beat = 0;
          burst.ready_cycle = cycle + 64'(pick(lat_low, lat_high));
          slave_q[axi_arid].push_back(burst);
          open_ar++;
          if (open_ar > TAGS) fail($sformatf("%0d reads open on AXI", open_ar));
          if (slave_q[axi_arid].size() > 8) fail("more than 8 reads open on one ID");
        end
      end

      // R handshake
      if (axi_rvalid && axi_rready) begin
        burst_t burst;
        longint key;
        burst = slave_q[axi_rid][0];
        key = longint'(burst.serial) * 8 + longint'(burst.beat);
        if (req_table[burst.serial].hdr) begin
          hdr_beat_t hdr_beat;
          hdr_beat.serial = burst.serial;
          hdr_beat.beat = burst.beat;
          hdr_beat.resp = axi_rresp[1] ? axi_rresp : 2'b00;
          hdr_beat.old = old_read[burst.serial];
          hdr_beat.due_cycle = cycle + 3;
          hdr_q.push_back(hdr_beat);
        end else begin
          beat_t payload;
          payload.resp = axi_rresp[1] ? axi_rresp : 2'b00;
          payload.id = axi_rid;
          payload.old = old_read[burst.serial];
          beat_expect[key] = payload;
        end
        if (axi_rresp[1]) begin
          err_t error;
          error.addr  = req_table[burst.serial].addr;
          error.resp  = axi_rresp;
          error.band  = req_table[burst.serial].band;
          error.layer = req_table[burst.serial].layer;
          error.hdr   = req_table[burst.serial].hdr;
          error.old   = old_read[burst.serial];
          err_q.push_back(error);
          if (error.old) count_err_old++;
          else if (last_start_cycle >= 0) count_err_new++;
          if (tgen_frame_start) count_err_at_start++;
          if (near_start(req_table[burst.serial].accept_cycle)) count_err_edge_accept++;
          last_err_cycle = cycle;
        end
        if (axi_rlast) begin
          open_read.delete(burst.serial);
          old_read.delete(burst.serial);
          void'(slave_q[axi_rid].pop_front());
          open_ar--;
          open_accepted--;
        end else begin
          slave_q[axi_rid][0].beat++;
        end
      end

      // Beat handshake
      if (axr_beat_valid && dec_beat_ready) begin
        int unsigned serial;
        int unsigned beat;
        longint      key;
        serial = axr_beat_data[31:0];
        beat = axr_beat_data[63:32];
        key = longint'(serial) * 8 + longint'(beat);
        count_beat++;
        if (axr_beat_layer) count_beat_overlay++;
        beat_run++;
        if (beat_run > peak_beat_run) peak_beat_run = beat_run;
        if (!beat_expect.exists(key)) begin
          fail($sformatf("beat %0d of read %0d unexpected or repeated", beat, serial));
        end else begin
          req_t expected;
          expected = req_table[serial];
          if (axr_beat_data !== beat_data(serial, beat)) fail("beat data corrupted");
          if (axr_beat_resp !== beat_expect[key].resp) fail("beat response wrong");
          if (axr_beat_id !== beat_expect[key].id || axr_beat_old !== beat_expect[key].old) begin
            fail($sformatf("beat %0d of read %0d: ID %0d old %b, expected ID %0d old %b", beat,
                           serial, axr_beat_id, axr_beat_old, beat_expect[key].id,
                           beat_expect[key].old));
          end
          if (axr_beat_comp !== expected.comp || axr_beat_code !== expected.code ||
              axr_beat_band !== expected.band || axr_beat_addr !== expected.addr) begin
            fail($sformatf("route fields of read %0d wrong on beat %0d", serial, beat));
          end
          if (axr_beat_old) count_beat_old++;
          if (axr_beat_comp) count_beat_comp++;
          if (axr_beat_index !== 3'(beat)) begin
            fail($sformatf("index %0d for beat %0d", axr_beat_index, beat));
          end
          if (axr_beat_bank !== expected.bank || axr_beat_plane !== expected.plane ||
              axr_beat_x !== expected.x || axr_beat_y !== expected.y ||
              axr_beat_group !== expected.group || axr_beat_layer !== expected.layer) begin
            fail($sformatf("descriptor of read %0d wrong on beat %0d", serial, beat));
          end
          beat_expect.delete(key);
          if (beat == 32'(expected.len)) req_table.delete(serial);
        end
      end else begin
        beat_run = 0;
      end

      // Header beat, due three cycles after its R handshake
      if (axr_hdr_valid) begin
        count_hdr_beat++;
        if (axr_beat_valid) count_hdr_with_beat++;
        if (hdr_q.size() == 0) begin
          fail("header beat with no header read behind it");
        end else begin
          hdr_beat_t expected_beat;
          req_t      expected;
          expected_beat = hdr_q.pop_front();
          expected = req_table[expected_beat.serial];
          if (expected_beat.due_cycle != cycle) begin
            fail($sformatf("header beat %0d cycles after its R handshake",
                           cycle - expected_beat.due_cycle + 3));
          end
          if (axr_hdr_data !== beat_data(expected_beat.serial, expected_beat.beat) ||
              axr_hdr_resp !== expected_beat.resp || axr_hdr_index !== 3'(expected_beat.beat) ||
              axr_hdr_old !== expected_beat.old) begin
            fail($sformatf("header beat %0d of read %0d wrong", expected_beat.beat,
                           expected_beat.serial));
          end
          if (axr_hdr_x !== expected.x || axr_hdr_y !== expected.y ||
              axr_hdr_group !== expected.group || axr_hdr_band !== expected.band ||
              axr_hdr_layer !== expected.layer) begin
            fail($sformatf("descriptor of header read %0d wrong on beat %0d",
                           expected_beat.serial, expected_beat.beat));
          end
          if (axr_hdr_old) count_hdr_old++;
          if (expected_beat.beat == 32'(expected.len)) req_table.delete(expected_beat.serial);
        end
      end else if (hdr_q.size() != 0 && hdr_q[0].due_cycle <= cycle) begin
        fail($sformatf("header beat of read %0d not delivered", hdr_q[0].serial));
        void'(hdr_q.pop_front());
      end

      // Error pulse
      if (axr_err_valid) begin
        count_err++;
        if (err_q.size() == 0) begin
          fail("error pulse with no error beat");
        end else begin
          err_t expected;
          expected = err_q.pop_front();
          if (axr_err_addr !== expected.addr || axr_err_resp !== expected.resp ||
              axr_err_band !== expected.band || axr_err_layer !== expected.layer ||
              axr_err_old !== expected.old || axr_err_hdr !== expected.hdr) begin
            fail($sformatf(
                 "error %h %0d %0d layer %b old %b, expected %h %0d %0d layer %b old %b",
                 axr_err_addr,
                 axr_err_resp,
                 axr_err_band,
                 axr_err_layer,
                 axr_err_old,
                 expected.addr,
                 expected.resp,
                 expected.band,
                 expected.layer,
                 expected.old
                 ));
          end
          if (axr_err_layer) count_err_overlay++;
          if (axr_err_hdr) count_err_hdr++;
        end
      end else if (axr_err_old !== 1'b0 || axr_err_hdr !== 1'b0) begin
        fail("axr_err_old or axr_err_hdr without an error pulse");
      end

      // Next cycle
      if (cycle % longint'(PHASE) == 0) new_phase();
      if (!walk_req_valid || axr_req_ready) begin
        if (!draining && chance(p_req)) new_request();
        else walk_req_valid <= 1'b0;
      end
      axi_arready <= chance(p_arready);
      if (!axi_rvalid || axi_rready) drive_r();
      dec_beat_ready <= chance(p_tbw);
      if (chance(3)) mon_qos <= 4'(rnd());
      if (!draining && cycle + 1 >= next_start) begin
        tgen_frame_start <= 1'b1;
        next_start = cycle + 1 + longint'(frame_gap());
      end else begin
        tgen_frame_start <= 1'b0;
      end
    end
  end

  // RESET SEQUENCE
  // Reset falls and rises on the falling clock edge. The walker keeps a
  // request offered through reset, so one is waiting in the first cycle after.
  task automatic apply_reset(input int unsigned length);
    @(negedge clk);
    rst_n = 1'b0;
    $display("cycle %0d: reset with %0d reads open", cycle, open_ar);
    repeat (length) @(negedge clk);
    rst_n = 1'b1;
    reset_check = 1'b1;
    count_reset++;
  endtask

  initial begin
    int unsigned seed;
    int unsigned cycles;
    int unsigned reset_at;
    longint      drain_start;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 30000;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = cycles / 2;
    rng_state = seed * 32'h2545f491 + 32'h6b43a9b5;
    if (rng_state == 0) rng_state = 1;
    new_phase();
    p_req = 100;
    p_arready = 100;
    p_rvalid = 100;
    p_tbw = 100;
    lat_low = 1;
    lat_high = 12;
    next_start = longint'(pick(100, 1000));

    #2 rst_n = 1'b0;
    apply_reset(4);
    wait (cycle >= longint'(reset_at) && open_ar != 0 && walk_req_valid);
    apply_reset(pick(1, 6));
    wait (cycle >= longint'(cycles));

    draining = 1'b1;
    drain_start = cycle;
    wait ((axr_idle && !walk_req_valid && ar_expect_q.size() == 0 && beat_expect.size() == 0 &&
           err_q.size() == 0 && hdr_q.size() == 0 && open_ar == 0) || cycle > drain_start + longint'(DRAIN_LIMIT));
    @(posedge clk);
    if (!axr_idle || open_ar != 0 || beat_expect.size() != 0 || req_table.size() != 0) begin
      fail($sformatf("did not drain: %0d reads and %0d beats left", open_ar, beat_expect.size()));
    end
    if (peak_open != TAGS) fail($sformatf("only %0d reads were ever open", peak_open));
    if (count_err == 0) fail("no error beat was seen");
    if (peak_accept_run < 32) fail($sformatf("longest accept run %0d", peak_accept_run));
    if (peak_beat_run < 32) fail($sformatf("longest beat run %0d", peak_beat_run));
    if (count_busy_start == 0) fail("no frame start found reads open");
    if (count_accept_at_start == 0) fail("no request was taken in a frame start cycle");
    if (count_err_old == 0) fail("no error beat of an old read was seen");
    if (count_err_new == 0) fail("no error beat of a new read was seen after a frame start");
    if (count_err_at_start == 0) fail("no error beat came in a frame start cycle");
    if (count_err_before_start == 0) fail("no error beat came just before a frame start");
    if (count_err_edge_accept == 0) fail("no error beat of a read taken next to a frame start");
    if (count_beat_overlay == 0 || count_beat_overlay == count_beat) begin
      fail("beats of only one layer were seen");
    end
    if (count_err_overlay == 0 || count_err_overlay == count_err) begin
      fail("error beats of only one layer were seen");
    end
    if (count_hdr_beat == 0 || count_hdr_old == 0) fail("no header beat, or no old one, was seen");
    if (count_err_hdr == 0 || count_err_hdr == count_err) begin
      fail("error beats of header reads alone or of payload reads alone were seen");
    end
    if (count_beat_old == 0 || count_beat_comp == 0) fail("no old or compressed payload beat");
    if (count_hdr_with_beat == 0) fail("no header beat left beside a payload beat");

    $display("seed %0d: %0d requests, %0d beats, %0d error beats, %0d resets", seed, count_req,
             count_beat, count_err, count_reset);
    $display("peak open reads %0d, longest accept run %0d, longest beat run %0d", peak_open,
             peak_accept_run, peak_beat_run);
    $display("%0d frame starts, %0d with reads open, %0d with a request taken", count_frame_start,
             count_busy_start, count_accept_at_start);
    $display("error beats: %0d old, %0d new, %0d in a frame start cycle, %0d just before one",
             count_err_old, count_err_new, count_err_at_start, count_err_before_start);
    $display("%0d error beats of reads taken within two cycles of a frame start",
             count_err_edge_accept);
    $display("overlay layer: %0d beats, %0d error beats", count_beat_overlay, count_err_overlay);
    $display("header reads: %0d beats, %0d old, %0d error beats", count_hdr_beat, count_hdr_old,
             count_err_hdr);
    $display("payload beats: %0d old, %0d of compressed blocks", count_beat_old, count_beat_comp);
    if (failures == 0) $display("PASS");
    else $display("FAIL: %0d errors", failures);
    $finish;
  end

endmodule
