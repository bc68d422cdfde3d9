# Goanna-FBC

Goanna-FBC is a fixed 3:1 frame-buffer compression codec for display driver
ICs. It packs every 8x2 block of RGB888 into one 128-bit word, choosing per
block between a four-colour k-means palette and a predictive DPCM mode, keeps
the words in a single-port frame memory, and decodes them for scanout. Input
and output run at four pixels per clock (two in the alternative build) on one
80 MHz clock.

The repository also holds the first companion block, the reprojection engine
(`gfbc_reproject`), which corrects head pose and lens distortion on the
scanout path and is usable alone. It is described at the end of this file.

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
SymbiYosys 0.68 with Yices 2.7.0, verible-verilog-syntax and
verible-verilog-format (development line of 2026-06-09), GNU Make 4.4, gcc and g++ 12.4, and Python 3.11 with NumPy 2.4.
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
| `make lint` | Verible's parser and format check on every RTL file, then Verilator `-Wall` and slang `-Wextra` on `gfbc_top` and `gfbc_reproject` at their default builds |
| `make elab` | Yosys reads each top and fails on a latch, a loop, an undriven or multiply driven net |
| `make test` | for the codec the model's self-test, the palette, arbiter and decoder testbenches, every top-level case in `dv/tests/cases` on eight builds, the register header check and the quality measurements; for the reprojection engine the model's self-test, every case in `dv/tests/cases/reproject` on four builds, the ring and fetch testbench and the register header check; all from random initial state with assertions on |
| `make formal` | SymbiYosys proofs of the codec (write FIFO, the arbiter's ordering, drop rule and progress bounds, the decoder's row cache ownership) and of the reprojection engine (pose commit, coefficients of a vertex row, ring write buffers, fetch read order, window and slot presence), and the same properties as SVA in Verilator |
| `make mutants-ci` | the planted faults of `dv/mutants/mutants.tsv` (codec) and `dv/mutants/reproject.tsv` (reprojection engine) that run in CI, each against its test |
| `make case-<name>`, `make case-rp-<name>` | one top-level case of the codec or of the reprojection engine |
| `make coverage` | line, branch and cover-point coverage of the top-level cases, reported for each block on its own lines |
| `make selftest` | the model's self-test alone |
| `make quality` | mean PSNR and palette error over the generated image set |
| `make synth` | Yosys synthesis of the default builds of the codec and the reprojection engine onto IHP SG13G2, side by side, and unplaced timing at the slow corner; `SYN_TOP=gfbc_top` or `SYN_TOP=gfbc_reproject` for one of them, `SYNTH_HIERARCHICAL=1` to keep the units apart (not run in CI) |
| `make place` | placement of the `make synth` netlist and its timing at the slow corner (not run in CI) |
| `make gls` | the `make synth` netlist in Icarus from an unknown state, through two small frames with ready low one clock in eight and a reset in traffic; `SYN_TOP=gfbc_reproject` runs the engine's netlist through two frames with a vertex table, a pose COMMIT and a reset in mid-frame (not run in CI) |
| `make pnr` | each unit of both blocks placed and routed alone, checked at the slow and fast corners (not run in CI) |

The top-level cases run once for both `test` and `coverage`. Their
testbenches are built with Verilator's line, branch and cover-point counters,
and a passed case leaves its coverage file beside its verdict in
`build/cases/<name>` (`build/reproject/cases/<name>` for the engine).
`make coverage` merges these files for each block. It runs again only
the cases whose verdict is missing or older than the case, the model or the
binary, and a passed case whose coverage file is missing, so it also works
without a `make test` before it. A case that failed is not counted and fails
the target. In `make check`, coverage starts when the cases of `test` have
ended.

`JOBS` sets the parallel jobs. It defaults to one a core and at most one for
each 1.5 GB of free memory.

## Codec release 1.1

Release 1.1 of the codec runs the predictive chain one DPCM step a clock,
splits the Lloyd and final stages into sub-modules that are placed and routed
alone, keeps a reset tree for every unit, registers the decoder's row
handover and release conditions a clock ahead, keeps `mem_rsp_i.ready` to a
select in the arbiter, and shares one set of case runs between test and
coverage in CI. The table puts each of the requirements' targets beside the
figure measured on this release and the make target that measured it, and
the CI row gives the current commit. The synthesis and routed unit rows give
the current RTL, in which the logic of `gfbc_predict` and `gfbc_palette` sits
in sub-modules, and the placement and gate-level rows were not run again on
it. Four targets are missed, the 8-bit
palette figure, 80 MHz after placement, the routed unit list and the CI time,
and each is listed under known issues.

