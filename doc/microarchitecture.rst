Microarchitecture
=================

The block runs on one clock and one reset input. This note is the contract
between the units. What is seen at the ports and registers is specified in
the interface specification (doc/interface.rst), which wins where the two
disagree.

The reset synchronizer makes two resets from ``rst_n``:

.. list-table::
   :header-rows: 1

   * - reset
     - asserted
     - released
     - resets
   * - ``rst_sync_n``
     - when ``rst_n`` falls
     - on the second rising edge after ``rst_n`` rises
     - every unit
   * - ``rst_tbl_n``
     - on the second rising edge at which ``rst_n`` is low
     - on the same edge as ``rst_sync_n``
     - the registers behind the color table RAMs' pins, as a synchronous
       reset

Both outputs take their release from one first stage, so they always end
on the same edge, and the two units that see both never come out of reset
apart. The table RAMs keep their contents through a reset, so their
enables, address and write data must change only on clock edges, which
``rst_sync_n`` cannot give (see `Color stages`_).

Pipeline constants
------------------

The constants live in ``rtl/include/ajg_defs.vh``.

.. list-table::
   :header-rows: 1

   * - name
     - value
     - meaning
   * - AJG_D
     - 37
     - cycles from a slot's DE to its ``pix_valid``, in every mode
   * - AJG_L
     - 16
     - band deadline lead before the DE of the band's first window slot
   * - AJG_TRD_LAT
     - 4
     - DE to ``trd_pix_valid``
   * - AJG_CVT_LAT
     - 8
     - ``trd_pix_valid`` to ``cvt_pix_valid``
   * - AJG_CLR_LAT
     - 21
     - ``cvt_pix_valid`` to ``clr_pix_valid``
   * - AJG_OUT_LAT
     - 4
     - ``clr_pix_valid`` to ``pix_valid``
   * - AJG_TBUF_RD_LAT
     - 2
     - ``trd_rd_en`` to ``tbuf_rd_data``
   * - AJG_LOCK_DELAY
     - 4
     - lock pulse to frame start

Units that carry no data for a format still hold their full depth, so the
delay never depends on the format.

Active configuration
--------------------

ajg_cfg drives the active copy on ``cfg_*`` from registers. The copy changes
only in the cycle after ``tgen_latch`` when a commit is pending, or in the
cycle after an accepted COMMIT while ``tgen_running`` is low. Units may
therefore treat every ``cfg_*`` signal as static within a frame, except
``cfg_enable``, which is live, and the colors at the latch (see below).
Derived values are registered with the copy:

.. list-table::
   :header-rows: 1

   * - signal
     - value
   * - cfg_base
     - SRC1_BASE when BUF_SEL is set, else SRC0_BASE
   * - cfg_transposed
     - ROT is 90 or 270
   * - cfg_out_w, cfg_out_h
     - SRC_H and SRC_W when transposed, else SRC_W and SRC_H
   * - cfg_band_skip
     - window lines missing from the first band (0 to 15)
   * - cfg_band_last
     - index of the last band, ``(cfg_out_h - 1 + cfg_band_skip) >> 4``
   * - cfg_valid
     - an accepted commit has been applied since reset

The pairs of the slots before the latch ``T`` are still in the pipeline
after the new copy becomes active in ``T + 1``, and they must keep the old
copy. None of them lies in the window, because the commit checks put the
first window line at least two lines after the latch line, and the window
pairs of the previous frame have left before the latch line starts. The
reader, the converter and the color stages see the copy only for window
pairs, so they read it directly. Pairs outside the window and fill pairs can
be in flight, so out keeps its own BG_COLOR and FILL_COLOR
(see `Reader and pixel path`_).

The register block is split into these modules:

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - ajg_cfg
     - APB access and response, INT_ENABLE, the layout of the active copy and the last band
   * - ajg_cfg_base
     - CTRL, the base layer's shadow registers with the TILE32C header registers, and the values
       staged from them
   * - ajg_cfg_check
     - commit checks on the shadow copy, registered for a COMMIT write and
       unregistered for the apply, which is judged on the values it takes
   * - ajg_cfg_commit
     - COMMIT, the latch and the active copy
   * - ajg_cfg_shift, ajg_cfg_ovl, ajg_cfg_color
     - SHIFT, overlay and color registers, each with its own shadow and active copies
   * - ajg_cfg_status
     - frame results, error capture and interrupts
   * - ajg_cfg_read
     - read words and read mux

Bands
-----

The band coordinate is the source x for transposed frames and the source y
otherwise, absolute in the surface. It ascends along the window's lines for
ROT 0, ROT 90 without mirror and ROT 270 with mirror, and descends for the
others. With ``first`` the band coordinate of window line 0:

* ascending: ``first = SRC_X`` (or ``SRC_Y``), ``skip = first % 16``, and
  band ``b`` is the 16-group ``first / 16 + b``
* descending: ``first = SRC_X + SRC_W - 1`` (or the y equivalent),
  ``skip = 15 - first % 16``, and band ``b`` is the group ``first / 16 - b``

Window line ``v`` belongs to band ``(v + skip) >> 4``, and band ``b > 0``
starts at window line ``16 * b - skip``. Band ``b`` is filled into bank
``b % 2``, by the walker and the reader alike, so the first band of every
frame goes to bank 0.

Within a bank, a word is addressed by ``l``, the band coordinate mod 16,
and ``u``, the output position along the window line (0 to OUT_W - 1).

Bank mapping
------------

A bank is 8 sub-banks of ``2 * MAX_LINE`` words of 32 bits. With
OVERLAY = 1 each bank has a second set of 8 such sub-banks for the overlay
(see Second layer), so the buffer holds 32 sub-bank RAMs, and 16 without
the overlay. At full size a sub-bank is built from three fakeram7_2048x39
macros, so the overlay adds 48 macros to the 48 of the base set. For RGB
formats word ``(l, u)`` is in sub-bank ``(u + a * l) % 8`` at address
``(l * MAX_LINE + u) >> 3``. MAX_LINE is a multiple of 8, so no two words
share a location. The skew factor ``a`` is chosen so that the words of one
beat go to eight different sub-banks:

.. list-table::
   :header-rows: 1

   * - layout
     - orientation
     - beat shape in (l, u)
     - a
   * - LINEAR
     - transposed
     - 8 lines by 1 position
     - 1
   * - TILE32
     - transposed
     - 4 lines by 2 positions
     - 2
   * - LINEAR
     - not transposed
     - 1 line by 8 positions
     - 0
   * - TILE32
     - not transposed
     - 2 lines by 4 positions
     - 4

The reader takes two words of one line at ``u`` and ``u + 1``, which are
always in different sub-banks. A beat of RGB565 carries 16 pixels and is
written in two cycles of up to 8 words.

Two-plane regions
-----------------

For NV12 and P010 a bank holds a luma region and a chroma region. Every
word has a region line and a position along it, and lies at word index
``base + line * stride + pos`` of the bank, in sub-bank
``(pos + a * line) % 8`` at address ``index >> 3``. Bases and strides are
multiples of 8, and ``pos`` stays below the stride, so no two words share
a location. Positions count in source order from the crop edge, whatever
the rotation and mirror, and the reader walks them in either direction.
``PS`` is ``MAX_LINE / 2 + 1`` rounded up to a multiple of 8 (1,088 at
full size, 264 at MAX_LINE 512). The constants are in
``rtl/include/ajg_bank.vh``.

