// NV12 and P010 tests, included in module tb.

localparam int YUV_ERROR_STOP = 40;  // errors after which a two-plane test ends

// STOP ON ERRORS
// The monitor prints the first wrong pairs of a frame and counts the rest,
// so a broken pixel path ends the run early in its first frame.
task automatic stop_after_errors();
  fork
    begin
      wait (error_count >= YUV_ERROR_STOP);
      $display("FAIL %s: %s", test_name, first_error);
      $fatal(1, "%0d errors, run stopped", error_count);
    end
  join_none
endtask

// SURFACES
// Both planes share PITCH. The chroma plane starts on the first 4 KB
// boundary past the luma rows, plus `gap` pages.
function automatic void set_yuv_source(ref regfile_t regs, input int fmt, bit tiled, int rot, bit mirror, int src_x,
                                       int src_y, int src_w, int src_h, int csc, int gap = 0);
  int width = src_x + src_w;
  int luma_pitch = pitch_for(width, element_bytes(fmt, 0), tiled);
  int chroma_pitch = pitch_for((width + 1) / 2, element_bytes(fmt, 1), tiled);
  int pitch = luma_pitch > chroma_pitch ? luma_pitch : chroma_pitch;
  longint rows = tiled ? (src_y + src_h + 31) / 32 * 32 : src_y + src_h;

  set_source(regs, fmt, tiled, rot, mirror, src_x, src_y, src_w, src_h);
  regs[AJG_REG_PITCH/4] = pitch;
  regs[AJG_REG_PLANE1_OFFSET/4] = 32'((rows * pitch + 4095) / 4096 * 4096 + 4096 * gap);
  regs[AJG_REG_CSC_MODE/4] = csc;
endfunction

function automatic string yuv_setting(const ref regfile_t regs);
  return $sformatf("%s %s ROT %0d MIRROR %0d CSC_MODE %0d crop (%0d, %0d) %0d x %0d window (%0d, %0d) %0d x %0d PITCH %0d PLANE1_OFFSET 0x%0h",
                   regs[AJG_REG_FMT/4] == FMT_NV12 ? "NV12" : "P010", regs[AJG_REG_LAYOUT/4] ? "TILE32" : "LINEAR",
                   regs[AJG_REG_ROT/4][1:0] * 90, regs[AJG_REG_ROT/4][AJG_ROT_MIRROR], regs[AJG_REG_CSC_MODE/4],
                   regs[AJG_REG_SRC_X/4], regs[AJG_REG_SRC_Y/4], regs[AJG_REG_SRC_W/4], regs[AJG_REG_SRC_H/4],
                   regs[AJG_REG_WIN_X/4], regs[AJG_REG_WIN_Y/4], out_w(regs), out_h(regs), regs[AJG_REG_PITCH/4],
                   regs[AJG_REG_PLANE1_OFFSET/4]);
endfunction

// Band coordinate of window line 0 and whether it rises with v
function automatic int band_first(const ref regfile_t regs, output bit rising);
  int rot = regs[AJG_REG_ROT/4][1:0];
  bit mirror = regs[AJG_REG_ROT/4][AJG_ROT_MIRROR];
  int src_x = regs[AJG_REG_SRC_X/4], src_y = regs[AJG_REG_SRC_Y/4];
  int src_w = regs[AJG_REG_SRC_W/4], src_h = regs[AJG_REG_SRC_H/4];
  rising = rot == 0 || (rot == 1 && !mirror) || (rot == 3 && mirror);
  if (rot % 2) return rising ? src_x : src_x + src_w - 1;
  return rising ? src_y : src_y + src_h - 1;
endfunction

// SMALL FRAMES
// Line, window and frame timing that hold both settings, on the first
// setting's timing; the second keeps its own PREFETCH_LINE.
task automatic yuv_timing(inout regfile_t first_regs, inout regfile_t second_regs);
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
  if (h_total < 128) h_total = 128;
  v_start = test_rng.range(20, 28);
  latch = test_rng.range(1, 4);
  cadence = test_rng.range(0, 2);
  for (int i = 0; i < 2; i++) begin
    regfile_t regs = i == 0 ? first_regs : second_regs;
    int first_line = v_start + regs[AJG_REG_WIN_Y/4];
    set_timing(regs, h_total, 2 * test_rng.range(0, 8), h_active, v_start + v_active + test_rng.range(2, 10),
               v_start, v_active, nums[cadence], dens[cadence], test_rng.range(latch + 1, first_line - 10), latch);
    if (i == 0) first_regs = regs;
    else second_regs = regs;
  end
  for (int offset = AJG_REG_H_TOTAL; offset <= AJG_REG_LATCH_LINE; offset += 4)
    if (offset != AJG_REG_PREFETCH_LINE) second_regs[offset/4] = first_regs[offset/4];
