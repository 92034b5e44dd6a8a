// Per-band shift tests, included in module tb.

localparam longint SHIFT_NEVER = 64'h7FFF_FFFF_FFFF_FFFF;
localparam int SHIFT_KINDS = 6;  // kinds of random SHIFT word, taken in turn

int shift_write_count = 0;  // random SHIFT words drawn so far
int shift_writers_running = 0;
int shift_status_reads = 0;

// SHIFT WORDS
// Draws the kinds in turn, so every run clamps, sits on both limits and
// reaches the ends of the 16-bit fields.
function automatic bit [31:0] random_shift(int shift_max);
  int over = shift_max + test_rng.range(1, 64);
  int kind = shift_write_count % SHIFT_KINDS;
  int dx, dy;

  shift_write_count++;
  case (kind)
    0: begin
      dx = test_rng.range(-shift_max, shift_max);
      dy = test_rng.range(-shift_max, shift_max);
    end
    1: begin
      dx = test_rng.chance(50) ? over : -over;
      dy = test_rng.range(-shift_max, shift_max);
    end
    2: begin
      dx = -shift_max;
      dy = -shift_max;
    end
    3: begin
      dx = test_rng.range(-shift_max, shift_max);
      dy = test_rng.chance(50) ? over : -over;
    end
    4: begin
      dx = test_rng.chance(50) ? shift_max : -shift_max;
      dy = test_rng.chance(50) ? shift_max : -shift_max;
    end
    default: begin
      dx = test_rng.chance(50) ? 32767 : -32768;
      dy = test_rng.chance(50) ? 32767 : -32768;
    end
  endcase
  return shift_word(dx, dy);
endfunction

// A SHIFT word within the limit whose components both differ from `last`
function automatic bit [31:0] fresh_shift(int shift_max, bit [31:0] last);
  int dx, dy;
  do dx = test_rng.range(-shift_max, shift_max); while (dx == shift_dx(last));
  do dy = test_rng.range(-shift_max, shift_max); while (dy == shift_dy(last));
  return shift_word(dx, dy);
endfunction

function automatic string shift_text(bit [31:0] shift);
  return $sformatf("(%0d, %0d)", shift_dx(shift), shift_dy(shift));
endfunction

// SHIFT_STATUS against the monitor's events, read one time unit after the
// edge that ends the read, when the monitor has taken that edge
task automatic shift_status_check(string what);
  bit [31:0] value, late, want;
  bit has_late;
  longint done;

  reg_read(AJG_REG_SHIFT_STATUS, value);
  done = apb.last_done;
  mirror_settle();
  want = mon.shift_status_at(done, late, has_late);
  shift_status_reads++;
  if (value != want && !(has_late && value == late))
    tb_error($sformatf("%s: SHIFT_STATUS %s in cycle %0d, expected %s%s", what, shift_text(value), done,
                       shift_text(want), has_late ? $sformatf(" or %s", shift_text(late)) : ""));
endtask

// RANDOM WRITER
// Writes a new random SHIFT before every latch event of frames `from` to
// `from + frames - 1`, at a random cycle after the previous event, and reads
// SHIFT_STATUS after each event. A frame's events are taken from the
// monitor once its latch has applied any commit. No access starts within
// 8 cycles of `stop`, so a test can place its own write there.
task automatic shift_writer(int from, int frames, longint stop = SHIFT_NEVER);
  longint first, previous, when;
  longint events[$];

  shift_writers_running++;
  for (int index = from; index < from + frames && cycle + 8 < stop; index++) begin
    frame_start(index, first);
    while (mon.frame_latch_cycle < first) @(posedge clk);
    events = mon.shift_plan;
    previous = mon.frame_latch_cycle;
    for (int band = 0; band < events.size() && cycle + 8 < stop; band++) begin
      if (band == 1 || events[band] < 0) continue;
      if (band > 1 && events[band] - previous > 48) begin
        wait_until(previous + 2 + test_rng.range(0, 8));
        if (cycle + 8 < stop)
          shift_status_check($sformatf("frame %0d, after the event of band %0d", index, band - 1));
      end
      if (events[band] - cycle > 24) begin
        when = test_rng.range(int'(cycle + 1), int'(events[band] - 12));
        wait_until(when);
        if (cycle + 8 < stop) reg_write(AJG_REG_SHIFT, random_shift(shift_limit(active_regs)));
      end
      previous = events[band];
    end

    // the last event of the frame
    wait_until(previous + 2 + test_rng.range(0, 8));
    if (cycle + 8 < stop) shift_status_check($sformatf("frame %0d, after its last event", index));
  end
  shift_writers_running--;
endtask

task automatic wait_writers();
  while (shift_writers_running > 0) @(posedge clk);
endtask

// SOURCES
// The crop with SHIFT_MAX columns and rows of margin on every side. PITCH
// and PLANE1_OFFSET are sized for the right and bottom margins.
function automatic void set_shift_source(ref regfile_t regs, input int fmt, bit tiled, int rot, bit mirror,
                                         int shift_max, int src_x, int src_y, int src_w, int src_h, int csc = 0,
                                         int gap = 0);
  if (fmt == FMT_NV12 || fmt == FMT_P010)
    set_yuv_source(regs, fmt, tiled, rot, mirror, src_x, src_y, src_w + shift_max, src_h + shift_max, csc, gap);
  else set_source(regs, fmt, tiled, rot, mirror, src_x, src_y, src_w + shift_max, src_h + shift_max);
  regs[AJG_REG_SRC_W/4] = src_w;
  regs[AJG_REG_SRC_H/4] = src_h;
  regs[AJG_REG_SHIFT_CTRL/4] = (shift_max << AJG_SHIFT_CTRL_MAX_LSB) | (1 << AJG_SHIFT_CTRL_EN);
endfunction

// Fills the crop and its margin, only while the block is stopped
task automatic fill_shift_image(input regfile_t regs, input bit buf_sel, input int seed);
  int margin = shift_limit(regs);
  regs[AJG_REG_SRC_X/4] = regs[AJG_REG_SRC_X/4] - margin;
  regs[AJG_REG_SRC_Y/4] = regs[AJG_REG_SRC_Y/4] - margin;
  regs[AJG_REG_SRC_W/4] = regs[AJG_REG_SRC_W/4] + 2 * margin;
  regs[AJG_REG_SRC_H/4] = regs[AJG_REG_SRC_H/4] + 2 * margin;
  fill_image(regs, buf_sel, seed);
endtask

