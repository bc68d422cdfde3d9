# Goanna-FBC

Goanna-FBC is a fixed 3:1 frame-buffer compression codec for display driver
ICs. It packs every 8x2 block of RGB888 into one 128-bit word, choosing per
block between a four-colour k-means palette and a predictive DPCM mode, keeps
the words in a single-port frame memory, and decodes them for scanout. Input
and output run at four pixels per clock (two in the alternative build) on one
80 MHz clock.

```
 video in ---> block assembler ---> palette engine --------------+--> packer --> arbiter <--> frame memory
 DE HS VS       line buffer          init, Lloyd x N, final      |              write FIFO    128-bit, 1 port
 PPC pixels     (SRAM)                   |  tap                  |              row fetch
                                         +--> predictive mode ---+                 |
                                                                                   v
 TCON timing in DE HS VS ------------------------------------------------> decoder, ping-pong row cache (SRAM)
                                                                                   |
                                                                                   +--> pixels and timing to TCON
 APB ---> control: pending, committed and active settings, status, counters, interrupt ---> every unit
```

## Features

- Palette mode: deterministic initialization from the extremes of the widest
  channel, LLOYD_ITERS unrolled Lloyd stages (three by default) with 8.4
  fixed-point centroids, a compare tree and a pipelined divider, and a final
  assignment against the 8-bit palette the decoder sees.
- Predictive mode: base colour, a per-channel step chosen from the block and
  closed-loop DPCM residuals, reconstructed exactly as the decoder does.
- Block assembler with a line buffer in SRAM, edge replication for widths not
  a multiple of 8 and odd heights, and a block-aligned partial-update window.
- Frame memory arbiter with a write FIFO, write priority, row prefetch and
  drop marking of reads for abandoned rows.
- Decoder with a ping-pong row cache that fetches each block row once and
  shows the fill colour for a late row.
- APB registers with a commit that arms the input side and links the scan side
  to it, status, counters and an interrupt.
- A reset stage in every unit, so each reset buffer tree starts at a flop, and
  port flops cleared by `rst_ni` itself, so every output is idle in the clock
  in which reset is asserted. The block leaves reset one clock after `rst_ni`
  rises.

The interface, word format and arithmetic are specified in
[doc/interface.rst](doc/interface.rst). The units are described in the other
files of `doc/`, and the register header is `sw/gfbc_regs.h`.

## Configuration

`gfbc_top` has one value parameter, `Cfg` of type `gfbc_pkg::gfbc_cfg_t`.
The default build is the one shipped. The testbench runs eight builds.

| field | default | run at the top level |
|---|---|---|
| pixels_per_clk | 4 | 2, 4 |
| lloyd_iters | 3 | 1, 2, 3, 4 |
| max_width | 1920 | 720, 1920, 2560 |
| max_height | 1200 | 1200, 1600 |
| write_fifo_depth | 16 (4, 8 or 16) | 4, 8, 16 (and all three in the arbiter testbench) |

## Running the checks

The checks need Verilator 5.052, slang 11.0.0, Yosys 0.69 with yosys-abc,
SymbiYosys 0.68 with Yices 2.7.0, verible-verilog-format (development line of
2026-06-09), GNU Make 4.4, gcc and g++ 12.4, and Python 3.11 with NumPy 2.4.
`make python` creates `build/venv` and installs NumPy and SciPy there (SciPy
1.17.1 when the figures below were taken). `make gls` also needs Icarus
Verilog 13.0, and `make synth`, `make place` and `make pnr` need OpenROAD
26Q2 with OpenROAD-flow-scripts in `$FLOW_HOME` and the IHP SG13G2 PDK in
`$PDK_ROOT`. `.ci/run` installs make, gcc, g++, perl, python3 and
python3-venv with apt-get when one is missing, checks that the EDA tools are
present and prints their versions, and never installs those from apt, whose
packages are older. The test command is

```
make check
```

and `.ci/run` runs it after `make python`. `make check` runs `make lint elab
test formal mutants-ci coverage` as one make with one jobserver, so the
targets run side by side and every build, case, proof and planted fault is a
job of its own. It ends with `N passed, M failed`, the sum of the tallies of
the parts, where a target that fails without a tally counts as one failure.

