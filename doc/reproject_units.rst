Reprojection engine units
=========================

The reprojection engine (``gfbc_reproject``) is built from eight units behind
a top level that holds the port flops. Every unit is a fixed-latency pipeline.
Nothing stalls, no unit has a ready signal, and every value that crosses
between units is valid in a clock fixed by the video timing. This document
gives each unit's ports, its latency and the clock in which each of its
values is valid. The behaviour at the ports of ``gfbc_reproject`` is that of
the reprojection engine interface specification, which also holds the
arithmetic, the geometry limits and the proofs of the bank budget and the
fetch deadlines.

All shared types, widths and numbers are in ``gfbc_reproject_pkg``. Every unit
has the ports ``clk_i`` and ``rst_ni``, which the port tables leave out, takes
``Cfg`` of type ``gfbc_reproject_cfg_t``, instantiates its own
``gfbc_reset_stage`` on ``rst_ni`` and clears its control state from the
stage output. RAMs sit behind ``gfbc_ram_sp``, whose existing shapes cover
every ring, vertex table and row buffer size of the legal builds.

Clock references
----------------

Clocks are named by what the ports show. ``I(n)`` is the clock in which
``vid_hsync_i`` is high for the first time in input line ``n``, and ``O(n)``
the clock in which ``out_hsync_o`` is high for the first time in output line
``n``. Lines are counted over the whole line stream, blanking lines included.
Output line ``n`` replays input line ``n``, and

``O(n) = I(n + LD) + D``

with ``LD`` the line delay (``line_delay(Cfg)``) and ``D = 64``
(``OutputDelay``). ``V`` is ``O(n)`` of an output line in which
``out_vsync_o`` rises. ``ds(n)`` and ``de(n)`` are the offsets from the line
start of the first DE clock and of the first clock after DE.

The top level registers the video inputs, so a value at the input pins in
clock ``t`` is seen by the units in clock ``t + 1``. It also registers the
video outputs and ``irq_o``, so a value that a unit drives towards a pin in
clock ``t`` is at the pin in clock ``t + 1``. For the output beat that reaches
the pins in clock ``p`` the pipeline runs as follows.

.. list-table:: Clocks of one output beat
   :header-rows: 1

   * - clock
     - event
   * - ``p - 42``
     - line setup for the coordinates (``line_o``), first beat of a line only
   * - ``p - 26``
     - lookahead raster beat from the timing unit (``raster_o``)
   * - ``p - 21``
     - coordinate group at the fetcher (``group_o``, ``lanes_o``)
   * - ``p - 19``
     - window placed
   * - ``p - 18``
     - slot updates decided
   * - ``p - 16`` to ``p - 8``
     - window reads issued to the ring
   * - ``p - 6``
     - slot updates applied
   * - ``p - 5``
     - window words and tap records at the filter (``taps_o``)
   * - ``p - 1``
     - blended pixels and replayed syncs at the port flops
   * - ``p``
     - ``out_de_o``, ``out_pixel_o``

Fixed numbers
-------------

.. list-table::
   :header-rows: 1

   * - name
     - value
     - reason
   * - ``LookaheadClocks`` (K)
     - 16
     - coordinate group to filter input. One read needs 5 clocks from the
       group to the slot, and the other clocks let a bank absorb the largest
       burst of updates, which the interface specification bounds.
   * - ``CoordLatency``
     - 5
     - raster beat to coordinate group
   * - ``FilterLatency``
     - 4
     - window and tap register, tap select with the horizontal blend,
       vertical blend, rounding and fill select
   * - ``PreludeClocks``
     - 16
     - line setup to the first raster beat of the line, for two column
       reads and the vertical interpolation of the first two columns
   * - ``OutputDelay`` (D)
     - 64
     - input line ``n + LD`` start to output line ``n`` start, at least 43
       for the line setup and at least 49 for the last ring write of the
       youngest row the line reads
   * - ``TransformLatency``
     - 32
     - mesh read of a vertex and channel to the row buffer write of its
       result
   * - ``WriteBufferDepth``
     - 8
     - per channel, forced write at 7 entries
   * - ``ReadQueueDepth``
     - 4
     - per channel and bank, read data waiting for its slot
   * - ``FrontPorchMin``
     - 2
     - DE falls at least 2 clocks before the next line start
   * - ``HBlankMin``
     - 32
     - clocks from the last DE clock of a line to the first of the next
   * - ``LineClocksMin``
     - 64
     - every line, active or blank, at least D clocks long
   * - ``vblank_min(W)``
     - ``6 (ceil(W / 32) + 1) + 80``
     - output VSYNC to the first DE of line 0, for two vertex rows, the
       line setup and the lookahead
   * - ``MinWidth``
     - 320
     - frame width at which a vertex row still fits in one line at the
       minimum horizontal blanking

Transform starts
----------------

