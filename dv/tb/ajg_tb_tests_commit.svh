localparam int REJECT_SETTLE = 16;  // cycles after an apply by which its rejection must show

// Shadow writes that break the copy of a pending commit
localparam int RECHECK_CADENCE = 0;  // CADENCE_NUM 0
localparam int RECHECK_SECOND = 1;  // CADENCE_NUM 0, then a second COMMIT that is rejected
localparam int RECHECK_WINDOW = 2;  // WIN_Y past V_ACTIVE

// SETTINGS
function automatic string recheck_name(int kind);
  case (kind)
    RECHECK_CADENCE: return "CADENCE_NUM 0";
    RECHECK_SECOND: return "CADENCE_NUM 0 and a second COMMIT";
    default: return "WIN_Y past V_ACTIVE";
  endcase
endfunction

function automatic int recheck_offset(int kind);
  return kind == RECHECK_WINDOW ? AJG_REG_WIN_Y : AJG_REG_CADENCE_NUM;
endfunction

function automatic cause_t recheck_cause(int kind);
  return cause_t'(1) << (kind == RECHECK_WINDOW ? AJG_CHECK_WINDOW : AJG_CHECK_TIMING);
endfunction

// The failing value, with the window kept inside the frame
function automatic bit [31:0] recheck_value(const ref regfile_t regs, input int kind);
  int v_active = regs[AJG_REG_V_ACTIVE/4];
  int spare = regs[AJG_REG_V_TOTAL/4] - regs[AJG_REG_V_ACTIVE_START/4] - v_active;
  if (kind != RECHECK_WINDOW) return 0;
  return v_active - out_h(regs) + test_rng.range(1, spare < 1 ? 1 : spare);
endfunction

function automatic bit [31:0] master_ctrl(bit enable, bit buf_sel);
  return lock_ctrl(LOCK_MASTER, enable) | ctrl_value(0, buf_sel);
endfunction

// Four bands of a LINEAR ARGB8888 crop at 90 degrees, 50 window lines
function automatic regfile_t four_band_config(int seed);
  regfile_t regs = small_config(FMT_ARGB8888, 0, 1, 0);
  set_source(regs, FMT_ARGB8888, 0, 1, 0, seed % 7, 0, 50, 64);
  return regs;
endfunction

// FRAMES AND LATCHES
// First and latch cycles of the earliest frame whose latch is at least
// `lead` cycles away
task automatic latch_ahead(input longint lead, output longint first, output longint latch);
  int index = mon.frames_started;
  first = mon.frame_first;
  if (mon.running && first <= cycle + frame_cycles(active_regs)) begin
    latch = latch_cycle_of(first);
    if (latch >= cycle + lead) return;
  end
  frame_start(index, first);
  latch = latch_cycle_of(first);
endtask

// next_frame with a time-out of two frames, so that a block that no longer
// ends its frames fails here and not at the watchdog
task automatic next_frame_within(output frame_report_t report, output bit ended, input string what);
  int target = mon.frames_closed + 1;
  next_frame(report, 0, 2 * frame_cycles(active_regs));
  ended = mon.frames_closed >= target;
  if (!ended) $display("[%0d] %s: the block has stopped ending frames", cycle, what);
endtask

// Next frame `index` with its reads recorded, and its slacks checked
// against the band times seen on R
task automatic banded_frame(input int index, input regfile_t regs, input string what, output bit ended);
  longint first, from;
  frame_report_t report;
  frame_start(index, first);
  from = first + line_offset(regs, regs[AJG_REG_PREFETCH_LINE/4]);
  if (cycle >= from) tb_error($sformatf("%s: prefetch in cycle %0d had passed before recording", what, from));
  snoop.clear();
  snoop.recording = 1;
  next_frame_within(report, ended, what);
  snoop.recording = 0;
  if (!ended) return;
  if (report.int_status[AJG_INT_UNDERFLOW] || report.int_status[AJG_INT_AXI_ERROR])
    tb_error($sformatf("%s: INT_STATUS 0x%02h", what, report.int_status));
  void'(check_bands(regs, report, first, from, what));