| target | what it does |
|---|---|
| `make check` | the six targets of CI side by side, with the closing tally |
| `make lint` | Verible's format check on every RTL file, then Verilator `-Wall` and slang `-Wextra` on `gfbc_top` and `gfbc_reproject` at their default builds |
| `make elab` | Yosys reads each top and fails on a latch, a loop, an undriven or multiply driven net |
| `make test` | for the codec the model's self-test, the palette, arbiter and decoder testbenches, every top-level case in `dv/tests/cases` on eight builds, the register header check and the quality measurements; for the reprojection engine the model's self-test, every case in `dv/tests/cases/reproject` on four builds, the ring and fetch testbench and the register header check; all from random initial state with assertions on |
| `make formal` | SymbiYosys proofs of the write FIFO, the arbiter's ordering, drop rule and progress bounds and the decoder's row cache ownership, and the same properties as SVA in Verilator |
| `make mutants-ci` | the planted faults of `dv/mutants/mutants.tsv` (codec) and `dv/mutants/reproject.tsv` (reprojection engine) that run in CI, each against its test |
| `make case-<name>`, `make case-rp-<name>` | one top-level case of the codec or of the reprojection engine |
| `make coverage` | line, branch and cover-point coverage of the top-level cases |
| `make selftest` | the model's self-test alone |
| `make quality` | mean PSNR and palette error over the generated image set |
| `make synth` | Yosys synthesis of the default build onto IHP SG13G2 and unplaced timing at the slow corner, `SYN_TOP=gfbc_reproject` for the reprojection engine (not run in CI) |
| `make place` | placement of the `make synth` netlist and its timing at the slow corner (not run in CI) |
| `make gls` | the `make synth` netlist in Icarus from an unknown state, through two small frames with ready low one clock in eight and a reset in traffic (not run in CI) |
| `make pnr` | each unit placed and routed alone, checked at the slow and fast corners (not run in CI) |

The top-level cases run once for both `test` and `coverage`. Their
testbenches are built with Verilator's line, branch and cover-point counters,
and a passed case leaves its coverage file beside its verdict in
`build/cases/<name>`. `make coverage` merges these files. It runs again only
the cases whose verdict is missing or older than the case, the model or the
binary, and a passed case whose coverage file is missing, so it also works
without a `make test` before it. A case that failed is not counted and fails
the target. In `make check`, coverage starts when the cases of `test` have
ended.

`JOBS` sets the parallel jobs. It defaults to one a core and at most one for
each 1.5 GB of free memory.

## Release 1.0

This is release 1.0 of the block. Every feature of the requirements is built
and tested, and no data corruption or hang is known. The table puts each of
the requirements' targets beside its measured figure and the make target that
measured it. Targets that are missed are in the known issues below with their
best figures.

| requirement | target | measured | make target |
|---|---|---|---|
| write latency at LLOYD_ITERS 3, from a block's last pixel to its word accepted, ready held | at most 64 clocks | 60 (worst block) | `make test` (`latency_i3`) |
| write latency added per Lloyd iteration | at most 16 | 13 (34, 47, 60 and 73 clocks at 1 to 4 iterations) | `make test` (`latency-per-iteration`) |
| scanout underruns at 1920x1200 in 2080x1235 timing, full-frame writes running, ready withheld one clock in eight | 0 | 0 over two whole frames, bit-exact | `make case-scan_120hz` |
| mean PSNR over the generated set of 22 images, blocks under 30 dB listed | at least 38 dB | 52.85 dB with lossless images counted as 100 dB, 45.41 dB over the 19 lossy images alone, 40.50 dB from the set's total squared error; 31,949 blocks listed | `make quality` |
| palette blocks within 10 % of SciPy kmeans2 from the same centroids and iteration count | at least 95 % | 99.91 % for the last 8.4 centroids at 3 iterations (99.85 % at 1); 91.84 % for the rounded 8-bit palette (missed) | `make quality` |
| every word and decoded pixel bit-exact to the model | all | all 89 top-level cases on six builds, one of them a full 2560x1600 frame | `make test` |
| each window block written exactly once per frame in raster order | all | all cases (write checker) | `make test` |
| no block misses its latency bound | all | all cases (write latency monitor and block checker) | `make test` |
| the five named cases (one color, two converging centroids, window rewritten mid-frame, short final block row, reset while a write is pending) | pass | `one_color`, `centroids_converge`, `window_mid_frame`, `odd_height`, `reset_write_pending` pass | `make test` |
| PIXELS_PER_CLK 2 and 4, LLOYD_ITERS 1 to 4, MAX_WIDTH 720 to 2560 | tested | six builds cover every value | `make test` |
| lint and elaboration of the default build | clean | Verible format, Verilator `-Wall` and slang `-Wextra` clean; no latch, loop, undriven or multiply driven net | `make lint`, `make elab` |
| RTL line and branch coverage, test plan cover points | 90 %, all | 99.4 % of lines, 97.8 % of branches, 64 of 64 cover points | `make coverage` |
| formal proofs, and the same properties as SVA in Verilator | all pass | 7 of 7 unbounded (abc pdr) with every cover reached, 3 of 3 SVA seeds | `make formal` |
| planted faults | 30, at most 2 waived | 29 killed, 1 waived (m12) | `make mutants-ci` |
| setup slack at 80 MHz after placement, slow corner | 0 or more | -1.568 ns on 13 endpoints of the predictive residual chain, -7.591 ns total (missed) | `make place` |
| recovery and removal slack after placement | 0 or more | recovery +3.857 ns; no removal check fails | `make place` |
| reset assertion to `mem_req_o` and the other port outputs, maximum and minimum delay | met | met at every port output, worst +2.237 ns at the maximum delay (`irq_o`) and +1.691 ns at the minimum (`out_hsync_o`); +2.717 ns and +2.106 ns to `mem_req_o` | `make place` |
| full design synthesized and timed | done | 706,905 cells (49,235 flip-flops, 6 SRAM macros), 8.69 mm2 | `make synth` |
| every unit routed at 12.5 ns, no DRC, no negative setup or hold slack at both corners | every module | packer, assembler and palette initialization pass, on the RTL before the reset stages and replicated enables; 7 modules (8 runs) not run; 3 modules have no run under 40,000 cells | `make pnr` |
| synthesized netlist from an unknown state, one top-level case, control outputs known after reset | pass | passes `gls_reset_ready`: 10 writes, 20 reads and 56 scan beats bit-exact over two frames, control outputs known for 896 clocks after reset | `make gls` |