endtask

// Two frames of the first setting from buffer 0, then two of the second
// from buffer 1. The second setting is written to the shadow registers
// during frame 0 and committed just after frame 2 is announced, well
// ahead of its latch line.
task automatic run_two_settings(input regfile_t first_regs, input regfile_t second_regs, input int seed);
  longint first;

  $display("yuv: first %s; H_TOTAL %0d H_ACTIVE_START %0d cadence %0d/%0d LATCH_LINE %0d PREFETCH_LINE %0d",
           yuv_setting(first_regs), first_regs[AJG_REG_H_TOTAL/4], first_regs[AJG_REG_H_ACTIVE_START/4],
           first_regs[AJG_REG_CADENCE_NUM/4], first_regs[AJG_REG_CADENCE_DEN/4], first_regs[AJG_REG_LATCH_LINE/4],
           first_regs[AJG_REG_PREFETCH_LINE/4]);
  $display("yuv: second %s; PREFETCH_LINE %0d", yuv_setting(second_regs), second_regs[AJG_REG_PREFETCH_LINE/4]);
  $display("yuv: memory latency %0d to %0d, %0d%% of R cycles stolen, ARREADY %0d%%", mem.lat_min, mem.lat_max,
           mem.steal_pct, mem.arready_pct);

  second_regs[AJG_REG_CTRL/4] = 32'h2;
  fill_image(first_regs, 0, seed);
  fill_image(second_regs, 1, seed + 7);
  start_block(first_regs);
  program_regs(second_regs);
  clean_frames(2);

  frame_start(2, first);
  reg_write(AJG_REG_CTRL, ctrl_value(1, 1));
  commit_expect(1, "second setting");
  clean_frames(2);
  if (!active_regs[AJG_REG_CTRL/4][AJG_CTRL_BUF_SEL] || mon.last_apply_cycle < first)
    tb_error("yuv: the second setting was not shown in frames 2 and 3");
endtask

// NV12 or P010 on a random crop. Rotation and mirror follow 2 * seed +
// index, so four consecutive seeds take all eight orientations.
function automatic regfile_t random_yuv_config(int seed, int index);
  regfile_t regs;
  int combo = 2 * seed + index;
  int rot = combo % 4;
  bit mirror = (combo / 4) % 2;
  bit transposed = rot % 2;
  int fmt = test_rng.chance(50) ? FMT_NV12 : FMT_P010;
  bit tiled = test_rng.chance(50);
  int csc = test_rng.range(0, 3);
  int out_w = 2 * test_rng.range(4, 60);
  int out_h = test_rng.range(5, 70);
  int gap = test_rng.range(0, 2);
  int src_w, src_h, src_x, src_y, first, offset, start;
  bit rising;

  for (int i = 0; i < REG_WORDS; i++) regs[i] = 0;
  if (out_h % 16 == 0) out_h++;
  src_w = transposed ? out_h : out_w;
  src_h = transposed ? out_w : out_h;
  src_x = test_rng.range(0, 45);
  src_y = test_rng.range(0, 45);
  set_yuv_source(regs, fmt, tiled, rot, mirror, src_x, src_y, src_w, src_h, csc, gap);

  // Window line 0 on a band edge, the last (odd) or first (even)
  // coordinate of a band. Rising from 15 or falling from 0 makes band 0 a
  // single line that shares a chroma column or row with band 1.
  if (test_rng.chance(50)) begin
    offset = test_rng.chance(50) ? 15 : 0;
    first = band_first(regs, rising);
    first = (first / 16 + test_rng.range(0, 1)) * 16 + offset;
    start = rising ? first : first - (transposed ? src_w : src_h) + 1;
    while (start < 0) start += 16;
    if (transposed) src_x = start;
    else src_y = start;
    set_yuv_source(regs, fmt, tiled, rot, mirror, src_x, src_y, src_w, src_h, csc, gap);
  end

  regs[AJG_REG_BG_COLOR/4] = test_rng.next() & 32'h3FFF_FFFF;
  regs[AJG_REG_FILL_COLOR/4] = regs[AJG_REG_BG_COLOR/4] ^ 32'h2AAA_AAAA;
  regs[AJG_REG_QOS_LEVEL/4] = test_rng.next() & 32'hFFF;
  regs[AJG_REG_QOS_WM/4] = 16'h0306;
  regs[AJG_REG_WIN_X/4] = 2 * test_rng.range(0, 20);
  regs[AJG_REG_WIN_Y/4] = test_rng.range(0, 9);
  return regs;