The transform of a vertex row starts in a clock ``T`` in which the timing unit
asserts ``transform_o.valid``. The transform unit takes ``pose_i`` as it is in
that clock. For a frame of width ``W`` with ``C = ceil(W / 32) + 1`` vertex
columns and ``H`` lines, with the engine enabled for the frame:

.. list-table::
   :header-rows: 1

   * - vertex row
     - start clock
   * - 0
     - ``V + 1``
   * - 1
     - ``V + 1 + 3 C``
   * - ``j + 1``, ``1 <= j <= ceil(H / 32) - 1``
     - ``O(n) + 1``, where output line ``n`` is active line ``32 j - 1``

Row ``r`` is held in row buffer ``r mod 3`` and can be read by the coordinate
unit from clock ``T + 3 C + TransformLatency + 1``. The line setup of active
line ``32 j`` reads rows ``j`` and ``j + 1`` at the earliest in clock
``O(32 j) + ds(32 j) - 42``. With ``HBlankMin`` and ``W >= MinWidth`` that
is at least 2 clocks after row ``j + 1`` is complete, and with
``vblank_min(W)`` rows 0 and 1 are complete at least 4 clocks before the line
setup of line 0. The interface specification gives the proof.

In frame mode ``pose_o`` shows, from ``V + 1`` to the next ``V``, the
committed set as it was in clock ``V``. In band mode it shows the committed
set of the current clock. A COMMIT whose access phase is in clock ``T`` is
therefore not used by the row that starts in ``T``, in either mode.

Budgets
-------

Within the geometry limits at PPC 4, a bank of one channel plane serves in any
16 clocks at most 6 advance reads (the window moves at most 6 columns a clock,
so ``w0`` steps at most 6 times), at most 2 refills of 2 reads (the window
must travel about two rows between two refills of one bank, which takes at
least 8 clocks at a quarter row a clock), and at most 4 writes (one word in 4
clocks), which is 14 of 16 clocks or 0.875. Because reads come first, the
writes of a bank must live on the remaining clocks. Counting the reads that a
queue of 4 lets the fetcher issue early, the write buffer of a channel never
holds more than 5 words, so 8 entries with the forced write at 7 leave two
words of margin and the forced write never happens within the limits. The
interface specification gives the proof, with the burst bound that makes every
read meet its issue deadline of ``t + 13``. At PPC 2 every rate is half or
less.

The horizontal blanking minimum (32 clocks from the last DE clock of a line to
the first of the next) covers the line setup of 16 clocks, lets the fetch
queues of the previous line drain before the first group of the next line
reaches the fetcher, and with ``MinWidth`` leaves the transform of a vertex
row its ``3 C + 33`` clocks inside one line. ``FrontPorchMin`` keeps the
replayed DE of a line inside the line it is replayed in. The vertical
blanking minimum is the two vertex rows (``6 C`` clocks), the transform
latency and start (34), the line setup lead (42) and 4 clocks of margin.

Top level
---------

``gfbc_reproject`` holds the configuration checks, one reset stage for its
port flops, ``gfbc_reproject_ports`` with the port flops, and the eight
units.

.. list-table:: Port flops
   :header-rows: 1

   * - flops
     - cleared by
     - next value
   * - input DE, HSYNC, VSYNC
     - ``rst_ni``
     - the pin value while the top stage is released, else 0
   * - input pixels
     - none
     - the pin value
   * - output DE, HSYNC, VSYNC
     - ``rst_ni``
     - ``out_sync`` from the timing unit while released, else 0
   * - output pixels
     - ``rst_ni``
     - the filter pixels while released and ``out_sync.de`` is high, else 0
   * - ``irq_o``
     - ``rst_ni``
     - ``irq_o`` of the control unit while released, else 0

PREADY is the port flop of the control unit, cleared by ``rst_ni`` as in the
codec.

Control
-------

``gfbc_reproject_control`` holds the APB registers, the pending and committed
pose, the frame settings taken at ``V``, the vertex table access, STATUS, the
counters and the interrupt level.

The 180-bit committed pose loads in four slices of 45 bits, the top one under
the commit flop and each other under a copy of it, and the frame pose select
has one copy of the band flop per slice, so no enable or select drives more
than 45 loads.

