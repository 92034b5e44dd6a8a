Interface specification
=======================

Ajuga-DPU reads a frame buffer over AXI4, turns it by 0, 90, 180 or 270
degrees with an optional mirror, converts it to 30-bit RGB and sends two
pixels per valid cycle to a panel link. An optional second layer is read
from its own buffer, turned the same way and blended over the first with
per-pixel alpha. Either layer can be read from a losslessly compressed
frame buffer. Everything runs on one clock,
``clk``, with one active-low asynchronous reset, ``rst_n``. The pixel rate
is set by a valid cadence, and the output never sees backpressure.

This note specifies what is seen at the ports and registers. A testbench
and a reference model can be written from it alone. Numbers that the
internal design depends on are in the microarchitecture note.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - name
     - default
     - meaning
   * - MAX_LINE
     - 2160
     - longest output line in pixels, a multiple of 8 and at least 72
       (512 in the layout build)
   * - OVERLAY
     - 1
     - 1 builds the second layer (see `Second layer`_), 0 leaves it out

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - description
   * - clk
     - in
     - 1
     - core clock, 450 MHz
   * - rst_n
     - in
     - 1
     - asynchronous reset, active low
   * - apb_psel, apb_penable, apb_pwrite
     - in
     - 1
     - APB4 control
   * - apb_paddr
     - in
     - 12
     - byte address, bits 1:0 ignored
   * - apb_pwdata
     - in
     - 32
     - write data
   * - apb_pstrb
     - in
     - 4
     - byte strobes of a write
   * - apb_pprot
     - in
     - 3
     - ignored
   * - apb_pready
     - out
     - 1
     - low in reset and while a COLOR_DATA access waits (see `Table
       port`_), high otherwise
   * - apb_prdata
     - out
     - 32
     - read data
   * - apb_pslverr
     - out
     - 1
     - high with PREADY for an unmapped address or a refused COLOR_DATA
       access
   * - axi_arvalid, axi_arready
     - out, in
     - 1
     - read address handshake
   * - axi_araddr
     - out
     - 40
     - byte address, a multiple of 32
   * - axi_arid
     - out
     - 3
     - ID 0 to 7
   * - axi_arlen
     - out
     - 8
     - beats minus one, 0 to 7
   * - axi_arsize
     - out
     - 3
     - always 5 (32 bytes)
   * - axi_arburst
     - out
     - 2
     - always INCR (1)
   * - axi_arlock, axi_arcache, axi_arprot
     - out
     - 1, 4, 3
     - always 0, 4'b0011 and 0
   * - axi_arqos
     - out
     - 4
     - QoS level, see `Quality of service`_
   * - axi_rvalid, axi_rready
     - in, out
     - 1
     - read data handshake
   * - axi_rid
     - in
     - 3
     - ID of the beat
   * - axi_rdata
     - in
     - 256
     - beat data, byte ``n`` of the beat in bits ``8n+7:8n``
   * - axi_rresp
     - in
     - 2
     - OKAY, SLVERR or DECERR (EXOKAY is taken as OKAY)
   * - axi_rlast
     - in
     - 1
     - last beat of a burst
   * - pix_valid
     - out
     - 1
     - a pair of active pixels
   * - pix_data
     - out
     - 60
     - pixel 0 (even x) in bits 29:0, pixel 1 in bits 59:30; each
       pixel is R in 29:20, G in 19:10, B in 9:0
   * - pix_line_start
     - out
     - 1
     - with the first pair of each active line
   * - pix_frame_start
     - out
     - 1
     - with the first active pair that leaves in each frame, whichever
       copy judges its line
   * - frame_lock_in
     - in
     - 1
     - lock pulse from the partner instance
   * - frame_lock_out
     - out
     - 1
     - lock pulse to the partner instance
   * - irq
     - out
     - 1
     - level interrupt, ``|(INT_STATUS & INT_ENABLE)``

There is no AXI write channel. ``frame_lock_in`` is synchronous to ``clk``:
the two instances of a pair share the clock.

Registers
---------

Every register is 32 bits wide at a word address. A read of an unmapped
address returns zero with PSLVERR, and a write to one is ignored with
PSLVERR. Writes to read-only registers are ignored without an error. A
write takes effect for the bytes whose PSTRB bit is set. Reset values are
zero unless given.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - fields
   * - 0x000
     - ID
     - RO
     - 31:16 0x414A, 15:0 version 0x0100
   * - 0x004
     - CAPS
     - RO
     - 15:0 MAX_LINE, 16 OVERLAY
   * - 0x008
     - CTRL
     - RW
     - 0 ENABLE (live), 1 BUF_SEL, 5:4 LOCK_MODE (0 off, 1 master,
       2 slave, 3 reserved)
   * - 0x00C
     - COMMIT
     - RW
     - write 1 to bit 0 to commit the shadow copy; reads bit 0 as
       STATUS.COMMIT_PENDING
   * - 0x010
     - STATUS
     - RO
     - 0 ACTIVE_BUF, 1 COMMIT_PENDING, 2 COMMIT_REJECTED, 3 IDLE
       (reset 1), 4 LOCKED, 5 FRAME_FAILED, 6 RUNNING, 31:16
       REJECT_CAUSE
   * - 0x014
     - INT_STATUS
     - W1C
     - 0 FRAME_END, 1 LATCHED, 2 COMMIT_REJECT, 3 UNDERFLOW, 4
       AXI_ERROR, 5 LOCK_LOST, 6 IDLE, 7 DECODE_ERROR
   * - 0x018
     - INT_ENABLE
     - RW
     - one enable per INT_STATUS bit
   * - 0x01C
     - ERR_INFO
     - RO, bit 31 W1C
     - 1:0 RESP, 15:8 BAND, 16 OLD_FRAME, 17 LAYER, 19:18 CAUSE, 31
       VALID
   * - 0x020
     - ERR_ADDR_LO
     - RO
     - burst address bits 31:0
   * - 0x024
     - ERR_ADDR_HI
     - RO
     - 7:0 burst address bits 39:32
   * - 0x028
     - FRAME_CRC
     - RO
     - CRC-32 of the last frame sent
   * - 0x02C
     - UNDERFLOW_COUNT
     - RO, write clears
     - 15:0 frames failed by underflow, saturating
   * - 0x030
     - MIN_SLACK
     - RO
     - 15:0 signed, smallest band slack of the last frame, in lines
   * - 0x034
     - FIRST_SLACK
     - RO
     - 15:0 signed, slack of the first band of the last frame
   * - 0x038
     - FRAME_COUNT
     - RO
     - frames ended since reset, wrapping
   * - 0x040
     - SRC0_BASE_LO
     - RW
     - frame buffer 0 address bits 31:0
   * - 0x044
     - SRC0_BASE_HI
     - RW
     - 7:0 frame buffer 0 address bits 39:32
   * - 0x048
     - SRC1_BASE_LO
     - RW
     - frame buffer 1 address bits 31:0
   * - 0x04C
     - SRC1_BASE_HI
     - RW
     - 7:0 frame buffer 1 address bits 39:32
   * - 0x050
     - PLANE1_OFFSET
     - RW
     - chroma plane offset from the base, in bytes
   * - 0x054
     - PITCH
     - RW
     - 15:0 bytes per row of a plane
   * - 0x058
     - FMT
     - RW
     - 2:0 format: 0 RGB565, 1 ARGB8888, 2 ARGB2101010, 3 NV12, 4 P010
   * - 0x05C
     - LAYOUT
     - RW
     - 1:0 layout: 0 LINEAR, 1 TILE32, 2 TILE32C, 3 reserved
   * - 0x060
     - ROT
     - RW
     - 1:0 rotation: 0, 90, 180, 270 degrees clockwise; 4 MIRROR
   * - 0x064
     - CSC_MODE
     - RW
     - 1:0 matrix: 0 BT.709 limited, 1 BT.709 full, 2 BT.2020 limited,
       3 BT.2020 full
   * - 0x068 to 0x074
     - SRC_X, SRC_Y, SRC_W, SRC_H
     - RW
     - 12:0 crop origin and size in source pixels
   * - 0x078, 0x07C
     - WIN_X, WIN_Y
     - RW
     - 12:0 window origin in the active area
   * - 0x080 to 0x088
     - H_TOTAL, H_ACTIVE_START, H_ACTIVE
     - RW
     - 12:0 in pixels, even
   * - 0x08C to 0x094
     - V_TOTAL, V_ACTIVE_START, V_ACTIVE
     - RW
     - 12:0 in lines
   * - 0x098, 0x09C
     - CADENCE_NUM, CADENCE_DEN
     - RW
     - 15:0 pair slots per cycle as a fraction
   * - 0x0A0, 0x0A4
     - PREFETCH_LINE, LATCH_LINE
     - RW
     - 12:0 frame line numbers
   * - 0x0A8, 0x0AC
     - BG_COLOR, FILL_COLOR
     - RW
     - 29:0 RGB, R in 29:20
   * - 0x0B0
     - QOS_LEVEL
     - RW
     - 3:0 LEVEL0, 7:4 LEVEL1, 11:8 LEVEL2
   * - 0x0B4
     - QOS_WM
     - RW
     - 7:0 WM1, 15:8 WM2, in lines
   * - 0x0C0
     - COLOR_CTRL
     - RW
     - 0 DEGAMMA_EN, 1 REGAMMA_EN, 2 LUT3D_EN, 4 SET (0 set A, 1 set B)
   * - 0x0C4
     - COLOR_TABLE
     - RW, live
     - 2:0 table: 0 to 2 degamma R, G, B, 3 to 5 regamma R, G, B,
       6 3D LUT, 7 reserved; 8 SET
   * - 0x0C8
     - COLOR_INDEX
     - RW, live
     - curves: 7:0 point; 3D LUT: 4:0 R node, 12:8 G node, 20:16 B node
   * - 0x0CC
     - COLOR_DATA
     - RW, port
     - curves: 16:0 (degamma) or 12:0 (regamma) point; 3D LUT: 12:0 R,
       28:16 G of the entry
   * - 0x0D0
     - COLOR_DATA_B
     - RW, live
     - 12:0 B of a 3D LUT entry
   * - 0x0D4
     - SHIFT
     - RW, live
     - 15:0 DX, 31:16 DY, signed source pixels
   * - 0x0D8
     - SHIFT_CTRL
     - RW
     - 0 SHIFT_EN, 28:16 SHIFT_MAX
   * - 0x0DC
     - SHIFT_STATUS
     - RO
     - 15:0 DX, 31:16 DY of the last latched shift, signed
   * - 0x0E0
     - OVL_CTRL
     - RW
     - 0 OVL_EN, 1 PREMULT (0 coverage, 1 premultiplied), 15:8
       PLANE_ALPHA
   * - 0x0E4
     - OVL_BASE_LO
     - RW
     - overlay buffer address bits 31:0
   * - 0x0E8
     - OVL_BASE_HI
     - RW
     - 7:0 overlay buffer address bits 39:32
   * - 0x0EC
     - OVL_PITCH
     - RW
     - 15:0 bytes per row of the overlay buffer
   * - 0x0F0
     - OVL_FMT
     - RW
     - 2:0 format: 0 RGB565, 1 ARGB8888, 2 ARGB2101010
   * - 0x0F4
     - OVL_LAYOUT
     - RW
     - 1:0 layout: 0 LINEAR, 1 TILE32, 2 TILE32C, 3 reserved
   * - 0x0F8, 0x0FC
     - OVL_SRC_X, OVL_SRC_Y
     - RW
     - 12:0 overlay source origin
   * - 0x100 to 0x10C
     - OVL_X, OVL_Y, OVL_W, OVL_H
     - RW
     - 12:0 overlay rectangle in window coordinates
   * - 0x110
     - HDR0_BASE_LO
     - RW
     - header surface of frame buffer 0, address bits 31:0
   * - 0x114
     - HDR0_BASE_HI
     - RW
     - 7:0 header surface of frame buffer 0, address bits 39:32
   * - 0x118
     - HDR1_BASE_LO
     - RW
     - header surface of frame buffer 1, address bits 31:0
   * - 0x11C
     - HDR1_BASE_HI
     - RW
     - 7:0 header surface of frame buffer 1, address bits 39:32
   * - 0x120
     - HDR_PITCH
     - RW
     - 15:0 bytes per tile column of the header surfaces
   * - 0x124
     - OVL_HDR_BASE_LO
     - RW
     - overlay header surface address bits 31:0
   * - 0x128
     - OVL_HDR_BASE_HI
     - RW
     - 7:0 overlay header surface address bits 39:32
   * - 0x12C
     - OVL_HDR_PITCH
     - RW
     - 15:0 bytes per tile column of the overlay header surface