.. list-table::
   :header-rows: 1

   * - region
     - orientation
     - line
     - position
     - base
     - stride
   * - luma
     - transposed
     - ``(x % 16) >> 1``, 0 to 7
     - ``y - SRC_Y``
     - 0
     - MAX_LINE
   * - luma
     - not transposed
     - ``y % 16``
     - ``(x >> 1) - (SRC_X >> 1)``
     - 0
     - PS
   * - chroma
     - transposed
     - ``i - 8g + 1``, 1 to 9
     - ``j - (SRC_Y >> 1)``
     - ``16 * PS``
     - PS
   * - chroma
     - not transposed
     - ``j - 8g + 1``, 0 to 9
     - ``i - (SRC_X >> 1)``
     - ``16 * PS``
     - PS

Here ``(x, y)`` is an absolute luma position, ``(i, j)`` an absolute chroma
element and ``g`` the band's group (``walk_req_group``). A luma word holds
the samples of columns ``2m`` (bits 15:0) and ``2m + 1`` (bits 31:16) of
one row, so both come from one beat and the RAM needs no write mask. An
NV12 sample sits in bits 7:0 of its half with zeros above, and a P010
sample is its 16 stored bits. A chroma word is one element as stored: NV12
Cb in 7:0 and Cr in 15:8 with zeros above, P010 Cb in 15:0 and Cr in
31:16. The whole region needs ``26 * PS`` words, within the
``16 * MAX_LINE`` of a bank.

tbw writes a luma word when its row is in the crop, one of its two columns
is in the crop and its band coordinate is in the band. It writes a chroma
element when it lies in the crop's chroma range (``SRC_X >> 1`` to
``(SRC_X + SRC_W - 1) >> 1`` in ``i``, and the same in ``j``) and its line
is 0 to 9 (1 to 9 when transposed). Everything else in a beat is dropped.

A P010 beat is written in one cycle. An NV12 beat always takes two, bytes
0 to 15 in the first and 16 to 31 in the second, whether or not a half
holds a word for the band. The words of one cycle then form a block of
lines by positions, both consecutive, and the skew keeps them apart:

.. list-table::
   :header-rows: 1

   * - region
     - layout
     - orientation
     - words of a cycle, lines by positions
     - a
   * - luma
     - LINEAR
     - transposed
     - 8 by 1
     - 1
   * - luma
     - LINEAR
     - not transposed
     - 1 by 8
     - 0
   * - luma
     - TILE32
     - transposed
     - 2 by 4
     - 4
   * - luma
     - TILE32
     - not transposed
     - 4 by 2
     - 2
   * - chroma
     - LINEAR
     - transposed
     - 8 by 1
     - 1
   * - chroma
     - LINEAR
     - not transposed
     - 1 by 8
     - 0
   * - chroma
     - TILE32
     - transposed
     - 4 by 2
     - 2
   * - chroma
     - TILE32
     - not transposed
     - 2 by 4
     - 4

In every read cycle of a two-plane frame the reader reads one aligned
block of 8 positions (one address) of one region line, so its reads never
meet on a sub-bank whatever the skew. The formal mapping proof covers
every row of both tables: no two words at one location, no sub-bank twice
in a scatter cycle, and no sub-bank twice in a read cycle.

Each output line reads three region lines: its luma line and the two
chroma lines that its pixels filter between. These are the chroma
columns ``i0`` and ``i1`` of the line's ``x`` when transposed, and the
chroma rows ``jn`` and ``jf`` of the line's ``y`` otherwise, with the
same index rules and clamping as the interface specification's
upsampling rule (the two are equal where a clamp or an even ``x`` makes
them so). The reader keeps a window of blocks of each, and for every pair
it takes each pixel's luma sample and its four chroma elements.

The two-plane reader has three parts. A sequencer (``ajg_trd_seq``) issues
block reads round-robin between the luma line and the pair of chroma lines,
loading each line's region rows and skews from constant tables as the
previous line ends, and reserves a window slot when it issues a read. The
landed blocks are rotated back by the line skew into windows of four luma
blocks and four chroma entries, each entry holding a block of both chroma
lines. A planner (``ajg_trd_plan``) follows the positions of each pair
modulo 8 and tells the assembler (``ajg_trd_asm``) which window words to
take, which takes one pair a cycle once its blocks are present and a
credit is free. Clamping can only act on the first and last pair of a
line. A FIFO entry holds the two luma samples and three chroma positions
of each chroma line (224 bits), and the pop expands them into the four
elements of each pixel with selects that depend only on the frame.

Request descriptors
-------------------

The walker is built from these modules:

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - ajg_walk
     - frame constants, band sequence and state machine, bank and shift
       waits, header planning window
   * - ajg_walk_plane
     - one plane iterator (luma, chroma or overlay)
   * - ajg_walk_shift
     - pending shift copies of the two bank parities
   * - ajg_walk_hdr
     - header reads, header RAM and code lookup for TILE32C
   * - ajg_walk_req
     - run arbiter, burst splitter, lookup stage and request register

ajg_walk offers at most one request a cycle on ``walk_req_*``, and axr takes
it when ``axr_req_ready`` is high. A request is at most 8 beats, never
crosses a 4 KB boundary and belongs to exactly one band.

.. list-table::
   :header-rows: 1

   * - field
     - meaning
   * - walk_req_addr
     - byte address, a multiple of 32
   * - walk_req_len
     - beats minus one
   * - walk_req_bank
     - bank of the band
   * - walk_req_plane
     - 0 for RGB and luma, 1 for chroma
   * - walk_req_x, walk_req_y
     - source position of the first element of the first beat, in the
       plane's own elements. LINEAR: the element at ``walk_req_addr`` and its
       row. TILE32: the top left element of the first micro-tile touched.
   * - walk_req_group
     - band coordinate / 16 of the band
   * - walk_req_band
     - band index within the frame
   * - walk_req_last
     - the band's last request

For the chroma plane ``walk_req_x`` and ``walk_req_y`` count chroma
elements, and ``walk_req_group`` is still the band's luma group ``g``. The
walker fetches chroma columns ``8g`` to ``8g + 8`` of every crop chroma row
for a transposed band, and chroma rows ``8g - 1`` to ``8g + 8`` of every
crop chroma column otherwise, both clamped to the crop's chroma range, and
alternates luma and chroma runs (a source row, or the micro-tile row of
one tile) while both planes have some left.
``walk_req_last`` marks the band's last request of either plane. With a
shift, ``walk_req_x`` and ``walk_req_y`` are the fetched positions, and
``walk_req_group`` stays the band's unshifted group.

Beat ``k`` of a request carries the bytes from ``walk_req_addr + 32 * k``.
axr stores the descriptor with the tag and hands it back with every beat on
``axr_beat_*``, with ``axr_beat_index`` set to ``k``. Beats with SLVERR or
DECERR are scattered and counted like any other. The head of the beat
queue is held in a register, loaded every cycle with the entry that the
read pointer selects next, so ``axr_beat_*`` leave axr from flops.

A read taken from the walker in or before the cycle of
``tgen_frame_start`` is old for every beat whose R handshake falls in that
cycle or later. axr keeps one old bit for each tag, set by the frame start
and cleared when the tag is allocated, and reports an error beat
three cycles after its R handshake, with
``axr_err_old`` set for an old beat. cfg captures it with OLD_FRAME,
and mon ignores it. Such a read can only be left from a frame that failed
or was disabled, whose banks are draining, so its beats need nothing
more.

Outstanding counts and ownership
--------------------------------

Each bank is FREE, FILL, FULL or READ and has an outstanding beat count.

* ``walk_band_start`` moves a FREE bank to FILL and clears its count and
  its issued flag. The walker never starts a band in a bank that is not
  FREE.
