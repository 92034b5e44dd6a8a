// Compressed-layout tests, included in module tb.

localparam longint HDR0_SURFACE = 40'h03_0000_0000;
localparam longint HDR1_SURFACE = 40'h03_0010_0000;
localparam longint OVL_HDR_SURFACE = 40'h03_0020_0000;
localparam int COMP_LEAD = 20;  // prefetch lines ahead of the first window line, base layer alone
localparam int COMP_MIN_LINE = 320;  // shortest line of the small frames, in cycles

// Beats of one frame at the AXI port, and the model's figures for it
typedef struct {
  longint ar_beats;
  longint r_beats;
  longint header_beats;
  longint model_beats;
  longint model_header;
  longint model_raw;
  bit     countable;  // every enabled layer in TILE32C
} comp_count_t;

comp_count_t comp_counts[longint];  // by the first cycle of the frame
longint comp_window_first = -1;
longint comp_window_ar;
longint comp_window_r;
longint comp_window_header;
longint comp_applied = -1;
longint comp_frames_counted = 0;
longint comp_beats_total = 0;
longint comp_raw_total = 0;

// MODEL REGISTERS
function automatic void comp_model_headers(const ref regfile_t regs);
  for (int offset = AJG_REG_HDR0_BASE_LO; offset <= AJG_REG_OVL_HDR_PITCH; offset += 4)
    ajg_model_set(offset, regs[offset/4]);
endfunction

// BEAT COUNT
// A frame's reads start at its prefetch, after its first cycle, and return
// before its last band deadline, so the beats between two first cycles are
// the frame's own in a frame without failure. Sampled at the falling edge,
// after every count of the rising edge before it. The model is asked
// before the next latch, while it still holds the frame's registers and
// band shifts.
function automatic void comp_close_window();
  comp_count_t count;
  count.ar_beats = mem.ar_beats - comp_window_ar;
  count.r_beats = mem.beats_sent - comp_window_r;
  count.header_beats = mem.header_beats - comp_window_header;
  count.countable = compressed(active_regs, LAYER_BASE) &&
                    (!ovl_enabled(active_regs) || compressed(active_regs, LAYER_OVERLAY));
  count.model_beats = -1;
  count.model_header = -1;
  count.model_raw = -1;
  if (count.countable) begin
    count.model_beats = ajg_comp_frame_beats();
    count.model_header = ajg_comp_header_beats();
    count.model_raw = ajg_comp_raw_beats();
  end
  comp_counts[comp_window_first] = count;
endfunction

always @(negedge clk) begin
  if (!rst_n) comp_window_first = -1;
  else begin
    // the model takes the header registers with every applied copy
    if (mon.last_apply_cycle != comp_applied) begin
      comp_applied = mon.last_apply_cycle;
      comp_model_headers(active_regs);
    end
    if (cycle == mon.frame_first && cycle != comp_window_first) begin
      if (comp_window_first >= 0) comp_close_window();
      comp_window_first = cycle;
      comp_window_ar = mem.ar_beats;
      comp_window_r = mem.beats_sent;
      comp_window_header = mem.header_beats;
    end
  end
end

// Compares the beats of a frame without failure with the model, when every
// enabled layer of the frame is TILE32C
task automatic comp_beats_expect(input frame_report_t report, input string what);
  longint first = report.out.first_cycle;
  longint give_up = cycle + frame_cycles(active_regs) + 64;
  comp_count_t count;

  while (!comp_counts.exists(first) && cycle < give_up) @(posedge clk);
  if (!comp_counts.exists(first)) begin
    tb_error($sformatf("%s: frame %0d has no beat count", what, report.out.index));
    return;
  end
  count = comp_counts[first];
  if (!count.countable) begin
    $display("%s: frame %0d read %0d beats, %0d of them header beats (not every layer TILE32C)", what,
             report.out.index, count.ar_beats, count.header_beats);
    return;
  end
  $display("%s: frame %0d read %0d beats at AR and %0d at R, %0d of them header beats; model %0d (%0d header), %0d as TILE32, %0.1f%% saved",
           what, report.out.index, count.ar_beats, count.r_beats, count.header_beats, count.model_beats,
           count.model_header, count.model_raw,
           count.model_raw > 0 ? 100.0 * (count.model_raw - count.ar_beats) / count.model_raw : 0.0);
  if (count.ar_beats != count.model_beats || count.r_beats != count.model_beats)
    tb_error($sformatf("%s: frame %0d read %0d beats at AR and %0d at R, the model counts %0d", what,
                       report.out.index, count.ar_beats, count.r_beats, count.model_beats));
  if (count.header_beats != count.model_header)
    tb_error($sformatf("%s: frame %0d read %0d header beats, the model counts %0d", what, report.out.index,
                       count.header_beats, count.model_header));
  comp_frames_counted++;
  comp_beats_total += count.ar_beats;
  comp_raw_total += count.model_raw;
endtask

task automatic comp_beats_summary(string what);
  $display("%s: %0d frames counted, %0d beats against %0d as TILE32, %0.1f%% saved", what, comp_frames_counted,
           comp_beats_total, comp_raw_total,
           comp_raw_total > 0 ? 100.0 * (comp_raw_total - comp_beats_total) / comp_raw_total : 0.0);
  if (comp_frames_counted == 0) tb_error($sformatf("%s: no frame was counted", what));
endtask

// SETTINGS
// Bytes per tile column of a header surface for `rows` source rows, with a
// margin tile row and `spare` more beats of records
function automatic int comp_header_pitch(int rows, int spare);
  int records = (rows + 31) / 32 + 1;
  return (records * COMP_RECORD_BYTES + COMP_HDR_ALIGN - 1) / COMP_HDR_ALIGN * COMP_HDR_ALIGN +
         COMP_HDR_ALIGN * spare;
endfunction

// Header base in a surface region. With `straddle` set, the beat that holds
// the records of the first tile row of the crop in its first tile column is
// the last beat of a 4 KB page, so a band whose records run past it must
// split its header read there.
function automatic longint comp_header_base(longint surface, int pitch, int src_x, int src_y, bit straddle);
  int column = src_x / 32;
  int beat = (src_y / 32) / (32 / COMP_RECORD_BYTES);
  if (straddle) return surface + 65536 - COMP_HDR_ALIGN * (beat + 1) - column * pitch;
  return surface + COMP_HDR_ALIGN * test_rng.range(0, 127);
endfunction

