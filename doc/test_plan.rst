Test plan
=========

Goanna-FBC is verified at the ports of ``gfbc_top``. The top-level testbench
``tb_gfbc`` drives every port through bus-functional models and compares every
frame memory write and every scan output beat with files written by the NumPy
reference model. The model and the tests are written from the Goanna-FBC
interface specification, and expected values never come from the design. The
palette engine, the arbiter and the decoder also have testbenches of their
own (``make test-palette``, ``make test-arbiter`` and ``make test-decoder``).

A test case is a JSON file in ``dv/tests/cases``. ``make case-<name>``
expands it with the model, runs it on the build it names, from random initial
state and on the case seed, and ``make test-top`` runs all of them. Coverage
of the same cases is measured by ``make coverage``.

Builds
------

.. list-table::
   :header-rows: 1

   * - build
     - PPC
     - Lloyd stages
     - max width
     - max height
     - write FIFO
   * - ``ppc4_i3``
     - 4
     - 3
     - 1920
     - 1200
     - 16
   * - ``ppc4_i1``
     - 4
     - 1
     - 1920
     - 1200
     - 16
   * - ``ppc2_i3``
     - 2
     - 3
     - 1920
     - 1200
     - 16
   * - ``ppc4_i2``
     - 4
     - 2
     - 720
     - 1600
     - 16
   * - ``ppc2_i4``
     - 2
     - 4
     - 2560
     - 1600
     - 16
   * - ``ppc4_i4``
     - 4
     - 4
     - 2560
     - 1600
     - 16
   * - ``ppc4_i1_f4``
     - 4
     - 1
     - 720
     - 1200
     - 4
   * - ``ppc2_i1_f8``
     - 2
     - 1
     - 720
     - 1200
     - 8

A build whose write FIFO is not 16 entries deep carries the depth in its name.
The two such builds are kept small, because each build adds to the time of
``make test-top``.

Checks
------

The checks below run in every case unless the case turns them off or selects
them. The names are used in the tables that follow.

.. list-table::
   :header-rows: 1

   * - check
     - rule
   * - writes
     - every memory write equals the model's list in address, data and order,
       none missing and none extra
   * - latency
     - every word is taken within the write latency bound, with ``ready``
       held high
   * - latency rule
     - the latency is the same for every block, one clock more for a block
       completed one clock after the one before it (cases that select it)
   * - requests
     - ``valid`` low in reset, a request unchanged until taken, addresses
       inside the frame store
   * - reads
     - rows read in increasing order from word 0, a row cut short only by a
       jump to a later row, no read with the scan disabled
   * - scan timing
     - ``out_de_o``, ``out_hsync_o`` and ``out_vsync_o`` are the scan inputs
       delayed by ``ScanLatency`` and low in reset and for ``ScanLatency``
       clocks after it
   * - scan pixels
     - every lane of every output beat equals the model's decoded frame, or
       the fill color outside the frame and with the scan disabled. A word
       abandoned by a reset, or dropped in a serial case, is checked against
       the decode of what the memory holds
   * - blocks
     - in a coherent or free-running case, every scanned block is the decode
       of a word the memory held during the frame
   * - registers
     - reset values, pending copy read-back with clamping, armed flags and
       link, frame counters, UNDERRUNS, OVERRUNS, GEOMETRY, the interrupt and
       PSLVERR, and GEOMETRY after the writes of every frame that is driven
       with lines of other lengths (then cleared)
   * - register rules
     - access rules of every register, W1C and counter reads meeting a VSYNC,
       interrupt masking (cases that select it)
   * - status clear
     - a W1C of UNDERRUN, OVERRUN or GEOMETRY whose access phase ends one
       clock before, in or one clock after the clock of its event, with
       STATUS, the counter and ``irq_o`` checked after it (frames that ask for
       it)
   * - APB
     - PREADY low in reset, high in every access phase after it, no unknown
       read data, an access in the first clock after every reset
   * - assertions
     - the concurrent assertions of every unit, on in every build

Reset in these checks is the reset of the block, which lasts one clock longer
than ``rst_ni`` low. The testbench derives it from ``rst_ni`` and the checkers
ignore the inputs of that last clock, as the block must.

Test cases
----------

