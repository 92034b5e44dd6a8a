Known issues
============

Every missing feature, missed target, failing check and weakness we know of
is listed here with its reason. A test named in
``dv/tests/known_fail.list`` still runs in the regression and is reported
there, but does not fail it.

Missed targets
--------------

* NV12 and P010 at ROT 90 in LINEAR layout underflow at the eye timing
  (``eye_rot90_linear_nv12`` and ``eye_rot90_linear_p010``, seed 3, both in
  ``dv/tests/known_fail.list``). A band takes one single-beat read for
  every source row in each plane, about 3,240 reads against 2,160 for
  ARGB8888, and 64 reads in flight at 200 to 700 cycles of latency fetch
  it in about 17 lines of the 16 available. Band 0 fails with the 16-line
  prefetch lead. A 24-line lead gives a first band slack of 7 lines, and
  band 2 still fails. The requirements' LINEAR target names ARGB8888 only,
  and the interface specification's programming notes give the line time
  such a frame needs. TILE32 meets the target for both formats.

Sign-off
--------

* ``make pnr`` does not pass. The 512-pixel layout routes with no router
  DRC violation and meets setup and hold at WC and BC, but the
  equivalence check of the routed netlist against the RTL ended with no
  answer after its 30-minute budget, which counts as a failure. The next
  step is to prove the design unit by unit.
* At BC the timer ignores one arc of each XOR2 and XNOR2 cell, because the
  fast library splits those arcs by input state. BC hold through those
  cells is not fully checked.
* ``make synth`` judges setup by the synthesizer's layout estimate. Its
  ideal-clock figure is negative on the walker's first-line offset add,
  which synthesis leaves as a ripple chain once the estimate meets the
  clock.
* Clock uncertainty is 50 ps for setup and 20 ps for hold. Hold compares
  launch and capture on the same edge, so jitter does not apply to it.
* The gate-level simulation of the synthesized netlist from unknown state
  has not been run.

Weaknesses found by reasoning
-----------------------------

* An AXI error on a read issued for a failed frame, drained after the next
  frame's prefetch, is taken as an error of the new frame. A frame tag on
  the returned beat would tell them apart.
* ``cfg_band_last`` is 8 bits wide, so an output height above 4,081 lines
  would wrap it. No commit check bounds OUT_H that far, although no
  supported timing comes close.
* The ASAP7 fakeram simulation model assumes active-high chip and write
  enables. The library does not state their polarity.
* The reset checks of the testbench and of the read master's checker start
  one clock edge into reset. A simulator that draws random start values
  after time 0 cannot apply an asynchronous reset that is already low
  without an edge.