// Makes the base layer of a register set TILE32C, with a header surface
// for each buffer sized for the crop and `margin` more rows
function automatic void comp_base_layout(ref regfile_t regs, input int margin, input bit straddle);
  int rows = regs[AJG_REG_SRC_Y/4] + regs[AJG_REG_SRC_H/4] + margin;
  int pitch = comp_header_pitch(rows, test_rng.range(0, 2));
  longint hdr0 = comp_header_base(HDR0_SURFACE, pitch, regs[AJG_REG_SRC_X/4] - margin,
                                  regs[AJG_REG_SRC_Y/4] - margin, straddle);
  longint hdr1 = comp_header_base(HDR1_SURFACE, pitch, regs[AJG_REG_SRC_X/4] - margin,
                                  regs[AJG_REG_SRC_Y/4] - margin, straddle);
  regs[AJG_REG_LAYOUT/4] = LAYOUT_TILE32C;
  regs[AJG_REG_HDR_PITCH/4] = pitch;
  regs[AJG_REG_HDR0_BASE_LO/4] = hdr0[31:0];
  regs[AJG_REG_HDR0_BASE_HI/4] = hdr0[39:32];
  regs[AJG_REG_HDR1_BASE_LO/4] = hdr1[31:0];
  regs[AJG_REG_HDR1_BASE_HI/4] = hdr1[39:32];
endfunction

// Makes a TILE32 overlay TILE32C, with its own header surface
function automatic void comp_overlay_layout(ref regfile_t regs, input bit straddle);
  int rows = regs[AJG_REG_OVL_SRC_Y/4] + ovl_src_h(regs);
  int pitch = comp_header_pitch(rows, test_rng.range(0, 2));
  longint hdr = comp_header_base(OVL_HDR_SURFACE, pitch, regs[AJG_REG_OVL_SRC_X/4], regs[AJG_REG_OVL_SRC_Y/4],
                                 straddle);
  regs[AJG_REG_OVL_LAYOUT/4] = LAYOUT_TILE32C;
  regs[AJG_REG_OVL_HDR_PITCH/4] = pitch;
  regs[AJG_REG_OVL_HDR_BASE_LO/4] = hdr[31:0];
  regs[AJG_REG_OVL_HDR_BASE_HI/4] = hdr[39:32];
endfunction

// Line and frame timing around the window, with lines of at least
// COMP_MIN_LINE cycles and the prefetch `lead` lines ahead of the first
// window line
function automatic void comp_timing(ref regfile_t regs, input int lead);
  int nums[3] = '{1, 3, 1};
  int dens[3] = '{2, 5, 1};
  int cadence = test_rng.range(0, 2);
  int h_start = 2 * test_rng.range(0, 8);
  int h_active = regs[AJG_REG_WIN_X/4] + out_w(regs) + 2 * test_rng.range(0, 8);
  int h_total = h_start + h_active + 2 * test_rng.range(16, 64);
  int win_y = regs[AJG_REG_WIN_Y/4];
  int latch = test_rng.range(1, 3);
  int v_start = latch + 1 + lead - win_y;
  int v_active = win_y + out_h(regs) + test_rng.range(0, 4);

  if (v_start < 0) v_start = 0;
  v_start += test_rng.range(0, 4);
  while (h_total / 2 * dens[cadence] / nums[cadence] < COMP_MIN_LINE) h_total += 2;
  if (h_total < MIN_H_TOTAL) h_total = MIN_H_TOTAL;
  set_timing(regs, h_total, h_start, h_active, v_start + v_active + test_rng.range(2, 8), v_start, v_active,
             nums[cadence], dens[cadence], v_start + win_y - lead, latch);
endfunction

// A TILE32C base layer: crop at (src_x, src_y) shown in an out_w x out_h
// window, with `margin` rows and columns of image past the crop on every
// side for the shift
function automatic regfile_t comp_config(int fmt, int rot, bit mirror, int src_x, int src_y, int ow, int oh,
                                         int margin, bit straddle, int lead);
  regfile_t regs;
  int src_w = rot % 2 ? oh : ow, src_h = rot % 2 ? ow : oh;
  for (int i = 0; i < REG_WORDS; i++) regs[i] = 0;
  set_source(regs, fmt, 1, rot, mirror, src_x, src_y, src_w + margin, src_h + margin);
  regs[AJG_REG_SRC_W/4] = src_w;
  regs[AJG_REG_SRC_H/4] = src_h;
  comp_base_layout(regs, margin, straddle);
  regs[AJG_REG_WIN_X/4] = 2 * test_rng.range(0, 12);
  regs[AJG_REG_WIN_Y/4] = test_rng.range(0, 6);
  regs[AJG_REG_BG_COLOR/4] = test_rng.next() & 32'h3FFF_FFFF;
  regs[AJG_REG_FILL_COLOR/4] = regs[AJG_REG_BG_COLOR/4] ^ 32'h2AAA_AAAA;
  regs[AJG_REG_QOS_LEVEL/4] = test_rng.next() & 32'hFFF;
  regs[AJG_REG_QOS_WM/4] = 16'h0306;
  comp_timing(regs, lead);
  return regs;
endfunction

function automatic string comp_fmt_name(int fmt);
  case (fmt)
    FMT_RGB565: return "RGB565";
    FMT_ARGB8888: return "ARGB8888";
    FMT_ARGB2101010: return "ARGB2101010";
    FMT_NV12: return "NV12";
    FMT_P010: return "P010";
    default: return $sformatf("format %0d", fmt);
  endcase
endfunction

function automatic string comp_pattern_name(int pattern);
  case (pattern)
    PATTERN_RANDOM: return "random";
    PATTERN_SMOOTH: return "smooth";
    PATTERN_SOLID: return "solid";
    PATTERN_LENGTHS: return "every length";
    default: return "mix";
  endcase
endfunction

function automatic string comp_setting(const ref regfile_t regs);
  string text = $sformatf("%s %s ROT %0d MIRROR %0d crop (%0d, %0d) %0d x %0d window (%0d, %0d) %0d x %0d",
                          comp_fmt_name(regs[AJG_REG_FMT/4]), layout_name(layout_of(regs, LAYER_BASE)),
                          regs[AJG_REG_ROT/4][1:0] * 90, regs[AJG_REG_ROT/4][AJG_ROT_MIRROR], regs[AJG_REG_SRC_X/4],
                          regs[AJG_REG_SRC_Y/4], regs[AJG_REG_SRC_W/4], regs[AJG_REG_SRC_H/4], regs[AJG_REG_WIN_X/4],
                          regs[AJG_REG_WIN_Y/4], out_w(regs), out_h(regs));
  if (compressed(regs, LAYER_BASE))
    text = $sformatf("%s, HDR0 0x%010h HDR1 0x%010h HDR_PITCH %0d", text,
                     {regs[AJG_REG_HDR0_BASE_HI/4][7:0], regs[AJG_REG_HDR0_BASE_LO/4]},
                     {regs[AJG_REG_HDR1_BASE_HI/4][7:0], regs[AJG_REG_HDR1_BASE_LO/4]}, regs[AJG_REG_HDR_PITCH/4]);
  if (shift_enabled(regs)) text = $sformatf("%s, SHIFT_MAX %0d", text, shift_limit(regs));
  return $sformatf("%s, H_TOTAL %0d cadence %0d/%0d, %0d bands", text, regs[AJG_REG_H_TOTAL/4],
                   regs[AJG_REG_CADENCE_NUM/4], regs[AJG_REG_CADENCE_DEN/4], band_count(regs));