.. list-table::
   :header-rows: 1

   * - case
     - build
     - what it drives
   * - ``one_color``
     - ``ppc4_i1``
     - frames of one color and of flat blocks, black and white
   * - ``two_centroids``
     - ``ppc4_i1``
     - distinct final centroids that round to one palette entry, two-level blocks
   * - ``centroids_converge``
     - ``ppc4_i3``
     - blocks in which two distinct 8.4 centroids reach the same value
   * - ``low_amplitude``
     - ``ppc4_i1``
     - small differences that select the low step codes
   * - ``default_build``
     - ``ppc4_i3``
     - special blocks and a mosaic at the default build
   * - ``quality_image_kinds``
     - ``ppc4_i3``
     - the image kinds of the quality set (stop gradients with and without
       dithering, antialiased text on a flat and a gradient backdrop, light
       and dark UI cards) at small sizes
   * - ``odd_height``
     - ``ppc4_i1``
     - odd heights with widths of 5, 13, 21 and 40
   * - ``width_1284``, ``width_1916``
     - ``ppc4_i1``
     - widths that leave a short last block at four pixels per clock
   * - ``width_1914``
     - ``ppc2_i3``
     - a short last block at two pixels per clock
   * - ``one_beat_lines``
     - ``ppc4_i1``
     - frames of 4x8, 3x9 and 2x5 whose input and scan lines are one DE beat
       each, with the next HSYNC in the clock after it, so banks are released
       and refilled at the shortest line
   * - ``partial_window``
     - ``ppc4_i1``
     - windows inside, clipped by and outside the frame
   * - ``edge_corner_windows_odd``
     - ``ppc2_i3``
     - one-block windows at every corner, the last row and the last column
       of a 61x11 frame, an empty window and one past the frame, with DE gaps
   * - ``edge_corner_windows_max_width``
     - ``ppc4_i4``
     - the same windows at widths 2557 and 2560, where block column 319 is
       the last of the store, and a width of 4095 clamped to 2560
   * - ``width_change``
     - ``ppc4_i1``
     - a width change with linked commits and a fixed pitch
   * - ``window_mid_frame``
     - ``ppc4_i1``
     - settings written during an input frame, applied at the next VSYNC
   * - ``window_split``
     - ``ppc4_i3``
     - window registers written apart, with an input VSYNC between them
   * - ``commit_at_vsync``
     - ``ppc4_i1``
     - COMMIT written in the clock of an input VSYNC
   * - ``commit_at_scan_vsync``
     - ``ppc4_i1``
     - linked, COMMIT_NOW and both-bit commits written in the clock of a scan
       VSYNC, each frame at a new size and fill color
   * - ``edge_commit_now_at_linked_vsync``
     - ``ppc4_i3``
     - COMMIT_NOW and a both-bit commit written in the clock of a linked
       input VSYNC, each at a new size, window and fill color
   * - ``settings_at_vsync``
     - ``ppc4_i1``
     - WIN_X and FILL written in the clock of an input and of a scan VSYNC,
       with the side armed and not armed, followed by frames without a commit
   * - ``scan_cut``
     - ``ppc2_i3``
     - scan frames cut by a scan VSYNC in the clock of the last read of row 2
       and of row 1, then run again in full
   * - ``self_refresh``
     - ``ppc4_i1``
     - COMMIT_NOW with no input frame, and stray writes not committed
   * - ``enables``
     - ``ppc4_i1``
     - input and scan enables off in turn
   * - ``geometry``, ``geometry_single_line``
     - ``ppc4_i1``
     - short and long lines and frames, a frame with the input off
   * - ``input_line_lengths``
     - ``ppc4_i1``
     - single input lines of another length inside a frame, with DE gaps: a
       blanking line inside the active area, a long line, a short second line
       of a pair, a short first line, a short last line of an odd-height
       frame, a short line above the window, each checked for its writes and
       GEOMETRY, then a windowed frame
   * - ``scan_line_lengths``
     - ``ppc2_i3``
     - single scan lines of 5, 40, 0 and 1 beats, blanking lines at the top
       and inside the active area, a short last line of an odd-height frame,
       a short input line at PPC 2 and a scan line of 4,200 beats, with scan
       DE gaps
   * - ``random_default``
     - ``ppc4_i3``
     - random sizes, windows and DE gaps
   * - ``random_small``, ``random_small_ppc2``
     - ``ppc4_i1``, ``ppc2_i3``
     - random sizes and windows with ready withheld at random
   * - ``ready_one_in_eight``
     - ``ppc4_i1``
     - ready low one clock in eight
   * - ``coherent_small``, ``coherent_one_in_eight``, ``coherent_720``
     - ``ppc4_i1``, ``ppc4_i2``
     - input and scan at the same timing inside the coherent phase
   * - ``linked_commit_coherent``
     - ``ppc4_i3``
     - size changes by linked commit while both sides run
   * - ``vsync_coincide_linked``
     - ``ppc4_i3``
     - linked input VSYNCs in the clock of a scan VSYNC (no scan lag), first
       with the scan side not armed and then armed by the link before, each
       frame at a new size and fill color
   * - ``free_phase``, ``free_phase_720``
     - ``ppc4_i3``, ``ppc4_i2``
     - scan VSYNC outside the coherent phase, checked block by block
   * - ``scan_120hz``
     - ``ppc4_i3``
     - 1920x1200 at the 120 Hz timing with full-frame writes and ready low
       one clock in eight
   * - ``latency_i1`` to ``latency_i4``
     - ``ppc4_i1``, ``ppc4_i2``, ``ppc4_i3``, ``ppc4_i4``
     - the same frames at each Lloyd stage count, for the latency rule
   * - ``sweep_720_ppc4_i2``, ``sweep_2560_ppc4_i4``, ``sweep_2560_ppc2_i4``
     - ``ppc4_i2``, ``ppc4_i4``, ``ppc2_i4``
     - the smallest and largest widths and the last rows of a 1600-line store
   * - ``edge_last_store_word``
     - ``ppc4_i2``
     - windows that end at the last word of the 720x1600 store (block 89 of
       row 799), with a 4095x4095 size clamped to it
   * - ``overrun``
     - ``ppc4_i1``
     - ready withheld for 400 clocks while the input runs
   * - ``edge_overrun_saturation``
     - ``ppc4_i2``
     - ready withheld for 400,000 clocks over a full 720x1600 frame, so
       OVERRUNS holds at 0xFFFF, then a small frame
   * - ``overrun_f4``, ``overrun_f8``
     - ``ppc4_i1_f4``, ``ppc2_i1_f8``
     - the stimulus of ``overrun`` with a write FIFO of 4 and of 8 entries
   * - ``overrun_exact_f4``, ``overrun_exact_f8``
     - ``ppc4_i1_f4``, ``ppc2_i1_f8``
     - the stimulus of ``overrun_exact_count``, where 32 words are delivered
       into a stall from an empty FIFO, so OVERRUNS must be 32 minus the
       depth (28 and 24)
   * - ``write_pressure_f4``, ``write_pressure_f8``
     - ``ppc4_i1_f4``, ``ppc2_i1_f8``
     - ready low at random in 70% and 85% of the clocks under writes at the
       peak rate, so the FIFO fills and drains repeatedly and words are
       dropped and counted, with windows, a linked commit and widths up to
       720
   * - ``underrun``, ``abandoned_read``
     - ``ppc4_i3``, ``ppc2_i3``
     - ready withheld in the scan frame, so rows are abandoned
   * - ``underruns_saturate``
     - ``ppc4_i1``
     - an 8x1200 scan frame with 3-clock lines run 116 times with ready low
       for 405,000 clocks, so more than 65,535 rows are late and UNDERRUNS
       holds at 0xFFFF, then frames with ready high
   * - ``frame_counters_past_16_bits``
     - ``ppc4_i1``
     - 65,540 VSYNC pulses on both sides with the input and the scan
       disabled, so IN_FRAMES and SCAN_FRAMES count past 0xFFFF
   * - ``registers``, ``registers_default``
     - ``ppc4_i1``, ``ppc4_i3``
     - every register rule, with overruns, underruns and a geometry error
   * - ``status_clear_at_event``
     - ``ppc4_i1``
     - a late scan row, words dropped by a full FIFO and lines with an extra
       beat, each in four frames of the same timing, where the first finds
       the event clock from ``irq_o`` and the others clear the bit one clock
       before, in and one clock after it
   * - ``reset_write_pending``, ``reset_write_pending_window``
     - ``ppc4_i1``, ``ppc2_i3``
     - reset while a write is presented and withheld
   * - ``reset_write_pending_last_row``
     - ``ppc4_i1``
     - reset while a write is withheld in a frame whose only writes are in
       its last block row, with a front porch of one line, so the write is
       presented after the video has ended
   * - ``reset_then_uncommitted``
     - ``ppc4_i1_f4``
     - a reset in a scan line, then a frame without a commit, whose input and
       scan run at the reset settings (disabled, 720x1200), then a committed
       frame
   * - ``scan_reset``, ``reset_after_read``
     - ``ppc4_i1``
     - reset in a scan line and right after a read is taken
   * - ``reset_all_ports``
     - ``ppc4_i3``
     - reset with every port busy, and an access on every port in the first
       clock after it
   * - ``reset_all_ports_input_disabled``
     - ``ppc2_i1_f8``
     - the same reset in a frame with the input disabled, so no word waits in
       the FIFO
   * - ``reset_one_clock_write_burst``
     - ``ppc4_i3``
     - reset for one clock while a write in the middle of a block row is
       presented and withheld, then a full frame and a windowed one
   * - ``reset_first_access_read``, ``reset_first_access_write``
     - ``ppc4_i3``
     - resets of every kind in one case, each followed by an APB read, or a
       write that is read back, with its setup phase in the first clock after
       reset
   * - ``reset_video_first_clock``
     - ``ppc4_i3``
     - input VSYNC and DE beats from the first clock after reset, then a
       frame committed during it whose DE beats start in the clock after its
       VSYNC
   * - ``reset_vsync_in_reset``
     - ``ppc4_i3``
     - both VSYNCs in the last clock of reset, which must not start a frame
   * - ``reset_vsync_held``
     - ``ppc4_i3``
     - both VSYNCs high from the last clock of reset into the first clock
       after it, which must start a frame because the value before counts as
       low
   * - ``reset_apb_setup_in_reset``
     - ``ppc4_i3``
     - an APB write whose setup phase is in the last clock of reset, which
       must wait one clock
   * - ``ready_low_across_scan``
     - ``ppc4_i3``
     - ready low for 1,200 clocks across a scan VSYNC and row handovers with
       the write FIFO full, in coherent timing
   * - ``edge_row0_lead_peak_writes``
     - ``ppc4_i3``
     - 1920-wide coherent frames whose row 0 lead is exactly the 648 clocks
       required, with ready low one clock in eight and the input writing at
       its peak rate
   * - ``full_2560``
     - ``ppc4_i4``
     - one full 2560x1600 frame with ready low one clock in eight
   * - ``gls_small``
     - ``ppc4_i3``
     - the small frame that ``make gls`` ran on the netlist before
       ``gls_reset_ready``
   * - ``gls_reset_ready``
     - ``ppc4_i3``
     - the case that ``make gls`` runs on the netlist: two small frames with
       ready low one clock in eight and a reset while a held write is
       presented
   * - cases from a random campaign (``overrun_exact_count``,
       ``narrow_widths_ppc2``, ``narrow_widths_ppc4``,
       ``scan_de_gaps_tight_blanking``, ``frame_size_clamped``,
       ``extreme_blocks``, ``coherent_mixed_sizes``,
       ``coherent_short_lines``, ``geometry_short_last_frame``,
       ``overrun_then_short_frame``, ``writes_after_long_idle``,
       ``reset_all_rows_not_rewritten``, ``reset_all_ports_held_read``,
       ``reset_all_ports_read_pulse``)
     - several
     - each named by the condition it reduces
   * - ``stress_window_commits``
     - ``ppc4_i3``
     - 60 frames of changing sizes and windows (empty, last row, last column)
       with commits at every place the testbench offers, stray register
       writes, self-refresh frames and DE gaps, ready low a quarter of the time
   * - ``stress_gaps_bursts_720``
     - ``ppc4_i2``
     - one-clock blanking and dense DE gaps on both sides, ready withheld in
       bursts of 4 to 16 clocks and twice for 500 clocks (words dropped and
       counted), sizes up to 4095 clamped
   * - ``stress_sizes_ppc2``
     - ``ppc2_i4``
     - 36 frames from 1x1 to 2560 wide and 1600 high with odd sizes, random
       windows and commit places, and the latency rule
   * - ``stress_resets``
     - ``ppc2_i3``
     - 48 frames with every reset placement of the testbench, each followed
       by more frames
   * - ``stress_coherent_refresh``
     - ``ppc2_i3``
     - 40 coherent frames at the earliest lag, some with the input disabled,
       window changes and COMMIT_NOW, with the block and commit phase checks
   * - ``stress_free_phase_720``
     - ``ppc4_i2``
     - free-running scan beside partial-window writes at width 717 and odd
       heights, ready low one clock in eight
   * - ``stress_random_start_ppc2``
     - ``ppc2_i4``
     - a randomized sequence of sizes, windows, commits and stray writes on
       seed 1003, whose random initial state once failed an assertion in the
       first clock of reset

