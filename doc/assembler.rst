Block assembler
===============

The block assembler (``gfbc_assembler``) turns the video input into 8x2-pixel
blocks for the encoder. The first line of each line pair is written to a line
buffer, and every block of the pair is completed during the second line, when
its bottom row arrives and its top row is read back. Each completed block
inside the window leaves on ``block_valid_o`` with its 16 pixels and its word
address. The behaviour at the video port is defined in the Goanna-FBC
interface specification, sections "Video timing" and "Input side".

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - type
     - description
   * - ``clk_i``
     - in
     - 1
     - clock
   * - ``rst_ni``
     - in
     - 1
     - active-low asynchronous reset
   * - ``settings_i``
     - in
     - ``input_settings_t``
     - active input settings from the control unit
   * - ``vid_de_i``, ``vid_hsync_i``, ``vid_vsync_i``
     - in
     - 1 each
     - video timing
   * - ``vid_pixel_i``
     - in
     - PPC x ``pixel_t``
     - video pixels, lane 0 leftmost
   * - ``block_valid_o``
     - out
     - 1
     - one-clock pulse per block, at least 2 clocks apart
   * - ``block_o``
     - out
     - ``block_t``
     - pixels 0 to 7 top row, 8 to 15 bottom row, and ``addr``
   * - ``geometry_error_o``
     - out
     - 1
     - one-clock pulse per geometry error

Frame and line tracking
-----------------------

The video inputs are registered before use, and VSYNC and HSYNC edges are
detected on the registered copies with the previous values reset to low. At a
VSYNC rising edge the unit captures the settings that are active in the
following clock: the enable, BEATS, the lane of column ``W - 1``, the last line
``H - 1`` and the window. The frame is processed with these copies until the
next VSYNC, so the check of the frame that a VSYNC ends still uses the old
height. Beats before the first VSYNC after reset are ignored, and a reset in
mid-frame abandons the frame and the blocks in the pipeline.

A beat counter counts the accepted beats of the line and stops at BEATS. The
active line number advances at the end of every line that had a beat, up to H.
The block column is the beat count divided by ``8 / PPC`` and the block row is
the line number divided by two, both taken as bit fields. The compares of the
counters (line full, last beat, last line and the window tests of the block
column and row) are registered with the counters. Each is evaluated on the
next value of the counter and of the frame geometry, so a beat reads these
results from flip-flops. The word address ``by * PITCH + bx`` is formed from a
row base that is cleared at the frame start and advanced by PITCH at the end
of each second line, plus the block column.

Line buffer
-----------

An entry of the line buffer holds four adjacent pixels (96 bits), so the
buffer has ``ceil(max_width / 4)`` entries. At PPC 4 one beat writes or reads
one entry. At PPC 2 a beat writes one 48-bit half of an entry through the bit
mask, and the second line reads the entry on each beat and selects the half.
Only beats of blocks inside the window are written and read.

A line is the first of a pair when its number is even and it is not the last
line of an odd-height frame. The buffer is written on first lines and read on
second lines, and the two never overlap because a line boundary separates
them. The read data arrives in the clock after the request, exactly when the
registered bottom-row beat reaches the beat stage.

Pairing and replication
-----------------------

During a second line each beat places its PPC bottom pixels and the PPC top
pixels from the buffer into a gathering register. A block is complete at its
last beat, which is beat ``8 / PPC - 1`` of the block or the last beat of the
line. Beat ``8 / PPC - 1`` always completes its block and is never gathered,
so the register holds ``8 - PPC`` columns. The completed block takes the
earlier columns from the gathering register and the columns of the final beat
directly.

Edge replication is done in two steps. On the last beat of a line, lanes at
columns ``W`` and beyond take the pixel of column ``W - 1``, before the beat is
written to the buffer or used as a bottom row. When the last block of the line
has fewer than ``8 / PPC`` beats, its columns after the final beat repeat the
last lane of that beat, which by then holds column ``W - 1``.

On the last line of an odd-height frame no buffer access takes place, and the
beat is used as both the top and the bottom row.

Window
------

A beat is passed on only while ``X0 <= bx <= X1`` and ``Y0 <= by <= Y1``. The
clipping to ``BPR - 1`` and ``BR - 1`` needs no logic, because no block beyond
the programmed frame is ever formed. A window with ``X0 > X1`` or
``Y0 > Y1`` emits nothing.

Holding register
----------------

A block normally leaves 3 clocks after its last beat. When the width leaves a
short last block of one beat (``W mod 8`` from 1 to 4 at PPC 4, 1 or 2 at
PPC 2), that block can complete one clock after the block before it. Because the
encoder takes a block at most every 2 clocks, the later block is parked in a
one-block holding register and leaves one clock later, 2 clocks after the
earlier block. The first line of the next pair, or the blanking of the next
line, gives the holding register time to empty before another block completes.
"The block before it" is the previous block emitted, so a short block whose
neighbour lies outside the window is not held.