Bits not named read as zero and ignore writes.

Shadow and active copies
------------------------

Every RW register except CTRL.ENABLE, COMMIT, INT_ENABLE, SHIFT and the
color table port (COLOR_TABLE, COLOR_INDEX, COLOR_DATA and COLOR_DATA_B) is
a shadow register. A read returns the shadow value. The block works from an
active copy, which takes all shadow values at once when a commit is
applied. Only CTRL.ENABLE, INT_ENABLE, SHIFT and the table port act
directly.

A write of 1 to COMMIT bit 0 runs the commit checks on the shadow values as
they stand in the cycle in which the write completes. Call that cycle ``W``
(the cycle with PSEL, PENABLE, PWRITE and PREADY high). A rejected commit
sets STATUS.COMMIT_REJECTED, REJECT_CAUSE and INT_STATUS.COMMIT_REJECT and
leaves COMMIT_PENDING as it was. An accepted commit clears COMMIT_REJECTED
and REJECT_CAUSE and sets COMMIT_PENDING from cycle ``W + 1``.

A pending commit is applied at the latch. The latch happens on the first
cycle of frame line LATCH_LINE of the active copy, call it ``T``, in every
frame. A COMMIT that completes in cycle ``T - 1`` or earlier is applied at
``T``. A COMMIT that completes in cycle ``T`` or later waits for the next
frame's latch. The active copy takes the shadow values that stand in cycle
``T``, so a shadow write that completes in ``T - 1`` or earlier is applied,
including writes made after the COMMIT, and a write in ``T`` or later is
not. From cycle ``T + 1`` the new values are active, COMMIT_PENDING is clear
and INT_STATUS.LATCHED is set. The cadence alone acts a cycle later, from
cycle ``T + 2``. STATUS.ACTIVE_BUF shows the BUF_SEL of the
active copy.

While the timing generator is stopped (STATUS.RUNNING low), an accepted
COMMIT is applied in cycle ``W + 1`` and a pending one is applied in the
first cycle in which RUNNING reads low (``E + 53`` after the frame end
``E``). The first frame after ENABLE therefore
runs with the committed settings throughout. The generator starts only once
a commit has been applied since reset.

The commit checks are run again at the apply, on exactly the values the
active copy would take: the shadow values of cycle ``T``, or of the apply
cycle while the generator is stopped. A shadow write made after the COMMIT
is therefore checked as well. If any check fails, nothing is applied. Every
active value stays as it was, the overlay, shift and color settings
included, and the generator runs on with it. From the cycle after the
apply, COMMIT_PENDING is clear and INT_STATUS.LATCHED is not set, and the
commit is reported as a rejected COMMIT write is: STATUS.COMMIT_REJECTED,
REJECT_CAUSE with the checks that failed on those values, and
INT_STATUS.COMMIT_REJECT.

INT_STATUS.LATCHED is set in the cycle after a commit is applied, at the
latch or while stopped, and not at a latch with nothing pending.

Commit checks
-------------

``OUT_W`` is SRC_H for ROT 90 and 270 and SRC_W otherwise, and ``OUT_H`` is
the other size. A commit is rejected when any check fails, and each failed
check sets its bit of REJECT_CAUSE.

.. list-table::
   :header-rows: 1

   * - bit
     - check
   * - 0
     - OUT_W is even, nonzero and at most MAX_LINE
   * - 1
     - OUT_H is nonzero
   * - 2
     - WIN_X is even, WIN_X + OUT_W <= H_ACTIVE, WIN_Y + OUT_H <= V_ACTIVE
   * - 3
     - 1 <= LATCH_LINE < PREFETCH_LINE < V_ACTIVE_START + WIN_Y
   * - 4
     - H_TOTAL, H_ACTIVE_START and H_ACTIVE even; H_TOTAL >= 128;
       H_ACTIVE >= 2; H_ACTIVE_START + H_ACTIVE <= H_TOTAL; V_ACTIVE >= 1;
       V_ACTIVE_START + V_ACTIVE <= V_TOTAL; 1 <= CADENCE_NUM <=
       CADENCE_DEN
   * - 5
     - FMT is 0 to 4, LAYOUT is 0 to 2, and LAYOUT is TILE32C only with
       FMT ARGB8888 or ARGB2101010 (CSC_MODE has no invalid codes)
   * - 6
     - the selected base and ``base + PLANE1_OFFSET`` (two-plane formats)
       are multiples of 64 for LINEAR and of 4096 for TILE32 and TILE32C,
       PITCH is a multiple of 64 for LINEAR and of 128 for TILE32 and
       TILE32C, and for TILE32C the selected header base (HDR1_BASE when
       BUF_SEL is set, else HDR0_BASE) and HDR_PITCH are multiples of 32
       (the reserved LAYOUT code 3 is held to the LINEAR rule)
   * - 7
     - LOCK_MODE is not 3
   * - 8
     - OUT_H is at most 4,080
   * - 9
     - with SHIFT_EN set: SRC_X >= SHIFT_MAX, SRC_Y >= SHIFT_MAX,
       SRC_X + SRC_W + SHIFT_MAX <= 8,192 and
       SRC_Y + SRC_H + SHIFT_MAX <= 8,192
   * - 10
     - with SHIFT_EN set: PREFETCH_LINE + 32 <= V_ACTIVE_START + WIN_Y
   * - 11
     - with OVL_EN set: OVL_W >= 1, OVL_H >= 1, OVL_X + OVL_W <= OUT_W
       and OVL_Y + OVL_H <= OUT_H
   * - 12
     - with OVL_EN set: OVL_FMT is 0 to 2, OVL_LAYOUT is 0 to 2 and is
       TILE32C only with OVL_FMT ARGB8888 or ARGB2101010, and the block is
       built with OVERLAY = 1
   * - 13
     - with OVL_EN set: OVL_BASE is a multiple of 64 for LINEAR and of
       4096 for TILE32 and TILE32C, OVL_PITCH is a multiple of 64 for
       LINEAR and of 128 for TILE32 and TILE32C, and for TILE32C
       OVL_HDR_BASE and OVL_HDR_PITCH are multiples of 32 (OVL_LAYOUT code
       3 is held to the LINEAR rule)
   * - 14
     - with OVL_EN set: OVL_SRC_X + OVL_SW <= 8,192 and
       OVL_SRC_Y + OVL_SH <= 8,192 (see `Overlay geometry`_)
   * - 15
     - with OVL_EN set: PREFETCH_LINE + 32 <= V_ACTIVE_START + WIN_Y

