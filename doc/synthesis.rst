Synthesis and timing
====================

The default build of ``gfbc_top`` is synthesized with the stock
OpenROAD-flow-scripts flow for IHP SG13G2 from ``syn/config.mk`` and timed
with OpenSTA at the slow corner (1.08 V, 125 C) against ``syn/constraints.sdc``
at 12.5 ns (80 MHz). ``make synth BUILD=<folder>`` runs both steps for the
codec and for the reprojection engine side by side, in ``<folder>/synth`` and
``<folder>/synth-gfbc_reproject``, and writes each timing report to
``sta.log`` in its folder. ``SYN_TOP`` picks one of the two.
``make place`` takes that netlist through floorplan, macro placement, global
placement and the resizer's ``repair_design`` and times the placed design with
``syn/place.tcl``. ``make pnr`` places and routes the units of both blocks one at a time.
``make gls`` runs the synthesized netlist in Icarus (see ``dv/gls``).

Flow settings
-------------

Yosys reads the design through its slang front end with ``SYNTHESIS``
defined, so the assertions are left out. Arrays above 4,096 bits go through
``gfbc_ram_sp`` onto the SRAM macros, which enter synthesis as black boxes
with their Liberty views from the PDK's ``sg13g2_sram`` library. ABC maps
the logic with the flow's speed script at the typical corner.

Every input, ``rst_ni`` included, has 3.75 ns of maximum and 0.5 ns of minimum
input delay, and every output 3.75 ns and -0.25 ns of output delay. The clock
uncertainty is 0.2 ns. ``rst_ni`` is timed as a data input because both its
edges are launched from a flop on ``clk_i``. None of these values changed in
this release.

``rst_ni`` reaches only the reset stage of each of the seven units and the
port flops (memory request valid and write, PREADY, the three scan outputs
and ``irq_o``). Every other flop is cleared from its unit's stage, so the
deep reset buffer trees start at a flop and have a whole period for recovery
and removal, and the path from ``rst_ni`` to each port flop's output is short.

Wide register banks take their load enables and selects from flops that are
computed one clock early and copied once for every 32 to 48 flops they load.
The copies carry the ``keep`` attribute so that synthesis does not merge
identical flops. Banks whose contents are marked by a valid bit load in
every clock instead.

``syn/sta.tcl`` times the unplaced netlist with the ``Zero`` wire load table
and with recovery and removal checks off, because ``rst_ni`` and the load
enables of wide register banks are single unbuffered nets at that point. Its
worst slack is set by those nets and tells nothing about logic depth, so the
figures below are taken after placement.

``make place`` removes the ABC buffers in the floorplan step
(``REMOVE_ABC_BUFFERS``) and runs global placement without timing or
routability driving, to keep the run near an hour and a half.
``syn/place.tcl`` estimates wire parasitics from the placement with the
platform's layer values and times with ideal clocks. The reset is buffered at
this point, so its recovery and removal checks are timed. The script then
enables the clear arcs of the flops and times ``rst_ni`` falling through each
port flop to its output, at the maximum and minimum delay.

Results
-------

.. list-table:: Default build, slow corner, 12.5 ns
   :header-rows: 1

   * - figure
     - release 1.1
     - release 1.0
     - measured by
   * - cell instances
     - 719,095
     - 706,905
     - ``make synth``
   * - flip-flops
     - 49,526
     - 49,235
     - ``make synth``
   * - SRAM macros
     - 6 (one 512x64 and one 512x32 for the line buffer, four 256x64 for
       the row cache)
     - 6
     - ``make synth``
   * - cell area before placement
     - 8.80 mm2
     - 8.69 mm2
     - ``make synth``
   * - placed standard cell and macro area, utilization
     - 6.64 mm2, 30 %
     - 6.56 mm2, 30 %
     - ``make place``
   * - worst setup slack after placement
     - -1.641 ns
     - -1.568 ns
     - ``make place``
   * - total negative setup slack after placement
     - -4.787 ns
     - -7.591 ns
     - ``make place``
   * - failing setup endpoints after placement
     - 9 (4 on ``u_palette.u_final.u_result.half_error_q`` behind
       ``u_palette.u_final.u_nearest.second_pair_q``, 5 on
       ``u_assembler.block_o`` behind a line buffer macro read)
     - 13, all on the predictive chain
     - ``make place``
   * - worst recovery slack after placement
     - +5.177 ns
     - +3.857 ns
     - ``make place``
   * - minimum-delay checks failing before clock tree synthesis
     - 216, 184 of them hold at SRAM pins and 32 at data bits of
       ``mem_req_o`` (worst -0.037 ns), none a removal check
     - 27, all hold at SRAM pins
     - ``make place``
   * - reset assertion to the port outputs, worst maximum and minimum
       delay slack
     - +1.298 ns (``irq_o``) and +2.243 ns (``out_de_o``); +2.337 ns and
       +2.438 ns to ``mem_req_o``
     - +2.237 ns (``irq_o``) and +1.691 ns (``out_hsync_o``)
     - ``make place``