// The small frame of small_config with the crop at (src_x, src_y) and the
// first window line moved to 50, so the prefetch at line 18 is exactly the
// 32-line lead ahead of it
function automatic regfile_t shift_small_config(int fmt, bit tiled, int rot, bit mirror, int shift_max, int src_x,
                                                int src_y);
  regfile_t regs = small_config(fmt, tiled, rot, mirror);
  set_shift_source(regs, fmt, tiled, rot, mirror, shift_max, src_x, src_y, regs[AJG_REG_SRC_W/4],
                   regs[AJG_REG_SRC_H/4]);
  regs[AJG_REG_V_ACTIVE_START/4] = 44;
  regs[AJG_REG_V_TOTAL/4] = 108;
  regs[AJG_REG_PREFETCH_LINE/4] = 44 + regs[AJG_REG_WIN_Y/4] - SHIFT_LEAD;
  return regs;
endfunction

function automatic string shift_setting(const ref regfile_t regs);
  return $sformatf("%s %s ROT %0d MIRROR %0d crop (%0d, %0d) %0d x %0d window (%0d, %0d) %0d x %0d, SHIFT_EN %0d SHIFT_MAX %0d, %0d bands",
                   regs[AJG_REG_FMT/4] == FMT_NV12 ? "NV12" : regs[AJG_REG_FMT/4] == FMT_P010 ? "P010" :
                   regs[AJG_REG_FMT/4] == FMT_RGB565 ? "RGB565" :
                   regs[AJG_REG_FMT/4] == FMT_ARGB8888 ? "ARGB8888" : "ARGB2101010",
                   regs[AJG_REG_LAYOUT/4] ? "TILE32" : "LINEAR", regs[AJG_REG_ROT/4][1:0] * 90,
                   regs[AJG_REG_ROT/4][AJG_ROT_MIRROR], regs[AJG_REG_SRC_X/4], regs[AJG_REG_SRC_Y/4],
                   regs[AJG_REG_SRC_W/4], regs[AJG_REG_SRC_H/4], regs[AJG_REG_WIN_X/4], regs[AJG_REG_WIN_Y/4],
                   out_w(regs), out_h(regs), shift_enabled(regs), shift_limit(regs), band_count(regs));
endfunction

// Blocks of one band at ROT 90 without mirror, moved by a shift
function automatic void shifted_band_blocks(const ref regfile_t regs, input int band, input bit [31:0] shift,
                                            ref longint blocks[$]);
  int src_x = regs[AJG_REG_SRC_X/4], src_y = regs[AJG_REG_SRC_Y/4];
  int last_x = src_x + regs[AJG_REG_SRC_W/4] - 1;
  int low = src_x / 16 * 16 + band * 16;
  int high = low + 15 < last_x ? low + 15 : last_x;
  bit seen[longint];
  if (low < src_x) low = src_x;
  blocks.delete();
  for (int y = src_y; y < src_y + regs[AJG_REG_SRC_H/4]; y++)
    for (int x = low; x <= high; x++) begin
      longint block = element_address(regs, x + shift_dx(shift), y + shift_dy(shift)) / 32 * 32;
      if (!seen.exists(block)) begin
        seen[block] = 1;
        blocks.push_back(block);
      end
    end
endfunction

// SUMMARY
// Prints the events from cycle `from` on and fails a run in which the
// shifted bands did not take at least two different shifts
task automatic shift_summary(string what, longint from, bit expect_variety = 1);
  int events = 0, changed = 0;
  bit seen[bit [31:0]];
  foreach (mon.shift_events[i]) begin
    if (mon.shift_events[i].cycle < from) continue;
    events++;
    if (mon.shift_events[i].latched != mon.shift_events[i].raw) changed++;
    seen[mon.shift_events[i].latched] = 1;
  end
  $display("%s: %0d latch events, %0d clamped or rounded, %0d different shifts, %0d SHIFT writes, %0d SHIFT_STATUS reads",
           what, events, changed, seen.num(), mon.shift_writes.size(), shift_status_reads);
  if (expect_variety && seen.num() < 2) tb_error($sformatf("%s: the bands took %0d different shifts", what, seen.num()));
endtask

// Frame `index`, from cycle `first` to `last`, must have had an event for
// every band
task automatic shift_events_expect(int index, longint first, longint last, const ref regfile_t regs);
  bit latched[int];
  foreach (mon.shift_events[i])
    if (mon.shift_events[i].cycle >= first && mon.shift_events[i].cycle < last) latched[mon.shift_events[i].band] = 1;
  if (latched.num() != band_count(regs))
    tb_error($sformatf("frame %0d: %0d bands latched SHIFT, the frame has %0d", index, latched.num(), band_count(regs)));
endtask

// TESTS
// Random crops, orientations, layouts and formats with a new random SHIFT
// before every event. Two settings a seed, two frames each, the second
// committed while the first is shown. Orientation follows 2 * seed + index
// and the format seed + index, so consecutive seeds take every case.
function automatic regfile_t random_shift_config(int seed, int index);
  regfile_t regs;
  int combo = 2 * seed + index;
  int rot = combo % 4;
  bit mirror = (combo / 4) % 2;
  int fmt = (seed + index) % 5;
  bit tiled = test_rng.chance(50);
  int shift_max = test_rng.range(1, 40);
  int out_w = 2 * test_rng.range(4, 60);
  int out_h = test_rng.range(5, 70);
  int csc = test_rng.range(0, 3);
  int gap = test_rng.range(0, 2);
  int src_x, src_y;

  for (int i = 0; i < REG_WORDS; i++) regs[i] = 0;
  if (out_h % 16 == 0) out_h++;
  // one setting a seed on the left and top limits
  if (index == seed % 2) begin
    src_x = shift_max;
    src_y = shift_max;
  end else begin
    src_x = shift_max + test_rng.range(0, 45);
    src_y = shift_max + test_rng.range(0, 45);
  end
  set_shift_source(regs, fmt, tiled, rot, mirror, shift_max, src_x, src_y, rot % 2 ? out_h : out_w,
                   rot % 2 ? out_w : out_h, csc, gap);
  regs[AJG_REG_BG_COLOR/4] = test_rng.next() & 32'h3FFF_FFFF;
  regs[AJG_REG_FILL_COLOR/4] = regs[AJG_REG_BG_COLOR/4] ^ 32'h2AAA_AAAA;
  regs[AJG_REG_QOS_LEVEL/4] = test_rng.next() & 32'hFFF;
  regs[AJG_REG_QOS_WM/4] = 16'h0306;
  regs[AJG_REG_WIN_X/4] = 2 * test_rng.range(0, 20);
  regs[AJG_REG_WIN_Y/4] = test_rng.range(0, 9);
  return regs;
endfunction

