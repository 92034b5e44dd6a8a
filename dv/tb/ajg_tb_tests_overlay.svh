// Second-layer tests, included in module tb.

localparam longint OVL_BUF0 = 40'h02_0000_0000;
localparam longint OVL_BUF1 = 40'h02_0400_0000;
localparam longint OVL_REGION = 40'h00_0800_0000;  // both overlay buffers, from OVL_BUF0
localparam int OVL_FIRST_LINE = 44;  // V_ACTIVE_START of the small frames with the 32-line lead

typedef struct {
  bit        premult;
  int        plane_alpha;
  bit [31:0] color_ctrl;
} blend_mode_t;

// Reads shown on AR inside the overlay buffers, counted while the watch is on
bit ovl_region_watch = 0;
int ovl_region_reads = 0;

always @(posedge clk)
  if (ovl_region_watch && axi_arvalid === 1'b1 && axi_arready === 1'b1 && axi_araddr >= OVL_BUF0 &&
      axi_araddr < OVL_BUF0 + OVL_REGION)
    ovl_region_reads++;

// REGISTERS
function automatic bit [31:0] caps_value();
  return 32'(MAX_LINE) | (32'(overlay_built) << AJG_CAPS_OVERLAY);
endfunction

function automatic bit [31:0] ovl_ctrl_value(bit enable, bit premult, int plane_alpha);
  return (32'(plane_alpha) << AJG_OVL_CTRL_ALPHA_LSB) | (32'(premult) << AJG_OVL_CTRL_PREMULT) |
         (32'(enable) << AJG_OVL_CTRL_EN);
endfunction

// SETTINGS
// The overlay's registers on a register set whose ROT is already set. The
// pitch holds `width` elements from the overlay's source x of 0, or the
// source rectangle and its origin when width is 0.
function automatic void set_overlay(ref regfile_t regs, input int fmt, bit tiled, bit premult, int plane_alpha,
                                    int ovl_x, int ovl_y, int ovl_w, int ovl_h, int src_x, int src_y,
                                    longint base = OVL_BUF0, int width = 0);
  regs[AJG_REG_OVL_CTRL/4] = ovl_ctrl_value(1, premult, plane_alpha);
  regs[AJG_REG_OVL_BASE_LO/4] = base[31:0];
  regs[AJG_REG_OVL_BASE_HI/4] = base[39:32];
  regs[AJG_REG_OVL_FMT/4] = fmt;
  regs[AJG_REG_OVL_LAYOUT/4] = tiled;
  regs[AJG_REG_OVL_SRC_X/4] = src_x;
  regs[AJG_REG_OVL_SRC_Y/4] = src_y;
  regs[AJG_REG_OVL_X/4] = ovl_x;
  regs[AJG_REG_OVL_Y/4] = ovl_y;
  regs[AJG_REG_OVL_W/4] = ovl_w;
  regs[AJG_REG_OVL_H/4] = ovl_h;
  if (width == 0) width = src_x + ovl_src_w(regs);
  regs[AJG_REG_OVL_PITCH/4] = pitch_for(width, element_bytes(fmt, 0), tiled);
endfunction

// Moves the overlay's source origin by less than 16 along the band
// coordinate so that the overlay is aligned, keeping the pitch wide enough
function automatic void ovl_make_aligned(ref regfile_t regs);
  int rot = regs[AJG_REG_ROT/4][1:0];
  bit mirror = regs[AJG_REG_ROT/4][AJG_ROT_MIRROR];
  int oy = regs[AJG_REG_OVL_Y/4], oh = regs[AJG_REG_OVL_H/4];
  int offset = rot % 2 ? AJG_REG_OVL_SRC_X : AJG_REG_OVL_SRC_Y;
  int target, value;

  case (rot)
    0: target = regs[AJG_REG_SRC_Y/4] + oy;
    2: target = regs[AJG_REG_SRC_Y/4] + regs[AJG_REG_SRC_H/4] - oy - oh;
    default:
      if ((rot == 1) != mirror) target = regs[AJG_REG_SRC_X/4] + oy;
      else target = regs[AJG_REG_SRC_X/4] + regs[AJG_REG_SRC_W/4] - oy - oh;
  endcase
  value = regs[offset/4];
  value = value - (value % 16) + ((target % 16) + 16) % 16;
  regs[offset/4] = value;
  if (offset == AJG_REG_OVL_SRC_X) begin
    int width = value + ovl_src_w(regs);
    int pitch = pitch_for(width, element_bytes(regs[AJG_REG_OVL_FMT/4], 0), regs[AJG_REG_OVL_LAYOUT/4][0]);
    if (pitch > regs[AJG_REG_OVL_PITCH/4]) regs[AJG_REG_OVL_PITCH/4] = pitch;
  end
endfunction

// The small frame of small_config with the first window line moved to 50,
// so the prefetch at line 18 is exactly the 32-line lead ahead of it
function automatic regfile_t ovl_small_config(int fmt, bit tiled, int rot, bit mirror);
  regfile_t regs = small_config(fmt, tiled, rot, mirror);
  regs[AJG_REG_V_ACTIVE_START/4] = OVL_FIRST_LINE;
  regs[AJG_REG_V_TOTAL/4] = 108;
  regs[AJG_REG_PREFETCH_LINE/4] = OVL_FIRST_LINE + regs[AJG_REG_WIN_Y/4] - OVL_LEAD;
  return regs;
endfunction

function automatic string ovl_fmt_name(int fmt);
  case (fmt)
    FMT_RGB565: return "RGB565";
    FMT_ARGB8888: return "ARGB8888";
    FMT_ARGB2101010: return "ARGB2101010";
    default: return $sformatf("format %0d", fmt);
  endcase
endfunction

function automatic string ovl_setting(const ref regfile_t regs);
  bit [31:0] ctrl = regs[AJG_REG_OVL_CTRL/4];
  return $sformatf("overlay %s %s %s, OVL_EN %0d PLANE_ALPHA %0d, rectangle (%0d, %0d) %0d x %0d from (%0d, %0d), %s",
                   ovl_fmt_name(regs[AJG_REG_OVL_FMT/4]), regs[AJG_REG_OVL_LAYOUT/4] ? "TILE32" : "LINEAR",
                   ctrl[AJG_OVL_CTRL_PREMULT] ? "premultiplied" : "coverage", ctrl[AJG_OVL_CTRL_EN],
                   ctrl[AJG_OVL_CTRL_ALPHA_MSB:AJG_OVL_CTRL_ALPHA_LSB], regs[AJG_REG_OVL_X/4],
                   regs[AJG_REG_OVL_Y/4], regs[AJG_REG_OVL_W/4], regs[AJG_REG_OVL_H/4], regs[AJG_REG_OVL_SRC_X/4],
                   regs[AJG_REG_OVL_SRC_Y/4], ovl_aligned(regs) ? "aligned" : "unaligned");
endfunction

// A random rectangle inside the window and a random source origin. The
// register set is passed by value, because Verilator refuses the random
// source in a function with a ref argument.
function automatic regfile_t random_overlay(regfile_t regs, int fmt, bit tiled, bit premult, int plane_alpha,
                                            bit aligned, longint base);
  int ow = out_w(regs), oh = out_h(regs);
  int w = test_rng.range(1, ow), h = test_rng.range(1, oh);
  set_overlay(regs, fmt, tiled, premult, plane_alpha, test_rng.range(0, ow - w), test_rng.range(0, oh - h), w, h,
              test_rng.range(0, 40), test_rng.range(0, 40), base);
  if (aligned) ovl_make_aligned(regs);
  return regs;
endfunction

// Plane alpha of kind 0 (zero), 1 (full) or 2 (random, never an end)
function automatic int plane_alpha_of(int kind);
  return kind == 0 ? 0 : kind == 1 ? 255 : test_rng.range(1, 254);
endfunction

// IMAGES
// Writes the overlay image of a register set, only while the block is
// stopped, because the model's settings are borrowed
task automatic fill_overlay(input regfile_t regs, input int seed);
  ajg_model_set(AJG_REG_ROT, regs[AJG_REG_ROT/4]);
  for (int offset = AJG_REG_OVL_CTRL; offset <= AJG_REG_OVL_H; offset += 4) ajg_model_set(offset, regs[offset/4]);
  ajg_model_fill_overlay(seed, regs[AJG_REG_OVL_CTRL/4][AJG_OVL_CTRL_PREMULT]);
  mon.apply_copy(active_regs);
endtask

// Sets the two top bits of every component of the crop in the buffer of
// buf_sel, for the premultiplied cases over bright bases
task automatic brighten_base(input regfile_t regs, input bit buf_sel);
  int fmt = regs[AJG_REG_FMT/4];
  bit [31:0] bright = fmt == FMT_RGB565 ? 32'hC618 : fmt == FMT_ARGB8888 ? 32'h00C0_C0C0 : 32'h300C_0300;
  int bytes = element_bytes(fmt, 0);

  if (fmt > FMT_ARGB2101010) return;
  regs[AJG_REG_CTRL/4][AJG_CTRL_BUF_SEL] = buf_sel;
  ajg_model_set(AJG_REG_CTRL, regs[AJG_REG_CTRL/4]);
  for (int offset = AJG_REG_SRC0_BASE_LO; offset <= AJG_REG_QOS_WM; offset += 4) ajg_model_set(offset, regs[offset/4]);
  for (int y = regs[AJG_REG_SRC_Y/4]; y < regs[AJG_REG_SRC_Y/4] + regs[AJG_REG_SRC_H/4]; y++)
    for (int x = regs[AJG_REG_SRC_X/4]; x < regs[AJG_REG_SRC_X/4] + regs[AJG_REG_SRC_W/4]; x++) begin
      bit [31:0] value;
      longint addr;
      value = ajg_element_read(0, x, y) | bright;
      addr = element_address(regs, x, y);
      for (int b = 0; b < bytes; b++) ajg_mem_write8(addr + b, int'(value[8*b+:8]));
    end
  mon.apply_copy(active_regs);
endtask

// ADDRESSES
function automatic longint ovl_element_address(const ref regfile_t regs, input int x, input int y);
  int bytes = element_bytes(regs[AJG_REG_OVL_FMT/4], 0);
  longint pitch = regs[AJG_REG_OVL_PITCH/4];
  if (!regs[AJG_REG_OVL_LAYOUT/4][0]) return ovl_base(regs) + y * pitch + x * bytes;
  return ovl_base(regs) + (y / 32) * 32 * pitch + (x / 32) * 1024 * bytes + ((y % 32) / 4) * 128 * bytes +
         ((x % 32) / 4) * 16 * bytes + (y % 4) * 4 * bytes + (x % 4) * bytes;
endfunction

// The 32-byte blocks of the overlay elements that the window lines of one
// band show
function automatic void ovl_band_blocks(const ref regfile_t regs, input int band, ref longint blocks[$]);
  bit seen[longint];
  blocks.delete();
  for (int v = first_line_of_band(regs, band); v < out_h(regs) && band_of_line(regs, v) == band; v++)
    for (int u = 0; u < out_w(regs); u++) begin
      int x, y;
      longint block;
      if (!ovl_inside(regs, u, v)) continue;
      ovl_source(regs, u, v, x, y);
      block = ovl_element_address(regs, x, y) / 32 * 32;
      if (!seen.exists(block)) begin
        seen[block] = 1;
        blocks.push_back(block);
      end
    end
endfunction

// DE of the first window pair of the frame from `first` whose DE is at or
// after cycle `after`, or a cycle past the frame when there is none
function automatic longint next_window_de(longint first, longint after);
  for (int v = 0; v < out_h(active_regs); v++) begin
    if (first + window_de_offset(active_regs, out_w(active_regs) - 2, v) < after) continue;
    for (int u = 0; u < out_w(active_regs); u += 2)
      if (first + window_de_offset(active_regs, u, v) >= after) return first + window_de_offset(active_regs, u, v);
  end
  return first + frame_cycles(active_regs);
endfunction

// Reads outstanding at the memory that hold overlay elements
function automatic int overlay_outstanding();
  int count = 0;
  for (int id = 0; id < 8; id++)
    for (int k = 0; k < mem.queue_by_id[id].size(); k++)
      if (ovl_beat_needed(active_regs, mem.queue_by_id[id][k].addr)) count++;
  return count;
endfunction

task automatic wait_overlay_outstanding(int count, int limit, string what);
  int waited = 0;
  while (overlay_outstanding() < count && waited < limit) begin
    @(posedge clk);
    waited++;
  end
  if (overlay_outstanding() < count)
    tb_error($sformatf("%s: fewer than %0d overlay reads outstanding after %0d cycles", what, count, limit));
endtask

// COMMIT CHECK CASES
// The setting of commit_checks with a valid overlay, the window moved down
// for the 32-line lead, and check 11 to 15 failing alone
function automatic regfile_t overlay_check_case(input regfile_t good, input int check);
  regfile_t regs = good;
  int first_line;
  regs[AJG_REG_V_ACTIVE_START/4] = 40;
  regs[AJG_REG_V_TOTAL/4] = 104;
  first_line = 40 + regs[AJG_REG_WIN_Y/4];
  set_overlay(regs, FMT_ARGB8888, 0, 0, 255, 2, 3, 20, 10, 4, 4);
  case (check)
    AJG_CHECK_OVL_RECT: regs[AJG_REG_OVL_X/4] = out_w(regs) - 19;
    AJG_CHECK_OVL_FMT: regs[AJG_REG_OVL_FMT/4] = 3;
    AJG_CHECK_OVL_ALIGN: regs[AJG_REG_OVL_BASE_LO/4] = regs[AJG_REG_OVL_BASE_LO/4] + 32;
    AJG_CHECK_OVL_SRC: regs[AJG_REG_OVL_SRC_Y/4] = SOURCE_LIMIT - ovl_src_h(regs) + 1;
    AJG_CHECK_OVL_LEAD: regs[AJG_REG_PREFETCH_LINE/4] = first_line - OVL_LEAD + 1;
    default: ;
  endcase
  return regs;
endfunction

// BLEND MODES
// Each frame takes the next mode, committed after the latch of the frame
// before. Premultiplied frames show the bright base buffer 1 under the
// premultiplied overlay image in OVL_BUF1.
task automatic commit_blend_mode(input blend_mode_t mode);
  reg_write(AJG_REG_OVL_CTRL, ovl_ctrl_value(1, mode.premult, mode.plane_alpha));
  reg_write(AJG_REG_OVL_BASE_LO, mode.premult ? OVL_BUF1[31:0] : OVL_BUF0[31:0]);
  reg_write(AJG_REG_COLOR_CTRL, mode.color_ctrl);
  reg_write(AJG_REG_CTRL, ctrl_value(1, mode.premult));
  commit_expect(1, "next blend mode");
endtask

// TESTS
// Both blend modes at plane alpha 0, 255 and random, with and without the
// color stages, over every alpha the image holds. Format, layout and
// orientation follow the seed, and even seeds take an aligned origin.
task automatic test_ovl_blend(int seed);
  regfile_t regs, premult_regs;
  frame_report_t report;
  blend_mode_t modes[8];
  longint first;
  int rot = seed % 4;
  bit mirror = (seed / 4) % 2;
  int ovl_fmt = seed % 3;
  bit ovl_tiled = (seed / 3) % 2;

  init_bench(seed, 3_000_000);
  stop_after_errors();
  mem.lat_min = 20;
  mem.lat_max = 120;
  mem.steal_pct = 30;
  mem.arready_pct = 70;
  regs = ovl_small_config(FMT_ARGB8888, test_rng.chance(50), rot, mirror);
  set_overlay(regs, ovl_fmt, ovl_tiled, 0, 255, test_rng.range(0, 8), test_rng.range(0, 6), out_w(regs) - 10,
              out_h(regs) - 8, test_rng.range(0, 40), test_rng.range(0, 40), OVL_BUF0);
  if (seed % 2 == 0) ovl_make_aligned(regs);
  premult_regs = regs;
  premult_regs[AJG_REG_OVL_CTRL/4][AJG_OVL_CTRL_PREMULT] = 1;
  premult_regs[AJG_REG_OVL_BASE_LO/4] = OVL_BUF1[31:0];
  $display("ovl_blend: %s, %s", setting_text(regs), ovl_setting(regs));

  modes[0] = '{0, 255, 32'h0};
  modes[1] = '{0, 0, 32'h3};
  modes[2] = '{0, test_rng.range(1, 254), 32'h3};
  modes[3] = '{1, 255, 32'h3};
  modes[4] = '{1, test_rng.range(1, 254), 32'h3};
  modes[5] = '{1, 0, 32'h0};
  modes[6] = '{1, 255, 32'h7};
  modes[7] = '{0, test_rng.range(1, 254), 32'h7};

  fill_image(regs, 0, seed);
  fill_image(regs, 1, seed + 7);
  brighten_base(regs, 1);
  fill_overlay(regs, seed);
  fill_overlay(premult_regs, seed + 3);
  load_set(0, TABLES_SMOOTH);

  regs[AJG_REG_OVL_CTRL/4] = ovl_ctrl_value(1, modes[0].premult, modes[0].plane_alpha);
  regs[AJG_REG_COLOR_CTRL/4] = modes[0].color_ctrl;
  start_block(regs);
  for (int f = 0; f < 8; f++) begin
    bit [31:0] ctrl;
    frame_start(f, first);
    wait_until(latch_cycle_of(first) + 2);
    ctrl = active_regs[AJG_REG_OVL_CTRL/4];
    if (ctrl[AJG_OVL_CTRL_PREMULT] != modes[f].premult ||
        ctrl[AJG_OVL_CTRL_ALPHA_MSB:AJG_OVL_CTRL_ALPHA_LSB] != modes[f].plane_alpha ||
        active_regs[AJG_REG_COLOR_CTRL/4] != modes[f].color_ctrl)
      tb_error($sformatf("ovl_blend: frame %0d runs OVL_CTRL 0x%08h COLOR_CTRL 0x%02h, not its mode", f, ctrl,
                         active_regs[AJG_REG_COLOR_CTRL/4]));
    if (f < 7) commit_blend_mode(modes[f+1]);
    next_frame(report);
    $display("ovl_blend: frame %0d, %s at PLANE_ALPHA %0d over base buffer %0d, %s, CRC 0x%08h", f,
             modes[f].premult ? "premultiplied" : "coverage", modes[f].plane_alpha, modes[f].premult,
             color_ctrl_text(modes[f].color_ctrl), report.out.crc_seen);
  end
  $display("ovl_blend: %0d overlay reads", mem.overlay_bursts);
  if (mem.overlay_bursts == 0) tb_error("ovl_blend: no overlay read");
