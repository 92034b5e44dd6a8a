// Unit testbench of the color stages against the C reference model
module tb_clr;

  `include "ajg_defs.vh"
  `include "ajg_regmap.vh"

  parameter OVERLAY = 1;

  localparam int LATENCY = AJG_CLR_LAT;  // cvt_pix_valid to clr_pix_valid
  localparam int OVL_DELAY = AJG_TRD_LAT + AJG_CVT_LAT;  // tgen_de_ovl to cvt_pix_valid
  localparam int GAP = OVL_DELAY + LATENCY + 4;  // idle cycles around a settings change
  localparam int STAGES = 3;
  localparam int TABLES = 7;
  localparam int SETS = 2;
  localparam int COMBINATIONS = 8;  // stage enables
  localparam int SETTINGS = SETS * COMBINATIONS;
  localparam int ROUNDS = 3;  // visits of every configuration
  localparam int REPORT_LIMIT = 20;
  localparam int WAIT_LIMIT = 32;  // owed grant cycles before an access is given up
  localparam int BUSY_W = 32;
  localparam longint CYCLE_LIMIT = 400000;

  localparam int STAGE_DG = 0;
  localparam int STAGE_RG = 1;
  localparam int STAGE_LUT = 2;

  localparam int CODE_MAX = 1023;
  localparam int LIN_MAX = 65535;
  localparam int GAMMA_MAX = 4095;
  localparam int NODE_STEP = 256;  // 12-bit codes between 3D LUT nodes
  localparam int FRACTION_MASK = NODE_STEP - 1;
  localparam int LUT_MAX_NODE = AJG_LUT_NODES - 1;

  // BLEND
  localparam int ALPHA_MAX = 1023;
  localparam int PLANE_MAX = 255;
  localparam longint COVER_MAX = ALPHA_MAX * PLANE_MAX;
  localparam longint WEIGHT_FULL = 65536;
  localparam longint BLEND_K = 1079006293;

  // TABLE STYLES
  localparam int STYLE_RANDOM = 0;
  localparam int STYLE_SMOOTH = 1;  // gamma curves, or the identity LUT with noise
  localparam int STYLE_EDGE = 2;  // values on the next stage's points or node edges
  localparam int STYLE_IDENTITY = 3;

  // RESETS IN TRAFFIC
  localparam int RESET_NONE = 0;
  localparam int RESET_HOLD = 1;  // the table request stays high through the reset
  localparam int RESET_DROP = 2;  // the request drops in reset and returns after it

  import "DPI-C" function void ajg_model_table_write(
    int table_sel,
    int set,
    int index,
    int data,
    int data_b
  );
  import "DPI-C" function int ajg_model_table_read(
    int table_sel,
    int set,
    int index
  );
  import "DPI-C" function int ajg_model_table_read_b(
    int table_sel,
    int set,
    int index
  );
  import "DPI-C" function int ajg_color_degamma(
    int set,
    int comp,
    int code
  );
  import "DPI-C" function int ajg_color_regamma(
    int set,
    int comp,
    int linear
  );
  import "DPI-C" function int ajg_color_lut3d(
    int set,
    int r,
    int g,
    int b
  );
  import "DPI-C" function int ajg_color_pixel(
    int ctrl,
    int pixel
  );
  import "DPI-C" function int ajg_color_blend(
    int ctrl,
    int base,
    int overlay,
    int n
  );

  // DUT PORTS
  logic                       clk = 1'b0;
  logic                       rst_n = 1'b1;
  logic                       rst_tbl_n = 1'b1;
  logic                       cfg_dg_en = 1'b0;
  logic                       cfg_rg_en = 1'b0;
  logic                       cfg_lut_en = 1'b0;
  logic                       cfg_color_set = 1'b0;
  logic                       cfg_ovl_en = 1'b0;
  logic [              7:0]   cfg_ovl_alpha = '0;
  logic                       cfg_tbl_req = 1'b0;
  logic                       cfg_tbl_write = 1'b0;
  logic [  AJG_TBL_SEL_W-1:0] cfg_tbl_sel = '0;
  logic                       cfg_tbl_set = 1'b0;
  logic [AJG_TBL_INDEX_W-1:0] cfg_tbl_index = '0;
  logic [AJG_LUT_ENTRY_W-1:0] cfg_tbl_wdata = '0;
  logic                       clr_tbl_grant;
  logic [AJG_LUT_ENTRY_W-1:0] clr_tbl_rdata;
  logic                       cvt_pix_valid = 1'b0;
  logic                       cvt_pix_empty = 1'b0;
  logic [    AJG_COLOR_W-1:0] cvt_pix0 = '0;
  logic [    AJG_COLOR_W-1:0] cvt_pix1 = '0;
  logic [                1:0] tgen_de_ovl = '0;
  logic [    AJG_COLOR_W-1:0] cvt_ovl_pix0 = '0;
  logic [    AJG_COLOR_W-1:0] cvt_ovl_pix1 = '0;
  logic [    AJG_ALPHA_W-1:0] cvt_ovl_alpha0 = '0;
  logic [    AJG_ALPHA_W-1:0] cvt_ovl_alpha1 = '0;
  logic                       clr_pix_valid;
  logic                       clr_pix_empty;
  logic [    AJG_COLOR_W-1:0] clr_pix0;
  logic [    AJG_COLOR_W-1:0] clr_pix1;

  always #5 clk = ~clk;

  ajg_clr #(
      .OVERLAY(OVERLAY)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .rst_tbl_n    (rst_tbl_n),
      .cfg_dg_en    (cfg_dg_en),
      .cfg_rg_en    (cfg_rg_en),
      .cfg_lut_en   (cfg_lut_en),
      .cfg_color_set(cfg_color_set),
      .cfg_ovl_en   (cfg_ovl_en),
      .cfg_ovl_alpha(cfg_ovl_alpha),
      .cfg_tbl_req  (cfg_tbl_req),
      .cfg_tbl_write(cfg_tbl_write),
      .cfg_tbl_sel  (cfg_tbl_sel),
      .cfg_tbl_set  (cfg_tbl_set),
      .cfg_tbl_index(cfg_tbl_index),
      .cfg_tbl_wdata(cfg_tbl_wdata),
      .clr_tbl_grant(clr_tbl_grant),
      .clr_tbl_rdata(clr_tbl_rdata),
      .cvt_pix_valid(cvt_pix_valid),
      .cvt_pix_empty(cvt_pix_empty),
      .cvt_pix0     (cvt_pix0),
      .cvt_pix1     (cvt_pix1),
      .tgen_de_ovl  (tgen_de_ovl),
      .cvt_ovl_pix0 (cvt_ovl_pix0),
      .cvt_ovl_pix1 (cvt_ovl_pix1),
      .cvt_ovl_alpha0(cvt_ovl_alpha0),
      .cvt_ovl_alpha1(cvt_ovl_alpha1),
      .clr_pix_valid(clr_pix_valid),
      .clr_pix_empty(clr_pix_empty),
      .clr_pix0     (clr_pix0),
      .clr_pix1     (clr_pix1)
  );

  // RANDOM NUMBERS
  // A private xorshift generator gives the same traffic in every simulator.
  int unsigned rng_state;

  function automatic int unsigned rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic bit chance(int unsigned percent);
    return (rnd() % 100) < percent;
  endfunction

  function automatic int pick(int low, int high);
    return low + int'(rnd() % $unsigned(high - low + 1));
  endfunction

  // TABLE GEOMETRY
  function automatic int stage_of(int sel);
    if (sel <= int'(AJG_TBL_DG_B)) return STAGE_DG;
    if (sel <= int'(AJG_TBL_RG_B)) return STAGE_RG;
    return STAGE_LUT;
  endfunction

  function automatic int read_cycle(int stage);
    case (stage)
      STAGE_DG: return AJG_CLR_DG_READ;
      STAGE_RG: return AJG_CLR_RG_READ;
      default:  return AJG_CLR_LUT_READ;
    endcase
  endfunction

  function automatic int point_count(int sel);
    return (stage_of(sel) == STAGE_DG) ? AJG_DG_POINTS : AJG_RG_POINTS;
  endfunction

  function automatic int point_width(int sel);
    return (stage_of(sel) == STAGE_DG) ? AJG_DG_POINT_W : AJG_RG_POINT_W;
  endfunction

  function automatic int entry_count(int sel);
    if (sel == int'(AJG_TBL_LUT)) return AJG_LUT_NODES * AJG_LUT_NODES * AJG_LUT_NODES;
    return point_count(sel);
  endfunction

  // Input at which curve point p lies, from the interface specification
  // (Curves).
  function automatic int point_input(int p);
    int j;
    if (p < 32) return p;
    j = (p >> 4) - 1;
    return (p - 16 * j) << j;
  endfunction

  // Entry n of a table in the model's COLOR_INDEX layout, 3D LUT nodes in
  // the order of a .cube file.
  function automatic int entry_index(int sel, int n);
    if (sel != int'(AJG_TBL_LUT)) return n;
    return (n % AJG_LUT_NODES) << AJG_COLOR_INDEX_R_LSB |
        ((n / AJG_LUT_NODES) % AJG_LUT_NODES) << AJG_COLOR_INDEX_G_LSB |
        (n / (AJG_LUT_NODES * AJG_LUT_NODES)) << AJG_COLOR_INDEX_B_LSB;
  endfunction

  function automatic int node_r(int index);
    return (index >> AJG_COLOR_INDEX_R_LSB) & 31;
  endfunction

  function automatic int node_g(int index);
    return (index >> AJG_COLOR_INDEX_G_LSB) & 31;
  endfunction

  function automatic int node_b(int index);
    return (index >> AJG_COLOR_INDEX_B_LSB) & 31;
  endfunction

  // The port carries a 3D LUT node as {B, G, R} in 5 bits each.
  function automatic logic [AJG_TBL_INDEX_W-1:0] port_index(int sel, int index);
    if (sel == int'(AJG_TBL_LUT)) return {5'(node_b(index)), 5'(node_g(index)), 5'(node_r(index))};
    return AJG_TBL_INDEX_W'(index);
  endfunction

  function automatic string table_name(int sel);
    case (3'(sel))
      AJG_TBL_DG_R: return "degamma R";
      AJG_TBL_DG_G: return "degamma G";
      AJG_TBL_DG_B: return "degamma B";
      AJG_TBL_RG_R: return "regamma R";
      AJG_TBL_RG_G: return "regamma G";
      AJG_TBL_RG_B: return "regamma B";
      default:      return "3D LUT";
    endcase
  endfunction

  function automatic string index_name(int sel, int index);
    if (sel == int'(AJG_TBL_LUT)) return $sformatf("node (%0d, %0d, %0d)", node_r(index), node_g(index), node_b(index));
    return $sformatf("point %0d", index);
  endfunction

  // SETTINGS
  function automatic int ctrl_of(int setting);
    return (setting / COMBINATIONS) << AJG_COLOR_SET | (setting % COMBINATIONS);
  endfunction

  function automatic int setting_of(int ctrl);
    return ((ctrl >> AJG_COLOR_SET) & 1) * COMBINATIONS + (ctrl & (COMBINATIONS - 1));
  endfunction

  function automatic bit stage_on(int ctrl, int stage);
    return ctrl[stage];
  endfunction

  function automatic int set_of(int ctrl);
    return (ctrl >> AJG_COLOR_SET) & 1;
  endfunction

  // Strings are picked by if, because a conditional between literals of
  // different lengths pads the shorter one in some simulators.
  function automatic string on_off(bit on);
    if (on) return "on";
    return "off";
  endfunction

  function automatic string set_name(int set);
    if (set != 0) return "B";
    return "A";
  endfunction

  function automatic string ctrl_name(int ctrl);
    return $sformatf("COLOR_CTRL 0x%02h (set %s, degamma %s, regamma %s, 3D LUT %s)", ctrl, set_name(set_of(ctrl)),
                     on_off(stage_on(ctrl, STAGE_DG)), on_off(stage_on(ctrl, STAGE_RG)),
                     on_off(stage_on(ctrl, STAGE_LUT)));
  endfunction

  function automatic int current_ctrl();
    return int'(cfg_color_set) << AJG_COLOR_SET | int'(cfg_lut_en) << AJG_COLOR_LUT_EN |
        int'(cfg_rg_en) << AJG_COLOR_RG_EN | int'(cfg_dg_en) << AJG_COLOR_DG_EN;
  endfunction

  // TABLE CONTENTS
  int style[SETS][TABLES];

  function automatic int clamp(int value, int low, int high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  function automatic int degamma_value(int table_style, int p);
    real x;
    case (table_style)
      STYLE_IDENTITY: return point_input(p) << 6;
      STYLE_SMOOTH: begin
        x = real'(point_input(p)) / 1024.0;
        return clamp(int'(65536.0 * (x ** 2.2)) + pick(-64, 64), 0, (1 << AJG_DG_POINT_W) - 1);
      end
      STYLE_EDGE:
      case (pick(0, 9))
        0, 1, 2, 3: return point_input(pick(0, AJG_RG_POINTS - 1));
        4, 5: return clamp(point_input(pick(0, AJG_RG_POINTS - 1)) - 1, 0, LIN_MAX);
        6: return LIN_MAX;
        7: return 0;
        default: return int'(rnd() % (1 << AJG_DG_POINT_W));
      endcase
      default: return chance(75) ? pick(0, LIN_MAX) : int'(rnd() % (1 << AJG_DG_POINT_W));
    endcase
  endfunction

  function automatic int regamma_value(int table_style, int p);
    real x;
    case (table_style)
      STYLE_IDENTITY: return point_input(p) >> 4;
      STYLE_SMOOTH: begin
        x = real'(point_input(p)) / 65536.0;
        return clamp(int'(4096.0 * (x ** (1.0 / 2.2))) + pick(-8, 8), 0, (1 << AJG_RG_POINT_W) - 1);
      end
      STYLE_EDGE:
      case (pick(0, 19))
        0, 1, 2, 3, 4, 5, 6, 7: return NODE_STEP * pick(0, LUT_MAX_NODE + 1);
        8, 9, 10: return NODE_STEP * pick(1, LUT_MAX_NODE + 1) - 1;
        11, 12: return NODE_STEP * pick(0, LUT_MAX_NODE) + 1;
        13, 14: return GAMMA_MAX;
        15: return (1 << AJG_RG_POINT_W) - 1;
        default: return int'(rnd() % (1 << AJG_RG_POINT_W));
      endcase
      default: return chance(75) ? pick(0, GAMMA_MAX) : int'(rnd() % (1 << AJG_RG_POINT_W));
    endcase
  endfunction

  function automatic int lut_component(int table_style, int node);
    case (table_style)
      STYLE_IDENTITY: return NODE_STEP * node;
      STYLE_SMOOTH: return clamp(NODE_STEP * node + pick(-384, 384), 0, (1 << AJG_LUT_COMP_W) - 1);
      STYLE_EDGE:
      case (pick(0, 4))
        0: return 0;
        1: return GAMMA_MAX + 1;
        2: return (1 << AJG_LUT_COMP_W) - 1;
        3: return NODE_STEP * node;
        default: return pick(0, GAMMA_MAX);
      endcase
      default: return chance(75) ? pick(0, GAMMA_MAX + 1) : int'(rnd() % (1 << AJG_LUT_COMP_W));
    endcase
  endfunction

  // An entry in the port's layout: a curve point in the low bits, a 3D LUT
  // entry as {B, G, R}.
  function automatic logic [AJG_LUT_ENTRY_W-1:0] table_value(int table_style, int sel, int index);
    logic [AJG_LUT_COMP_W-1:0] r;
    logic [AJG_LUT_COMP_W-1:0] g;
    logic [AJG_LUT_COMP_W-1:0] b;
    case (stage_of(sel))
      STAGE_DG: return AJG_LUT_ENTRY_W'(degamma_value(table_style, index));
      STAGE_RG: return AJG_LUT_ENTRY_W'(regamma_value(table_style, index));
      default: begin
        r = AJG_LUT_COMP_W'(lut_component(table_style, node_r(index)));
        g = AJG_LUT_COMP_W'(lut_component(table_style, node_g(index)));
        b = AJG_LUT_COMP_W'(lut_component(table_style, node_b(index)));
        return {b, g, r};
      end
    endcase
  endfunction

  function automatic void model_write(int sel, int set, int index, logic [AJG_LUT_ENTRY_W-1:0] data);
    int r;
    int g;
    int b;
    if (sel == int'(AJG_TBL_LUT)) begin
      r = int'(data[0+:AJG_LUT_COMP_W]);
      g = int'(data[AJG_LUT_COMP_W+:AJG_LUT_COMP_W]);
      b = int'(data[2*AJG_LUT_COMP_W+:AJG_LUT_COMP_W]);
      ajg_model_table_write(sel, set, index, r << AJG_COLOR_DATA_R_LSB | g << AJG_COLOR_DATA_G_LSB, b);
    end else ajg_model_table_write(sel, set, index, int'(data[31:0]), 0);
  endfunction

  function automatic logic [AJG_LUT_ENTRY_W-1:0] model_entry(int sel, int set, int index);
    int data;
    data = ajg_model_table_read(sel, set, index);
    if (sel != int'(AJG_TBL_LUT)) return AJG_LUT_ENTRY_W'(data & ((1 << point_width(sel)) - 1));
    return {
      AJG_LUT_COMP_W'(ajg_model_table_read_b(sel, set, index)),
      AJG_LUT_COMP_W'(data >> AJG_COLOR_DATA_G_LSB),
      AJG_LUT_COMP_W'(data >> AJG_COLOR_DATA_R_LSB)
    };
  endfunction

  // Bits of clr_tbl_rdata that carry the entry.
  function automatic logic [AJG_LUT_ENTRY_W-1:0] entry_mask(int sel);
    if (sel == int'(AJG_TBL_LUT)) return '1;
    return AJG_LUT_ENTRY_W'((64'd1 << point_width(sel)) - 1);
  endfunction

  // PIXEL STIMULUS
  // Curve segment ends, with their neighbours.
  function automatic int corner_code();
    int code;
    if (chance(10)) return CODE_MAX;
    code = point_input(pick(0, AJG_DG_POINTS - 2)) + pick(-1, 1);
    return clamp(code, 0, CODE_MAX);
  endfunction

  // With the first two stages off a code c reaches the 3D LUT as 4 c, so
  // codes on a grid of 64 fall on node edges and equal remainders give equal
  // fractions.
  function automatic logic [AJG_COLOR_W-1:0] random_pixel();
    int r;
    int g;
    int b;
    int fraction;
    case (pick(0, 9))
      0, 1, 2, 3: return AJG_COLOR_W'(rnd());
      4, 5: begin
        r = corner_code();
        g = corner_code();
        b = corner_code();
      end
      6, 7: begin
        case (pick(0, 2))
          0: fraction = 0;
          1: fraction = 63;
          default: fraction = pick(0, 63);
        endcase
        r = 64 * pick(0, 15) + fraction;
        g = 64 * pick(0, 15) + (chance(70) ? fraction : pick(0, 63));
        b = 64 * pick(0, 15) + (chance(70) ? fraction : pick(0, 63));
      end
      8: begin
        r = pick(0, CODE_MAX);
        g = r;
        b = r;
      end
      default: begin
        r = chance(50) ? 0 : CODE_MAX;
        g = chance(50) ? 0 : CODE_MAX;
        b = chance(50) ? 0 : CODE_MAX;
      end
    endcase
    return {10'(r), 10'(g), 10'(b)};
  endfunction

  function automatic int component(logic [AJG_COLOR_W-1:0] pixel, int comp);
    return int'(pixel[20-10*comp+:10]);
  endfunction

  // 3D LUT input of one component, through the model's own stages.
  function automatic int lut_input(int ctrl, logic [AJG_COLOR_W-1:0] pixel, int comp);
    int linear;
    linear = stage_on(ctrl, STAGE_DG) ? ajg_color_degamma(set_of(ctrl), comp, component(pixel, comp)) :
        component(pixel, comp) << 6;
    return stage_on(ctrl, STAGE_RG) ? ajg_color_regamma(set_of(ctrl), comp, linear) : linear >> 4;
  endfunction

  string component_name[3] = '{"R", "G", "B"};

  // BLEND REFERENCE, from the interface specification (Blend)
  // The weight of a coverage n = a10 * PLANE_ALPHA on 0 to 65,536.
  function automatic longint weight_of(longint n);
    return (n * BLEND_K + (longint'(1) << 31)) >>> 32;
  endfunction

  // Every component of both layers through degamma, the blend in linear
  // light in the specification's own form, regamma and the 3D LUT, with the
  // model's curves and 3D LUT. The blend itself is checked against its exact
  // cases and against a double-precision blend.
  function automatic logic [AJG_COLOR_W-1:0] blend_pixel(int ctrl, logic [AJG_COLOR_W-1:0] base,
                                                        logic [AJG_COLOR_W-1:0] over, int alpha, int plane,
                                                        bit covered);
    int set;
    longint n;
    longint w;
    longint base_lin;
    longint over_lin;
    longint blended;
    real exact;
    int gamma[3];
    logic [AJG_COLOR_W-1:0] result;
    set = set_of(ctrl);
    n = covered ? longint'(alpha) * plane : 0;
    w = weight_of(n);
    for (int comp = 0; comp < 3; comp++) begin
      if (stage_on(ctrl, STAGE_DG)) begin
        base_lin = ajg_color_degamma(set, comp, component(base, comp));
        over_lin = ajg_color_degamma(set, comp, component(over, comp));
      end else begin
        base_lin = component(base, comp) << 6;
        over_lin = component(over, comp) << 6;
      end
      blended = (over_lin * w + base_lin * (WEIGHT_FULL - w) + WEIGHT_FULL / 2) >>> 16;
      if (w == 0 && blended != base_lin) fail($sformatf("reference: zero weight gives %0d, not the base %0d", blended, base_lin));
      if (w == WEIGHT_FULL && blended != over_lin)
        fail($sformatf("reference: full weight gives %0d, not the overlay %0d", blended, over_lin));
      if (covered) begin
        exact = real'(base_lin) + real'(over_lin - base_lin) * (real'(alpha) / ALPHA_MAX) * (real'(plane) / PLANE_MAX);
        if (exact - real'(blended) >= 1.0 || real'(blended) - exact >= 1.0)
          fail($sformatf("reference: blend %0d of %0d and %0d at alpha %0d, plane %0d is 1 LSB or more from %f",
                         blended, base_lin, over_lin, alpha, plane, exact));
      end
      gamma[comp] = stage_on(ctrl, STAGE_RG) ? ajg_color_regamma(set, comp, int'(blended)) : int'(blended >>> 4);
    end
    if (stage_on(ctrl, STAGE_LUT)) return AJG_COLOR_W'(ajg_color_lut3d(set, gamma[0], gamma[1], gamma[2]));
    for (int comp = 0; comp < 3; comp++) result[20-10*comp+:10] = 10'(clamp((gamma[comp] + 2) >> 2, 0, CODE_MAX));
    return result;
  endfunction

  // The weights of every coverage that a10 and PLANE_ALPHA can make: 65536 n
  // / (1023 * 255) rounded to nearest, halves up, 0 at n = 0 and 65,536 at
  // full alpha.
  task automatic check_weights();
    longint n;
    longint w;
    longint rounded;
    int wrong;
    wrong = 0;
    for (int alpha = 0; alpha <= ALPHA_MAX; alpha++)
      for (int plane = 0; plane <= PLANE_MAX; plane++) begin
        n = longint'(alpha) * plane;
        w = weight_of(n);
        rounded = (2 * WEIGHT_FULL * n + COVER_MAX) / (2 * COVER_MAX);
        if (w != rounded) begin
          wrong++;
          fail($sformatf("weight of alpha %0d, plane %0d: %0d, rounded %0d", alpha, plane, w, rounded));
        end
      end
    if (weight_of(0) != 0 || weight_of(COVER_MAX) != WEIGHT_FULL) fail("weights at no and full coverage are not exact");
    weights_checked = (ALPHA_MAX + 1) * (PLANE_MAX + 1);
    $display("weights: %0d coverages checked, %0d wrong", weights_checked, wrong);
  endtask

  function automatic string stage_trace(int ctrl, logic [AJG_COLOR_W-1:0] pixel);
    string text;
    int linear;
    int gamma[3];
    text = "model:";
    for (int comp = 0; comp < 3; comp++) begin
      linear = stage_on(ctrl, STAGE_DG) ? ajg_color_degamma(set_of(ctrl), comp, component(pixel, comp)) :
          component(pixel, comp) << 6;
      gamma[comp] = lut_input(ctrl, pixel, comp);
      text = {
        text,
        $sformatf(" %s code %0d linear %0d gamma %0d", component_name[comp], component(pixel, comp), linear, gamma[comp])
      };
    end
    if (stage_on(ctrl, STAGE_LUT))
      text = {text, $sformatf(" 3D LUT 0x%08h", ajg_color_lut3d(set_of(ctrl), gamma[0], gamma[1], gamma[2]))};
    return text;
  endfunction

  // SCOREBOARD STATE
  typedef struct {
    bit                     valid;
    bit                     empty;
    logic [AJG_COLOR_W-1:0] pixel[2];
    logic [AJG_COLOR_W-1:0] over[2];
    int                     alpha[2];
    bit                     covered[2];    // as the unit takes it in cycle 0
    int                     plane;
    longint                 weight[2];
    logic [AJG_COLOR_W-1:0] expected[2];
    int                     ctrl;
    bit                     identity;
    longint                 cycle;         // edge at which the DUT took the input
  } pair_t;

  // One slot of the display, drawn OVL_DELAY cycles before its pair reaches
  // the unit, because the rectangle flags come with the DE.
  typedef struct {
    bit                     valid;
    bit                     empty;
    logic [AJG_COLOR_W-1:0] pixel[2];
    logic [AJG_COLOR_W-1:0] over[2];
    logic [AJG_ALPHA_W-1:0] alpha[2];
    logic [1:0]             de_ovl;
  } slot_t;

  typedef struct {
    bit                         write;
    int                         sel;
    int                         set;
    int                         index;   // model layout
    logic [AJG_LUT_ENTRY_W-1:0] data;    // port layout
    longint                     start;   // first cycle with the request high
    bit                         waited;  // met a read cycle of its stage
  } access_t;

  pair_t pipe[$];  // one entry per edge, oldest first
  longint cycle = 0;
  int unsigned seed;
  int failures = 0;
  int grant_failures = 0;
  int pixel_failures = 0;
  int read_failures = 0;
  string first_grant_case = "";
  string first_read_case = "";
  string first_case[SETTINGS];
  int checked[SETTINGS];
  int identity_checked[COMBINATIONS];
  int pixels = 0;
  int empty_pairs = 0;
  int dropped = 0;  // pairs in flight when a reset came
  int resets = 0;
  int segments = 0;
  int node_edges = 0;  // 3D LUT inputs on a node edge, LUT on
  int top_codes = 0;  // 3D LUT inputs of 4095, LUT on
  int two_ties = 0;  // two equal fractions, LUT on
  int three_ties = 0;  // three equal fractions, LUT on
  int segment_edges = 0;  // codes on a degamma segment start, degamma on

  // BLEND STATE
  slot_t ahead[$];  // slots whose DE has passed, oldest first
  logic [1:0] de_ovl_q[OVL_DELAY];  // the unit's view of the flags, entry 0 newest
  int weights_checked = 0;
  int model_failures = 0;
  int outside_pixels = 0;  // flag low, or OVL_EN clear
  int ignored_flags = 0;  // flag high with OVL_EN clear, or without the overlay
  int zero_inside = 0;  // inside with a zero weight
  int full_inside = 0;  // weight 65,536
  int partial_inside[2];  // 0 < weight < 65,536, by degamma off and on

  // TABLE PORT STATE
  access_t queue[$];
  access_t current;
  bit active = 1'b0;
  bit read_due = 1'b0;
  access_t read_access;
  logic [AJG_LUT_ENTRY_W-1:0] read_expect;
  int access_gap = 0;  // idle cycles after the one that follows a grant
  bit request_done = 1'b0;
  int missed = 0;  // cycles the current access was owed a grant
  logic [BUSY_W-1:0] busy[STAGES];  // bit i: a read cycle of the stage i cycles ahead
  int granted[STAGES];
  int waited[STAGES];
  int reads_checked[STAGES];
  int writes_in_use = 0;  // to a stage that is off in a set in use
  int after_reset_accesses = 0;  // presented by the first cycle after a reset, granted after it
  int grants_in_reset = 0;  // before the table reset
  longint release_cycle = -1;

  // RESET STATE
  int reset_left = 0;  // reset cycles still to come
  int reset_edges = 0;  // edges seen in reset
  bit table_reset_taken = 1'b0;  // rst_tbl_n low at the last edge
  bit hold_in_reset = 1'b0;  // the request stays up through the reset
  bit force_access = 1'b0;  // start an access now, whatever the gap
  bit force_after_release = 1'b0;  // start one in the first cycle after the reset
  int requests_in_reset = 0;

  // KNOBS
  bit traffic = 1'b0;
  bit table_traffic = 1'b0;
  bit segment_identity = 1'b0;
  int frozen_set = -1;  // no random writes to this set
  int unsigned p_valid = 100;
  int unsigned p_empty = 5;
  int unsigned p_access = 30;
  int max_line = 32;
  int max_gap = 8;
  int unsigned p_inside = 50;
  int line_left = 0;
  int line_gap = 0;

  function automatic void fail(input string text);
    failures++;
    if (failures <= REPORT_LIMIT) $error("cycle %0d: %s", cycle, text);
  endfunction

  // TABLE ACCESSES
  // A random access that cfg would present under the current settings: any
  // table of the set not in use, and the tables of stages that are off in
  // the set in use. Half of them go to a stage that is on, so they meet its
  // read cycles.
  function automatic void random_access(output access_t access);
    int ctrl;
    int choices[$];
    int busy_choices[$];
    int choice;
    ctrl = current_ctrl();
    for (int set = 0; set < SETS; set++)
      for (int sel = 0; sel < TABLES; sel++)
        if (set != set_of(ctrl) || !stage_on(ctrl, stage_of(sel))) begin
          choices.push_back(set * TABLES + sel);
          if (stage_on(ctrl, stage_of(sel))) busy_choices.push_back(set * TABLES + sel);
        end
    if (busy_choices.size() > 0 && chance(50)) choice = busy_choices[pick(0, busy_choices.size() - 1)];
    else choice = choices[pick(0, choices.size() - 1)];
    access.set = choice / TABLES;
    access.sel = choice % TABLES;
    access.index = entry_index(access.sel, pick(0, entry_count(access.sel) - 1));
    access.write = chance(50) && access.set != frozen_set;
    access.data = table_value(style[access.set][access.sel], access.sel, access.index);
    access.waited = 1'b0;
  endfunction

  function automatic void push_load(int set, int table_style[TABLES]);
    access_t access;
    for (int sel = 0; sel < TABLES; sel++) begin
      style[set][sel] = table_style[sel];
      for (int n = 0; n < entry_count(sel); n++) begin
        access.write = 1'b1;
        access.sel = sel;
        access.set = set;
        access.index = entry_index(sel, n);
        access.data = table_value(table_style[sel], sel, access.index);
        access.waited = 1'b0;
        queue.push_back(access);
      end
    end
  endfunction

  // Reads of every entry of both sets, legal only while every stage is off.
  function automatic void push_readback();
    access_t access;
    for (int set = 0; set < SETS; set++)
      for (int sel = 0; sel < TABLES; sel++)
        for (int n = 0; n < entry_count(sel); n++) begin
          access.write = 1'b0;
          access.set = set;
          access.sel = sel;
          access.index = entry_index(sel, n);
          access.data = '0;
          access.waited = 1'b0;
          queue.push_back(access);
        end
  endfunction

  function automatic string access_name(access_t access);
    string kind;
    kind = "read";
    if (access.write) kind = "write";
    return $sformatf("%s of %s set %s %s", kind, table_name(access.sel), set_name(access.set),
                     index_name(access.sel, access.index));
  endfunction

  // CHECK OF ONE OUTPUT EDGE
  task automatic check_pair(input pair_t due);
    logic [AJG_COLOR_W-1:0] seen[2];
    int setting;
    string text;
    seen[0] = clr_pix0;
    seen[1] = clr_pix1;

    if (!due.valid) begin
      if (clr_pix_valid !== 1'b0)
        fail($sformatf("clr_pix_valid %b with no pair taken %0d cycles before", clr_pix_valid, LATENCY));
      return;
    end
    if (clr_pix_valid !== 1'b1) begin
      fail($sformatf("pair taken in cycle %0d: clr_pix_valid %b %0d cycles later", due.cycle, clr_pix_valid, LATENCY));
      return;
    end
    if (clr_pix_empty !== due.empty)
      fail($sformatf("pair taken in cycle %0d: clr_pix_empty %b, cvt_pix_empty was %b", due.cycle, clr_pix_empty,
                     due.empty));
    if (due.empty) begin
      empty_pairs++;
      return;
    end

    setting = setting_of(due.ctrl);
    for (int lane = 0; lane < 2; lane++) begin
      if (seen[lane] !== due.expected[lane]) begin
        pixel_failures++;
        text = $sformatf("seed %0d, %s: output cycle %0d, lane %0d, input 0x%08h, expected 0x%08h, seen 0x%08h; %s",
                         seed, ctrl_name(due.ctrl), cycle, lane, due.pixel[lane], due.expected[lane], seen[lane],
                         stage_trace(due.ctrl, due.pixel[lane]));
        if (due.weight[lane] != 0)
          text = {
            text,
            $sformatf("; overlay 0x%08h, alpha %0d, plane alpha %0d, weight %0d", due.over[lane], due.alpha[lane],
                      due.plane, due.weight[lane])
          };
        if (first_case[setting] == "") first_case[setting] = text;
        fail(text);
      end
      // Identity tables pass every pixel that the overlay leaves alone.
      if (due.identity && due.weight[lane] == 0 && seen[lane] !== due.pixel[lane])
        fail($sformatf("seed %0d, identity tables, %s: lane %0d, input 0x%08h, seen 0x%08h", seed, ctrl_name(due.ctrl),
                       lane, due.pixel[lane], seen[lane]));
      if (due.weight[lane] == 0) count_corners(due.ctrl, due.pixel[lane]);
      count_blend(due, lane);
      checked[setting]++;
      if (due.identity) identity_checked[due.ctrl%COMBINATIONS]++;
      pixels++;
    end
  endtask

  function automatic void count_blend(pair_t due, int lane);
    if (!due.covered[lane]) outside_pixels++;
    else if (due.weight[lane] == 0) zero_inside++;
    else if (due.weight[lane] == WEIGHT_FULL) full_inside++;
    else partial_inside[stage_on(due.ctrl, STAGE_DG)]++;
  endfunction

  function automatic void count_corners(int ctrl, logic [AJG_COLOR_W-1:0] pixel);
    int gamma[3];
    int fraction[3];
    int code;
    int k;
    if (stage_on(ctrl, STAGE_DG))
      for (int comp = 0; comp < 3; comp++) begin
        code = component(pixel, comp);
        k = 0;
        for (int rest = code >> 5; rest > 0; rest >>= 1) k++;
        if (code >= 32 && (code & ((1 << k) - 1)) == 0) begin
          segment_edges++;
          break;
        end
      end
    if (!stage_on(ctrl, STAGE_LUT)) return;
    for (int comp = 0; comp < 3; comp++) begin
      gamma[comp] = lut_input(ctrl, pixel, comp);
      fraction[comp] = gamma[comp] & FRACTION_MASK;
    end
    if (fraction[0] == 0 || fraction[1] == 0 || fraction[2] == 0) node_edges++;
    if (gamma[0] == GAMMA_MAX || gamma[1] == GAMMA_MAX || gamma[2] == GAMMA_MAX) top_codes++;
    if (fraction[0] == fraction[1] && fraction[1] == fraction[2]) three_ties++;
    else if (fraction[0] == fraction[1] || fraction[1] == fraction[2] || fraction[0] == fraction[2]) two_ties++;
  endfunction

  // CHECK OF THE TABLE PORT
  // A grant is owed exactly in a cycle with the request high, out of reset
  // and past the first cycle after it, that is not a read cycle of the stage
  // of the requested table. In reset the unit may still grant until an edge
  // has taken the table reset, and a write granted then reaches the RAMs.
  task automatic check_port(input bit reset_low);
    bit req;
    bit owed;
    int stage;
    string text;
    req   = cfg_tbl_req === 1'b1;
    stage = stage_of(int'(cfg_tbl_sel));
    owed  = !reset_low && cycle != release_cycle && req && !busy[stage][0];

    if (read_due) begin
      read_due = 1'b0;
      if (!reset_low) begin
        reads_checked[stage_of(read_access.sel)]++;
        if ((clr_tbl_rdata & entry_mask(read_access.sel)) !== read_expect) begin
          read_failures++;
          text = $sformatf("seed %0d, %s granted in cycle %0d: clr_tbl_rdata 0x%010h, model 0x%010h", seed,
                           access_name(read_access), cycle - 1, clr_tbl_rdata & entry_mask(read_access.sel),
                           read_expect);
          if (first_read_case == "") first_read_case = text;
          fail(text);
        end
      end
    end

    if (reset_low) begin
      if (clr_tbl_grant !== 1'b0 && table_reset_taken) begin
        grant_failures++;
        text = $sformatf("seed %0d: clr_tbl_grant %b after the table reset", seed, clr_tbl_grant);
        if (first_grant_case == "") first_grant_case = text;
        fail(text);
      end
    end else if (clr_tbl_grant !== owed) begin
      grant_failures++;
      text = $sformatf("seed %0d, %s: clr_tbl_grant %b, expected %b, cfg_tbl_req %b", seed, ctrl_name(current_ctrl()),
                       clr_tbl_grant, owed, req);
      if (active) text = {text, $sformatf(", %s presented since cycle %0d", access_name(current), current.start)};
      if (reset_low) text = {text, ", in reset"};
      else if (cycle == release_cycle) text = {text, ", in the first cycle after reset"};
      else if (busy[stage][0]) text = {text, ", in a read cycle of its stage"};
      if (first_grant_case == "") first_grant_case = text;
      fail(text);
    end

    if (!active) return;
    if (req && !reset_low && busy[stage][0]) current.waited = 1'b1;
    if (req && reset_low) requests_in_reset++;
    // A grant in reset does not end the access, because the register block
    // is in reset as well and presents the access again after it.
    if (req && reset_low && clr_tbl_grant === 1'b1) begin
      if (current.write) model_write(current.sel, current.set, current.index, current.data);
      grants_in_reset++;
    end
    if (req && !reset_low && clr_tbl_grant === 1'b1) begin
      granted[stage]++;
      if (current.waited) waited[stage]++;
      if (current.start <= release_cycle && cycle > release_cycle) after_reset_accesses++;
      if (current.write) begin
        model_write(current.sel, current.set, current.index, current.data);
        if (current.set == set_of(current_ctrl()) && current_ctrl() % COMBINATIONS != 0) writes_in_use++;
      end else begin
        read_due = 1'b1;
        read_access = current;
        read_expect = model_entry(current.sel, current.set, current.index);
      end
      active = 1'b0;
      request_done = 1'b1;
      access_gap = (queue.size() > 0) ? 0 : pick(0, 4);
    end else if (owed) begin
      missed++;
      if (missed > WAIT_LIMIT) begin
        fail($sformatf("seed %0d, %s: no grant in %0d owed cycles, access given up", seed, access_name(current),
                       WAIT_LIMIT));
        active = 1'b0;
        request_done = 1'b1;
      end
    end
  endtask

  // Pixels are read in their stage's read cycle, and a reset ends every
  // read still to come.
  function automatic void track_reads(bit reset_low, bit valid);
    for (int stage = 0; stage < STAGES; stage++) begin
      if (reset_low) busy[stage] = '0;
      else if (valid && stage_on(current_ctrl(), stage)) busy[stage][read_cycle(stage)] = 1'b1;
      busy[stage] = busy[stage] >> 1;
    end
  endfunction

  // DRIVERS
  // Alphas as the formats widen them, and the extremes.
  function automatic logic [AJG_ALPHA_W-1:0] random_alpha();
    logic [7:0] alpha8;
    logic [1:0] alpha2;
    case (pick(0, 11))
      0: return '0;
      1: return '1;
      2: return AJG_ALPHA_W'(pick(1, 3));
      3: return AJG_ALPHA_W'(ALPHA_MAX - pick(1, 3));
      4, 5: begin
        alpha8 = 8'(rnd());
        return {alpha8, alpha8[7:6]};
      end
      6: begin
        alpha2 = 2'(rnd());
        return {5{alpha2}};
      end
      default: return AJG_ALPHA_W'(rnd());
    endcase
  endfunction

  task automatic drive_pixels();
    bit valid;
    slot_t slot;
    slot_t due;
    valid = 1'b0;
    if (traffic) begin
      if (line_left > 0) begin
        valid = chance(p_valid);
        line_left--;
      end else if (line_gap > 0) line_gap--;
      else begin
        line_left = pick(1, max_line);
        line_gap = chance(30) ? 1 : pick(1, max_gap);
        valid = chance(p_valid);
        line_left--;
      end
    end
    slot.valid = valid;
    slot.empty = valid && chance(p_empty);
    slot.de_ovl = '0;
    for (int lane = 0; lane < 2; lane++) begin
      slot.pixel[lane] = random_pixel();
      slot.over[lane] = random_pixel();
      slot.alpha[lane] = random_alpha();
      if (valid) slot.de_ovl[lane] = chance(p_inside);
    end
    tgen_de_ovl <= slot.de_ovl;
    ahead.push_back(slot);
    due.valid = 1'b0;
    due.empty = 1'b0;
    for (int lane = 0; lane < 2; lane++) begin
      due.pixel[lane] = random_pixel();
      due.over[lane] = random_pixel();
      due.alpha[lane] = random_alpha();
    end
    if (ahead.size() > OVL_DELAY) due = ahead.pop_front();
    cvt_pix_valid <= due.valid;
    cvt_pix_empty <= due.empty;
    cvt_pix0 <= due.pixel[0];
    cvt_pix1 <= due.pixel[1];
    cvt_ovl_pix0 <= due.over[0];
    cvt_ovl_pix1 <= due.over[1];
    cvt_ovl_alpha0 <= due.alpha[0];
    cvt_ovl_alpha1 <= due.alpha[1];
  endtask

  // The request drops in the cycle after its grant. Between accesses the
  // other request fields carry noise.
  task automatic drive_port(input bit reset_next);
    if (request_done) request_done = 1'b0;
    else if (!active) begin
      if (access_gap > 0 && !force_access) access_gap--;
      else if (table_traffic && queue.size() > 0) begin
        current = queue.pop_front();
        active  = 1'b1;
      end else if (table_traffic && chance(p_access) || force_access) begin
        random_access(current);
        active = 1'b1;
      end
      if (active) begin
        current.start = cycle + 1;
        current.waited = 1'b0;
        missed = 0;
      end
    end
    if (active) force_access = 1'b0;

    cfg_tbl_req <= active && (!reset_next || hold_in_reset);
    if (active) begin
      cfg_tbl_write <= current.write;
      cfg_tbl_sel <= AJG_TBL_SEL_W'(current.sel);
      cfg_tbl_set <= current.set[0];
      cfg_tbl_index <= port_index(current.sel, current.index);
      cfg_tbl_wdata <= current.write ? current.data : AJG_LUT_ENTRY_W'({rnd(), rnd()});
    end else begin
      cfg_tbl_write <= rnd() % 2 == 0;
      cfg_tbl_sel <= AJG_TBL_SEL_W'(rnd());
      cfg_tbl_set <= rnd() % 2 == 0;
      cfg_tbl_index <= AJG_TBL_INDEX_W'(rnd());
      cfg_tbl_wdata <= AJG_LUT_ENTRY_W'({rnd(), rnd()});
    end
  endtask

  // MONITOR AND DRIVER
  always @(posedge clk) begin : step
    pair_t now;
    bit reset_low;
    bit releasing;
    int ctrl;
    cycle++;
    reset_low = !rst_n;
    ctrl = current_ctrl();

    // pixel scoreboard
    now.valid = !reset_low && cvt_pix_valid === 1'b1;
    now.empty = cvt_pix_empty;
    now.pixel[0] = cvt_pix0;
    now.pixel[1] = cvt_pix1;
    now.over[0] = cvt_ovl_pix0;
    now.over[1] = cvt_ovl_pix1;
    now.alpha[0] = int'(cvt_ovl_alpha0);
    now.alpha[1] = int'(cvt_ovl_alpha1);
    now.plane = int'(cfg_ovl_alpha);
    now.ctrl = ctrl;
    now.identity = segment_identity;
    now.cycle = cycle;
    for (int lane = 0; lane < 2; lane++) begin
      now.covered[lane] = OVERLAY != 0 && cfg_ovl_en && de_ovl_q[OVL_DELAY-1][lane];
      now.weight[lane] = 0;
    end
    if (now.valid && !now.empty)
      for (int lane = 0; lane < 2; lane++) begin
        int model;
        longint n;
        n = now.covered[lane] ? longint'(now.alpha[lane]) * now.plane : 0;
        now.weight[lane] = weight_of(n);
        now.expected[lane] = blend_pixel(ctrl, now.pixel[lane], now.over[lane], now.alpha[lane], now.plane,
                                         now.covered[lane]);
        if (de_ovl_q[OVL_DELAY-1][lane] && !now.covered[lane]) ignored_flags++;
        model = ajg_color_blend(ctrl, int'(now.pixel[lane]), int'(now.over[lane]), int'(n));
        if (AJG_COLOR_W'(model) !== now.expected[lane]) begin
          model_failures++;
          fail($sformatf("seed %0d, %s: the model blends 0x%08h over 0x%08h at coverage %0d to 0x%08h, the reference to 0x%08h",
                         seed, ctrl_name(ctrl), now.over[lane], now.pixel[lane], n, model, now.expected[lane]));
        end
        if (n == 0 && now.expected[lane] !== AJG_COLOR_W'(ajg_color_pixel(ctrl, int'(now.pixel[lane]))))
          fail($sformatf("seed %0d, %s: a transparent overlay changes 0x%08h", seed, ctrl_name(ctrl), now.pixel[lane]));
      end

    // The rectangle flags wait OVL_DELAY cycles in the unit, and a reset
    // clears the ones in flight.
    for (int i = OVL_DELAY - 1; i > 0; i--) de_ovl_q[i] = reset_low ? 2'b00 : de_ovl_q[i-1];
    de_ovl_q[0] = reset_low ? 2'b00 : tgen_de_ovl;

    // Reset empties the pipeline, so every pair in flight is lost.
    if (reset_low)
      foreach (pipe[i])
        if (pipe[i].valid) begin
          pipe[i].valid = 1'b0;
          dropped++;
        end
    // A simulator that draws random start values may start with the reset
    // already low and no falling edge, so the registers are reset only at
    // the first clock edge and the checks below start at the second.
    pipe.push_back(now);
    if (pipe.size() > LATENCY) check_pair(pipe.pop_front());
    else if (cycle > 1 && clr_pix_valid !== 1'b0)
      fail($sformatf("clr_pix_valid %b in the first %0d cycles", clr_pix_valid, LATENCY));
    if (cycle > 1 && reset_low && clr_pix_valid !== 1'b0) fail($sformatf("clr_pix_valid %b in reset", clr_pix_valid));

    // table port
    check_port(reset_low);
    track_reads(reset_low, now.valid);
    table_reset_taken = rst_tbl_n === 1'b0;

    // Table reset as the reset synchronizer gives it: low from the second
    // edge in reset, and released with the reset.
    reset_edges = reset_low ? reset_edges + 1 : 0;
    if (reset_edges == 2) rst_tbl_n <= 1'b0;

    // reset release, synchronous as from the reset synchronizer
    releasing = 1'b0;
    if (reset_low && reset_left > 0) begin
      reset_left--;
      if (reset_left == 0) begin
        rst_n <= 1'b1;
        rst_tbl_n <= 1'b1;
        releasing = 1'b1;
        release_cycle = cycle + 1;
        force_access = force_after_release;
        force_after_release = 1'b0;
      end
    end

    drive_pixels();
    drive_port(reset_low && !releasing);

    if (cycle > CYCLE_LIMIT) begin
      fail($sformatf("time-out after %0d cycles", cycle));
      report();
      $finish;
    end
  end

  // SEQUENCE
  task automatic wait_port_idle();
    table_traffic = 1'b0;
    while (active || read_due) @(negedge clk);
  endtask

  // Settings change only with the pipeline empty and the port idle, as the
  // active copy does between frames.
  task automatic run_segment(input int ctrl, input int cycles, input bit identity, input int reset_mode,
                             input bit drain);
    int n;
    int reset_at;
    wait_port_idle();
    cfg_dg_en = stage_on(ctrl, STAGE_DG);
    cfg_rg_en = stage_on(ctrl, STAGE_RG);
    cfg_lut_en = stage_on(ctrl, STAGE_LUT);
    cfg_color_set = set_of(ctrl) != 0;
    cfg_ovl_en = chance(85);
    case (pick(0, 5))
      0: cfg_ovl_alpha = '0;
      1, 2: cfg_ovl_alpha = '1;
      3: cfg_ovl_alpha = 8'(chance(50) ? 1 : PLANE_MAX - 1);
      default: cfg_ovl_alpha = 8'(rnd());
    endcase
    case (pick(0, 4))
      0: p_inside = 0;
      1: p_inside = 100;
      default: p_inside = pick(20, 80);
    endcase
    segment_identity = identity;
    p_valid = chance(30) ? 100 : pick(40, 100);
    p_empty = pick(0, 10);
    p_access = pick(10, 60);
    max_line = chance(20) ? 200 : pick(1, 48);
    max_gap = pick(1, 12);
    if (drain) begin
      p_valid  = pick(30, 70);
      max_line = pick(1, 16);
    end
    line_left = 0;
    line_gap = 0;
    reset_at = pick(LATENCY + 2, cycles - LATENCY - 8);
    repeat (2) @(negedge clk);

    traffic = 1'b1;
    table_traffic = 1'b1;
    n = 0;
    while (n < cycles || drain && (queue.size() > 0 || active)) begin
      if (reset_mode != RESET_NONE && n == reset_at) begin
        hold_in_reset = reset_mode == RESET_HOLD;
        force_access = hold_in_reset;
        force_after_release = 1'b1;
        reset_left = pick(3, 6);
        rst_n = 1'b0;
        resets++;
      end
      @(negedge clk);
      n++;
    end
    traffic = 1'b0;
    wait_port_idle();
    repeat (GAP) @(negedge clk);
    segment_identity = 1'b0;
    segments++;
  endtask

  function automatic void random_styles(output int table_style[TABLES]);
    for (int sel = 0; sel < TABLES; sel++) table_style[sel] = pick(STYLE_RANDOM, STYLE_EDGE);
  endfunction

  task automatic report();
    for (int setting = 0; setting < SETTINGS; setting++)
      if (first_case[setting] != "") $display("FIRST WRONG OUTPUT %s", first_case[setting]);
    if (first_grant_case != "") $display("FIRST WRONG GRANT %s", first_grant_case);
    if (first_read_case != "") $display("FIRST WRONG READ %s", first_read_case);
    $display("seed %0d: %0d pixels checked, %0d empty pairs, %0d segments, %0d resets with %0d pairs in flight", seed,
             pixels, empty_pairs, segments, resets, dropped);
    $display("table port (degamma/regamma/3D LUT): %0d/%0d/%0d grants, %0d/%0d/%0d waited, %0d/%0d/%0d reads checked",
             granted[STAGE_DG], granted[STAGE_RG], granted[STAGE_LUT], waited[STAGE_DG], waited[STAGE_RG],
             waited[STAGE_LUT], reads_checked[STAGE_DG], reads_checked[STAGE_RG], reads_checked[STAGE_LUT]);
    $display("table port: %0d writes to the set in use, %0d request cycles in reset, %0d grants in reset, %0d grants right after a reset",
             writes_in_use, requests_in_reset, grants_in_reset, after_reset_accesses);
    $display("corners: %0d segment starts, %0d node edges, %0d inputs of 4095, %0d two-way and %0d three-way ties",
             segment_edges, node_edges, top_codes, two_ties, three_ties);
    $display("blend: %0d pixels outside, %0d flags ignored, %0d inside at weight 0, %0d at full weight, %0d/%0d blended with degamma off/on",
             outside_pixels, ignored_flags, zero_inside, full_inside, partial_inside[0], partial_inside[1]);
    $display("mismatches: %0d pixels, %0d grants, %0d reads, %0d model blends", pixel_failures, grant_failures,
             read_failures, model_failures);
    if (failures == 0) $display("PASS");
    else $display("FAIL: %0d errors", failures);
  endtask

  initial begin
    int order[$];
    int reset_segment[2];
    int reset_mode;
    int table_style[TABLES];
    int identity_style[TABLES];
    int combinations[$];

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = seed * 32'h2545f491 + 32'h6b43a9b5;
    if (rng_state == 0) rng_state = 1;
    for (int setting = 0; setting < SETTINGS; setting++) begin
      checked[setting] = 0;
      first_case[setting] = "";
    end
    for (int e = 0; e < COMBINATIONS; e++) identity_checked[e] = 0;
    for (int stage = 0; stage < STAGES; stage++) begin
      busy[stage] = '0;
      granted[stage] = 0;
      waited[stage] = 0;
      reads_checked[stage] = 0;
    end
    for (int sel = 0; sel < TABLES; sel++) identity_style[sel] = STYLE_IDENTITY;
    for (int i = 0; i < OVL_DELAY; i++) de_ovl_q[i] = 2'b00;
    partial_inside[0] = 0;
    partial_inside[1] = 0;
    check_weights();

    #2 rst_n = 1'b0;
    reset_left = 4;
    wait (rst_n === 1'b1);
    repeat (2) @(negedge clk);

    // Both sets loaded and sampled with every stage off, because the RAMs
    // start unknown.
    random_styles(table_style);
    push_load(0, table_style);
    random_styles(table_style);
    push_load(1, table_style);
    push_readback();
    run_segment(pick(0, 1) << AJG_COLOR_SET, 100, 1'b0, RESET_NONE, 1'b1);

    // every configuration in a random order each round, one with a reset
    for (int round = 0; round < ROUNDS; round++)
      for (int setting = 0; setting < SETTINGS; setting++) order.insert(pick(0, order.size()), setting);
    do begin
      reset_segment[0] = pick(0, order.size() - 1);
      reset_segment[1] = pick(0, order.size() - 1);
    end while (order[reset_segment[0]] % COMBINATIONS == 0 || order[reset_segment[1]] % COMBINATIONS == 0 ||
               reset_segment[0] == reset_segment[1]);
    foreach (order[i]) begin
      reset_mode = RESET_NONE;
      if (i == reset_segment[0]) reset_mode = RESET_HOLD;
      if (i == reset_segment[1]) reset_mode = RESET_DROP;
      run_segment(ctrl_of(order[i]), pick(150, 400), 1'b0, reset_mode, 1'b0);
      if (reset_mode != RESET_NONE) begin
        push_readback();
        run_segment(pick(0, 1) << AJG_COLOR_SET, 50, 1'b0, RESET_NONE, 1'b1);
      end
    end

    // Set B takes the identity tables while set A runs every stage, and
    // then every combination on set B must pass the input through.
    push_load(1, identity_style);
    run_segment(ctrl_of(COMBINATIONS - 1), 100, 1'b0, RESET_NONE, 1'b1);
    frozen_set = 1;
    for (int e = 0; e < COMBINATIONS; e++) combinations.insert(pick(0, combinations.size()), e);
    foreach (combinations[i]) run_segment(ctrl_of(COMBINATIONS + combinations[i]), pick(150, 300), 1'b1, RESET_NONE,
                                                 1'b0);
    frozen_set = -1;

    for (int setting = 0; setting < SETTINGS; setting++)
      if (checked[setting] == 0) fail($sformatf("no pixel checked with %s", ctrl_name(ctrl_of(setting))));
    for (int e = 0; e < COMBINATIONS; e++)
      if (identity_checked[e] == 0)
        fail($sformatf("no pixel checked with identity tables and %s", ctrl_name(ctrl_of(COMBINATIONS + e))));
    for (int stage = 0; stage < STAGES; stage++) begin
      if (waited[stage] == 0) fail($sformatf("no access to stage %0d met a read cycle", stage));
      if (reads_checked[stage] == 0) fail($sformatf("no read of stage %0d was checked", stage));
    end
    if (writes_in_use == 0) fail("no write went to the set in use");
    if (after_reset_accesses < 2) fail("no access presented by the first cycle after each reset was granted");
    if (requests_in_reset == 0) fail("no table request was held through a reset");
    if (segment_edges == 0) fail("no degamma segment start was checked");
    if (node_edges == 0) fail("no 3D LUT input on a node edge was checked");
    if (top_codes == 0) fail("no 3D LUT input of 4095 was checked");
    if (two_ties == 0 || three_ties == 0) fail("no tie of 3D LUT fractions was checked");
    if (empty_pairs == 0) fail("no empty pair was checked");
    if (dropped == 0) fail("the reset found no pair in flight");
    if (outside_pixels == 0) fail("no pixel outside the overlay was checked");
    if (ignored_flags == 0) fail("no rectangle flag was checked with OVL_EN clear or without the overlay");
    if (OVERLAY != 0) begin
      if (zero_inside == 0) fail("no pixel inside the overlay at weight 0 was checked");
      if (full_inside == 0) fail("no pixel at full weight was checked");
      if (partial_inside[0] == 0 || partial_inside[1] == 0)
        fail("no blended pixel was checked with degamma off and with degamma on");
    end

    report();
    $finish;
  end

endmodule
