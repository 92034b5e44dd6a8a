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

  // Module tasks and functions are inlined by Verilator at every call site,
  // and the driver's have thousands. Class methods stay out of line, so the
  // requests and the error reports are made here.
  class ajg_apb_calls;
    static function void post(pins_box_t requests, phase_t phase, bit write = 0, logic [11:0] addr = 0,
                              logic [31:0] data = 0, logic [3:0] strb = 0, logic [2:0] prot = 0);
      pins_t request;
      request.phase = phase;
      request.write = write;
      request.addr = addr;
      request.data = data;
      request.strb = strb;
      request.prot = prot;
      void'(requests.try_put(request));
    endfunction

    static function void no_ready(bit write, logic [11:0] addr, int waited);
      tb_error($sformatf("APB %s 0x%03h: no PREADY after %0d cycles", write ? "write" : "read", addr, waited));
    endfunction

    static function void finish(bit write, logic [11:0] addr, bit ready, logic pslverr, bit slverr, bit check_err,
                                bit expect_err);
      if (ready && pslverr !== 1'b0 && pslverr !== 1'b1)
        tb_error($sformatf("APB %s 0x%03h: PSLVERR %b", write ? "write" : "read", addr, pslverr));
      if (check_err && ready && slverr !== expect_err)
        tb_error($sformatf("APB %s 0x%03h: PSLVERR %b, expected %b", write ? "write" : "read", addr, slverr,
                           expect_err));
    endfunction

    static function void late(logic [11:0] addr, longint done_cycle, longint now);
      tb_error($sformatf("APB write 0x%03h at cycle %0d asked too late (now %0d)", addr, done_cycle, now));
    endfunction

    static function void missed(logic [11:0] addr, longint done, longint wanted);
      tb_error($sformatf("APB write 0x%03h completed in cycle %0d, wanted %0d", addr, done, wanted));
    endfunction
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
  import ajg_tb_pkg::*;
  import ajg_apb_pkg::*;

  localparam int WAIT_LIMIT = 64;

  longint last_access;  // first access cycle of the last transfer
  longint last_done;  // cycle in which the last transfer completed
  logic [31:0] last_rdata;
  bit last_slverr;
  logic [11:0] last_addr;
  bit last_write;
  bit busy = 0;

  pins_box_t requests = new();

  // BUS PROCESS
  // The pins are written here alone. A nonblocking assignment in the tasks
  // below would be inlined by Verilator at every call site, each with a flag
  // that is tested on every cycle.
  initial begin : bus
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
          if (!busy) psel <= 0;
        end
      endcase
    end
  end

  // TRANSFERS
  // The caller keeps the handshake's timing in its own process: it claims
  // the bus, posts each phase at its edge and samples PREADY itself, so its
  // code after a transfer runs where it did when the caller drove the pins.
  // Setup follows in the next cycle and access in the one after.
  // access_cycle is the first cycle of the access phase (A) and done_cycle
  // the one with PREADY high.
  task automatic run(input bit write, input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb,
                     input int wait_limit, input bit check_err, input bit expect_err, output logic [31:0] rdata,
                     output bit slverr, output longint access_cycle, output longint done_cycle);
    int waited = 0;
    logic [31:0] wdata;

    while (busy) @(posedge clk);
    busy = 1;
    wdata = write ? data : $urandom;
    ajg_apb_calls::post(requests, PINS_SETUP, write, addr, wdata, write ? strb : 4'h0, 3'($urandom));
    @(posedge clk);
    ajg_apb_calls::post(requests, PINS_ACCESS);
    @(posedge clk);
    access_cycle = cycle;
    last_access = cycle;
    while (pready !== 1'b1) begin
      waited++;
      if (waited > wait_limit) begin
        ajg_apb_calls::no_ready(write, addr, waited);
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
    ajg_apb_calls::finish(write, addr, pready === 1'b1, pslverr, slverr, check_err, expect_err);
    ajg_apb_calls::post(requests, PINS_IDLE);
    busy = 0;
  endtask

  task automatic access(input bit write, input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb,
                        input int wait_limit, output logic [31:0] rdata, output bit slverr,
                        output longint access_cycle, output longint done_cycle);
    run(write, addr, data, strb, wait_limit, 0, 0, rdata, slverr, access_cycle, done_cycle);
  endtask

  task automatic transfer(input bit write, input logic [11:0] addr, input logic [31:0] data,
                          input logic [3:0] strb, input bit expect_err, input int wait_limit,
                          output logic [31:0] rdata);
    bit slverr;
    longint access_cycle, done_cycle;
    run(write, addr, data, strb, wait_limit, 1, expect_err, rdata, slverr, access_cycle, done_cycle);
  endtask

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
    if (cycle > done_cycle - 3) ajg_apb_calls::late(addr, done_cycle, cycle);
    while (cycle < done_cycle - 3) @(posedge clk);
    @(posedge clk);
    transfer(1, addr, data, 4'hF, 0, WAIT_LIMIT, unused);
    if (last_done != done_cycle) ajg_apb_calls::missed(addr, last_done, done_cycle);
  endtask

  // Read that starts now and may wait through a reset
  task automatic read_through_reset(input logic [11:0] addr, output logic [31:0] data,
                                    input int wait_limit);
    transfer(0, addr, 0, 4'h0, 0, wait_limit, data);
  endtask

endmodule
