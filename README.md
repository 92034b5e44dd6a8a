# Ajuga-DPU

Ajuga-DPU is a rotating scanout engine for head-mounted display panels. It
reads a linear or tiled frame buffer over AXI4, turns it by 0, 90, 180 or
270 degrees with an optional mirror through a double-banked transpose
buffer, converts it to 30-bit RGB and streams two pixels per clock at
450 MHz with a fixed pipeline delay, through an optional color pipeline
(degamma, regamma and a 3D LUT). A shift latched for each band of 16
output lines moves the source for late head-pose correction, a second
layer with per-pixel alpha is blended over a rectangle of the window, and
either layer can be read from a losslessly compressed frame buffer
(TILE32C) and expanded on the way in.

```
 APB4 ──► ajg_cfg ◄──────── status, CRC, errors ──────────────┐
            │ active copy, latch                               │
            ▼                                                  │
 lock ◄──► ajg_tgen ── prefetch, deadlines, DE ──► ajg_trd x2, ajg_out, ajg_mon
            band start ┌──────── bank free ◄──┐
                       ▼                       │
 AXI AR ◄── ajg_axr ◄─ ajg_walk ◄─ header codes ┐ ajg_tbuf (2 banks x 2 layers
 AXI R  ──► ajg_axr ─┬──────────────────────────┘  x 8 sub-bank RAMs, ownership,
                     └► ajg_dec ─► ajg_tbw ─────►  outstanding counts)
              ▲ QoS                        │ reads
            ajg_mon ◄── slack, underflow ─ ajg_trd ─► ajg_cvt ───────────┐
                                           ajg_trd ─► ajg_cvt (overlay) ─┴► ajg_clr ─► ajg_out ─► pixels
                                                                           (blend)
```

The specification is `doc/interface.rst` (ports, registers, timing, formats,
failures, reset). `doc/microarchitecture.rst` is the contract between the
units, and `doc/design_review.rst` records the faults found in the plan.
The register header for software is `sw/ajg_regs.h`.

## Features

Release 1.0, the color pipeline, the per-band shift, the second layer and
the decompression at fetch. Working and tested at the top level:

- ROT 0, 90, 180 and 270 with and without mirror, LINEAR and TILE32
  layouts, RGB565, ARGB8888, ARGB2101010, NV12 and P010, any crop origin,
  windows of any height, background color
- two-plane fetch of luma and chroma, 4:2:0 upsampling that follows the
  rotation, and the color matrix for BT.709 and BT.2020 in limited and full
  range
- APB4 register file with shadow and active copies, every commit check,
  atomic latch, page flip by BUF_SEL, interrupts and error capture
- rational valid cadence, latch, prefetch and band deadlines, frame lock
  master and slave
- AXI4 read master with 64 tags over 8 IDs, out-of-order return across
  IDs, QoS from the buffer slack, SLVERR and DECERR capture, errors of an
  older frame's reads told apart from the current frame's
- skewed beat scatter into RGB, luma and chroma regions, two-bank
  ownership with outstanding beat counts
- underflow detection, fill color to the end of a failed frame, clean
  restart, disable in mid-frame with drain, per-frame CRC-32
- color pipeline after the color matrix: per-component degamma and regamma
  curves on log-spaced segments and a 17 x 17 x 17 tetrahedral 3D LUT,
  each stage enabled on its own, two table sets switched atomically at the
  latch line, and an indirect table port with readback; the pipeline
  delay is the same with any stage on or off
- per-band shift for reprojection: a live SHIFT register latched once for
  each band at the prefetch and band deadline events, clamped to
  SHIFT_MAX and kept even for two-plane formats, with the fetch moved to
  the shifted crop and every pixel placed where its unshifted position
  goes; with SHIFT_EN clear the block behaves exactly as without it
- second layer (overlay) in RGB565, ARGB8888 or ARGB2101010, LINEAR or
  TILE32, over a rectangle of the window, fetched on the base layer's band
  grid with the same rotation and mirror, its own RAM set in each bank,
  reader and converter, and blended in linear light with per-pixel alpha
  times a plane alpha, in coverage or premultiplied mode; the OVERLAY
  parameter leaves it out of a build with the same pipeline delay
- lossless decompression at fetch: the TILE32C layout for ARGB8888 and
  ARGB2101010 on either layer, each 256-byte block compressed alone into 1
  to 8 beats (per-component bases and widths) with a 4-bit code a block in
  a header surface; the walker reads a band's header codes one band ahead
  into a header RAM and each block as one burst of its coded length, and
  ajg_dec expands the compressed blocks to 8 beats, one a cycle, with
  per-ID state for interleaved returns; reserved codes and malformed
  blocks fail the frame at their band with a decode cause in ERR_INFO, and
  a failure stops the reads of its band and later bands only
