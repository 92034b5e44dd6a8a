// Frame-lock partner of dut and a read snoop on dut, included in tb.

// PARTNER PORTS
logic         pair_on = 0;  // partner in use, its lock pulse reaches dut
logic         rst_b_n = 0;
logic         apb_psel_b;
logic         apb_penable_b;
logic         apb_pwrite_b;
logic [11:0]  apb_paddr_b;
logic [31:0]  apb_pwdata_b;
logic [3:0]   apb_pstrb_b;
logic [2:0]   apb_pprot_b;
logic         apb_pready_b;
logic [31:0]  apb_prdata_b;
logic         apb_pslverr_b;
logic         axi_arvalid_b;
logic         axi_arready_b;
logic [39:0]  axi_araddr_b;
logic [2:0]   axi_arid_b;
logic [7:0]   axi_arlen_b;
logic [2:0]   axi_arsize_b;
logic [1:0]   axi_arburst_b;
logic         axi_arlock_b;
logic [3:0]   axi_arcache_b;
logic [2:0]   axi_arprot_b;
logic [3:0]   axi_arqos_b;
logic         axi_rvalid_b;
logic         axi_rready_b;
logic [2:0]   axi_rid_b;
logic [255:0] axi_rdata_b;
logic [1:0]   axi_rresp_b;
logic         axi_rlast_b;
logic         pix_valid_b;
logic [59:0]  pix_data_b;
logic         pix_line_start_b;
logic         pix_frame_start_b;
logic         frame_lock_out_b;
logic         irq_b;

// LOCK WIRING
// Each instance takes the other's pulse. Outside the pair tests the
// partner stays in reset and dut sees no pulse.
always @* frame_lock_in = pair_on & frame_lock_out_b;

// PARTNER CLOCK
// The partner's clock runs for its first two edges, which apply its reset
// from a random start, and then only once a pair test has started it. An
// idle instance would otherwise be evaluated on every edge, which costs the
// model built by Verilator about a fifth of its run time. The enable changes at the
// falling edge, so the gated clock has no partial pulse.
logic pair_clk_en = 1;
logic clk_b;

always @(negedge clk) pair_clk_en <= pair_on || cycle < 2;
always @* clk_b = clk & pair_clk_en;