.. list-table:: ``gfbc_reproject_control`` ports
   :header-rows: 1

   * - port
     - dir
     - type
     - meaning
   * - ``apb_req_i``
     - in
     - ``apb_req_t``
     - APB request
   * - ``apb_rsp_o``
     - out
     - ``apb_rsp_t``
     - APB response, PREADY from a flop cleared by ``rst_ni``
   * - ``in_frame_i``
     - in
     - ``logic``
     - input VSYNC rising edge, one clock after the pins
   * - ``frame_start_i``
     - in
     - ``logic``
     - clock ``V``
   * - ``line_start_i``
     - in
     - ``logic``
     - clock ``O(n)`` of every active output line
   * - ``settings_o``
     - out
     - ``frame_settings_t``
     - enable, band mode and fill of the output frame, CTRL and FILL as
       they are in clock ``V``, shown from ``V + 1``
   * - ``frame_size_o``
     - out
     - ``frame_size_t``
     - FRAME_SIZE as it is in the current clock
   * - ``pose_o``
     - out
     - ``pose_t``
     - pose for the transform starts, see Transform starts
   * - ``mesh_o``
     - out
     - ``mesh_access_t``
     - vertex table access. A read is presented in the setup phase of an
       accepted MESH_DATA read, a write in the access phase of an accepted
       MESH_DATA write.
   * - ``mesh_entry_i``
     - in
     - ``mesh_entry_t``
     - read data, two clocks after the read (the second access phase
       clock)
   * - ``range_pixels_i``
     - in
     - ``logic [2:0]``
     - pixels filled for reach in this clock, 0 to PPC
   * - ``window_error_i``
     - in
     - ``logic``
     - WINDOW event
   * - ``late_i``
     - in
     - ``logic``
     - LATE event
   * - ``geometry_error_i``
     - in
     - ``logic``
     - GEOMETRY event
   * - ``pose_error_i``
     - in
     - ``logic``
     - POSE event
   * - ``irq_o``
     - out
     - ``logic``
     - OR of STATUS and IRQ_EN of the current clock

Latency: a register write takes effect at the edge that ends its access
phase. Events set STATUS at the edge that ends the clock of the event. A
vertex table access is decided in the setup phase, with both enables as they
are in that clock. A MESH_DATA read, accepted or refused, has exactly one wait
state. The table is read in the setup phase and its data is registered in the
mesh unit, so PREADY is low in the first access phase clock and PRDATA comes
with PREADY in the second. Every other access has no wait state.

An accepted MESH_DATA write sets the write flop ``mesh_write_q`` at the edge
that ends its setup phase (or the access phase clock held by PREADY after
reset) and loads PWDATA into ``mesh_data_q``. The write flop has no reset. Its
next value is forced to 0 by ``rst_ni`` and by the reset stage, and the write
on ``mesh_o`` is ``mesh_write_q`` AND ``rst_ni``. The table keeps its contents
through reset, so a write in the clock in which ``rst_ni`` falls is stopped by
``rst_ni`` as data on a path that the port budget times. A flop cleared by
reset would stop it only through a clear arc, which is not timed. An
assertion checks that ``mesh_write_q`` equals the access phase condition
(PSEL, PENABLE, PREADY, PWRITE and an accepted setup) whenever ``rst_ni`` is
high.

Timing
------

``gfbc_reproject_timing`` tracks the input lines, checks the geometry rules,
records a line descriptor (``line_desc_t``) for every input line, replays the
descriptors ``LD`` lines and ``D`` clocks later, and produces every strobe of
the output timeline from the same replay counters: the output syncs, the
lookahead raster ``RasterLead`` (26) clocks earlier, the line setup
``PreludeLead`` (42) clocks before the first output beat, the frame and line
starts and the transform starts.

.. list-table:: ``gfbc_reproject_timing`` ports
   :header-rows: 1

   * - port
     - dir
     - type
     - meaning
   * - ``in_sync_i``
     - in
     - ``video_sync_t``
     - registered input syncs, clock ``t + 1`` for pin clock ``t``
   * - ``frame_size_i``
     - in
     - ``frame_size_t``
     - taken in the clock of the input VSYNC rising edge and carried with
       the frame
   * - ``settings_i``
     - in
     - ``frame_settings_t``
     - enable of the output frame, gates the transform starts
   * - ``in_frame_o``
     - out
     - ``logic``
     - input VSYNC rising edge
   * - ``in_beat_o``
     - out
     - ``in_beat_t``
     - input beat of an active line, in the clock of its registered pixels,
       with its ring position and beat number
   * - ``out_sync_o``
     - out
     - ``video_sync_t``
     - replayed syncs, one clock before the pins
   * - ``frame_start_o``
     - out
     - ``logic``
     - clock ``V``
   * - ``line_start_o``
     - out
     - ``logic``
     - clock ``O(n)`` of active output lines
   * - ``line_o``
     - out
     - ``line_info_t``
     - line setup, in clock ``O(n) + ds(n) - 42`` of active output lines.
       ``rules_kept`` is valid in every clock
   * - ``line_valid_o``
     - out
     - ``logic [LineValidCopies]``
     - copies of ``line_o.valid``, same clock
   * - ``raster_o``
     - out
     - ``raster_t``
     - lookahead beat ``k`` of output line ``n`` in clock
       ``O(n) + ds(n) + k - 26``
   * - ``transform_o``
     - out
     - ``transform_start_t``
     - transform start, see Transform starts. ``rules_kept`` is valid in
       every clock
   * - ``geometry_error_o``
     - out
     - ``logic``
     - a geometry rule is broken