- the reader's look-ahead FIFO and every table in RAM macros (1RW RAMs
  for the transpose buffer and the color tables, a 1R1W register file for
  the FIFO)

The polyphase scaler and the line compressor toward the panel link are not
built (see the known issues).

`make pnr` runs the layout at a 512-pixel maximum line (MAX_LINE 512) to
keep the run to minutes, and `make synth` synthesizes the full size.

## Running

`make check` is what CI runs: lint, the synthesis read, the model checks,
the formal proofs, the regression, coverage and the mutants, in that
order, and each check prints its own time. The closure of each feature and
a release also pass `make signoff` (the full-size frames of `make eye`,
the larger proofs and the mutant equivalence proofs), and a release passes
`make synth`, `make pnr` and `make gls`. These take longer and run outside CI. The tools
and which one runs each step are listed in `tools/README.rst`.

| command | what it does |
|---|---|
| `make lint` | Verilator -Wall and slang on the MAX_LINE 2160 and 512 builds, and on the 512 build with OVERLAY = 0, and Verible's format check of every file in `rtl/` and `rtl/include/` |
| `make elab` | synthesis read of the whole design: no latch, loop, undriven or multiply driven net |
| `make test TEST=rot90_small_linear SEED=1` | one test of `dv/tests/regress.list` or `dv/tests/eye.list` |
| `make regress` | every test of `dv/tests/regress.list` in parallel, with the first six bands of each full-size frame (`_bands6`) |
| `make eye` | the full-size eye and cast frames of `dv/tests/eye.list` in parallel, for sign-off; not run by CI |
| `make model` | builds `model/ajg_ref` |
| `make model-check` | the model's own checks (color matrix against double precision, ffmpeg rotation, CRC, the color stages against double precision and ffmpeg's lut3d, the per-band shift against moved crops, the overlay blend against double precision, the overlay placement against ffmpeg, and the TILE32C encoder and decoder round trips, decode errors and beat counts) |
| `make coverage` | line and branch coverage of the RTL over the first seed of each small test and the further seeds named in `dv/coverage/coverage.mk`, and the test plan's cover points |
| `make formal` | proofs, each at the smallest size that reaches every case it names, of bank ownership with both layers and both readers, beat balance, the bank mapping, the scatter of both layers under every bank shift and over every base format, the tag rings and their descriptors, the decoder's 8 beats a block, the color table port and the color set in use |
| `make mutants` | the table of deliberate test bugs in `dv/mutants/mutants.tsv`, each applied to a copy of the RTL: a killed row's test must fail on its copy, and a row proved equivalent must still find its line, build and have its proof file |
| `make signoff` | `make eye`, the proofs at larger sizes (`make formal-signoff`) and the equivalence proofs of the mutant rows marked equivalent (`make mutant-proofs`), with the time of each part. It fails if any part fails and is not run by CI |
| `make synth` | full-size synthesis (MAX_LINE 2160) and timing at the slow corner |
| `make pnr` | layout at a 512-pixel maximum line through OpenROAD-flow-scripts, then equivalence of the routed netlist and of every unit |
| `make gls` | the synthesized MAX_LINE 512 netlist from unknown state through one top-level test |

The reference model runs on its own and prints the expected frame CRC:

```
./model/ajg_ref --fmt p010 --layout linear --rot 270 --mirror --src 1080x1920 --crc
./model/ajg_ref --fmt argb8888 --layout tile32 --rot 90 --src 64x48 --shift 5,-3 --crc
```

## Measured results

The full-size frames (the eye and cast rows) are measured by `make eye`,
which CI does not run. CI runs the first six bands of each of them (the
`_bands6` tests of `make regress`), at full MAX_LINE and with the same
timing, and checks the same targets over those bands.