The release 1.1 figures were taken on the current RTL. ``make synth`` took
about 25 minutes and ``make place`` 55 minutes on four threads of a machine
shared with simulations and two unit runs. The unplaced timing of
``syn/sta.tcl`` (worst setup slack -1.759 ns with the ``Zero`` wire load) is
set by unbuffered high-fanout nets and is not a figure of merit.

After release 1.1 the logic of ``gfbc_predict`` and ``gfbc_palette`` moved into
``gfbc_predict_result`` and ``gfbc_palette_beats`` so that it is laid out.
``make synth`` on that RTL gives 714,326 cells, 49,526 flip-flops and
8.75 mm2, with the same worst unplaced setup slack of -1.759 ns. ``make place``
and ``make gls`` were not run again after that change.

Two placements were measured since release 1.0. The first, after the
predictive chain was rebuilt one DPCM step a clock, left that chain with no
failing endpoint and missed by -1.087 ns on 35 endpoints in the decoder row
cache behind the line counter and on the arbiter's fetch slots behind
``mem_rsp_i.ready``. The decoder now registers its row handover and release
conditions a clock ahead, the arbiter advances its slots a clock after a
read is loaded so that ready only selects, and ``mem_req_o`` valid and write
come from port flops that drive nothing else. None of those paths fails in
the release 1.1 placement, and reset assertion to ``mem_req_o``, which that
placement missed by 0.190 ns, is met by 2.337 ns.

Two paths still fail. The worst runs from ``second_pair_q`` of the final
nearest-centroid search through the selected colour and 24 logic cells
(11.77 ns) and 3 buffers (1.53 ns) to the top bits of the half-block error
in ``gfbc_palette_result``. It crosses from one sub-module of the final stage
into the other, so no unit run times it, and the error sum needs a second
clock in the RTL. The other runs from a data pin of a 512x32 line buffer
macro (6.50 ns access at the slow corner) through 9 wire buffers (3.22 ns),
because the macro is placed far from its reader, into ``block_o`` of the
assembler. It fails by 0.275 ns and needs the macro output registered beside
the macro. Neither was fixed in this release.

The netlist holds six reset stage flops, one for each unit but the predictive
mode. Its result valid drives no logic at the top, because the palette
engine's valid marks the result, so synthesis removes its valid chain and
with it the stage, which then has no load.

``make gls`` passes on this netlist: 10 writes, 20 reads and 56 scan beats
bit-exact over two frames, with the control outputs known for 896 clocks
after reset. It took 42 s to compile and 81 s to run.

Reprojection engine
~~~~~~~~~~~~~~~~~~~

``make synth`` also synthesizes the default build of the reprojection engine (four pixels a clock, 1920x1200, ring of 32 lines) from
``rtl/reproject/reproject_syn.f`` with its own macros and times it with the
same constraints.

