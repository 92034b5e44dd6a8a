// Proof harness for table access against pixel reads in ajg_clr
module ajg_clr_formal (
    input logic clk,
    input logic rst_n,
    input logic cfg_dg_en,
    input logic cfg_rg_en,
    input logic cfg_lut_en,
    input logic cfg_color_set,
    input logic cfg_ovl_en,
    input logic [7:0] cfg_ovl_alpha,
    input logic cfg_tbl_req,
    input logic cfg_tbl_write,
    input logic [2:0] cfg_tbl_sel,
    input logic cfg_tbl_set,
    input logic [14:0] cfg_tbl_index,
    input logic [38:0] cfg_tbl_wdata,
    input logic cvt_pix_valid,
    input logic cvt_pix_empty,
    input logic [29:0] cvt_pix0,
    input logic [29:0] cvt_pix1,
    input logic [1:0] tgen_de_ovl,
    input logic [29:0] cvt_ovl_pix0,
    input logic [29:0] cvt_ovl_pix1,
    input logic [9:0] cvt_ovl_alpha0,
    input logic [9:0] cvt_ovl_alpha1
);

  `include "ajg_defs.vh"

  localparam int LANES = 2;
  localparam int COMPS = 3;
  localparam int SUBTABLES = 8;

  logic clr_tbl_grant;
  logic rst_sync_n;
  logic rst_tbl_n;

  // RESETS
  // Both come from the block's synchronizer, so the table reset follows the
  // reset by two edges and is released with it.
  ajg_rst_sync u_rst_sync (
      .clk              (clk),
      .rst_n_in         (rst_n),
      .rst_n_out        (rst_sync_n),
      .rst_n_clocked_out(rst_tbl_n)
  );

  // UNIT
  // The RAMs are black boxes, so their data is free and only their enables
  // are checked.
  ajg_clr u_clr (
      .clk          (clk),
      .rst_n        (rst_sync_n),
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
      .clr_tbl_rdata(),
      .cvt_pix_valid(cvt_pix_valid),
      .cvt_pix_empty(cvt_pix_empty),
      .cvt_pix0     (cvt_pix0),
      .cvt_pix1     (cvt_pix1),
      .tgen_de_ovl  (tgen_de_ovl),
      .cvt_ovl_pix0 (cvt_ovl_pix0),
      .cvt_ovl_pix1 (cvt_ovl_pix1),
      .cvt_ovl_alpha0(cvt_ovl_alpha0),
      .cvt_ovl_alpha1(cvt_ovl_alpha1),
      .clr_pix_valid(),
      .clr_pix_empty(),
      .clr_pix0     (),
      .clr_pix1     ()
  );

  // The first cycle is always in reset.
  logic started_q = 1'b0;
  always_ff @(posedge clk) started_q <= 1'b1;
  always_comb if (!started_q) assume (!rst_n);

  // The table port runs on until an edge takes the table reset.
  logic tbl_reset_q = 1'b0;
  always_ff @(posedge clk) tbl_reset_q <= !rst_tbl_n;

  // PIXEL READ MODEL
  // A stage reads its RAMs for a valid pair in its read cycle, with the
  // enable of the cycle before.
  logic [AJG_CLR_LUT_READ-1:0] valid_q;
  logic dg_en_q;
  logic rg_en_q;
  logic lut_en_q;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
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

  // TABLE PORT
  wire sel_dg = cfg_tbl_sel <= AJG_TBL_DG_B;
  wire sel_rg = cfg_tbl_sel >= AJG_TBL_RG_R && cfg_tbl_sel <= AJG_TBL_RG_B;
  wire sel_lut = cfg_tbl_sel == AJG_TBL_LUT;
  wire sel_busy = (sel_dg && dg_busy) || (sel_rg && rg_busy) || (sel_lut && lut_busy);
  wire tbl_write = clr_tbl_grant && cfg_tbl_write;

  always_comb begin
    if (tbl_reset_q) begin
      a_no_grant_in_reset : assert (!clr_tbl_grant);
    end
    if (rst_sync_n) begin
      a_grant_req : assert (!clr_tbl_grant || cfg_tbl_req);
      a_grant_busy : assert (!clr_tbl_grant || !sel_busy);
      a_grant_idle :
      assert (!(u_clr.clr_live_q && cfg_tbl_req && (sel_dg || sel_rg || sel_lut) && !sel_busy)
          || clr_tbl_grant);
    end
  end

  // CURVE RAMS
  // A pixel read holds the RAM for itself, and a write reaches a RAM only in
  // a granted write of its own table. The overlay's degamma copies follow
  // the same rule and take no table read.
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    for (genvar comp = 0; comp < COMPS; comp++) begin : g_comp
      wire dg_even_ce = u_clr.g_lane[lane].g_comp[comp].u_dg.clr_even_ce;
      wire dg_even_we = u_clr.g_lane[lane].g_comp[comp].u_dg.clr_even_we;
      wire dg_odd_ce = u_clr.g_lane[lane].g_comp[comp].u_dg.clr_odd_ce;
      wire dg_odd_we = u_clr.g_lane[lane].g_comp[comp].u_dg.clr_odd_we;
      wire dg_pixel_addr = u_clr.g_lane[lane].g_comp[comp].u_dg.clr_read_s1;
      wire rg_even_ce = u_clr.g_lane[lane].g_comp[comp].u_rg.clr_even_ce;
      wire rg_even_we = u_clr.g_lane[lane].g_comp[comp].u_rg.clr_even_we;
      wire rg_odd_ce = u_clr.g_lane[lane].g_comp[comp].u_rg.clr_odd_ce;
      wire rg_odd_we = u_clr.g_lane[lane].g_comp[comp].u_rg.clr_odd_we;
      wire rg_pixel_addr = u_clr.g_lane[lane].g_comp[comp].u_rg.clr_read_s1;
      wire dg_ovl_even_ce = u_clr.g_lane[lane].g_comp[comp].g_ovl.u_dg_ovl.clr_even_ce;
      wire dg_ovl_even_we = u_clr.g_lane[lane].g_comp[comp].g_ovl.u_dg_ovl.clr_even_we;
      wire dg_ovl_odd_ce = u_clr.g_lane[lane].g_comp[comp].g_ovl.u_dg_ovl.clr_odd_ce;
      wire dg_ovl_odd_we = u_clr.g_lane[lane].g_comp[comp].g_ovl.u_dg_ovl.clr_odd_we;
      wire dg_ovl_pixel_addr = u_clr.g_lane[lane].g_comp[comp].g_ovl.u_dg_ovl.clr_read_s1;
      wire dg_own = tbl_write && cfg_tbl_sel == AJG_TBL_DG_R + comp;
      wire rg_own = tbl_write && cfg_tbl_sel == AJG_TBL_RG_R + comp;

      always_comb begin
        if (rst_sync_n) begin
          if (dg_busy) begin
            a_dg_read :
            assert (dg_even_ce && !dg_even_we && dg_odd_ce && !dg_odd_we && dg_pixel_addr);
            a_dg_ovl_read :
            assert (dg_ovl_even_ce && !dg_ovl_even_we && dg_ovl_odd_ce && !dg_ovl_odd_we &&
                dg_ovl_pixel_addr);
          end
          if (!dg_busy) begin
            a_dg_ovl_no_read : assert (!(dg_ovl_even_ce || dg_ovl_odd_ce) || tbl_write);
          end
          if (rg_busy) begin
            a_rg_read :
            assert (rg_even_ce && !rg_even_we && rg_odd_ce && !rg_odd_we && rg_pixel_addr);
          end
        end
        a_dg_write : assert (!(dg_even_we || dg_odd_we) || dg_own);
        a_dg_ovl_write : assert (!(dg_ovl_even_we || dg_ovl_odd_we) || dg_own);
        a_rg_write : assert (!(rg_even_we || rg_odd_we) || rg_own);
      end
    end

    // 3D LUT RAMS
    for (genvar sub = 0; sub < SUBTABLES; sub++) begin : g_sub
      wire lut_ce = u_clr.g_lane[lane].u_lut.g_sub[sub].clr_ram_ce;
      wire lut_we = u_clr.g_lane[lane].u_lut.g_sub[sub].clr_ram_we;
      wire lut_pixel_addr = u_clr.g_lane[lane].u_lut.clr_read_s11;
      wire lut_own = tbl_write && sel_lut;

      always_comb begin
        if (rst_sync_n) begin
          if (lut_busy) begin
            a_lut_read : assert (lut_ce && !lut_we && lut_pixel_addr);
          end
        end
        a_lut_write : assert (!lut_we || lut_own);
      end
    end
  end

  // COVER
  logic req_wait_q;
  logic dg_busy_q;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      req_wait_q <= 1'b0;
      dg_busy_q  <= 1'b0;
    end else begin
      req_wait_q <= cfg_tbl_req && !clr_tbl_grant;
      dg_busy_q  <= dg_busy;
    end
  end

  always_comb begin
    if (rst_sync_n) begin
      c_dg_write_before_read : cover (tbl_write && sel_dg && cvt_pix_valid && cfg_dg_en);
      c_dg_ovl_write_after_read :
      cover (u_clr.g_lane[1].g_comp[2].g_ovl.u_dg_ovl.clr_odd_we && req_wait_q && dg_busy_q);
      c_rg_write_after_wait : cover (tbl_write && sel_rg && req_wait_q);
      c_lut_write_after_wait : cover (tbl_write && sel_lut && req_wait_q);
      c_lut_read_busy : cover (lut_busy && cfg_tbl_req && sel_lut);
      c_all_busy : cover (dg_busy && rg_busy && lut_busy);
    end
  end

endmodule
