Microarchitecture
=================

The block runs on one clock and one reset. The reset synchronizer releases
``rst_sync_n`` on the second rising edge after ``rst_n`` rises, and every
unit is reset by it. This note is the contract between the units. What is
seen at the ports and registers is specified in the interface specification
(doc/interface.rst), which wins where the two disagree.

Pipeline constants
------------------

The constants live in ``rtl/include/ajg_defs.vh``.

.. list-table::
   :header-rows: 1

   * - name
     - value
     - meaning
   * - AJG_D
     - 16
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
   * - AJG_OUT_LAT
     - 4
     - ``cvt_pix_valid`` to ``pix_valid``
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
``cfg_enable``, which is live. Derived values are registered with the copy:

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

A bank is 8 sub-banks of ``2 * MAX_LINE`` words of 32 bits. For RGB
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
written in two cycles of up to 8 words. The luma and chroma regions of the
two-plane formats are added with those formats.

Request descriptors
-------------------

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

Beat ``k`` of a request carries the bytes from ``walk_req_addr + 32 * k``.
axr stores the descriptor with the tag and hands it back with every beat on
``axr_beat_*``, with ``axr_beat_index`` set to ``k``. Beats with SLVERR or
DECERR are scattered and counted like any other.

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

.. list-table::
   :header-rows: 1

   * - signal
     - meaning
   * - tgen_de
     - an active slot
   * - tgen_de_win
     - the slot's pair lies in the window
   * - tgen_de_line_first, tgen_de_frame_first, tgen_de_frame_last
     - first active slot of a line, first and last active slot of a frame
   * - tgen_de_band_first
     - first window slot of a band's first window line
   * - tgen_de_band
     - band of the current window line
   * - tgen_band_due, tgen_band_due_band, tgen_band_due_line
     - deadline of a band, its index and the frame line of its first
       window line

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

For RGB formats ``trd_pix_word0`` and ``trd_pix_word1`` are the stored words
of pixels ``u`` and ``u + 1``. cvt unpacks them, and out picks the window
pixel, BG_COLOR or FILL_COLOR and computes the CRC.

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
