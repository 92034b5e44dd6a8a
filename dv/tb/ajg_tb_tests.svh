// Test library, included in module tb.

typedef struct {
  frame_t    out;
  int        min_slack;
  int        first_slack;
  bit [31:0] status;
  bit [31:0] int_status;
  bit [31:0] frame_crc;
  bit [31:0] frame_count;
} frame_report_t;

localparam longint BUF0_BASE = 40'h01_0000_0000;
localparam longint BUF1_BASE = 40'h01_0400_0000;
localparam bit [31:0] ERR_INFO_KEPT = 32'h0000_FF03;  // RESP and BAND, which may outlive VALID

ajg_rng test_rng;
int frames_at_reset;
bit seed_order;
bit [31:0] int_sticky;  // INT_STATUS bits seen while waiting for FRAME_END

// RESET AND CYCLES
task automatic wait_cycles(int count);
  repeat (count) @(posedge clk);
endtask

task automatic wait_until(longint target);
  while (cycle < target) @(posedge clk);
endtask

// Holds rst_n low for the given cycles. The internal reset ends on the
// second rising edge after release, so outputs stay low until then.
task automatic reset_block(int cycles);
  // Random start values are drawn after the events of time 0, so the
  // reset edge has to come later to reach the asynchronous resets.
  if ($time == 0) #1;
  rst_n <= 0;
  repeat (cycles) @(posedge clk);
  rst_n <= 1;
  quiet_until = cycle + 3;
  frames_at_reset = mon.frames_closed;
endtask

