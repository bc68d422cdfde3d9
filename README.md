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
| mean PSNR over the generated set | at least 38 dB | 66.5 dB with lossless images counted as 100 dB, 49.7 dB over the lossy images alone, 42.0 dB from the set's total squared error | `make quality` |
| palette blocks whose last 8.4 centroids are within 10 % of SciPy kmeans2 | at least 95 % | 99.98 % at 3 iterations (99.87 % at 1); 94.55 % for the rounded 8-bit palette | `make quality` |
| words and scanned pixels bit-exact to the model | all | all 66 top-level cases on six builds, one of them a full 2560x1600 frame | `make test` |
| formal proofs | all pass | 4 of 4, unbounded (abc pdr) | `make formal` |
| planted faults killed | 30, at most 2 waived | 28 killed, 2 waived | `make mutants` |
| RTL line and branch coverage, cover points | 90 %, all | 99.4 % of lines, 97.9 % of branches, 56 of 56 cover points | `make coverage` |
| cells, default build | | 837,907 (51,550 flip-flops, 6 SRAM macros) | `make synth` |
| worst setup slack at 80 MHz, slow corner | 0 or more | -1.078 ns after placement and `repair_design`, 88 failing endpoints, all load-limited | `make place` |
| gate-level netlist from an unknown state | control outputs known, frame bit-exact | known from reset on, 8 writes and 21 scan beats bit-exact | `make gls` |
| units routed with no DRC and no negative slack | every unit | 4 units routed with no DRC and positive setup, all 4 fail hold by up to 0.214 ns | `make pnr` |

The 2080x1235 timing at four pixels per clock takes 8.03 ms per frame on the
80 MHz clock (124.6 Hz), so the scanout case is slightly harder than 120 Hz.
`doc/synthesis.rst` gives the timing and layout figures in full.

## Known issues

| item | reason |
|---|---|
| Timing at 80 MHz is not shown to close | After placement the default build fails by 1.078 ns on 88 endpoints, on the load enables of the assembler's holding register and lane registers and on the reset recovery of eight palette flops. Each path is a chain of `sg13g2_buf_1` cells from `repair_design`. The flow's timing repair after clock tree synthesis has not been run on the full design, and no RTL change has been made for these paths. |
| Reset assertion to the memory port | rst_ni falling reaches `mem_req_o` through 5.9 ns of the placed reset buffer tree and fails the port's 3.75 ns input and output budgets by 1.980 ns. A shallower reset tree or a smaller input delay for rst_ni is needed. |
| Layout not complete | `make pnr` routes the packer, control, assembler and arbiter with no DRC and positive setup, but all four fail hold at the fast corner by up to 0.214 ns, mostly at SRAM data pins and unit ports. The other units were stopped in detailed routing, the predictive chain and the Lloyd and final stages are not covered by a unit under 40,000 cells, and the whole list has not been run on the current RTL. |
| Fine noise texture under 30 dB | The generated set's fine noise image is at 27.8 dB, and 16,443 blocks of the set are under 30 dB. `make quality` prints them. |
| 8-bit palette error | The rounded 8-bit palette is within 10 % of kmeans2 on 94.55 % of palette blocks. The target is stated for the last 8.4 centroids, which meet it. |
| Waived planted faults | Rows m12 and m29 are equivalent in the integrated design by argument, not proved with eqy. |
| Gate-level run | `make gls` runs at zero delay on the synthesis netlist with ready always high, one frame and no reset under traffic. |
| Case generator limits | `dv/model/gen_case.py` does not reject every impossible case. A frame smaller than the active size without a commit, a register write placed after a frame with no input lines, and a free-running lag longer than a frame end in an exception or the watchdog rather than a plain rejection. |
