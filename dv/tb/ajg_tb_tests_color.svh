// Color pipeline tests and table port tasks, included in module tb.

localparam int TABLE_WAIT_LIMIT = 4096;  // PREADY low cycles before a table access counts as hung
localparam int LUT_JITTER = 48;  // largest step of a smooth 3D LUT entry off the identity

typedef struct {
  bit        slverr;
  bit [31:0] data;
  longint    access_cycle;
  longint    done_cycle;
} table_result_t;

bit table_random_strb = 0;  // COLOR_DATA writes with random PSTRB
bit table_abort = 0;  // ends a table load before its next access
int table_resets = 0;  // resets applied by the table tests
bit table_check_wait = 0;  // compare every completion with the wait rule
int table_wait_max = 0;  // longest PREADY wait of a COLOR_DATA access, in cycles
int table_waits_beyond = 0;  // accesses that completed after their minimum
int table_refusals = 0;
int table_accesses = 0;

// TABLE PORT
// The monitor samples the bus at the edge at which a transfer returns to
// the test, in no set order with the test, so its mirror is read one time
// unit after that edge. A transfer started then still begins in the next cycle.
task automatic mirror_settle();
  #1;
endtask

task automatic table_select(int table_number, bit set);
  reg_write(AJG_REG_COLOR_TABLE, 32'(table_number) | (32'(set) << AJG_COLOR_TABLE_SET));
endtask

// Cycle in which a COLOR_DATA access with access cycle A completes: A + 1
// when refused, else the first cycle from A + 1 in which the stage's RAMs
// are not read for a window pair, one cycle later for a read.
function automatic longint predicted_done(int table_number, bit write, bit refused, longint access_cycle);
  bit busy[longint];
  int delay = table_read_delay(table_number);
  int stage = table_stage(table_number);
  longint c = access_cycle + 1;

  if (refused) return c;
  foreach (mon.window_pairs[i])
    if (mon.window_pairs[i].color_ctrl[stage]) busy[mon.window_pairs[i].de + delay] = 1;
  while (busy.exists(c)) c++;
  return write ? c : c + 1;
endfunction

// One COLOR_DATA access at the current COLOR_TABLE and COLOR_INDEX. The
// refusal is predicted from the active copy as the access starts.
task automatic table_data(input bit write, input bit [31:0] data, output table_result_t result);
  logic [31:0] rdata;
  bit refused;
  int table_number;
  bit [3:0] strb = table_random_strb ? 4'(test_rng.next()) : 4'hF;
  int waited;
  longint want;
  string what;
  int resets_before = table_resets;

  mirror_settle();
  refused = table_refused(active_regs[AJG_REG_COLOR_CTRL/4], mon.color_table, mon.color_index);
  table_number = mon.color_table[AJG_COLOR_TABLE_MSB:AJG_COLOR_TABLE_LSB];
  while (mon.window_pairs.size() > 0 && mon.window_pairs[0].de + LUT_READ + 2 < cycle)
    void'(mon.window_pairs.pop_front());
  what = $sformatf("COLOR_DATA %s of table %0d set %s index 0x%06h", write ? "write" : "read", table_number,
                   mon.color_table[AJG_COLOR_TABLE_SET] ? "B" : "A", mon.color_index);
  apb.access(write, AJG_REG_COLOR_DATA, data, strb, TABLE_WAIT_LIMIT, rdata, result.slverr, result.access_cycle,
             result.done_cycle);
  result.data = rdata;
  waited = int'(result.done_cycle - result.access_cycle);
  what = $sformatf("%s, access cycle %0d", what, result.access_cycle);
  // A transfer held through a reset is refused, and its timing is checked
  // by the reset test itself.
  if (table_resets != resets_before) begin
    if (!result.slverr) tb_error($sformatf("%s: held through a reset, completed without PSLVERR", what));
    return;
  end
  table_accesses++;
  if (waited > table_wait_max) table_wait_max = waited;
  if (!result.slverr && waited > (write ? 1 : 2)) table_waits_beyond++;
  if (result.slverr) table_refusals++;
  if (result.slverr != refused)
    tb_error($sformatf("%s: PSLVERR %0d, expected %0d with COLOR_CTRL 0x%02h active", what, result.slverr, refused,
                       active_regs[AJG_REG_COLOR_CTRL/4]));
  if (waited < (write || result.slverr ? 1 : 2))
    tb_error($sformatf("%s: completed in cycle %0d, under its minimum wait", what, result.done_cycle));
  if (table_check_wait && table_number != TABLE_RESERVED) begin
    want = predicted_done(table_number, write, refused, result.access_cycle);
    if (result.done_cycle != want)
      tb_error($sformatf("%s: completed in cycle %0d, expected %0d", what, result.done_cycle, want));
  end
endtask

task automatic table_write(int table_number, bit set, bit [31:0] index, bit [31:0] data, bit [31:0] data_b,
                           output table_result_t result);
  table_select(table_number, set);
  reg_write(AJG_REG_COLOR_INDEX, index);
  if (table_number == TABLE_LUT) reg_write(AJG_REG_COLOR_DATA_B, data_b);
  table_data(1, data, result);
endtask

// Reads an entry, and for the 3D LUT its B through COLOR_DATA_B
task automatic table_read(int table_number, bit set, bit [31:0] index, output table_result_t result,
                          output bit [31:0] data_b);
  table_select(table_number, set);
  reg_write(AJG_REG_COLOR_INDEX, index);
  table_data(0, 0, result);
  data_b = 0;
  if (table_number == TABLE_LUT && !result.slverr) reg_read(AJG_REG_COLOR_DATA_B, data_b);
endtask

// TABLE CONTENTS
function automatic bit [12:0] lut_jitter(int value);
  value += test_rng.range(-LUT_JITTER, LUT_JITTER);
  if (value < 0) value = 0;
  if (value > 8191) value = 8191;
  return 13'(value);
endfunction

// Entry n of a generated table. Random words keep junk above the fields,
// which the port must drop.
function automatic bit [31:0] table_entry(int table_number, int n, int kind, real gamma, output bit [31:0] data_b);
  bit [31:0] data = identity_entry(table_number, n, data_b);
  real x = table_number < TABLE_LUT ? real'(point_input(n)) : 0.0;

  case (kind)
    TABLES_RANDOM: begin
      data_b = test_rng.next();
      return test_rng.next();
    end
    TABLES_SMOOTH:
      if (table_number < 3) return 32'($rtoi(65536.0 * $pow(x / 1024.0, gamma) + 0.5));
      else if (table_number < TABLE_LUT) return 32'($rtoi(4096.0 * $pow(x / 65536.0, 1.0 / gamma) + 0.5));
      else begin
        data_b = 32'(lut_jitter(int'(data_b)));
        return {3'b0, lut_jitter(int'(data[28:16])), 3'b0, lut_jitter(int'(data[12:0]))};
      end
    default: return data;
  endcase