The descriptors wait in a ``gfbc_fifo`` of ``LD`` entries. A descriptor is
pushed at the start of the next input line and popped at the start of input
line ``n + LD``, and it waits in a staging register until the replay takes
it, so the queue never holds more than ``LD - 1`` entries whatever the line
lengths. The running count of active input lines gives the ring
position of each row, and the count at the first active line of a frame is
carried in the descriptors as ``ring_base``. Lines replayed before the first
input VSYNC after reset have ``replay`` low and give idle outputs.

The frame size, ``ring_base`` and the frame tag change only at a frame start.
They are queued in a second ``gfbc_fifo`` of ``LD / 2`` entries, one entry for
each replayed frame start, and the staging register takes them one clock after
the rest of the descriptor and keeps them for the lines that follow. Two replayed frame starts are at least two lines apart, so that
queue never holds more than ``LD / 2`` entries. When the first input VSYNC
after reset rises inside a line, the first replayed line is not a frame start,
and its ``ring_base`` is kept in a register of its own until the first frame
start reaches the staging register.

Every input frame takes an 8-bit tag at its VSYNC edge, which its descriptors
carry. A geometry error is marked with the tag of the input frame being
received when it is found, and the output frame shown from ``V`` takes the tag
of its frame start descriptor. ``rules_kept`` of ``line_o`` and
``transform_o`` is low while an error is marked with the tag of the output
frame or a later one, that is from the first error found after the input VSYNC
of the frame until the next output VSYNC. It changes in the clock of the line
setup that finds a G8 error, and only the ownership assertions of the ring and
the row buffers read it. The vertical blanking (G8) is counted on the lead
replay, 42 clocks ahead of the pins, so that the line setup of line 0 already
knows the result.

The line valid of ``line_o`` loads about a hundred line registers in the
coordinate unit, so the timing unit also drives ``LineValidCopies`` (2)
copies of it on ``line_valid_o``. The copies take the same next state as
``line_o.valid``. The original and each copy sit in processes of their own
with the ``keep`` attribute, or synthesis merges them.

Ring
----

``gfbc_reproject_ring`` holds three channel planes of four banks. A bank is a
``gfbc_ram_sp`` of ``bank_depth(Cfg)`` words of 128 bits. Ring position
``q`` (``0`` to ``ring_lines - 1``) is bank ``q mod 4``, slot ``q / 4``, and
word ``w`` of the row is at address ``slot * 2^word_index_width(Cfg) + w``.
The unit assembles the input pixels of each channel into words, queues them
in a write buffer per channel and arbitrates each bank between the window
reads and the writes.

.. list-table:: ``gfbc_reproject_ring`` ports
   :header-rows: 1

   * - port
     - dir
     - type
     - meaning
   * - ``in_beat_i``
     - in
     - ``in_beat_t``
     - input beat
   * - ``in_pixel_i``
     - in
     - ``pixel_t [PPC]``
     - registered input pixels, same clock as ``in_beat_i``
   * - ``read_i``
     - in
     - ``ring_read_t [3][4]``
     - read request per channel and bank, served in the clock it is
       presented
   * - ``data_o``
     - out
     - ``ring_data_t [3][4]``
     - read data, valid in the clock after the request
   * - ``forced_o``
     - out
     - ``logic [3][4]``
     - the bank is taken by a forced write in this clock
   * - ``line_i``
     - in
     - ``line_info_t``
     - line setup of the output line, read only by the ring ownership
       assertions

Pixel ``p`` of a word, column ``16 w + p``, is in bits ``8 p + 7`` to ``8 p``.
A word is pushed into its channel's write buffer (``gfbc_fifo`` of 8 words)
at the end of the clock of the beat that completes it, or of the last beat of
the line. A word of a line whose width is not a multiple of 16 holds
unspecified pixels beyond the frame width. The three channels push each word
together, so its bank and address are kept once, in an array of 8 entries
beside the buffers, and each channel reads that array through its own
one-hot head entry, which advances with its pops.

Reads come first. The head of a write buffer is written in a clock in which
no read is presented to its bank, and then only. The exception is the forced
write: when the buffer holds 7 or more words at the start of a clock, its
head takes its bank in that clock and ``forced_o`` is high for that channel
and bank. The buffer therefore never holds more than 7 words and never drops
one. The fetcher never presents a read to a forced bank. The forced flag is
a flop loaded from the count of the next clock, so the forced bank, the
fetcher's issue and the bank write select start from flops.

Mesh
----

``gfbc_reproject_mesh`` holds the vertex table in ``mesh_banks(Cfg)``
``gfbc_ram_sp`` of 1024 x 32 bits. Entry ``e`` is in bank ``e / 1024`` at
address ``e mod 1024``. The table is never cleared.

.. list-table:: ``gfbc_reproject_mesh`` ports
   :header-rows: 1

   * - port
     - dir
     - type
     - meaning
   * - ``access_i``
     - in
     - ``mesh_access_t``
     - read or write from the control unit
   * - ``read_i``
     - in
     - ``mesh_read_t``
     - read from the transform unit
   * - ``entry_o``
     - out
     - ``mesh_entry_t``
     - data of the read presented two clocks before

