// Color unit depth, RAM access, table port and blend checks
module ajg_clr_chk (
    clk,
    rst_n,
    rst_tbl_n,
    cfg_dg_en,
    cfg_rg_en,
    cfg_lut_en,
    cfg_tbl_req,
    cfg_tbl_write,
    cfg_tbl_sel,
    cfg_tbl_set,
    cfg_tbl_index,
    cfg_tbl_wdata,
    clr_tbl_grant,
    clr_tbl_rdata,
    cvt_pix_valid,
    cvt_pix_empty,
    clr_pix_valid,
    clr_pix_empty,
    live,
    dg_read,
    rg_read,
    lut_read,
    dg_tbl_even,
    dg_tbl_odd,
    rg_tbl_even,
    rg_tbl_odd,
    lut_tbl,
    dg_ovl_even,
    dg_ovl_odd,
    ovl_inside,
    base_s5,
    over_s5,
    blend_s8
);

  `include "ajg_defs.vh"

  parameter OVERLAY = 1;

  localparam int LANES = 2;
  localparam int COMPS = 3;
  localparam int CURVES = LANES * COMPS;
  localparam int SUBTABLES = 8;
  localparam int NODE_W = AJG_TBL_INDEX_W / COMPS;

  input logic clk;
  input logic rst_n;
  input logic rst_tbl_n;
  input logic cfg_dg_en;
  input logic cfg_rg_en;
  input logic cfg_lut_en;
  input logic cfg_tbl_req;
  input logic cfg_tbl_write;
  input logic [AJG_TBL_SEL_W-1:0] cfg_tbl_sel;
  input logic cfg_tbl_set;
  input logic [AJG_TBL_INDEX_W-1:0] cfg_tbl_index;
  input logic [AJG_LUT_ENTRY_W-1:0] cfg_tbl_wdata;
  input logic clr_tbl_grant;
  input logic [AJG_LUT_ENTRY_W-1:0] clr_tbl_rdata;
  input logic cvt_pix_valid;
  input logic cvt_pix_empty;
  input logic clr_pix_valid;
  input logic clr_pix_empty;
  input logic live;  // out of reset for a full cycle
  input logic dg_read;
  input logic rg_read;
  input logic lut_read;
  input logic [CURVES-1:0] dg_tbl_even;
  input logic [CURVES-1:0] dg_tbl_odd;
  input logic [CURVES-1:0] rg_tbl_even;
  input logic [CURVES-1:0] rg_tbl_odd;
  input logic [LANES*SUBTABLES-1:0] lut_tbl;
  input logic [CURVES-1:0] dg_ovl_even;  // the overlay's degamma copies
  input logic [CURVES-1:0] dg_ovl_odd;
  input logic [LANES-1:0] ovl_inside;  // cycle 0
  input logic [CURVES*AJG_LIN_W-1:0] base_s5;
  input logic [CURVES*AJG_LIN_W-1:0] over_s5;
  input logic [CURVES*AJG_LIN_W-1:0] blend_s8;

  // FIXED DEPTH
  logic [4:0] settle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_q <= '0;
    end else if (settle_q != AJG_CLR_LAT) begin
      settle_q <= settle_q + 1'b1;
    end
  end

  wire settled = (settle_q == AJG_CLR_LAT);

  a_valid_delay :
  assert property (@(posedge clk) disable iff (!rst_n) settled |-> clr_pix_valid == $past(
      cvt_pix_valid, AJG_CLR_LAT
  ));
  a_empty_delay :
  assert property (@(posedge clk) disable iff (!rst_n) settled |-> clr_pix_empty == $past(
      cvt_pix_empty, AJG_CLR_LAT
  ));

  // PIXEL READS
  // A stage reads its RAMs for a valid pair in its read cycle, with the
  // enable it took in the cycle before.
  logic [AJG_CLR_LUT_READ-1:0] valid_q;
  logic dg_en_q;
  logic rg_en_q;
  logic lut_en_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q  <= '0;
      dg_en_q  <= 1'b0;
      rg_en_q  <= 1'b0;
      lut_en_q <= 1'b0;
    end else begin
      valid_q  <= {valid_q[AJG_CLR_LUT_READ-2:0], cvt_pix_valid};
      dg_en_q  <= cfg_dg_en;
      rg_en_q  <= cfg_rg_en;
      lut_en_q <= cfg_lut_en;
    end
  end

  wire dg_busy = valid_q[AJG_CLR_DG_READ-1] && dg_en_q;
  wire rg_busy = valid_q[AJG_CLR_RG_READ-1] && rg_en_q;
  wire lut_busy = valid_q[AJG_CLR_LUT_READ-1] && lut_en_q;

  a_dg_read :
  assert property (@(posedge clk) disable iff (!rst_n) dg_read == dg_busy);
  a_rg_read :
  assert property (@(posedge clk) disable iff (!rst_n) rg_read == rg_busy);
  a_lut_read :
  assert property (@(posedge clk) disable iff (!rst_n) lut_read == lut_busy);

  // ONE ACCESS A RAM A CYCLE
  // Also between the reset and the table reset, while the RAM flags still run.
  a_dg_ram_shared :
  assert property (@(posedge clk) disable iff (rst_tbl_n !== 1'b1) dg_read |-> !(|{dg_tbl_even, dg_tbl_odd}))
  else $error("degamma RAM read for a pixel and a table access in one cycle");
  a_rg_ram_shared :
  assert property (@(posedge clk) disable iff (rst_tbl_n !== 1'b1) rg_read |-> !(|{rg_tbl_even, rg_tbl_odd}))
  else $error("regamma RAM read for a pixel and a table access in one cycle");
  a_lut_ram_shared :
  assert property (@(posedge clk) disable iff (rst_tbl_n !== 1'b1) lut_read |-> !(|lut_tbl))
  else $error("3D LUT RAM read for a pixel and a table access in one cycle");
  a_dg_ovl_ram_shared :
  assert property (@(posedge clk) disable iff (rst_tbl_n !== 1'b1) dg_read |-> !(|{dg_ovl_even, dg_ovl_odd}))
  else $error("overlay degamma RAM read for a pixel and a table access in one cycle");

  // TABLE PORT
  wire sel_dg = cfg_tbl_sel <= AJG_TBL_DG_B;
  wire sel_rg = cfg_tbl_sel >= AJG_TBL_RG_R && cfg_tbl_sel <= AJG_TBL_RG_B;
  wire sel_lut = cfg_tbl_sel == AJG_TBL_LUT;
  wire sel_busy = (sel_dg && dg_busy) || (sel_rg && rg_busy) || (sel_lut && lut_busy);
  wire [NODE_W-1:0] node_r = cfg_tbl_index[0+:NODE_W];
  wire [NODE_W-1:0] node_g = cfg_tbl_index[NODE_W+:NODE_W];
  wire [NODE_W-1:0] node_b = cfg_tbl_index[2*NODE_W+:NODE_W];
  wire [7:0] point = cfg_tbl_index[7:0];

  a_tbl_legal :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_tbl_req |->
      (sel_dg && point < AJG_DG_POINTS) || (sel_rg && point < AJG_RG_POINTS) ||
      (sel_lut && node_r < AJG_LUT_NODES && node_g < AJG_LUT_NODES && node_b < AJG_LUT_NODES))
  else $error("table access outside the tables");
  // The table port runs on until the table reset, which comes two edges after
  // the reset. A simulation may also start with the table reset already low
  // and the registers at random values, so the check starts at the second
  // edge in the table reset.
  logic reset_edge_q = 1'b0;

  always_ff @(posedge clk) reset_edge_q <= !rst_tbl_n;

  a_no_grant_in_reset :
  assert property (@(posedge clk) !rst_tbl_n && reset_edge_q |-> !clr_tbl_grant);
  a_grant_req :
  assert property (@(posedge clk) disable iff (rst_tbl_n !== 1'b1) clr_tbl_grant |-> cfg_tbl_req);
  // No access is taken in the first cycle after reset.
  a_grant_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      live && cfg_tbl_req && !sel_busy |-> clr_tbl_grant)
  else $error("table access kept waiting while its RAMs are idle");
  a_grant_busy :
  assert property (@(posedge clk) disable iff (!rst_n) clr_tbl_grant |-> !sel_busy);

  // TABLE RAM ENABLES
  // A write reaches the one RAM of each lane that holds the entry, and a
  // read the one RAM of lane 0.
  logic [CURVES-1:0] dg_even_exp;
  logic [CURVES-1:0] dg_odd_exp;
  logic [CURVES-1:0] rg_even_exp;
  logic [CURVES-1:0] rg_odd_exp;
  logic [LANES*SUBTABLES-1:0] lut_exp;

  always_comb begin
    dg_even_exp = '0;
    dg_odd_exp  = '0;
    rg_even_exp = '0;
    rg_odd_exp  = '0;
    lut_exp     = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (clr_tbl_grant && (lane == 0 || cfg_tbl_write)) begin
        if (sel_dg) begin
          dg_even_exp[lane*COMPS+cfg_tbl_sel-AJG_TBL_DG_R] = !cfg_tbl_index[0];
          dg_odd_exp[lane*COMPS+cfg_tbl_sel-AJG_TBL_DG_R]  = cfg_tbl_index[0];
        end
        if (sel_rg) begin
          rg_even_exp[lane*COMPS+cfg_tbl_sel-AJG_TBL_RG_R] = !cfg_tbl_index[0];
          rg_odd_exp[lane*COMPS+cfg_tbl_sel-AJG_TBL_RG_R]  = cfg_tbl_index[0];
        end
        if (sel_lut) begin
          lut_exp[lane*SUBTABLES+{node_r[0], node_g[0], node_b[0]}] = 1'b1;
        end
      end
    end
  end

  a_tbl_enables :
  assert property (@(posedge clk) disable iff (rst_tbl_n !== 1'b1) {
      dg_tbl_even, dg_tbl_odd, rg_tbl_even, rg_tbl_odd, lut_tbl
  } == {
      dg_even_exp, dg_odd_exp, rg_even_exp, rg_odd_exp, lut_exp
  })
  else $error("table access enables the wrong RAMs");

  // The overlay's degamma copies take the writes of both lanes and no read.
  wire [CURVES-1:0] write_mask = (OVERLAY != 0 && cfg_tbl_write) ? '1 : '0;

  a_tbl_ovl_enables :
  assert property (@(posedge clk) disable iff (rst_tbl_n !== 1'b1)
      {dg_ovl_even, dg_ovl_odd} == {dg_even_exp & write_mask, dg_odd_exp & write_mask})
  else $error("table access enables the wrong overlay degamma RAMs");

  // READ BACK
  // Every entry written is kept here, and a read of it must return it in
  // the next cycle. The tables are not reset, and neither is this copy. A
  // grant writes its entry in reset too, as the RAM pins then still hold it.
  logic [AJG_LUT_ENTRY_W-1:0] shadow[int unsigned];
  logic read_check_q;
  logic [AJG_LUT_ENTRY_W-1:0] read_expect_q;

  wire [31:0] tbl_key = {cfg_tbl_sel, cfg_tbl_set, sel_lut ? cfg_tbl_index : 15'(point)};
  wire [AJG_LUT_ENTRY_W-1:0] tbl_entry = sel_dg ? AJG_LUT_ENTRY_W'(cfg_tbl_wdata[AJG_DG_POINT_W-1:0]) :
      sel_rg ? AJG_LUT_ENTRY_W'(cfg_tbl_wdata[AJG_RG_POINT_W-1:0]) : cfg_tbl_wdata;

  // The simulator takes only blocking writes to an element of an
  // associative array.
  always @(posedge clk) begin
    read_check_q <= 1'b0;
    if (clr_tbl_grant) begin
      if (cfg_tbl_write) begin
        shadow[tbl_key] = tbl_entry;
      end else if (shadow.exists(tbl_key)) begin
        read_check_q  <= 1'b1;
        read_expect_q <= shadow[tbl_key];
      end
    end
  end

  a_read_data :
  assert property (@(posedge clk) disable iff (!rst_n) read_check_q |-> clr_tbl_rdata == read_expect_q)
  else $error("table read returned %h, last written %h", clr_tbl_rdata, read_expect_q);

  // BLEND
  // Cycle 8 holds the blend of the pair whose degamma values left cycle 4.
  // Outside the rectangle it is the base value, and inside it lies between
  // the two layers' values.
  localparam int BLEND_OUT = AJG_CLR_BLEND + AJG_CLR_BLEND_LAT;

  logic [LANES-1:0] inside_q[BLEND_OUT];  // entry n: the flags of the pair in cycle n + 1

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int n = 0; n < BLEND_OUT; n++) inside_q[n] <= '0;
    end else begin
      inside_q[0] <= ovl_inside;
      for (int n = 1; n < BLEND_OUT; n++) inside_q[n] <= inside_q[n-1];
    end
  end

  function automatic logic between(input logic [AJG_LIN_W-1:0] value, input logic [AJG_LIN_W-1:0] one,
                                   input logic [AJG_LIN_W-1:0] other);
    return (one <= other) ? (value >= one && value <= other) : (value >= other && value <= one);
  endfunction

  wire blend_valid = valid_q[BLEND_OUT-1];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_blend
    for (genvar comp = 0; comp < COMPS; comp++) begin : g_comp
      localparam int LSB = (lane * COMPS + comp) * AJG_LIN_W;

      a_blend_outside :
      assert property (@(posedge clk) disable iff (!rst_n) blend_valid && !inside_q[BLEND_OUT-1][lane] |->
          blend_s8[LSB+:AJG_LIN_W] == $past(base_s5[LSB+:AJG_LIN_W], AJG_CLR_BLEND_LAT))
      else $error("blend changed a pixel outside the overlay");
      a_blend_between :
      assert property (@(posedge clk) disable iff (!rst_n) blend_valid && inside_q[BLEND_OUT-1][lane] |->
          between(blend_s8[LSB+:AJG_LIN_W], $past(base_s5[LSB+:AJG_LIN_W], AJG_CLR_BLEND_LAT),
                  $past(over_s5[LSB+:AJG_LIN_W], AJG_CLR_BLEND_LAT)))
      else $error("blend outside the range of its two layers");
    end
  end

  c_blend_inside :
  cover property (@(posedge clk) disable iff (!rst_n) blend_valid && (&inside_q[BLEND_OUT-1]));

endmodule
