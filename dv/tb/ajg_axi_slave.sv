module ajg_axi_slave (
    input  logic         clk,
    input  logic         rst_n,
    input  longint       cycle,
    input  logic         arvalid,
    output logic         arready,
    input  logic [39:0]  araddr,
    input  logic [2:0]   arid,
    input  logic [7:0]   arlen,
    input  logic [2:0]   arsize,
    input  logic [1:0]   arburst,
    input  logic         arlock,
    input  logic [3:0]   arcache,
    input  logic [2:0]   arprot,
    input  logic [3:0]   arqos,
    output logic         rvalid,
    input  logic         rready,
    output logic [2:0]   rid,
    output logic [255:0] rdata,
    output logic [1:0]   rresp,
    output logic         rlast
);
  import ajg_tb_pkg::*;

  localparam int IDS = 8;
  localparam int PER_ID_LIMIT = 8;
  localparam int TOTAL_LIMIT = 64;

  typedef struct {
    longint addr;
    int     len;
    int     beat;
    longint ready;     // first cycle a beat may be sent
    bit     held;      // last beat waits for release_cycle
    int     trap;      // index into traps, or -1
    longint request;   // first cycle of ARVALID for this read
    longint accepted;  // AR handshake
  } burst_t;

  typedef struct {
    longint lo;
    longint hi;
    int     resp;
  } err_range_t;

  // Reads that start in [lo, hi) take a latency from lat_min to lat_max
  typedef struct {
    longint lo;
    longint hi;
    int     lat_min;
    int     lat_max;
  } slow_range_t;

  // A picked read: the first burst accepted after the previous trap matched
  // that holds one of the trap's blocks. Every beat of it carries resp.
  typedef struct {
    int     resp;
    int     latency;   // fixed latency when above 0
    longint held_until;  // no beat before this cycle
    bit     matched;
    longint addr;
    int     id;
    longint request;
    longint accepted;
    longint first_beat;
    longint last_beat;
  } trap_t;

  typedef struct {
    longint cycle;
    longint addr;      // burst address
    int     resp;
    longint request;
    longint accepted;
  } err_beat_t;

  // SETTINGS
  int lat_min = 20;
  int lat_max = 60;
  int steal_pct = 0;
  int arready_pct = 100;
  bit arready_hold = 0;
  bit check_addr = 1;
  err_range_t err_ranges[$];
  slow_range_t slow_ranges[$];
  trap_t traps[$];
  int trap_of_block[longint];

  // Hold of the last beat of the burst that completes a watched block set
  bit watch_armed = 0;
  bit watch_set[longint];
  int watch_left;
  longint release_cycle = -1;
  longint held_done = -1;  // handshake cycle of the held beat
  longint watch_last_ar = -1;

  // RECORDS
  int outstanding[IDS];
  int total_outstanding;
  int max_total;
  longint beats_sent;
  longint bursts_seen;
  longint first_err_addr = -1;
  int first_err_resp;
  longint first_err_cycle = -1;
  int err_beats;
  int err_outstanding;  // reads outstanding when the first error beat left
  longint last_ar_cycle;
  err_beat_t err_log[$];
  longint overlay_bursts;  // reads that hold overlay elements
  longint slow_bursts;  // reads that took a latency of slow_ranges
  longint ar_beats;  // beats of every accepted read
  longint header_beats;  // beats of accepted reads in a TILE32C header surface
  bit check_comp_length = 1;  // a TILE32C block read must take its coded length

  ajg_rng rng = new(64'h5EED_A71A);
  burst_t queue_by_id[IDS][$];

  logic        ar_wait;
  longint      ar_request;
  logic [39:0] ar_addr_seen;
  logic [2:0]  ar_id_seen;
  logic [7:0]  ar_len_seen;
  logic [3:0]  ar_qos_seen;
  bit          have_beat;
  int          beat_id;

  function automatic void seed(longint unsigned value);
    rng = new(value ^ 64'hA11C_E5E5_0000_0001);
  endfunction

  function automatic void clear_settings();
    lat_min = 20;
    lat_max = 60;
    steal_pct = 0;
    arready_pct = 100;
    arready_hold = 0;
    err_ranges.delete();
    slow_ranges.delete();
    watch_armed = 0;
    watch_set.delete();
    release_cycle = -1;
    held_done = -1;
    clear_traps();
  endfunction

  function automatic void clear_traps();
    traps.delete();
    trap_of_block.delete();
    err_log.delete();
  endfunction

  function automatic int add_trap(longint blocks[$], int resp, longint release_at, int latency = 0);
    trap_t trap;
    trap.resp = resp;
    trap.latency = latency;
    trap.held_until = release_at;
    trap.matched = 0;
    trap.first_beat = -1;
    trap.last_beat = -1;
    traps.push_back(trap);
    foreach (blocks[i]) if (!trap_of_block.exists(blocks[i])) trap_of_block[blocks[i]] = traps.size() - 1;
    return traps.size() - 1;
  endfunction

  function automatic int next_trap();
    foreach (traps[i]) if (!traps[i].matched) return i;
    return -1;
  endfunction

  function automatic int resp_of(longint addr, int trap = -1);
    if (trap >= 0) return traps[trap].resp;
    foreach (err_ranges[i])
      if (addr >= err_ranges[i].lo && addr < err_ranges[i].hi) return err_ranges[i].resp;
    return RESP_OKAY;
  endfunction

  function automatic void drop_all();
    for (int i = 0; i < IDS; i++) begin
      queue_by_id[i].delete();
      outstanding[i] = 0;
    end
    total_outstanding = 0;
    have_beat = 0;
  endfunction

  // AR CHECKS
  task automatic check_ar();
    longint addr = araddr;
    if (arlen > 7) tb_error($sformatf("AXI: ARLEN %0d above 7", arlen));
    if (addr % 32 != 0) tb_error($sformatf("AXI: ARADDR 0x%010h not 32-byte aligned", addr));
    if ((addr % 4096) + (arlen + 1) * 32 > 4096)
      tb_error($sformatf("AXI: burst 0x%010h len %0d crosses 4 KB", addr, arlen + 1));
    if (arsize != 3'd5) tb_error($sformatf("AXI: ARSIZE %0d", arsize));
    if (arburst != 2'd1) tb_error($sformatf("AXI: ARBURST %0d", arburst));
    if (arlock !== 1'b0 || arcache !== 4'b0011 || arprot !== 3'b000)
      tb_error($sformatf("AXI: ARLOCK/ARCACHE/ARPROT %b/%b/%b", arlock, arcache, arprot));
    if (outstanding[arid] >= PER_ID_LIMIT) tb_error($sformatf("AXI: ID %0d has 9 reads outstanding", arid));
    if (total_outstanding >= TOTAL_LIMIT) tb_error("AXI: 65 reads outstanding");
    if (check_addr && check_comp_length) comp_length_check(addr, arlen + 1);
    if (check_addr)
      for (int beat = 0; beat <= arlen; beat++) begin
        longint beat_addr = addr + 32 * beat;
        bit overlay = ovl_beat_needed(active_regs, beat_addr) || ovl_beat_needed(previous_regs, beat_addr);
        if (overlay && beat == 0) overlay_bursts++;
        if (!overlay && !beat_needed(active_regs, beat_addr) && !beat_needed(previous_regs, beat_addr))
          tb_error($sformatf("AXI: read of 0x%010h holds no element the frame needs", beat_addr));
        // the shift moves the base layer only
        else if (!overlay && shift_enabled(active_regs) && ar_request >= shift_frame_first)
          shift_beat_check(beat_addr);
      end
  endtask

  // TILE32C READS
  // Code of block `block` of tile (tx, ty) as the header surface in memory
  // holds it
  function automatic int header_code(longint record, int block);
    bit [63:0] word = {32'(ajg_mem_read32(record + 4)), 32'(ajg_mem_read32(record))};
    return int'(word[4*block+:4]);
  endfunction

  // A read that lies in a needed block of a TILE32C layer of the active or
  // the previous copy starts at the block's slot and takes the block's coded
  // length, 8 beats for a reserved code. Header reads are left to the
  // general checks.
  function automatic void comp_length_check(longint addr, int len);
    bit payload = 0, matched = 0;
    int want = 0;
    for (int copy = 0; copy < 2; copy++)
      for (int layer = LAYER_BASE; layer <= LAYER_OVERLAY; layer++) begin
        regfile_t regs = copy == 0 ? active_regs : previous_regs;
        longint base, pitch, offset, record;
        int code;
        if (!compressed(regs, layer) || (layer == LAYER_OVERLAY && !ovl_enabled(regs))) continue;
        if (is_header_beat(regs, layer, addr)) return;
        if (layer == LAYER_OVERLAY ? !ovl_beat_needed(regs, addr) : !beat_needed(regs, addr)) continue;
        base = layer == LAYER_OVERLAY ? ovl_base(regs) : base_addr(regs);
        pitch = layer == LAYER_OVERLAY ? regs[AJG_REG_OVL_PITCH/4] : regs[AJG_REG_PITCH/4];
        offset = addr - base;
        record = header_base(regs, layer) + ((offset % (32 * pitch)) / COMP_TILE_BYTES) * header_pitch(regs, layer) +
                 (offset / (32 * pitch)) * COMP_RECORD_BYTES;
        code = header_code(record, int'((offset % COMP_TILE_BYTES) / COMP_BLOCK_BYTES));
        payload = 1;
        want = code > COMP_RAW_CODE ? 8 : code + 1;
        if (addr % COMP_BLOCK_BYTES == 0 && len == want) matched = 1;
      end
    if (payload && !matched)
      tb_error($sformatf("AXI: TILE32C read of 0x%010h takes %0d beats, the block's slot starts at 0x%010h and its code asks for %0d",
                         addr, len, addr / COMP_BLOCK_BYTES * COMP_BLOCK_BYTES, want));
  endfunction

  function automatic bit is_header_beat(const ref regfile_t regs, input int layer, input longint addr);
    bit header;
    longint x0, x1, y0, y1;
    if (!compressed(regs, layer) || (layer == LAYER_OVERLAY && !ovl_enabled(regs))) return 0;
    return comp_beat_elements(regs, layer, addr, comp_header_rows(regs, layer), header, x0, x1, y0, y1) && header;
  endfunction

  // A read of the running frame, first shown on AR in cycle t, must hold
  // an element of a band whose latch event came in t - 2 or earlier.
  // Reads shown before the frame's first cycle belong to an older frame.
  // The search starts from the last band, because the band being fetched
  // is nearly always the newest one latched.
  function automatic void shift_beat_check(longint beat_addr);
    for (int band = band_count(active_regs) - 1; band >= 0; band--)
      if (band_event.exists(band) && band_event[band] >= shift_frame_first && band_event[band] + 2 <= ar_request &&
          beat_in_band(active_regs, beat_addr, band, band_shift[band]))
        return;
    tb_error($sformatf("AXI: read of 0x%010h shown in cycle %0d holds no element of a band latched by cycle %0d",
                       beat_addr, ar_request, ar_request - 2));
  endfunction

  task automatic accept_ar();
    burst_t burst;
    burst.addr = araddr;
    burst.len = arlen + 1;
    burst.beat = 0;
    burst.ready = cycle + rng.range(lat_min, lat_max);
    foreach (slow_ranges[i])
      if (burst.addr >= slow_ranges[i].lo && burst.addr < slow_ranges[i].hi) begin
        burst.ready = cycle + rng.range(slow_ranges[i].lat_min, slow_ranges[i].lat_max);
        slow_bursts++;
        break;
      end
    burst.held = 0;
    burst.trap = -1;
    burst.request = ar_request;
    burst.accepted = cycle;
    if (next_trap() >= 0) begin
      int index = next_trap();
      for (int beat = 0; beat < burst.len; beat++) begin
        longint block = burst.addr + 32 * beat;
        if (trap_of_block.exists(block) && trap_of_block[block] == index) burst.trap = index;
      end
      if (burst.trap >= 0) begin
        traps[index].matched = 1;
        traps[index].addr = burst.addr;
        traps[index].id = arid;
        traps[index].request = burst.request;
        traps[index].accepted = cycle;
        if (traps[index].latency > 0) burst.ready = cycle + traps[index].latency;
      end
    end
    if (watch_armed) begin
      for (int beat = 0; beat < burst.len; beat++) begin
        longint block = burst.addr + 32 * beat;
        if (watch_set.exists(block) && watch_set[block] == 0) begin
          watch_set[block] = 1;
          watch_left--;
        end
      end
      if (watch_left == 0) begin
        burst.held = 1;
        watch_armed = 0;
        watch_last_ar = cycle;
      end
    end
    ar_beats += burst.len;
    if (is_header_beat(active_regs, LAYER_BASE, burst.addr) || is_header_beat(active_regs, LAYER_OVERLAY, burst.addr))
      header_beats += burst.len;
    queue_by_id[arid].push_back(burst);
    outstanding[arid]++;
    total_outstanding++;
    if (total_outstanding > max_total) max_total = total_outstanding;
    bursts_seen++;
    last_ar_cycle = cycle;
  endtask

  // Watch a set of 32-byte blocks: the burst that requests the last of them
  // first has its last beat held until release_cycle.
  function automatic void watch_blocks(longint blocks[$], longint release_at);
    watch_set.delete();
    foreach (blocks[i]) watch_set[blocks[i]] = 0;
    watch_left = watch_set.num();
    release_cycle = release_at;
    held_done = -1;
    watch_armed = 1;
  endfunction

  function automatic bit beat_blocked(int id);
    burst_t head = queue_by_id[id][0];
    if (head.ready > cycle + 1) return 1;
    if (head.held && head.beat == head.len - 1 && cycle + 1 < release_cycle) return 1;
    if (head.trap >= 0 && cycle + 1 < traps[head.trap].held_until) return 1;
    return 0;
  endfunction

  task automatic present_beat(int id);
    burst_t head = queue_by_id[id][0];
    longint addr = head.addr + 32 * head.beat;
    logic [255:0] data;
    for (int word = 0; word < 8; word++) data[32*word+:32] = ajg_mem_read32(addr + 4 * word);
    rvalid <= 1;
    rid <= 3'(id);
    rdata <= data;
    rresp <= 2'(resp_of(addr, head.trap));
    rlast <= head.beat == head.len - 1;
    have_beat = 1;
    beat_id = id;
  endtask

  initial begin
    arready = 0;
    rvalid = 0;
    rid = 0;
    rdata = 0;
    rresp = 0;
    rlast = 0;
    ar_wait = 0;
    ar_request = -1;
    drop_all();
  end

  always @(posedge clk or negedge rst_n) begin : step
    burst_t head;
    longint addr;
    int resp;
    int candidates[$];
    int held_id;

    if (!rst_n) begin
      drop_all();
      ar_wait = 0;
      arready <= 0;
      rvalid <= 0;
      rlast <= 0;
    end else begin
      // AR channel stability
      if (ar_wait) begin
        if (arvalid !== 1'b1)
          tb_error("AXI: ARVALID dropped before ARREADY");
        else if (araddr !== ar_addr_seen || arid !== ar_id_seen || arlen !== ar_len_seen || arqos !== ar_qos_seen)
          tb_error("AXI: AR payload changed while waiting for ARREADY");
      end
      if (arvalid === 1'b1 && !ar_wait) ar_request = cycle;
      if (arvalid === 1'b1 && arready === 1'b1) begin
        check_ar();
        accept_ar();
      end
      ar_wait = arvalid === 1'b1 && arready !== 1'b1;
      ar_addr_seen = araddr;
      ar_id_seen = arid;
      ar_len_seen = arlen;
      ar_qos_seen = arqos;

      // R handshake
      if (have_beat && rvalid === 1'b1 && rready === 1'b1) begin
        head = queue_by_id[beat_id][0];
        addr = head.addr + 32 * head.beat;
        resp = resp_of(addr, head.trap);
        if (head.trap >= 0) begin
          if (traps[head.trap].first_beat < 0) traps[head.trap].first_beat = cycle;
          traps[head.trap].last_beat = cycle;
        end
        if (resp != RESP_OKAY) begin
          err_beats++;
          err_log.push_back('{cycle, head.addr, resp, head.request, head.accepted});
          if (first_err_cycle < 0) begin
            first_err_cycle = cycle;
            first_err_addr = head.addr;
            first_err_resp = resp;
            err_outstanding = total_outstanding;
          end
        end
        if (head.held && head.beat == head.len - 1) held_done = cycle;
        beats_sent++;
        queue_by_id[beat_id][0].beat++;
        if (queue_by_id[beat_id][0].beat == head.len) begin
          void'(queue_by_id[beat_id].pop_front());
          outstanding[beat_id]--;
          total_outstanding--;
        end
        have_beat = 0;
      end

      // Next beat, unless one is still waiting for RREADY
      if (!have_beat) begin
        candidates.delete();
        held_id = -1;
        for (int id = 0; id < IDS; id++)
          if (queue_by_id[id].size() > 0 && !beat_blocked(id)) begin
            head = queue_by_id[id][0];
            candidates.push_back(id);
            if (head.held && head.beat == head.len - 1) held_id = id;
          end
        if (held_id >= 0 && cycle + 1 >= release_cycle) present_beat(held_id);
        else if (candidates.size() > 0 && !rng.chance(steal_pct))
          present_beat(candidates[rng.range(0, candidates.size() - 1)]);
        else begin
          rvalid <= 0;
          rlast <= 0;
        end
      end

      arready <= !arready_hold && rng.chance(arready_pct);
    end
  end

endmodule