// Timing of yuv_timing with the window low enough for the 32-line lead.
// The second setting keeps the first one's timing but for PREFETCH_LINE.
task automatic shift_timing(inout regfile_t first_regs, inout regfile_t second_regs);
  int h_active = 0, v_active = 0;
  int h_total, v_start, latch, cadence;
  int nums[3] = '{1, 3, 1};
  int dens[3] = '{2, 5, 3};

  for (int i = 0; i < 2; i++) begin
    regfile_t regs = i == 0 ? first_regs : second_regs;
    int w = regs[AJG_REG_WIN_X/4] + out_w(regs), h = regs[AJG_REG_WIN_Y/4] + out_h(regs);
    if (w > h_active) h_active = w;
    if (h > v_active) v_active = h;
  end
  h_active = h_active + 2 * test_rng.range(0, 8);
  v_active = v_active + test_rng.range(0, 4);
  h_total = 2 * test_rng.range(h_active + 40, 3 * h_active / 2 + 64);
  if (h_total < MIN_H_TOTAL) h_total = MIN_H_TOTAL;
  v_start = test_rng.range(36, 44);
  latch = test_rng.range(1, 3);
  cadence = test_rng.range(0, 2);
  for (int i = 0; i < 2; i++) begin
    regfile_t regs = i == 0 ? first_regs : second_regs;
    int first_line = v_start + regs[AJG_REG_WIN_Y/4];
    set_timing(regs, h_total, 2 * test_rng.range(0, 8), h_active, v_start + v_active + test_rng.range(2, 10),
               v_start, v_active, nums[cadence], dens[cadence], test_rng.range(latch + 1, first_line - SHIFT_LEAD),
               latch);
    if (i == 0) first_regs = regs;
    else second_regs = regs;
  end
  for (int offset = AJG_REG_H_TOTAL; offset <= AJG_REG_LATCH_LINE; offset += 4)
    if (offset != AJG_REG_PREFETCH_LINE) second_regs[offset/4] = first_regs[offset/4];
endtask

task automatic test_random_shift(int seed);
  regfile_t first_regs, second_regs;
  longint first;

  init_bench(seed, 2_500_000);
  stop_after_errors();
  mem.lat_min = test_rng.range(10, 40);
  mem.lat_max = mem.lat_min + test_rng.range(0, 200);
  mem.steal_pct = test_rng.range(0, 50);
  mem.arready_pct = test_rng.range(50, 100);
  first_regs = random_shift_config(seed, 0);
  second_regs = random_shift_config(seed, 1);
  shift_timing(first_regs, second_regs);
  second_regs[AJG_REG_CTRL/4] = 32'h2;
  $display("random_shift: setting 0, %s", shift_setting(first_regs));
  $display("random_shift: setting 1, %s", shift_setting(second_regs));
  $display("random_shift: H_TOTAL %0d cadence %0d/%0d LATCH_LINE %0d PREFETCH_LINE %0d and %0d, first window lines %0d and %0d",
           first_regs[AJG_REG_H_TOTAL/4], first_regs[AJG_REG_CADENCE_NUM/4], first_regs[AJG_REG_CADENCE_DEN/4],
           first_regs[AJG_REG_LATCH_LINE/4], first_regs[AJG_REG_PREFETCH_LINE/4],
           second_regs[AJG_REG_PREFETCH_LINE/4], first_regs[AJG_REG_V_ACTIVE_START/4] + first_regs[AJG_REG_WIN_Y/4],
           second_regs[AJG_REG_V_ACTIVE_START/4] + second_regs[AJG_REG_WIN_Y/4]);
  $display("random_shift: memory latency %0d to %0d, %0d%% of R cycles stolen, ARREADY %0d%%", mem.lat_min,
           mem.lat_max, mem.steal_pct, mem.arready_pct);

  fill_shift_image(first_regs, 0, seed);
  fill_shift_image(second_regs, 1, seed + 7);
  reg_write(AJG_REG_SHIFT, random_shift(shift_limit(first_regs)));
  start_block(first_regs);
  fork
    shift_writer(0, 4);
  join_none
  program_regs(second_regs);
  clean_frames(2);

  frame_start(2, first);
  reg_write(AJG_REG_CTRL, ctrl_value(1, 1));
  commit_expect(1, "second setting");
  clean_frames(2);
  wait_writers();
  if (!active_regs[AJG_REG_CTRL/4][AJG_CTRL_BUF_SEL] || mon.last_apply_cycle < first)
    tb_error("random_shift: the second setting was not shown in frames 2 and 3");
  shift_summary("random_shift", 0);
endtask

// SHIFT written so that the write completes one cycle before an event, in
// it and one cycle after it, for the prefetch event of bands 0 and 1 and
// for every deadline event. Each write carries a new shift, so a band that
// takes the wrong write shows wrong pixels. Frames 1 to 3 use one offset
// for all their events, frames 4 and 5 a random one for each.
task automatic test_shift_latch_edge(int seed);
  regfile_t regs;
  frame_report_t report;
  longint first, events[$];
  bit [31:0] last = 0, value, want[int];
  int shift_max, rot, src_x, src_y, delta;
  bit mirror, tiled;

  init_bench(seed, 1_500_000);
  stop_after_errors();
  mem.lat_min = 20;
  mem.lat_max = 80;
  mem.steal_pct = 20;
  mem.arready_pct = 80;
  shift_max = test_rng.range(12, 32);
  rot = seed % 4 < 2 ? 1 : 3;
  mirror = (seed / 4) % 2;
  tiled = seed % 2;
  src_x = shift_max + test_rng.range(0, 20);
  src_y = shift_max + test_rng.range(0, 20);
  regs = shift_small_config(FMT_ARGB8888, tiled, rot, mirror, shift_max, src_x, src_y);
  $display("shift_latch_edge: %s", shift_setting(regs));
  fill_shift_image(regs, 0, seed);
  start_block(regs);
  next_frame(report);

  for (int frame = 1; frame <= 5; frame++) begin
    longint next_first;
    frame_start(frame, first);
    shift_event_cycles(active_regs, first, active_regs[AJG_REG_LATCH_LINE/4], events);
    want.delete();
    for (int band = 0; band < events.size(); band++) begin
      if (band == 1 || events[band] < 0) continue;
      delta = frame <= 3 ? frame - 2 : test_rng.range(-1, 1);
      value = fresh_shift(shift_max, last);
      apb.write_at(AJG_REG_SHIFT, value, events[band] + delta);
      want[band] = delta < 0 ? value : last;
      if (band == 0 && events.size() > 1) want[1] = want[0];
      $display("shift_latch_edge: frame %0d, SHIFT %s completes in Q%s of the event of band %0d (Q = %0d), which takes %s",
               frame, shift_text(value), delta < 0 ? " - 1" : delta > 0 ? " + 1" : "", band, events[band],
               shift_text(want[band]));
      last = value;
      wait_cycles(2);
      shift_status_check($sformatf("frame %0d, after the event of band %0d", frame, band));
    end
    next_frame(report);
    next_first = first + frame_cycles(active_regs);
    foreach (mon.shift_events[i]) begin
      int band = mon.shift_events[i].band;
      if (mon.shift_events[i].cycle < first || mon.shift_events[i].cycle >= next_first) continue;
      if (!want.exists(band) || mon.shift_events[i].raw != want[band])
        tb_error($sformatf("frame %0d: the testbench latched %s for band %0d, the writes give %s", frame,
                           shift_text(mon.shift_events[i].raw), band,
                           want.exists(band) ? shift_text(want[band]) : "no event"));
    end
    shift_events_expect(frame, first, next_first, active_regs);
  end
  shift_summary("shift_latch_edge", 0);
