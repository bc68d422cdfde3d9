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
The default build is the one shipped. The testbench runs six builds.

| field | default | run at the top level |
|---|---|---|
| pixels_per_clk | 4 | 2, 4 |
| lloyd_iters | 3 | 1, 2, 3, 4 |
| max_width | 1920 | 720, 1920, 2560 |
| max_height | 1200 | 1200, 1600 |
| write_fifo_depth | 16 (4, 8 or 16) | 16 (4 and 16 in the arbiter testbench) |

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
make lint elab test formal mutants-ci coverage
```

and `.ci/run` runs exactly these targets after `make python`.

| target | what it does |
|---|---|
| `make lint` | Verible's format check on every RTL file, then Verilator `-Wall` and slang `-Wextra` on `gfbc_top` at the default build |
| `make elab` | Yosys reads the whole design and fails on a latch, a loop, an undriven or multiply driven net |
| `make test` | the model's self-test, the palette, arbiter and decoder testbenches, every top-level case in `dv/tests/cases` on six builds, the register header check and the quality measurements, from random initial state with assertions on |
| `make formal` | SymbiYosys proofs of the write FIFO, the arbiter's ordering, drop rule and progress bounds and the decoder's row cache ownership, and the same properties as SVA in Verilator |
| `make mutants-ci` | the planted faults of `dv/mutants/mutants.tsv` that run in CI, each against its test |
| `make case-<name>` | one top-level case |
| `make coverage` | line, branch and cover-point coverage of the top-level cases |
| `make quality` | mean PSNR and palette error over the generated image set |
| `make synth` | Yosys synthesis of the default build onto IHP SG13G2 and unplaced timing at the slow corner (not run in CI) |
| `make place` | placement of the `make synth` netlist and its timing at the slow corner (not run in CI) |
| `make gls` | the `make synth` netlist in Icarus from an unknown state, through two small frames with ready low one clock in eight and a reset in traffic (not run in CI) |
| `make pnr` | each unit placed and routed alone, checked at the slow and fast corners (not run in CI) |

`JOBS` sets the parallel jobs. It defaults to one a core and at most one for
each 1.5 GB of free memory.

## Measured results

| figure | target | measured | make target |
|---|---|---|---|
| write latency at LLOYD_ITERS 3 | at most 64 clocks | 60 (worst block) | `make test` |
| write latency at 1, 2, 3, 4 iterations | at most 16 more per iteration | 34, 47, 60, 73, 13 per iteration | `make test` |
| scanout underruns, 1920x1200, 2080x1235 timing, concurrent writes, ready withheld one clock in eight | 0 | 0, two whole frames bit-exact | `make case-scan_120hz` |
| mean PSNR over the generated set of 22 images | at least 38 dB | 52.85 dB with lossless images counted as 100 dB, 45.41 dB over the 19 lossy images alone, 40.50 dB from the set's total squared error | `make quality` |
| palette blocks whose last 8.4 centroids are within 10 % of SciPy kmeans2 | at least 95 % | 99.91 % at 3 iterations (99.85 % at 1); 91.84 % for the rounded 8-bit palette | `make quality` |
| words and scanned pixels bit-exact to the model | all | all 74 top-level cases on six builds, one of them a full 2560x1600 frame | `make test` |
| formal proofs, and the same properties as SVA in Verilator | all pass | 7 of 7 unbounded (abc pdr) with every cover reached, 3 of 3 SVA seeds | `make formal` |
| planted faults killed | 30, at most 2 waived | 29 killed, 1 waived | `make mutants-ci`, `make mutants` |
| RTL line and branch coverage, cover points | 90 %, all | 99.4 % of lines, 97.8 % of branches, 60 of 60 cover points | `make coverage` |
| cells, default build | | 705,736 (49,096 flip-flops, 6 SRAM macros), 8.69 mm2 | `make synth` |
| worst setup slack at 80 MHz after placement, slow corner | 0 or more | not measured on this release (`make place` had not finished), -1.078 ns on 88 endpoints before it | `make place` |
| gate-level netlist from an unknown state, ready low one clock in eight, reset in traffic | control outputs known, frames bit-exact | known for 896 clocks after reset, 10 writes, 20 reads and 56 scan beats bit-exact over two frames | `make gls` |
| units routed with no DRC and no negative slack at both corners | every module | packer, assembler and palette initialization pass, on the RTL before this release's reset and enable changes; 8 modules not yet run, 3 with no run under 40,000 cells | `make pnr` |

The 2080x1235 timing at four pixels per clock takes 8.03 ms per frame on the
80 MHz clock (124.6 Hz), so the scanout case is slightly harder than 120 Hz.
`doc/synthesis.rst` gives the timing and layout figures in full.

## Known issues

| item | reason |
|---|---|
| Timing at 80 MHz not shown to close | The placed timing of this release is not measured: `make place` on its netlist had not finished global placement and `repair_design` when these figures were taken. Before this release the default build failed by 1.078 ns on 88 endpoints, all load-limited. Every such enable is now replicated in flops and the reset trees start at reset stages, but no placement of that RTL has been timed. |
| Reset assertion to the port flops | `rst_ni` now clears only the reset stages and the port flops, and `syn/place.tcl` times it to each port output, but that check has not been run on a placed netlist of this release. Before it, the path to `mem_req_o` failed by 1.980 ns. |
| Layout not complete | `make pnr` routed the packer, the assembler and the palette initialization with no DRC and no negative setup or hold slack at either corner, with hold repaired to 0.2 ns and, for the assembler, once more after global routing. These runs were on the RTL before this release's reset stages and replicated enables. Control, arbiter, centroid divider, decoder, both reduced nearest-centroid searches, predictive error and block relay have not been placed and routed with these settings. `gfbc_predict` (110,042 cells), `gfbc_lloyd_stage` (203,720) and `gfbc_palette_final` (99,207) have no parameter that brings them under 40,000 cells, so the predictive chain and the Lloyd and final stages are covered by no run. |
| Low-PSNR blocks | The fine noise texture is at 27.8 dB and antialiased text on a flat background at 35.3 to 35.5 dB, and 31,949 blocks of the set are under 30 dB. Every antialiased text block is written in palette mode. `make quality` prints the list. |
| 8-bit palette error | The rounded 8-bit palette is within 10 % of kmeans2 on 91.84 % of palette blocks. The target is stated for the last 8.4 centroids, which meet it at 99.91 %. |
| Waived planted fault | Row m12 is equivalent in the integrated design by argument, not proved with eqy. |
| Gate-level run | `make gls` runs the synthesis netlist, not a routed one, at zero delay. Only one write meets a clock of ready low besides the write held for the reset, because the encoder latency sets which writes do. |
| Write FIFO push enable | The push enable drives 69 loads, a few more than the 64 of the other replicated enables. It comes from flops early in the clock. |
| Reset stage in simulation | A unit whose reset stage powers up at 0 in simulation is cleared only at the first clock edge, because the simulator sees no falling edge on the stage output, where silicon clears on the level. The unit testbenches start their checks after that edge. |
| Row cache proof scope | The `decoder_cache` proof takes the decoder's handover and release decisions as given. A planted fault that treats a complete row as incomplete breaks no ownership property, and it was not run against the tests. |