Geometry errors
---------------

Geometry checks run only in frames that started with the enable set. Each
pulse on ``geometry_error_o`` comes 2 clocks after the clock of the beat or
edge that caused it.

.. list-table::
   :header-rows: 1

   * - event
     - pulses
     - effect
   * - beat after the first BEATS beats of a line
     - one per beat
     - beat ignored
   * - beat of active line H or later
     - one per line, at its first beat
     - line ignored
   * - line ends with fewer than BEATS beats
     - one, at the HSYNC or VSYNC edge that ends it
     - no block of the frame completes after that edge
   * - frame ends with fewer than H lines
     - one, at the VSYNC edge that ends it
     - the first line of an incomplete pair is never paired

Blocks completed during a short line before it ends are emitted normally. A
short last line and a short frame are detected at the same VSYNC edge and give
a single pulse. A DE beat in a clock with HSYNC or VSYNC high breaks the
timing rules, and it is dropped without a pulse.

Pipeline
--------

Clock 0 is the clock of the beat at the video port.

.. list-table::
   :header-rows: 1

   * - clock
     - stage
     - work
   * - 0
     - video port
     - beat on ``vid_*``, load enable of the beat registers
   * - 1
     - input registers
     - edge detection, counters and their compares, geometry checks, edge
       lanes, line buffer request, word address, load enables and selects of
       the block registers
   * - 2
     - beat stage
     - line buffer data, gathering, column replication, holding decision
   * - 3
     - output
     - ``block_valid_o`` and ``block_o``
   * - 4
     - output
     - ``block_valid_o`` of a held block

The latency from the clock of the last pixel beat of a block to
``block_valid_o`` is therefore 3 clocks, and 4 clocks for a held block.

Load enables and selects
------------------------

Every load enable and multiplexer select of a wide register is the output of
a flip-flop, with no logic between it and the register. The condition is
computed one clock before it is used, from the next state of the counters
and, for the beat registers, from the video inputs directly. Each slice of
about 48 flip-flops has its own copy of the enable or select flip-flop. The
copies carry the ``keep`` attribute so that synthesis does not merge identical
flops. A single net to a whole register was built by the resizer as a long
chain of buffers and failed timing at 80 MHz after placement (``make place``).

.. list-table:: Copies at PPC 4
   :header-rows: 1

   * - register
     - bits
     - enable or select
     - copies
   * - ``lanes_q`` and ``address_q``
     - 96 and 18
     - ``beat_load_q``, beat emitted
     - one per two lanes, ``address_q`` with the first
   * - ``top_q`` and ``bottom_q``
     - 48 per column
     - ``gather_load_q``, emitted beat at the column
     - one per gathered column
   * - ``hold_q``
     - 402
     - ``hold_load_q``, block completes while the output is full
     - one per block column (its two pixels), the address with column 0
   * - ``block_q``
     - 402
     - ``block_load_q``, and ``block_from_hold_q`` to take the held block
     - one per block column, the address with column 0
   * - columns of the completed block, into ``hold_q`` and ``block_q``
     - 48 per column
     - ``take_current_q`` and ``take_gathered_q``, column at or before the
       final beat
     - one per column
   * - top row of the beat
     - 24 per lane
     - ``single_q``, last line of an odd-height frame
     - one per lane

The line buffer mask is decoded from the next beat count into one flip-flop
per pixel of the entry (``write_pixel_q``), which at PPC 2 replaces a single
beat counter bit driving all 96 mask pins. Assertions check every copy against
the condition it replaces, one clock late, and the copies of ``single_q``
against each other.

Single-port RAM wrapper
-----------------------

Every RAM of the design goes through ``gfbc_ram_sp``. A RAM of at most 4096
bits is built from flip-flops. A larger one is tiled from IHP SG13G2
single-port macros: the depth is the shallowest macro depth that covers the
RAM (64, 256, 512, 1024, 2048 or 4096), the width is covered by 64-bit macros
(16-bit at depth 4096) and one narrower macro for the remainder, the bit mask
passes to ``A_BM``, the test port is tied off and ``A_DLY`` is tied high. Read
data is valid in the clock after a read request only. The macro clock to
output delay is about 6.5 ns at the slow corner, so the read data should pass
through little more than multiplexers before a flop.

.. list-table:: Macro shapes
   :header-rows: 1

   * - RAM
     - max_width 720
     - max_width 1920
     - max_width 2560
   * - line buffer
     - 180 x 96: 256x64 and 256x32
     - 480 x 96: 512x64 and 512x32
     - 640 x 96: 1024x64 and 1024x32
   * - row cache bank
     - 90 x 128: two 256x64
     - 240 x 128: two 256x64
     - 320 x 128: two 512x64

The simulation models of the macros are in ``rtl/common/macros``. They model
the functional port only and flag any use of the test port.