| requirement | target | measured | make target |
|---|---|---|---|
| write latency at LLOYD_ITERS 3, from a block's last pixel to its word accepted, ready held | at most 64 clocks | 60 (worst block) | `make test` (`latency_i3`) |
| write latency added per Lloyd iteration | at most 16 | 13 (34, 47, 60 and 73 clocks at 1 to 4 iterations) | `make test` (`latency-per-iteration`) |
| scanout underruns at 1920x1200 in 2080x1235 timing, full-frame writes running, ready withheld one clock in eight | 0 | 0 over two whole frames, bit-exact | `make case-scan_120hz` |
| mean PSNR over the generated set of 22 images, blocks under 30 dB listed | at least 38 dB | 52.85 dB with lossless images counted as 100 dB, 45.41 dB over the 19 lossy images alone, 40.50 dB from the set's total squared error; 31,949 blocks listed | `make quality` |
| palette blocks within 10 % of SciPy kmeans2 from the same centroids and iteration count | at least 95 % | 99.91 % for the last 8.4 centroids at 3 iterations (99.85 % at 1); 91.84 % for the rounded 8-bit palette (missed) | `make quality` |
| every word and decoded pixel bit-exact to the model | all | all 104 top-level cases on eight builds, one of them a full 2560x1600 frame | `make test` |
| each window block written exactly once per frame in raster order | all | all cases (write checker) | `make test` |
| no block misses its latency bound | all | all cases (write latency monitor and block checker) | `make test` |
| the five named cases (one color, two converging centroids, window rewritten mid-frame, short final block row, reset while a write is pending) | pass | `one_color`, `centroids_converge`, `window_mid_frame`, `odd_height`, `reset_write_pending` pass | `make test` |
| PIXELS_PER_CLK 2 and 4, LLOYD_ITERS 1 to 4, MAX_WIDTH 720 to 2560 | tested | eight builds cover every value, and write FIFO depths 4, 8 and 16 | `make test` |
| lint and elaboration of the default build | clean | Verible parse and format, Verilator `-Wall` and slang `-Wextra` clean; no latch, loop, undriven or multiply driven net | `make lint`, `make elab` |
| RTL line and branch coverage, test plan cover points | 90 %, all | 99.5 % of lines, 98.3 % of branches, 64 of 64 cover points | `make coverage` |
| formal proofs, and the same properties as SVA in Verilator | all pass | 7 of 7 unbounded (abc pdr) with every cover reached, 16 of 16 SVA seeds | `make formal` |
| planted faults | 30, at most 2 waived | 29 killed, 1 waived (m12) | `make mutants-ci` |
| setup slack at 80 MHz after placement, slow corner | 0 or more | -1.641 ns on 9 endpoints, -4.787 ns total (missed) | `make place` |
| recovery and removal slack after placement | 0 or more | recovery +5.177 ns; no removal check fails | `make place` |
| reset assertion to `mem_req_o` and the other port outputs, maximum and minimum delay | met | met at every output, worst +1.298 ns at the maximum delay (`irq_o`) and +2.243 ns at the minimum (`out_de_o`), +2.337 ns and +2.438 ns to `mem_req_o` | `make place` |
| full design synthesized and timed | done | 714,326 cells (49,526 flip-flops, 6 SRAM macros), 8.75 mm2 on the current RTL (719,095 cells at the release) | `make synth` |
| every logic path in a unit routed at 12.5 ns, no DRC, no negative setup or hold slack at both corners | every module | 25 of the 32 runs of both blocks pass; the decoder, the assembler, the palette beat line and four engine units fail or did not finish (missed) | `make pnr` |
| synthesized netlist from an unknown state, one top-level case, control outputs known after reset | pass | passes `gls_reset_ready`: 10 writes, 20 reads and 56 scan beats bit-exact over two frames, control outputs known for 896 clocks after reset, on the release netlist (not run again after the glue of the palette and predictive mode moved into sub-modules) | `make gls` |
| `.ci/run` on a clean clone with an empty HOME | at most 20 minutes on 8 cores, within 120 on 2 | passes on a clean clone with an empty HOME, 786 checks, in 1,900 s (31.7 minutes) on 8 cores with nothing else running, 231 minutes of CPU (missed); on the same machine the release 1.1 commit took 1,756 s; 5,596 s (93 minutes) with `taskset -c 0,1` and two jobs, all on the commit before the units were split; on the current RTL it passes with 786 checks in 4,642 s on 8 cores shared with up to ten layout runs, not timed alone | `.ci/run` |

The 2080x1235 timing at four pixels per clock takes 8.03 ms per frame on the
80 MHz clock (124.6 Hz), so the scanout case is slightly harder than 120 Hz.
`doc/synthesis.rst` gives the timing and layout figures in full, and
`doc/design_review.rst` names the test or run for every review case.

## Known issues