The required quality figures (PSNR over the generated set and palette error
against SciPy) are measured on the reference model by ``make quality``. They
are outside this plan.

Features and rules
------------------

Each row names a rule of the Goanna-FBC interface specification, the cases
that exercise it, the checks that decide it and the cover points that show it
happened.

.. list-table::
   :header-rows: 1
   :widths: 30 28 18 24

   * - rule
     - cases
     - checks
     - cover points
   * - Configuration: PPC 2 and 4, 1 to 4 Lloyd stages, widths 720 to 2560,
       write FIFO of 4, 8 and 16 entries
     - every build, the sweep and latency cases, the ``_f4`` and ``_f8``
       cases
     - writes, scan pixels
     -
   * - Configuration: CONFIG and MAX_SIZE read the build
     - every case
     - registers
     -
   * - Reset: every register returns to its reset value, memory kept
     - reset cases
     - registers, scan pixels
     -
   * - Video timing: frame start at the VSYNC rising edge, also in the first
       clock after reset and with VSYNC already high in the last clock of it
     - every case, ``reset_video_first_clock``, ``reset_vsync_held``
     - writes, registers
     - ``vid_vsync_after_reset_c``, ``scan_vsync_after_reset_c``
   * - Video timing: the DE beats of line 0 from the clock after the VSYNC
     - ``reset_video_first_clock``
     - writes
     -
   * - Video timing: DE gaps inside a line, blanking lines not counted, also
       inside the active area
     - ``random_*``, sweep cases, ``input_line_lengths``,
       ``scan_line_lengths``
     - writes
     - ``de_gap_c``
   * - Compressed word: palette and predictive layouts
     - every case
     - writes, scan pixels
     - ``palette_word_c``, ``predict_word_c``
   * - Compressed word: step codes 0 to 7
     - ``low_amplitude``, ``default_build``, noise images
     - writes, scan pixels
     - ``step_code_0_c`` to ``step_code_7_c``
   * - Compressed word: a reserved mode decodes as the fill color
     - cases with random memory contents
     - scan pixels
     - ``reserved_word_read_c``
   * - Decoding: reconstruction chains with clamping
     - every case
     - writes, scan pixels
     - ``clamp_low_c``, ``clamp_high_c``
   * - Palette initialization, Lloyd stages and final stage, a block of one
       color
     - ``one_color``, ``two_centroids``, every case
     - writes
     - ``one_color_block_c``
   * - Mode decision: palette wins a tie
     - ``one_color``
     - writes
     - ``mode_tie_c``
   * - Input side: input disabled ignores the frame
     - ``enables``, ``geometry``
     - writes
     - ``input_disabled_c``
   * - Input side: edge replication for widths not a multiple of 8
     - ``odd_height``, width cases, sweep cases
     - writes
     - ``short_width_last_block_c``
   * - Input side: odd height repeats the last line
     - ``odd_height``, ``width_1914``, ``geometry``
     - writes
     - ``odd_height_last_row_c``
   * - Input side: window, clipping, empty window, fixed pitch
     - ``partial_window``, ``width_change``, ``random_*``
     - writes
     - ``window_offset_c``, ``window_clipped_x_c``, ``window_clipped_y_c``,
       ``window_empty_c``
   * - Input side: raster order, each window block exactly once
     - every case
     - writes
     - ``peak_rate_c``
   * - Input side: geometry errors, also from one line of another length
     - ``geometry``, ``geometry_single_line``, ``registers``,
       ``input_line_lengths``
     - writes, registers
     - ``geometry_error_c``
   * - Write latency: bound, and one clock more for a block completed one
       clock after the one before
     - every case with ready held, latency cases, width cases
     - latency, latency rule
     - ``held_block_c``
   * - Scan side: scan latency and delayed syncs
     - every case
     - scan timing
     -
   * - Scan side: fill color outside the frame and with the scan disabled,
       scan lines of any length
     - every serial case, ``enables``, ``scan_line_lengths``
     - scan pixels
     - ``scan_past_width_c``, ``scan_past_height_c``, ``scan_disabled_c``,
       ``scan_odd_last_line_c``
   * - Row cache: rows fetched once, in order, two rows ahead
     - every case, ``one_beat_lines``
     - reads
     -
   * - Row cache: underrun shows the fill color and is counted, UNDERRUNS
       holds at 0xFFFF
     - ``underrun``, ``abandoned_read``, ``registers``, ``underruns_saturate``
     - scan pixels, registers
     - ``underrun_c``
   * - Row cache: data of an abandoned row is dropped
     - ``abandoned_read``, ``scan_cut``
     - scan pixels, blocks
     - ``read_dropped_c``, ``return_at_cancel_c``
   * - Row cache: reads in flight dropped at a scan VSYNC, rows 0 and 1
       fetched again
     - ``scan_cut``
     - scan pixels, blocks, reads
     - ``reads_at_scan_vsync_c``
   * - Row cache: fetch budget, no underrun at the 120 Hz timing with ready
       low one clock in eight
     - ``scan_120hz``, ``free_phase``, ``coherent_one_in_eight``
     - scan pixels, blocks, registers
     -
   * - Coherent phase: scan frame N shows input frame N inside the stated
       phase, a whole old or new word outside it
     - coherent and free-phase cases, ``linked_commit_coherent``
     - scan pixels, blocks
     -
   * - Frame memory port: a request held until taken, ready withheld
     - ``random_*``, ``ready_one_in_eight``, coherent cases
     - requests, assertions
     - ``write_withheld_c``, ``read_withheld_c``
   * - Frame memory port: read data two clocks after the take, stray
       ``rvalid`` ignored
     - ``reset_after_read``, ``reset_all_ports``
     - scan pixels
     - ``stale_read_data_c``
   * - Frame memory port: FIFO full, the word dropped and counted
     - ``overrun``, ``registers``, the ``overrun_*`` and ``write_pressure_*``
       cases
     - writes, registers
     - ``fifo_full_c``, ``overrun_c``
   * - Reset distribution: in reset for one clock after ``rst_ni`` rises, so
       VSYNC and DE there are ignored and an APB access waits
     - ``reset_vsync_in_reset``, ``reset_apb_setup_in_reset``, ``scan_reset``
     - registers, scan timing, APB
     - ``vid_vsync_in_reset_c``, ``scan_vsync_in_reset_c``,
       ``apb_setup_in_reset_c``
   * - Reset distribution: a reset of one clock is complete
     - ``reset_one_clock_write_burst``, ``reset_after_read``,
       ``reset_all_ports``
     - writes, registers
     - ``reset_write_pending_c``
   * - Resets: input side, encoder and FIFO in mid-traffic
     - ``reset_write_pending``, ``reset_write_pending_window``,
       ``reset_write_pending_last_row``, ``reset_one_clock_write_burst``,
       ``reset_all_ports``
     - writes, requests
     - ``reset_write_pending_c``
   * - Resets: read path and scan side
     - ``scan_reset``, ``reset_after_read``, ``reset_all_ports``,
       ``reset_all_ports_input_disabled``, ``reset_then_uncommitted``
     - reads, scan pixels, scan timing
     - ``reset_read_pending_c``
   * - Resets: no transfer in reset, an access in the first clock after it
     - every case, ``reset_first_access_read``, ``reset_first_access_write``
     - APB, requests
     - ``apb_after_reset_c``, ``apb_write_after_reset_c``
   * - Requests that meet: COMMIT in the clock of a VSYNC
     - ``commit_at_vsync``, ``commit_at_scan_vsync``
     - writes, scan pixels, registers
     - ``commit_at_input_vsync_c``, ``commit_at_scan_vsync_c``
   * - Requests that meet: settings write in the clock of a VSYNC
     - ``settings_at_vsync``
     - writes, scan pixels, registers
     - ``settings_at_vsync_c``
   * - Requests that meet: status clear with a hardware event
     - ``registers``, ``status_clear_at_event``
     - register rules, status clear
     - ``status_clear_at_underrun_c``, ``status_clear_at_overrun_c``,
       ``status_clear_at_geometry_c``, ``status_clear_at_input_frame_c``,
       ``status_clear_at_scan_frame_c``
   * - Requests that meet: counter read in the clock of an increment
     - ``registers``
     - register rules
     - ``counter_read_at_increment_c``
   * - Requests that meet: scan read and input write of the same word
     - coherent cases
     - blocks
     -
   * - Control: pending, committed, staging and active copies, linked and
       now
     - ``window_mid_frame``, ``width_change``, ``window_split``,
       ``self_refresh``, ``commit_at_vsync``
     - writes, scan pixels, registers
     - ``commit_linked_c``, ``commit_now_c``
   * - Control: both COMMIT bits, and neither
     - ``registers``, ``commit_at_scan_vsync``, ``settings_at_vsync``
     - register rules, registers, scan pixels
     - ``commit_both_c``, ``commit_neither_c``
   * - Register map: PSLVERR, clamping, reserved bits, W1C, interrupt,
       frame counters past 16 bits
     - every case, ``registers``, ``frame_counters_past_16_bits``
     - registers, register rules
     - ``slverr_c``, ``size_clamped_c``, ``irq_c``