endtask

// Random base and overlay settings, two a seed with the second committed
// while the first is shown. Orientation follows 2 * seed + index and the
// overlay format seed + index, so consecutive seeds take every orientation
// and format; odd seeds run degamma and regamma on smooth tables.
function automatic regfile_t random_overlay_config(int seed, int index);
  regfile_t regs;
  int combo = 2 * seed + index;
  int rot = combo % 4;
  bit mirror = (combo / 4) % 2;
  int fmt = test_rng.range(0, 4);
  bit tiled = test_rng.chance(50);
  int out_w = 2 * test_rng.range(4, 60);
  int out_h = test_rng.range(5, 70);

  for (int i = 0; i < REG_WORDS; i++) regs[i] = 0;
  if (out_h % 16 == 0) out_h++;
  if (fmt == FMT_NV12 || fmt == FMT_P010)
    set_yuv_source(regs, fmt, tiled, rot, mirror, test_rng.range(0, 45), test_rng.range(0, 45),
                   rot % 2 ? out_h : out_w, rot % 2 ? out_w : out_h, test_rng.range(0, 3));
  else
    set_source(regs, fmt, tiled, rot, mirror, test_rng.range(0, 45), test_rng.range(0, 45), rot % 2 ? out_h : out_w,
               rot % 2 ? out_w : out_h);
  regs[AJG_REG_BG_COLOR/4] = test_rng.next() & 32'h3FFF_FFFF;
  regs[AJG_REG_FILL_COLOR/4] = regs[AJG_REG_BG_COLOR/4] ^ 32'h2AAA_AAAA;
  regs[AJG_REG_QOS_LEVEL/4] = test_rng.next() & 32'hFFF;
  regs[AJG_REG_QOS_WM/4] = 16'h0306;
  regs[AJG_REG_WIN_X/4] = 2 * test_rng.range(0, 20);
  regs[AJG_REG_WIN_Y/4] = test_rng.range(0, 9);
  regs[AJG_REG_COLOR_CTRL/4] = seed % 2 ? 32'h3 : 32'h0;
  regs = random_overlay(regs, (seed + index) % 3, test_rng.chance(50), test_rng.chance(50),
                 plane_alpha_of(test_rng.range(0, 2)), test_rng.chance(50), index ? OVL_BUF1 : OVL_BUF0);
  return regs;
endfunction

task automatic test_random_overlay(int seed);
  regfile_t regs[2];
  longint first;

  init_bench(seed, 2_500_000);
  stop_after_errors();
  mem.lat_min = test_rng.range(10, 40);
  mem.lat_max = mem.lat_min + test_rng.range(0, 200);
  mem.steal_pct = test_rng.range(0, 50);
  mem.arready_pct = test_rng.range(50, 100);
  for (int i = 0; i < 2; i++) regs[i] = random_overlay_config(seed, i);
  shift_timing(regs[0], regs[1]);
  regs[1][AJG_REG_CTRL/4] = 32'h2;
  for (int i = 0; i < 2; i++)
    $display("random_overlay: setting %0d, %s, %s", i, setting_text(regs[i]), ovl_setting(regs[i]));
  $display("random_overlay: memory latency %0d to %0d, %0d%% of R cycles stolen, ARREADY %0d%%", mem.lat_min,
           mem.lat_max, mem.steal_pct, mem.arready_pct);

  for (int i = 0; i < 2; i++) begin
    fill_image(regs[i], i, seed + 7 * i);
    fill_overlay(regs[i], seed + 11 * i);
  end
  if (seed % 2) load_set(0, TABLES_SMOOTH);
  start_block(regs[0]);
  program_regs(regs[1]);
  clean_frames(2);
  frame_start(2, first);
  reg_write(AJG_REG_CTRL, ctrl_value(1, 1));
  commit_expect(1, "second setting");
  clean_frames(2);
  if (!active_regs[AJG_REG_CTRL/4][AJG_CTRL_BUF_SEL] || mon.last_apply_cycle < first)
    tb_error("random_overlay: the second setting was not shown in frames 2 and 3");
endtask

