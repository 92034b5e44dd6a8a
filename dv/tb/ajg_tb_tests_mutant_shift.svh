// LINE OFFSET CARRY
// The crop is placed at SRC_X 2000, so PITCH is 8 KB and every band of the
// 90-degree frame walks its rows across several 64 KB boundaries. The walker
// keeps the line offset as two 16-bit halves, and no other small frame is
// large enough to carry between them.
task automatic test_line_offset_carry(int seed);
  regfile_t regs;
  longint first, last;

  init_bench(seed, 400_000);
  mem.lat_min = 20;
  mem.lat_max = 120;
  mem.steal_pct = 30;
  mem.arready_pct = 70;
  regs = small_config(FMT_ARGB8888, 0, 1, 0);
  set_source(regs, FMT_ARGB8888, 0, 1, 0, 2000, 3, 40, 64);
  first = element_address(regs, 2000, 3) - base_addr(regs);
  last = element_address(regs, 2000, 66) - base_addr(regs);
  $display("line_offset_carry: PITCH %0d, band rows from offset 0x%0h to 0x%0h", regs[AJG_REG_PITCH/4], first,
           last);
  if (first / 65536 == last / 65536) tb_error("line_offset_carry: the rows of a band do not cross 64 KB");

  fill_image(regs, 0, seed);
  start_block(regs);
  clean_frames(3);
endtask
