// TILE32C failure tests and full-size TILE32C frames, included in module tb.

// MODEL INTERFACE
// Imported under names of their own, so that a package import of the same
// functions never meets these.
import "DPI-C" ajg_model_fill_pattern = function void model_fill_pattern(int layer, int seed, int pattern);
import "DPI-C" ajg_comp_header_addr = function longint model_header_addr(int layer, int tx, int ty);
import "DPI-C" ajg_comp_code = function int model_block_code(int layer, int tx, int ty, int block);
import "DPI-C" ajg_comp_set_code = function void model_set_block_code(int layer, int tx, int ty, int block, int code);
import "DPI-C" ajg_comp_break_block = function void model_break_block(int layer, int tx, int ty, int block, int kind);
import "DPI-C" ajg_comp_frame_beats = function longint model_frame_beats();
import "DPI-C" ajg_comp_header_beats = function longint model_header_beats();
import "DPI-C" ajg_comp_raw_beats = function longint model_raw_beats();

localparam longint FAULT_HDR0_BASE = 40'h01_0800_0000;
localparam longint FAULT_HDR1_BASE = 40'h01_0900_0000;
localparam longint FAULT_OVL_HDR_BASE = 40'h02_0900_0000;
localparam int LAYOUT_COMPRESSED = 2;
localparam int SLOT_BYTES = 256;
localparam int TILE_SPAN = 4096;  // 32 x 32 elements of 4 bytes
localparam int HEADER_REGS = 8;  // HDR0_BASE_LO to OVL_HDR_PITCH
localparam longint HOLD_FOREVER = 64'h7FFF_FFFF_FFFF_FFFF;

// Contents of ajg_model_fill_pattern
localparam int CONTENT_RANDOM = 0;
localparam int CONTENT_SMOOTH = 1;
localparam int CONTENT_SOLID = 2;
localparam int CONTENT_LENGTHS = 3;
localparam int CONTENT_MIXED = 4;

localparam int ERR_CAUSE_PAYLOAD = 0;
localparam int ERR_CAUSE_HEADER = 1;
localparam int ERR_CAUSE_RESERVED = 2;
localparam int ERR_CAUSE_MALFORMED = 3;

// A request already on its way when a frame fails may still be shown on AR
// this many cycles after the error interrupt rises. Later ones of the
// failed bands are errors.
localparam int FAIL_STOP_SLACK = 8;

// SURFACES
typedef struct {
  bit     compressed;
  longint base;
  longint pitch;
  longint header;
  longint header_pitch;
  int     x0;  // element rectangle a frame may read, shift margin included
  int     x1;
  int     y0;
  int     y1;
} fault_surface_t;

typedef struct {
  bit known;
  bit header;
  int layer;
  int tx;
  int ty;
  int block;
} fault_place_t;

fault_surface_t fault_layers[2];
regfile_t fault_regs;

// Bytes per tile column of a header surface for rows 0 to last_row, with
// the margin tile row that the model writes
function automatic longint fault_header_pitch(int last_row);
  return ((last_row / 32 + 2) * 8 + 31) / 32 * 32;
endfunction

// Describes both layers of a register set, the base crop widened by margin
function automatic void fault_describe(const ref regfile_t regs, input int margin);
  fault_layers[0].compressed = regs[AJG_REG_LAYOUT/4] == LAYOUT_COMPRESSED;
  fault_layers[0].base = base_addr(regs);
  fault_layers[0].pitch = regs[AJG_REG_PITCH/4];
  fault_layers[0].header = regs[AJG_REG_CTRL/4][AJG_CTRL_BUF_SEL] ? FAULT_HDR1_BASE : FAULT_HDR0_BASE;
  fault_layers[0].x0 = int'(regs[AJG_REG_SRC_X/4]) - margin;
  fault_layers[0].x1 = int'(regs[AJG_REG_SRC_X/4] + regs[AJG_REG_SRC_W/4]) - 1 + margin;
  fault_layers[0].y0 = int'(regs[AJG_REG_SRC_Y/4]) - margin;
  fault_layers[0].y1 = int'(regs[AJG_REG_SRC_Y/4] + regs[AJG_REG_SRC_H/4]) - 1 + margin;
  fault_layers[0].header_pitch = fault_header_pitch(fault_layers[0].y1);

  fault_layers[1].compressed = ovl_enabled(regs) && regs[AJG_REG_OVL_LAYOUT/4] == LAYOUT_COMPRESSED;
  fault_layers[1].base = ovl_base(regs);
  fault_layers[1].pitch = regs[AJG_REG_OVL_PITCH/4];
  fault_layers[1].header = FAULT_OVL_HDR_BASE;
  fault_layers[1].x0 = regs[AJG_REG_OVL_SRC_X/4];
  fault_layers[1].x1 = int'(regs[AJG_REG_OVL_SRC_X/4]) + ovl_src_w(regs) - 1;
  fault_layers[1].y0 = regs[AJG_REG_OVL_SRC_Y/4];
  fault_layers[1].y1 = int'(regs[AJG_REG_OVL_SRC_Y/4]) + ovl_src_h(regs) - 1;
  fault_layers[1].header_pitch = fault_header_pitch(fault_layers[1].y1 > 0 ? fault_layers[1].y1 : 0);
endfunction

// HDR0_BASE_LO to OVL_HDR_PITCH, in address order
function automatic void fault_header_values(output bit [31:0] values[HEADER_REGS]);
  values[0] = FAULT_HDR0_BASE[31:0];
  values[1] = 32'(FAULT_HDR0_BASE[39:32]);
  values[2] = FAULT_HDR1_BASE[31:0];
  values[3] = 32'(FAULT_HDR1_BASE[39:32]);
  values[4] = 32'(fault_layers[0].header_pitch);
  values[5] = FAULT_OVL_HDR_BASE[31:0];
  values[6] = 32'(FAULT_OVL_HDR_BASE[39:32]);
  values[7] = 32'(fault_layers[1].header_pitch);
endfunction

// A register set holds the header registers only where it has room for them
function automatic void fault_headers_into(ref regfile_t regs);
  bit [31:0] values[HEADER_REGS];
  fault_header_values(values);
  for (int i = 0; i < HEADER_REGS; i++) begin
    int index = (AJG_REG_HDR0_BASE_LO + 4 * i) / 4;
    if (index < REG_WORDS) regs[index] = values[i];
  end
endfunction

task automatic fault_write_headers();
  bit [31:0] values[HEADER_REGS];
  fault_header_values(values);
  for (int i = 0; i < HEADER_REGS; i++) reg_write(AJG_REG_HDR0_BASE_LO + 4 * i, values[i]);
endtask

function automatic void fault_model_headers();
  bit [31:0] values[HEADER_REGS];
  fault_header_values(values);
  for (int i = 0; i < HEADER_REGS; i++) ajg_model_set(AJG_REG_HDR0_BASE_LO + 4 * i, values[i]);
endfunction