Cover points
------------

The cover points are ``cover property`` statements in ``dv/tb/tb_cover.sv``,
bound into ``gfbc_top``. They observe its ports and the records passed between
its units, never the inside of a unit. Where the rule is stated at the ports,
the point tracks what it needs there, such as the write FIFO occupancy from
the words delivered and taken and the line and beat of each side.

.. list-table::
   :header-rows: 1

   * - cover point
     - hit when
   * - ``palette_word_c``
     - a palette word is taken by the memory
   * - ``predict_word_c``
     - a predictive word is taken
   * - ``step_code_0_c`` to ``step_code_7_c``
     - a predictive word using that step code on any channel is taken
   * - ``clamp_low_c``, ``clamp_high_c``
     - a predictive word is taken whose reconstruction clamps a sum below 0
       or above 255
   * - ``one_color_block_c``
     - the assembler delivers a block of one color
   * - ``mode_tie_c``
     - the palette and predictive errors of a block are equal
   * - ``held_block_c``
     - the last beat of a line completes a block one clock after the beat
       that completed the block before it
   * - ``peak_rate_c``
     - four blocks delivered two clocks apart
   * - ``odd_height_last_row_c``
     - a word of the last block row of an odd-height frame is taken
   * - ``short_width_last_block_c``
     - a word of the last block column is taken with W not a multiple of 8
   * - ``window_clipped_x_c``, ``window_clipped_y_c``
     - a word of the last column or row is taken with the window reaching
       past it
   * - ``window_offset_c``
     - the first word of a window with X0 and Y0 above zero is taken
   * - ``window_empty_c``
     - an input frame starts with the input enabled and a window that is
       empty after clipping
   * - ``input_disabled_c``
     - a DE beat arrives with the input disabled
   * - ``de_gap_c``
     - DE drops for one clock inside a line
   * - ``geometry_error_c``
     - a geometry error is reported
   * - ``write_withheld_c``, ``read_withheld_c``
     - a write or a read is presented with ready low
   * - ``fifo_full_c``
     - the write FIFO holds ``write_fifo_depth`` words
   * - ``overrun_c``
     - a word is dropped
   * - ``read_dropped_c``
     - a row is abandoned while a read is presented or in flight
   * - ``return_at_cancel_c``
     - read data returns in the clock its row is abandoned
   * - ``reads_at_scan_vsync_c``
     - a scan VSYNC comes with reads in flight
   * - ``reserved_word_read_c``
     - a word with a reserved mode is read
   * - ``stale_read_data_c``
     - ``rvalid`` arrives with no read taken two clocks before
   * - ``reset_write_pending_c``, ``reset_read_pending_c``
     - reset is asserted while a write or a read is presented
   * - ``underrun_c``
     - an underrun is counted
   * - ``scan_past_width_c``, ``scan_past_height_c``
     - a scan beat at column W or beyond, or at line H or beyond
   * - ``scan_odd_last_line_c``
     - a scan beat on the last line of an odd-height frame
   * - ``scan_disabled_c``
     - a scan beat with the scan disabled
   * - ``commit_linked_c``, ``commit_now_c``, ``commit_both_c``,
       ``commit_neither_c``
     - COMMIT written with bit 0, bit 1, both or neither
   * - ``commit_at_input_vsync_c``, ``commit_at_scan_vsync_c``
     - the access phase of a COMMIT write is in the clock of a VSYNC rising
       edge of that side
   * - ``settings_at_vsync_c``
     - a settings register is written in the clock of a VSYNC rising edge
   * - ``status_clear_at_underrun_c``, ``status_clear_at_overrun_c``,
       ``status_clear_at_geometry_c``, ``status_clear_at_input_frame_c``,
       ``status_clear_at_scan_frame_c``
     - the access phase of a W1C of that STATUS bit is in the clock of its
       event
   * - ``counter_read_at_increment_c``
     - IN_FRAMES or SCAN_FRAMES is read in the clock of its increment
   * - ``size_clamped_c``
     - FRAME_SIZE is written with a field of zero or above the maximum
   * - ``slverr_c``
     - an access ends with PSLVERR
   * - ``irq_c``
     - ``irq_o`` rises
   * - ``apb_after_reset_c``, ``apb_write_after_reset_c``
     - an APB setup phase, or the setup phase of a write, in the first clock
       after reset
   * - ``vid_vsync_after_reset_c``, ``scan_vsync_after_reset_c``
     - a VSYNC in the first clock after reset
   * - ``apb_setup_in_reset_c``
     - an APB setup phase in the last clock of reset, after ``rst_ni`` rises
   * - ``vid_vsync_in_reset_c``, ``scan_vsync_in_reset_c``
     - a VSYNC rising edge in the last clock of reset, after ``rst_ni`` rises

Coverage
--------

``make coverage`` runs every case on builds instrumented for line, branch and
cover point coverage and merges the results. The target is 90% of the RTL's
lines and 90% of its branches, and every cover point hit. The SRAM macro
models, the assertion blocks and the constant functions of the package and
the RAM wrapper are excluded, each with its reason in
``dv/coverage/exclusions.txt``.

The figures below were measured by ``make coverage`` on all 89 cases, all of
which passed, in 588 s of wall time with eight runs at a time (the
instrumented builds included). Lines and branches are counted after the
exclusions.

.. list-table:: Measured coverage
   :header-rows: 1

   * - unit
     - lines
     - line %
     - branches
     - branch %
   * - arbiter
     - 105 / 105
     - 100.0
     - 41 / 41
     - 100.0
   * - assembler
     - 219 / 219
     - 100.0
     - 57 / 57
     - 100.0
   * - common
     - 49 / 49
     - 100.0
     - 15 / 15
     - 100.0
   * - control
     - 229 / 232
     - 98.7
     - 105 / 108
     - 97.2
   * - decoder
     - 248 / 251
     - 98.8
     - 81 / 85
     - 95.3
   * - packer
     - 33 / 33
     - 100.0
     - 6 / 6
     - 100.0
   * - palette
     - 372 / 374
     - 99.5
     - 58 / 60
     - 96.7
   * - predict
     - 181 / 181
     - 100.0
     - 32 / 32
     - 100.0
   * - total
     - 1436 / 1444
     - 99.4
     - 395 / 404
     - 97.8

All 64 cover points were hit, and line and branch coverage meet the target.
A status clear in the clock of its event has one cover point for each STATUS
event bit. ``registers`` hits the two frame bits and ``status_clear_at_event``
the other three.
``commit_both_c`` is hit by the register access checks of ``registers`` as
well as by the frames committed with both bits.

Gaps
----

