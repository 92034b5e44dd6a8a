// Decode error capture time against the specification's bound, included in module tb.

localparam int DECODE_CAPTURE_BOUND = 24;  // cycles after the R handshake of the block's last beat

// The failing block returns alone, after every other read has returned and
// this many cycles past the estimated end of the scatter's work. The
// specification states its bound only when nothing is backed up.
localparam int BOUND_QUIET = 32;

localparam int BOUND_ROUNDS = 7;  // a reserved and a malformed case a round

typedef struct {
  int     cause;
  int     layer;
  int     band;
  int     tx;
  int     ty;
  int     block;
  int     code;  // code the block is read with
  longint accepted;  // AR handshake of the block's read
  longint released;  // first cycle its beats may be sent
  longint last_beat;  // R handshake of its last beat
  longint capture;  // cycle in which INT_STATUS.DECODE_ERROR was set
  int     held;  // beats of the block that waited for RREADY
  int     others;  // beats of other reads while it returned
} bound_case_t;

// Last cycle of scatter work the R beats so far can have queued, at most
// 8 cycles for a block's last beat (an expanded block) and 1 for any other
bit bound_watching = 0;
longint bound_busy_until = -1;

always @(posedge clk)
  if (bound_watching && axi_rvalid === 1'b1 && axi_rready === 1'b1)
    bound_busy_until = (bound_busy_until > cycle ? bound_busy_until : cycle) + (axi_rlast === 1'b1 ? 8 : 1);

// Read whose access cycle, and so its completion with no wait states, is
// cycle done_cycle
task automatic bound_read_at(input int offset, input longint done_cycle, output bit [31:0] value, output bit placed);
  placed = 0;
  if (cycle > done_cycle - 3) return;
  while (cycle < done_cycle - 3) @(posedge clk);
  @(posedge clk);
  reg_read(offset, value);
  placed = apb.last_done == done_cycle;
endtask

// Holds AR once the picked read of the failing block is accepted, lets
// every other read return and the scatter run dry, then releases the block,
// whose beats come back to back. AR opens again at the block's last beat,
// because reads queued before the failure would otherwise reach AR long
// after it and count as reads issued after the failure.
//
// A hardware set in cycle X shows in INT_STATUS, and so on irq, from X + 1,
// so the capture is taken as the cycle before irq rises. A read of ERR_INFO
// that completes in R + 25 shows a capture made in R + 24 or earlier.
task automatic bound_isolate(input int trap, input int len, inout bound_case_t result, input string what);
  longint give_up = cycle + 2 * frame_cycles(fault_regs);
  bit [31:0] info;
  bit placed;
  int id;

  while (!mem.traps[trap].matched && cycle < give_up) @(posedge clk);
  if (!mem.traps[trap].matched) begin
    tb_error($sformatf("%s: the block was never read", what));
    return;
  end
  mem.arready_hold = 1;
  result.accepted = mem.traps[trap].accepted;
  id = mem.traps[trap].id;

  // other reads back, scatter idle
  while ((mem.total_outstanding > 1 || cycle < bound_busy_until + BOUND_QUIET || cycle < fault_last_r + BOUND_QUIET) &&
         cycle < give_up)
    @(posedge clk);
  if (mem.total_outstanding > 1) begin
    tb_error($sformatf("%s: %0d other reads still outstanding, the block was not isolated", what,
                       mem.total_outstanding - 1));
    mem.arready_hold = 0;
    return;
  end
  result.released = cycle + 2;
  mem.traps[trap].held_until = result.released;

  // block's beats
  result.last_beat = -1;
  while (result.last_beat < 0 && cycle < give_up) begin
    @(posedge clk);
    if (axi_rvalid === 1'b1 && axi_rready !== 1'b1 && axi_rid === 3'(id)) result.held++;
    if (axi_rvalid === 1'b1 && axi_rready === 1'b1 && axi_rid !== 3'(id)) result.others++;
    if (axi_rvalid === 1'b1 && axi_rready === 1'b1 && axi_rlast === 1'b1 && axi_rid === 3'(id))
      result.last_beat = cycle;
  end
  mem.arready_hold = 0;
  if (result.last_beat < 0) begin
    tb_error($sformatf("%s: the last beat of the block never returned", what));
    return;
  end
  if (result.others > 0)
    tb_error($sformatf("%s: %0d beats of other reads while the block returned, the block was not isolated", what,
                       result.others));
  if (result.last_beat - result.released + 1 != len + result.held)
    tb_error($sformatf("%s: %0d beats took %0d cycles with %0d waits on RREADY, so the slave did not send them back to back",
                       what, len, result.last_beat - result.released + 1, result.held));

  // ERR_INFO in the first cycle past the bound
  bound_read_at(AJG_REG_ERR_INFO, result.last_beat + DECODE_CAPTURE_BOUND + 1, info, placed);
  if (!placed)
    tb_error($sformatf("%s: the ERR_INFO read did not complete in cycle %0d (R + %0d), so the bound on ERR_INFO is undecided",
                       what, result.last_beat + DECODE_CAPTURE_BOUND + 1, DECODE_CAPTURE_BOUND + 1));
  else if (!info[AJG_ERR_VALID] || info[AJG_ERR_CAUSE_LSB+:2] != 2'(result.cause))
    tb_error($sformatf("%s: ERR_INFO 0x%08h in cycle R + %0d, the decode error not captured within %0d cycles", what,
                       info, DECODE_CAPTURE_BOUND + 1, DECODE_CAPTURE_BOUND));

  // INT_STATUS at the irq port
  result.capture = -1;
  while (cycle < result.last_beat + 4 * DECODE_CAPTURE_BOUND) @(posedge clk);
  foreach (irq_rises[i])
    if (irq_rises[i] > result.accepted) begin
      result.capture = irq_rises[i] - 1;
      break;
    end
  if (result.capture < 0)
    tb_error($sformatf("%s: no interrupt within %0d cycles of the block's last beat in cycle %0d", what,
                       4 * DECODE_CAPTURE_BOUND, result.last_beat));
  else if (result.capture > result.last_beat + DECODE_CAPTURE_BOUND)
    tb_error($sformatf("%s: DECODE_ERROR set in cycle %0d, %0d cycles after the block's last beat in cycle %0d, bound %0d",
                       what, result.capture, result.capture - result.last_beat, result.last_beat,
                       DECODE_CAPTURE_BOUND));
endtask

// A block of a band for a case: a compressed one of the wanted code where
// the band has one, else any compressed block (malformed), or any block
// (reserved)
function automatic int bound_pick_block(const ref regfile_t regs, input int layer, input int band, input bit compressed,
                                        input int want_code, ref longint slots[$]);
  int start;
  int fallback = -1;
  fault_band_slots(regs, layer, band, slots);
  if (slots.size() == 0) return -1;
  start = test_rng.range(0, slots.size() - 1);
  if (!compressed) return start;
  for (int j = 0; j < slots.size(); j++) begin
    int k = (start + j) % slots.size();
    fault_place_t place = fault_locate(slots[k]);
    int code = model_block_code(layer, place.tx, place.ty, place.block);
    if (code == want_code) return k;
    if (code < 7 && fallback < 0) fallback = k;
  end
  return fallback;
endfunction

// Reserved codes and malformed blocks of every coded length in every band
// of one layer, each returned alone by a slave that steals no R cycles
task automatic test_comp_decode_bound(int seed, int layer);
  regfile_t regs;
  frame_report_t report;
  bound_case_t done_cases[$];
  int fmt = seed % 2 ? FMT_ARGB8888 : FMT_ARGB2101010;
  int bands, worst = -1000, best = 1000;
  string name = layer ? "comp_decode_bound_overlay" : "comp_decode_bound";

  fault_bench(seed, layer ? 2_400_000 : 2_200_000);
  // Reads accepted from the failing block's last beat on return after the
  // bound, so nothing of theirs is ahead of it.
  mem.lat_min = 2 * DECODE_CAPTURE_BOUND;
  mem.lat_max = 200;
  mem.steal_pct = 0;
  mem.arready_pct = 100;
  if (layer == 0) begin
    regs = fault_small_config(fmt, 0, 80, 64);
    fault_describe(regs, 0);
    fault_fill(regs, 0, seed, CONTENT_LENGTHS);
  end else begin
    regs = fault_overlay_config(fmt);
    fault_describe(regs, 0);
    fill_image(regs, 0, seed);
    fault_fill(regs, 1, seed, CONTENT_LENGTHS);
  end
  bands = band_count(regs);
  $display("%s: %s base, layer %0d, %0d bands, latency %0d to %0d, no R cycle stolen", name, fault_fmt_name(fmt), layer,
           bands, mem.lat_min, mem.lat_max);
  fault_start(regs, (1 << AJG_INT_AXI_ERROR) | (1 << AJG_INT_DECODE_ERROR));
  next_frame(report);
  bound_watching = 1;

  for (int i = 0; i < 2 * BOUND_ROUNDS; i++) begin
    bound_case_t result;
    fault_failure_t want;
    fault_saved_t saved;
    fault_read_t read;
    fault_place_t place;
    longint slots[$], trap_slot[$];
    bit reserved = i % 2 == 0;
    int want_code = (i / 2) % 7;
    int found, trap, len;
    string what;

    result.cause = reserved ? ERR_CAUSE_RESERVED : ERR_CAUSE_MALFORMED;
    result.layer = layer;
    result.band = (i / 2 + (reserved ? 0 : 2)) % bands;
    result.held = 0;
    result.others = 0;
    found = bound_pick_block(regs, layer, result.band, !reserved, want_code, slots);
    if (found < 0) begin
      tb_error($sformatf("%s: no %sblock in band %0d of layer %0d", name, reserved ? "" : "compressed ", result.band,
                         layer));
      continue;
    end
    place = fault_locate(slots[found]);
    result.tx = place.tx;
    result.ty = place.ty;
    result.block = place.block;
    result.code = model_block_code(layer, place.tx, place.ty, place.block);

    // fault in memory
    if (reserved) begin
      result.code = 8 + test_rng.range(0, 7);
      fault_save(fault_record(layer, place.tx, place.ty), 8, saved);
      model_set_block_code(layer, place.tx, place.ty, place.block, result.code);
      if (model_block_code(layer, place.tx, place.ty, place.block) != result.code)
        tb_error($sformatf("%s: the model reads code %0d back", name, model_block_code(layer, place.tx, place.ty,
                                                                                         place.block)));
      len = 8;
    end else begin
      fault_save(slots[found], SLOT_BYTES, saved);
      model_break_block(layer, place.tx, place.ty, place.block, (i / 2) % 2);
      len = result.code + 1;
    end
    what = $sformatf("%s: %s block %0d of tile (%0d, %0d), code %0d, band %0d", name,
                     reserved ? "reserved code on" : "malformed", place.block, place.tx, place.ty, result.code,
                     result.band);
    if (!reserved && result.code != want_code)
      $display("%s: band %0d holds no block of code %0d, code %0d taken", name, result.band, want_code, result.code);

    // failing frame with the block returned alone
    mem.clear_traps();
    trap_slot.push_back(slots[found]);
    trap = mem.add_trap(trap_slot, RESP_OKAY, HOLD_FOREVER, 1);
    fault_record_start();
    fork
      fault_failing_frame(saved, 1, report);
      bound_isolate(trap, len, result, what);
    join
    mem.arready_hold = 0;

    want.band = result.band;
    want.layer = layer;
    want.cause = result.cause;
    want.resp = RESP_OKAY;
    want.addr = slots[found];
    want.beat = -1;
    if (!fault_slot_read(want.addr, read)) tb_error($sformatf("%s: block 0x%010h never read", what, want.addr));
    else begin
      want.beat = read.done;
      if (read.len != len) tb_error($sformatf("%s: read as %0d beats, expected %0d", what, read.len, len));
      if (read.done != result.last_beat)
        tb_error($sformatf("%s: last beat in cycle %0d by the read record, %0d by the isolation", what, read.done,
                           result.last_beat));
    end
    $display("%s: accepted %0d, released %0d, last beat %0d, DECODE_ERROR set in %0d, %0d cycles after the last beat (bound %0d), %0d waits on RREADY",
             what, result.accepted, result.released, result.last_beat, result.capture,
             result.capture - result.last_beat, DECODE_CAPTURE_BOUND, result.held);
    fault_failure_expect(want, report, what);
    fault_clean_frame(what);
    if (result.capture >= 0 && result.last_beat >= 0) begin
      done_cases.push_back(result);
      if (result.capture - result.last_beat > worst) worst = result.capture - result.last_beat;
      if (result.capture - result.last_beat < best) best = result.capture - result.last_beat;
    end
  end
  bound_watching = 0;

  $display("%s: %0d of %0d captures measured, %0d to %0d cycles after the block's last beat, bound %0d", name,
           done_cases.size(), 2 * BOUND_ROUNDS, best, worst, DECODE_CAPTURE_BOUND);
  if (done_cases.size() != 2 * BOUND_ROUNDS)
    tb_error($sformatf("%s: %0d of %0d captures measured", name, done_cases.size(), 2 * BOUND_ROUNDS));
endtask

// DISPATCH
task automatic run_comp_bound_test(string name, int seed, output bit found);
  found = 1;
  case (name)
    "comp_decode_bound": test_comp_decode_bound(seed, 0);
    "comp_decode_bound_overlay": test_comp_decode_bound(seed, 1);
    default: found = 0;
  endcase
endtask