// Writes one layer of a register set as TILE32C with its headers, the base
// crop widened by margin. Only while the block is stopped or between
// frames of the same setting, because the model's settings are borrowed.
task automatic fault_fill(input regfile_t regs, input int layer, input int seed, input int pattern,
                         input int margin = 0);
  regs[AJG_REG_SRC_X/4] = regs[AJG_REG_SRC_X/4] - margin;
  regs[AJG_REG_SRC_Y/4] = regs[AJG_REG_SRC_Y/4] - margin;
  regs[AJG_REG_SRC_W/4] = regs[AJG_REG_SRC_W/4] + 2 * margin;
  regs[AJG_REG_SRC_H/4] = regs[AJG_REG_SRC_H/4] + 2 * margin;
  ajg_model_set(AJG_REG_CTRL, regs[AJG_REG_CTRL/4]);
  for (int offset = AJG_REG_SRC0_BASE_LO; offset <= AJG_REG_QOS_WM; offset += 4)
    ajg_model_set(offset, regs[offset/4]);
  for (int offset = AJG_REG_OVL_CTRL; offset <= AJG_REG_OVL_H; offset += 4) ajg_model_set(offset, regs[offset/4]);
  fault_model_headers();
  model_fill_pattern(layer, seed, pattern);
  mon.apply_copy(active_regs);
endtask

// The slave's address check runs where the package describes TILE32C
// reads, which it shows by taking a header beat of the crop as needed.
// The TILE32C request check of this file runs in either case.
function automatic void fault_slave_check(const ref regfile_t regs);
  longint beat = fault_record(0, fault_layers[0].x0 / 32, fault_layers[0].y0 / 32) / 32 * 32;
  if (!fault_layers[0].compressed) beat = fault_record(1, fault_layers[1].x0 / 32, fault_layers[1].y0 / 32) / 32 * 32;
  mem.check_addr = fault_layers[0].compressed ? beat_needed(regs, beat) : ovl_beat_needed(regs, beat);
  if (!mem.check_addr) $display("note: slave address check off, the package does not describe TILE32C reads");
endfunction

