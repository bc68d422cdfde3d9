Goanna-FBC interface specification
==================================

Goanna-FBC compresses RGB888 video into one 128-bit word per 8x2 pixel block,
writes the words to a single-port frame memory and decodes them again for the
panel timing controller (TCON). This document fixes everything that can be
seen at the ports and registers of ``gfbc_top``. The reference model in
``dv/model`` and the testbench are written from it alone.

Clock, reset and configuration
------------------------------

The block has one clock ``clk_i`` (80 MHz) and one active-low reset
``rst_ni``. Both edges of ``rst_ni`` must be launched from a flop on ``clk_i``
in the integrating design, and ``syn/`` constrains ``rst_ni`` as a data input.
The frame memory's own port logic is expected to share ``rst_ni``. A reset
returns every unit to idle and every register to its reset value, and the
frame memory contents are kept.

Reset distribution
~~~~~~~~~~~~~~~~~~

``rst_ni`` clears only a small set of flops directly: the reset stage of each
unit (``gfbc_reset_stage``) and the port flops, which are the memory request
valid, PREADY, ``out_de_o``, ``out_hsync_o``, ``out_vsync_o`` and ``irq_o``. A
reset stage is one flop, cleared asynchronously by ``rst_ni`` and set by every
clock edge that samples ``rst_ni`` high. Every other flop of the unit takes
its asynchronous reset from the stage's output.

Assertion adds no clock of lag. When ``rst_ni`` falls, the port flops go idle
within the same clock, so the memory, the APB master and the panel see no
request, no PREADY, no DE or sync and no interrupt at the edge that first
samples ``rst_ni`` low. Every path from ``rst_ni`` to an output is
constrained by the port budgets of ``syn/constraints.sdc``. The stage clears
the rest of its unit asynchronously through its buffer tree, and every flop
stays cleared until the release described below.

Release adds one clock of lag. Let edge R+1 be the first clock edge that
samples ``rst_ni`` high. The stages are set by edge R+1 and the units leave
reset at edge R+2. The buffer tree behind each stage is launched from the
stage flop, so it has a whole period and its recovery and removal are timed
like data. The port flops are released at edge R+1, but their next value is
gated by their unit's stage, so they load their idle values there.

The block is therefore in reset while ``rst_ni`` is low and in the one clock
after it rises (the clock that ends at edge R+1). The first clock after reset
is the clock that ends at edge R+2. A reset of one clock, ``rst_ni`` low at a
single sampling edge, is a complete reset.

.. list-table:: Ports in and after reset
   :header-rows: 1

   * - port
     - in reset
     - from the first clock after reset
   * - video in
     - DE, HSYNC and VSYNC are ignored.
     - VSYNC high starts a frame (the previous value counts as low), and
       beats are taken under the rules of the input side.
   * - scan timing in
     - Ignored. ``out_de_o``, ``out_hsync_o`` and ``out_vsync_o`` are low
       from the clock in which ``rst_ni`` falls.
     - VSYNC high starts a scan frame.
   * - APB
     - PREADY is low from the clock in which ``rst_ni`` falls, so an access
       phase waits and no register changes.
     - A transfer whose setup phase is in the first clock after reset
       completes without wait states. A transfer whose setup phase was in
       reset completes with PREADY high in the clock after its first access
       phase outside reset. A transfer set up before the clock in which
       ``rst_ni`` falls and not completed before it is abandoned by the reset
       and completed as one whose setup phase was in reset, on the register
       values after reset.
   * - memory request
     - ``valid`` is low from the clock in which ``rst_ni`` falls. A request
       withdrawn this way is not a transfer.
     - Requests are presented under the rules of the arbiter.
   * - interrupt
     - ``irq_o`` is low from the clock in which ``rst_ni`` falls.
     - ``irq_o`` follows STATUS and IRQ_ENABLE.
   * - memory response
     - ``rvalid`` is ignored.
     - ``rvalid`` with no read taken two clocks before is ignored. Data for
       a read taken before the reset arrives in reset at the latest.

