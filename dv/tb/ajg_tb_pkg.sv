package ajg_tb_pkg;

  `include "ajg_regmap.vh"

  // REFERENCE MODEL
  import "DPI-C" function void ajg_mem_clear();
  import "DPI-C" function void ajg_mem_write8(longint addr, int value);
  import "DPI-C" function int ajg_mem_read32(longint addr);
  import "DPI-C" function void ajg_model_reset();
  import "DPI-C" function void ajg_model_set(int offset, int value);
  import "DPI-C" function void ajg_model_fill_image(int seed);
  import "DPI-C" function int ajg_model_pixel(int x, int y);
  import "DPI-C" function int ajg_model_frame_crc();
  import "DPI-C" function int unsigned ajg_crc_pixel(int unsigned state, int pixel);
  import "DPI-C" function int unsigned ajg_element_read(int unsigned plane, int unsigned x, int unsigned y);
  import "DPI-C" function void ajg_model_table_write(int table_number, int set, int index, int data, int data_b);
  import "DPI-C" function int ajg_model_table_read(int table_number, int set, int index);
  import "DPI-C" function int ajg_model_table_read_b(int table_number, int set, int index);
  import "DPI-C" function void ajg_model_table_identity(int table_number, int set);
  import "DPI-C" function int ajg_color_degamma(int set, int component, int code);
  import "DPI-C" function int ajg_color_regamma(int set, int component, int linear);
  import "DPI-C" function int ajg_color_lut3d(int set, int r, int g, int b);
  import "DPI-C" function int ajg_color_pixel(int ctrl, int pixel);
  import "DPI-C" function void ajg_model_shift_clear();
  import "DPI-C" function void ajg_model_shift_band(int band, int shift);
  import "DPI-C" function int ajg_model_shift_latched(int shift);
  import "DPI-C" function void ajg_model_overlay_built(int built);
  import "DPI-C" function void ajg_model_fill_overlay(int seed, int premult);
  import "DPI-C" function int unsigned ajg_overlay_read(int unsigned x, int unsigned y);
  import "DPI-C" function int ajg_overlay_alpha10(int fmt, int element);
  import "DPI-C" function int ajg_overlay_convert(int fmt, int premult, int element);
  import "DPI-C" function void ajg_model_fill_pattern(int layer, int seed, int pattern);
  import "DPI-C" function int ajg_comp_encode(int unsigned fmt, input int unsigned element[64],
                                              output byte unsigned slot[256]);
  import "DPI-C" function int ajg_comp_decode(int unsigned fmt, int unsigned code, input byte unsigned slot[256],
                                              output int unsigned element[64]);
  import "DPI-C" function longint ajg_comp_header_addr(int layer, int tx, int ty);
  import "DPI-C" function int ajg_comp_code(int layer, int tx, int ty, int block);
  import "DPI-C" function void ajg_comp_set_code(int layer, int tx, int ty, int block, int code);
  import "DPI-C" function void ajg_comp_break_block(int layer, int tx, int ty, int block, int kind);
  import "DPI-C" function longint ajg_comp_frame_beats();
  import "DPI-C" function longint ajg_comp_header_beats();
  import "DPI-C" function longint ajg_comp_raw_beats();
  import "DPI-C" function int ajg_comp_scratch_fill(int fmt, int seed, int code_wanted);
  import "DPI-C" function int ajg_comp_scratch_word(int index);
  import "DPI-C" function void ajg_comp_scratch_set_word(int index, int word);
  import "DPI-C" function int ajg_comp_scratch_decode(int fmt, int code);
  import "DPI-C" function int ajg_comp_scratch_element(int index);

  localparam int REG_WORDS = 76;
  localparam int D_OUT = 37;  // DE to pix_valid
  localparam int BAND_COMPLETE = 10;  // R handshake of a band's last beat to its completion
  localparam int BAND_COMPLETE_TWO_CYCLE = 11;  // the same for an RGB565 or NV12 beat
  localparam int STOP_DRAIN = 53;  // frame end to RUNNING low when the generator stops
  localparam int L_DEADLINE = 16;  // DE after the slot cycle, band deadline ahead of the DE
  localparam int OUT_H_LIMIT = 4080;  // largest OUT_H a commit accepts
  localparam int MIN_H_TOTAL = 128;  // shortest line a commit accepts, in pixels

  localparam int FMT_RGB565 = 0;
  localparam int FMT_ARGB8888 = 1;
  localparam int FMT_ARGB2101010 = 2;
  localparam int FMT_NV12 = 3;
  localparam int FMT_P010 = 4;

  // COLOR TABLES
  localparam int TABLE_LUT = 6;
  localparam int TABLE_RESERVED = 7;
  localparam int DG_LAST = 112;  // M of a degamma curve
  localparam int RG_LAST = 208;  // M of a regamma curve
  localparam int LUT_LAST = 16;  // last node on each axis
  localparam int LUT_ENTRIES = 17 * 17 * 17;
  localparam int DG_READ = 13;  // DE to the degamma RAM read of a window pair
  localparam int RG_READ = 21;
  localparam int LUT_READ = 26;
  localparam bit [31:0] COLOR_CTRL_MASK = 32'h17;
  localparam bit [31:0] COLOR_TABLE_MASK = 32'h107;
  localparam bit [31:0] COLOR_INDEX_MASK = 32'h1F_1FFF;
  localparam bit [31:0] COLOR_DATA_B_MASK = 32'h1FFF;

  // PER-BAND SHIFT
  localparam bit [31:0] SHIFT_CTRL_MASK = 32'h1FFF_0001;
  localparam int SOURCE_LIMIT = 8192;  // one past the largest 13-bit source coordinate
  localparam int SHIFT_LEAD = 32;  // prefetch lines ahead of the first window line with SHIFT_EN

  // SECOND LAYER
  localparam int OVL_LEAD = 32;  // prefetch lines ahead of the first window line with OVL_EN
  localparam bit [31:0] OVL_CTRL_MASK = 32'h0000_FF03;
  localparam int LAYER_BASE = 0;
  localparam int LAYER_OVERLAY = 1;

  // LAYOUTS AND COMPRESSED BLOCKS
  localparam int LAYOUT_LINEAR = 0;
  localparam int LAYOUT_TILE32 = 1;
  localparam int LAYOUT_TILE32C = 2;
  localparam int LAYOUT_RESERVED = 3;
  localparam int COMP_RAW_CODE = 7;
  localparam int COMP_TILE_BYTES = 4096;  // a tile of 32-bit elements
  localparam int COMP_BLOCK_BYTES = 256;
  localparam int COMP_RECORD_BYTES = 8;
  localparam int COMP_HDR_ALIGN = 32;  // header base and pitch

  // Content patterns of ajg_model_fill_pattern
  localparam int PATTERN_RANDOM = 0;
  localparam int PATTERN_SMOOTH = 1;
  localparam int PATTERN_SOLID = 2;
  localparam int PATTERN_LENGTHS = 3;
  localparam int PATTERN_MIX = 4;
  localparam int PATTERNS = 5;

  // ERR_INFO.CAUSE
  localparam int CAUSE_AXI = 0;
  localparam int CAUSE_HEADER = 1;
  localparam int CAUSE_RESERVED = 2;
  localparam int CAUSE_FIT = 3;

  // OVERLAY parameter of the block under test, set by tb at time 0
  bit overlay_built = 1;

  // Kinds of generated tables
  localparam int TABLES_IDENTITY = 0;
  localparam int TABLES_RANDOM = 1;  // every bit of every word random
  localparam int TABLES_SMOOTH = 2;  // gamma curves and a jittered identity LUT
  localparam int TABLES_MIXED = 3;  // random or smooth, drawn for each table

  localparam int RESP_OKAY = 0;
  localparam int RESP_SLVERR = 2;
  localparam int RESP_DECERR = 3;

  typedef bit [31:0] regfile_t[REG_WORDS];

  // One frame as the output monitor saw it
  typedef struct {
    int          index;
    longint      first_cycle;
    bit [31:0]   crc_seen;
    bit [31:0]   crc_model;
    bit          fill;
    int          fill_x;
    int          fill_y;
    longint      fill_cycle;
    longint      fill_de;
    int          delay_min;
    int          delay_max;
    int          pairs;
    int          bad_delays;
    int          bad_pixels;
    bit [31:0]   fill_color;
  } frame_t;

  // Active copy as the testbench expects it, and the copy before the last latch
  regfile_t active_regs;
  regfile_t previous_regs;

  // Shift latched by each band of the frame on the output, {dy, dx}, the
  // cycle of its event, and the first cycle of the frame the generator runs
  bit [31:0] band_shift[int];
  longint band_event[int];
  longint shift_frame_first = 64'h7FFF_FFFF_FFFF_FFFF;

  // ERROR LOG
  int error_count;
  string first_error = "";

  function automatic void tb_error(string msg);
    if (error_count < 50) $display("ERROR @%0t: %s", $time, msg);
    if (error_count == 0) first_error = msg;
    error_count++;
  endfunction

  // Counts an error already summarised elsewhere
  function automatic void tb_error_repeat();
    error_count++;
  endfunction

  // SPLITMIX64 RANDOM SOURCE
  class ajg_rng;
    longint unsigned state;

    function new(longint unsigned seed);
      state = seed;
    endfunction

    function int unsigned next();
      longint unsigned z;
      state += 64'h9E3779B97F4A7C15;
      z = state;
      z = (z ^ (z >> 30)) * 64'hBF58476D1CE4E5B9;
      z = (z ^ (z >> 27)) * 64'h94D049BB133111EB;
      z = z ^ (z >> 31);
      return z[31:0];
    endfunction

    // inclusive range
    function int range(int low, int high);
      if (high <= low) return low;
      return low + int'(next() % (high - low + 1));
    endfunction

    function bit chance(int percent);
      return (next() % 100) < percent;
    endfunction
  endclass

  // REGISTER FIELDS
  function automatic bit [31:0] rw_mask(int offset);
    case (offset)
      AJG_REG_CTRL: return 32'h0000_0033;
      AJG_REG_INT_ENABLE: return 32'h0000_00FF;
      AJG_REG_SRC0_BASE_LO, AJG_REG_SRC1_BASE_LO, AJG_REG_PLANE1_OFFSET: return 32'hFFFF_FFFF;
      AJG_REG_SRC0_BASE_HI, AJG_REG_SRC1_BASE_HI: return 32'h0000_00FF;
      AJG_REG_PITCH, AJG_REG_CADENCE_NUM, AJG_REG_CADENCE_DEN: return 32'h0000_FFFF;
      AJG_REG_FMT: return 32'h0000_0007;
      AJG_REG_LAYOUT: return 32'h0000_0003;
      AJG_REG_HDR0_BASE_LO, AJG_REG_HDR1_BASE_LO: return 32'hFFFF_FFFF;
      AJG_REG_HDR0_BASE_HI, AJG_REG_HDR1_BASE_HI: return 32'h0000_00FF;
      AJG_REG_HDR_PITCH: return 32'h0000_FFFF;
      AJG_REG_ROT: return 32'h0000_0013;
      AJG_REG_CSC_MODE: return 32'h0000_0003;
      AJG_REG_BG_COLOR, AJG_REG_FILL_COLOR: return 32'h3FFF_FFFF;
      AJG_REG_QOS_LEVEL: return 32'h0000_0FFF;
      AJG_REG_QOS_WM: return 32'h0000_FFFF;
      AJG_REG_COLOR_CTRL: return COLOR_CTRL_MASK;
      AJG_REG_SHIFT: return 32'hFFFF_FFFF;
      AJG_REG_SHIFT_CTRL: return SHIFT_CTRL_MASK;
      default:
        if (offset >= AJG_REG_SRC_X && offset <= AJG_REG_LATCH_LINE) return 32'h0000_1FFF;
        else if ((offset >= AJG_REG_OVL_CTRL && offset <= AJG_REG_OVL_H) ||
                 (offset >= AJG_REG_OVL_HDR_BASE_LO && offset <= AJG_REG_OVL_HDR_PITCH))
          return ovl_mask(offset);
        else return 32'h0;
    endcase
  endfunction

  // A block built without the overlay keeps OVL_EN alone, for the commit
  // checks, and reads every overlay register as zero
  function automatic bit [31:0] ovl_mask(int offset);
    if (!overlay_built) return offset == AJG_REG_OVL_CTRL ? 32'h1 : 32'h0;
    case (offset)
      AJG_REG_OVL_CTRL: return OVL_CTRL_MASK;
      AJG_REG_OVL_BASE_LO, AJG_REG_OVL_HDR_BASE_LO: return 32'hFFFF_FFFF;
      AJG_REG_OVL_BASE_HI, AJG_REG_OVL_HDR_BASE_HI: return 32'h0000_00FF;
      AJG_REG_OVL_PITCH, AJG_REG_OVL_HDR_PITCH: return 32'h0000_FFFF;
      AJG_REG_OVL_FMT: return 32'h0000_0007;
      AJG_REG_OVL_LAYOUT: return 32'h0000_0003;
      default: return 32'h0000_1FFF;
    endcase
  endfunction

  function automatic bit is_shadow(int offset);
    return offset == AJG_REG_CTRL || (offset >= AJG_REG_SRC0_BASE_LO && offset <= AJG_REG_QOS_WM) ||
           offset == AJG_REG_COLOR_CTRL || offset == AJG_REG_SHIFT_CTRL ||
           (offset >= AJG_REG_OVL_CTRL && offset <= AJG_REG_OVL_HDR_PITCH);
  endfunction

  function automatic bit is_mapped(int offset);
    return offset <= AJG_REG_FRAME_COUNT || (offset >= AJG_REG_SRC0_BASE_LO && offset <= AJG_REG_QOS_WM) ||
           (offset >= AJG_REG_COLOR_CTRL && offset <= AJG_REG_SHIFT_STATUS) ||
           (offset >= AJG_REG_OVL_CTRL && offset <= AJG_REG_OVL_HDR_PITCH);
  endfunction

  function automatic bit [31:0] field(const ref regfile_t regs, input int offset);
    return regs[offset/4];
  endfunction

  // GEOMETRY
  function automatic bit transposed(const ref regfile_t regs);
    return regs[AJG_REG_ROT/4][0];
  endfunction

  function automatic int out_w(const ref regfile_t regs);
    return transposed(regs) ? regs[AJG_REG_SRC_H/4] : regs[AJG_REG_SRC_W/4];
  endfunction

  function automatic int out_h(const ref regfile_t regs);
    return transposed(regs) ? regs[AJG_REG_SRC_W/4] : regs[AJG_REG_SRC_H/4];
  endfunction

  function automatic longint base_addr(const ref regfile_t regs);
    if (regs[AJG_REG_CTRL/4][AJG_CTRL_BUF_SEL])
      return {regs[AJG_REG_SRC1_BASE_HI/4][7:0], regs[AJG_REG_SRC1_BASE_LO/4]};
    return {regs[AJG_REG_SRC0_BASE_HI/4][7:0], regs[AJG_REG_SRC0_BASE_LO/4]};
  endfunction

  function automatic int element_bytes(int fmt, int plane);
    if (plane == 1) return fmt == FMT_NV12 ? 2 : 4;
    case (fmt)
      FMT_RGB565: return 2;
      FMT_NV12: return 1;
      FMT_P010: return 2;
      default: return 4;
    endcase
  endfunction

  // COMPRESSED LAYOUT
  function automatic int layout_of(const ref regfile_t regs, input int layer);
    return layer == LAYER_OVERLAY ? regs[AJG_REG_OVL_LAYOUT/4][1:0] : regs[AJG_REG_LAYOUT/4][1:0];
  endfunction

  function automatic bit compressed(const ref regfile_t regs, input int layer);
    return layout_of(regs, layer) == LAYOUT_TILE32C;
  endfunction

  function automatic string layout_name(int layout);
    case (layout)
      LAYOUT_LINEAR: return "LINEAR";
      LAYOUT_TILE32: return "TILE32";
      LAYOUT_TILE32C: return "TILE32C";
      default: return "layout 3";
    endcase
  endfunction

  // Header surface of a layer: HDR1 when BUF_SEL is set, else HDR0, and
  // the overlay's own
  function automatic longint header_base(const ref regfile_t regs, input int layer);
    if (layer == LAYER_OVERLAY) return {regs[AJG_REG_OVL_HDR_BASE_HI/4][7:0], regs[AJG_REG_OVL_HDR_BASE_LO/4]};
    if (regs[AJG_REG_CTRL/4][AJG_CTRL_BUF_SEL])
      return {regs[AJG_REG_HDR1_BASE_HI/4][7:0], regs[AJG_REG_HDR1_BASE_LO/4]};
    return {regs[AJG_REG_HDR0_BASE_HI/4][7:0], regs[AJG_REG_HDR0_BASE_LO/4]};
  endfunction

  function automatic longint header_pitch(const ref regfile_t regs, input int layer);
    return layer == LAYER_OVERLAY ? regs[AJG_REG_OVL_HDR_PITCH/4] : regs[AJG_REG_HDR_PITCH/4];
  endfunction

  // Element rectangle of a 32-byte read of a TILE32C layer: the whole
  // 16 x 4 block of a payload beat, or the tiles whose records a header
  // beat holds. A header beat is one that lies within `header_rows` tile
  // rows of records from the start of a tile column of the header surface.
  function automatic bit comp_beat_elements(const ref regfile_t regs, input int layer, input longint addr,
                                            input int header_rows, output bit header, output longint bx0,
                                            output longint bx1, output longint by0, output longint by1);
    longint base = layer == LAYER_OVERLAY ? ovl_base(regs) : base_addr(regs);
    longint pitch = layer == LAYER_OVERLAY ? regs[AJG_REG_OVL_PITCH/4] : regs[AJG_REG_PITCH/4];
    longint hdr = header_base(regs, layer), hdr_pitch = header_pitch(regs, layer);
    longint offset;

    header = 0;
    if (hdr_pitch > 0 && addr >= hdr && (addr - hdr) % hdr_pitch < header_rows * COMP_RECORD_BYTES &&
        (addr - hdr) / hdr_pitch < 256) begin
      longint column = (addr - hdr) / hdr_pitch, row = ((addr - hdr) % hdr_pitch) / COMP_RECORD_BYTES;
      header = 1;
      bx0 = column * 32;
      bx1 = bx0 + 31;
      by0 = row * 32;
      by1 = (row + 32 / COMP_RECORD_BYTES) * 32 - 1;
      return 1;
    end
    offset = addr - base;
    if (pitch == 0 || offset < 0) return 0;
    begin
      longint rest = offset % (32 * pitch);
      longint in_tile = rest % COMP_TILE_BYTES;
      longint block = in_tile / COMP_BLOCK_BYTES;
      bx0 = (rest / COMP_TILE_BYTES) * 32 + (block % 2) * 16;
      by0 = (offset / (32 * pitch)) * 32 + (block / 2) * 4;
      bx1 = bx0 + 15;
      by1 = by0 + 3;
    end
    return 1;
  endfunction

  // Tile rows of records a header beat may hold: those of the crop, or of
  // the overlay's source rectangle, with SHIFT_MAX and one tile of margin
  function automatic int comp_header_rows(const ref regfile_t regs, input int layer);
    longint last;
    if (layer == LAYER_OVERLAY) last = regs[AJG_REG_OVL_SRC_Y/4] + ovl_src_h(regs);
    else begin
      last = regs[AJG_REG_SRC_Y/4] + regs[AJG_REG_SRC_H/4];
      if (shift_enabled(regs)) last += shift_limit(regs);
    end
    return int'(last / 32 + 2);
  endfunction

  // Band index of window line v, on the source's 16-line grid
  function automatic int band_skip(const ref regfile_t regs);
    int rot = regs[AJG_REG_ROT/4][1:0];
    bit mirror = regs[AJG_REG_ROT/4][AJG_ROT_MIRROR];
    int src_x = regs[AJG_REG_SRC_X/4], src_y = regs[AJG_REG_SRC_Y/4];
    int src_w = regs[AJG_REG_SRC_W/4], src_h = regs[AJG_REG_SRC_H/4];
    int first;
    bit rising;
    case (rot)
      0: begin first = src_y; rising = 1; end
      1: begin first = mirror ? src_x + src_w - 1 : src_x; rising = !mirror; end
      2: begin first = src_y + src_h - 1; rising = 0; end
      default: begin first = mirror ? src_x : src_x + src_w - 1; rising = mirror; end
    endcase
    return rising ? first % 16 : 15 - first % 16;
  endfunction

  function automatic int band_of_line(const ref regfile_t regs, input int v);
    return (v + band_skip(regs)) / 16;
  endfunction

  function automatic int first_line_of_band(const ref regfile_t regs, input int band);
    int v = band * 16 - band_skip(regs);
    return v < 0 ? 0 : v;
  endfunction

  function automatic int band_count(const ref regfile_t regs);
    return band_of_line(regs, out_h(regs) - 1) + 1;
  endfunction

  // OVERLAY GEOMETRY
  function automatic bit ovl_enabled(const ref regfile_t regs);
    return overlay_built && regs[AJG_REG_OVL_CTRL/4][AJG_OVL_CTRL_EN];
  endfunction

  function automatic int ovl_src_w(const ref regfile_t regs);
    return transposed(regs) ? regs[AJG_REG_OVL_H/4] : regs[AJG_REG_OVL_W/4];
  endfunction

  function automatic int ovl_src_h(const ref regfile_t regs);
    return transposed(regs) ? regs[AJG_REG_OVL_W/4] : regs[AJG_REG_OVL_H/4];
  endfunction

  function automatic longint ovl_base(const ref regfile_t regs);
    return {regs[AJG_REG_OVL_BASE_HI/4][7:0], regs[AJG_REG_OVL_BASE_LO/4]};
  endfunction

  function automatic bit ovl_inside(const ref regfile_t regs, input int u, input int v);
    int ox = regs[AJG_REG_OVL_X/4], oy = regs[AJG_REG_OVL_Y/4];
    return ovl_enabled(regs) && u >= ox && u < ox + int'(regs[AJG_REG_OVL_W/4]) && v >= oy &&
           v < oy + int'(regs[AJG_REG_OVL_H/4]);
  endfunction

  // Overlay element shown at window pixel (u, v), from the orientation table
  // applied to the rectangle
  function automatic void ovl_source(const ref regfile_t regs, input int u, input int v, output int x, output int y);
    int rot = regs[AJG_REG_ROT/4][1:0];
    bit mirror = regs[AJG_REG_ROT/4][AJG_ROT_MIRROR];
    int du = u - int'(regs[AJG_REG_OVL_X/4]), dv = v - int'(regs[AJG_REG_OVL_Y/4]);
    int sw = ovl_src_w(regs), sh = ovl_src_h(regs);
    case (rot)
      0: begin x = mirror ? sw - 1 - du : du; y = dv; end
      1: begin x = mirror ? sw - 1 - dv : dv; y = sh - 1 - du; end
      2: begin x = mirror ? du : sw - 1 - du; y = sh - 1 - dv; end
      default: begin x = mirror ? dv : sw - 1 - dv; y = du; end
    endcase
    x += regs[AJG_REG_OVL_SRC_X/4];
    y += regs[AJG_REG_OVL_SRC_Y/4];
  endfunction

  // True when the overlay is aligned: the overlay source coordinate of every
  // window line equals the base layer's band coordinate of that line mod 16
  function automatic bit ovl_aligned(const ref regfile_t regs);
    int rot = regs[AJG_REG_ROT/4][1:0];
    bit mirror = regs[AJG_REG_ROT/4][AJG_ROT_MIRROR];
    int oy = regs[AJG_REG_OVL_Y/4], oh = regs[AJG_REG_OVL_H/4];
    int sx = regs[AJG_REG_OVL_SRC_X/4], sy = regs[AJG_REG_OVL_SRC_Y/4];
    int left, right;
    if (rot == 0) begin
      left = sy - oy;
      right = regs[AJG_REG_SRC_Y/4];
    end else if (rot == 2) begin
      left = sy + oy + oh;
      right = regs[AJG_REG_SRC_Y/4] + regs[AJG_REG_SRC_H/4];
    end else if ((rot == 1) != mirror) begin
      left = sx - oy;
      right = regs[AJG_REG_SRC_X/4];
    end else begin
      left = sx + oy + oh;
      right = regs[AJG_REG_SRC_X/4] + regs[AJG_REG_SRC_W/4];
    end
    return ((left - right) % 16 + 16) % 16 == 0;
  endfunction

  // PER-BAND SHIFT
  function automatic bit shift_enabled(const ref regfile_t regs);
    return regs[AJG_REG_SHIFT_CTRL/4][AJG_SHIFT_CTRL_EN];
  endfunction

  function automatic int shift_limit(const ref regfile_t regs);
    return regs[AJG_REG_SHIFT_CTRL/4][AJG_SHIFT_CTRL_MAX_MSB:AJG_SHIFT_CTRL_MAX_LSB];
  endfunction

  function automatic int shift_dx(bit [31:0] shift);
    return int'($signed(shift[15:0]));
  endfunction

  function automatic int shift_dy(bit [31:0] shift);
    return int'($signed(shift[31:16]));
  endfunction

  function automatic bit [31:0] shift_word(int dx, int dy);
    return {16'(dy), 16'(dx)};
  endfunction

  // The value a band latches from a raw SHIFT word under the active copy,
  // as SHIFT_STATUS shows it
  function automatic bit [31:0] shift_latched(const ref regfile_t regs, input bit [31:0] raw);
    int shift_max = shift_limit(regs);
    int fmt = regs[AJG_REG_FMT/4];
    int parts[2];
    if (!shift_enabled(regs)) return 0;
    parts[0] = shift_dx(raw);
    parts[1] = shift_dy(raw);
    foreach (parts[i]) begin
      if (parts[i] > shift_max) parts[i] = shift_max;
      if (parts[i] < -shift_max) parts[i] = -shift_max;
      // SV's % keeps the sign of the dividend, so this rounds toward zero
      if (fmt == FMT_NV12 || fmt == FMT_P010) parts[i] -= parts[i] % 2;
    end
    return shift_word(parts[0], parts[1]);
  endfunction

  // COMMIT CHECKS
  typedef bit [AJG_CHECKS-1:0] cause_t;

  function automatic cause_t reject_cause(const ref regfile_t regs, input int max_line);
    cause_t cause = 0;
    int ow = out_w(regs), oh = out_h(regs);
    int win_x = regs[AJG_REG_WIN_X/4], win_y = regs[AJG_REG_WIN_Y/4];
    int h_total = regs[AJG_REG_H_TOTAL/4], h_start = regs[AJG_REG_H_ACTIVE_START/4];
    int h_active = regs[AJG_REG_H_ACTIVE/4];
    int v_total = regs[AJG_REG_V_TOTAL/4], v_start = regs[AJG_REG_V_ACTIVE_START/4];
    int v_active = regs[AJG_REG_V_ACTIVE/4];
    int num = regs[AJG_REG_CADENCE_NUM/4], den = regs[AJG_REG_CADENCE_DEN/4];
    int latch = regs[AJG_REG_LATCH_LINE/4], prefetch = regs[AJG_REG_PREFETCH_LINE/4];
    int fmt = regs[AJG_REG_FMT/4];
    int layout = layout_of(regs, LAYER_BASE);
    // the reserved code 3 is held to the LINEAR rule
    bit tiled = layout == LAYOUT_TILE32 || layout == LAYOUT_TILE32C;
    longint base = base_addr(regs);
    longint chroma = base + regs[AJG_REG_PLANE1_OFFSET/4];
    longint base_align = tiled ? 4096 : 64;
    int pitch_align = tiled ? 128 : 64;

    if (ow % 2 != 0 || ow == 0 || ow > max_line) cause[AJG_CHECK_OUT_W] = 1;
    if (oh == 0) cause[AJG_CHECK_OUT_H] = 1;
    if (win_x % 2 != 0 || win_x + ow > h_active || win_y + oh > v_active) cause[AJG_CHECK_WINDOW] = 1;
    if (latch < 1 || latch >= prefetch || prefetch >= v_start + win_y) cause[AJG_CHECK_LINES] = 1;
    if (h_total % 2 != 0 || h_start % 2 != 0 || h_active % 2 != 0 || h_total < 128 || h_active < 2 ||
        h_start + h_active > h_total || v_active < 1 || v_start + v_active > v_total ||
        num < 1 || num > den)
      cause[AJG_CHECK_TIMING] = 1;
    if (fmt > FMT_P010 || layout == LAYOUT_RESERVED ||
        (layout == LAYOUT_TILE32C && fmt != FMT_ARGB8888 && fmt != FMT_ARGB2101010))
      cause[AJG_CHECK_CODES] = 1;
    if (base % base_align != 0 || (fmt >= FMT_NV12 && fmt <= FMT_P010 && chroma % base_align != 0) ||
        regs[AJG_REG_PITCH/4] % pitch_align != 0 ||
        (layout == LAYOUT_TILE32C && (header_base(regs, LAYER_BASE) % COMP_HDR_ALIGN != 0 ||
                                      header_pitch(regs, LAYER_BASE) % COMP_HDR_ALIGN != 0)))
      cause[AJG_CHECK_ALIGN] = 1;
    if (regs[AJG_REG_CTRL/4][AJG_CTRL_LOCK_MSB:AJG_CTRL_LOCK_LSB] == 2'd3) cause[AJG_CHECK_LOCK] = 1;
    if (oh > OUT_H_LIMIT) cause[AJG_CHECK_OUT_H_MAX] = 1;
    if (shift_enabled(regs)) begin
      int shift_max = shift_limit(regs);
      int src_x = regs[AJG_REG_SRC_X/4], src_y = regs[AJG_REG_SRC_Y/4];
      if (src_x < shift_max || src_y < shift_max || src_x + regs[AJG_REG_SRC_W/4] + shift_max > SOURCE_LIMIT ||
          src_y + regs[AJG_REG_SRC_H/4] + shift_max > SOURCE_LIMIT)
        cause[AJG_CHECK_SHIFT_MAX] = 1;
      if (prefetch + SHIFT_LEAD > v_start + win_y) cause[AJG_CHECK_SHIFT_LEAD] = 1;
    end
    // a block built without the overlay reads the other overlay registers
    // as zero, so check 11 fails there with check 12
    if (regs[AJG_REG_OVL_CTRL/4][AJG_OVL_CTRL_EN]) begin
      int ox = regs[AJG_REG_OVL_X/4], oy = regs[AJG_REG_OVL_Y/4];
      int ow = regs[AJG_REG_OVL_W/4], oh = regs[AJG_REG_OVL_H/4];
      int ovl_fmt = regs[AJG_REG_OVL_FMT/4];
      int ovl_layout = layout_of(regs, LAYER_OVERLAY);
      bit ovl_tiled = ovl_layout == LAYOUT_TILE32 || ovl_layout == LAYOUT_TILE32C;
      if (ow < 1 || oh < 1 || ox + ow > out_w(regs) || oy + oh > out_h(regs)) cause[AJG_CHECK_OVL_RECT] = 1;
      if (ovl_fmt > FMT_ARGB2101010 || ovl_layout == LAYOUT_RESERVED || !overlay_built ||
          (ovl_layout == LAYOUT_TILE32C && ovl_fmt != FMT_ARGB8888 && ovl_fmt != FMT_ARGB2101010))
        cause[AJG_CHECK_OVL_FMT] = 1;
      if (ovl_base(regs) % (ovl_tiled ? 4096 : 64) != 0 || regs[AJG_REG_OVL_PITCH/4] % (ovl_tiled ? 128 : 64) != 0 ||
          (ovl_layout == LAYOUT_TILE32C && (header_base(regs, LAYER_OVERLAY) % COMP_HDR_ALIGN != 0 ||
                                            header_pitch(regs, LAYER_OVERLAY) % COMP_HDR_ALIGN != 0)))
        cause[AJG_CHECK_OVL_ALIGN] = 1;
      if (regs[AJG_REG_OVL_SRC_X/4] + ovl_src_w(regs) > SOURCE_LIMIT ||
          regs[AJG_REG_OVL_SRC_Y/4] + ovl_src_h(regs) > SOURCE_LIMIT)
        cause[AJG_CHECK_OVL_SRC] = 1;
      if (prefetch + OVL_LEAD > v_start + win_y) cause[AJG_CHECK_OVL_LEAD] = 1;
    end
    return cause;
  endfunction

  // FRAME TIMING
  // Cycles from the frame's first cycle to slot k, ceil((k + 1) * DEN / NUM) - 1
  function automatic longint slot_offset(const ref regfile_t regs, input longint k);
    longint num = regs[AJG_REG_CADENCE_NUM/4], den = regs[AJG_REG_CADENCE_DEN/4];
    return ((k + 1) * den + num - 1) / num - 1;
  endfunction

  function automatic longint line_offset(const ref regfile_t regs, input longint line);
    longint half = regs[AJG_REG_H_TOTAL/4] / 2;
    if (line == 0) return 0;
    return slot_offset(regs, line * half - 1) + 1;
  endfunction

  // Frame line that holds a cycle, given relative to the frame's first cycle
  function automatic int line_of_offset(const ref regfile_t regs, input longint offset);
    int n = 0;
    while (n + 1 < regs[AJG_REG_V_TOTAL/4] && line_offset(regs, n + 1) <= offset) n++;
    return n;
  endfunction

  // Slot of window pixel (u, v), counted from the frame's first slot
  function automatic longint window_slot(const ref regfile_t regs, input int u, input int v);
    longint half = regs[AJG_REG_H_TOTAL/4] / 2;
    longint line = regs[AJG_REG_V_ACTIVE_START/4] + regs[AJG_REG_WIN_Y/4] + v;
    longint slot = (regs[AJG_REG_H_ACTIVE_START/4] + regs[AJG_REG_WIN_X/4] + u) / 2;
    return line * half + slot;
  endfunction

  // DE of window pixel (u, v) relative to the frame's first cycle
  function automatic longint window_de_offset(const ref regfile_t regs, input int u, input int v);
    return slot_offset(regs, window_slot(regs, u, v)) + L_DEADLINE;
  endfunction

  // Cycle of slot k on the cadence of regs, timed from an anchor cycle in
  // which the accumulator holds anchor_acc and slot anchor_slot is the next
  // one due. The frame's first cycle is the anchor of slot 0 with acc 0.
  function automatic longint slot_cycle_from(const ref regfile_t regs, input longint k, input longint anchor_cycle,
                                             input longint anchor_slot, input longint anchor_acc);
    longint num = regs[AJG_REG_CADENCE_NUM/4], den = regs[AJG_REG_CADENCE_DEN/4];
    return anchor_cycle + ((k - anchor_slot + 1) * den - anchor_acc + num - 1) / num - 1;
  endfunction

  function automatic longint frame_cycles(const ref regfile_t regs);
    longint slots = longint'(regs[AJG_REG_V_TOTAL/4]) * (regs[AJG_REG_H_TOTAL/4] / 2);
    return slot_offset(regs, slots - 1) + 1 + 4;
  endfunction

  // SHIFT latch events of a frame, one cycle per band: bands 0 and 1 at the
  // prefetch, band b at the deadline of band b - 1. latch_line is the
  // LATCH_LINE in force at the frame's latch. A commit applied there can
  // bring a PREFETCH_LINE at or before that line, and prefetch then comes
  // on the line after the latch. A deadline in the prefetch cycle itself
  // has no event, and its band gets -1.
  function automatic void shift_event_cycles(const ref regfile_t regs, input longint first, input int latch_line,
                                             ref longint events[$]);
    shift_event_cycles_from(regs, first, latch_line, first, 0, 0, events);
  endfunction

  // The same with the slots from anchor_slot on timed from an anchor (see
  // slot_cycle_from), for a frame whose cadence changes at its latch. A
  // deadline before the anchor has passed and keeps its place on the
  // copy's own cadence.
  function automatic void shift_event_cycles_from(const ref regfile_t regs, input longint first, input int latch_line,
                                                  input longint anchor_cycle, input longint anchor_slot,
                                                  input longint anchor_acc, ref longint events[$]);
    longint half = regs[AJG_REG_H_TOTAL/4] / 2;
    int prefetch_line = regs[AJG_REG_PREFETCH_LINE/4];
    longint prefetch, deadline, slot;
    if (prefetch_line <= latch_line) prefetch_line = latch_line + 1;
    prefetch = slot_cycle_from(regs, prefetch_line * half - 1, anchor_cycle, anchor_slot, anchor_acc) + 1;
    events.delete();
    for (int band = 0; band < band_count(regs); band++) begin
      slot = window_slot(regs, 0, first_line_of_band(regs, band - 1));
      deadline = slot < anchor_slot ? first + slot_offset(regs, slot) :
                                      slot_cycle_from(regs, slot, anchor_cycle, anchor_slot, anchor_acc);
      if (band < 2) events.push_back(prefetch);
      else events.push_back(deadline == prefetch ? -1 : deadline);
    end
  endfunction

  // SOURCE ADDRESSES
  // Plane and element rectangle of the block (LINEAR) or micro-tiles
  // (TILE32) that the 32-byte beat at addr lies in
  function automatic bit beat_elements(const ref regfile_t regs, input longint addr, output int plane,
                                       output longint bx0, output longint bx1, output longint by0,
                                       output longint by1);
    longint base = base_addr(regs);
    int fmt = regs[AJG_REG_FMT/4];
    bit tiled = layout_of(regs, LAYER_BASE) != LAYOUT_LINEAR;
    longint pitch = regs[AJG_REG_PITCH/4];
    bit two_plane = fmt == FMT_NV12 || fmt == FMT_P010;
    longint chroma = base + regs[AJG_REG_PLANE1_OFFSET/4];
    longint offset = addr - base;
    int bytes;
    bit header;

    plane = 0;
    if (compressed(regs, LAYER_BASE))
      return comp_beat_elements(regs, LAYER_BASE, addr, comp_header_rows(regs, LAYER_BASE), header, bx0, bx1, by0,
                                by1);
    if (two_plane && addr >= chroma && chroma >= base) begin
      plane = 1;
      offset = addr - chroma;
    end
    if (pitch == 0 || offset < 0) return 0;
    bytes = element_bytes(fmt, plane);

    if (!tiled) begin
      longint row = offset / pitch, column = offset % pitch;
      by0 = row;
      by1 = row;
      bx0 = column / bytes;
      bx1 = (column + 31) / bytes;
    end else begin
      longint strip = 32 * pitch;
      longint tile_bytes = 1024 * bytes;
      longint rest = offset % strip;
      longint in_tile = rest % tile_bytes;
      longint micro_row = in_tile / (128 * bytes);
      longint micro_col = (in_tile % (128 * bytes)) / (16 * bytes);
      bx0 = (rest / tile_bytes) * 32 + micro_col * 4;
      by0 = (offset / strip) * 32 + micro_row * 4;
      // a beat of 1-byte elements spans two micro-tiles side by side
      bx1 = bx0 + (bytes == 1 ? 7 : 3);
      by1 = by0 + 3;
    end
    return 1;
  endfunction

  // True when the beat at addr lies in a block (LINEAR) or micro-tile
  // (TILE32) that holds an element of the crop, or with SHIFT_EN of the
  // crop widened by SHIFT_MAX on every side.
  function automatic bit beat_needed(const ref regfile_t regs, input longint addr);
    int plane;
    longint x0, x1, y0, y1, bx0, bx1, by0, by1;
    int sx = regs[AJG_REG_SRC_X/4], sy = regs[AJG_REG_SRC_Y/4];
    int sw = regs[AJG_REG_SRC_W/4], sh = regs[AJG_REG_SRC_H/4];

    if (sw == 0 || sh == 0 || !beat_elements(regs, addr, plane, bx0, bx1, by0, by1)) return 0;
    x0 = sx;
    x1 = sx + sw - 1;
    y0 = sy;
    y1 = sy + sh - 1;
    if (shift_enabled(regs)) begin
      x0 -= shift_limit(regs);
      x1 += shift_limit(regs);
      y0 -= shift_limit(regs);
      y1 += shift_limit(regs);
    end
    if (plane == 1) begin
      x0 = x0 / 2;
      x1 = x1 / 2;
      y0 = y0 / 2;
      y1 = y1 / 2;
    end
    return bx1 >= x0 && bx0 <= x1 && by1 >= y0 && by0 <= y1;
  endfunction

  // True when the beat at addr lies in a block (LINEAR) or overlaps a
  // micro-tile (TILE32) that holds an element of the overlay's source
  // rectangle
  function automatic bit ovl_beat_needed(const ref regfile_t regs, input longint addr);
    longint base = ovl_base(regs), pitch = regs[AJG_REG_OVL_PITCH/4];
    int bytes = element_bytes(regs[AJG_REG_OVL_FMT/4], 0);
    longint offset = addr - base;
    longint x0 = regs[AJG_REG_OVL_SRC_X/4], y0 = regs[AJG_REG_OVL_SRC_Y/4];
    longint x1 = x0 + ovl_src_w(regs) - 1, y1 = y0 + ovl_src_h(regs) - 1;
    longint bx0, bx1, by0, by1;
    bit header;

    if (!ovl_enabled(regs) || x1 < x0 || y1 < y0) return 0;
    if (compressed(regs, LAYER_OVERLAY)) begin
      if (!comp_beat_elements(regs, LAYER_OVERLAY, addr, comp_header_rows(regs, LAYER_OVERLAY), header, bx0, bx1,
                              by0, by1))
        return 0;
      return bx1 >= x0 && bx0 <= x1 && by1 >= y0 && by0 <= y1;
    end
    if (pitch == 0 || offset < 0) return 0;
    if (layout_of(regs, LAYER_OVERLAY) == LAYOUT_LINEAR) begin
      by0 = offset / pitch;
      by1 = by0;
      bx0 = (offset % pitch) / bytes;
      bx1 = (offset % pitch + 31) / bytes;
    end else begin
      longint rest = offset % (32 * pitch);
      longint in_tile = rest % (1024 * bytes);
      bx0 = (rest / (1024 * bytes)) * 32 + ((in_tile % (128 * bytes)) / (16 * bytes)) * 4;
      by0 = (offset / (32 * pitch)) * 32 + (in_tile / (128 * bytes)) * 4;
      bx1 = bx0 + 3;
      by1 = by0 + 3;
    end
    return bx1 >= x0 && bx0 <= x1 && by1 >= y0 && by0 <= y1;
  endfunction

  // True when the beat at addr holds an element that one band needs under
  // its latched shift: the band's part of the crop moved by the shift, and
  // for a two-plane format every chroma element those pixels filter,
  // clamped to the shifted crop's chroma range.
  function automatic bit beat_in_band(const ref regfile_t regs, input longint addr, input int band,
                                      input bit [31:0] shift);
    int rot = regs[AJG_REG_ROT/4][1:0];
    bit mirror = regs[AJG_REG_ROT/4][AJG_ROT_MIRROR];
    bit along_x = rot % 2 == 1;
    bit rising = rot == 0 || (rot == 1 && !mirror) || (rot == 3 && mirror);
    int plane;
    longint x0, x1, y0, y1, bx0, bx1, by0, by1, low, high, first, grid;
    longint dx = shift_dx(shift), dy = shift_dy(shift);
    longint sx = longint'(regs[AJG_REG_SRC_X/4]) + dx, sy = longint'(regs[AJG_REG_SRC_Y/4]) + dy;
    longint sw = regs[AJG_REG_SRC_W/4], sh = regs[AJG_REG_SRC_H/4];

    if (sw == 0 || sh == 0 || !beat_elements(regs, addr, plane, bx0, bx1, by0, by1)) return 0;

    // the band on the unshifted grid, then moved
    low = along_x ? sx - dx : sy - dy;
    high = low + (along_x ? sw : sh) - 1;
    first = rising ? low : high;
    grid = first / 16 + (rising ? band : -band);
    if (grid * 16 > low) low = grid * 16;
    if (grid * 16 + 15 < high) high = grid * 16 + 15;
    if (low > high) return 0;
    x0 = along_x ? low + dx : sx;
    x1 = along_x ? high + dx : sx + sw - 1;
    y0 = along_x ? sy : low + dy;
    y1 = along_x ? sy + sh - 1 : high + dy;

    if (plane == 1) begin
      y0 = y0 % 2 ? y0 / 2 : y0 / 2 - 1;
      y1 = (y1 + 1) / 2;
      x0 = x0 / 2;
      x1 = (x1 + 1) / 2;
      if (x0 < sx / 2) x0 = sx / 2;
      if (x1 > (sx + sw - 1) / 2) x1 = (sx + sw - 1) / 2;
      if (y0 < sy / 2) y0 = sy / 2;
      if (y1 > (sy + sh - 1) / 2) y1 = (sy + sh - 1) / 2;
    end
    return bx1 >= x0 && bx0 <= x1 && by1 >= y0 && by0 <= y1;
  endfunction

  // COLOR TABLE PORT
  function automatic int table_entries(int table_number);
    if (table_number < 3) return DG_LAST + 1;
    if (table_number < 6) return RG_LAST + 1;
    return LUT_ENTRIES;
  endfunction

  // COLOR_CTRL bit that enables the stage of a table
  function automatic int table_stage(int table_number);
    if (table_number < 3) return AJG_COLOR_DG_EN;
    if (table_number < 6) return AJG_COLOR_RG_EN;
    return AJG_COLOR_LUT_EN;
  endfunction

  // DE to the stage's RAM read of a window pair
  function automatic int table_read_delay(int table_number);
    if (table_number < 3) return DG_READ;
    if (table_number < 6) return RG_READ;
    return LUT_READ;
  endfunction

  function automatic bit [31:0] table_data_mask(int table_number);
    if (table_number < 3) return 32'h1_FFFF;
    if (table_number < 6) return 32'h1FFF;
    return 32'h1FFF_1FFF;
  endfunction

  // COLOR_INDEX of the n-th entry in auto-increment order, R fastest
  function automatic bit [31:0] table_index(int table_number, int n);
    if (table_number < TABLE_LUT) return n;
    return {11'b0, 5'(n / 289), 3'b0, 5'((n / 17) % 17), 3'b0, 5'(n % 17)};
  endfunction

  function automatic bit index_in_table(int table_number, bit [31:0] index);
    if (table_number < 3) return index[7:0] <= DG_LAST;
    if (table_number < 6) return index[7:0] <= RG_LAST;
    if (table_number == TABLE_LUT) return index[4:0] <= LUT_LAST && index[12:8] <= LUT_LAST && index[20:16] <= LUT_LAST;
    return 0;
  endfunction

  function automatic bit [31:0] index_step(int table_number, bit [31:0] index);
    bit [4:0] r = index[4:0], g = index[12:8], b = index[20:16];
    if (table_number < TABLE_LUT) begin
      index[7:0] = index[7:0] == (table_number < 3 ? DG_LAST : RG_LAST) ? 8'd0 : index[7:0] + 8'd1;
      return index;
    end
    if (r < LUT_LAST) r++;
    else begin
      r = 0;
      if (g < LUT_LAST) g++;
      else begin
        g = 0;
        b = b < LUT_LAST ? b + 5'd1 : 5'd0;
      end
    end
    return {11'b0, b, 3'b0, g, 3'b0, r};
  endfunction

  // A COLOR_DATA access refused by the active COLOR_CTRL `ctrl`
  function automatic bit table_refused(bit [31:0] ctrl, bit [31:0] table_reg, bit [31:0] index);
    int table_number = table_reg[AJG_COLOR_TABLE_MSB:AJG_COLOR_TABLE_LSB];
    if (table_number == TABLE_RESERVED || !index_in_table(table_number, index)) return 1;
    return table_reg[AJG_COLOR_TABLE_SET] == ctrl[AJG_COLOR_SET] && ctrl[table_stage(table_number)];
  endfunction

  // Curve point positions and the identity tables
  function automatic longint point_input(int p);
    int j;
    if (p < 32) return p;
    j = (p >> 4) - 1;
    return longint'(p - 16 * j) << j;
  endfunction

  function automatic bit [31:0] identity_entry(int table_number, int n, output bit [31:0] data_b);
    data_b = 0;
    if (table_number < 3) return 32'(point_input(n) << 6);
    if (table_number < 6) return 32'(point_input(n) >> 4);
    data_b = 256 * (n / 289);
    return ((256 * ((n / 17) % 17)) << AJG_COLOR_DATA_G_LSB) | (256 * (n % 17));
  endfunction

  function automatic string color_ctrl_text(bit [31:0] ctrl);
    return $sformatf("degamma %0d regamma %0d 3D LUT %0d set %s", ctrl[AJG_COLOR_DG_EN], ctrl[AJG_COLOR_RG_EN],
                     ctrl[AJG_COLOR_LUT_EN], ctrl[AJG_COLOR_SET] ? "B" : "A");
  endfunction

  // ERROR TEXT
  // Window and source place of active pixel (x, y), and for a two-plane
  // format its luma sample and the chroma columns and rows it filters
  function automatic string pixel_place(const ref regfile_t regs, input int x, input int y);
    int rot = regs[AJG_REG_ROT/4][1:0];
    bit mirror = regs[AJG_REG_ROT/4][AJG_ROT_MIRROR];
    int fmt = regs[AJG_REG_FMT/4];
    int src_x = regs[AJG_REG_SRC_X/4], src_y = regs[AJG_REG_SRC_Y/4];
    int src_w = regs[AJG_REG_SRC_W/4], src_h = regs[AJG_REG_SRC_H/4];
    int u = x - int'(regs[AJG_REG_WIN_X/4]), v = y - int'(regs[AJG_REG_WIN_Y/4]);
    int sx, sy, i0, i1, jn, jf;
    int i_low = src_x / 2, i_high = (src_x + src_w - 1) / 2;
    int j_low = src_y / 2, j_high = (src_y + src_h - 1) / 2;
    bit [31:0] luma;
    bit [31:0] shift = 0;
    string text;

    if (u < 0 || v < 0 || u >= out_w(regs) || v >= out_h(regs)) return "outside the window";
    case (rot)
      0: begin sx = mirror ? src_w - 1 - u : u; sy = v; end
      1: begin sx = mirror ? src_w - 1 - v : v; sy = src_h - 1 - u; end
      2: begin sx = mirror ? u : src_w - 1 - u; sy = src_h - 1 - v; end
      default: begin sx = mirror ? v : src_w - 1 - v; sy = u; end
    endcase
    if (shift_enabled(regs) && band_shift.exists(band_of_line(regs, v))) begin
      shift = band_shift[band_of_line(regs, v)];
      src_x += shift_dx(shift);
      src_y += shift_dy(shift);
      i_low = src_x / 2;
      i_high = (src_x + src_w - 1) / 2;
      j_low = src_y / 2;
      j_high = (src_y + src_h - 1) / 2;
    end
    sx += src_x;
    sy += src_y;
    text = $sformatf("window (%0d, %0d) source (%0d, %0d)", u, v, sx, sy);
    if (ovl_inside(regs, u, v)) begin
      int ox, oy;
      bit [31:0] element;
      ovl_source(regs, u, v, ox, oy);
      element = ajg_overlay_read(ox, oy);
      text = $sformatf("%s, overlay (%0d, %0d) element 0x%08h alpha %0d", text, ox, oy, element,
                       ajg_overlay_alpha10(regs[AJG_REG_OVL_FMT/4], element));
    end
    if (shift_enabled(regs))
      text = $sformatf("%s in band %0d shifted by (%0d, %0d)", text, band_of_line(regs, v), shift_dx(shift),
                       shift_dy(shift));
    if (fmt != FMT_NV12 && fmt != FMT_P010) return text;

    i0 = sx / 2;
    i1 = (sx + 1) / 2;
    jn = sy / 2;
    jf = sy % 2 ? jn + 1 : jn - 1;
    if (i1 > i_high) i1 = i_high;
    if (jf < j_low) jf = j_low;
    if (jf > j_high) jf = j_high;
    luma = ajg_element_read(0, sx, sy);
    return $sformatf("%s, Y %0d, chroma i %0d and %0d, j %0d (near) and %0d (far)", text,
                     fmt == FMT_NV12 ? {luma[7:0], 2'b00} : luma[15:6], i0, i1, jn, jf);
  endfunction

  // The first wrong pixel of a pair, as components
  function automatic string pair_diff(const ref regfile_t regs, input int x, input int y, input bit [29:0] seen0,
                                      input bit [29:0] seen1, input bit [29:0] want0, input bit [29:0] want1);
    bit second = seen0 == want0;
    bit [29:0] seen = second ? seen1 : seen0;
    bit [29:0] want = second ? want1 : want0;
    return $sformatf("; pixel %0d at %s: seen RGB (%0d, %0d, %0d), expected (%0d, %0d, %0d)", second,
                     pixel_place(regs, x + second, y), seen[29:20], seen[19:10], seen[9:0], want[29:20],
                     want[19:10], want[9:0]);
  endfunction

endpackage