endfunction

task automatic test_random_yuv(int seed);
  regfile_t first_regs, second_regs;
  bit rising;

  init_bench(seed, 1_500_000);
  stop_after_errors();
  mem.lat_min = test_rng.range(10, 40);
  mem.lat_max = mem.lat_min + test_rng.range(0, 200);
  mem.steal_pct = test_rng.range(0, 50);
  mem.arready_pct = test_rng.range(50, 100);
  first_regs = random_yuv_config(seed, 0);
  second_regs = random_yuv_config(seed, 1);
  yuv_timing(first_regs, second_regs);
  for (int i = 0; i < 2; i++) begin
    regfile_t regs = i == 0 ? first_regs : second_regs;
    int first = band_first(regs, rising);
    $display("yuv: setting %0d, band coordinate of line 0 is %0d (%0d in its band, %s), %0d bands", i, first,
             first % 16, rising ? "rising" : "falling", band_of_line(regs, out_h(regs) - 1) + 1);
  end
  run_two_settings(first_regs, second_regs, seed);
endtask

// ROT 270 with mirror on NV12 from odd crop origins, LINEAR then TILE32
task automatic test_nv12_rot270_mirror_odd(int seed);
  regfile_t regs[2];

  init_bench(seed, 1_500_000);
  stop_after_errors();
  mem.lat_min = 20;
  mem.lat_max = 160;
  mem.steal_pct = 30;
  mem.arready_pct = 70;
  for (int i = 0; i < 2; i++) begin
    int out_w = 2 * test_rng.range(16, 60);
    int out_h = test_rng.range(17, 90);
    if (out_h % 16 == 0) out_h++;
    for (int k = 0; k < REG_WORDS; k++) regs[i][k] = 0;
    set_yuv_source(regs[i], FMT_NV12, i, 3, 1, 2 * test_rng.range(0, 30) + 1, 2 * test_rng.range(0, 30) + 1, out_h,
                   out_w, test_rng.range(0, 3), i);
    regs[i][AJG_REG_BG_COLOR/4] = test_rng.next() & 32'h3FFF_FFFF;
    regs[i][AJG_REG_FILL_COLOR/4] = 30'h3FF0_0000;
    regs[i][AJG_REG_QOS_LEVEL/4] = 12'h731;
    regs[i][AJG_REG_QOS_WM/4] = 16'h0408;
    regs[i][AJG_REG_WIN_X/4] = 2 * test_rng.range(0, 12);
    regs[i][AJG_REG_WIN_Y/4] = test_rng.range(0, 6);
  end
  yuv_timing(regs[0], regs[1]);
  run_two_settings(regs[0], regs[1], seed);
endtask

// FULL FRAMES
// The cast output: 1920 x 1080 NV12 at ROT 0 on the 1080p60 timing
// (2,200 x 1,125 at 148.5 Mpixel/s, so 74.25 M pairs/s or 33/200 of the clock)
task automatic test_cast_nv12(int seed);
  regfile_t regs;
  frame_report_t report;

  if (MAX_LINE < 1920) begin
    tb_error($sformatf("the cast test needs MAX_LINE 1920 or more, built with %0d", MAX_LINE));
    return;
  end
  init_bench(seed, 8_200_000);
  stop_after_errors();
  mem.lat_min = 200;
  mem.lat_max = 700;
  mem.steal_pct = 30;
  mem.arready_pct = 100;
  for (int i = 0; i < REG_WORDS; i++) regs[i] = 0;
  set_yuv_source(regs, FMT_NV12, 0, 0, 0, 0, 0, 1920, 1080, 0);
  set_timing(regs, 2200, 192, 1920, 1125, 41, 1080, 33, 200, 41 - 16, 10);
  eye_cut(regs);
  regs[AJG_REG_BG_COLOR/4] = 30'h0000_0040;
  regs[AJG_REG_FILL_COLOR/4] = 30'h3FF0_03FF;
  regs[AJG_REG_QOS_LEVEL/4] = 12'hF84;
  regs[AJG_REG_QOS_WM/4] = 16'h0410;
  fill_image(regs, 0, seed);
  $display("cast: %s, latency %0d to %0d, %0d%% of R cycles stolen", yuv_setting(regs), mem.lat_min, mem.lat_max,
           mem.steal_pct);
  mon.fill_allowed = 1;
  start_block(regs);
  next_frame(report, 1);
  $display("cast result: MIN_SLACK %0d lines, FIRST_SLACK %0d lines, delay %0d to %0d cycles, %0d reads, peak %0d outstanding",
           report.min_slack, report.first_slack, report.out.delay_min, report.out.delay_max, mem.bursts_seen,
           mem.max_total);
  frame_failure("cast frame", report);