The only value parameter of ``gfbc_top`` is ``Cfg`` of type
``gfbc_pkg::gfbc_cfg_t``. The bus ports take their structs as type parameters
whose defaults are in ``gfbc_pkg``.

.. list-table:: Configuration fields
   :header-rows: 1

   * - field
     - default
     - legal values
     - meaning
   * - ``pixels_per_clk``
     - 4
     - 2, 4
     - pixels per clock on the video and scan ports (PPC below)
   * - ``lloyd_iters``
     - 3
     - 1 to 4
     - Lloyd stages in the palette engine
   * - ``max_width``
     - 1920
     - 720 to 2560
     - largest frame width in pixels
   * - ``max_height``
     - 1200
     - 2 to 1600
     - largest frame height in lines
   * - ``write_fifo_depth``
     - 16
     - 4, 8 or 16
     - entries of the write FIFO

Elaboration of ``gfbc_top`` stops with an error when a field is outside its
legal values.

Derived values used below:

.. list-table::
   :header-rows: 1

   * - name
     - value
   * - PITCH
     - ``ceil(max_width / 8)``, words per stored block row (240 at default)
   * - ROWS
     - ``ceil(max_height / 2)``, stored block rows (600 at default)
   * - W, H
     - programmed frame width and height of the side concerned
   * - BPR
     - ``ceil(W / 8)``, blocks per row of the programmed frame
   * - BR
     - ``ceil(H / 2)``, block rows of the programmed frame
   * - BEATS
     - ``ceil(W / PPC)``, DE beats in a complete line

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - width
     - description
   * - ``clk_i``
     - in
     - 1
     - clock
   * - ``rst_ni``
     - in
     - 1
     - active-low reset, both edges synchronous to ``clk_i``
   * - ``vid_de_i``
     - in
     - 1
     - video data enable, one beat of PPC pixels per clock while high
   * - ``vid_hsync_i``
     - in
     - 1
     - video line sync, active high
   * - ``vid_vsync_i``
     - in
     - 1
     - video frame sync, active high
   * - ``vid_pixel_i``
     - in
     - PPC x 24
     - video pixels, lane 0 leftmost
   * - ``scan_de_i``
     - in
     - 1
     - TCON data enable, each beat requests the next PPC pixels
   * - ``scan_hsync_i``
     - in
     - 1
     - TCON line sync, active high
   * - ``scan_vsync_i``
     - in
     - 1
     - TCON frame sync, active high
   * - ``out_de_o``
     - out
     - 1
     - ``scan_de_i`` delayed by the scan latency
   * - ``out_hsync_o``
     - out
     - 1
     - ``scan_hsync_i`` delayed by the scan latency
   * - ``out_vsync_o``
     - out
     - 1
     - ``scan_vsync_i`` delayed by the scan latency
   * - ``out_pixel_o``
     - out
     - PPC x 24
     - decoded pixels, lane 0 leftmost, valid while ``out_de_o`` is high
   * - ``mem_req_o``
     - out
     - ``mem_req_t``
     - frame memory request
   * - ``mem_rsp_i``
     - in
     - ``mem_rsp_t``
     - frame memory response
   * - ``apb_req_i``
     - in
     - ``apb_req_t``
     - APB request
   * - ``apb_rsp_o``
     - out
     - ``apb_rsp_t``
     - APB response
   * - ``irq_o``
     - out
     - 1
     - interrupt, level, active high

A pixel is 24 bits with red in bits 23:16, green in 15:8 and blue in 7:0.
Lane ``l`` of a beat carries the pixel at column ``k * PPC + l`` of the line
and is element ``[l]`` of the port, bits ``24 l + 23 : 24 l``, where ``k``
counts the DE beats of the line from zero.

Video timing
------------

The video input and the scan timing input follow the same rules. A frame
starts at a rising edge of VSYNC, that is a clock in which VSYNC is high and
was low in the clock before. After reset the previous value counts as low, so
VSYNC high in the first clock after reset starts a frame. A line starts at a
frame start or at a rising edge of HSYNC. The DE beats between one line start
and the next belong to that line, and DE may drop for any number of clocks
inside a line. A line without DE beats is a blanking line and is not counted.
Active lines are numbered from zero in each frame. DE must be low in every
clock in which HSYNC or VSYNC is high.

