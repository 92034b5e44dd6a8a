// Per-band shift registers of the register block
module ajg_cfg_shift (
    clk,
    rst_n,
    cfg_write,
    cfg_addr,
    cfg_wset,
    cfg_wkeep,
    cfg_apply,
    cfg_shadow_shift_en,
    cfg_shadow_shift_max,
    cfg_shift_en,
    cfg_shift_max,
    cfg_shift_dx,
    cfg_shift_dy,
    cfg_shift_word,
    cfg_shift_ctrl_word
);

  /* verilator lint_off UNUSEDPARAM */
  // Shared constants, most of them unused here
  `include "ajg_defs.vh"
  `include "ajg_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam WORD_W = 32;
  localparam DX_MSB = AJG_SHIFT_DX_LSB + AJG_SHIFT_W - 1;
  localparam DY_MSB = AJG_SHIFT_DY_LSB + AJG_SHIFT_W - 1;
  localparam MAX_LSB = AJG_SHIFT_CTRL_MAX_LSB;
  localparam MAX_MSB = AJG_SHIFT_CTRL_MAX_MSB;

  input clk;
  input rst_n;
  input cfg_write;
  input [11:0] cfg_addr;
  input [WORD_W-1:0] cfg_wset;
  input [WORD_W-1:0] cfg_wkeep;
  input cfg_apply;
  output cfg_shadow_shift_en;
  output [AJG_COORD_W-1:0] cfg_shadow_shift_max;
  output cfg_shift_en;
  output [AJG_COORD_W-1:0] cfg_shift_max;
  output [AJG_SHIFT_W-1:0] cfg_shift_dx;
  output [AJG_SHIFT_W-1:0] cfg_shift_dy;
  output [WORD_W-1:0] cfg_shift_word;
  output [WORD_W-1:0] cfg_shift_ctrl_word;

  // APB DECODE
  wire cfg_wr_shift = cfg_write && (cfg_addr == AJG_REG_SHIFT);
  wire cfg_wr_shift_ctrl = cfg_write && (cfg_addr == AJG_REG_SHIFT_CTRL);

  // LIVE SHIFT
  reg [AJG_SHIFT_W-1:0] cfg_shift_dx_q;
  reg [AJG_SHIFT_W-1:0] cfg_shift_dy_q;

  wire [AJG_SHIFT_W-1:0] cfg_shift_dx_d = cfg_wr_shift ?
      (cfg_shift_dx_q & cfg_wkeep[DX_MSB:AJG_SHIFT_DX_LSB]) | cfg_wset[DX_MSB:AJG_SHIFT_DX_LSB] :
      cfg_shift_dx_q;
  wire [AJG_SHIFT_W-1:0] cfg_shift_dy_d = cfg_wr_shift ?
      (cfg_shift_dy_q & cfg_wkeep[DY_MSB:AJG_SHIFT_DY_LSB]) | cfg_wset[DY_MSB:AJG_SHIFT_DY_LSB] :
      cfg_shift_dy_q;

  // SHIFT_CTRL SHADOW AND ACTIVE COPIES
  reg cfg_shadow_shift_en_q;
  reg [AJG_COORD_W-1:0] cfg_shadow_shift_max_q;
  reg cfg_shift_en_q;
  reg [AJG_COORD_W-1:0] cfg_shift_max_q;

  wire cfg_shadow_shift_en_d = cfg_wr_shift_ctrl ?
      (cfg_shadow_shift_en_q & cfg_wkeep[AJG_SHIFT_CTRL_EN]) | cfg_wset[AJG_SHIFT_CTRL_EN] :
      cfg_shadow_shift_en_q;
  wire [AJG_COORD_W-1:0] cfg_shadow_shift_max_d = cfg_wr_shift_ctrl ?
      (cfg_shadow_shift_max_q & cfg_wkeep[MAX_MSB:MAX_LSB]) | cfg_wset[MAX_MSB:MAX_LSB] :
      cfg_shadow_shift_max_q;

  wire cfg_shift_en_d = cfg_apply ? cfg_shadow_shift_en_q : cfg_shift_en_q;
  wire [AJG_COORD_W-1:0] cfg_shift_max_d = cfg_apply ? cfg_shadow_shift_max_q : cfg_shift_max_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_shift_dx_q         <= {AJG_SHIFT_W{1'b0}};
      cfg_shift_dy_q         <= {AJG_SHIFT_W{1'b0}};
      cfg_shadow_shift_en_q  <= 1'b0;
      cfg_shadow_shift_max_q <= {AJG_COORD_W{1'b0}};
      cfg_shift_en_q         <= 1'b0;
      cfg_shift_max_q        <= {AJG_COORD_W{1'b0}};
    end else begin
      cfg_shift_dx_q         <= cfg_shift_dx_d;
      cfg_shift_dy_q         <= cfg_shift_dy_d;
      cfg_shadow_shift_en_q  <= cfg_shadow_shift_en_d;
      cfg_shadow_shift_max_q <= cfg_shadow_shift_max_d;
      cfg_shift_en_q         <= cfg_shift_en_d;
      cfg_shift_max_q        <= cfg_shift_max_d;
    end
  end

  // READ WORDS
  reg [WORD_W-1:0] cfg_live_word;
  reg [WORD_W-1:0] cfg_ctrl_word;

  always @(*) begin
    cfg_live_word = {WORD_W{1'b0}};
    cfg_live_word[DX_MSB:AJG_SHIFT_DX_LSB] = cfg_shift_dx_q;
    cfg_live_word[DY_MSB:AJG_SHIFT_DY_LSB] = cfg_shift_dy_q;

    cfg_ctrl_word = {WORD_W{1'b0}};
    cfg_ctrl_word[AJG_SHIFT_CTRL_EN] = cfg_shadow_shift_en_q;
    cfg_ctrl_word[MAX_MSB:MAX_LSB] = cfg_shadow_shift_max_q;
  end

  // OUTPUTS
  assign cfg_shadow_shift_en = cfg_shadow_shift_en_q;
  assign cfg_shadow_shift_max = cfg_shadow_shift_max_q;
  assign cfg_shift_en = cfg_shift_en_q;
  assign cfg_shift_max = cfg_shift_max_q;
  assign cfg_shift_dx = cfg_shift_dx_q;
  assign cfg_shift_dy = cfg_shift_dy_q;
  assign cfg_shift_word = cfg_live_word;
  assign cfg_shift_ctrl_word = cfg_ctrl_word;

endmodule