endtask

// Reports a failed full frame with where its fill began and its slacks
function automatic void frame_failure(string what, const ref frame_report_t report);
  if (report.out.fill || report.status[AJG_STATUS_FRAME_FAILED] || report.int_status[AJG_INT_UNDERFLOW])
    tb_error($sformatf("%s failed: fill %0s, INT_STATUS 0x%02h, STATUS 0x%08h, MIN_SLACK %0d, FIRST_SLACK %0d", what,
                       report.out.fill ? $sformatf("from (%0d, %0d) in cycle %0d", report.out.fill_x,
                                                   report.out.fill_y, report.out.fill_cycle) : "none",
                       report.int_status, report.status, report.min_slack, report.first_slack));
endfunction

// One eye frame, 2160 x 2160 at 90 degrees on 2200 x 2250 at cadence 33/50,
// prefetch lead lines ahead of the first active line unless +LEAD=n
task automatic test_eye_yuv(int seed, bit tiled, int fmt, int src_x = 0, int lead = 16);
  regfile_t regs;
  frame_report_t report;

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
  for (int i = 0; i < REG_WORDS; i++) regs[i] = 0;
  set_yuv_source(regs, fmt, tiled, 1, 0, src_x, 0, 2160, 2160, test_rng.range(0, 3));
  void'($value$plusargs("LEAD=%d", lead));
  set_timing(regs, 2200, 20, 2160, 2250, 42, 2160, 33, 50, 42 - lead, 10);
  eye_cut(regs);
  regs[AJG_REG_BG_COLOR/4] = 30'h0000_0040;
  regs[AJG_REG_FILL_COLOR/4] = 30'h3FF0_03FF;
  regs[AJG_REG_QOS_LEVEL/4] = 12'hF84;
  regs[AJG_REG_QOS_WM/4] = 16'h0410;
  fill_image(regs, 0, seed);
  $display("eye: %s, prefetch %0d lines ahead, latency %0d to %0d, %0d%% of R cycles stolen", yuv_setting(regs), lead,
           mem.lat_min, mem.lat_max, mem.steal_pct);
  mon.fill_allowed = 1;
  start_block(regs);
  next_frame(report, 1);
  $display("eye result: MIN_SLACK %0d lines, FIRST_SLACK %0d lines, delay %0d to %0d cycles, %0d reads, peak %0d outstanding",
           report.min_slack, report.first_slack, report.out.delay_min, report.out.delay_max, mem.bursts_seen,
           mem.max_total);
  frame_failure("eye frame", report);
endtask

// DEADLINE EDGE WITH TWO SCATTER CYCLES
localparam int R_QUIET = 16;  // cycles before the held beat with no other beat on R

function automatic longint plane_address(const ref regfile_t regs, input int plane, input int x, input int y);
  int bytes = element_bytes(regs[AJG_REG_FMT/4], plane);
  longint pitch = regs[AJG_REG_PITCH/4];
  longint start = base_addr(regs);
  if (plane == 1) start += regs[AJG_REG_PLANE1_OFFSET/4];
  if (!regs[AJG_REG_LAYOUT/4][0]) return start + y * pitch + x * bytes;
  return start + (y / 32) * 32 * pitch + (x / 32) * 1024 * bytes + ((y % 32) / 4) * 128 * bytes +
         ((x % 32) / 4) * 16 * bytes + (y % 4) * 4 * bytes + (x % 4) * bytes;
endfunction