// Rectangles at each window edge, of one pixel, across bands, over the
// short first and last bands and over the whole window, one a frame, with
// the crop off the band grid at both ends. Every rectangle reads one
// overlay surface, so all the source origins share one pitch.
task automatic test_ovl_rect(int seed);
  regfile_t regs;
  regfile_t settings[$];
  frame_report_t report;
  longint first;
  int rot = seed % 4;
  bit mirror = (seed / 4) % 2;
  int ovl_fmt = seed % 3;
  bit ovl_tiled = (seed / 3) % 2;
  int starts[5] = '{3, 5, 7, 11, 13};
  int ow, oh, bands, first_band, last_start;
  int rects[10][4];
  string names[10] = '{"left edge", "right edge", "top edge", "bottom edge", "one pixel",
                       "one pixel in the last corner", "across bands 0 to 2", "the short first band",
                       "the short last band", "the whole window"};

  init_bench(seed, 3_500_000);
  stop_after_errors();
  mem.lat_min = 20;
  mem.lat_max = 120;
  mem.steal_pct = 30;
  mem.arready_pct = 70;
  regs = ovl_small_config(FMT_ARGB8888, test_rng.chance(50), rot, mirror);
  set_source(regs, FMT_ARGB8888, regs[AJG_REG_LAYOUT/4][0], rot, mirror, starts[test_rng.range(0, 4)],
             starts[test_rng.range(0, 4)], regs[AJG_REG_SRC_W/4], regs[AJG_REG_SRC_H/4]);
  ow = out_w(regs);
  oh = out_h(regs);
  bands = band_count(regs);
  first_band = first_line_of_band(regs, 1);
  last_start = first_line_of_band(regs, bands - 1);
  rects[0] = '{0, 4, 9, 11};
  rects[1] = '{ow - 13, 7, 13, 20};
  rects[2] = '{5, 0, 30, 6};
  rects[3] = '{17, oh - 9, 21, 9};
  rects[4] = '{test_rng.range(0, ow - 1), test_rng.range(0, oh - 1), 1, 1};
  rects[5] = '{ow - 1, oh - 1, 1, 1};
  rects[6] = '{3, first_band / 2, ow - 6, first_line_of_band(regs, 2) + 4 - first_band / 2};
  rects[7] = '{0, 0, ow, first_band};
  rects[8] = '{0, last_start, ow, oh - last_start};
  rects[9] = '{0, 0, ow, oh};
  $display("ovl_rect: %s, %0d bands, first band %0d lines, last band %0d lines", setting_text(regs), bands, first_band,
           oh - last_start);

  foreach (rects[i]) begin
    regfile_t next;
    next = regs;
    set_overlay(next, ovl_fmt, ovl_tiled, test_rng.chance(50), plane_alpha_of(test_rng.range(1, 2)), rects[i][0],
                rects[i][1], rects[i][2], rects[i][3], test_rng.range(0, 40), test_rng.range(0, 40), OVL_BUF0, 128);
    if (i % 2) ovl_make_aligned(next);
    fill_overlay(next, seed);
    settings.push_back(next);
  end
  fill_image(regs, 0, seed);

  start_block(settings[0]);
  foreach (settings[i]) begin
    frame_start(i, first);
    wait_until(latch_cycle_of(first) + 2);
    $display("ovl_rect: frame %0d, %s, %s", i, names[i], ovl_setting(active_regs));
    if (active_regs[AJG_REG_OVL_X/4] != rects[i][0] || active_regs[AJG_REG_OVL_W/4] != rects[i][2])
      tb_error($sformatf("ovl_rect: frame %0d does not run %s", i, names[i]));
    if (i + 1 < settings.size()) begin
      program_regs(settings[i+1]);
      commit_expect(1, names[i+1]);
    end
    next_frame(report);
  end
endtask

// The overlay over an NV12 base, then over a P010 base, with every color
// stage on
task automatic test_ovl_yuv_base(int seed);
  regfile_t regs[2];
  longint first;

  init_bench(seed, 3_000_000);
  stop_after_errors();
  color_memory(150);
  for (int i = 0; i < 2; i++) begin
    int rot, w, h;
    bit mirror;
    rot = (2 * seed + i) % 4;
    mirror = ((2 * seed + i) / 4) % 2;
    w = 2 * test_rng.range(8, 40);
    h = test_rng.range(8, 60);
    for (int k = 0; k < REG_WORDS; k++) regs[i][k] = 0;
    set_yuv_source(regs[i], i ? FMT_P010 : FMT_NV12, test_rng.chance(50), rot, mirror, test_rng.range(0, 40),
                   test_rng.range(0, 40), rot % 2 ? h : w, rot % 2 ? w : h, test_rng.range(0, 3));
    regs[i][AJG_REG_BG_COLOR/4] = test_rng.next() & 32'h3FFF_FFFF;
    regs[i][AJG_REG_FILL_COLOR/4] = regs[i][AJG_REG_BG_COLOR/4] ^ 32'h2AAA_AAAA;
    regs[i][AJG_REG_QOS_WM/4] = 16'h0306;
    regs[i][AJG_REG_WIN_X/4] = 2 * test_rng.range(0, 12);
    regs[i][AJG_REG_WIN_Y/4] = test_rng.range(0, 6);
    regs[i][AJG_REG_COLOR_CTRL/4] = 32'h7;
    regs[i] = random_overlay(regs[i], test_rng.range(0, 2), test_rng.chance(50), test_rng.chance(50),
                   plane_alpha_of(test_rng.range(1, 2)), test_rng.chance(50), i ? OVL_BUF1 : OVL_BUF0);
  end
  shift_timing(regs[0], regs[1]);
  regs[1][AJG_REG_CTRL/4] = 32'h2;
  for (int i = 0; i < 2; i++) $display("ovl_yuv_base: %s, %s", yuv_setting(regs[i]), ovl_setting(regs[i]));
  for (int i = 0; i < 2; i++) begin
    fill_image(regs[i], i, seed + 7 * i);
    fill_overlay(regs[i], seed + 11 * i);
  end
  load_set(0, TABLES_SMOOTH);
  start_block(regs[0]);
  program_regs(regs[1]);
  clean_frames(2);
  frame_start(2, first);
  reg_write(AJG_REG_CTRL, ctrl_value(1, 1));
  commit_expect(1, "P010 base");
  clean_frames(2);
endtask

// The overlay with a new random shift before every band event. The shift
// moves the base layer only, which the model and the read check follow.
task automatic test_ovl_shift(int seed);
  regfile_t regs[2];
  longint first;

  init_bench(seed, 2_500_000);
  stop_after_errors();
  mem.lat_min = test_rng.range(10, 40);
  mem.lat_max = mem.lat_min + test_rng.range(0, 200);
  mem.steal_pct = test_rng.range(0, 50);
  mem.arready_pct = test_rng.range(50, 100);
  for (int i = 0; i < 2; i++) begin
    regs[i] = random_shift_config(seed, i);
    regs[i] = random_overlay(regs[i], (seed + i) % 3, test_rng.chance(50), test_rng.chance(50),
                   plane_alpha_of(test_rng.range(1, 2)), i == 0, i ? OVL_BUF1 : OVL_BUF0);
  end
  shift_timing(regs[0], regs[1]);
  regs[1][AJG_REG_CTRL/4] = 32'h2;
  for (int i = 0; i < 2; i++) $display("ovl_shift: %s, %s", shift_setting(regs[i]), ovl_setting(regs[i]));

  for (int i = 0; i < 2; i++) begin
    fill_shift_image(regs[i], i, seed + 7 * i);
    fill_overlay(regs[i], seed + 11 * i);
  end
  reg_write(AJG_REG_SHIFT, random_shift(shift_limit(regs[0])));
  start_block(regs[0]);
  fork
    shift_writer(0, 4);
  join_none
  program_regs(regs[1]);
  clean_frames(2);
  frame_start(2, first);
  reg_write(AJG_REG_CTRL, ctrl_value(1, 1));
  commit_expect(1, "second setting");
  clean_frames(2);
  wait_writers();
  shift_summary("ovl_shift", 0);
endtask

// Overlay enable, rectangle and base buffer changed by a COMMIT that
// completes in T - 1 (this frame) or in T (next frame), and by shadow
// writes after an early COMMIT in T - 1 (taken) or T (left)
task automatic test_ovl_latch_edge(int seed);
  regfile_t regs, shown;
  frame_report_t report;
  longint first, latch;
  int rect_b[4], rect_c[4];

  init_bench(seed, 3_000_000);
  stop_after_errors();
  mem.lat_min = 20;
  mem.lat_max = 80;
  mem.steal_pct = 20;
  regs = ovl_small_config(FMT_ARGB8888, seed % 2, test_rng.range(0, 3), test_rng.chance(50));
  rect_b = '{test_rng.range(0, 10), test_rng.range(0, 8), 30, 20};
  rect_c = '{out_w(regs) - 25, out_h(regs) - 15, 25, 15};
  set_overlay(regs, test_rng.range(0, 2), test_rng.chance(50), 0, 255, rect_b[0], rect_b[1], rect_b[2], rect_b[3],
              test_rng.range(0, 30), test_rng.range(0, 30), OVL_BUF0, 96);
  fill_image(regs, 0, seed);
  fill_image(regs, 1, seed + 1000);
  fill_overlay(regs, seed);
  shown = regs;
  shown[AJG_REG_OVL_X/4] = rect_c[0];
  shown[AJG_REG_OVL_Y/4] = rect_c[1];
  shown[AJG_REG_OVL_W/4] = rect_c[2];
  shown[AJG_REG_OVL_H/4] = rect_c[3];
  fill_overlay(shown, seed);
  regs[AJG_REG_OVL_CTRL/4][AJG_OVL_CTRL_EN] = 0;
  $display("ovl_latch_edge: %s, %s", setting_text(regs), ovl_setting(regs));
  start_block(regs);
  next_frame(report);

  // frame 1: overlay on and buffer 1 by a COMMIT in T - 1
  frame_start(1, first);
  latch = latch_cycle_of(first);
  reg_write(AJG_REG_OVL_CTRL, ovl_ctrl_value(1, 0, 255));
  reg_write(AJG_REG_CTRL, ctrl_value(1, 1));
  apb.write_at(AJG_REG_COMMIT, 1, latch - 1);
  wait_until(latch + 2);
  reg_expect(AJG_REG_STATUS, 32'h3, 32'h1, "COMMIT in T - 1");
  ovl_latch_expect(1, 1, rect_b, 1);
  next_frame(report);

  // frame 2: rectangle C and buffer 0 by a COMMIT in T, shown from frame 3
  frame_start(2, first);
  latch = latch_cycle_of(first);
  reg_write(AJG_REG_OVL_X, rect_c[0]);
  reg_write(AJG_REG_OVL_Y, rect_c[1]);
  reg_write(AJG_REG_OVL_W, rect_c[2]);
  reg_write(AJG_REG_OVL_H, rect_c[3]);
  reg_write(AJG_REG_CTRL, ctrl_value(1, 0));
  apb.write_at(AJG_REG_COMMIT, 1, latch);
  wait_until(latch + 2);
  reg_expect(AJG_REG_STATUS, 32'h3, 32'h3, "COMMIT in T");
  ovl_latch_expect(2, 1, rect_b, 1);
  next_frame(report);
  frame_start(3, first);
  wait_until(latch_cycle_of(first) + 2);
  ovl_latch_expect(3, 1, rect_c, 0);
  next_frame(report);

  // frame 4: an early COMMIT, then OVL_EN cleared in T - 1, which is taken
  frame_start(4, first);
  reg_write(AJG_REG_COMMIT, 1);
  latch = latch_cycle_of(first);
  apb.write_at(AJG_REG_OVL_CTRL, ovl_ctrl_value(0, 0, 255), latch - 1);
  wait_until(latch + 2);
  ovl_latch_expect(4, 0, rect_c, 0);
  next_frame(report);

  // frame 5: an early COMMIT with the rectangle back to B, then OVL_EN set
  // in T, which is left for a later commit
  frame_start(5, first);
  reg_write(AJG_REG_OVL_X, rect_b[0]);
  reg_write(AJG_REG_OVL_Y, rect_b[1]);
  reg_write(AJG_REG_OVL_W, rect_b[2]);
  reg_write(AJG_REG_OVL_H, rect_b[3]);
  reg_write(AJG_REG_COMMIT, 1);
  latch = latch_cycle_of(first);
  apb.write_at(AJG_REG_OVL_CTRL, ovl_ctrl_value(1, 0, 255), latch);
  wait_until(latch + 2);
  reg_expect(AJG_REG_STATUS, 32'h2, 32'h0, "early COMMIT applied");
  ovl_latch_expect(5, 0, rect_b, 0);
  next_frame(report);
  frame_start(6, first);
  wait_until(latch_cycle_of(first) + 2);
  ovl_latch_expect(6, 0, rect_b, 0);
  next_frame(report);

  // frame 7: the pending OVL_EN committed in T - 1
  frame_start(7, first);
  latch = latch_cycle_of(first);
  apb.write_at(AJG_REG_COMMIT, 1, latch - 1);
  wait_until(latch + 2);
  ovl_latch_expect(7, 1, rect_b, 0);
  next_frame(report);
  next_frame(report);
