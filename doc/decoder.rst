Decoder
=======

The decoder (``gfbc_decoder``) fetches the compressed block rows of the frame
into a ping-pong row cache and answers every scan DE beat with PPC decoded
pixels, ``ScanLatency`` (8) clocks later. The behaviour at the ports is
defined in the Goanna-FBC interface specification, sections "Scan side" and
"Row cache and fetching".

The unit is split into three modules:

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - ``gfbc_decoder``
     - timing delay line, frame, line and beat counters, beat pipeline, lane
       select and fill
   * - ``gfbc_decoder_cache``
     - the two row cache banks, their ownership, fetch commands, cancels and
       the underrun pulse
   * - ``gfbc_decoder_halfrow``
     - palette lookup and the pipelined DPCM chain of one half row

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - type
     - description
   * - ``settings_i``
     - in
     - ``scan_settings_t``
     - active scan settings (enable, W, H, fill color)
   * - ``scan_de_i``, ``scan_hsync_i``, ``scan_vsync_i``
     - in
     - 1 each
     - scan timing from the TCON
   * - ``fetch_valid_o``
     - out
     - 1
     - row fetch command presented, held until ``fetch_ready_i``
   * - ``fetch_ready_i``
     - in
     - 1
     - the arbiter takes the command in this clock
   * - ``fetch_o``
     - out
     - ``fetch_cmd_t``
     - bank, base address ``r * PITCH`` and count BPR
   * - ``cancel_o``
     - out
     - 2
     - one-clock pulse per bank, abandons that bank's fetch
   * - ``data_valid_i``, ``data_i``
     - in
     - 1, ``fetch_data_t``
     - fetched word with its bank and word index
   * - ``out_de_o``, ``out_hsync_o``, ``out_vsync_o``
     - out
     - 1 each
     - scan timing delayed by ``ScanLatency``
   * - ``out_pixel_o``
     - out
     - PPC x 24
     - decoded pixels, valid with ``out_de_o``
   * - ``underrun_o``
     - out
     - 1
     - one-clock pulse per row handed over incomplete

Scan timing
-----------

The scan inputs enter an eight-stage delay line of flops that reset to zero,
whose last stage drives ``out_de_o``, ``out_hsync_o`` and ``out_vsync_o``.
Frame starts, line starts and beats are taken from the first stage, and all
scan bookkeeping runs one clock after the port. The control unit loads the
active settings at the VSYNC edge. In the clock in which the decoder sees the
edge, ``settings_i`` already holds the settings of the new frame. The decoder
uses them directly from then on and keeps only the enable of the frame
(``frame_live_q``), which is cleared by reset.

The line counter counts active lines from zero. It advances at an HSYNC rising
edge only when the line just ended had beats, and saturates. The beat counter
restarts at every line start and also saturates.

The conditions that the row cache acts on are registered one clock ahead of
their use, from the next values of the frame enable, the line counter and the
line activity flag. The flags are listed below. A handover is then a beat
with the handover flag set, and a release is a line end with the release flag
set, so the compares against H never stand in front of the row cache state.
The flags take the height of the next clock from the current one. This is
exact because ``settings_i`` changes only in the clock in which the decoder
sees the VSYNC edge, and no beat and no line end can fall in that clock. An
assertion checks that the height does not change in any other clock of a live
frame.

.. list-table::
   :header-rows: 1

   * - flag
     - set for line ``y`` when
   * - ``in_frame_q``
     - the frame is live and ``y < H``
   * - ``handover_due_q``
     - in frame, ``y`` even and the line has had no beat yet
   * - ``release_due_q``
     - in frame, the line has had a beat, and ``y`` is odd or ``y = H - 1``
   * - ``release_fetch_q``
     - ``floor(y / 2) + 2 < BR``
   * - ``scan_bank_q``
     - bit 1 of ``y``, a copy of the line counter bit placed with the row cache

Row cache
---------

Each bank is a ``gfbc_ram_sp`` of PITCH words of 128 bits, and row ``r`` uses
bank ``r mod 2``. A bank has one of three states, and the state decides which
side may access its RAM:

.. list-table::
   :header-rows: 1

   * - state
     - owner
     - access
   * - free
     - nobody
     - none
   * - fill
     - fetch side
     - writes of arriving words
   * - scan
     - scan side
     - reads of the beats of the row's lines

A RAM write needs the fill state and a RAM read needs the scan state or the
handover clock, and both are asserted. The bank of a read is registered with
the read as four copies, each selecting 32 bits of the word between the two
banks' read data.

Fetch and release
~~~~~~~~~~~~~~~~~

At each scan VSYNC both banks are cancelled. With the scan enabled, bank 0
goes to fill with row 0 at base 0, and bank 1 goes to fill with row 1 at base
PITCH when BR is at least 2. Otherwise the banks are left free. A bank is
released at the end of the last active line of its row, which is line
``2 r + 1``, or line ``2 r`` when that is line ``H - 1``. It then goes to fill
with row ``r + 2`` at its base plus ``2 * PITCH`` when ``r + 2 < BR``, and to
free otherwise. Row bases are formed by adding, without a multiplier.

