module ajg_apb_driver (
    input  logic        clk,
    input  longint      cycle,
    output logic        psel,
    output logic        penable,
    output logic        pwrite,
    output logic [11:0] paddr,
    output logic [31:0] pwdata,
    output logic [3:0]  pstrb,
    output logic [2:0]  pprot,
    input  logic        pready,
    input  logic [31:0] prdata,
    input  logic        pslverr
);
  import ajg_tb_pkg::*;

  localparam int WAIT_LIMIT = 64;

  longint last_access;  // first access cycle of the last transfer
  longint last_done;  // cycle in which the last transfer completed
  logic [31:0] last_rdata;
  bit last_slverr;
  logic [11:0] last_addr;
  bit last_write;
  bit busy;

  initial begin
    psel = 0;
    penable = 0;
    pwrite = 0;
    paddr = 0;
    pwdata = 0;
    pstrb = 0;
    pprot = 0;
    busy = 0;
  end

  // Drives setup in the next cycle and access in the one after, then waits
  // for PREADY. Signals change with nonblocking assignments at the edge so
  // that the DUT samples them one cycle later. access_cycle is the first
  // cycle of the access phase (A) and done_cycle the one with PREADY high.
  task automatic access(input bit write, input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb,
                        input int wait_limit, output logic [31:0] rdata, output bit slverr,
                        output longint access_cycle, output longint done_cycle);
    int waited = 0;

    while (busy) @(posedge clk);
    busy = 1;
    psel <= 1;
    penable <= 0;
    pwrite <= write;
    paddr <= addr;
    pwdata <= write ? data : $urandom;
    pstrb <= write ? strb : 4'h0;
    pprot <= 3'($urandom);
    @(posedge clk);
    penable <= 1;
    @(posedge clk);
    access_cycle = cycle;
    last_access = cycle;
    while (pready !== 1'b1) begin
      waited++;
      if (waited > wait_limit) begin
        tb_error($sformatf("APB %s 0x%03h: no PREADY after %0d cycles", write ? "write" : "read", addr,
                           waited));
        break;
      end
      @(posedge clk);
    end
    done_cycle = cycle;
    last_done = cycle;
    last_addr = addr;
    last_write = write;
    rdata = prdata;
    last_rdata = prdata;
    slverr = pready === 1'b1 && pslverr === 1'b1;
    last_slverr = slverr;
    if (pready === 1'b1 && pslverr !== 1'b0 && pslverr !== 1'b1)
      tb_error($sformatf("APB %s 0x%03h: PSLVERR %b", write ? "write" : "read", addr, pslverr));
    penable <= 0;
    busy = 0;
  endtask

  task automatic transfer(input bit write, input logic [11:0] addr, input logic [31:0] data,
                          input logic [3:0] strb, input bit expect_err, input int wait_limit,
                          output logic [31:0] rdata);
    bit slverr;
    longint access_cycle, done_cycle;
    access(write, addr, data, strb, wait_limit, rdata, slverr, access_cycle, done_cycle);
    if (pready === 1'b1 && slverr !== expect_err)
      tb_error($sformatf("APB %s 0x%03h: PSLVERR %b, expected %b", write ? "write" : "read", addr, slverr,
                         expect_err));
  endtask

  // PSEL drops at the falling edge after a transfer with no successor. A
  // back-to-back transfer would otherwise write it low and then high at one
  // edge, and under Verilator the first of the two writes wins.
  always @(negedge clk) if (!busy) psel <= 0;

  task automatic write(input logic [11:0] addr, input logic [31:0] data, input bit expect_err = 0,
                       input logic [3:0] strb = 4'hF);
    logic [31:0] unused;
    transfer(1, addr, data, strb, expect_err, WAIT_LIMIT, unused);
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] data, input bit expect_err = 0);
    transfer(0, addr, 0, 4'h0, expect_err, WAIT_LIMIT, data);
  endtask

  // Write whose access cycle, and so its completion with no wait states, is
  // exactly cycle done_cycle.
  task automatic write_at(input logic [11:0] addr, input logic [31:0] data, input longint done_cycle);
    logic [31:0] unused;
    if (cycle > done_cycle - 3)
      tb_error($sformatf("APB write 0x%03h at cycle %0d asked too late (now %0d)", addr, done_cycle, cycle));
    while (cycle < done_cycle - 3) @(posedge clk);
    @(posedge clk);
    transfer(1, addr, data, 4'hF, 0, WAIT_LIMIT, unused);
    if (last_done != done_cycle)
      tb_error($sformatf("APB write 0x%03h completed in cycle %0d, wanted %0d", addr, last_done, done_cycle));
  endtask

  // Read that starts now and may wait through a reset
  task automatic read_through_reset(input logic [11:0] addr, output logic [31:0] data,
                                    input int wait_limit);
    transfer(0, addr, 0, 4'h0, 0, wait_limit, data);
  endtask

endmodule