endtask

// The active copy a frame must run with
function automatic void ovl_latch_expect(int frame, bit enable, int rect[4], bit buf_sel);
  if (active_regs[AJG_REG_OVL_CTRL/4][AJG_OVL_CTRL_EN] != enable || active_regs[AJG_REG_OVL_X/4] != rect[0] ||
      active_regs[AJG_REG_OVL_Y/4] != rect[1] || active_regs[AJG_REG_OVL_W/4] != rect[2] ||
      active_regs[AJG_REG_OVL_H/4] != rect[3] || active_regs[AJG_REG_CTRL/4][AJG_CTRL_BUF_SEL] != buf_sel)
    tb_error($sformatf("ovl_latch_edge: frame %0d runs %s, BUF_SEL %0d; expected OVL_EN %0d rectangle (%0d, %0d) %0d x %0d, BUF_SEL %0d",
                       frame, ovl_setting(active_regs), active_regs[AJG_REG_CTRL/4][AJG_CTRL_BUF_SEL], enable,
                       rect[0], rect[1], rect[2], rect[3], buf_sel));
  else
    $display("ovl_latch_edge: frame %0d runs OVL_EN %0d, rectangle (%0d, %0d) %0d x %0d, buffer %0d", frame, enable,
             rect[0], rect[1], rect[2], rect[3], buf_sel);
endfunction

// A full-window aligned overlay at ROT 90, for the failure tests
function automatic regfile_t ovl_failure_config(int seed);
  regfile_t regs = ovl_small_config(FMT_ARGB8888, seed % 2, 1, 0);
  set_overlay(regs, FMT_ARGB8888, (seed / 2) % 2, 0, 200, 0, 0, out_w(regs), out_h(regs), 16, 8);
  ovl_make_aligned(regs);
  return regs;
endfunction