* A request taken by axr (``walk_req_valid && axr_req_ready``) adds
  ``walk_req_len + 1`` to the count of ``walk_req_bank``, and with
  ``walk_req_last`` sets the bank's issued flag.
* ``tbw_beat_done`` subtracts one from the count of ``tbw_beat_bank``. An
  increment and a decrement in the same cycle both apply.
* A FILL bank whose issued flag is set and whose count is zero becomes
  FULL, and ``tbuf_band_done`` pulses with its band index.
* ``trd_bank_take`` moves the FULL bank ``trd_bank`` to READ, and
  ``trd_bank_release`` moves the READ bank ``trd_bank`` to FREE.
* While ``mon_abort`` is high, a FILL bank whose issued flag is clear is
  marked as draining, because the walker issues nothing more. A fully
  issued band still completes, since the bands ahead of the failing one
  must reach the display.
* While ``mon_flush`` is high, FULL and READ banks go to FREE and every
  FILL bank is marked as draining. mon raises the flush once the first
  filled slot has been popped, and for one cycle at the pop-stage start of
  every frame, which clears any bank left from the previous frame.
* A draining bank goes to FREE when its count reaches zero, whatever the
  abort and flush do by then, and never pulses ``tbuf_band_done``.

Only tbw writes a FILL bank and only trd reads a READ bank, so the two RAM
ports of a bank never meet. A write enters a registered stage in tbuf and
reaches the RAM a cycle later. A read returns ``AJG_TBUF_RD_LAT`` cycles
after its enable.

Timing generator events
-----------------------

tgen keeps two timelines. The early timeline makes ``tgen_frame_start``,
``tgen_frame_end``, ``tgen_line_start``, ``tgen_line``, ``tgen_latch``,
``tgen_prefetch`` and ``tgen_band_due``. The DE timeline is the early one
delayed by ``AJG_L`` cycles and makes every ``tgen_de*`` signal, so a band's
deadline is exactly ``AJG_L`` cycles before the DE of its first window slot.

tgen is built from three modules:

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - ajg_tgen_count
     - cadence accumulator, slot and line counters, slot and line flags,
       limits and the band deadline look-ahead
   * - ajg_tgen_event
     - frame, latch, prefetch, band deadline and shift latch events, the DE
       timeline and the overlay flags
   * - ajg_tgen_lock
     - frame sequencer, frame lock input and output, and the hold limit

.. list-table::
   :header-rows: 1

   * - signal
     - meaning
   * - tgen_de
     - an active slot
   * - tgen_de_win
     - the slot's pair lies in the window
   * - tgen_de_line_first, tgen_de_frame_first, tgen_de_frame_last
     - first active slot of a line, first and last active slot of a frame.
       The first is the frame's first active slot, whichever copy judged its
       line. The last comes alone in ``T + 1`` when the copy applied at the
       latch has no active line from the latch line on
   * - tgen_de_band_first
     - first window slot of a band's first window line
   * - tgen_de_band
     - band of the last ``tgen_de_band_first``
   * - tgen_band_due, tgen_band_due_band, tgen_band_due_line
     - deadline of a band, its index and the frame line of its first
       window line

The vertical flags of a line are formed during the line before it, from
the copy active then. The line that starts in the latch cycle ``T`` would
therefore keep the old copy's flags, so in ``T + 1`` tgen rebuilds them
from the new copy. That cycle's slot and deadline look-ahead use the
rebuilt flags directly, and the line's registers take them for the rest of
the line. The rebuild also sets the line's position in the window, so a
window that the new copy starts before the latch line gives the right band
indices on the lines that follow.

The horizontal flags follow the slot index by equality with slot limits
that take one to four register stages from the copy, so the limits hold
the new copy only from ``T + 5``. From ``T + 1`` to ``T + 4`` tgen forms the
flags of the current and of the next slot from the new copy instead, and
the slot flag registers load them. The line has had at most five slots by
then, so the limits are needed only up to pixel 12. Each is summed on four
bits and saturates at 15, which keeps the compares exact with no adder
wider than five bits. The equality compares take over in ``T + 5``, when
the flag registers already hold the new copy's flags.

A slot in ``T`` itself was made from the old copy. In ``T + 1`` it is in
the first stage of the DE delay line, and its flags are replaced there by
the new copy's flags for slot 0, 15 cycles before its DE. Its band
deadline cannot be replaced, because a deadline is the slot cycle itself
and is decided a cycle ahead. A deadline that the new copy places in ``T``
or ``T + 1`` is therefore not raised. Such a window starts at or before the
latch line, so the frame has failed at the latch already.

The slot test of each cycle is registered in the cycle before. It is
formed from the three values the accumulator can take next, each summed
with the cadence difference that is registered with it, so no adder lies
between the accumulator and the enables of the line flags.

The DE timeline does not carry the band index. One stage before the end it
takes the index of the band's deadline, which falls in the cycle of the
band's first slot. The next deadline comes at least a line, and so 64
cycles, later.

Per-band shift
--------------

The shift touches four units. The reader, the converter, the color stages
and the output never see it, because a shifted band fills its bank with the
same words at the same places as an unshifted one.

* tgen decodes the latch events after its prefetch and deadline registers.
  ``tgen_shift_latch`` is high in the event cycle ``Q``, with
  ``tgen_shift_pair`` at the prefetch (bands 0 and 1) and
  ``tgen_shift_band`` naming the band otherwise. A late prefetch that falls
  on a deadline raises only the prefetch event.
* cfg holds SHIFT as a live register (``ajg_cfg_shift``), visible to the
  walker from ``W + 1``, and SHIFT_CTRL as a shadow register with its active
  copy. SHIFT_STATUS is read straight from the walker's last-event value.
  Checks 9 and 10 are formed in the registered check stage.
* ``ajg_walk_shift`` samples SHIFT, SHIFT_EN, SHIFT_MAX and the format on
  the edge that ends ``Q``. In ``Q + 1`` it clamps and rounds both
  components and writes them into the pending copy of the band's bank
  parity, with a ready flag (both parities at the prefetch event).
* With SHIFT_EN set the walker waits in ``ST_SHIFT`` before each band until
  the band's copy is ready, takes it and clears the flag, and only then
  runs the seven-cycle band settle, so a band starts at ``Q + 12`` at the
  earliest. With SHIFT_EN clear the band shift is zero and nothing waits,
  so the request stream is that of an unshifted block, cycle for cycle.
* A pending copy is overwritten only by the event of band ``b + 2``, which
  comes after band ``b``'s deadline. By then band ``b`` has taken its copy
  unless the frame has already failed.
* ``ajg_walk_plane`` adds the shift in its first band stage, right after the
  clamp to the unshifted crop, to both ends of the band range and of the
  cross range (``dx / 2`` and ``dy / 2`` on the chroma plane). Beats, tiles,
  slabs, the slab phase and the first-line product follow from the shifted
  ranges with no added stage.
* When a band starts its bank is free, so no beat of the bank is in
  flight, and the band's shift is copied into ``walk_bank_dx`` and
  ``walk_bank_dy`` for that bank. ajg_tbw uses only this copy.

Reads are cut as follows. Runs already stop at tile edges (one run per tile
and slab row) and at the end of a source row.

.. list-table::
   :header-rows: 1

   * - run
     - pieces end at
   * - TILE32, any band
     - 256-byte boundaries
   * - LINEAR, not transposed
     - 256-byte boundaries
   * - LINEAR, transposed, SHIFT_EN clear
     - 256-byte boundaries
   * - LINEAR, transposed, SHIFT_EN set (at most 3 beats)
     - 4 KB boundaries