Each bank output is registered in the clock after its read, before the bank
select, because the macro access time leaves too little of the clock for the
select and the logic behind it (``MeshReadLatency`` is 2).

The macro pins are driven from ``access_i`` and ``read_i`` without a flop. The
control unit raises ``valid`` with every write, and the address select takes
``access_i`` whenever it is valid. In a write clock the enable and write enable
of every macro are therefore functions of ``access_i.write`` and the bank bits
of ``access_i.addr`` alone, whatever the read requests, and no flop of the mesh
unit lies on them.

The two requesters are never active in the same clock, because the control
unit refuses a table access unless the engine is disabled in CTRL and in the
output frame, and the transform runs only in enabled frames. An assertion in
the top level checks it.

Carry-save arithmetic
---------------------

The transform, the reciprocal, the coordinate unit and the filter take their
sums of several operands from ``gfbc_reproject_arith_pkg``. Its functions
work on 64-bit words. A caller zero-extends its operands and keeps the low
bits of a result, which are exact modulo 2 to the power of its own width.

.. list-table:: ``gfbc_reproject_arith_pkg`` functions
   :header-rows: 1

   * - function
     - result
   * - ``carry_save_compress(rows, count)``
     - the first ``count`` of up to 28 rows reduced to a carry-save pair by
       at most 7 levels of three-to-two compressors, grouping rows in
       threes from row 0 and passing the rest down
   * - ``segmented_add(sum, carry)``
     - the sum of a pair in 8-bit segments, each segment carry passed on
       through one gate (carry increment)
   * - ``split_add(sum, carry, carry_in)``
     - one part of a sum that is split over clocks, with its carry out in
       the bit above the part

Every loop in the package runs a count fixed by the package constants, so
no operand and no change to a comparison or an index in a loop body can
keep a loop running. Each unit checks at elaboration that its row count
fits in 28 rows.

Transform
---------

``gfbc_reproject_transform`` applies the pose to every vertex and channel of a
vertex row, one vertex and channel a clock, and writes the results into three
row buffers (``gfbc_ram_sp`` of ``vertex_columns(Cfg)`` x 147 bits, one
channel of 49 bits written at a time through the bit mask). The reciprocal is
a 64-entry seed table built from ``recip_seed`` and two Newton steps. The
arithmetic is fixed bit by bit in the interface specification.

.. list-table:: ``gfbc_reproject_transform`` ports
   :header-rows: 1

   * - port
     - dir
     - type
     - meaning
   * - ``start_i``
     - in
     - ``transform_start_t``
     - start of row ``row`` with ``columns`` vertex columns into buffer
       ``slot``
   * - ``pose_i``
     - in
     - ``pose_t``
     - taken in the start clock
   * - ``mesh_read_o``
     - out
     - ``mesh_read_t``
     - entry ``3 (row * vertex_columns(Cfg) + i) + c`` in clock
       ``T + 1 + 3 i + c``
   * - ``mesh_entry_i``
     - in
     - ``mesh_entry_t``
     - two clocks after the read
   * - ``vertex_read_i``
     - in
     - ``vertex_read_t``
     - column read of rows ``top_slot`` and ``top_slot + 1 mod 3``
   * - ``vertex_column_o``
     - out
     - ``vertex_column_t``
     - both rows of the column, all channels, two clocks after the read
   * - ``pose_error_o``
     - out
     - ``logic``
     - a denominator outside ``[1/2, 2)``

The result of the read in clock ``T + 1 + k`` is written in clock
``T + 1 + k + 19``, within ``TransformLatency``. Each product is formed as
partial product rows, reduced to a carry-save pair in one clock and added in
the next by an adder of 8-bit segments, so no clock holds a carry chain
longer than about 16 bits.

.. list-table:: Transform pipeline, clocks after the table read
   :header-rows: 1

   * - clock
     - step
   * - 1
     - bank output registered in the mesh unit
   * - 2
     - bank select, vertex position
   * - 3, 4, 5
     - pose products as carry-save pairs, their sum with the translation,
       homogeneous coordinates
   * - 6
     - denominator domain and mantissa
   * - 7 to 15
     - reciprocal: seed, then for each Newton step the error product and
       its sum, the correction product and its sum
   * - 16, 17, 18
     - quotients as carry-save pairs, their sum and rounding, saturation
   * - 19
     - row buffer write

The column register of ``vertex_column_o`` loads under six copies of the read
valid and slot, one for each row and channel, because a single pair drove
every enable and select of the 294-bit register. Each slot is copied again for
the u and v halves of the vertex. The position is copied once for each
homogeneous row and the leading denominator bit once for each numerator
shift, which keeps every select near 50 loads. Starts are at least ``3 C`` clocks apart, so
the next start may fall in the clock of the last table read of a row, and
one row is never interleaved with another. The coordinate unit never reads the
buffer being written, because row ``j + 1`` is written while band ``j - 1``
reads rows ``j - 1`` and ``j``.