| item | reason |
|---|---|
| Timing at 80 MHz after placement | The default build misses 80 MHz after placement by 1.641 ns on 9 endpoints, -4.787 ns in total. 4 are the top bits of the half-block error in `gfbc_palette_result` behind `second_pair_q` of the final nearest-centroid search, 24 logic cells and 3 buffers across the two sub-modules of the final stage, which need a second clock for the error sum. 5 are `block_o` of the assembler behind a line buffer macro read (6.50 ns access) and 9 wire buffers, which need the macro output registered beside the macro. This is the second placement measured since release 1.0 (-1.087 ns on 35 endpoints of the decoder and arbiter, fixed in this release) and the fourth in all. `make place` runs no timing repair and no timing-driven placement. |
| Layout not complete | `make pnr` lays out every module with logic in both blocks, 32 runs, and fails. 25 pass with no DRC and no negative setup or hold slack at either corner. Up to Metal5 the decoder stopped three times in the global router (GRT-0183, heap underflow in 3D maze routing, on a net that had to cross a macro). Routed up to TopMetal1 and TopMetal2 it passes global routing, and both runs were still in detailed routing (18 and 4,233 violations) when the session's runs were stopped, as was the assembler up to TopMetal2 (1,530). The palette's beat line has 9,362 ports and ends global routing congested (GRT-0232) on a 2,400 um die. `doc/synthesis.rst` gives each run and which ones were taken at release 1.1. |
| Paths between units | A unit run times the paths inside its module and treats its ports against the port budgets, so a path from one module to another is timed in two halves and never whole by a routed run. Across the codec these paths are timed by `make place`, and one of them fails there (above). Across the engine they are not timed after placement, and the interrupt has logic on both sides of the boundary between the control unit and `gfbc_reproject_ports`. |
| 8-bit palette error | The rounded 8-bit palette that the decoder shows is within 10 % of kmeans2 on 91.84 % of palette blocks, under the 95 % target. The last 8.4 centroids of the Lloyd stages meet it at 99.91 %. |
| Low-PSNR blocks | The fine noise texture is at 27.8 dB and antialiased text on a flat background at 35.3 to 35.5 dB, and 31,949 blocks of the set are under 30 dB. Every antialiased text block is written in palette mode. `make quality` prints the list. |
| Waived planted fault | Row m12 is equivalent in the integrated design by argument, not proved with eqy. `make mutants`, which also runs waived rows, ends with that one failure. |
| Merged flop copies | Yosys merges copies of a flop that are bits of one register or of an unpacked array in one process, even with `keep`. The copies of the reprojection engine were split into processes of their own for that reason. The codec's copies were not surveyed for it. |
| Gate-level run | `make gls` runs the synthesis netlist, not a routed one, at zero delay. Only one write meets a clock of ready low besides the write held for the reset, because the encoder latency sets which writes do. |
| Row cache proof scope | The `decoder_cache` proof takes the decoder's handover and release decisions as given, so faults in them (a complete row counted incomplete, a bank released one line or one clock early) pass it. Applied to copies, the decoder testbench and the cases `odd_height`, `one_color` and `one_beat_lines` catch all three. |
| Reset stage in the unit testbenches | A reset stage that powers up at 0 in simulation clears its unit only at the first clock edge, because the simulator sees no falling edge, where silicon clears on the level. The top-level testbench holds every stage output high for the first half nanosecond so that the fall clears the unit. The unit testbenches do not, and start their checks after that edge. |
| Conditions no case shows | The frame counters are shown past 16 bits but not wrapping at 32 bits, which takes 2^32 frames. A scan VSYNC in the middle of a row fetch with reads of the old row still to come, and read data in the clock of an underrun handover, are not aimed at by any case. `doc/test_plan.rst` lists them under Gaps. |
| CI time | `.ci/run` took 1,900 s on 8 cores on the commit before the units were split, over the 20-minute target, and was not timed alone on the current RTL. The release 1.1 commit takes 1,756 s on the same machine on the same day, against 729 s at its release, so most of the miss is not from the 29 checks added since, which add 144 s. On 2 cores (`taskset -c 0,1`, two jobs) it passes in 5,596 s (93 minutes), inside the 120-minute limit with 27 minutes to spare. |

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

### Reprojection engine figures

The block is built and tested at the top level on every unit, with formal
proofs, coverage, planted faults and a gate-level run. Its units are laid
out one at a time, and 13 of their 17 runs pass (see below). Each figure
names the make target that measured it.

