// Overlay registers of the register block, with the overlay footprint
module ajg_cfg_ovl (
    clk,
    rst_n,
    cfg_write,
    cfg_addr,
    cfg_wset,
    cfg_wkeep,
    cfg_apply,
    cfg_rot,
    cfg_mirror,
    cfg_transposed,
    cfg_src_x,
    cfg_src_y,
    cfg_src_w,
    cfg_src_h,
    cfg_shadow_ovl_en,
    cfg_shadow_ovl_fmt,
    cfg_shadow_ovl_layout,
    cfg_shadow_ovl_base_low,
    cfg_shadow_ovl_pitch_low,
    cfg_shadow_ovl_hdr_base_low,
    cfg_shadow_ovl_hdr_pitch_low,
    cfg_shadow_ovl_src_x,
    cfg_shadow_ovl_src_y,
    cfg_shadow_ovl_x,
    cfg_shadow_ovl_y,
    cfg_shadow_ovl_w,
    cfg_shadow_ovl_h,
    cfg_ovl_en,
    cfg_ovl_premult,
    cfg_ovl_alpha,
    cfg_ovl_base,
    cfg_ovl_pitch,
    cfg_ovl_fmt,
    cfg_ovl_layout,
    cfg_ovl_compressed,
    cfg_ovl_hdr_base,
    cfg_ovl_hdr_pitch,
    cfg_ovl_x,
    cfg_ovl_y,
    cfg_ovl_w,
    cfg_ovl_h,
    cfg_ovl_crop_x,
    cfg_ovl_crop_y,
    cfg_ovl_crop_w,
    cfg_ovl_crop_h,
    cfg_ovl_dx,
    cfg_ovl_dy,
    cfg_ovl_word
);

  /* verilator lint_off UNUSEDPARAM */
  // Shared constants, most of them unused here
  `include "ajg_defs.vh"
  `include "ajg_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter OVERLAY = 1;

  localparam WORD_W = 32;
  localparam BASE_HI_W = AJG_ADDR_W - WORD_W;
  localparam FMT_W = 3;
  localparam LAYOUT_W = 2;
  localparam HDR_ALIGN_W = AJG_HDR_ALIGN_LOG2;
  localparam TILE_ALIGN_W = 12;
  localparam TILE_PITCH_W = 7;
  localparam ALPHA_MSB = AJG_OVL_CTRL_ALPHA_MSB;
  localparam ALPHA_LSB = AJG_OVL_CTRL_ALPHA_LSB;
  localparam BUILT = (OVERLAY != 0);

  input clk;
  input rst_n;
  input cfg_write;
  input [11:0] cfg_addr;
  input [WORD_W-1:0] cfg_wset;
  input [WORD_W-1:0] cfg_wkeep;
  input cfg_apply;
  // Read only by the footprint, which a block without the overlay does not build
  /* verilator lint_off UNUSEDSIGNAL */
  input [1:0] cfg_rot;
  input cfg_mirror;
  input cfg_transposed;
  input [AJG_COORD_W-1:0] cfg_src_x;
  input [AJG_COORD_W-1:0] cfg_src_y;
  input [AJG_COORD_W-1:0] cfg_src_w;
  input [AJG_COORD_W-1:0] cfg_src_h;
  /* verilator lint_on UNUSEDSIGNAL */
  output cfg_shadow_ovl_en;
  output [FMT_W-1:0] cfg_shadow_ovl_fmt;
  output [LAYOUT_W-1:0] cfg_shadow_ovl_layout;
  output [TILE_ALIGN_W-1:0] cfg_shadow_ovl_base_low;
  output [TILE_PITCH_W-1:0] cfg_shadow_ovl_pitch_low;
  output [HDR_ALIGN_W-1:0] cfg_shadow_ovl_hdr_base_low;
  output [HDR_ALIGN_W-1:0] cfg_shadow_ovl_hdr_pitch_low;
  output [AJG_COORD_W-1:0] cfg_shadow_ovl_src_x;
  output [AJG_COORD_W-1:0] cfg_shadow_ovl_src_y;
  output [AJG_COORD_W-1:0] cfg_shadow_ovl_x;
  output [AJG_COORD_W-1:0] cfg_shadow_ovl_y;
  output [AJG_COORD_W-1:0] cfg_shadow_ovl_w;
  output [AJG_COORD_W-1:0] cfg_shadow_ovl_h;
  output cfg_ovl_en;
  output cfg_ovl_premult;
  output [AJG_PLANE_ALPHA_W-1:0] cfg_ovl_alpha;
  output [AJG_ADDR_W-1:0] cfg_ovl_base;
  output [AJG_PITCH_W-1:0] cfg_ovl_pitch;
  output [FMT_W-1:0] cfg_ovl_fmt;
  output cfg_ovl_layout;  // tiled flag, TILE32 or TILE32C
  output cfg_ovl_compressed;
  output [AJG_ADDR_W-1:0] cfg_ovl_hdr_base;
  output [AJG_PITCH_W-1:0] cfg_ovl_hdr_pitch;
  output [AJG_COORD_W-1:0] cfg_ovl_x;
  output [AJG_COORD_W-1:0] cfg_ovl_y;
  output [AJG_COORD_W-1:0] cfg_ovl_w;
  output [AJG_COORD_W-1:0] cfg_ovl_h;
  output [AJG_COORD_W-1:0] cfg_ovl_crop_x;
  output [AJG_COORD_W-1:0] cfg_ovl_crop_y;
  output [AJG_COORD_W-1:0] cfg_ovl_crop_w;
  output [AJG_COORD_W-1:0] cfg_ovl_crop_h;
  output [AJG_OVL_SHIFT_W-1:0] cfg_ovl_dx;
  output [AJG_OVL_SHIFT_W-1:0] cfg_ovl_dy;
  output [WORD_W-1:0] cfg_ovl_word;  // read word of the overlay register at cfg_addr

  // APB DECODE
  // Without the overlay only OVL_EN keeps its writes, for check 12.
  wire cfg_wr_ovl_ctrl = cfg_write && (cfg_addr == AJG_REG_OVL_CTRL);
  wire cfg_wr_ovl_fields = cfg_wr_ovl_ctrl && BUILT;
  wire cfg_wr_ovl_base_lo = cfg_write && (cfg_addr == AJG_REG_OVL_BASE_LO) && BUILT;
  wire cfg_wr_ovl_base_hi = cfg_write && (cfg_addr == AJG_REG_OVL_BASE_HI) && BUILT;
  wire cfg_wr_ovl_pitch = cfg_write && (cfg_addr == AJG_REG_OVL_PITCH) && BUILT;
  wire cfg_wr_ovl_fmt = cfg_write && (cfg_addr == AJG_REG_OVL_FMT) && BUILT;
  wire cfg_wr_ovl_layout = cfg_write && (cfg_addr == AJG_REG_OVL_LAYOUT) && BUILT;
  wire cfg_wr_ovl_src_x = cfg_write && (cfg_addr == AJG_REG_OVL_SRC_X) && BUILT;
  wire cfg_wr_ovl_src_y = cfg_write && (cfg_addr == AJG_REG_OVL_SRC_Y) && BUILT;
  wire cfg_wr_ovl_x = cfg_write && (cfg_addr == AJG_REG_OVL_X) && BUILT;
  wire cfg_wr_ovl_y = cfg_write && (cfg_addr == AJG_REG_OVL_Y) && BUILT;
  wire cfg_wr_ovl_w = cfg_write && (cfg_addr == AJG_REG_OVL_W) && BUILT;
  wire cfg_wr_ovl_h = cfg_write && (cfg_addr == AJG_REG_OVL_H) && BUILT;
  wire cfg_wr_ovl_hdr_lo = cfg_write && (cfg_addr == AJG_REG_OVL_HDR_BASE_LO) && BUILT;
  wire cfg_wr_ovl_hdr_hi = cfg_write && (cfg_addr == AJG_REG_OVL_HDR_BASE_HI) && BUILT;
  wire cfg_wr_ovl_hdr_pitch = cfg_write && (cfg_addr == AJG_REG_OVL_HDR_PITCH) && BUILT;

  // SHADOW REGISTERS
  reg cfg_shadow_ovl_en_q;
  reg cfg_shadow_ovl_premult_q;
  reg [AJG_PLANE_ALPHA_W-1:0] cfg_shadow_ovl_alpha_q;
  reg [WORD_W-1:0] cfg_shadow_ovl_base_lo_q;
  reg [BASE_HI_W-1:0] cfg_shadow_ovl_base_hi_q;
  reg [AJG_PITCH_W-1:0] cfg_shadow_ovl_pitch_q;
  reg [FMT_W-1:0] cfg_shadow_ovl_fmt_q;
  reg [LAYOUT_W-1:0] cfg_shadow_ovl_layout_q;
  reg [AJG_COORD_W-1:0] cfg_shadow_ovl_src_x_q;
  reg [AJG_COORD_W-1:0] cfg_shadow_ovl_src_y_q;
  reg [AJG_COORD_W-1:0] cfg_shadow_ovl_x_q;
  reg [AJG_COORD_W-1:0] cfg_shadow_ovl_y_q;
  reg [AJG_COORD_W-1:0] cfg_shadow_ovl_w_q;
  reg [AJG_COORD_W-1:0] cfg_shadow_ovl_h_q;
  reg [WORD_W-1:0] cfg_shadow_ovl_hdr_lo_q;
  reg [BASE_HI_W-1:0] cfg_shadow_ovl_hdr_hi_q;
  reg [AJG_PITCH_W-1:0] cfg_shadow_ovl_hdr_pitch_q;

  wire cfg_shadow_ovl_en_d = cfg_wr_ovl_ctrl ?
      (cfg_shadow_ovl_en_q & cfg_wkeep[AJG_OVL_CTRL_EN]) | cfg_wset[AJG_OVL_CTRL_EN] :
      cfg_shadow_ovl_en_q;
  wire cfg_shadow_ovl_premult_d = cfg_wr_ovl_fields ?
      (cfg_shadow_ovl_premult_q & cfg_wkeep[AJG_OVL_CTRL_PREMULT])
      | cfg_wset[AJG_OVL_CTRL_PREMULT] : cfg_shadow_ovl_premult_q;
  wire [AJG_PLANE_ALPHA_W-1:0] cfg_shadow_ovl_alpha_d = cfg_wr_ovl_fields ?
      (cfg_shadow_ovl_alpha_q & cfg_wkeep[ALPHA_MSB:ALPHA_LSB]) | cfg_wset[ALPHA_MSB:ALPHA_LSB] :
      cfg_shadow_ovl_alpha_q;
  wire [WORD_W-1:0] cfg_shadow_ovl_base_lo_d = cfg_wr_ovl_base_lo ?
      (cfg_shadow_ovl_base_lo_q & cfg_wkeep) | cfg_wset : cfg_shadow_ovl_base_lo_q;
  wire [BASE_HI_W-1:0] cfg_shadow_ovl_base_hi_d = cfg_wr_ovl_base_hi ?
      (cfg_shadow_ovl_base_hi_q & cfg_wkeep[BASE_HI_W-1:0]) | cfg_wset[BASE_HI_W-1:0] :
      cfg_shadow_ovl_base_hi_q;
  wire [AJG_PITCH_W-1:0] cfg_shadow_ovl_pitch_d = cfg_wr_ovl_pitch ?
      (cfg_shadow_ovl_pitch_q & cfg_wkeep[AJG_PITCH_W-1:0]) | cfg_wset[AJG_PITCH_W-1:0] :
      cfg_shadow_ovl_pitch_q;
  wire [FMT_W-1:0] cfg_shadow_ovl_fmt_d = cfg_wr_ovl_fmt ?
      (cfg_shadow_ovl_fmt_q & cfg_wkeep[FMT_W-1:0]) | cfg_wset[FMT_W-1:0] : cfg_shadow_ovl_fmt_q;
  wire [LAYOUT_W-1:0] cfg_shadow_ovl_layout_d = cfg_wr_ovl_layout ?
      (cfg_shadow_ovl_layout_q & cfg_wkeep[LAYOUT_W-1:0]) | cfg_wset[LAYOUT_W-1:0] :
      cfg_shadow_ovl_layout_q;
  wire [AJG_COORD_W-1:0] cfg_shadow_ovl_src_x_d = cfg_wr_ovl_src_x ?
      (cfg_shadow_ovl_src_x_q & cfg_wkeep[AJG_COORD_W-1:0]) | cfg_wset[AJG_COORD_W-1:0] :
      cfg_shadow_ovl_src_x_q;
  wire [AJG_COORD_W-1:0] cfg_shadow_ovl_src_y_d = cfg_wr_ovl_src_y ?
      (cfg_shadow_ovl_src_y_q & cfg_wkeep[AJG_COORD_W-1:0]) | cfg_wset[AJG_COORD_W-1:0] :
      cfg_shadow_ovl_src_y_q;
  wire [AJG_COORD_W-1:0] cfg_shadow_ovl_x_d = cfg_wr_ovl_x ?
      (cfg_shadow_ovl_x_q & cfg_wkeep[AJG_COORD_W-1:0]) | cfg_wset[AJG_COORD_W-1:0] :
      cfg_shadow_ovl_x_q;
  wire [AJG_COORD_W-1:0] cfg_shadow_ovl_y_d = cfg_wr_ovl_y ?
      (cfg_shadow_ovl_y_q & cfg_wkeep[AJG_COORD_W-1:0]) | cfg_wset[AJG_COORD_W-1:0] :
      cfg_shadow_ovl_y_q;
  wire [AJG_COORD_W-1:0] cfg_shadow_ovl_w_d = cfg_wr_ovl_w ?
      (cfg_shadow_ovl_w_q & cfg_wkeep[AJG_COORD_W-1:0]) | cfg_wset[AJG_COORD_W-1:0] :
      cfg_shadow_ovl_w_q;
  wire [AJG_COORD_W-1:0] cfg_shadow_ovl_h_d = cfg_wr_ovl_h ?
      (cfg_shadow_ovl_h_q & cfg_wkeep[AJG_COORD_W-1:0]) | cfg_wset[AJG_COORD_W-1:0] :
      cfg_shadow_ovl_h_q;
  wire [WORD_W-1:0] cfg_shadow_ovl_hdr_lo_d = cfg_wr_ovl_hdr_lo ?
      (cfg_shadow_ovl_hdr_lo_q & cfg_wkeep) | cfg_wset : cfg_shadow_ovl_hdr_lo_q;
  wire [BASE_HI_W-1:0] cfg_shadow_ovl_hdr_hi_d = cfg_wr_ovl_hdr_hi ?
      (cfg_shadow_ovl_hdr_hi_q & cfg_wkeep[BASE_HI_W-1:0]) | cfg_wset[BASE_HI_W-1:0] :
      cfg_shadow_ovl_hdr_hi_q;
  wire [AJG_PITCH_W-1:0] cfg_shadow_ovl_hdr_pitch_d = cfg_wr_ovl_hdr_pitch ?
      (cfg_shadow_ovl_hdr_pitch_q & cfg_wkeep[AJG_PITCH_W-1:0]) | cfg_wset[AJG_PITCH_W-1:0] :
      cfg_shadow_ovl_hdr_pitch_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_shadow_ovl_en_q        <= 1'b0;
      cfg_shadow_ovl_premult_q   <= 1'b0;
      cfg_shadow_ovl_alpha_q     <= {AJG_PLANE_ALPHA_W{1'b0}};
      cfg_shadow_ovl_base_lo_q   <= {WORD_W{1'b0}};
      cfg_shadow_ovl_base_hi_q   <= {BASE_HI_W{1'b0}};
      cfg_shadow_ovl_pitch_q     <= {AJG_PITCH_W{1'b0}};
      cfg_shadow_ovl_fmt_q       <= {FMT_W{1'b0}};
      cfg_shadow_ovl_layout_q    <= {LAYOUT_W{1'b0}};
      cfg_shadow_ovl_src_x_q     <= {AJG_COORD_W{1'b0}};
      cfg_shadow_ovl_src_y_q     <= {AJG_COORD_W{1'b0}};
      cfg_shadow_ovl_x_q         <= {AJG_COORD_W{1'b0}};
      cfg_shadow_ovl_y_q         <= {AJG_COORD_W{1'b0}};
      cfg_shadow_ovl_w_q         <= {AJG_COORD_W{1'b0}};
      cfg_shadow_ovl_h_q         <= {AJG_COORD_W{1'b0}};
      cfg_shadow_ovl_hdr_lo_q    <= {WORD_W{1'b0}};
      cfg_shadow_ovl_hdr_hi_q    <= {BASE_HI_W{1'b0}};
      cfg_shadow_ovl_hdr_pitch_q <= {AJG_PITCH_W{1'b0}};
    end else begin
      cfg_shadow_ovl_en_q        <= cfg_shadow_ovl_en_d;
      cfg_shadow_ovl_premult_q   <= cfg_shadow_ovl_premult_d;
      cfg_shadow_ovl_alpha_q     <= cfg_shadow_ovl_alpha_d;
      cfg_shadow_ovl_base_lo_q   <= cfg_shadow_ovl_base_lo_d;
      cfg_shadow_ovl_base_hi_q   <= cfg_shadow_ovl_base_hi_d;
      cfg_shadow_ovl_pitch_q     <= cfg_shadow_ovl_pitch_d;
      cfg_shadow_ovl_fmt_q       <= cfg_shadow_ovl_fmt_d;
      cfg_shadow_ovl_layout_q    <= cfg_shadow_ovl_layout_d;
      cfg_shadow_ovl_src_x_q     <= cfg_shadow_ovl_src_x_d;
      cfg_shadow_ovl_src_y_q     <= cfg_shadow_ovl_src_y_d;
      cfg_shadow_ovl_x_q         <= cfg_shadow_ovl_x_d;
      cfg_shadow_ovl_y_q         <= cfg_shadow_ovl_y_d;
      cfg_shadow_ovl_w_q         <= cfg_shadow_ovl_w_d;
      cfg_shadow_ovl_h_q         <= cfg_shadow_ovl_h_d;
      cfg_shadow_ovl_hdr_lo_q    <= cfg_shadow_ovl_hdr_lo_d;
      cfg_shadow_ovl_hdr_hi_q    <= cfg_shadow_ovl_hdr_hi_d;
      cfg_shadow_ovl_hdr_pitch_q <= cfg_shadow_ovl_hdr_pitch_d;
    end
  end

  // ACTIVE COPY
  // OVL_EN stays out of the active copy of a block built without the overlay, so nothing
  // downstream ever sees it.
  reg cfg_ovl_en_q;
  reg cfg_ovl_premult_q;
  reg [AJG_PLANE_ALPHA_W-1:0] cfg_ovl_alpha_q;
  reg [AJG_ADDR_W-1:0] cfg_ovl_base_q;
  reg [AJG_PITCH_W-1:0] cfg_ovl_pitch_q;
  reg [FMT_W-1:0] cfg_ovl_fmt_q;
  reg cfg_ovl_layout_q;
  reg cfg_ovl_compressed_q;
  reg [AJG_ADDR_W-1:0] cfg_ovl_hdr_base_q;
  reg [AJG_PITCH_W-1:0] cfg_ovl_hdr_pitch_q;

  wire cfg_shadow_ovl_tiled = (cfg_shadow_ovl_layout_q == AJG_LAYOUT_CODE_TILE32)
      || (cfg_shadow_ovl_layout_q == AJG_LAYOUT_CODE_TILE32C);
  wire cfg_shadow_ovl_compressed = (cfg_shadow_ovl_layout_q == AJG_LAYOUT_CODE_TILE32C);
  // The overlay origin is read only by the footprint
  /* verilator lint_off UNUSEDSIGNAL */
  reg [AJG_COORD_W-1:0] cfg_ovl_src_x_q;
  reg [AJG_COORD_W-1:0] cfg_ovl_src_y_q;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [AJG_COORD_W-1:0] cfg_ovl_x_q;
  reg [AJG_COORD_W-1:0] cfg_ovl_y_q;
  reg [AJG_COORD_W-1:0] cfg_ovl_w_q;
  reg [AJG_COORD_W-1:0] cfg_ovl_h_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_ovl_en_q         <= 1'b0;
      cfg_ovl_premult_q    <= 1'b0;
      cfg_ovl_alpha_q      <= {AJG_PLANE_ALPHA_W{1'b0}};
      cfg_ovl_base_q       <= {AJG_ADDR_W{1'b0}};
      cfg_ovl_pitch_q      <= {AJG_PITCH_W{1'b0}};
      cfg_ovl_fmt_q        <= {FMT_W{1'b0}};
      cfg_ovl_layout_q     <= 1'b0;
      cfg_ovl_compressed_q <= 1'b0;
      cfg_ovl_hdr_base_q   <= {AJG_ADDR_W{1'b0}};
      cfg_ovl_hdr_pitch_q  <= {AJG_PITCH_W{1'b0}};
      cfg_ovl_src_x_q      <= {AJG_COORD_W{1'b0}};
      cfg_ovl_src_y_q      <= {AJG_COORD_W{1'b0}};
      cfg_ovl_x_q          <= {AJG_COORD_W{1'b0}};
      cfg_ovl_y_q          <= {AJG_COORD_W{1'b0}};
      cfg_ovl_w_q          <= {AJG_COORD_W{1'b0}};
      cfg_ovl_h_q          <= {AJG_COORD_W{1'b0}};
    end else if (cfg_apply) begin
      cfg_ovl_en_q         <= cfg_shadow_ovl_en_q && BUILT;
      cfg_ovl_premult_q    <= cfg_shadow_ovl_premult_q;
      cfg_ovl_alpha_q      <= cfg_shadow_ovl_alpha_q;
      cfg_ovl_base_q       <= {cfg_shadow_ovl_base_hi_q, cfg_shadow_ovl_base_lo_q};
      cfg_ovl_pitch_q      <= cfg_shadow_ovl_pitch_q;
      cfg_ovl_fmt_q        <= cfg_shadow_ovl_fmt_q;
      cfg_ovl_layout_q     <= cfg_shadow_ovl_tiled;
      cfg_ovl_compressed_q <= cfg_shadow_ovl_compressed;
      cfg_ovl_hdr_base_q   <= {cfg_shadow_ovl_hdr_hi_q, cfg_shadow_ovl_hdr_lo_q};
      cfg_ovl_hdr_pitch_q  <= cfg_shadow_ovl_hdr_pitch_q;
      cfg_ovl_src_x_q      <= cfg_shadow_ovl_src_x_q;
      cfg_ovl_src_y_q      <= cfg_shadow_ovl_src_y_q;
      cfg_ovl_x_q          <= cfg_shadow_ovl_x_q;
      cfg_ovl_y_q          <= cfg_shadow_ovl_y_q;
      cfg_ovl_w_q          <= cfg_shadow_ovl_w_q;
      cfg_ovl_h_q          <= cfg_shadow_ovl_h_q;
    end
  end

  // FOOTPRINT AND OFFSET
  // Taken from the active copy in three stages of one add each. The values settle in the third
  // cycle after the copy changes, long before the prefetch that first reads them.
  localparam OFS_W = AJG_OVL_SHIFT_W;

  wire [AJG_COORD_W-1:0] cfg_fp_crop_x;
  wire [AJG_COORD_W-1:0] cfg_fp_crop_y;
  wire [AJG_COORD_W-1:0] cfg_fp_crop_w;
  wire [AJG_COORD_W-1:0] cfg_fp_crop_h;
  wire [OFS_W-1:0] cfg_fp_dx;
  wire [OFS_W-1:0] cfg_fp_dy;

  generate
    if (OVERLAY != 0) begin : g_footprint
      // A mirrored x axis or a turn by 180 or 270 degrees takes the rectangle's far x edge to
      // the smallest source x, and a turn by 90 or 180 degrees does so for y.
      wire cfg_fp_far_x = cfg_mirror ^ cfg_rot[1];
      wire cfg_fp_far_y = cfg_rot[0] ^ cfg_rot[1];

      // Rectangle origin and size along the source axes
      wire [AJG_COORD_W-1:0] cfg_fp_org_x = cfg_transposed ? cfg_ovl_y_q : cfg_ovl_x_q;
      wire [AJG_COORD_W-1:0] cfg_fp_org_y = cfg_transposed ? cfg_ovl_x_q : cfg_ovl_y_q;
      wire [AJG_COORD_W-1:0] cfg_fp_size_x = cfg_transposed ? cfg_ovl_h_q : cfg_ovl_w_q;
      wire [AJG_COORD_W-1:0] cfg_fp_size_y = cfg_transposed ? cfg_ovl_w_q : cfg_ovl_h_q;

      reg cfg_fp_far_x_s1;
      reg cfg_fp_far_y_s1;
      reg [AJG_COORD_W-1:0] cfg_fp_near_x_s1;  // SRC_X plus the rectangle origin
      reg [AJG_COORD_W-1:0] cfg_fp_near_y_s1;
      reg [AJG_COORD_W-1:0] cfg_fp_edge_x_s1;  // SRC_X + SRC_W
      reg [AJG_COORD_W-1:0] cfg_fp_edge_y_s1;
      reg [AJG_COORD_W-1:0] cfg_fp_end_x_s1;  // rectangle origin plus size
      reg [AJG_COORD_W-1:0] cfg_fp_end_y_s1;
      reg [AJG_COORD_W-1:0] cfg_fp_size_x_s1;
      reg [AJG_COORD_W-1:0] cfg_fp_size_y_s1;
      reg [AJG_COORD_W-1:0] cfg_fp_crop_x_s2;
      reg [AJG_COORD_W-1:0] cfg_fp_crop_y_s2;
      reg [AJG_COORD_W-1:0] cfg_fp_size_x_s2;
      reg [AJG_COORD_W-1:0] cfg_fp_size_y_s2;
      reg [AJG_COORD_W-1:0] cfg_fp_crop_x_s3;
      reg [AJG_COORD_W-1:0] cfg_fp_crop_y_s3;
      reg [AJG_COORD_W-1:0] cfg_fp_size_x_s3;
      reg [AJG_COORD_W-1:0] cfg_fp_size_y_s3;
      reg [OFS_W-1:0] cfg_fp_dx_s3;
      reg [OFS_W-1:0] cfg_fp_dy_s3;

      wire [AJG_COORD_W-1:0] cfg_fp_far_x_pos = cfg_fp_edge_x_s1 - cfg_fp_end_x_s1;
      wire [AJG_COORD_W-1:0] cfg_fp_far_y_pos = cfg_fp_edge_y_s1 - cfg_fp_end_y_s1;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cfg_fp_far_x_s1  <= 1'b0;
          cfg_fp_far_y_s1  <= 1'b0;
          cfg_fp_near_x_s1 <= {AJG_COORD_W{1'b0}};
          cfg_fp_near_y_s1 <= {AJG_COORD_W{1'b0}};
          cfg_fp_edge_x_s1 <= {AJG_COORD_W{1'b0}};
          cfg_fp_edge_y_s1 <= {AJG_COORD_W{1'b0}};
          cfg_fp_end_x_s1  <= {AJG_COORD_W{1'b0}};
          cfg_fp_end_y_s1  <= {AJG_COORD_W{1'b0}};
          cfg_fp_size_x_s1 <= {AJG_COORD_W{1'b0}};
          cfg_fp_size_y_s1 <= {AJG_COORD_W{1'b0}};
          cfg_fp_crop_x_s2 <= {AJG_COORD_W{1'b0}};
          cfg_fp_crop_y_s2 <= {AJG_COORD_W{1'b0}};
          cfg_fp_size_x_s2 <= {AJG_COORD_W{1'b0}};
          cfg_fp_size_y_s2 <= {AJG_COORD_W{1'b0}};
          cfg_fp_crop_x_s3 <= {AJG_COORD_W{1'b0}};
          cfg_fp_crop_y_s3 <= {AJG_COORD_W{1'b0}};
          cfg_fp_size_x_s3 <= {AJG_COORD_W{1'b0}};
          cfg_fp_size_y_s3 <= {AJG_COORD_W{1'b0}};
          cfg_fp_dx_s3     <= {OFS_W{1'b0}};
          cfg_fp_dy_s3     <= {OFS_W{1'b0}};
        end else begin
          cfg_fp_far_x_s1 <= cfg_fp_far_x;
          cfg_fp_far_y_s1 <= cfg_fp_far_y;
          cfg_fp_near_x_s1 <= cfg_src_x + cfg_fp_org_x;
          cfg_fp_near_y_s1 <= cfg_src_y + cfg_fp_org_y;
          cfg_fp_edge_x_s1 <= cfg_src_x + cfg_src_w;
          cfg_fp_edge_y_s1 <= cfg_src_y + cfg_src_h;
          cfg_fp_end_x_s1 <= cfg_fp_org_x + cfg_fp_size_x;
          cfg_fp_end_y_s1 <= cfg_fp_org_y + cfg_fp_size_y;
          cfg_fp_size_x_s1 <= cfg_fp_size_x;
          cfg_fp_size_y_s1 <= cfg_fp_size_y;

          cfg_fp_crop_x_s2 <= cfg_fp_far_x_s1 ? cfg_fp_far_x_pos : cfg_fp_near_x_s1;
          cfg_fp_crop_y_s2 <= cfg_fp_far_y_s1 ? cfg_fp_far_y_pos : cfg_fp_near_y_s1;
          cfg_fp_size_x_s2 <= cfg_fp_size_x_s1;
          cfg_fp_size_y_s2 <= cfg_fp_size_y_s1;

          cfg_fp_crop_x_s3 <= cfg_fp_crop_x_s2;
          cfg_fp_crop_y_s3 <= cfg_fp_crop_y_s2;
          cfg_fp_size_x_s3 <= cfg_fp_size_x_s2;
          cfg_fp_size_y_s3 <= cfg_fp_size_y_s2;
          cfg_fp_dx_s3 <= {2'b00, cfg_ovl_src_x_q} - {2'b00, cfg_fp_crop_x_s2};
          cfg_fp_dy_s3 <= {2'b00, cfg_ovl_src_y_q} - {2'b00, cfg_fp_crop_y_s2};
        end
      end

      assign cfg_fp_crop_x = cfg_fp_crop_x_s3;
      assign cfg_fp_crop_y = cfg_fp_crop_y_s3;
      assign cfg_fp_crop_w = cfg_fp_size_x_s3;
      assign cfg_fp_crop_h = cfg_fp_size_y_s3;
      assign cfg_fp_dx = cfg_fp_dx_s3;
      assign cfg_fp_dy = cfg_fp_dy_s3;
    end else begin : g_no_footprint
      assign cfg_fp_crop_x = {AJG_COORD_W{1'b0}};
      assign cfg_fp_crop_y = {AJG_COORD_W{1'b0}};
      assign cfg_fp_crop_w = {AJG_COORD_W{1'b0}};
      assign cfg_fp_crop_h = {AJG_COORD_W{1'b0}};
      assign cfg_fp_dx = {OFS_W{1'b0}};
      assign cfg_fp_dy = {OFS_W{1'b0}};
    end
  endgenerate

  // READ WORDS
  // OVL_EN reads zero without the overlay, like the rest.
  reg [WORD_W-1:0] cfg_ovl_read;

  always @(*) begin
    cfg_ovl_read = {WORD_W{1'b0}};
    case (cfg_addr)
      AJG_REG_OVL_CTRL: begin
        cfg_ovl_read[AJG_OVL_CTRL_EN] = cfg_shadow_ovl_en_q;
        cfg_ovl_read[AJG_OVL_CTRL_PREMULT] = cfg_shadow_ovl_premult_q;
        cfg_ovl_read[ALPHA_MSB:ALPHA_LSB] = cfg_shadow_ovl_alpha_q;
      end
      AJG_REG_OVL_BASE_LO: cfg_ovl_read = cfg_shadow_ovl_base_lo_q;
      AJG_REG_OVL_BASE_HI: cfg_ovl_read[BASE_HI_W-1:0] = cfg_shadow_ovl_base_hi_q;
      AJG_REG_OVL_PITCH: cfg_ovl_read[AJG_PITCH_W-1:0] = cfg_shadow_ovl_pitch_q;
      AJG_REG_OVL_FMT: cfg_ovl_read[FMT_W-1:0] = cfg_shadow_ovl_fmt_q;
      AJG_REG_OVL_LAYOUT: cfg_ovl_read[LAYOUT_W-1:0] = cfg_shadow_ovl_layout_q;
      AJG_REG_OVL_SRC_X: cfg_ovl_read[AJG_COORD_W-1:0] = cfg_shadow_ovl_src_x_q;
      AJG_REG_OVL_SRC_Y: cfg_ovl_read[AJG_COORD_W-1:0] = cfg_shadow_ovl_src_y_q;
      AJG_REG_OVL_X: cfg_ovl_read[AJG_COORD_W-1:0] = cfg_shadow_ovl_x_q;
      AJG_REG_OVL_Y: cfg_ovl_read[AJG_COORD_W-1:0] = cfg_shadow_ovl_y_q;
      AJG_REG_OVL_W: cfg_ovl_read[AJG_COORD_W-1:0] = cfg_shadow_ovl_w_q;
      AJG_REG_OVL_H: cfg_ovl_read[AJG_COORD_W-1:0] = cfg_shadow_ovl_h_q;
      AJG_REG_OVL_HDR_BASE_LO: cfg_ovl_read = cfg_shadow_ovl_hdr_lo_q;
      AJG_REG_OVL_HDR_BASE_HI: cfg_ovl_read[BASE_HI_W-1:0] = cfg_shadow_ovl_hdr_hi_q;
      AJG_REG_OVL_HDR_PITCH: cfg_ovl_read[AJG_PITCH_W-1:0] = cfg_shadow_ovl_hdr_pitch_q;
      default: cfg_ovl_read = {WORD_W{1'b0}};
    endcase
    if (!BUILT) begin
      cfg_ovl_read = {WORD_W{1'b0}};
    end
  end

  // OUTPUTS
  assign cfg_shadow_ovl_en = cfg_shadow_ovl_en_q;
  assign cfg_shadow_ovl_fmt = cfg_shadow_ovl_fmt_q;
  assign cfg_shadow_ovl_layout = cfg_shadow_ovl_layout_q;
  assign cfg_shadow_ovl_base_low = cfg_shadow_ovl_base_lo_q[TILE_ALIGN_W-1:0];
  assign cfg_shadow_ovl_pitch_low = cfg_shadow_ovl_pitch_q[TILE_PITCH_W-1:0];
  assign cfg_shadow_ovl_hdr_base_low = cfg_shadow_ovl_hdr_lo_q[HDR_ALIGN_W-1:0];
  assign cfg_shadow_ovl_hdr_pitch_low = cfg_shadow_ovl_hdr_pitch_q[HDR_ALIGN_W-1:0];
  assign cfg_shadow_ovl_src_x = cfg_shadow_ovl_src_x_q;
  assign cfg_shadow_ovl_src_y = cfg_shadow_ovl_src_y_q;
  assign cfg_shadow_ovl_x = cfg_shadow_ovl_x_q;
  assign cfg_shadow_ovl_y = cfg_shadow_ovl_y_q;
  assign cfg_shadow_ovl_w = cfg_shadow_ovl_w_q;
  assign cfg_shadow_ovl_h = cfg_shadow_ovl_h_q;
  assign cfg_ovl_en = cfg_ovl_en_q;
  assign cfg_ovl_premult = cfg_ovl_premult_q;
  assign cfg_ovl_alpha = cfg_ovl_alpha_q;
  assign cfg_ovl_base = cfg_ovl_base_q;
  assign cfg_ovl_pitch = cfg_ovl_pitch_q;
  assign cfg_ovl_fmt = cfg_ovl_fmt_q;
  assign cfg_ovl_layout = cfg_ovl_layout_q;
  assign cfg_ovl_compressed = cfg_ovl_compressed_q;
  assign cfg_ovl_hdr_base = cfg_ovl_hdr_base_q;
  assign cfg_ovl_hdr_pitch = cfg_ovl_hdr_pitch_q;
  assign cfg_ovl_x = cfg_ovl_x_q;
  assign cfg_ovl_y = cfg_ovl_y_q;
  assign cfg_ovl_w = cfg_ovl_w_q;
  assign cfg_ovl_h = cfg_ovl_h_q;
  assign cfg_ovl_crop_x = cfg_fp_crop_x;
  assign cfg_ovl_crop_y = cfg_fp_crop_y;
  assign cfg_ovl_crop_w = cfg_fp_crop_w;
  assign cfg_ovl_crop_h = cfg_fp_crop_h;
  assign cfg_ovl_dx = cfg_fp_dx;
  assign cfg_ovl_dy = cfg_fp_dy;
  assign cfg_ovl_word = cfg_ovl_read;

endmodule
