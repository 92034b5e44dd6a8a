// Reset synchronizer with an asynchronously and a synchronously asserted output
module ajg_rst_sync (
    clk,
    rst_n_in,
    rst_n_out,
    rst_n_clocked_out
);

  input clk;
  input rst_n_in;
  output rst_n_out;  // asserted at once, released on a clock edge
  output rst_n_clocked_out;  // asserted and released on clock edges

  // Named flops rather than a vector, so that lint sees the output flops
  // drive resets only
  reg sync_first_q;
  reg sync_out_q;
  reg sync_clocked_q;

  // FIRST STAGE
  // No reset here, so the clocked output sees rst_n_in only through two
  // edges. Both outputs release from this stage and rise on the same edge.
  // rst_n_in is sampled here and clears the output flop below, which lint
  // would otherwise report.
  /* verilator lint_off SYNCASYNCNET */
  always @(posedge clk) begin
    sync_first_q <= rst_n_in;
  end
  /* verilator lint_on SYNCASYNCNET */

  // OUTPUTS
  always @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      sync_out_q <= 1'b0;
    end else begin
      sync_out_q <= sync_first_q;
    end
  end

  always @(posedge clk) begin
    sync_clocked_q <= sync_first_q;
  end

  assign rst_n_out = sync_out_q;
  assign rst_n_clocked_out = sync_clocked_q;

endmodule