A reserved LAYOUT or OVL_LAYOUT code is held to the LINEAR rule in checks 6
and 13, beside its own rejection.

The minimum H_TOTAL of 128 pixels makes every line at least 64 cycles long,
longer than the 53 cycles from a slot to its output (``L + D``), so
LATCH_LINE >= 1 guarantees that the last pixels of a frame have left before
its successor's settings take effect.

Frame timing
------------

The timing generator adds CADENCE_NUM to an accumulator every cycle. With
the accumulator at zero in the first cycle of a frame, a cycle is a pair
slot when ``acc + CADENCE_NUM >= CADENCE_DEN``, and the accumulator then
becomes ``acc + CADENCE_NUM - CADENCE_DEN``, or ``acc + CADENCE_NUM``
otherwise. Slot ``k`` of a frame (from 0) therefore falls in cycle
``F + ceil((k + 1) * DEN / NUM) - 1``, where ``F`` is the frame's first
cycle.

A line is ``H_TOTAL / 2`` slots and a frame is V_TOTAL lines. Line 0 starts
in cycle ``F``, and line ``n`` starts in the cycle after the last slot of
line ``n - 1``. Slot ``s`` of a line carries pixels ``2s`` and ``2s + 1``.
It is active when ``H_ACTIVE_START <= 2s < H_ACTIVE_START + H_ACTIVE`` on
a line from V_ACTIVE_START to ``V_ACTIVE_START + V_ACTIVE - 1``. Its pixels
have active-area coordinates ``x = 2s - H_ACTIVE_START`` and
``y = line - V_ACTIVE_START``, and they lie in the window when
``WIN_X <= x < WIN_X + OUT_W`` and ``WIN_Y <= y < WIN_Y + OUT_H``.
Inside the window, ``u = x - WIN_X`` and ``v = y - WIN_Y``.

The cycle given above is the slot's cycle on the timing generator's
cadence. The generator asserts the slot's data enable (DE) ``L = 16`` cycles
later, and the pair leaves on ``pix_valid`` exactly ``D = 37`` cycles after
its DE, in every format, orientation, color setting and state of the block.
A pair therefore leaves 53 cycles after its slot cycle. The lead ``L`` lets the
band deadline fall before the DE of the slot that needs the band. ``pix_line_start`` marks the first
active pair of each line and ``pix_frame_start`` the first active pair that
leaves in the frame. An active slot always produces a pair, and no other
cycle does.

The frame ends in the cycle after its last slot, call it ``E``. In LOCK_MODE
off and master, ``frame_lock_out`` is high for the one cycle ``E``, and the
next frame starts at ``F = E + 4``. The pulse announces the next frame, so
a generator that stops at ``E`` sends none. A frame is therefore
``ceil(V_TOTAL * H_TOTAL / 2 * DEN / NUM) + 4`` cycles long. The eye panel
(2,200 x 2,250 total, cadence 33/50) gives 3,750,004 cycles, 120.0 Hz at
450 MHz. When the generator starts from the stopped state, cycle ``E`` is
the second cycle after the ENABLE write completes, or the second cycle
after the first commit is applied, whichever is later. When a write that
sets ENABLE again completes in cycle ``W`` after the generator has stopped
at ``E`` but before RUNNING falls, the generator starts once RUNNING has
fallen, from a new frame end at the later of ``W + 2`` and ``E + 54``.
STATUS.IDLE and INT_STATUS.IDLE may rise in ``E + 54``.

A testbench finds the slot cycle, and so the DE, of any slot from the
``frame_lock_out`` pulse and the cadence, and so measures the delay on
every line.

Latch and prefetch
------------------

The latch is the first cycle of line LATCH_LINE. Prefetch is the first
cycle of the first line at or after PREFETCH_LINE that follows the latch,
once a frame. The fetch of the frame's first band starts at prefetch, once
the block reads of older frames have drained. Their header reads are not
waited for, and their beats are dropped.

The line that starts at the latch is judged wholly by the new copy. Its
number of slots, which of its slots are active, lie in the window or lie
inside the overlay rectangle, the ``pix_line_start`` of its pairs and its
position in the window all follow the new values, and only the cadence is
the old one until ``T + 2``. A slot
in ``T`` itself is judged by the new copy too, although the new values are
active only from ``T + 1``. This is slot 0 of the line, which falls in
``T`` when the cadence makes ``T`` a slot. The lines before the latch keep
the old copy.

A commit whose new LATCH_LINE or PREFETCH_LINE lies before the active
LATCH_LINE is still applied at the active latch, and prefetch then fires on
the next line. If a band deadline has already passed by then, the frame
fails by underflow. When the new values put the first window line at or
before the latch line, band 0 can no longer be fetched in time. The frame
then fails in the latch cycle ``T``, band 0 counts as having missed its
deadline, and FILL_COLOR starts at the first window slot of the latch line.
Otherwise no deadline comes before the prefetch, and one that falls in the
prefetch cycle itself fails the frame in that cycle.

Frame lock
----------

Both instances of a pair must hold the same timing registers. In master
mode ``frame_lock_out`` pulses as above. In slave mode ``frame_lock_out``
stays low, and a pulse is a cycle with ``frame_lock_in`` high.

* A locked slave expects the pulse in its own cycle ``E``. When it comes,
  the next frame starts at ``E + 4`` and the slave stays locked. When it
  does not, the slave drops lock, sets INT_STATUS.LOCK_LOST and starts its
  next frame at ``E + 4`` all the same.
* An unlocked slave that has seen a pulse during the frame that just ended
  holds at its cycle ``E`` until the next pulse ``P`` and starts its frame
  at ``P + 4``, locked. With ``H = E + 4 - F`` of the frame that just
  ended, a pulse up to cycle ``E + H - 1`` locks the slave. Otherwise its
  next frame starts unlocked at ``E + H + 4``, and a pulse in ``E + H`` to
  ``E + H + 3`` counts for that frame.
* An unlocked slave that has seen no pulse runs free, starting each frame
  at ``E + 4``.
* When a slave starts from the stopped state it is unlocked and behaves as
  above.

A pulse in the slave's cycle ``E`` locks any unlocked slave at once,
whether or not it has seen one during the frame. A pulse in the four cycles
between ``E`` and the next ``F`` counts for the frame that starts at ``F``,
and pulses seen while the generator is stopped are not counted. When a hold
runs out, LOCK_LOST is not set. A slave that is disabled ends unlocked
without setting LOCK_LOST. A disable while a slave holds stops the
generator at once, and RUNNING falls 53 cycles later.

A master and a slave with the same registers therefore put their first
active pixels on the same cycle once locked, and a slave locks within two
frames of pulses starting. STATUS.LOCKED is set while a slave is locked
and is zero in the other modes. When one instance of a pair is reset or
disabled alone, its partner slave drops lock at its next frame end, runs
free and recaptures when pulses return.

Memory formats
--------------

A surface is read as one plane (RGB formats) or two planes (NV12 and P010).
The base is SRC1_BASE when BUF_SEL is set, else SRC0_BASE, and plane 1 (the
chroma plane) starts at ``base + PLANE1_OFFSET``. Both planes use PITCH. An
element is a pixel of an RGB format, a luma sample of plane 0, or a chroma
pair (Cb and Cr) of plane 1.

