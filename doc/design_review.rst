Design review
=============

The architecture was reviewed before design work by reading the requirements
and the plan alone and working concrete cases through it. Each row gives a
case that failed on the plan, its severity, the change made, and the test or
run that now covers it. DR-12 was found later, by a test case, and is entered the same way.
DR-13 and DR-14 come from the same kind of review of the reset distribution,
given the requirements and the reset section of the specification alone.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-1
     - A read is taken, reset is asserted for one clock, and the data returns
       in the first clock after reset just as a scan VSYNC starts the row 0
       fetch. The stale word lands as word 0 and the row shifts by one. A scan
       VSYNC with row reads in flight does the same.
     - high
     - Taken reads are tracked in a two-stage record that reset clears, and
       read data is used only when the record of that stage is live. A scan
       VSYNC or an abandoned row marks the reads of its bank as dropped.
     - ``make case-reset_after_read`` takes a one-clock reset in the clock
       after a read, with the read's data in the last clock of reset and a
       scan VSYNC and stray read data in the first clock after it.
       ``make case-scan_cut`` starts a scan VSYNC with two row reads in
       flight, and ``make case-abandoned_read`` abandons rows with reads
       waiting. ``make test-arbiter`` (reset after a read, cancels) and the
       ``arbiter_drop`` proof of ``make formal`` check that no read taken
       before a reset or a cancel delivers data.
   * - DR-2
     - Width 1916 at four pixels per clock. The short last block of a second
       line completes one clock after the block before it, and the encoder's
       initiation interval of 2 would mix their beats.
     - high
     - A one-block holding register in the assembler delays such a block by
       one clock, and an assertion checks that block starts are at least 2
       clocks apart. The latency bound carries the extra clock.
     - ``make case-width_1916``, ``make case-width_1284`` and
       ``make case-width_1914``, with exact words and the write latency
       bound. ``make case-latency_i1`` to ``make case-latency_i4`` measure
       the held blocks at one clock more than the others. The assertions
       ``BlockSpacing`` and ``HoldFree`` in ``gfbc_assembler`` are checked in
       every top-level case.
   * - DR-3
     - With input and scan running on one frame store, a row fetch can read
       part of a row before the input rewrites it and the rest after, so the
       decoded frame cannot be predicted.
     - high
     - The specification states the coherent VSYNC phase and that a scanned
       block is always one whole old or new word. Coherent tests compare whole
       frames, and a free-running test checks each block against the word the
       memory returned.
     - ``make case-coherent_small``, ``make case-coherent_one_in_eight``,
       ``make case-coherent_720`` and ``make case-scan_120hz`` compare whole
       frames at the coherent phase. ``make case-free_phase`` and
       ``make case-free_phase_720`` check every scanned block against the
       word the memory returned.
   * - DR-4
     - The window spans two registers. An input VSYNC between the two writes
       starts a frame with the new columns and the old rows, writing outside
       both windows.
     - medium
     - A commit register copies the pending settings, and each side takes
       them only at its own VSYNC while armed. The armed flags are readable.
     - ``make case-window_split`` writes WIN_X just before an input VSYNC
       without a commit, then commits a window in mid-frame.
       ``make case-window_mid_frame`` rewrites the window in mid-frame.
   * - DR-5
     - A width change moves the row pitch if addresses follow the programmed
       width, so rows already stored are read scrambled.
     - medium
     - The pitch is fixed by the configuration's maximum width.
     - ``make case-width_change`` goes from width 64 to 36 with a partial
       window and back.
   * - DR-6
     - A low-amplitude palette block (one channel 0 x4, 1 x3, 2 x2, 3 x3, 4 x4)
       with 8-bit centroids has an error 67 % above SciPy's.
     - high
     - Lloyd stages carry 8.4 centroids and only the final stage rounds to the
       8-bit palette.
     - The model self-test in ``make test`` checks the last 8.4 centroids
       of this block at 1 to 4 stages and compares their error with that of
       kmeans2 from the same start (1.203 against 1.200 at every stage
       count). ``make case-low_amplitude`` and ``make test-palette`` check
       the RTL bit-exact to the model on it. ``make quality`` finds 99.91 %
       of palette blocks within 10 % of SciPy at three stages.
   * - DR-7
     - The latency table allowed 16 clocks per Lloyd stage, which gives 65
       clocks at three iterations, over the bound of 64.
     - low
     - Each Lloyd stage takes 13 clocks, so the write latency is 60 clocks
       at three stages.
     - ``make case-latency_i1`` to ``make case-latency_i4`` measure 34, 47,
       60 and 73 clocks, and ``make latency-per-iteration`` checks the step
       from each to the next.
   * - DR-8
     - In self-refresh the input side stays armed because no input VSYNC
       comes. Software writes new window columns, and video resumes before
       the rows are written. The input side copies the half-written window.
     - high
     - The COMMIT write copies every pending register into a committed copy
       in one clock, and each side loads only from that copy, so values
       written after the commit are never taken.
     - ``make case-self_refresh`` commits with the video stopped, writes
       WIN_X without a commit and then resumes the video.
   * - DR-9
     - A read of row 11 is held presented while ready is low, and the row is
       abandoned. The read is taken later and, recorded at the take with the
       new generation, its data is accepted. With one generation for both
       banks, abandoning row 11 also drops the first word of row 12.
     - high
     - Every read carries its bank from the clock it is first presented, and
       a cancel of a bank marks that bank's presented and taken reads as
       dropped, however long they wait. The other bank is never touched.
     - ``make case-abandoned_read`` withholds ready for 300 clocks from
       scan line 4 with a read held presented, so a row is abandoned with
       its read waiting and the rows after it are checked.
       ``make test-arbiter`` (cancels of either bank
       while reads wait) and the ``arbiter_drop`` proof of ``make formal``
       check that only the reads of the cancelled bank are dropped.
   * - DR-10
     - Only the deassertion of the reset was synchronous. An assertion just
       before a clock edge can leave the memory with write enable still high
       and a partly cleared address, overwriting a retained word.
     - high
     - Both edges of the reset must be launched from a flop on the block's
       clock, and the constraints time the reset as a data input, so the
       request flops are cleared a full period before the next edge.
     - ``syn/constraints.sdc`` times ``rst_ni`` as a data input, and
       ``make place`` times the path from reset assertion through each
       directly cleared port flop to its output. The design before the
       reset stages failed the path to ``mem_req_o`` by 1.980 ns. With the
       reset stages and port flops of DR-13 it is met by 2.717 ns at the
       maximum and 2.106 ns at the minimum delay.
   * - DR-11
     - A frame size commit between input VSYNC N and scan VSYNC N arms both
       sides. Scan frame N adopts the new width while input frame N was
       written at the old one.
     - medium
     - COMMIT arms the scan side only when the input side copies, so the scan
       follows the input frame by frame. COMMIT_NOW arms both at once for
       self-refresh.
     - ``make case-linked_commit_coherent`` changes the width with every
       linked commit and fails when a commit is not between the input VSYNC
       and the scan VSYNC of the frame before.
   * - DR-12
     - Input and scan run coherently on lines of 12 clocks, with scan VSYNC
       five line periods after the first active input line. The write latency
       of about 60 clocks is longer than those five lines, so row 0 is read
       before its words are written.
     - medium
     - The coherent phase's lower bound is stated in clocks: four line periods
       after the first active line plus the write latency bound and twice the
       write FIFO depth.
     - ``make case-coherent_short_lines`` runs lines of 12 clocks at the
       lowest scan lag that the rule allows.
   * - DR-13
     - An APB access phase with PREADY high is in progress when ``rst_ni``
       falls. PREADY, the scan outputs and the interrupt are cleared through
       a unit's reset stage and its buffer tree, which no timed path bounds,
       so the master can complete a transfer at the first edge in reset and
       the panel can sample DE high there.
     - medium
     - PREADY, ``out_de_o``, ``out_hsync_o``, ``out_vsync_o``, ``irq_o`` and
       the memory request valid are cleared by ``rst_ni`` directly, their
       next values are gated by their unit's stage so they load idle values
       at the release edge, and every path from ``rst_ni`` to these outputs
       is timed against the port budgets.
     - ``make case-reset_all_ports`` asserts reset in an APB access phase
       with both sides in mid-line. ``make case-reset_one_clock_write_burst``
       and ``make case-scan_reset`` reset with a write pending and in a scan
       line. With the assertions ``RequestIdleInReset`` (``gfbc_arbiter``),
       ``ReadyLowInReset`` and ``IrqLowInReset`` (``gfbc_control``) and
       ``ScanOutputsIdleInReset`` (``gfbc_decoder``) they check that these
       outputs are low in every clock of reset. The buffer-tree delay of
       the failing case does not appear in a zero-delay simulation.
       ``make place`` times the paths from ``rst_ni`` to these outputs,
       which are met with at least 2.237 ns at the maximum and 1.691 ns at
       the minimum delay.
   * - DR-14
     - An APB setup phase in the last clock of reset is followed by an access
       phase with PREADY low, while a closing sentence promised that every
       port accepts a transfer in the first clock after reset. A model and a
       design written from the two rules differ at PREADY.
     - low
     - The specification states that a transfer starting in the first clock
       after reset follows the normal rules of its port and that an APB
       transfer whose setup phase was in reset takes one wait state.
     - ``make case-reset_apb_setup_in_reset`` places the setup phase in the
       last clock of reset and checks one wait state.
       ``make case-reset_first_access_read`` and
       ``make case-reset_first_access_write`` start a transfer in the first
       clock after every reset of the case.

