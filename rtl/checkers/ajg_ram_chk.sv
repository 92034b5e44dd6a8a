// Pin timing check of a RAM wrapper whose contents survive a reset
module ajg_ram_chk #(
    parameter int PINS_W = 1,
    parameter bit KEEP_THROUGH_RESET = 1'b0
) (
    input logic clk,
    input logic [PINS_W-1:0] pins  // enables, address and write data
);

  // PINS CHANGE ON RISING EDGES
  // A change in the time step of a rising edge counts as following it, so a
  // reset must fall between edges to be seen here. Checks start at the first
  // edge, because every pin takes its first value before it.
  if (KEEP_THROUGH_RESET) begin : g_check
    realtime edge_time = 0.0;
    bit armed = 1'b0;

    always @(posedge clk) begin
      edge_time = $realtime;
      armed = 1'b1;
    end

    always @(pins) begin
      if (armed && $realtime != edge_time)
        $error(
            "%m: RAM pins changed at %0t, between clock edges (last edge at %0t)",
            $realtime,
            edge_time
        );
    end
  end

endmodule