.. list-table::
   :header-rows: 1

   * - FMT
     - plane 0 element
     - plane 1 element
   * - RGB565
     - 16 bits: B 4:0, G 10:5, R 15:11
     - none
   * - ARGB8888
     - 32 bits: B 7:0, G 15:8, R 23:16, A 31:24
     - none
   * - ARGB2101010
     - 32 bits: B 9:0, G 19:10, R 29:20, A 31:30
     - none
   * - NV12
     - 8-bit Y
     - 16 bits: Cb 7:0, Cr 15:8
   * - P010
     - 16-bit Y, value in 15:6
     - 32 bits: Cb 15:0 and Cr 31:16, values in 15:6 of each

Elements are little-endian. With ``e`` the element size in bytes, element
``(x, y)`` of a plane lies at the plane's start plus:

* LINEAR: ``y * PITCH + x * e``
* TILE32: ``(y / 32) * 32 * PITCH + (x / 32) * 1024 * e + ((y % 32) / 4) *
  128 * e + ((x % 32) / 4) * 16 * e + (y % 4) * 4 * e + (x % 4) * e``

A TILE32 surface is thus 32 x 32-element tiles stored row-major, each tile
made of 4 x 4-element micro-tiles stored row-major. The chroma plane of a
two-plane format holds chroma element ``(i, j)`` for the luma samples in
columns ``2i, 2i + 1`` and rows ``2j, 2j + 1``.

Every read lies in a 32-byte block that holds an element the frame needs
(LINEAR) or overlaps a micro-tile that holds one (TILE32). A block can be
read more than once. With a shift (see Per-band shift) the elements a band
needs are those of its shifted crop.

Compressed layout
~~~~~~~~~~~~~~~~~

TILE32C is a lossless compressed form of TILE32 for ARGB8888 and
ARGB2101010. It saves bandwidth, not memory: the surface keeps the TILE32
addresses and size, and each 256-byte block of it, four micro-tiles in a row
(16 x 4 elements at tile offset ``256k``), is compressed on its own into 1
to 8 beats stored from the start of its slot. A separate header surface
holds a 4-bit code a block.

.. list-table::
   :header-rows: 1

   * - code
     - block
   * - 0 to 6
     - compressed, stored in ``code + 1`` beats
   * - 7
     - raw, stored in 8 beats exactly as in TILE32
   * - 8 to 15
     - reserved

Block ``k`` of a tile holds the elements with ``k = 2 * ((y % 32) / 4) +
(x % 32) / 16``. Element ``i`` of a block (0 to 63) is the element stored at
byte ``4i`` of the block in TILE32, so the elements run micro-tile by
micro-tile and row by row within a micro-tile.

A compressed block is a bit stream in which bit ``j`` is bit ``j % 8`` of
byte ``j / 8`` of the slot. Components ``c`` = 0 to 3 are B, G, R and A,
with widths ``W_c`` of 8, 8, 8, 8 for ARGB8888 and 10, 10, 10, 2 for
ARGB2101010.

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - 31:0
     - the bases, one element word in the surface's format (B in 7:0 or
       9:0 and so on)
   * - 47:32
     - the difference widths, ``w_c`` in bits ``32 + 4c + 3`` to
       ``32 + 4c``
   * - from 48
     - for each element ``i`` from 0 to 63, at bit ``48 + i * S`` with
       ``S = w_0 + w_1 + w_2 + w_3``: its differences ``d_0`` to ``d_3``,
       each ``w_c`` bits, one after the other

Component ``c`` of element ``i`` is ``(base_c + d_c) mod 2^W_c``. A block of
code ``n - 1`` is well formed when every ``w_c <= W_c`` and ``48 + 64 * S <=
256 * n``. Bits past ``48 + 64 * S`` are ignored. A block whose code is
reserved or which is not well formed is a decode error (see `Failures and
recovery`_).

The header record of a tile is 8 bytes, a little-endian 64-bit word with
the code of block ``k`` in bits ``4k + 3`` to ``4k``. The record of the tile
in tile column ``tx = x / 32`` and tile row ``ty = y / 32`` of the surface
lies at ``header base + tx * pitch + ty * 8``, so the records of a tile
column are contiguous. The header base is HDR1_BASE when BUF_SEL is set,
else HDR0_BASE, with HDR_PITCH, and OVL_HDR_BASE with OVL_HDR_PITCH for the
overlay. The pitch must be at least 8 bytes for every tile row of the
surface. Nothing checks this.

A writer picks any well-formed encoding. The reference model takes the
smallest one: each base the smallest value of its component in the block,
each width the fewest bits that hold the largest difference, and the raw
form (code 7) when that takes more than 7 beats.

Compressed fetch
~~~~~~~~~~~~~~~~

A band in TILE32C reads the header beats it needs and then every block that
holds an element it needs, whole, as one burst of the block's coded length
from the start of its slot. A reserved code is read as an 8-beat burst. For
each band and layer the reads are exactly:

* every block that holds an element the band needs, once, in ``code + 1``
  beats, or 8 for a reserved code
* for every tile column that holds such a block, the 32-byte header beats
  that hold the records of that column from the first to the last tile row
  with such a block, each once, in bursts of at most 8 beats that do not
  cross 4 KB

The header reads of a band are issued before its blocks. Without SHIFT_EN
those of bands 0 and 1 are issued at the prefetch and those of band ``b +
1`` while band ``b`` is being fetched. With SHIFT_EN the header reads of a
band are issued only after its latch event, because its blocks are known
only then. Header reads are reads like any other (see `AXI reads`_) and
belong to their band.

A testbench can therefore count the beats of a frame exactly. The data
written to the buffer, and so every pixel and CRC, is that of a TILE32
surface holding the decoded elements.

Orientation and window
----------------------

Mirror flips the crop horizontally before it is turned. With ``u`` and
``v`` the window coordinates and ``x``, ``y`` the source position relative
to the crop origin (SRC_X, SRC_Y):

.. list-table::
   :header-rows: 1

   * - ROT
     - MIRROR
     - x
     - y
   * - 0
     - 0
     - u
     - v
   * - 0
     - 1
     - SRC_W - 1 - u
     - v
   * - 90
     - 0
     - v
     - SRC_H - 1 - u
   * - 90
     - 1
     - SRC_W - 1 - v
     - SRC_H - 1 - u
   * - 180
     - 0
     - SRC_W - 1 - u
     - SRC_H - 1 - v
   * - 180
     - 1
     - u
     - SRC_H - 1 - v
   * - 270
     - 0
     - SRC_W - 1 - v
     - u
   * - 270
     - 1
     - v
     - u

ROT 90 matches ffmpeg's ``transpose=clock``, ROT 270 ``transpose=cclock``,
MIRROR ``hflip`` applied first, and ROT 180 ``hflip,vflip``. The crop origin
can be odd. Every window pixel shows exactly one source pixel.

Bands
-----

The block fetches the frame in bands on the source's own 16-line grid. The
band coordinate is the source x (absolute) for ROT 90 and 270 and the source
y otherwise. A band is the part of the crop whose band coordinate divided by
16 is one value, so the first and last bands are short when the crop edge is
off the grid. Band 0 is the band of window line 0, and band indices rise
with ``v``. Window line ``v`` is in band ``(v + skip) / 16``, where ``skip``
is ``first % 16`` when the band coordinate rises with ``v`` and
``15 - first % 16`` when it falls, and ``first`` is the band coordinate of
line 0. It rises for ROT 0, for ROT 90 without mirror and for ROT 270 with
mirror.

The deadline of band ``b`` is the slot cycle of its first window slot (the
slot at ``u = 0`` of its first window line), which is ``L = 16`` cycles
before that slot's DE. The band's data must be complete in the buffer by
then. A band's data is complete 10 cycles after the R handshake of its last
beat (11 when that beat is RGB565 or NV12, whose beats take two scatter
cycles), when neither the R path nor the scatter behind it is backed up, and
a band that completes in its deadline cycle is on time. A compressed
TILE32C block is complete with the beat that holds its last data bit (bit
``48 + 64 S - 1``; its first beat when it is not well formed), and its later
beats do not hold the band. The block is expanded to 8 beats, one a cycle,
so its last expanded beat reaches the scatter up to 16 cycles later than
that beat would, when nothing is backed up. Raw TILE32C blocks and every
other layout keep the times above.

Per-band shift
--------------