// Band 0 of a two-plane source: its luma samples and every chroma element
// that its pixels filter, which can lie in the next band's columns or rows
function automatic void band0_blocks_yuv(const ref regfile_t regs, ref longint blocks[$]);
  int src_x = regs[AJG_REG_SRC_X/4], src_y = regs[AJG_REG_SRC_Y/4];
  int src_w = regs[AJG_REG_SRC_W/4], src_h = regs[AJG_REG_SRC_H/4];
  int i_high = (src_x + src_w - 1) / 2;
  int j_low = src_y / 2, j_high = (src_y + src_h - 1) / 2;
  bit rising;
  int band = band_first(regs, rising) / 16;
  bit seen[longint];

  blocks.delete();
  for (int y = src_y; y < src_y + src_h; y++)
    for (int x = src_x; x < src_x + src_w; x++) begin
      int i0 = x / 2, i1 = (x + 1) / 2;
      int jn = y / 2, jf = y % 2 ? y / 2 + 1 : y / 2 - 1;
      longint addrs[5];
      if ((transposed(regs) ? x : y) / 16 != band) continue;
      if (i1 > i_high) i1 = i_high;
      if (jf < j_low) jf = j_low;
      if (jf > j_high) jf = j_high;
      addrs[0] = plane_address(regs, 0, x, y);
      addrs[1] = plane_address(regs, 1, i0, jn);
      addrs[2] = plane_address(regs, 1, i0, jf);
      addrs[3] = plane_address(regs, 1, i1, jn);
      addrs[4] = plane_address(regs, 1, i1, jf);
      foreach (addrs[k]) begin
        longint block = addrs[k] / 32 * 32;
        if (!seen.exists(block)) begin
          seen[block] = 1;
          blocks.push_back(block);
        end
      end
    end
endfunction