Settings that a VSYNC copies (see Control) apply from the clock after the
VSYNC rising edge.

Compressed word
---------------

Pixel ``i`` of a block is at column ``i mod 8`` and row ``i / 8``, so pixels 0
to 7 form the top row and 8 to 15 the bottom row. Block ``(bx, by)`` covers
columns ``8 bx`` to ``8 bx + 7`` and lines ``2 by`` and ``2 by + 1``.

.. list-table:: Word fields common to both modes
   :header-rows: 1

   * - bits
     - field
   * - 127:126
     - mode: 00 palette, 01 predictive, 10 and 11 reserved

.. list-table:: Palette mode
   :header-rows: 1

   * - bits
     - field
   * - 125:96
     - index of pixel ``i`` (1 to 15) in bits ``96 + 2 (i - 1) + 1 : 96 + 2 (i - 1)``
   * - 95:0
     - palette entry ``k`` (0 to 3) in bits ``24 k + 23 : 24 k``, as a pixel

Pixel 0 always shows entry 0 and has no index field.

.. list-table:: Predictive mode
   :header-rows: 1

   * - bits
     - field
   * - 125:123
     - reserved, written as zero, ignored by the decoder
   * - 122:33
     - residual codes of pixel ``i`` (1 to 15) in bits ``33 + 6 (i - 1) + 5 : 33 + 6 (i - 1)``, red in the top two bits, then green, blue in the bottom two
   * - 32:24
     - step codes, red in 32:30, green in 29:27, blue in 26:24
   * - 23:0
     - base color, as a pixel

The decoder shows a block with a reserved mode as the fill color. The encoder
never writes one.

Decoding
~~~~~~~~

In palette mode pixel ``i`` is entry ``idx(i)``, with ``idx(0) = 0``.

In predictive mode every channel is decoded alone with the step size
``D[s]`` of its step code ``s``:

.. list-table:: Step sizes
   :header-rows: 1

   * - step code
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
   * - ``D``
     - 0
     - 1
     - 2
     - 4
     - 6
     - 10
     - 16
     - 26
   * - threshold ``T = 3 D``
     - 0
     - 3
     - 6
     - 12
     - 18
     - 30
     - 48
     - 78

.. list-table:: Residual levels
   :header-rows: 1

   * - residual code
     - level
   * - 00
     - ``+D``
   * - 01
     - ``+3 D``
   * - 10
     - ``-D``
   * - 11
     - ``-3 D``

Reconstruction runs along two chains per channel. Pixel 0 is the base color.
Pixels 1 to 7 each add the level of their code to the reconstructed pixel on
their left. Pixel 8 adds its level to the base color and pixels 9 to 15 add
theirs to the reconstructed pixel on their left. Every sum is clamped to 0 to
255 before it is used or shown. Either row can therefore be decoded without
the other.

Encoding
--------

The encoder computes both modes for every block, and the smaller squared error
wins. Palette wins a tie. All arithmetic below is exact integer arithmetic.
``sq(a)`` is ``a * a``.

Palette initialization
~~~~~~~~~~~~~~~~~~~~~~

1. For each channel take the range, the largest value minus the smallest over
   the 16 pixels. The widest channel has the largest range, and ties are
   broken in the order green, red, blue.
2. The low point ``L`` is the pixel with the smallest value on the widest
   channel and the high point ``U`` the pixel with the largest, each the lowest
   pixel index among equals.
3. Centroids are held in 8.4 fixed point (value times 16). For each channel
   ``c0 = 16 L``, ``c3 = 16 U``, ``c1 = floor((16 (2 L + U) + 1) / 3)`` and
   ``c2 = floor((16 (L + 2 U) + 1) / 3)``. The last two are the exact
   thirds rounded to the nearest.

A block of one color gets four equal centroids.

Lloyd stages
~~~~~~~~~~~~

The engine runs ``lloyd_iters`` stages. Each stage does the following with
the centroids ``c0`` to ``c3`` from the stage before.