endfunction

function automatic string comp_overlay_setting(const ref regfile_t regs);
  return $sformatf("overlay %s %s %s PLANE_ALPHA %0d, rectangle (%0d, %0d) %0d x %0d from (%0d, %0d), %s, OVL_HDR 0x%010h pitch %0d",
                   comp_fmt_name(regs[AJG_REG_OVL_FMT/4]), layout_name(layout_of(regs, LAYER_OVERLAY)),
                   regs[AJG_REG_OVL_CTRL/4][AJG_OVL_CTRL_PREMULT] ? "premultiplied" : "coverage",
                   regs[AJG_REG_OVL_CTRL/4][AJG_OVL_CTRL_ALPHA_MSB:AJG_OVL_CTRL_ALPHA_LSB], regs[AJG_REG_OVL_X/4],
                   regs[AJG_REG_OVL_Y/4], regs[AJG_REG_OVL_W/4], regs[AJG_REG_OVL_H/4], regs[AJG_REG_OVL_SRC_X/4],
                   regs[AJG_REG_OVL_SRC_Y/4], ovl_aligned(regs) ? "aligned" : "unaligned",
                   header_base(regs, LAYER_OVERLAY), header_pitch(regs, LAYER_OVERLAY));
endfunction

// IMAGES
// Writes a content pattern into one layer of a register set, in the buffer
// that buf_sel selects, with its header records when the layer is TILE32C.
// Only while the block is stopped, because the model's settings are
// borrowed. With SHIFT_EN the base crop is widened by SHIFT_MAX on every
// side.
task automatic comp_fill(input regfile_t regs, input int layer, input bit buf_sel, input int seed,
                         input int pattern);
  regs[AJG_REG_CTRL/4][AJG_CTRL_BUF_SEL] = buf_sel;
  if (layer == LAYER_BASE && shift_enabled(regs)) begin
    int margin = shift_limit(regs);
    regs[AJG_REG_SRC_X/4] = regs[AJG_REG_SRC_X/4] - margin;
    regs[AJG_REG_SRC_Y/4] = regs[AJG_REG_SRC_Y/4] - margin;
    regs[AJG_REG_SRC_W/4] = regs[AJG_REG_SRC_W/4] + 2 * margin;
    regs[AJG_REG_SRC_H/4] = regs[AJG_REG_SRC_H/4] + 2 * margin;
  end
  regs[AJG_REG_SHIFT_CTRL/4] = 0;
  ajg_model_set(AJG_REG_CTRL, regs[AJG_REG_CTRL/4]);
  for (int offset = AJG_REG_SRC0_BASE_LO; offset <= AJG_REG_QOS_WM; offset += 4)
    ajg_model_set(offset, regs[offset/4]);
  ajg_model_set(AJG_REG_SHIFT_CTRL, 0);
  for (int offset = AJG_REG_OVL_CTRL; offset <= AJG_REG_OVL_H; offset += 4) ajg_model_set(offset, regs[offset/4]);
  comp_model_headers(regs);
  if (layer == LAYER_BASE && !compressed(regs, LAYER_BASE)) ajg_model_fill_image(seed);
  else ajg_model_fill_pattern(layer, seed, pattern);
  mon.apply_copy(active_regs);
  comp_model_headers(active_regs);
endtask

