Design review
=============

The plan was reviewed before any RTL was written by reviewers who had only
the requirements and the plan. They worked concrete cases through it and
reported faults they could show. A second reading of the plan later added
three cases, and a review of the two-plane buffer plan, the old-frame read
rule and the output height limit added six more. The color pipeline, the
per-band shift, the second layer and the decompression at fetch were
reviewed in the same way before their RTL, and their rows close the table. Every row below held against the plan, and the plan and the
specification were changed as shown. The last column names the test or run
that covers the row. A row whose test is not yet in the regression says so,
and the gap is listed in the known issues.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - failing case
     - severity
     - fix
     - covered by
   * - NV12 or P010 at ROT 90 over 2,160 rows with a chroma line stride of
       1,082 words: two words of different lines land on the same sub-bank
       and address, and one write silently overwrites the other
     - high
     - every region's line stride is a multiple of 8 (1,088 words for a
       half-width region), and the mapping proof covers shared locations as
       well as port conflicts
     - formal map ml72, ml512 and ml2160 (every row of both tables), tbw
       prove_planar; eye_rot90_tile32_nv12, eye_rot90_tile32_p010 and the
       LINEAR pair at full MAX_LINE
   * - LATCH_LINE equal to PREFETCH_LINE with a page flip: the walker reads
       the old active copy in the latch cycle and fetches band 0 from the
       old buffer while STATUS shows the new one
     - high
     - the commit check requires LATCH_LINE < PREFETCH_LINE
     - commit_checks, flip_at_latch_edge
   * - active latch at line 60, new settings with latch 40 and prefetch 50
       committed at line 20: applied at line 60, line 50 has passed, and
       prefetch never fires, so the whole frame is fill
     - high
     - prefetch fires on the first line at or after PREFETCH_LINE that
       follows the latch, once a frame, and late deadlines follow the
       ordinary underflow rules
     - commit_checks (commit with lines before the active latch line)
   * - LATCH_LINE 0 with the active area ending on the last line: the last
       pixels of a frame are still in the output pipeline when the format
       and colors change
     - medium
     - the commit check requires LATCH_LINE >= 1 and H_TOTAL >= 128 pixels,
       so a line is longer than the output delay
     - commit_checks, active_last_line
   * - ENABLE cleared, or an AXI error, while a read waits on AR with
       ARREADY low and the counts at zero: the bank goes free and IDLE
       rises with a read still to issue, whose beats later land in the next
       frame's first band
     - high
     - a bank's count rises when the read master takes the request from the
       walker, IDLE includes held requests, and a request taken is always
       issued and drained
     - arready_hold, axi_error
   * - master reset or disabled: an unlocked slave holds at its frame end
       for a pulse that never comes, and its panel stops
     - high
     - a slave holds only after it has seen a pulse, for at most one frame
       time, and otherwise runs free
     - lock_drop_recapture, lock_partner_reset, lock_start_pulse
   * - ROT 90 TILE32 with the crop origin off the 4-column grid: two reads
       per slab double the tag pressure and the first band misses its
       4-line target; the LINEAR budget assumed out-of-order return per ID
     - high
     - bands sit on the source's 16-line grid with short first and last
       bands, and new reads go to the ID whose newest read is oldest
     - eye_rot90_tile32_argb at SRC_X 0, 3 and 24; eye_rot90_linear_argb
   * - a band completing 1 to 3 cycles before the first window slot: the
       reader cannot get the first pair into its FIFO in time, and a stale
       pair goes out with no underflow flag
     - high
     - the deadline is L = 16 cycles before the first window slot, and a
       pop from an empty FIFO also fails the frame
     - deadline_edge
   * - every test at the eye timing: two full frames take 7.5 M cycles, far
       past the ten-minute CI aim
     - medium
     - functional tests use small timings on the MAX_LINE 512 build, and
       only the eye-frame measurements run at full size, in parallel
     - CI run time in the README
   * - disable while a read is presented on AR and a second, already taken
       by the read master, waits behind it: if disable dropped the second,
       its bank count would never reach zero and the next frame would hang,
       or its ring slot would match the next read's data
     - high
     - disable stops only the walker, and the read master issues and
       drains every request it has taken
     - arready_hold
   * - LINEAR at ROT 90 with SRC_X 15 at the eye timing: band 0 is one
       column but still takes one read per row, so it takes nearly a full
       band time, and band 1 misses its deadline 17 lines after prefetch
     - high
     - the specification's programming notes require prefetch lead plus
       first band height of at least 25 lines for LINEAR at the eye timing
     - eye_rot90_linear_argb_x15 (24-line lead, no underflow) and
       eye_rot90_linear_argb_x15_short_lead (16-line lead, band 1 late and
       the frame filled as specified)
   * - a commit made while the block is disabled cannot take effect before
       the first frame, which then starts with the old line length and
       cadence, or never starts after reset
     - high
     - while the timing generator is stopped an accepted commit is applied
       at once, and the generator starts only once a commit has been
       applied
     - commit_while_stopped, disable_midframe, reset_midtraffic
   * - NV12 or P010 at ROT 90 in LINEAR layout at the eye timing: each band
       takes a single-beat read per source row in each plane, about 3,240
       reads, which 64 reads in flight at 200 to 700 cycles turn into 17 to
       17.5 lines for a 16-line band
     - medium
     - none in the design, because the reads in flight are fixed by the
       requirements. The programming notes state the line time such a frame
       needs, and the miss is listed in the known issues
     - eye_rot90_linear_nv12, eye_rot90_linear_p010
   * - NV12 or P010 at ROT 90 in TILE32 with a one-column first band (SRC_X
       15 or 47): band 0 still takes a read per micro-tile row, and band 1
       completes 18 to 21 lines after prefetch, past its deadline at 17
     - medium
     - the programming notes ask for prefetch lead plus first band height of
       at least 23 lines for two-plane TILE32 at ROT 90 and 270
     - eye_rot90_tile32_nv12_x47 and eye_rot90_tile32_p010_x47 (22-line
       lead, no underflow)
   * - MAX_LINE below 72: the chroma region ends past the bank (at MAX_LINE
       64 the pair stride is 40 and the chroma region ends at word 1,040 of
       1,024)
     - low
     - MAX_LINE must be at least 72, and a smaller value stops elaboration
     - lint of the top level at MAX_LINE 64 fails as intended; the mapping
       proof runs at 72 and above
   * - an error beat handshaken just before a frame start is reported to
       the monitor and the register block after it, and is charged to the
       new frame with the old frame's band
     - medium
     - a beat is old when its read was taken before the frame start and
       its R handshake falls in the frame's first cycle or later, and the
       monitor counts an error only after the current frame's prefetch
     - unit/axr, axi_error_old_frame
   * - a walker offer still waiting for the read master when a failed frame
       ends is taken in the next frame and escapes the old-frame mark
     - medium
     - the walker withdraws its offer when the abort rises and offers
       nothing from the frame start until prefetch, and a request taken in
       the frame start cycle is marked old
     - walker checker assertion, axi_error_old_frame
   * - software clears ERR_INFO.VALID in the cycle in which an error is
       captured: the specification gave no outcome, and the error was lost
     - low
     - the capture wins and VALID stays set with the new fields
     - err_info_clear_edge
   * - gamma 2.4 degamma then regamma: 16-bit linear light maps codes 0 to
       7 all to 0, so no pair of tables returns each of them within 1 LSB
     - medium
     - the round-trip target holds for sRGB on every code and for gamma
       2.4 from code 13 up
     - make model-check (round trip of both curves)
   * - every color stage off: a release 1.0 test measures D = 16, but the
       color unit adds its fixed depth in every mode, and the line must
       stay longer than the delay
     - low
     - D becomes 34 (16 + 18) in every mode, once; the 64-cycle minimum
       line still exceeds L + D = 50 cycles, so H_TOTAL >= 128 stands
     - D measured on every line of every test (make regress);
       commit_checks at H_TOTAL 126 and 128
   * - a window that fills whole lines at one pair every cycle: a table
       access to the set not in use waits for the whole window, not for the
       end of one line as the first text said
     - medium
     - the specification states the true limit (the next cycle without a
       window pair of that stage, at the latest the lines before the next
       window)
     - color_wait at cadence 1/1
   * - a reset while a COLOR_DATA write waits: after the reset the table,
       index and data registers are zero, and the write would land in
       degamma R, set A, point 0
     - medium
     - a COLOR_DATA transfer in progress at reset completes in the cycle
       after its first access cycle with PSLVERR and changes nothing
     - color_reset
   * - a steep 3D LUT compared with ffmpeg at the same 10-bit code differs by
       3 LSB near white, because the block's last node lies at code 1,024
       and a .cube table's at 1,023
     - medium
     - the specification states the block's grid, and the model is compared
       with ffmpeg at matching grid positions; a programming note tells
       software to resample a table that must be exact at full scale
     - make model-check (ffmpeg lut3d comparison)
   * - a curve read: what COLOR_DATA_B then holds was not stated
     - low
     - a curve read leaves COLOR_DATA_B as it is; a 3D LUT read loads it
     - color_tables
   * - SHIFT_EN at ROT 90 TILE32 with SRC_X 79 (a one-column band 0) and
       dx +2 latched at a 16-line prefetch: bands 0 and 1 need about 1,620
       reads, some 18.4 lines, against band 1's deadline 17 lines after the
       prefetch, so band 1 underflows
     - high
     - with SHIFT_EN the commit check requires the prefetch at least 32
       lines before the first window line, and the targets include the
       one-column first band
     - shift_commit_checks (check 10 at its limit and one past it);
       eye_rot90_tile32_argb_shift and eye_rot90_linear_argb_shift at
       SRC_X 64 and 79, first band and minimum slack printed
   * - SHIFT written 10 lines before the prefetch: the walker computes
       band 0's first address in the prefetch cycle from the old latched
       value while the scatter places beats with the new one, so beats land
       off by the difference and unwritten words show old data
     - high
     - with SHIFT_EN the walker starts a band no earlier than the cycle
       after its latch, and the walker and the scatter use only the copy
       latched for each bank; with SHIFT_EN clear the walker does not wait
     - shift_latch_edge (writes completing in Q - 1, Q and Q + 1 of the
       prefetch and deadline events, every pixel checked); every release
       1.0 test unchanged with SHIFT_EN clear
   * - dx +2 on a transposed TILE32 band covers micro-tiles 0 to 4, 320
       bytes or 10 beats, past the 8-beat limit, and most offsets, not a
       few, need two reads a slab
     - medium
     - a slab is read in pieces that end at 256-byte boundaries and tile
       edges, so a slab of 5 micro-tiles always takes two reads; 1,080
       reads a band is the typical shifted band
     - walker request checker (at most 8 beats, no 4 KB or tile crossing,
       one band a read) in random_shift_small; eye_rot90_tile32_argb_shift
   * - a full-window aligned TILE32 overlay over a TILE32 base at ROT 90
       with SRC_X % 16 = 15 and a 16-line lead: bands 0 and 1 need about
       2,160 reads before band 1's deadline 17 lines after the prefetch,
       some 25 lines of fetch, so band 1 underflows in every frame, and
       the first band alone keeps only 3.1 to 3.9 lines
     - high
     - the budget was redone with in-order return per ID; with OVL_EN the
       commit check requires the prefetch at least 32 lines before the
       first window line, and the targets include the one-column first
       band
     - ovl_commit_checks (check 15 at its limit and one past it);
       eye_rot90_tile32_argb_ovl and its one-column, shifted and shifted
       one-column versions, first band and minimum slack printed
   * - premultiplied mode with sRGB degamma: white at alpha one half,
       stored as code 514, degammas to 0.216 of full scale instead of 0.5,
       and blends over white to code 882 instead of 1,023
     - high
     - the overlay converter un-premultiplies through a 256-entry
       reciprocal table of the 8-bit alpha and one multiply, clamped at
       full scale, before degamma, and the coverage blend follows
     - ovl_blend (premultiplied over bright bases with degamma and regamma
       on); make model-check (the un-premultiplied code against double
       precision for every code and alpha); unit/cvt (the same, on the RTL)
   * - coverage mode, ARGB2101010 white overlay at alpha code 1 over black,
       degamma off: weights on 0 to 1,024 give 21,824 or 21,888 against
       the exact 21,845, 21 LSB off, so a 1 LSB check can never pass
     - medium
     - the weight is taken to 0 to 65,536 by a constant multiply and
       rounded to nearest, still divided by shifting, exact at both ends
     - make model-check (the blend within 1 LSB at 16 bits over every
       alpha code and plane alpha, both modes, extremes exact); unit/clr
   * - ROT 90, SRC_X 0, OVL_SRC_X 0 and OVL_Y 2: the overlay looks aligned
       by its origin, but every band reads columns 16b - 2 to 16b + 13,
       five micro-tiles a slab, 1,620 reads a band, and underflows
     - medium
     - alignment is defined per window line, the overlay's source
       coordinate of each line against the base layer's mod 16, and stated
       for every orientation; the programming notes give both costs
     - ovl_blend and random overlay tests with aligned and unaligned
       origins; ovl_orientations (every overlay read within the blocks of
       one band, and no block shared by two bands of an aligned overlay, in
       every format, layout and orientation); full-size overlay eye frames
   * - the cast instance built with OVERLAY = 0 drops the blend's stages,
       so its D differs from the eye instances' and the D check of the
       release 1.0 tests fails, or the specification needs two values
     - low
     - OVERLAY = 0 keeps the blend's three stages as plain delay, one D
       for every build and mode
     - release 1.0 tests on the OVERLAY = 0 build with D measured on every
       line; lint and elaboration of that build
   * - SHIFT_EN with TILE32C: band 3's header codes are fetched while band 2
       is issued, before band 3's shift is latched at band 2's deadline, so
       its bursts use the codes of other blocks, giving false decode errors
       or compressed data shown as raw pixels
     - high
     - with SHIFT_EN a band's header reads issue only after its latch
       event, covering both tile columns and the extra tile row, and its
       blocks follow their return
     - comp_shift (a new random shift before every band, every pixel and
       the frame's beats checked); eye_rot90_tile32c_argb_shift and its
       six-band version
   * - a reserved header code (15) for the block at offset 3,840 of a tile:
       "one burst of its coded length" asks for 16 beats, past the 8-beat
       limit and across 4 KB, and clamped to 8 the decoder sees a raw block
       and raises no error
     - high
     - a reserved code is read as an ordinary 8-beat burst with a
       decode-error mark in its tag descriptor, and ajg_dec reports the
       decode cause
     - comp_reserved_code (codes 8 to 15 at every block position of a
       tile, the request checkers on, ERR_INFO cause and address checked);
       unit/dec
   * - SLVERR on band 1's header read at cycle 1,200 while band 0's 540
       block reads are still being issued: "from the failure on, no new
       read is issued" leaves band 0 unfetched, so the whole window fills
       and an underflow is counted
     - high
     - a failure at band f stops new reads of band f and later bands only,
       and earlier bands finish issuing and complete or fail on their own
     - comp_axi_error (an error on a header read while the band before it
       is still being issued, that band shown and the fill from band f;
       then an error on a block read)
   * - a one-beat compressed block returns RLAST and frees its tag while
       ajg_dec still expands beats 1 to 7; the next read takes that slot,
       and the remaining beats are written with the new descriptor into
       another bank
     - high
     - ajg_dec captures the descriptor with a block's first beat and
       carries it on all 8 beats, and a read stays in flight for the bank
       count and STATUS.IDLE until its eighth beat is written
     - unit/dec (interleaved IDs, back-to-back one-beat blocks, random
       descriptors on later beats); comp_rings_solid and
       comp_rings_lengths (full ID rings of one-beat blocks, the bank
       ownership checker on); formal dec
