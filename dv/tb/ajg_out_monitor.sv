// Register mirror, reference timing generator and pixel checker.
module ajg_out_monitor #(
    parameter int MAX_LINE = 512
) (
    input  logic        clk,
    input  logic        rst_n,
    input  longint      cycle,
    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [11:0] paddr,
    input  logic [31:0] pwdata,
    input  logic [3:0]  pstrb,
    input  logic        pready,
    input  logic        pslverr,
    input  logic        pix_valid,
    input  logic [59:0] pix_data,
    input  logic        pix_line_start,
    input  logic        pix_frame_start,
    input  logic        frame_lock_out
);
  import ajg_tb_pkg::*;

  localparam longint NEVER = 64'h7FFF_FFFF_FFFF_FFFF;
  localparam int LOST_AFTER = 64;  // cycles past its due time before a pair counts as lost

  typedef struct {
    longint de;
    int     x;
    int     y;
    bit     line_start;
    bit     frame_start;
    bit     last;
    bit     must_fill;
    int     copy;  // active copy of the slot, by apply count
    bit     window;
    bit [29:0] bg;
    bit [29:0] fill;
  } pair_t;

  typedef struct {
    longint    de;
    bit [31:0] color_ctrl;
  } window_pair_t;

  typedef struct {
    longint    cycle;
    bit [31:0] value;
  } shift_write_t;

  typedef struct {
    longint    cycle;
    int        band;
    bit [31:0] raw;
    bit [31:0] latched;
  } shift_event_t;

  // MIRROR
  regfile_t shadow;
  regfile_t pending_copy;
  bit enable;
  bit pending;
  bit applied_since_reset;
  longint first_apply_cycle;
  longint enable_cycle;
  longint apply_at;
  cause_t last_cause;
  bit last_commit_rejected;
  longint last_commit_cycle;
  bit last_apply_rejected;  // the last pending commit failed its checks when applied
  longint last_reject_cycle;  // cycle of that apply
  int latch_count;
  longint last_latch_cycle;
  longint last_apply_cycle;
  int copy_serial;  // copies applied since time 0
  longint copy_change_first;  // first cycle of the last frame whose latch applied a commit

  // REFERENCE TIMING
  bit running;  // a frame is scheduled or in progress
  longint frame_first;
  longint frame_end;  // predicted E of the frame in progress
  longint acc;
  int slot;
  int line;
  bit line_begins;
  longint fill_from_de;
  longint line_starts[$];
  int frames_started;
  bit frame_start_due;
  longint cadence_held_until;  // last cycle on the cadence before the latch
  longint held_num;
  longint held_den;

  // PER-BAND SHIFT
  localparam int SHIFT_LOG_DEPTH = 4096;
  bit [31:0] shift_live;
  shift_write_t shift_writes[$];  // every SHIFT write with its completion cycle W
  shift_event_t shift_events[$];  // every latch event with its cycle Q
  longint shift_plan[$];  // event cycles of this frame, predicted at its latch
  bit shift_to_model = 1;
  bit frame_latched;
  bit frame_prefetched;
  longint frame_prefetch_cycle;
  longint frame_latch_cycle;
  int frame_latch_line;

  // TABLE PORT MIRROR
  bit [31:0] color_table;
  bit [31:0] color_index;
  bit [31:0] color_data_b;

  // Window pairs with the COLOR_CTRL they run with, for the table port waits
  bit record_window = 0;
  window_pair_t window_pairs[$];

  // Output pixels of one frame, for frame against frame comparisons
  int capture_index = -1;
  bit [29:0] captured[$];

  // CHECKING
  bit fill_allowed;
  bit verbose = 1;
  pair_t expected[$];
  frame_t current;
  frame_t frames[$];
  int frames_closed;
  bit [31:0] crc_state;
  bit [31:0] crc_expected_state;
  bit frame_open;
  event frame_closed;

  // EXTERNAL CONTROLS
  function automatic void apply_copy(const ref regfile_t regs);
    previous_regs = active_regs;
    active_regs = regs;
    ajg_model_set(AJG_REG_CTRL, regs[AJG_REG_CTRL/4] & 32'h32);
    for (int offset = AJG_REG_SRC0_BASE_LO; offset <= AJG_REG_QOS_WM; offset += 4)
      ajg_model_set(offset, regs[offset/4]);
    ajg_model_set(AJG_REG_COLOR_CTRL, regs[AJG_REG_COLOR_CTRL/4]);
    ajg_model_set(AJG_REG_SHIFT_CTRL, regs[AJG_REG_SHIFT_CTRL/4]);
    for (int offset = AJG_REG_OVL_CTRL; offset <= AJG_REG_OVL_H; offset += 4) ajg_model_set(offset, regs[offset/4]);
    last_apply_cycle = cycle;
    copy_serial++;
  endfunction

  // A pending commit is checked again on the shadow values it would apply.
  // A copy that fails is dropped whole and reported like a rejected COMMIT.
  function automatic bit apply_pending(longint c);
    cause_t cause = reject_cause(shadow, MAX_LINE);
    pending = 0;
    last_apply_rejected = cause != 0;
    if (cause != 0) begin
      last_cause = cause;
      last_commit_rejected = 1;
      last_reject_cycle = c;
      if (verbose) $display("[%0d] commit rejected at the apply, cause 0x%04h", c, cause);
      return 0;
    end
    apply_copy(shadow);
    return 1;
  endfunction

  function automatic void reset_state();
    for (int i = 0; i < REG_WORDS; i++) begin
      shadow[i] = 0;
      pending_copy[i] = 0;
      active_regs[i] = 0;
      previous_regs[i] = 0;
    end
    enable = 0;
    pending = 0;
    applied_since_reset = 0;
    first_apply_cycle = -1;
    enable_cycle = -1;
    apply_at = NEVER;
    last_cause = 0;
    last_commit_rejected = 0;
    last_commit_cycle = -1;
    last_apply_rejected = 0;
    last_reject_cycle = -1;
    running = 0;
    frame_first = NEVER;
    frame_end = NEVER;
    fill_from_de = NEVER;
    frame_start_due = 0;
    cadence_held_until = -1;
    copy_change_first = NEVER;
    expected.delete();
    frame_open = 0;
    line_begins = 0;
    color_table = 0;
    color_index = 0;
    color_data_b = 0;
    window_pairs.delete();
    shift_live = 0;
    shift_writes.delete();
    shift_events.delete();
    shift_plan.delete();
    band_shift.delete();
    band_event.delete();
    shift_frame_first = NEVER;
    frame_latched = 0;
    frame_prefetched = 0;
    frame_latch_cycle = -1;
    ajg_model_shift_clear();
  endfunction

  initial begin
    reset_state();
    frames_closed = 0;
    frames_started = 0;
    latch_count = 0;
    last_latch_cycle = -1;
    copy_serial = 0;
    fill_allowed = 0;
  end

  // Frame line in progress at cycle c of the current frame
  function automatic int line_at(longint c);
    int n = 0;
    foreach (line_starts[i]) if (line_starts[i] <= c) n = i;
    return n;
  endfunction

  function automatic longint line_start_cycle(int n);
    if (n < line_starts.size()) return line_starts[n];
    return frame_first + line_offset(active_regs, n);
  endfunction

  function automatic void start_frame(longint first);
    frame_first = first;
    acc = 0;
    slot = 0;
    line = 0;
    line_begins = 1;
    fill_from_de = NEVER;
    frame_start_due = 1;
    line_starts.delete();
    frame_end = NEVER;
    frame_latched = 0;
    frame_prefetched = 0;
    shift_plan.delete();
    shift_frame_first = first;
  endfunction

  function automatic bit in_window(int x, int y);
    int win_x = active_regs[AJG_REG_WIN_X/4], win_y = active_regs[AJG_REG_WIN_Y/4];
    return x >= win_x && x < win_x + out_w(active_regs) && y >= win_y && y < win_y + out_h(active_regs);
  endfunction

  // PER-BAND SHIFT
  // SHIFT as it stands in cycle q: the last write that completed in q - 1
  // or earlier
  function automatic bit [31:0] shift_value_at(longint q);
    for (int i = shift_writes.size() - 1; i >= 0; i--)
      if (shift_writes[i].cycle <= q - 1) return shift_writes[i].value;
    return 0;
  endfunction

  // SHIFT_STATUS for a read that completes in cycle r. An event in r - 1
  // or r may or may not show yet, so its value is returned as `late`.
  function automatic bit [31:0] shift_status_at(longint r, output bit [31:0] late, output bit has_late);
    bit [31:0] shown = 0;
    has_late = 0;
    late = 0;
    foreach (shift_events[i]) begin
      if (shift_events[i].cycle <= r - 2) shown = shift_events[i].latched;
      else if (shift_events[i].cycle <= r) begin
        late = shift_events[i].latched;
        has_late = 1;
      end
    end
    return shown;
  endfunction

  // One band takes SHIFT in cycle c. The model gets the raw word and must
  // agree with the testbench on the clamp and rounding.
  function automatic void latch_shift(int band, longint c);
    shift_event_t event_record;
    bit [31:0] raw = shift_value_at(c);
    bit [31:0] latched = shift_latched(active_regs, raw);
    bit [31:0] model_latched;

    if (shift_to_model) ajg_model_shift_band(band, int'(raw));
    model_latched = 32'(ajg_model_shift_latched(int'(raw)));
    if (model_latched != latched)
      tb_error($sformatf("band %0d: SHIFT 0x%08h latches as 0x%08h in the model, 0x%08h by the specification", band,
                         raw, model_latched, latched));
    if (band >= shift_plan.size() || shift_plan[band] != c)
      tb_error($sformatf("band %0d: latch event in cycle %0d, predicted %s", band, c,
                         band < shift_plan.size() ? $sformatf("in cycle %0d", shift_plan[band]) : "none"));
    band_shift[band] = latched;
    band_event[band] = c;
    event_record.cycle = c;
    event_record.band = band;
    event_record.raw = raw;
    event_record.latched = latched;
    shift_events.push_back(event_record);
    if (shift_events.size() > SHIFT_LOG_DEPTH) void'(shift_events.pop_front());
    if (verbose && shift_enabled(active_regs))
      $display("[%0d] band %0d latches SHIFT 0x%08h as (%0d, %0d)", c, band, raw, shift_dx(latched),
               shift_dy(latched));
  endfunction

  // TIMING GENERATOR STEP FOR ONE CYCLE
  function automatic void step_timing(longint c);
    longint num = active_regs[AJG_REG_CADENCE_NUM/4];
    longint den = active_regs[AJG_REG_CADENCE_DEN/4];
    int half, h_start, h_active, v_start, v_active, v_total;
    bit latch_now = 0;

    if (c <= cadence_held_until) begin
      num = held_num;
      den = held_den;
    end

    if (line_begins) begin
      line_starts.push_back(c);
      latch_now = !frame_latched && line == active_regs[AJG_REG_LATCH_LINE/4];

      // prefetch event of bands 0 and 1
      if (frame_latched && !frame_prefetched && line >= active_regs[AJG_REG_PREFETCH_LINE/4]) begin
        frame_prefetched = 1;
        frame_prefetch_cycle = c;
        latch_shift(0, c);
        if (band_count(active_regs) > 1) latch_shift(1, c);
      end
    end
    line_begins = 0;

    // Latch, once a frame: the shadow values standing in this cycle, active
    // from the next. The latch line is judged by them as a whole, a slot in
    // this cycle included, while the cadence stays the old one to T + 1.
    if (latch_now) begin
      longint anchor_acc = acc, anchor_slot;
      latch_count++;
      last_latch_cycle = c;
      frame_latched = 1;
      frame_latch_cycle = c;
      frame_latch_line = active_regs[AJG_REG_LATCH_LINE/4];
      if (pending && apply_pending(c)) begin
        held_num = num;
        held_den = den;
        cadence_held_until = c + 1;
        copy_change_first = frame_first;
        if (verbose) $display("[%0d] latch applies commit, BUF_SEL %0d", c, shadow[AJG_REG_CTRL/4][1]);
      end

      // event plan timed from T + 2, where the new cadence starts
      anchor_slot = longint'(line) * (active_regs[AJG_REG_H_TOTAL/4] / 2);
      for (int i = 0; i < 2; i++)
        if (anchor_acc + num >= den) begin
          anchor_acc = anchor_acc + num - den;
          anchor_slot++;
        end else begin
          anchor_acc = anchor_acc + num;
        end
      shift_event_cycles_from(active_regs, frame_first, frame_latch_line, c + 2, anchor_slot, anchor_acc,
                              shift_plan);
    end

    half = active_regs[AJG_REG_H_TOTAL/4] / 2;
    h_start = active_regs[AJG_REG_H_ACTIVE_START/4];
    h_active = active_regs[AJG_REG_H_ACTIVE/4];
    v_start = active_regs[AJG_REG_V_ACTIVE_START/4];
    v_active = active_regs[AJG_REG_V_ACTIVE/4];
    v_total = active_regs[AJG_REG_V_TOTAL/4];
    if (acc + num >= den) begin
      int x = 2 * slot - h_start;
      if (line >= v_start && line < v_start + v_active && 2 * slot >= h_start && 2 * slot < h_start + h_active) begin
        pair_t pair;
        pair.de = c + L_DEADLINE;
        pair.x = x;
        pair.y = line - v_start;
        pair.line_start = x == 0;
        pair.frame_start = frame_start_due;
        frame_start_due = 0;
        pair.last = line == v_start + v_active - 1 && 2 * slot + 2 >= h_start + h_active;
        pair.must_fill = pair.de >= fill_from_de;
        pair.copy = copy_serial;
        pair.window = in_window(pair.x, pair.y);
        pair.bg = active_regs[AJG_REG_BG_COLOR/4][29:0];
        pair.fill = active_regs[AJG_REG_FILL_COLOR/4][29:0];
        expected.push_back(pair);
        if (record_window && in_window(pair.x, pair.y))
          window_pairs.push_back('{pair.de, active_regs[AJG_REG_COLOR_CTRL/4]});

        // the deadline of band b is the latch event of band b + 1, unless
        // a late prefetch takes the cycle
        if (in_window(pair.x, pair.y) && pair.x == active_regs[AJG_REG_WIN_X/4]) begin
          int v = pair.y - active_regs[AJG_REG_WIN_Y/4];
          int band = band_of_line(active_regs, v);
          if (band >= 1 && v == first_line_of_band(active_regs, band) && band + 1 < band_count(active_regs) &&
              !(frame_prefetched && frame_prefetch_cycle == c))
            latch_shift(band + 1, c);
        end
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

  // APB WRITES AS THE BLOCK SEES THEM
  function automatic void observe_write(longint c);
    int offset = {paddr[11:2], 2'b00};
    bit [31:0] mask = 0;
    bit [31:0] value;
    for (int b = 0; b < 4; b++) if (pstrb[b]) mask[8*b+:8] = 8'hFF;

    if (offset == AJG_REG_COMMIT) begin
      if (pstrb[0] && pwdata[0]) begin
        last_cause = reject_cause(shadow, MAX_LINE);
        last_commit_cycle = c;
        last_commit_rejected = last_cause != 0;
        if (last_cause == 0) begin
          pending = 1;
          if (!running) apply_at = c + 1;
        end
      end
      return;
    end

    if (offset == AJG_REG_SHIFT) begin
      shift_live = (shift_live & ~mask) | (pwdata & mask);
      shift_writes.push_back('{c, shift_live});
      if (shift_writes.size() > SHIFT_LOG_DEPTH) void'(shift_writes.pop_front());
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

  // COLOR TABLE PORT
  // Follows COLOR_TABLE, COLOR_INDEX and COLOR_DATA_B, and hands every
  // COLOR_DATA write that completes without PSLVERR to the model.
  function automatic void observe_table_port(longint c);
    int offset = {paddr[11:2], 2'b00};
    bit [31:0] mask = 0;
    int table_number = color_table[AJG_COLOR_TABLE_MSB:AJG_COLOR_TABLE_LSB];
    bit set = color_table[AJG_COLOR_TABLE_SET];
    for (int b = 0; b < 4; b++) if (pstrb[b]) mask[8*b+:8] = 8'hFF;

    case (offset)
      AJG_REG_COLOR_TABLE: if (pwrite) color_table = ((color_table & ~mask) | (pwdata & mask)) & COLOR_TABLE_MASK;
      AJG_REG_COLOR_INDEX: if (pwrite) color_index = ((color_index & ~mask) | (pwdata & mask)) & COLOR_INDEX_MASK;
      AJG_REG_COLOR_DATA_B:
        if (pwrite) color_data_b = ((color_data_b & ~mask) | (pwdata & mask)) & COLOR_DATA_B_MASK;
      AJG_REG_COLOR_DATA:
        if (pslverr === 1'b0 && table_number != TABLE_RESERVED) begin
          if (pwrite) ajg_model_table_write(table_number, set, int'(color_index), int'(pwdata), int'(color_data_b));
          else if (table_number == TABLE_LUT)
            color_data_b = 32'(ajg_model_table_read_b(table_number, set, int'(color_index)));
          color_index = index_step(table_number, color_index);
        end
      default: ;
    endcase
  endfunction

  // PIXEL CHECK
  // Prints the first few wrong pairs of a frame and counts the rest
  function automatic void pixel_error(string msg);
    if (current.bad_pixels < 4) tb_error(msg);
    else tb_error_repeat();
    current.bad_pixels++;
  endfunction

  function automatic void check_pair(longint c);
    pair_t pair;
    int delay;
    bit [29:0] seen[2];
    bit [29:0] want[2];
    bit [29:0] fill_color = active_regs[AJG_REG_FILL_COLOR/4][29:0];
    bit is_fill;
    bit older;

    if (expected.size() == 0) begin
      tb_error($sformatf("pix_valid in cycle %0d with no active slot due", c));
      return;
    end
    pair = expected.pop_front();
    delay = int'(c - pair.de);

    // A pair of a line before the latch that leaves after it keeps the
    // colors of its own copy. Such a line lies before that copy's prefetch
    // line, so it never holds window pixels, which the model alone knows.
    older = pair.copy != copy_serial;
    if (older) begin
      fill_color = pair.fill;
      if (pair.window)
        tb_error($sformatf("pair (%0d, %0d) leaves in cycle %0d after a latch, inside the window of its own copy, which the testbench cannot judge",
                           pair.x, pair.y, c));
    end

    if (!frame_open) begin
      frame_open = 1;
      crc_state = 32'hFFFF_FFFF;
      crc_expected_state = 32'hFFFF_FFFF;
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
        $display("pair (%0d, %0d): DE in cycle %0d, pix_valid in %0d, delay %0d", pair.x, pair.y, pair.de, c, delay);
      current.bad_delays++;
    end

    if (pix_line_start !== pair.line_start || pix_frame_start !== pair.frame_start)
      tb_error($sformatf("pair (%0d, %0d): line_start %b frame_start %b, expected %b %b", pair.x, pair.y,
                         pix_line_start, pix_frame_start, pair.line_start, pair.frame_start));

    seen[0] = pix_data[29:0];
    seen[1] = pix_data[59:30];
    for (int i = 0; i < 2; i++) begin
      crc_state = ajg_crc_pixel(crc_state, int'(seen[i]));
      want[i] = older ? pair.bg : 30'(ajg_model_pixel(pair.x + i, pair.y));
      crc_expected_state = ajg_crc_pixel(crc_expected_state, int'(want[i]));
      if (current.index == capture_index) captured.push_back(seen[i]);
    end
    is_fill = seen[0] == fill_color && seen[1] == fill_color;

    if (pair.must_fill || current.fill) begin
      if (!is_fill)
        pixel_error($sformatf("frame %0d pair (%0d, %0d) cycle %0d: 0x%08h 0x%08h, expected FILL_COLOR 0x%08h%s",
                           current.index, pair.x, pair.y, c, seen[0], seen[1], fill_color,
                           pair.must_fill ? " after disable" : " after fill began"));
    end else if (seen[0] != want[0] || seen[1] != want[1]) begin
      if (is_fill && fill_allowed) begin
        current.fill = 1;
        current.fill_x = pair.x;
        current.fill_y = pair.y;
        current.fill_cycle = c;
        current.fill_de = pair.de;
      end else begin
        pixel_error($sformatf("frame %0d pair (%0d, %0d) cycle %0d: seen 0x%08h 0x%08h, expected 0x%08h 0x%08h%s%s",
                           current.index, pair.x, pair.y, c, seen[0], seen[1], want[0], want[1],
                           is_fill ? " (unexpected fill)" : "",
                           pair_diff(active_regs, pair.x, pair.y, seen[0], seen[1], want[0], want[1])));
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
      tb_error($sformatf("frame %0d: DE to pix_valid delay %0d to %0d cycles on %0d of %0d pairs, expected %0d",
                         current.index, current.delay_min, current.delay_max, current.bad_delays, current.pairs,
                         D_OUT));
    if (current.bad_pixels > 4)
      $display("frame %0d: %0d wrong pairs in all", current.index, current.bad_pixels);
    current.crc_seen = ~crc_state;
    current.crc_model = 32'(ajg_model_frame_crc());

    // The model renders a frame with one copy. When the frame's latch
    // changed the copy and the model's frame differs from the pairs
    // expected of each copy, the output is held to those pairs instead.
    if (current.first_cycle == copy_change_first && ~crc_expected_state != current.crc_model) begin
      if (verbose)
        $display("frame %0d spans two copies: CRC 0x%08h of the pairs expected of each, model 0x%08h of the new one",
                 current.index, ~crc_expected_state, current.crc_model);
      if (!current.fill && current.crc_seen != ~crc_expected_state)
        tb_error($sformatf("frame %0d: CRC of output 0x%08h, expected pairs 0x%08h", current.index,
                           current.crc_seen, ~crc_expected_state));
    end else if (!current.fill && current.crc_seen != current.crc_model)
      tb_error($sformatf("frame %0d: CRC of output 0x%08h, model 0x%08h", current.index, current.crc_seen,
                         current.crc_model));
    if (verbose)
      $display("[%0d] frame %0d out: delay min %0d max %0d, %0d pairs, CRC 0x%08h%s", cycle, current.index,
               current.delay_min, current.delay_max, current.pairs, current.crc_seen,
               current.fill ? $sformatf(", fill from (%0d, %0d)", current.fill_x, current.fill_y) : "");
    frames.push_back(current);
    frames_closed++;
    frame_open = 0;
    ->frame_closed;
  endfunction

  // CYCLE STEP
  always @(posedge clk) begin : step
    longint c;
    longint e;
    c = cycle;
    if (!rst_n) begin
      reset_state();
      if (c > 0 && (pix_valid === 1'b1 || frame_lock_out === 1'b1)) tb_error($sformatf("output active in reset, cycle %0d", c));
    end else begin
      // commit applied while stopped
      if (c == apply_at) begin
        apply_at = NEVER;
        if (pending && !running && apply_pending(c)) begin
          if (!applied_since_reset) first_apply_cycle = c;
          applied_since_reset = 1;
          if (verbose) $display("[%0d] commit applied while stopped", c);
        end
      end

      // start from the stopped state
      if (!running && enable && applied_since_reset) begin
        e = enable_cycle + 2;
        if (first_apply_cycle + 2 > e) e = first_apply_cycle + 2;
        if (e <= c) e = c + 1;
        running = 1;
        frame_end = e;
        frame_first = NEVER;
        if (verbose) $display("[%0d] generator start, E expected in cycle %0d", c, e);
      end

      if (running && c >= frame_first && c < frame_end) step_timing(c);

      // frame end
      // the pulse announces a next frame, so a stopping generator sends none
      if ((frame_lock_out === 1'b1) != (running && c == frame_end && enable))
        tb_error($sformatf("frame_lock_out %b in cycle %0d, E expected in %0d", frame_lock_out, c,
                           running ? frame_end : -1));
      if (running && c == frame_end) begin
        if (enable) begin
          start_frame(c + 4);
          frames_started++;
        end else begin
          running = 0;
          frame_first = NEVER;
          frame_end = NEVER;
          if (pending) apply_at = c + STOP_DRAIN + 1;
          if (verbose) $display("[%0d] generator stops", c);
        end
      end

      if (psel && penable && pready === 1'b1 && pwrite) observe_write(c);
      if (psel && penable && pready === 1'b1) observe_table_port(c);

      // pairs
      if (pix_valid === 1'b1) check_pair(c);
      else begin
        if (pix_line_start === 1'b1 || pix_frame_start === 1'b1)
          tb_error($sformatf("line or frame start without pix_valid in cycle %0d", c));
        if (expected.size() > 0 && expected[0].de + D_OUT + LOST_AFTER < c) begin
          tb_error($sformatf("pair (%0d, %0d) with DE in cycle %0d never left", expected[0].x, expected[0].y,
                             expected[0].de));
          void'(expected.pop_front());
        end
      end
    end
  end

endmodule
