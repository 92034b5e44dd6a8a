// Register mirror, frame-lock timing and pixel checker of the partner instance.
module ajg_pair_monitor #(
    parameter int MAX_LINE = 512
) (
    input  logic        clk,
    input  logic        rst_n,
    input  longint      cycle,
    input  logic        active,    // checks run only while the pair is in use
    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [11:0] paddr,
    input  logic [31:0] pwdata,
    input  logic [3:0]  pstrb,
    input  logic        pready,
    input  logic        arvalid,
    input  logic        arready,
    input  logic [39:0] araddr,
    input  logic [7:0]  arlen,
    input  logic        pix_valid,
    input  logic [59:0] pix_data,
    input  logic        pix_line_start,
    input  logic        pix_frame_start,
    input  logic        frame_lock_in,
    input  logic        frame_lock_out
);
  import ajg_tb_pkg::*;

  localparam longint NEVER = 64'h7FFF_FFFF_FFFF_FFFF;
  localparam int LOST_AFTER = 64;
  localparam int LOCK_OFF = 0;
  localparam int LOCK_MASTER = 1;
  localparam int LOCK_SLAVE = 2;

  typedef struct {
    longint de;
    int     x;
    int     y;
    bit     line_start;
    bit     frame_start;
    bit     last;
    bit     must_fill;
  } pair_t;

  // One frame start of this instance as predicted
  typedef struct {
    longint first;
    longint previous_end;  // E of the frame before, the start's own E for the first frame
    bit     locked;
    bit     after_hold;
    bit     timed_out;
  } start_t;

  // MIRROR
  regfile_t shadow;
  regfile_t current_regs;
  regfile_t prior_regs;
  bit enable;
  bit pending;
  bit applied_since_reset;
  longint first_apply_cycle;
  longint enable_cycle;
  longint apply_at;

  // REFERENCE TIMING
  bit running;
  longint frame_first;
  longint frame_end;
  longint acc;
  int slot;
  int line;
  bit line_begins;
  longint fill_from_de;
  bit frame_latched;
  bit frame_start_due;
  longint cadence_held_until;  // last cycle on the cadence before the latch
  longint held_num;
  longint held_den;

  // FRAME LOCK
  bit locked;
  bit pulse_seen;
  bit holding;
  longint hold_start;  // E at which the hold began
  longint hold_limit;  // last cycle the hold may wait for a pulse
  bit start_unknown;  // hold timed out: the start is taken from the first pair
  longint start_earliest;
  longint start_latest;
  bit last_timed_out;
  longint last_end;
  int lock_drops;
  longint drop_cycles[$];
  longint pulse_cycles[$];
  start_t starts[$];

  // CHECKING
  bit fill_allowed;
  bit verbose = 1;
  pair_t expected[$];
  frame_t current;
  frame_t frames[$];
  int frames_closed;
  int frames_started;
  bit [31:0] crc_state;
  bit frame_open;

  function automatic int lock_mode();
    return current_regs[AJG_REG_CTRL/4][AJG_CTRL_LOCK_MSB:AJG_CTRL_LOCK_LSB];
  endfunction

  function automatic void apply_copy(const ref regfile_t regs);
    prior_regs = current_regs;
    current_regs = regs;
  endfunction

  // A pending commit whose shadow values fail the checks is dropped whole
  function automatic bit apply_pending(longint c);
    pending = 0;
    if (reject_cause(shadow, MAX_LINE) != 0) begin
      if (verbose) $display("[%0d] partner commit rejected at the apply", c);
      return 0;
    end
    apply_copy(shadow);
    return 1;
  endfunction

  function automatic void reset_state();
    for (int i = 0; i < REG_WORDS; i++) begin
      shadow[i] = 0;
      current_regs[i] = 0;
      prior_regs[i] = 0;
    end
    enable = 0;
    pending = 0;
    applied_since_reset = 0;
    first_apply_cycle = -1;
    enable_cycle = -1;
    apply_at = NEVER;
    running = 0;
    frame_first = NEVER;
    frame_end = NEVER;
    fill_from_de = NEVER;
    frame_latched = 0;
    frame_start_due = 0;
    cadence_held_until = -1;
    expected.delete();
    frame_open = 0;
    line_begins = 0;
    locked = 0;
    pulse_seen = 0;
    holding = 0;
    start_unknown = 0;
    last_end = -1;
  endfunction

  // Clears the records kept across resets
  function automatic void clear_records();
    frames.delete();
    frames_closed = 0;
    frames_started = 0;
    lock_drops = 0;
    drop_cycles.delete();
    pulse_cycles.delete();
    starts.delete();
    fill_allowed = 0;
  endfunction

  initial begin
    reset_state();
    clear_records();
  end

  function automatic void start_frame(longint first, bit after_hold, bit timed_out);
    start_t record;
    frame_first = first;
    acc = 0;
    slot = 0;
    line = 0;
    line_begins = 1;
    fill_from_de = NEVER;
    frame_latched = 0;
    frame_start_due = 1;
    frame_end = NEVER;
    record.first = first;
    record.previous_end = last_end;
    record.locked = locked;
    record.after_hold = after_hold;
    record.timed_out = timed_out;
    starts.push_back(record);
    frames_started++;
    if (verbose && (after_hold || starts.size() == 1 || starts[$].locked != starts[$-1].locked))
      $display("[%0d] partner frame %0d starts in cycle %0d, %s%s", cycle, frames_started - 1, first,
               locked ? "locked" : "unlocked", timed_out ? ", after a hold that ran out" : "");
  endfunction

  // TIMING GENERATOR STEP
  function automatic void step_timing(longint c);
    longint num = current_regs[AJG_REG_CADENCE_NUM/4];
    longint den = current_regs[AJG_REG_CADENCE_DEN/4];
    int half, h_start, h_active, v_start, v_active, v_total;

    if (c <= cadence_held_until) begin
      num = held_num;
      den = held_den;
    end

    // One latch a frame. The latch line is judged by the new copy, a slot in
    // the latch cycle included, while the cadence stays the old one to T + 1.
    if (line_begins && !frame_latched && line == current_regs[AJG_REG_LATCH_LINE/4]) begin
      frame_latched = 1;
      if (pending && apply_pending(c)) begin
        held_num = num;
        held_den = den;
        cadence_held_until = c + 1;
        if (verbose) $display("[%0d] partner latch applies commit", c);
      end
    end
    line_begins = 0;

    half = current_regs[AJG_REG_H_TOTAL/4] / 2;
    h_start = current_regs[AJG_REG_H_ACTIVE_START/4];
    h_active = current_regs[AJG_REG_H_ACTIVE/4];
    v_start = current_regs[AJG_REG_V_ACTIVE_START/4];
    v_active = current_regs[AJG_REG_V_ACTIVE/4];
    v_total = current_regs[AJG_REG_V_TOTAL/4];
    if (acc + num >= den) begin
      if (line >= v_start && line < v_start + v_active && 2 * slot >= h_start && 2 * slot < h_start + h_active) begin
        pair_t pair;
        pair.de = c + L_DEADLINE;
        pair.x = 2 * slot - h_start;
        pair.y = line - v_start;
        pair.line_start = pair.x == 0;
        pair.frame_start = frame_start_due;
        frame_start_due = 0;
        pair.last = line == v_start + v_active - 1 && 2 * slot + 2 >= h_start + h_active;
        pair.must_fill = pair.de >= fill_from_de;
        expected.push_back(pair);
      end
      acc = acc + num - den;
      slot++;
      if (slot == half) begin
        slot = 0;
        line++;
        line_begins = 1;
        if (line == v_total) frame_end = c + 1;
      end
    end else begin
      acc = acc + num;
    end
  endfunction

  // FRAME END AND LOCK
  function automatic void frame_end_step(longint c, bit pulse);
    last_end = c;
    if (!enable) begin
      running = 0;
      locked = 0;
      frame_first = NEVER;
      frame_end = NEVER;
      if (pending) apply_at = c + STOP_DRAIN + 1;
      if (verbose) $display("[%0d] partner generator stops", c);
      return;
    end
    if (lock_mode() != LOCK_SLAVE) begin
      locked = 0;
      start_frame(c + 4, 0, 0);
    end else if (locked) begin
      if (!pulse) begin
        locked = 0;
        lock_drops++;
        drop_cycles.push_back(c);
        if (verbose) $display("[%0d] partner expected a lock pulse and drops lock", c);
      end
      start_frame(c + 4, 0, 0);
    end else if (pulse) begin
      locked = 1;
      start_frame(c + 4, 0, 0);
    end else if (pulse_seen) begin
      holding = 1;
      hold_start = c;
      hold_limit = c + frame_cycles(current_regs);
      frame_first = NEVER;
      frame_end = NEVER;
      if (verbose) $display("[%0d] partner holds for a lock pulse", c);
    end else begin
      start_frame(c + 4, 0, 0);
    end
    pulse_seen = 0;
  endfunction

  // APB WRITES AS THE BLOCK SEES THEM
  function automatic void observe_write(longint c);
    int offset = {paddr[11:2], 2'b00};
    bit [31:0] mask = 0;
    bit [31:0] value;
    for (int b = 0; b < 4; b++) if (pstrb[b]) mask[8*b+:8] = 8'hFF;

    if (offset == AJG_REG_COMMIT) begin
      if (pstrb[0] && pwdata[0] && reject_cause(shadow, MAX_LINE) == 0) begin
        pending = 1;
        if (!running) apply_at = c + 1;
      end
      return;
    end
    if (offset == AJG_REG_CTRL && pstrb[0]) begin
      if (enable && !pwdata[AJG_CTRL_ENABLE] && running && fill_from_de == NEVER && c >= frame_first)
        fill_from_de = c + 2;
      if (!enable && pwdata[AJG_CTRL_ENABLE]) enable_cycle = c;
      enable = pwdata[AJG_CTRL_ENABLE];
    end
    if (is_shadow(offset)) begin
      value = (shadow[offset/4] & ~mask) | (pwdata & mask);
      shadow[offset/4] = value & rw_mask(offset);
    end
  endfunction

  // AR ADDRESS CHECK
  // The partner's AXI slave leaves this check to the monitor, because the
  // package copy of the active registers belongs to the first instance.
  function automatic void check_read(longint addr, int len);
    for (int beat = 0; beat < len; beat++) begin
      longint beat_addr = addr + 32 * beat;
      if (!beat_needed(current_regs, beat_addr) && !beat_needed(prior_regs, beat_addr) &&
          !ovl_beat_needed(current_regs, beat_addr) && !ovl_beat_needed(prior_regs, beat_addr))
        tb_error($sformatf("partner AXI: read of 0x%010h holds no element the frame needs", beat_addr));
    end
  endfunction

  // PIXEL CHECK
  function automatic void pixel_error(string msg);
    if (current.bad_pixels < 4) tb_error(msg);
    else tb_error_repeat();
    current.bad_pixels++;
  endfunction

  // First cycle of a frame whose first active pair left in cycle c
  function automatic longint first_from_pair(longint c);
    longint half = current_regs[AJG_REG_H_TOTAL/4] / 2;
    longint first_slot = current_regs[AJG_REG_V_ACTIVE_START/4] * half + current_regs[AJG_REG_H_ACTIVE_START/4] / 2;
    return c - D_OUT - L_DEADLINE - slot_offset(current_regs, first_slot);
  endfunction

  function automatic void check_pair(longint c);
    pair_t pair;
    int delay;
    bit [29:0] seen[2];
    bit [29:0] want[2];
    bit [29:0] fill_color = current_regs[AJG_REG_FILL_COLOR/4][29:0];
    bit is_fill;

    if (expected.size() == 0) begin
      tb_error($sformatf("partner: pix_valid in cycle %0d with no active slot due", c));
      return;
    end
    pair = expected.pop_front();
    delay = int'(c - pair.de);
    if (!frame_open) begin
      frame_open = 1;
      crc_state = 32'hFFFF_FFFF;
      current.index = frames_closed;
      current.first_cycle = frame_first;
      current.fill = 0;
      current.delay_min = delay;
      current.delay_max = delay;
      current.pairs = 0;
      current.bad_delays = 0;
      current.bad_pixels = 0;
      current.fill_color = fill_color;
    end
    if (delay < current.delay_min) current.delay_min = delay;
    if (delay > current.delay_max) current.delay_max = delay;
    current.pairs++;
    if (delay != D_OUT) begin
      if (current.bad_delays == 0)
        $display("partner pair (%0d, %0d): DE in cycle %0d, pix_valid in %0d, delay %0d", pair.x, pair.y, pair.de,
                 c, delay);
      current.bad_delays++;
    end
    if (pix_line_start !== pair.line_start || pix_frame_start !== pair.frame_start)
      tb_error($sformatf("partner pair (%0d, %0d): line_start %b frame_start %b, expected %b %b", pair.x, pair.y,
                         pix_line_start, pix_frame_start, pair.line_start, pair.frame_start));

    seen[0] = pix_data[29:0];
    seen[1] = pix_data[59:30];
    for (int i = 0; i < 2; i++) begin
      crc_state = ajg_crc_pixel(crc_state, int'(seen[i]));
      want[i] = 30'(ajg_model_pixel(pair.x + i, pair.y));
    end
    is_fill = seen[0] == fill_color && seen[1] == fill_color;

    if (pair.must_fill || current.fill) begin
      if (!is_fill)
        pixel_error($sformatf("partner frame %0d pair (%0d, %0d) cycle %0d: 0x%08h 0x%08h, expected FILL_COLOR 0x%08h",
                              current.index, pair.x, pair.y, c, seen[0], seen[1], fill_color));
    end else if (seen[0] != want[0] || seen[1] != want[1]) begin
      if (is_fill && fill_allowed) begin
        current.fill = 1;
        current.fill_x = pair.x;
        current.fill_y = pair.y;
        current.fill_cycle = c;
        current.fill_de = pair.de;
      end else begin
        pixel_error($sformatf("partner frame %0d pair (%0d, %0d) cycle %0d: seen 0x%08h 0x%08h, expected 0x%08h 0x%08h%s",
                              current.index, pair.x, pair.y, c, seen[0], seen[1], want[0], want[1],
                              is_fill ? " (unexpected fill)" : ""));
      end
    end
    if (pair.must_fill && !current.fill) begin
      current.fill = 1;
      current.fill_x = pair.x;
      current.fill_y = pair.y;
      current.fill_cycle = c;
      current.fill_de = pair.de;
    end
    if (pair.last) close_frame();
  endfunction

  function automatic void close_frame();
    if (current.bad_delays > 0)
      tb_error($sformatf("partner frame %0d: DE to pix_valid delay %0d to %0d cycles on %0d of %0d pairs, expected %0d",
                         current.index, current.delay_min, current.delay_max, current.bad_delays, current.pairs,
                         D_OUT));
    if (current.bad_pixels > 4) $display("partner frame %0d: %0d wrong pairs in all", current.index, current.bad_pixels);
    current.crc_seen = ~crc_state;
    current.crc_model = 32'(ajg_model_frame_crc());
    if (!current.fill && current.crc_seen != current.crc_model)
      tb_error($sformatf("partner frame %0d: CRC of output 0x%08h, model 0x%08h", current.index, current.crc_seen,
                         current.crc_model));
    if (verbose)
      $display("[%0d] partner frame %0d out: delay min %0d max %0d, %0d pairs, CRC 0x%08h%s", cycle, current.index,
               current.delay_min, current.delay_max, current.pairs, current.crc_seen,
               current.fill ? $sformatf(", fill from (%0d, %0d)", current.fill_x, current.fill_y) : "");
    frames.push_back(current);
    frames_closed++;
    frame_open = 0;
  endfunction

  // CYCLE STEP
  always @(posedge clk) begin : step
    longint c;
    longint e;
    bit pulse;
    c = cycle;
    pulse = frame_lock_in === 1'b1;
    if (!active) begin
      reset_state();
    end else if (!rst_n) begin
      reset_state();
      if (c > 0 && (pix_valid === 1'b1 || frame_lock_out === 1'b1 || arvalid === 1'b1))
        tb_error($sformatf("partner output active in reset, cycle %0d", c));
    end else begin
      if (pulse) pulse_cycles.push_back(c);

      // commit applied while stopped
      if (c == apply_at) begin
        apply_at = NEVER;
        if (pending && !running && apply_pending(c)) begin
          if (!applied_since_reset) first_apply_cycle = c;
          applied_since_reset = 1;
          if (verbose) $display("[%0d] partner commit applied while stopped", c);
        end
      end

      // start from the stopped state, unlocked
      if (!running && enable && applied_since_reset) begin
        e = enable_cycle + 2;
        if (first_apply_cycle + 2 > e) e = first_apply_cycle + 2;
        if (e <= c) e = c + 1;
        running = 1;
        locked = 0;
        pulse_seen = 0;
        last_end = -1;
        frame_end = e;
        frame_first = NEVER;
        if (verbose) $display("[%0d] partner generator start, E expected in cycle %0d", c, e);
      end

      if (running && !start_unknown && c >= frame_first && c < frame_end) step_timing(c);

      // a pulse before E belongs to the frame that ends at E
      // The generator is stopped until the start's own E, so no pulse
      // counts while last_end is still -1.
      if (running && last_end >= 0 && !holding && !start_unknown && c < frame_end && pulse) pulse_seen = 1;
      if (start_unknown && pulse)
        tb_error($sformatf("partner: lock pulse in cycle %0d while the frame start is not yet known", c));

      if ((frame_lock_out === 1'b1) != (running && c == frame_end && enable && lock_mode() != LOCK_SLAVE))
        tb_error($sformatf("partner frame_lock_out %b in cycle %0d, E expected in %0d, LOCK_MODE %0d", frame_lock_out,
                           c, running ? frame_end : -1, lock_mode()));

      if (running && c == frame_end) begin
        frame_end_step(c, pulse);
      end else if (holding) begin
        if (pulse) begin
          holding = 0;
          locked = 1;
          start_frame(c + 4, 1, 0);
        end else if (c >= hold_limit) begin
          holding = 0;
          start_unknown = 1;
          start_earliest = hold_start + 4;
          start_latest = hold_limit + 4;
          if (verbose) $display("[%0d] partner hold ran out, waiting for its next frame", c);
        end
      end

      if (psel && penable && pready === 1'b1 && pwrite) observe_write(c);
      if (arvalid === 1'b1 && arready === 1'b1) check_read(araddr, arlen + 1);

      // pairs
      if (pix_valid === 1'b1 && start_unknown) begin
        e = first_from_pair(c);
        start_unknown = 0;
        if (e < start_earliest || e > start_latest)
          tb_error($sformatf("partner: frame after a hold from E %0d starts in cycle %0d, expected %0d to %0d",
                             hold_start, e, start_earliest, start_latest));
        start_frame(e, 1, 1);
        for (longint k = e; k <= c; k++) step_timing(k);
      end
      if (pix_valid === 1'b1) check_pair(c);
      else begin
        if (pix_line_start === 1'b1 || pix_frame_start === 1'b1)
          tb_error($sformatf("partner: line or frame start without pix_valid in cycle %0d", c));
        if (expected.size() > 0 && expected[0].de + D_OUT + LOST_AFTER < c) begin
          tb_error($sformatf("partner pair (%0d, %0d) with DE in cycle %0d never left", expected[0].x, expected[0].y,
                             expected[0].de));
          void'(expected.pop_front());
        end
      end
    end
  end

endmodule
