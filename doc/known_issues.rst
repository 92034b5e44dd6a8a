Known issues
============

Every missed figure, failing check, feature not built and weakness we know
of is listed here with its reason. A test named in
``dv/tests/known_fail.list`` still runs in the regression and is reported
there, but does not fail it. No known issue corrupts data or hangs the
block.

Features not built
------------------

* The polyphase scaler is not built. It is later hardware work in the
  requirements, so the block has no SCALER parameter, scaler registers or
  coefficient tables.
* The visually lossless line compressor toward the panel link is not built,
  for the same reason. The output is the uncompressed 30-bit stream.

Limits of the fetch
-------------------

* NV12 and P010 at ROT 90 in LINEAR layout underflow at the eye timing
  (``eye_rot90_linear_nv12`` and ``eye_rot90_linear_p010``, seed 3, both in
  ``dv/tests/known_fail.list``). Their six-band runs in CI
  (``eye_rot90_linear_nv12_bands6`` and ``eye_rot90_linear_p010_bands6``)
  fail at band 0 in the same way and are listed there too. A band takes one
  single-beat read for every source row in each plane, about 3,240 reads
  against 2,160 for ARGB8888, and 64 reads in flight at 200 to 700 cycles of
  latency fetch it in about 17 lines of the 16 available. Band 0 fails with
  the 16-line prefetch lead. A 24-line lead gives a first band slack of 7
  lines, and band 2 still fails. The reads in flight are fixed by the
  requirements, whose LINEAR target names ARGB8888 only, and the interface
  specification's programming notes give the line time such a frame needs.
  TILE32 meets the eye target for both formats, and the frame fails cleanly
  with fill as specified.
* Two-plane TILE32 at ROT 90 with a one-column first band needs a prefetch
  lead of 22 lines (the programming note), where ARGB8888 needs 16.
* The shifted LINEAR eye frame with a one-column first band
  (``eye_rot90_linear_argb_shift_x79``, seed 3) keeps only 1 line of slack
  at its worst band, and the shifted TILE32 frame at SRC_X 64 keeps 3. Both
  meet the targets (no underflow, first band at least 4 lines), but a
  shifted band reads about twice the blocks of an unshifted one (TILE32)
  or up to 3 beats a row (LINEAR), so other seeds or a longer latency may
  underflow. Only seed 3 is run at full size, by ``make eye`` outside CI.

Decompression at fetch
----------------------

* An incompressible TILE32C surface reads slightly more than TILE32, by
  its header beats (0.4% at the eye frame). The format saves bandwidth
  only on content that compresses.
* The header RAM is eight fakeram7_128x64 macros at full size, of which 72
  words are used, because the records of a band at ROT 0 or 180 need as
  many words as those at ROT 90. In the 512-pixel build it is 16,384 bits
  of flops.
* The decoder proof cuts the field select and base add to a free value, so
  the data of expanded beats is checked by the decoder's unit test against
  the model's decoder and by the top-level tests, not by the proof. The
  proof's bounded task (bmc), which is not part of ``make formal``, does not
  reach depth 24 within its 300 s time-out on a correct decoder.
* The read master's proof ties ``walk_req_hdr`` low, so the header beat
  path is checked by the read master's unit test and the bound checkers
  only.
* A header beat with an error response is counted, so a band never waits
  for it, and its records are written as they came. They are never read,
  because mon fails the band, or an earlier one, in the next cycle, before
  the count can start the band. The walker checker holds this as
  ``a_hdr_error_unread``. mon does not count a current-frame error beat
  that arrives in a frame-start cycle, which is harmless only because the
  interface specification lets reads outlive their frame only after a
  failure or a disable, when that frame's walker is already stopped.
* The register proof leaves the commit checks free. The extended checks 5,
  6, 12 and 13 are checked by the testbench's own model of the checks and
  by the register checker (12 and 13), not proved.
* The testbench compares a frame's beats with the model's count only for
  frames that do not fail, because a failure stops reads part of the way
  through a band. The failure tests check instead that no read of a failed
  band is issued more than 8 cycles after the failure is seen, a tolerance
  of the testbench. The interface specification bounds these reads by
  count (at most five presented after a failure and six after a disable),
  which no test checks.