The following rules and conditions are not yet shown by any case, or cannot
be shown by the measures above.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - gap
     - test that would close it
   * - a scan VSYNC in the middle of a row fetch, with reads of the old row
       still to be presented after the edge
     - a cut a few words before the end of a row, once the read order check
       states how soon after the edge the old row's reads must stop
   * - read data returning in the clock of an underrun hand-over
     - ready given one clock at a time so that a read is taken two clocks
       before the first beat of its row, with the block checker deciding the
       word
   * - IN_FRAMES and SCAN_FRAMES wrapping from 0xFFFFFFFF to 0
     - not reachable in simulation time. A wrap takes 2^32 VSYNCs, at least
       8.6 x 10^9 clocks, which is several days at the 20,000 to 30,000
       clocks a second that these cases simulate. ``frame_counters_past_16_bits``
       shows the count carrying past 16 bits instead
   * - a scan read and an input write of the same word in adjacent clocks
     - the order is free, and the blocks check accepts either word, so no
       case aims at it

The uncovered points have these causes. Verilator does not count a
``return`` inside an ``if`` of a function, so the reorder of the palette's
final stage, the FRAME_SIZE clamp and the decoder's clamps show as uncovered
lines although the writes, registers and scan pixels checks pass through
them. The cover points ``clamp_low_c`` and ``clamp_high_c`` show the clamps
from the written words instead. The default arm of the register write decode
cannot be reached, because a write to any other offset is an access error and
never enters the decode, and it stays in the figures as uncovered. The line
of the decoder row cache that marks a command abandoned while it is presented
and not taken is not reached at the top level, because the arbiter never
holds ``fetch_ready`` low in that state. The decoder testbench reaches it, but
it is not part of the coverage run. The saturation of the scan beat counter was
not reached by the cases measured above. ``scan_line_lengths`` now drives a
scan line of 4,200 beats, but the coverage run has not been repeated with it.

Reprojection engine
-------------------

``gfbc_reproject`` is verified at its own ports by the testbench
``tb_reproject``. The testbench drives the video input, the APB transfers and
the resets from files written by the reprojection reference model
(``dv/reproject/model``), and compares every output with the model's files
clock by clock. The model is written from the reprojection engine interface
specification alone, and expected values never come from the design. A case
is a JSON file in ``dv/tests/cases/reproject``. ``make case-rp-<name>``
expands it with the model, builds the testbench for the build the case names
and runs it from random initial state on the case seed. ``make
test-reproject`` runs the model self-test and then every case, the full-frame
cases first. The targets are defined in ``dv/reproject/reproject.mk``.

Checks
~~~~~~

Every case runs all of the checks below over every clock from clock 0 to the
end of the run.

.. list-table::
   :header-rows: 1

   * - check
     - rule
   * - output timing
     - ``out_de_o``, ``out_hsync_o`` and ``out_vsync_o`` equal in every clock
       the replay of the input lines LD lines and 64 clocks later, and are low
       in reset and before the first output frame after it
   * - output pixels
     - every lane and channel of every DE clock equals the model's pixel, and
       ``out_pixel_o`` is zero while ``out_de_o`` is low. The lines of a frame
       that breaks a timing rule, and every line of a frame outside the
       geometry limits, are not compared
   * - APB
     - every transfer completes in the clock the model gives (one wait state
       for a MESH_DATA read, later for a transfer that meets a reset), PSLVERR
       and PRDATA equal the model under its mask, and both are zero outside an
       access phase
   * - interrupt
     - ``irq_o`` equals the model in every clock, except where an enabled
       STATUS bit falls in a window that the specification leaves open
   * - ports in reset
     - every output low and PREADY low while ``rst_ni`` is low, and no unknown
       output bit after reset
   * - forced ring writes
     - ``forced_o`` of the line ring is low in every clock of an output frame
       that keeps the timing rules and the geometry limits and is followed by
       an input frame that keeps the rules, from its ``V`` to the next ``V``
   * - assertions
     - the concurrent assertions of every unit, on in every build
   * - files
     - every stimulus and expected file read to its end, with the record
       counts of ``args.txt`` and ``expect.txt``

A forced write is charged to the output frame being drawn, because within the
timing rules the reads of that frame's lines are the only traffic that can hold
a write back. The write buffer drains in the vertical blanking, so a frame
outside the limits does not carry forced writes into the next one. The model
writes these spans into ``limits.txt``, and the testbench reads ``forced_o``
through the hierarchy (``u_dut.u_ring``), the only signal it takes from inside
the design.

Every flop and memory of the design starts from a random value drawn from the
case seed (``--x-initial unique`` and ``+verilator+rand+reset+2``), and
``rst_ni`` is held low for four edges before clock 0. A case passes only when
the testbench prints ``PASS <case>`` and the simulator exits cleanly. A
mismatch is printed with its clock, output frame, line, column and channel,
and the run stops with ``FAIL`` after 20 of them. A design assertion stops the
run at once.

Builds
~~~~~~

.. list-table::
   :header-rows: 1

   * - build
     - PPC
     - max width
     - max height
     - ring lines
     - R
     - LD
   * - ``ppc4_r32_w1920``
     - 4
     - 1920
     - 1200
     - 32
     - 14
     - 16
   * - ``ppc2_r32_w1920``
     - 2
     - 1920
     - 1200
     - 32
     - 14
     - 16
   * - ``ppc4_r16_w720``
     - 4
     - 720
     - 1200
     - 16
     - 6
     - 8
   * - ``ppc4_r64_w2560_h1600``
     - 4
     - 2560
     - 1600
     - 64
     - 30
     - 32

The first is the default configuration. A binary refuses a case made for
another build.

Test cases
~~~~~~~~~~

Frames are 320 to 352 pixels wide and 40 to 96 lines high except where the
row gives a size, and the build is ``ppc4_r32_w1920`` where the row names
none.