| target | requirement | measured | make target |
|---|---|---|---|
| underflow, eye frame, ROT 90, ARGB8888, TILE32, latency 200 to 1,500, 60% of R stolen | none | none; minimum slack 9 lines at SRC_X 0, 3 and 24 | `make eye`: `eye_rot90_tile32_argb` seed 3 (and `_x3`, `_x24`); not run by CI |
| underflow, same in LINEAR, latency 200 to 700 | none | none; minimum slack 4 lines, first band 5 lines | `make eye`: `eye_rot90_linear_argb` seed 3; not run by CI |
| first band slack, prefetch 16 lines ahead, TILE32 | at least 4 lines | 9 lines (10 at SRC_X 24) | `make eye`: `eye_rot90_tile32_argb` seed 3; not run by CI |
| underflow, eye frame, NV12 and P010, TILE32, as above | none | none; minimum slack 4 lines, first band 7 lines (at SRC_X 47 with the 22-line lead of the programming note, minimum slack 2 lines and first band 13 lines for both formats) | `make eye`: `eye_rot90_tile32_nv12` seed 3 (and `_p010`, `_x47`); not run by CI |
| underflow, eye frame, NV12 and P010, LINEAR, latency 200 to 700 | none (not a stated target) | band 0 late with a 16-line lead; a band takes about 17 lines, see the known issues | `make eye`: `eye_rot90_linear_nv12` seed 3 (and `_p010`); not run by CI |
| cast output, 1,920 x 1,080 NV12 at ROT 0, 1080p60 timing | no underflow, every pixel and the CRC | none; minimum slack 16 lines, every pixel and the CRC match the model | `make eye`: `cast_nv12_rot0` seed 11; not run by CI |
| frame lock of two instances | lock within two frames, then first active pixels on the same cycle | locked from the slave's second frame whenever it started at an arbitrary offset, at most 53,746 cycles (1.9 frames of 28,164) after the first pulse, then 0 cycles between the first active pairs of every locked frame; the same after a lost lock and after a reset of the master; a slave started with its cycle E on a pulse locked from its first frame | `make test TEST=lock_pair SEED=13` (and 14, `lock_drop_recapture` 15 and 16, `lock_partner_reset` 17 and 18) |
| underflow, eye frame as above with degamma, regamma and the 3D LUT all on | none | none; minimum slack 9 lines, first band 9 lines, every pixel and the CRC match the model | `make eye`: `eye_rot90_tile32_argb_color` seed 3; not run by CI |
| underflow, eye frame, ROT 90, ARGB8888, SHIFT_EN with a new random shift within +-64 on both axes every band, prefetch 32 lines ahead, TILE32 as above | none, first band at least 4 lines | none; minimum slack 3 lines and first band 20 lines at SRC_X 64, 4 and 26 lines at SRC_X 79 (a one-column first band); 142,227 reads against 72,900 unshifted (`eye_rot90_tile32_argb`) | `make eye`: `eye_rot90_tile32_argb_shift` seed 3 (and `_x79`); not run by CI |
| same in LINEAR, latency 200 to 700 | none, first band at least 4 lines | none; minimum slack 4 lines and first band 20 lines at SRC_X 64, 1 and 21 lines at SRC_X 79 | `make eye`: `eye_rot90_linear_argb_shift` seed 3 (and `_x79`); not run by CI |
| underflow, eye frame, ROT 90, ARGB8888 TILE32 base with a full-window aligned ARGB8888 TILE32 overlay, prefetch 32 lines ahead, latency 200 to 1,500, 30% of R stolen | none, first band at least 4 lines | none; minimum slack 4 lines and first band 20 lines at SRC_X 0 and at SRC_X 15 (a one-column first band); 145,800 reads, 72,900 of them the overlay's; with the rectangle from window line 2 to the last and an aligned origin, minimum slack 4 lines and first band 20 lines, 145,800 reads | `make eye`: `eye_rot90_tile32_argb_ovl` seed 3 (and `_x15`, `_y2`); not run by CI |
| same with SHIFT_EN and a new random shift within +-64 on both axes every band on the base layer, latency 200 to 700, 30% of R stolen | none, first band at least 4 lines | none; minimum slack 7 lines and first band 23 lines at SRC_X 64, 7 and 27 lines at SRC_X 79 | `make eye`: `eye_rot90_tile32_argb_ovl_shift` seed 3 (and `_x79`); not run by CI |
| underflow, eye frame, ROT 90, ARGB8888 TILE32C base, incompressible content (every block raw), prefetch 16 lines ahead, latency 200 to 1,500, 60% of R stolen | none, first band at least 4 lines | none; minimum slack 9 lines, first band 9 lines; 585,495 beats, 2,295 of them header beats, equal to the model's count, against 583,200 as TILE32 blocks | `make eye`: `eye_rot90_tile32c_argb` seed 3; not run by CI |
| same with compressible content (a random mix of solid, smooth, coded and raw blocks) | none, first band at least 4 lines | none; minimum slack 10 lines, first band 10 lines; 304,170 beats, 47.8% fewer than TILE32 | `make eye`: `eye_rot90_tile32c_argb_mixed` seed 3; not run by CI |
| same as the incompressible frame with SHIFT_EN and a new random shift within +-64 every band, prefetch 32 lines ahead, latency 200 to 700, 30% of R stolen | none, first band at least 4 lines | none; minimum slack 8 lines, first band 24 lines; 142,849 reads and 1,141,502 beats, 3,686 of them header beats | `make eye`: `eye_rot90_tile32c_argb_shift` seed 3; not run by CI |
| beats saved by TILE32C on the project's test images, eye frame at ROT 90, ARGB8888 | reported | against 583,200 beats as TILE32 blocks: random content -0.4% (the 2,295 header beats), smooth gradients 61.4%, solid blocks 87.1%, blocks of every coded length 43.4%, the random mix 47.8%; every TILE32C frame of the regression and of the eye frames reads exactly the model's count at the AXI port | `make model-check` (`comp_check`); the counts at the port in `make regress` and `make eye` |
| DE to pixel output | equal in every mode, at most 40 cycles | 37 cycles on every line of every test of the regression and of every full-size frame, with the color stages and the overlay on or off, and in the OVERLAY = 0 build (53 from the slot's cadence cycle) | `make regress`, `make eye` |
| decode error capture, TILE32C | within 24 cycles of the R handshake of the failing block's last beat, when nothing is backed up | at most 12 cycles on both layers: 5 for reserved codes and one-beat malformed blocks, 12 for malformed blocks of 2 to 7 beats, with the block returned alone and no R cycle stolen | `make test TEST=comp_decode_bound SEED=962` (and 963, `comp_decode_bound_overlay` 964 and 965) |
| color matrix of the model | within 1 LSB at 10 bits of double precision | within 1 LSB | `make model-check` |
| overlay blend of the model, both modes | within 1 LSB at 16 bits of a double-precision blend over every alpha code and plane alpha (premultiplied against the double-precision un-premultiplied value), zero coverage giving the base and full alpha the overlay exactly | at most 0.9985 LSB in coverage mode and 0.9978 LSB in premultiplied mode over the 261 alpha codes of the three formats and 256 plane alphas; the weight and the un-premultiply exact for every input; both extremes exact | `make model-check` |
| 3D LUT of the model, four .cube tables | within 1 LSB at 10 bits of double-precision tetrahedral interpolation and of ffmpeg's lut3d (tetrahedral) | at most 0.63 LSB from double precision and 0.65 LSB from ffmpeg, compared at the same grid positions | `make model-check` |
| degamma and regamma curves of the model, sRGB and gamma 2.4 | within 1 LSB at 10 bits of the double-precision curves | at most 0.42 LSB | `make model-check` |
| degamma then regamma | every 10-bit code within 1 LSB for sRGB, from code 13 up for gamma 2.4 | sRGB 0 LSB on every code, gamma 2.4 at most 1 LSB from code 13 up | `make model-check` |
| identity tables | output equal to the stages off | equal for every stage combination, in the model (every code) and at the top level (every pixel and the CRC) | `make model-check`, `make test TEST=color_identity SEED=611` |
| color table access during the window | waits only for cycles in which the table's RAMs are read for a pixel | every access completed in the cycle the rule gives; longest wait 4 cycles at cadence 33/50 and 66 at one pair every cycle | `make test TEST=color_wait SEED=651` |
| color tables through a reset | no entry changes but a write that takes the RAMs in the cycle in which `rst_n` falls, and no table RAM pin moves between clock edges | 36 resets at 1 ps after an edge, at the falling edge and 1 ps before the next edge, against taken and waiting writes and reads of every table kind: every entry read back as written, no pin change between edges | `make test TEST=color_reset_phase SEED=663` (and 664) |
| line and branch coverage | 90% | 98.6% of lines (889 of 902), 99.3% of branches (1,258 of 1,267) over the first seed of each small test, `random_shift_small` 702 and `random_overlay_small` 812 and 814 (93 runs); 123 of 123 cover points hit (every color stage combination with each set, refused accesses, table waits, clamped and rounded shifts, SHIFT writes around a latch event, tile-crossing slabs, 4 KB splits, the overlay's blend modes at each pixel and plane alpha, orientations, rectangle edges, bands and short bands, NV12 and P010 bases, shift, commits at the latch, errors, underflow and disable, and for TILE32C every coded length, raw blocks, overlay blocks, both decode errors, a header read error, header reads of the next band during a band's blocks, blocks issued after a later band failed, interleaved IDs at the decoder and its stalls among them), none waived; 1,157 s on 2 cores (build 334 s) | `make coverage` |
| formal proofs | bank ownership, nothing lost or duplicated, mapping, tags; a table write never meets a pixel read of the same RAM, and the set in use cannot change inside a frame; the scatter under every bank shift; the decoder yields exactly 8 beats a block in order for any payload and never stalls; each CI proof at its smallest size, at most 10 minutes on one core | all proved in full (no bounded proof), the mapping for every row of the RGB and two-plane tables, the scatter for any shift of each bank and for overlay beats of any footprint and offset over RGB, NV12 and P010 bases, and the decoder at 2 IDs by k-induction, with its field select and base add cut free (the data of expanded beats is checked by simulation), every compressed block 8 beats in index order with its first beat's descriptor and a presented beat taken within 16 cycles; 18 CI runs in 1,558 s on 2 cores; three scatter tasks over 10 minutes on one core (923 s, 601 s and 598 s alone, see the known issues); the mapping at MAX_LINE 24, 32, 512 and 2160 in `make signoff` | `make formal`, `make formal-signoff` |
| mutants | 30, at most two waived | 80 rows: 58 killed, each by its test on its mutated copy in every CI run; 21 proved equivalent, whose proofs all passed in `make signoff` (960 s at 5 jobs), while CI checks that each still finds its line, builds and has its proof file; 1 waived (a reset value that is loaded before use) | `make mutants`, `make mutant-proofs` |
| sign-off run | every part passes | PASS in 2,100 s at 5 jobs on 6 cores while a two-core CI run used the other two: `make eye` 1,139 s (24 passed and the 2 listed LINEAR NV12 and P010 failures, every figure above reproduced), `make formal-signoff` 1 s (4 runs), `make mutant-proofs` 960 s (21 proved) | `make signoff` |
| clock, full size (MAX_LINE 2160) | 450 MHz at the slow corner | met: worst setup slack +95.5 ps with an ideal clock and +71.7 ps by the synthesizer's layout estimate (see the known issues); 194,493 cells, 166 RAM macros (112 fakeram7_2048x39, 32 fakeram7_128x64, 12 fakeram7_256x32, 10 fakeregfile_32x46); the decoder 26,696 cells and 3,842 um2, the walker with its header unit 16,169 cells and 5,422 um2 (8 of the fakeram7_128x64 macros); the base layer's reader 19,787 cells; the base layer's converter, built without the un-premultiply, 5,277 cells and 830 um2 against the overlay's 10,220 cells and 1,502 um2; the register block, whose commit checks judge each apply in its own cycle, +228.2 ps | `make synth` |
| layout at a 512-pixel maximum line | routed, no DRC, no negative slack at WC and BC, equivalent to the RTL | every net routed, no router DRC violation; setup +88.5 ps and hold +38.9 ps at WC, setup +707.8 ps and hold +15.2 ps at BC, every arc timed; every output held at least 50 ps after the edge for the receiving register (minimum output delay -50 ps), worst output hold slack +495.8 ps at WC, on the pixel data, and +249.5 ps at BC, on the APB response; 308,506 cells with 94 macros; each of the twelve units' synthesized netlists (the decoder included), the second netlist of the overlay's reader, and both converters, each against the RTL at its own UNPREMULT, proved equal to its RTL (at most 35 s, the color unit), and the routed netlist to the synthesized one; the MAX_LINE 512 synthesis itself misses the clock with an ideal clock (-80.4 ps, +0.8 ps by its estimate, see the known issues) | `make pnr` |
| gate-level test | every control output known after reset from X, one top-level test passes | all nine control outputs known from the first reset on; rot90_small_linear seed 1 passes on the synthesized MAX_LINE 512 netlist, with a delay of 37 cycles on every line of its three frames, and so does comp_orient seed 901 (TILE32C in every orientation with both formats, 32 frames, beats equal to the model's count), both with RAM models whose read data is unknown after an edge without a read | `make gls` (and `make gls GLS_TEST=comp_orient GLS_SEED=901`) |
| CI run time | at most 60 minutes on 2 cores (the work order's aim for now), under 90 minutes on 2 cores, about half an hour | 2 cores (`taskset -c 0,1`, clean clone, empty HOME and environment, nothing else running): PASS in 4,005 s (66.8 min), missing the 60-minute and half-hour aims, of which packages 13 s, lint, synthesis read and model checks 45 s, proofs 1,558 s (39%), regression 1,135 s (28%), coverage 1,157 s (29%), mutants 96 s (2%); see the known issues | `.ci/run` (`make check`) |

## Known issues

See `doc/known_issues.rst`.