The 2080x1235 timing at four pixels per clock takes 8.03 ms per frame on the
80 MHz clock (124.6 Hz), so the scanout case is slightly harder than 120 Hz.
`doc/synthesis.rst` gives the timing and layout figures in full, and
`doc/design_review.rst` names the test or run for every review case.

## Known issues

| item | reason |
|---|---|
| Timing at 80 MHz after placement | The default build misses 80 MHz after placement by 1.568 ns on 13 endpoints, all in the residual chain of the predictive mode (`u_predict.chain_q`), with -7.591 ns of total negative slack. The worst path has 19 logic cells (6.49 ns) and 12 buffers (6.00 ns), and its first net is a `sg13g2_buf_1` with 1.79 ns of output slew. Before this release's replicated enables and reset stages the build failed by 1.078 ns on 88 endpoints in the assembler and the reset tree, which now pass. This is the second measured attempt. `make place` runs no timing repair and no timing-driven placement, and the chain has not been split further in the RTL. |
| Layout not complete | `make pnr` routed the packer, the assembler and the palette initialization with no DRC and no negative setup or hold slack at either corner, with hold repaired to 0.2 ns and, for the assembler, once more after global routing. These runs were on the RTL before the reset stages and replicated enables. Control, arbiter, centroid divider, decoder, both reduced nearest-centroid searches, predictive error and block relay have not been placed and routed with these settings. `gfbc_predict` (110,042 cells), `gfbc_lloyd_stage` (203,720) and `gfbc_palette_final` (99,207) have no parameter that brings them under 40,000 cells, so the predictive chain and the Lloyd and final stages are covered by no run. |
| 8-bit palette error | The rounded 8-bit palette that the decoder shows is within 10 % of kmeans2 on 91.84 % of palette blocks, under the 95 % target. The last 8.4 centroids of the Lloyd stages meet it at 99.91 %. |
| Low-PSNR blocks | The fine noise texture is at 27.8 dB and antialiased text on a flat background at 35.3 to 35.5 dB, and 31,949 blocks of the set are under 30 dB. Every antialiased text block is written in palette mode. `make quality` prints the list. |
| Waived planted fault | Row m12 is equivalent in the integrated design by argument, not proved with eqy. `make mutants`, which also runs waived rows, ends with that one failure. |
| Gate-level run | `make gls` runs the synthesis netlist, not a routed one, at zero delay. Only one write meets a clock of ready low besides the write held for the reset, because the encoder latency sets which writes do. |
| Port input loads | The write FIFO push enable drives 69 loads, and `mem_rsp_i.ready`, a port input with 3.75 ns of input delay, reaches 321 flops in the arbiter. Neither is on a failing path after placement. |
| Reset stages merged in synthesis | The seven reset stage flops are identical and carry no `keep` attribute, so Yosys merges them into one. The placed netlist clears every unit from one buffer tree, which meets recovery with 3.857 ns of slack and removal with none failing, but the RTL's one tree per unit is not what is built. |
| Row cache proof scope | The `decoder_cache` proof takes the decoder's handover and release decisions as given, so faults in them (a complete row counted incomplete, a bank released one line or one clock early) pass it. Applied to copies, the decoder testbench and the cases `odd_height`, `one_color` and `one_beat_lines` catch all three. |
| Reset stage in the unit testbenches | A reset stage that powers up at 0 in simulation clears its unit only at the first clock edge, because the simulator sees no falling edge, where silicon clears on the level. The top-level testbench holds every stage output high for the first half nanosecond so that the fall clears the unit. The unit testbenches do not, and start their checks after that edge. |
| Conditions no case shows | Frame counters wrapping, UNDERRUNS saturating, FIFO depths other than 16 at the top level (the arbiter testbench runs 4, 8 and 16), scan lines longer than 4095 beats and lines of another length inside a frame are not run. `doc/test_plan.rst` lists them under Gaps. |
| Testbench limits | `gen_case.py` accepts some cases that the testbench cannot run: a reset with a write pending when a frame's only writes are in its last block row and the front porch is one line (the pending check gives up too early), an uncommitted frame after a reset (the scan runs at the reset size past the watchdog), a reset of every port in a frame with the input disabled, and the image kinds `gradient_stops`, `text_aa` and `ui_cards`, which only the quality set uses. |