.. list-table::
   :header-rows: 1
   :widths: 22 16 44 18

   * - case
     - build
     - what it shows
     - target
   * - ``identity_disabled``
     -
     - disabled frames of a random and a ramp image, every pixel equal to its
       input pixel
     - ``case-rp-identity_disabled``
   * - ``identity_enabled``
     -
     - the identity pose and a zero vertex table in frame and band mode, where
       the transform is exact
     - ``case-rp-identity_enabled``
   * - ``translate_integer``
     -
     - translations of (5, 3) and (-7, -14) pixels, the fill colour at the
       uncovered edges
     - ``case-rp-translate_integer``
   * - ``translate_fraction``
     -
     - translations in 1/64 pixel and one of (0.3, -0.7) at width 336, frame
       and band mode
     - ``case-rp-translate_fraction``
   * - ``chromatic``
     -
     - a constant lens offset of its own for each channel, with a translation
       on a checker image at 352x48
     - ``case-rp-chromatic``
   * - ``chromatic_radial``
     -
     - radial barrel offsets of three strengths, one a channel, at 352x80 in
       frame and band mode
     - ``case-rp-chromatic_radial``
   * - ``rotate_limits``
     -
     - rotations with a vertical step of exactly 1/16 pixel, both ways, and
       of 5/64 beyond the limit
     - ``case-rp-rotate_limits``
   * - ``scale_limits``
     -
     - horizontal scales of 3/2 and 0 (the step limits 48 and 0), 3/4, and
       1/64 beyond each limit
     - ``case-rp-scale_limits``
   * - ``reversal_cell_boundary``
     -
     - a zigzag vertex table whose ``v`` turns at every cell boundary, so the
       window reverses there
     - ``case-rp-reversal_cell_boundary``
   * - ``reach``
     -
     - vertical translations of 13.75, 14 and -14 lines (R) and of 15 and -15
       beyond it, RANGE, RANGE_COUNT and their clears
     - ``case-rp-reach``
   * - ``outside_frame``
     -
     - sources left of, right of, above and below the frame, and a width of
       322 with a short last beat
     - ``case-rp-outside_frame``
   * - ``pose_invalid``
     -
     - a perspective that puts vertex denominators outside [1/2, 2) at width
       1920 (POSE, fill of their cells), then a valid perspective
     - ``case-rp-pose_invalid``
   * - ``ppc2``
     - ``ppc2_r32_w1920``
     - two pixels a clock with disabled, translated, rotated and scaled frames,
       band mode and one frame beyond the reach
     - ``case-rp-ppc2``
   * - ``random_geometry_1`` to ``random_geometry_3``
     -
     - random rotation, scale, translation and perspective on a wave vertex
       table at widths 480, 720 and 352, both modes
     - ``case-rp-random_geometry_1`` to ``_3``
   * - ``size_change_r32``
     -
     - a new size every frame up to 1920x40, FRAME_SIZE written two clocks
       before, in and one clock after the input VSYNC
     - ``case-rp-size_change_r32``
   * - ``size_change_r64``
     - ``ppc4_r64_w2560_h1600``
     - sizes from 2560x40 to 320x96 with rotations, and a translation of 30
       lines (R)
     - ``case-rp-size_change_r64``
   * - ``ring16_w720``
     - ``ppc4_r16_w720``
     - 720x64 frames with translations of 6 lines (R) and 7, then a disabled
       360x50 frame
     - ``case-rp-ring16_w720``
   * - ``ring64_h1600``
     - ``ppc4_r64_w2560_h1600``
     - a full 320x1600 frame in band mode with a wave vertex table, then a
       disabled one
     - ``case-rp-ring64_h1600``
   * - ``full_1920_120hz``
     -
     - one 1920x1200 frame at the 120 Hz timing (lines of 540 and 539
       clocks) with the largest steps of the limits, frame mode
     - ``case-rp-full_1920_120hz``
   * - ``full_1920_2080x1235``
     -
     - the same mapping on 520-clock lines and a gradient image, band mode
     - ``case-rp-full_1920_2080x1235``
   * - ``commit_vsync``
     -
     - COMMIT in the clock of the output VSYNC in frame and band mode, and
       pose writes across it
     - ``case-rp-commit_vsync``
   * - ``commit_band_row1``
     -
     - COMMIT in, one clock before and one clock after the transform start
       of vertex row 1 (``V + 1 + 3 C``), band mode at 320x96
     - ``case-rp-commit_band_row1``
   * - ``ctrl_write_vsync``
     -
     - CTRL written in clock ``V`` of three frames (enable, band, disable),
       each taken at the next ``V``, with STATUS.ACTIVE read after each
     - ``case-rp-ctrl_write_vsync``
   * - ``fill_write_vsync``
     -
     - FILL written in clock ``V`` of two frames, each taken at the next
       ``V``
     - ``case-rp-fill_write_vsync``
   * - ``vsync_in_out_same_clock``
     -
     - the input VSYNC of frame 2 in the clock of the output VSYNC of frame
       1, made by a 17-line frame whose last line has 64 clocks, with STATUS,
       OUT_FRAMES and FRAME_SIZE read around it and ``irq_o`` on both bits
     - ``case-rp-vsync_in_out_same_clock``
   * - ``mesh_read_reset``
     -
     - a MESH_DATA read with its setup phase in the clock in which
       ``rst_ni`` falls, two clocks later and in the clock in which it rises,
       completing in ``RISE + 3`` from entry 0, with MESH_ADDR and the next
       entry read after it
     - ``case-rp-mesh_read_reset``
   * - ``mesh_access_reset``
     -
     - a MESH_DATA read and a MESH_DATA write each set up one and two clocks
       before the fall of ``rst_ni``, and a STATUS and an ID read set up one
       clock before it, each checked at its completion clock. MESH_ADDR and
       the entry are read back after each vertex table access
     - ``case-rp-mesh_access_reset``
   * - ``mesh_write_reset_clocks``
     -
     - a MESH_DATA write with the fall of ``rst_ni`` in the clock before its
       setup phase, in its setup phase, in its access phase and one and two
       clocks after it, and with its setup phase in the clock in which
       ``rst_ni`` rises. MESH_ADDR, the addressed entry, the entry after it
       and entries 0 and 1 are read back after each reset
     - ``case-rp-mesh_write_reset_clocks``
   * - ``mesh_read_reset_clocks``
     - ``ppc2_r32_w1920``
     - the same placements for a MESH_DATA read, the fall also in each of
       its two access phase clocks, with the data, PSLVERR and completion
       clock of the read and the entries read back unchanged
     - ``case-rp-mesh_read_reset_clocks``
   * - ``mesh_write_burst``
     -
     - three back-to-back MESH_DATA writes with a MESH_DATA read set up
       right after the last, without a reset, with the fall in the setup
       phase of the read and with the fall in the access phase of the last
       write, and a MESH_DATA write followed at once by the CTRL write that
       enables an exact frame drawn from the written entry
     - ``case-rp-mesh_write_burst``
   * - ``line_clocks_min``
     -
     - blank lines of 64 clocks (``LineClocksMin``) in the front porch, the
       first of them replayed right after the last active output line,
       enabled frames in frame and band mode
     - ``case-rp-line_clocks_min``
   * - ``front_porch_min``
     -
     - a front porch of exactly 2 clocks (``FrontPorchMin``) on every active
       line as received and as replayed, 122-clock lines
     - ``case-rp-front_porch_min``
   * - ``vblank_min``
     -
     - the first DE clock of active line 0 exactly ``6 C + 80`` clocks after
       ``V`` (146 at width 320 and 152 at 352), frame and band mode
     - ``case-rp-vblank_min``
   * - ``vblank_min_w832``
     -
     - the same at width 832 (242 clocks), the widest at which one VSYNC
       line and lines of one length reach it, with a horizontal blanking of
       exactly 32 clocks
     - ``case-rp-vblank_min_w832``
   * - ``forced_write_recovery``
     -
     - a vertex table that runs ``u`` at 8 times the column and wraps inside
       the frame, on 122-clock lines, so that the ring forces writes (69
       clocks in the last run), then a disabled frame and an enabled frame
       within the limits, both exact and without a forced write
     - ``case-rp-forced_write_recovery``
   * - ``limits_w2560_short_lines``
     - ``ppc4_r64_w2560_h1600``
     - two 2560x64 frames with the largest steps of the limits (48 and
       ``v`` turning by 2 at every cell boundary) on lines with a front
       porch of 2 clocks, frame and band mode, no forced write
     - ``case-rp-limits_w2560_short_lines``
   * - ``commit_band_before_start``
     -
     - COMMIT one clock before the transform start of vertex rows 2 and 3,
       band mode
     - ``case-rp-commit_band_before_start``
   * - ``commit_band_at_start``
     -
     - COMMIT in the clock of those starts
     - ``case-rp-commit_band_at_start``
   * - ``commit_band_after_start``
     -
     - COMMIT one clock after those starts
     - ``case-rp-commit_band_after_start``
   * - ``mesh_write_enabled``
     -
     - vertex table accesses refused while CTRL or the current frame is
       enabled and with the setup phase in ``V``, then accepted, up to the last
       entry and one past it
     - ``case-rp-mesh_write_enabled``
   * - ``registers``
     -
     - reset values, PSLVERR on read-only and unlisted offsets, FRAME_SIZE
       clamping, pose sign copies, reserved and address bits 1:0, W1C
     - ``case-rp-registers``
   * - ``status_clear_event``
     -
     - W1C of RANGE, OUT_FRAME and IN_FRAME in the clock of their event,
       counter reads at their change, IRQ_EN writes
     - ``case-rp-status_clear_event``
   * - ``reset_mid_frame``
     -
     - reset in an enabled frame, register reads from the first clock after
       it, output idle until the next whole frame
     - ``case-rp-reset_mid_frame``
   * - ``reset_mid_commit``
     -
     - reset falling in the access phase of a COMMIT in band mode, the pose
       read back after it
     - ``case-rp-reset_mid_commit``
   * - ``geometry_g1``
     -
     - G1 broken by VSYNC falling in the middle of a line, GEOMETRY and
       ``irq_o``, the next frame exact
     - ``case-rp-geometry_g1``
   * - ``geometry_g2``
     -
     - G2 broken by DE of active line 0 inside HSYNC
     - ``case-rp-geometry_g2``
   * - ``geometry_g3``
     -
     - G3 broken by a one-clock DE gap in active line H / 2
     - ``case-rp-geometry_g3``
   * - ``geometry_g4``
     -
     - G4 broken by a front porch line of 63 clocks
     - ``case-rp-geometry_g4``
   * - ``geometry_g5``
     -
     - G5 broken by DE of active line 3 ending one clock before the next line
     - ``case-rp-geometry_g5``
   * - ``geometry_g6``
     -
     - G6 broken by 31 blanking clocks between active lines 3 and 4
     - ``case-rp-geometry_g6``
   * - ``geometry_g7``
     -
     - G7 broken by a blank last active line
     - ``case-rp-geometry_g7``
   * - ``geometry_g8``
     -
     - G8 broken by a frame without back porch on 112-clock lines. The
       frames around it keep a horizontal blanking of exactly 32
     - ``case-rp-geometry_g8``

Every geometry case runs a frame within the limits, the broken frame and
another frame within the limits, and reads and clears STATUS.GEOMETRY.

