// Latch line tests on frames that span two copies, included in module tb.

localparam int SLOT_TO_OUT = L_DEADLINE + D_OUT;  // slot cycle to pix_valid

// OUTPUT RECORD
typedef struct {
  longint    cycle;
  bit [59:0] data;
  bit        line_start;
  bit        frame_start;
} seen_pair_t;

bit seen_recording = 0;
seen_pair_t seen_pairs[$];
int seen_index[longint];  // pair that left in a cycle

always @(posedge clk)
  if (seen_recording && pix_valid === 1'b1) begin
    seen_index[cycle] = seen_pairs.size();
    seen_pairs.push_back('{cycle, pix_data, pix_line_start === 1'b1, pix_frame_start === 1'b1});
  end

// SETTINGS
// 320-pixel lines at cadence 1/1, so 160 cycles a line, 88 lines a frame,
// and the 64 x 40 window of small_config at a random angle and layout
function automatic regfile_t latch_config(int v_start, int v_active, int win_y, int latch, int prefetch);
  int rot = test_rng.range(0, 3);
  bit mirror = test_rng.chance(50);
  bit tiled = test_rng.chance(50);
  regfile_t regs = small_config(FMT_ARGB8888, tiled, rot, mirror);
  set_timing(regs, 320, 16, 160, 88, v_start, v_active, 1, 1, prefetch, latch);
  regs[AJG_REG_WIN_Y/4] = win_y;
  return regs;
endfunction

function automatic string latch_setting(const ref regfile_t regs);
  return $sformatf("ROT %0d MIRROR %0d %s, active lines %0d to %0d, WIN_Y %0d, LATCH_LINE %0d, PREFETCH_LINE %0d, cadence %0d/%0d, BG_COLOR 0x%08h, FILL_COLOR 0x%08h",
                   regs[AJG_REG_ROT/4][1:0] * 90, regs[AJG_REG_ROT/4][AJG_ROT_MIRROR],
                   layout_name(regs[AJG_REG_LAYOUT/4]), regs[AJG_REG_V_ACTIVE_START/4],
                   regs[AJG_REG_V_ACTIVE_START/4] + regs[AJG_REG_V_ACTIVE/4] - 1, regs[AJG_REG_WIN_Y/4],
                   regs[AJG_REG_LATCH_LINE/4], regs[AJG_REG_PREFETCH_LINE/4], regs[AJG_REG_CADENCE_NUM/4],
                   regs[AJG_REG_CADENCE_DEN/4], regs[AJG_REG_BG_COLOR/4], regs[AJG_REG_FILL_COLOR/4]);
endfunction

function automatic void latch_memory();
  mem.lat_min = 20;
  mem.lat_max = 80;
  mem.steal_pct = 20;
endfunction

// OUTPUT CHECKS
// Slots from_slot to to_slot of a line, timed from an anchor (see
// slot_cycle_from), must each leave as a pair of two `color` pixels. The
// first wrong pair is an error and the rest are counted.
function automatic int check_line_color(input regfile_t regs, input string what, input int line,
                                        input int from_slot, input int to_slot, input longint anchor_cycle,
                                        input longint anchor_slot, input longint anchor_acc,
                                        input bit [29:0] color);
  longint half = regs[AJG_REG_H_TOTAL/4] / 2;
  int wrong = 0;
  string first_wrong = "";

  for (int s = from_slot; s <= to_slot; s++) begin
    longint c = slot_cycle_from(regs, line * half + s, anchor_cycle, anchor_slot, anchor_acc) + SLOT_TO_OUT;
    string problem = "";
    if (!seen_index.exists(c)) problem = "no pair leaves";
    else begin
      bit [59:0] data = seen_pairs[seen_index[c]].data;
      if (data[29:0] != color || data[59:30] != color)
        problem = $sformatf("pixels 0x%08h 0x%08h", data[29:0], data[59:30]);
    end
    if (problem != "") begin
      if (wrong == 0) begin
        first_wrong = $sformatf("line %0d slot %0d (x %0d) in cycle %0d: %s, expected 0x%08h", line, s,
                                2 * s - int'(regs[AJG_REG_H_ACTIVE_START/4]), c, problem, color);
        tb_error($sformatf("%s: %s", what, first_wrong));
      end
      wrong++;
    end
  end
  $display("%s: line %0d slots %0d to %0d, %0d wrong pairs%s", what, line, from_slot, to_slot, wrong,
           wrong > 0 ? $sformatf(", the first at %s", first_wrong) : "");
  return wrong;
endfunction

function automatic int first_active_slot(const ref regfile_t regs);
  return regs[AJG_REG_H_ACTIVE_START/4] / 2;
endfunction

function automatic int last_active_slot(const ref regfile_t regs);
  return (regs[AJG_REG_H_ACTIVE_START/4] + regs[AJG_REG_H_ACTIVE/4]) / 2 - 1;
endfunction

// Active lines of a frame whose lines before latch_line are judged by
// old_regs and the others by new_regs
function automatic void frame_active_lines(const ref regfile_t old_regs, const ref regfile_t new_regs,
                                           input int latch_line, output int first_line, output int lines);
  first_line = -1;
  lines = 0;
  for (int line = 0; line < new_regs[AJG_REG_V_TOTAL/4]; line++) begin
    int v_start = line < latch_line ? old_regs[AJG_REG_V_ACTIVE_START/4] : new_regs[AJG_REG_V_ACTIVE_START/4];
    int v_active = line < latch_line ? old_regs[AJG_REG_V_ACTIVE/4] : new_regs[AJG_REG_V_ACTIVE/4];
    if (line < v_start || line >= v_start + v_active) continue;
    if (first_line < 0) first_line = line;
    lines++;
  end
endfunction

// The pairs that left for the frame from `first` to `next_first` must be
// exactly `count`, carry one pix_frame_start, on the first of them in cycle
// start_cycle, and give FRAME_CRC.
function automatic void check_frame_pairs(input string what, input longint first, input longint next_first,
                                          input longint start_cycle, input int count, input bit [31:0] frame_crc);
  bit [31:0] crc = 32'hFFFF_FFFF;
  int pairs = 0;
  int starts = 0;
  longint first_out = -1;
  longint start_out = -1;

  foreach (seen_pairs[i]) begin
    if (seen_pairs[i].cycle < first + SLOT_TO_OUT || seen_pairs[i].cycle >= next_first + SLOT_TO_OUT) continue;
    if (pairs == 0) first_out = seen_pairs[i].cycle;
    if (seen_pairs[i].frame_start) begin
      if (starts == 0) start_out = seen_pairs[i].cycle;
      starts++;
    end
    crc = ajg_crc_pixel(crc, int'(seen_pairs[i].data[29:0]));
    crc = ajg_crc_pixel(crc, int'(seen_pairs[i].data[59:30]));
    pairs++;
  end
  crc = ~crc;
  $display("%s: %0d pairs from cycle %0d, %0d with pix_frame_start, the first in cycle %0d, CRC 0x%08h, FRAME_CRC 0x%08h",
           what, pairs, first_out, starts, start_out, crc, frame_crc);

  if (starts != 1 || start_out != start_cycle)
    tb_error($sformatf("%s: %0d pairs with pix_frame_start, the first in cycle %0d, expected one on the first active pair in cycle %0d",
                       what, starts, start_out, start_cycle));
  if (first_out != start_cycle)
    tb_error($sformatf("%s: first pair in cycle %0d, expected %0d", what, first_out, start_cycle));
  if (pairs != count) tb_error($sformatf("%s: %0d pairs, expected %0d", what, pairs, count));
  if (crc != frame_crc)
    tb_error($sformatf("%s: FRAME_CRC 0x%08h, CRC of the frame's own pairs 0x%08h", what, frame_crc, crc));
endfunction

// TESTS
// LATCH_LINE moved from 2 to 6 by a commit applied at line 2, then a
// second commit, of BG_COLOR and cadence 1/2, made before line 6 of the same
// frame. The latch happens once a frame, so frame 1 keeps the second copy
// to its end and the third copy is applied at line 6 of frame 2.
task automatic test_latch_once_per_frame(int seed);
  regfile_t regs[3];
  frame_report_t report;
  longint first, latch, line6;
  bit [31:0] status;
  bit [29:0] bg_old, bg_new;

  init_bench(seed, 400_000);
  latch_memory();
  regs[0] = latch_config(10, 56, 10, 2, 4);
  regs[1] = regs[0];
  regs[1][AJG_REG_LATCH_LINE/4] = 6;
  regs[1][AJG_REG_PREFETCH_LINE/4] = 8;
  regs[2] = regs[1];
  do regs[2][AJG_REG_BG_COLOR/4] = test_rng.next() & 32'h3FFF_FFFF;
  while (regs[2][AJG_REG_BG_COLOR/4] == regs[0][AJG_REG_BG_COLOR/4]);
  regs[2][AJG_REG_CADENCE_DEN/4] = 2;
  bg_old = regs[0][AJG_REG_BG_COLOR/4];
  bg_new = regs[2][AJG_REG_BG_COLOR/4];
  $display("latch_once_per_frame: %s", latch_setting(regs[0]));
  $display("latch_once_per_frame: then LATCH_LINE 6 PREFETCH_LINE 8, then BG_COLOR 0x%08h cadence 1/2", bg_new);
  fill_image(regs[0], 0, seed);
  start_block(regs[0], 1 << AJG_INT_LATCHED);
  seen_recording = 1;

  // second copy for the latch of frame 1
  frame_start(0, first);
  wait_until(first + line_offset(regs[0], 2) + 2);
  reg_write(AJG_REG_LATCH_LINE, 6);
  reg_write(AJG_REG_PREFETCH_LINE, 8);
  commit_expect(1, "LATCH_LINE 6");
  reg_write(AJG_REG_INT_STATUS, 1 << AJG_INT_LATCHED);
  irq_rises.delete();
  next_frame(report);

  // frame 1: applied at line 2, then the third copy committed before line 6
  frame_start(1, first);
  latch = first + line_offset(regs[1], 2);
  line6 = first + line_offset(regs[1], 6);
  wait_until(latch + 2);
  if (irq_rises.size() != 1 || irq_rises[0] != latch + 1)
    tb_error($sformatf("frame 1: LATCHED interrupt %s, expected in cycle %0d (line 2)",
                       irq_rises.size() ? $sformatf("first in cycle %0d", irq_rises[0]) : "missing", latch + 1));
  reg_write(AJG_REG_INT_STATUS, 1 << AJG_INT_LATCHED);
  reg_write(AJG_REG_BG_COLOR, bg_new);
  reg_write(AJG_REG_CADENCE_DEN, 2);
  commit_expect(1, "BG_COLOR and cadence 1/2");
  if (apb.last_done >= line6)
    tb_error($sformatf("latch_once_per_frame: commit done in cycle %0d, not before line 6 in %0d", apb.last_done,
                       line6));
  wait_until(line6 + 4);
  if (irq_rises.size() != 1)
    tb_error($sformatf("frame 1: LATCHED interrupt rose %0d times, last in cycle %0d, line 6 starting in %0d, expected once in cycle %0d",
                       irq_rises.size(), irq_rises.size() ? irq_rises[$] : -1, line6, latch + 1));
  reg_read(AJG_REG_STATUS, status);
  if (!status[AJG_STATUS_COMMIT_PENDING])
    tb_error($sformatf("frame 1: STATUS 0x%08h after line 6, COMMIT_PENDING clear, expected the commit to wait for frame 2",
                       status));

  // line 15 on the frame's own copy: BG_COLOR pairs on consecutive cycles
  wait_until(first + slot_offset(regs[1], 16 * 160) + SLOT_TO_OUT);
  void'(check_line_color(regs[1], "frame 1", 15, first_active_slot(regs[1]), last_active_slot(regs[1]), first, 0, 0,
                         bg_old));
  if (error_count > 0) return;
  next_frame(report);

  // frame 2: the third copy at line 6, with the new cadence from T + 2
  frame_start(2, first);
  latch = first + line_offset(regs[1], 6);
  wait_until(latch + 4);
  if (irq_rises.size() != 2 || irq_rises[1] != latch + 1)
    tb_error($sformatf("frame 2: LATCHED interrupt rose %0d times since frame 0, last in cycle %0d, expected twice, the second in cycle %0d (line 6)",
                       irq_rises.size(), irq_rises.size() ? irq_rises[$] : -1, latch + 1));
  reg_read(AJG_REG_STATUS, status);
  if (status[AJG_STATUS_COMMIT_PENDING])
    tb_error($sformatf("frame 2: STATUS 0x%08h after the latch, COMMIT_PENDING set", status));
  if (active_regs[AJG_REG_CADENCE_DEN/4] != 2) tb_error("frame 2: the testbench did not apply the third copy");
  next_frame(report);
  void'(check_line_color(regs[2], "frame 2", 15, first_active_slot(regs[2]), last_active_slot(regs[2]), latch + 2,
                         6 * 160 + 2, 0, bg_new));
endtask

// Frames in which the copy applied at the latch (line 3) moves
// V_ACTIVE_START. Earlier: from 6 to 2, so the first active pair of frame 1
// is on the latch line. Later: from 1 to 5, so frame 1 has active lines 1
// and 2 of the old copy and then lines 5 on of the new one. The window
// keeps its frame lines. Every frame must carry one pix_frame_start, on its
// first active pair, and FRAME_CRC over its own pairs.
task automatic test_frame_start_latch(int seed, bit earlier);
  string name = earlier ? "frame_start_active_earlier" : "frame_start_active_later";
  regfile_t old_regs, new_regs;
  frame_report_t report;
  longint first, length;

  init_bench(seed, 400_000);
  latch_memory();
  old_regs = latch_config(earlier ? 6 : 1, earlier ? 56 : 60, earlier ? 8 : 13, 3, 5);
  new_regs = old_regs;
  new_regs[AJG_REG_V_ACTIVE_START/4] = earlier ? 2 : 5;
  new_regs[AJG_REG_WIN_Y/4] = earlier ? 12 : 9;
  new_regs[AJG_REG_V_ACTIVE/4] = earlier ? 60 : 56;
  $display("%s: %s", name, latch_setting(old_regs));
  $display("%s: then %s", name, latch_setting(new_regs));
  fill_image(old_regs, 0, seed);
  start_block(old_regs);
  seen_recording = 1;

  frame_start(0, first);
  length = frame_cycles(old_regs);
  wait_until(first + line_offset(old_regs, 3) + 2);
  program_regs(new_regs);
  commit_expect(1, "V_ACTIVE_START moved");

  for (int frame = 0; frame < 3; frame++) begin
    longint frame_first = first + frame * length;
    int first_line, lines;
    next_frame(report);
    if (frame == 0) frame_active_lines(old_regs, old_regs, 3, first_line, lines);
    else if (frame == 1) frame_active_lines(old_regs, new_regs, 3, first_line, lines);
    else frame_active_lines(new_regs, new_regs, 3, first_line, lines);
    check_frame_pairs($sformatf("frame %0d", frame), frame_first, frame_first + length,
                      frame_first + slot_offset(old_regs, first_line * 160 + first_active_slot(old_regs)) + SLOT_TO_OUT,
                      lines * (last_active_slot(old_regs) - first_active_slot(old_regs) + 1), report.frame_crc);
  end
endtask

// Every line active, latch on line 3 and active pairs to the end of each
// line, so the pairs of the last 53 cycles of line 2 leave after the latch.
// A commit applied there changes BG_COLOR, or FILL_COLOR with ENABLE
// cleared in line 2. Line 2 keeps the old color to its last pair and line
// 3 shows the new one from its first.
task automatic test_latch_line_colors(int seed, bit fill);
  string name = fill ? "latch_line_fill" : "latch_line_background";
  regfile_t regs, next_regs;
  frame_report_t report;
  longint first, line2, done;
  int color_offset = fill ? AJG_REG_FILL_COLOR : AJG_REG_BG_COLOR;
  int fill_slot;
  bit [29:0] old_color, new_color;

  init_bench(seed, 400_000);
  latch_memory();
  regs = latch_config(0, 64, 20, 3, 4);
  regs[AJG_REG_H_ACTIVE_START/4] = 160;
  regs[AJG_REG_H_ACTIVE/4] = 160;
  next_regs = regs;
  old_color = regs[color_offset/4];
  do new_color = 30'(test_rng.next()); while (new_color == old_color || new_color == regs[AJG_REG_BG_COLOR/4]);
  next_regs[color_offset/4] = new_color;
  $display("%s: %s, active pixels 160 to 319", name, latch_setting(regs));
  $display("%s: then %s 0x%08h", name, fill ? "FILL_COLOR" : "BG_COLOR", new_color);
  fill_image(regs, 0, seed);
  start_block(regs);
  seen_recording = 1;

  frame_start(0, first);
  wait_until(first + line_offset(regs, 3) + 2);
  reg_write(color_offset, new_color);
  commit_expect(1, "new color");
  next_frame(report);

  // frame 1, with ENABLE cleared in line 2 for the fill
  frame_start(1, first);
  line2 = first + line_offset(regs, 2);
  done = line2 + 100;
  fill_slot = int'(done + 2 - L_DEADLINE - line2);
  if (fill) begin
    mon.fill_allowed = 1;
    apb.write_at(AJG_REG_CTRL, ctrl_value(0, 0), done);
  end
  next_frame(report, fill);
  mon.fill_allowed = 0;

  // the last line before the latch, and the latch line
  if (fill) begin
    void'(check_line_color(regs, "frame 1 before the disable", 2, first_active_slot(regs), fill_slot - 1, first, 0,
                           0, regs[AJG_REG_BG_COLOR/4]));
    void'(check_line_color(regs, "frame 1 old FILL_COLOR", 2, fill_slot, last_active_slot(regs), first, 0, 0,
                           old_color));
  end else begin
    void'(check_line_color(regs, "frame 1 old BG_COLOR", 2, first_active_slot(regs), last_active_slot(regs), first,
                           0, 0, old_color));
  end
  void'(check_line_color(next_regs, $sformatf("frame 1 new %s", fill ? "FILL_COLOR" : "BG_COLOR"), 3,
                         first_active_slot(next_regs), last_active_slot(next_regs), first, 0, 0, new_color));
endtask

// DISPATCH
task automatic run_latch_test(string name, int seed, output bit found);
  found = 1;
  case (name)
    "latch_once_per_frame": test_latch_once_per_frame(seed);
    "frame_start_active_earlier": test_frame_start_latch(seed, 1);
    "frame_start_active_later": test_frame_start_latch(seed, 0);
    "latch_line_background": test_latch_line_colors(seed, 0);
    "latch_line_fill": test_latch_line_colors(seed, 1);
    default: found = 0;
  endcase
endtask