// Counts the rectangle's pixels whose overlay alpha is not zero, so that a
// pattern cannot hide the overlay from the pixel check. Only while the
// block is stopped.
task automatic comp_overlay_visible(input regfile_t regs, input string what);
  int visible = 0, area = regs[AJG_REG_OVL_W/4] * regs[AJG_REG_OVL_H/4];
  ajg_model_set(AJG_REG_ROT, regs[AJG_REG_ROT/4]);
  for (int offset = AJG_REG_OVL_CTRL; offset <= AJG_REG_OVL_H; offset += 4) ajg_model_set(offset, regs[offset/4]);
  comp_model_headers(regs);
  for (int v = regs[AJG_REG_OVL_Y/4]; v < regs[AJG_REG_OVL_Y/4] + regs[AJG_REG_OVL_H/4]; v++)
    for (int u = regs[AJG_REG_OVL_X/4]; u < regs[AJG_REG_OVL_X/4] + regs[AJG_REG_OVL_W/4]; u++) begin
      int x, y;
      ovl_source(regs, u, v, x, y);
      if (ajg_overlay_alpha10(regs[AJG_REG_OVL_FMT/4], int'(ajg_overlay_read(x, y))) != 0) visible++;
    end
  mon.apply_copy(active_regs);
  comp_model_headers(active_regs);
  $display("%s: %0d of the rectangle's %0d pixels have a nonzero overlay alpha", what, visible, area);
  if (area >= 256 && visible == 0) tb_error($sformatf("%s: the overlay is transparent everywhere", what));
endtask

// REGISTERS AND START
// Writes every shadow register of a register set but CTRL, the header
// registers included
task automatic comp_program(input regfile_t regs);
  program_regs(regs);
  for (int offset = AJG_REG_HDR0_BASE_LO; offset <= AJG_REG_OVL_HDR_PITCH; offset += 4)
    if ((regs[offset/4] & rw_mask(offset)) != mon.shadow[offset/4]) reg_write(offset, regs[offset/4]);
endtask

task automatic comp_start(input regfile_t regs);
  comp_program(regs);
  reg_write(AJG_REG_CTRL, regs[AJG_REG_CTRL/4] & 32'h32);
  reg_write(AJG_REG_INT_ENABLE, 0);
  commit_expect(1, "start");
  reg_write(AJG_REG_CTRL, (regs[AJG_REG_CTRL/4] & 32'h32) | 1);
endtask

// A fresh block and memory for one setting, with `frames` frames of the
// setting's length before the watchdog
task automatic comp_bench(int seed, int budget);
  init_bench(seed, cycle + budget);
  mem.lat_min = test_rng.range(10, 60);
  mem.lat_max = mem.lat_min + test_rng.range(0, 200);
  mem.steal_pct = test_rng.range(0, 40);
  mem.arready_pct = test_rng.range(50, 100);
  $display("comp: seed %0d, memory latency %0d to %0d, %0d%% of R cycles stolen, ARREADY %0d%%", seed, mem.lat_min,
           mem.lat_max, mem.steal_pct, mem.arready_pct);
endtask

// Frame `index` (from the start of the run) after its latch, with a page
// flip to buffer 1 committed for the next frame
task automatic comp_flip_after_latch(int index);
  longint first;
  frame_start(index, first);
  wait_until(latch_cycle_of(first) + 2);
  reg_write(AJG_REG_CTRL, ctrl_value(1, 1));
  commit_expect(1, "page flip");
endtask

// Runs a started setting for two frames, the second from buffer 1 when
// `flip` is set, checking the beats of each
task automatic comp_run_frames(string what, bit flip);
  frame_report_t report;
  int index = mon.frames_started;
  if (flip) comp_flip_after_latch(index);
  for (int frame = 0; frame < 2; frame++) begin
    next_frame(report);
    if (report.status[AJG_STATUS_ACTIVE_BUF] != (flip && frame == 1))
      tb_error($sformatf("%s: frame %0d shows buffer %0d", what, report.out.index,
                         report.status[AJG_STATUS_ACTIVE_BUF]));
    comp_beats_expect(report, what);
  end
endtask

// A random crop origin: on the 32 grid, on the 16 grid only, or off both
function automatic int comp_origin(int kind, int low);
  int value;
  case (kind % 3)
    0: value = 32 * test_rng.range(0, 2);
    1: value = 32 * test_rng.range(0, 2) + 16;
    default: begin
      do value = test_rng.range(0, 95); while (value % 16 == 0);
    end
  endcase
  while (value < low) value += 32;
  return value;
endfunction

// TESTS
// Every orientation with and without mirror in both formats, one setting
// each, shown from buffer 0 and then from buffer 1 with its own header
// surface and pattern. Crops are mostly off the 16 and 32 grids.
task automatic test_comp_orient(int seed);
  for (int index = 0; index < 16; index++) begin
    regfile_t regs;
    int rot = index % 4;
    bit mirror = (index / 4) % 2;
    int fmt = index < 8 ? FMT_ARGB8888 : FMT_ARGB2101010;
    int patterns[2];
    comp_bench(seed * 100 + index, 400_000);
    patterns[0] = (seed + index) % PATTERNS;
    patterns[1] = (seed + index + 2) % PATTERNS;
    regs = comp_config(fmt, rot, mirror, comp_origin(index + seed, 0), comp_origin(index + seed + 1, 0),
                       2 * test_rng.range(4, 40), test_rng.range(5, 50), 0, index % 4 == 3, COMP_LEAD);
    $display("comp_orient: setting %0d, %s, patterns %s and %s", index, comp_setting(regs),
             comp_pattern_name(patterns[0]), comp_pattern_name(patterns[1]));
    for (int buf_sel = 0; buf_sel < 2; buf_sel++)
      comp_fill(regs, LAYER_BASE, buf_sel, seed * 1000 + 10 * index + buf_sel, patterns[buf_sel]);
    comp_start(regs);
    comp_run_frames($sformatf("comp_orient %0d", index), 1);
  end
  comp_beats_summary("comp_orient");
endtask

// Crops on and off the grids, tiny, narrow and full-width windows, a header
// read across a 4 KB line, and every pattern, at a random orientation
task automatic test_comp_windows(int seed);
  // out_w, out_h, src_x, src_y, straddle
  int cases[10][5] = '{
      '{2, 1, 1, 3, 0},
      '{MAX_LINE, 6, 17, 33, 0},
      '{MAX_LINE - 32, 20, 31, 1, 0},
      '{64, 48, 16, 16, 0},
      '{96, 64, 32, 32, 0},
      '{40, 17, 15, 47, 0},
      '{48, 40, 33, 100, 1},
      '{2, 33, 47, 95, 1},
      '{160, 3, 63, 127, 1},
      '{24, 70, 1, 120, 1}};
  foreach (cases[index]) begin
    regfile_t regs;
    int rot, pattern;
    bit mirror;
    comp_bench(seed * 100 + index, 800_000);
    rot = test_rng.range(0, 3);
    mirror = test_rng.chance(50);
    // the 4 KB cases read a tile column's records in one band
    if (cases[index][4]) rot = 1 + 2 * test_rng.range(0, 1);
    pattern = (seed + index) % PATTERNS;
    regs = comp_config(test_rng.chance(50) ? FMT_ARGB8888 : FMT_ARGB2101010, rot, mirror, cases[index][2],
                       cases[index][3], cases[index][0], cases[index][1], 0, cases[index][4], COMP_LEAD);
    $display("comp_windows: setting %0d, %s, pattern %s", index, comp_setting(regs), comp_pattern_name(pattern));
    comp_fill(regs, LAYER_BASE, 0, seed * 1000 + index, pattern);
    comp_start(regs);
    comp_run_frames($sformatf("comp_windows %0d", index), 0);
  end
  comp_beats_summary("comp_windows");
endtask

// A TILE32C overlay over a TILE32C base and over LINEAR and TILE32 bases of
// every format, aligned and not, in every orientation
task automatic test_comp_overlay(int seed);
  for (int index = 0; index < 8; index++) begin
    regfile_t regs;
    int rot = index % 4;
    bit mirror = (index / 4 + seed) % 2;
    int base_layout = index % 2 ? LAYOUT_TILE32C : (index / 2) % 2 ? LAYOUT_TILE32 : LAYOUT_LINEAR;
    int ovl_fmt = (index / 2 + seed) % 2 ? FMT_ARGB2101010 : FMT_ARGB8888;
    int fmt, pattern;
    bit two_plane;
    comp_bench(seed * 100 + index, 800_000);
    pattern = (seed + index) % PATTERNS;
    if (base_layout == LAYOUT_TILE32C) fmt = test_rng.chance(50) ? FMT_ARGB8888 : FMT_ARGB2101010;
    else fmt = test_rng.range(FMT_RGB565, FMT_P010);
    two_plane = fmt == FMT_NV12 || fmt == FMT_P010;
    if (base_layout == LAYOUT_TILE32C)
      regs = comp_config(fmt, rot, mirror, comp_origin(index + seed, 0), comp_origin(index + seed + 1, 0),
                         2 * test_rng.range(4, 40), test_rng.range(5, 50), 0, 0, OVL_LEAD);
    else begin
      int ow = 2 * test_rng.range(4, 40), oh = test_rng.range(5, 50);
      regs = comp_config(FMT_ARGB8888, rot, mirror, 0, 0, ow, oh, 0, 0, OVL_LEAD);
      if (two_plane)
        set_yuv_source(regs, fmt, base_layout, rot, mirror, test_rng.range(0, 40), test_rng.range(0, 40),
                       regs[AJG_REG_SRC_W/4], regs[AJG_REG_SRC_H/4], test_rng.range(0, 3));
      else
        set_source(regs, fmt, base_layout, rot, mirror, test_rng.range(0, 40), test_rng.range(0, 40),
                   regs[AJG_REG_SRC_W/4], regs[AJG_REG_SRC_H/4]);
    end
    regs = random_overlay(regs, ovl_fmt, 1, test_rng.chance(25), test_rng.chance(50) ? 255 : test_rng.range(1, 254),
                          (index + index / 2) % 2 == 0, OVL_BUF0);
    comp_overlay_layout(regs, index % 4 == 1);
    $display("comp_overlay: setting %0d, %s, %s, pattern %s", index, comp_setting(regs), comp_overlay_setting(regs),
             comp_pattern_name(pattern));
    comp_fill(regs, LAYER_BASE, 0, seed * 1000 + index, pattern);
    comp_fill(regs, LAYER_OVERLAY, 0, seed * 1000 + index + 500, (pattern + 1) % PATTERNS);
    comp_overlay_visible(regs, $sformatf("comp_overlay %0d", index));
    comp_start(regs);
    comp_run_frames($sformatf("comp_overlay %0d", index), 0);
  end
  comp_beats_summary("comp_overlay");
endtask

// SHIFT_EN with a new random shift before every band event, in every
// orientation and both formats, two settings with a TILE32C overlay too
task automatic test_comp_shift(int seed);
  bit shifts_seen[bit [31:0]];
  for (int index = 0; index < 8; index++) begin
    regfile_t regs;
    int rot = index % 4;
    bit mirror = (index / 4 + seed) % 2;
    int fmt = (index + seed) % 2 ? FMT_ARGB2101010 : FMT_ARGB8888;
    int shift_max, pattern;
    comp_bench(seed * 100 + index, 1_200_000);
    pattern = (seed + index) % PATTERNS;
    shift_max = test_rng.range(1, 40);
    regs = comp_config(fmt, rot, mirror, shift_max + comp_origin(index + seed, 0),
                       shift_max + comp_origin(index + seed + 1, 0), 2 * test_rng.range(4, 40), test_rng.range(5, 50),
                       shift_max, index % 4 == 1, SHIFT_LEAD);
    regs[AJG_REG_SHIFT_CTRL/4] = (shift_max << AJG_SHIFT_CTRL_MAX_LSB) | (1 << AJG_SHIFT_CTRL_EN);
    if (index % 4 == 2 && overlay_built) begin
      regs = random_overlay(regs, fmt, 1, 0, 255, index % 8 == 2, OVL_BUF0);
      comp_overlay_layout(regs, 0);
    end
    $display("comp_shift: setting %0d, %s, pattern %s%s", index, comp_setting(regs), comp_pattern_name(pattern),
             ovl_enabled(regs) ? {", ", comp_overlay_setting(regs)} : "");
    comp_fill(regs, LAYER_BASE, 0, seed * 1000 + index, pattern);
    if (ovl_enabled(regs)) comp_fill(regs, LAYER_OVERLAY, 0, seed * 1000 + index + 500, PATTERN_MIX);
    reg_write(AJG_REG_SHIFT, random_shift(shift_max));
    comp_start(regs);
    fork
      shift_writer(mon.frames_started, 2);
    join_none
    comp_run_frames($sformatf("comp_shift %0d", index), 0);
    wait_writers();
    shift_summary($sformatf("comp_shift %0d", index), 0, 0);
    foreach (mon.shift_events[i]) shifts_seen[mon.shift_events[i].latched] = 1;
  end
  $display("comp_shift: %0d different shifts latched", shifts_seen.num());
  if (shifts_seen.num() < 8) tb_error($sformatf("comp_shift: the bands took %0d different shifts", shifts_seen.num()));
  comp_beats_summary("comp_shift");
endtask

// REGISTER AND COMMIT CHECK CASES
// One commit while stopped, whose cause must be exactly `want`
task automatic comp_commit_case(input regfile_t regs, input cause_t want, input string what);
  comp_program(regs);
  reg_write(AJG_REG_CTRL, regs[AJG_REG_CTRL/4] & 32'h32);
  commit_expect(want == 0, what);
  if (mon.last_cause != want)
    tb_error($sformatf("%s: testbench predicts cause 0x%04h, the case is meant for 0x%04h", what, mon.last_cause,
                       want));
  reg_write(AJG_REG_INT_STATUS, 1 << AJG_INT_COMMIT_REJECT);
endtask

// Reset values, field widths and byte strobes of the header registers and
// the layout fields, INT_ENABLE.DECODE_ERROR, the extended checks 5, 6, 12
// and 13, and header registers written without a commit while frames run.
// On the OVERLAY = 0 build the overlay's header registers read zero and an
// enabled overlay is refused.
task automatic test_comp_regs(int seed);
  regfile_t good, regs, ovl_good;
  frame_report_t report;
  init_bench(seed, 3_000_000);

  // reset values and widths
  for (int offset = AJG_REG_HDR0_BASE_LO; offset <= AJG_REG_OVL_HDR_PITCH; offset += 4) begin
    reg_expect(offset, 32'hFFFF_FFFF, 0, "header register after reset");
    reg_write(offset, 32'hFFFF_FFFF);
    reg_expect(offset, 32'hFFFF_FFFF, rw_mask(offset), "header register width");
  end
  reg_expect(AJG_REG_LAYOUT, 32'hFFFF_FFFF, 0, "LAYOUT after reset");
  reg_expect(AJG_REG_OVL_LAYOUT, 32'hFFFF_FFFF, 0, "OVL_LAYOUT after reset");
  reg_expect(AJG_REG_INT_ENABLE, 32'hFFFF_FFFF, 0, "INT_ENABLE after reset");
  reg_expect(AJG_REG_ERR_INFO, 32'hFFFF_FFFF, 0, "ERR_INFO after reset");
  reg_write(AJG_REG_LAYOUT, 32'hFFFF_FFFF);
  reg_expect(AJG_REG_LAYOUT, 32'hFFFF_FFFF, 3, "LAYOUT width");
  reg_write(AJG_REG_OVL_LAYOUT, 32'hFFFF_FFFF);
  reg_expect(AJG_REG_OVL_LAYOUT, 32'hFFFF_FFFF, overlay_built ? 3 : 0, "OVL_LAYOUT width");
  reg_write(AJG_REG_INT_ENABLE, 32'hFFFF_FFFF);
  reg_expect(AJG_REG_INT_ENABLE, 32'hFFFF_FFFF, 32'hFF, "INT_ENABLE width");
  reg_write(AJG_REG_INT_ENABLE, 0);
  reg_expect(AJG_REG_INT_STATUS, 1 << AJG_INT_DECODE_ERROR, 0, "DECODE_ERROR without a decode error");

  // byte strobes
  reg_write(AJG_REG_HDR1_BASE_LO, 32'h1122_3344);
  apb.write(AJG_REG_HDR1_BASE_LO, 32'hAABB_CCDD, 0, 4'b1001);
  reg_expect(AJG_REG_HDR1_BASE_LO, 32'hFFFF_FFFF, 32'hAA22_33DD, "HDR1_BASE_LO PSTRB");
  reg_write(AJG_REG_HDR_PITCH, 32'h0000_1234);
  apb.write(AJG_REG_HDR_PITCH, 32'hFFFF_56FF, 0, 4'b0010);
  reg_expect(AJG_REG_HDR_PITCH, 32'hFFFF_FFFF, 32'h0000_5634, "HDR_PITCH PSTRB");
  reg_write(AJG_REG_OVL_HDR_BASE_LO, 32'h1122_3344);
  apb.write(AJG_REG_OVL_HDR_BASE_LO, 32'hAABB_CCDD, 0, 4'b0110);
  reg_expect(AJG_REG_OVL_HDR_BASE_LO, 32'hFFFF_FFFF, overlay_built ? 32'h11BB_CC44 : 0, "OVL_HDR_BASE_LO PSTRB");
  for (int offset = AJG_REG_HDR0_BASE_LO; offset <= AJG_REG_OVL_HDR_PITCH; offset += 4) reg_write(offset, 0);
  reg_write(AJG_REG_LAYOUT, 0);
  reg_write(AJG_REG_OVL_LAYOUT, 0);

  // a good setting, then each case alone while stopped
  test_rng = new(64'(seed) * 64'd1000003 + 17);
  good = comp_config(FMT_ARGB8888, 1, 0, 16, 8, 64, 40, 0, 0, OVL_LEAD);
  comp_commit_case(good, 0, "TILE32C ARGB8888");
  regs = good;
  regs[AJG_REG_FMT/4] = FMT_ARGB2101010;
  comp_commit_case(regs, 0, "TILE32C ARGB2101010");

  // check 5
  // the reserved code is held to the LINEAR alignment rule
  regs = good;
  regs[AJG_REG_LAYOUT/4] = LAYOUT_RESERVED;
  comp_commit_case(regs, 1 << AJG_CHECK_CODES, "LAYOUT 3");
  regs[AJG_REG_SRC0_BASE_LO/4] = regs[AJG_REG_SRC0_BASE_LO/4] + 64;
  regs[AJG_REG_PITCH/4] = regs[AJG_REG_PITCH/4] + 64;
  regs[AJG_REG_HDR0_BASE_LO/4] = regs[AJG_REG_HDR0_BASE_LO/4] + 8;
  comp_commit_case(regs, 1 << AJG_CHECK_CODES, "LAYOUT 3 on the LINEAR rule");
  regs[AJG_REG_PITCH/4] = regs[AJG_REG_PITCH/4] + 32;
  comp_commit_case(regs, (1 << AJG_CHECK_CODES) | (1 << AJG_CHECK_ALIGN), "LAYOUT 3 with PITCH off 64 bytes");
  for (int fmt = FMT_RGB565; fmt <= 7; fmt++) begin
    if (fmt == FMT_ARGB8888 || fmt == FMT_ARGB2101010) continue;
    regs = good;
    regs[AJG_REG_FMT/4] = fmt;
    // both planes on 4 KB, so check 6 holds for the two-plane formats
    regs[AJG_REG_PLANE1_OFFSET/4] = 32'h0010_0000;
    comp_commit_case(regs, 1 << AJG_CHECK_CODES, $sformatf("TILE32C with %s", comp_fmt_name(fmt)));
    regs[AJG_REG_LAYOUT/4] = LAYOUT_TILE32;
    if (fmt <= FMT_P010) comp_commit_case(regs, 0, $sformatf("TILE32 with %s", comp_fmt_name(fmt)));
  end

  // check 6: the selected header surface and the pitch
  regs = good;
  regs[AJG_REG_HDR0_BASE_LO/4] = regs[AJG_REG_HDR0_BASE_LO/4] + 16;
  comp_commit_case(regs, 1 << AJG_CHECK_ALIGN, "HDR0_BASE off 32 bytes");
  regs[AJG_REG_CTRL/4] = 32'h2;
  comp_commit_case(regs, 0, "HDR0_BASE off 32 bytes with buffer 1 selected");
  regs[AJG_REG_HDR1_BASE_LO/4] = regs[AJG_REG_HDR1_BASE_LO/4] + 8;
  comp_commit_case(regs, 1 << AJG_CHECK_ALIGN, "HDR1_BASE off 32 bytes with buffer 1 selected");
  regs[AJG_REG_CTRL/4] = 0;
  regs[AJG_REG_HDR0_BASE_LO/4] = regs[AJG_REG_HDR0_BASE_LO/4] - 16;
  comp_commit_case(regs, 0, "HDR1_BASE off 32 bytes with buffer 0 selected");
  regs = good;
  regs[AJG_REG_HDR0_BASE_HI/4] = 8'hA5;
  comp_commit_case(regs, 0, "HDR0_BASE_HI any value");
  for (int pitch = 8; pitch <= 56; pitch += 8) begin
    regs = good;
    regs[AJG_REG_HDR_PITCH/4] = pitch;
    comp_commit_case(regs, pitch % 32 ? 1 << AJG_CHECK_ALIGN : 0, $sformatf("HDR_PITCH %0d", pitch));
  end
  regs = good;
  regs[AJG_REG_HDR_PITCH/4] = 32'h0000_FFE0;
  comp_commit_case(regs, 0, "HDR_PITCH 65,504");
  regs = good;
  regs[AJG_REG_SRC0_BASE_LO/4] = regs[AJG_REG_SRC0_BASE_LO/4] + 2048;
  comp_commit_case(regs, 1 << AJG_CHECK_ALIGN, "TILE32C base off 4 KB");
  regs = good;
  regs[AJG_REG_PITCH/4] = regs[AJG_REG_PITCH/4] + 64;
  comp_commit_case(regs, 1 << AJG_CHECK_ALIGN, "TILE32C PITCH off 128 bytes");
  regs = good;
  regs[AJG_REG_LAYOUT/4] = LAYOUT_TILE32;
  regs[AJG_REG_HDR0_BASE_LO/4] = regs[AJG_REG_HDR0_BASE_LO/4] + 4;
  regs[AJG_REG_HDR_PITCH/4] = 12;
  comp_commit_case(regs, 0, "TILE32 with header registers off 32 bytes");
  regs[AJG_REG_LAYOUT/4] = LAYOUT_LINEAR;
  comp_commit_case(regs, 0, "LINEAR with header registers off 32 bytes");
  regs = good;
  regs[AJG_REG_FMT/4] = FMT_RGB565;
  regs[AJG_REG_HDR_PITCH/4] = 16;
  comp_commit_case(regs, (1 << AJG_CHECK_CODES) | (1 << AJG_CHECK_ALIGN), "TILE32C RGB565 with HDR_PITCH 16");

  // checks 12 and 13 on an overlay with the 32-line lead
  ovl_good = random_overlay(good, FMT_ARGB8888, 1, 0, 255, 1, OVL_BUF0);
  comp_overlay_layout(ovl_good, 0);
  if (overlay_built) begin
    comp_commit_case(ovl_good, 0, "TILE32C overlay ARGB8888");
    regs = ovl_good;
    regs[AJG_REG_OVL_FMT/4] = FMT_ARGB2101010;
    comp_commit_case(regs, 0, "TILE32C overlay ARGB2101010");
    for (int fmt = FMT_RGB565; fmt <= 7; fmt++) begin
      if (fmt == FMT_ARGB8888 || fmt == FMT_ARGB2101010) continue;
      regs = ovl_good;
      regs[AJG_REG_OVL_FMT/4] = fmt;
      comp_commit_case(regs, 1 << AJG_CHECK_OVL_FMT, $sformatf("TILE32C overlay %s", comp_fmt_name(fmt)));
    end
    regs = ovl_good;
    regs[AJG_REG_OVL_LAYOUT/4] = LAYOUT_RESERVED;
    comp_commit_case(regs, 1 << AJG_CHECK_OVL_FMT, "OVL_LAYOUT 3");
    regs[AJG_REG_OVL_BASE_LO/4] = regs[AJG_REG_OVL_BASE_LO/4] + 64;
    regs[AJG_REG_OVL_HDR_PITCH/4] = 8;
    comp_commit_case(regs, 1 << AJG_CHECK_OVL_FMT, "OVL_LAYOUT 3 on the LINEAR rule");
    regs[AJG_REG_OVL_BASE_LO/4] = regs[AJG_REG_OVL_BASE_LO/4] + 32;
    comp_commit_case(regs, (1 << AJG_CHECK_OVL_FMT) | (1 << AJG_CHECK_OVL_ALIGN), "OVL_LAYOUT 3 with OVL_BASE off 64 bytes");
    regs = ovl_good;
    regs[AJG_REG_OVL_HDR_BASE_LO/4] = regs[AJG_REG_OVL_HDR_BASE_LO/4] + 16;
    comp_commit_case(regs, 1 << AJG_CHECK_OVL_ALIGN, "OVL_HDR_BASE off 32 bytes");
    regs[AJG_REG_OVL_LAYOUT/4] = LAYOUT_TILE32;
    comp_commit_case(regs, 0, "TILE32 overlay with OVL_HDR_BASE off 32 bytes");
    regs = ovl_good;
    regs[AJG_REG_OVL_HDR_PITCH/4] = 40;
    comp_commit_case(regs, 1 << AJG_CHECK_OVL_ALIGN, "OVL_HDR_PITCH 40");
    regs = ovl_good;
    regs[AJG_REG_OVL_BASE_LO/4] = regs[AJG_REG_OVL_BASE_LO/4] + 1024;
    comp_commit_case(regs, 1 << AJG_CHECK_OVL_ALIGN, "TILE32C OVL_BASE off 4 KB");
    regs = ovl_good;
    regs[AJG_REG_OVL_PITCH/4] = regs[AJG_REG_OVL_PITCH/4] + 64;
    comp_commit_case(regs, 1 << AJG_CHECK_OVL_ALIGN, "TILE32C OVL_PITCH off 128 bytes");
    regs = ovl_good;
    regs[AJG_REG_OVL_FMT/4] = FMT_RGB565;
    regs[AJG_REG_OVL_HDR_PITCH/4] = 8;
    comp_commit_case(regs, (1 << AJG_CHECK_OVL_FMT) | (1 << AJG_CHECK_OVL_ALIGN), "TILE32C overlay RGB565, pitch 8");
    regs = ovl_good;
    regs[AJG_REG_OVL_HDR_PITCH/4] = 8;
    regs[AJG_REG_OVL_CTRL/4] = 0;
    comp_commit_case(regs, 0, "OVL_HDR_PITCH 8 with OVL_EN clear");
  end else begin
    // only OVL_EN is kept, so the rectangle reads empty as well
    comp_commit_case(ovl_good, (1 << AJG_CHECK_OVL_RECT) | (1 << AJG_CHECK_OVL_FMT), "overlay on OVERLAY = 0");
    for (int offset = AJG_REG_OVL_HDR_BASE_LO; offset <= AJG_REG_OVL_HDR_PITCH; offset += 4)
      reg_expect(offset, 32'hFFFF_FFFF, 0, "overlay header register on OVERLAY = 0");
    reg_expect(AJG_REG_OVL_LAYOUT, 32'hFFFF_FFFF, 0, "OVL_LAYOUT on OVERLAY = 0");
  end
  reg_write(AJG_REG_OVL_CTRL, 0);

  // header registers are shadows: written without a commit while frames
  // run they change nothing, and a page flip takes HDR1
  comp_bench(seed, 1_000_000);
  good = comp_config(FMT_ARGB8888, 1 + 2 * (seed % 2), seed % 2, 16, 8, 64, 40, 0, 0, COMP_LEAD);
  comp_fill(good, LAYER_BASE, 0, seed, PATTERN_MIX);
  comp_fill(good, LAYER_BASE, 1, seed + 1, PATTERN_LENGTHS);
  comp_start(good);
  next_frame(report);
  comp_beats_expect(report, "comp_regs");
  reg_write(AJG_REG_HDR0_BASE_LO, 32'h0000_1000);
  reg_write(AJG_REG_HDR_PITCH, 32'h20);
  reg_write(AJG_REG_LAYOUT, LAYOUT_TILE32);
  reg_expect(AJG_REG_HDR0_BASE_LO, 32'hFFFF_FFFF, 32'h0000_1000, "HDR0_BASE_LO shadow");
  next_frame(report);
  comp_beats_expect(report, "comp_regs, shadow writes without a commit");
  reg_write(AJG_REG_HDR0_BASE_LO, good[AJG_REG_HDR0_BASE_LO/4]);
  reg_write(AJG_REG_HDR_PITCH, good[AJG_REG_HDR_PITCH/4]);
  reg_write(AJG_REG_LAYOUT, LAYOUT_TILE32C);
  comp_flip_after_latch(mon.frames_started - 1);
  next_frame(report);
  comp_beats_expect(report, "comp_regs");
  next_frame(report);
  if (!report.status[AJG_STATUS_ACTIVE_BUF]) tb_error("comp_regs: the page flip was not shown");
  comp_beats_expect(report, "comp_regs, buffer 1");
  comp_beats_summary("comp_regs");
endtask

// LOOKUP STALLS
// While lookup_holds is set, ARREADY is held low for stretches of 1 to
// LOOKUP_HOLD_MAX cycles, so that the block pieces behind a waiting read sit
// in the walker's lookup stage for many cycles after their header RAM read.
// Counted at the falling edge: cycles in which a read waits on AR, the
// longest such wait, and the most reads outstanding. A header read accepted
// within LOOKUP_NEAR cycles after a block read has taken the request
// register from the block pieces behind it.
localparam int LOOKUP_HOLD_PCT = 4;  // chance that a cycle starts a stretch
localparam int LOOKUP_HOLD_MAX = 48;
localparam int LOOKUP_NEAR = 16;

bit lookup_holds = 0;
int lookup_hold_left = 0;
ajg_rng lookup_rng = new(64'h4C00_4B55);
longint lookup_ar_waits;
int lookup_wait_run;
int lookup_wait_longest;
longint lookup_hdr_among;  // header reads accepted among block reads
longint lookup_last_block = -1;  // AR handshake of the last block read
int lookup_peak;

always @(negedge clk) begin
  if (lookup_holds) begin
    if (lookup_hold_left > 0) lookup_hold_left--;
    else if (lookup_rng.chance(LOOKUP_HOLD_PCT)) lookup_hold_left = lookup_rng.range(1, LOOKUP_HOLD_MAX);
    mem.arready_hold = lookup_hold_left > 0;
    if (axi_arvalid === 1'b1 && axi_arready !== 1'b1) begin
      lookup_ar_waits++;
      lookup_wait_run++;
      if (lookup_wait_run > lookup_wait_longest) lookup_wait_longest = lookup_wait_run;
    end else lookup_wait_run = 0;
    if (mem.total_outstanding > lookup_peak) lookup_peak = mem.total_outstanding;
  end
end

always @(posedge clk)
  if (lookup_holds && axi_arvalid === 1'b1 && axi_arready === 1'b1) begin
    if (!mem.is_header_beat(active_regs, LAYER_BASE, axi_araddr) &&
        !mem.is_header_beat(active_regs, LAYER_OVERLAY, axi_araddr))
      lookup_last_block = cycle;
    else if (lookup_last_block >= 0 && cycle - lookup_last_block <= LOOKUP_NEAR) lookup_hdr_among++;
  end

// TILE32C frames under AR stretches, first at ROT 90 with a window of full
// width and a latency that fills every ID ring, then at every orientation
// with and without a TILE32C overlay. Every pixel is checked against the
// model and every frame's beats are counted. A setting without the overlay
// shows its second frame from buffer 1.
task automatic test_comp_lookup_wait(int seed);
  int full_rings = 0;
  for (int index = 0; index < 6; index++) begin
    regfile_t regs;
    int rot = index == 0 ? 1 : index % 4;
    bit mirror = (index + seed) % 2;
    int fmt = (index + seed) % 2 ? FMT_ARGB2101010 : FMT_ARGB8888;
    int pattern = index == 0 ? PATTERN_LENGTHS : (seed + index) % PATTERNS;
    bit overlay = overlay_built && index >= 3;
    string what = $sformatf("comp_lookup_wait %0d", index);
    comp_bench(seed * 100 + index, 1_500_000);
    if (index == 0) begin
      mem.lat_min = 300;
      mem.lat_max = 700;
      mem.steal_pct = 30;
      mem.arready_pct = 100;
      regs = comp_config(fmt, rot, mirror, 0, 0, MAX_LINE, 64, 0, 0, COMP_LEAD);
    end else begin
      mem.arready_pct = test_rng.range(40, 90);
      regs = comp_config(fmt, rot, mirror, comp_origin(index + seed, 0), comp_origin(index + seed + 1, 0),
                         2 * test_rng.range(16, 60), test_rng.range(36, 60), 0, 0, overlay ? OVL_LEAD : COMP_LEAD);
    end
    if (overlay) begin
      regs = random_overlay(regs, fmt, 1, 0, 255, index % 2 == 0, OVL_BUF0);
      comp_overlay_layout(regs, 0);
    end
    $display("comp_lookup_wait: setting %0d, %s, pattern %s%s, memory latency %0d to %0d, ARREADY %0d%%", index,
             comp_setting(regs), comp_pattern_name(pattern), overlay ? {", ", comp_overlay_setting(regs)} : "",
             mem.lat_min, mem.lat_max, mem.arready_pct);
    comp_fill(regs, LAYER_BASE, 0, seed * 1000 + index, pattern);
    if (overlay) comp_fill(regs, LAYER_OVERLAY, 0, seed * 1000 + index + 500, PATTERN_MIX);
    else comp_fill(regs, LAYER_BASE, 1, seed * 1000 + index + 100, (pattern + 1) % PATTERNS);
    lookup_ar_waits = 0;
    lookup_wait_run = 0;
    lookup_wait_longest = 0;
    lookup_hdr_among = 0;
    lookup_last_block = -1;
    lookup_peak = 0;
    lookup_hold_left = 0;
    lookup_holds = 1;
    comp_start(regs);
    comp_run_frames(what, !overlay);
    lookup_holds = 0;
    mem.arready_hold = 0;
    $display("%s: a read waited on AR in %0d cycles, at most %0d in a row, %0d header reads among block reads, peak %0d reads outstanding",
             what, lookup_ar_waits, lookup_wait_longest, lookup_hdr_among, lookup_peak);
    if (lookup_ar_waits == 0) tb_error($sformatf("%s: no read waited on AR", what));
    if (lookup_hdr_among == 0) tb_error($sformatf("%s: no header read came among the block reads", what));
    if (lookup_peak == 64) full_rings++;
    if (index == 0 && lookup_peak < 64)
      tb_error($sformatf("%s: at most %0d reads outstanding, the ID rings never filled", what, lookup_peak));
  end
  $display("comp_lookup_wait: %0d settings filled every ID ring", full_rings);
  comp_beats_summary("comp_lookup_wait");
endtask

// DISPATCH
task automatic run_comp_test(string name, int seed, output bit found);
  found = 1;
  case (name)
    "comp_orient": test_comp_orient(seed);
    "comp_windows": test_comp_windows(seed);
    "comp_overlay": test_comp_overlay(seed);
    "comp_shift": test_comp_shift(seed);
    "comp_regs": test_comp_regs(seed);
    "comp_lookup_wait": test_comp_lookup_wait(seed);
    default: found = 0;
  endcase
endtask