`ifdef AJG_GATES
ajg_top dut_b (
`else
ajg_top #(
    .MAX_LINE(MAX_LINE),
    .OVERLAY (OVERLAY)
) dut_b (
`endif
    .clk            (clk_b),
    .rst_n          (rst_b_n),
    .apb_psel       (apb_psel_b),
    .apb_penable    (apb_penable_b),
    .apb_pwrite     (apb_pwrite_b),
    .apb_paddr      (apb_paddr_b),
    .apb_pwdata     (apb_pwdata_b),
    .apb_pstrb      (apb_pstrb_b),
    .apb_pprot      (apb_pprot_b),
    .apb_pready     (apb_pready_b),
    .apb_prdata     (apb_prdata_b),
    .apb_pslverr    (apb_pslverr_b),
    .axi_arvalid    (axi_arvalid_b),
    .axi_arready    (axi_arready_b),
    .axi_araddr     (axi_araddr_b),
    .axi_arid       (axi_arid_b),
    .axi_arlen      (axi_arlen_b),
    .axi_arsize     (axi_arsize_b),
    .axi_arburst    (axi_arburst_b),
    .axi_arlock     (axi_arlock_b),
    .axi_arcache    (axi_arcache_b),
    .axi_arprot     (axi_arprot_b),
    .axi_arqos      (axi_arqos_b),
    .axi_rvalid     (axi_rvalid_b),
    .axi_rready     (axi_rready_b),
    .axi_rid        (axi_rid_b),
    .axi_rdata      (axi_rdata_b),
    .axi_rresp      (axi_rresp_b),
    .axi_rlast      (axi_rlast_b),
    .pix_valid      (pix_valid_b),
    .pix_data       (pix_data_b),
    .pix_line_start (pix_line_start_b),
    .pix_frame_start(pix_frame_start_b),
    .frame_lock_in  (frame_lock_out & pair_on),
    .frame_lock_out (frame_lock_out_b),
    .irq            (irq_b)
);

// PARTNER COMPONENTS
ajg_apb_driver apb_b (
    .clk    (clk),
    .cycle  (cycle),
    .psel   (apb_psel_b),
    .penable(apb_penable_b),
    .pwrite (apb_pwrite_b),
    .paddr  (apb_paddr_b),
    .pwdata (apb_pwdata_b),
    .pstrb  (apb_pstrb_b),
    .pprot  (apb_pprot_b),
    .pready (apb_pready_b),
    .prdata (apb_prdata_b),
    .pslverr(apb_pslverr_b)
);

ajg_axi_slave mem_b (
    .clk    (clk),
    .rst_n  (rst_b_n),
    .cycle  (cycle),
    .arvalid(axi_arvalid_b),
    .arready(axi_arready_b),
    .araddr (axi_araddr_b),
    .arid   (axi_arid_b),
    .arlen  (axi_arlen_b),
    .arsize (axi_arsize_b),
    .arburst(axi_arburst_b),
    .arlock (axi_arlock_b),
    .arcache(axi_arcache_b),
    .arprot (axi_arprot_b),
    .arqos  (axi_arqos_b),
    .rvalid (axi_rvalid_b),
    .rready (axi_rready_b),
    .rid    (axi_rid_b),
    .rdata  (axi_rdata_b),
    .rresp  (axi_rresp_b),
    .rlast  (axi_rlast_b)
);

ajg_pair_monitor #(
    .MAX_LINE(MAX_LINE)
) mon_b (
    .clk            (clk),
    .rst_n          (rst_b_n),
    .cycle          (cycle),
    .active         (pair_on),
    .psel           (apb_psel_b),
    .penable        (apb_penable_b),
    .pwrite         (apb_pwrite_b),
    .paddr          (apb_paddr_b),
    .pwdata         (apb_pwdata_b),
    .pstrb          (apb_pstrb_b),
    .pready         (apb_pready_b),
    .arvalid        (axi_arvalid_b),
    .arready        (axi_arready_b),
    .araddr         (axi_araddr_b),
    .arlen          (axi_arlen_b),
    .pix_valid      (pix_valid_b),
    .pix_data       (pix_data_b),
    .pix_line_start (pix_line_start_b),
    .pix_frame_start(pix_frame_start_b),
    .frame_lock_in  (frame_lock_out & pair_on),
    .frame_lock_out (frame_lock_out_b)
);

// FIRST ACTIVE PAIRS AND LOCK PULSES
longint frame_starts_a[$];
longint frame_starts_b[$];
longint lock_pulses_a[$];

always @(posedge clk) begin
  if (pix_valid === 1'b1 && pix_frame_start === 1'b1) frame_starts_a.push_back(cycle);
  if (pix_valid_b === 1'b1 && pix_frame_start_b === 1'b1) frame_starts_b.push_back(cycle);
  if (frame_lock_out === 1'b1) lock_pulses_a.push_back(cycle);
end

// PARTNER QUIET IN RESET
longint quiet_until_b = 2;

always @(posedge clk)
  if (pair_on && cycle > 0 && (cycle < quiet_until_b || !rst_b_n))
    if (apb_pready_b === 1'b1 || axi_arvalid_b === 1'b1 || axi_rready_b === 1'b1 || pix_valid_b === 1'b1 ||
        frame_lock_out_b === 1'b1 || irq_b === 1'b1)
      tb_error($sformatf("partner output high in reset, cycle %0d: pready %b arvalid %b rready %b pix_valid %b lock %b irq %b",
                         cycle, apb_pready_b, axi_arvalid_b, axi_rready_b, pix_valid_b, frame_lock_out_b, irq_b));

// READ SNOOP ON THE FIRST INSTANCE
ajg_axi_snoop snoop (
    .clk    (clk),
    .rst_n  (rst_n),
    .cycle  (cycle),
    .arvalid(axi_arvalid),
    .arready(axi_arready),
    .araddr (axi_araddr),
    .arid   (axi_arid),
    .arlen  (axi_arlen),
    .rvalid (axi_rvalid),
    .rready (axi_rready),
    .rid    (axi_rid)
);