* ``comp_axi_error`` fails a header read while the band before it is still
  being issued, as the design review asks. An error on a block read cannot
  meet the same case, because a band's blocks are issued only after the
  blocks of the band before it, so the test fails a block read while the
  reads of the previous band are still outstanding instead.
* The decode error capture bound of the specification is checked only
  with the failing block returned alone after a quiet R channel
  (``comp_decode_bound`` and ``comp_decode_bound_overlay``), because the
  specification states it only when nothing is backed up. Under
  back-to-back short compressed blocks with no R cycle stolen, runs outside
  the suite measured captures up to 38 cycles after the block's last beat.
  The specification states no bound for that case, and the failure tests
  that steal R cycles only print the time.
* The monitor now moves the fill to an earlier band when a later failure
  names one, which a header read error followed by an underflow of the
  band before it needs. In the other layouts no failure can name an
  earlier band than the first, so nothing there changes.

Sign-off
--------

* Clock uncertainty is 50 ps for setup and 20 ps for hold. Hold compares
  launch and capture on the same edge, so jitter does not apply to it.
* The layout is flat, so the routed netlist is proved against the
  hierarchical synthesized netlist as a whole, and each unit of the
  synthesized netlist against its RTL. A proof of the whole synthesized
  netlist against the RTL in one run did not finish in 10 minutes and is
  not part of the flow.
* The unit proofs run without the synthesizer's stage hints, which cover
  the flat design only. Each still ends decided, the longest (the color
  unit) in 263 s on one thread.

Weaknesses found by reasoning
-----------------------------

* A deadline in the latch cycle ``T`` or in ``T + 1`` is not raised,
  because tgen forms every deadline a cycle ahead from the copy active
  then. It takes a copy that starts the window at or before the latch line,
  with a band starting on that line and its first window slot in ``T`` or
  ``T + 1``. The frame has already failed at the latch, so all that is lost
  is the shift latch event of the next band when the band starting there is
  band 1 or later. The band's first window slot then also carries the
  band index of the last deadline raised before it. mon reads that index
  only to start the fill, which the failure at the latch has armed from
  band 0, so the fill is not moved. Runs of ``shift_late_prefetch`` outside
  the suite, with the latch moved to such a line, showed the event missing,
  with the fill, slack and reads of the frame as specified. No test in the
  suite places a band's first window slot in ``T`` or ``T + 1``.
* The model renders a frame with one copy, so its frame CRC is that of the
  new copy. Where that differs in a frame whose latch changed the copy,
  the monitor checks the output CRC against the pixels it expected pair by
  pair, which adds nothing to the pixel checks. A pair whose slot came
  before the latch but which leaves after it is held to the BG_COLOR or
  FILL_COLOR of its own copy. Such a pair cannot hold a window pixel,
  because the commit checks put the window after the prefetch line, so the
  color stages, the overlay and the shift of an older copy are never needed
  for it.
* The testbench applies a commit that is pending when the generator stops
  in ``E + 54``, one cycle after the interface specification and the block
  (``E + 53``), so it would mispredict a shadow write that completes in
  ``E + 53``. Its generator also stops at ``E``, where RUNNING falls 53
  cycles later, so a commit made in that gap is applied by the testbench
  at ``W + 1``, and an ENABLE written in that gap restarts its generator
  at ``W + 2`` rather than at the later of ``W + 2`` and ``E + 54``. No
  test writes in any of these places.
* The partner monitor of the lock tests accepts any start from ``E + 4``
  to ``E + H + 4`` after a hold that runs out, where the specification
  gives ``E + H + 4``. It also takes a pulse in ``E + H`` as a lock and
  reports one in ``E + H + 1`` to ``E + H + 3`` as an error, where the
  specification counts both for the unlocked frame that starts at
  ``E + H + 4``. Only ``lock_start_pulse`` checks the exact start, and no
  test puts a pulse near the end of a hold.
* The tests of a commit rejected at its apply read the rejection bits 16
  cycles after the apply, and pin the rise of ``irq`` to ``T + 1`` only at
  the latch. A rejection at the stop is accepted within 16 cycles, because
  of the testbench's one-cycle offset there.
