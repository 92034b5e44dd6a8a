// Top-level testbench of ajg_top.
module tb #(
    parameter int MAX_LINE = 512,
    parameter int OVERLAY = 1
);
  import ajg_tb_pkg::*;

  // CLOCK, RESET AND CYCLE COUNT
  logic clk = 0;
  logic rst_n = 1;
  longint cycle = 0;

  always #1111 clk = ~clk;  // 450 MHz at the default 1 ps unit

  always @(posedge clk) cycle <= cycle + 1;

  // DUT PORTS
  logic         apb_psel;
  logic         apb_penable;
  logic         apb_pwrite;
  logic [11:0]  apb_paddr;
  logic [31:0]  apb_pwdata;
  logic [3:0]   apb_pstrb;
  logic [2:0]   apb_pprot;
  logic         apb_pready;
  logic [31:0]  apb_prdata;
  logic         apb_pslverr;
  logic         axi_arvalid;
  logic         axi_arready;
  logic [39:0]  axi_araddr;
  logic [2:0]   axi_arid;
  logic [7:0]   axi_arlen;
  logic [2:0]   axi_arsize;
  logic [1:0]   axi_arburst;
  logic         axi_arlock;
  logic [3:0]   axi_arcache;
  logic [2:0]   axi_arprot;
  logic [3:0]   axi_arqos;
  logic         axi_rvalid;
  logic         axi_rready;
  logic [2:0]   axi_rid;
  logic [255:0] axi_rdata;
  logic [1:0]   axi_rresp;
  logic         axi_rlast;
  logic         pix_valid;
  logic [59:0]  pix_data;
  logic         pix_line_start;
  logic         pix_frame_start;
  logic         frame_lock_in = 0;
  logic         frame_lock_out;
  logic         irq;

  // A synthesized netlist is built for one size and takes no parameter.