endtask

// COMMITS
// Commits a legal copy that differs from the active one in its buffer and
// background
task automatic commit_other_buffer(input regfile_t good, input bit enable, input string what);
  bit buf_sel = !active_regs[AJG_REG_CTRL/4][AJG_CTRL_BUF_SEL];
  reg_write(AJG_REG_CADENCE_NUM, good[AJG_REG_CADENCE_NUM/4]);
  reg_write(AJG_REG_WIN_Y, good[AJG_REG_WIN_Y/4]);
  reg_write(AJG_REG_BG_COLOR, test_rng.next() & 32'h3FFF_FFFF);
  reg_write(AJG_REG_CTRL, master_ctrl(enable, buf_sel));
  commit_expect(1, what);
endtask

// The apply in cycle `at` met a failing copy. Nothing is applied, the
// rejection shows in the registers of a rejected COMMIT and raises irq once,
// in cycle `irq_at` when it is known and otherwise within REJECT_SETTLE.
task automatic check_rejected_apply(input cause_t cause, input bit kept_buf, input longint at, input longint irq_at,
                                    input string what);
  bit [31:0] status, int_status;
  int rises = 0;

  if (!mon.last_apply_rejected || mon.last_reject_cycle != at || mon.last_cause != cause)
    tb_error($sformatf("%s: testbench predicts %s in cycle %0d with cause 0x%04h, test expected a rejection in %0d with 0x%04h",
                       what, mon.last_apply_rejected ? "a rejection" : "no rejection", mon.last_reject_cycle,
                       mon.last_cause, at, cause));
  reg_read(AJG_REG_STATUS, status);
  reg_read(AJG_REG_INT_STATUS, int_status);
  $display("[%0d] %s: STATUS 0x%08h INT_STATUS 0x%02h after the apply in cycle %0d", cycle, what, status, int_status,
           at);
  if (status[AJG_STATUS_COMMIT_PENDING] || !status[AJG_STATUS_COMMIT_REJECT] ||
      status[AJG_STATUS_CAUSE_MSB:AJG_STATUS_CAUSE_LSB] != cause || status[AJG_STATUS_ACTIVE_BUF] != kept_buf)
    tb_error($sformatf("%s: STATUS 0x%08h after the apply in cycle %0d, expected COMMIT_PENDING 0, COMMIT_REJECTED 1, REJECT_CAUSE 0x%04h and ACTIVE_BUF %0d",
                       what, status, at, cause, kept_buf));
  if (!int_status[AJG_INT_COMMIT_REJECT] || int_status[AJG_INT_LATCHED])
    tb_error($sformatf("%s: INT_STATUS 0x%02h, expected COMMIT_REJECT 1 and LATCHED 0", what, int_status));
  foreach (irq_rises[i])
    if (irq_at >= 0 ? irq_rises[i] == irq_at : irq_rises[i] >= at && irq_rises[i] <= at + REJECT_SETTLE) rises++;
  if (rises != 1 || irq_rises.size() != 1)
    tb_error($sformatf("%s: irq rose %0d times, %0d of them %s, expected once there", what, irq_rises.size(), rises,
                       irq_at >= 0 ? $sformatf("in cycle %0d", irq_at)
                                   : $sformatf("from cycle %0d to %0d", at, at + REJECT_SETTLE)));
  reg_write(AJG_REG_INT_STATUS, 1 << AJG_INT_COMMIT_REJECT);
endtask

// A legal commit while running applies at the next latch
task automatic legal_commit_at_latch(input regfile_t good, input string what, output bit ended);
  longint first, latch;
  frame_report_t report;
  latch_ahead(400, first, latch);
  commit_other_buffer(good, 1, what);
  reg_write(AJG_REG_INT_STATUS, 32'hFF);
  if (apb.last_done >= latch) tb_error($sformatf("%s: the writes ran to cycle %0d, latch in %0d", what, apb.last_done, latch));
  wait_until(latch + REJECT_SETTLE);
  if (mon.last_apply_rejected) tb_error($sformatf("%s: testbench predicts a rejection", what));
  reg_expect(AJG_REG_STATUS, (1 << AJG_STATUS_COMMIT_PENDING) | (1 << AJG_STATUS_COMMIT_REJECT) | 1,
             active_regs[AJG_REG_CTRL/4][AJG_CTRL_BUF_SEL], $sformatf("%s: applied at the latch", what));
  reg_expect(AJG_REG_INT_STATUS, (1 << AJG_INT_LATCHED) | (1 << AJG_INT_COMMIT_REJECT), 1 << AJG_INT_LATCHED,
             $sformatf("%s: LATCHED", what));
  reg_write(AJG_REG_INT_STATUS, 1 << AJG_INT_LATCHED);
  next_frame_within(report, ended, what);
endtask

// ENABLE cleared after the last pair of a frame and STATUS.IDLE awaited,
// then a legal commit while stopped and two frames after ENABLE
task automatic restart_with_legal_commit(input regfile_t good, input string what, output bit ended);
  int target = mon.frames_closed + 1;
  frame_report_t report;

  while (mon.frames_closed < target) @(posedge clk);
  reg_write(AJG_REG_CTRL, master_ctrl(0, active_regs[AJG_REG_CTRL/4][AJG_CTRL_BUF_SEL]));
  wait_stopped();
  poll_idle(400);
  reg_expect(AJG_REG_INT_STATUS, 1 << AJG_INT_IDLE, 1 << AJG_INT_IDLE, $sformatf("%s: INT_STATUS.IDLE", what));
  reg_write(AJG_REG_INT_STATUS, 32'hFF);

  commit_other_buffer(good, 0, what);
  reg_expect(AJG_REG_STATUS, (1 << AJG_STATUS_COMMIT_PENDING) | (1 << AJG_STATUS_RUNNING) | 1,
             active_regs[AJG_REG_CTRL/4][AJG_CTRL_BUF_SEL], $sformatf("%s: applied while stopped", what));
  reg_write(AJG_REG_CTRL, master_ctrl(1, active_regs[AJG_REG_CTRL/4][AJG_CTRL_BUF_SEL]));
  for (int i = 0; i < 2; i++) begin
    next_frame_within(report, ended, what);
    if (!ended) return;
  end
endtask

// REJECTION AT THE LATCH
task automatic recheck_at_latch_round(input regfile_t good, input int kind, input int round, output bit ended);
  string what = $sformatf("round %0d, %s", round, recheck_name(kind));
  bit kept_buf = active_regs[AJG_REG_CTRL/4][AJG_CTRL_BUF_SEL];
  bit [31:0] value = recheck_value(good, kind);
  longint first, latch;
  frame_report_t report;

  latch_ahead(400, first, latch);
  commit_other_buffer(good, 1, what);
  reg_expect(AJG_REG_STATUS, 1 << AJG_STATUS_COMMIT_PENDING, 1 << AJG_STATUS_COMMIT_PENDING,
             $sformatf("%s: COMMIT pending", what));
  reg_write(recheck_offset(kind), value);
  if (kind == RECHECK_SECOND) begin
    commit_expect(0, $sformatf("%s: second COMMIT", what));
    if (mon.last_cause != recheck_cause(kind))
      tb_error($sformatf("%s: testbench predicts cause 0x%04h for the second COMMIT", what, mon.last_cause));
    reg_expect(AJG_REG_STATUS, 1 << AJG_STATUS_COMMIT_PENDING, 1 << AJG_STATUS_COMMIT_PENDING,
               $sformatf("%s: first COMMIT still pending", what));
  end
  reg_write(AJG_REG_INT_STATUS, 32'hFF);
  irq_rises.delete();
  if (apb.last_done >= latch - 1)
    tb_error($sformatf("%s: the writes ran to cycle %0d, latch in %0d", what, apb.last_done, latch));
  $display("[%0d] %s: 0x%0h written to 0x%03h after an accepted COMMIT, latch in cycle %0d", cycle, what, value,
           recheck_offset(kind), latch);

  wait_until(latch + REJECT_SETTLE);
  check_rejected_apply(recheck_cause(kind), kept_buf, latch, latch + 1, what);
  next_frame_within(report, ended, what);
endtask

task automatic test_commit_recheck_at_latch(int seed);
  regfile_t good;
  frame_report_t report;
  bit ended;
  int kinds[3];

  init_bench(seed, 1_200_000);
  mem.lat_min = 20;
  mem.lat_max = 80;
  mem.steal_pct = 20;
  good = small_config(FMT_ARGB8888, seed % 2, 1, 0);
  good[AJG_REG_CTRL/4] = master_ctrl(0, 0);
  fill_image(good, 0, seed);
  fill_image(good, 1, seed + 1000);
  start_block(good, 1 << AJG_INT_COMMIT_REJECT);
  next_frame(report);

  // odd seeds start with CADENCE_NUM, even ones with WIN_Y
  kinds[0] = seed % 2 ? RECHECK_CADENCE : RECHECK_WINDOW;
  kinds[1] = RECHECK_SECOND;
  kinds[2] = seed % 2 ? RECHECK_WINDOW : RECHECK_CADENCE;
  foreach (kinds[round]) begin
    recheck_at_latch_round(good, kinds[round], round, ended);
    if (!ended) return;
  end

  legal_commit_at_latch(good, "legal commit after the rejections", ended);
  if (!ended) return;
  restart_with_legal_commit(good, "legal commit while stopped", ended);
endtask

// REJECTION AT THE APPLY AFTER RUNNING FALLS
task automatic recheck_stopped_round(input regfile_t good, input int kind, input int round, output bit ended);
  string what = $sformatf("stop %0d, %s", round, recheck_name(kind));
  bit kept_buf = active_regs[AJG_REG_CTRL/4][AJG_CTRL_BUF_SEL];
  bit [31:0] value = recheck_value(good, kind);
  longint first, latch, at;
  int target;
  frame_report_t report;

  // committed after the latch, so the commit waits for the stop
  latch_ahead(400, first, latch);
  wait_until(latch + REJECT_SETTLE);
  commit_other_buffer(good, 1, what);
  reg_expect(AJG_REG_STATUS, 1 << AJG_STATUS_COMMIT_PENDING, 1 << AJG_STATUS_COMMIT_PENDING,
             $sformatf("%s: COMMIT pending", what));
  reg_write(recheck_offset(kind), value);
  reg_write(AJG_REG_INT_STATUS, 32'hFF);

  target = mon.frames_closed + 1;
  while (mon.frames_closed < target) @(posedge clk);
  reg_write(AJG_REG_CTRL, master_ctrl(0, !kept_buf));
  irq_rises.delete();
  wait_stopped();
  at = mon.apply_at;
  if (!mon.pending || at > cycle + 2 * STOP_DRAIN) begin
    tb_error($sformatf("%s: testbench holds no pending commit at the stop", what));
    ended = 0;
    return;
  end
  $display("[%0d] %s: 0x%0h written to 0x%03h after an accepted COMMIT, apply after RUNNING falls in cycle %0d",
           cycle, what, value, recheck_offset(kind), at);

  wait_until(at + REJECT_SETTLE);
  check_rejected_apply(recheck_cause(kind), kept_buf, at, -1, what);
  reg_expect(AJG_REG_STATUS, 1 << AJG_STATUS_RUNNING, 0, $sformatf("%s: RUNNING", what));
  poll_idle(400);
  reg_expect(AJG_REG_INT_STATUS, 1 << AJG_INT_IDLE, 1 << AJG_INT_IDLE, $sformatf("%s: INT_STATUS.IDLE", what));
  reg_write(AJG_REG_INT_STATUS, 32'hFF);

  // the old copy runs on after ENABLE
  reg_write(AJG_REG_CTRL, master_ctrl(1, !kept_buf));
  for (int i = 0; i < 2; i++) begin
    next_frame_within(report, ended, what);
    if (!ended) return;
  end
endtask

task automatic test_commit_recheck_stopped(int seed);
  regfile_t good;
  frame_report_t report;
  bit ended;

  init_bench(seed, 1_200_000);
  mem.lat_min = 20;
  mem.lat_max = 80;
  mem.steal_pct = 20;
  good = small_config(FMT_ARGB8888, seed % 2, 1, 0);
  good[AJG_REG_CTRL/4] = master_ctrl(0, 0);
  fill_image(good, 0, seed);
  fill_image(good, 1, seed + 1000);
  start_block(good, 1 << AJG_INT_COMMIT_REJECT);
  next_frame(report);

  // odd seeds start with CADENCE_NUM, even ones with WIN_Y
  for (int round = 0; round < 2; round++) begin
    recheck_stopped_round(good, (seed + round) % 2 ? RECHECK_CADENCE : RECHECK_WINDOW, round, ended);
    if (!ended) return;
  end

  legal_commit_at_latch(good, "legal commit after the rejections", ended);
  if (!ended) return;
  restart_with_legal_commit(good, "legal commit while stopped", ended);
endtask

// FAILING WRITES IN T - 2 AND T - 1
// A write in T - 2 must be rejected at the latch. A write aimed at T - 1
// may be rejected there or held into T, so only the frames are checked.
task automatic test_commit_recheck_latch_edge(int seed);
  regfile_t good;
  frame_report_t report;
  bit ended;
  int kind = seed % 2 ? RECHECK_CADENCE : RECHECK_WINDOW;
  bit [31:0] value, status;
  longint first, latch;
  bit kept_buf;
  string what;

  init_bench(seed, 1_200_000);
  mem.lat_min = 20;
  mem.lat_max = 80;
  mem.steal_pct = 20;
  good = small_config(FMT_ARGB8888, seed % 4 < 2, 1, 0);
  good[AJG_REG_CTRL/4] = master_ctrl(0, 0);
  fill_image(good, 0, seed);
  fill_image(good, 1, seed + 1000);
  start_block(good, 1 << AJG_INT_COMMIT_REJECT);
  next_frame(report);

  what = $sformatf("%s in T - 2", recheck_name(kind));
  value = recheck_value(good, kind);
  kept_buf = active_regs[AJG_REG_CTRL/4][AJG_CTRL_BUF_SEL];
  latch_ahead(400, first, latch);
  reg_write(AJG_REG_INT_STATUS, 32'hFF);
  irq_rises.delete();
  commit_other_buffer(good, 1, what);
  apb.write_at(12'(recheck_offset(kind)), value, latch - 2);
  wait_until(latch + REJECT_SETTLE);
  check_rejected_apply(recheck_cause(kind), kept_buf, latch, latch + 1, what);
  next_frame_within(report, ended, what);
  if (!ended) return;

  what = $sformatf("%s aimed at T - 1", recheck_name(kind));
  value = recheck_value(good, kind);
  latch_ahead(400, first, latch);
  commit_other_buffer(good, 1, what);
  apb.write_at(12'(recheck_offset(kind)), value, latch - 1, 0);
  wait_until(latch + REJECT_SETTLE);
  reg_read(AJG_REG_STATUS, status);
  $display("[%0d] %s: completed in cycle %0d, latch in %0d, testbench predicts %s, STATUS 0x%08h", cycle, what,
           apb.last_done, latch, mon.last_apply_rejected ? "a rejection" : "the apply", status);
  if (reject_cause(active_regs, MAX_LINE) != 0)
    tb_error($sformatf("%s: testbench holds an active copy with cause 0x%04h", what,
                       reject_cause(active_regs, MAX_LINE)));
  for (int i = 0; i < 2; i++) begin
    next_frame_within(report, ended, what);
    if (!ended) return;
  end

  legal_commit_at_latch(good, "legal commit after the latch edge", ended);
  if (!ended) return;
  restart_with_legal_commit(good, "legal commit while stopped", ended);
endtask

// FEWER BANDS APPLIED WHILE STOPPED
// Four bands running, a one-band copy committed after the latch and ENABLE
// cleared in the same frame, inside the window on even seeds and after the
// last pair on odd ones. The copy is applied once RUNNING falls.
task automatic test_stopped_apply_fewer_bands(int seed);
  regfile_t four, one;
  bit ended;
  int index, skip;
  longint first, latch, at, when;

  init_bench(seed, 900_000);
  mem.lat_min = 20;
  mem.lat_max = 80;
  mem.steal_pct = 20;
  four = four_band_config(seed);
  one = four;
  skip = band_skip(four);
  one[AJG_REG_SRC_W/4] = 16 - skip - test_rng.range(0, 4);
  one[AJG_REG_WIN_Y/4] = test_rng.range(0, one[AJG_REG_V_ACTIVE/4] - out_h(one));
  if (band_count(four) != 4 || band_count(one) != 1 || reject_cause(one, MAX_LINE) != 0)
    tb_error($sformatf("settings: %0d and %0d bands, cause 0x%04h", band_count(four), band_count(one),
                       reject_cause(one, MAX_LINE)));
  $display("fewer bands: SRC_X %0d, OUT_H 50 in four bands, then OUT_H %0d at WIN_Y %0d in one, ENABLE cleared %s",
           four[AJG_REG_SRC_X/4], out_h(one), one[AJG_REG_WIN_Y/4],
           seed % 2 ? "after the last pair" : "inside the window");
  fill_image(four, 0, seed);
  start_block(four);
  banded_frame(0, four, "four bands, frame 0", ended);
  if (!ended) return;

  latch_ahead(400, first, latch);
  wait_until(latch + REJECT_SETTLE);
  program_regs(one);
  commit_expect(1, "one band after the latch");
  reg_expect(AJG_REG_STATUS, 1 << AJG_STATUS_COMMIT_PENDING, 1 << AJG_STATUS_COMMIT_PENDING, "one band pending");
  if (seed % 2 == 0) begin
    mon.fill_allowed = 1;
    when = first + window_de_offset(active_regs, 0, first_line_of_band(active_regs, 2)) + test_rng.range(0, 2000);
    apb.write_at(AJG_REG_CTRL, ctrl_value(0, 0), when);
  end else begin
    int target = mon.frames_closed + 1;
    while (mon.frames_closed < target) @(posedge clk);
    reg_write(AJG_REG_CTRL, ctrl_value(0, 0));
  end
  wait_stopped();
  at = mon.apply_at;
  if (!mon.pending || at > cycle + 2 * STOP_DRAIN) begin
    tb_error("one band: testbench holds no pending commit at the stop");
    return;
  end
  $display("[%0d] one band: apply after RUNNING falls in cycle %0d", cycle, at);
  wait_until(at + 200);
  reg_expect(AJG_REG_STATUS,
             (1 << AJG_STATUS_COMMIT_PENDING) | (1 << AJG_STATUS_COMMIT_REJECT) | (1 << AJG_STATUS_RUNNING) | 1, 0,
             "one band applied once stopped");
  poll_idle(400);
  mon.fill_allowed = 0;
  reg_write(AJG_REG_INT_STATUS, 32'hFF);

  index = mon.frames_started;
  reg_write(AJG_REG_CTRL, ctrl_value(1, 0));
  banded_frame(index, one, "one band, first frame after ENABLE", ended);
  if (!ended) return;
  banded_frame(index + 1, one, "one band, second frame", ended);
  if (!ended) return;

  // four bands again from the latch of the frame in progress
  latch_ahead(400, first, latch);
  program_regs(four);
  commit_expect(1, "four bands while running");
  if (apb.last_done >= latch) tb_error("four bands: commit after the latch");
  banded_frame(mon.frames_started - 1, four, "four bands again", ended);
  if (!ended) return;
  reg_expect(AJG_REG_UNDERFLOW_COUNT, 32'hFFFF, 0, "UNDERFLOW_COUNT");
endtask

task automatic run_commit_test(string name, int seed, output bit found);
  found = 1;
  case (name)
    "commit_recheck_at_latch": test_commit_recheck_at_latch(seed);
    "commit_recheck_stopped": test_commit_recheck_stopped(seed);
    "commit_recheck_latch_edge": test_commit_recheck_latch_edge(seed);
    "stopped_apply_fewer_bands": test_stopped_apply_fewer_bands(seed);
    default: found = 0;
  endcase
endtask