Reprojection engine
-------------------

The plan of the reprojection engine was reviewed in the same way before its
design work, given the requirements and the plan alone. Each case below was
fixed in the plan before the RTL was written, and the interface
specification (``doc/reproject.rst``) carries the fix.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - RP-1
     - A 120 Hz timing on the 80 MHz clock has 539.8 clocks a line, so a
       source paces it with lines of 539 and 540 clocks. A rule of one
       constant line total would set GEOMETRY on every such frame and leave
       its pixels unspecified, even with the engine disabled.
     - high
     - The output timing replays each input line. Output line ``n`` starts
       D clocks after input line ``n + LD`` starts and repeats line ``n``'s
       own DE and sync pattern, so line totals may vary. DE must be
       contiguous within a line and VSYNC edges fall at line starts.
     - ``make case-rp-full_1920_120hz`` (1920x1200 in lines of 539 and 540
       clocks) and ``make case-rp-full_1920_2080x1235`` (520-clock lines),
       both at the geometry limits, every pixel and the output timing
       checked clock by clock, with no status bit set.
   * - RP-2
     - Ring 32, ten lines of vertical blanking and a frame at horizontal
       scale 4, past the limits. Fetches have priority, every bank serves a
       fetch in every clock, no input word is written and a small write
       buffer overflows. The next frame, within the limits, shows rows from
       32 lines earlier with no status bit.
     - medium
     - A write takes its bank ahead of the fetches when its write buffer is
       one short of full. The displaced fetch is late and gives the fill
       colour and LATE. No input word is ever dropped.
     - ``make case-rp-scale_limits`` and ``make case-rp-rotate_limits`` run a
       frame one step past the limits and then a frame within them, which
       must be exact. ``make test-ring-fetch`` runs horizontal scale 4 against
       the ring and the fetch alone, sees the forced write in every run,
       checks that none happens within the limits, and reads every row
       back afterwards.
   * - RP-3
     - Ring 32, 15 lines from input VSYNC to input line 0, width changed from
       1920 to 1440 between frames. With the size shadowed at output VSYNC,
       16 lines after the input VSYNC, the input side checks the new frame
       against the old width and sets GEOMETRY on a correct frame.
     - medium
     - The input side takes width and height at input VSYNC, and the values
       travel with the frame to the output side, which uses them from the
       frame's output VSYNC.
     - ``make case-rp-size_change_r32`` and ``make case-rp-size_change_r64``
       change width and height between frames, with no GEOMETRY and both
       frames exact.
   * - RP-4
     - Frame mode, pose P1 committed at line 900. At line 1195 the host starts
       writing P2, and the output VSYNC falls after four of the nine writes.
       The frame would run with a pose nobody made.
     - medium
     - COMMIT copies the nine pending coefficients into the committed set in
       one clock. Frame mode takes the committed set at output VSYNC, and
       band mode at each vertex row's transform start.
     - ``make case-rp-commit_vsync`` rewrites the pose across an output VSYNC
       with COMMIT after it, and the frame uses the earlier committed pose.
       ``make case-rp-commit_band_before_start``,
       ``make case-rp-commit_band_at_start`` and
       ``make case-rp-commit_band_after_start`` place a band-mode COMMIT one
       clock before, in and after a transform start.
   * - RP-5
     - The plan gave 0.125 refill reads a clock per bank. When ``v`` reverses
       at a 32-pixel cell boundary one bank is refilled twice in 16 clocks,
       so its load is 0.875, not 0.75.
     - low
     - The bank budget is 0.875 of the clocks, and the write buffer depth is
       derived from it in the specification's schedule proofs.
     - ``make case-rp-reversal_cell_boundary`` reverses ``v`` at every cell
       boundary within the limits, exact and with no LATE.