The transform module contains only its reset stage and the sub-modules below,
so that each can be synthesized and laid out alone. Every value that crosses
between them is taken from a register on one side or loaded into a register
on the other, and the clocks of the pipeline table are unchanged.
``gfbc_reproject_transform_sequence`` holds the read sequence, the pipeline
tags, the pose and the coefficient registers, the position copies, the
denominator domain and mantissa, and the domain flag that marks the written
vertex and drives ``pose_error_o``. ``gfbc_reproject_transform_row`` is placed
once for each homogeneous row and forms its two products, their sum with the
translation and the homogeneous coordinate. Its ``Denominator`` parameter is
set only for the third row, which also holds the copies of the leading
denominator bit. ``gfbc_reproject_reciprocal`` follows the mantissa.
``gfbc_reproject_transform_quotient`` is placed once for each numerator and
holds the scaled numerator while the reciprocal runs, the quotient, the
rounding and the saturation. ``gfbc_reproject_transform_store`` contains the
three row buffers and the column register with its copies.

Coordinates
-----------

``gfbc_reproject_coord`` computes the source position of every lane of every
beat and channel. At the line setup it reads vertex columns 0 and 1 and
interpolates them vertically. While the line runs it reads column ``i + 2``
in the clock after the beat that enters cell ``i``. It keeps the cell of the
beat and the next cell, each as its left column value and the step to the
column on its right. Per beat it interpolates horizontally, rounds to the
source format and classifies each lane. With the engine disabled in the frame
it gives the identity position without reading the row buffers.

The unit holds only its reset stage and four kinds of sub-module.
``gfbc_reproject_coord_line`` holds the line registers and bounds, the column
reads, the beat pipeline, the group flags and every copy that fans a line
value or a load out to the slices. ``gfbc_reproject_coord_column``, one per
channel, interpolates the vertex columns for the line and keeps the cell of
the beat for both axes. ``gfbc_reproject_coord_lane``, one per channel and
lane, interpolates horizontally and rounds to the source position of both
axes, or gives the identity. ``gfbc_reproject_coord_classify`` classifies and
clamps every lane and counts the range pixels. Every signal that passes
between two sub-modules leaves a flip-flop, so each of them can be laid out
alone against the port budgets of the synthesis constraints.

The line enable, which selects the identity, is copied once for every channel
and lane, the row in the band and the column load enables once for every
channel and axis, and the pixel offset once for every channel, lane and axis,
so that no copy drives more than 64 loads. Each copy has its own
``always_ff`` with the ``keep`` attribute, because synthesis merges the
replicated bits of one register. The line valid of ``line_i`` loads the row,
the height and the last column of the line. The width, ring base, slot and
lane enables load under copy 0 of ``line_valid_i`` and the row copies under
copy 1, so that no valid drives more than 64 loads.

Every sum wider than about 18 bits is split so that no carry ripples through
more than half of it in one clock. A column value is formed in carry-save
form in the clock the row buffers return it, and its low and high halves are
added in the next two clocks. The step from the previous column is formed in
the clock of the high half and the one after it. The next cell is therefore
ready 6 clocks after the read, one clock before the first beat of cell
``i + 1`` at PPC 4. A beat takes 5 clocks: cell select, horizontal
interpolation in carry-save form, low half of the sum, high half with the
rounding, and classification.

.. list-table:: ``gfbc_reproject_coord`` ports
   :header-rows: 1

   * - port
     - dir
     - type
     - meaning
   * - ``settings_i``
     - in
     - ``frame_settings_t``
     - enable of the output frame
   * - ``line_i``
     - in
     - ``line_info_t``
     - line setup, 16 clocks before the first raster beat
   * - ``line_valid_i``
     - in
     - ``logic [LineValidCopies]``
     - copies of ``line_i.valid`` from the timing unit
   * - ``raster_i``
     - in
     - ``raster_t``
     - lookahead beats
   * - ``vertex_read_o``
     - out
     - ``vertex_read_t``
     - column reads of the band's two vertex rows
   * - ``vertex_column_i``
     - in
     - ``vertex_column_t``
     - two clocks after the read
   * - ``group_o``
     - out
     - ``coord_group_t``
     - group of the raster beat of clock ``t``, in clock ``t + 5``
   * - ``lanes_o``
     - out
     - ``coord_lane_t [3][PPC]``
     - lane records, same clock as ``group_o``
   * - ``range_pixels_o``
     - out
     - ``logic [2:0]``
     - pixels of the group with a channel filled for reach

A lane record carries its kind and its tap column and row. For a blended lane
these are the taps of the interface specification. For a lane that is filled
(outside the frame, out of reach or beyond the width) they are the tap column
and row clamped to the frame and to the reach of the line, which the fetcher
uses to place the window. A lane of a cell with an invalid vertex is
``LaneVoid`` and takes no part in the window.

Fetch
-----