endtask

// SLVERR in the middle of band 2 of a frame with one shift for every band,
// between frames with a new shift for every band
task automatic test_shift_axi_error(int seed);
  regfile_t regs;
  frame_report_t report;
  longint first, addr;
  bit [31:0] shift, latched;
  int shift_max, src_x, src_y, column, row;
  int band = 2;

  init_bench(seed, 1_500_000);
  stop_after_errors();
  mem.lat_min = 60;
  mem.lat_max = 300;
  mem.steal_pct = 20;
  shift_max = test_rng.range(8, 24);
  // band 2 whole: SRC_X % 16 of 8 or more at ROT 90 with the 40-column crop
  src_x = (shift_max + 15) / 16 * 16 + test_rng.range(8, 15);
  src_y = shift_max + test_rng.range(0, 20);
  regs = shift_small_config(FMT_ARGB8888, seed % 2, 1, 0, shift_max, src_x, src_y);
  $display("shift_axi_error: %s", shift_setting(regs));
  fill_shift_image(regs, 0, seed);
  start_block(regs, 1 << AJG_INT_AXI_ERROR);
  fork
    shift_writer(0, 1);
  join_none
  next_frame(report);
  wait_writers();

  // frame 1 takes one shift, written before its prefetch
  shift = fresh_shift(shift_max, mon.shift_live);
  reg_write(AJG_REG_SHIFT, shift);
  latched = shift_latched(regs, shift);
  column = regs[AJG_REG_SRC_X/4] / 16 * 16 + band * 16 + 8 + shift_dx(latched);
  row = regs[AJG_REG_SRC_Y/4] + regs[AJG_REG_SRC_H/4] / 2 + shift_dy(latched);
  addr = element_address(regs, column, row) / 32 * 32;
  frame_start(1, first);
  mem.first_err_cycle = -1;
  mem.err_ranges.push_back('{addr, addr + 32, RESP_SLVERR});
  mon.fill_allowed = 1;
  irq_rises.delete();
  next_frame(report, 1);
  mem.err_ranges.delete();
  $display("shift_axi_error: shift %s, SLVERR beat at 0x%010h (source column %0d, row %0d) in cycle %0d, burst 0x%010h, %0d reads outstanding",
           shift_text(latched), addr, column, row, mem.first_err_cycle, mem.first_err_addr, mem.err_outstanding);
  if (mem.first_err_cycle < 0) tb_error("shift_axi_error: the error block was never read");
  if (mem.err_outstanding < 2) tb_error("shift_axi_error: no other read outstanding at the error beat");
  check_failed_frame(regs, report, 1, band, 1, 0);
  if (irq_rises.size() == 0 || irq_rises[0] <= mem.first_err_cycle)
    tb_error("shift_axi_error: no interrupt after the error beat");
  reg_expect(AJG_REG_ERR_INFO, 32'hFFFF_FFFF, 32'h8000_0000 | (band << AJG_ERR_BAND_LSB) | RESP_SLVERR, "ERR_INFO");
  reg_expect(AJG_REG_ERR_ADDR_LO, 32'hFFFF_FFFF, mem.first_err_addr[31:0], "ERR_ADDR_LO");
  reg_expect(AJG_REG_ERR_ADDR_HI, 32'hFFFF_FFFF, 32'(mem.first_err_addr[39:32]), "ERR_ADDR_HI");
  shift_events_expect(1, first, first + frame_cycles(active_regs), active_regs);
  shift_status_check("after the failed frame");
  reg_write(AJG_REG_ERR_INFO, 32'h8000_0000);
  reg_write(AJG_REG_INT_STATUS, 32'h7F);
  mon.fill_allowed = 0;

  fork
    shift_writer(2, 2);
  join_none
  clean_frames(2);
  wait_writers();
  reg_expect(AJG_REG_ERR_INFO, ~ERR_INFO_KEPT, 0, "no error after recovery");
  reg_expect(AJG_REG_UNDERFLOW_COUNT, 32'hFFFF, 0, "no underflow counted");
  shift_summary("shift_axi_error", 0);
endtask

// Band 2 of a frame with one shift for every band completes 20 to 200
// cycles after its deadline, because the last beat of its reads is held
task automatic test_shift_underflow(int seed);
  regfile_t regs;
  frame_report_t report;
  longint first, deadline, release_at, blocks[$];
  bit [31:0] shift, latched;
  int shift_max, src_x, src_y;
  int band = 2;

  init_bench(seed, 1_500_000);
  stop_after_errors();
  mem.lat_min = 10;
  mem.lat_max = 30;
  shift_max = test_rng.range(8, 24);
  src_x = (shift_max + 15) / 16 * 16 + test_rng.range(8, 15);
  src_y = shift_max + test_rng.range(0, 20);
  regs = shift_small_config(FMT_ARGB8888, seed % 2, 1, 0, shift_max, src_x, src_y);
  $display("shift_underflow: %s", shift_setting(regs));
  fill_shift_image(regs, 0, seed);
  start_block(regs);
  fork
    shift_writer(0, 1);
  join_none
  next_frame(report);
  wait_writers();

  shift = fresh_shift(shift_max, mon.shift_live);
  reg_write(AJG_REG_SHIFT, shift);
  latched = shift_latched(regs, shift);
  shifted_band_blocks(regs, band, latched, blocks);
  frame_start(1, first);
  deadline = first + window_de_offset(active_regs, 0, first_line_of_band(active_regs, band)) - L_DEADLINE;
  release_at = deadline + test_rng.range(20, 200);
  mem.watch_blocks(blocks, release_at);
  mon.fill_allowed = 1;
  next_frame(report, 1);
  $display("shift_underflow: shift %s, last beat of band %0d held to cycle %0d, accepted in %0d, deadline %0d",
           shift_text(latched), band, release_at, mem.held_done, deadline);
  if (mem.held_done < 0) tb_error("shift_underflow: the held beat was never sent");
  check_failed_frame(regs, report, 1, band, 0, 0);
  if (report.min_slack != -1)
    tb_error($sformatf("shift_underflow: MIN_SLACK %0d, expected -1", report.min_slack));
  shift_events_expect(1, first, first + frame_cycles(active_regs), active_regs);
  shift_status_check("after the failed frame");
  reg_write(AJG_REG_INT_STATUS, 32'h7F);
  mon.fill_allowed = 0;

  fork
    shift_writer(2, 2);
  join_none
  clean_frames(2);
  wait_writers();
  reg_expect(AJG_REG_UNDERFLOW_COUNT, 32'hFFFF, 1, "UNDERFLOW_COUNT after the clean frames");
  shift_summary("shift_underflow", 0);
endtask

// LATE PREFETCH ON A BAND DEADLINE
localparam int LATE_V_START = 10;
localparam int LATE_LATCH_LINE = 2;
localparam int LATE_PREFETCH_LINE = 6;

// Two settings on one timing. The second has its lines before the first
// one's latch line L, so it is applied at L and prefetches late, in the
// first cycle of line L + 1, which is made the deadline of band `band`.
// At cadence 2/3 with an odd number of slots a line, the first slot of an
// odd line falls in its first cycle and that of an even line one cycle
// later, so L is even and no slot meets the latch itself. The lines end in
// a blank of over 50 cycles, so no pair is still in flight at the latch.
function automatic void late_prefetch_settings(input int seed, input int band, output regfile_t first_regs,
                                               output regfile_t second_regs);
  regfile_t regs;
  int shift_max = test_rng.range(8, 24);
  int rot = seed % 2 ? 1 : 3;
  bit mirror = test_rng.chance(50);
  bit tiled = test_rng.chance(50);
  int src_y = shift_max + test_rng.range(0, 20);
  int src_x, win_y, latch, prefetch, first_win_y, v_active, half;

  // 64 window lines in five bands, band 0 of 2 to 15 lines
  regs = small_config(FMT_ARGB8888, tiled, rot, mirror);
  do begin
    src_x = shift_max + test_rng.range(0, 40);
    set_shift_source(regs, FMT_ARGB8888, tiled, rot, mirror, shift_max, src_x, src_y, 64, 48);
  end while (band_skip(regs) < 1 || band_skip(regs) > 14);

  win_y = LATE_PREFETCH_LINE + SHIFT_LEAD - LATE_V_START + test_rng.range(0, 2);
  latch = LATE_V_START + win_y + first_line_of_band(regs, band) - 1;
  if (latch % 2 != 0) begin
    win_y++;
    latch++;
  end
  prefetch = latch + test_rng.range(1, 3);
  first_win_y = prefetch + SHIFT_LEAD - LATE_V_START + test_rng.range(0, 3);
  v_active = first_win_y + out_h(regs) + test_rng.range(0, 3);
  half = 2 * test_rng.range(60, 80) + 1;
  set_timing(regs, 2 * half, 0, 48 + 2 * test_rng.range(0, 7), LATE_V_START + v_active + test_rng.range(2, 6),
             LATE_V_START, v_active, 2, 3, prefetch, latch);
  regs[AJG_REG_WIN_X/4] = 0;

  first_regs = regs;
  first_regs[AJG_REG_WIN_Y/4] = first_win_y;
  second_regs = regs;
  second_regs[AJG_REG_WIN_Y/4] = win_y;
  second_regs[AJG_REG_PREFETCH_LINE/4] = LATE_PREFETCH_LINE;
  second_regs[AJG_REG_LATCH_LINE/4] = LATE_LATCH_LINE;
  second_regs[AJG_REG_CTRL/4] = ctrl_value(0, 1);
endfunction

// Frame 2 takes the second setting at the first one's latch and fails,
// because band 0's deadline has passed. Its late prefetch falls on the
// deadline of band 1 (odd seeds) or band 2 (even seeds) and is the only
// event in that cycle. SHIFT changes just before and just after it, and
// before every later event. Frame 3 must be clean. With `overlay` set, the
// second setting also turns on an overlay over the whole window, which
// covers the latch line of frame 2.
task automatic test_shift_late_prefetch(int seed, bit overlay = 0);
  regfile_t first_regs, second_regs;
  frame_report_t report;
  longint first, next_first, latch, prefetch, deadline, first_slot, last_out, bursts, events[$];
  bit [31:0] last, value, after, want[int];
  int band = 2 - seed % 2;
  int latch_line, shift_max, half, fill_y;
  bit seen[int];

  init_bench(seed, 600_000);
  stop_after_errors();
  mem.lat_min = 20;
  mem.lat_max = 80;
  mem.steal_pct = 20;
  mem.arready_pct = 80;
  late_prefetch_settings(seed, band, first_regs, second_regs);
  if (overlay) begin
    set_overlay(second_regs, FMT_ARGB8888, test_rng.chance(50), 0, test_rng.range(1, 254), 0, 0, out_w(second_regs),
                out_h(second_regs), test_rng.range(0, 40), test_rng.range(0, 40));
    $display("shift_late_prefetch: second setting with %s", ovl_setting(second_regs));
  end
  shift_max = shift_limit(first_regs);
  latch_line = first_regs[AJG_REG_LATCH_LINE/4];
  half = first_regs[AJG_REG_H_TOTAL/4] / 2;
  $display("shift_late_prefetch: %s", shift_setting(second_regs));
  $display("shift_late_prefetch: H_TOTAL %0d H_ACTIVE %0d V_TOTAL %0d, first setting LATCH_LINE %0d PREFETCH_LINE %0d WIN_Y %0d, second LATCH_LINE %0d PREFETCH_LINE %0d WIN_Y %0d",
           first_regs[AJG_REG_H_TOTAL/4], first_regs[AJG_REG_H_ACTIVE/4], first_regs[AJG_REG_V_TOTAL/4], latch_line,
           first_regs[AJG_REG_PREFETCH_LINE/4], first_regs[AJG_REG_WIN_Y/4], second_regs[AJG_REG_LATCH_LINE/4],
           second_regs[AJG_REG_PREFETCH_LINE/4], second_regs[AJG_REG_WIN_Y/4]);
  fill_shift_image(first_regs, 0, seed);
  fill_shift_image(second_regs, 1, seed + 7);
  if (overlay) fill_overlay(second_regs, seed + 11);
  reg_write(AJG_REG_SHIFT, random_shift(shift_max));
  start_block(first_regs);
  fork
    shift_writer(0, 1);
  join_none
  next_frame(report);
  wait_writers();

  // second setting, committed after the latch of frame 1
  frame_start(1, first);
  while (mon.frame_latch_cycle < first) @(posedge clk);
  program_regs(second_regs);
  reg_write(AJG_REG_CTRL, ctrl_value(1, 1));
  commit_expect(1, "second setting");
  fork
    shift_writer(1, 1);
  join_none
  next_frame(report);
  wait_writers();
  reg_write(AJG_REG_INT_STATUS, 32'h7F);

  // PREDICTION
  frame_start(2, first);
  bursts = mem.bursts_seen;
  mon.fill_allowed = 1;
  next_first = first + frame_cycles(second_regs);
  latch = first + line_offset(first_regs, latch_line);
  prefetch = first + line_offset(second_regs, latch_line + 1);
  deadline = first + window_de_offset(second_regs, 0, first_line_of_band(second_regs, band)) - L_DEADLINE;
  fill_y = latch_line - LATE_V_START;
  first_slot = first + window_de_offset(second_regs, 0, fill_y - second_regs[AJG_REG_WIN_Y/4]) - L_DEADLINE;
  last_out = first + slot_offset(first_regs, longint'(latch_line) * half - 1 -
                                 (half - first_regs[AJG_REG_H_ACTIVE/4] / 2)) + L_DEADLINE + D_OUT;
  shift_event_cycles(second_regs, first, latch_line, events);
  $display("shift_late_prefetch: frame 2 from cycle %0d, latch %0d, first window slot %0d, late prefetch %0d, deadline of band %0d in %0d, band 0 deadline %0d, last pair before the latch leaves in %0d",
           first, latch, first_slot, prefetch, band, deadline,
           first + window_de_offset(second_regs, 0, 0) - L_DEADLINE, last_out);
  foreach (events[i])
    if (events[i] < 0) $display("shift_late_prefetch: band %0d has no event, the prefetch takes its cycle", i);
    else if (events[i] < latch) $display("shift_late_prefetch: band %0d has no event, due in %0d", i, events[i]);
    else $display("shift_late_prefetch: band %0d event in cycle %0d", i, events[i]);
  if (deadline != prefetch || events[0] != prefetch || events[1] != prefetch || events[band + 1] != -1)
    tb_error($sformatf("shift_late_prefetch: prefetch %0d and deadline %0d do not meet", prefetch, deadline));
  if (first_slot != latch + 1 || last_out >= latch)
    tb_error("shift_late_prefetch: a pair meets the latch");
  if (first + window_de_offset(second_regs, 0, 0) - L_DEADLINE >= latch)
    tb_error("shift_late_prefetch: band 0 is due after the latch");
  if (events.size() != band_count(second_regs) || events.size() < band + 3)
    tb_error($sformatf("shift_late_prefetch: %0d bands, no event after the missing one", events.size()));

  // SHIFT around the prefetch event
  // A new word from the frame start shows any event before the prefetch.
  reg_write(AJG_REG_SHIFT, fresh_shift(shift_max, mon.shift_live));
  wait_until(latch + 16);
  foreach (events[i])
    if (i >= mon.shift_plan.size() || mon.shift_plan[i] != events[i])
      tb_error($sformatf("shift_late_prefetch: band %0d, monitor plans its event in %0d", i,
                         i < mon.shift_plan.size() ? mon.shift_plan[i] : 0));
  shift_status_check("frame 2, after the latch");
  last = mon.shift_live;
  value = fresh_shift(shift_max, last);
  after = fresh_shift(shift_max, value);
  apb.write_at(AJG_REG_SHIFT, value, prefetch - 2 + band % 2);
  reg_write(AJG_REG_SHIFT, after);
  if (apb.last_done != prefetch + band % 2)
    tb_error($sformatf("shift_late_prefetch: second SHIFT write completed in %0d", apb.last_done));
  $display("shift_late_prefetch: SHIFT %s completes in cycle %0d and %s in %0d", shift_text(value),
           prefetch - 2 + band % 2, shift_text(after), apb.last_done);
  want[0] = value;
  want[1] = value;
  last = after;
  wait_until(prefetch + 4);
  shift_status_check("frame 2, after the late prefetch");

  // later events of the failed frame
  for (int later = band + 2; later < events.size(); later++) begin
    value = fresh_shift(shift_max, last);
    apb.write_at(AJG_REG_SHIFT, value, cycle + 4 + test_rng.range(0, int'(events[later] - cycle) - 8));
    want[later] = value;
    last = value;
    wait_until(events[later] + 2 + test_rng.range(0, 8));
    shift_status_check($sformatf("frame 2, after the event of band %0d", later));
  end

  // FAILED FRAME
  next_frame(report, 1);
  $display("shift_late_prefetch: frame 2 fill from (%0d, %0d), DE %0d, INT_STATUS 0x%02h", report.out.fill_x,
           report.out.fill_y, report.out.fill_de, report.int_status);
  if (!report.out.fill || report.out.fill_x != 0 || report.out.fill_y != fill_y ||
      report.out.fill_de != first_slot + L_DEADLINE)
    tb_error($sformatf("frame 2: fill from (%0d, %0d) DE %0d, expected from (0, %0d) DE %0d", report.out.fill_x,
                       report.out.fill_y, report.out.fill_de, fill_y, first_slot + L_DEADLINE));
  if (!report.status[AJG_STATUS_FRAME_FAILED]) tb_error("frame 2: STATUS.FRAME_FAILED clear");
  if (report.int_status[6:0] != ((1 << AJG_INT_FRAME_END) | (1 << AJG_INT_LATCHED) | (1 << AJG_INT_UNDERFLOW)))
    tb_error($sformatf("frame 2: INT_STATUS 0x%02h, expected FRAME_END, LATCHED and UNDERFLOW", report.int_status));
  if (report.min_slack != -1 || report.first_slack != -1)
    tb_error($sformatf("frame 2: MIN_SLACK %0d FIRST_SLACK %0d, expected -1", report.min_slack, report.first_slack));
  reg_expect(AJG_REG_UNDERFLOW_COUNT, 32'hFFFF, 1, "UNDERFLOW_COUNT after the failed frame");
  reg_expect(AJG_REG_ERR_INFO, 32'hFFFF_FFFF, 0, "ERR_INFO after the failed frame");
  shift_status_check("after the failed frame");
  foreach (mon.shift_events[i]) begin
    int event_band = mon.shift_events[i].band;
    if (mon.shift_events[i].cycle < first || mon.shift_events[i].cycle >= next_first) continue;
    seen[event_band] = 1;
    if (!want.exists(event_band) || mon.shift_events[i].raw != want[event_band])
      tb_error($sformatf("frame 2: the testbench latched %s for band %0d, the writes give %s",
                         shift_text(mon.shift_events[i].raw), event_band,
                         want.exists(event_band) ? shift_text(want[event_band]) : "no event"));
  end
  if (seen.num() != want.num() || seen.exists(band + 1))
    tb_error($sformatf("frame 2: %0d bands latched SHIFT, expected %0d", seen.num(), want.num()));
  wait_until(next_first);
  $display("shift_late_prefetch: %0d reads in frame 2, the last accepted in cycle %0d", mem.bursts_seen - bursts,
           mem.last_ar_cycle);
  if (mem.bursts_seen != bursts) tb_error("frame 2: reads issued after the frame failed");
  reg_write(AJG_REG_INT_STATUS, 32'h7F);
  mon.fill_allowed = 0;

  // NEXT FRAME
  fork
    shift_writer(3, 1);
  join_none
  next_frame(report);
  wait_writers();
  if (report.out.bad_pixels != 0 || report.out.crc_seen != report.out.crc_model)
    tb_error($sformatf("frame 3: %0d wrong pairs, CRC 0x%08h, model 0x%08h", report.out.bad_pixels,
                       report.out.crc_seen, report.out.crc_model));
  if (report.int_status[AJG_INT_UNDERFLOW] || report.int_status[AJG_INT_AXI_ERROR])
    tb_error($sformatf("frame 3: INT_STATUS 0x%02h", report.int_status));
  if (report.min_slack < 0 || report.first_slack < 0)
    tb_error($sformatf("frame 3: MIN_SLACK %0d FIRST_SLACK %0d", report.min_slack, report.first_slack));
  reg_expect(AJG_REG_UNDERFLOW_COUNT, 32'hFFFF, 1, "UNDERFLOW_COUNT after the clean frame");
  shift_events_expect(3, next_first, next_first + frame_cycles(active_regs), active_regs);
  shift_summary("shift_late_prefetch", 0);
endtask

// ENABLE cleared in the window of a frame with a new shift for each band,
// then idle, ENABLE again and two clean frames
task automatic test_shift_disable(int seed);
  regfile_t regs;
  frame_report_t report;
  longint first, when;
  int shift_max, src_x, src_y;

  init_bench(seed, 1_500_000);
  stop_after_errors();
  mem.lat_min = 20;
  mem.lat_max = 200;
  mem.steal_pct = 30;
  shift_max = test_rng.range(8, 32);
  src_x = shift_max + test_rng.range(0, 20);
  src_y = shift_max + test_rng.range(0, 20);
  regs = shift_small_config(FMT_ARGB8888, seed % 2, 3, 1, shift_max, src_x, src_y);
  $display("shift_disable: %s", shift_setting(regs));
  fill_shift_image(regs, 0, seed);
  start_block(regs, 1 << AJG_INT_IDLE);
  fork
    shift_writer(0, 1);
  join_none
  next_frame(report);
  wait_writers();

  frame_start(1, first);
  when = first + window_de_offset(active_regs, 10, 20) - 5;
  fork
    shift_writer(1, 1, when - 16);
  join_none
  apb.write_at(AJG_REG_CTRL, ctrl_value(0, 0), when);
  mon.fill_allowed = 1;
  next_frame(report, 1);
  wait_writers();
  $display("shift_disable: ENABLE cleared in cycle %0d (band %0d on the output), first fill DE %0d", when,
           band_of_line(active_regs, 20), report.out.fill_de);
  if (report.out.fill_de != when + 2 && report.out.fill_de != when + 3)
    tb_error($sformatf("shift_disable: first fill DE %0d, write in %0d", report.out.fill_de, when));
  shift_events_expect(1, first, first + frame_cycles(active_regs), active_regs);
  poll_idle(400);
  reg_expect(AJG_REG_INT_STATUS, 1 << AJG_INT_IDLE, 1 << AJG_INT_IDLE, "INT_STATUS.IDLE");
  shift_status_check("stopped");
  reg_write(AJG_REG_INT_STATUS, 32'h7F);
  wait_cycles(500);
  mon.fill_allowed = 0;
  reg_write(AJG_REG_CTRL, ctrl_value(1, 0));
  fork
    shift_writer(2, 2);
  join_none
  clean_frames(2);
  wait_writers();
  shift_summary("shift_disable", 0);
endtask

// REGISTERS AND COMMIT CHECKS
task automatic shift_commit_case(input regfile_t regs, input cause_t want, input string what);
  program_regs(regs);
  reg_write(AJG_REG_CTRL, regs[AJG_REG_CTRL/4]);
  commit_expect(want == 0, what);
  if (mon.last_cause != want)
    tb_error($sformatf("%s: testbench predicts cause 0x%03h, expected 0x%03h", what, mon.last_cause, want));
  reg_write(AJG_REG_INT_STATUS, 1 << AJG_INT_COMMIT_REJECT);
endtask

// Bits 9 and 10 at their limits and one past, the same values accepted
// with SHIFT_EN clear, then frames at the left and top limits
task automatic test_shift_commit_checks(int seed);
  regfile_t good, regs;
  int shift_max, width, height;
  longint first_line;
  cause_t max_bit = 1 << AJG_CHECK_SHIFT_MAX;
  cause_t lead_bit = 1 << AJG_CHECK_SHIFT_LEAD;

  init_bench(seed, 1_000_000);
  stop_after_errors();
  mem.lat_min = 20;
  mem.lat_max = 120;
  mem.steal_pct = 30;
  mem.arready_pct = 70;

  // register fields, reset values and PSTRB
  reg_expect(AJG_REG_SHIFT, 32'hFFFF_FFFF, 0, "SHIFT after reset");
  reg_expect(AJG_REG_SHIFT_CTRL, 32'hFFFF_FFFF, 0, "SHIFT_CTRL after reset");
  reg_expect(AJG_REG_SHIFT_STATUS, 32'hFFFF_FFFF, 0, "SHIFT_STATUS after reset");
  reg_write(AJG_REG_SHIFT, 32'h1122_3344);
  apb.write(AJG_REG_SHIFT, 32'hAABB_CCDD, 0, 4'b1010);
  reg_expect(AJG_REG_SHIFT, 32'hFFFF_FFFF, 32'hAA22_CC44, "SHIFT PSTRB");
  reg_write(AJG_REG_SHIFT_CTRL, 32'hFFFF_FFFF);
  reg_expect(AJG_REG_SHIFT_CTRL, 32'hFFFF_FFFF, SHIFT_CTRL_MASK, "SHIFT_CTRL width");
  reg_write(AJG_REG_SHIFT_CTRL, 0);
  apb.write(AJG_REG_SHIFT_STATUS, 32'hFFFF_FFFF, 0);
  reg_expect(AJG_REG_SHIFT_STATUS, 32'hFFFF_FFFF, 0, "SHIFT_STATUS after a write");
  reg_write(AJG_REG_SHIFT, 0);

  shift_max = test_rng.range(8, 40);
  good = shift_small_config(FMT_ARGB8888, seed % 2, 1, 0, shift_max, shift_max, shift_max);
  width = good[AJG_REG_SRC_W/4];
  height = good[AJG_REG_SRC_H/4];
  first_line = good[AJG_REG_V_ACTIVE_START/4] + good[AJG_REG_WIN_Y/4];
  $display("shift_commit_checks: %s", shift_setting(good));

  for (int shift_en = 1; shift_en >= 0; shift_en--) begin
    string mode = shift_en ? "" : " with SHIFT_EN clear";
    for (int past = 0; past < 2; past++) begin
      cause_t max_cause = shift_en && past ? max_bit : 0;
      cause_t lead_cause = shift_en && past ? lead_bit : 0;
      string limit = past ? "one past the limit" : "at the limit";

      regs = good;
      regs[AJG_REG_SHIFT_CTRL/4][AJG_SHIFT_CTRL_EN] = 1'(shift_en);
      regs[AJG_REG_SRC_X/4] = shift_max - past;
      shift_commit_case(regs, max_cause, $sformatf("SRC_X %s%s", limit, mode));

      regs = good;
      regs[AJG_REG_SHIFT_CTRL/4][AJG_SHIFT_CTRL_EN] = 1'(shift_en);
      regs[AJG_REG_SRC_Y/4] = shift_max - past;
      shift_commit_case(regs, max_cause, $sformatf("SRC_Y %s%s", limit, mode));

      regs = good;
      regs[AJG_REG_SHIFT_CTRL/4][AJG_SHIFT_CTRL_EN] = 1'(shift_en);
      regs[AJG_REG_SRC_X/4] = SOURCE_LIMIT - width - shift_max + past;
      shift_commit_case(regs, max_cause, $sformatf("SRC_X + SRC_W + SHIFT_MAX %s%s", limit, mode));

      regs = good;
      regs[AJG_REG_SHIFT_CTRL/4][AJG_SHIFT_CTRL_EN] = 1'(shift_en);
      regs[AJG_REG_SRC_Y/4] = SOURCE_LIMIT - height - shift_max + past;
      shift_commit_case(regs, max_cause, $sformatf("SRC_Y + SRC_H + SHIFT_MAX %s%s", limit, mode));

      regs = good;
      regs[AJG_REG_SHIFT_CTRL/4][AJG_SHIFT_CTRL_EN] = 1'(shift_en);
      regs[AJG_REG_PREFETCH_LINE/4] = first_line - SHIFT_LEAD + past;
      shift_commit_case(regs, lead_cause, $sformatf("PREFETCH_LINE + 32 %s%s", limit, mode));
    end

    // both bits, and a SHIFT_MAX that no crop meets
    regs = good;
    regs[AJG_REG_SHIFT_CTRL/4][AJG_SHIFT_CTRL_EN] = 1'(shift_en);
    regs[AJG_REG_SRC_X/4] = shift_max - 1;
    regs[AJG_REG_PREFETCH_LINE/4] = first_line - SHIFT_LEAD + 1;
    shift_commit_case(regs, shift_en ? max_bit | lead_bit : 0, $sformatf("both shift checks failing%s", mode));
    regs = good;
    regs[AJG_REG_SHIFT_CTRL/4] = SHIFT_CTRL_MASK;
    regs[AJG_REG_SHIFT_CTRL/4][AJG_SHIFT_CTRL_EN] = 1'(shift_en);
    shift_commit_case(regs, shift_en ? max_bit : 0, $sformatf("SHIFT_MAX 8191%s", mode));
  end

  // frames at the limits: crop at (SHIFT_MAX, SHIFT_MAX), prefetch lead 32
  fill_shift_image(good, 0, seed);
  start_block(good);
  fork
    shift_writer(0, 3);
  join_none
  clean_frames(3);
  wait_writers();
  shift_summary("shift_commit_checks", 0);
endtask

// SHIFT written at random while SHIFT_EN is clear, with a SHIFT_MAX, crop
// origin and prefetch lead that bits 9 and 10 would reject. The model takes
// no shift, so every pixel must match the unshifted frame, and
// SHIFT_STATUS must read zero.
task automatic test_shift_off(int seed);
  regfile_t regs;
  bit [31:0] value;
  int rot = seed % 4;
  bit mirror = (seed / 4) % 2;
  int fmt = seed % 5;
  int src_x, src_y;
  bit tiled;

  init_bench(seed, 1_000_000);
  stop_after_errors();
  mem.lat_min = 20;
  mem.lat_max = 120;
  mem.steal_pct = 30;
  mem.arready_pct = 70;
  tiled = test_rng.chance(50);
  src_x = 2 * test_rng.range(0, 8) + 1;
  src_y = test_rng.range(0, 16);
  regs = small_config(FMT_ARGB8888, tiled, rot, mirror);
  if (fmt == FMT_NV12 || fmt == FMT_P010)
    set_yuv_source(regs, fmt, tiled, rot, mirror, src_x, src_y, regs[AJG_REG_SRC_W/4], regs[AJG_REG_SRC_H/4],
                   test_rng.range(0, 3));
  else set_source(regs, fmt, tiled, rot, mirror, src_x, src_y, regs[AJG_REG_SRC_W/4], regs[AJG_REG_SRC_H/4]);
  regs[AJG_REG_SHIFT_CTRL/4] = test_rng.range(20, 60) << AJG_SHIFT_CTRL_MAX_LSB;
  $display("shift_off: %s, prefetch %0d lines ahead", shift_setting(regs),
           regs[AJG_REG_V_ACTIVE_START/4] + regs[AJG_REG_WIN_Y/4] - regs[AJG_REG_PREFETCH_LINE/4]);
  mon.shift_to_model = 0;
  ajg_model_shift_clear();
  fill_image(regs, 0, seed);
  reg_write(AJG_REG_SHIFT, random_shift(shift_limit(regs)));
  start_block(regs);
  fork
    shift_writer(0, 3);
  join_none
  clean_frames(3);
  wait_writers();
  foreach (mon.shift_events[i])
    if (mon.shift_events[i].latched != 0)
      tb_error($sformatf("shift_off: band %0d latched %s with SHIFT_EN clear", mon.shift_events[i].band,
                         shift_text(mon.shift_events[i].latched)));
  reg_expect(AJG_REG_SHIFT_STATUS, 32'hFFFF_FFFF, 0, "SHIFT_STATUS with SHIFT_EN clear");
  reg_read(AJG_REG_SHIFT, value);
  if (value != mon.shift_live)
    tb_error($sformatf("shift_off: SHIFT reads 0x%08h, last written 0x%08h", value, mon.shift_live));
  mon.shift_to_model = 1;
  shift_summary("shift_off", 0, 0);
endtask