endfunction

// Writes a whole table in auto-increment order
task automatic load_table(int table_number, bit set, int kind);
  real gamma = 1.6 + real'(test_rng.range(0, 1000)) / 1000.0;
  table_result_t result;
  bit [31:0] data, data_b;

  table_select(table_number, set);
  reg_write(AJG_REG_COLOR_INDEX, 0);
  for (int n = 0; n < table_entries(table_number); n++) begin
    data = table_entry(table_number, n, kind, gamma, data_b);
    if (table_abort) break;
    if (table_number == TABLE_LUT) reg_write(AJG_REG_COLOR_DATA_B, data_b);
    if (table_abort) break;
    table_data(1, data, result);
  end
endtask

task automatic load_set(bit set, int kind);
  int kinds[7];
  for (int t = 0; t < 7; t++)
    kinds[t] = kind != TABLES_MIXED ? kind : test_rng.chance(50) ? TABLES_RANDOM : TABLES_SMOOTH;
  $display("[%0d] tables of set %s: %s", cycle, set ? "B" : "A",
           kind == TABLES_MIXED ? $sformatf("kinds %0d %0d %0d %0d %0d %0d %0d (1 random, 2 smooth)", kinds[0],
                                            kinds[1], kinds[2], kinds[3], kinds[4], kinds[5], kinds[6]) :
           kind == TABLES_IDENTITY ? "identity" : kind == TABLES_RANDOM ? "random" : "smooth");
  for (int t = 0; t < 7 && !table_abort; t++) load_table(t, set, kinds[t]);
endtask

