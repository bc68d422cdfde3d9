Design review
=============

The architecture was reviewed before design work by reading the requirements
and the plan alone and working concrete cases through it. Each row gives a
case that failed on the plan, its severity, the change made, and the test or
run that now covers it. A row whose test has not been written yet says so.
DR-12 was found later, by a test case, and is entered the same way. DR-13
and DR-14 come from the same kind of review of the reset distribution, given
the requirements and the reset section of the specification alone.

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
     - Cases reset_after_read and abandoned_read (make test), the arbiter testbench (make test-arbiter) and the arbiter_drop proof (make formal).
   * - DR-2
     - Width 1916 at four pixels per clock. The short last block of a second
       line completes one clock after the block before it, and the encoder's
       initiation interval of 2 would mix their beats.
     - high
     - A one-block holding register in the assembler delays such a block by
       one clock, and an assertion checks that block starts are at least 2
       clocks apart. The latency bound carries the extra clock.
     - Cases width_1916, width_1284 and width_1914 (make test), and the block spacing assertion in the assembler.
   * - DR-3
     - With input and scan running on one frame store, a row fetch can read
       part of a row before the input rewrites it and the rest after, so the
       decoded frame cannot be predicted.
     - high
     - The specification states the coherent VSYNC phase and that a scanned
       block is always one whole old or new word. Coherent tests compare whole
       frames, and a free-running test checks each block against the word the
       memory returned.
     - Coherent cases coherent_small, coherent_one_in_eight, coherent_720 and scan_120hz compare whole frames. Cases free_phase and free_phase_720 check every block against the word the memory returned (make test).
   * - DR-4
     - The window spans two registers. An input VSYNC between the two writes
       starts a frame with the new columns and the old rows, writing outside
       both windows.
     - medium
     - A commit register copies the pending settings, and each side takes
       them only at its own VSYNC while armed. The armed flags are readable.
     - Cases window_mid_frame and window_split (make test).
   * - DR-5
     - A width change moves the row pitch if addresses follow the programmed
       width, so rows already stored are read scrambled.
     - medium
     - The pitch is fixed by the configuration's maximum width.
     - Case width_change (make test).
   * - DR-6
     - A low-amplitude palette block (one channel 0 x4, 1 x3, 2 x2, 3 x3, 4 x4)
       with 8-bit centroids has an error 67 % above SciPy's.
     - high
     - Lloyd stages carry 8.4 centroids and only the final stage rounds to the
       8-bit palette.
     - Case low_amplitude (make test) and the palette testbench (make test-palette), bit-exact. The palette-error target is met at 99.98 % of palette blocks (make quality).
   * - DR-7
     - The latency table allowed 16 clocks per Lloyd stage, which gives 65
       clocks at three iterations, over the bound of 64.
     - low
     - Each Lloyd stage is capped at 16 clocks and takes 13.
     - Cases latency_i1 to latency_i4 and the latency_per_iteration check: 34, 47, 60 and 73 clocks (make test).
   * - DR-8
     - In self-refresh the input side stays armed because no input VSYNC
       comes. Software writes new window columns, and video resumes before
       the rows are written. The input side copies the half-written window.
     - high
     - The COMMIT write copies every pending register into a committed copy
       in one clock, and each side loads only from that copy, so values
       written after the commit are never taken.
     - Case self_refresh (make test).
   * - DR-9
     - A read of row 11 is held presented while ready is low, and the row is
       abandoned. The read is taken later and, recorded at the take with the
       new generation, its data is accepted. With one generation for both
       banks, abandoning row 11 also drops the first word of row 12.
     - high
     - Every read carries its bank from the clock it is first presented, and
       a cancel of a bank marks that bank's presented and taken reads as
       dropped, however long they wait. The other bank is never touched.
     - Case abandoned_read (make test), the arbiter testbench (make test-arbiter) and the arbiter_drop proof (make formal).
   * - DR-10
     - Only the deassertion of the reset was synchronous. An assertion just
       before a clock edge can leave the memory with write enable still high
       and a partly cleared address, overwriting a retained word.
     - high
     - Both edges of the reset must be launched from a flop on the block's
       clock, and the constraints time the reset as a data input, so the
       request flops are cleared a full period before the next edge.
     - syn/constraints.sdc times rst_ni as a data input, and make place times the path from reset assertion through each directly cleared port flop to its output. The design before the reset stages failed the path to mem_req_o by 1.980 ns. The reset stages and port flops of DR-13 shorten it, and make place has not yet been run on that design, so the case stays open.
   * - DR-11
     - A frame size commit between input VSYNC N and scan VSYNC N arms both
       sides. Scan frame N adopts the new width while input frame N was
       written at the old one.
     - medium
     - COMMIT arms the scan side only when the input side copies, so the scan
       follows the input frame by frame. COMMIT_NOW arms both at once for
       self-refresh.
     - Case linked_commit_coherent (make test).
   * - DR-12
     - Input and scan run coherently on lines of 12 clocks, with scan VSYNC
       five line periods after the first active input line. The write latency
       of about 60 clocks is longer than those five lines, so row 0 is read
       before its words are written.
     - medium
     - The coherent phase's lower bound is stated in clocks: four line periods
       after the first active line plus the write latency bound and twice the
       write FIFO depth.
     - Case coherent_short_lines (make test).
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
     - Cases reset_one_clock_write_burst and scan_reset (make test), the
       assertions RequestIdleInReset, ReadyLowInReset, IrqLowInReset and
       ScanOutputsIdleInReset, and the paths from rst_ni to these outputs in
       make place.
   * - DR-14
     - An APB setup phase in the last clock of reset is followed by an access
       phase with PREADY low, while a closing sentence promised that every
       port accepts a transfer in the first clock after reset. A model and a
       design written from the two rules differ at PREADY.
     - low
     - The specification states that a transfer starting in the first clock
       after reset follows the normal rules of its port and that an APB
       transfer whose setup phase was in reset takes one wait state.
     - Cases reset_apb_setup_in_reset, reset_first_access_read and
       reset_first_access_write (make test).
