// Full-size eye frames with a new shift for every band, included in module tb.

localparam int EYE_SHIFT_MAX = 64;
localparam int EYE_SHIFT_LATCH = 4;  // latch line, below the prefetch at line 10

typedef struct {
  int        first_line;  // window line
  longint    event_cycle;
  bit [31:0] shift;
  longint    deadline;
  longint    complete;  // earliest completion the R channel allows, -1 if a block was never read
  int        blocks;
  int        missing;
  int        slack;  // upper bound on the band's slack
} eye_band_t;

// SETTING
// The eye setting of test_eye with SHIFT_EN set and the crop at
// (src_x, src_y). The 32-line lead puts the prefetch on line 10, which was
// the latch line, so the latch moves up to line 4.
function automatic regfile_t eye_shift_config(bit tiled, int src_x, int src_y);
  regfile_t regs;
  for (int i = 0; i < REG_WORDS; i++) regs[i] = 0;
  set_shift_source(regs, FMT_ARGB8888, tiled, 1, 0, EYE_SHIFT_MAX, src_x, src_y, 2160, 2160);
  set_timing(regs, 2200, 20, 2160, 2250, 42, 2160, 33, 50, 42 - SHIFT_LEAD, EYE_SHIFT_LATCH);
  regs[AJG_REG_BG_COLOR/4] = 30'h0000_0040;
  regs[AJG_REG_FILL_COLOR/4] = 30'h3FF0_03FF;
  regs[AJG_REG_QOS_LEVEL/4] = 12'hF84;
  regs[AJG_REG_QOS_WM/4] = 16'h0410;
  eye_cut(regs);
  return regs;
endfunction

// SHIFT WRITER
// One SHIFT write before each latch event of frame `index`, at a random
// cycle after the previous event, with both components new and within
// SHIFT_MAX. SHIFT_STATUS is read back after every event.
task automatic eye_shift_writer(int index);
  longint first, previous;
  longint events[$];
  bit [31:0] last;
  int shift_max;

  shift_writers_running++;
  frame_start(index, first);
  while (mon.frame_latch_cycle < first) @(posedge clk);
  events = mon.shift_plan;
  shift_max = shift_limit(active_regs);
  previous = mon.frame_latch_cycle;
  last = mon.shift_live;

  for (int band = 0; band < events.size(); band++) begin
    if (band == 1) continue;
    if (band > 1) begin
      wait_until(previous + 2 + test_rng.range(0, 8));
      shift_status_check($sformatf("frame %0d, after the event of band %0d", index, band - 1));
    end
    if (events[band] - cycle <= 24) begin
      tb_error($sformatf("frame %0d: no room for a SHIFT write before the event of band %0d in cycle %0d (now %0d)",
                         index, band, events[band], cycle));
    end else begin
      wait_until(test_rng.range(int'(cycle + 1), int'(events[band] - 12)));
      last = fresh_shift(shift_max, last);
      reg_write(AJG_REG_SHIFT, last);
    end
    previous = events[band];
  end

  wait_until(previous + 2 + test_rng.range(0, 8));
  shift_status_check($sformatf("frame %0d, after the last event", index));
  shift_writers_running--;
endtask

// LATCHED SHIFTS
// Every band of the frame must have latched, and each band from 2 on must
// hold a shift other than that of the band before it. Bands 0 and 1 share
// the prefetch event.
function automatic void eye_shift_latched(const ref regfile_t regs, input longint first, ref eye_band_t bands[$]);
  longint last = first + frame_cycles(regs);
  bit seen[int];

  bands.delete();
  for (int band = 0; band < band_count(regs); band++) begin
    eye_band_t entry;
    entry.first_line = first_line_of_band(regs, band);
    entry.event_cycle = -1;
    entry.shift = 0;
    entry.deadline = first + window_de_offset(regs, 0, entry.first_line) - L_DEADLINE;
    entry.complete = -1;
    entry.blocks = 0;
    entry.missing = 0;
    entry.slack = -1;
    bands.push_back(entry);
  end

  foreach (mon.shift_events[i]) begin
    int band = mon.shift_events[i].band;
    if (mon.shift_events[i].cycle < first || mon.shift_events[i].cycle >= last) continue;
    if (band >= bands.size() || seen.exists(band)) begin
      tb_error($sformatf("band %0d latched again or beyond the last band, cycle %0d", band,
                         mon.shift_events[i].cycle));
      continue;
    end
    seen[band] = 1;
    bands[band].event_cycle = mon.shift_events[i].cycle;
    bands[band].shift = mon.shift_events[i].latched;
    if (mon.shift_events[i].latched != mon.shift_events[i].raw)
      tb_error($sformatf("band %0d: SHIFT %s clamped to %s, every write is within SHIFT_MAX", band,
                         shift_text(mon.shift_events[i].raw), shift_text(mon.shift_events[i].latched)));
  end

  foreach (bands[band]) begin
    if (bands[band].event_cycle < 0) tb_error($sformatf("band %0d never latched SHIFT", band));
    else if (band >= 2 && bands[band].shift == bands[band-1].shift)
      tb_error($sformatf("bands %0d and %0d latched the same shift %s", band - 1, band,
                         shift_text(bands[band].shift)));
  end
endfunction