// start_block with the header registers written before the commit
task automatic fault_start(input regfile_t regs, input bit [31:0] int_enable = 0);
  fault_headers_into(regs);
  fault_regs = regs;
  fault_slave_check(regs);
  program_regs(regs);
  fault_write_headers();
  reg_write(AJG_REG_CTRL, regs[AJG_REG_CTRL/4] & 32'h32);
  reg_write(AJG_REG_INT_ENABLE, int_enable);
  commit_expect(1, "start");
  reg_write(AJG_REG_CTRL, (regs[AJG_REG_CTRL/4] & 32'h32) | 1);
endtask

// BLOCKS AND HEADER BEATS
function automatic longint fault_slot(int layer, int tx, int ty, int block);
  return fault_layers[layer].base + longint'(ty) * 32 * fault_layers[layer].pitch + longint'(tx) * TILE_SPAN +
         block * SLOT_BYTES;
endfunction

function automatic longint fault_record(int layer, int tx, int ty);
  return fault_layers[layer].header + longint'(tx) * fault_layers[layer].header_pitch + ty * 8;
endfunction

// Band of a block at ROT 90 without mirror, from its first column inside the crop
function automatic int fault_block_band(const ref regfile_t regs, input int layer, input int tx, input int block);
  int x = tx * 32 + (block % 2) * 16;
  if (x < fault_layers[layer].x0) x = fault_layers[layer].x0;
  if (layer == 0) return band_of_line(regs, x - int'(regs[AJG_REG_SRC_X/4]));
  return band_of_line(regs, x - int'(regs[AJG_REG_OVL_SRC_X/4]) + int'(regs[AJG_REG_OVL_Y/4]));
endfunction

// Slots of every block that holds an element of a band, ROT 90 without mirror
function automatic void fault_band_slots(const ref regfile_t regs, input int layer, input int band,
                                        ref longint slots[$]);
  bit seen[longint];
  slots.delete();
  for (int x = fault_layers[layer].x0; x <= fault_layers[layer].x1; x++) begin
    if (fault_block_band(regs, layer, x / 32, (x % 32) / 16) != band) continue;
    for (int y = fault_layers[layer].y0; y <= fault_layers[layer].y1; y++) begin
      longint slot = fault_slot(layer, x / 32, y / 32, 2 * ((y % 32) / 4) + (x % 32) / 16);
      if (!seen.exists(slot)) begin
        seen[slot] = 1;
        slots.push_back(slot);
      end
    end
  end
endfunction

// Header beats of one tile column, over the tile rows of the layer's crop.
// The model's record address must agree with the specification's.
function automatic void fault_column_beats(int layer, int tx, ref longint beats[$]);
  bit seen[longint];
  beats.delete();
  for (int ty = fault_layers[layer].y0 / 32; ty <= fault_layers[layer].y1 / 32; ty++) begin
    longint record = fault_record(layer, tx, ty);
    if (model_header_addr(layer, tx, ty) != record)
      tb_error($sformatf("model record of tile (%0d, %0d) of layer %0d at 0x%010h, specification 0x%010h", tx, ty,
                         layer, model_header_addr(layer, tx, ty), record));
    if (!seen.exists(record / 32 * 32)) begin
      seen[record / 32 * 32] = 1;
      beats.push_back(record / 32 * 32);
    end
  end
endfunction

function automatic fault_place_t fault_locate(longint addr);
  fault_place_t place;
  place.known = 0;
  for (int layer = 0; layer < 2; layer++) begin
    fault_surface_t surface = fault_layers[layer];
    longint columns = surface.x1 / 32 + 2;
    longint rows = surface.y1 / 32 + 2;
    if (!surface.compressed || place.known) continue;
    if (addr >= surface.header && addr < surface.header + columns * surface.header_pitch) begin
      place.known = 1;
      place.header = 1;
      place.layer = layer;
      place.tx = (addr - surface.header) / surface.header_pitch;
      place.ty = ((addr - surface.header) % surface.header_pitch) / 8;
      place.block = 0;
    end else if (addr >= surface.base && addr < surface.base + rows * 32 * surface.pitch) begin
      longint rest = (addr - surface.base) % (32 * surface.pitch);
      place.known = 1;
      place.header = 0;
      place.layer = layer;
      place.ty = (addr - surface.base) / (32 * surface.pitch);
      place.tx = rest / TILE_SPAN;
      place.block = (rest % TILE_SPAN) / SLOT_BYTES;
    end
  end
  return place;
endfunction

// REQUEST CHECK
// Every read of a TILE32C layer is a header burst within the records of
// the tiles its crop touches, or one whole block from the start of its
// slot in code + 1 beats (8 for a reserved code). Reads of a layer that is
// not compressed are left to the slave's own checks.
function automatic void fault_check_request(longint addr, int len, fault_place_t place);
  fault_surface_t surface;
  if (!place.known) begin
    bit other = !fault_layers[0].compressed || (ovl_enabled(fault_regs) && !fault_layers[1].compressed);
    if (!other) tb_error($sformatf("AXI: read of 0x%010h len %0d outside the TILE32C surfaces and headers", addr, len));
    return;
  end
  surface = fault_layers[place.layer];

  if (place.header) begin
    for (int beat = 0; beat < len; beat++) begin
      longint offset = addr + 32 * beat - surface.header;
      longint tx = offset / surface.header_pitch;
      longint first_row = (offset % surface.header_pitch) / 8;
      if (tx != place.tx || tx < surface.x0 / 32 || tx > surface.x1 / 32 || first_row + 3 < surface.y0 / 32 ||
          first_row > surface.y1 / 32) begin
        tb_error($sformatf("AXI: header read 0x%010h len %0d of layer %0d: beat %0d holds no record the crop needs",
                           addr, len, place.layer, beat));
        return;
      end
    end
    return;
  end

  begin
    longint offset = addr - surface.base;
    int x0 = place.tx * 32 + (place.block % 2) * 16;
    int y0 = place.ty * 32 + (place.block / 2) * 4;
    int code, want;
    if (offset % SLOT_BYTES != 0) begin
      tb_error($sformatf("AXI: read 0x%010h of layer %0d does not start at its block's slot", addr, place.layer));
      return;
    end
    if (x0 + 15 < surface.x0 || x0 > surface.x1 || y0 + 3 < surface.y0 || y0 > surface.y1)
      tb_error($sformatf("AXI: block read 0x%010h (tile %0d, %0d block %0d) of layer %0d holds no element of the crop",
                         addr, place.tx, place.ty, place.block, place.layer));
    code = model_block_code(place.layer, place.tx, place.ty, place.block);
    want = code <= 7 ? code + 1 : 8;
    if (len != want)
      tb_error($sformatf("AXI: block read 0x%010h of layer %0d has %0d beats, its code %0d asks for %0d", addr,
                         place.layer, len, code, want));
  end
endfunction

// READ RECORD
typedef struct {
  longint      request;  // first cycle on AR
  longint      accepted;
  longint      done;  // R handshake of the last beat, -1 while outstanding
  longint      addr;
  int          len;
  int          id;
  fault_place_t place;
  int          band;  // band of a block read at ROT 90, -1 for a header read
} fault_read_t;

bit fault_recording = 0;
bit fault_checking = 0;
fault_read_t fault_reads[$];
int fault_open_reads[8][$];  // index into fault_reads of every read in flight by ID, -1 if not recorded
longint fault_ar_since = -1;
longint fault_last_r = -1;
int fault_id_open[8];
int fault_id_peak[8];
int fault_total_open;
int fault_total_peak;
longint fault_r_held;  // cycles with RVALID high and RREADY low
longint fault_r_beats;

// A trap set on the header beat fault_arm_beat once fault_arm_skip reads of
// it have been accepted. It is added on the falling edge after the last
// of those, so the slave never matches it against that read itself.
longint fault_arm_beat = -1;
int fault_arm_skip;
int fault_arm_resp;
int fault_arm_trap = -1;
bit fault_arm_due = 0;

function automatic void fault_record_start();
  foreach (fault_open_reads[id, i]) fault_open_reads[id][i] = -1;
  fault_reads.delete();
  fault_recording = 1;
  fault_total_peak = fault_total_open;
  foreach (fault_id_peak[id]) fault_id_peak[id] = fault_id_open[id];
  fault_r_held = 0;
  fault_r_beats = 0;
endfunction

always @(posedge clk or negedge rst_n) begin : fault_watch
  fault_read_t read;
  int index;
  if (!rst_n) begin
    foreach (fault_open_reads[id]) fault_open_reads[id].delete();
    foreach (fault_id_open[id]) fault_id_open[id] = 0;
    fault_total_open = 0;
    fault_ar_since = -1;
  end else begin
    if (axi_arvalid === 1'b1 && fault_ar_since < 0) fault_ar_since = cycle;
    if (axi_arvalid === 1'b1 && axi_arready === 1'b1) begin
      read.request = fault_ar_since;
      read.accepted = cycle;
      read.done = -1;
      read.addr = axi_araddr;
      read.len = axi_arlen + 1;
      read.id = axi_arid;
      read.place = fault_locate(read.addr);
      read.band = -1;
      if (read.place.known && !read.place.header)
        read.band = fault_block_band(fault_regs, read.place.layer, read.place.tx, read.place.block);
      if (fault_checking) fault_check_request(read.addr, read.len, read.place);
      if (fault_arm_beat >= 0 && fault_arm_beat >= read.addr && fault_arm_beat < read.addr + 32 * read.len) begin
        if (fault_arm_skip == 1) fault_arm_due = 1;
        fault_arm_skip--;
      end
      if (fault_recording) begin
        fault_reads.push_back(read);
        fault_open_reads[read.id].push_back(fault_reads.size() - 1);
      end else fault_open_reads[read.id].push_back(-1);
      fault_id_open[read.id]++;
      fault_total_open++;
      if (fault_id_open[read.id] > fault_id_peak[read.id]) fault_id_peak[read.id] = fault_id_open[read.id];
      if (fault_total_open > fault_total_peak) fault_total_peak = fault_total_open;
      fault_ar_since = -1;
    end
    if (axi_rvalid === 1'b1 && axi_rready === 1'b1) begin
      fault_last_r = cycle;
      fault_r_beats++;
      if (axi_rlast === 1'b1 && fault_open_reads[axi_rid].size() > 0) begin
        index = fault_open_reads[axi_rid].pop_front();
        if (index >= 0) fault_reads[index].done = cycle;
        fault_id_open[axi_rid]--;
        fault_total_open--;
      end
    end
    if (axi_rvalid === 1'b1 && axi_rready !== 1'b1) fault_r_held++;
  end
end

always @(negedge clk)
  if (fault_arm_due) begin
    longint beats[$];
    fault_arm_due = 0;
    beats.push_back(fault_arm_beat);
    fault_arm_trap = mem.add_trap(beats, fault_arm_resp, HOLD_FOREVER, 1);
    fault_arm_beat = -1;
  end

// Sets a held trap on a header beat, on the read after `skip` reads of it
task automatic fault_arm_header(longint beat, int skip, int resp);
  fault_arm_trap = -1;
  if (skip == 0) begin
    longint beats[$];
    beats.push_back(beat);
    fault_arm_trap = mem.add_trap(beats, resp, HOLD_FOREVER, 1);
  end else begin
    fault_arm_beat = beat;
    fault_arm_skip = skip;
    fault_arm_resp = resp;
  end
endtask

// Waits until the armed trap has taken a read, at most `limit` cycles
task automatic fault_trap_wait(int limit, string what, output bit taken);
  longint give_up = cycle + limit;
  while ((fault_arm_trap < 0 || !mem.traps[fault_arm_trap].matched) && cycle < give_up) @(posedge clk);
  taken = fault_arm_trap >= 0 && mem.traps[fault_arm_trap].matched;
  if (!taken) tb_error($sformatf("%s: the trapped header read was never issued", what));
endtask

function automatic int fault_reads_of_band(int layer, int band, longint after = -1);
  int count = 0;
  foreach (fault_reads[i])
    if (fault_reads[i].band == band && fault_reads[i].place.layer == layer && fault_reads[i].accepted > after) count++;
  return count;
endfunction

function automatic longint fault_beats_seen(output longint header_beats);
  longint beats = 0;
  header_beats = 0;
  foreach (fault_reads[i]) begin
    beats += fault_reads[i].len;
    if (fault_reads[i].place.known && fault_reads[i].place.header) header_beats += fault_reads[i].len;
  end
  return beats;
endfunction

// SAVED MEMORY
typedef struct {
  longint    addr;
  bit [31:0] words[$];
} fault_saved_t;

function automatic void fault_save(input longint addr, input int bytes, output fault_saved_t saved);
  saved.addr = addr;
  saved.words.delete();
  for (int i = 0; i < bytes; i += 4) saved.words.push_back(ajg_mem_read32(addr + i));
endfunction

function automatic void fault_restore(const ref fault_saved_t saved);
  foreach (saved.words[i])
    for (int b = 0; b < 4; b++) ajg_mem_write8(saved.addr + 4 * i + b, saved.words[i][8*b+:8]);
endfunction

// FAILED FRAMES
typedef struct {
  int     band;
  int     layer;
  int     cause;
  int     resp;
  longint addr;  // burst address ERR_ADDR must give
  longint beat;  // R handshake of the error beat or of the block's last beat
} fault_failure_t;

// Runs the next frame, which must fail, and puts `saved` back once the
// frame after it has started, before that frame's prefetch
task automatic fault_failing_frame(input fault_saved_t saved, input bit restore, output frame_report_t report);
  int index = mon.frames_closed;
  fork
    begin
      longint first;
      frame_start(index + 1, first);
      if (cycle >= first + line_offset(fault_regs, fault_regs[AJG_REG_PREFETCH_LINE/4]))
        tb_error($sformatf("frame %0d: memory put back in cycle %0d, after the prefetch", index + 1, cycle));
      if (restore) fault_restore(saved);
    end
  join_none
  mon.fill_allowed = 1;
  irq_rises.delete();
  next_frame(report, 1);
endtask

// Fill, status, interrupts, ERR_INFO and ERR_ADDR of a frame failed at
// want.band, and no read of that band or a later one shown after the failure
task automatic fault_failure_expect(input fault_failure_t want, input frame_report_t report, input string what);
  int want_y = fault_regs[AJG_REG_WIN_Y/4] + first_line_of_band(fault_regs, want.band);
  bit decode = want.cause >= ERR_CAUSE_RESERVED;
  bit [31:0] info = (1 << AJG_ERR_VALID) | (want.cause << AJG_ERR_CAUSE_LSB) | (want.layer << AJG_ERR_LAYER) |
                    (want.band << AJG_ERR_BAND_LSB) | want.resp;
  longint failed = -1;
  longint frame_end = report.out.first_cycle + frame_cycles(fault_regs);
  int late = 0;
  fault_read_t first_late;

  if (!report.out.fill || report.out.fill_x != fault_regs[AJG_REG_WIN_X/4] || report.out.fill_y != want_y)
    tb_error($sformatf("%s: fill from (%0d, %0d), expected from (%0d, %0d), the first window slot of band %0d", what,
                       report.out.fill ? report.out.fill_x : -1, report.out.fill ? report.out.fill_y : -1,
                       fault_regs[AJG_REG_WIN_X/4], want_y, want.band));
  if (!report.status[AJG_STATUS_FRAME_FAILED]) tb_error($sformatf("%s: STATUS.FRAME_FAILED clear", what));
  if (report.int_status[AJG_INT_DECODE_ERROR] != decode || report.int_status[AJG_INT_AXI_ERROR] == decode ||
      report.int_status[AJG_INT_UNDERFLOW])
    tb_error($sformatf("%s: INT_STATUS 0x%02h, expected %s alone of the error bits", what, report.int_status,
                       decode ? "DECODE_ERROR" : "AXI_ERROR"));
  reg_expect(AJG_REG_ERR_INFO, 32'hFFFF_FFFF, info, $sformatf("%s: ERR_INFO", what));
  reg_expect(AJG_REG_ERR_ADDR_LO, 32'hFFFF_FFFF, want.addr[31:0], $sformatf("%s: ERR_ADDR_LO", what));
  reg_expect(AJG_REG_ERR_ADDR_HI, 32'hFFFF_FFFF, 32'(want.addr[39:32]), $sformatf("%s: ERR_ADDR_HI", what));
  reg_expect(AJG_REG_UNDERFLOW_COUNT, 32'hFFFF, 0, $sformatf("%s: UNDERFLOW_COUNT", what));

  foreach (irq_rises[i])
    if (irq_rises[i] > want.beat) begin
      failed = irq_rises[i];
      break;
    end
  if (failed < 0) begin
    tb_error($sformatf("%s: no interrupt after the error in cycle %0d", what, want.beat));
    return;
  end
  $display("%s: band %0d, burst 0x%010h, error beat or last beat in cycle %0d, interrupt %0d cycles later", what,
           want.band, want.addr, want.beat, failed - want.beat);

  foreach (fault_reads[i])
    if (fault_reads[i].request > failed + FAIL_STOP_SLACK && fault_reads[i].request < frame_end &&
        fault_reads[i].place.layer == want.layer && (fault_reads[i].band >= want.band || fault_reads[i].place.header)) begin
      if (late == 0) first_late = fault_reads[i];
      late++;
    end
  if (late > 0)
    tb_error($sformatf("%s: %0d reads of band %0d or later or of headers shown after the failure, the first 0x%010h in cycle %0d (interrupt in %0d)",
                       what, late, want.band, first_late.addr, first_late.request, failed));
endtask

// Clears the error state, then the next frame must be clean
task automatic fault_clean_frame(string what);
  frame_report_t report;
  reg_write(AJG_REG_ERR_INFO, 32'h8000_0000);
  reg_write(AJG_REG_INT_STATUS, 32'hFF);
  mon.fill_allowed = 0;
  next_frame(report);
  reg_expect(AJG_REG_ERR_INFO, 1 << AJG_ERR_VALID, 0, $sformatf("%s: ERR_INFO.VALID after the clean frame", what));
  reg_expect(AJG_REG_INT_STATUS, (1 << AJG_INT_DECODE_ERROR) | (1 << AJG_INT_AXI_ERROR) | (1 << AJG_INT_UNDERFLOW), 0,
             $sformatf("%s: error interrupts after the clean frame", what));
endtask

// The read of a slot in the frame now recorded
function automatic bit fault_slot_read(longint slot, output fault_read_t found);
  foreach (fault_reads[i])
    if (fault_reads[i].addr == slot) begin
      found = fault_reads[i];
      return 1;
    end
  return 0;
endfunction

// SETTINGS
// ROT 90 crop of src_w x src_h at (src_x, 0): a src_h x src_w window on
// 320-pixel lines at cadence 1/2, first window line 28, prefetch 18 lines
// ahead. PITCH holds one more tile column for the model's margin.
function automatic regfile_t fault_small_config(int fmt, int src_x, int src_w, int src_h);
  regfile_t regs;
  for (int i = 0; i < REG_WORDS; i++) regs[i] = 0;
  set_source(regs, fmt, 1, 1, 0, src_x, 0, src_w, src_h);
  regs[AJG_REG_LAYOUT/4] = LAYOUT_COMPRESSED;
  regs[AJG_REG_PITCH/4] = pitch_for(src_x + src_w + 32, 4, 1);
  set_timing(regs, 320, 16, 160, 120, 24, 88, 1, 2, 10, 4);
  regs[AJG_REG_WIN_X/4] = 20;
  regs[AJG_REG_WIN_Y/4] = 4;
  regs[AJG_REG_BG_COLOR/4] = 30'h0804_0201;
  regs[AJG_REG_FILL_COLOR/4] = 30'h3FF0_0000;
  regs[AJG_REG_QOS_LEVEL/4] = 12'h731;
  regs[AJG_REG_QOS_WM/4] = 16'h0408;
  return regs;
endfunction

// The same over a TILE32 base with a full-window TILE32C ARGB8888 overlay
// from overlay column 32, and the 32-line lead
function automatic regfile_t fault_overlay_config(int fmt);
  regfile_t regs = fault_small_config(fmt, 0, 80, 64);
  regs[AJG_REG_LAYOUT/4] = 1;
  regs[AJG_REG_V_ACTIVE_START/4] = 44;
  regs[AJG_REG_V_TOTAL/4] = 140;
  regs[AJG_REG_PREFETCH_LINE/4] = 12;
  set_overlay(regs, FMT_ARGB8888, 1, 0, 200, 0, 0, out_w(regs), out_h(regs), 32, 0, OVL_BUF0, 32 + 80 + 32);
  regs[AJG_REG_OVL_LAYOUT/4] = LAYOUT_COMPRESSED;
  return regs;
endfunction

function automatic string fault_fmt_name(int fmt);
  return fmt == FMT_ARGB8888 ? "ARGB8888" : "ARGB2101010";
endfunction

task automatic fault_bench(int seed, longint limit);
  init_bench(seed, limit);
  mem.check_addr = 0;
  fault_checking = 1;
  fault_recording = 0;
  fault_arm_beat = -1;
  fault_arm_trap = -1;
endtask

// TESTS
// A reserved code on each of the 16 blocks of one tile in turn, each frame
// followed by a clean one with the code put back
task automatic test_comp_reserved(int seed);
  regfile_t regs;
  frame_report_t report;
  int fmt = seed % 2 ? FMT_ARGB8888 : FMT_ARGB2101010;
  int tx = 1, ty = 1;

  fault_bench(seed, 2_600_000);
  mem.lat_min = 20;
  mem.lat_max = 200;
  mem.steal_pct = 30;
  mem.arready_pct = 80;
  regs = fault_small_config(fmt, 0, 80, 64);
  fault_describe(regs, 0);
  fault_fill(regs, 0, seed, CONTENT_MIXED);
  $display("comp_reserved: %s, reserved codes on tile (%0d, %0d)", fault_fmt_name(fmt), tx, ty);
  fault_start(regs, (1 << AJG_INT_AXI_ERROR) | (1 << AJG_INT_DECODE_ERROR));
  next_frame(report);

  for (int position = 0; position < 16; position++) begin
    fault_failure_t want;
    fault_saved_t saved;
    fault_read_t read;
    int code = 8 + (position + seed) % 8;
    string what = $sformatf("reserved code %0d on block %0d", code, position);

    want.band = fault_block_band(regs, 0, tx, position);
    want.layer = 0;
    want.cause = ERR_CAUSE_RESERVED;
    want.resp = RESP_OKAY;
    want.addr = fault_slot(0, tx, ty, position);
    fault_save(fault_record(0, tx, ty), 8, saved);
    model_set_block_code(0, tx, ty, position, code);
    if (model_block_code(0, tx, ty, position) != code)
      tb_error($sformatf("%s: the model reads code %0d back", what, model_block_code(0, tx, ty, position)));
    fault_record_start();
    fault_failing_frame(saved, 1, report);
    if (!fault_slot_read(want.addr, read)) begin
      tb_error($sformatf("%s: block 0x%010h never read", what, want.addr));
      want.beat = -1;
    end else begin
      want.beat = read.done;
      if (read.len != 8) tb_error($sformatf("%s: read as %0d beats, expected 8", what, read.len));
    end
    fault_failure_expect(want, report, what);
    fault_clean_frame(what);
  end
endtask

// Payloads made malformed by each kind of ajg_comp_break_block in
// mid-frame, on the base layer or the overlay
task automatic test_comp_broken(int seed, int layer);
  regfile_t regs;
  frame_report_t report;
  int fmt = seed % 2 ? FMT_ARGB8888 : FMT_ARGB2101010;
  int bands[3] = '{2, 3, 1};

  fault_bench(seed, 1_200_000);
  mem.lat_min = 20;
  mem.lat_max = 200;
  mem.steal_pct = 30;
  mem.arready_pct = 80;
  if (layer == 0) begin
    regs = fault_small_config(fmt, 0, 80, 64);
    fault_describe(regs, 0);
    fault_fill(regs, 0, seed, CONTENT_LENGTHS);
  end else begin
    regs = fault_overlay_config(fmt);
    fault_describe(regs, 0);
    fill_image(regs, 0, seed);
    fault_fill(regs, 1, seed, CONTENT_LENGTHS);
  end
  $display("comp_broken: %s base, layer %0d", fault_fmt_name(fmt), layer);
  fault_start(regs, (1 << AJG_INT_AXI_ERROR) | (1 << AJG_INT_DECODE_ERROR));
  next_frame(report);

  for (int i = 0; i < 3; i++) begin
    fault_failure_t want;
    fault_saved_t saved;
    fault_read_t read;
    longint slots[$];
    int kind = i < 2 ? i : seed % 2;
    int found = -1, code = -1;
    string what;

    // a compressed block in the middle rows of the band, by seed
    fault_band_slots(regs, layer, bands[i], slots);
    for (int j = 0; j < slots.size() && found < 0; j++) begin
      int k = (j + seed * 5 + slots.size() / 2) % slots.size();
      fault_place_t place = fault_locate(slots[k]);
      code = model_block_code(layer, place.tx, place.ty, place.block);
      if (code < 7) found = k;
    end
    if (found < 0) begin
      tb_error($sformatf("comp_broken: no compressed block in band %0d of layer %0d", bands[i], layer));
      continue;
    end
    begin
      fault_place_t place = fault_locate(slots[found]);
      what = $sformatf("kind %0d break of block %0d of tile (%0d, %0d), code %0d, layer %0d", kind, place.block,
                       place.tx, place.ty, code, layer);
      want.band = bands[i];
      want.layer = layer;
      want.cause = ERR_CAUSE_MALFORMED;
      want.resp = RESP_OKAY;
      want.addr = slots[found];
      fault_save(slots[found], SLOT_BYTES, saved);
      model_break_block(layer, place.tx, place.ty, place.block, kind);
      if (model_block_code(layer, place.tx, place.ty, place.block) != code)
        tb_error($sformatf("%s: the break changed the code", what));
    end
    fault_record_start();
    fault_failing_frame(saved, 1, report);
    if (!fault_slot_read(want.addr, read)) begin
      tb_error($sformatf("%s: block 0x%010h never read", what, want.addr));
      want.beat = -1;
    end else want.beat = read.done;
    fault_failure_expect(want, report, what);
    fault_clean_frame(what);
  end
endtask

// SLVERR or DECERR on a header read of band f while band f - 1 is being
// issued, and on a block of band 1 while band 0's reads are outstanding
task automatic fault_header_error(int band, int skip, int resp);
  frame_report_t report;
  fault_failure_t want;
  fault_saved_t nothing;
  longint beats[$], slots[$];
  longint released;
  int tx = (int'(fault_regs[AJG_REG_SRC_X/4]) + 16 * band) / 32;
  int after;
  bit taken;
  string what = $sformatf("%s on the header read of band %0d", resp == RESP_SLVERR ? "SLVERR" : "DECERR", band);

  fault_column_beats(0, tx, beats);
  fault_band_slots(fault_regs, 0, band - 1, slots);
  mem.clear_traps();
  fault_record_start();
  fault_arm_header(beats[0], skip, resp);
  fork
    fault_failing_frame(nothing, 0, report);
    begin
      // hold the error beat until a quarter of band f - 1 has been issued,
      // and AR until the beat has left
      fault_trap_wait(int'(frame_cycles(fault_regs)), what, taken);
      if (taken) begin
        while (fault_reads_of_band(0, band - 1) < slots.size() / 4 && cycle < mem.traps[fault_arm_trap].accepted + 40000)
          @(posedge clk);
        mem.arready_hold = 1;
        mem.traps[fault_arm_trap].held_until = cycle;
        released = cycle;
        while (mem.traps[fault_arm_trap].last_beat < 0 && cycle < released + 2000) @(posedge clk);
        wait_cycles(2);
        mem.arready_hold = 0;
      end
    end
  join
  if (!taken) return;

  want.band = band;
  want.layer = 0;
  want.cause = ERR_CAUSE_HEADER;
  want.resp = resp;
  want.addr = mem.traps[fault_arm_trap].addr;
  want.beat = mem.traps[fault_arm_trap].last_beat;
  after = fault_reads_of_band(0, band - 1, want.beat);
  $display("%s: %0d of %0d reads of band %0d issued after the error beat", what, after, slots.size(), band - 1);
  if (after == 0)
    tb_error($sformatf("%s: band %0d was no longer being issued at the error beat, the case was not reached", what,
                       band - 1));
  fault_failure_expect(want, report, what);
  fault_clean_frame(what);
endtask

task automatic fault_block_error(int resp);
  frame_report_t report;
  fault_failure_t want;
  fault_saved_t nothing;
  longint slots[$], victims[$], victim[$];
  int open = 0, trap;
  string what = $sformatf("%s on a block of band 1", resp == RESP_SLVERR ? "SLVERR" : "DECERR");

  // band 0 slow, the victim of band 1 fast
  fault_band_slots(fault_regs, 0, 0, slots);
  foreach (slots[i]) mem.slow_ranges.push_back('{slots[i], slots[i] + SLOT_BYTES, 1000, 1800});
  fault_band_slots(fault_regs, 0, 1, victims);
  victim.push_back(victims[victims.size() / 2]);
  mem.clear_traps();
  trap = mem.add_trap(victim, resp, 0, 1);
  fault_record_start();
  fault_failing_frame(nothing, 0, report);
  mem.slow_ranges.delete();

  want.band = 1;
  want.layer = 0;
  want.cause = ERR_CAUSE_PAYLOAD;
  want.resp = resp;
  want.addr = mem.traps[trap].addr;
  want.beat = mem.traps[trap].last_beat;
  if (!mem.traps[trap].matched) begin
    tb_error($sformatf("%s: block 0x%010h never read", what, victims[victims.size() / 2]));
    return;
  end
  foreach (fault_reads[i])
    if (fault_reads[i].band == 0 && !fault_reads[i].place.header && (fault_reads[i].done < 0 || fault_reads[i].done > want.beat))
      open++;
  $display("%s: %0d reads of band 0 outstanding at the error beat", what, open);
  if (open == 0) tb_error($sformatf("%s: no read of band 0 outstanding at the error beat, the case was not reached", what));
  fault_failure_expect(want, report, what);
  fault_clean_frame(what);
endtask

task automatic test_comp_axi_error(int seed);
  regfile_t regs;
  frame_report_t report;
  int fmt = seed % 2 ? FMT_ARGB8888 : FMT_ARGB2101010;
  int resp = seed % 2 ? RESP_SLVERR : RESP_DECERR;
  int other = resp == RESP_SLVERR ? RESP_DECERR : RESP_SLVERR;

  fault_bench(seed, 1_500_000);
  mem.lat_min = 40;
  mem.lat_max = 300;
  mem.steal_pct = 20;
  mem.arready_pct = 60;
  // SRC_X 16: band 0 alone in tile column 0, bands 1 and 2 share column 1
  regs = fault_small_config(fmt, 16, 80, 64);
  fault_describe(regs, 0);
  fault_fill(regs, 0, seed, CONTENT_MIXED);
  $display("comp_axi_error: %s", fault_fmt_name(fmt));
  fault_start(regs, (1 << AJG_INT_AXI_ERROR) | (1 << AJG_INT_DECODE_ERROR));
  next_frame(report);

  fault_header_error(1, 0, resp);
  fault_header_error(2, 1, other);
  fault_block_error(resp);
endtask

// STATUS.IDLE may rise only after the last R handshake, and must rise
task automatic fault_idle_expect(string what, int polls);
  bit [31:0] status;
  int count = 0;
  do begin
    reg_read(AJG_REG_STATUS, status);
    count++;
    if (status[AJG_STATUS_IDLE] && (mem.total_outstanding != 0 || fault_last_r >= apb.last_done - 1))
      tb_error($sformatf("%s: STATUS.IDLE in cycle %0d with %0d reads outstanding, last beat in cycle %0d", what,
                         apb.last_done, mem.total_outstanding, fault_last_r));
  end while (!status[AJG_STATUS_IDLE] && count < polls);
  if (!status[AJG_STATUS_IDLE]) tb_error($sformatf("%s: STATUS.IDLE not set after %0d polls", what, polls));
endtask

// ENABLE cleared with a header read outstanding, which is held until the
// generator has stopped; then a clean start
task automatic fault_disable_case(int band, string what);
  frame_report_t report;
  longint beats[$];
  bit [31:0] status;
  bit taken;
  int tx = (int'(fault_regs[AJG_REG_SRC_X/4]) + 16 * band) / 32;

  fault_column_beats(0, tx, beats);
  mem.clear_traps();
  fault_record_start();
  fault_arm_header(beats[0], 0, RESP_OKAY);
  mon.fill_allowed = 1;
  fault_trap_wait(int'(frame_cycles(fault_regs)) * 2, what, taken);
  if (!taken) return;
  wait_cycles(test_rng.range(0, 40));
  $display("[%0d] %s: disable with %0d reads outstanding, the header read 0x%010h among them", cycle, what,
           mem.total_outstanding, mem.traps[fault_arm_trap].addr);
  reg_write(AJG_REG_CTRL, ctrl_value(0, 0));
  next_frame(report, 1);
  if (!report.status[AJG_STATUS_FRAME_FAILED]) tb_error($sformatf("%s: STATUS.FRAME_FAILED clear", what));

  do reg_read(AJG_REG_STATUS, status);
  while (status[AJG_STATUS_RUNNING] && cycle < mem.traps[fault_arm_trap].accepted + 4 * frame_cycles(fault_regs));
  wait_cycles(300);
  reg_read(AJG_REG_STATUS, status);
  if (status[AJG_STATUS_RUNNING] || status[AJG_STATUS_IDLE])
    tb_error($sformatf("%s: STATUS 0x%08h with the header read still held, expected RUNNING and IDLE clear", what,
                       status));
  mem.traps[fault_arm_trap].held_until = cycle;
  fault_idle_expect(what, 400);
  reg_expect(AJG_REG_INT_STATUS, 1 << AJG_INT_IDLE, 1 << AJG_INT_IDLE, $sformatf("%s: INT_STATUS.IDLE", what));
  if (mem.traps[fault_arm_trap].last_beat < 0) tb_error($sformatf("%s: the held header read never returned", what));

  reg_write(AJG_REG_INT_STATUS, 32'hFF);
  mon.fill_allowed = 0;
  reg_write(AJG_REG_CTRL, ctrl_value(1, 0));
  clean_frames(2);
endtask

task automatic test_comp_disable(int seed);
  regfile_t regs;
  frame_report_t report;

  fault_bench(seed, 1_500_000);
  mem.lat_min = 20;
  mem.lat_max = 200;
  mem.steal_pct = 30;
  regs = fault_small_config(FMT_ARGB8888, 0, 80, 64);
  fault_describe(regs, 0);
  fault_fill(regs, 0, seed, CONTENT_MIXED);
  fault_start(regs, 1 << AJG_INT_IDLE);
  next_frame(report);

  fault_disable_case(0, "disable at the prefetch");
  fault_disable_case(2, "disable in mid-frame");
endtask

// rst_n with a header read outstanding, then a fresh start
task automatic fault_reset_case(const ref regfile_t regs, input int band, input string what);
  longint beats[$];
  logic [31:0] data;
  bit taken;
  int tx = (int'(regs[AJG_REG_SRC_X/4]) + 16 * band) / 32;

  fault_column_beats(0, tx, beats);
  mem.clear_traps();
  fault_arm_header(beats[0], 0, RESP_OKAY);
  fault_trap_wait(int'(frame_cycles(regs)) * 2, what, taken);
  if (!taken) return;
  wait_cycles(test_rng.range(0, 40));
  $display("[%0d] %s: reset with %0d reads outstanding, the header read 0x%010h among them", cycle, what,
           mem.total_outstanding, mem.traps[fault_arm_trap].addr);
  reset_block(3);
  wait_cycles(2);
  mem.clear_traps();

  reg_expect(AJG_REG_STATUS, 32'hFFFF_FFFF, 32'h8, $sformatf("%s: STATUS after reset", what));
  reg_expect(AJG_REG_LAYOUT, 32'hFFFF_FFFF, 0, $sformatf("%s: LAYOUT after reset", what));
  for (int i = 0; i < HEADER_REGS; i++)
    reg_expect(AJG_REG_HDR0_BASE_LO + 4 * i, 32'hFFFF_FFFF, 0, $sformatf("%s: header register %0d after reset", what, i));
  fault_start(regs);
  clean_frames(2);
endtask

task automatic test_comp_reset(int seed);
  regfile_t regs;
  frame_report_t report;

  fault_bench(seed, 1_500_000);
  mem.lat_min = 40;
  mem.lat_max = 300;
  mem.steal_pct = 30;
  regs = fault_small_config(FMT_ARGB2101010, 0, 80, 64);
  fault_describe(regs, 0);
  fault_fill(regs, 0, seed, CONTENT_MIXED);
  fault_start(regs);
  next_frame(report);

  fault_reset_case(regs, 0, "reset at the prefetch");
  fault_reset_case(regs, 2, "reset in mid-frame");
endtask

// Full ID rings of short blocks, with a slave that interleaves IDs and
// holds RVALID back. Solid content makes every block one beat.
task automatic test_comp_rings(int seed, int pattern);
  regfile_t regs;
  int fmt = pattern == CONTENT_SOLID || seed % 2 ? FMT_ARGB8888 : FMT_ARGB2101010;
  int one_beat = 0;
  int blocks = 0;

  fault_bench(seed, 1_000_000);
  mem.lat_min = 300;
  mem.lat_max = 700;
  mem.steal_pct = 40;
  mem.arready_pct = 100;
  for (int i = 0; i < REG_WORDS; i++) regs[i] = 0;
  set_source(regs, fmt, 1, 1, 0, 0, 0, 64, 512);
  regs[AJG_REG_LAYOUT/4] = LAYOUT_COMPRESSED;
  regs[AJG_REG_PITCH/4] = pitch_for(64 + 32, 4, 1);
  set_timing(regs, 600, 16, 560, 110, 24, 72, 1, 2, 10, 4);
  regs[AJG_REG_WIN_X/4] = 20;
  regs[AJG_REG_WIN_Y/4] = 4;
  regs[AJG_REG_BG_COLOR/4] = 30'h0804_0201;
  regs[AJG_REG_FILL_COLOR/4] = 30'h3FF0_0000;
  regs[AJG_REG_QOS_LEVEL/4] = 12'h731;
  regs[AJG_REG_QOS_WM/4] = 16'h0408;
  fault_describe(regs, 0);
  fault_fill(regs, 0, seed, pattern);

  if (pattern == CONTENT_SOLID)
    for (int tx = 0; tx <= fault_layers[0].x1 / 32; tx++)
      for (int ty = 0; ty <= fault_layers[0].y1 / 32; ty++)
        for (int block = 0; block < 16; block++)
          if (model_block_code(0, tx, ty, block) != 0) begin
            tb_error($sformatf("solid content: block %0d of tile (%0d, %0d) has code %0d", block, tx, ty,
                               model_block_code(0, tx, ty, block)));
            return;
          end

  fault_start(regs);
  fault_record_start();
  clean_frames(3);
  fault_recording = 0;

  // Header reads carry whole runs of records, so only block reads count here.
  foreach (fault_reads[i])
    if (!(fault_reads[i].place.known && fault_reads[i].place.header)) begin
      blocks++;
      if (fault_reads[i].len == 1) one_beat++;
    end
  $display("comp_rings: %0d reads, %0d of one beat, peak %0d outstanding (by ID %p), %0d R beats, RVALID held by RREADY for %0d cycles",
           fault_reads.size(), one_beat, fault_total_peak, fault_id_peak, fault_r_beats, fault_r_held);
  if (fault_total_peak < 64) tb_error($sformatf("comp_rings: at most %0d reads outstanding, the rings never filled", fault_total_peak));
  if (pattern == CONTENT_SOLID && one_beat != blocks)
    tb_error($sformatf("comp_rings: %0d of %0d block reads longer than one beat on solid content", blocks - one_beat,
                       blocks));
endtask

// FULL-SIZE FRAMES
// Beats at the port against the model's reads of a TILE32C frame
function automatic void fault_beats_expect(string what);
  longint header_beats;
  longint beats = fault_beats_seen(header_beats);
  longint want = model_frame_beats(), want_header = model_header_beats(), raw = model_raw_beats();
  $display("%s: %0d reads, %0d beats of which %0d header beats; model %0d and %0d; TILE32 blocks %0d beats, %0.1f%% saved",
           what, fault_reads.size(), beats, header_beats, want, want_header, raw,
           raw > 0 ? 100.0 * (raw - beats) / raw : 0.0);
  if (beats != want || header_beats != want_header)
    tb_error($sformatf("%s: %0d beats (%0d header), the model counts %0d (%0d header)", what, beats, header_beats, want,
                       want_header));
endfunction

// One eye frame at ROT 90 in TILE32C ARGB8888 with the 16-line lead
task automatic test_eye_comp(int seed, int pattern);
  regfile_t regs;
  frame_report_t report;
  bit [31:0] count;

  if (MAX_LINE < 2160) begin
    tb_error($sformatf("eye tests need MAX_LINE 2160, built with %0d", MAX_LINE));
    return;
  end
  fault_bench(seed, 4_200_000);
  stop_after_errors();
  mem.lat_min = 200;
  mem.lat_max = 1500;
  mem.steal_pct = 60;
  mem.arready_pct = 100;
  for (int i = 0; i < REG_WORDS; i++) regs[i] = 0;
  set_source(regs, FMT_ARGB8888, 1, 1, 0, 0, 0, 2160, 2160);
  regs[AJG_REG_LAYOUT/4] = LAYOUT_COMPRESSED;
  regs[AJG_REG_PITCH/4] = pitch_for(2160 + 32, 4, 1);
  set_timing(regs, 2200, 20, 2160, 2250, 42, 2160, 33, 50, 42 - 16, 10);
  eye_cut(regs);
  regs[AJG_REG_BG_COLOR/4] = 30'h0000_0040;
  regs[AJG_REG_FILL_COLOR/4] = 30'h3FF0_03FF;
  regs[AJG_REG_QOS_LEVEL/4] = 12'hF84;
  regs[AJG_REG_QOS_WM/4] = 16'h0410;
  fault_describe(regs, 0);
  fault_fill(regs, 0, seed, pattern);
  $display("eye: TILE32C, content pattern %0d, latency %0d to %0d, %0d%% of R cycles stolen", pattern, mem.lat_min,
           mem.lat_max, mem.steal_pct);

  mon.fill_allowed = 1;
  fault_start(regs);
  fault_record_start();
  next_frame(report, 1);
  fault_recording = 0;

  $display("eye result: MIN_SLACK %0d lines, FIRST_SLACK %0d lines, delay %0d to %0d cycles, %0d reads, peak %0d outstanding",
           report.min_slack, report.first_slack, report.out.delay_min, report.out.delay_max, mem.bursts_seen,
           mem.max_total);
  frame_failure("eye frame", report);
  if (report.first_slack < 4) tb_error($sformatf("eye frame: FIRST_SLACK %0d below 4", report.first_slack));
  reg_read(AJG_REG_UNDERFLOW_COUNT, count);
  if (count[15:0] != 0) tb_error($sformatf("UNDERFLOW_COUNT %0d after the eye frame", count[15:0]));
  fault_beats_expect("eye");
endtask

// The same with SHIFT_EN and a new shift within +-64 on every band, on the
// crop of test_eye_shift, incompressible content
task automatic test_eye_comp_shift(int seed);
  regfile_t regs, tiled;
  frame_report_t report;
  eye_band_t bands[$];
  longint first;
  bit [31:0] count;

  if (MAX_LINE < 2160) begin
    tb_error($sformatf("eye tests need MAX_LINE 2160, built with %0d", MAX_LINE));
    return;
  end
  fault_bench(seed, 4_200_000);
  stop_after_errors();
  mem.lat_min = 200;
  mem.lat_max = 700;
  mem.steal_pct = 30;
  mem.arready_pct = 100;
  regs = eye_shift_config(1, EYE_SHIFT_MAX, EYE_SHIFT_MAX);
  regs[AJG_REG_LAYOUT/4] = LAYOUT_COMPRESSED;
  regs[AJG_REG_PITCH/4] = pitch_for(2 * EYE_SHIFT_MAX + 2160 + 32, 4, 1);
  fault_describe(regs, EYE_SHIFT_MAX);
  fault_fill(regs, 0, seed, CONTENT_RANDOM, EYE_SHIFT_MAX);
  $display("eye shift: TILE32C %s", shift_setting(regs));
  $display("eye shift: PREFETCH_LINE %0d, LATCH_LINE %0d, first window line %0d, latency %0d to %0d, %0d%% of R cycles stolen",
           regs[AJG_REG_PREFETCH_LINE/4], regs[AJG_REG_LATCH_LINE/4],
           regs[AJG_REG_V_ACTIVE_START/4] + regs[AJG_REG_WIN_Y/4], mem.lat_min, mem.lat_max, mem.steal_pct);

  snoop.clear();
  snoop.recording = 1;
  mon.fill_allowed = 1;
  fault_start(regs);
  fault_record_start();
  fork
    eye_shift_writer(0);
  join_none
  frame_start(0, first);
  next_frame(report, 1);
  wait_writers();
  snoop.recording = 0;
  fault_recording = 0;

  $display("eye result: MIN_SLACK %0d lines, FIRST_SLACK %0d lines, delay %0d to %0d cycles, %0d reads, peak %0d outstanding",
           report.min_slack, report.first_slack, report.out.delay_min, report.out.delay_max, mem.bursts_seen,
           mem.max_total);
  frame_failure("eye frame", report);
  if (report.first_slack < 4) tb_error($sformatf("eye frame: FIRST_SLACK %0d below 4", report.first_slack));
  reg_read(AJG_REG_UNDERFLOW_COUNT, count);
  if (count[15:0] != 0) tb_error($sformatf("UNDERFLOW_COUNT %0d after the eye frame", count[15:0]));
  fault_beats_expect("eye shift");

  // Every block is raw, so each beat lies where TILE32 has it, and the
  // bound on band completion is taken on the TILE32 addresses.
  tiled = regs;
  tiled[AJG_REG_LAYOUT/4] = 1;
  eye_shift_latched(regs, first, bands);
  eye_shift_bounds(tiled, first, bands);
  eye_shift_compare(bands, report);
  shift_summary("eye shift", first);
endtask

// DISPATCH
task automatic run_comp_fail_test(string name, int seed, output bit found);
  found = 1;
  case (name)
    "comp_reserved_code": test_comp_reserved(seed);
    "comp_broken_block": test_comp_broken(seed, 0);
    "comp_broken_block_overlay": test_comp_broken(seed, 1);
    "comp_axi_error": test_comp_axi_error(seed);
    "comp_disable": test_comp_disable(seed);
    "comp_reset": test_comp_reset(seed);
    "comp_rings_solid": test_comp_rings(seed, CONTENT_SOLID);
    "comp_rings_lengths": test_comp_rings(seed, CONTENT_LENGTHS);
    "eye_rot90_tile32c_argb": test_eye_comp(seed, CONTENT_RANDOM);
    "eye_rot90_tile32c_argb_mixed": test_eye_comp(seed, CONTENT_MIXED);
    "eye_rot90_tile32c_argb_shift": test_eye_comp_shift(seed);
    default: found = 0;
  endcase
endtask