1. Assignment. The distance of pixel ``p`` to centroid ``k`` is
   ``sq(16 p.r - ck.r) + sq(16 p.g - ck.g) + sq(16 p.b - ck.b)``. Every pixel
   goes to the centroid with the smallest distance, the lowest index among
   equals.
2. Update. For a centroid with ``n >= 1`` pixels whose channel sum is ``S``,
   the new channel value is ``floor((16 S + floor(n / 2)) / n)``, the mean in
   8.4 rounded to the nearest. An exact half cannot occur for counts of 1 to
   16. A centroid with no
   pixels keeps its value. All four centroids are updated from the same
   assignment.

Final stage
~~~~~~~~~~~

1. Every channel of the last centroids is rounded to 8 bits as
   ``(c + 8) >> 4``, giving palette entries ``P0`` to ``P3``.
2. Every pixel is assigned to the entry with the smallest
   ``sq(p.r - Pk.r) + sq(p.g - Pk.g) + sq(p.b - Pk.b)``, the lowest index among
   equals.
3. The palette error is the sum of those smallest distances over the 16
   pixels.
4. Let ``a`` be the entry assigned to pixel 0. When ``a`` is not 0, entries 0
   and ``a`` are swapped, and every index equal to 0 becomes ``a`` and every
   index equal to ``a`` becomes 0.

Predictive mode
~~~~~~~~~~~~~~~

1. The base color is pixel 0.
2. The step code of a channel is chosen from the source pixels. ``M`` is the
   largest absolute difference over the 15 pairs (1, 0), (2, 1) to (7, 6),
   (8, 0), (9, 8) to (15, 14). The code is the smallest ``s`` with
   ``T[s] >= M``, or 7 when ``M > 78``.
3. Pixels are coded in the chain order of Decoding, always predicting from the
   reconstructed value. With ``e`` the source value minus the prediction and
   ``D`` the step size, the code is 01 when ``e > 2 D``, 00 when
   ``0 <= e <= 2 D``, 10 when ``-2 D <= e < 0`` and 11 when ``e < -2 D``. The
   reconstructed value is the clamped sum of Decoding.
4. The predictive error is the sum of ``sq(reconstructed - source)`` over the
   15 coded pixels and three channels.

Mode decision
~~~~~~~~~~~~~

The block is written in palette mode when the palette error is less than or
equal to the predictive error, and in predictive mode otherwise.

Image quality
~~~~~~~~~~~~~

Image quality is measured on the generated image set, with every image
encoded and decoded at the default of three Lloyd stages. The PSNR of one
image is ``10 log10(255 * 255 / MSE)`` dB, where MSE is the mean of the
squared difference between decoded and source values over the three channels
of every pixel of the image. An image whose PSNR would exceed 100 dB, which
includes an image that decodes losslessly (MSE of zero), counts as 100 dB.
The quality figure is the mean of the per-image PSNR over all images of the
set, and it must be at least 38 dB. Two more figures are reported beside it:
the mean PSNR over the images that are not lossless, and the PSNR of the
set's total squared error over its total number of samples. A block whose
PSNR over its own 48 samples is under 30 dB is listed with its image,
position and mode.

Input side
----------

The input side takes the active input settings: the enable, W, H and the
window ``X0``, ``X1``, ``Y0``, ``Y1`` in block units. With the enable low a
frame is ignored.

Each active line must carry exactly BEATS beats. Lanes of the last beat at
columns ``W`` and beyond are ignored. The first line of each pair is held in
the line buffer, and the blocks of the pair are completed during the second
line. When H is odd, the last block row is completed during line ``H - 1``
with that line repeated as the bottom row. Columns ``W`` and beyond of a
block repeat column ``W - 1`` of the same line.

Block ``(bx, by)`` is written when ``X0 <= bx <= min(X1, BPR - 1)`` and
``Y0 <= by <= min(Y1, BR - 1)``, at word address ``by * PITCH + bx``. The pitch
never follows W, so a width change does not move rows already stored. Words
are written in raster order of the blocks, each window block exactly once per
frame. A window that is empty after clipping writes nothing.