| target | required | measured | make target |
|---|---|---|---|
| PIXELS_PER_CLK pixels a clock in and out, no backpressure, full 1920x1200 frames at the geometry limits in 2080x1235 timing (520-clock lines) and in 120 Hz timing (539- and 540-clock lines), no LATE, every pixel bit-exact | pass | both pass, 2,304,000 pixels each, no status bit set | `make case-rp-full_1920_2080x1235`, `make case-rp-full_1920_120hz` |
| output timing equal to the input timing replayed LineDelay lines and 64 clocks later | every clock | checked every clock of every case | `make test-reproject` |
| every source coordinate within 1/16 pixel of a double-precision evaluation of the same offsets and coefficients | at most 0.0625 pixel | 0.0184 pixel, the largest over 139 enabled frames of 58 cases | `make test-reproject` (model self-test) |
| every output pixel bit-exact to the model | all cases | 58 of 58 cases on four builds | `make test-reproject` |
| no forced ring write in an output frame within the geometry limits | never | none in any case, checked every clock by the testbench's monitor; `forced_write_recovery` forces writes past the limits and is exact in the frames after | `make test-reproject` |
| bank load at the geometry limits | at most 0.875 of the clocks | 0.875, proved in the specification (Schedule proofs) | (proof) |
| builds: PIXELS_PER_CLK 2 and 4, ring lines 16, 32 and 64, widths 720, 1920 and 2560, heights up to 1600 | tested | four builds cover every value | `make test-reproject` |
| line ring and window fetch alone, within and past the limits | pass | 10 of 10 runs on five builds, ring 64 at width 2560 with 1920-pixel frames included, no forced write and no LATE within the limits | `make test-ring-fetch` |
| formal proofs, and the same properties as SVA in Verilator | all pass | 6 of 6 unbounded (abc pdr) with every cover reached, 16 of 16 SVA seeds; ring ownership not proved (see below) | `make formal` |
| RTL line and branch coverage, test plan cover points | 90 %, all | 99.2 % of lines, 98.1 % of branches, 62 of 62 cover points | `make coverage` |
| planted faults | 30, at most 2 waived | 29 killed and run in CI, 1 waived with an eqy proof (r03) | `make mutants-ci` |
| synthesized netlist from an unknown state, control outputs known after reset | pass | passes `gls_commit_reset`: 29 output lines bit-exact with a vertex table, a pose COMMIT and a reset in mid-frame, control outputs known in every clock from the fall of reset, on the netlist before the transform, coordinate and filter units were split (not run again) | `make gls SYN_TOP=gfbc_reproject` |
| every logic path in a unit routed at 12.5 ns, no DRC, no negative setup or hold slack at both corners | every module | 13 of 17 runs pass; the ring, the transformed-row store, the fetch channel and the filter lane fail or did not finish (missed) | `make pnr` |
| default build synthesized, cells and flip-flops of every unit | done | 516,671 cells, 42,513 flip-flops, 40 SRAM macros, 14.13 mm2 (528,277 cells and 46,540 flip-flops at the first synthesis); every unit in `doc/synthesis.rst` | `make synth` |

### Reprojection engine known issues

| item | reason |
|---|---|
| Placement and routed units | The engine has not been placed whole. Of its 17 unit runs, 13 pass. The line ring ends global routing with overflow over its 24 macros (4,609 up to Metal5, 156 up to TopMetal2), the transformed-row store with overflow of 6 at a density of 0.60, the fetch channel had 50,600 detailed routing violations after its first pass, and the filter lane (4,721) and the store at 0.30 (1,768) were still in detailed routing when the runs were stopped. |
| Frame start load | `frame_start` of the timing unit drives 255 loads in the control unit. Copies need a wider port on the control unit, whose formal harnesses connect that port. Every other flop of the engine drives at most 64 loads, reset stages and SRAM buses aside (Yosys, flattened). |
| Ring ownership proof | No SymbiYosys proof covers ring ownership or the schedule (read deadlines, read after write), because they hold only through the timing unit's replay and the bank budget of the geometry limits, and the shortest trace to a drawn line is over 500 clocks. The ring's ownership assertions check them in every case. The slot proof assumes that each slot update takes the word its own read returned, which `tb_formal_rp` and the cases check every clock. |
| LATE outside the limits | The model does not predict LATE, so a frame with a line past the geometry limits is checked for its timing, RANGE, WINDOW and counters but not for its pixels. |
| Ownership checks after a late row count | A frame with no or one blank line before VSYNC has its row count checked at the next VSYNC edge, so its geometry error marks the next frame, and the ring and transform ownership assertions are off for that frame although it keeps the rules. GEOMETRY itself comes within the bound of the specification. The rules-kept flag of the transform starts is also low in the first clock after reset with no error marked. |
| Coverage of the arithmetic package | Verilator gives `gfbc_reproject_arith_pkg.sv` no coverage points, so its functions are not in the coverage figures. Lines with a `return` inside an `if` or `case` item are never counted by Verilator 5.052. |
| Conditions no case shows | The shortest vertical blanking is run at widths up to 832 at PPC 4 only, line offsets of 8191 and more and RANGE_COUNT at 0xFFFFFFFF are not reached, and only one case runs four-state, at gate level. `doc/test_plan.rst` lists these under Gaps. |