ajg_tbw places each beat of a shifted band at the words its unshifted
positions would take. The lanes keep their fetched positions. In stage 1
each beat also registers its band's first coordinate (``16g``, or ``8g``
for chroma), the crop origin and the ``u`` origin, each plus the shift of
the beat's bank, and stage 2 measures every lane from these shifted bases.
Chroma takes half the shift and luma pair positions half of ``dx``, which
is exact because two-plane shifts are even. A block fetched before the
shifted crop gives a negative difference, and the crop test drops it. The
shift stays off the lane adders behind the read master's beat queue and no
stage is added, so a band still completes 10 cycles after its last R
handshake.

A shifted beat still covers consecutive lines and positions (8 lines by 1
position, 4 by 2, 2 by 4 or 1 by 8 for RGB), only starting elsewhere, so
the bank mapping of Bank mapping keeps the words of one scatter cycle on
different sub-banks for every offset. The scatter proofs take each bank's
shift as a free input.

Reader and pixel path
---------------------

trd takes banks in band order. It waits for ``tbuf_bank_full`` of the next
band's bank, takes it, reads its window lines in order into the look-ahead
FIFO and releases the bank after its last read. It reads only while the FIFO
has space, and it is never paced by the display. For every ``tgen_de_win``
it pops one pair, and ``trd_pix_valid`` rises ``AJG_TRD_LAT`` cycles after
the DE. ``trd_pix_empty`` marks a pop that found the FIFO empty, which mon
counts as an underflow. At the pop-stage start of a frame and while
``mon_flush`` is high, trd empties its FIFO and forgets its bank.

The look-ahead FIFO (``ajg_fifo_ram``) holds 32 entries of 224 bits in one
two-port RAM, which synthesis builds from five fakeregfile_32x46 register
files side by side, the top 6 bits written as zero. We read the RAM one
cycle ahead of the pop. The DE delay line that times the pop also gives the
DE one cycle earlier (``out_next``), and in that cycle the FIFO reads the
entry at the read pointer that the next cycle will have. An entry pushed in
the cycle before its pop is written at the edge that reads it, and the
register file returns unknown data for that read, so a bypass register keeps
the pushed entry and the pop takes it from there. The FIFO's valid comes
from its count, and a flush or frame restart clears the count and both
pointers, so the entries that stay in the RAM are never read. The pixel
buses carry a pair only in a cycle with ``trd_pix_valid`` high and
``trd_pix_empty`` low.

For RGB formats ``trd_pix_word0`` and ``trd_pix_word1`` are the stored words
of pixels ``u`` and ``u + 1``. For NV12 and P010 they carry the pixels'
luma samples in bits 15:0 (NV12 in 7:0) with zeros above, and
``trd_pix_chroma0`` and ``trd_pix_chroma1`` carry each pixel's four chroma
words as stored, already clamped to the crop: ``C(i0, jn)`` in bits 31:0,
``C(i0, jf)`` in 63:32, ``C(i1, jn)`` in 95:64 and ``C(i1, jf)`` in
127:96. The chroma buses are zero for RGB formats. cvt unpacks every
sample to 10 bits, weights the four elements 3, 1, 3 and 1, and applies
the color matrix within its fixed depth. clr applies the color stages, and
out picks the window pixel, BG_COLOR or FILL_COLOR and computes the CRC.
The two colors come from registers in out that load ``cfg_bg_color`` and
``cfg_fill_color`` in every cycle except the 47 cycles
(``AJG_L + AJG_D - AJG_OUT_LAT - 2``) after ``tgen_latch``. A pair picked in
cycle ``t`` thus shows the colors active in ``t - 48``, the cycle after its
slot, which is the copy that judged the slot.

Color stages
------------

clr works on the pairs from cvt, one lane per pixel, and every lane holds
its own copy of every table, so each pixel reads its own RAMs. A stage that
is off still takes its cycles and its bypass value is selected at its last
stage, so the depth is ``AJG_CLR_LAT`` in every mode. The RAMs of a stage
that is off are not read. Cycle 0 is the cycle in which ``cvt_pix_valid``
is high, and each row ends in a register.

.. list-table::
   :header-rows: 1

   * - cycle
     - work
   * - 0
     - degamma segment, fraction and RAM addresses
   * - 1
     - degamma RAM read (``AJG_CLR_DG_READ``)
   * - 2
     - end points from the even and odd RAMs, slope ``P[p+1] - P[p]``
   * - 3
     - slope times each half of the fraction
   * - 4
     - end point plus both products, shift, clip, or the bypass
   * - 5 to 7
     - blend of the second layer (see Second layer), a plain delay when
       the overlay is transparent or not built
   * - 8 to 12
     - regamma in the same five steps, RAM read in cycle 9
       (``AJG_CLR_RG_READ``)
   * - 13
     - 3D LUT node, fractions, tetrahedron and the eight sub-table
       addresses
   * - 14
     - 3D LUT RAM read (``AJG_CLR_LUT_READ``)
   * - 15
     - the tetrahedron's four vertices from the eight corners
   * - 16
     - vertex differences and the ordered weights
   * - 17
     - each half of a weight times its difference
   * - 18
     - sum of the six products and ``256 C000``
   * - 19
     - round, shift, clip, or the bypass
   * - 20
     - output register

Each stage takes its enable from the active copy in its first cycle (0, 8
or 13) and carries it with the pair, so the RAM read and the bypass select
of a pair always agree. The bypass value is formed at the stage's input and
carried alongside.

In cycle 0 a curve shifts its input left until the top set bit (or bit 4,
for inputs below 32) reaches the top. The five bits there, with ``k``, give
the segment, and the bits below are the fraction ``f`` scaled to
``2^(k_max) f / 2^k``, so that cycle 4 shifts by the constant ``k_max`` (5
for degamma, 11 for regamma) and never by ``k``. The flooring shift of the
specification is kept exactly. The fraction is multiplied in two halves in
cycle 3, and cycle 4 adds both products to the end point. The 3D LUT splits
its 8-bit weights in the same way.

A curve's points are split into an even and an odd RAM, so one read of each
returns both end points of any segment. The 3D LUT is split by the parity of
the node index on each axis into eight sub-tables, so the eight corners of
any cube lie in eight different RAMs. Sub-table ``(R % 2, G % 2, B % 2)``
holds node ``(i, j, k)`` at ``81 (i >> 1) + 9 (j >> 1) + (k >> 1)``. Both
sets share each RAM, with the set in the top address bit.

.. list-table::
   :header-rows: 1

   * - RAM
     - words x bits
     - count
     - macro
   * - degamma even or odd points, one component, one lane
     - 128 x 17 (set in bit 6, 57 or 56 points a set)
     - 12
     - fakeram7_128x64
   * - overlay degamma even or odd points, one component, one lane
     - 128 x 17, as the base layer's
     - 12 (none with OVERLAY = 0)
     - fakeram7_128x64
   * - regamma even or odd points, one component, one lane
     - 256 x 13 (set in bit 7, 105 or 104 points a set)
     - 12
     - fakeram7_256x32
   * - 3D LUT sub-table, one lane
     - 2,048 x 39 (set in bit 10, at most 729 entries a set)
     - 16
     - fakeram7_2048x39