.. list-table:: Geometry errors
   :header-rows: 1

   * - case
     - outcome
   * - beat after the first BEATS beats of a line
     - ignored, geometry error
   * - active line ``H`` or later
     - ignored, geometry error
   * - line that ends with fewer than BEATS beats
     - geometry error, and no further block of the frame is written
   * - frame that ends with fewer than H lines
     - geometry error at the VSYNC that ends it, blocks of an incomplete pair are not written

A line ends at the next HSYNC or VSYNC rising edge. Geometry checks apply only
to frames with the input enabled.

Write latency
~~~~~~~~~~~~~

The last input pixel of block ``(bx, by)`` is the beat that carries column
``min(8 bx + 7, W - 1)`` of line ``min(2 by + 1, H - 1)``. With
``mem_rsp_i.ready`` held high and no overrun, the memory takes the block's
word at most ``64 + 16 * max(0, lloyd_iters - 3)`` clocks after the clock of
that beat, counting that clock as zero. The latency is the same for every
block, except that a block completed one clock after the block before it
(possible at the end of a line whose width is not a multiple of 8) is one clock
later.

Scan side
---------

The scan side takes the active scan settings: the enable, W, H and the fill
color. Every scan DE beat is answered by one output beat exactly
``ScanLatency`` clocks later (8, ``gfbc_pkg::ScanLatency``). ``out_de_o``,
``out_hsync_o`` and ``out_vsync_o`` are the scan inputs delayed by the same
number of clocks. All three are low while in reset and for ``ScanLatency``
clocks after it.

Lane ``l`` of beat ``k`` of active scan line ``y`` shows column
``x = k * PPC + l``:

- the fill color when the scan is disabled, ``y >= H`` or ``x >= W``;
- the fill color when the word of block ``(x / 8, y / 2)`` was not fetched in
  time (underrun) or has a reserved mode;
- otherwise column ``x mod 8`` of the top row of that block on even lines and
  of the bottom row on odd lines.

The fill color is the one active in the clock of the scan beat.

Row cache and fetching
~~~~~~~~~~~~~~~~~~~~~~

The decoder holds two block rows in a ping-pong row cache. Row ``r`` uses
bank ``r mod 2``. At a scan VSYNC with the scan enabled, reads in flight are
dropped and rows 0 and 1 are fetched. The bank of row ``r`` is released at the
end of the last active line that uses it (line ``2 r + 1``, or ``2 r`` for the
last row of an odd-height frame), and row ``r + 2`` is then fetched into it
when ``r + 2 < BR``. A row is fetched as BPR reads at ``r * PITCH`` to
``r * PITCH + BPR - 1`` in increasing order.

Row ``r`` is handed to the scan at the first beat of line ``2 r``. If its fetch
has not finished then, the remaining reads of that row are abandoned, words not
yet stored show the fill color on both lines of the row, and one underrun is
counted. A word is stored when its read data returns on ``mem_rsp_i`` at
least two clocks before that beat. Data for an abandoned row that returns
later is dropped. Reads of the old frame, or of the abandoned row, can still
be presented up to two clocks after the scan VSYNC edge or the beat that hands
the row to the scan, and a presented read is held until taken. Their data is
dropped.

With ready withheld at most one clock in eight and the input writing at its
peak rate of one word every 2 clocks, a row is fetched in at most
``ceil(BPR / 0.375) + 8`` clocks, counted to the return of the row's last
word. Row 0 is counted from the scan VSYNC edge, row 1 from the return of the
last word of row 0, and a later row from the later of its bank's release and
the return of the last word of the row before. Row 0 must therefore have that
many clocks (648 at width 1920) between the scan VSYNC and the first scan DE
beat, and each later row gets at least two scan lines.

Coherent phase
~~~~~~~~~~~~~~