* The partner output monitor of the frame lock tests (``mon_b``) judges
  every pair by the model's active copy. Only the main monitor holds a pair
  whose slot came before the latch to the colors of its own copy.
* The monitor's band count assertion ``a_next_band_limit`` is not checked
  from a change of BAND_LAST under a nonzero count until the next frame
  start clears the count. A change of the band count at a running latch,
  which legal runs never have, would be masked the same way.
* The timing generator sends the frame's last-slot flag alone in ``T + 1``
  when the copy applied at the latch has no active line from the latch line
  on, so that the frame CRC is still taken. A legal copy can do this,
  because the commit checks bound its window by its own LATCH_LINE and
  PREFETCH_LINE, not by the line of the latch that applies it. No test
  applies such a copy, so the checker's cover ``c_frame_last_alone`` is not
  reached and the FRAME_CRC of ``T + 54`` is not checked.
* A band's pending shift copy is overwritten by the event of band
  ``b + 2``. That event comes after band ``b``'s deadline, so it can only
  meet a copy not yet taken in a frame that has already failed, and the
  next frame's prefetch event rewrites both copies.
* The testbench checks that no read of a band reaches AR before its event
  by address, so an early read of blocks that another latched band also
  needs would not be seen.
* The CI run misses the half-hour aim and the 60-minute aim on two cores.
  A clean-clone ``.ci/run`` with an empty HOME and environment under
  ``taskset -c 0,1``, with nothing else running, passed in 4,005 s (66.8
  minutes), under the 90-minute limit. Of that, the proofs took 1,558 s,
  the regression 1,135 s, coverage 1,157 s (build 334 s) and the mutants
  96 s. The proofs are bound by the scatter tasks over NV12 and P010 bases,
  which are already at their smallest size. An earlier two-core run of
  the same stages took 3,234 s, with the proofs at 1,387 s, the regression
  at 880 s and coverage at 844 s. Every stage was slower in this run, the
  proofs included, and the regression and coverage had gained only the
  register reset test (its three regression runs took 6 to 7 s each, and
  its coverage run 7 s).
* No test disables a slave while it holds for a pulse, so the disable arm
  of the HOLD state in ajg_tgen_lock is the one line of that unit that
  coverage does not reach.
* The coverage build is made with OVERLAY = 1 only, so the register
  block's zero read-back of the overlay registers in the OVERLAY = 0 build
  (``ajg_cfg_ovl.v``, the ``!BUILT`` arm) counts as missed. That build runs
  in the regression but is not measured.
* A test still runs two to seven times slower in the Verilator model than
  in the simulator (``color_reset_phase`` 663 54 s against 13 s in the regression, the frame
  lock pair tests 50 to 90 s against 11 to 14 s, two small RGB tests 4 to 6
  s against 3 to 5 s, all on two unloaded cores). A profile of
  ``comp_orient`` 901, taken before the idle partner instance's clock was
  stopped, put about a quarter of the run time in Verilator's assertion
  control checks, which run at every evaluation of a bound assertion.
* The coverage model's test sequencing file (the testbench's initial
  process, one C++ coroutine of about 38 MB with every test task inlined)
  is compiled at -O0 and the rest at -O1, in one make run. At -O1 that
  file alone took over 54 CPU minutes. Splitting the tests out of the one
  initial process would let it be optimized too.
* The AXI slave model checks overlay beats against the overlay's whole
  source rectangle. The check that every overlay burst lies in the blocks
  of its own band runs in ``ovl_orientations`` only.
* The small tests run at a cadence of 1/2, so pixel pairs never reach
  the converter in consecutive cycles. A converter data path one stage off
  its valid passes them: a copy with the base converter's plain delay one
  stage short passed ``rot90_small_linear``. The converter's unit test,
  the tests at one pair every cycle and the ``_bands6`` frames catch it.
* Tests that change the AXI slave's settings right after an APB call
  returns (``held_until``, ``arready_hold``) race with the slave at that
  clock edge. The outcome depends on the simulator's process order and
  moved the minimum or first-band slack by one line in nine ``comp_*``
  tests when the APB driver was rewritten, with every frame CRC unchanged.
  When two processes wait for the bus at once (a forked SHIFT writer and
  the main test), which one goes first can also differ between the two
  simulators.