.. list-table:: Reprojection engine, default build, slow corner, 12.5 ns
   :header-rows: 1

   * - figure
     - current RTL
     - first synthesis
   * - cell instances
     - 516,671
     - 528,277
   * - flip-flops
     - 42,513
     - 46,540
   * - SRAM macros
     - 40 (24 1024x64 for the ring, 7 1024x32 for the vertex table, 9
       64x64 for the three transformed rows)
     - 40
   * - cell area before placement
     - 14.13 mm2, 7.77 mm2 of it in macros
     - 14.47 mm2
   * - worst setup slack as synthesized, ``Zero`` wire load
     - -10.375 ns, set by unbuffered high-fanout nets (the worst is the
       control unit's reset stage output, 744 loads)
     - -19.883 ns
   * - ``rst_ni`` to the vertex table macros, ``Zero`` wire load
     - +5.971 ns at the maximum delay, +0.498 ns at the minimum
     -

Both columns come from ``make synth``, the current one on the RTL in which
the transform, coordinate and filter units are split into sub-modules. The vertex
table keeps its contents through reset, so a write in the clock in which
``rst_ni`` falls is stopped by ``rst_ni`` itself as data, never by a flop
cleared through its clear arc. The target reports the paths from ``rst_ni``
to the table macros' input pins, which are timed like any other input path.

The first synthesis had 36- to 38-level paths in the transform, the
reciprocal, the coordinates and the filter, a 38-level window decision in the
fetch and a vertex table read that reached the APB port without a register.
These are in carry-save form over several clocks, and a MESH_DATA read takes
one wait state. A survey of that netlist, which took every net with more than 16 loads
as buffered, found its worst register-to-register path at 5.29 ns (14 logic
levels, the reciprocal into the transform's quotient register). The survey
was not repeated on the current RTL.

Since the first synthesis, the fetch banks share one read queue between
their two word parities, the fetch carries only the tap record and one window
bit through its update pipeline, the ring keeps the bank and address of its
write buffers once for the three channels, and the timing unit queues the
frame size, ring base and tag once a frame instead of with every line. These
cut 7,708 flip-flops (Yosys generic synthesis, 46,488 to 38,780). Copies were
then added where one flop drove many loads: the filter's tap selects (3,264
flops, each tap record bit down from 514 loads to 10), the coordinate unit's
line enable, line row and lane offsets, the control unit's pose select and
commit load, the transform's position and column slot, the line valid and
the vertical blend fraction. Every flop of the engine now drives at most 64
loads after flattening, reset stages and SRAM buses aside, except
``frame_start`` of the timing unit, which drives 255 in the control unit.

``make synth SYN_TOP=gfbc_reproject SYNTH_HIERARCHICAL=1 BUILD=<folder>``
keeps the units apart and gives the figures below, in a build folder of its
own so that the flat netlist is kept. They were taken before the transform,
coordinate and filter units were split into sub-modules, and not again after. Kept apart, the units are not optimized
across their ports, so the sum differs from the flat netlist above.

.. list-table:: Reprojection engine units, hierarchical synthesis
   :header-rows: 1

   * - unit
     - cells
     - flip-flops
     - SRAM macros
   * - ``gfbc_reproject`` (port flops)
     - 326
     - 199
     - 0
   * - ``gfbc_reproject_control``
     - 3,036
     - 777
     - 0
   * - ``gfbc_reproject_timing``
     - 6,125
     - 1,809
     - 0
   * - ``gfbc_reproject_ring``
     - 12,472
     - 3,687
     - 24
   * - ``gfbc_reproject_mesh``
     - 895
     - 234
     - 7
   * - ``gfbc_reproject_transform`` with the reciprocal
     - 57,018
     - 3,284
     - 9
   * - ``gfbc_reproject_coord``
     - 95,413
     - 5,938
     - 0
   * - ``gfbc_reproject_fetch``
     - 87,799
     - 21,857
     - 0
   * - ``gfbc_reproject_filter``
     - 130,296
     - 5,173
     - 0
   * - total, with the top's reset stage
     - 393,382
     - 42,959
     - 40

``make gls SYN_TOP=gfbc_reproject`` passes on the netlist of the RTL before
the split: 29 output lines (9,112 pixels) bit-exact through a pose COMMIT and a
reset in mid-frame, 120 APB transfers, ``irq_o`` in every clock, and the
control outputs known in every clock from the fall of reset. It took 54 s to
compile and 1,176 s to run on the shared machine. It was not run again on
the current netlist. The engine has not been placed whole, and its units are
laid out one at a time by ``make pnr`` (below).

Units
-----

Both blocks are far past the 40,000 cells at which the flow routes a block
whole, so ``make pnr`` runs ``syn/pnr.sh``, which builds each unit of both
blocks alone from the same config and SDC. ``GFBC_UNIT`` names the module and
``GFBC_PARAMS`` sets its parameters, which reach the flow as
``VERILOG_TOP_PARAMS``. A unit that is over the limit is laid out through its
sub-modules and then holds only its reset stage, sub-module instances and
wires, so every logic cell of both blocks is in a module that has a run. The
script synthesizes each unit first and stops it there when it has too many
cells. It prints one line per unit and fails the unit on any of these:

- 40,000 cells or more after synthesis;
- a net left unrouted, or a violation left by the detailed router;
- negative setup or hold slack at the slow or fast corner, timed on the
  routed design with extracted parasitics;
- a report, a report section or a value that is missing.

Up to three units run side by side (``PNR_LANES``, 1 to 3), the largest
first, and share the cores, because three runs of 30,000 cells fill the
memory of a 24 GB machine.

Every unit is placed at 40 % core utilization and a placement density of
0.60, with these exceptions in ``syn/config.mk``:

- ``gfbc_block_relay`` at its one-bit default and
  ``gfbc_reproject_fetch_merge`` have 5 and 18 cells, and a core sized from
  the utilization is too narrow for the power straps, so they get a fixed
  core of 120 um;
- ``gfbc_palette_beats`` has 9,362 ports, more than the pin slots on the
  edge of a core sized from its cells, so its die is 2,400 um wide;
- the nearest-centroid search is placed at 30 % and 0.45, because its
  distance and compare logic left thousands of detailed routing violations on
  Metal2 at the default, with global routing using less than a fifth of each
  layer;
- ``gfbc_reproject_transform_store`` holds nine macros and under 2,000
  cells, and the macro placer found no tiling of the macros and their halos at
  40 %, so it is placed at 15 %, and at a density of 0.30 because its cells
  filled the channels between the macros at 0.60 and global routing ended with
  overflow there.

The SRAM macros block Metal1 to Metal4, and their power straps on Metal5 leave
no track across them. With cells placed between stacked macros, the global
router found no path across a macro up to Metal5: the decoder stopped in the
incremental reroute after the repair of global routing (GRT-0183, heap
underflow in 3D maze routing) in three runs, and the line ring ended with
overflow over its macros. The five units that hold macros (``gfbc_assembler``,
``gfbc_decoder``, ``gfbc_reproject_ring``, ``gfbc_reproject_mesh`` and
``gfbc_reproject_transform_store``) therefore also route on TopMetal1 and
TopMetal2, between the straps of the core grid. The other units route on
Metal2 to Metal5.

.. list-table:: Modules and the runs that cover them
   :header-rows: 1

   * - module
     - run
   * - ``gfbc_block_relay``
     - whole, at its default one-bit data and two copies, because a type
       parameter cannot be set from the flow
   * - ``gfbc_packer``, ``gfbc_control``, ``gfbc_palette_init``,
       ``gfbc_centroid_divider``, ``gfbc_cluster_update``,
       ``gfbc_palette_result``, ``gfbc_palette_beats``,
       ``gfbc_predict_result``
     - whole
   * - ``gfbc_assembler``, ``gfbc_ram_sp``
     - whole
   * - ``gfbc_arbiter``, ``gfbc_fifo``
     - whole
   * - ``gfbc_decoder``, ``gfbc_decoder_cache``, ``gfbc_decoder_halfrow``
     - whole
   * - ``gfbc_predict_channel``
     - whole, one channel of the DPCM chain with its error sum
   * - ``gfbc_nearest_centroid``
     - ``Points 2 PointGroups 1``, one group of the Lloyd stage at 12-bit
       coordinates, and ``CoordWidth 8 Points 2 PointGroups 1``, one group
       of the final assignment; a group keeps the depth of every path
   * - ``gfbc_reproject_control``, ``gfbc_reproject_timing``,
       ``gfbc_reproject_mesh``, ``gfbc_reproject_reciprocal``,
       ``gfbc_reproject_ports``, ``gfbc_reproject_fetch_merge``
     - whole
   * - ``gfbc_reproject_ring`` with its FIFO and RAMs
     - whole
   * - ``gfbc_reproject_fetch_channel``, ``gfbc_reproject_fetch_window``,
       ``gfbc_reproject_fetch_bank``
     - whole, one channel of the fetch
   * - ``gfbc_reproject_transform_sequence``,
       ``gfbc_reproject_transform_quotient``,
       ``gfbc_reproject_transform_store``
     - whole
   * - ``gfbc_reproject_transform_row``
     - whole, at its default, the third row, which holds the lead bit copies
       besides the logic of the other two
   * - ``gfbc_reproject_coord_line``, ``gfbc_reproject_coord_column``,
       ``gfbc_reproject_coord_classify``
     - whole
   * - ``gfbc_reproject_coord_lane``
     - whole, at lane 0; the lanes differ only in the constant of their
       offset
   * - ``gfbc_reproject_filter_lane``
     - whole, one lane of one channel
   * - ``gfbc_top``, ``gfbc_palette``, ``gfbc_predict``,
       ``gfbc_lloyd_stage``, ``gfbc_palette_final``, ``gfbc_reproject``,
       ``gfbc_reproject_transform``, ``gfbc_reproject_coord``,
       ``gfbc_reproject_fetch``, ``gfbc_reproject_filter``
     - none, they hold only reset stages, sub-module instances and wires

A path that crosses from one module to another is timed in two halves, each
against the port budget of its run, and no run times it whole. The
sub-modules that the engine's transform, coordinate and filter units were
split into pass only flop outputs to each other. The engine's interrupt is an
OR in the control unit and an AND in ``gfbc_reproject_ports``. The paths
between the other modules were not surveyed for this. Across the codec they
are timed by ``make place``, and across the engine they are not timed after
placement.

Hold repair
~~~~~~~~~~~

The clock uncertainty of 0.2 ns applies to hold checks as well, and the
flow repairs hold to a further 0.2 ns (``HOLD_SLACK_MARGIN``) at both
corners. At the fast corner nearly every short register-to-register path
needs a delay cell (``sg13g2_dlygate4sd3_1``) for that. The packer takes 554
of them after clock tree synthesis, about a third of its instances, against
the resizer's default limit of 20 %. Unit builds therefore skip the flow's
own repair after clock tree synthesis (``SKIP_CTS_REPAIR_TIMING``) and run
the same repair from ``syn/cts_repair.tcl`` with ``-max_buffer_percent 60``.

The repair after global routing works on estimated parasitics. Detailed
routing and extraction lower hold slack at the SRAM data pins by about
0.3 ns against that estimate, so the assembler ended at -0.090 ns at the
fast corner on ``A_DIN`` of a 512x32 line buffer macro after a repair to
0.201 ns. ``syn/grt_repair.tcl`` therefore repairs hold once more after
global routing, to 0.4 ns (``GFBC_ROUTE_HOLD_MARGIN``) with the same buffer
limit. This added 464 delay cells to the assembler and cost it 0.2 ns of its
setup slack at the slow corner.

Results
~~~~~~~

The engine's runs and the codec's new modules were taken in this release on
the current RTL and config, up to ten at a time on an 8-core machine shared
with simulations, each on two cores. The other codec runs were taken at
release 1.1 on the same RTL of those modules and were not run again. Runs
still in detailed routing when the runs of this session were stopped are
given as not finished, with the violations of their last pass.

.. list-table:: Unit runs at 12.5 ns (make pnr)
   :header-rows: 1

   * - unit
     - cells
     - setup slow, fast (ns)
     - hold slow, fast (ns)
     - verdict
   * - ``gfbc_reproject_fetch_channel``
     - 29,264
     - -
     - -
     - not finished: 50,600 detailed routing violations after the first pass
   * - ``gfbc_nearest_centroid`` (``Points 2 PointGroups 1``)
     - 22,599
     - 4.477, 7.468
     - 0.828, 0.116
     - pass (release 1.1)
   * - ``gfbc_predict_channel``
     - 18,231
     - 3.818, 7.730
     - 0.983, 0.292
     - pass (release 1.1)
   * - ``gfbc_reproject_ring``
     - 15,116
     - -
     - -
     - fail: global routing overflow over the macros, 4,609 up to Metal5 and
       156 up to TopMetal2; a run up to TopMetal1 did not finish
   * - ``gfbc_reproject_reciprocal``
     - 13,373
     - 4.727, 7.175
     - 0.883, 0.206
     - pass (150 min)
   * - ``gfbc_nearest_centroid`` (``CoordWidth 8 Points 2 PointGroups 1``)
     - 10,625
     - 4.592, 7.418
     - 0.920, 0.191
     - pass (release 1.1)
   * - ``gfbc_palette_beats``
     - 10,269
     - -
     - -
     - fail: 9,362 ports, more than the pin slots of a core sized from its
       cells; with a 2,400 um die, global routing stopped with GRT-0232
       (congestion too high)
   * - ``gfbc_centroid_divider``
     - 9,773
     - 1.186, 5.593
     - 0.835, 0.248
     - pass (release 1.1)
   * - ``gfbc_palette_init``
     - 9,582
     - 2.150, 5.953
     - 0.796, 0.204
     - pass (release 1.1)
   * - ``gfbc_decoder``
     - 9,249
     - -
     - -
     - not finished: up to Metal5 stopped three times in the global router
       (GRT-0183); up to TopMetal1 and up to TopMetal2 it passed global
       routing and was in detailed routing with 18 and 4,233 violations
   * - ``gfbc_arbiter``
     - 9,078
     - 2.285, 3.734
     - 0.849, 0.276
     - pass (release 1.1)
   * - ``gfbc_cluster_update``
     - 8,704
     - 1.923, 5.954
     - 0.889, 0.239
     - pass (release 1.1)
   * - ``gfbc_reproject_filter_lane``
     - 7,002
     - -
     - -
     - not finished: 4,721 detailed routing violations in its last pass
   * - ``gfbc_reproject_coord_classify``
     - 6,797
     - 3.130, 6.404
     - 0.640, 0.359
     - pass (217 min)
   * - ``gfbc_reproject_timing``
     - 6,468
     - 0.945, 3.205
     - 0.808, 0.218
     - pass (80 min)
   * - ``gfbc_reproject_coord_column``
     - 6,437
     - 3.772, 6.618
     - 0.649, 0.320
     - pass (69 min)
   * - ``gfbc_reproject_transform_quotient``
     - 6,387
     - 3.421, 6.539
     - 0.732, 0.328
     - pass (65 min)
   * - ``gfbc_reproject_transform_row``
     - 6,323
     - 4.323, 6.899
     - 0.831, 0.275
     - pass (67 min)
   * - ``gfbc_assembler``
     - 6,261
     - -
     - -
     - not finished up to TopMetal2: 1,530 violations in its last pass (passed
       at release 1.1 up to Metal5 with 2.715, 6.289 and 0.573, 0.121)
   * - ``gfbc_reproject_control``
     - 2,955
     - 2.190, 3.699
     - 0.683, 0.272
     - pass (61 min)
   * - ``gfbc_palette_result``
     - 2,979
     - 1.532, 3.443
     - 0.619, 0.345
     - pass (release 1.1)
   * - ``gfbc_reproject_coord_lane``
     - 2,488
     - 5.381, 7.252
     - 0.636, 0.350
     - pass (26 min)
   * - ``gfbc_control``
     - 1,837
     - 2.132, 5.936
     - 0.596, 0.311
     - pass (release 1.1)
   * - ``gfbc_reproject_transform_store``
     - 1,712
     - -
     - -
     - fail at 0.60: global routing overflow of 6 in the channels between the
       macros; not finished at 0.30, 1,768 violations in its last pass
   * - ``gfbc_reproject_transform_sequence``
     - 1,656
     - 4.396, 6.879
     - 0.737, 0.355
     - pass (36 min)
   * - ``gfbc_reproject_mesh``
     - 1,109
     - 2.818, 6.251
     - 0.328, 0.239
     - pass (78 min)
   * - ``gfbc_reproject_coord_line``
     - 1,091
     - 3.122, 6.305
     - 0.696, 0.336
     - pass (30 min)
   * - ``gfbc_packer``
     - 662
     - 5.965, 7.468
     - 0.551, 0.366
     - pass (release 1.1)
   * - ``gfbc_predict_result``
     - 506
     - 4.357, 6.837
     - 0.480, 0.384
     - pass (38 min)
   * - ``gfbc_reproject_ports``
     - 326
     - 5.764, 7.432
     - 0.578, 0.448
     - pass (26 min)
   * - ``gfbc_reproject_fetch_merge``
     - 18
     - 3.075, 4.048
     - 0.840, 0.424
     - pass (4 min)
   * - ``gfbc_block_relay``
     - 5
     - 6.078, 7.514
     - 0.895, 0.500
     - pass (release 1.1)

Every run that passes has every net routed and no violation left by the
detailed router. 25 of the 32 runs pass, and ``make pnr`` fails on the other
seven. It was not run end to end in one go: each run was started by
``syn/pnr.sh`` with the unit named, from the same config and SDC. The ring
and the palette's beat line end global routing with overflow, and the fetch
channel starts detailed routing with more than three times the violations of
any unit that converged. A lower utilization for the ring, the beat line and
the fetch channel was not tried.