## Reprojection engine

`gfbc_reproject` is the first companion block, usable alone. It sits on the
scanout path between a source of panel-timed pixels (the codec's decoder or
any other) and the TCON, and redraws each frame just before it reaches the
panel. Every output pixel and colour channel is sampled bilinearly at a
source position given by a lens mesh (one offset pair a vertex and channel,
a vertex every 32 pixels, which corrects distortion and lateral chromatic
aberration) and a 3x3 pose homography that the host writes late. The output
is the input timing replayed line by line, LineDelay = R + 2 lines and 64
clocks later, where the reach R is ring lines / 2 - 2.

```
 video in --> timing: line tracking, GEOMETRY, line descriptors --------------------> replayed syncs ---> video out
 DE HS VS        |                                                                                        DE HS VS
 PPC pixels      +--> ring: word assembly, write buffers, 3 planes x 4 row banks (SRAM)                    PPC pixels
                                    | reads                                                                   ^
                                    v                                                                         |
 APB --> control --> transform (vertices, reciprocal) --> coord (interpolation, classes) --> fetch (row slots) --> filter
            |            ^                                                                      blend, fill, RANGE,
            +--> mesh: vertex table (SRAM)                                                      WINDOW, LATE
```

Features:

- Lens offsets per vertex and channel in an SRAM table that reset keeps,
  written through APB while the engine is disabled.
- The committed pose applied at the vertices, one vertex and channel a
  clock, by multiply-adds in carry-save form and a pipelined reciprocal (seed
  table and two Newton steps, no divider), and interpolated for each pixel.
- A line ring of three channel planes of four row banks, with a write buffer
  per channel, window fetches ahead of writes, and a forced write when a
  buffer is one short of full, so no input word is ever dropped.
- Four row slots of two words per channel, filled 16 clocks ahead of the
  filter, a bilinear blend with edge repeat, and the fill colour outside the
  frame, out of reach (RANGE), outside the window (WINDOW) or late (LATE).
- Atomic COMMIT of the nine pose coefficients, frame and band commit modes,
  width and height carried with the frame, status, counters and an
  interrupt.
- Output timing that replays each input line, so a 120 Hz timing paced on
  the 80 MHz clock with lines of 539 and 540 clocks passes unchanged.

The interface, the fixed-point arithmetic and the schedule proofs are in
[doc/reproject.rst](doc/reproject.rst), the units in
[doc/reproject_units.rst](doc/reproject_units.rst), and the register header
is `sw/gfbc_reproject_regs.h`. `gfbc_reproject` has one value parameter,
`Cfg` of type `gfbc_reproject_pkg::gfbc_reproject_cfg_t`.

| field | default | run at the top level |
|---|---|---|
| pixels_per_clk | 4 | 2, 4 |
| max_width | 1920 | 720, 1920, 2560 |
| max_height | 1200 | 1200, 1600 |
| ring_lines | 32 | 16, 32, 64 |
