// Color pipeline registers and the table port of the register block
module ajg_cfg_color (
    clk,
    rst_n,
    rst_tbl_n,
    apb_psel,
    apb_penable,
    apb_pwrite,
    apb_pwdata,
    cfg_addr,
    cfg_wset,
    cfg_wkeep,
    cfg_apply,
    clr_tbl_grant,
    clr_tbl_rdata,
    cfg_dg_en,
    cfg_rg_en,
    cfg_lut_en,
    cfg_color_set,
    cfg_tbl_req,
    cfg_tbl_write,
    cfg_tbl_sel,
    cfg_tbl_set,
    cfg_tbl_index,
    cfg_tbl_wdata,
    cfg_color_ctrl_word,
    cfg_color_table_word,
    cfg_color_index_word,
    cfg_color_data_word,
    cfg_color_data_b_word,
    cfg_color_wait,
    cfg_color_refused
);

  /* verilator lint_off UNUSEDPARAM */
  // Shared constants, most of them unused here
  `include "ajg_defs.vh"
  `include "ajg_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam WORD_W = 32;
  localparam POINT_W = 8;
  localparam NODE_W = 5;
  localparam COMP_W = AJG_LUT_COMP_W;
  localparam [POINT_W-1:0] DG_LAST = AJG_DG_POINTS - 1;
  localparam [POINT_W-1:0] RG_LAST = AJG_RG_POINTS - 1;
  localparam [NODE_W-1:0] NODE_LAST = AJG_LUT_NODES - 1;
  localparam [POINT_W-1:0] POINT_ONE = 1;
  localparam [NODE_W-1:0] NODE_ONE = 1;
  localparam DG_PAD_W = AJG_LUT_ENTRY_W - AJG_DG_POINT_W;
  localparam RG_PAD_W = AJG_LUT_ENTRY_W - AJG_RG_POINT_W;
  localparam INDEX_PAD_W = AJG_TBL_INDEX_W - POINT_W;
  localparam G_LSB = AJG_COLOR_DATA_G_LSB;
  localparam G_MSB = AJG_COLOR_DATA_G_LSB + COMP_W - 1;
  localparam R_LSB = AJG_COLOR_DATA_R_LSB;
  localparam R_MSB = AJG_COLOR_DATA_R_LSB + COMP_W - 1;
  localparam INDEX_G_MSB = AJG_COLOR_INDEX_G_LSB + NODE_W - 1;
  localparam INDEX_B_MSB = AJG_COLOR_INDEX_B_LSB + NODE_W - 1;

  input clk;
  input rst_n;
  input rst_tbl_n;  // asserted and released on clock edges
  input apb_psel;
  input apb_penable;
  input apb_pwrite;
  /* verilator lint_off UNUSEDSIGNAL */
  input [WORD_W-1:0] apb_pwdata;  // bits 31:29 hold no entry field
  /* verilator lint_on UNUSEDSIGNAL */
  input [11:0] cfg_addr;
  input [WORD_W-1:0] cfg_wset;
  input [WORD_W-1:0] cfg_wkeep;
  input cfg_apply;
  input clr_tbl_grant;
  input [AJG_LUT_ENTRY_W-1:0] clr_tbl_rdata;
  output cfg_dg_en;
  output cfg_rg_en;
  output cfg_lut_en;
  output cfg_color_set;
  output cfg_tbl_req;
  output cfg_tbl_write;
  output [AJG_TBL_SEL_W-1:0] cfg_tbl_sel;
  output cfg_tbl_set;
  output [AJG_TBL_INDEX_W-1:0] cfg_tbl_index;
  output [AJG_LUT_ENTRY_W-1:0] cfg_tbl_wdata;
  output [WORD_W-1:0] cfg_color_ctrl_word;
  output [WORD_W-1:0] cfg_color_table_word;
  output [WORD_W-1:0] cfg_color_index_word;
  output [WORD_W-1:0] cfg_color_data_word;
  output [WORD_W-1:0] cfg_color_data_b_word;
  output cfg_color_wait;
  output cfg_color_refused;

  // APB DECODE
  wire cfg_write = apb_psel && apb_penable && apb_pwrite;
  wire cfg_wr_color_ctrl = cfg_write && (cfg_addr == AJG_REG_COLOR_CTRL);
  wire cfg_wr_color_table = cfg_write && (cfg_addr == AJG_REG_COLOR_TABLE);
  wire cfg_wr_color_index = cfg_write && (cfg_addr == AJG_REG_COLOR_INDEX);
  wire cfg_wr_color_data_b = cfg_write && (cfg_addr == AJG_REG_COLOR_DATA_B);
  wire cfg_data_access = apb_psel && apb_penable && (cfg_addr == AJG_REG_COLOR_DATA);

  // COLOR_CTRL SHADOW AND ACTIVE COPIES
  reg cfg_shadow_dg_en_q;
  reg cfg_shadow_rg_en_q;
  reg cfg_shadow_lut_en_q;
  reg cfg_shadow_color_set_q;
  reg cfg_dg_en_q;
  reg cfg_rg_en_q;
  reg cfg_lut_en_q;
  reg cfg_color_set_q;

  wire cfg_shadow_dg_en_d = cfg_wr_color_ctrl ?
      (cfg_shadow_dg_en_q & cfg_wkeep[AJG_COLOR_DG_EN]) | cfg_wset[AJG_COLOR_DG_EN] :
      cfg_shadow_dg_en_q;
  wire cfg_shadow_rg_en_d = cfg_wr_color_ctrl ?
      (cfg_shadow_rg_en_q & cfg_wkeep[AJG_COLOR_RG_EN]) | cfg_wset[AJG_COLOR_RG_EN] :
      cfg_shadow_rg_en_q;
  wire cfg_shadow_lut_en_d = cfg_wr_color_ctrl ?
      (cfg_shadow_lut_en_q & cfg_wkeep[AJG_COLOR_LUT_EN]) | cfg_wset[AJG_COLOR_LUT_EN] :
      cfg_shadow_lut_en_q;
  wire cfg_shadow_color_set_d = cfg_wr_color_ctrl ?
      (cfg_shadow_color_set_q & cfg_wkeep[AJG_COLOR_SET]) | cfg_wset[AJG_COLOR_SET] :
      cfg_shadow_color_set_q;

  wire cfg_dg_en_d = cfg_apply ? cfg_shadow_dg_en_q : cfg_dg_en_q;
  wire cfg_rg_en_d = cfg_apply ? cfg_shadow_rg_en_q : cfg_rg_en_q;
  wire cfg_lut_en_d = cfg_apply ? cfg_shadow_lut_en_q : cfg_lut_en_q;
  wire cfg_color_set_d = cfg_apply ? cfg_shadow_color_set_q : cfg_color_set_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_shadow_dg_en_q     <= 1'b0;
      cfg_shadow_rg_en_q     <= 1'b0;
      cfg_shadow_lut_en_q    <= 1'b0;
      cfg_shadow_color_set_q <= 1'b0;
      cfg_dg_en_q            <= 1'b0;
      cfg_rg_en_q            <= 1'b0;
      cfg_lut_en_q           <= 1'b0;
      cfg_color_set_q        <= 1'b0;
    end else begin
      cfg_shadow_dg_en_q     <= cfg_shadow_dg_en_d;
      cfg_shadow_rg_en_q     <= cfg_shadow_rg_en_d;
      cfg_shadow_lut_en_q    <= cfg_shadow_lut_en_d;
      cfg_shadow_color_set_q <= cfg_shadow_color_set_d;
      cfg_dg_en_q            <= cfg_dg_en_d;
      cfg_rg_en_q            <= cfg_rg_en_d;
      cfg_lut_en_q           <= cfg_lut_en_d;
      cfg_color_set_q        <= cfg_color_set_d;
    end
  end

  assign cfg_dg_en = cfg_dg_en_q;
  assign cfg_rg_en = cfg_rg_en_q;
  assign cfg_lut_en = cfg_lut_en_q;
  assign cfg_color_set = cfg_color_set_q;

  // TABLE SELECT, INDEX AND DATA_B
  reg [AJG_TBL_SEL_W-1:0] cfg_table_sel_q;
  reg cfg_table_set_q;
  reg [POINT_W-1:0] cfg_index_point_q;  // also the R node in its low bits
  reg [NODE_W-1:0] cfg_index_g_q;
  reg [NODE_W-1:0] cfg_index_b_q;
  reg [COMP_W-1:0] cfg_data_b_q;

  wire cfg_table_dg = (cfg_table_sel_q == AJG_TBL_DG_R) || (cfg_table_sel_q == AJG_TBL_DG_G)
      || (cfg_table_sel_q == AJG_TBL_DG_B);
  wire cfg_table_rg = (cfg_table_sel_q == AJG_TBL_RG_R) || (cfg_table_sel_q == AJG_TBL_RG_G)
      || (cfg_table_sel_q == AJG_TBL_RG_B);
  wire cfg_table_lut = (cfg_table_sel_q == AJG_TBL_LUT);
  wire [NODE_W-1:0] cfg_index_r = cfg_index_point_q[NODE_W-1:0];

  // PORT STATE
  // The port is busy from A + 1 until the access is decided, and a granted read adds one more
  // cycle for the data. The port state and the table registers drive the table RAMs' pins
  // through clr, so they take rst_tbl_n, which changes only on clock edges. A reset falling
  // between edges then cannot move a pin inside a RAM's setup window.
  reg cfg_port_busy_q;
  reg cfg_port_read_q;
  reg cfg_port_refuse_q;
  reg cfg_port_write_q;
  reg [AJG_LUT_ENTRY_W-1:0] cfg_port_wdata_q;

  wire cfg_port_start = cfg_data_access && !cfg_port_busy_q && !cfg_port_read_q;
  wire cfg_port_grant = cfg_tbl_req && clr_tbl_grant;
  wire cfg_port_done = cfg_port_read_q
      || (cfg_port_busy_q && (cfg_port_refuse_q || (cfg_port_grant && cfg_port_write_q)));

  // OUT OF RESET
  // Low from the reset until the first cycle after it ends. An access still waiting at the first
  // edge in reset is refused there, so only an access granted in the cycle in which the reset
  // falls reaches the RAMs. A COLOR_DATA transfer held through the reset starts in the first
  // cycle after it and is refused, as the registers it was set up with are gone.
  reg cfg_out_of_reset_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_out_of_reset_q <= 1'b0;
    end else begin
      cfg_out_of_reset_q <= 1'b1;
    end
  end

  // REFUSAL
  // Decided a cycle ahead against the active copy of the next cycle, so that a decision is
  // read from a flop. The select and index cannot change while the access waits.
  wire cfg_point_bad = cfg_table_rg ? (cfg_index_point_q > RG_LAST) : (cfg_index_point_q > DG_LAST);
  wire cfg_node_bad = (cfg_index_r > NODE_LAST) || (cfg_index_g_q > NODE_LAST)
      || (cfg_index_b_q > NODE_LAST);
  wire cfg_table_bad = cfg_table_lut ? cfg_node_bad :
      ((cfg_table_dg || cfg_table_rg) ? cfg_point_bad : 1'b1);
  // Both outcomes are formed ahead and cfg_apply only picks one, because the apply arrives late
  // from the commit checks.
  wire cfg_stage_on_shadow = (cfg_table_dg && cfg_shadow_dg_en_q)
      || (cfg_table_rg && cfg_shadow_rg_en_q) || (cfg_table_lut && cfg_shadow_lut_en_q);
  wire cfg_stage_on_active = (cfg_table_dg && cfg_dg_en_q) || (cfg_table_rg && cfg_rg_en_q)
      || (cfg_table_lut && cfg_lut_en_q);
  wire cfg_set_busy_shadow = (cfg_table_set_q == cfg_shadow_color_set_q) && cfg_stage_on_shadow;
  wire cfg_set_busy_active = (cfg_table_set_q == cfg_color_set_q) && cfg_stage_on_active;
  wire cfg_port_refuse_d = cfg_table_bad || !cfg_out_of_reset_q
      || (cfg_apply ? cfg_set_busy_shadow : cfg_set_busy_active);

  // ENTRY OF A WRITE
  wire [AJG_LUT_ENTRY_W-1:0] cfg_port_wdata_d = cfg_table_lut ?
      {cfg_data_b_q, apb_pwdata[G_MSB:G_LSB], apb_pwdata[R_MSB:R_LSB]} :
      (cfg_table_rg ? {{RG_PAD_W{1'b0}}, apb_pwdata[AJG_RG_POINT_W-1:0]} :
      {{DG_PAD_W{1'b0}}, apb_pwdata[AJG_DG_POINT_W-1:0]});

  always @(posedge clk) begin
    if (!rst_tbl_n) begin
      cfg_port_busy_q   <= 1'b0;
      cfg_port_read_q   <= 1'b0;
      cfg_port_refuse_q <= 1'b0;
      cfg_port_write_q  <= 1'b0;
      cfg_port_wdata_q  <= {AJG_LUT_ENTRY_W{1'b0}};
    end else begin
      cfg_port_busy_q   <= cfg_port_start || (cfg_tbl_req && !clr_tbl_grant);
      cfg_port_read_q   <= cfg_port_grant && !cfg_port_write_q;
      cfg_port_refuse_q <= cfg_port_refuse_d;
      if (cfg_port_start) begin
        cfg_port_write_q <= apb_pwrite;
        cfg_port_wdata_q <= cfg_port_wdata_d;
      end
    end
  end

  // TABLE WRITE DATA
  // The copy on the table RAMs loads from the held copy, never from its own output, whose net
  // reaches every table RAM and is slow before buffering. Synthesis must not merge the two.
  reg [AJG_LUT_ENTRY_W-1:0] cfg_tbl_wdata_q;

  (* keep *)
  always @(posedge clk) begin
    if (!rst_tbl_n) begin
      cfg_tbl_wdata_q <= {AJG_LUT_ENTRY_W{1'b0}};
    end else begin
      cfg_tbl_wdata_q <= cfg_port_start ? cfg_port_wdata_d : cfg_port_wdata_q;
    end
  end

  assign cfg_tbl_req = cfg_port_busy_q && !cfg_port_refuse_q;
  assign cfg_tbl_write = cfg_port_write_q;
  assign cfg_tbl_sel = cfg_table_sel_q;
  assign cfg_tbl_set = cfg_table_set_q;
  assign cfg_tbl_index = cfg_table_lut ? {cfg_index_b_q, cfg_index_g_q, cfg_index_r} :
      {{INDEX_PAD_W{1'b0}}, cfg_index_point_q};
  assign cfg_tbl_wdata = cfg_tbl_wdata_q;

  // INDEX STEP
  wire [POINT_W-1:0] cfg_point_last = cfg_table_rg ? RG_LAST : DG_LAST;
  wire [POINT_W-1:0] cfg_point_next = (cfg_index_point_q == cfg_point_last) ?
      {POINT_W{1'b0}} : cfg_index_point_q + POINT_ONE;

  wire cfg_r_wrap = (cfg_index_r == NODE_LAST);
  wire cfg_g_wrap = (cfg_index_g_q == NODE_LAST);
  wire cfg_b_wrap = (cfg_index_b_q == NODE_LAST);
  wire [NODE_W-1:0] cfg_r_next = cfg_r_wrap ? {NODE_W{1'b0}} : cfg_index_r + NODE_ONE;
  wire [NODE_W-1:0] cfg_g_next = !cfg_r_wrap ? cfg_index_g_q :
      (cfg_g_wrap ? {NODE_W{1'b0}} : cfg_index_g_q + NODE_ONE);
  wire [NODE_W-1:0] cfg_b_next = !(cfg_r_wrap && cfg_g_wrap) ? cfg_index_b_q :
      (cfg_b_wrap ? {NODE_W{1'b0}} : cfg_index_b_q + NODE_ONE);

  // A LUT step leaves point bits 7:5 alone, as they are not part of the R node.
  wire [POINT_W-1:0] cfg_index_point_step = cfg_table_lut ?
      {cfg_index_point_q[POINT_W-1:NODE_W], cfg_r_next} : cfg_point_next;

  // REGISTER WRITES
  wire [AJG_TBL_SEL_W-1:0] cfg_table_sel_d = cfg_wr_color_table ?
      (cfg_table_sel_q & cfg_wkeep[AJG_COLOR_TABLE_MSB:AJG_COLOR_TABLE_LSB])
      | cfg_wset[AJG_COLOR_TABLE_MSB:AJG_COLOR_TABLE_LSB] : cfg_table_sel_q;
  wire cfg_table_set_d = cfg_wr_color_table ?
      (cfg_table_set_q & cfg_wkeep[AJG_COLOR_TABLE_SET]) | cfg_wset[AJG_COLOR_TABLE_SET] :
      cfg_table_set_q;
  wire [COMP_W-1:0] cfg_data_b_write = (cfg_data_b_q & cfg_wkeep[COMP_W-1:0])
      | cfg_wset[COMP_W-1:0];

  // A granted read returns B a cycle later, and only a 3D LUT entry has one.
  wire cfg_data_b_load = cfg_port_read_q && cfg_table_lut;
  wire [COMP_W-1:0] cfg_rdata_b = clr_tbl_rdata[3*COMP_W-1:2*COMP_W];

  always @(posedge clk) begin
    if (!rst_tbl_n) begin
      cfg_table_sel_q   <= {AJG_TBL_SEL_W{1'b0}};
      cfg_table_set_q   <= 1'b0;
      cfg_index_point_q <= {POINT_W{1'b0}};
      cfg_index_g_q     <= {NODE_W{1'b0}};
      cfg_index_b_q     <= {NODE_W{1'b0}};
      cfg_data_b_q      <= {COMP_W{1'b0}};
    end else begin
      cfg_table_sel_q <= cfg_table_sel_d;
      cfg_table_set_q <= cfg_table_set_d;

      if (cfg_wr_color_index) begin
        cfg_index_point_q <= (cfg_index_point_q & cfg_wkeep[POINT_W-1:0]) | cfg_wset[POINT_W-1:0];
        cfg_index_g_q <= (cfg_index_g_q & cfg_wkeep[INDEX_G_MSB:AJG_COLOR_INDEX_G_LSB])
            | cfg_wset[INDEX_G_MSB:AJG_COLOR_INDEX_G_LSB];
        cfg_index_b_q <= (cfg_index_b_q & cfg_wkeep[INDEX_B_MSB:AJG_COLOR_INDEX_B_LSB])
            | cfg_wset[INDEX_B_MSB:AJG_COLOR_INDEX_B_LSB];
      end else if (cfg_port_grant) begin
        cfg_index_point_q <= cfg_index_point_step;
        cfg_index_g_q     <= cfg_table_lut ? cfg_g_next : cfg_index_g_q;
        cfg_index_b_q     <= cfg_table_lut ? cfg_b_next : cfg_index_b_q;
      end

      if (cfg_wr_color_data_b) begin
        cfg_data_b_q <= cfg_data_b_write;
      end else if (cfg_data_b_load) begin
        cfg_data_b_q <= cfg_rdata_b;
      end
    end
  end

  // READ WORDS
  reg [WORD_W-1:0] cfg_ctrl_word;
  reg [WORD_W-1:0] cfg_table_word;
  reg [WORD_W-1:0] cfg_index_word;
  reg [WORD_W-1:0] cfg_entry_word;

  always @(*) begin
    cfg_ctrl_word = {WORD_W{1'b0}};
    cfg_ctrl_word[AJG_COLOR_DG_EN] = cfg_shadow_dg_en_q;
    cfg_ctrl_word[AJG_COLOR_RG_EN] = cfg_shadow_rg_en_q;
    cfg_ctrl_word[AJG_COLOR_LUT_EN] = cfg_shadow_lut_en_q;
    cfg_ctrl_word[AJG_COLOR_SET] = cfg_shadow_color_set_q;

    cfg_table_word = {WORD_W{1'b0}};
    cfg_table_word[AJG_COLOR_TABLE_MSB:AJG_COLOR_TABLE_LSB] = cfg_table_sel_q;
    cfg_table_word[AJG_COLOR_TABLE_SET] = cfg_table_set_q;

    cfg_index_word = {WORD_W{1'b0}};
    cfg_index_word[POINT_W-1:0] = cfg_index_point_q;
    cfg_index_word[INDEX_G_MSB:AJG_COLOR_INDEX_G_LSB] = cfg_index_g_q;
    cfg_index_word[INDEX_B_MSB:AJG_COLOR_INDEX_B_LSB] = cfg_index_b_q;

    // Only the cycle that completes a read carries an entry.
    cfg_entry_word = {WORD_W{1'b0}};
    if (cfg_port_read_q) begin
      if (cfg_table_lut) begin
        cfg_entry_word[R_MSB:R_LSB] = clr_tbl_rdata[COMP_W-1:0];
        cfg_entry_word[G_MSB:G_LSB] = clr_tbl_rdata[2*COMP_W-1:COMP_W];
      end else if (cfg_table_rg) begin
        cfg_entry_word[AJG_RG_POINT_W-1:0] = clr_tbl_rdata[AJG_RG_POINT_W-1:0];
      end else begin
        cfg_entry_word[AJG_DG_POINT_W-1:0] = clr_tbl_rdata[AJG_DG_POINT_W-1:0];
      end
    end
  end

  assign cfg_color_ctrl_word = cfg_ctrl_word;
  assign cfg_color_table_word = cfg_table_word;
  assign cfg_color_index_word = cfg_index_word;
  assign cfg_color_data_word = cfg_entry_word;
  assign cfg_color_data_b_word = {{(WORD_W - COMP_W) {1'b0}}, cfg_data_b_q};

  // APB RESPONSE
  assign cfg_color_wait = cfg_data_access && !cfg_port_done;
  assign cfg_color_refused = cfg_port_busy_q && cfg_port_refuse_q;

endmodule
