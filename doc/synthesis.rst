Synthesis and timing
====================

The default build of ``gfbc_top`` is synthesized with the stock
OpenROAD-flow-scripts flow for IHP SG13G2 from ``syn/config.mk`` and timed
with OpenSTA at the slow corner (1.08 V, 125 C) against ``syn/constraints.sdc``
at 12.5 ns (80 MHz). ``make synth BUILD=<folder>`` runs both steps in
``<folder>/synth`` and writes the timing report to ``<folder>/synth/sta.log``.
``make place`` takes that netlist through floorplan, macro placement, global
placement and the resizer's ``repair_design`` and times the placed design with
``syn/place.tcl``. ``make pnr`` places and routes the units one at a time.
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

``make synth SYN_TOP=gfbc_reproject`` synthesizes the default build of the
reprojection engine (four pixels a clock, 1920x1200, ring of 32 lines) from
``rtl/reproject/reproject_syn.f`` with its own macros and times it with the
same constraints.

.. list-table:: Reprojection engine, default build, slow corner, 12.5 ns
   :header-rows: 1

   * - figure
     - current RTL
     - first synthesis
   * - cell instances
     - 516,276
     - 528,277
   * - flip-flops
     - 42,516
     - 46,540
   * - SRAM macros
     - 40 (24 1024x64 for the ring, 7 1024x32 for the vertex table, 9
       64x64 for the three transformed rows)
     - 40
   * - cell area before placement
     - 14.13 mm2, 7.77 mm2 of it in macros
     - 14.47 mm2
   * - worst setup slack as synthesized, ``Zero`` wire load
     - -10.171 ns, set by unbuffered high-fanout nets (the worst is the
       control unit's reset stage output, 743 loads)
     - -19.883 ns
   * - ``rst_ni`` to the vertex table macros, ``Zero`` wire load
     - +5.776 ns at the maximum delay, +0.354 ns at the minimum
     -

Both columns come from ``make synth SYN_TOP=gfbc_reproject``. The vertex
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
own so that the flat netlist is kept. Kept apart, the units are not optimized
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

``make gls SYN_TOP=gfbc_reproject`` passes on the netlist of the current
RTL: 29 output lines (9,112 pixels) bit-exact through a pose COMMIT and a
reset in mid-frame, 120 APB transfers, ``irq_o`` in every clock, and the
control outputs known in every clock from the fall of reset. It took 54 s to
compile and 1,176 s to run on the shared machine. Placement and routing of
the engine have not been run.

Units
-----

The full design is far past the 40,000 cells at which the flow routes it
whole, so ``make pnr`` runs ``syn/pnr.sh``, which builds each unit alone from
the same config and SDC. ``GFBC_UNIT`` names the module and ``GFBC_PARAMS``
sets its parameters, which reach the flow as ``VERILOG_TOP_PARAMS``. The
script prints one line per unit and fails the unit on any of these:

- 40,000 cells or more after synthesis;
- a net left unrouted, or a violation left by the detailed router;
- negative setup or hold slack at the slow or fast corner, timed on the
  routed design with extracted parasitics;
- a report, a report section or a value that is missing.

Up to three units run side by side (``PNR_LANES``, 1 to 3), the largest
first, and share the cores, because three runs of 30,000 cells fill the
memory of a 24 GB machine.

Every unit is placed at 40 % core utilization and a placement density of
0.60, with two exceptions in ``syn/config.mk``. ``gfbc_block_relay`` at its
one-bit default has 5 cells, and a core sized from the utilization is too
narrow for the power straps, so it gets a fixed core of 120 um. The
nearest-centroid search is placed at 30 % and 0.45, because its distance and
compare logic left thousands of detailed routing violations on Metal2 at
the default, with global routing using less than a fifth of each layer.

.. list-table:: Modules and the runs that cover them
   :header-rows: 1

   * - module
     - run
   * - ``gfbc_block_relay``
     - whole, at its default one-bit data and two copies, because a type
       parameter cannot be set from the flow
   * - ``gfbc_packer``, ``gfbc_control``, ``gfbc_palette_init``,
       ``gfbc_centroid_divider``
     - whole
   * - ``gfbc_assembler``, ``gfbc_ram_sp``
     - whole
   * - ``gfbc_arbiter``, ``gfbc_fifo``
     - whole
   * - ``gfbc_decoder``, ``gfbc_decoder_cache``, ``gfbc_decoder_halfrow``
     - whole
   * - ``gfbc_predict_channel``
     - whole, one channel of the DPCM chain with its error sum
   * - ``gfbc_cluster_update``, ``gfbc_palette_result``
     - whole, the update of the Lloyd stage and the error sum and reorder
       of the final stage
   * - ``gfbc_nearest_centroid``
     - ``Points 2 PointGroups 1``, one group of the Lloyd stage at 12-bit
       coordinates, and ``CoordWidth 8 Points 2 PointGroups 1``, one group
       of the final assignment; a group keeps the depth of every path

``gfbc_lloyd_stage`` and ``gfbc_palette_final`` hold no logic of their own.
They connect the search, the update and the divider, and the result and the
search. ``gfbc_predict`` holds the three channels and the adder of their
errors, and ``gfbc_palette`` and ``gfbc_top`` the glue between the units.
These paths have no unit run and are timed by ``make place`` only.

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

The runs below were taken on the RTL of this release, up to three at a time
on a machine shared with simulations, each on two cores. The runs of the
8-bit nearest-centroid group and ``gfbc_palette_init`` were taken before,
on the same RTL of those modules. The table gives every run of the list and
what became of it.

.. list-table:: Unit runs at 12.5 ns (make pnr)
   :header-rows: 1

   * - unit
     - cells
     - routed, DRC
     - setup slow, fast (ns)
     - hold slow, fast (ns)
     - verdict
   * - ``gfbc_nearest_centroid`` (``Points 2 PointGroups 1``)
     - 22,599
     - yes, 0
     - 4.477, 7.468
     - 0.828, 0.116
     - pass at 30 % and 0.45 (15,366 detailed routing violations after the first iteration, none after the sixth; stopped in detailed routing at 40 % and 0.60 in the run before)
   * - ``gfbc_predict_channel``
     - 18,231
     - yes, 0
     - 3.818, 7.730
     - 0.983, 0.292
     - pass (102 min, 13,505 detailed routing violations after the first iteration, none after the eighth)
   * - ``gfbc_nearest_centroid`` (``CoordWidth 8 Points 2 PointGroups 1``)
     - 10,625
     - yes, 0
     - 4.592, 7.418
     - 0.920, 0.191
     - pass (151 min, run before)
   * - ``gfbc_centroid_divider``
     - 9,773
     - yes, 0
     - 1.186, 5.593
     - 0.835, 0.248
     - pass (86 min)
   * - ``gfbc_palette_init``
     - 9,582
     - yes, 0
     - 2.150, 5.953
     - 0.796, 0.204
     - pass (180 min, run before)
   * - ``gfbc_decoder``
     - 9,249
     - -
     - -
     - -
     - not finished: twice stopped by the global router (GRT-0183, heap underflow in 3D maze routing) in the repair after global routing; a third run with that repair skipped stopped in the hold repair of ``syn/grt_repair.tcl`` (EST-0104, inconsistent parasitics state), and the setting was taken back
   * - ``gfbc_arbiter``
     - 9,078
     - yes, 0
     - 2.285, 3.734
     - 0.849, 0.276
     - pass (67 min)
   * - ``gfbc_cluster_update``
     - 8,704
     - yes, 0
     - 1.923, 5.954
     - 0.889, 0.239
     - pass (81 min)
   * - ``gfbc_assembler``
     - 6,261
     - yes, 0
     - 2.715, 6.289
     - 0.573, 0.121
     - pass (46 min)
   * - ``gfbc_palette_result``
     - 2,979
     - yes, 0
     - 1.532, 3.443
     - 0.619, 0.345
     - pass (30 min)
   * - ``gfbc_control``
     - 1,837
     - yes, 0
     - 2.132, 5.936
     - 0.596, 0.311
     - pass (28 min)
   * - ``gfbc_packer``
     - 662
     - yes, 0
     - 5.965, 7.468
     - 0.551, 0.366
     - pass (17 min)
   * - ``gfbc_block_relay``
     - 5
     - yes, 0
     - 6.078, 7.514
     - 0.895, 0.500
     - pass (2 min, fixed core)

Twelve of the thirteen runs pass. The two largest units, the 12-bit
nearest-centroid group and one channel of the DPCM chain, are dense adder and
compare logic. Both start detailed routing with thousands of violations,
nearly all spacing and shorts on Metal2, while global routing uses less than
a fifth of every layer and reports no overflow, and both converge to none
after five to eight iterations. The earlier run of the 12-bit group at 40 %
and 0.60 was stopped before it converged. The decoder run stops in the global router's own
repair, a tool fault. The glue
of ``gfbc_top``, ``gfbc_palette`` and ``gfbc_predict`` and the paths between
the sub-modules of the Lloyd and final stages have no unit run.