`ifdef AJG_GATES
  ajg_top dut (
`else
  ajg_top #(
      .MAX_LINE(MAX_LINE),
      .OVERLAY (OVERLAY)
  ) dut (
`endif
      .clk            (clk),
      .rst_n          (rst_n),
      .apb_psel       (apb_psel),
      .apb_penable    (apb_penable),
      .apb_pwrite     (apb_pwrite),
      .apb_paddr      (apb_paddr),
      .apb_pwdata     (apb_pwdata),
      .apb_pstrb      (apb_pstrb),
      .apb_pprot      (apb_pprot),
      .apb_pready     (apb_pready),
      .apb_prdata     (apb_prdata),
      .apb_pslverr    (apb_pslverr),
      .axi_arvalid    (axi_arvalid),
      .axi_arready    (axi_arready),
      .axi_araddr     (axi_araddr),
      .axi_arid       (axi_arid),
      .axi_arlen      (axi_arlen),
      .axi_arsize     (axi_arsize),
      .axi_arburst    (axi_arburst),
      .axi_arlock     (axi_arlock),
      .axi_arcache    (axi_arcache),
      .axi_arprot     (axi_arprot),
      .axi_arqos      (axi_arqos),
      .axi_rvalid     (axi_rvalid),
      .axi_rready     (axi_rready),
      .axi_rid        (axi_rid),
      .axi_rdata      (axi_rdata),
      .axi_rresp      (axi_rresp),
      .axi_rlast      (axi_rlast),
      .pix_valid      (pix_valid),
      .pix_data       (pix_data),
      .pix_line_start (pix_line_start),
      .pix_frame_start(pix_frame_start),
      .frame_lock_in  (frame_lock_in),
      .frame_lock_out (frame_lock_out),
      .irq            (irq)
  );

  // TESTBENCH COMPONENTS
  ajg_apb_driver apb (
      .clk    (clk),
      .cycle  (cycle),
      .psel   (apb_psel),
      .penable(apb_penable),
      .pwrite (apb_pwrite),
      .paddr  (apb_paddr),
      .pwdata (apb_pwdata),
      .pstrb  (apb_pstrb),
      .pprot  (apb_pprot),
      .pready (apb_pready),
      .prdata (apb_prdata),
      .pslverr(apb_pslverr)
  );

  ajg_axi_slave mem (
      .clk    (clk),
      .rst_n  (rst_n),
      .cycle  (cycle),
      .arvalid(axi_arvalid),
      .arready(axi_arready),
      .araddr (axi_araddr),
      .arid   (axi_arid),
      .arlen  (axi_arlen),
      .arsize (axi_arsize),
      .arburst(axi_arburst),
      .arlock (axi_arlock),
      .arcache(axi_arcache),
      .arprot (axi_arprot),
      .arqos  (axi_arqos),
      .rvalid (axi_rvalid),
      .rready (axi_rready),
      .rid    (axi_rid),
      .rdata  (axi_rdata),
      .rresp  (axi_rresp),
      .rlast  (axi_rlast)
  );

  ajg_out_monitor #(
      .MAX_LINE(MAX_LINE)
  ) mon (
      .clk            (clk),
      .rst_n          (rst_n),
      .cycle          (cycle),
      .psel           (apb_psel),
      .penable        (apb_penable),
      .pwrite         (apb_pwrite),
      .paddr          (apb_paddr),
      .pwdata         (apb_pwdata),
      .pstrb          (apb_pstrb),
      .pready         (apb_pready),
      .pslverr        (apb_pslverr),
      .pix_valid      (pix_valid),
      .pix_data       (pix_data),
      .pix_line_start (pix_line_start),
      .pix_frame_start(pix_frame_start),
      .frame_lock_out (frame_lock_out)
  );

  // IRQ WATCHER
  longint irq_rises[$];
  logic irq_last = 0;

  always @(posedge clk) begin
    if (irq === 1'b1 && irq_last !== 1'b1) irq_rises.push_back(cycle);
    irq_last <= irq;
  end

  // QUIET OUTPUTS IN RESET
  // Outputs stay low through the cycle before quiet_until (internal reset).
  longint quiet_until = 2;

  always @(posedge clk) begin
    // From the first edge: a random start can hold the internal reset low
    // from time 0 with no edge to apply it before then.
    if (cycle > 0 && (cycle < quiet_until || !rst_n))
      if (apb_pready === 1'b1 || axi_arvalid === 1'b1 || axi_rready === 1'b1 || pix_valid === 1'b1 ||
          frame_lock_out === 1'b1 || irq === 1'b1)
        tb_error($sformatf("output high in reset, cycle %0d: pready %b arvalid %b rready %b pix_valid %b lock %b irq %b",
                           cycle, apb_pready, axi_arvalid, axi_rready, pix_valid, frame_lock_out, irq));
  end

  // WATCHDOG
  longint cycle_limit = 2_000_000;
  string test_name = "none";

  always @(posedge clk)
    if (cycle > cycle_limit) begin
      $display("FAIL %s: watchdog, no progress after %0d cycles", test_name, cycle);
      $fatal(1, "watchdog");
    end

  `include "ajg_tb_pair.svh"

  // TESTS
  `include "ajg_tb_tests.svh"
  `include "ajg_tb_tests_pair.svh"
  `include "ajg_tb_tests_yuv.svh"
  `include "ajg_tb_tests_color.svh"
  `include "ajg_tb_tests_shift.svh"
  `include "ajg_tb_tests_shift_eye.svh"
  `include "ajg_tb_tests_mutant_shift.svh"
  `include "ajg_tb_tests_overlay.svh"
  `include "ajg_tb_tests_comp.svh"
  `include "ajg_tb_tests_comp_fail.svh"
  `include "ajg_tb_tests_comp_bound.svh"
  `include "ajg_tb_tests_latch.svh"
  `include "ajg_tb_tests_commit.svh"

  initial begin
    int seed;
    seed = 1;
    // the model and the register mirror follow the build under test
    overlay_built = OVERLAY != 0;
    ajg_model_overlay_built(OVERLAY);
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "rot90_small_linear";
    void'($value$plusargs("SEED=%d", seed));
    run_test(test_name, seed);
    if (error_count == 0) begin
      $display("PASS %s", test_name);
      $finish;
    end else begin
      $display("FAIL %s: %s", test_name, first_error);
      $fatal(1, "%0d errors", error_count);
    end
  end

endmodule