A table access from cfg writes the entry into both lanes' RAMs, and a
degamma write also into the overlay's copies, or reads it from lane 0 of
the base layer, in a cycle that cfg presents it (``cfg_tbl_req``) and that
the stage's RAMs are not read for a pixel, and never in the table reset or
in the first cycle after it (cfg presents an access no earlier than the
second). clr raises ``clr_tbl_grant`` in that cycle and returns read data
on ``clr_tbl_rdata`` in the next, muxed from lane 0's RAM outputs without a
register. A pixel read of a stage is known a cycle ahead from the valid bit
of the stage before the read, so a RAM never sees a table access and a pixel
read in one cycle.

The registers behind the table RAMs' enables, write enables, addresses and
write data are reset by ``rst_tbl_n``. In cfg these are the port state
(busy, refused, read, write and write data), COLOR_TABLE and COLOR_INDEX,
with COLOR_DATA_B beside them, and in clr the pixel read flags, the grant's
live flag and the read data select. No path runs from ``rst_sync_n`` to
those pins, so a reset falling between edges moves none of them. When ``rst_sync_n`` falls, cfg's
out-of-reset flag clears at once and cfg refuses the access in progress at
the next edge. An access granted in the cycle in which the reset falls is
therefore carried out whole at the end of that cycle, and none is granted
after it. ``rst_tbl_n`` falls on the second edge in reset and clears the
port on the third, and the COLOR_DATA transfer held through the reset is
refused after it as before.

The stage enables, the pixel valid bits and the out-of-reset flag follow
``rst_sync_n``, and the read flags and the refusal sample them. A reset
that falls inside the setup time of the first edge can leave one of those
flags undecided for that cycle, as the first stage of a synchronizer is.
The entry and its data are held by then, so a waiting access is carried
out whole one edge later or not at all, as the interface specification
allows for a reset that falls near an edge.

The RAM wrapper's KEEP_THROUGH_RESET marks the curve and 3D LUT RAMs, the
overlay's degamma copies included. A bound
checker fails a simulation when the pins of such a RAM change in a time step
without a rising edge. The macro models check every macro in a netlist run,
which carries no parameters.

Second layer
------------

The overlay reuses the base layer's band machinery. A band still has one
bank, one ownership state and one outstanding count, and the overlay adds a
second set of 8 sub-bank RAMs to each bank, a second reader and converter,
and the blend in clr. With ``cfg_ovl_en`` low every unit behaves cycle for
cycle as without the overlay. With OVERLAY = 0 the overlay's RAMs, plane
iterator, reader, converter and blend arithmetic are not built, and clr
keeps the blend's ``AJG_CLR_BLEND_LAT`` stages as a plain delay.

The overlay is placed in its bank exactly as a shifted base band would be.
For the rectangle, cfg derives its footprint in the base layer's source
coordinates, the part of the base crop that the rectangle's window pixels
would show, and the offset from that footprint to the overlay's source.
The walker fetches the footprint's part of each band moved by the offset,
and tbw places every overlay element at the word that its base layer
position takes, from the shifted bases of Per-band shift with the offset in
place of the bank's shift and the footprint in place of the crop.

.. list-table::
   :header-rows: 1

   * - signal
     - from
     - meaning
   * - cfg_ovl_en
     - cfg
     - OVL_EN of the active copy, low when OVERLAY = 0
   * - cfg_ovl_premult, cfg_ovl_alpha
     - cfg
     - PREMULT and PLANE_ALPHA
   * - cfg_ovl_base, cfg_ovl_pitch, cfg_ovl_fmt, cfg_ovl_layout
     - cfg
     - the overlay's surface
   * - cfg_ovl_x, cfg_ovl_y, cfg_ovl_w, cfg_ovl_h
     - cfg
     - the rectangle in window coordinates
   * - cfg_ovl_crop_x, cfg_ovl_crop_y, cfg_ovl_crop_w, cfg_ovl_crop_h
     - cfg
     - the footprint, absolute in the base layer's source (13 bits each)
   * - cfg_ovl_dx, cfg_ovl_dy
     - cfg
     - overlay source minus footprint position, signed ``AJG_OVL_SHIFT_W``
       bits
   * - tgen_de_ovl[1:0]
     - tgen
     - with ``tgen_de``: pixel 0 and pixel 1 of the slot lie inside the
       rectangle and ``cfg_ovl_en`` is high
   * - walk_req_layer
     - walk
     - layer of the request, stored in the tag descriptor
   * - axr_beat_layer, axr_err_layer
     - axr
     - layer of a beat and of a reported error beat
   * - tbw_wr_layer
     - tbw
     - layer of the RAM set written in the cycle
   * - trd_ovl_rd_bank, trd_ovl_rd_en, trd_ovl_rd_addr, tbuf_ovl_rd_data
     - overlay trd, tbuf
     - read port of the overlay RAMs
   * - tbuf_ovl_bank_full, trd_ovl_bank_take, trd_ovl_bank_release, trd_ovl_bank
     - tbuf, overlay trd
     - the overlay reader's view of the banks
   * - trd_ovl_pix_valid, trd_ovl_pix_empty, trd_ovl_pix_word0, trd_ovl_pix_word1
     - overlay trd
     - overlay words, popped on the same cycle as the base layer's
   * - cvt_ovl_pix0, cvt_ovl_pix1, cvt_ovl_alpha0, cvt_ovl_alpha1
     - overlay cvt
     - overlay RGB (straight, 10 bits a component) and ``a10``

The footprint and offset follow from the orientation tables. With ``(x0,
y0)`` the crop-relative base layer position of the rectangle's corner pixel
that has the smallest x and y, the footprint starts at ``(SRC_X + x0, SRC_Y
+ y0)``, is ``OVL_SW x OVL_SH`` elements, and the offset is ``(OVL_SRC_X -
SRC_X - x0, OVL_SRC_Y - SRC_Y - y0)``. The offsets reach -8,191 to 8,191
(15 bits signed), unlike a band shift. An axis on which the source
coordinate falls as the window coordinate rises takes its corner from the
rectangle's far edge:

.. list-table::
   :header-rows: 1

   * - ROT
     - MIRROR
     - x0
     - y0
   * - 0
     - 0
     - OVL_X
     - OVL_Y
   * - 0
     - 1
     - SRC_W - OVL_X - OVL_W
     - OVL_Y
   * - 90
     - 0
     - OVL_Y
     - SRC_H - OVL_X - OVL_W
   * - 90
     - 1
     - SRC_W - OVL_Y - OVL_H
     - SRC_H - OVL_X - OVL_W
   * - 180
     - 0
     - SRC_W - OVL_X - OVL_W
     - SRC_H - OVL_Y - OVL_H
   * - 180
     - 1
     - OVL_X
     - SRC_H - OVL_Y - OVL_H
   * - 270
     - 0
     - SRC_W - OVL_Y - OVL_H
     - OVL_X
   * - 270
     - 1
     - OVL_Y
     - OVL_X

cfg derives the footprint and offset from the active copy in three register
stages of one add each, so they hold their frame's values from the third
cycle after the copy changes. Nothing reads them before the prefetch, which
comes at least a line after the latch. They are not formed from the shadow
values in the check stage, because a shadow write in the cycle before the
latch must still reach the active copy and the check stage sees it a cycle
too late.

* cfg keeps the overlay registers in ``ajg_cfg_ovl`` and takes their active
  copy at the apply with the rest. Checks 11 to 15 are formed in the
  registered check stage beside the others. Each is one add and one compare,
  no deeper than checks 2 and 9, so STATUS keeps its timing after a COMMIT.
  With OVERLAY = 0 only OVL_EN is stored, for the checks. The other overlay
  registers are then zero, so a commit with OVL_EN set fails check 11 as
  well as check 12.