A case places an access at the clock of an event with ``"exact": true``, and
the generator refuses the case when the access cannot fall in that clock or
when the model does not find the event there (a transform start, an output
VSYNC). A case also states what it needs of its timing (``expect_timing``:
shortest line, front porch, horizontal and vertical blanking), which clocks
must coincide (``same_clock``) and which access must have its setup phase in a
reset (``meets_reset``), and it is refused when the model measures otherwise.
The model self-test runs one case of each kind that the testbench cannot run
(unknown or malformed fields, a rule broken that the case does not name, DE
outside its line, anchors outside the stream, accesses that meet on the bus,
overlapping resets, wrong expectations) and requires that the generator
refuses each with one line and exit code 2.

Cover points
~~~~~~~~~~~~

The cover points of the engine are ``cover property`` statements in
``dv/reproject/tb/tb_rp_cover.sv``, bound into ``gfbc_reproject``. They
observe its ports and the signals between its units, never the inside of a
unit. ``V`` is the first clock in which ``out_vsync_o`` is high at the pins,
and an APB access is counted in the clock of its access phase in which PREADY
is high. A reset in the table below is one that falls after the first reset
has ended, so the reset at the start of every case does not count.

.. list-table::
   :header-rows: 1

   * - cover point
     - hit when
   * - ``range_set_c``, ``window_set_c``, ``late_set_c``,
       ``geometry_set_c``, ``pose_set_c``, ``out_frame_set_c``,
       ``in_frame_set_c``
     - the event of that STATUS bit is signalled to the registers
   * - ``forced_write_c``
     - a ring write takes its bank ahead of the fetches
   * - ``position_blend_c``
     - a position is blended
   * - ``position_past_width_c``
     - a position is filled because ``X >= W``
   * - ``position_outside_c``
     - a position with ``X < W`` is filled because its source is outside
       the frame
   * - ``position_range_c``
     - a position is filled for reach
   * - ``position_invalid_vertex_c``
     - a position is filled because a vertex of its cell is invalid
   * - ``blend_last_column_c``, ``blend_last_row_c``
     - a blended position repeats the last column or the last row
   * - ``frame_disabled_c``
     - an output frame starts disabled
   * - ``frame_mode_c``, ``band_mode_c``
     - an enabled frame in frame mode follows a disabled one, or an enabled
       frame in band mode follows one that is not
   * - ``enable_off_c``, ``band_off_c``
     - an enabled frame is followed by a disabled one, or a band mode frame by
       an enabled frame in frame mode
   * - ``transform_row_0_c``
     - vertex row 0 starts in ``V + 1``
   * - ``transform_row_1_c``, ``transform_band_row_c``
     - vertex row 1, or a later row, starts
   * - ``commit_zero_c``
     - COMMIT is written with bit 0 clear
   * - ``commit_before_transform_c``, ``commit_at_transform_c``,
       ``commit_after_transform_c``
     - in band mode, COMMIT one clock before, in or one clock after the
       start of a vertex row (row 2 or later for the clock of the start)
   * - ``commit_at_row_1_c``
     - in band mode, COMMIT in the clock in which vertex row 1 starts
   * - ``commit_at_vsync_frame_c``, ``commit_at_vsync_band_c``
     - COMMIT in ``V`` of a frame in frame mode, or in band mode
   * - ``pose_at_transform_c``, ``pose_at_vsync_c``
     - a POSE register is written in the clock of a vertex row start, or in
       ``V``
   * - ``ctrl_at_vsync_c``, ``fill_at_vsync_c``
     - CTRL or FILL is written in ``V``
   * - ``vsync_in_and_out_c``
     - ``vid_vsync_i`` rises at the pins in ``V``
   * - ``size_at_input_vsync_c``, ``size_after_input_vsync_c``
     - FRAME_SIZE is written in the clock in which ``vid_vsync_i`` rises at
       the pins, or one clock later
   * - ``size_clamped_c``
     - FRAME_SIZE is written with a width below 320 or above ``max_width``, or
       a height of zero or above ``max_height``
   * - ``mesh_write_c``, ``mesh_read_c``
     - the vertex table takes a write or a read
   * - ``mesh_last_entry_c``
     - entry ``ENTRIES - 1`` is accessed
   * - ``mesh_refused_ctrl_c``, ``mesh_refused_active_c``
     - a MESH_DATA setup phase while only CTRL.ENABLE, or only the enable of
       the current output frame, is set
   * - ``mesh_refused_address_c``
     - a MESH_DATA setup phase with MESH_ADDR at ENTRIES or above
   * - ``mesh_at_vsync_disabling_c``
     - a MESH_DATA setup phase in a ``V`` that takes CTRL.ENABLE 0 while the
       current frame is enabled
   * - ``clear_range_at_event_c``, ``clear_out_frame_at_event_c``,
       ``clear_in_frame_at_event_c``
     - the W1C of that STATUS bit is in the clock of its event
   * - ``range_count_write_at_range_c``
     - RANGE_COUNT is written in a clock with pixels filled for reach
   * - ``out_frames_read_at_vsync_c``, ``out_line_read_at_line_c``
     - OUT_FRAMES is read in ``V``, or OUT_LINE in the clock of its increment
   * - ``irq_enable_write_c``
     - IRQ_EN is written
   * - ``irq_c``
     - ``irq_o`` rises
   * - ``slverr_c``
     - an access ends with PSLVERR
   * - ``reset_in_enabled_frame_c``
     - ``rst_ni`` falls while the current output frame is enabled
   * - ``reset_in_commit_c``
     - ``rst_ni`` falls in the access phase of a COMMIT write
   * - ``mesh_read_at_reset_fall_c``, ``mesh_read_at_reset_rise_c``
     - the setup phase of a MESH_DATA read in the clock in which ``rst_ni``
       falls, or in the clock in which it rises
   * - ``apb_after_reset_c``, ``apb_write_after_reset_c``
     - an APB setup phase, or the setup phase of a write, in the first clock
       after a reset
   * - ``line_after_reset_c``, ``frame_after_reset_c``
     - ``vid_hsync_i`` or ``vid_vsync_i`` high in the first clock after a
       reset

A cover point that several channels, lanes or banks could hit is one
statement over all of them, so it has one count.

Coverage
~~~~~~~~

The cases of ``make test-reproject`` run on the four builds compiled with
Verilator's line and cover point counters, and ``make coverage`` merges their
coverage files apart from the codec's (see the coverage notes in
``dv/coverage``). The target is 90% of the lines and 90% of the branches of
``rtl/reproject``, and every cover point above hit. The assertion blocks are
excluded for the same reason as in the codec. No other part of the engine is
excluded. The common cells in ``rtl/common`` are counted with the codec.

The cases below were added for conditions that no other case reached.

.. list-table::
   :header-rows: 1
   :widths: 25 55 20

   * - case
     - what it shows
     - cover points
   * - ``cov_vsync_access``
     - POSE2 written and OUT_FRAMES read in ``V``, CTRL and FILL written in
       ``V``, COMMIT written with bit 0 clear, and MESH_DATA refused while
       only CTRL is enabled
     - ``pose_at_vsync_c``, ``out_frames_read_at_vsync_c``,
       ``mesh_refused_ctrl_c``
   * - ``cov_reset_input_vsync``
     - a reset in an enabled frame that ends with ``vid_vsync_i`` rising and
       an IRQ_EN write set up in the first clock after it. The frame that
       starts there takes the reset size of FRAME_SIZE and breaks G7, and
       the next frame is exact
     - ``apb_write_after_reset_c``, ``frame_after_reset_c``

The figures below were measured by ``make coverage`` on all 52 cases of the
engine, all of which passed. Lines and branches are counted after the
exclusions, and a unit is one file (``top`` is ``gfbc_reproject.sv``).

.. list-table:: Measured coverage of the reprojection engine
   :header-rows: 1

   * - unit
     - lines
     - line %
     - branches
     - branch %
   * - control
     - 215 / 224
     - 96.0
     - 95 / 98
     - 96.9
   * - coord
     - 278 / 278
     - 100.0
     - 62 / 62
     - 100.0
   * - fetch
     - 5 / 5
     - 100.0
     - 2 / 2
     - 100.0
   * - fetch_bank
     - 88 / 88
     - 100.0
     - 18 / 18
     - 100.0
   * - fetch_channel
     - 129 / 129
     - 100.0
     - 14 / 14
     - 100.0
   * - fetch_window
     - 260 / 260
     - 100.0
     - 40 / 40
     - 100.0
   * - filter
     - 92 / 92
     - 100.0
     - 8 / 8
     - 100.0
   * - mesh
     - 21 / 21
     - 100.0
     - 12 / 12
     - 100.0
   * - reciprocal
     - 58 / 58
     - 100.0
     - 12 / 12
     - 100.0
   * - ring
     - 58 / 61
     - 95.1
     - 18 / 21
     - 85.7
   * - timing
     - 336 / 336
     - 100.0
     - 131 / 132
     - 99.2
   * - top
     - 18 / 18
     - 100.0
     - 8 / 8
     - 100.0
   * - transform
     - 159 / 161
     - 98.8
     - 37 / 39
     - 94.9
   * - total
     - 1717 / 1731
     - 99.2
     - 457 / 466
     - 98.1

