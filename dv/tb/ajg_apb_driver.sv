interface ajg_apb_if (
    input logic        clk,
    input longint      cycle,
    input logic        pready,
    input logic [31:0] prdata,
    input logic        pslverr
);
endinterface

package ajg_apb_pkg;
  import ajg_tb_pkg::*;

  typedef enum {
    PINS_SETUP,
    PINS_ACCESS,
    PINS_IDLE
  } phase_t;

  typedef struct {
    phase_t      phase;
    bit          write;
    logic [11:0] addr;
    logic [31:0] data;
    logic [3:0]  strb;
    logic [2:0]  prot;
  } pins_t;

  typedef mailbox #(pins_t) pins_box_t;

  // Module tasks are inlined by Verilator at every call site, and the
  // driver's have thousands. A class method stays out of line, so the
  // transfer itself is one.
  class ajg_apb_port;
    virtual ajg_apb_if bus;
    pins_box_t requests;
    bit busy;
    longint last_access;
    longint last_done;
    logic [31:0] last_rdata;
    bit last_slverr;
    logic [11:0] last_addr;
    bit last_write;

    function new(virtual ajg_apb_if bus, pins_box_t requests);
      this.bus = bus;
      this.requests = requests;
    endfunction

    function void post(phase_t phase, bit write = 0, logic [11:0] addr = 0, logic [31:0] data = 0,
                       logic [3:0] strb = 0, logic [2:0] prot = 0);
      pins_t request;
      request.phase = phase;
      request.write = write;
      request.addr = addr;
      request.data = data;
      request.strb = strb;
      request.prot = prot;
      void'(requests.try_put(request));
    endfunction

    // The caller keeps the handshake's timing in its own process: it claims
    // the bus, posts each phase at its edge and samples PREADY itself, so
    // its code after a transfer runs where it did when the caller drove the
    // pins. Setup follows in the next cycle and access in the one after.
    // access_cycle is the first cycle of the access phase (A) and done_cycle
    // the one with PREADY high.
    task run(input bit write, input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb,
             input int wait_limit, input bit check_err, input bit expect_err, output logic [31:0] rdata,
             output bit slverr, output longint access_cycle, output longint done_cycle);
      int waited = 0;
      logic [31:0] wdata;
      bit ready;

      while (busy) @(posedge bus.clk);
      busy = 1;
      wdata = write ? data : $urandom;
      post(PINS_SETUP, write, addr, wdata, write ? strb : 4'h0, 3'($urandom));
      @(posedge bus.clk);
      post(PINS_ACCESS);
      @(posedge bus.clk);
      access_cycle = bus.cycle;
      last_access = bus.cycle;
      while (bus.pready !== 1'b1) begin
        waited++;
        if (waited > wait_limit) begin
          tb_error($sformatf("APB %s 0x%03h: no PREADY after %0d cycles", write ? "write" : "read", addr,
                             waited));
          break;
        end
        @(posedge bus.clk);
      end

      done_cycle = bus.cycle;
      last_done = bus.cycle;
      last_addr = addr;
      last_write = write;
      rdata = bus.prdata;
      last_rdata = bus.prdata;
      ready = bus.pready === 1'b1;
      slverr = ready && bus.pslverr === 1'b1;
      last_slverr = slverr;
      if (ready && bus.pslverr !== 1'b0 && bus.pslverr !== 1'b1)
        tb_error($sformatf("APB %s 0x%03h: PSLVERR %b", write ? "write" : "read", addr, bus.pslverr));
      if (check_err && ready && slverr !== expect_err)
        tb_error($sformatf("APB %s 0x%03h: PSLVERR %b, expected %b", write ? "write" : "read", addr, slverr,
                           expect_err));
      post(PINS_IDLE);
      busy = 0;
    endtask

    // Write whose access cycle, and so its completion with no wait states,
    // is exactly cycle done_cycle. Without `exact` the block may add wait
    // states, and last_done tells where the write completed.
    task write_at(input logic [11:0] addr, input logic [31:0] data, input longint done_cycle, input int wait_limit,
                  input bit exact = 1);
      logic [31:0] rdata;
      bit slverr;
      longint access_cycle, done;
      if (bus.cycle > done_cycle - 3)
        tb_error($sformatf("APB write 0x%03h at cycle %0d asked too late (now %0d)", addr, done_cycle, bus.cycle));
      while (bus.cycle < done_cycle - 3) @(posedge bus.clk);
      @(posedge bus.clk);
      run(1, addr, data, 4'hF, wait_limit, 1, 0, rdata, slverr, access_cycle, done);
      if (exact ? last_done != done_cycle : last_done < done_cycle)
        tb_error($sformatf("APB write 0x%03h completed in cycle %0d, wanted %0d", addr, last_done, done_cycle));
    endtask
  endclass
endpackage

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
  import ajg_apb_pkg::*;

  localparam int WAIT_LIMIT = 64;

  longint last_access;  // first access cycle of the last transfer
  longint last_done;  // cycle in which the last transfer completed
  logic [31:0] last_rdata;
  bit last_slverr;
  logic [11:0] last_addr;
  bit last_write;

  ajg_apb_if bus (
      .clk    (clk),
      .cycle  (cycle),
      .pready (pready),
      .prdata (prdata),
      .pslverr(pslverr)
  );

  pins_box_t requests = new();
  ajg_apb_port port = new(bus, requests);

  // BUS PROCESS
  // The pins are written here alone. A nonblocking assignment in a task
  // that Verilator inlines at every call site costs a flag per site that is
  // tested on every cycle.
  initial begin : drive
    pins_t request;

    psel = 0;
    penable = 0;
    pwrite = 0;
    paddr = 0;
    pwdata = 0;
    pstrb = 0;
    pprot = 0;

    forever begin
      requests.get(request);
      case (request.phase)
        PINS_SETUP: begin
          psel <= 1;
          penable <= 0;
          pwrite <= request.write;
          paddr <= request.addr;
          pwdata <= request.data;
          pstrb <= request.strb;
          pprot <= request.prot;
        end
        PINS_ACCESS: penable <= 1;
        default: begin
          // PSEL drops at the falling edge after a transfer with no
          // successor. A setup posted before that edge is taken there, and
          // the DUT sees the same pins at the next rising edge.
          penable <= 0;
          @(negedge clk);
          if (!port.busy) psel <= 0;
        end
      endcase
    end
  end

  // TRANSFERS
  function automatic void copy_last();
    last_access = port.last_access;
    last_done = port.last_done;
    last_rdata = port.last_rdata;
    last_slverr = port.last_slverr;
    last_addr = port.last_addr;
    last_write = port.last_write;
  endfunction

  task automatic access(input bit write, input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb,
                        input int wait_limit, output logic [31:0] rdata, output bit slverr,
                        output longint access_cycle, output longint done_cycle);
    port.run(write, addr, data, strb, wait_limit, 0, 0, rdata, slverr, access_cycle, done_cycle);
    copy_last();
  endtask

  task automatic transfer(input bit write, input logic [11:0] addr, input logic [31:0] data,
                          input logic [3:0] strb, input bit expect_err, input int wait_limit,
                          output logic [31:0] rdata);
    bit slverr;
    longint access_cycle, done_cycle;
    port.run(write, addr, data, strb, wait_limit, 1, expect_err, rdata, slverr, access_cycle, done_cycle);
    copy_last();
  endtask

  task automatic write(input logic [11:0] addr, input logic [31:0] data, input bit expect_err = 0,
                       input logic [3:0] strb = 4'hF);
    logic [31:0] unused;
    transfer(1, addr, data, strb, expect_err, WAIT_LIMIT, unused);
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] data, input bit expect_err = 0);
    transfer(0, addr, 0, 4'h0, expect_err, WAIT_LIMIT, data);
  endtask

  task automatic write_at(input logic [11:0] addr, input logic [31:0] data, input longint done_cycle,
                          input bit exact = 1);
    port.write_at(addr, data, done_cycle, WAIT_LIMIT, exact);
    copy_last();
  endtask

  // Read that starts now and may wait through a reset
  task automatic read_through_reset(input logic [11:0] addr, output logic [31:0] data,
                                    input int wait_limit);
    transfer(0, addr, 0, 4'h0, 0, wait_limit, data);
  endtask

endmodule