* tgen forms ``tgen_de_ovl`` a cycle after the slot and carries it down
  the rest of the DE delay line, which keeps it off the cadence path. It is
  the window flag of the delay line's first stage with a column flag of the
  slot for each pixel, and four stages later a row flag of the slot's line.
  The column flags are set and cleared by equality with registered slot
  limits, as the window's flag is, and on the latch line they are rebuilt
  with the other horizontal flags. With ``A = H_ACTIVE_START + WIN_X +
  OVL_X`` and ``B = A + OVL_W``, pixel 0 of slot ``s`` is inside for
  ``ceil(A / 2) <= s < ceil(B / 2)`` and pixel 1 for ``floor(A / 2) <= s <
  floor(B / 2)``. The row flag compares the line with two limits that hold
  a copy applied at the latch from ``T + 4``, so applying it four stages
  after the slot gives every slot of the latch line the new copy's rows. A
  toggle that changes at every line start tags the slots, and the row flag
  of the last line of each tag is kept for the slots of the line before
  that are still in the first stages. The row flags are written only while
  the generator runs, because the line counter is cleared at the frame end,
  before the next frame's first line changes the tag.
* walk runs a third plane iterator (``ajg_walk_plane``) for the overlay with
  the overlay's surface, the footprint as its crop and the offset as its
  shift. It takes the luma band range ``16g`` to ``16g + 15``, clamps it to
  the footprint and adds the offset in its first band stage, where a base
  plane adds the band shift. The offset enters modulo 2^13 as the band
  shift does. That is exact because check 14 keeps every fetched overlay
  position below 8,192, so no adder is widened and the base planes are
  unchanged. The footprint edges and the overlay's element size are
  registered with the frame constants, within the frame settle time, and
  the iterator is loaded at the band load only while ``cfg_ovl_en`` is
  high.
* Every plane iterator registers in its first band stage whether the band
  range misses its crop, and then stays empty at the band load. A base crop
  meets every band of its frame, so only the overlay can miss. A band whose
  lines miss the footprint has no overlay run and ends with its last base
  run.
* Runs alternate between the layers while both have some left, with the
  base layer first after every band load, and the base layer's turns
  alternate between luma and chroma as before. Over a two-plane base the
  order is luma, overlay, chroma, overlay. The next run is taken in the
  cycle the splitter issues the last piece of the previous one, so the
  rate stays one request a cycle. ``walk_req_last`` marks the band's last
  request of any plane or layer, the last piece of the run taken when no
  other iterator has a run left.
* Overlay runs are cut as base runs of the same layout are. TILE32 runs
  and non-transposed LINEAR rows end at 256-byte boundaries. A transposed
  LINEAR overlay row, at most 3 beats, is one request unless it crosses
  4 KB, whatever SHIFT_EN is. The splitter registers this choice with each
  run, so the layer select stays off the path from the splitter to the
  iterators' take.
* SHIFT never moves the overlay, and with SHIFT_EN the band still waits in
  ``ST_SHIFT`` for its latch event before any read of either layer. An
  overlay request carries overlay source positions on ``walk_req_x`` and
  ``walk_req_y``, 0 on ``walk_req_plane`` and the base band's group on
  ``walk_req_group``.
* With ``cfg_ovl_en`` low the overlay iterator is never loaded, so the
  request stream is that of a walker without the overlay, cycle for cycle.
  With OVERLAY = 0 the iterator and its frame registers are not built and
  ``walk_req_layer`` is 0.

  The overlay's reads and size, counted at the request port for an
  ARGB8888 overlay over a whole 2,160-row band at ROT 90 and from the
  walker synthesized alone at the slow corner with the block's
  constraints:

  .. list-table::
     :header-rows: 1

     * - case
       - result
     * - TILE32 overlay, aligned
       - 540 reads, 4,320 beats a band
     * - TILE32 overlay, offset 5 columns off the grid
       - 1,080 reads, 5,400 beats a band
     * - LINEAR overlay, aligned and offset 5 columns
       - 2,160 reads a band, 4,320 and 6,480 beats
     * - walker with OVERLAY = 1
       - 10,291 cells, 2,574 registers, 1,784 um2, setup slack +134 ps
         with an ideal clock
     * - walker with OVERLAY = 0
       - 7,392 cells, 1,848 registers, 1,274 um2, setup slack +135 ps
         with an ideal clock

* axr keeps the layer as the top bit of the descriptor position, above the
  bank, in its 64-entry descriptor array (41 bits an entry, 2,624 bits in
  all, still under the limit for inferred storage), and hands it back with
  every beat on ``axr_beat_layer``. An error beat reports its layer on
  ``axr_err_layer`` in the cycle of ``axr_err_valid``, from the descriptor
  that stage 2 already holds, and cfg stores it in ERR_INFO.LAYER. Nothing
  else in axr looks at the layer, so tags, IDs, order and timing are the
  same for both layers.
* tbw places a beat as an overlay beat when ``dec_beat_layer`` is set
  while ``cfg_ovl_en`` is high, and as a base beat otherwise. With the
  overlay disabled the scatter is therefore the base scatter, cycle for
  cycle. An overlay beat that arrives after OVL_EN has been cleared belongs
  to a frame that failed or ended, and its bank drains without being read.
* An overlay beat is always RGB. It uses the RGB row of Bank mapping with
  the skew factor of OVL_LAYOUT and the orientation, and its word is the
  ``(l, u)`` of the base layer position that it covers. ``u`` counts from
  the base crop in the RGB direction of the orientation and lines are
  ``MAX_LINE`` apart, even over an NV12 or P010 base.
* The footprint and the offset are frame constants, so tbw forms the
  overlay's shifted bases in its configuration registers: the footprint
  origin plus the offset, the ``u`` origin plus the offset along the line,
  and the offset across the lines, which stage 1 adds to ``16g``. Stage 1
  selects these, the format, the layout and the skew by layer, and the
  footprint's size replaces the crop's in the stage 2 test. No stage is
  added, so a band still completes 10 cycles after its last R handshake,
  or 11 when that beat is RGB565 of either layer.
* ``tbw_beat_ready`` depends on the layer of the beat offered, because an
  RGB565 overlay beat over a 32-bit base format takes two scatter cycles,
  and an ARGB8888 one over an RGB565 base takes one. axr must drive
  ``axr_beat_layer`` from the head of its beat queue, never from logic that
  depends on ``tbw_beat_ready``.
* ``tbw_wr_layer`` comes with ``tbw_wr_bank`` and the write bus, one beat
  and one layer a cycle, and ``tbw_beat_done`` counts overlay beats like
  any other. With OVERLAY = 0 the layer is ignored and ``tbw_wr_layer`` is
  low.
* tbuf routes each write to the RAM set of ``tbw_wr_layer``. The bank
  states and counts are shared by both layers: FULL means both layers are
  in, because the count and the issued flag cover both. A bank that becomes
  FULL while ``cfg_ovl_en`` is high owes the overlay reader a read, whether
  or not its band holds overlay pixels.
* ``tbuf_ovl_bank_full`` shows each bank that owes that read and that the
  overlay reader has not taken, in FULL or in READ. The overlay reader
  takes such a bank with ``trd_ovl_bank_take`` and releases it with
  ``trd_ovl_bank_release`` (bank ``trd_ovl_bank``), and neither changes
  the bank state.
* The base reader's take moves the bank to READ as before. Its release
  frees the bank at once when the overlay reader has released it or owes
  nothing. Otherwise the bank stays READ, marked as released by the base
  reader, until the overlay release frees it, and a release of both in one
  cycle frees it at once. A flush frees FULL and READ banks and clears both
  readers' marks. With ``cfg_ovl_en`` low no bank owes the overlay reader,
  and the states change as they would without the overlay.