// REGISTER ACCESS
task automatic reg_write(int offset, bit [31:0] value);
  apb.write(12'(offset), value);
endtask

task automatic reg_read(int offset, output bit [31:0] value);
  logic [31:0] data;
  apb.read(12'(offset), data);
  value = data;
endtask

task automatic reg_expect(int offset, bit [31:0] mask, bit [31:0] want, string what);
  bit [31:0] value;
  reg_read(offset, value);
  if ((value & mask) !== (want & mask))
    tb_error($sformatf("%s: register 0x%03h reads 0x%08h, expected 0x%08h under mask 0x%08h", what, offset,
                       value, want, mask));
endtask

// Writes every shadow register but CTRL from a register set. SHIFT_CTRL
// and the overlay registers are written only when they change, so settings
// without a shift or an overlay keep the access timing they had before
// those registers existed.
task automatic program_regs(input regfile_t regs);
  for (int offset = AJG_REG_SRC0_BASE_LO; offset <= AJG_REG_QOS_WM; offset += 4)
    reg_write(offset, regs[offset/4]);
  reg_write(AJG_REG_COLOR_CTRL, regs[AJG_REG_COLOR_CTRL/4]);
  if (regs[AJG_REG_SHIFT_CTRL/4] != mon.shadow[AJG_REG_SHIFT_CTRL/4])
    reg_write(AJG_REG_SHIFT_CTRL, regs[AJG_REG_SHIFT_CTRL/4]);
  for (int offset = AJG_REG_OVL_CTRL; offset <= AJG_REG_OVL_H; offset += 4)
    if ((regs[offset/4] & rw_mask(offset)) != mon.shadow[offset/4]) reg_write(offset, regs[offset/4]);
endtask

function automatic bit [31:0] ctrl_value(bit enable, bit buf_sel);
  return {30'b0, buf_sel, enable};
endfunction

// Commits and checks STATUS against the predicted checks
task automatic commit_expect(bit accept, string what);
  bit [31:0] status;
  reg_write(AJG_REG_COMMIT, 1);
  reg_read(AJG_REG_STATUS, status);
  if (mon.last_commit_rejected == accept)
    tb_error($sformatf("%s: testbench predicts cause 0x%02h, test expected %s", what, mon.last_cause,
                       accept ? "accept" : "reject"));
  if (status[AJG_STATUS_COMMIT_REJECT] != !accept || status[AJG_STATUS_CAUSE_MSB:AJG_STATUS_CAUSE_LSB] != mon.last_cause)
    tb_error($sformatf("%s: STATUS 0x%08h, expected COMMIT_REJECTED %0d REJECT_CAUSE 0x%02h", what, status, !accept,
                       mon.last_cause));
endtask

// Writes the image of a register set into the buffer it selects. Only
// while the block is stopped, because the model's settings are borrowed.
task automatic fill_image(regfile_t regs, bit buf_sel, int seed);
  regs[AJG_REG_CTRL/4][AJG_CTRL_BUF_SEL] = buf_sel;
  ajg_model_set(AJG_REG_CTRL, regs[AJG_REG_CTRL/4]);
  for (int offset = AJG_REG_SRC0_BASE_LO; offset <= AJG_REG_QOS_WM; offset += 4)
    ajg_model_set(offset, regs[offset/4]);
  ajg_model_fill_image(seed);
  mon.apply_copy(active_regs);
endtask

// CONFIGURATIONS
function automatic int pitch_for(int width, int bytes, bit tiled);
  if (tiled) return ((width + 31) / 32 * 32 * bytes + 127) / 128 * 128;
  return (width * bytes + 63) / 64 * 64;
endfunction

function automatic void set_source(ref regfile_t regs, input int fmt, bit tiled, int rot, bit mirror, int src_x,
                                   int src_y, int src_w, int src_h);
  regs[AJG_REG_FMT/4] = fmt;
  regs[AJG_REG_LAYOUT/4] = tiled;
  regs[AJG_REG_ROT/4] = rot | (mirror << AJG_ROT_MIRROR);
  regs[AJG_REG_SRC_X/4] = src_x;
  regs[AJG_REG_SRC_Y/4] = src_y;
  regs[AJG_REG_SRC_W/4] = src_w;
  regs[AJG_REG_SRC_H/4] = src_h;
  regs[AJG_REG_PITCH/4] = pitch_for(src_x + src_w, element_bytes(fmt, 0), tiled);
  regs[AJG_REG_SRC0_BASE_LO/4] = BUF0_BASE[31:0];
  regs[AJG_REG_SRC0_BASE_HI/4] = BUF0_BASE[39:32];
  regs[AJG_REG_SRC1_BASE_LO/4] = BUF1_BASE[31:0];
  regs[AJG_REG_SRC1_BASE_HI/4] = BUF1_BASE[39:32];
endfunction

function automatic void set_timing(ref regfile_t regs, input int h_total, int h_start, int h_active, int v_total,
                                   int v_start, int v_active, int num, int den, int prefetch, int latch);
  regs[AJG_REG_H_TOTAL/4] = h_total;
  regs[AJG_REG_H_ACTIVE_START/4] = h_start;
  regs[AJG_REG_H_ACTIVE/4] = h_active;
  regs[AJG_REG_V_TOTAL/4] = v_total;
  regs[AJG_REG_V_ACTIVE_START/4] = v_start;
  regs[AJG_REG_V_ACTIVE/4] = v_active;
  regs[AJG_REG_CADENCE_NUM/4] = num;
  regs[AJG_REG_CADENCE_DEN/4] = den;
  regs[AJG_REG_PREFETCH_LINE/4] = prefetch;
  regs[AJG_REG_LATCH_LINE/4] = latch;
endfunction

// 64 x 40 window of a 40 x 64 crop at 90 or 270 degrees, 320-pixel lines
// at cadence 1/2 (320 cycles a line), first window line 30, prefetch 12.
function automatic regfile_t small_config(int fmt, bit tiled, int rot, bit mirror);
  regfile_t regs;
  for (int i = 0; i < REG_WORDS; i++) regs[i] = 0;
  set_source(regs, fmt, tiled, rot, mirror, 0, 0, rot % 2 ? 40 : 64, rot % 2 ? 64 : 40);
  set_timing(regs, 320, 16, 160, 88, 24, 56, 1, 2, 12, 4);
  regs[AJG_REG_WIN_X/4] = 20;
  regs[AJG_REG_WIN_Y/4] = 6;
  regs[AJG_REG_BG_COLOR/4] = 30'h0804_0201;
  regs[AJG_REG_FILL_COLOR/4] = 30'h3FF0_0000;
  regs[AJG_REG_QOS_LEVEL/4] = 12'h731;
  regs[AJG_REG_QOS_WM/4] = 16'h0408;
  return regs;
endfunction

// START AND FRAMES
task automatic init_bench(int seed, longint limit);
  test_rng = new(64'(seed) * 64'd1000003 + 17);
  mem.seed(64'(seed));
  mem.clear_settings();
  cycle_limit = limit;
  ajg_mem_clear();
  ajg_model_reset();
  reset_block(4);
  @(posedge clk);
  @(posedge clk);
endtask

task automatic start_block(input regfile_t regs, input bit [31:0] int_enable = 0);
  program_regs(regs);
  reg_write(AJG_REG_CTRL, regs[AJG_REG_CTRL/4] & 32'h32);
  reg_write(AJG_REG_INT_ENABLE, int_enable);
  commit_expect(1, "start");
  reg_write(AJG_REG_CTRL, (regs[AJG_REG_CTRL/4] & 32'h32) | 1);
endtask

// Waits for the next frame to leave, then reads the per-frame registers.
// With a limit, a frame that has not left within that many cycles is an
// error, and the task returns with mon.frames_closed unchanged.
task automatic next_frame(output frame_report_t report, input bit expect_fail = 0, input longint limit = 0);
  bit [31:0] int_status = 0;
  int target = mon.frames_closed + 1;
  longint give_up = cycle + limit;

  while (mon.frames_closed < target) begin
    if (limit > 0 && cycle >= give_up) begin
      tb_error($sformatf("frame %0d: not ended within %0d cycles", target - 1, limit));
      return;
    end
    @(posedge clk);
  end
  report.out = mon.frames[target - 1];

  // FRAME_END follows the frame end, which can be up to a frame after the
  // last pair when the active area ends early.
  give_up = cycle + frame_cycles(active_regs) + 64;
  do begin
    reg_read(AJG_REG_INT_STATUS, int_status);
  end while (!int_status[AJG_INT_FRAME_END] && cycle < give_up);
  if (!int_status[AJG_INT_FRAME_END])
    tb_error($sformatf("frame %0d: INT_STATUS.FRAME_END not set within a frame of the last pair", target - 1));
  int_sticky |= int_status;
  report.int_status = int_status;
  reg_write(AJG_REG_INT_STATUS, 1 << AJG_INT_FRAME_END);
  reg_read(AJG_REG_FRAME_CRC, report.frame_crc);
  begin
    bit [31:0] value;
    reg_read(AJG_REG_MIN_SLACK, value);
    report.min_slack = int'($signed(value[15:0]));
    reg_read(AJG_REG_FIRST_SLACK, value);
    report.first_slack = int'($signed(value[15:0]));
  end
  reg_read(AJG_REG_STATUS, report.status);
  reg_read(AJG_REG_FRAME_COUNT, report.frame_count);

  $display("[%0d] frame %0d: MIN_SLACK %0d FIRST_SLACK %0d FRAME_CRC 0x%08h STATUS 0x%08h", cycle, target - 1,
           report.min_slack, report.first_slack, report.frame_crc, report.status);
  if (report.frame_crc != report.out.crc_seen)
    tb_error($sformatf("frame %0d: FRAME_CRC 0x%08h, output CRC 0x%08h", target - 1, report.frame_crc,
                       report.out.crc_seen));
  if (report.frame_count != 32'(target - frames_at_reset))
    tb_error($sformatf("frame %0d: FRAME_COUNT %0d, expected %0d", target - 1, report.frame_count,
                       target - frames_at_reset));
  if (!expect_fail && (report.out.fill || report.status[AJG_STATUS_FRAME_FAILED]))
    tb_error($sformatf("frame %0d: failed (fill %0d, STATUS 0x%08h)", target - 1, report.out.fill, report.status));
  if (report.status[AJG_STATUS_ACTIVE_BUF] != active_regs[AJG_REG_CTRL/4][AJG_CTRL_BUF_SEL])
    tb_error($sformatf("frame %0d: STATUS.ACTIVE_BUF %0d, expected %0d", target - 1,
                       report.status[AJG_STATUS_ACTIVE_BUF], active_regs[AJG_REG_CTRL/4][AJG_CTRL_BUF_SEL]));
endtask

task automatic clean_frames(int count);
  frame_report_t report;
  repeat (count) next_frame(report);
endtask

// Waits until the generator has scheduled frame number `index` (counted
// from the first) and returns its first cycle.
task automatic frame_start(int index, output longint first);
  while (mon.frames_started <= index) @(posedge clk);
  first = mon.frame_first;
endtask

function automatic longint latch_cycle_of(longint first);
  return first + line_offset(active_regs, active_regs[AJG_REG_LATCH_LINE/4]);
endfunction

task automatic poll_idle(int limit);
  bit [31:0] status;
  int polls = 0;
  do begin
    reg_read(AJG_REG_STATUS, status);
    polls++;
  end while (!status[AJG_STATUS_IDLE] && polls < limit);
  if (!status[AJG_STATUS_IDLE]) tb_error($sformatf("STATUS.IDLE not set after %0d polls", limit));
endtask

// Band 0 beats: every 32-byte beat that holds an element of band 0
function automatic void band0_blocks(const ref regfile_t regs, ref longint blocks[$]);
  int rot = regs[AJG_REG_ROT/4][1:0];
  bit mirror = regs[AJG_REG_ROT/4][AJG_ROT_MIRROR];
  int src_x = regs[AJG_REG_SRC_X/4], src_y = regs[AJG_REG_SRC_Y/4];
  int src_w = regs[AJG_REG_SRC_W/4], src_h = regs[AJG_REG_SRC_H/4];
  int fmt = regs[AJG_REG_FMT/4];
  int bytes = element_bytes(fmt, 0);
  bit tiled = regs[AJG_REG_LAYOUT/4][0];
  longint pitch = regs[AJG_REG_PITCH/4];
  longint base = base_addr(regs);
  bit along_x = rot % 2 == 1;
  int low = along_x ? src_x : src_y;
  int high = along_x ? src_x + src_w - 1 : src_y + src_h - 1;
  bit rising = rot == 0 || (rot == 1 && !mirror) || (rot == 3 && mirror);
  int first = rising ? low : high;
  int band_low = first / 16 * 16 > low ? first / 16 * 16 : low;
  int band_high = first / 16 * 16 + 15 < high ? first / 16 * 16 + 15 : high;
  bit seen[longint];

  blocks.delete();
  for (int y = src_y; y < src_y + src_h; y++)
    for (int x = src_x; x < src_x + src_w; x++) begin
      int coord = along_x ? x : y;
      longint addr;
      if (coord < band_low || coord > band_high) continue;
      if (!tiled) addr = base + y * pitch + x * bytes;
      else
        addr = base + (y / 32) * 32 * pitch + (x / 32) * 1024 * bytes + ((y % 32) / 4) * 128 * bytes +
               ((x % 32) / 4) * 16 * bytes + (y % 4) * 4 * bytes + (x % 4) * bytes;
      addr = addr / 32 * 32;
      if (!seen.exists(addr)) begin
        seen[addr] = 1;
        blocks.push_back(addr);
      end
    end
endfunction

function automatic longint element_address(const ref regfile_t regs, input int x, input int y);
  int bytes = element_bytes(regs[AJG_REG_FMT/4], 0);
  longint pitch = regs[AJG_REG_PITCH/4];
  if (!regs[AJG_REG_LAYOUT/4][0]) return base_addr(regs) + y * pitch + x * bytes;
  return base_addr(regs) + (y / 32) * 32 * pitch + (x / 32) * 1024 * bytes + ((y % 32) / 4) * 128 * bytes +
         ((x % 32) / 4) * 16 * bytes + (y % 4) * 4 * bytes + (x % 4) * bytes;
endfunction

// TESTS
task automatic test_rot_small(int seed, int rot, bit mirror, bit tiled);
  regfile_t regs;
  init_bench(seed, 400_000);
  mem.lat_min = 20;
  mem.lat_max = 120;
  mem.steal_pct = 30;
  mem.arready_pct = 70;
  regs = small_config(FMT_ARGB8888, tiled, rot, mirror);
  fill_image(regs, 0, seed);
  start_block(regs);
  clean_frames(3);
endtask

// FIRST BANDS OF A FULL-SIZE FRAME
// With eye_bands set, a full-size test keeps its line timing, lead, PITCH
// and plane offset, and its frame ends after that many bands. The window,
// the active area and the frame lose the same number of lines, so the
// blank lines after the active area stay as they were.
int eye_bands = 0;
bit eye_cut_done = 0;

function automatic void eye_cut(ref regfile_t regs);
  int lines, cut;
  bit rising;
  eye_cut_done = 1;
  if (eye_bands == 0 || eye_bands >= band_count(regs)) return;
  void'(band_first(regs, rising));
  if (!rising) begin
    tb_error("eye_cut: only a crop whose band 0 is at its low edge can be cut");
    return;
  end
  lines = first_line_of_band(regs, eye_bands);
  cut = out_h(regs) - lines;
  $display("eye: first %0d of %0d bands, %0d window lines, V_ACTIVE %0d, V_TOTAL %0d", eye_bands, band_count(regs),
           lines, regs[AJG_REG_V_ACTIVE/4] - cut, regs[AJG_REG_V_TOTAL/4] - cut);
  if (transposed(regs)) regs[AJG_REG_SRC_W/4] = lines;
  else regs[AJG_REG_SRC_H/4] = lines;
  regs[AJG_REG_V_ACTIVE/4] = regs[AJG_REG_V_ACTIVE/4] - cut;
  regs[AJG_REG_V_TOTAL/4] = regs[AJG_REG_V_TOTAL/4] - cut;
endfunction

// One eye frame: 2160 x 2160 at 90 degrees on 2200 x 2250 at cadence 33/50,
// optionally through all three color stages on smooth tables in set A
task automatic test_eye(int seed, bit tiled, int src_x, bit color = 0);
  regfile_t regs;
  frame_report_t report;
  if (MAX_LINE < 2160) begin
    tb_error($sformatf("eye tests need MAX_LINE 2160, built with %0d", MAX_LINE));
    return;
  end
  init_bench(seed, 4_200_000);
  mem.lat_min = 200;
  mem.lat_max = tiled ? 1500 : 700;
  mem.steal_pct = 60;
  mem.arready_pct = 100;
  for (int i = 0; i < REG_WORDS; i++) regs[i] = 0;
  set_source(regs, FMT_ARGB8888, tiled, 1, 0, src_x, 0, 2160, 2160);
  set_timing(regs, 2200, 20, 2160, 2250, 42, 2160, 33, 50, 42 - 16, 10);
  eye_cut(regs);
  regs[AJG_REG_BG_COLOR/4] = 30'h0000_0040;
  regs[AJG_REG_FILL_COLOR/4] = 30'h3FF0_03FF;
  regs[AJG_REG_QOS_LEVEL/4] = 12'hF84;
  regs[AJG_REG_QOS_WM/4] = 16'h0410;
  fill_image(regs, 0, seed);
  $display("eye: SRC_X %0d, %s, latency %0d to %0d, %0d%% of R cycles stolen", src_x, tiled ? "TILE32" : "LINEAR",
           mem.lat_min, mem.lat_max, mem.steal_pct);
  if (color) begin
    load_set(0, TABLES_SMOOTH);
    regs[AJG_REG_COLOR_CTRL/4] = 32'h7;
    $display("eye: %s", color_ctrl_text(regs[AJG_REG_COLOR_CTRL/4]));
  end
  start_block(regs);
  next_frame(report);
  $display("eye result: MIN_SLACK %0d lines, FIRST_SLACK %0d lines, delay %0d to %0d cycles, %0d reads, peak %0d outstanding",
           report.min_slack, report.first_slack, report.out.delay_min, report.out.delay_max, mem.bursts_seen,
           mem.max_total);
  if (report.int_status[AJG_INT_UNDERFLOW]) tb_error("eye frame: INT_STATUS.UNDERFLOW set");

  // Informational: the slack registers again once the frame has ended at E
  begin
    longint next_first;
    bit [31:0] min_late, first_late;
    frame_start(1, next_first);
    reg_read(AJG_REG_MIN_SLACK, min_late);
    reg_read(AJG_REG_FIRST_SLACK, first_late);
    $display("eye: after E, MIN_SLACK %0d FIRST_SLACK %0d", $signed(min_late[15:0]), $signed(first_late[15:0]));
  end
  if (report.first_slack < 4) tb_error($sformatf("eye frame: FIRST_SLACK %0d below 4", report.first_slack));
endtask

// Page flips with COMMIT at T - 1, at T and earlier, T being the latch
task automatic test_flip(int seed);
  regfile_t regs;
  frame_report_t report;
  longint first, latch;
  bit [31:0] status;

  init_bench(seed, 600_000);
  mem.lat_min = 20;
  mem.lat_max = 80;
  mem.steal_pct = 20;
  regs = small_config(FMT_ARGB8888, 1, 1, 0);
  fill_image(regs, 0, seed);
  fill_image(regs, 1, seed + 1000);
  start_block(regs);
  next_frame(report);

  // frame 1: COMMIT completes at T - 1, applied in this frame
  frame_start(1, first);
  latch = latch_cycle_of(first);
  reg_write(AJG_REG_CTRL, ctrl_value(1, 1));
  apb.write_at(AJG_REG_COMMIT, 1, latch - 1);
  wait_until(latch + 2);
  reg_expect(AJG_REG_STATUS, 32'h3, 32'h1, "COMMIT at T - 1");
  next_frame(report);
  if (report.out.crc_seen != report.out.crc_model || active_regs[AJG_REG_CTRL/4][1] != 1)
    tb_error("frame 1 did not show buffer 1");

  // frame 2: COMMIT completes at T, waits for frame 3
  frame_start(2, first);
  latch = latch_cycle_of(first);
  reg_write(AJG_REG_CTRL, ctrl_value(1, 0));
  apb.write_at(AJG_REG_COMMIT, 1, latch);
  wait_until(latch + 2);
  reg_expect(AJG_REG_STATUS, 32'h3, 32'h3, "COMMIT at T");
  next_frame(report);
  if (active_regs[AJG_REG_CTRL/4][1] != 1) tb_error("frame 2 did not keep buffer 1");
  next_frame(report);
  if (active_regs[AJG_REG_CTRL/4][1] != 0) tb_error("frame 3 did not show buffer 0");

  // frame 4: COMMIT early in frame 3, BUF_SEL written after it at T - 1
  reg_write(AJG_REG_CTRL, ctrl_value(1, 1));
  frame_start(4, first);
  reg_write(AJG_REG_COMMIT, 1);
  latch = latch_cycle_of(first);
  apb.write_at(AJG_REG_CTRL, ctrl_value(1, 0), latch - 1);
  next_frame(report);
  if (active_regs[AJG_REG_CTRL/4][1] != 0) tb_error("frame 4: write after COMMIT at T - 1 not applied");

  // frame 5: COMMIT early, BUF_SEL written at T is not applied
  frame_start(5, first);
  reg_write(AJG_REG_COMMIT, 1);
  latch = latch_cycle_of(first);
  apb.write_at(AJG_REG_CTRL, ctrl_value(1, 1), latch);
  wait_until(latch + 2);
  reg_expect(AJG_REG_STATUS, 32'h3, 32'h0, "write at T");
  next_frame(report);
  next_frame(report);
  if (active_regs[AJG_REG_CTRL/4][1] != 0) tb_error("frame 6: shadow write at T reached the active copy");
endtask

task automatic test_commit_checks(int seed);
  regfile_t good, bad;
  bit [31:0] value;
  frame_report_t report;
  longint first, latch;
  int rise;

  init_bench(seed, 400_000);

  // register basics
  reg_expect(AJG_REG_ID, 32'hFFFF_FFFF, {AJG_ID_MAGIC, AJG_ID_VERSION}, "ID");
  reg_expect(AJG_REG_CAPS, 32'hFFFF_FFFF, caps_value(), "CAPS");
  reg_expect(AJG_REG_STATUS, 32'hFFFF_FFFF, 32'h8, "STATUS after reset");
  for (int i = 0; i < 4; i++) begin
    int offsets[4] = '{12'h03C, 12'h0B8, 12'h130, 12'hFFC};
    logic [31:0] data;
    apb.read(12'(offsets[i]), data, 1);
    if (data !== 0) tb_error($sformatf("unmapped 0x%03h reads 0x%08h", offsets[i], data));
    apb.write(12'(offsets[i]), 32'hFFFF_FFFF, 1);
  end
  apb.write(AJG_REG_ID, 32'h0, 0);
  reg_expect(AJG_REG_ID, 32'hFFFF_FFFF, {AJG_ID_MAGIC, AJG_ID_VERSION}, "ID after write");
  reg_write(AJG_REG_SRC_X, 32'hFFFF_FFFF);
  reg_expect(AJG_REG_SRC_X, 32'hFFFF_FFFF, 32'h1FFF, "SRC_X width");
  reg_write(AJG_REG_PLANE1_OFFSET, 32'h1122_3344);
  apb.write(AJG_REG_PLANE1_OFFSET, 32'hAABB_CCDD, 0, 4'b0101);
  reg_expect(AJG_REG_PLANE1_OFFSET, 32'hFFFF_FFFF, 32'h11BB_33DD, "PSTRB");

  // full-word read-back after all ones, COMMIT last
  for (int offset = 0; offset <= AJG_REG_QOS_WM; offset += 4)
    if (is_mapped(offset) && offset != AJG_REG_COMMIT) reg_write(offset, 32'hFFFF_FFFF);
  reg_write(AJG_REG_COMMIT, 32'hFFFF_FFFF);
  for (int offset = 0; offset <= AJG_REG_QOS_WM; offset += 4) begin
    bit [31:0] want;
    if (!is_mapped(offset)) continue;
    case (offset)
      AJG_REG_ID: want = {AJG_ID_MAGIC, AJG_ID_VERSION};
      AJG_REG_CAPS: want = caps_value();
      AJG_REG_STATUS:
        want = (32'(mon.last_cause) << AJG_STATUS_CAUSE_LSB) | (1 << AJG_STATUS_COMMIT_REJECT) |
               (1 << AJG_STATUS_IDLE);
      AJG_REG_INT_STATUS: want = 1 << AJG_INT_COMMIT_REJECT;
      default: want = rw_mask(offset);
    endcase
    reg_expect(offset, 32'hFFFF_FFFF, want, "all ones written");
  end
  if (mon.last_cause != 'h1FD) tb_error($sformatf("all ones: testbench predicts cause 0x%02h", mon.last_cause));
  reg_write(AJG_REG_CTRL, 0);
  reg_write(AJG_REG_INT_ENABLE, 0);
  reg_write(AJG_REG_INT_STATUS, 32'h7F);

  // every cause alone, while stopped
  good = small_config(FMT_ARGB8888, 0, 1, 0);
  fill_image(good, 0, seed);
  for (int check = 0; check < AJG_CHECKS; check++) begin
    bad = good;
    case (check)
      AJG_CHECK_OUT_W: bad[AJG_REG_SRC_H/4] = 63;
      AJG_CHECK_OUT_H: bad[AJG_REG_SRC_W/4] = 0;
      AJG_CHECK_WINDOW: bad[AJG_REG_WIN_X/4] = 21;
      AJG_CHECK_LINES: bad[AJG_REG_PREFETCH_LINE/4] = 30;
      AJG_CHECK_TIMING: bad[AJG_REG_CADENCE_NUM/4] = 3;
      AJG_CHECK_CODES: bad[AJG_REG_FMT/4] = 5;
      AJG_CHECK_ALIGN: bad[AJG_REG_PITCH/4] = 32;
      AJG_CHECK_LOCK: bad[AJG_REG_CTRL/4] = 32'h30;
      AJG_CHECK_OUT_H_MAX: bad = tall_config(good, 1, OUT_H_LIMIT + 1);
      AJG_CHECK_SHIFT_MAX: begin
        // SRC_X of 0 below a SHIFT_MAX of 1, with the window moved down
        // far enough for the prefetch lead
        bad[AJG_REG_SHIFT_CTRL/4] = (1 << AJG_SHIFT_CTRL_MAX_LSB) | (1 << AJG_SHIFT_CTRL_EN);
        bad[AJG_REG_V_ACTIVE_START/4] = 40;
        bad[AJG_REG_V_TOTAL/4] = 104;
      end
      AJG_CHECK_SHIFT_LEAD: bad[AJG_REG_SHIFT_CTRL/4] = 1 << AJG_SHIFT_CTRL_EN;
      default: begin
        // checks 11 to 15 each on a valid overlay with the 32-line lead
        if (!overlay_built) continue;
        bad = overlay_check_case(good, check);
      end
    endcase
    program_regs(bad);
    reg_write(AJG_REG_CTRL, bad[AJG_REG_CTRL/4]);
    commit_expect(0, $sformatf("check %0d", check));
    if (mon.last_cause != cause_t'(1 << check))
      tb_error($sformatf("check %0d: testbench predicts cause 0x%02h", check, mon.last_cause));
    reg_expect(AJG_REG_INT_STATUS, 1 << AJG_INT_COMMIT_REJECT, 1 << AJG_INT_COMMIT_REJECT, "COMMIT_REJECT set");
    reg_write(AJG_REG_INT_STATUS, 1 << AJG_INT_COMMIT_REJECT);
    reg_expect(AJG_REG_INT_STATUS, 1 << AJG_INT_COMMIT_REJECT, 0, "COMMIT_REJECT cleared");
    reg_expect(AJG_REG_STATUS, 1 << AJG_STATUS_COMMIT_PENDING, 0, "no commit pending");
  end
  commit_height_limit(good);

  // more line checks
  bad = good;
  bad[AJG_REG_LATCH_LINE/4] = bad[AJG_REG_PREFETCH_LINE/4];
  program_regs(bad);
  reg_write(AJG_REG_CTRL, 0);
  commit_expect(0, "LATCH_LINE = PREFETCH_LINE");
  bad = good;
  bad[AJG_REG_LATCH_LINE/4] = 0;
  program_regs(bad);
  commit_expect(0, "LATCH_LINE = 0");
  bad = good;
  bad[AJG_REG_SRC1_BASE_LO/4] = 32'h40;
  bad[AJG_REG_CTRL/4] = 32'h2;
  bad[AJG_REG_LAYOUT/4] = 1;
  bad[AJG_REG_PITCH/4] = 256;
  program_regs(bad);
  reg_write(AJG_REG_CTRL, 32'h2);
  commit_expect(0, "TILE32 base on a 64-byte boundary");

  // the minimum line, 64 cycles, stays longer than L + D
  for (int h_total = MIN_H_TOTAL - 2; h_total <= MIN_H_TOTAL; h_total += 2) begin
    bad = good;
    bad[AJG_REG_H_TOTAL/4] = h_total;
    bad[AJG_REG_H_ACTIVE_START/4] = 0;
    bad[AJG_REG_H_ACTIVE/4] = h_total;
    bad[AJG_REG_WIN_X/4] = 0;
    bad[AJG_REG_CTRL/4] = 0;
    program_regs(bad);
    commit_expect(h_total >= MIN_H_TOTAL, $sformatf("H_TOTAL %0d", h_total));
  end

  // a good commit clears the rejection
  start_block(good, 1 << AJG_INT_LATCHED);
  reg_expect(AJG_REG_STATUS, 32'hFFFF_0004, 0, "accepted commit clears REJECT");
  next_frame(report);

  // a rejected commit while running leaves a pending one in place
  frame_start(1, first);
  bad = good;
  bad[AJG_REG_FMT/4] = 7;
  reg_write(AJG_REG_COMMIT, 1);
  reg_write(AJG_REG_FMT, 7);
  commit_expect(0, "reject while pending");
  reg_expect(AJG_REG_STATUS, 1 << AJG_STATUS_COMMIT_PENDING, 1 << AJG_STATUS_COMMIT_PENDING, "pending kept");
  reg_write(AJG_REG_FMT, FMT_ARGB8888);
  next_frame(report);

  // new LATCH_LINE and PREFETCH_LINE before the active latch line
  frame_start(2, first);
  latch = latch_cycle_of(first);
  reg_write(AJG_REG_INT_STATUS, 32'h7F);
  reg_write(AJG_REG_LATCH_LINE, 1);
  reg_write(AJG_REG_PREFETCH_LINE, 2);
  irq_rises.delete();
  commit_expect(1, "lines before the active latch");
  wait_until(latch + 4);
  if (irq_rises.size() != 1 || irq_rises[0] != latch + 1)
    tb_error($sformatf("LATCHED interrupt %s, expected in cycle %0d (old latch line)",
                       irq_rises.size() ? $sformatf("in cycle %0d", irq_rises[0]) : "missing", latch + 1));
  reg_write(AJG_REG_INT_STATUS, 1 << AJG_INT_LATCHED);
  commit_expect(1, "commit for the next latch");
  next_frame(report);
  frame_start(3, first);
  irq_rises.delete();
  latch = latch_cycle_of(first);
  wait_until(latch + 4);
  if (irq_rises.size() != 1 || irq_rises[0] != latch + 1)
    tb_error($sformatf("LATCHED interrupt %s, expected in cycle %0d (line 1)",
                       irq_rises.size() ? $sformatf("in cycle %0d", irq_rises[0]) : "missing", latch + 1));
  next_frame(report);
endtask

// Band 0 completes one cycle before its deadline, in it, and one cycle
// after it. Its data is complete BAND_COMPLETE cycles after the R handshake
// of its last beat.
task automatic test_deadline_edge(int seed);
  regfile_t regs;
  frame_report_t report;
  longint first, deadline, blocks[$];
  bit [31:0] count;
  int underflows = 0;

  init_bench(seed, 400_000);
  mem.lat_min = 10;
  mem.lat_max = 30;
  regs = small_config(FMT_ARGB8888, 0, 1, 0);
  fill_image(regs, 0, seed);
  start_block(regs);
  mon.fill_allowed = 1;
  next_frame(report);
  band0_blocks(regs, blocks);

  for (int delta = -1; delta <= 1; delta++) begin
    bit late;
    int want_fill_x = regs[AJG_REG_WIN_X/4], want_fill_y = regs[AJG_REG_WIN_Y/4];
    frame_start(2 + delta, first);
    deadline = first + window_de_offset(active_regs, 0, 0) - L_DEADLINE;
    mem.watch_blocks(blocks, deadline - BAND_COMPLETE + delta);
    next_frame(report, 1);
    late = mem.held_done + BAND_COMPLETE > deadline;
    $display("deadline_edge: band 0 last beat in cycle %0d, deadline %0d (%0d), DE %0d", mem.held_done, deadline,
             mem.held_done - deadline, deadline + L_DEADLINE);
    if (mem.held_done != deadline - BAND_COMPLETE + delta)
      $display("deadline_edge: held beat accepted %0d cycles after its release",
               mem.held_done - deadline + BAND_COMPLETE - delta);
    if (mem.held_done < 0) tb_error("deadline_edge: the watched beat was never sent");
    if (!late) begin
      if (report.out.fill || report.int_status[AJG_INT_UNDERFLOW] || report.status[AJG_STATUS_FRAME_FAILED])
        tb_error($sformatf("deadline %0d: band 0 in time but the frame failed", mem.held_done - deadline));
      if (report.first_slack != active_regs[AJG_REG_V_ACTIVE_START/4] + active_regs[AJG_REG_WIN_Y/4] -
                                line_of_offset(active_regs, mem.held_done + BAND_COMPLETE - first))
        tb_error($sformatf("deadline %0d: FIRST_SLACK %0d, expected %0d", mem.held_done - deadline,
                           report.first_slack, active_regs[AJG_REG_V_ACTIVE_START/4] +
                           active_regs[AJG_REG_WIN_Y/4] - line_of_offset(active_regs, mem.held_done + BAND_COMPLETE - first)));
    end else begin
      underflows++;
      if (!report.out.fill || report.out.fill_x != want_fill_x || report.out.fill_y != want_fill_y)
        tb_error($sformatf("deadline %0d: fill from (%0d, %0d), expected from (%0d, %0d)", mem.held_done - deadline,
                           report.out.fill ? report.out.fill_x : -1, report.out.fill ? report.out.fill_y : -1,
                           want_fill_x, want_fill_y));
      if (!report.int_status[AJG_INT_UNDERFLOW] || !report.status[AJG_STATUS_FRAME_FAILED])
        tb_error($sformatf("deadline %0d: UNDERFLOW or FRAME_FAILED not set", mem.held_done - deadline));
      if (report.first_slack != -1 || report.min_slack != -1)
        tb_error($sformatf("deadline %0d: slacks %0d %0d, expected -1", mem.held_done - deadline,
                           report.min_slack, report.first_slack));
      reg_write(AJG_REG_INT_STATUS, 1 << AJG_INT_UNDERFLOW);
    end
  end
  reg_read(AJG_REG_UNDERFLOW_COUNT, count);
  if (count[15:0] != underflows) tb_error($sformatf("UNDERFLOW_COUNT %0d, expected %0d", count[15:0], underflows));
  mon.fill_allowed = 0;
  next_frame(report);
endtask

// ARREADY held low while ENABLE is cleared, then released
task automatic test_arready_hold(int seed);
  regfile_t regs;
  frame_report_t report;
  longint first;
  bit [31:0] status;

  init_bench(seed, 400_000);
  regs = small_config(FMT_ARGB8888, 1, 1, 0);
  fill_image(regs, 0, seed);
  start_block(regs, 1 << AJG_INT_IDLE);
  next_frame(report);

  frame_start(1, first);
  wait_until(first + line_offset(active_regs, active_regs[AJG_REG_PREFETCH_LINE/4]) + 40);
  mem.arready_hold = 1;
  while (axi_arvalid !== 1'b1) @(posedge clk);
  wait_cycles(20);
  reg_write(AJG_REG_CTRL, ctrl_value(0, 0));
  mon.fill_allowed = 1;
  next_frame(report, 1);
  wait_cycles(200);
  if (axi_arvalid !== 1'b1) tb_error("ARVALID dropped while ARREADY is held");
  reg_read(AJG_REG_STATUS, status);
  if (status[AJG_STATUS_IDLE]) tb_error("STATUS.IDLE set with a read held on AR");
  if (irq === 1'b1) tb_error("IDLE interrupt with a read held on AR");
  mem.arready_hold = 0;
  poll_idle(200);
  reg_expect(AJG_REG_INT_STATUS, 1 << AJG_INT_IDLE, 1 << AJG_INT_IDLE, "INT_STATUS.IDLE");
  if (irq !== 1'b1) tb_error("irq low with INT_STATUS.IDLE enabled and set");
  reg_write(AJG_REG_INT_STATUS, 32'h7F);
  mon.fill_allowed = 0;
  reg_write(AJG_REG_CTRL, ctrl_value(1, 0));
  clean_frames(2);
endtask

// SLVERR in the middle of band 2 with reads outstanding
task automatic test_axi_error(int seed, bit tiled);
  regfile_t regs;
  frame_report_t report;
  longint first, addr;
  bit [31:0] value;
  int band = 2;
  int column, row, want_y;

  init_bench(seed, 400_000);
  reg_expect(AJG_REG_ERR_INFO, 32'hFFFF_FFFF, 0, "ERR_INFO after reset");
  reg_expect(AJG_REG_ERR_ADDR_LO, 32'hFFFF_FFFF, 0, "ERR_ADDR_LO after reset");
  reg_expect(AJG_REG_ERR_ADDR_HI, 32'hFFFF_FFFF, 0, "ERR_ADDR_HI after reset");
  mem.lat_min = 60;
  mem.lat_max = 300;
  mem.steal_pct = 20;
  regs = small_config(FMT_ARGB8888, tiled, 1, 0);
  fill_image(regs, 0, seed);
  start_block(regs, 1 << AJG_INT_AXI_ERROR);
  next_frame(report);

  column = regs[AJG_REG_SRC_X/4] / 16 * 16 + band * 16;
  row = regs[AJG_REG_SRC_Y/4] + regs[AJG_REG_SRC_H/4] / 2;
  addr = element_address(regs, column, row) / 32 * 32;
  want_y = regs[AJG_REG_WIN_Y/4] + first_line_of_band(regs, band);
  frame_start(1, first);
  mem.err_ranges.push_back('{addr, addr + 32, RESP_SLVERR});
  mon.fill_allowed = 1;
  irq_rises.delete();
  next_frame(report, 1);
  mem.err_ranges.delete();
  $display("axi_error: SLVERR beat at 0x%010h in cycle %0d, burst 0x%010h, %0d reads outstanding", addr,
           mem.first_err_cycle, mem.first_err_addr, mem.err_outstanding);
  if (mem.err_outstanding < 2) tb_error("axi_error: no other read outstanding at the error beat");
  if (mem.first_err_cycle < 0) tb_error("axi_error: the error block was never read");
  if (!report.out.fill || report.out.fill_x != regs[AJG_REG_WIN_X/4] || report.out.fill_y != want_y)
    tb_error($sformatf("axi_error: fill from (%0d, %0d), expected from (%0d, %0d)",
                       report.out.fill ? report.out.fill_x : -1, report.out.fill ? report.out.fill_y : -1,
                       regs[AJG_REG_WIN_X/4], want_y));
  if (!report.int_status[AJG_INT_AXI_ERROR] || report.int_status[AJG_INT_UNDERFLOW])
    tb_error($sformatf("axi_error: INT_STATUS 0x%02h", report.int_status));
  if (!report.status[AJG_STATUS_FRAME_FAILED]) tb_error("axi_error: STATUS.FRAME_FAILED clear");
  if (irq_rises.size() == 0 || irq_rises[0] <= mem.first_err_cycle)
    tb_error("axi_error: no interrupt after the error beat");
  reg_expect(AJG_REG_ERR_INFO, 32'hFFFF_FFFF, 32'h8000_0000 | (band << 8) | RESP_SLVERR, "ERR_INFO");
  reg_expect(AJG_REG_ERR_ADDR_LO, 32'hFFFF_FFFF, mem.first_err_addr[31:0], "ERR_ADDR_LO");
  reg_expect(AJG_REG_ERR_ADDR_HI, 32'hFFFF_FFFF, 32'(mem.first_err_addr[39:32]), "ERR_ADDR_HI");
  reg_expect(AJG_REG_UNDERFLOW_COUNT, 32'hFFFF, 0, "no underflow counted");
  reg_write(AJG_REG_ERR_INFO, 32'h8000_0000);
  reg_expect(AJG_REG_ERR_INFO, ~ERR_INFO_KEPT, 0, "ERR_INFO.VALID cleared");
  reg_write(AJG_REG_INT_STATUS, 32'h7F);
  mon.fill_allowed = 0;
  next_frame(report);
  if (report.status[AJG_STATUS_FRAME_FAILED]) tb_error("axi_error: FRAME_FAILED after a clean frame");
  reg_expect(AJG_REG_ERR_INFO, ~ERR_INFO_KEPT, 0, "no error after recovery");

  // DECERR in band 1 of frame 3, captured afresh once VALID is clear
  axi_error_frame(regs, 3, 1, RESP_DECERR);
  reg_write(AJG_REG_ERR_INFO, 32'hFFFF_FFFF);
  reg_expect(AJG_REG_ERR_INFO, ~ERR_INFO_KEPT, 0, "ERR_INFO.VALID cleared after DECERR");
  reg_write(AJG_REG_INT_STATUS, 32'h7F);
  mon.fill_allowed = 0;
  next_frame(report);
  if (report.status[AJG_STATUS_FRAME_FAILED]) tb_error("axi_error: FRAME_FAILED after the DECERR frame");
endtask

// One frame with an error response on one block in the middle of a band.
// ERR_INFO must hold exactly VALID, the band and the response.
task automatic axi_error_frame(input regfile_t regs, input int index, input int band, input int resp);
  frame_report_t report;
  longint first, addr;
  int column, row, want_y;
  string what = resp == RESP_DECERR ? "DECERR" : "SLVERR";

  column = regs[AJG_REG_SRC_X/4] / 16 * 16 + band * 16;
  row = regs[AJG_REG_SRC_Y/4] + regs[AJG_REG_SRC_H/4] / 2;
  addr = element_address(regs, column, row) / 32 * 32;
  want_y = regs[AJG_REG_WIN_Y/4] + first_line_of_band(regs, band);
  frame_start(index, first);
  mem.first_err_cycle = -1;
  mem.err_ranges.push_back('{addr, addr + 32, resp});
  mon.fill_allowed = 1;
  irq_rises.delete();
  next_frame(report, 1);
  mem.err_ranges.delete();
  $display("axi_error: %s beat at 0x%010h in cycle %0d, burst 0x%010h, %0d reads outstanding", what, addr,
           mem.first_err_cycle, mem.first_err_addr, mem.err_outstanding);
  if (mem.first_err_cycle < 0) tb_error($sformatf("axi_error: the %s block was never read", what));
  if (!report.out.fill || report.out.fill_x != regs[AJG_REG_WIN_X/4] || report.out.fill_y != want_y)
    tb_error($sformatf("axi_error: %s fill from (%0d, %0d), expected from (%0d, %0d)", what,
                       report.out.fill ? report.out.fill_x : -1, report.out.fill ? report.out.fill_y : -1,
                       regs[AJG_REG_WIN_X/4], want_y));
  if (!report.int_status[AJG_INT_AXI_ERROR] || report.int_status[AJG_INT_UNDERFLOW])
    tb_error($sformatf("axi_error: %s INT_STATUS 0x%02h", what, report.int_status));
  if (!report.status[AJG_STATUS_FRAME_FAILED])
    tb_error($sformatf("axi_error: %s STATUS.FRAME_FAILED clear", what));
  if (irq_rises.size() == 0 || irq_rises[0] <= mem.first_err_cycle)
    tb_error($sformatf("axi_error: no interrupt after the %s beat", what));
  reg_expect(AJG_REG_ERR_INFO, 32'hFFFF_FFFF, 32'h8000_0000 | (band << 8) | resp,
             $sformatf("ERR_INFO after %s", what));
  reg_expect(AJG_REG_ERR_ADDR_LO, 32'hFFFF_FFFF, mem.first_err_addr[31:0],
             $sformatf("ERR_ADDR_LO after %s", what));
  reg_expect(AJG_REG_ERR_ADDR_HI, 32'hFFFF_FFFF, 32'(mem.first_err_addr[39:32]),
             $sformatf("ERR_ADDR_HI after %s", what));
endtask

// ENABLE cleared in mid-frame, idle, enabled again; then cleared and set
// within one frame
task automatic test_disable(int seed);
  regfile_t regs;
  frame_report_t report;
  longint first, when;

  init_bench(seed, 600_000);
  mem.lat_min = 20;
  mem.lat_max = 200;
  mem.steal_pct = 30;
  regs = small_config(FMT_ARGB8888, 0, 3, 1);
  fill_image(regs, 0, seed);
  start_block(regs, 1 << AJG_INT_IDLE);
  next_frame(report);

  frame_start(1, first);
  when = first + window_de_offset(active_regs, 10, 20) - 5;
  apb.write_at(AJG_REG_CTRL, ctrl_value(0, 0), when);
  mon.fill_allowed = 1;
  next_frame(report, 1);
  if (report.out.fill_de != when + 2 && report.out.fill_de != when + 3)
    tb_error($sformatf("disable: first fill DE %0d, write in %0d", report.out.fill_de, when));
  poll_idle(400);
  reg_expect(AJG_REG_INT_STATUS, 1 << AJG_INT_IDLE, 1 << AJG_INT_IDLE, "INT_STATUS.IDLE");
  reg_write(AJG_REG_INT_STATUS, 32'h7F);
  wait_cycles(500);
  mon.fill_allowed = 0;
  reg_write(AJG_REG_CTRL, ctrl_value(1, 0));
  clean_frames(2);

  frame_start(4, first);
  when = first + window_de_offset(active_regs, 0, 5) + 1;
  apb.write_at(AJG_REG_CTRL, ctrl_value(0, 0), when);
  mon.fill_allowed = 1;
  wait_cycles(2000);
  reg_write(AJG_REG_CTRL, ctrl_value(1, 0));
  next_frame(report, 1);
  mon.fill_allowed = 0;
  clean_frames(2);
endtask

// Reset of the block and the memory together in mid-frame
task automatic test_reset_midtraffic(int seed);
  regfile_t regs;
  frame_report_t report;
  longint first, release_cycle;
  logic [31:0] data;

  init_bench(seed, 400_000);
  mem.lat_min = 40;
  mem.lat_max = 200;
  mem.steal_pct = 30;
  regs = small_config(FMT_ARGB8888, 1, 3, 0);
  fill_image(regs, 0, seed);
  start_block(regs);
  next_frame(report);

  frame_start(1, first);
  wait_until(first + window_de_offset(active_regs, 30, 12) + test_rng.range(0, 400));
  for (int i = 0; i < 20000 && mem.total_outstanding < 4; i++) @(posedge clk);
  if (mem.total_outstanding == 0) tb_error("reset_midtraffic: no read outstanding at reset");
  $display("[%0d] reset with %0d reads outstanding", cycle, mem.total_outstanding);
  rst_n <= 0;
  wait_cycles(3);

  // access phase from the cycle before release; rst_n rises in cycle k
  release_cycle = cycle + 3;
  fork
    apb.read_through_reset(AJG_REG_STATUS, data, 16);
    begin
      wait_until(release_cycle - 1);
      rst_n <= 1;
      quiet_until = release_cycle + 2;
      frames_at_reset = mon.frames_closed;
    end
  join
  if (apb.last_done != release_cycle + 2)
    tb_error($sformatf("APB read through reset completed in cycle %0d, expected %0d", apb.last_done,
                       release_cycle + 2));
  if (data !== 32'h8) tb_error($sformatf("STATUS after reset 0x%08h, expected 0x00000008", data));

  start_block(regs);
  clean_frames(2);
endtask

// Random crops, windows, orientations and layouts, two settings a seed,
// the second committed while running
function automatic regfile_t random_config(int fmt_set, int rot_set, int index);
  regfile_t regs;
  int rot, fmt, out_w, out_h, src_w, src_h;
  bit mirror, tiled;
  for (int i = 0; i < REG_WORDS; i++) regs[i] = 0;
  // the two settings of a seed take both angles of the set, in random order
  rot = (rot_set == 0 ? 1 : 0) + 2 * ((index + (seed_order ? 1 : 0)) % 2);
  case (fmt_set)
    0: fmt = FMT_ARGB8888;
    default: fmt = test_rng.chance(50) ? FMT_RGB565 : FMT_ARGB2101010;
  endcase
  mirror = test_rng.chance(50);
  tiled = test_rng.chance(50);
  out_w = 2 * test_rng.range(4, 60);
  out_h = test_rng.range(5, 70);
  if (out_h % 16 == 0) out_h++;
  src_w = rot % 2 ? out_h : out_w;
  src_h = rot % 2 ? out_w : out_h;
  set_source(regs, fmt, tiled, rot, mirror, test_rng.range(0, 45), test_rng.range(0, 45), src_w, src_h);
  regs[AJG_REG_BG_COLOR/4] = test_rng.next() & 32'h3FFF_FFFF;
  regs[AJG_REG_FILL_COLOR/4] = regs[AJG_REG_BG_COLOR/4] ^ 32'h2AAA_AAAA;
  regs[AJG_REG_QOS_LEVEL/4] = test_rng.next() & 32'hFFF;
  regs[AJG_REG_QOS_WM/4] = 16'h0306;
  regs[AJG_REG_WIN_X/4] = 2 * test_rng.range(0, 20);
  regs[AJG_REG_WIN_Y/4] = test_rng.range(0, 9);
  return regs;
endfunction

task automatic test_random(int seed, int fmt_set, int rot_set);
  regfile_t first_regs, second_regs;
  int h_active, v_active, v_start, latch, cadence, h_total;
  longint first;
  int nums[3] = '{1, 3, 1};
  int dens[3] = '{2, 5, 3};

  init_bench(seed, 1_500_000);
  mem.lat_min = test_rng.range(10, 40);
  mem.lat_max = mem.lat_min + test_rng.range(0, 200);
  mem.steal_pct = test_rng.range(0, 50);
  mem.arready_pct = test_rng.range(50, 100);
  seed_order = test_rng.chance(50);
  first_regs = random_config(fmt_set, rot_set, 0);
  second_regs = random_config(fmt_set, rot_set, 1);

  // timing that holds both windows
  h_active = 0;
  v_active = 0;
  for (int i = 0; i < 2; i++) begin
    regfile_t regs = i == 0 ? first_regs : second_regs;
    int w = regs[AJG_REG_WIN_X/4] + out_w(regs), h = regs[AJG_REG_WIN_Y/4] + out_h(regs);
    if (w > h_active) h_active = w;
    if (h > v_active) v_active = h;
  end
  h_active = h_active + 2 * test_rng.range(0, 8);
  v_active = v_active + test_rng.range(0, 4);
  h_total = 2 * test_rng.range(2 * h_active / 2 + 40, 3 * h_active / 2 + 64);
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

  $display("random: ROT %0d MIRROR %0d FMT %0d %s crop (%0d, %0d) %0d x %0d window (%0d, %0d), then ROT %0d MIRROR %0d FMT %0d %s crop (%0d, %0d) %0d x %0d window (%0d, %0d); H_TOTAL %0d cadence %0d/%0d",
           first_regs[AJG_REG_ROT/4][1:0], first_regs[AJG_REG_ROT/4][4], first_regs[AJG_REG_FMT/4],
           first_regs[AJG_REG_LAYOUT/4] ? "TILE32" : "LINEAR", first_regs[AJG_REG_SRC_X/4],
           first_regs[AJG_REG_SRC_Y/4], first_regs[AJG_REG_SRC_W/4], first_regs[AJG_REG_SRC_H/4],
           first_regs[AJG_REG_WIN_X/4], first_regs[AJG_REG_WIN_Y/4], second_regs[AJG_REG_ROT/4][1:0],
           second_regs[AJG_REG_ROT/4][4], second_regs[AJG_REG_FMT/4], second_regs[AJG_REG_LAYOUT/4] ? "TILE32" : "LINEAR",
           second_regs[AJG_REG_SRC_X/4], second_regs[AJG_REG_SRC_Y/4], second_regs[AJG_REG_SRC_W/4],
           second_regs[AJG_REG_SRC_H/4], second_regs[AJG_REG_WIN_X/4], second_regs[AJG_REG_WIN_Y/4], h_total,
           nums[cadence], dens[cadence]);

  second_regs[AJG_REG_CTRL/4] = 32'h2;
  fill_image(first_regs, 0, seed);
  fill_image(second_regs, 1, seed + 7);
  start_block(first_regs);
  clean_frames(1);
  frame_start(1, first);
  program_regs(second_regs);
  reg_write(AJG_REG_CTRL, ctrl_value(1, 1));
  commit_expect(1, "second setting");
  clean_frames(3);
endtask

// QOS WATCH
// Each AR must carry the level of a band being filled, taken at most
// QOS_LEAD cycles before the request appeared. A band counts as being
// filled from its first AR until BAND_COMPLETE cycles after its last beat.
localparam int QOS_LEAD = 16;

typedef struct {
  int band;
  int beats;
} qos_burst_t;

bit qos_watch = 0;
bit qos_waiting = 0;
longint qos_appear;
int qos_seen[3];
qos_burst_t qos_bursts[8][$];
int qos_open[int];  // beats outstanding per band
longint qos_done[int];  // R handshake of each band's last beat
int qos_frames_seen;

// Band of the plane 0 beat at addr
function automatic int beat_band(const ref regfile_t regs, input longint addr);
  int rot = regs[AJG_REG_ROT/4][1:0];
  bit mirror = regs[AJG_REG_ROT/4][AJG_ROT_MIRROR];
  int src_x = regs[AJG_REG_SRC_X/4], src_y = regs[AJG_REG_SRC_Y/4];
  int src_w = regs[AJG_REG_SRC_W/4], src_h = regs[AJG_REG_SRC_H/4];
  int bytes = element_bytes(regs[AJG_REG_FMT/4], 0);
  longint pitch = regs[AJG_REG_PITCH/4];
  longint offset = addr - base_addr(regs);
  longint x, y;
  int first, coord;
  bit rising;

  if (!regs[AJG_REG_LAYOUT/4][0]) begin
    y = offset / pitch;
    x = (offset % pitch) / bytes;
  end else begin
    longint rest = offset % (32 * pitch);
    longint in_tile = rest % (1024 * bytes);
    longint in_micro = in_tile % (16 * bytes);
    y = (offset / (32 * pitch)) * 32 + (in_tile / (128 * bytes)) * 4 + in_micro / (4 * bytes);
    x = (rest / (1024 * bytes)) * 32 + ((in_tile % (128 * bytes)) / (16 * bytes)) * 4 +
        (in_micro % (4 * bytes)) / bytes;
  end
  case (rot)
    0: begin first = src_y; rising = 1; end
    1: begin first = mirror ? src_x + src_w - 1 : src_x; rising = !mirror; end
    2: begin first = src_y + src_h - 1; rising = 0; end
    default: begin first = mirror ? src_x : src_x + src_w - 1; rising = mirror; end
  endcase
  coord = rot % 2 ? int'(x) : int'(y);
  return rising ? coord / 16 - first / 16 : first / 16 - coord / 16;
endfunction

function automatic int qos_level_of(const ref regfile_t regs, input int band, input longint c);
  int wm1 = regs[AJG_REG_QOS_WM/4][7:0], wm2 = regs[AJG_REG_QOS_WM/4][15:8];
  int left = regs[AJG_REG_V_ACTIVE_START/4] + regs[AJG_REG_WIN_Y/4] + first_line_of_band(regs, band) -
             mon.line_at(c);
  return left < wm2 ? 2 : left < wm1 ? 1 : 0;
endfunction

function automatic void qos_check_ar();
  bit [3:0] levels[3];
  bit [2:0] allowed = 0;
  int bands[$];
  int seen = -1;
  int band = beat_band(active_regs, axi_araddr);

  for (int i = 0; i < 3; i++) levels[i] = active_regs[AJG_REG_QOS_LEVEL/4][4*i+:4];
  for (int i = 2; i >= 0; i--) if (axi_arqos == levels[i]) seen = i;
  if (seen < 0) begin
    tb_error($sformatf("QoS: ARQOS %0d in cycle %0d is none of the levels %0d, %0d, %0d", axi_arqos, cycle,
                       levels[0], levels[1], levels[2]));
    return;
  end
  qos_seen[seen]++;

  bands.push_back(band);
  foreach (qos_open[b]) if (qos_open[b] > 0) bands.push_back(b);
  foreach (qos_done[b]) if (qos_done[b] + BAND_COMPLETE >= qos_appear - QOS_LEAD) bands.push_back(b);
  foreach (bands[i]) begin
    allowed[qos_level_of(active_regs, bands[i], qos_appear - QOS_LEAD)] = 1;
    allowed[qos_level_of(active_regs, bands[i], qos_appear)] = 1;
  end
  if (!allowed[seen])
    tb_error($sformatf("QoS: LEVEL%0d on the read of band %0d at 0x%010h in cycle %0d (on AR from %0d, line %0d), levels allowed 0b%03b",
                       seen, band, axi_araddr, cycle, qos_appear, mon.line_at(qos_appear), allowed));
endfunction

function automatic void qos_clear();
  qos_waiting = 0;
  for (int id = 0; id < 8; id++) qos_bursts[id].delete();
  qos_open.delete();
  qos_done.delete();
endfunction

always @(posedge clk) begin : qos_step
  qos_burst_t burst;
  if (qos_watch && !rst_n) begin
    qos_clear();
  end else if (qos_watch) begin
    if (mon.frames_started != qos_frames_seen) qos_done.delete();
    qos_frames_seen = mon.frames_started;
    if (axi_arvalid === 1'b1 && !qos_waiting) qos_appear = cycle;
    if (axi_arvalid === 1'b1 && axi_arready === 1'b1) begin
      qos_check_ar();
      burst.band = beat_band(active_regs, axi_araddr);
      burst.beats = axi_arlen + 1;
      qos_bursts[axi_arid].push_back(burst);
      qos_open[burst.band] = (qos_open.exists(burst.band) ? qos_open[burst.band] : 0) + burst.beats;
    end
    qos_waiting = axi_arvalid === 1'b1 && axi_arready !== 1'b1;
    if (axi_rvalid === 1'b1 && axi_rready === 1'b1 && qos_bursts[axi_rid].size() > 0) begin
      burst = qos_bursts[axi_rid][0];
      qos_open[burst.band]--;
      if (qos_open[burst.band] == 0) qos_done[burst.band] = cycle;
      qos_bursts[axi_rid][0].beats--;
      if (qos_bursts[axi_rid][0].beats == 0) void'(qos_bursts[axi_rid].pop_front());
    end
  end
end

// A frame at each level, then one with random watermarks. The small frame
// fetches its bands 16 to 35 lines ahead of their first window lines, so a
// watermark of 40 or more covers every read and one of 12 or less none. The
// three levels differ, so ARQOS names the level.
task automatic test_qos_levels(int seed);
  regfile_t regs;
  longint first;
  int level[3], wm1[4], wm2[4];

  init_bench(seed, 600_000);
  mem.lat_min = 20;
  mem.lat_max = 120;
  mem.steal_pct = 20;
  mem.arready_pct = 80;
  regs = small_config(FMT_ARGB8888, seed % 2, 1, 0);
  level[0] = test_rng.range(0, 4);
  level[1] = level[0] + test_rng.range(1, 5);
  level[2] = level[1] + test_rng.range(1, 5);
  wm1[0] = test_rng.range(40, 60);
  wm2[0] = test_rng.range(0, 12);
  wm1[1] = test_rng.range(0, 60);
  wm2[1] = test_rng.range(40, 60);
  wm1[2] = 0;
  wm2[2] = 0;
  wm2[3] = test_rng.range(14, 30);
  wm1[3] = wm2[3] + test_rng.range(0, 30);
  regs[AJG_REG_QOS_LEVEL/4] = (level[2] << 8) | (level[1] << 4) | level[0];
  regs[AJG_REG_QOS_WM/4] = (wm2[0] << 8) | wm1[0];
  $display("qos_levels: %s, LEVEL0 %0d LEVEL1 %0d LEVEL2 %0d, first window line %0d",
           regs[AJG_REG_LAYOUT/4] ? "TILE32" : "LINEAR", level[0], level[1], level[2],
           regs[AJG_REG_V_ACTIVE_START/4] + regs[AJG_REG_WIN_Y/4]);
  fill_image(regs, 0, seed);
  qos_seen = '{0, 0, 0};
  qos_clear();
  qos_watch = 1;
  start_block(regs);

  for (int frame = 0; frame < 4; frame++) begin
    int seen_before[3] = qos_seen;
    frame_start(frame, first);
    wait_until(latch_cycle_of(first) + 2);
    $display("qos_levels: frame %0d, WM1 %0d WM2 %0d", frame, active_regs[AJG_REG_QOS_WM/4][7:0],
             active_regs[AJG_REG_QOS_WM/4][15:8]);
    if (frame < 3) begin
      reg_write(AJG_REG_QOS_WM, (wm2[frame+1] << 8) | wm1[frame+1]);
      commit_expect(1, "watermarks for the next frame");
    end
    clean_frames(1);
    $display("qos_levels: frame %0d, %0d reads at LEVEL0, %0d at LEVEL1, %0d at LEVEL2", frame,
             qos_seen[0] - seen_before[0], qos_seen[1] - seen_before[1], qos_seen[2] - seen_before[2]);
  end
  qos_watch = 0;
  for (int i = 0; i < 3; i++)
    if (qos_seen[i] == 0) tb_error($sformatf("qos_levels: LEVEL%0d never seen on AR", i));
endtask

// Active area and window both starting at slot 0 of the line
task automatic test_window_at_slot0(int seed);
  regfile_t regs;
  int rot;
  bit mirror, tiled;

  init_bench(seed, 400_000);
  mem.lat_min = 20;
  mem.lat_max = 120;
  mem.steal_pct = 30;
  mem.arready_pct = 70;
  rot = test_rng.range(0, 3);
  mirror = test_rng.chance(50);
  tiled = test_rng.chance(50);
  regs = small_config(FMT_ARGB8888, tiled, rot, mirror);
  regs[AJG_REG_H_ACTIVE_START/4] = 0;
  regs[AJG_REG_WIN_X/4] = 0;
  $display("window_at_slot0: ROT %0d MIRROR %0d %s", rot * 90, mirror, tiled ? "TILE32" : "LINEAR");
  fill_image(regs, 0, seed);
  start_block(regs);
  clean_frames(3);
endtask

// LATCH LINE MOVES
localparam int MOVE_LATCH_LINE = 40;
localparam int MOVE_V_START = 2;  // the latch line is active
localparam int MOVE_CROP = 64;  // both buffers hold a 64 x 64 crop image from (0, 0)

// A setting on the shared timing with the active area, the window and the
// crop moved. H_ACTIVE stays, so the lines before the latch carry as many
// pairs as the new setting gives, and the frame CRC is the model's.
function automatic regfile_t move_setting(regfile_t regs, int h_start, int win_x, int width);
  regs[AJG_REG_H_ACTIVE_START/4] = h_start;
  regs[AJG_REG_WIN_X/4] = win_x;
  if (transposed(regs)) regs[AJG_REG_SRC_H/4] = width;
  else regs[AJG_REG_SRC_W/4] = width;
  return regs;
endfunction

// An even position that differs from `last`, near the line start or away
// from it
function automatic int move_position(int last, bit near);
  int position;
  do position = near ? 2 * test_rng.range(0, 6) : 2 * test_rng.range(7, 16); while (position == last);
  return position;
endfunction

// Last pair of the line before the latch leaves before the latch cycle
function automatic void move_blank_check(const ref regfile_t regs, input longint first, input string what);
  longint half = regs[AJG_REG_H_TOTAL/4] / 2;
  longint last_slot = (MOVE_LATCH_LINE - 1) * half +
                      (regs[AJG_REG_H_ACTIVE_START/4] + regs[AJG_REG_H_ACTIVE/4]) / 2 - 1;
  longint last_out = first + slot_offset(regs, last_slot) + L_DEADLINE + D_OUT;
  longint latch = first + line_offset(regs, MOVE_LATCH_LINE);
  if (last_out >= latch)
    tb_error($sformatf("latch_line_move: %s, a pair of line %0d leaves in %0d, after the latch in %0d", what,
                       MOVE_LATCH_LINE - 1, last_out, latch));
endfunction

// Three settings, each committed after the latch of the frame before and
// moving H_ACTIVE_START, WIN_X and OUT_W on an active latch line, whose
// first frame keeps its setting at the latch. The second starts its active area at pixel 0 or 2, so the new copy must judge
// the latch line from its first slot. The third puts the window on the latch
// line, so that frame fails there and shows FILL_COLOR from the first
// window slot of the latch line on. It also turns on a small overlay near
// the start of the window, whose rows hold the latch line on most seeds.
// Odd seeds run at cadence 1/1, where slot 0 falls in the latch cycle
// itself, even seeds at 1/2, where it falls in the next. Seeds 1 mod 4
// start the third window at slot 0.
task automatic test_latch_line_move(int seed);
  regfile_t base, first_regs, second_regs, third_regs, image;
  frame_report_t report;
  longint first, next_first, bursts, fill_de;
  int rot, fill_y, latch_v, ovl_y, widths[3], starts[3], wins[3];
  bit mirror, tiled;

  init_bench(seed, 600_000);
  mem.lat_min = 20;
  mem.lat_max = 80;
  mem.steal_pct = 20;
  rot = test_rng.range(0, 3);
  mirror = test_rng.chance(50);
  tiled = test_rng.chance(50);
  base = small_config(FMT_ARGB8888, tiled, rot, mirror);
  base[AJG_REG_PITCH/4] = pitch_for(MOVE_CROP, 4, tiled);
  base[AJG_REG_V_TOTAL/4] = 110;
  base[AJG_REG_V_ACTIVE_START/4] = MOVE_V_START;
  base[AJG_REG_V_ACTIVE/4] = 104;
  base[AJG_REG_WIN_Y/4] = 60;
  base[AJG_REG_LATCH_LINE/4] = MOVE_LATCH_LINE;
  base[AJG_REG_PREFETCH_LINE/4] = MOVE_LATCH_LINE + 4;
  base[AJG_REG_CADENCE_NUM/4] = 1;
  base[AJG_REG_CADENCE_DEN/4] = seed % 2 ? 1 : 2;

  foreach (widths[i]) widths[i] = 2 * test_rng.range(20, 32);
  while (widths[1] == widths[0]) widths[1] = 2 * test_rng.range(20, 32);
  while (widths[2] == widths[1]) widths[2] = 2 * test_rng.range(20, 32);
  starts[1] = seed % 4 == 1 ? 2 : 2 * test_rng.range(0, 1);
  wins[1] = seed % 4 == 1 ? 2 : 2 * test_rng.range(0, 6);
  starts[0] = move_position(starts[1], test_rng.chance(50));
  wins[0] = move_position(wins[1], test_rng.chance(50));
  starts[2] = seed % 4 == 1 ? 0 : move_position(starts[1], test_rng.chance(50));
  wins[2] = seed % 4 == 1 ? 0 : move_position(wins[1], test_rng.chance(50));
  first_regs = move_setting(base, starts[0], wins[0], widths[0]);
  second_regs = move_setting(base, starts[1], wins[1], widths[1]);
  second_regs[AJG_REG_CTRL/4] = ctrl_value(0, 1);
  third_regs = move_setting(base, starts[2], wins[2], widths[2]);
  third_regs[AJG_REG_LATCH_LINE/4] = 1;
  third_regs[AJG_REG_PREFETCH_LINE/4] = 2;
  third_regs[AJG_REG_WIN_Y/4] = test_rng.range(2 + OVL_LEAD - MOVE_V_START, MOVE_LATCH_LINE - MOVE_V_START);
  latch_v = MOVE_LATCH_LINE - MOVE_V_START - third_regs[AJG_REG_WIN_Y/4];
  ovl_y = test_rng.chance(75) ? test_rng.range(0, latch_v) : test_rng.range(latch_v + 1, latch_v + 8);
  set_overlay(third_regs, FMT_ARGB8888, tiled, 0, 128, test_rng.range(0, 7), ovl_y, test_rng.range(1, 9),
              test_rng.range(ovl_y <= latch_v ? latch_v - ovl_y + 1 : 1, out_h(third_regs) - ovl_y), 0, 0);
  $display("latch_line_move: ROT %0d MIRROR %0d %s, cadence 1/%0d, H_ACTIVE_START, WIN_X, OUT_W %0d %0d %0d, then %0d %0d %0d, then %0d %0d %0d with WIN_Y %0d",
           rot * 90, mirror, tiled ? "TILE32" : "LINEAR", base[AJG_REG_CADENCE_DEN/4],
           first_regs[AJG_REG_H_ACTIVE_START/4], first_regs[AJG_REG_WIN_X/4], out_w(first_regs),
           second_regs[AJG_REG_H_ACTIVE_START/4], second_regs[AJG_REG_WIN_X/4], out_w(second_regs),
           third_regs[AJG_REG_H_ACTIVE_START/4], third_regs[AJG_REG_WIN_X/4], out_w(third_regs),
           third_regs[AJG_REG_WIN_Y/4]);
  $display("latch_line_move: third setting with %s, latch line at window line %0d", ovl_setting(third_regs),
           latch_v);

  image = first_regs;
  image[AJG_REG_SRC_W/4] = MOVE_CROP;
  image[AJG_REG_SRC_H/4] = MOVE_CROP;
  fill_image(image, 0, seed);
  fill_image(image, 1, seed + 7);
  fill_overlay(third_regs, seed + 11);
  start_block(first_regs);

  // frame 1: the second setting at its latch
  frame_start(0, first);
  while (mon.frame_latch_cycle < first) @(posedge clk);
  program_regs(second_regs);
  reg_write(AJG_REG_CTRL, ctrl_value(1, 1));
  commit_expect(1, "second setting");
  next_frame(report);
  frame_start(1, first);
  move_blank_check(first_regs, first, "frame 1");
  while (mon.frame_latch_cycle < first) @(posedge clk);
  if (active_regs[AJG_REG_H_ACTIVE_START/4] != second_regs[AJG_REG_H_ACTIVE_START/4])
    tb_error("latch_line_move: frame 1 did not take the second setting at its latch");
  program_regs(third_regs);
  reg_write(AJG_REG_CTRL, ctrl_value(1, 0));
  commit_expect(1, "third setting");
  next_frame(report);

  // frame 2: the third setting, with its window on the latch line
  frame_start(2, first);
  move_blank_check(second_regs, first, "frame 2");
  bursts = mem.bursts_seen;
  mon.fill_allowed = 1;
  while (mon.frame_latch_cycle < first) @(posedge clk);
  program_regs(first_regs);
  commit_expect(1, "first setting again");
  fill_y = MOVE_LATCH_LINE - MOVE_V_START;
  fill_de = first + window_de_offset(third_regs, 0, fill_y - third_regs[AJG_REG_WIN_Y/4]);
  next_first = first + frame_cycles(third_regs);
  next_frame(report, 1);
  $display("latch_line_move: frame 2 fill from (%0d, %0d), DE %0d, expected (%0d, %0d), DE %0d, INT_STATUS 0x%02h",
           report.out.fill_x, report.out.fill_y, report.out.fill_de, third_regs[AJG_REG_WIN_X/4], fill_y, fill_de,
           report.int_status);
  if (!report.out.fill || report.out.fill_x != third_regs[AJG_REG_WIN_X/4] || report.out.fill_y != fill_y ||
      report.out.fill_de != fill_de)
    tb_error("latch_line_move: frame 2 does not fill from the first window slot of the latch line");
  if (!report.status[AJG_STATUS_FRAME_FAILED]) tb_error("latch_line_move: frame 2 STATUS.FRAME_FAILED clear");
  if (!report.int_status[AJG_INT_UNDERFLOW]) tb_error("latch_line_move: frame 2 INT_STATUS.UNDERFLOW clear");
  if (report.min_slack != -1 || report.first_slack != -1)
    tb_error($sformatf("latch_line_move: frame 2 MIN_SLACK %0d FIRST_SLACK %0d, expected -1", report.min_slack,
                       report.first_slack));
  wait_until(next_first);
  if (mem.bursts_seen != bursts) tb_error("latch_line_move: frame 2 issued reads");
  reg_write(AJG_REG_INT_STATUS, 32'h7F);
  mon.fill_allowed = 0;

  // frame 3: the first setting again, from the third one's latch line
  next_frame(report);
  reg_expect(AJG_REG_UNDERFLOW_COUNT, 32'hFFFF, 1, "UNDERFLOW_COUNT after the clean frame");
endtask

// UNDERFLOW_COUNT cleared by a write after an underflow, twice
task automatic test_underflow_count_clear(int seed);
  regfile_t regs;
  frame_report_t report;
  longint first, deadline, blocks[$];
  bit [31:0] value;

  init_bench(seed, 600_000);
  mem.lat_min = 10;
  mem.lat_max = 30;
  regs = small_config(FMT_ARGB8888, 0, 1, 0);
  fill_image(regs, 0, seed);
  start_block(regs);
  next_frame(report);
  band0_blocks(regs, blocks);

  for (int round = 0; round < 2; round++) begin
    frame_start(1 + 2 * round, first);
    deadline = first + window_de_offset(active_regs, 0, 0) - L_DEADLINE;
    mem.watch_blocks(blocks, deadline + test_rng.range(20, 200));
    mon.fill_allowed = 1;
    next_frame(report, 1);
    if (!report.out.fill || !report.int_status[AJG_INT_UNDERFLOW] || !report.status[AJG_STATUS_FRAME_FAILED])
      tb_error($sformatf("underflow_count_clear: frame %0d not failed by underflow (fill %0d, INT_STATUS 0x%02h)",
                         1 + 2 * round, report.out.fill, report.int_status));
    reg_expect(AJG_REG_UNDERFLOW_COUNT, 32'hFFFF_FFFF, 1, "UNDERFLOW_COUNT after an underflow");
    reg_write(AJG_REG_INT_STATUS, 1 << AJG_INT_UNDERFLOW);
    mon.fill_allowed = 0;
    next_frame(report);
    reg_expect(AJG_REG_UNDERFLOW_COUNT, 32'hFFFF_FFFF, 1, "UNDERFLOW_COUNT after a clean frame");
    value = test_rng.next();
    $display("underflow_count_clear: UNDERFLOW_COUNT written with 0x%08h", value);
    reg_write(AJG_REG_UNDERFLOW_COUNT, value);
    reg_expect(AJG_REG_UNDERFLOW_COUNT, 32'hFFFF_FFFF, 0, "UNDERFLOW_COUNT after a write");
  end
  next_frame(report);
  reg_expect(AJG_REG_UNDERFLOW_COUNT, 32'hFFFF_FFFF, 0, "UNDERFLOW_COUNT after the last clean frame");
endtask

// DISPATCH
// A full-size test name with the suffix _bands6 runs that test's first six
// bands.
task automatic run_test(string name, int seed);
  int src_x = 0;
  if (name.len() > 7 && name.substr(name.len() - 7, name.len() - 1) == "_bands6") begin
    eye_bands = 6;
    name = name.substr(0, name.len() - 8);
  end
  case (name)
    "eye_rot90_tile32_argb_x3": src_x = 3;
    "eye_rot90_tile32_argb_x24": src_x = 24;
    default: ;
  endcase
  void'($value$plusargs("SRC_X=%d", src_x));
  case (name)
    "eye_rot90_tile32_argb", "eye_rot90_tile32_argb_x3", "eye_rot90_tile32_argb_x24": test_eye(seed, 1, src_x);
    "eye_rot90_linear_argb": test_eye(seed, 0, src_x);
    "eye_rot90_tile32_argb_color": test_eye(seed, 1, src_x, 1);
    "rot90_small_linear": test_rot_small(seed, 1, 0, 0);
    "rot90_small_tile32": test_rot_small(seed, 1, 0, 1);
    "rot270_mirror_small_linear": test_rot_small(seed, 3, 1, 0);
    "rot270_mirror_small_tile32": test_rot_small(seed, 3, 1, 1);
    "flip_at_latch_edge": test_flip(seed);
    "commit_checks": test_commit_checks(seed);
    "deadline_edge": test_deadline_edge(seed);
    "deadline_edge_two_cycle": test_deadline_edge_two_cycle(seed);
    "arready_hold": test_arready_hold(seed);
    "axi_error": test_axi_error(seed, 0);
    "axi_error_tile32": test_axi_error(seed, 1);
    "disable_midframe": test_disable(seed);
    "reset_midtraffic": test_reset_midtraffic(seed);
    "random_small": test_random(seed, 0, 0);
    "random_small_formats": test_random(seed, 1, 0);
    "random_small_rot0_180": test_random(seed, 0, 1);
    "lock_pair": test_lock_pair(seed);
    "lock_drop_recapture": test_lock_drop_recapture(seed);
    "lock_partner_reset": test_lock_partner_reset(seed);
    "lock_start_pulse": test_lock_start_pulse(seed);
    "eye_rot90_linear_argb_x15": test_eye_x15(seed, 0);
    "eye_rot90_linear_argb_x15_short_lead": test_eye_x15(seed, 1);
    "active_last_line": test_active_last_line(seed);
    "commit_while_stopped": test_commit_while_stopped(seed);
    "reset_first_access": test_reset_first_access(seed);
    "register_reset": test_register_reset(seed);
    "qos_levels": test_qos_levels(seed);
    "window_at_slot0": test_window_at_slot0(seed);
    "latch_line_move": test_latch_line_move(seed);
    "underflow_count_clear": test_underflow_count_clear(seed);
    "axi_error_old_frame": test_axi_error_old_frame(seed);
    "err_info_clear_edge": test_err_info_clear_edge(seed);
    "random_small_yuv": test_random_yuv(seed);
    "nv12_rot270_mirror_odd_origin": test_nv12_rot270_mirror_odd(seed);
    "cast_nv12_rot0": test_cast_nv12(seed);
    "eye_rot90_tile32_nv12": test_eye_yuv(seed, 1, FMT_NV12);
    "eye_rot90_tile32_p010": test_eye_yuv(seed, 1, FMT_P010);
    "eye_rot90_linear_nv12": test_eye_yuv(seed, 0, FMT_NV12);
    "eye_rot90_linear_p010": test_eye_yuv(seed, 0, FMT_P010);
    // a one-column first band with the lead of the programming note
    "eye_rot90_tile32_nv12_x47": test_eye_yuv(seed, 1, FMT_NV12, 47, 22);
    "eye_rot90_tile32_p010_x47": test_eye_yuv(seed, 1, FMT_P010, 47, 22);
    "color_stages": test_color_stages(seed);
    "color_identity": test_color_identity(seed);
    "color_tables": test_color_tables(seed);
    "color_set_switch": test_color_set_switch(seed);
    "color_refused": test_color_refused(seed);
    "color_wait": test_color_wait(seed);
    "color_reset": test_color_reset(seed);
    "color_reset_phase": test_color_reset_phase(seed);
    "random_shift_small": test_random_shift(seed);
    "shift_latch_edge": test_shift_latch_edge(seed);
    "shift_axi_error": test_shift_axi_error(seed);
    "shift_underflow": test_shift_underflow(seed);
    "shift_late_prefetch": test_shift_late_prefetch(seed);
    "shift_late_prefetch_overlay": test_shift_late_prefetch(seed, 1);
    "shift_disable": test_shift_disable(seed);
    "shift_commit_checks": test_shift_commit_checks(seed);
    "shift_off": test_shift_off(seed);
    "eye_rot90_tile32_argb_shift": test_eye_shift(seed, 1, 64);
    "eye_rot90_tile32_argb_shift_x79": test_eye_shift(seed, 1, 79);
    "eye_rot90_linear_argb_shift": test_eye_shift(seed, 0, 64);
    "eye_rot90_linear_argb_shift_x79": test_eye_shift(seed, 0, 79);
    "line_offset_carry": test_line_offset_carry(seed);
    default: begin
      bit found;
      run_overlay_test(name, seed, found);
      if (!found) run_comp_test(name, seed, found);
      if (!found) run_comp_fail_test(name, seed, found);
      if (!found) run_comp_bound_test(name, seed, found);
      if (!found) run_latch_test(name, seed, found);
      if (!found) run_commit_test(name, seed, found);
      if (!found) tb_error($sformatf("no test named %s", name));
    end
  endcase
  if (eye_bands > 0 && !eye_cut_done) tb_error($sformatf("%s is not a full-size frame and cannot be cut to bands", name));
  wait_cycles(10);
endtask