// Band 0 of the small frame in one format completes one cycle before its
// deadline, in it and one cycle after it. The held beat must be the last
// block of band 0 to arrive, on an otherwise quiet R channel, because the
// completion time holds only when the scatter is not backed up.
task automatic deadline_two_cycle_run(int seed, int fmt, int rot);
  regfile_t regs;
  frame_report_t report;
  longint first, deadline, release_at, chroma, blocks[$];
  bit [31:0] count;
  int underflows = 0;
  int frame0;
  string name = fmt == FMT_NV12 ? "NV12" : "RGB565";

  init_bench(seed, cycle + 400_000);
  mem.lat_min = 10;
  mem.lat_max = 30;
  regs = small_config(fmt, 0, rot, 0);
  if (fmt == FMT_NV12)
    set_yuv_source(regs, fmt, 0, rot, 0, 0, 0, regs[AJG_REG_SRC_W/4], regs[AJG_REG_SRC_H/4], test_rng.range(0, 3));
  chroma = fmt == FMT_NV12 ? base_addr(regs) + regs[AJG_REG_PLANE1_OFFSET/4] : -1;
  fill_image(regs, 0, seed);
  frame0 = mon.frames_started;
  start_block(regs);
  mon.fill_allowed = 1;
  next_frame(report);
  if (fmt == FMT_NV12) band0_blocks_yuv(regs, blocks);
  else band0_blocks(regs, blocks);
  $display("deadline_edge_two_cycle: %s LINEAR ROT %0d, %0d blocks in band 0, complete %0d cycles after the last",
           name, rot * 90, blocks.size(), BAND_COMPLETE_TWO_CYCLE);

  for (int delta = -1; delta <= 1; delta++) begin
    int want_fill_x = regs[AJG_REG_WIN_X/4], want_fill_y = regs[AJG_REG_WIN_Y/4];
    longint arrival[longint];
    longint held, held_addr = -1, last_other = -1, complete;
    int near = 0, missing = 0, want_slack;
    bit late, in_band = 0;
    string plane, where;

    frame_start(frame0 + 2 + delta, first);
    deadline = first + window_de_offset(active_regs, 0, 0) - L_DEADLINE;
    release_at = deadline - BAND_COMPLETE_TWO_CYCLE + delta;
    snoop.clear();
    snoop.recording = 1;
    mem.watch_blocks(blocks, release_at);
    next_frame(report, 1);
    snoop.recording = 0;
    held = mem.held_done;
    complete = held + BAND_COMPLETE_TWO_CYCLE;
    where = $sformatf("%s seed %0d, held beat on R in cycle %0d, deadline %0d", name, seed, held, deadline);

    // Held beat and the first arrival of every other beat. A block shared
    // with band 1 can be read again for it after the held burst, so only
    // reads accepted up to the held burst count for band 0.
    foreach (snoop.beats[i]) begin
      longint addr = snoop.beats[i].addr, r_cycle = snoop.beats[i].r_cycle;
      if (r_cycle == held) held_addr = addr;
      else begin
        if (r_cycle < held && r_cycle >= held - R_QUIET) near++;
        if (snoop.beats[i].ar_cycle <= mem.watch_last_ar && !arrival.exists(addr)) arrival[addr] = r_cycle;
      end
    end
    foreach (blocks[i]) begin
      if (blocks[i] == held_addr) in_band = 1;
      else if (!arrival.exists(blocks[i])) missing++;
      else if (arrival[blocks[i]] > last_other) last_other = arrival[blocks[i]];
    end
    plane = fmt != FMT_NV12 ? "single plane" : held_addr >= chroma ? "chroma" : "luma";
    $display("deadline_edge_two_cycle: %s band 0 last needed beat 0x%010h (%s) on R in cycle %0d, deadline %0d (%0d), DE %0d, other blocks by cycle %0d",
             name, held_addr, plane, held, deadline, held - deadline, deadline + L_DEADLINE, last_other);

    // the case has to run as placed
    if (held < 0) begin
      tb_error($sformatf("%s seed %0d: the held beat of band 0 was never sent", name, seed));
      continue;
    end
    if (held != release_at)
      tb_error($sformatf("%s: accepted %0d cycles after its release, so the case did not run", where,
                         held - release_at));
    if (!in_band) tb_error($sformatf("%s: beat 0x%010h is not a block of band 0", where, held_addr));
    else if (arrival.exists(held_addr) && arrival[held_addr] < held)
      tb_error($sformatf("%s: block 0x%010h also arrived in cycle %0d", where, held_addr, arrival[held_addr]));
    if (missing > 0 || last_other > held)
      tb_error($sformatf("%s: not the last block of band 0 (%0d blocks missing, last other in cycle %0d)", where,
                         missing, last_other));
    if (near > 0)
      tb_error($sformatf("%s: %0d other beats on R in the %0d cycles before", where, near, R_QUIET));

    // outcome
    late = complete > deadline;
    if (!late) begin
      want_slack = active_regs[AJG_REG_V_ACTIVE_START/4] + active_regs[AJG_REG_WIN_Y/4] -
                   line_of_offset(active_regs, complete - first);
      if (report.out.fill || report.int_status[AJG_INT_UNDERFLOW] || report.status[AJG_STATUS_FRAME_FAILED])
        tb_error($sformatf("%s: band 0 complete in cycle %0d, on time, but the frame failed (fill %0d, INT_STATUS 0x%02h, STATUS 0x%08h)",
                           where, complete, report.out.fill, report.int_status, report.status));
      if (report.first_slack != want_slack)
        tb_error($sformatf("%s: FIRST_SLACK %0d, expected %0d", where, report.first_slack, want_slack));
    end else begin
      underflows++;
      if (!report.out.fill || report.out.fill_x != want_fill_x || report.out.fill_y != want_fill_y)
        tb_error($sformatf("%s: band 0 complete in cycle %0d, late, fill from (%0d, %0d), expected from (%0d, %0d)",
                           where, complete, report.out.fill ? report.out.fill_x : -1,
                           report.out.fill ? report.out.fill_y : -1, want_fill_x, want_fill_y));
      if (!report.int_status[AJG_INT_UNDERFLOW] || !report.status[AJG_STATUS_FRAME_FAILED])
        tb_error($sformatf("%s: band 0 late, INT_STATUS 0x%02h and STATUS 0x%08h without UNDERFLOW or FRAME_FAILED",
                           where, report.int_status, report.status));
      if (report.first_slack != -1 || report.min_slack != -1)
        tb_error($sformatf("%s: band 0 late, MIN_SLACK %0d FIRST_SLACK %0d, expected -1", where, report.min_slack,
                           report.first_slack));
      reg_write(AJG_REG_INT_STATUS, 1 << AJG_INT_UNDERFLOW);
    end
  end
  reg_read(AJG_REG_UNDERFLOW_COUNT, count);
  if (count[15:0] != underflows)
    tb_error($sformatf("%s seed %0d: UNDERFLOW_COUNT %0d, expected %0d", name, seed, count[15:0], underflows));
  mon.fill_allowed = 0;
  next_frame(report);
endtask

// RGB565, then NV12 after a reset, at 90 degrees on odd seeds and 270 on even
task automatic test_deadline_edge_two_cycle(int seed);
  int rot = seed % 2 ? 1 : 3;
  stop_after_errors();
  deadline_two_cycle_run(seed, FMT_RGB565, rot);
  deadline_two_cycle_run(seed, FMT_NV12, rot);
endtask
