// Reset synchronizer, asynchronous assert and synchronous release
module ajg_rst_sync (
    clk,
    rst_n_in,
    rst_n_out
);

  input clk;
  input rst_n_in;
  output rst_n_out;

  // Two named flops rather than a vector, so that lint sees the output
  // flop drive resets only
  reg sync_first_q;
  reg sync_out_q;

  always @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      sync_first_q <= 1'b0;
      sync_out_q   <= 1'b0;
    end else begin
      sync_first_q <= 1'b1;
      sync_out_q   <= sync_first_q;
    end
  end

  assign rst_n_out = sync_out_q;

endmodule