// SLVERR on an overlay beat in the middle of band 2, then a clean frame,
// then DECERR on a base beat of band 1 with the overlay on, then a clean
// frame. ERR_INFO.LAYER tells the two apart.
task automatic test_ovl_axi_error(int seed);
  regfile_t regs;
  frame_report_t report;
  longint first, addr;
  int band = 2;
  int x, y, v;

  init_bench(seed, 2_000_000);
  mem.lat_min = 60;
  mem.lat_max = 300;
  mem.steal_pct = 20;
  regs = ovl_failure_config(seed);
  $display("ovl_axi_error: %s, %s", setting_text(regs), ovl_setting(regs));
  fill_image(regs, 0, seed);
  fill_overlay(regs, seed);
  start_block(regs, 1 << AJG_INT_AXI_ERROR);
  next_frame(report);

  v = first_line_of_band(regs, band) + 3;
  ovl_source(regs, out_w(regs) / 2, v, x, y);
  addr = ovl_element_address(regs, x, y) / 32 * 32;
  frame_start(1, first);
  mem.first_err_cycle = -1;
  mem.err_ranges.push_back('{addr, addr + 32, RESP_SLVERR});
  mon.fill_allowed = 1;
  irq_rises.delete();
  next_frame(report, 1);
  mem.err_ranges.delete();
  $display("ovl_axi_error: SLVERR on the overlay beat at 0x%010h (overlay (%0d, %0d)) in cycle %0d, burst 0x%010h, %0d reads outstanding",
           addr, x, y, mem.first_err_cycle, mem.first_err_addr, mem.err_outstanding);
  if (mem.first_err_cycle < 0) tb_error("ovl_axi_error: the overlay error block was never read");
  if (mem.err_outstanding < 2) tb_error("ovl_axi_error: no other read outstanding at the error beat");
  check_failed_frame(regs, report, 1, band, 1, 0);
  if (irq_rises.size() == 0 || irq_rises[0] <= mem.first_err_cycle)
    tb_error("ovl_axi_error: no interrupt after the error beat");
  reg_expect(AJG_REG_ERR_INFO, 32'hFFFF_FFFF,
             (1 << AJG_ERR_VALID) | (1 << AJG_ERR_LAYER) | (band << AJG_ERR_BAND_LSB) | RESP_SLVERR,
             "ERR_INFO after the overlay error");
  reg_expect(AJG_REG_ERR_ADDR_LO, 32'hFFFF_FFFF, mem.first_err_addr[31:0], "ERR_ADDR_LO");
  reg_expect(AJG_REG_ERR_ADDR_HI, 32'hFFFF_FFFF, 32'(mem.first_err_addr[39:32]), "ERR_ADDR_HI");
  reg_write(AJG_REG_ERR_INFO, 32'h8000_0000);
  reg_expect(AJG_REG_ERR_INFO, 32'h8000_0000, 0, "ERR_INFO.VALID cleared");
  reg_write(AJG_REG_INT_STATUS, 32'h7F);
  mon.fill_allowed = 0;
  next_frame(report);
  reg_expect(AJG_REG_ERR_INFO, 32'h8000_0000, 0, "no error after recovery");

  // a base beat of band 1 with the overlay on reads LAYER 0
  band = 1;
  addr = element_address(regs, regs[AJG_REG_SRC_X/4] / 16 * 16 + band * 16 + 5,
                         regs[AJG_REG_SRC_Y/4] + regs[AJG_REG_SRC_H/4] / 2) / 32 * 32;
  frame_start(3, first);
  mem.first_err_cycle = -1;
  mem.err_ranges.push_back('{addr, addr + 32, RESP_DECERR});
  mon.fill_allowed = 1;
  next_frame(report, 1);
  mem.err_ranges.delete();
  $display("ovl_axi_error: DECERR on the base beat at 0x%010h in cycle %0d", addr, mem.first_err_cycle);
  if (mem.first_err_cycle < 0) tb_error("ovl_axi_error: the base error block was never read");
  check_failed_frame(regs, report, 3, band, 1, 0);
  reg_expect(AJG_REG_ERR_INFO, 32'hFFFF_FFFF, (1 << AJG_ERR_VALID) | (band << AJG_ERR_BAND_LSB) | RESP_DECERR,
             "ERR_INFO after the base error");
  reg_expect(AJG_REG_ERR_ADDR_LO, 32'hFFFF_FFFF, mem.first_err_addr[31:0], "ERR_ADDR_LO of the base error");
  reg_write(AJG_REG_ERR_INFO, 32'h8000_0000);
  reg_write(AJG_REG_INT_STATUS, 32'h7F);
  mon.fill_allowed = 0;
  next_frame(report);
  if (report.status[AJG_STATUS_FRAME_FAILED]) tb_error("ovl_axi_error: FRAME_FAILED after a clean frame");
endtask

// Band 2 late because the last overlay beat of its reads is held past the
// deadline, then a clean frame; then a frame under a slow memory window on
// the overlay's addresses alone, which must fail by underflow at a band,
// then a clean frame
task automatic test_ovl_underflow(int seed);
  regfile_t regs;
  frame_report_t report;
  longint first, deadline, release_at, blocks[$];
  int band = 2;
  bit at_band;

  init_bench(seed, 2_000_000);
  mem.lat_min = 10;
  mem.lat_max = 30;
  regs = ovl_failure_config(seed);
  $display("ovl_underflow: %s, %s", setting_text(regs), ovl_setting(regs));
  fill_image(regs, 0, seed);
  fill_overlay(regs, seed);
  start_block(regs);
  next_frame(report);

  ovl_band_blocks(regs, band, blocks);
  frame_start(1, first);
  deadline = first + window_de_offset(active_regs, 0, first_line_of_band(active_regs, band)) - L_DEADLINE;
  release_at = deadline + test_rng.range(20, 200);
  mem.watch_blocks(blocks, release_at);
  mon.fill_allowed = 1;
  next_frame(report, 1);
  $display("ovl_underflow: last overlay beat of band %0d (%0d blocks) held to cycle %0d, accepted in %0d, deadline %0d",
           band, blocks.size(), release_at, mem.held_done, deadline);
  if (mem.held_done < 0) tb_error("ovl_underflow: the held overlay beat was never sent");
  check_failed_frame(regs, report, 1, band, 0, 0);
  if (report.min_slack != -1) tb_error($sformatf("ovl_underflow: MIN_SLACK %0d, expected -1", report.min_slack));
  reg_write(AJG_REG_INT_STATUS, 32'h7F);
  mon.fill_allowed = 0;
  next_frame(report);

  // a slow window on the overlay buffers for frame 3
  frame_start(3, first);
  mem.slow_ranges.push_back('{OVL_BUF0, OVL_BUF0 + OVL_REGION, 5000, 7000});
  mem.slow_bursts = 0;
  mon.fill_allowed = 1;
  next_frame(report, 1);
  mem.slow_ranges.delete();
  at_band = 0;
  for (int b = 0; b < band_count(regs); b++)
    if (report.out.fill && report.out.fill_x == regs[AJG_REG_WIN_X/4] &&
        report.out.fill_y == regs[AJG_REG_WIN_Y/4] + first_line_of_band(regs, b))
      at_band = 1;
  $display("ovl_underflow: slow overlay window, %0d slow reads, fill from (%0d, %0d), MIN_SLACK %0d", mem.slow_bursts,
           report.out.fill_x, report.out.fill_y, report.min_slack);
  if (mem.slow_bursts == 0) tb_error("ovl_underflow: no overlay read met the slow window");
  if (!report.out.fill || !at_band)
    tb_error($sformatf("ovl_underflow: slow window frame filled %s, expected from the first slot of a band",
                       report.out.fill ? $sformatf("from (%0d, %0d)", report.out.fill_x, report.out.fill_y) : "nothing"));
  if (!report.int_status[AJG_INT_UNDERFLOW] || report.int_status[AJG_INT_AXI_ERROR] ||
      !report.status[AJG_STATUS_FRAME_FAILED])
    tb_error($sformatf("ovl_underflow: slow window frame INT_STATUS 0x%02h STATUS 0x%08h", report.int_status,
                       report.status));
  reg_expect(AJG_REG_UNDERFLOW_COUNT, 32'hFFFF, 2, "UNDERFLOW_COUNT after two underflows");
  reg_write(AJG_REG_INT_STATUS, 32'h7F);
  mon.fill_allowed = 0;
  next_frame(report);
  reg_expect(AJG_REG_UNDERFLOW_COUNT, 32'hFFFF, 2, "UNDERFLOW_COUNT after the clean frame");
endtask

// ENABLE cleared in the window with overlay reads outstanding, then idle,
// ENABLE again and two clean frames
task automatic test_ovl_disable(int seed);
  regfile_t regs;
  frame_report_t report;
  longint first, when;
  int pending;

  init_bench(seed, 2_000_000);
  mem.lat_min = 100;
  mem.lat_max = 600;
  mem.steal_pct = 30;
  regs = ovl_small_config(FMT_ARGB8888, seed % 2, test_rng.range(0, 3), test_rng.chance(50));
  regs = random_overlay(regs, test_rng.range(0, 2), test_rng.chance(50), test_rng.chance(50), 255, test_rng.chance(50),
                 OVL_BUF0);
  regs[AJG_REG_OVL_X/4] = 0;
  regs[AJG_REG_OVL_Y/4] = 0;
  regs[AJG_REG_OVL_W/4] = out_w(regs);
  regs[AJG_REG_OVL_H/4] = out_h(regs);
  regs[AJG_REG_OVL_PITCH/4] = pitch_for(128, element_bytes(regs[AJG_REG_OVL_FMT/4], 0), regs[AJG_REG_OVL_LAYOUT/4][0]);
  $display("ovl_disable: %s, %s", setting_text(regs), ovl_setting(regs));
  fill_image(regs, 0, seed);
  fill_overlay(regs, seed);
  start_block(regs, 1 << AJG_INT_IDLE);
  next_frame(report);

  // the write completes two cycles before the DE of a window pair, while
  // overlay reads are outstanding
  frame_start(1, first);
  wait_until(first + window_de_offset(active_regs, 0, first_line_of_band(active_regs, 1)) - 40);
  when = -1;
  for (int tries = 0; tries < 20000 && when < 0; tries++) begin
    longint de;
    de = next_window_de(first, cycle + 6);
    if (overlay_outstanding() > 0 && de >= cycle + 6 && de - cycle < 16) when = de - 2;
    else @(posedge clk);
  end
  if (when < 0) tb_error("ovl_disable: no window pair near a time with overlay reads outstanding");
  pending = overlay_outstanding();
  apb.write_at(AJG_REG_CTRL, ctrl_value(0, 0), when);
  mon.fill_allowed = 1;
  $display("ovl_disable: ENABLE cleared in cycle %0d with %0d overlay reads outstanding", when, pending);
  next_frame(report, 1);
  if (report.out.fill_de != when + 2 && report.out.fill_de != when + 3)
    tb_error($sformatf("ovl_disable: first fill DE %0d, write in %0d", report.out.fill_de, when));
  poll_idle(400);
  if (overlay_outstanding() != 0) tb_error("ovl_disable: STATUS.IDLE with overlay reads outstanding");
  reg_expect(AJG_REG_INT_STATUS, 1 << AJG_INT_IDLE, 1 << AJG_INT_IDLE, "INT_STATUS.IDLE");
  reg_write(AJG_REG_INT_STATUS, 32'h7F);
  wait_cycles(500);
  mon.fill_allowed = 0;
  reg_write(AJG_REG_CTRL, ctrl_value(1, 0));
  clean_frames(2);
endtask

// Reset of the block and the memory in mid-frame with overlay reads
// outstanding, a register access in the first cycle after each reset, and
// clean frames after each
task automatic test_ovl_reset(int seed);
  regfile_t regs;
  frame_report_t report;
  longint first, done;
  bit [31:0] data;

  init_bench(seed, 2_000_000);
  mem.lat_min = 60;
  mem.lat_max = 300;
  mem.steal_pct = 30;
  regs = ovl_failure_config(seed);
  $display("ovl_reset: %s, %s", setting_text(regs), ovl_setting(regs));
  fill_image(regs, 0, seed);
  fill_overlay(regs, seed);
  start_block(regs);
  next_frame(report);

  // read of OVL_CTRL in the first cycle, which shows its reset value
  frame_start(1, first);
  wait_until(first + window_de_offset(active_regs, 0, first_line_of_band(active_regs, 1)) - 40);
  wait_overlay_outstanding(2, 20000, "ovl_reset");
  $display("[%0d] ovl_reset: reset with %0d overlay reads outstanding", cycle, overlay_outstanding());
  reset_with_access(0, AJG_REG_OVL_CTRL, 0, data);
  if (data !== 0) tb_error($sformatf("ovl_reset: OVL_CTRL read in the first cycle 0x%08h, expected 0", data));
  for (int offset = AJG_REG_OVL_CTRL; offset <= AJG_REG_OVL_H; offset += 4)
    reg_expect(offset, 32'hFFFF_FFFF, 0, "overlay register after reset");
  reg_expect(AJG_REG_ERR_INFO, 32'hFFFF_FFFF, 0, "ERR_INFO after reset");
  start_block(regs);
  clean_frames(2);

  // write of OVL_CTRL in the first cycle, read back to back
  frame_start(mon.frames_started, first);
  wait_until(first + line_offset(active_regs, active_regs[AJG_REG_PREFETCH_LINE/4]) + test_rng.range(20, 200));
  wait_overlay_outstanding(1, 20000, "ovl_reset");
  $display("[%0d] ovl_reset: reset with %0d overlay reads outstanding", cycle, overlay_outstanding());
  reset_with_access(1, AJG_REG_OVL_CTRL, regs[AJG_REG_OVL_CTRL/4], data);
  done = apb.last_done;
  reg_read(AJG_REG_OVL_CTRL, data);
  if (apb.last_done != done + 2) tb_error($sformatf("read after the first write completed in cycle %0d", apb.last_done));
  if (data !== (regs[AJG_REG_OVL_CTRL/4] & OVL_CTRL_MASK))
    tb_error($sformatf("ovl_reset: OVL_CTRL 0x%08h after a write in the first cycle", data));
  start_block(regs);
  clean_frames(2);
endtask

// Checks 11 to 15 at their limits and one past them, the same values with
// OVL_EN clear, register widths, then frames with the rectangle on the right
// and bottom edges, the source at the 8,192 limit and the lead at 32 lines
task automatic ovl_commit_case(input regfile_t regs, input cause_t want, input string what);
  program_regs(regs);
  reg_write(AJG_REG_CTRL, regs[AJG_REG_CTRL/4]);
  commit_expect(want == 0, what);
  if (mon.last_cause != want)
    tb_error($sformatf("%s: testbench predicts cause 0x%04h, expected 0x%04h", what, mon.last_cause, want));
  reg_write(AJG_REG_INT_STATUS, 1 << AJG_INT_COMMIT_REJECT);
endtask

task automatic test_ovl_commit_checks(int seed);
  regfile_t good, regs;
  int ow, oh, first_line;
  int rot = 1 + 2 * (seed % 2);

  init_bench(seed, 2_000_000);
  stop_after_errors();
  mem.lat_min = 20;
  mem.lat_max = 120;
  mem.steal_pct = 30;
  mem.arready_pct = 70;

  // registers
  reg_expect(AJG_REG_CAPS, 32'hFFFF_FFFF, caps_value(), "CAPS");
  for (int offset = AJG_REG_OVL_CTRL; offset <= AJG_REG_OVL_H; offset += 4) begin
    reg_expect(offset, 32'hFFFF_FFFF, 0, "overlay register after reset");
    reg_write(offset, 32'hFFFF_FFFF);
    reg_expect(offset, 32'hFFFF_FFFF, rw_mask(offset), "overlay register width");
    reg_write(offset, 0);
  end
  reg_write(AJG_REG_OVL_BASE_LO, 32'h1122_3344);
  apb.write(AJG_REG_OVL_BASE_LO, 32'hAABB_CCDD, 0, 4'b0110);
  reg_expect(AJG_REG_OVL_BASE_LO, 32'hFFFF_FFFF, 32'h11BB_CC44, "OVL_BASE_LO PSTRB");
  reg_write(AJG_REG_OVL_BASE_LO, 0);

  good = ovl_small_config(FMT_ARGB8888, seed % 2, rot, 0);
  ow = out_w(good);
  oh = out_h(good);
  first_line = good[AJG_REG_V_ACTIVE_START/4] + good[AJG_REG_WIN_Y/4];
  set_overlay(good, FMT_ARGB8888, (seed / 2) % 2, 0, 255, 4, 3, 20, 12, 6, 2);
  $display("ovl_commit_checks: %s, %s", setting_text(good), ovl_setting(good));

  for (int ovl_en = 1; ovl_en >= 0; ovl_en--) begin
    string mode = ovl_en ? "" : " with OVL_EN clear";
    for (int past = 0; past < 2; past++) begin
      string limit = past ? "one past the limit" : "at the limit";
      cause_t none = 0;
      cause_t rect = ovl_en && past ? 1 << AJG_CHECK_OVL_RECT : 0;
      cause_t fmt = ovl_en && past ? 1 << AJG_CHECK_OVL_FMT : 0;
      cause_t align = ovl_en && past ? 1 << AJG_CHECK_OVL_ALIGN : 0;
      cause_t src = ovl_en && past ? 1 << AJG_CHECK_OVL_SRC : 0;
      cause_t lead = ovl_en && past ? 1 << AJG_CHECK_OVL_LEAD : 0;

      regs = good;
      regs[AJG_REG_OVL_CTRL/4][AJG_OVL_CTRL_EN] = 1'(ovl_en);
      regs[AJG_REG_OVL_X/4] = ow - 20 + past;
      ovl_commit_case(regs, rect, $sformatf("OVL_X + OVL_W %s%s", limit, mode));

      regs = good;
      regs[AJG_REG_OVL_CTRL/4][AJG_OVL_CTRL_EN] = 1'(ovl_en);
      regs[AJG_REG_OVL_Y/4] = oh - 12 + past;
      ovl_commit_case(regs, rect, $sformatf("OVL_Y + OVL_H %s%s", limit, mode));

      regs = good;
      regs[AJG_REG_OVL_CTRL/4][AJG_OVL_CTRL_EN] = 1'(ovl_en);
      regs[past ? AJG_REG_OVL_H/4 : AJG_REG_OVL_W/4] = past ? 0 : 1;
      ovl_commit_case(regs, rect, past ? $sformatf("OVL_H of 0%s", mode) : $sformatf("OVL_W of 1%s", mode));

      regs = good;
      regs[AJG_REG_OVL_CTRL/4][AJG_OVL_CTRL_EN] = 1'(ovl_en);
      regs[AJG_REG_OVL_FMT/4] = FMT_ARGB2101010 + past;
      ovl_commit_case(regs, fmt, $sformatf("OVL_FMT %0d%s", FMT_ARGB2101010 + past, mode));

      regs = good;
      regs[AJG_REG_OVL_CTRL/4][AJG_OVL_CTRL_EN] = 1'(ovl_en);
      regs[AJG_REG_OVL_FMT/4] = past ? 7 : FMT_RGB565;
      ovl_commit_case(regs, fmt, $sformatf("OVL_FMT %0d%s", past ? 7 : FMT_RGB565, mode));

      regs = good;
      regs[AJG_REG_OVL_CTRL/4][AJG_OVL_CTRL_EN] = 1'(ovl_en);
      regs[AJG_REG_OVL_LAYOUT/4] = 1;
      regs[AJG_REG_OVL_BASE_LO/4] = OVL_BUF0[31:0] + (past ? 2048 : 4096);
      regs[AJG_REG_OVL_PITCH/4] = past ? 64 : 128;
      ovl_commit_case(regs, align, $sformatf("TILE32 OVL_BASE and OVL_PITCH %s%s", limit, mode));

      regs = good;
      regs[AJG_REG_OVL_CTRL/4][AJG_OVL_CTRL_EN] = 1'(ovl_en);
      regs[AJG_REG_OVL_LAYOUT/4] = 0;
      regs[AJG_REG_OVL_BASE_LO/4] = OVL_BUF0[31:0] + (past ? 32 : 64);
      ovl_commit_case(regs, align, $sformatf("LINEAR OVL_BASE %s%s", limit, mode));

      regs = good;
      regs[AJG_REG_OVL_CTRL/4][AJG_OVL_CTRL_EN] = 1'(ovl_en);
      regs[AJG_REG_OVL_SRC_X/4] = SOURCE_LIMIT - ovl_src_w(regs) + past;
      ovl_commit_case(regs, src, $sformatf("OVL_SRC_X + OVL_SW %s%s", limit, mode));

      regs = good;
      regs[AJG_REG_OVL_CTRL/4][AJG_OVL_CTRL_EN] = 1'(ovl_en);
      regs[AJG_REG_OVL_SRC_Y/4] = SOURCE_LIMIT - ovl_src_h(regs) + past;
      ovl_commit_case(regs, src, $sformatf("OVL_SRC_Y + OVL_SH %s%s", limit, mode));

      regs = good;
      regs[AJG_REG_OVL_CTRL/4][AJG_OVL_CTRL_EN] = 1'(ovl_en);
      regs[AJG_REG_PREFETCH_LINE/4] = first_line - OVL_LEAD + past;
      ovl_commit_case(regs, lead, $sformatf("PREFETCH_LINE + 32 %s%s", limit, mode));
    end

    // every overlay check at once
    regs = good;
    regs[AJG_REG_OVL_CTRL/4][AJG_OVL_CTRL_EN] = 1'(ovl_en);
    regs[AJG_REG_OVL_W/4] = 0;
    regs[AJG_REG_OVL_FMT/4] = 4;
    regs[AJG_REG_OVL_BASE_LO/4] = 32'h20;
    regs[AJG_REG_OVL_SRC_X/4] = SOURCE_LIMIT - 1;
    regs[AJG_REG_PREFETCH_LINE/4] = first_line - 20;
    ovl_commit_case(regs, ovl_en ? cause_t'(16'hF800) : cause_t'(0), $sformatf("checks 11 to 15 failing%s", mode));
  end

  // frames at the limits
  regs = good;
  regs[AJG_REG_OVL_X/4] = ow - 20;
  regs[AJG_REG_OVL_Y/4] = oh - 12;
  regs[AJG_REG_OVL_SRC_X/4] = SOURCE_LIMIT - ovl_src_w(regs);
  regs[AJG_REG_OVL_SRC_Y/4] = SOURCE_LIMIT - ovl_src_h(regs);
  regs[AJG_REG_OVL_PITCH/4] = pitch_for(SOURCE_LIMIT, 4, regs[AJG_REG_OVL_LAYOUT/4][0]);
  $display("ovl_commit_checks: frames with %s", ovl_setting(regs));
  fill_image(regs, 0, seed);
  fill_overlay(regs, seed);
  start_block(regs);
  clean_frames(3);
endtask

// Every overlay register set, to values that checks 11 to 15 would refuse,
// with OVL_EN clear and the 18-line lead of small_config: no overlay read,
// and every pixel and CRC as the model's frame without the overlay
task automatic test_ovl_off(int seed);
  regfile_t regs;
  frame_report_t report;
  bit [31:0] crc_without;
  int rot = seed % 4;
  bit mirror = (seed / 4) % 2;

  init_bench(seed, 2_000_000);
  stop_after_errors();
  mem.lat_min = 20;
  mem.lat_max = 120;
  mem.steal_pct = 30;
  mem.arready_pct = 70;
  regs = small_config(seed % 3 == 0 ? FMT_RGB565 : FMT_ARGB8888, seed % 2, rot, mirror);
  set_overlay(regs, test_rng.range(0, 7), test_rng.chance(50), 1, test_rng.range(0, 255), test_rng.range(0, 60),
              test_rng.range(0, 60), test_rng.range(0, 200), test_rng.range(0, 200), test_rng.range(0, 8191),
              test_rng.range(0, 8191), OVL_BUF0 + 32);
  regs[AJG_REG_OVL_CTRL/4][AJG_OVL_CTRL_EN] = 0;
  regs[AJG_REG_COLOR_CTRL/4] = 0;
  $display("ovl_off: %s, %s, prefetch %0d lines ahead", setting_text(regs), ovl_setting(regs),
           regs[AJG_REG_V_ACTIVE_START/4] + regs[AJG_REG_WIN_Y/4] - regs[AJG_REG_PREFETCH_LINE/4]);
  fill_image(regs, 0, seed);
  ovl_region_reads = 0;
  ovl_region_watch = 1;
  start_block(regs);
  for (int f = 0; f < 3; f++) begin
    next_frame(report);
    // the model's frame with every overlay register cleared
    for (int offset = AJG_REG_OVL_CTRL; offset <= AJG_REG_OVL_H; offset += 4) ajg_model_set(offset, 0);
    crc_without = 32'(ajg_model_frame_crc());
    mon.apply_copy(active_regs);
    if (report.frame_crc != crc_without)
      tb_error($sformatf("ovl_off: frame %0d FRAME_CRC 0x%08h, the frame without the overlay 0x%08h", f,
                         report.frame_crc, crc_without));
  end
  ovl_region_watch = 0;
  if (ovl_region_reads != 0) tb_error($sformatf("ovl_off: %0d reads of the overlay buffer", ovl_region_reads));
  for (int offset = AJG_REG_OVL_CTRL; offset <= AJG_REG_OVL_H; offset += 4)
    reg_expect(offset, 32'hFFFF_FFFF, regs[offset/4] & rw_mask(offset), "overlay register with OVL_EN clear");
  reg_expect(AJG_REG_ERR_INFO, 32'hFFFF_FFFF, 0, "ERR_INFO");
  reg_expect(AJG_REG_UNDERFLOW_COUNT, 32'hFFFF_FFFF, 0, "UNDERFLOW_COUNT");
  reg_expect(AJG_REG_STATUS, 32'hFFFF_0004, 0, "no rejected commit");
endtask

// For the block built with OVERLAY = 0: CAPS.OVERLAY clear, every overlay
// register reading zero while OVL_EN is kept unseen for the checks, a COMMIT
// with OVL_EN refused while stopped and while running, and clean frames with
// D measured on every line
task automatic test_ovl_disabled_build(int seed);
  regfile_t regs;
  frame_report_t report;
  longint first;

  init_bench(seed, 1_500_000);
  if (overlay_built) begin
    tb_error("ovl_disabled_build needs the block built with OVERLAY = 0");
    return;
  end
  mem.lat_min = 20;
  mem.lat_max = 120;
  mem.steal_pct = 30;
  reg_expect(AJG_REG_CAPS, 32'hFFFF_FFFF, caps_value(), "CAPS with OVERLAY = 0");
  for (int offset = AJG_REG_OVL_CTRL; offset <= AJG_REG_OVL_H; offset += 4) begin
    reg_write(offset, 32'hFFFF_FFFF);
    reg_expect(offset, 32'hFFFF_FFFF, 0, "overlay register with OVERLAY = 0");
  end
  for (int offset = AJG_REG_OVL_CTRL; offset <= AJG_REG_OVL_H; offset += 4) reg_write(offset, 0);

  regs = ovl_small_config(FMT_ARGB8888, seed % 2, test_rng.range(0, 3), test_rng.chance(50));
  set_overlay(regs, FMT_ARGB8888, 0, 0, 255, 2, 2, 20, 10, 0, 0);
  fill_image(regs, 0, seed);
  program_regs(regs);
  reg_write(AJG_REG_CTRL, 0);
  commit_expect(0, "OVL_EN on a block built with OVERLAY = 0");
  reg_expect(AJG_REG_OVL_CTRL, 32'hFFFF_FFFF, 0, "OVL_CTRL with OVL_EN kept");
  if (!mon.last_cause[AJG_CHECK_OVL_FMT])
    tb_error($sformatf("ovl_disabled_build: testbench predicts cause 0x%04h without bit 12", mon.last_cause));
  $display("ovl_disabled_build: COMMIT with OVL_EN refused, REJECT_CAUSE 0x%04h", mon.last_cause);
  reg_write(AJG_REG_INT_STATUS, 32'h7F);

  regs[AJG_REG_OVL_CTRL/4] = 0;
  start_block(regs);
  clean_frames(2);
  frame_start(2, first);
  reg_write(AJG_REG_OVL_CTRL, ovl_ctrl_value(1, 0, 255));
  commit_expect(0, "OVL_EN while running");
  reg_expect(AJG_REG_STATUS, 1 << AJG_STATUS_COMMIT_PENDING, 0, "no commit pending");
  reg_write(AJG_REG_OVL_CTRL, 0);
  clean_frames(2);
endtask

// OVERLAY READS BY BAND
typedef struct {
  longint addr;
  int     beats;
} ovl_burst_t;

// Overlay bursts taken on AR while the log is on
bit ovl_burst_logging = 0;
ovl_burst_t ovl_bursts[$];

always @(posedge clk)
  if (ovl_burst_logging && axi_arvalid === 1'b1 && axi_arready === 1'b1 && axi_araddr >= OVL_BUF0 &&
      axi_araddr < OVL_BUF0 + OVL_REGION)
    ovl_bursts.push_back('{axi_araddr, int'(axi_arlen) + 1});

// The blocks that a read of one band may hold, marked with the band's bit:
// each block with an overlay element the band shows (LINEAR), or each block
// of a micro-tile that holds one (TILE32)
function automatic void ovl_band_allowed(const ref regfile_t regs, input int band, ref longint bands_of[longint]);
  bit tiled = regs[AJG_REG_OVL_LAYOUT/4][0];
  int tile_bytes = 16 * element_bytes(regs[AJG_REG_OVL_FMT/4], 0);
  for (int v = first_line_of_band(regs, band); v < out_h(regs) && band_of_line(regs, v) == band; v++)
    for (int u = 0; u < out_w(regs); u++) begin
      int x, y;
      longint start;
      if (!ovl_inside(regs, u, v)) continue;
      ovl_source(regs, u, v, x, y);
      if (!tiled) start = ovl_element_address(regs, x, y) / 32 * 32;
      else start = ovl_element_address(regs, x - x % 4, y - y % 4);
      for (int offset = 0; offset < (tiled ? tile_bytes : 32); offset += 32) begin
        if (!bands_of.exists(start + offset)) bands_of[start + offset] = 0;
        bands_of[start + offset] |= 64'(1) << band;
      end
    end
endfunction

// Checks the logged bursts that lie in [low, high) against the overlay of
// one register set: every burst within the blocks of one band, and for an
// aligned overlay no block allowed to two bands. Returns the beats read.
// The arguments are taken by value, because Verilator refuses a function
// with ref arguments that reaches package state.
function automatic int ovl_check_bursts(regfile_t regs, ovl_burst_t bursts[$], longint low, longint high,
                                        string what, output int band_blocks);
  longint bands_of[longint];
  int beats = 0, wrong = 0, shared = 0;

  for (int b = 0; b < band_count(regs); b++) ovl_band_allowed(regs, b, bands_of);
  band_blocks = 0;
  foreach (bands_of[block]) begin
    band_blocks += $countones(bands_of[block]);
    if ($countones(bands_of[block]) > 1) shared++;
  end
  if (ovl_aligned(regs) && shared > 0)
    tb_error($sformatf("%s: %0d blocks belong to two bands of an aligned overlay", what, shared));

  foreach (bursts[i]) begin
    longint common = -1;
    if (bursts[i].addr < low || bursts[i].addr >= high) continue;
    beats += bursts[i].beats;
    for (int k = 0; k < bursts[i].beats; k++) begin
      longint block = bursts[i].addr + 32 * k;
      common &= bands_of.exists(block) ? bands_of[block] : 0;
    end
    if (common == 0) begin
      if (wrong == 0)
        tb_error($sformatf("%s: overlay read of 0x%010h, %0d beats, lies in the blocks of no single band", what,
                           bursts[i].addr, bursts[i].beats));
      wrong++;
    end
  end
  if (wrong > 1) tb_error($sformatf("%s: %0d overlay reads outside the blocks of one band", what, wrong));
  return beats;
endfunction

// Every overlay format and layout, one a seed, in each of the eight
// orientations, one a frame. The crop stays put and is off the band grid
// at both ends, the window turns with it, and each frame reads its own
// overlay buffer, so the reads of each frame are checked band by band.
task automatic test_ovl_orientations(int seed);
  regfile_t settings[8];
  frame_report_t report;
  longint first;
  int ovl_fmt = seed % 3;
  bit ovl_tiled = (seed / 3) % 2;
  bit base_tiled = seed % 2;
  int starts[5] = '{3, 5, 7, 11, 13};
  int src_x, src_y;

  init_bench(seed, 1_500_000);
  stop_after_errors();
  src_x = starts[test_rng.range(0, 4)];
  src_y = starts[test_rng.range(0, 4)];
  mem.lat_min = 20;
  mem.lat_max = 120;
  mem.steal_pct = 30;
  mem.arready_pct = 70;

  for (int f = 0; f < 8; f++) begin
    int rot = f % 4;
    bit mirror = 1'(f / 4);
    bit premult = 1'(f % 2);
    bit aligned = 1'((f + f / 4 + seed) % 2);
    int ow, oh, w, h;
    regfile_t regs;

    regs = ovl_small_config(FMT_ARGB8888, base_tiled, rot, mirror);
    set_source(regs, FMT_ARGB8888, base_tiled, rot, mirror, src_x, src_y, 56, 40);
    regs[AJG_REG_V_ACTIVE/4] = 64;
    regs[AJG_REG_V_TOTAL/4] = OVL_FIRST_LINE + 66;
    regs[AJG_REG_COLOR_CTRL/4] = premult ? 32'h3 : 32'h0;
    ow = out_w(regs);
    oh = out_h(regs);
    w = test_rng.range(ow / 3, ow);
    h = test_rng.range(oh / 3, oh);
    set_overlay(regs, ovl_fmt, ovl_tiled, premult, plane_alpha_of(1 + (f / 2) % 2), test_rng.range(0, ow - w),
                test_rng.range(0, oh - h), w, h, test_rng.range(0, 40), test_rng.range(0, 40),
                OVL_BUF0 + 64'(f) * 32'h1_0000);
    if (aligned) ovl_make_aligned(regs);
    settings[f] = regs;
    fill_overlay(regs, seed + f);
  end
  fill_image(settings[0], 0, seed);
  load_set(0, TABLES_SMOOTH);
  $display("ovl_orientations: %s", setting_text(settings[0]));

  ovl_bursts.delete();
  ovl_burst_logging = 1;
  start_block(settings[0]);
  for (int f = 0; f < 8; f++) begin
    frame_start(f, first);
    wait_until(latch_cycle_of(first) + 2);
    $display("ovl_orientations: frame %0d, ROT %0d MIRROR %0d, %s", f, 90 * (f % 4), f / 4,
             ovl_setting(active_regs));
    if (active_regs[AJG_REG_ROT/4] != settings[f][AJG_REG_ROT/4] ||
        ovl_base(active_regs) != ovl_base(settings[f]) ||
        active_regs[AJG_REG_OVL_CTRL/4] != settings[f][AJG_REG_OVL_CTRL/4])
      tb_error($sformatf("ovl_orientations: frame %0d does not run its setting", f));
    if (f < 7) begin
      program_regs(settings[f+1]);
      commit_expect(1, $sformatf("orientation of frame %0d", f + 1));
    end
    next_frame(report);
  end
  ovl_burst_logging = 0;

  for (int f = 0; f < 8; f++) begin
    int beats, band_blocks;
    string what = $sformatf("ovl_orientations: frame %0d", f);
    beats = ovl_check_bursts(settings[f], ovl_bursts, ovl_base(settings[f]), ovl_base(settings[f]) + 32'h1_0000,
                             what, band_blocks);
    $display("%s, %s, %0d overlay beats, %0d blocks allowed over its %0d bands", what,
             ovl_aligned(settings[f]) ? "aligned" : "unaligned", beats, band_blocks, band_count(settings[f]));
    if (beats == 0) tb_error($sformatf("%s: no overlay read", what));
  end
endtask

// Overlay enable, rectangle, overlay buffer and base buffer, each alone and
// all at once, changed by a COMMIT that completes in T - 1 (shown in that
// frame) and by one that completes in T (shown in the next). Every frame
// is checked against its expected setting, and frames with OVL_EN clear
// must read nothing of the overlay.
typedef struct {
  bit enable;
  int rect;
  bit ovl_buf;
  bit base_buf;
  int plane_alpha;
} ovl_edge_state_t;

typedef struct {
  string what;
  bit at_latch;  // COMMIT in T, else in T - 1
  ovl_edge_state_t next;
} ovl_edge_step_t;

task automatic ovl_edge_expect(int frame, ovl_edge_state_t want, int rects[2][4]);
  bit [31:0] ctrl = active_regs[AJG_REG_OVL_CTRL/4];
  longint buffer = want.ovl_buf ? OVL_BUF1 : OVL_BUF0;
  if (ctrl[AJG_OVL_CTRL_EN] != want.enable || ctrl[AJG_OVL_CTRL_ALPHA_MSB:AJG_OVL_CTRL_ALPHA_LSB] != want.plane_alpha ||
      active_regs[AJG_REG_OVL_X/4] != rects[want.rect][0] || active_regs[AJG_REG_OVL_Y/4] != rects[want.rect][1] ||
      active_regs[AJG_REG_OVL_W/4] != rects[want.rect][2] || active_regs[AJG_REG_OVL_H/4] != rects[want.rect][3] ||
      ovl_base(active_regs) != buffer || active_regs[AJG_REG_CTRL/4][AJG_CTRL_BUF_SEL] != want.base_buf)
    tb_error($sformatf("ovl_commit_edge: frame %0d runs %s, base buffer %0d; expected OVL_EN %0d PLANE_ALPHA %0d rectangle %0d, overlay buffer %0d, base buffer %0d",
                       frame, ovl_setting(active_regs), active_regs[AJG_REG_CTRL/4][AJG_CTRL_BUF_SEL], want.enable,
                       want.plane_alpha, want.rect, want.ovl_buf, want.base_buf));
endtask

task automatic ovl_edge_write(ovl_edge_state_t state, int rects[2][4]);
  longint buffer = state.ovl_buf ? OVL_BUF1 : OVL_BUF0;
  reg_write(AJG_REG_OVL_CTRL, ovl_ctrl_value(state.enable, 0, state.plane_alpha));
  reg_write(AJG_REG_OVL_X, rects[state.rect][0]);
  reg_write(AJG_REG_OVL_Y, rects[state.rect][1]);
  reg_write(AJG_REG_OVL_W, rects[state.rect][2]);
  reg_write(AJG_REG_OVL_H, rects[state.rect][3]);
  reg_write(AJG_REG_OVL_BASE_LO, buffer[31:0]);
  reg_write(AJG_REG_CTRL, ctrl_value(1, state.base_buf));
endtask

// Runs the frame and checks its overlay reads against OVL_EN
task automatic ovl_edge_frame(int frame, ovl_edge_state_t want, int rects[2][4]);
  frame_report_t report;
  ovl_edge_expect(frame, want, rects);
  next_frame(report);
  if (want.enable != (ovl_region_reads != 0))
    tb_error($sformatf("ovl_commit_edge: frame %0d with OVL_EN %0d read the overlay buffers %0d times", frame,
                       want.enable, ovl_region_reads));
  $display("ovl_commit_edge: frame %0d, OVL_EN %0d PLANE_ALPHA %0d rectangle %0d, overlay buffer %0d, base buffer %0d, %0d overlay reads",
           frame, want.enable, want.plane_alpha, want.rect, want.ovl_buf, want.base_buf, ovl_region_reads);
endtask

task automatic test_ovl_commit_edge(int seed);
  regfile_t regs, shown;
  longint first, latch;
  int rects[2][4];
  int alpha;
  ovl_edge_state_t state, off, all;
  ovl_edge_step_t steps[$];
  int frame = 1;
  bit [31:0] status;

  init_bench(seed, 3_000_000);
  stop_after_errors();
  mem.lat_min = 20;
  mem.lat_max = 80;
  mem.steal_pct = 20;
  alpha = test_rng.range(1, 254);
  regs = ovl_small_config(FMT_ARGB8888, seed % 2, seed % 4, (seed / 4) % 2);
  rects[0] = '{test_rng.range(0, 10), test_rng.range(0, 8), 30, 20};
  rects[1] = '{out_w(regs) - 25, out_h(regs) - 15, 25, 15};
  set_overlay(regs, test_rng.range(0, 2), test_rng.chance(50), 0, 255, rects[0][0], rects[0][1], rects[0][2],
              rects[0][3], test_rng.range(0, 30), test_rng.range(0, 30), OVL_BUF0, 96);
  fill_image(regs, 0, seed);
  fill_image(regs, 1, seed + 1000);
  for (int buffer = 0; buffer < 2; buffer++)
    for (int r = 0; r < 2; r++) begin
      shown = regs;
      shown[AJG_REG_OVL_BASE_LO/4] = buffer ? OVL_BUF1[31:0] : OVL_BUF0[31:0];
      shown[AJG_REG_OVL_X/4] = rects[r][0];
      shown[AJG_REG_OVL_Y/4] = rects[r][1];
      shown[AJG_REG_OVL_W/4] = rects[r][2];
      shown[AJG_REG_OVL_H/4] = rects[r][3];
      fill_overlay(shown, seed + 7 * buffer);
    end
  regs[AJG_REG_OVL_CTRL/4][AJG_OVL_CTRL_EN] = 0;
  $display("ovl_commit_edge: %s, %s", setting_text(regs), ovl_setting(regs));

  // each change alone, then all at once, at both edges
  off = '{0, 0, 0, 0, 255};
  all = '{1, 1, 1, 1, alpha};
  state = off;
  steps.push_back('{"OVL_EN set", 0, '{1, 0, 0, 0, 255}});
  steps.push_back('{"OVL_EN cleared", 0, off});
  steps.push_back('{"OVL_EN set", 1, '{1, 0, 0, 0, 255}});
  steps.push_back('{"rectangle", 0, '{1, 1, 0, 0, 255}});
  steps.push_back('{"rectangle", 1, '{1, 0, 0, 0, 255}});
  steps.push_back('{"overlay buffer", 0, '{1, 0, 1, 0, 255}});
  steps.push_back('{"overlay buffer", 1, '{1, 0, 0, 0, 255}});
  steps.push_back('{"base buffer", 0, '{1, 0, 0, 1, 255}});
  steps.push_back('{"base buffer", 1, '{1, 0, 0, 0, 255}});
  steps.push_back('{"OVL_EN cleared", 1, off});
  steps.push_back('{"all on", 0, all});
  steps.push_back('{"all off", 1, off});
  steps.push_back('{"all on", 1, all});
  steps.push_back('{"all off", 0, off});

  ovl_region_reads = 0;
  ovl_region_watch = 1;
  start_block(regs);
  ovl_edge_frame(0, state, rects);

  foreach (steps[i]) begin
    ovl_edge_state_t next = steps[i].next;
    string when = steps[i].at_latch ? "T" : "T - 1";

    frame_start(frame, first);
    ovl_region_reads = 0;
    latch = latch_cycle_of(first);
    ovl_edge_write(next, rects);
    apb.write_at(AJG_REG_COMMIT, 1, steps[i].at_latch ? latch : latch - 1);
    wait_until(latch + 2);
    reg_read(AJG_REG_STATUS, status);
    if (status[AJG_STATUS_COMMIT_PENDING] != steps[i].at_latch || status[AJG_STATUS_COMMIT_REJECT])
      tb_error($sformatf("ovl_commit_edge: %s by a COMMIT in %s, STATUS 0x%08h after the latch", steps[i].what, when,
                         status));
    $display("ovl_commit_edge: %s by a COMMIT in %s of frame %0d", steps[i].what, when, frame);
    if (steps[i].at_latch) begin
      ovl_edge_frame(frame, state, rects);
      frame++;
      frame_start(frame, first);
      ovl_region_reads = 0;
      wait_until(latch_cycle_of(first) + 2);
      reg_expect(AJG_REG_STATUS, 1 << AJG_STATUS_COMMIT_PENDING, 0, "ovl_commit_edge: pending commit applied");
    end
    state = next;
    ovl_edge_frame(frame, state, rects);
    frame++;
  end
  ovl_region_watch = 0;
endtask

// The overlay over the last window pair, with the active area ending on
// the last slot of the frame, so that pair leaves L + D - 1 cycles after
// the frame end E. ENABLE is cleared in the last band with a commit
// pending that changes FILL_COLOR, BG_COLOR, COLOR_CTRL and OVL_EN. STATUS
// is read back to back across the stop: RUNNING must fall STOP_DRAIN
// cycles after E and the commit apply in the cycle after. The last pair
// must still show its own frame's FILL_COLOR, and the next start must run
// the committed setting.
longint last_pair_cycle = -1;

always @(posedge clk) if (pix_valid === 1'b1) last_pair_cycle <= cycle;

task automatic test_ovl_stop_drain(int seed);
  regfile_t regs, next;
  frame_report_t report;
  longint first, stop_write, frame_end, running_low, pending_low;
  bit [31:0] status, old_fill;
  int ow, oh, wrong = 0;

  init_bench(seed, 1_500_000);
  mem.lat_min = 20;
  mem.lat_max = 120;
  mem.steal_pct = 30;
  regs = ovl_small_config(FMT_ARGB8888, seed % 2, 1 + 2 * (seed % 2), test_rng.chance(50));
  ow = out_w(regs);
  oh = out_h(regs);
  regs[AJG_REG_H_ACTIVE/4] = regs[AJG_REG_H_TOTAL/4] - regs[AJG_REG_H_ACTIVE_START/4];
  regs[AJG_REG_V_ACTIVE/4] = regs[AJG_REG_V_TOTAL/4] - regs[AJG_REG_V_ACTIVE_START/4];
  regs[AJG_REG_WIN_X/4] = regs[AJG_REG_H_ACTIVE/4] - ow;
  regs[AJG_REG_WIN_Y/4] = regs[AJG_REG_V_ACTIVE/4] - oh;
  regs[AJG_REG_PREFETCH_LINE/4] = regs[AJG_REG_V_ACTIVE_START/4] + regs[AJG_REG_WIN_Y/4] - OVL_LEAD;
  regs[AJG_REG_COLOR_CTRL/4] = 32'h3;
  set_overlay(regs, test_rng.range(0, 2), test_rng.chance(50), test_rng.chance(50), 255, ow - 20, oh - 10, 20, 10,
              test_rng.range(0, 30), test_rng.range(0, 30));
  next = regs;
  next[AJG_REG_FILL_COLOR/4] = 30'h0000_03FF;
  next[AJG_REG_BG_COLOR/4] = 30'h1554_0155;
  next[AJG_REG_COLOR_CTRL/4] = 32'h0;
  next[AJG_REG_OVL_CTRL/4][AJG_OVL_CTRL_EN] = 0;
  old_fill = regs[AJG_REG_FILL_COLOR/4];
  $display("ovl_stop_drain: %s, %s", setting_text(regs), ovl_setting(regs));
  fill_image(regs, 0, seed);
  fill_overlay(regs, seed);
  load_set(0, TABLES_SMOOTH);
  start_block(regs);
  next_frame(report);

  // pending commit, then ENABLE cleared two cycles before the DE of the
  // first pair of window line oh - 4
  frame_start(1, first);
  wait_until(latch_cycle_of(first) + 2);
  program_regs(next);
  commit_expect(1, "setting for the next start");
  stop_write = first + window_de_offset(active_regs, 0, oh - 4) - 2;
  mon.capture_index = 1;
  mon.captured.delete();
  mon.fill_allowed = 1;
  apb.write_at(AJG_REG_CTRL, ctrl_value(0, 0), stop_write);
  while (mon.frame_end == 64'h7FFF_FFFF_FFFF_FFFF && mon.running) @(posedge clk);
  frame_end = mon.frame_end;
  $display("ovl_stop_drain: ENABLE cleared in cycle %0d, frame end E in cycle %0d", stop_write, frame_end);

  // STATUS from E + 40, back to back
  wait_until(frame_end + 40 + seed % 2);
  running_low = -1;
  pending_low = -1;
  repeat (12) begin
    reg_read(AJG_REG_STATUS, status);
    if (running_low < 0 && !status[AJG_STATUS_RUNNING]) running_low = apb.last_done;
    if (pending_low < 0 && !status[AJG_STATUS_COMMIT_PENDING]) pending_low = apb.last_done;
    if (apb.last_done < frame_end + STOP_DRAIN && !status[AJG_STATUS_RUNNING] ||
        apb.last_done > frame_end + STOP_DRAIN && status[AJG_STATUS_RUNNING] ||
        apb.last_done < frame_end + STOP_DRAIN + 1 && !status[AJG_STATUS_COMMIT_PENDING] ||
        apb.last_done > frame_end + STOP_DRAIN + 1 && status[AJG_STATUS_COMMIT_PENDING])
      wrong++;
  end
  $display("ovl_stop_drain: last pair in E + %0d, RUNNING first read low in E + %0d, COMMIT_PENDING in E + %0d",
           last_pair_cycle - frame_end, running_low - frame_end, pending_low - frame_end);
  if (wrong > 0)
    tb_error($sformatf("ovl_stop_drain: STATUS across the stop, RUNNING first low in E + %0d and COMMIT_PENDING in E + %0d, expected E + %0d and E + %0d",
                       running_low - frame_end, pending_low - frame_end, STOP_DRAIN, STOP_DRAIN + 1));
  for (int i = mon.captured.size() - 4; i < mon.captured.size(); i++)
    if (i >= 0 && mon.captured[i] != old_fill[29:0])
      tb_error($sformatf("ovl_stop_drain: pixel %0d from the end of the stopping frame is 0x%08h, its FILL_COLOR 0x%08h",
                         mon.captured.size() - i, mon.captured[i], old_fill));
  mon.capture_index = -1;

  poll_idle(400);
  reg_write(AJG_REG_INT_STATUS, 32'h7F);
  mon.fill_allowed = 0;
  reg_write(AJG_REG_CTRL, ctrl_value(1, 0));
  clean_frames(2);
  if (active_regs[AJG_REG_FILL_COLOR/4] != next[AJG_REG_FILL_COLOR/4] || ovl_enabled(active_regs))
    tb_error("ovl_stop_drain: the frames after the stop do not run the committed setting");
endtask

// FULL-SIZE EYE FRAMES
// The eye frame of test_eye with a full-window ARGB8888 TILE32 overlay,
// aligned, at plane alpha 200 in coverage mode, and the 32-line lead. The
// prefetch then falls on line 10, so the latch moves up to line 4. The
// rectangle covers the window after any cut to the first bands.
function automatic regfile_t eye_overlay_config(int src_x, int ovl_y);
  regfile_t regs;
  for (int i = 0; i < REG_WORDS; i++) regs[i] = 0;
  set_source(regs, FMT_ARGB8888, 1, 1, 0, src_x, 0, 2160, 2160);
  set_timing(regs, 2200, 20, 2160, 2250, 42, 2160, 33, 50, 42 - OVL_LEAD, EYE_SHIFT_LATCH);
  eye_cut(regs);
  regs[AJG_REG_BG_COLOR/4] = 30'h0000_0040;
  regs[AJG_REG_FILL_COLOR/4] = 30'h3FF0_03FF;
  regs[AJG_REG_QOS_LEVEL/4] = 12'hF84;
  regs[AJG_REG_QOS_WM/4] = 16'h0410;
  set_overlay(regs, FMT_ARGB8888, 1, 0, 200, 0, ovl_y, out_w(regs), out_h(regs) - ovl_y, 32, 0, OVL_BUF0);
  ovl_make_aligned(regs);
  return regs;
endfunction

task automatic eye_overlay_report(const ref regfile_t regs, const ref frame_report_t report);
  bit [31:0] count;
  $display("eye result: MIN_SLACK %0d lines, FIRST_SLACK %0d lines, delay %0d to %0d cycles, %0d reads, peak %0d outstanding",
           report.min_slack, report.first_slack, report.out.delay_min, report.out.delay_max, mem.bursts_seen,
           mem.max_total);
  $display("eye overlay: %0d overlay reads of %0d", mem.overlay_bursts, mem.bursts_seen);
  frame_failure("eye frame", report);
  if (!ovl_aligned(regs)) tb_error("eye overlay: the overlay is not aligned");
  if (report.first_slack < 4) tb_error($sformatf("eye frame: FIRST_SLACK %0d below 4", report.first_slack));
  reg_read(AJG_REG_UNDERFLOW_COUNT, count);
  if (count[15:0] != 0) tb_error($sformatf("UNDERFLOW_COUNT %0d after the eye frame", count[15:0]));
endtask

task automatic test_eye_overlay(int seed, int src_x, int ovl_y);
  regfile_t regs;
  frame_report_t report;

  if (MAX_LINE < 2160) begin
    tb_error($sformatf("eye tests need MAX_LINE 2160, built with %0d", MAX_LINE));
    return;
  end
  init_bench(seed, 4_200_000);
  stop_after_errors();
  mem.lat_min = 200;
  mem.lat_max = 1500;
  mem.steal_pct = 30;
  mem.arready_pct = 100;
  regs = eye_overlay_config(src_x, ovl_y);
  fill_image(regs, 0, seed);
  fill_overlay(regs, seed);
  $display("eye: SRC_X %0d, TILE32, first band %0d column(s), latency %0d to %0d, %0d%% of R cycles stolen", src_x,
           16 - band_skip(regs), mem.lat_min, mem.lat_max, mem.steal_pct);
  $display("eye: %s, PREFETCH_LINE %0d, LATCH_LINE %0d", ovl_setting(regs), regs[AJG_REG_PREFETCH_LINE/4],
           regs[AJG_REG_LATCH_LINE/4]);
  mon.fill_allowed = 1;
  start_block(regs);
  next_frame(report, 1);
  eye_overlay_report(regs, report);
endtask

// The same with SHIFT_EN and a new shift within SHIFT_MAX on every band of
// the base layer, on the crop of test_eye_shift
task automatic test_eye_overlay_shift(int seed, int src_x);
  regfile_t regs;
  frame_report_t report;
  eye_band_t bands[$];
  longint first;

  if (MAX_LINE < 2160) begin
    tb_error($sformatf("eye tests need MAX_LINE 2160, built with %0d", MAX_LINE));
    return;
  end
  init_bench(seed, 4_200_000);
  stop_after_errors();
  mem.lat_min = 200;
  mem.lat_max = 700;
  mem.steal_pct = 30;
  mem.arready_pct = 100;
  regs = eye_shift_config(1, src_x, EYE_SHIFT_MAX);
  set_overlay(regs, FMT_ARGB8888, 1, 0, 200, 0, 0, out_w(regs), out_h(regs), 32, 0, OVL_BUF0);
  ovl_make_aligned(regs);
  fill_shift_image(regs, 0, seed);
  fill_overlay(regs, seed);
  $display("eye shift: %s", shift_setting(regs));
  $display("eye shift: %s", ovl_setting(regs));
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
  eye_overlay_report(regs, report);

  // shifts and the base layer's part of band completion
  eye_shift_latched(regs, first, bands);
  eye_shift_bounds(regs, first, bands);
  eye_shift_compare(bands, report);
  shift_summary("eye shift", first);
endtask

// DISPATCH
task automatic run_overlay_test(string name, int seed, output bit found);
  found = 1;
  case (name)
    "ovl_blend": test_ovl_blend(seed);
    "random_overlay_small": test_random_overlay(seed);
    "ovl_rect": test_ovl_rect(seed);
    "ovl_yuv_base": test_ovl_yuv_base(seed);
    "ovl_shift": test_ovl_shift(seed);
    "ovl_latch_edge": test_ovl_latch_edge(seed);
    "ovl_axi_error": test_ovl_axi_error(seed);
    "ovl_underflow": test_ovl_underflow(seed);
    "ovl_disable": test_ovl_disable(seed);
    "ovl_reset": test_ovl_reset(seed);
    "ovl_commit_checks": test_ovl_commit_checks(seed);
    "ovl_off": test_ovl_off(seed);
    "ovl_disabled_build": test_ovl_disabled_build(seed);
    "ovl_orientations": test_ovl_orientations(seed);
    "ovl_commit_edge": test_ovl_commit_edge(seed);
    "ovl_stop_drain": test_ovl_stop_drain(seed);
    "eye_rot90_tile32_argb_ovl": test_eye_overlay(seed, 0, 0);
    "eye_rot90_tile32_argb_ovl_x15": test_eye_overlay(seed, 15, 0);
    "eye_rot90_tile32_argb_ovl_y2": test_eye_overlay(seed, 0, 2);
    "eye_rot90_tile32_argb_ovl_shift": test_eye_overlay_shift(seed, EYE_SHIFT_MAX);
    // SRC_X % 16 = 15 with the shift margin: a one-column first band
    "eye_rot90_tile32_argb_ovl_shift_x79": test_eye_overlay_shift(seed, EYE_SHIFT_MAX + 15);
    default: found = 0;
  endcase
endtask