All 62 cover points were hit, and line and branch coverage meet the target.
WINDOW, LATE and the forced write are reached only by
``forced_write_recovery``.

Verilator gives the carry-save functions of ``gfbc_reproject_arith_pkg.sv``
no line or branch point, so that file is not in the figures, although every
enabled pixel passes through it. ``gfbc_reproject_pkg.sv`` holds types,
constants and sizing functions that are evaluated only in parameter
expressions. The report names both files.

The uncovered points have these causes. Verilator does not count a
``return`` inside an ``if`` or a ``case`` item of a function, so the clamps of
FRAME_SIZE in the control unit, the channel select of the ring's word
assembly and the saturation of a transformed vertex show as uncovered lines
and arms. The FRAME_SIZE clamps are shown by ``size_clamped_c`` and the
channel select by every blended pixel, but no case is known to saturate a
vertex, which needs a position beyond 2^15 pixels. The function that unpacks
the identity pose of the control unit is evaluated only for the reset value
of the pending registers and never runs. The saturation of RANGE_COUNT needs
2^32 filled pixels, about 10^9 clocks, and is not reachable in simulation
time. The one uncovered arm of the timing unit is an input frame whose VSYNC
line has DE, which breaks G2. The generator's G2 break puts DE into the HSYNC
of active line 0 only, so no case reaches it.

The cost of the counters was measured on one machine with a load average of
12 to 14 on its 8 cores from other jobs, with the cover points compiled into
both kinds of build. The four builds, one after another with one compile job
each, took 361 s (338 s of CPU time) without counters and 455 s (436 s) with
them, 29% more CPU time. The 52 cases, three at a time, took 95 s with 253 s
of simulation in all on the plain builds, and 129 s with 350 s of simulation
on the instrumented builds, 38% more. The two coverage cases take about 5 s of
simulation. ``make test-reproject`` runs on the instrumented builds and
``make coverage`` reuses its coverage files, so each case runs once in
``make check``.

Ring and fetch testbench
~~~~~~~~~~~~~~~~~~~~~~~~

``tb_ring_fetch`` runs the line ring and the window fetch together and checks
the window words, the tap records, WINDOW, LATE and the forced write against
a reference of its own, written from the interface specification and the
units document. ``make test-ring-fetch`` builds it at PPC 4 and 2 with rings
of 32 and 16 lines (``max_width`` 720), and at PPC 4 with a ring of 64 lines
and ``max_width`` 2560, where frames of 1920 pixels are added, and runs each
build on seeds 1 and 2 with random initial state. Every line is as short as
the timing rules allow, with a front porch of 2 clocks, blank lines of 64
clocks and a DE start that moves between 30 and 38 clocks from line to line. Frames within the geometry limits alternate with
frames at scales of 4 and 8, backward and steep mappings, rows out of reach,
invalid cells and a reset in mid-line. Within the limits the testbench
requires that no write is forced and that a model of each write buffer never
holds more than 5 words. Outside them it requires at least one forced write
and one LATE in each run. ``dv/reproject/unit/README.rst`` lists the sequence
and the checks.

Model self-test and coordinate accuracy
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``python3 dv/reproject/model/rp_selftest.py`` runs first in ``make
test-reproject``. It checks the model against hand-computed values (identity
and translations, the seed table, blend rounding, the group window, the replay
of 539- and 540-clock lines, register reads, vertex table accesses that meet
a reset and the transform start clocks) and measures the accuracy of the
fixed-point arithmetic. It then requires the generator to refuse the 36 cases
described under Test cases. The last run gave 129 checks passed and the
figures below.

.. list-table::
   :header-rows: 1

   * - quantity
     - largest value
     - bound
   * - reciprocal after the second Newton step, relative, every mantissa
     - 3.35e-8
     - 4.3e-8
   * - reciprocal of the denominator, relative, 400,004 denominators
     - 5.73e-8
     - 1.1e-7
   * - source coordinate against the double-precision reference, 139
       enabled frames of 58 cases
     - 0.0184 pixel
     - 1/16 pixel

Register header
~~~~~~~~~~~~~~~

``make test-rp-regs`` compiles a program against ``sw/gfbc_reproject_regs.h``
that prints every register's offset and reset value and every field mask, and
compares them with the register map of the model and the register table of
the specification. The reset values of CONFIG, MAX_SIZE, MESH_SIZE and
FRAME_SIZE are those of the default configuration. The target is defined in
``dv/reproject/regs/regs.mk``. The header and the model
are not compared with the RTL here, because ``registers`` compares the RTL
with the model.

Formal proofs
~~~~~~~~~~~~~

``make formal`` proves six invariants of the engine's units with
SymbiYosys at a small build (PPC 2, ring of 16 lines, ``max_width`` 64), each
with the ``abc pdr`` engine, so every pass holds at any depth, and each with
covers that show its triggers are reached. ``tb_formal_rp`` runs the same
properties as concurrent assertions in Verilator on seeds 1 to 16, and a seed
fails if a property trigger that it counts never occurs.
``dv/formal/README.rst`` gives the harnesses, assumptions and run times.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - proof
     - property
   * - ``rp_control_commit``
     - a COMMIT copies all nine pending coefficients in one clock, at the edge
       that ends its access phase, and ``pose_o`` follows the frame or band
       mode of the output frame
   * - ``rp_transform_pose``
     - every vertex of a row is transformed with the coefficients of the
       row's start clock, also when the next row starts in its last read
   * - ``rp_ring_buffer``
     - no write buffer overflows and no word is dropped, whatever the reads,
       because the forced write takes the bank at 7 words
   * - ``rp_fetch_order``
     - each bank issues the granted reads, never to a forced bank, and its
       words leave its shared read queue in issue order
   * - ``rp_fetch_window``
     - the slot updates and tap records that the window hands to the slots
       are consistent
   * - ``rp_fetch_slots``
     - a tap marked ready uses only present slot words, a present word holds
       the ring word of the last update that wrote it, and the window shows
       the selected slot words

Gaps
~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - gap
     - test that would close it
   * - LATE is not predicted by the model, so no pixel of a frame outside the
       geometry limits is compared, and LATE in STATUS is left open there
     - a model of the bank arbitration, or a rule in the specification that
       bounds the lines that may set LATE
   * - the shortest vertical blanking runs at widths 320, 352 and 832 at
       PPC 4 only. With one VSYNC line, no back porch and lines of one
       length, ``6 C + 80`` is shorter than a line that holds an active line
       above width 832 at PPC 4 and at every width at PPC 2
     - a timing field for the length of the VSYNC lines, with the front porch
       of the frame before longer than LD lines so that no active line is
       replayed in a short line
   * - line offsets of 8191 and more, and RANGE_COUNT at 0xFFFFFFFF
     - a G4 break with one line longer than 8191 clocks. The count needs
       about 10^9 clocks and is not reachable in simulation time
   * - no formal proof of ring ownership or of the schedule (read
       deadlines, the write buffer bound of 5 words within the limits, read
       after write). The ring's ownership assertions run only in
       ``tb_reproject``
     - a proof of the timing unit and the ring together, with the bank
       budget of the interface specification as an assumption on the reads
   * - the fetch channel's queue heads at the slot update are assumed in
       ``rp_fetch_slots`` and checked only in ``tb_formal_rp`` and
       ``tb_reproject``, because the proof of the whole update pipeline did
       not converge in 10 minutes
     - a proof of the update pipeline that converges, for example one split
       into a proof per invariant
   * - every case runs in two-state Verilator, and only one case
       (``gls_commit_reset``) runs four-state, on the synthesized netlist in
       ``make gls SYN_TOP=gfbc_reproject``, so X propagation from flops
       without reset is seen in that case alone, and the forced-write
       monitor does not run at gate level
     - more gate-level cases, or a four-state RTL simulator
