// Random block testbench for the TILE32C decoder
module tb_dec;

  localparam int IDS = 8;
  localparam int MAX_BLOCKS = 8;  // blocks queued on one ID, as reads outstanding on it
  localparam int BLOCK_BEATS = 8;
  localparam int WORDS = 64;
  localparam int OUTPUT_BUDGET = 16;  // last input beat presented to the last output beat
  localparam int ERROR_BUDGET = 21;  // last input beat presented to dec_err_valid
  localparam int WATCHDOG = 4000;  // cycles without an output beat while beats are owed
  localparam int REPORT_LIMIT = 10;

  localparam int FMT_ARGB8888 = 1;
  localparam int FMT_ARGB2101010 = 2;
  localparam int CAUSE_NONE = -1;
  localparam int CAUSE_RESERVED = 2;
  localparam int CAUSE_FIT = 3;

  typedef enum int {
    KIND_PLAIN,
    KIND_RAW,
    KIND_CODED,
    KIND_RESERVED,
    KIND_WIDE,
    KIND_LONG
  } kind_e;

  import "DPI-C" function int ajg_comp_scratch_fill(
    int fmt,
    int seed,
    int code_wanted
  );
  import "DPI-C" function int ajg_comp_scratch_word(int index);
  import "DPI-C" function void ajg_comp_scratch_set_word(
    int index,
    int word
  );
  import "DPI-C" function int ajg_comp_scratch_decode(
    int fmt,
    int code
  );
  import "DPI-C" function int ajg_comp_scratch_element(int index);

  // DUT PORTS
  logic         clk = 1'b0;
  logic         rst_n = 1'b1;
  logic [  2:0] cfg_fmt = 3'(FMT_ARGB8888);
  logic [  2:0] cfg_ovl_fmt = 3'(FMT_ARGB2101010);
  logic         axr_beat_valid;
  logic         dec_beat_ready;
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
  logic         dec_beat_valid;
  logic         tbw_beat_ready = 1'b1;
  logic [255:0] dec_beat_data;
  logic [  1:0] dec_beat_resp;
  logic [  2:0] dec_beat_index;
  logic         dec_beat_bank;
  logic         dec_beat_plane;
  logic [ 12:0] dec_beat_x;
  logic [ 12:0] dec_beat_y;
  logic [  8:0] dec_beat_group;
  logic         dec_beat_layer;
  logic         dec_err_valid;
  logic [  1:0] dec_err_cause;
  logic [  7:0] dec_err_band;
  logic [ 39:0] dec_err_addr;
  logic         dec_err_layer;
  logic         dec_err_old;
  logic         dec_idle;

  always #5 clk = ~clk;

  ajg_dec u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_fmt       (cfg_fmt),
      .cfg_ovl_fmt   (cfg_ovl_fmt),
      .axr_beat_valid(axr_beat_valid),
      .dec_beat_ready(dec_beat_ready),
      .axr_beat_data (axr_beat_data),
      .axr_beat_resp (axr_beat_resp),
      .axr_beat_index(axr_beat_index),
      .axr_beat_bank (axr_beat_bank),
      .axr_beat_plane(axr_beat_plane),
      .axr_beat_x    (axr_beat_x),
      .axr_beat_y    (axr_beat_y),
      .axr_beat_group(axr_beat_group),
      .axr_beat_layer(axr_beat_layer),
      .axr_beat_id   (axr_beat_id),
      .axr_beat_comp (axr_beat_comp),
      .axr_beat_code (axr_beat_code),
      .axr_beat_band (axr_beat_band),
      .axr_beat_addr (axr_beat_addr),
      .axr_beat_old  (axr_beat_old),
      .dec_beat_valid(dec_beat_valid),
      .tbw_beat_ready(tbw_beat_ready),
      .dec_beat_data (dec_beat_data),
      .dec_beat_resp (dec_beat_resp),
      .dec_beat_index(dec_beat_index),
      .dec_beat_bank (dec_beat_bank),
      .dec_beat_plane(dec_beat_plane),
      .dec_beat_x    (dec_beat_x),
      .dec_beat_y    (dec_beat_y),
      .dec_beat_group(dec_beat_group),
      .dec_beat_layer(dec_beat_layer),
      .dec_err_valid (dec_err_valid),
      .dec_err_cause (dec_err_cause),
      .dec_err_band  (dec_err_band),
      .dec_err_addr  (dec_err_addr),
      .dec_err_layer (dec_err_layer),
      .dec_err_old   (dec_err_old),
      .dec_idle      (dec_idle)
  );

  // RANDOM NUMBERS
  int unsigned rng_state;

  function automatic int unsigned next_random();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int pick(int low, int high);
    return low + int'(next_random() % (high - low + 1));
  endfunction

  function automatic bit chance(int percent);
    return pick(0, 99) < percent;
  endfunction

  function automatic logic [255:0] random_beat();
    logic [255:0] beat;
    for (int w = 0; w < 8; w++) beat[32*w+:32] = next_random();
    return beat;
  endfunction

  // BEATS AND EXPECTED BLOCKS
  typedef struct {
    logic [255:0] data;
    logic [1:0]   resp;
    logic [2:0]   index;
    logic [37:0]  desc;    // bank, plane, x, y, group, layer
    logic         comp;
    logic [3:0]   code;
    logic [7:0]   band;
    logic [39:0]  addr;
    logic         old;
    int           serial;
    bit           last;
  } beat_t;

  typedef struct {
    int           outputs;
    int           next;
    logic [255:0] beat      [BLOCK_BEATS];
    bit           check_data;
    logic [37:0]  desc;
    bit           coded;
    bit           quiet;
  } block_t;

  typedef struct {
    int          cause;
    logic [7:0]  band;
    logic [39:0] addr;
    logic        layer;
    logic        old;
    int          presented;
    bit          quiet;
  } error_t;

  beat_t  lanes         [IDS][$];  // beats still to present, per ID
  int     lane_blocks   [IDS];  // blocks in each lane
  block_t book          [int];  // blocks with output beats owed, by serial
  error_t errors        [$];
  error_t pending_errors[int];  // by serial, queued when the last beat is taken
  int     presented     [int];  // cycle the last input beat of a block was first offered, kept to the end
  int     serial_next;
  int     cycle;
  int     failures;
  bit     quiet;  // one block at a time with tbw always ready
  int     stall_percent;  // share of cycles with tbw_beat_ready low
  int     gap_percent;  // share of cycles with no beat offered
  int     owing;  // coded blocks whose first beat was taken and whose outputs are owed
  int     since_output;

  // Counts for the report
  int     blocks_done   [6];
  int     codes_done    [2]                [8];
  int     beats_out;
  int     errors_seen;
  int     quiet_worst_output;
  int     quiet_worst_error;
  int     busy_worst_output;
  int     resets;
  int     dropped;
  int     interleaved;
  int     held_cycles;

  function automatic void fail(string text);
    failures++;
    if (failures <= REPORT_LIMIT) $error("cycle %0d: %s", cycle, text);
  endfunction

  // BLOCK BUILDER
  function automatic logic [37:0] random_desc(int serial, bit layer);
    logic [12:0] x = 13'(serial);
    logic [12:0] y = 13'(serial >> 13);
    return {1'(next_random()), 1'(next_random()), x, y, 9'(next_random()), layer};
  endfunction

  function automatic int fmt_of(bit layer);
    return layer ? int'(cfg_ovl_fmt) : int'(cfg_fmt);
  endfunction

  // Puts one block in the lane of its ID.
  function automatic void add_block(kind_e kind, int id, int code_wanted);
    block_t      block;
    beat_t       beat;
    int          serial = serial_next++;
    bit          layer = 1'(next_random());
    int          fmt = fmt_of(layer);
    int          code;
    int          beats;
    int          cause = CAUSE_NONE;
    int          old_from;
    logic [31:0] word;
    logic [255:0] slot[BLOCK_BEATS];

    block.desc = random_desc(serial, layer);
    block.next = 0;
    block.coded = 1'b0;
    block.check_data = 1'b1;
    block.quiet = quiet;

    case (kind)
      KIND_PLAIN: begin
        beats = pick(1, 8);
        code = pick(0, 15);
        for (int b = 0; b < beats; b++) slot[b] = random_beat();
        for (int b = 0; b < beats; b++) block.beat[b] = slot[b];
      end
      KIND_RESERVED: begin
        beats = 8;
        code = pick(8, 15);
        for (int b = 0; b < beats; b++) slot[b] = random_beat();
        for (int b = 0; b < beats; b++) block.beat[b] = slot[b];
        for (int w = 0; w < WORDS; w++) ajg_comp_scratch_set_word(w, slot[w/8][32*(w%8)+:32]);
        cause = ajg_comp_scratch_decode(fmt, code);
        if (cause != CAUSE_RESERVED) fail($sformatf("the model gives cause %0d for code %0d", cause, code));
        cause = CAUSE_RESERVED;
      end
      default: begin
        code = ajg_comp_scratch_fill(fmt, int'(next_random()), kind == KIND_RAW ? 7 : code_wanted);
        if (kind == KIND_RAW && code != 7) fail($sformatf("the model filled code %0d for raw", code));
        if (kind != KIND_RAW && code != code_wanted)
          fail($sformatf("the model filled code %0d for code %0d", code, code_wanted));

        // Malformed blocks keep their code and get widths that do not fit it
        if (kind == KIND_WIDE || kind == KIND_LONG) begin
          logic [15:0] widths;
          int c = pick(0, 3);
          word = 32'(ajg_comp_scratch_word(1));
          widths = word[15:0];
          if (kind == KIND_WIDE) begin
            int limit = (fmt == FMT_ARGB2101010) ? (c == 3 ? 2 : 10) : 8;
            widths[4*c+:4] = 4'(pick(limit + 1, 15));
          end else begin
            // Every width within its component, with a sum above 4 code + 3
            int sum;
            do begin
              sum = 0;
              for (int k = 0; k < 4; k++) begin
                int limit = (fmt == FMT_ARGB2101010) ? (k == 3 ? 2 : 10) : 8;
                widths[4*k+:4] = 4'(pick(0, limit));
                sum += int'(widths[4*k+:4]);
              end
            end while (sum <= 4 * code + 3);
          end
          word[15:0] = widths;
          ajg_comp_scratch_set_word(1, int'(word));
        end

        for (int w = 0; w < WORDS; w++) begin
          word = 32'(ajg_comp_scratch_word(w));
          slot[w/8][32*(w%8)+:32] = word;
        end
        beats = code + 1;
        cause = ajg_comp_scratch_decode(fmt, code);
        if (kind == KIND_WIDE || kind == KIND_LONG) begin
          if (cause != CAUSE_FIT) fail($sformatf("the model gives cause %0d for a malformed block", cause));
          block.check_data = 1'b0;
        end else if (cause != 0) begin
          fail($sformatf("the model gives cause %0d for a block of code %0d", cause, code));
        end else begin
          cause = CAUSE_NONE;
        end
        for (int w = 0; w < WORDS; w++) block.beat[w/8][32*(w%8)+:32] = 32'(ajg_comp_scratch_element(w));
        block.coded = code < 7;
        if (kind == KIND_RAW) codes_done[fmt-1][7]++;
        else if (cause == CAUSE_NONE) codes_done[fmt-1][code]++;
      end
    endcase
    block.outputs = (kind == KIND_PLAIN) ? beats : BLOCK_BEATS;
    book[serial] = block;
    blocks_done[kind]++;

    // The beats, with a new frame perhaps starting in the middle
    old_from = chance(10) ? pick(0, beats - 1) : beats;
    beat.band = 8'(next_random());
    beat.addr = {8'(next_random()), 24'(next_random()), 8'd0};
    for (int b = 0; b < beats; b++) begin
      beat.data = slot[b];
      beat.resp = chance(3) ? 2'b10 : 2'b00;
      beat.index = 3'(b);
      beat.comp = kind != KIND_PLAIN;
      beat.code = 4'(code);
      beat.old = b >= old_from;
      beat.serial = serial;
      beat.last = b == beats - 1;

      // A decoded block takes its descriptor from its first beat only.
      beat.desc = (b == 0 || !block.coded) ? block.desc : {random_desc(int'(next_random()), layer)};
      lanes[id].push_back(beat);
    end
    lane_blocks[id]++;

    if (cause != CAUSE_NONE) begin
      error_t error;
      error.cause = cause;
      error.band = beat.band;
      error.addr = beat.addr;
      error.layer = beat.desc[0];
      error.old = beat.old;
      error.presented = -1;
      error.quiet = quiet;
      // Queued in take order by the driver
      pending_errors[serial] = error;
    end
  endfunction

  function automatic kind_e random_kind(int mix);
    int roll = pick(0, 99);
    case (mix)
      0: return KIND_CODED;
      default: begin
        if (roll < 20) return KIND_PLAIN;
        if (roll < 30) return KIND_RAW;
        if (roll < 86) return KIND_CODED;
        if (roll < 92) return KIND_RESERVED;
        if (roll < 96) return KIND_WIDE;
        return KIND_LONG;
      end
    endcase
  endfunction

  // DRIVER
  // Plays the read master's beat queue head: a beat stays until it is
  // taken, and the next beat comes from any ID with beats left.
  int     head_id;
  beat_t  head;
  bit     head_on;
  int     last_id;

  function automatic bit lanes_empty();
    for (int id = 0; id < IDS; id++) if (lanes[id].size() != 0) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit choose_head(output int id, output beat_t beat);
    int ready_ids[$];
    if (chance(gap_percent)) return 1'b0;
    for (int k = 0; k < IDS; k++) if (lanes[k].size() != 0) ready_ids.push_back(k);
    if (ready_ids.size() == 0) return 1'b0;
    id = ready_ids[pick(0, ready_ids.size() - 1)];
    beat = lanes[id].pop_front();
    if (id != last_id) interleaved++;
    last_id = id;
    if (beat.last) presented[beat.serial] = cycle + 1;
    return 1'b1;
  endfunction

  // Called at every rising edge after the checks, with the values from
  // before the edge.
  task automatic drive();
    int    next_id;
    beat_t next_beat;
    bit    taken = rst_n && head_on && dec_beat_ready;
    if (!rst_n && dec_beat_ready) fail("dec_beat_ready high in reset");
    if (taken) begin
      if (head.last) begin
        lane_blocks[head_id]--;
        if (pending_errors.exists(head.serial)) begin
          error_t error = pending_errors[head.serial];
          error.presented = presented[head.serial];
          errors.push_back(error);
          pending_errors.delete(head.serial);
        end
      end
      if (head.index == 0 && book.exists(head.serial) && book[head.serial].coded) owing++;
    end else if (head_on) begin
      held_cycles++;
    end
    if (taken || !head_on) begin
      if (choose_head(next_id, next_beat)) begin
        head_on <= 1'b1;
        head_id <= next_id;
        head <= next_beat;
      end else begin
        head_on <= 1'b0;
      end
    end
  endtask

  assign axr_beat_valid = head_on;
  assign axr_beat_data = head.data;
  assign axr_beat_resp = head.resp;
  assign axr_beat_index = head.index;
  assign {axr_beat_bank, axr_beat_plane, axr_beat_x, axr_beat_y, axr_beat_group, axr_beat_layer} = head.desc;
  assign axr_beat_id = 3'(head_id);
  assign axr_beat_comp = head.comp;
  assign axr_beat_code = head.code;
  assign axr_beat_band = head.band;
  assign axr_beat_addr = head.addr;
  assign axr_beat_old = head.old;

  // SCATTER SIDE
  int stall_left;

  always @(posedge clk) begin
    if (stall_left > 0) begin
      stall_left <= stall_left - 1;
      tbw_beat_ready <= 1'b0;
    end else if (chance(stall_percent)) begin
      stall_left <= pick(0, 12);
      tbw_beat_ready <= 1'b0;
    end else begin
      tbw_beat_ready <= 1'b1;
    end
  end

  // OUTPUT CHECK
  always @(posedge clk) begin
    cycle <= cycle + 1;
    since_output <= since_output + 1;
    if (rst_n && dec_beat_valid && tbw_beat_ready) begin
      automatic int serial = {dec_beat_y, dec_beat_x};
      since_output <= 0;
      beats_out++;
      if (!book.exists(serial)) begin
        fail($sformatf("output beat of no block (x %0d, y %0d, index %0d)", dec_beat_x, dec_beat_y,
                       dec_beat_index));
      end else begin
        automatic block_t block = book[serial];
        automatic logic [37:0] desc = {
          dec_beat_bank, dec_beat_plane, dec_beat_x, dec_beat_y, dec_beat_group, dec_beat_layer
        };
        if (desc != block.desc)
          fail($sformatf("block %0d beat %0d: descriptor %h, not %h", serial, dec_beat_index, desc, block.desc));
        if (int'(dec_beat_index) != block.next)
          fail($sformatf("block %0d: beat %0d out, %0d expected", serial, dec_beat_index, block.next));
        if (block.check_data && dec_beat_data !== block.beat[block.next])
          fail($sformatf("block %0d beat %0d: data\n  %h\nexpected\n  %h", serial, block.next, dec_beat_data,
                         block.beat[block.next]));
        block.next++;
        if (block.next == block.outputs) begin
          if (block.coded) begin
            automatic int latency = presented.exists(serial) ? cycle - presented[serial] : 0;
            owing--;
            if (block.quiet) begin
              if (latency > OUTPUT_BUDGET)
                fail($sformatf("block %0d: last beat out %0d cycles after its last input beat", serial, latency));
              if (latency > quiet_worst_output) quiet_worst_output = latency;
            end else if (latency > busy_worst_output) begin
              busy_worst_output = latency;
            end
          end
          book.delete(serial);
        end else begin
          book[serial] = block;
        end
      end
    end

    // decode errors
    if (rst_n && dec_err_valid) begin
      errors_seen++;
      if (errors.size() == 0) begin
        fail($sformatf("decode error with cause %0d and none expected", dec_err_cause));
      end else begin
        automatic error_t error = errors.pop_front();
        automatic int latency = cycle - error.presented;
        if (int'(dec_err_cause) != error.cause || dec_err_band != error.band || dec_err_addr != error.addr ||
            dec_err_layer != error.layer || dec_err_old != error.old)
          fail($sformatf("decode error cause %0d band %0d addr %h layer %0d old %0d, expected %0d %0d %h %0d %0d",
                         dec_err_cause, dec_err_band, dec_err_addr, dec_err_layer, dec_err_old, error.cause,
                         error.band, error.addr, error.layer, error.old));
        if (error.quiet) begin
          if (latency > ERROR_BUDGET) fail($sformatf("decode error %0d cycles after the last input beat", latency));
          if (latency > quiet_worst_error) quiet_worst_error = latency;
        end
      end
    end

    // idle
    if (rst_n && owing > 0 && dec_idle) fail($sformatf("dec_idle with %0d blocks owing beats", owing));

    drive();
  end

  // PHASES
  task automatic drain();
    while ((!lanes_empty() || head_on || book.size() != 0 || errors.size() != 0) && since_output <= WATCHDOG)
      @(negedge clk);
    repeat (30) @(negedge clk);
    if (!lanes_empty() || head_on || book.size() != 0)
      fail($sformatf("watchdog: %0d blocks still owe beats", book.size()));
    if (errors.size() != 0) fail($sformatf("%0d decode errors never reported", errors.size()));
    if (!dec_idle) fail("dec_idle low after every block left");
  endtask

  task automatic set_formats();
    cfg_fmt = chance(50) ? 3'(FMT_ARGB8888) : 3'(FMT_ARGB2101010);
    cfg_ovl_fmt = chance(50) ? 3'(FMT_ARGB8888) : 3'(FMT_ARGB2101010);
  endtask

  // Every coded length, raw, reserved and malformed, one block at a time
  task automatic run_quiet();
    quiet = 1'b1;
    stall_percent = 0;
    gap_percent = 0;
    for (int fmt_pair = 0; fmt_pair < 2; fmt_pair++) begin
      cfg_fmt = fmt_pair ? 3'(FMT_ARGB2101010) : 3'(FMT_ARGB8888);
      cfg_ovl_fmt = cfg_fmt;
      for (int kind = KIND_RAW; kind <= KIND_LONG; kind++) begin
        for (int code = 0; code < 7; code++) begin
          if ((kind == KIND_RAW || kind == KIND_RESERVED) && code > 0) continue;
          add_block(kind_e'(kind), pick(0, IDS - 1), code);
          drain();
        end
      end
    end
    quiet = 1'b0;
  endtask

  // Interleaved IDs and backpressure
  task automatic run_random(int blocks, int mix, int stall, int gap, bit one_beat, int reset_at);
    int made = 0;
    bit reset_done = reset_at < 0;
    stall_percent = stall;
    gap_percent = gap;
    set_formats();
    while (made < blocks) begin
      for (int id = 0; id < IDS && made < blocks; id++) begin
        if (lane_blocks[id] < pick(1, MAX_BLOCKS)) begin
          add_block(random_kind(mix), id, one_beat ? 0 : pick(0, 6));
          made++;
        end
      end
      if (made >= reset_at && !reset_done) begin
        reset_in_traffic();
        reset_done = 1'b1;
      end
      @(negedge clk);
      if (since_output > WATCHDOG) begin
        fail("watchdog: no output beat while beats are owed");
        break;
      end
    end
    drain();
  endtask

  // A reset with blocks in flight, and a beat offered in the first cycle after it
  task automatic reset_in_traffic();
    repeat (pick(5, 60)) @(negedge clk);
    dropped += owing;
    rst_n = 1'b0;
    resets++;
    @(negedge clk);
    for (int id = 0; id < IDS; id++) begin
      lanes[id].delete();
      lane_blocks[id] = 0;
    end
    book.delete();
    errors.delete();
    pending_errors.delete();
    presented.delete();
    owing = 0;
    head_on = 1'b0;

    // offered in reset, and taken no earlier than the cycle after it
    add_block(KIND_CODED, pick(0, IDS - 1), pick(0, 6));
    repeat (pick(1, 4)) @(negedge clk);
    rst_n = 1'b1;
  endtask

  initial begin
    int unsigned seed;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = seed * 32'h2545f491 + 32'h6b43a9b5;
    if (rng_state == 0) rng_state = 1;
    serial_next = 1;
    last_id = -1;
    for (int id = 0; id < IDS; id++) lane_blocks[id] = 0;

    #2 rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    run_quiet();
    run_random(3000, 1, 20, 10, 1'b0, -1);
    run_random(1500, 1, 50, 0, 1'b0, -1);
    run_random(800, 0, 0, 0, 1'b1, -1);
    run_random(800, 0, 30, 0, 1'b1, -1);
    run_random(1500, 1, 20, 5, 1'b0, 700);
    run_random(1000, 1, 5, 30, 1'b0, -1);

    for (int f = 0; f < 2; f++)
      for (int code = 0; code < 8; code++)
        if (codes_done[f][code] == 0) fail($sformatf("no %s block of code %0d", f ? "ARGB2101010" : "ARGB8888", code));
    if (resets == 0 || dropped == 0) fail("the reset found no block in flight");
    if (held_cycles == 0) fail("no beat was held at the head");

    $display("seed %0d: %0d blocks (%0d plain, %0d raw, %0d coded, %0d reserved, %0d too wide, %0d too long)", seed,
             serial_next - 1, blocks_done[KIND_PLAIN], blocks_done[KIND_RAW], blocks_done[KIND_CODED],
             blocks_done[KIND_RESERVED], blocks_done[KIND_WIDE], blocks_done[KIND_LONG]);
    $display("%0d output beats, %0d decode errors, %0d ID changes at the head, %0d cycles a head beat waited",
             beats_out, errors_seen, interleaved, held_cycles);
    $display("last output beat after the last input beat: at most %0d cycles alone (budget %0d), %0d under load",
             quiet_worst_output, OUTPUT_BUDGET, busy_worst_output);
    $display("decode error after the last input beat: at most %0d cycles alone (budget %0d)", quiet_worst_error,
             ERROR_BUDGET);
    $display("%0d reset with %0d blocks in flight", resets, dropped);
    if (failures == 0) $display("PASS");
    else $display("FAIL: %0d errors", failures);
    $finish;
  end

endmodule