* The layout flow proves each unit at MAX_LINE (for the sized units) and
  at the parameters named in ``SYN_INSTANCE_PARAMS`` (today UNPREMULT of
  the two converters). A parameter that ``ajg_top`` moved off its default
  on one instance alone would not be proved at that value. OVERLAY and IDS
  are at their defaults in every unit instance.
* The second layer's mutant draw fell on ajg_walk, ajg_tbuf, ajg_tbw,
  ajg_trd, ajg_axr and ajg_mon. No row lies in ajg_cfg_ovl,
  ajg_cvt_unpremult or ajg_clr_blend, which offer 77 of the about 580
  candidate lines of that draw.
* The mutant runner reports an equivalence proof that runs out of time
  and one that finds a difference both as a failed proof, so the proof's
  own log tells the two apart. Either fails ``make mutant-proofs``, which
  ``make signoff`` runs. CI checks only that each equivalent row still
  finds its line, builds and has its proof file.
* The ``sat`` strategy of the equivalence proofs is not sound for a fault
  in a reset value. It passed the proof of row m87 with the decoder's FIFO
  count left free, where PDR alone finds the difference, so no proof uses
  it now. Every partition is closed by PDR, or by k-induction where the
  proof file asks for it (m17, m32 and m54). The 18 rows that used to try
  ``sat`` first (m06, m07, m17, m20, m32, m33, m35, m40, m43, m48, m54,
  m55, m56, m57, m60, m63, m67 and m69) now have a time-out on each
  partition, and all of them proved equivalent again, in 6 s to 319 s a
  row with two jobs on a loaded machine. The slowest partition was the
  hold budget of row m57 (``tgen_hold_left_q``, up to 230 s). Rows m46,
  m81 and m87 never used ``sat`` and were not rerun.
* Three CI proof tasks miss the 10-minute budget of a task on one core:
  the overlay scatter proofs over NV12 and P010 bases,
  ``prove_planar_overlay_rot0`` (923 s) and ``prove_planar_overlay_rot90``
  (601 s), and at the edge the RGB scatter proof ``prove`` (598 s), each
  timed alone on one core. They already run at the smallest size the
  interface specification allows for two-plane formats (MAX_LINE 72) and
  at MAX_LINE 16 for RGB. A split into one task for each ROT and base
  format took 321 s to 799 s a task and about three times the CPU time in
  all, and the solvers yices and boolector were slower than bitwuzla, so
  the orientation-pair split is kept (see the formal README).

* The reader's block windows and pair assembler (three 4 x 256-bit arrays)
  are still flops. They are read by two or three ports at once, which the
  platform's 1R1W register file cannot serve.
* The MAX_LINE 512 synthesis of ``make pnr`` and ``make gls`` misses the
  clock with an ideal clock: -80.4 ps, on the overlay blend multiply in
  ajg_clr (``clr_weight_s6`` to ``clr_prod_s7``). Its layout estimate is
  +0.8 ps, and the layout of the same netlist meets the clock (+88.5 ps at
  WC). Earlier builds of this size missed by up to -177.4 ps, from the
  decoder's FIFO count through its output select into the scatter's first
  stage (``tbw_x_s1``). That path now starts at the decoder's registered
  FIFO head and empty flag and has +127.3 ps. The header
  unit's first header address, an earlier miss at this size (-39.3 ps),
  now takes two stages, and the
  walker's column and 4 KB page steps keep their upper bits a step ahead.
  With those changes both sizes met in synthesis (+41.0 ps at full size,
  +13.4 ps at MAX_LINE 512), but that netlist's layout missed WC setup by
  9.8 ps, on the path from ``apb_pstrb`` to the staged band skip. The band
  skip is now formed from the shadow registers (proved equal to the staged
  form at every output of ajg_cfg_base after reset), which cleared the
  layout. This is the
  second attempt at this clock target, and the miss is listed with its
  figures.
