// Frame-lock, band deadline, commit and reset tests, included in tb.

localparam int LOCK_MASTER = 1;
localparam int LOCK_SLAVE = 2;
localparam int PULSE_MARGIN = 16;  // cycles kept between a partner start or lock pulse and a frame end

int frames_at_reset_b;

// status, error and count registers that a run moves off their reset values
localparam int STATUS_OFF_ZERO[7] = '{AJG_REG_STATUS, AJG_REG_INT_STATUS, AJG_REG_ERR_INFO, AJG_REG_ERR_ADDR_LO,
                                     AJG_REG_FRAME_CRC, AJG_REG_UNDERFLOW_COUNT, AJG_REG_FRAME_COUNT};

// PARTNER REGISTER ACCESS
task automatic reg_write_b(int offset, bit [31:0] value);
  apb_b.write(12'(offset), value);
endtask

task automatic reg_read_b(int offset, output bit [31:0] value);
  logic [31:0] data;
  apb_b.read(12'(offset), data);
  value = data;
endtask

function automatic bit [31:0] lock_ctrl(int mode, bit enable);
  return (mode << AJG_CTRL_LOCK_LSB) | enable;
endfunction

// PAIR SET-UP
// The first instance (dut) is the master and the partner (dut_b) the
// slave. Both read the same image through their own AXI slaves.
task automatic init_pair(int seed, longint limit);
  pair_on = 1;
  rst_b_n = 0;
  mon_b.clear_records();
  mem_b.seed(64'(seed) + 64'd977);
  mem_b.clear_settings();
  mem_b.check_addr = 0;
  init_bench(seed, limit);
  rst_b_n <= 1;
  quiet_until_b = cycle + 3;
  frames_at_reset_b = 0;
  wait_cycles(2);
endtask

function automatic regfile_t pair_config(int seed, int mode);
  regfile_t regs = small_config(FMT_ARGB8888, seed % 2, 1, 0);
  regs[AJG_REG_CTRL/4] = lock_ctrl(mode, 0);
  return regs;
endfunction

task automatic pair_memory(int lat_min, int lat_max, int steal_pct, int arready_pct);
  mem.lat_min = lat_min;
  mem.lat_max = lat_max;
  mem.steal_pct = steal_pct;
  mem.arready_pct = arready_pct;
  mem_b.lat_min = lat_min;
  mem_b.lat_max = lat_max;
  mem_b.steal_pct = steal_pct;
  mem_b.arready_pct = arready_pct;
endtask

// Programs and commits the partner while it is stopped
task automatic program_b(input regfile_t regs);
  bit [31:0] status;
  for (int offset = AJG_REG_SRC0_BASE_LO; offset <= AJG_REG_QOS_WM; offset += 4) reg_write_b(offset, regs[offset/4]);
  reg_write_b(AJG_REG_CTRL, regs[AJG_REG_CTRL/4] & 32'h32);
  reg_write_b(AJG_REG_COMMIT, 1);
  reg_read_b(AJG_REG_STATUS, status);
  if (status[AJG_STATUS_COMMIT_REJECT]) tb_error($sformatf("partner commit rejected, STATUS 0x%08h", status));
endtask

// Programs the first instance with ENABLE clear and commits
task automatic program_a(input regfile_t regs);
  program_regs(regs);
  reg_write(AJG_REG_CTRL, regs[AJG_REG_CTRL/4] & 32'h32);
  commit_expect(1, "first instance");
endtask

// A cycle at least `ahead` from now whose start E (two cycles on) keeps
// PULSE_MARGIN cycles from every cycle reference + k * period.
function automatic longint clear_of(longint reference, longint period, longint ahead, longint offset);
  longint when = cycle + ahead + offset;
  longint phase;
  forever begin
    phase = (when + 2 - reference) % period;
    if (phase < 0) phase += period;
    if (phase >= PULSE_MARGIN && phase <= period - PULSE_MARGIN) return when;
    when += PULSE_MARGIN;
  end
endfunction

// Waits until the partner has scheduled frame `index` and returns its first cycle
task automatic frame_start_b(int index, output longint first);
  while (mon_b.frames_started <= index) @(posedge clk);
  first = mon_b.frame_first;
endtask

// Waits for a locked partner frame among the starts from `from` on, at
// most `limit` cycles, and returns its index
task automatic wait_locked_b(int from, longint limit, output int index);
  longint give_up = cycle + limit;
  index = -1;
  while (index < 0 && cycle < give_up) begin
    @(posedge clk);
    for (int i = from; i < mon_b.starts.size() && index < 0; i++) if (mon_b.starts[i].locked) index = i;
  end
  if (index < 0) tb_error($sformatf("partner not locked within %0d cycles", limit));
endtask

// Partner counterpart of next_frame
task automatic next_frame_b(output frame_report_t report, input bit expect_fail = 0);
  bit [31:0] int_status = 0;
  bit [31:0] value;
  int target = mon_b.frames_closed + 1;
  longint give_up;

  while (mon_b.frames_closed < target) @(posedge clk);
  report.out = mon_b.frames[target-1];
  give_up = cycle + 2 * frame_cycles(mon_b.current_regs) + 64;
  do begin
    reg_read_b(AJG_REG_INT_STATUS, int_status);
  end while (!int_status[AJG_INT_FRAME_END] && cycle < give_up);
  if (!int_status[AJG_INT_FRAME_END]) tb_error($sformatf("partner frame %0d: INT_STATUS.FRAME_END not set", target - 1));
  report.int_status = int_status;
  reg_write_b(AJG_REG_INT_STATUS, 1 << AJG_INT_FRAME_END);
  reg_read_b(AJG_REG_FRAME_CRC, report.frame_crc);
  reg_read_b(AJG_REG_MIN_SLACK, value);
  report.min_slack = int'($signed(value[15:0]));
  reg_read_b(AJG_REG_FIRST_SLACK, value);
  report.first_slack = int'($signed(value[15:0]));
  reg_read_b(AJG_REG_STATUS, report.status);
  reg_read_b(AJG_REG_FRAME_COUNT, report.frame_count);

  $display("[%0d] partner frame %0d: MIN_SLACK %0d FIRST_SLACK %0d FRAME_CRC 0x%08h STATUS 0x%08h", cycle, target - 1,
           report.min_slack, report.first_slack, report.frame_crc, report.status);
  if (report.frame_crc != report.out.crc_seen)
    tb_error($sformatf("partner frame %0d: FRAME_CRC 0x%08h, output CRC 0x%08h", target - 1, report.frame_crc,
                       report.out.crc_seen));
  if (report.frame_count != 32'(target - frames_at_reset_b))
    tb_error($sformatf("partner frame %0d: FRAME_COUNT %0d, expected %0d", target - 1, report.frame_count,
                       target - frames_at_reset_b));
  if (!expect_fail && (report.out.fill || report.status[AJG_STATUS_FRAME_FAILED]))
    tb_error($sformatf("partner frame %0d: failed (fill %0d, STATUS 0x%08h)", target - 1, report.out.fill,
                       report.status));
  if (report.status[AJG_STATUS_ACTIVE_BUF] != mon_b.current_regs[AJG_REG_CTRL/4][AJG_CTRL_BUF_SEL])
    tb_error($sformatf("partner frame %0d: STATUS.ACTIVE_BUF %0d", target - 1, report.status[AJG_STATUS_ACTIVE_BUF]));
endtask

// Clears a FRAME_END left by frames that no next_frame call took, early
// in a frame and after the last pair of the frame before has left
task automatic drop_frame_end();
  longint first;
  frame_start(mon.frames_started, first);
  wait_until(first + 2 * D_OUT + 8);
  reg_write(AJG_REG_INT_STATUS, 1 << AJG_INT_FRAME_END);
endtask

task automatic drop_frame_end_b();
  longint first;
  frame_start_b(mon_b.frames_started, first);
  wait_until(first + 2 * D_OUT + 8);
  reg_write_b(AJG_REG_INT_STATUS, 1 << AJG_INT_FRAME_END);
endtask

// LOCK CHECKS
// Reads STATUS.LOCKED and INT_STATUS.LOCK_LOST of the partner in the
// middle of one of its frames, then clears LOCK_LOST.
task automatic check_lock_b(bit want_locked, bit want_lost, string what);
  longint first;
  bit [31:0] status, int_status;
  frame_start_b(mon_b.frames_started, first);
  wait_until(first + frame_cycles(mon_b.current_regs) / 2);
  if (mon_b.locked != want_locked)
    tb_error($sformatf("%s: testbench predicts LOCKED %0d, test expected %0d", what, mon_b.locked, want_locked));
  reg_read_b(AJG_REG_STATUS, status);
  reg_read_b(AJG_REG_INT_STATUS, int_status);
  $display("[%0d] %s: partner STATUS 0x%08h INT_STATUS 0x%08h", cycle, what, status, int_status);
  if (status[AJG_STATUS_LOCKED] != want_locked)
    tb_error($sformatf("%s: partner STATUS.LOCKED %0d, expected %0d", what, status[AJG_STATUS_LOCKED], want_locked));
  if (int_status[AJG_INT_LOCK_LOST] != want_lost)
    tb_error($sformatf("%s: partner INT_STATUS.LOCK_LOST %0d, expected %0d", what, int_status[AJG_INT_LOCK_LOST],
                       want_lost));
  reg_write_b(AJG_REG_INT_STATUS, 1 << AJG_INT_LOCK_LOST);
endtask

// The partner must start a locked frame no later than two frames after
// the pulse in cycle `pulse`, and from then on put its first active pair
// on the same cycle as the first instance.
task automatic check_capture(longint pulse, int from, int frames, string what);
  int index;
  longint len = frame_cycles(mon_b.current_regs);
  longint lock_first, hold;
  int matched = 0;

  wait_locked_b(from, 3 * len, index);
  if (index < 0) return;
  lock_first = mon_b.starts[index].first;
  hold = lock_first - 4 - mon_b.starts[index].previous_end;
  $display("[%0d] %s: pulses from cycle %0d, partner locked frame from cycle %0d (%0d cycles, hold %0d)", cycle, what,
           pulse, lock_first, lock_first - pulse, hold);
  if (lock_first > pulse + 2 * len)
    tb_error($sformatf("%s: partner locked %0d cycles after the first pulse, more than two frames (%0d)", what,
                       lock_first - pulse, 2 * len));
  if (hold > len)
    tb_error($sformatf("%s: partner held %0d cycles, longer than one frame (%0d)", what, hold, len));

  // first active pairs on the same cycle
  repeat (frames) begin
    int seen = frame_starts_b.size();
    longint when;
    while (frame_starts_b.size() == seen) @(posedge clk);
    when = frame_starts_b[$];
    @(posedge clk);
    if (frame_starts_a.size() == 0 || frame_starts_a[$] != when)
      tb_error($sformatf("%s: partner first active pair in cycle %0d, first instance in %0d", what, when,
                         frame_starts_a.size() ? frame_starts_a[$] : -1));
    else matched++;
  end
  $display("[%0d] %s: %0d locked frames with first active pairs on the same cycle", cycle, what, matched);
endtask

// Starts the pair: the master first, the partner at an arbitrary offset
task automatic start_pair(input int seed, output regfile_t regs_a, output regfile_t regs_b, output longint pulse);
  longint first_a, enable_b, len;
  regs_a = pair_config(seed, LOCK_MASTER);
  regs_b = pair_config(seed, LOCK_SLAVE);
  fill_image(regs_a, 0, seed);
  start_block(regs_a);
  len = frame_cycles(regs_a);
  frame_start(1, first_a);
  program_b(regs_b);
  enable_b = clear_of(first_a - 4, len, 8, test_rng.range(0, int'(len) - 1));
  $display("[%0d] partner ENABLE in cycle %0d, %0d cycles after a pulse of the first instance", cycle, enable_b,
           (enable_b - (first_a - 4)) % len);
  apb_b.write_at(AJG_REG_CTRL, regs_b[AJG_REG_CTRL/4] | 1, enable_b);
  pulse = enable_b;
endtask

// Enables the master so that its pulses keep clear of the partner's frame ends
task automatic enable_a_clear(input regfile_t regs, output longint pulse);
  longint len = frame_cycles(regs);
  longint first_b, when;
  frame_start_b(mon_b.frames_started, first_b);
  when = clear_of(first_b + len - 4, len, 8, test_rng.range(0, int'(len) - 1));
  apb.write_at(AJG_REG_CTRL, regs[AJG_REG_CTRL/4] | 1, when);
  pulse = when + 2;
  $display("[%0d] first instance ENABLE in cycle %0d, pulse expected in %0d", cycle, when, pulse);
endtask

// TESTS
// Master and slave with the same registers, the slave started at an
// arbitrary offset
task automatic test_lock_pair(int seed);
  regfile_t regs_a, regs_b;
  frame_report_t report_a, report_b;
  longint pulse, len;
  bit [31:0] status = 0, int_status;
  int target, starts;

  init_pair(seed, 1_000_000);
  pair_memory(20, 120, 30, 70);
  start_pair(seed, regs_a, regs_b, pulse);
  check_lock_b(0, 0, "partner frame 0, free running");
  check_capture(pulse, 0, 4, "lock_pair");
  check_lock_b(1, 0, "partner locked");
  reg_read(AJG_REG_STATUS, status);
  if (status[AJG_STATUS_LOCKED]) tb_error("master reads STATUS.LOCKED");
  fork
    drop_frame_end();
    drop_frame_end_b();
  join
  fork
    repeat (2) next_frame(report_a);
    repeat (2) next_frame_b(report_b);
  join
  if (mon_b.lock_drops != 0) tb_error($sformatf("partner dropped lock %0d times", mon_b.lock_drops));

  // partner stopped, then started with its start E on a pulse, which
  // locks it at once
  target = mon_b.frames_closed + 1;
  while (mon_b.frames_closed < target) @(posedge clk);
  reg_write_b(AJG_REG_CTRL, lock_ctrl(LOCK_SLAVE, 0));
  while (mon_b.running) @(posedge clk);
  for (int polls = 0; polls < 400 && !status[AJG_STATUS_IDLE]; polls++) reg_read_b(AJG_REG_STATUS, status);
  reg_read_b(AJG_REG_INT_STATUS, int_status);
  $display("[%0d] partner stopped: STATUS 0x%08h INT_STATUS 0x%08h", cycle, status, int_status);
  if (!status[AJG_STATUS_IDLE] || status[AJG_STATUS_RUNNING] || status[AJG_STATUS_LOCKED])
    tb_error($sformatf("stopped partner: STATUS 0x%08h, expected IDLE without RUNNING or LOCKED", status));
  reg_write_b(AJG_REG_INT_STATUS, 32'h7F);
  len = frame_cycles(regs_a);
  pulse = lock_pulses_a[$];
  while (pulse < cycle + 16) pulse += len;
  starts = mon_b.starts.size();
  apb_b.write_at(AJG_REG_CTRL, lock_ctrl(LOCK_SLAVE, 1), pulse - 2);
  $display("[%0d] partner ENABLE in cycle %0d, start E on the pulse in %0d", cycle, pulse - 2, pulse);
  check_capture(pulse, starts, 2, "start on a pulse");
  if (mon_b.starts[starts].first != pulse + 4 || !mon_b.starts[starts].locked)
    tb_error($sformatf("partner frame after a start on a pulse: first cycle %0d, locked %0d", mon_b.starts[starts].first,
                       mon_b.starts[starts].locked));
  check_lock_b(1, 0, "started on a pulse");
  drop_frame_end_b();
  next_frame_b(report_b);
endtask

// Master disabled: the partner drops lock and runs free. One lone pulse
// makes it hold for at most a frame. Then the master returns for good.
task automatic test_lock_drop_recapture(int seed);
  regfile_t regs_a, regs_b;
  frame_report_t report_b;
  longint pulse, first, when, len, drop_first, held_first, held_end;
  int starts_before;
  bit [31:0] status;

  init_pair(seed, 1_500_000);
  pair_memory(20, 120, 30, 70);
  start_pair(seed, regs_a, regs_b, pulse);
  check_capture(pulse, 0, 2, "first capture");
  len = frame_cycles(regs_a);

  // master disabled in the window of a frame
  frame_start(mon.frames_started, first);
  when = first + window_de_offset(active_regs, 10, 20) - 5;
  mon.fill_allowed = 1;
  apb.write_at(AJG_REG_CTRL, lock_ctrl(LOCK_MASTER, 0), when);
  drop_first = first + len - 4;
  $display("[%0d] master disabled in cycle %0d, partner expects its pulse in %0d", cycle, when, drop_first);
  wait_until(drop_first + 8);
  if (mon_b.lock_drops != 1 || mon_b.drop_cycles[0] != drop_first)
    tb_error($sformatf("testbench predicts %0d lock drops, expected one in cycle %0d", mon_b.lock_drops, drop_first));
  check_lock_b(0, 1, "master stopped");
  drop_frame_end_b();
  repeat (3) next_frame_b(report_b);
  check_lock_b(0, 0, "running free");
  poll_idle(400);
  reg_write(AJG_REG_INT_STATUS, 32'h7F);

  // a lone pulse: master enabled and disabled again within its first frame
  frame_start_b(mon_b.frames_started, first);
  when = first + len / 3 + test_rng.range(0, int'(len) / 3);
  starts_before = mon_b.starts.size();
  apb.write_at(AJG_REG_CTRL, lock_ctrl(LOCK_MASTER, 1), when);
  wait_cycles(200);
  reg_write(AJG_REG_CTRL, lock_ctrl(LOCK_MASTER, 0));
  $display("[%0d] lone pulse in cycle %0d, master disabled again", cycle, when + 2);
  while (mon_b.starts.size() < starts_before + 2) @(posedge clk);
  held_first = mon_b.starts[starts_before].first;
  held_end = mon_b.starts[starts_before].previous_end;
  $display("[%0d] partner frame after the lone pulse starts in cycle %0d, %0d cycles after its frame end %0d%s", cycle,
           held_first, held_first - held_end, held_end, mon_b.starts[starts_before].timed_out ? " (hold ran out)" : "");
  if (!mon_b.starts[starts_before].timed_out || mon_b.starts[starts_before].locked)
    tb_error($sformatf("partner did not hold and time out after the lone pulse (locked %0d, after hold %0d)",
                       mon_b.starts[starts_before].locked, mon_b.starts[starts_before].after_hold));
  if (held_first - held_end > len + 4)
    tb_error($sformatf("partner held %0d cycles after a lone pulse, more than one frame (%0d)",
                       held_first - held_end - 4, len));
  check_lock_b(0, 0, "after the lone pulse");
  mon.fill_allowed = 0;
  poll_idle(400);
  reg_write(AJG_REG_INT_STATUS, 32'h7F);

  // master back for good
  starts_before = mon_b.starts.size();
  enable_a_clear(regs_a, pulse);
  check_capture(pulse, starts_before, 3, "recapture");
  check_lock_b(1, 0, "recaptured");
  drop_frame_end_b();
  repeat (2) next_frame_b(report_b);
  if (mon_b.lock_drops != 1) tb_error($sformatf("partner dropped lock %0d times, expected once", mon_b.lock_drops));
  reg_read(AJG_REG_STATUS, status);
  if (status[AJG_STATUS_LOCKED]) tb_error("master reads STATUS.LOCKED");
endtask

// The master alone reset in mid-frame with reads outstanding
task automatic test_lock_partner_reset(int seed);
  regfile_t regs_a, regs_b;
  frame_report_t report_a, report_b;
  longint pulse, first, len, drop_first;
  int starts_before;

  init_pair(seed, 1_200_000);
  pair_memory(40, 200, 30, 80);
  start_pair(seed, regs_a, regs_b, pulse);
  check_capture(pulse, 0, 2, "first capture");
  len = frame_cycles(regs_a);

  frame_start(mon.frames_started, first);
  wait_until(first + window_de_offset(active_regs, 30, 12) + test_rng.range(0, 400));
  for (int i = 0; i < 20000 && mem.total_outstanding < 4; i++) @(posedge clk);
  if (mem.total_outstanding == 0) tb_error("lock_partner_reset: no read outstanding at reset");
  drop_first = first + len - 4;
  $display("[%0d] master reset with %0d reads outstanding, partner expects its pulse in %0d", cycle,
           mem.total_outstanding, drop_first);
  reset_block(test_rng.range(2, 40));
  wait_until(drop_first + 8);
  if (mon_b.lock_drops != 1 || mon_b.drop_cycles[0] != drop_first)
    tb_error($sformatf("testbench predicts %0d lock drops, expected one in cycle %0d", mon_b.lock_drops, drop_first));
  check_lock_b(0, 1, "master in reset");
  drop_frame_end_b();
  next_frame_b(report_b);

  // master restarted at an arbitrary point of the partner's frame
  wait_cycles(test_rng.range(0, int'(len)));
  program_a(regs_a);
  starts_before = mon_b.starts.size();
  enable_a_clear(regs_a, pulse);
  check_capture(pulse, starts_before, 3, "recapture after reset");
  check_lock_b(1, 0, "recaptured");
  fork
    drop_frame_end();
    drop_frame_end_b();
  join
  fork
    repeat (2) next_frame(report_a);
    repeat (2) next_frame_b(report_b);
  join
  if (mon_b.lock_drops != 1) tb_error($sformatf("partner dropped lock %0d times, expected once", mon_b.lock_drops));
endtask

// PULSES AROUND A START FROM STOPPED
// Reads STATUS.LOCKED and INT_STATUS.LOCK_LOST of the partner in the middle
// of its frame `index`, then clears LOCK_LOST
task automatic sample_lock_b(input int index, output bit locked, output bit lost, output bit predicted);
  longint len = frame_cycles(mon_b.current_regs);
  longint give_up = cycle + 3 * len;
  bit [31:0] status, int_status;
  locked = 0;
  lost = 0;
  predicted = 0;
  while (mon_b.starts.size() <= index && cycle < give_up) @(posedge clk);
  if (mon_b.starts.size() <= index) begin
    tb_error($sformatf("partner frame %0d not started within %0d cycles", index, 3 * len));
    return;
  end
  wait_until(mon_b.starts[index].first + len / 2);
  predicted = mon_b.locked;
  reg_read_b(AJG_REG_STATUS, status);
  reg_read_b(AJG_REG_INT_STATUS, int_status);
  reg_write_b(AJG_REG_INT_STATUS, 1 << AJG_INT_LOCK_LOST);
  locked = status[AJG_STATUS_LOCKED];
  lost = int_status[AJG_INT_LOCK_LOST];
endtask

// Stops both instances and waits until both are idle
task automatic stop_pair();
  bit [31:0] status = 0;
  reg_write_b(AJG_REG_CTRL, lock_ctrl(LOCK_SLAVE, 0));
  while (mon_b.running) @(posedge clk);
  for (int polls = 0; polls < 400 && !status[AJG_STATUS_IDLE]; polls++) reg_read_b(AJG_REG_STATUS, status);
  if (!status[AJG_STATUS_IDLE] || status[AJG_STATUS_RUNNING] || status[AJG_STATUS_LOCKED])
    tb_error($sformatf("stopped partner: STATUS 0x%08h, expected IDLE without RUNNING or LOCKED", status));
  poll_idle(400);
  reg_write(AJG_REG_INT_STATUS, 32'h7F);
  reg_write_b(AJG_REG_INT_STATUS, 32'h7F);
endtask

// One round: the partner's ENABLE write completes in W and the master's
// only pulse reaches it in W + delay
task automatic start_pulse_round(input regfile_t regs, input int delay, output bit pass);
  longint len = frame_cycles(regs);
  longint half = regs[AJG_REG_H_TOTAL/4] / 2;
  longint first_slot = regs[AJG_REG_V_ACTIVE_START/4] * half + regs[AJG_REG_H_ACTIVE_START/4] / 2;
  longint to_first_pair = slot_offset(regs, first_slot) + L_DEADLINE + D_OUT;
  longint enable_done, pulse, first, frame_end, next_first, seen_next;
  int errors = error_count;
  int index = mon_b.starts.size();
  int pulses = mon_b.pulse_cycles.size();
  int pairs = frame_starts_b.size();
  int drops = mon_b.lock_drops;
  int closed = mon_b.frames_closed;
  bit want_locked = delay == 2;
  bit want_hold = delay == 3;
  bit locked[2], lost[2], predicted[2];
  string name = $sformatf("W + %0d", delay);
  longint give_up;

  // expected outcome
  enable_done = cycle + 16 + test_rng.range(0, 63);
  pulse = enable_done + delay;
  first = enable_done + 6;
  frame_end = first + len - 4;
  next_first = want_hold ? frame_end + len + 4 : frame_end + 4;
  $display("[%0d] round %s: partner ENABLE in cycle %0d, pulse in %0d, first frame from %0d to E1 %0d, next expected in %0d",
           cycle, name, enable_done, pulse, first, frame_end, next_first);

  // The master is stopped again well inside its first frame, so it sends
  // the one pulse of its start E alone.
  fork
    begin
      apb.write_at(AJG_REG_CTRL, lock_ctrl(LOCK_MASTER, 1), pulse - 2);
      wait_until(pulse + 200);
      reg_write(AJG_REG_CTRL, lock_ctrl(LOCK_MASTER, 0));
    end
    begin
      apb_b.write_at(AJG_REG_CTRL, lock_ctrl(LOCK_SLAVE, 1), enable_done);
      sample_lock_b(index, locked[0], lost[0], predicted[0]);
    end
  join
  sample_lock_b(index + 1, locked[1], lost[1], predicted[1]);

  // partner stopped in the blanking after its second frame
  give_up = cycle + 2 * len;
  while (mon_b.frames_closed < closed + 2 && cycle < give_up) @(posedge clk);
  stop_pair();

  // lock bits
  if (predicted[0] != want_locked || predicted[1] != 0)
    tb_error($sformatf("round %s: testbench predicts LOCKED %0d then %0d, test expected %0d then 0", name, predicted[0],
                       predicted[1], want_locked));
  if (locked[0] != want_locked || locked[1] != 0)
    tb_error($sformatf("round %s: partner STATUS.LOCKED %0d in frame 0 and %0d in frame 1, expected %0d and 0", name,
                       locked[0], locked[1], want_locked));
  if (lost[0] != 0 || lost[1] != want_locked)
    tb_error($sformatf("round %s: partner INT_STATUS.LOCK_LOST %0d before E1 and %0d after, expected 0 and %0d", name,
                       lost[0], lost[1], want_locked));
  if (mon_b.lock_drops != drops + want_locked)
    tb_error($sformatf("round %s: testbench predicts %0d lock drops, expected %0d", name, mon_b.lock_drops - drops,
                       want_locked));

  // pulses seen by the partner
  if (mon_b.pulse_cycles.size() != pulses + 1 || mon_b.pulse_cycles[pulses] != pulse)
    tb_error($sformatf("round %s: partner saw %0d pulses, the first in cycle %0d, expected one in %0d", name,
                       mon_b.pulse_cycles.size() - pulses,
                       mon_b.pulse_cycles.size() > pulses ? mon_b.pulse_cycles[pulses] : -1, pulse));

  // predicted frame starts
  if (mon_b.starts.size() < index + 2) begin
    tb_error($sformatf("round %s: testbench predicts %0d partner frames, expected 2", name,
                       mon_b.starts.size() - index));
  end else begin
    if (mon_b.starts[index].first != first || mon_b.starts[index].locked != want_locked)
      tb_error($sformatf("round %s: testbench predicts frame 0 in cycle %0d, locked %0d, expected %0d, locked %0d", name,
                         mon_b.starts[index].first, mon_b.starts[index].locked, first, want_locked));
    if (mon_b.starts[index+1].first != next_first || mon_b.starts[index+1].previous_end != frame_end ||
        mon_b.starts[index+1].locked || mon_b.starts[index+1].timed_out != want_hold)
      tb_error({$sformatf("round %s: testbench predicts frame 1 in cycle %0d after E %0d, locked %0d, hold ran out %0d",
                          name, mon_b.starts[index+1].first, mon_b.starts[index+1].previous_end,
                          mon_b.starts[index+1].locked, mon_b.starts[index+1].timed_out),
                $sformatf(", expected %0d after %0d, unlocked, %0d", next_first, frame_end, want_hold)});
  end

  // first active pairs on the output
  seen_next = frame_starts_b.size() >= pairs + 2 ? frame_starts_b[pairs+1] - to_first_pair : -1;
  if (frame_starts_b.size() != pairs + 2 || frame_starts_b[pairs] != first + to_first_pair || seen_next != next_first)
    tb_error($sformatf("round %s: partner first active pairs in cycles %0d and %0d (%0d frames), expected %0d and %0d",
                       name, frame_starts_b.size() > pairs ? frame_starts_b[pairs] : -1,
                       frame_starts_b.size() > pairs + 1 ? frame_starts_b[pairs+1] : -1, frame_starts_b.size() - pairs,
                       first + to_first_pair, next_first + to_first_pair));

  pass = error_count == errors;
  $display("[%0d] round %s: expected LOCKED %0d then 0, LOCK_LOST %0d, next frame at E1 + %0d. %s %s", cycle, name,
           want_locked, want_locked, next_first - frame_end,
           $sformatf("Seen LOCKED %0d then %0d, LOCK_LOST %0d, next frame %s.", locked[0], locked[1], lost[1],
                     seen_next < 0 ? "missing" : $sformatf("at E1 + %0d", seen_next - frame_end)),
           pass ? "PASS" : $sformatf("FAIL with %0d errors", error_count - errors));
endtask

// The partner started from stopped with the master's lone pulse in each of
// the four cycles from its ENABLE write on, in an order drawn from the seed
task automatic test_lock_start_pulse(int seed);
  regfile_t regs_a, regs_b;
  int order[4] = '{0, 1, 2, 3};
  bit pass[4];
  string verdict = "";

  init_pair(seed, 1_000_000);
  pair_memory(20, 120, 30, 70);
  regs_a = pair_config(seed, LOCK_MASTER);
  regs_b = pair_config(seed, LOCK_SLAVE);
  fill_image(regs_a, 0, seed);
  program_a(regs_a);
  program_b(regs_b);
  mon.fill_allowed = 1;
  for (int i = 3; i > 0; i--) begin
    int j = test_rng.range(0, i);
    int swap = order[i];
    order[i] = order[j];
    order[j] = swap;
  end

  foreach (order[i]) start_pulse_round(regs_a, order[i], pass[order[i]]);
  mon.fill_allowed = 0;
  foreach (pass[i]) verdict = {verdict, $sformatf(" W + %0d %s", i, pass[i] ? "PASS" : "FAIL")};
  $display("[%0d] lock_start_pulse rounds:%s", cycle, verdict);
endtask

// BAND DEADLINES FROM THE READ RECORD
typedef struct {
  longint complete;  // cycle the data became complete, -1 when never
  longint deadline;
  int     slack;
  int     first_line;  // window line
  int     blocks;
  int     by_deadline;  // blocks arrived by the deadline
} band_t;

// Completion of every band of a LINEAR ARGB8888 frame at ROT 90 or 270
// from the R handshakes of the reads issued from `from` on. A band is
// complete BAND_COMPLETE cycles after its last block arrives.
function automatic void band_times(input regfile_t regs, input longint first, input longint from,
                                   output band_t bands[$]);
  longint arrival[longint];
  int src_x = regs[AJG_REG_SRC_X/4], src_y = regs[AJG_REG_SRC_Y/4];
  int src_w = regs[AJG_REG_SRC_W/4], src_h = regs[AJG_REG_SRC_H/4];
  int first_line = regs[AJG_REG_V_ACTIVE_START/4] + regs[AJG_REG_WIN_Y/4];
  longint pitch = regs[AJG_REG_PITCH/4];
  longint base = base_addr(regs);
  int count = band_of_line(regs, out_h(regs) - 1) + 1;
  bit rising = regs[AJG_REG_ROT/4][1:0] == 1 ? !regs[AJG_REG_ROT/4][AJG_ROT_MIRROR] :
               regs[AJG_REG_ROT/4][AJG_ROT_MIRROR];
  int start_coord = rising ? src_x : src_x + src_w - 1;

  foreach (snoop.beats[i])
    if (snoop.beats[i].ar_cycle >= from && !arrival.exists(snoop.beats[i].addr))
      arrival[snoop.beats[i].addr] = snoop.beats[i].r_cycle;

  bands.delete();
  for (int b = 0; b < count; b++) begin
    band_t band;
    int grid = rising ? start_coord / 16 + b : start_coord / 16 - b;
    int low = grid * 16 < src_x ? src_x : grid * 16;
    int high = grid * 16 + 15 > src_x + src_w - 1 ? src_x + src_w - 1 : grid * 16 + 15;
    longint last = -1;
    bit missing = 0;
    band.first_line = first_line_of_band(regs, b);
    band.deadline = first + window_de_offset(regs, 0, band.first_line) - L_DEADLINE;
    band.blocks = 0;
    band.by_deadline = 0;
    for (int y = src_y; y < src_y + src_h; y++)
      for (longint block = (base + y * pitch + low * 4) / 32; block <= (base + y * pitch + high * 4 + 3) / 32; block++) begin
        band.blocks++;
        if (!arrival.exists(block * 32)) missing = 1;
        else begin
          if (arrival[block*32] > last) last = arrival[block*32];
          if (arrival[block*32] + BAND_COMPLETE <= band.deadline) band.by_deadline++;
        end
      end
    band.complete = missing ? -1 : last + BAND_COMPLETE;
    band.slack = missing ? -1 : first_line + band.first_line - line_of_offset(regs, band.complete - first);
    if (!missing && band.complete > band.deadline) band.slack = -1;
    bands.push_back(band);
  end
endfunction

// Compares a frame's outcome with the band times seen on R. Returns the
// index of the first late band, or -1.
function automatic int check_bands(input regfile_t regs, input frame_report_t report, input longint first,
                                   input longint from, input string what);
  band_t bands[$];
  int late = -1;
  int min_slack = 32'h7FFF;
  band_times(regs, first, from, bands);
  foreach (bands[b]) begin
    if (late < 0 && (bands[b].complete < 0 || bands[b].complete > bands[b].deadline)) late = b;
    if (late < 0 || late == b) if (bands[b].slack < min_slack) min_slack = bands[b].slack;
  end
  for (int b = 0; b < bands.size() && b < 4; b++)
    $display("%s: band %0d from window line %0d complete in cycle %0d, deadline %0d, %0d of %0d blocks by then, %s %0d",
             what, b, bands[b].first_line, bands[b].complete, bands[b].deadline, bands[b].by_deadline, bands[b].blocks,
             "slack", bands[b].slack);
  $display("%s: %0d bands, first late band %0d, R stalls %0d, testbench MIN_SLACK %0d FIRST_SLACK %0d", what,
           bands.size(), late, snoop.stall_cycles, min_slack, bands[0].slack);
  if (late >= 0) begin
    longint last_ar = -1;
    foreach (snoop.beats[i])
      if (snoop.beats[i].ar_cycle >= from && snoop.beats[i].ar_cycle > last_ar) last_ar = snoop.beats[i].ar_cycle;
    $display("%s: last read of the frame accepted on AR in cycle %0d, %0d cycles from the deadline of band %0d", what,
             last_ar, last_ar - bands[late].deadline, late);
  end

  if (late < 0) begin
    if (snoop.stall_cycles == 0 && (report.out.fill || report.int_status[AJG_INT_UNDERFLOW]))
      tb_error($sformatf("%s: every band complete by its deadline on R, but the frame failed", what));
    if (snoop.stall_cycles == 0 && (report.min_slack != min_slack || report.first_slack != bands[0].slack))
      tb_error($sformatf("%s: MIN_SLACK %0d FIRST_SLACK %0d, expected %0d and %0d", what, report.min_slack,
                         report.first_slack, min_slack, bands[0].slack));
    if (report.min_slack > min_slack || report.first_slack > bands[0].slack)
      tb_error($sformatf("%s: MIN_SLACK %0d FIRST_SLACK %0d above the bound %0d and %0d from R", what,
                         report.min_slack, report.first_slack, min_slack, bands[0].slack));
  end else if (snoop.stall_cycles == 0 && report.first_slack != bands[0].slack) begin
    tb_error($sformatf("%s: FIRST_SLACK %0d, expected %0d", what, report.first_slack, bands[0].slack));
  end
  return late;
endfunction

// LINEAR eye frame at 90 degrees from SRC_X 15, whose band 0 is one
// column wide. The prefetch lead is `lead` lines.
function automatic regfile_t eye_linear_config(int src_x, int lead);
  regfile_t regs;
  for (int i = 0; i < REG_WORDS; i++) regs[i] = 0;
  set_source(regs, FMT_ARGB8888, 0, 1, 0, src_x, 0, 2160, 2160);
  set_timing(regs, 2200, 20, 2160, 2250, 42, 2160, 33, 50, 42 - lead, 10);
  regs[AJG_REG_BG_COLOR/4] = 30'h0000_0040;
  regs[AJG_REG_FILL_COLOR/4] = 30'h3FF0_03FF;
  regs[AJG_REG_QOS_LEVEL/4] = 12'hF84;
  regs[AJG_REG_QOS_WM/4] = 16'h0410;
  eye_cut(regs);
  return regs;
endfunction

// Lead for the LINEAR eye timing: lead plus first band height of 25 lines
function automatic int note_lead(input regfile_t regs);
  int height = 16 - band_skip(regs);
  if (height > out_h(regs)) height = out_h(regs);
  return 25 - height > 16 ? 25 - height : 16;
endfunction

task automatic test_eye_x15(int seed, bit short_lead);
  regfile_t regs, next_regs;
  frame_report_t report;
  longint first, from;
  bit [31:0] count;
  int lead, late, underflows;

  if (MAX_LINE < 2160) begin
    tb_error($sformatf("eye tests need MAX_LINE 2160, built with %0d", MAX_LINE));
    return;
  end
  init_bench(seed, 8_500_000);
  mem.lat_min = 200;
  mem.lat_max = 700;
  mem.steal_pct = 60;
  mem.arready_pct = 100;
  regs = eye_linear_config(15, 16);
  lead = note_lead(regs);
  if (!short_lead) regs = eye_linear_config(15, lead);
  fill_image(regs, 0, seed);
  $display("eye: SRC_X 15, LINEAR, first band %0d line(s), prefetch lead %0d lines (%0d by the programming note)",
           16 - band_skip(regs), 42 - regs[AJG_REG_PREFETCH_LINE/4], lead);
  $display("eye: latency %0d to %0d, %0d%% of R cycles stolen", mem.lat_min, mem.lat_max, mem.steal_pct);
  snoop.clear();
  snoop.recording = 1;
  mon.fill_allowed = short_lead;
  start_block(regs);
  frame_start(0, first);
  from = first + line_offset(regs, regs[AJG_REG_PREFETCH_LINE/4]);

  // the frame after the short lead gets the lead of the note
  if (short_lead) begin
    next_regs = eye_linear_config(15, lead);
    wait_until(latch_cycle_of(first) + 100);
    reg_write(AJG_REG_PREFETCH_LINE, next_regs[AJG_REG_PREFETCH_LINE/4]);
    reg_write(AJG_REG_COMMIT, 1);
  end

  next_frame(report, short_lead);
  $display("eye result: MIN_SLACK %0d lines, FIRST_SLACK %0d lines, delay %0d to %0d cycles, %0d reads, peak %0d outstanding",
           report.min_slack, report.first_slack, report.out.delay_min, report.out.delay_max, mem.bursts_seen,
           mem.max_total);
  late = check_bands(regs, report, first, from, "eye frame 0");
  snoop.recording = 0;
  underflows = 0;
  if (!short_lead) begin
    if (report.int_status[AJG_INT_UNDERFLOW] || report.out.fill) tb_error("eye frame: underflow with the lead of the note");
  end else if (report.out.fill || report.int_status[AJG_INT_UNDERFLOW]) begin
    int want_y = regs[AJG_REG_WIN_Y/4] + first_line_of_band(regs, late < 0 ? 0 : late);
    int fill_band = band_of_line(regs, report.out.fill_y - regs[AJG_REG_WIN_Y/4]);
    underflows = 1;
    $display("eye: frame failed, fill from (%0d, %0d) in band %0d", report.out.fill_x, report.out.fill_y, fill_band);
    if (!report.out.fill || report.out.fill_x != regs[AJG_REG_WIN_X/4] ||
        report.out.fill_y != regs[AJG_REG_WIN_Y/4] + first_line_of_band(regs, fill_band))
      tb_error($sformatf("short lead: fill from (%0d, %0d), not from the first window slot of a band",
                         report.out.fill ? report.out.fill_x : -1, report.out.fill ? report.out.fill_y : -1));
    if (late < 0 && snoop.stall_cycles == 0)
      tb_error("short lead: the frame failed with every band complete by its deadline on R");
    else if (late >= 0 && (snoop.stall_cycles == 0 ? fill_band != late : fill_band > late))
      tb_error($sformatf("short lead: fill from band %0d, band %0d was the first late on R (fill from line %0d)",
                         fill_band, late, want_y));
    if (!report.int_status[AJG_INT_UNDERFLOW] || report.int_status[AJG_INT_AXI_ERROR] ||
        !report.status[AJG_STATUS_FRAME_FAILED])
      tb_error($sformatf("short lead: INT_STATUS 0x%02h STATUS 0x%08h, expected UNDERFLOW and FRAME_FAILED",
                         report.int_status, report.status));
    if (report.min_slack != -1)
      tb_error($sformatf("short lead: MIN_SLACK %0d, expected -1", report.min_slack));
    reg_write(AJG_REG_INT_STATUS, 1 << AJG_INT_UNDERFLOW);
  end else begin
    $display("eye: short lead met every deadline");
  end
  reg_read(AJG_REG_UNDERFLOW_COUNT, count);
  if (count[15:0] != underflows) tb_error($sformatf("UNDERFLOW_COUNT %0d, expected %0d", count[15:0], underflows));

  if (short_lead) begin
    mon.fill_allowed = 0;
    frame_start(1, first);
    snoop.clear();
    snoop.recording = 1;
    from = first + line_offset(next_regs, next_regs[AJG_REG_PREFETCH_LINE/4]);
    next_frame(report);
    $display("eye result, frame 1 with a %0d-line lead: MIN_SLACK %0d FIRST_SLACK %0d", lead, report.min_slack,
             report.first_slack);
    void'(check_bands(next_regs, report, first, from, "eye frame 1"));
    snoop.recording = 0;
    if (report.int_status[AJG_INT_UNDERFLOW]) tb_error("eye frame 1: INT_STATUS.UNDERFLOW set");
    reg_read(AJG_REG_UNDERFLOW_COUNT, count);
    if (count[15:0] != underflows)
      tb_error($sformatf("UNDERFLOW_COUNT %0d after the clean frame, expected %0d", count[15:0], underflows));
  end
endtask

// Active area on the frame's last line, latch on line 1, and commits of
// BG_COLOR, WIN_X and BUF_SEL between frames
task automatic test_active_last_line(int seed);
  regfile_t regs[3];
  frame_report_t report;
  longint first, latch;
  int nums[2] = '{1, 2};
  int dens[2] = '{1, 3};
  int cadence = seed % 2;

  init_bench(seed, 600_000);
  mem.lat_min = 20;
  mem.lat_max = 80;
  mem.steal_pct = 20;
  for (int i = 0; i < 3; i++) begin
    regs[i] = small_config(FMT_ARGB8888, (seed / 2) % 2, 1, 0);
    set_timing(regs[i], 160, 16, 144, 80, 24, 56, nums[cadence], dens[cadence], 24, 1);
    regs[i][AJG_REG_WIN_Y/4] = 16;
  end
  regs[0][AJG_REG_WIN_X/4] = 20;
  regs[1][AJG_REG_WIN_X/4] = 80;
  regs[1][AJG_REG_BG_COLOR/4] = 30'h1551_5A5A;
  regs[1][AJG_REG_CTRL/4] = ctrl_value(0, 1);
  regs[2][AJG_REG_WIN_X/4] = 0;
  regs[2][AJG_REG_BG_COLOR/4] = 30'h2AAE_A5A5;
  fill_image(regs[0], 0, seed);
  fill_image(regs[1], 1, seed + 1000);
  $display("active_last_line: H_TOTAL 160, active 16 + 144, V_TOTAL 80, active 24 + 56, cadence %0d/%0d, %s",
           nums[cadence], dens[cadence], regs[0][AJG_REG_LAYOUT/4] ? "TILE32" : "LINEAR");
  start_block(regs[0]);

  // frame 1 settings committed early in frame 0
  frame_start(0, first);
  wait_until(latch_cycle_of(first) + 10);
  reg_write(AJG_REG_BG_COLOR, regs[1][AJG_REG_BG_COLOR/4]);
  reg_write(AJG_REG_WIN_X, regs[1][AJG_REG_WIN_X/4]);
  reg_write(AJG_REG_CTRL, ctrl_value(1, 1));
  reg_write(AJG_REG_COMMIT, 1);
  next_frame(report);

  // frame 2 settings written in frame 1, committed in the cycle before its latch
  frame_start(1, first);
  wait_until(latch_cycle_of(first) + 2);
  if (active_regs[AJG_REG_WIN_X/4] != regs[1][AJG_REG_WIN_X/4]) tb_error("frame 1 settings not active");
  reg_write(AJG_REG_BG_COLOR, regs[2][AJG_REG_BG_COLOR/4]);
  reg_write(AJG_REG_WIN_X, regs[2][AJG_REG_WIN_X/4]);
  reg_write(AJG_REG_CTRL, ctrl_value(1, 0));
  next_frame(report);
  if (report.out.crc_seen != report.out.crc_model) tb_error("frame 1 CRC differs from the model");
  frame_start(2, first);
  latch = latch_cycle_of(first);
  apb.write_at(AJG_REG_COMMIT, 1, latch - 1);
  next_frame(report);
  if (active_regs[AJG_REG_WIN_X/4] != 0 || active_regs[AJG_REG_CTRL/4][AJG_CTRL_BUF_SEL])
    tb_error("frame 2 settings not active");
  next_frame(report);
endtask

// New timing committed while the generator is stopped, after reset and
// after a disable, then ENABLE
task automatic check_first_frame(input regfile_t regs, input longint enable_cycle, string what);
  longint len = frame_cycles(regs);
  int pulses = lock_pulses_a.size();
  while (lock_pulses_a.size() < pulses + 2) @(posedge clk);
  $display("[%0d] %s: H_TOTAL %0d cadence %0d/%0d, pulses in cycles %0d and %0d, frame %0d cycles", cycle, what,
           regs[AJG_REG_H_TOTAL/4], regs[AJG_REG_CADENCE_NUM/4], regs[AJG_REG_CADENCE_DEN/4], lock_pulses_a[pulses],
           lock_pulses_a[pulses+1], len);
  if (lock_pulses_a[pulses] != enable_cycle + 2 || lock_pulses_a[pulses+1] - lock_pulses_a[pulses] != len)
    tb_error($sformatf("%s: pulses in cycles %0d and %0d, expected %0d and %0d", what, lock_pulses_a[pulses],
                       lock_pulses_a[pulses+1], enable_cycle + 2, enable_cycle + 2 + len));
endtask

function automatic regfile_t timing_variant(input regfile_t base, input int h_total, int num, int den);
  regfile_t regs = base;
  regs[AJG_REG_H_TOTAL/4] = h_total;
  regs[AJG_REG_CADENCE_NUM/4] = num;
  regs[AJG_REG_CADENCE_DEN/4] = den;
  return regs;
endfunction

// Clears ENABLE once the last pair of a frame has left, before its end
task automatic stop_in_blanking(string what);
  int target = mon.frames_closed + 1;
  while (mon.frames_closed < target) @(posedge clk);
  reg_write(AJG_REG_CTRL, ctrl_value(0, 0));
  $display("[%0d] %s: ENABLE cleared after the last active line", cycle, what);
endtask

// Waits for the generator to stop and clears the FRAME_END of its last frame
task automatic wait_stopped();
  while (mon.running) @(posedge clk);
  wait_cycles(4);
  reg_write(AJG_REG_INT_STATUS, 1 << AJG_INT_FRAME_END);
endtask

task automatic test_commit_while_stopped(int seed);
  regfile_t base, regs[4];
  frame_report_t report;
  bit [31:0] status;

  init_bench(seed, 900_000);
  mem.lat_min = 20;
  mem.lat_max = 100;
  mem.steal_pct = 20;
  base = small_config(FMT_ARGB8888, seed % 2, 1, 0);
  regs[0] = timing_variant(base, 256, 3, 5);
  regs[1] = timing_variant(base, 288, 2, 3);
  regs[2] = timing_variant(base, 352, 3, 4);
  regs[3] = timing_variant(base, 192, 1, 3);
  fill_image(base, 0, seed);

  // after reset: two commits while stopped, the second one counts
  program_regs(regs[0]);
  reg_write(AJG_REG_CTRL, 0);
  commit_expect(1, "first commit after reset");
  program_regs(regs[1]);
  commit_expect(1, "second commit after reset");
  reg_expect(AJG_REG_STATUS, 32'h4A, 32'h08, "stopped after reset");
  wait_cycles(test_rng.range(1, 50));
  reg_write(AJG_REG_CTRL, ctrl_value(1, 0));
  fork
    check_first_frame(regs[1], apb.last_done, "after reset");
    clean_frames(2);
  join

  // after a disable
  stop_in_blanking("first stop");
  wait_stopped();
  poll_idle(400);
  reg_expect(AJG_REG_STATUS, 32'h4A, 32'h08, "stopped");
  program_regs(regs[2]);
  commit_expect(1, "commit after a disable");
  reg_expect(AJG_REG_STATUS, 32'h02, 32'h00, "applied while stopped");
  wait_cycles(test_rng.range(1, 50));
  reg_write(AJG_REG_CTRL, ctrl_value(1, 0));
  fork
    check_first_frame(regs[2], apb.last_done, "after a disable");
    clean_frames(2);
  join

  // committed while the last frame still runs, applied once RUNNING falls
  stop_in_blanking("second stop");
  program_regs(regs[3]);
  commit_expect(1, "commit while stopping");
  reg_expect(AJG_REG_STATUS, 32'h42, 32'h42, "pending while the last frame runs");
  wait_stopped();
  poll_idle(400);
  reg_expect(AJG_REG_STATUS, 32'h4A, 32'h08, "applied once stopped");
  reg_write(AJG_REG_CTRL, ctrl_value(1, 0));
  fork
    check_first_frame(regs[3], apb.last_done, "after a commit while stopping");
    clean_frames(2);
  join
endtask

// Accesses in the first cycle after the reset ends, in mid-traffic
task automatic reset_with_access(bit write_first, int offset, bit [31:0] value, output bit [31:0] data);
  longint release_cycle;
  logic [31:0] rdata;
  for (int i = 0; i < 20000 && mem.total_outstanding < 4; i++) @(posedge clk);
  if (mem.total_outstanding == 0) tb_error("no read outstanding at reset");
  $display("[%0d] reset with %0d reads outstanding", cycle, mem.total_outstanding);
  rst_n <= 0;
  wait_cycles(3);
  release_cycle = cycle + 3;
  fork
    apb.transfer(write_first, 12'(offset), value, 4'hF, 0, 16, rdata);
    begin
      wait_until(release_cycle - 1);
      rst_n <= 1;
      quiet_until = release_cycle + 2;
      frames_at_reset = mon.frames_closed;
    end
  join
  if (apb.last_done != release_cycle + 2)
    tb_error($sformatf("APB %s through reset completed in cycle %0d, expected %0d", write_first ? "write" : "read",
                       apb.last_done, release_cycle + 2));
  data = rdata;
endtask

task automatic test_reset_first_access(int seed);
  regfile_t regs;
  frame_report_t report;
  longint first, done;
  bit [31:0] data;

  init_bench(seed, 500_000);
  mem.lat_min = 40;
  mem.lat_max = 200;
  mem.steal_pct = 30;
  regs = small_config(FMT_ARGB8888, seed % 2, 1, 0);
  fill_image(regs, 0, seed);
  start_block(regs);
  next_frame(report);

  // write of ENABLE completing in the first cycle, then a read back to back
  frame_start(1, first);
  wait_until(first + window_de_offset(active_regs, 0, 20) + test_rng.range(0, 400));
  reset_with_access(1, AJG_REG_CTRL, ctrl_value(1, 0), data);
  done = apb.last_done;
  reg_read(AJG_REG_CTRL, data);
  if (apb.last_done != done + 2) tb_error($sformatf("read after the first write completed in cycle %0d", apb.last_done));
  if (data !== ctrl_value(1, 0)) tb_error($sformatf("CTRL 0x%08h after a write in the first cycle, expected 0x1", data));
  reg_read(AJG_REG_STATUS, data);
  if (data !== 32'h8) tb_error($sformatf("STATUS 0x%08h with ENABLE set and no commit, expected 0x8", data));
  wait_cycles(100);
  reg_expect(AJG_REG_STATUS, 32'hFFFF_FFFF, 32'h8, "no start before a commit");
  program_regs(regs);
  commit_expect(1, "commit with ENABLE already set");
  clean_frames(1);

  // read in the first cycle, then a write and its read back
  frame_start(mon.frames_started, first);
  wait_until(first + line_offset(active_regs, active_regs[AJG_REG_PREFETCH_LINE/4]) + test_rng.range(20, 200));
  reset_with_access(0, AJG_REG_STATUS, 0, data);
  if (data !== 32'h8) tb_error($sformatf("STATUS read in the first cycle 0x%08h, expected 0x8", data));
  done = apb.last_done;
  reg_write(AJG_REG_INT_ENABLE, 1 << AJG_INT_FRAME_END);
  if (apb.last_done != done + 2) tb_error($sformatf("write after the first read completed in cycle %0d", apb.last_done));
  reg_expect(AJG_REG_INT_ENABLE, 32'hFFFF_FFFF, 1 << AJG_INT_FRAME_END, "INT_ENABLE after reset");
  program_regs(regs);
  reg_write(AJG_REG_CTRL, 0);
  commit_expect(1, "restart");
  irq_rises.delete();
  reg_write(AJG_REG_CTRL, ctrl_value(1, 0));
  next_frame(report);
  if (irq_rises.size() == 0) tb_error("no FRAME_END interrupt with the INT_ENABLE written after reset");
  clean_frames(1);
endtask

// REGISTER RESET VALUES
// COLOR_DATA is left out, because its read returns a table entry and steps
// COLOR_INDEX, and the tables are not reset.
task automatic check_reset_values(string what);
  for (int offset = 0; offset <= AJG_REG_OVL_HDR_PITCH; offset += 4) begin
    bit [31:0] want;
    if (!is_mapped(offset) || offset == AJG_REG_COLOR_DATA) continue;
    case (offset)
      AJG_REG_ID: want = {AJG_ID_MAGIC, AJG_ID_VERSION};
      AJG_REG_CAPS: want = caps_value();
      AJG_REG_STATUS: want = 1 << AJG_STATUS_IDLE;
      default: want = 0;
    endcase
    reg_expect(offset, 32'hFFFF_FFFF, want, what);
  end
endtask

function automatic bit [31:0] writable_mask(int offset);
  case (offset)
    AJG_REG_COLOR_TABLE: return COLOR_TABLE_MASK;
    AJG_REG_COLOR_INDEX: return COLOR_INDEX_MASK;
    AJG_REG_COLOR_DATA_B: return COLOR_DATA_B_MASK;
    AJG_REG_COLOR_DATA: return 32'h0;
    default: return rw_mask(offset);
  endcase
endfunction

// Reset values from the random start state, and again after a reset in
// mid-traffic that meets every writable bit set, a rejected commit, an AXI
// error, an underflow and a frame count off zero. A read of SRC_W spans
// that reset.
task automatic test_register_reset(int seed);
  regfile_t regs;
  frame_report_t report;
  longint first, deadline, addr, blocks[$];
  bit [31:0] data;
  int column, row;

  init_bench(seed, 600_000);
  mem.lat_min = 40;
  mem.lat_max = 200;
  mem.steal_pct = 30;
  check_reset_values("after the first reset");

  regs = small_config(FMT_ARGB8888, seed % 2, 1, 0);
  regs[AJG_REG_CTRL/4][AJG_CTRL_BUF_SEL] = 1;
  fill_image(regs, 1, seed);
  start_block(regs);
  next_frame(report);

  // SLVERR in band 1
  column = regs[AJG_REG_SRC_X/4] / 16 * 16 + 16;
  row = regs[AJG_REG_SRC_Y/4] + regs[AJG_REG_SRC_H/4] / 2;
  addr = element_address(regs, column, row) / 32 * 32;
  frame_start(1, first);
  mem.err_ranges.push_back('{addr, addr + 32, RESP_SLVERR});
  mon.fill_allowed = 1;
  next_frame(report, 1);
  mem.err_ranges.delete();
  if (!report.int_status[AJG_INT_AXI_ERROR])
    tb_error($sformatf("register_reset: INT_STATUS 0x%02h after the SLVERR", report.int_status));

  // band 0 held past its deadline
  band0_blocks(regs, blocks);
  frame_start(2, first);
  deadline = first + window_de_offset(active_regs, 0, 0) - L_DEADLINE;
  mem.watch_blocks(blocks, deadline + test_rng.range(20, 200));
  next_frame(report, 1);
  if (!report.int_status[AJG_INT_UNDERFLOW])
    tb_error($sformatf("register_reset: INT_STATUS 0x%02h after the held band", report.int_status));
  mon.fill_allowed = 0;

  // every writable bit set and a rejected commit, ENABLE kept
  frame_start(3, first);
  for (int offset = 0; offset <= AJG_REG_OVL_HDR_PITCH; offset += 4)
    if (writable_mask(offset) != 0) reg_write(offset, 32'hFFFF_FFFF);
  commit_expect(0, "register_reset: all ones");
  // OVL_EN is kept unseen without the overlay
  for (int offset = 0; offset <= AJG_REG_OVL_HDR_PITCH; offset += 4)
    if (writable_mask(offset) != 0)
      reg_expect(offset, 32'hFFFF_FFFF, offset == AJG_REG_OVL_CTRL && !overlay_built ? 0 : writable_mask(offset),
                 "all ones before the reset");
  foreach (STATUS_OFF_ZERO[i]) begin
    reg_read(STATUS_OFF_ZERO[i], data);
    if (data == 0 || (STATUS_OFF_ZERO[i] == AJG_REG_STATUS && data == 1 << AJG_STATUS_IDLE))
      tb_error($sformatf("register_reset: register 0x%03h reads 0x%08h before the reset", STATUS_OFF_ZERO[i], data));
  end

  wait_until(first + window_de_offset(active_regs, 30, 12) + test_rng.range(0, 400));
  reset_with_access(0, AJG_REG_SRC_W, 0, data);
  if (data !== 0) tb_error($sformatf("SRC_W read through the reset returned 0x%08h, expected 0", data));
  check_reset_values("after a reset in mid-traffic");

  start_block(regs);
  clean_frames(1);
endtask

// OUTPUT HEIGHT LIMIT
// The crop turned by rot with an OUT_H of `height`, and the active area and
// frame grown to hold it, so that no other check fails
function automatic regfile_t tall_config(input regfile_t regs, input int rot, input int height);
  int width = out_w(regs);
  int v_active = regs[AJG_REG_WIN_Y/4] + height;
  set_source(regs, regs[AJG_REG_FMT/4], regs[AJG_REG_LAYOUT/4][0], rot, 0, 0, 0, rot % 2 ? height : width,
             rot % 2 ? width : height);
  regs[AJG_REG_V_ACTIVE/4] = v_active;
  regs[AJG_REG_V_TOTAL/4] = regs[AJG_REG_V_ACTIVE_START/4] + v_active + 8;
  return regs;
endfunction

// OUT_H at the limit and one past it, turned and not, while stopped
task automatic commit_height_limit(input regfile_t good);
  regfile_t regs;
  for (int turned = 0; turned < 2; turned++) begin
    int rot = 2 * test_rng.range(0, 1) + turned;
    for (int height = OUT_H_LIMIT; height <= OUT_H_LIMIT + 1; height++) begin
      string what = $sformatf("OUT_H %0d at %0d degrees", height, 90 * rot);
      bit accept = height <= OUT_H_LIMIT;
      regs = tall_config(good, rot, height);
      program_regs(regs);
      reg_write(AJG_REG_CTRL, regs[AJG_REG_CTRL/4]);
      commit_expect(accept, what);
      if (mon.last_cause != (accept ? cause_t'(0) : cause_t'(1 << AJG_CHECK_OUT_H_MAX)))
        tb_error($sformatf("%s: testbench predicts cause 0x%03h", what, mon.last_cause));
      reg_expect(AJG_REG_INT_STATUS, 1 << AJG_INT_COMMIT_REJECT, accept ? 0 : 1 << AJG_INT_COMMIT_REJECT, what);
      reg_write(AJG_REG_INT_STATUS, 1 << AJG_INT_COMMIT_REJECT);
    end
  end

  // the small crop again, so the next commit replaces no tall copy
  program_regs(good);
  reg_write(AJG_REG_CTRL, good[AJG_REG_CTRL/4]);
  commit_expect(1, "small crop after the height checks");
endtask

// OLD-FRAME ERRORS
localparam int CURRENT_LATENCY = 400;  // error read of a failing frame, so the next read of its band is issued first
localparam bit [31:0] ERR_INFO_LOOSE = ERR_INFO_KEPT | (1 << AJG_ERR_OLD_FRAME);  // may outlive VALID

// Blocks of one band of the crop at ROT 90 without mirror
function automatic void band_blocks(const ref regfile_t regs, input int band, ref longint blocks[$]);
  int src_x = regs[AJG_REG_SRC_X/4], src_y = regs[AJG_REG_SRC_Y/4];
  int last_x = src_x + regs[AJG_REG_SRC_W/4] - 1;
  int low = src_x / 16 * 16 + band * 16;
  int high = low + 15 < last_x ? low + 15 : last_x;
  bit seen[longint];
  if (low < src_x) low = src_x;
  blocks.delete();
  for (int y = src_y; y < src_y + regs[AJG_REG_SRC_H/4]; y++)
    for (int x = low; x <= high; x++) begin
      longint block = element_address(regs, x, y) / 32 * 32;
      if (!seen.exists(block)) begin
        seen[block] = 1;
        blocks.push_back(block);
      end
    end
endfunction

// The failed frame: fill from the first window slot of `band`, FRAME_FAILED,
// AXI_ERROR or UNDERFLOW, and UNDERFLOW_COUNT
task automatic check_failed_frame(input regfile_t regs, input frame_report_t report, input int index,
                                  input int band, input bit by_error, input bit [31:0] underflows);
  int want_y = regs[AJG_REG_WIN_Y/4] + first_line_of_band(regs, band);
  string what = $sformatf("frame %0d", index);
  if (!report.out.fill || report.out.fill_x != regs[AJG_REG_WIN_X/4] || report.out.fill_y != want_y)
    tb_error($sformatf("%s: fill from (%0d, %0d), expected from (%0d, %0d)", what,
                       report.out.fill ? report.out.fill_x : -1, report.out.fill ? report.out.fill_y : -1,
                       regs[AJG_REG_WIN_X/4], want_y));
  if (!report.status[AJG_STATUS_FRAME_FAILED]) tb_error($sformatf("%s: STATUS.FRAME_FAILED clear", what));
  if (report.int_status[AJG_INT_AXI_ERROR] != by_error || report.int_status[AJG_INT_UNDERFLOW] == by_error)
    tb_error($sformatf("%s: INT_STATUS 0x%02h, expected AXI_ERROR %0d UNDERFLOW %0d", what, report.int_status,
                       by_error, !by_error));
  reg_expect(AJG_REG_UNDERFLOW_COUNT, 32'hFFFF, underflows + !by_error, $sformatf("%s UNDERFLOW_COUNT", what));
endtask

// Waits for the first beat of the picked read `held` from frame `index`,
// which must come after the prefetch of the next frame, then checks the
// error capture and that the next frame is clean. info and addr carry the
// expected ERR_INFO and ERR_ADDR from round to round.
task automatic check_old_error(input int index, input int held, input int band, input longint next_first,
                               input longint prefetch, input bit [31:0] underflows, inout bit [31:0] info,
                               inout longint addr);
  frame_report_t report;
  longint first, beat;
  int resp = mem.traps[held].resp;
  string what = $sformatf("frame %0d", index);

  while (mem.traps[held].first_beat < 0 && cycle < prefetch + 8000) @(posedge clk);
  beat = mem.traps[held].first_beat;
  if (beat < 0) begin
    tb_error($sformatf("%s: held read never returned", what));
    return;
  end
  frame_start(index + 1, first);
  if (first != next_first)
    tb_error($sformatf("frame %0d starts in cycle %0d, expected %0d", index + 1, first, next_first));
  $display("%s: old %s beat of 0x%010h in cycle %0d, requested in %0d, accepted in %0d, prefetch of frame %0d in %0d",
           what, resp == RESP_DECERR ? "DECERR" : "SLVERR", mem.traps[held].addr, beat, mem.traps[held].request,
           mem.traps[held].accepted, index + 1, prefetch);
  if (mem.traps[held].request >= next_first || beat < prefetch)
    tb_error($sformatf("%s: held read requested in cycle %0d and returned in %0d, not an old read after prefetch",
                       what, mem.traps[held].request, beat));
  foreach (mem.err_log[i])
    if (mem.err_log[i].cycle >= next_first && mem.err_log[i].request >= next_first)
      tb_error($sformatf("%s: error beat in cycle %0d on a read of frame %0d (requested in %0d)", what,
                         mem.err_log[i].cycle, index + 1, mem.err_log[i].request));

  wait_until(beat + 32);
  reg_expect(AJG_REG_INT_STATUS, 1 << AJG_INT_AXI_ERROR, 1 << AJG_INT_AXI_ERROR,
             $sformatf("%s old error AXI_ERROR", what));
  if (irq_rises.size() == 0 || irq_rises[0] <= beat) tb_error($sformatf("%s: no interrupt after the old error beat", what));
  if (!info[AJG_ERR_VALID]) begin
    info = (1 << AJG_ERR_VALID) | (1 << AJG_ERR_OLD_FRAME) | (band << AJG_ERR_BAND_LSB) | resp;
    addr = mem.traps[held].addr;
  end
  reg_expect(AJG_REG_ERR_INFO, 32'hFFFF_FFFF, info, $sformatf("%s old error ERR_INFO", what));
  reg_expect(AJG_REG_ERR_ADDR_LO, 32'hFFFF_FFFF, addr[31:0], $sformatf("%s old error ERR_ADDR_LO", what));
  reg_expect(AJG_REG_ERR_ADDR_HI, 32'hFFFF_FFFF, 32'(addr[39:32]), $sformatf("%s old error ERR_ADDR_HI", what));
  reg_expect(AJG_REG_STATUS, 1 << AJG_STATUS_FRAME_FAILED, 1 << AJG_STATUS_FRAME_FAILED,
             $sformatf("%s FRAME_FAILED", what));
  reg_write(AJG_REG_INT_STATUS, 1 << AJG_INT_AXI_ERROR);

  // the next frame, untouched
  next_frame(report);
  if (report.int_status[AJG_INT_UNDERFLOW] || report.int_status[AJG_INT_AXI_ERROR])
    tb_error($sformatf("frame %0d: INT_STATUS 0x%02h after an old error", index + 1, report.int_status));
  if (report.min_slack < 0) tb_error($sformatf("frame %0d: MIN_SLACK %0d", index + 1, report.min_slack));
  reg_expect(AJG_REG_UNDERFLOW_COUNT, 32'hFFFF, underflows, $sformatf("frame %0d UNDERFLOW_COUNT", index + 1));
  reg_expect(AJG_REG_ERR_INFO, 32'hFFFF_FFFF, info, $sformatf("frame %0d ERR_INFO", index + 1));
endtask

// One frame that fails at `band` with a read of that band held into the
// next frame, where it returns old_resp after the prefetch. With an error
// in current_resp the frame fails on the band's middle block and the held
// read is the next read of the band. With OKAY the held read is the middle
// block, and the band is late.
task automatic old_read_round(input regfile_t regs, input int index, input int band, input int current_resp,
                              input int old_resp, input bit clear_before, input bit clear_after,
                              inout bit [31:0] info, inout longint addr);
  frame_report_t report;
  longint first, next_first, prefetch, middle, blocks[$], picked[$];
  bit [31:0] underflows;
  int current = -1, held;
  bit by_error = current_resp != RESP_OKAY;
  string what = $sformatf("frame %0d", index);

  reg_read(AJG_REG_UNDERFLOW_COUNT, underflows);
  if (clear_before) begin
    reg_write(AJG_REG_ERR_INFO, 1 << AJG_ERR_VALID);
    info[AJG_ERR_VALID] = 0;
  end

  // picked reads
  frame_start(index, first);
  next_first = first + frame_cycles(active_regs);
  prefetch = next_first + line_offset(active_regs, active_regs[AJG_REG_PREFETCH_LINE/4]);
  band_blocks(regs, band, blocks);
  middle = element_address(regs, regs[AJG_REG_SRC_X/4] / 16 * 16 + band * 16,
                           regs[AJG_REG_SRC_Y/4] + regs[AJG_REG_SRC_H/4] / 2) / 32 * 32;
  mem.clear_traps();
  picked.push_back(middle);
  if (by_error) begin
    current = mem.add_trap(picked, current_resp, -1, CURRENT_LATENCY);
    picked.delete();
    foreach (blocks[i]) if (blocks[i] != middle) picked.push_back(blocks[i]);
  end
  held = mem.add_trap(picked, old_resp, prefetch + test_rng.range(40, 300));

  // the failing frame
  mon.fill_allowed = 1;
  next_frame(report, 1);
  if (!mem.traps[held].matched || (by_error && !mem.traps[current].matched)) begin
    tb_error($sformatf("%s: no read of band %0d was picked", what, band));
    return;
  end
  if (by_error) begin
    $display("%s: error read 0x%010h accepted in cycle %0d, first beat in %0d", what, mem.traps[current].addr,
             mem.traps[current].accepted, mem.traps[current].first_beat);
    if (mem.traps[held].accepted > mem.traps[current].first_beat)
      tb_error($sformatf("%s: held read accepted in cycle %0d, after the error beat", what,
                         mem.traps[held].accepted));
  end
  check_failed_frame(regs, report, index, band, by_error, underflows);
  if (mem.traps[held].first_beat >= 0)
    tb_error($sformatf("%s: held read returned in cycle %0d, before its release", what, mem.traps[held].first_beat));
  if (by_error && !info[AJG_ERR_VALID]) begin
    info = (1 << AJG_ERR_VALID) | (band << AJG_ERR_BAND_LSB) | current_resp;
    addr = mem.traps[current].addr;
  end
  reg_expect(AJG_REG_ERR_INFO, info[AJG_ERR_VALID] ? 32'hFFFF_FFFF : ~ERR_INFO_LOOSE, info,
             $sformatf("%s ERR_INFO", what));
  if (info[AJG_ERR_VALID]) begin
    reg_expect(AJG_REG_ERR_ADDR_LO, 32'hFFFF_FFFF, addr[31:0], $sformatf("%s ERR_ADDR_LO", what));
    reg_expect(AJG_REG_ERR_ADDR_HI, 32'hFFFF_FFFF, 32'(addr[39:32]), $sformatf("%s ERR_ADDR_HI", what));
  end
  if (clear_after) begin
    reg_write(AJG_REG_ERR_INFO, 1 << AJG_ERR_VALID);
    info[AJG_ERR_VALID] = 0;
    reg_expect(AJG_REG_ERR_INFO, ~ERR_INFO_LOOSE, 0, $sformatf("%s ERR_INFO.VALID cleared", what));
  end
  reg_write(AJG_REG_INT_STATUS, 32'h7F);
  mon.fill_allowed = 0;
  irq_rises.delete();

  check_old_error(index, held, band, next_first, prefetch, underflows + !by_error, info, addr);
endtask

// One frame late because ARREADY is held low from a read of `band` on AR
// until after the next frame's prefetch. That read, waiting on AR in the
// next frame's first cycle, returns old_resp.
task automatic waiting_read_round(input regfile_t regs, input int index, input int band, input int old_resp,
                                  inout bit [31:0] info, inout longint addr);
  frame_report_t report;
  longint first, next_first, prefetch, release_at, waiting[$];
  bit [31:0] underflows;
  int held;
  string what = $sformatf("frame %0d", index);

  reg_read(AJG_REG_UNDERFLOW_COUNT, underflows);
  frame_start(index, first);
  next_first = first + frame_cycles(active_regs);
  prefetch = next_first + line_offset(active_regs, active_regs[AJG_REG_PREFETCH_LINE/4]);
  release_at = prefetch + test_rng.range(40, 300);
  mem.clear_traps();
  mon.fill_allowed = 1;

  // AR held from the first read of the band
  while (!(axi_arvalid === 1'b1 && beat_band(regs, axi_araddr) == band) && cycle < next_first) @(posedge clk);
  mem.arready_hold = 1;
  wait_cycles(2);
  if (axi_arvalid !== 1'b1 || beat_band(regs, axi_araddr) != band) begin
    tb_error($sformatf("%s: no read of band %0d waiting on AR", what, band));
    mem.arready_hold = 0;
    return;
  end
  for (int beat = 0; beat <= axi_arlen; beat++) waiting.push_back(axi_araddr + 32 * beat);
  held = mem.add_trap(waiting, old_resp, -1);
  $display("%s: read 0x%010h waits on AR from cycle %0d to %0d", what, axi_araddr, cycle, release_at);
  fork
    begin
      wait_until(release_at);
      mem.arready_hold = 0;
    end
  join_none

  next_frame(report, 1);
  check_failed_frame(regs, report, index, band, 0, underflows);
  if (mem.traps[held].matched) tb_error($sformatf("%s: waiting read accepted in cycle %0d, before the release", what,
                                                  mem.traps[held].accepted));
  reg_expect(AJG_REG_ERR_INFO, info[AJG_ERR_VALID] ? 32'hFFFF_FFFF : ~ERR_INFO_LOOSE, info,
             $sformatf("%s ERR_INFO", what));
  reg_write(AJG_REG_INT_STATUS, 32'h7F);
  mon.fill_allowed = 0;
  irq_rises.delete();

  check_old_error(index, held, band, next_first, prefetch, underflows + 1, info, addr);
endtask

// Frame 1 late at band 2 on a read that returns SLVERR after the prefetch of
// frame 2, the first error since reset. Frame 3 fails on a SLVERR while VALID
// is still set, VALID is cleared, and a held read of it returns DECERR in
// frame 4. Frame 5 fails on a DECERR captured afresh, and its held read
// returns SLVERR in frame 6 while VALID is set. Frame 7 is late at band 2
// with a read waiting on AR into frame 8, where it returns DECERR after
// VALID was cleared.
task automatic test_axi_error_old_frame(int seed);
  regfile_t regs;
  frame_report_t report;
  bit [31:0] info = 0;
  longint addr = 0;

  init_bench(seed, 800_000);
  mem.lat_min = 40;
  mem.lat_max = 200;
  mem.steal_pct = 20;
  regs = small_config(FMT_ARGB8888, seed % 2, 1, 0);
  fill_image(regs, 0, seed);
  start_block(regs, 1 << AJG_INT_AXI_ERROR);
  next_frame(report);

  old_read_round(regs, 1, 2, RESP_OKAY, RESP_SLVERR, 0, 0, info, addr);
  old_read_round(regs, 3, 1, RESP_SLVERR, RESP_DECERR, 0, 1, info, addr);
  old_read_round(regs, 5, 1, RESP_DECERR, RESP_SLVERR, 1, 0, info, addr);
  reg_write(AJG_REG_ERR_INFO, 1 << AJG_ERR_VALID);
  info[AJG_ERR_VALID] = 0;
  waiting_read_round(regs, 7, 2, RESP_DECERR, info, addr);

  mem.clear_traps();
  reg_write(AJG_REG_ERR_INFO, 1 << AJG_ERR_VALID);
  reg_expect(AJG_REG_ERR_INFO, ~ERR_INFO_LOOSE, 0, "ERR_INFO.VALID cleared at the end");
  next_frame(report);
endtask

// ERR_INFO CLEAR AGAINST A CAPTURE
// Holds the last beat of the burst that reads `block` until it is placed,
// makes that beat alone an error, and completes a clear of ERR_INFO.VALID
// `offset` cycles after its R handshake. Returns the beat's cycle and the
// burst address.
task automatic clear_against_beat(input longint block, input int resp, input int offset, input longint deadline,
                                  output longint beat, output longint burst_addr);
  longint last = -1, release_at, watched[$];
  int logged = mem.err_log.size();

  beat = -1;
  burst_addr = -1;
  watched.push_back(block);
  mem.watch_blocks(watched, deadline);
  while (mem.watch_armed && cycle < deadline) @(posedge clk);
  for (int id = 0; id < 8; id++)
    for (int i = 0; i < mem.queue_by_id[id].size(); i++)
      if (mem.queue_by_id[id][i].held) begin
        burst_addr = mem.queue_by_id[id][i].addr;
        last = burst_addr + 32 * (mem.queue_by_id[id][i].len - 1);
      end
  if (last < 0) begin
    tb_error($sformatf("clear at R + %0d: no burst of block 0x%010h held before the deadline", offset, block));
    return;
  end
  mem.err_ranges.push_back('{last, last + 32, resp});

  // Long enough for the earlier beats of the burst and of its ID to drain
  release_at = cycle + mem.lat_max + 150 + test_rng.range(0, 50);
  if (release_at + 64 > deadline)
    tb_error($sformatf("clear at R + %0d: beat placed in cycle %0d, too close to the deadline %0d", offset,
                       release_at, deadline));
  mem.release_cycle = release_at;
  reg_expect(AJG_REG_INT_STATUS, 1 << AJG_INT_AXI_ERROR, 0, $sformatf("clear at R + %0d: AXI_ERROR before", offset));
  irq_rises.delete();
  apb.write_at(AJG_REG_ERR_INFO, 1 << AJG_ERR_VALID, release_at + offset);

  while (mem.held_done < 0 && cycle < deadline) @(posedge clk);
  mem.err_ranges.delete();
  beat = mem.held_done;
  $display("[%0d] clear at R + %0d: error beat of burst 0x%010h placed in cycle %0d, R handshake in %0d, clear in %0d",
           cycle, offset, burst_addr, release_at, beat, apb.last_done);
  if (beat != release_at)
    tb_error($sformatf("clear at R + %0d: error beat in cycle %0d, placed in %0d, so the clear came at R + %0d", offset,
                       beat, release_at, apb.last_done - beat));
  if (mem.err_log.size() != logged + 1 || mem.err_log[logged].cycle != beat || mem.err_log[logged].addr != burst_addr)
    tb_error($sformatf("clear at R + %0d: %0d error beats, expected only the held one", offset,
                       mem.err_log.size() - logged));
endtask

// Frame `index` fails on SLVERR in band 2 while VALID is set by a DECERR in
// band 1 of the frame before. The clear completes `offset` cycles after the
// SLVERR beat. The frame after it is clean.
task automatic clear_edge_round(input regfile_t regs, input int index, input int offset);
  frame_report_t report;
  longint first, deadline, block, beat, burst_addr, old_addr;
  bit [31:0] underflows, old_info, info;
  longint addr;
  int band = 2;
  bit captured = offset <= 3;
  string what = $sformatf("clear at R + %0d", offset);

  // VALID set by a DECERR in band 1
  reg_write(AJG_REG_ERR_INFO, 1 << AJG_ERR_VALID);
  reg_expect(AJG_REG_ERR_INFO, 1 << AJG_ERR_VALID, 0, $sformatf("%s: VALID cleared before the first error", what));
  reg_write(AJG_REG_INT_STATUS, 32'h7F);
  reg_read(AJG_REG_UNDERFLOW_COUNT, underflows);
  axi_error_frame(regs, index, 1, RESP_DECERR);
  reg_expect(AJG_REG_UNDERFLOW_COUNT, 32'hFFFF, underflows, $sformatf("%s: frame %0d UNDERFLOW_COUNT", what, index));
  old_info = (1 << AJG_ERR_VALID) | (1 << AJG_ERR_BAND_LSB) | RESP_DECERR;
  old_addr = mem.first_err_addr;
  reg_write(AJG_REG_INT_STATUS, 32'h7F);
  mon.fill_allowed = 0;

  // second error against the clear
  frame_start(index + 1, first);
  deadline = first + window_de_offset(active_regs, 0, first_line_of_band(active_regs, band)) - L_DEADLINE;
  block = element_address(regs, regs[AJG_REG_SRC_X/4] / 16 * 16 + band * 16,
                          regs[AJG_REG_SRC_Y/4] + regs[AJG_REG_SRC_H/4] / 2) / 32 * 32;
  mon.fill_allowed = 1;
  clear_against_beat(block, RESP_SLVERR, offset, deadline, beat, burst_addr);
  if (beat < 0) begin
    tb_error($sformatf("%s: the held error beat never came", what));
    return;
  end

  // outcome
  info = captured ? (1 << AJG_ERR_VALID) | (band << AJG_ERR_BAND_LSB) | RESP_SLVERR : old_info & ~(1 << AJG_ERR_VALID);
  addr = captured ? burst_addr : old_addr;
  reg_expect(AJG_REG_ERR_INFO, 32'hFFFF_FFFF, info, $sformatf("%s: ERR_INFO", what));
  reg_expect(AJG_REG_ERR_ADDR_LO, 32'hFFFF_FFFF, addr[31:0], $sformatf("%s: ERR_ADDR_LO", what));
  reg_expect(AJG_REG_ERR_ADDR_HI, 32'hFFFF_FFFF, 32'(addr[39:32]), $sformatf("%s: ERR_ADDR_HI", what));
  reg_expect(AJG_REG_INT_STATUS, 1 << AJG_INT_AXI_ERROR, 1 << AJG_INT_AXI_ERROR,
             $sformatf("%s: AXI_ERROR after the beat", what));
  if (irq_rises.size() == 0 || irq_rises[0] <= beat) tb_error($sformatf("%s: no interrupt after the error beat", what));

  // the failed frame, then a clean one
  next_frame(report, 1);
  check_failed_frame(regs, report, index + 1, band, 1, underflows);
  reg_expect(AJG_REG_ERR_INFO, 32'hFFFF_FFFF, info, $sformatf("%s: ERR_INFO after frame %0d", what, index + 1));
  reg_write(AJG_REG_INT_STATUS, 32'h7F);
  mon.fill_allowed = 0;
  next_frame(report);
  if (report.int_status[AJG_INT_UNDERFLOW] || report.int_status[AJG_INT_AXI_ERROR])
    tb_error($sformatf("%s: frame %0d INT_STATUS 0x%02h", what, index + 2, report.int_status));
  reg_expect(AJG_REG_UNDERFLOW_COUNT, 32'hFFFF, underflows,
             $sformatf("%s: frame %0d UNDERFLOW_COUNT", what, index + 2));
  reg_expect(AJG_REG_ERR_INFO, 32'hFFFF_FFFF, info, $sformatf("%s: ERR_INFO after frame %0d", what, index + 2));
endtask

// The clear of VALID completing two, three and four cycles after the R
// handshake of an error beat, each time with VALID set by an earlier error
task automatic test_err_info_clear_edge(int seed);
  regfile_t regs;
  frame_report_t report;

  init_bench(seed, 600_000);
  mem.lat_min = 40;
  mem.lat_max = 200;
  mem.steal_pct = 20;
  regs = small_config(FMT_ARGB8888, seed % 2, 1, 0);
  fill_image(regs, 0, seed);
  start_block(regs, 1 << AJG_INT_AXI_ERROR);
  next_frame(report);

  for (int offset = 2; offset <= 4; offset++) clear_edge_round(regs, 1 + 3 * (offset - 2), offset);
endtask