Input and scan share the frame store, and the block does not order their
accesses. A read returns the whole word as written by every write taken before
it, so a scanned block is always either the old or the new word, never a mix.
With the input and scan at the same timing (equal clocks per line and lines per
frame), let ``A`` be the number of line periods from the input VSYNC rising
edge to the first active input line, ``V`` the total number of lines per frame
and ``D`` the write latency bound plus twice ``write_fifo_depth`` in clocks (96
at the default build). ``D`` covers the encoding of a block and its wait in the
write FIFO with ready withheld at most one clock in eight. Scan frame N then
shows input frame N bit-exactly if scan VSYNC N follows input VSYNC N by at
least ``A + 4`` line periods plus ``D`` clocks and by at most ``V - 2`` line
periods. With lines of 520 clocks this is ``A + 5`` to ``V - 2`` line periods.
At any other phase every scanned block shows a word that the memory held at
some time in the frame.

Frame memory port
-----------------

.. list-table:: ``gfbc_mem_req_t``
   :header-rows: 1

   * - field
     - width
     - meaning
   * - ``valid``
     - 1
     - a request is presented
   * - ``write``
     - 1
     - 1 write, 0 read
   * - ``addr``
     - 18
     - word address
   * - ``wdata``
     - 128
     - word to write

.. list-table:: ``gfbc_mem_rsp_t``
   :header-rows: 1

   * - field
     - width
     - meaning
   * - ``ready``
     - 1
     - the memory takes the presented request at this edge
   * - ``rvalid``
     - 1
     - read data valid
   * - ``rdata``
     - 128
     - read data

A request is taken in a clock in which ``valid`` and ``ready`` are both high.
Once presented, a request is held unchanged until it is taken. The read data
of a read taken in clock ``t`` is returned with ``rvalid`` in clock ``t + 2``,
whatever ``ready`` does meanwhile. ``ready`` may be high or low without a
request. ``valid`` is low while in reset. Read data that arrives with no read
taken two clocks before, as after a reset, is ignored.

The write FIFO has priority. A read is presented only when the FIFO is empty
or a read is already presented. The memory takes one request per clock at
most.

The write FIFO counts every word that has been accepted from the encoder and
not yet taken by the memory, the presented write included. When the encoder
delivers a word while that count is ``write_fifo_depth`` at the start of the
clock, the word is dropped and one overrun is counted. The words that are written are still exact and in
order.

Resets and meeting requests
---------------------------

.. list-table:: Reset in mid-traffic
   :header-rows: 1

   * - unit
     - what a reset does
   * - input side
     - The frame in progress is abandoned. Writes resume with the first
       frame that starts after the reset and after the input is enabled again.
   * - encoder and write FIFO
     - Blocks in flight and queued words are lost. A presented write is
       withdrawn and is not a transfer.
   * - read path
     - A presented read is withdrawn. Data returning for reads taken before
       the reset is ignored.
   * - scan side
     - The row cache is emptied. Output is the reset fill color until the
       scan side loads committed settings at a scan VSYNC.
   * - registers
     - All return to their reset values, so software must program and commit
       the settings again.

No port accepts a transfer while the block is in reset. A transfer that starts
in the first clock after reset is accepted under the normal rules of its port,
and an APB transfer whose setup phase was in reset takes one wait state (see
Reset distribution). Every write that the memory takes before the clock in
which ``rst_ni`` falls is a complete transfer and stays in the frame memory.

.. list-table:: Requests that meet
   :header-rows: 1

   * - case
     - outcome
   * - scan read and input write of the same word
     - the order in which the memory takes them decides, both are legal
   * - COMMIT write in the clock of a VSYNC
     - that VSYNC copies what was committed before, and the side stays armed
       for the next VSYNC (with bit 0 alone, the input side also stays
       linked)
   * - APB write to a settings register in the clock of a VSYNC
     - the pending copy changes, the active copies do not
   * - COMMIT_NOW write in the clock of a linked input VSYNC
     - the scan staging copy takes the pending set of the COMMIT_NOW, the
       input side copies the older committed set and stays armed, and the
       link is cleared
   * - linked input VSYNC in the clock of a scan VSYNC
     - the scan side copies the staging copy as it was before the link only
       if it was already armed, and the link arms it for the next scan VSYNC
   * - status clear in the clock of a hardware event of the same bit
     - the bit stays set
   * - counter read in the clock of an increment
     - the value before the increment is returned
   * - read data returning in the clock its row is abandoned, or one clock before
     - dropped
   * - encoder word while the FIFO is full
     - dropped and counted, even if an entry leaves in the same clock