* The setup margin at full size is thin: ``make synth`` gives +95.5 ps
  with an ideal clock and +71.7 ps by the layout estimate. Synthesis
  trades spare time for area until its estimate just meets the clock, so
  the worst path stays within a few tens of picoseconds of zero and moves
  between units with small changes of the RTL. Trial builds of the same
  RTL family gave -202 ps to +86 ps with an ideal clock, in the scatter,
  the color unit, the converters or the walker. The failing paths of those
  trials ran through nets of 30 to 100 loads that synthesis leaves
  unbuffered, which the ideal view times as they are and the layout
  estimate takes as buffered. A fan-out limit of 32 in the constraints
  made the MAX_LINE 512 figure -154.0 ps with more units missing, and a
  copy of the blend weight for each component was merged back by
  synthesis, so neither was kept.
* BC hold is +15.2 ps in ``make pnr``, on a RAM write-data pin of the
  transpose buffer, in spite of the 30 ps repair margin. With a 20 ps
  margin the same design missed BC hold by 4.2 ps on such a pin. No check
  of the flow counts slew violations.
* After the latch line rebuild and the clock-edge reset of the color table
  port, full-size synthesis gave -49.9 ps with an ideal clock, from the
  cadence accumulator through the slot test into the line flag enables of
  the timing generator, and -31.5 ps from the read pointer of the read
  master's beat queue into the scatter's first stage. The slot test is now
  registered a cycle ahead, and the queue head is held in a register. A
  first version of the shifted scatter, with the shift added in each lane,
  gave -81 ps and was replaced. A first version of the latch line rebuild,
  whose overdue compare fed the failure register directly, gave -194 ps
  with an ideal clock on the walker's abort paths, and the compare is now
  registered. The first layout of the shifted scatter missed BC hold by
  3.6 ps on a RAM write-data pin with a 10 ps repair margin, and passes
  with 20 ps. With the second layer, full-size synthesis first gave
  -200.6 ps with an ideal clock on the color table write data, whose
  register held itself through the net to all 54 table RAMs, and -84.0 ps
  on the converter's un-premultiply multiply in three 9-bit parts. The
  table RAMs now take a copy loaded from the held register, and the
  multiply uses four 7-bit parts.
* The color unit takes its enables in its first cycle of each stage. The
  specification does not say in which cycle a stage samples COLOR_CTRL,
  which cannot be seen, because no window pair is in the pipeline at the
  latch.

* The ASAP7 fakeram LEF and Liberty files state no polarity for the chip
  and write enables. The RAM wrapper and the simulation model take them as
  active high, as the platform's own behavioural models do.
* The platform gives fakeram7_128x64, the header RAM's macro at full size,
  as a black box, and no document states whether its output holds after an
  edge without a read. The macro models, and the RAM wrapper's array in
  simulation, make the read data unknown after every edge that is not a
  read, write edges included. The platform's models of fakeram7_2048x39,
  fakeram7_256x32 and fakeregfile_32x46 do so after an edge without an
  enable and give the old word on a write. The RTL uses read data only in
  the cycle after its read. Synthesis of an array that stays in flops
  keeps the last read.
  The top-level and unit tests run the block in two states, where that
  unknown value is a constant drawn from the seed, so a use of stale data
  shows only where the constant differs from the data the RAM held. The
  netlist test runs four-state with these models, and its two tests
  (``rot90_small_linear`` 1 and ``comp_orient`` 901) pass.
* The reset checks of the testbench and of the read master's checker start
  one clock edge into reset. A simulator that draws random start values
  after time 0 cannot apply an asynchronous reset that is already low
  without an edge.
* The RAM pin checks count a change in the time step of a rising edge as
  following that edge, so a reset that falls exactly on an edge is not
  judged by them. The color reset tests drop ``rst_n`` between edges.
* In a netlist run the macro models check the pins of every macro, because
  a netlist carries no parameter to mark the RAMs that keep their contents.
  A netlist test that drops ``rst_n`` between edges would therefore fail on
  the transpose buffer and FIFO macros, whose contents a reset discards.
  The netlist test applies its reset before the first edge. A run of
  ``color_reset_phase`` on the RTL with every macro model checking flagged
  only those macros, and ``rot90_small_linear`` none.
