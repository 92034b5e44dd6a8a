// Passive record of the R handshakes of one AXI read port.
module ajg_axi_snoop (
    input logic        clk,
    input logic        rst_n,
    input longint      cycle,
    input logic        arvalid,
    input logic        arready,
    input logic [39:0] araddr,
    input logic [2:0]  arid,
    input logic [7:0]  arlen,
    input logic        rvalid,
    input logic        rready,
    input logic [2:0]  rid
);
  typedef struct {
    longint addr;
    int     len;
    int     beat;
    longint ar_cycle;
  } burst_t;

  typedef struct {
    longint addr;
    longint ar_cycle;
    longint r_cycle;
  } beat_t;

  bit recording = 0;
  beat_t beats[$];
  longint stall_cycles;  // RVALID high with RREADY low while recording
  burst_t bursts[8][$];

  function automatic void clear();
    beats.delete();
    stall_cycles = 0;
  endfunction

  always @(posedge clk or negedge rst_n) begin : step
    burst_t burst;
    beat_t beat;
    if (!rst_n) begin
      for (int id = 0; id < 8; id++) bursts[id].delete();
    end else begin
      if (arvalid === 1'b1 && arready === 1'b1) begin
        burst.addr = araddr;
        burst.len = arlen + 1;
        burst.beat = 0;
        burst.ar_cycle = cycle;
        bursts[arid].push_back(burst);
      end
      if (rvalid === 1'b1 && rready === 1'b1 && bursts[rid].size() > 0) begin
        burst = bursts[rid][0];
        beat.addr = burst.addr + 32 * burst.beat;
        beat.ar_cycle = burst.ar_cycle;
        beat.r_cycle = cycle;
        if (recording) beats.push_back(beat);
        bursts[rid][0].beat++;
        if (bursts[rid][0].beat == burst.len) void'(bursts[rid].pop_front());
      end
      if (recording && rvalid === 1'b1 && rready !== 1'b1) stall_cycles++;
    end
  end

endmodule