* The RAM ports of a bank never meet. tbw writes only a FILL bank, a base
  read reaches a bank only while it is READ and the base reader has not
  released it, and an overlay read only while the overlay reader holds the
  bank, each judged in the cycle the request is presented. The overlay
  port ``trd_ovl_rd_bank``, ``trd_ovl_rd_en`` and ``trd_ovl_rd_addr`` has
  the same registered stage as the base port and returns
  ``tbuf_ovl_rd_data`` ``AJG_TBUF_RD_LAT`` cycles after its enable.
* With OVERLAY = 0 the overlay RAMs and their read stage are not built,
  and ``tbuf_ovl_bank_full`` and ``tbuf_ovl_rd_data`` are zero.
* The overlay trd is a second instance of ajg_trd on the overlay RAMs with
  the overlay's format and layout and the base layer's geometry. It takes
  banks in band order through ``tbuf_ovl_bank_full``, pops on every
  ``tgen_de_win`` while ``cfg_ovl_en`` is high and never otherwise, and is
  flushed with the base reader. Its ``cfg_layer_en`` input takes
  ``cfg_ovl_en``, and the base instance has it tied high. With it low the
  reader takes no bank, issues no read and raises no ``trd_pix_valid``, so
  it reports no empty pop either. The overlay's words pop in the same cycle
  as the base layer's and leave ``AJG_TRD_LAT`` cycles after the DE.
* The overlay cvt is a second instance of ajg_cvt, with ``cfg_ovl_premult``
  on its ``cfg_premult`` input. The base instance ties that input low and
  leaves ``cvt_pix_alpha0`` and ``cvt_pix_alpha1`` open. Stage 2 widens the
  alpha beside the components (1023 for formats without alpha), and the
  alpha travels with the pixel to stage 8. RGB pixels pass stages 3 to 5 of
  the matrix through ``ajg_cvt_unpremult``, one per pixel, which looks up
  the reciprocal of ``a10[9:2]`` in stage 3, multiplies each 10-bit
  component by the four 7-bit parts of the 27-bit reciprocal in stage 4,
  and adds the parts, rounds, shifts and limits to 1023 in stage 5. It
  passes the components unchanged when ``cfg_premult`` is clear. The
  reciprocal ROM (``ajg_cvt_recip``) holds ``ceil(255 * 2^19 / a)`` and 0
  at ``a = 0`` as a case statement, which ``scripts/recip_rom.py``
  generates. The depth stays ``AJG_CVT_LAT``.
* The base cvt is built with the parameter UNPREMULT = 0, which leaves out
  ``ajg_cvt_unpremult`` and ignores ``cfg_premult``. Stages 3 to 5 of the
  RGB path are then plain registers, so the pixels and the depth are those
  of the full unit with ``cfg_premult`` low. The default is 1, so that an
  instance that does not set the parameter keeps the un-premultiply.
* clr delays ``tgen_de_ovl`` by ``AJG_TRD_LAT + AJG_CVT_LAT`` in a reset
  register to its cycle 0, where it is ANDed with ``cfg_ovl_en``. Each lane
  has its own ``ajg_clr_blend``, which forms the weight in cycles 0 to 3
  beside degamma and blends in cycles 5 to 7. The overlay's degamma copies
  are read with the base layer's read flag and written with the base
  copies' write enables, so the grant rule is unchanged and their pins,
  like the base copies', follow ``rst_tbl_n`` alone.
  Regamma and the 3D LUT follow three cycles later than before, and their
  read flags still come from the valid bits before ``AJG_CLR_RG_READ`` and
  ``AJG_CLR_LUT_READ``. With OVERLAY = 0 the overlay copies, the delay of
  ``tgen_de_ovl`` and ``ajg_clr_blend`` are not built, and cycles 5 to 7
  are three registers on the base value.
* mon counts an empty pop of either reader as an underflow.
* The top level builds the overlay trd and cvt only with OVERLAY = 1.
  Otherwise their outputs are tied to zero, which clr and mon see as a
  transparent overlay that never pops empty.

.. list-table::
   :header-rows: 1

   * - cycle of clr
     - blend work
   * - 0
     - ``a10`` times each 4-bit half of PLANE_ALPHA (10 x 4 bits), zero
       outside the rectangle
   * - 1
     - the sum of the halves, ``n``
   * - 2
     - ``n`` times each 8-bit part of ``AJG_BLEND_K`` (18 x 8 bits, four
       parts)
   * - 3
     - the sum of the parts and ``2^31``, shifted by 32: the weight ``w``
   * - 4
     - ``w`` waits for degamma
   * - 5
     - ``yo - yb`` for each component (17 bits signed), zero outside the
       rectangle
   * - 6
     - ``yo - yb`` times each 6-bit part of ``w`` (17 x 7 bits signed, three
       parts)
   * - 7
     - the sum of the parts, ``yb * 65536`` and 32,768, bits 31:16 of the sum
       to regamma

The first form of the blend in the interface specification equals
``yb + (((yo - yb) * w + 32768) >> 16)`` with an arithmetic shift, because
``yb * 65536`` is a multiple of 65,536, so clr takes one signed multiply a
component. The result lies between ``yb`` and ``yo``, so the sum of cycle
7 lies in 0 to ``2^32 - 1`` and needs no clip.

Every multiply of the overlay path is split into parts with a product each,
added in the next cycle. Synthesis builds a multiplier with a ripple carry
final adder, and the whole 10 x 8, 17 x 17 and 10 x 27 bit products missed
the 2,222 ps clock at the slow corner, while the 18 x 31 one kept about
60 ps in two parts. With the parts, unit synthesis with inputs arriving
100 ps after the clock leaves at least 340 ps of setup slack before layout
on the new clr paths, and the worst path of clr is then an existing 3D LUT
path at 276 ps. The worst path of cvt is the new reciprocal lookup, at
155 ps.

The overlay lanes carry whatever the overlay reader and converter hold
outside the rectangle, unknown values in simulation included. The
difference is therefore forced to zero there in cycle 5, and the blend
never relies on a zero weight alone to return the base value.

Decompression at fetch
----------------------

TILE32C changes only the fetch side. The walker reads the header codes of a
band into a header RAM and issues every block as one burst of its coded
length, ajg_dec expands each compressed block to the 8 beats of a raw one,
and from tbw on a TILE32C band is a TILE32 band. ``cfg_layout`` is the tiled
flag, set for TILE32 and TILE32C, and ``cfg_compressed`` and
``cfg_ovl_compressed`` mark the compressed layers, so trd, tbw and cvt are
unchanged. With both clear every unit behaves cycle for cycle as before.

Requests
~~~~~~~~

Three request fields are added and stored with the tag.

.. list-table::
   :header-rows: 1

   * - field
     - meaning
   * - walk_req_hdr
     - a header read, whose beats go back to the walker
   * - walk_req_comp
     - a TILE32C block read, whose beats go through the decoder
   * - walk_req_code
     - the block's header code, valid with ``walk_req_comp``

A block read starts at its slot and has ``code + 1`` beats, or 8 beats for
a raw block and for a reserved code. Its ``walk_req_x`` and ``walk_req_y``
are the block's first element, so beat ``k`` of the 8 the decoder sends
covers the same elements as beat ``k`` of a TILE32 read of the whole block.
A header read carries its band, the band's bank parity and its layer, and
``walk_req_x``, ``walk_req_y`` and ``walk_req_group`` hold whatever the
walker needs to place its records. They come back unchanged on
``axr_hdr_*``. A header read never has ``walk_req_last`` set.