Each bank has a pending flag, and one command register drives ``fetch_o``.
The older row is always presented first. A command is never loaded in the
clock that decides a cancel of its bank. It reaches the arbiter one clock after
that cancel pulse at the earliest, and the younger row waits behind it. A
presented command stays unchanged until it is taken. After a scan VSYNC edge
the cancel pulse comes two clocks after the edge and the row 0 command three
clocks after it.

When a bank is abandoned while its command is presented but not taken, the
command cannot be withdrawn. The bank is marked stale, and when the command is
taken the bank is cancelled once more in the following clock.

Arriving words are registered for one clock before they are written. The word
register has no load enable, and the registered valid alone decides whether the
word is written. The word index plus one is registered beside the word and
becomes the bank's count when the word is written, so no incrementer stands
behind the write decision. A word is written at its word index only while the bank is in
fill, its current command has been taken, and fewer than BPR words have
arrived. The count of arrived words per bank is kept, and the words below the
count are valid because words arrive in order.

Three more registers keep compares out of the bank state, and assertions check
each against the compare it replaces:

.. list-table::
   :header-rows: 1

   * - register
     - holds
   * - ``incomplete_q``
     - per bank, count below BPR, updated with the count from a compare of the
       count with ``BPR - 1``
   * - ``older_bank_q``
     - the bank of the older row, which is bank 0 after a scan VSYNC and the
       other bank after each release
   * - ``next_base_q``
     - per bank, the base plus ``2 * PITCH``, formed in every clock from the
       registered base. A bank is never released in the clock after its base
       changed, because a release ends a line with beats.

Handover and underrun
~~~~~~~~~~~~~~~~~~~~~

Row ``r`` is handed to the scan at the first beat of line ``2 r`` when the line
is inside the frame. From that clock the bank is in scan, and a word that
reaches ``data_valid_i`` in the clock of that beat or later is not written.
When fewer than BPR words have arrived, the bank is cancelled, the pending
command is removed, and ``underrun_o`` pulses two clocks after the beat. The
count is then frozen, and words at and above it show the fill color on both
lines of the row.

Decode pipeline
---------------

A beat reads the row cache only when it is the first beat of a word. At PPC 4
a word is read on every second beat and at PPC 2 on every fourth. The word read
is held, and a later beat of the same word uses the held copy. Each beat then
carries its whole word through the decoder. Beats may therefore come in
consecutive clocks, and DE may have gaps anywhere.

The beat registers and the registers of the half-row chain have no load
enable. They shift in every clock, and a stage is read only in the clock in
which the delayed DE marks it valid. The held word keeps its enable, which is
the row cache read of clock 1 registered as four copies, each loading 32 bits
of the word.

The half row of the beat's line (pixels 0 to 7 on even lines, 8 to 15 on odd
lines) is decoded in full. In palette mode the eight pixels are looked up in
the first decode clock. In predictive mode the chain takes two steps per
clock. On the top row the first step is the base itself, and on the bottom row
it is the base plus the level of pixel 8. Each step is a lookup of ``D`` or
``3 D``, an add or subtract and a clamp to 0 to 255. The line select of the
half-row fields arrives as two copies, each steering four columns.

The output registers hold their value while DE is low. Their load flag and the
half-row offset of the beat (without its lane bits) are registered in clock 6
as one copy per lane. Synthesis keeps every copy, because each is written by
its own ``always_ff`` block with the ``keep`` attribute, and assertions check
that the copies agree.

.. list-table:: Clocks from the scan beat to the output
   :header-rows: 1

   * - clock
     - work
   * - 0
     - scan inputs are registered into the delay line
   * - 1
     - line and beat bookkeeping, handover, release, word index, row cache
       read, lane fill flags, fill color
   * - 2
     - row cache data, or the held word of an earlier beat
   * - 3
     - half-row fields, palette lookup, chain steps 1 and 2, reserved mode
   * - 4
     - chain steps 3 and 4
   * - 5
     - chain steps 5 and 6
   * - 6
     - chain steps 7 and 8, lane load flags and lane groups
   * - 7
     - lane select and fill color, into the output registers
   * - 8
     - ``out_de_o`` high with ``out_pixel_o``

Fill color
----------

The fill color is taken from ``settings_i`` with the beat and travels with it.
Lane ``l`` shows it in these cases:

.. list-table::
   :header-rows: 1

   * - case
     - detected in clock
   * - no scan VSYNC with the scan enabled since reset, or the frame was started disabled
     - 1
   * - line ``y >= H``
     - 1
   * - column ``k * PPC + l >= W``
     - 1
   * - word index at or above the frozen count of an underrun row
     - 1
   * - reserved mode (bit 127 set)
     - 3

Reset empties both banks, clears all counters and command state, and sets
``out_pixel_o`` to zero. Beats after reset show the fill color of the settings
until a scan VSYNC with the scan enabled.