// Reads a whole table back in auto-increment order against the model's copy
task automatic check_table(int table_number, bit set, string what);
  table_result_t result;
  bit [31:0] index, want, want_b, data_b;
  int wrong = 0;

  table_select(table_number, set);
  reg_write(AJG_REG_COLOR_INDEX, 0);
  for (int n = 0; n < table_entries(table_number); n++) begin
    index = table_index(table_number, n);
    table_data(0, 0, result);
    want = 32'(ajg_model_table_read(table_number, set, int'(index)));
    want_b = 0;
    data_b = 0;
    if (table_number == TABLE_LUT) begin
      reg_read(AJG_REG_COLOR_DATA_B, data_b);
      want_b = 32'(ajg_model_table_read_b(table_number, set, int'(index)));
    end
    if (result.data !== want || data_b !== want_b) begin
      if (wrong < 4)
        tb_error($sformatf("%s: table %0d set %s index 0x%06h reads 0x%08h B 0x%04h, model 0x%08h B 0x%04h", what,
                           table_number, set ? "B" : "A", index, result.data, data_b, want, want_b));
      else tb_error_repeat();
      wrong++;
    end
  end
  if (wrong > 4) $display("%s: table %0d set %s, %0d wrong entries in all", what, table_number, set ? "B" : "A", wrong);
  reg_expect(AJG_REG_COLOR_INDEX, 32'hFFFF_FFFF, 0, $sformatf("%s: COLOR_INDEX after table %0d", what, table_number));
endtask

task automatic check_set(bit set, string what);
  for (int t = 0; t < 7; t++) check_table(t, set, what);
endtask

// COLOR_CTRL, COLOR_TABLE, COLOR_INDEX and COLOR_DATA_B against the mirror
task automatic check_port_regs(string what);
  mirror_settle();
  reg_expect(AJG_REG_COLOR_CTRL, 32'hFFFF_FFFF, mon.shadow[AJG_REG_COLOR_CTRL/4], $sformatf("%s: COLOR_CTRL", what));
  reg_expect(AJG_REG_COLOR_TABLE, 32'hFFFF_FFFF, mon.color_table, $sformatf("%s: COLOR_TABLE", what));
  reg_expect(AJG_REG_COLOR_INDEX, 32'hFFFF_FFFF, mon.color_index, $sformatf("%s: COLOR_INDEX", what));
  reg_expect(AJG_REG_COLOR_DATA_B, 32'hFFFF_FFFF, mon.color_data_b, $sformatf("%s: COLOR_DATA_B", what));
endtask

// SETTINGS
// A random crop in any format, orientation and layout. Two-plane settings
// take their orientation from the seed as in random_small_yuv.
function automatic regfile_t color_setting(int seed, int index);
  regfile_t regs;
  int fmt = test_rng.range(0, 4);
  int rot = test_rng.range(0, 3);
  bit mirror = test_rng.chance(50);
  bit tiled = test_rng.chance(50);
  int out_w = 2 * test_rng.range(6, 40);
  int out_h = test_rng.range(6, 48);

  if (fmt == FMT_NV12 || fmt == FMT_P010) return random_yuv_config(seed, index);
  for (int i = 0; i < REG_WORDS; i++) regs[i] = 0;
  set_source(regs, fmt, tiled, rot, mirror, test_rng.range(0, 40), test_rng.range(0, 40), rot % 2 ? out_h : out_w,
             rot % 2 ? out_w : out_h);
  regs[AJG_REG_BG_COLOR/4] = test_rng.next() & 32'h3FFF_FFFF;
  regs[AJG_REG_FILL_COLOR/4] = regs[AJG_REG_BG_COLOR/4] ^ 32'h2AAA_AAAA;
  regs[AJG_REG_QOS_LEVEL/4] = test_rng.next() & 32'hFFF;
  regs[AJG_REG_QOS_WM/4] = 16'h0306;
  regs[AJG_REG_WIN_X/4] = 2 * test_rng.range(0, 20);
  regs[AJG_REG_WIN_Y/4] = test_rng.range(0, 9);
  return regs;
endfunction

function automatic string setting_text(const ref regfile_t regs);
  string names[5] = '{"RGB565", "ARGB8888", "ARGB2101010", "NV12", "P010"};
  return $sformatf("%s %s ROT %0d MIRROR %0d crop (%0d, %0d) %0d x %0d window (%0d, %0d)",
                   names[regs[AJG_REG_FMT/4]], regs[AJG_REG_LAYOUT/4] ? "TILE32" : "LINEAR",
                   regs[AJG_REG_ROT/4][1:0] * 90, regs[AJG_REG_ROT/4][AJG_ROT_MIRROR], regs[AJG_REG_SRC_X/4],
                   regs[AJG_REG_SRC_Y/4], regs[AJG_REG_SRC_W/4], regs[AJG_REG_SRC_H/4], regs[AJG_REG_WIN_X/4],
                   regs[AJG_REG_WIN_Y/4]);
endfunction

task automatic color_memory(int lat_max);
  mem.lat_min = test_rng.range(10, 40);
  mem.lat_max = mem.lat_min + test_rng.range(0, lat_max);
  mem.steal_pct = test_rng.range(0, 40);
  mem.arready_pct = test_rng.range(60, 100);
endtask

// Commits COLOR_CTRL for the next frame once the latch of frame `index` has passed
task automatic commit_color_next(int index, bit [31:0] ctrl);
  longint first;
  frame_start(index, first);
  wait_until(latch_cycle_of(first) + 2);
  reg_write(AJG_REG_COLOR_CTRL, ctrl);
  commit_expect(1, $sformatf("COLOR_CTRL 0x%02h", ctrl));
endtask

task automatic expect_active_color(bit [31:0] ctrl, string what);
  if (active_regs[AJG_REG_COLOR_CTRL/4] != ctrl)
    tb_error($sformatf("%s: active COLOR_CTRL 0x%02h, expected 0x%02h", what, active_regs[AJG_REG_COLOR_CTRL/4], ctrl));
endtask

// TESTS
// Every stage combination with random tables (set A on odd seeds) and with
// identity tables, one frame each, over two settings
task automatic test_color_stages(int seed);
  regfile_t regs[2];
  frame_report_t report;
  bit random_set = seed % 2;
  bit [31:0] ctrl[16];

  init_bench(seed, 3_000_000);
  stop_after_errors();
  color_memory(150);
  for (int i = 0; i < 2; i++) regs[i] = color_setting(seed, i);
  yuv_timing(regs[0], regs[1]);
  regs[1][AJG_REG_CTRL/4] = 32'h2;
  for (int f = 0; f < 16; f++) ctrl[f] = 32'(f % 8) | (32'((f + f / 8) % 2) << AJG_COLOR_SET);
  for (int i = 0; i < 2; i++)
    $display("color_stages: setting %0d %s, H_TOTAL %0d cadence %0d/%0d", i, setting_text(regs[i]),
             regs[i][AJG_REG_H_TOTAL/4], regs[i][AJG_REG_CADENCE_NUM/4], regs[i][AJG_REG_CADENCE_DEN/4]);
  fill_image(regs[0], 0, seed);
  fill_image(regs[1], 1, seed + 7);
  load_set(random_set, TABLES_MIXED);
  load_set(!random_set, TABLES_IDENTITY);

  regs[0][AJG_REG_COLOR_CTRL/4] = ctrl[0];
  start_block(regs[0]);
  for (int f = 0; f < 16; f++) begin
    longint first;
    frame_start(f, first);
    wait_until(latch_cycle_of(first) + 2);
    expect_active_color(ctrl[f], $sformatf("frame %0d", f));
    if (f == 7) begin
      regs[1][AJG_REG_COLOR_CTRL/4] = ctrl[8];
      program_regs(regs[1]);
      reg_write(AJG_REG_CTRL, ctrl_value(1, 1));
      commit_expect(1, "second setting");
    end else if (f < 15) begin
      reg_write(AJG_REG_COLOR_CTRL, ctrl[f+1]);
      commit_expect(1, "next stage combination");
    end
    next_frame(report);
    $display("color_stages: frame %0d, setting %0d, %s, %s tables, CRC 0x%08h", f, f / 8, color_ctrl_text(ctrl[f]),
             ctrl[f][AJG_COLOR_SET] == random_set ? "random" : "identity", report.out.crc_seen);
  end
endtask

// Identity tables in both sets: every combination must give the frame of
// the stages off, pixel for pixel and CRC
task automatic test_color_identity(int seed);
  regfile_t regs, copy;
  frame_report_t report;
  bit [29:0] reference[$];
  bit [31:0] reference_crc;
  bit [31:0] ctrl[16];

  init_bench(seed, 2_500_000);
  stop_after_errors();
  color_memory(150);
  regs = color_setting(seed, 0);
  copy = regs;
  yuv_timing(regs, copy);
  for (int f = 0; f < 16; f++) ctrl[f] = 32'(f % 8) | (32'(f / 8) << AJG_COLOR_SET);
  $display("color_identity: %s", setting_text(regs));
  fill_image(regs, 0, seed);
  load_set(0, TABLES_IDENTITY);
  load_set(1, TABLES_IDENTITY);

  regs[AJG_REG_COLOR_CTRL/4] = ctrl[0];
  mon.capture_index = mon.frames_closed;
  mon.captured.delete();
  start_block(regs);
  for (int f = 0; f < 16; f++) begin
    if (f < 15) commit_color_next(f, ctrl[f+1]);
    next_frame(report);
    if (f == 0) begin
      reference = mon.captured;
      reference_crc = report.out.crc_seen;
    end else begin
      int wrong = 0;
      if (mon.captured.size() != reference.size())
        tb_error($sformatf("color_identity: frame %0d has %0d pixels, the frame with the stages off %0d", f,
                           mon.captured.size(), reference.size()));
      foreach (mon.captured[i])
        if (i < reference.size() && mon.captured[i] != reference[i]) begin
          if (wrong == 0)
            tb_error($sformatf("color_identity: frame %0d (%s) pixel %0d is 0x%08h, 0x%08h with the stages off", f,
                               color_ctrl_text(ctrl[f]), i, mon.captured[i], reference[i]));
          wrong++;
        end
      if (wrong > 1) $display("color_identity: frame %0d, %0d pixels differ in all", f, wrong);
      if (report.out.crc_seen != reference_crc)
        tb_error($sformatf("color_identity: frame %0d (%s) CRC 0x%08h, 0x%08h with the stages off", f,
                           color_ctrl_text(ctrl[f]), report.out.crc_seen, reference_crc));
    end
    $display("color_identity: frame %0d, %s, %0d pixels, CRC 0x%08h", f, color_ctrl_text(ctrl[f]),
             mon.captured.size(), report.out.crc_seen);
    mon.captured.delete();
    mon.capture_index = mon.frames_closed;
  end
  mon.capture_index = -1;
  if (reference.size() == 0) tb_error("color_identity: no pixel captured");
endtask

// Both sets of every table over the port, read back, index stepping and
// refused accesses, with the generator stopped
task automatic test_color_tables(int seed);
  table_result_t result;
  bit [31:0] data_b, index;
  int curve;

  init_bench(seed, 800_000);
  stop_after_errors();

  // reset values, field widths and PSTRB
  reg_expect(AJG_REG_COLOR_CTRL, 32'hFFFF_FFFF, 0, "COLOR_CTRL after reset");
  check_port_regs("after reset");
  reg_write(AJG_REG_COLOR_CTRL, 32'hFFFF_FFFF);
  reg_write(AJG_REG_COLOR_TABLE, 32'hFFFF_FFFF);
  reg_write(AJG_REG_COLOR_INDEX, 32'hFFFF_FFFF);
  reg_write(AJG_REG_COLOR_DATA_B, 32'hFFFF_FFFF);
  reg_expect(AJG_REG_COLOR_CTRL, 32'hFFFF_FFFF, COLOR_CTRL_MASK, "COLOR_CTRL width");
  reg_expect(AJG_REG_COLOR_TABLE, 32'hFFFF_FFFF, COLOR_TABLE_MASK, "COLOR_TABLE width");
  reg_expect(AJG_REG_COLOR_INDEX, 32'hFFFF_FFFF, COLOR_INDEX_MASK, "COLOR_INDEX width");
  reg_expect(AJG_REG_COLOR_DATA_B, 32'hFFFF_FFFF, COLOR_DATA_B_MASK, "COLOR_DATA_B width");
  reg_write(AJG_REG_COLOR_CTRL, 0);
  apb.write(AJG_REG_COLOR_INDEX, 32'h0002_0304, 0, 4'b0101);
  apb.write(AJG_REG_COLOR_TABLE, 32'h0000_0003, 0, 4'b0010);
  apb.write(AJG_REG_COLOR_DATA_B, 32'h0000_0A5A, 0, 4'b0001);
  check_port_regs("PSTRB");
  mirror_settle();
  if (mon.color_index != 32'h0002_1F04 || mon.color_table != 32'h7 || mon.color_data_b != 32'h1F5A)
    tb_error($sformatf("PSTRB: mirror 0x%08h 0x%08h 0x%08h", mon.color_table, mon.color_index, mon.color_data_b));

  // table 7 refused in both sets
  for (int set = 0; set < 2; set++) begin
    table_select(TABLE_RESERVED, set);
    reg_write(AJG_REG_COLOR_INDEX, 32'(test_rng.range(0, DG_LAST)));
    reg_write(AJG_REG_COLOR_DATA_B, test_rng.next());
    table_data(1, test_rng.next(), result);
    table_data(0, 0, result);
    check_port_regs("table 7 refused");
  end

  // both sets of every table, COLOR_DATA with random PSTRB
  table_random_strb = 1;
  load_set(0, TABLES_RANDOM);
  load_set(1, TABLES_RANDOM);
  table_random_strb = 0;

  // curve stepping and wrap at M, by a read and a write
  curve = test_rng.range(0, 5);
  for (int set = 0; set < 2; set++) begin
    int last;
    last = curve < 3 ? DG_LAST : RG_LAST;
    table_select(curve, set);
    reg_write(AJG_REG_COLOR_INDEX, last - 1);
    table_data(0, 0, result);
    reg_expect(AJG_REG_COLOR_INDEX, 32'hFFFF_FFFF, last, "curve index after a read");
    table_data(1, test_rng.next(), result);
    reg_expect(AJG_REG_COLOR_INDEX, 32'hFFFF_FFFF, 0, "curve index wrapped at M");
    curve = curve < 3 ? curve + 3 : curve - 3;
  end

  // 3D LUT carries: R into G, G into B, and the wrap of B
  begin
    bit [31:0] starts[4] = '{32'h0003_0510, 32'h0003_1010, 32'h0010_1010, 32'h000F_0A07};
    bit [31:0] steps[4] = '{32'h0003_0600, 32'h0004_0000, 32'h0000_0000, 32'h000F_0A08};
    for (int i = 0; i < 4; i++) begin
      bit write;
      write = test_rng.chance(50);
      table_select(TABLE_LUT, i % 2);
      reg_write(AJG_REG_COLOR_INDEX, starts[i]);
      reg_write(AJG_REG_COLOR_DATA_B, test_rng.next());
      table_data(write, test_rng.next(), result);
      reg_expect(AJG_REG_COLOR_INDEX, 32'hFFFF_FFFF, steps[i], $sformatf("3D LUT index after 0x%06h", starts[i]));
      if (!write)
        reg_expect(AJG_REG_COLOR_DATA_B, 32'hFFFF_FFFF, 32'(ajg_model_table_read_b(TABLE_LUT, i % 2, int'(starts[i]))),
                   "COLOR_DATA_B after a 3D LUT read");
    end
  end

  // indices outside the table, refused without a change
  for (int i = 0; i < 10; i++) begin
    int table_number;
    bit set;
    table_number = test_rng.range(0, TABLE_LUT);
    set = test_rng.chance(50);
    if (table_number < TABLE_LUT) begin
      int last;
      last = table_number < 3 ? DG_LAST : RG_LAST;
      index = test_rng.chance(50) ? last + 1 : test_rng.range(last + 1, 255);
    end else begin
      bit [4:0] node[3];
      for (int k = 0; k < 3; k++) node[k] = 5'(test_rng.range(0, LUT_LAST));
      node[test_rng.range(0, 2)] = test_rng.chance(50) ? 5'd17 : 5'(test_rng.range(17, 31));
      index = {11'b0, node[2], 3'b0, node[1], 3'b0, node[0]};
    end
    table_select(table_number, set);
    reg_write(AJG_REG_COLOR_INDEX, index);
    reg_write(AJG_REG_COLOR_DATA_B, test_rng.next());
    table_data(1, test_rng.next(), result);
    table_data(0, 0, result);
    check_port_regs($sformatf("table %0d index 0x%06h refused", table_number, index));
  end

  // every entry of both sets
  check_set(0, "read back");
  check_set(1, "read back");
  $display("color_tables: %0d COLOR_DATA accesses, %0d refused", table_accesses, table_refusals);
endtask

// Set B rewritten while set A is shown, then SET switched by a COMMIT in
// T - 1 (this frame); set A rewritten, then switched back by a COMMIT in T
// (next frame)
task automatic test_color_set_switch(int seed);
  regfile_t regs;
  frame_report_t report;
  longint first, latch;
  int index;

  init_bench(seed, 2_500_000);
  stop_after_errors();
  color_memory(120);
  regs = small_config(test_rng.chance(50) ? FMT_ARGB8888 : FMT_ARGB2101010, test_rng.chance(50), test_rng.range(0, 3),
                      test_rng.chance(50));
  $display("color_set_switch: %s", setting_text(regs));
  fill_image(regs, 0, seed);
  load_set(0, TABLES_MIXED);
  regs[AJG_REG_COLOR_CTRL/4] = 32'h7;
  start_block(regs);
  next_frame(report);

  // set B loaded while set A is in use
  table_waits_beyond = 0;
  $display("[%0d] color_set_switch: loading set B during frame %0d", cycle, mon.frames_started - 1);
  load_set(1, TABLES_MIXED);
  $display("[%0d] color_set_switch: set B loaded, %0d accesses waited past their minimum", cycle, table_waits_beyond);
  if (table_waits_beyond == 0) tb_error("color_set_switch: no table write waited for a pixel read");

  // COMMIT in T - 1: set B from this frame
  index = mon.frames_started;
  frame_start(index, first);
  latch = latch_cycle_of(first);
  reg_write(AJG_REG_COLOR_CTRL, 32'h17);
  apb.write_at(AJG_REG_COMMIT, 1, latch - 1);
  wait_until(latch + 2);
  reg_expect(AJG_REG_STATUS, 1 << AJG_STATUS_COMMIT_PENDING, 0, "COMMIT of SET in T - 1");
  expect_active_color(32'h17, "COMMIT of SET in T - 1");
  reg_write(AJG_REG_INT_STATUS, 1 << AJG_INT_FRAME_END);
  next_frame(report);

  // set A rewritten while set B is in use
  load_set(0, TABLES_MIXED);

  // COMMIT in T: set A from the next frame
  index = mon.frames_started;
  frame_start(index, first);
  latch = latch_cycle_of(first);
  reg_write(AJG_REG_COLOR_CTRL, 32'h07);
  apb.write_at(AJG_REG_COMMIT, 1, latch);
  wait_until(latch + 2);
  reg_expect(AJG_REG_STATUS, 1 << AJG_STATUS_COMMIT_PENDING, 1 << AJG_STATUS_COMMIT_PENDING, "COMMIT of SET in T");
  expect_active_color(32'h17, "COMMIT of SET in T, this frame");
  reg_write(AJG_REG_INT_STATUS, 1 << AJG_INT_FRAME_END);
  next_frame(report);
  frame_start(index + 1, first);
  wait_until(latch_cycle_of(first) + 2);
  expect_active_color(32'h07, "COMMIT of SET in T, next frame");
  next_frame(report);
endtask

// Accesses to the active set of an enabled stage are refused; the other
// set, and the active set of a disabled stage, are not. Each stage
// combination is active for one frame, then the generator is stopped with
// stages still on.
task automatic test_color_refused(int seed);
  regfile_t regs;
  frame_report_t report;
  table_result_t result;
  bit [31:0] ctrl[8], data_b, index_before, data_b_before;
  int order[8] = '{0, 1, 2, 3, 4, 5, 6, 7};

  init_bench(seed, 2_000_000);
  stop_after_errors();
  color_memory(120);
  regs = small_config(FMT_ARGB8888, test_rng.chance(50), test_rng.range(0, 3), test_rng.chance(50));
  $display("color_refused: %s", setting_text(regs));
  fill_image(regs, 0, seed);
  load_set(0, TABLES_MIXED);
  load_set(1, TABLES_MIXED);
  for (int i = 7; i > 0; i--) begin
    int j, swap;
    j = test_rng.range(0, i);
    swap = order[i];
    order[i] = order[j];
    order[j] = swap;
  end
  for (int r = 0; r < 8; r++) ctrl[r] = 32'(order[r]) | (32'(test_rng.range(0, 1)) << AJG_COLOR_SET);
  ctrl[7] = 32'h7 | (ctrl[7] & 32'h10);

  regs[AJG_REG_COLOR_CTRL/4] = ctrl[0];
  start_block(regs);
  for (int r = 0; r <= 8; r++) begin
    longint first;
    if (r < 8) begin
      frame_start(r, first);
      wait_until(latch_cycle_of(first) + 2);
      expect_active_color(ctrl[r], $sformatf("round %0d", r));
    end else begin
      stop_in_blanking("color_refused");
      wait_stopped();
      expect_active_color(ctrl[7], "stopped");
    end
    $display("[%0d] color_refused: round %0d, %s%s", cycle, r, color_ctrl_text(active_regs[AJG_REG_COLOR_CTRL/4]),
             r == 8 ? ", generator stopped" : "");
    for (int t = 0; t < 7; t++)
      for (int set = 0; set < 2; set++) begin
        bit [31:0] index;
        bit refused;
        index = table_index(t, test_rng.range(0, table_entries(t) - 1));
        refused = table_refused(active_regs[AJG_REG_COLOR_CTRL/4], 32'(t) | (32'(set) << AJG_COLOR_TABLE_SET), index);
        table_write(t, set, index, test_rng.next(), test_rng.next(), result);
        if (refused) begin
          reg_expect(AJG_REG_COLOR_INDEX, 32'hFFFF_FFFF, index, "COLOR_INDEX after a refused write");
          data_b_before = mon.color_data_b;
        end
        table_read(t, set, index, result, data_b);
        if (refused) begin
          reg_expect(AJG_REG_COLOR_INDEX, 32'hFFFF_FFFF, index, "COLOR_INDEX after a refused read");
          reg_expect(AJG_REG_COLOR_DATA_B, 32'hFFFF_FFFF, data_b_before, "COLOR_DATA_B after a refused read");
        end else if (result.data !== 32'(ajg_model_table_read(t, set, int'(index))) ||
                     data_b !== 32'(t == TABLE_LUT ? ajg_model_table_read_b(t, set, int'(index)) : 0))
          tb_error($sformatf("round %0d: table %0d set %0d index 0x%06h reads 0x%08h B 0x%04h after its write", r, t,
                             set, index, result.data, data_b));
      end
    if (r < 7) begin
      reg_write(AJG_REG_COLOR_CTRL, ctrl[r+1]);
      commit_expect(1, "next stage combination");
    end
    if (r < 8) next_frame(report);
  end

  // stages off while stopped: everything reads back as the model holds it
  reg_write(AJG_REG_COLOR_CTRL, 0);
  commit_expect(1, "stages off while stopped");
  wait_cycles(4);
  expect_active_color(0, "stages off");
  check_set(0, "after the refused accesses");
  check_set(1, "after the refused accesses");
  $display("color_refused: %0d COLOR_DATA accesses, %0d refused", table_accesses, table_refusals);
  if (table_refusals == 0) tb_error("color_refused: no access refused");
endtask

// Table accesses in the window, each completion checked against the wait
// rule, at the eye cadence and at one pair every cycle
task automatic test_color_wait(int seed);
  regfile_t regs;
  frame_report_t report;
  table_result_t result;
  bit [31:0] data_b;
  int nums[2] = '{33, 1};
  int dens[2] = '{50, 1};
  int frame = 0;

  init_bench(seed, 2_500_000);
  stop_after_errors();
  color_memory(100);
  // a 128-pixel window line, 64 pairs
  regs = small_config(FMT_ARGB8888, test_rng.chance(50), test_rng.chance(50) ? 1 : 3, test_rng.chance(50));
  regs[AJG_REG_SRC_H/4] = 128;
  regs[AJG_REG_PITCH/4] = pitch_for(regs[AJG_REG_SRC_W/4], 4, regs[AJG_REG_LAYOUT/4][0]);
  $display("color_wait: %s", setting_text(regs));
  fill_image(regs, 0, seed);
  load_set(0, TABLES_MIXED);
  load_set(1, TABLES_MIXED);
  mon.record_window = 1;
  table_check_wait = 1;

  for (int phase = 0; phase < 2; phase++) begin
    regs[AJG_REG_CADENCE_NUM/4] = nums[phase];
    regs[AJG_REG_CADENCE_DEN/4] = dens[phase];
    regs[AJG_REG_COLOR_CTRL/4] = 32'h7;
    table_wait_max = 0;
    table_waits_beyond = 0;
    table_accesses = 0;
    if (phase == 0) start_block(regs);
    else begin
      stop_in_blanking("color_wait");
      wait_stopped();
      program_regs(regs);
      commit_expect(1, "cadence 1/1");
      frame = mon.frames_started;
      reg_write(AJG_REG_CTRL, ctrl_value(1, 0));
    end

    for (int f = 0; f < 4; f++) begin
      longint first, window_end;
      bit [31:0] next;
      next = 32'(test_rng.range(1, 7)) | (32'(test_rng.range(0, 1)) << AJG_COLOR_SET);
      frame_start(frame, first);
      wait_until(latch_cycle_of(first) + 2);
      $display("[%0d] color_wait: cadence %0d/%0d, frame %0d, %s", cycle, nums[phase], dens[phase], frame,
               color_ctrl_text(active_regs[AJG_REG_COLOR_CTRL/4]));
      reg_write(AJG_REG_COLOR_CTRL, next);
      commit_expect(1, "next stage combination");
      window_end = first + window_de_offset(active_regs, out_w(active_regs) - 2, out_h(active_regs) - 1) + 40;
      while (cycle < window_end) begin
        int t;
        bit set;
        bit [31:0] index;
        t = test_rng.range(0, TABLE_LUT);
        set = active_regs[AJG_REG_COLOR_CTRL/4][AJG_COLOR_SET] ^ test_rng.chance(75);
        index = table_index(t, test_rng.range(0, table_entries(t) - 1));
        if (test_rng.chance(50)) table_write(t, set, index, test_rng.next(), test_rng.next(), result);
        else table_read(t, set, index, result, data_b);
      end
      next_frame(report);
      frame++;
    end
    $display("color_wait: cadence %0d/%0d, longest wait %0d cycles, %0d of %0d accesses waited past their minimum",
             nums[phase], dens[phase], table_wait_max, table_waits_beyond, table_accesses);
    if (table_waits_beyond == 0) tb_error($sformatf("color_wait: no access waited at cadence %0d/%0d", nums[phase],
                                                     dens[phase]));
  end
  table_check_wait = 0;
  mon.record_window = 0;
endtask

// COLOR_DATA access whose access phase spans the release of rst_n. It
// completes one cycle after the first cycle out of reset (two for a read).
task automatic reset_with_table_access(bit write, bit [31:0] data, output table_result_t result);
  longint release_cycle;
  logic [31:0] rdata;
  longint want;

  rst_n <= 0;
  wait_cycles(3);
  release_cycle = cycle + 3;
  fork
    apb.access(write, AJG_REG_COLOR_DATA, data, 4'hF, 16, rdata, result.slverr, result.access_cycle,
               result.done_cycle);
    begin
      wait_until(release_cycle - 1);
      rst_n <= 1;
      quiet_until = release_cycle + 2;
      frames_at_reset = mon.frames_closed;
    end
  join
  result.data = rdata;
  // A = release_cycle + 2, the first cycle after the internal reset, and
  // the held transfer is refused in A + 1.
  want = release_cycle + 3;
  $display("[%0d] COLOR_DATA %s through reset: rst_n high in cycle %0d, completed in %0d", cycle,
           write ? "write" : "read", release_cycle, result.done_cycle);
  if (result.done_cycle != want || !result.slverr)
    tb_error($sformatf("COLOR_DATA %s through reset completed in cycle %0d with PSLVERR %0d, expected %0d with",
                       write ? "write" : "read", result.done_cycle, result.slverr, want));
endtask

// rst_n falls now, between clock edges. A COLOR_DATA write that completes in
// this cycle has taken the RAMs and writes its entry at the next edge,
// although its transfer is held through the reset and refused after it, so
// the model takes that write here.
task automatic reset_fall(output bit landed);
  int table_number = mon.color_table[AJG_COLOR_TABLE_MSB:AJG_COLOR_TABLE_LSB];
  landed = apb_psel && apb_penable && apb_pwrite && {apb_paddr[11:2], 2'b00} == AJG_REG_COLOR_DATA &&
      apb_pready === 1'b1 && apb_pslverr === 1'b0 && table_number != TABLE_RESERVED;
  if (landed) begin
    ajg_model_table_write(table_number, mon.color_table[AJG_COLOR_TABLE_SET], int'(mon.color_index), int'(apb_pwdata),
                          int'(mon.color_data_b));
    $display("[%0d] COLOR_DATA write of table %0d index 0x%06h taken in the cycle in which rst_n falls", cycle,
             table_number, mon.color_index);
  end
  rst_n = 0;
endtask

// rst_n low for a few cycles, with a table load cut short. Both change at
// the falling edge, so the transfer in progress at that edge is the one that
// spans the reset, and the load starts no other.
task automatic reset_table_load(output longint release_cycle);
  bit landed;
  @(negedge clk);
  table_abort = 1;
  table_resets++;
  reset_fall(landed);
  wait_cycles(4);
  release_cycle = cycle + 1;
  rst_n <= 1;
  quiet_until = release_cycle + 2;
  frames_at_reset = mon.frames_closed;
endtask

// Expected completion of the transfer that spanned a reset
task automatic check_load_after_reset(longint release_cycle, string what);
  bit table_port = apb.last_addr == AJG_REG_COLOR_DATA;
  longint want = release_cycle + (table_port ? 3 : 2);
  $display("[%0d] %s: rst_n high in cycle %0d, the %s of 0x%03h in progress completed in %0d", cycle, what,
           release_cycle, apb.last_write ? "write" : "read", apb.last_addr, apb.last_done);
  if (apb.last_done != want || apb.last_slverr != table_port)
    tb_error($sformatf("%s: transfer of 0x%03h in progress completed in cycle %0d with PSLVERR %0d, expected %0d with PSLVERR %0d",
                       what, apb.last_addr, apb.last_done, apb.last_slverr, want, table_port));
  reg_expect(AJG_REG_COLOR_CTRL, 32'hFFFF_FFFF, 0, $sformatf("%s: COLOR_CTRL", what));
  check_port_regs(what);
  if (mon.color_table != 0 && apb.last_addr != AJG_REG_COLOR_TABLE)
    tb_error($sformatf("%s: COLOR_TABLE mirror 0x%08h", what, mon.color_table));
endtask

// Resets during a table load (in a COLOR_DATA wait, then in a run of
// writes) and in mid-frame with the stages on, each with the tables read
// back; COLOR_DATA accesses spanning the release
task automatic test_color_reset(int seed);
  regfile_t regs;
  frame_report_t report;
  table_result_t result;
  longint first, release_cycle;

  init_bench(seed, 2_500_000);
  stop_after_errors();
  color_memory(100);
  regs = small_config(FMT_ARGB8888, test_rng.chance(50), test_rng.chance(50) ? 1 : 3, test_rng.chance(50));
  regs[AJG_REG_CADENCE_DEN/4] = 1;
  $display("color_reset: %s, cadence 1/1", setting_text(regs));
  fill_image(regs, 0, seed);
  load_set(0, TABLES_MIXED);
  load_set(1, TABLES_MIXED);
  regs[AJG_REG_COLOR_CTRL/4] = 32'h7;
  start_block(regs);
  next_frame(report);

  // in a COLOR_DATA wait: the 3D LUT of set B loaded in the window
  frame_start(1, first);
  wait_until(first + window_de_offset(active_regs, 0, 0));
  table_abort = 0;
  fork
    load_table(TABLE_LUT, 1, TABLES_RANDOM);
    begin
      int low = 0;
      longint give_up = cycle + 100_000;
      // PREADY still low in A + 1 is a wait past the minimum
      while (low < 2 && cycle < give_up) begin
        @(posedge clk);
        if (apb_psel && apb_penable && apb_paddr == AJG_REG_COLOR_DATA && apb_pready !== 1'b1) low++;
        else low = 0;
      end
      if (low < 2) tb_error("color_reset: no COLOR_DATA access waited in the window");
      $display("[%0d] color_reset: reset in the wait of a COLOR_DATA access from cycle %0d", cycle, cycle - 1);
      reset_table_load(release_cycle);
    end
  join
  check_load_after_reset(release_cycle, "reset in a COLOR_DATA wait");
  check_set(0, "after a reset in a wait");
  check_set(1, "after a reset in a wait");

  // in a run of writes, stopped
  table_abort = 0;
  fork
    load_table(test_rng.range(0, TABLE_LUT), test_rng.chance(50), TABLES_RANDOM);
    begin
      wait_cycles(test_rng.range(20, 600));
      $display("[%0d] color_reset: reset in a run of table writes", cycle);
      reset_table_load(release_cycle);
    end
  join
  check_load_after_reset(release_cycle, "reset in a run of writes");
  check_set(0, "after a reset in a run of writes");
  check_set(1, "after a reset in a run of writes");
  table_abort = 0;

  // the tables as left, shown with the stages on
  start_block(regs);
  next_frame(report);

  // in mid-frame with the stages on, a COLOR_DATA write in the first cycle
  frame_start(mon.frames_started, first);
  wait_until(first + window_de_offset(active_regs, 10, 8) + test_rng.range(0, 300));
  reset_with_table_access(1, test_rng.next(), result);
  check_port_regs("write through a mid-frame reset");
  if (mon.color_index != 0) tb_error($sformatf("COLOR_INDEX mirror %0d after a refused write through reset", mon.color_index));
  check_set(0, "after a mid-frame reset");
  check_set(1, "after a mid-frame reset");
  regs[AJG_REG_COLOR_CTRL/4] = 32'h17;
  start_block(regs);
  next_frame(report);

  // again with a read in the first cycle
  frame_start(mon.frames_started, first);
  wait_until(first + window_de_offset(active_regs, 20, 3) + test_rng.range(0, 300));
  reset_with_table_access(0, 0, result);
  if (result.data !== 32'h0)
    tb_error($sformatf("COLOR_DATA read refused through reset returned 0x%08h, expected 0", result.data));
  check_port_regs("read through a mid-frame reset");
  regs[AJG_REG_COLOR_CTRL/4] = 32'h7;
  start_block(regs);
  clean_frames(1);

  // a mid-frame reset with no transfer in progress
  reg_write(AJG_REG_COLOR_TABLE, 32'h105);
  reg_write(AJG_REG_COLOR_INDEX, 32'h3_0201);
  reg_write(AJG_REG_COLOR_DATA_B, 32'h123);
  frame_start(mon.frames_started, first);
  wait_until(first + window_de_offset(active_regs, 4, 12) + test_rng.range(0, 300));
  reset_block(4);
  wait_cycles(2);
  reg_expect(AJG_REG_COLOR_CTRL, 32'hFFFF_FFFF, 0, "COLOR_CTRL after a mid-frame reset");
  reg_expect(AJG_REG_COLOR_TABLE, 32'hFFFF_FFFF, 0, "COLOR_TABLE after a mid-frame reset");
  reg_expect(AJG_REG_COLOR_INDEX, 32'hFFFF_FFFF, 0, "COLOR_INDEX after a mid-frame reset");
  reg_expect(AJG_REG_COLOR_DATA_B, 32'hFFFF_FFFF, 0, "COLOR_DATA_B after a mid-frame reset");
  start_block(regs);
  clean_frames(2);
endtask

// ONE RESET AGAINST ONE ACCESS
// A COLOR_DATA access at the current COLOR_TABLE and COLOR_INDEX, with rst_n
// falling `phase` ps into cycle A + 1 + `waits`. The test predicts whether
// the access takes the RAMs in that cycle (`taken`), and a write that does
// is given to the model. The held transfer is checked after the release.
task automatic reset_in_access(bit write, bit [31:0] data, int waits, int phase, bit taken, longint read_from,
                               longint read_to, string what);
  table_result_t result;
  logic [31:0] rdata;
  longint access_cycle, reset_cycle, release_cycle;
  bit landed;

  fork
    apb.access(write, AJG_REG_COLOR_DATA, data, 4'hF, TABLE_WAIT_LIMIT, rdata, result.slverr, result.access_cycle,
               result.done_cycle);
    begin
      do @(posedge clk); while (!(apb_psel && apb_penable && {apb_paddr[11:2], 2'b00} == AJG_REG_COLOR_DATA));
      access_cycle = cycle;
      repeat (waits) @(posedge clk);
      #(phase);
      reset_cycle = cycle;
      table_resets++;
      reset_fall(landed);
      wait_cycles(4);
      release_cycle = cycle + 1;
      rst_n <= 1;
      quiet_until = release_cycle + 2;
      frames_at_reset = mon.frames_closed;
    end
  join
  $display("[%0d] %s: access cycle %0d, rst_n falls %0d ps into cycle %0d, %s", cycle, what, access_cycle, phase,
           reset_cycle, taken ? "taken in that cycle" : "waiting");

  if (reset_cycle != access_cycle + 1 + waits)
    tb_error($sformatf("%s: rst_n fell in cycle %0d, wanted %0d", what, reset_cycle, access_cycle + 1 + waits));
  if (waits > 0 && (access_cycle + 1 < read_from || reset_cycle > read_to))
    tb_error($sformatf("%s: cycles %0d to %0d are not all read cycles of the stage (%0d to %0d)", what,
                       access_cycle + 1, reset_cycle, read_from, read_to));
  if (write && landed != taken)
    tb_error($sformatf("%s: PREADY %0d in the cycle in which rst_n fell", what, landed));
  check_load_after_reset(release_cycle, what);
endtask

// Reads back both sets of the table, and random entries of every other table
task automatic check_after_phase_reset(int table_number, string what);
  table_result_t result;
  bit [31:0] index, data_b;

  for (int set = 0; set < 2; set++) check_table(table_number, set, what);
  for (int t = 0; t < 7; t++)
    if (t != table_number)
      for (int i = 0; i < 6; i++) begin
        bit set;
        set = test_rng.chance(50);
        index = table_index(t, test_rng.range(0, table_entries(t) - 1));
        table_read(t, set, index, result, data_b);
        if (result.data !== 32'(ajg_model_table_read(t, set, int'(index))) ||
            data_b !== 32'(t == TABLE_LUT ? ajg_model_table_read_b(t, set, int'(index)) : 0))
          tb_error($sformatf("%s: table %0d set %0d index 0x%06h reads 0x%08h B 0x%04h, model 0x%08h B 0x%04h", what,
                             t, set, index, result.data, data_b, ajg_model_table_read(t, set, int'(index)),
                             t == TABLE_LUT ? ajg_model_table_read_b(t, set, int'(index)) : 0));
      end
endtask

// rst_n falls at three phases of a cycle (1 ps after the rising edge, at the
// falling edge and 1 ps before the next rising edge), against COLOR_DATA
// writes and reads of every table kind, each taken in that cycle or waiting
// for pixel reads of its stage. Every reset is followed by a read back of
// both sets of the table and of random entries of the others, and the test
// ends with both sets read back in full.
task automatic test_color_reset_phase(int seed);
  localparam int PHASES[3] = '{1, 1111, 2221};
  regfile_t regs;
  int kinds[3] = '{0, 3, TABLE_LUT};  // first table of each kind

  init_bench(seed, 6_000_000);
  stop_after_errors();
  color_memory(100);
  regs = small_config(FMT_ARGB8888, test_rng.chance(50), test_rng.chance(50) ? 1 : 3, test_rng.chance(50));
  regs[AJG_REG_CADENCE_DEN/4] = 1;
  $display("color_reset_phase: %s, cadence 1/1", setting_text(regs));
  fill_image(regs, 0, seed);
  load_set(0, TABLES_RANDOM);
  load_set(1, TABLES_RANDOM);

  foreach (kinds[k])
    for (int waiting = 0; waiting < 2; waiting++)
      for (int write = 0; write < 2; write++)
        foreach (PHASES[p]) begin
          int table_number;
          bit set;
          bit [31:0] index, data;
          longint read_from = 0, read_to = 0;
          int waits = 0;
          string what;

          table_number = kinds[k] + (kinds[k] < TABLE_LUT ? test_rng.range(0, 2) : 0);
          index = table_index(table_number, test_rng.range(0, table_entries(table_number) - 1));
          data = test_rng.next();
          set = test_rng.chance(50);
          what = $sformatf("color_reset_phase: %s of table %0d set %s index 0x%06h, %s, rst_n %0d ps into the cycle",
                           write ? "write" : "read", table_number, set ? "B" : "A", index,
                           waiting ? "waiting" : "taken", PHASES[p]);

          if (waiting) begin
            // In the middle of a window line the stage reads its RAMs in
            // every cycle, so the access waits until the reset.
            longint first, start;
            int line;
            regs[AJG_REG_COLOR_CTRL/4] = 32'h7 | (32'(!set) << AJG_COLOR_SET);
            start_block(regs);
            frame_start(mon.frames_started, first);
            table_select(table_number, set);
            reg_write(AJG_REG_COLOR_INDEX, index);
            if (table_number == TABLE_LUT) reg_write(AJG_REG_COLOR_DATA_B, test_rng.next());
            line = test_rng.range(2, out_h(active_regs) - 3);
            read_from = first + window_de_offset(active_regs, 0, line) + table_read_delay(table_number);
            read_to = first + window_de_offset(active_regs, out_w(active_regs) - 2, line) +
                table_read_delay(table_number);
            waits = test_rng.range(1, 8);
            start = read_from - 3 + test_rng.range(0, 4);
            if (cycle >= start) tb_error($sformatf("%s: window line %0d passed before the access", what, line));
            wait_until(start);
          end else begin
            table_select(table_number, set);
            reg_write(AJG_REG_COLOR_INDEX, index);
            if (table_number == TABLE_LUT) reg_write(AJG_REG_COLOR_DATA_B, test_rng.next());
          end
          mirror_settle();
          reset_in_access(write, data, waits, PHASES[p], !waiting, read_from, read_to, what);
          check_after_phase_reset(table_number, what);
        end

  check_set(0, "color_reset_phase: at the end");
  check_set(1, "color_reset_phase: at the end");
  $display("color_reset_phase: %0d resets", table_resets);
endtask