Outstanding counts
~~~~~~~~~~~~~~~~~~

The bank count is kept in scatter beats. A taken request adds nothing when
``walk_req_hdr`` is set, 8 when ``walk_req_comp`` is set, whatever the code,
and ``walk_req_len + 1`` otherwise. ``tbw_beat_done`` still subtracts one a
beat, so a block stays outstanding until its eighth beat is written. A
header read belongs to no bank count, and ``axr_idle`` covers it until its
last beat has left axr.

Read master
~~~~~~~~~~~

axr keeps the three fields in the tag descriptor. A header beat leaves
stage 2 on ``axr_hdr_*`` in the cycle in which an error beat would be
reported, never enters the beat queue and returns its R credit then. The
walker takes every header beat, so this path has no ready. Every other beat
enters the beat queue with its ID, ``comp`` and ``code`` fields, its band,
its burst address and its old bit, which follows the rule of
``axr_err_old``. ``axr_err_hdr`` marks an error beat of a header read. The
beat queue's ready comes from the decoder (``dec_beat_ready``).

Decoder
~~~~~~~

ajg_dec sits between axr's beat queue and tbw.

* A beat with ``comp`` clear, or of a raw block (code 7), passes straight
  through when the decoder's output is free, from axr's head register to
  tbw, so its timing is that of a block without the decoder.
* A compressed block (code 0 to 6) is taken beat by beat. Beats of
  different IDs interleave, so the decoder keeps per ID the state of the
  block it is receiving: the descriptor captured from the block's first
  beat, the bases and widths, the previous beat and the next output beat.
  Output beat ``k`` covers bits ``48 + 8kS`` to ``48 + 8(k + 1)S - 1``,
  fewer than 256 bits, so it lies within two consecutive input beats, and
  it is sent once the later of the two has arrived. The last input beat
  sends every output beat still owed.
* Output beats of a block leave in index order, one a cycle, each with the
  captured descriptor, so a tag freed by RLAST and taken by a new read does
  not matter. Each block yields exactly 8 beats.
* A work stage picks the input beat's owed output beats, and two stages
  expand each one: the first selects the beat's bits from the window of
  the previous and the current input beat and forms the field offsets,
  which are the same for every beat of the block, and the second selects
  the fields, adds the bases and packs the words. A 4-entry output FIFO
  takes the expanded beats under a credit count, so the stages never
  stall on ``tbw_beat_ready``. Expanded beats go to tbw ahead of
  pass-through beats. The FIFO's head entry and its empty flag are kept in
  registers of their own, so the output select and the beat that tbw's
  first stage adds its offsets to come from flops, not from the read
  pointer or the count.
* While it has output beats to send, or no credit for them, the decoder
  holds ``dec_beat_ready`` low, so axr's credits run out and RREADY falls.
* A reserved code is read as 8 beats, which pass through as a raw block.
  A block that is not well formed still consumes its beats and is expanded
  with every width taken as zero, so its 8 beats hold the bases. Either
  raises ``dec_err_valid`` for one cycle, the cycle after the block's last
  beat is taken, with the cause, band, burst address, layer and the old bit
  of the block's last beat.
* A decoded beat carries the RESP of the input beat that released it,
  which tbw does not use.
* ``dec_idle`` is set when no block is partly received, no output beat is
  owed or in the stages and FIFO, and no decode error is being reported.

Header codes
~~~~~~~~~~~~

The walker's header unit (ajg_walk_hdr) plans a band's header reads,
issues them through the walker's request register ahead of the band's
blocks, and writes the returned records into the header RAM. Without
SHIFT_EN the header reads of bands 0 and 1 are planned at the frame's
setup and those of band ``b + 1`` once band ``b`` starts, and a band starts
only once all its header beats are in, one cycle after the last one is
counted. With SHIFT_EN a band's header reads are planned after the walker
has taken the band's shift, so no earlier than the cycle after its latch
event.

The header RAM is eight one-port RAMs behind the RAM wrapper, one per bank
parity and record lane, each holding both layers. A header beat carries
four records, one for each lane, so it is written in one cycle. A band at
ROT 90 or 270 stores the records of its one or two tile columns by tile
row, and a band at ROT 0 or 180 stores the records of its one or two tile
rows by tile column, so both need about the same depth: 72 words at full
size, and flops in the 512-pixel build. Writes of band ``b + 1``'s records
go to the other parity from band ``b``'s lookups, so a RAM is never read
and written in one cycle, which a bound checker asserts.

A block piece reads its record as it enters the walker's lookup stage. In
the next cycle the lookup picks the block's code from the record of each
lane and merges the eight results, and the request register can take the
code in that cycle. A RAM's read data is valid only in that cycle, because
the platform's models of its one-port macros give an unknown output after
an edge without a read, and nothing states that the header RAM's macro
holds it. The code is therefore also loaded into a register in that cycle,
and while the piece waits in the lookup stage the register stands in for
the RAMs in the merge. A piece waits there when AR is stalled, when every
ID ring is full, or when a header read takes the request register, and its
burst length comes from the record it read however long it waits.

Every header beat of the frame is counted and its records are written,
error beats included, so a band never waits for a beat that does not come.
The records of an error beat are never read. mon raises ``mon_abort`` with
``mon_abort_band`` at or below the beat's band in the cycle after the walker
takes the beat, the count can start that band no earlier than two cycles
later, and ``mon_abort`` holds to the next ``tgen_frame_start``. Later
beats of the frame's reads are old and are dropped uncounted. A beat taken
in the cycle of ``tgen_frame_start`` itself, which mon does not count,
belongs to a frame that has already failed or been disabled, because only
such a frame has reads left at a frame start. A bound checker fails when a
lookup is made for a band whose header beats are not all in, and when a
block of a band is issued after an error beat of that band.

Failures by band
~~~~~~~~~~~~~~~~

mon drives ``mon_abort_band`` with ``mon_abort``: the smallest band that
has failed in the frame, and 0 for a disable and for an empty pop. The
walker stops issuing a band, header reads included, when ``mon_abort`` is
high and the band is at or past ``mon_abort_band``, and otherwise goes on.
tbuf marks a FILL bank as draining only when its band is at or past
``mon_abort_band``. In every layout but TILE32C the walker is never behind
the failing band, so this is the release 1.0 behavior. Decode errors with
``dec_err_old`` clear fail the frame at ``dec_err_band`` exactly as an error
beat does, and cfg captures them in ERR_INFO with their cause.

Monitor
-------

mon compares ``tgen_band_due`` with the bands reported by
``tbuf_band_done``. A band that is not done at its deadline, an empty pop or
an AXI error fails the frame. From then to the next ``tgen_frame_start``
``mon_abort`` is high, so the walker stops, and ``mon_fill`` is high from
the first window slot of the failing band (or from the empty pair) to the
end of the frame. The flush follows the fill by the pop latency. ``mon_fill`` is sampled by out with
the DE of a slot. Clearing ``cfg_enable`` fails the frame in the same way,
with fill from the second cycle after the cycle in which ``cfg_enable`` is
first seen low.

A copy applied at the latch can put the window start at or before the
latch line. mon compares the registered window start with ``tgen_line``
two cycles after ``tgen_latch``, once the new values have reached it, and
a cycle later fails the frame as a missed deadline of band 0. This sets the
underflow, arms the fill from band 0 and records band 0's slack as -1, all
before the first window slot of the line reaches the display and long
before the prefetch, so the walker never starts the frame.