The block can translate the source band by band, which lets a pose engine
or software apply a late head-pose correction just before each band is
fetched. With SHIFT_EN set in the active copy, band ``b`` shows its window
lines as they would be with the crop origin at ``(SRC_X + dx_b,
SRC_Y + dy_b)``, where ``(dx_b, dy_b)`` is the shift latched for that band.
Window pixel ``(u, v)`` of band ``b`` therefore shows the source pixel at
the crop-relative position of the orientation table plus ``(SRC_X + dx_b,
SRC_Y + dy_b)``. The bands themselves do not move: which window lines form
band ``b`` is decided by the unshifted crop, exactly as in Bands. For NV12
and P010 the chroma rule of Conversion is applied to the shifted crop, so
the nearest chroma elements and the clamp range use ``SRC_X + dx_b`` and
``SRC_Y + dy_b`` in place of SRC_X and SRC_Y.

SHIFT is live and holds both components, so one write changes both. Each
band takes it once, at a latch event:

* bands 0 and 1 at the prefetch cycle
* band ``b >= 2`` at the deadline of band ``b - 1``

Events happen in every frame that the timing generator runs, failed frames
included, and only for bands that the frame has. A prefetch that comes late
(see Latch and prefetch) can fall on a band deadline, and then only the
prefetch event happens in that cycle. An event in cycle ``Q``
takes SHIFT as it stands in ``Q``: a write that completes in ``Q - 1`` or
earlier is taken, and a write that completes in ``Q`` or later is left for
the next event.

The latched value of each component is 0 when SHIFT_EN is clear. With
SHIFT_EN set it is the SHIFT component, a signed 16-bit value, clamped to
``-SHIFT_MAX`` to ``+SHIFT_MAX``, and for NV12 and P010 then rounded toward
zero to an even value, so that luma pairs and chroma siting keep their
parity. SHIFT_EN, SHIFT_MAX and FMT are those of the active copy in ``Q``, which
is the frame's own copy, because every event of a frame falls after its
latch.
SHIFT_STATUS shows the values of the last event from cycle ``Q + 2``. It is
meant for software's own checks, and nothing else depends on it.

With SHIFT_EN set, no read of band ``b`` is presented on AR before cycle
``Q + 2`` of its event. With SHIFT_EN clear the fetch does not wait for
the events, and the block behaves exactly as it does without this
feature.

The commit checks of bits 9 and 10 apply with SHIFT_EN set. The first keeps
every shifted crop inside the 13-bit source coordinates. The block has no
surface size, so software must provide SHIFT_MAX source pixels of image
beyond the crop on every side (SHIFT_MAX / 2 chroma elements for NV12 and
P010). The second gives bands 0 and 1, which are both
fetched after the prefetch, enough time before the deadline of band 1.

Programming note. A shifted band is no longer on the source's 16-line grid,
so it costs more reads. In LINEAR layout a transposed band reads each
source row as one burst of up to 3 beats, split only where it crosses
4 KB. In TILE32 a transposed band covers 4 or 5 micro-tiles of a slab, and
the slab is read in pieces that end at 256-byte boundaries and at tile
edges, so most shifted bands take two reads a slab, twice the reads of an
unshifted band. A non-transposed band covers one more slab or row group.
With a one-column first band at ROT 90 (SRC_X % 16 = 15), band 1's
deadline is only 17 lines after a 16-line prefetch lead, which is why the
lead must be 32 lines.

Second layer
------------

A block built with OVERLAY = 1 can blend a second layer, the overlay, over
the frame described so far, which we call the base layer. The overlay is
meant for a head-locked layer such as system UI. It is read from its own
buffer in RGB565, ARGB8888 or ARGB2101010, in LINEAR, TILE32 or TILE32C
layout (TILE32C for the two 32-bit formats only), is
turned with the base layer's ROT and MIRROR, is never scaled, and covers a
rectangle of the window. It is blended in linear light with its own
per-pixel alpha and a plane alpha (see `Blend`_).

Every overlay register is a shadow register, so the overlay is enabled,
moved and flipped to a new buffer by a COMMIT like any other setting, and a
frame uses one overlay setting from its first pixel to its last. With
OVL_EN clear in the active copy nothing is read for the overlay, and every
pixel, CRC and register of the block is as it would be without it. The
shift of `Per-band shift`_ applies to the base layer only.

Overlay geometry
~~~~~~~~~~~~~~~~

The rectangle is OVL_X, OVL_Y, OVL_W and OVL_H in window coordinates, and
window pixel ``(u, v)`` is inside it when ``OVL_X <= u < OVL_X + OVL_W``
and ``OVL_Y <= v < OVL_Y + OVL_H``. The overlay's source rectangle is
``OVL_SW x OVL_SH`` elements from ``(OVL_SRC_X, OVL_SRC_Y)``, with
``OVL_SW = OVL_H`` and ``OVL_SH = OVL_W`` for ROT 90 and 270, and
``OVL_SW = OVL_W`` and ``OVL_SH = OVL_H`` otherwise. With ``u' = u -
OVL_X`` and ``v' = v - OVL_Y``, an inside pixel shows the overlay element
at ``(OVL_SRC_X + x', OVL_SRC_Y + y')``:

.. list-table::
   :header-rows: 1

   * - ROT
     - MIRROR
     - x'
     - y'
   * - 0
     - 0
     - u'
     - v'
   * - 0
     - 1
     - OVL_SW - 1 - u'
     - v'
   * - 90
     - 0
     - v'
     - OVL_SH - 1 - u'
   * - 90
     - 1
     - OVL_SW - 1 - v'
     - OVL_SH - 1 - u'
   * - 180
     - 0
     - OVL_SW - 1 - u'
     - OVL_SH - 1 - v'
   * - 180
     - 1
     - u'
     - OVL_SH - 1 - v'
   * - 270
     - 0
     - OVL_SW - 1 - v'
     - u'
   * - 270
     - 1
     - v'
     - u'

This is the table of `Orientation and window`_ applied to the rectangle, so
the overlay is drawn for the same rotated panel as the base layer. A pixel
outside the rectangle is transparent, and so is every pixel while OVL_EN is
clear. Whether a pixel is inside is decided by its position alone.

Overlay elements are addressed as in `Memory formats`_, with OVL_BASE,
OVL_PITCH, OVL_FMT and OVL_LAYOUT in place of the selected base, PITCH, FMT
and LAYOUT. The overlay has one plane and one buffer, so BUF_SEL and
PLANE1_OFFSET do not apply to it.

Overlay fetch
~~~~~~~~~~~~~

The overlay is fetched on the base layer's bands. Band ``b`` reads, besides
its base layer elements, the overlay elements of those of its window lines
that meet the rectangle, at the positions inside it. Every overlay read
lies in a 32-byte block that holds an overlay element that its band needs
(LINEAR) or overlaps a micro-tile that holds one (TILE32), or is a TILE32C
block or header read as in `Compressed fetch`_, and belongs to one band. The rules of `AXI reads`_ hold for both layers. The order of base
and overlay reads within a band is free.

A band is complete when the reads of both layers have been written. Its
deadline is that of `Bands`_, the completion time after its last beat is
the same for an overlay beat as for a base beat of the same format, and
`Band slack`_ counts the band once, when both layers are complete.

The overlay is aligned when the overlay source coordinate of every window
line equals the base layer's band coordinate of that line mod 16 (the
source x for ROT 90 and 270, the source y otherwise). An aligned overlay
reads the same blocks per band as a base layer of its format and layout
over the same part of the window would, and an unaligned one reads what a
shifted band reads. The condition depends on the rectangle's position as
well as on the overlay's origin:

.. list-table::
   :header-rows: 1

   * - ROT, MIRROR
     - aligned when, mod 16
   * - 0 and 0 mirrored
     - ``OVL_SRC_Y - OVL_Y = SRC_Y``
   * - 180 and 180 mirrored
     - ``OVL_SRC_Y + OVL_Y + OVL_H = SRC_Y + SRC_H``
   * - 90, and 270 mirrored
     - ``OVL_SRC_X - OVL_Y = SRC_X``
   * - 90 mirrored, and 270
     - ``OVL_SRC_X + OVL_Y + OVL_H = SRC_X + SRC_W``

Overlay failures
~~~~~~~~~~~~~~~~

The overlay fails a frame exactly as the base layer does (see `Failures
and recovery`_). A band whose overlay reads are not complete at its
deadline underflows, an error beat of an overlay read fails the frame at
its band, and a pair whose overlay data is not ready when it is due to
leave shows FILL_COLOR and counts as an underflow. ERR_INFO.LAYER records
the layer of the captured error beat, 0 for the base layer and 1 for the
overlay. A disable, a reset and the drain treat overlay reads like any
other read.

Builds without the overlay
~~~~~~~~~~~~~~~~~~~~~~~~~~

A block built with OVERLAY = 0 has no overlay. CAPS.OVERLAY reads 0, and
every overlay register, OVL_CTRL and the OVL_HDR registers included, reads
zero. Writes to them are
ignored, except that OVL_CTRL.OVL_EN is kept, unseen, for the commit
checks. A COMMIT with OVL_EN set is therefore rejected with cause 12, and
also with cause 11 (the rectangle is empty) and any other overlay check
that fails with the other overlay registers at zero. ``D`` and every other
timing are those of a block built with OVERLAY = 1.

