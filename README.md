# Ajuga-DPU

Ajuga-DPU is a rotating scanout engine for head-mounted display panels. It
reads a linear or tiled frame buffer over AXI4, turns it by 0, 90, 180 or
270 degrees with an optional mirror through a double-banked transpose
buffer, converts it to 30-bit RGB and streams two pixels per clock at
450 MHz with a fixed pipeline delay.

```
 APB4 ──► ajg_cfg ◄──────── status, CRC, errors ──────────────┐
            │ active copy, latch                               │
            ▼                                                  │
 lock ◄──► ajg_tgen ── prefetch, deadlines, DE ──► ajg_trd, ajg_out, ajg_mon
            band start ┌──────── bank free ◄──┐
                       ▼                       │
 AXI AR ◄── ajg_axr ◄─ ajg_walk       ajg_tbuf (2 banks x 8 sub-bank RAMs,
 AXI R  ──► ajg_axr ─► ajg_tbw ─────►  ownership, outstanding counts)
              ▲ QoS                        │ reads
            ajg_mon ◄── slack, underflow ─ ajg_trd ─► ajg_cvt ─► ajg_out ─► pixels
```

The specification is `doc/interface.rst` (ports, registers, timing, formats,
failures, reset). `doc/microarchitecture.rst` is the contract between the
units, and `doc/design_review.rst` records the faults found in the plan.
The register header for software is `sw/ajg_regs.h`.

## Features

Release 1.0. Working and tested at the top level:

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

`make pnr` runs the layout at a 512-pixel maximum line (MAX_LINE 512) to
keep the run to minutes, and `make synth` synthesizes the full size.

## Running

`make check` is what CI runs: lint, the synthesis read, the model checks,
the regression, coverage, the formal proofs and the mutants. A release also
passes `make synth`, `make pnr` and `make gls`, which take longer and run
outside CI. The tools and which one runs each step are listed in
`tools/README.rst`.

| command | what it does |
|---|---|
| `make lint` | Verilator -Wall and slang on the MAX_LINE 2160 and 512 builds |
| `make elab` | synthesis read of the whole design: no latch, loop, undriven or multiply driven net |
| `make test TEST=rot90_small_linear SEED=1` | one test of `dv/tests/regress.list` |
| `make regress` | every test of the list, in parallel |
| `make model` | builds `model/ajg_ref` |
| `make model-check` | the model's own checks (color matrix against double precision, ffmpeg rotation, CRC) |
| `make coverage` | line and branch coverage of the RTL over the small tests, and the test plan's cover points |
| `make formal` | proofs of bank ownership, beat balance, the bank mapping and the tag rings |
| `make mutants` | the table of deliberate test bugs in `dv/mutants/mutants.tsv`, each applied to a copy of the RTL and run against its test |
| `make synth` | full-size synthesis (MAX_LINE 2160) and timing at the slow corner |
| `make pnr` | layout at a 512-pixel maximum line through OpenROAD-flow-scripts, then equivalence of the routed netlist and of every unit |
| `make gls` | the synthesized MAX_LINE 512 netlist from unknown state through one top-level test |

The reference model runs on its own and prints the expected frame CRC:

```
./model/ajg_ref --fmt p010 --layout linear --rot 270 --mirror --src 1080x1920 --crc
```

## Measured results

| target | requirement | measured | make target |
|---|---|---|---|
| underflow, eye frame, ROT 90, ARGB8888, TILE32, latency 200 to 1,500, 60% of R stolen | none | none; minimum slack 9 lines at SRC_X 0, 3 and 24 | `make test TEST=eye_rot90_tile32_argb SEED=3` (and `_x3`, `_x24`) |
| underflow, same in LINEAR, latency 200 to 700 | none | none; minimum slack 5 lines | `make test TEST=eye_rot90_linear_argb SEED=3` |
| first band slack, prefetch 16 lines ahead, TILE32 | at least 4 lines | 9 lines (10 at SRC_X 24) | `make test TEST=eye_rot90_tile32_argb SEED=3` |
| underflow, eye frame, NV12 and P010, TILE32, as above | none | none; minimum slack 4 lines, first band 7 lines (2 and 3 lines minimum at SRC_X 47 with the 22-line lead of the programming note) | `make test TEST=eye_rot90_tile32_nv12 SEED=3` (and `_p010`, `_x47`) |
| underflow, eye frame, NV12 and P010, LINEAR, latency 200 to 700 | none (not a stated target) | band 0 late with a 16-line lead; a band takes about 17 lines, see the known issues | `make test TEST=eye_rot90_linear_nv12 SEED=3` (and `_p010`) |
| cast output, 1,920 x 1,080 NV12 at ROT 0, 1080p60 timing | no underflow, every pixel and the CRC | none; minimum slack 16 lines, every pixel and the CRC match the model | `make test TEST=cast_nv12_rot0 SEED=11` |
| frame lock of two instances | lock within two frames, then first active pixels on the same cycle | locked from the slave's second frame in every case, at most 53,746 cycles (1.9 frames of 28,164) after the first pulse, then 0 cycles between the first active pairs of every locked frame; the same after a lost lock and after a reset of the master | `make test TEST=lock_pair SEED=13` (and 14, `lock_drop_recapture` 15 and 16, `lock_partner_reset` 17 and 18) |
| DE to pixel output | equal in every mode, at most 40 cycles | 16 cycles on every line of every test (32 from the slot's cadence cycle) | `make regress` |
| color matrix of the model | within 1 LSB at 10 bits of double precision | within 1 LSB | `make model-check` |
| line and branch coverage | 90% | 99.5% of lines, 99.7% of branches; 29 of 29 cover points hit, none waived | `make coverage` |
| formal proofs | bank ownership, nothing lost or duplicated, mapping, tags | all proved in full (no bounded proof), the mapping for every row of the RGB and two-plane tables | `make formal` |
| mutants | 30, at most two waived | 38 rows: 28 killed, 9 proved equivalent, 1 waived (a reset value that is loaded before use, whose proof is too slow for CI) | `make mutants` |
| clock, full size (MAX_LINE 2160) | 450 MHz at the slow corner | met: worst setup slack +107.8 ps with an ideal clock and +98.3 ps by the synthesizer's layout estimate; 108,338 cells, 48 RAM macros | `make synth` |
| layout at a 512-pixel maximum line | routed, no DRC, no negative slack at WC and BC, equivalent to the RTL | every net routed, no router DRC violation; setup +327.5 ps and hold +42.5 ps at WC, setup +800.3 ps and hold +6.0 ps at BC, every arc timed; each unit's synthesized netlist proved equal to its RTL, and the routed netlist to the synthesized one | `make pnr` |
| gate-level test | every control output known after reset from X, one top-level test passes | all nine control outputs known from the end of reset; rot90_small_linear seed 1 passes on the synthesized MAX_LINE 512 netlist | `make gls` |
| CI run time on 8 cores | about half an hour | about 38 min in clean clones: 34 min for `.ci/run` up to the proofs, package installs included, while other jobs shared the machine, and 4 min for the mutants | `.ci/run`, `make mutants` |

## Known issues

See `doc/known_issues.rst`.