Control
-------

Software writes the settings registers (CTRL, FRAME_SIZE, WIN_X, WIN_Y, FILL)
into a pending copy, which has no effect by itself. A write to COMMIT copies
the whole pending set in one clock into the committed copy, and values written
after that are not taken until the next commit.

A commit with bit 0 (COMMIT) arms the input side and links the scan side to
it. At the next input VSYNC the input side copies the committed set to its
active settings and disarms. In the same clock, because of the link, the scan
staging copy takes the committed set and the scan side is armed. At the next
scan VSYNC the scan side copies the staging copy and disarms. A frame size
change thus reaches the scan frame that shows the first input frame written at
that size.

A commit with bit 1 (COMMIT_NOW) also loads the scan staging copy at once and
arms both sides, without a link. It is meant for self-refresh, when no input
VSYNC comes. When both bits are written, COMMIT_NOW applies. A write to COMMIT
with neither bit set has no effect.

A side copies only while armed, and a side that is not armed keeps its active
settings across any number of VSYNCs. The armed flags and the link are readable
in STATUS.

Register map
~~~~~~~~~~~~

APB addresses are byte offsets. Bits 1:0 of PADDR are ignored. An access to an
offset not listed, or a write to a read-only register, ends with PSLVERR high,
has no effect and reads as zero. Reserved bits read as zero and ignore writes.

.. list-table::
   :header-rows: 1
   :widths: 8 12 12 7 7 12 42

   * - offset
     - register
     - field
     - bits
     - access
     - reset
     - description
   * - 0x00
     - ID
     - ID
     - 31:0
     - RO
     - 0x47464243
     - Block identifier.
   * - 0x04
     - CONFIG
     - PPC
     - 3:0
     - RO
     - build
     - Pixels per clock.
   * - 
     - 
     - LLOYD_ITERS
     - 7:4
     - RO
     - build
     - Lloyd stages.
   * - 
     - 
     - WRITE_FIFO_DEPTH
     - 15:8
     - RO
     - build
     - Entries of the write FIFO.
   * - 0x08
     - MAX_SIZE
     - WIDTH
     - 11:0
     - RO
     - build
     - Largest frame width.
   * - 
     - 
     - HEIGHT
     - 27:16
     - RO
     - build
     - Largest frame height.
   * - 0x0C
     - CTRL
     - IN_EN
     - 0
     - RW
     - 0
     - Input side enable. Pending, active from the input VSYNC after a commit.
   * - 
     - 
     - SCAN_EN
     - 1
     - RW
     - 0
     - Scan side enable. Pending, active from the scan VSYNC after a commit.
   * - 0x10
     - FRAME_SIZE
     - WIDTH
     - 11:0
     - RW
     - max_width
     - Frame width in pixels for both sides, clamped on write. Pending.
   * - 
     - 
     - HEIGHT
     - 27:16
     - RW
     - max_height
     - Frame height in lines for both sides, clamped on write. Pending.
   * - 0x14
     - WIN_X
     - X0
     - 9:0
     - RW
     - 0
     - First block column of the window. Pending, input side.
   * - 
     - 
     - X1
     - 25:16
     - RW
     - 0x3FF
     - Last block column of the window, inclusive. Pending, input side.
   * - 0x18
     - WIN_Y
     - Y0
     - 9:0
     - RW
     - 0
     - First block row of the window. Pending, input side.
   * - 
     - 
     - Y1
     - 25:16
     - RW
     - 0x3FF
     - Last block row of the window, inclusive. Pending, input side.
   * - 0x1C
     - FILL
     - COLOR
     - 23:0
     - RW
     - 0
     - Fill color as a pixel. Pending, scan side.
   * - 0x20
     - COMMIT
     - COMMIT
     - 0
     - WO
     - 0
     - Writing one copies the pending set to the committed copy, arms the input side and links the scan side. Reads as zero.
   * - 
     - 
     - COMMIT_NOW
     - 1
     - WO
     - 0
     - Writing one copies the pending set to the committed and staging copies and arms both sides. Wins over COMMIT. Reads as zero.
   * - 0x24
     - STATUS
     - UNDERRUN
     - 0
     - W1C
     - 0
     - Set by a late row.
   * - 
     - 
     - OVERRUN
     - 1
     - W1C
     - 0
     - Set by a dropped word.
   * - 
     - 
     - GEOMETRY
     - 2
     - W1C
     - 0
     - Set by a geometry error.
   * - 
     - 
     - IN_FRAME
     - 3
     - W1C
     - 0
     - Set by every input VSYNC rising edge.
   * - 
     - 
     - SCAN_FRAME
     - 4
     - W1C
     - 0
     - Set by every scan VSYNC rising edge.
   * - 
     - 
     - IN_ARMED
     - 8
     - RO
     - 0
     - The input side copies at its next VSYNC.
   * - 
     - 
     - SCAN_ARMED
     - 9
     - RO
     - 0
     - The scan side copies at its next VSYNC.
   * - 
     - 
     - LINKED
     - 10
     - RO
     - 0
     - The next input VSYNC arms the scan side.
   * - 0x28
     - IRQ_EN
     - IRQ_EN
     - 4:0
     - RW
     - 0
     - Interrupt enable of STATUS bits 4:0. Takes effect at once.
   * - 0x2C
     - IN_FRAMES
     - COUNT
     - 31:0
     - RO
     - 0
     - Input VSYNC rising edges. Wraps.
   * - 0x30
     - SCAN_FRAMES
     - COUNT
     - 31:0
     - RO
     - 0
     - Scan VSYNC rising edges. Wraps.
   * - 0x34
     - UNDERRUNS
     - COUNT
     - 15:0
     - RO
     - 0
     - Late rows. Saturates at 0xFFFF.
   * - 0x38
     - OVERRUNS
     - COUNT
     - 15:0
     - RO
     - 0
     - Dropped words. Saturates at 0xFFFF.