Conversion
----------

RGB formats are widened to 10 bits by bit replication: a 5-bit component
``c`` becomes ``{c, c}``, a 6-bit one ``{c, c[5:2]}`` and an 8-bit one
``{c, c[7:6]}``. ARGB2101010 components are taken as they are. The base
layer's alpha is dropped.

The overlay's components are widened in the same way. Its alpha is widened
by bit replication to a 10-bit ``a10`` and an 8-bit ``a8``: ARGB8888 gives
``a10 = {A, A[7:6]}`` and ``a8 = A``, ARGB2101010 repeats its 2-bit alpha
five and four times, and RGB565 is opaque, with ``a10 = 1023`` and
``a8 = 255``. In premultiplied mode (OVL_CTRL.PREMULT set) the stored
components are taken as already multiplied by alpha, and each widened
component ``c`` is first un-premultiplied to
``min(1023, (c * R[a8] + 2^18) >> 19)``, where ``R[0] = 0`` and
``R[a] = ceil(255 * 2^19 / a)`` for ``a`` from 1 to 255. For every ``c``
and every nonzero ``a8`` this equals ``c * 255 / a8`` rounded to nearest,
halves up, and limited to 1023. In coverage mode the components are used
as stored.

For NV12 and P010, every window pixel at absolute source position
``(x, y)`` takes its own luma sample ``Y`` (NV12: ``y8 << 2``; P010: bits
15:6) and chroma from the four nearest chroma elements. Chroma is sited at
luma column ``2i`` and between luma rows ``2j`` and ``2j + 1``, the MPEG-2
default.

* Columns: for even ``x``, ``i0 = i1 = x / 2``; for odd ``x``,
  ``i0 = (x - 1) / 2`` and ``i1 = (x + 1) / 2``.
* Rows: for even ``y``, the near row is ``jn = y / 2`` and the far row
  ``jf = y / 2 - 1``; for odd ``y``, ``jn = (y - 1) / 2`` and
  ``jf = (y + 1) / 2``.
* An index outside the crop's chroma range is clamped to it. The range is
  ``SRC_X / 2`` to ``(SRC_X + SRC_W - 1) / 2`` for ``i`` and the same in
  ``y`` for ``j`` (integer division).
* Each of Cb and Cr is ``(3 C(i0, jn) + C(i0, jf) + 3 C(i1, jn) +
  C(i1, jf) + 4) >> 3`` on 10-bit samples (NV12 ``c8 << 2``, P010 bits
  15:6).

The rule is stated in source coordinates, so it is the same in every
orientation. For ROT 90 and 270 the vertical filter runs along the output
line.

The color matrix turns ``(Y, Cb, Cr)`` into RGB with
``Y' = Y - 64`` (limited range) or ``Y' = Y`` (full range),
``Cb' = Cb - 512`` and ``Cr' = Cr - 512``:

* ``R = clip((KY * Y' + KRV * Cr' + 2048) >> 12)``
* ``G = clip((KY * Y' - KGU * Cb' - KGV * Cr' + 2048) >> 12)``
* ``B = clip((KY * Y' + KBU * Cb' + 2048) >> 12)``

The shift is arithmetic and ``clip`` limits to 0 to 1023. The coefficients
are the standard values rounded to 12 fractional bits, with the limited
range scaled by 1023/876 for luma and 1023/896 for chroma.

.. list-table::
   :header-rows: 1

   * - CSC_MODE
     - KY
     - KRV
     - KGU
     - KGV
     - KBU
   * - 0 BT.709 limited
     - 4783
     - 7365
     - 876
     - 2189
     - 8678
   * - 1 BT.709 full
     - 4096
     - 6450
     - 767
     - 1917
     - 7601
   * - 2 BT.2020 limited
     - 4783
     - 6896
     - 770
     - 2672
     - 8799
   * - 3 BT.2020 full
     - 4096
     - 6040
     - 674
     - 2340
     - 7706

Color pipeline
--------------

The converted pixels pass through three color stages before the output
stage, in this order: degamma, regamma and a 3D LUT. COLOR_CTRL enables
each stage on its own and picks the table set (A or B) that all three use.
COLOR_CTRL is a shadow register like the others, so a frame uses one set
and one group of enables from its first pixel to its last. It resets to
zero, with every stage off. The stages add a fixed delay that does not
depend on the enables, which is part of ``D``.

Every component value is a fraction of full scale: a 10-bit code ``c``
stands for ``c / 1024``, 16-bit linear light ``y`` for ``y / 65536`` and
a 12-bit code ``z`` for ``z / 4096``. A stage that is off passes its input
on as the same fraction:

.. list-table::
   :header-rows: 1

   * - stage
     - input
     - output
     - when off
   * - degamma
     - 10-bit code ``c``
     - 16-bit linear ``y``
     - ``y = c << 6``
   * - regamma
     - 16-bit linear ``y``
     - 12-bit code ``z``
     - ``z = y >> 4``
   * - 3D LUT
     - 12-bit code ``z`` per component
     - 10-bit code
     - ``min(1023, (z + 2) >> 2)``

With every stage off the output therefore equals the converter's output
exactly, and so does every combination of stages loaded with the identity
tables below. The blend of the second layer lies between degamma and
regamma, and with the overlay transparent it passes the base layer's value
on unchanged.

Blend
~~~~~

The overlay is blended over the base layer in linear light, between
degamma and regamma. Its components go through their own copy of the
degamma curves, which the table writes of the base layer's degamma tables
load too, so one set of degamma tables serves both layers. With degamma off
both layers take ``y = c << 6``. For a pixel inside the rectangle with
OVL_EN set, ``n = a10 * PLANE_ALPHA``, and otherwise ``n = 0``. The weight
is

``w = (n * 1079006293 + 2^31) >> 32``

on 0 to 65,536, which equals ``65536 n / (1023 * 255)`` rounded to
nearest, halves up, for every ``n`` that ``a10 * PLANE_ALPHA`` can take.
Each component of the pixel becomes

``y = (yo * w + yb * (65536 - w) + 32768) >> 16``

from the overlay's ``yo`` and the base layer's ``yb``, and goes on to
regamma. A weight of zero gives ``yb`` and full pixel and plane alpha give
``yo``, exactly. Because ``w`` is within half a step of the exact coverage,
``y`` is within 1 LSB of the double-precision blend
``yb + (yo - yb) * (a10 / 1023) * (PLANE_ALPHA / 255)`` of the same linear
values. The blend takes the same three cycles in every mode and every
build, as part of ``D``.

Curves
~~~~~~

Degamma and regamma are piecewise linear curves, one for each of R, G and
B. Their segments are spaced logarithmically. Inputs below 32 have one
segment per code, and every range from ``2^n`` to ``2^(n+1) - 1`` above it
is cut into 16 equal segments. A curve is given by its points ``P[0]`` to
``P[M]``.

.. list-table::
   :header-rows: 1

   * - curve
     - input
     - points
     - point format
     - output
   * - degamma
     - 10 bits
     - 113 (M = 112)
     - 17 bits unsigned
     - 16 bits
   * - regamma
     - 16 bits
     - 209 (M = 208)
     - 13 bits unsigned
     - 12 bits

For an input ``x``:

* ``k = 0`` when ``x < 32``, and otherwise ``k = msb(x) - 4``, where
  ``msb(x)`` is the position of the highest set bit
* the segment is ``p = 16 k + (x >> k)`` and the fraction ``f = x mod 2^k``
* the output is ``clip(P[p] + (((P[p+1] - P[p]) * f) >>> k))``, with an
  arithmetic (flooring) shift and ``clip`` limiting to 0 to 65535
  (degamma) or 0 to 4095 (regamma)

Point ``p`` lies at input ``x_p = p`` for ``p < 32``, and at
``x_p = (p - 16 j) << j`` with ``j = (p >> 4) - 1`` above, so the last
point lies at 1,024 (degamma) or 65,536 (regamma), one past the largest
input. The identity curves are ``P[p] = x_p << 6`` (degamma) and
``P[p] = x_p >> 4`` (regamma). They reproduce the stage-off output for
every input.

3D LUT
~~~~~~

The 3D LUT has 17 x 17 x 17 nodes. Node ``(i, j, k)`` holds an entry of
three 13-bit unsigned components (R, G, B), on the 12-bit output scale, so
that 4,096 is full scale. An input ``(r, g, b)`` of 12 bits a component
lies in the cube at node ``(r >> 8, g >> 8, b >> 8)`` with the 8-bit
fractions ``fr = r & 255``, ``fg = g & 255`` and ``fb = b & 255``. Write
``Cxyz`` for the entry at node ``(i + x, j + y, k + z)``. The cube is
split into six tetrahedra by the order of the fractions, and each output
component is

``v = 256 C000 + w1 (CA - C000) + w2 (CB - CA) + w3 (C111 - CB)``

``out = clip((v + 512) >>> 10)``, limited to 0 to 1023, with:

.. list-table::
   :header-rows: 1

   * - condition
     - CA
     - CB
     - w1, w2, w3
   * - ``fr > fg`` and ``fg > fb``
     - C100
     - C110
     - fr, fg, fb
   * - ``fr > fg``, ``fg <= fb`` and ``fr > fb``
     - C100
     - C101
     - fr, fb, fg
   * - ``fr > fg`` and ``fr <= fb``
     - C001
     - C101
     - fb, fr, fg
   * - ``fr <= fg`` and ``fb > fg``
     - C001
     - C011
     - fb, fg, fr
   * - ``fr <= fg``, ``fb <= fg`` and ``fb > fr``
     - C010
     - C011
     - fg, fb, fr
   * - ``fr <= fg``, ``fb <= fg`` and ``fb <= fr``
     - C010
     - C110
     - fg, fr, fb

The tetrahedra and weights are those of ffmpeg's lut3d filter, but the
grid is the block's own: node 16 lies at ``z = 4096``, one code past the
largest input, where a .cube table puts its last node at full scale. The
identity table holds ``(256 i, 256 j, 256 k)`` at node ``(i, j, k)``. A
.cube table value ``t`` (0 to 1) is loaded as ``round(4096 t)``.

Table port
~~~~~~~~~~

Tables are written and read back through COLOR_TABLE, COLOR_INDEX,
COLOR_DATA and COLOR_DATA_B. Each of the seven tables exists in set A and
set B. COLOR_TABLE picks the table and the set, and COLOR_INDEX the entry:
a curve point (0 to M), or a 3D LUT node with R in 4:0, G in 12:8 and B in
20:16 (each 0 to 16). A curve uses bits 7:0 alone and the 3D LUT its three
node fields alone. COLOR_INDEX keeps bits 7:0, 12:8 and 20:16 whatever the
table, and a table ignores the fields it does not use. A step changes only
the fields in use. The table contents are not reset.

A write of COLOR_DATA writes the entry, taking every bit of PWDATA
whatever PSTRB is. A curve point comes from the low bits. A 3D LUT entry
takes R and G from COLOR_DATA and B from COLOR_DATA_B, so B is written
first. A read of COLOR_DATA returns the entry in the same layout, and a
read of a 3D LUT entry also loads COLOR_DATA_B with its B. A curve read
leaves COLOR_DATA_B as it is. Each COLOR_DATA access that completes without
PSLVERR then steps COLOR_INDEX: a curve point counts up and wraps from M to
0, and a 3D LUT node steps R first, then G, then B, each wrapping from 16
to 0 with a carry into the next, the order of a .cube file. COLOR_TABLE,
COLOR_INDEX and COLOR_DATA_B are ordinary registers with no wait states.

A COLOR_DATA access is refused, with PSLVERR and no change to any table or
register, when COLOR_TABLE selects table 7, when COLOR_INDEX is outside the
table (a point above M, or a node component above 16), or when its set is
the active SET and its stage is enabled in the active copy. Tables of a
stage that is off in the active copy, and the set not in use, can be
written and read while the block runs.

Every COLOR_DATA access takes at least one wait state. With ``A`` the first
cycle of its access phase (PSEL and PENABLE high), the access is decided in
the cycles from ``A + 1`` on, one at a time, until it completes:

* If the access is refused by the active copy of that cycle, it completes
  in that cycle with PSLVERR (a refused read returns zero).
* Otherwise, if the table's RAMs are not read for a pixel in that cycle,
  the access takes them: a write writes the entry and completes in that
  cycle, and a read reads it and completes in the next cycle with the
  data. The refusal is not checked again in that next cycle.
* Otherwise the access waits with PREADY low.

The degamma RAMs are read for a window pair in the cycle ``DE + 13`` of its
DE, the regamma RAMs in ``DE + 21`` and the 3D LUT RAMs in ``DE + 26``,
when that stage is enabled in the active copy, in a failed frame too. Seen
from the output, these are the cycles 24, 16 and 11 before the pair's
``pix_valid``. The overlay's degamma copy is read in the same cycle as the
base layer's, and a degamma write writes both. Both sets of a table share
its RAMs, so an access to either set waits on the pixel reads of the
enabled stage. A wait therefore ends at the next cycle without a window
pair. A window that fills whole lines at one pair every cycle has no such
cycle until the window ends, so the wait can then last the whole window.
The lines before the window (at least three, by the commit checks) always
end it.

The active copy changes in the cycle after the latch ``T``. An access
decided in ``T`` or earlier is checked against the old copy, and one
decided in ``T + 1`` or later against the new one. While the generator is
stopped, a COMMIT that completes in ``W`` is applied in ``W + 1`` and is
active from ``W + 2`` in the same way. No window pair is read
near the latch, because the window lines of a frame start after its
prefetch line and those of the previous frame leave before its latch line,
so an access is never kept waiting across the latch. A COMMIT that changes
SET while an access waits therefore does not meet it in practice, and if
it did, the rule above would decide it.

Output and frame CRC
--------------------

An active pixel outside the window shows BG_COLOR. A window pixel shows its
converted source pixel, blended with the overlay where the pixel lies inside
the overlay's rectangle (see `Blend`_), after the color stages, or
FILL_COLOR in a failed frame as described below.

FRAME_CRC is the CRC-32 of IEEE 802.3 (reflected, polynomial 0x04C11DB7,
initial value and final XOR 0xFFFFFFFF) over every active pixel of the
frame in output order, pixel 0 before pixel 1 of each pair. Each pixel is
taken as the 4 bytes of the little-endian word ``{2'b00, R, G, B}``.
FRAME_CRC takes the value when the frame's last active pixel leaves. When
the copy applied at the latch ``T`` has no active line from the latch line
on, FRAME_CRC takes the value in ``T + 54``, the CRC of the pairs that left
before, or 0x00000000 (the CRC of an empty message) when none did.
MIN_SLACK, FIRST_SLACK, STATUS.FRAME_FAILED and FRAME_COUNT take the
frame's values in the second cycle after the frame end ``E``.
INT_STATUS.FRAME_END is set once both have happened, so all five hold the
frame's values when it rises.

Band slack
----------

The slack of band ``b`` is the frame line of its first window line minus
the frame line in which its data became complete. A band that misses its
deadline has slack -1. MIN_SLACK is the smallest slack of the bands of the
last frame and FIRST_SLACK the slack of its band 0. A band that completes
in the cycle in which the frame fails or earlier is counted, and one that
completes later is not. MIN_SLACK reads 0x7FFF when no band is counted, and
FIRST_SLACK reads 0x7FFF when band 0 is not counted.

Quality of service
------------------

``axi_arqos`` is LEVEL0 while no band is being filled. While one is, with
``left`` the frame line of the first window line of the earliest band not
yet complete minus the current frame line, it is LEVEL2 when
``left < WM2``, LEVEL1 when ``left < WM1``, and LEVEL0 otherwise. The level is taken a few cycles before the request
appears on AR and is held with it.

AXI reads
---------

Every burst is INCR with 32-byte beats, at most 8 beats, starts on a
32-byte boundary, never crosses a 4 KB boundary and, in TILE32 and TILE32C
layout, never crosses a tile. Every burst belongs to one band, header reads
included. At most 8 reads are
outstanding on each ID and 64 in total. The block accepts beats of
different IDs interleaved in any order, and the beats of one ID in the
order of its reads, as AXI requires. ``axi_rready`` can be low at any time.
Every read the block issues is consumed, even after a failure or a
disable. AXI reads cannot be abandoned, so the slave must be reset with the
block, or the block must be disabled and idle (STATUS.IDLE) before its
reset.

Failures and recovery
---------------------

A frame fails at band ``b`` when:

* band ``b`` is not complete at its deadline (underflow)
* a beat read for band ``b`` returns SLVERR or DECERR, for either layer,
  header reads included
* a TILE32C block read for band ``b`` has a decode error
* a pair is due to leave and its data, of either layer, is not ready
  (also an underflow, a safety net that the deadline check makes rare)

From a failure at band ``f`` on, no read is formed for band ``f`` or a later
band, and from cycle ``W + 3`` of a disable that completes in ``W`` none for
any band. The requests formed before then are still presented, at most
five after a failure and six after a disable.
Outstanding reads complete, and the buffer is released. Only header reads
run ahead of the band being fetched, so in every other layout no read of
the frame is formed after the failure. In TILE32C an earlier band can still
be issuing its blocks when a header read of band ``f`` fails. That band
finishes issuing and completes or fails on its own, and the fill starts at
band ``f`` unless the earlier band fails too. From the first window slot of
a line of band ``b`` or later (the next window slot when that point has
passed), every active pixel to the end of the frame shows FILL_COLOR. A
pair whose data was not ready also shows FILL_COLOR. The next frame starts cleanly, and
its fetch starts at its prefetch line once the block reads of older frames
have drained.

Only the failure that fails a frame first can be an underflow. A band whose
fetch an earlier failure stopped does not underflow, and its slack is not
counted. An underflow sets INT_STATUS.UNDERFLOW and counts once a frame in
UNDERFLOW_COUNT. Every error beat sets INT_STATUS.AXI_ERROR, and every
decode error sets INT_STATUS.DECODE_ERROR. The first error beat or decode
error while ERR_INFO.VALID is clear is captured in ERR_INFO and ERR_ADDR
(the burst address, the response, the band, the layer and the cause), and
VALID is set until it is written with 1.

.. list-table::
   :header-rows: 1

   * - CAUSE
     - error
   * - 0
     - SLVERR or DECERR on a block or other payload read
   * - 1
     - SLVERR or DECERR on a header read
   * - 2
     - decode error, reserved header code
   * - 3
     - decode error, the block is not well formed

A decode error captures RESP as OKAY. A block with a decode error is still
written to the buffer as 8 beats, whatever they hold, and nothing a block
holds can stop the block or make it write outside its band. A decode error
is captured within 24 cycles of the R handshake of the block's last beat
when nothing is backed up. An error beat whose R handshake is in cycle
``R`` is taken into ERR_INFO at the end of cycle ``R + 3``, so a read shows
it from ``R + 4``. When a write that clears VALID completes in ``R + 3``,
the error is captured and VALID stays set. An error beat or a decode error
fails the frame in the cycle in which it is taken into ERR_INFO (or would
be, with VALID set), ``R + 3`` for an error beat.

Every read belongs to the frame whose fetch issued it. A read queued for
AR, waiting on AR or with beats still to return in the first cycle ``F`` of
a frame belongs to an older frame, which happens only after a failure or a
disable. Its beats whose R handshake is in cycle ``F`` or later are old
beats. Its beats are still
consumed, and an error on an old beat (or a decode error on a block
whose last beat is old) sets INT_STATUS.AXI_ERROR (or DECODE_ERROR) and is
captured as above with ERR_INFO.OLD_FRAME set and BAND giving the band of
the older frame. It never fails, fills or counts in the current frame. STATUS.FRAME_FAILED shows whether the last
frame failed for any reason. A frame during which ENABLE is cleared counts
as failed, even when none of its pixels was filled.

Clearing CTRL.ENABLE in a write that completes in cycle ``W`` stops the
fetch, lets the queued and outstanding reads complete, and shows FILL_COLOR
on every active pair whose DE is in cycle ``W + 2`` or later, that is every
pair on ``pix_valid`` from cycle ``W + 39`` to the end of the frame. A
disable that completes in the last slot cycle of a frame (``E - 1``) or in
the four cycles after it applies to the frame that follows. The generator
stops at the end of that frame, and STATUS.RUNNING falls 53
cycles (``L + D``) after the frame end, when the frame's last pair has
left. Setting
ENABLE again, during that frame or later, starts the next frame from line
0. STATUS.IDLE is set when the
generator is stopped, no read is held or outstanding, and the walker is
idle, and INT_STATUS.IDLE is set when STATUS.IDLE rises.

Interrupts
----------

INT_STATUS bits are set by hardware and cleared by writing 1. When a write
of 1 and a hardware set meet on a bit in the same cycle, the bit stays set.
``irq`` is high while any enabled bit is set.

Reset
-----

``rst_n`` resets the whole block, so there is no reset of one clock domain
alone. It must stay low over at least two rising edges of ``clk``. The
internal reset ends on the second rising edge of ``clk`` after ``rst_n``
rises. Until then ``apb_pready``, ``axi_arvalid``, ``axi_rready``,
``pix_valid``, ``frame_lock_out`` and ``irq`` are low. The registers take
their reset values and the generator is stopped until a commit and ENABLE.

An APB transfer in progress waits with PREADY low and completes in the
first cycle after the internal reset ends. A held write takes effect when
it completes, and a held read returns the reset value. A COLOR_DATA
transfer in progress is refused instead: that cycle counts as its first
access cycle ``A``, and it completes in ``A + 1`` with PSLVERR and changes
nothing, because the table, index and data registers it was meant for
have been reset.

The color tables are not reset, and they keep their contents through a
reset. Let ``R`` be the cycle in which ``rst_n`` falls. A COLOR_DATA access
that takes its table's RAMs in ``R`` (see `Table port`_) is carried out: a
write writes its entry at the end of ``R``, and a read reads its entry and
changes nothing. PREADY falls with ``rst_n``, so the transfer itself does
not complete in ``R``. It is held through the reset and refused after it
as above. An access that has not taken the RAMs by ``R`` never takes them.
No other entry of any table changes. Every entry therefore holds the value
of the last COLOR_DATA write to it that completed, or of a write that took
the RAMs in ``R``. Where ``rst_n`` falls within the setup time of a rising
edge, ``R`` can be the cycle before that edge or the cycle after it.

Programming notes
-----------------

* A page flip is a write of BUF_SEL and a COMMIT before the latch line.
* New color tables are loaded into the set not in use, while the frames
  go on, and taken into use with a write of COLOR_CTRL.SET and a COMMIT
  before the latch line. A full set is 3 x 113 + 3 x 209 + 4,913 entries,
  and each 3D LUT entry takes two writes.
* A .cube table loaded as it is sits on the block's grid, whose last node
  is one code past full scale, so near white it reads the table up to
  1/64 of a node step early. Software that needs the table exact at full
  scale resamples it to the block's grid before loading.
* The first band must be fetched between prefetch and its deadline. A short
  first band leaves little time before the second band is due, because the
  fetch of a transposed LINEAR band takes about as long whatever its width.
  At the eye timing in LINEAR layout, the prefetch lead in lines plus the
  height of the first band should be at least 25 lines. For NV12 and P010
  in TILE32 layout at ROT 90 and 270 the sum should be at least 23 lines.
* NV12 and P010 at ROT 90 and 270 in LINEAR layout take one read for every
  source row of a band in each plane, so a band of 2,160 rows takes about
  3,240 reads. With 64 reads in flight and a read latency of 200 to 700
  cycles this takes about 29,000 cycles, more than the 26,667 cycles of 16
  lines at the eye timing. Such a frame needs lines of at least 1,850
  cycles, or the TILE32 layout.
* An aligned overlay costs the reads of a base layer band of its format
  and layout over its part of the window. A full-window ARGB8888 overlay in
  TILE32 at ROT 90 adds 540 reads and 4,320 beats a band, so with a TILE32
  base a band reads about 1,080 bursts and 8,640 beats, which takes about
  12 to 13 lines of 16 at the eye timing with a read latency of 200 to
  1,500 cycles. Bands 0 and 1 are fetched back to back after the prefetch,
  which is why commit check 15 asks for a 32-line lead.
* An unaligned overlay reads what a shifted band reads, about 1,080 reads
  for the overlay alone in TILE32 at ROT 90 and 2 or 3 beats a source row
  in LINEAR. With a TILE32 base at ROT 90 a band then reads about 1,620
  bursts, some 18 to 19 lines of fetch at the eye timing, so a full-window
  unaligned overlay does not fit it (for example OVL_Y 2 with OVL_SRC_X 0
  over SRC_X 0). Software that can
  choose the rectangle's position or the overlay's origin keeps the
  overlay aligned.
* A LINEAR ARGB8888 base layer at ROT 90 is already limited by the 64
  reads in flight, at about 2,160 reads and 19,500 cycles a band with a
  read latency of 200 to 700 cycles. A full-window aligned TILE32 overlay
  adds 540 reads and brings a band to about 24,500 cycles, and a LINEAR
  overlay adds 2,160 reads and brings it to about 39,000 cycles. A band
  then needs lines of at least 1,550 and 2,450 cycles. The eye timing's
  1,667 cycles fit the first with about one line to spare and not the
  second, so a LINEAR base with an overlay is not meant for the eye panel.
* A TILE32C band at ROT 90 or 270 lies in one tile column, so its header
  reads are one contiguous run of records, about 544 bytes and three reads
  at full size. A band at ROT 0 or 180 reads one header beat for each tile
  across. An incompressible surface, in which every block is raw, costs the
  reads of TILE32 plus these header reads. A shifted or unaligned strip
  reads every block it touches whole, so a shifted raw band at ROT 90 reads
  two blocks a slab, about 1,085 reads and 8,640 beats.
* With SHIFT_EN the header reads of a band wait for its latch event, which
  adds about one read latency to the fetch of every band.