// R-SIDE SLACK BOUND
// A band is complete no earlier than BAND_COMPLETE cycles after the last of
// its blocks first arrives on R from a read accepted in Q + 2 of its event
// or later. A read of the same block for another band can only make that
// earlier, so the slack found this way bounds the band's slack from above.
function automatic void eye_shift_bounds(const ref regfile_t regs, input longint first, ref eye_band_t bands[$]);
  int arrivals[longint][$];
  int window_start = regs[AJG_REG_V_ACTIVE_START/4] + regs[AJG_REG_WIN_Y/4];
  longint blocks[$];

  foreach (snoop.beats[i]) arrivals[snoop.beats[i].addr].push_back(i);

  foreach (bands[band]) begin
    longint from = bands[band].event_cycle + 2;
    longint last = -1;
    if (bands[band].event_cycle < 0) continue;
    shifted_band_blocks(regs, band, bands[band].shift, blocks);
    bands[band].blocks = blocks.size();
    foreach (blocks[k]) begin
      longint arrival = -1;
      if (arrivals.exists(blocks[k])) begin
        int j = 0;
        while (j < arrivals[blocks[k]].size() && snoop.beats[arrivals[blocks[k]][j]].ar_cycle < from) j++;
        if (j < arrivals[blocks[k]].size()) arrival = snoop.beats[arrivals[blocks[k]][j]].r_cycle;
      end
      if (arrival < 0) bands[band].missing++;
      else if (arrival > last) last = arrival;
    end
    if (bands[band].missing > 0) continue;
    bands[band].complete = last + BAND_COMPLETE;
    if (bands[band].complete > bands[band].deadline) bands[band].slack = -1;
    else
      bands[band].slack = window_start + bands[band].first_line - line_of_offset(regs, bands[band].complete - first);
  end
endfunction

// Prints the bound of the first bands and the tightest one, and checks the
// slack registers against it
function automatic void eye_shift_compare(const ref eye_band_t bands[$], input frame_report_t report);
  int tightest = 0;
  int missing = 0;

  foreach (bands[band]) begin
    if (bands[band].slack < bands[tightest].slack) tightest = band;
    if (bands[band].missing > 0) begin
      if (missing == 0)
        tb_error($sformatf("band %0d: %0d of %0d blocks of its shifted crop not read after its event", band,
                           bands[band].missing, bands[band].blocks));
      missing++;
    end
  end
  for (int band = 0; band < bands.size(); band++)
    if (band < 3 || band == tightest)
      $display("eye shift: band %0d from window line %0d, shift %s latched in cycle %0d, %0d blocks, complete from cycle %0d on R, deadline %0d, slack at most %0d",
               band, bands[band].first_line, shift_text(bands[band].shift), bands[band].event_cycle,
               bands[band].blocks, bands[band].complete, bands[band].deadline, bands[band].slack);
  $display("eye shift: R-side bound MIN_SLACK %0d (band %0d) FIRST_SLACK %0d, %0d bands with blocks not read",
           bands[tightest].slack, tightest, bands[0].slack, missing);

  if (report.out.fill || report.status[AJG_STATUS_FRAME_FAILED]) return;
  if (report.first_slack > bands[0].slack)
    tb_error($sformatf("FIRST_SLACK %0d above the bound %0d from R", report.first_slack, bands[0].slack));
  if (report.min_slack > bands[tightest].slack)
    tb_error($sformatf("MIN_SLACK %0d above the bound %0d from R (band %0d)", report.min_slack,
                       bands[tightest].slack, tightest));
endfunction

// TEST
// One eye frame at ROT 90 in ARGB8888 with a new random shift on every band
task automatic test_eye_shift(int seed, bit tiled, int src_x);
  regfile_t regs;
  frame_report_t report;
  eye_band_t bands[$];
  longint first;
  bit [31:0] count;

  if (MAX_LINE < 2160) begin
    tb_error($sformatf("eye tests need MAX_LINE 2160, built with %0d", MAX_LINE));
    return;
  end
  init_bench(seed, 4_200_000);
  stop_after_errors();
  mem.lat_min = 200;
  mem.lat_max = tiled ? 1500 : 700;
  mem.steal_pct = 60;
  mem.arready_pct = 100;
  regs = eye_shift_config(tiled, src_x, EYE_SHIFT_MAX);
  fill_shift_image(regs, 0, seed);
  $display("eye shift: %s", shift_setting(regs));
  $display("eye shift: first band %0d column(s), PREFETCH_LINE %0d, LATCH_LINE %0d, first window line %0d",
           16 - band_skip(regs), regs[AJG_REG_PREFETCH_LINE/4], regs[AJG_REG_LATCH_LINE/4],
           regs[AJG_REG_V_ACTIVE_START/4] + regs[AJG_REG_WIN_Y/4]);
  $display("eye shift: latency %0d to %0d, %0d%% of R cycles stolen", mem.lat_min, mem.lat_max, mem.steal_pct);

  snoop.clear();
  snoop.recording = 1;
  mon.fill_allowed = 1;
  start_block(regs);
  fork
    eye_shift_writer(0);
  join_none
  frame_start(0, first);
  next_frame(report, 1);
  wait_writers();
  snoop.recording = 0;

  // targets
  $display("eye result: MIN_SLACK %0d lines, FIRST_SLACK %0d lines, delay %0d to %0d cycles, %0d reads, peak %0d outstanding",
           report.min_slack, report.first_slack, report.out.delay_min, report.out.delay_max, mem.bursts_seen,
           mem.max_total);
  frame_failure("eye frame", report);
  if (report.first_slack < 4) tb_error($sformatf("eye frame: FIRST_SLACK %0d below 4", report.first_slack));
  reg_read(AJG_REG_UNDERFLOW_COUNT, count);
  if (count[15:0] != 0) tb_error($sformatf("UNDERFLOW_COUNT %0d after the eye frame", count[15:0]));

  // shifts and band completion
  eye_shift_latched(regs, first, bands);
  eye_shift_bounds(regs, first, bands);
  eye_shift_compare(bands, report);
  shift_summary("eye shift", first);
endtask