RTL review of the reprojection engine
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A review of the engine's RTL, after its top-level cases passed, found the
six faults below. Each is fixed in the RTL or the testbench.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - RR-1
     - Seven planted faults (``r03``, ``r06``, ``r08``, ``r11``, ``r14``,
       ``r22``, ``r25``) passed every case, and ``r01`` made a ``while`` loop
       of the reciprocal run forever at time 0.
     - medium
     - Assertions that the vertex table output registers load only after a
       read, that the ownership checks are off only while a geometry error is
       marked, that a frame's row count is checked once and that the line
       enable copies agree, a case with a 2-clock front porch, and bounded
       loops (RR-2). ``r03`` is proved equivalent with eqy and waived.
     - ``make mutants-ci`` kills 29 of the 30 rows, and
       ``dv/mutants/equivalence.sh r03`` proves the waived one.
   * - RR-2
     - The carry-save compressor and segmented adder were written four times,
       in the reciprocal, the transform, the coordinate unit and the filter,
       some with ``while`` loops that a changed comparison keeps running.
     - low
     - One package of functions, ``gfbc_reproject_arith_pkg``, used by all
       four, with every loop bounded by elaboration constants.
     - ``make test-reproject``, every case bit-exact, and ``make
       mutant-r01`` ends in a kill.
   * - RR-3
     - Each tap record bit of the fetch drove 514 loads in the filter's
       selects.
     - medium
     - Registered copies of the tap rows and columns beside their bit slices,
       10 loads each, with an assertion that they agree. The filter latency
       is unchanged.
     - ``make test-reproject``, and the load survey in
       ``doc/synthesis.rst``.
   * - RR-4
     - 528,277 cells and 46,540 flip-flops, with wide records carried through
       pipelines that read them only at the end.
     - low
     - A shared read queue in each fetch bank, trimmed tap records, write
       buffer targets kept once for three channels, and frame descriptors
       queued once a frame. 42,516 flip-flops on the current RTL, with the
       copies of RR-3 added.
     - ``make synth SYN_TOP=gfbc_reproject`` and the unit table in
       ``doc/synthesis.rst``.
   * - RR-5
     - A forced ring write within the geometry limits was checked only by the
       ring and fetch testbench.
     - medium
     - A monitor in ``tb_reproject`` fails a case on a forced write in an
       output frame that the model marks as within the limits.
     - ``make test-reproject``, every case at widths up to 2560, and
       ``make case-rp-forced_write_recovery`` forces writes past the limits.
   * - RR-6
     - The codec's planted faults ``m39`` and ``m40`` repeated ``m34`` and
       ``m35`` on the same lines, because a later draw skipped only the
       recorded line numbers.
     - low
     - ``draw.py --add`` skips every line that a row of either table holds,
       wherever it has moved. ``m39`` and ``m40`` were drawn again.
     - ``make mutant-m39`` and ``make mutant-m40``.