A write takes effect at the end of its access phase. A pending setting
becomes active only through a commit and a VSYNC of its side, as described
above. A write to FRAME_SIZE stores WIDTH clamped to 1 to ``max_width`` and HEIGHT
clamped to 1 to ``max_height``, and reads return the stored values. Reads of
CTRL, FRAME_SIZE, WIN_X, WIN_Y and FILL return the pending copy. The reset
value of every copy is the one listed for the register.

STATUS bits 0 to 4 are sticky. They are set by an underrun row, a dropped
word, a geometry error, an input VSYNC and a scan VSYNC respectively, and are
cleared by writing one. ``irq_o`` is high while any STATUS bit 4:0 is set with
its IRQ_EN bit.

.. list-table:: When errors are shown
   :header-rows: 1

   * - event
     - clock ``t``
     - STATUS and the counter show it from
   * - UNDERRUN and UNDERRUNS
     - the beat that hands the late row to the scan
     - ``t + 3``
   * - GEOMETRY
     - the beat, or the HSYNC or VSYNC edge, that causes the error
     - ``t + 3``
   * - OVERRUN and OVERRUNS
     - the clock in which the memory would have taken the dropped word with
       ready held high
     - ``t + 1``

APB
~~~

The APB port follows the AMBA APB protocol without PPROT and PSTRB.

.. list-table:: ``gfbc_apb_req_t`` and ``gfbc_apb_rsp_t``
   :header-rows: 1

   * - field
     - width
     - direction
   * - ``psel``
     - 1
     - in
   * - ``penable``
     - 1
     - in
   * - ``pwrite``
     - 1
     - in
   * - ``paddr``
     - 12
     - in
   * - ``pwdata``
     - 32
     - in
   * - ``pready``
     - 1
     - out
   * - ``prdata``
     - 32
     - out
   * - ``pslverr``
     - 1
     - out

A write takes effect at the end of its access phase, and a read returns the
register value of its access phase.
