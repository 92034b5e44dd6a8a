// Known control outputs of a netlist started from unknown register values.
module ajg_known_outputs (
    input logic clk,
    input logic rst_n,
    input logic apb_pready,
    input logic apb_pslverr,
    input logic axi_arvalid,
    input logic axi_rready,
    input logic pix_valid,
    input logic pix_line_start,
    input logic pix_frame_start,
    input logic frame_lock_out,
    input logic irq
);

  logic reset_seen = 1'b0;
  logic known_reported = 1'b0;

  // The reset clears the controls at once, so from the first edge after
  // rst_n was seen low every one of them must be 0 or 1.
  always @(posedge clk) begin
    if (reset_seen && $isunknown({apb_pready, apb_pslverr, axi_arvalid, axi_rready, pix_valid,
                                  pix_line_start, pix_frame_start, frame_lock_out, irq}))
      $error("control output unknown at %0t: pready %b pslverr %b arvalid %b rready %b pix_valid %b line_start %b frame_start %b lock %b irq %b",
             $time, apb_pready, apb_pslverr, axi_arvalid, axi_rready, pix_valid, pix_line_start,
             pix_frame_start, frame_lock_out, irq);
    if (reset_seen && rst_n && !known_reported) begin
      $display("control outputs known through reset, released at %0t", $time);
      known_reported <= 1'b1;
    end
    if (rst_n === 1'b0) reset_seen <= 1'b1;
  end

endmodule

bind tb ajg_known_outputs u_known_outputs (
    .clk            (clk),
    .rst_n          (rst_n),
    .apb_pready     (apb_pready),
    .apb_pslverr    (apb_pslverr),
    .axi_arvalid    (axi_arvalid),
    .axi_rready     (axi_rready),
    .pix_valid      (pix_valid),
    .pix_line_start (pix_line_start),
    .pix_frame_start(pix_frame_start),
    .frame_lock_out (frame_lock_out),
    .irq            (irq)
);