``gfbc_reproject_fetch`` keeps, per channel, four row slots of two words each,
one slot in each bank, and presents the group window to the filter
``LookaheadClocks`` after the coordinate group.

The unit holds one ``gfbc_reproject_fetch_channel`` per channel and
``gfbc_reproject_fetch_merge``, which delays the group valid to
``taps_valid_o`` and merges the window and late events of the channels. A channel
places the window in ``gfbc_reproject_fetch_window``, issues the reads of each
bank and queues their data in one ``gfbc_reproject_fetch_bank`` per bank, and
keeps the update pipeline, the slots and the window output itself.

.. list-table:: ``gfbc_reproject_fetch`` ports
   :header-rows: 1

   * - port
     - dir
     - type
     - meaning
   * - ``group_i``
     - in
     - ``coord_group_t``
     - coordinate group, clock ``t``
   * - ``lanes_i``
     - in
     - ``coord_lane_t [3][PPC]``
     - lane records, clock ``t``
   * - ``read_o``
     - out
     - ``ring_read_t [3][4]``
     - window reads
   * - ``data_i``
     - in
     - ``ring_data_t [3][4]``
     - read data, the clock after the read
   * - ``forced_i``
     - in
     - ``logic [3][4]``
     - banks taken by forced writes
   * - ``taps_valid_o``
     - out
     - ``logic``
     - the group of clock ``t`` in clock ``t + 16``
   * - ``windows_o``
     - out
     - ``window_t [3]``
     - rows ``a`` to ``a + 2``, words ``w0`` and ``w0 + 1`` of each channel
   * - ``taps_o``
     - out
     - ``tap_lane_t [3][PPC]``
     - tap record of each lane, relative to the window
   * - ``window_error_o``
     - out
     - ``logic``
     - a blended lane has a tap outside its window, with ``taps_valid_o``
   * - ``late_o``
     - out
     - ``logic``
     - a blended lane needs a slot word that is missing, with
       ``taps_valid_o``

Window
~~~~~~

The fetcher places the window of each channel, rows ``a`` to ``a + 2`` and
words ``w0`` and ``w0 + 1``, by the rule of the interface specification
(section Group window). The rule keeps ``a`` while the taps fit and moves it
only as far as they need, so a position that hovers at a row boundary does not
move the window back and forth.

Only ``a``, its ring position and ``w0`` carry from one group to the next, so
everything that does not depend on them is formed before the clock that
updates them.

.. list-table:: window clocks
   :header-rows: 1

   * - clock
     - work
   * - ``t``
     - smallest row, largest lower row and smallest word of the lanes; the
       clamp limits ``Y - R`` and ``Y + R - 1`` of the line and their ring
       positions
   * - ``t + 1``
     - the two candidate tops ``rmin`` and ``rmax - 2``, each clamped to the
       limits, with their ring positions; ``w0 - 1`` and the frame checks of
       the words
   * - ``t + 2``
     - ``rmin < a`` and ``rmax > a + 2`` against the held ``a``, the select of
       the new ``a``, its ring position and ``w0``; the distance from the old
       ``a`` to each candidate
   * - ``t + 3``
     - the spare state and the slot updates of the group

Slots
~~~~~

Rows ``a`` to ``a + 3`` fall in four different banks, so each bank has one
slot. A slot holds one row and two words, stored by word parity, and is valid
or empty. At the first group of a line every slot is empty. The three window
rows must be in their banks' slots. The fourth slot, the spare, keeps the row
it last held while that row is ``a - 1`` or ``a + 3`` and follows the word
advances, so a window that moves back finds its row still there. After a jump
of four rows or more, which happens only outside the limits, it is emptied.
The spare state is updated in ``t + 3`` from the move chosen in ``t + 2``, and
each bank gets at most two updates for the group:

- refill: the window needs a row that its bank's slot does not hold, so both
  words ``w0`` and ``w0 + 1`` of that row are read;
- advance: ``w0`` is one more than for the group before, so every valid slot
  that is not refilled reads word ``w0 + 1`` of its row;
- reload: ``w0`` moved by more than one or moved back, which happens only
  outside the limits, so every window slot reads both words and the spare is
  emptied.

Words beyond the last word of the frame width are not read.

Reads and the queue
~~~~~~~~~~~~~~~~~~~

Each bank keeps its updates in order and issues them one a clock from
``t + 5`` on, whenever fewer than 4 reads are waiting for their slot update
and the bank is not forced. The read of a clock is picked in the clock before,
as the oldest update still to be read, or the second oldest when the oldest is
the read being issued, so the read address and the bank request start from
flops.

The data of a read issued in clock ``s`` leaves the ring in ``s + 1`` and is
registered at the fetcher's input, so no logic follows the macro output in
that clock. It enters the bank's queue at the end of ``s + 2``. The queue holds
4 words of either word parity in the order they were read. In clock ``t + 15``
the updates of the group move from the queue into the slot words, the low
word from the oldest entry and the high word from the next. The entry of each
word parity is selected in ``t + 14`` from the pops of ``t + 15``, so each
head is an and-or of the entries under selects from flops. In ``t + 16`` the
slots are presented as the group window. A read issued in ``t + 13`` is still in the
input register in ``t + 15`` and reaches its slot straight from that
register. The count of 4 includes the reads in the ring and in the input
register, so the queue never holds more than 4 words.

With the first read in ``t + 5``, the read-deadline proof of the interface
specification takes ``s_k = max(t_k + 5, a_(k-4) + 1, s_(k-1) + 1)``. Its
first term is at most ``a_k - 2`` when ``j + 1`` updates span at least
``j - 8`` clocks, and ``N(s) <= s + 2`` gives ``j - 1``, so every read is
still issued by ``t + 13``. The second term leaves no clock to spare
(``N(5) = 7``), which is why the last read stays in ``t + 13``.

An update whose read is not issued by ``t + 13`` is dropped, and its slot word
is marked missing until it is next written. A blended lane whose taps lie in
a missing word is filled and raises ``late_o``. Within the limits of the
interface specification every read is issued in time and no write is forced,
so this never happens.

The pops and the window select of the slot update are registered in
``t + 14``, one copy for every 32 bits of the slot and window words, because
a single flop would drive every bit of the window multiplexer.

Tap records
~~~~~~~~~~~

The lane records travel 16 clocks with the group. In ``t + 3`` each lane is
placed in the window: ``row_top`` is ``r0 - a``, ``row_step`` is set when the
lower tap is the next row, ``col_left`` is ``c0 - 16 w0`` and ``col_step`` is
set when the right tap is the next column. From ``t + 5`` a lane carries only
this ``tap_lane_t``, whose ``blend`` bit marks a blended lane inside the
window, and the group carries one bit for a blended lane outside it, which
gives ``window_error_o``. The window words a lane uses are decoded from its
record in ``t + 14``. In ``t + 16`` ``blend`` stays set only where those
words are present.

Filter
------

``gfbc_reproject_filter`` selects the four taps of each lane from the window
words, blends them and puts the fill colour in every lane whose ``blend`` is
low.

The unit holds its reset stage and one ``gfbc_reproject_filter_lane`` for each
lane of each channel. A lane registers its own tap record with the position
copies and holds the tap select, both blends, the rounding and the fill select
of that channel value. The lanes of a channel also hold its window register in
equal shares (192 bits each at PPC 4), and every lane reads the whole register
through its ``window_i`` port. A register of its own would be a module of bare
flops, and laid out alone it needs more hold buffers at its ports than the
flow allows.

.. list-table:: ``gfbc_reproject_filter`` ports
   :header-rows: 1

   * - port
     - dir
     - type
     - meaning
   * - ``settings_i``
     - in
     - ``frame_settings_t``
     - fill colour of the output frame
   * - ``taps_valid_i``
     - in
     - ``logic``
     - taps of a beat, clock ``t``
   * - ``windows_i``
     - in
     - ``window_t [3]``
     - window words
   * - ``taps_i``
     - in
     - ``tap_lane_t [3][PPC]``
     - tap records
   * - ``pixel_o``
     - out
     - ``pixel_t [PPC]``
     - blended pixels in clock ``t + 4``

Stage 1 registers the window words, the blend flags and the fractions of
every lane, and eight copies of the tap positions of every lane (rows
``row_top`` and ``row_top + row_step``, columns ``col_left`` and
``col_left + col_step``), one for each bit of a channel value. Stage 2
selects bit ``b`` of the four taps under copy ``b`` and forms both
horizontal blends in carry-save form. Stage 3 forms the vertical blend with
its rounding constant in carry-save form, straight from the carry-save rows.
Stage 4 adds it with ``segmented_add`` and selects the fill. Each blend ``a (32 - f) + b f`` is summed as
``32 a + f b + f ~a + f``, so no subtraction comes before the partial
products, and a row in carry-save form gives two terms for each of ``a`` and
``b``. The sums are taken modulo ``2^18``, which holds every blend exactly.

The copies are there because each bit of a tap record, taken straight from
the fetch, drove 514 selects. Since the copies can only be loaded a clock
after the fetch presents the records, the window words wait a clock with
them, and the tap select shares stage 2 with the horizontal blend. The
filter latency therefore stays at 4 clocks and ``D`` is unchanged. The
copies are kept by the ``keep`` attribute, and an assertion checks that
every copy equals the positions registered from the tap records. The extra
stage costs 3,264 flops at PPC 4 (2,304 window bits, 1,344 position copies
and 132 bits of flags and fractions, less the 516 bits of the former tap
register).

Stage 2 also keeps a second copy of the vertical fraction of every lane,
which the complemented top-row terms of the vertical blend read, because the
fraction alone drove 69 term gates. Both registers have the ``keep``
attribute, or synthesis merges them, and an assertion checks that they agree.
