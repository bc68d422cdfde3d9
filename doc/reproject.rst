Reprojection engine interface specification
===========================================

The reprojection engine (``gfbc_reproject``) sits on the scanout path of a
headset panel and redraws every frame just before it reaches the panel. Each
output pixel and colour channel is sampled bilinearly at a source position
given by a lens map, held as a mesh of offsets, and a 3x3 homography for the
late head pose. The output is the input video timing delayed by a fixed number
of lines and clocks. This document fixes everything seen at the ports and
registers of ``gfbc_reproject``. The reference model and the testbench are
written from it alone. The unit-level design is in the reprojection engine
units document.

Clock, reset and configuration
------------------------------

The engine has one clock ``clk_i`` (80 MHz) and one active-low reset
``rst_ni``, distributed as in the codec: both edges of ``rst_ni`` are
launched from a flop on ``clk_i``, the port flops are cleared by ``rst_ni``
itself, and every unit leaves reset through its own reset stage one clock
after ``rst_ni`` rises. The first clock after reset is the clock that ends at
the second edge that samples ``rst_ni`` high.

The only value parameter is ``Cfg`` of type
``gfbc_reproject_pkg::gfbc_reproject_cfg_t``. The APB port takes its request
and response structs as type parameters, with defaults
``gfbc_reproject_apb_req_t`` and ``gfbc_reproject_apb_rsp_t``. Elaboration
stops with an error when a field is outside its legal values.

.. list-table:: Configuration fields
   :header-rows: 1

   * - field
     - default
     - legal values
     - meaning
   * - ``pixels_per_clk``
     - 4
     - 2, 4
     - pixels per clock on both video ports (PPC)
   * - ``max_width``
     - 1920
     - 720 to 2560
     - largest frame width in pixels
   * - ``max_height``
     - 1200
     - 32 to 1600
     - largest frame height in lines
   * - ``ring_lines``
     - 32
     - 16, 32, 64
     - source lines held in the line ring

.. list-table:: Derived values
   :header-rows: 1

   * - name
     - value
     - default
   * - R (reach)
     - ``ring_lines / 2 - 2``
     - 14
   * - LD (line delay)
     - ``R + 2``
     - 16
   * - D (output delay)
     - 64 clocks
     - 64
   * - VCM (vertex columns of the table)
     - ``ceil(max_width / 32) + 1``
     - 61
   * - VRM (vertex rows of the table)
     - ``ceil(max_height / 32) + 1``
     - 39
   * - ENTRIES
     - ``3 * VCM * VRM``
     - 7137
   * - W, H
     - width and height of the frame concerned
     -
   * - BEATS
     - ``ceil(W / PPC)``, DE clocks of an active line
     -
   * - C
     - ``ceil(W / 32) + 1``, vertex columns used by a frame
     -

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
     - input data enable, one beat of PPC pixels per clock while high
   * - ``vid_hsync_i``
     - in
     - 1
     - input line sync, active high
   * - ``vid_vsync_i``
     - in
     - 1
     - input frame sync, active high
   * - ``vid_pixel_i``
     - in
     - PPC x 24
     - input pixels, lane 0 leftmost
   * - ``out_de_o``
     - out
     - 1
     - output data enable
   * - ``out_hsync_o``
     - out
     - 1
     - output line sync
   * - ``out_vsync_o``
     - out
     - 1
     - output frame sync
   * - ``out_pixel_o``
     - out
     - PPC x 24
     - output pixels, lane 0 leftmost, zero while ``out_de_o`` is low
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
Channel 0 is red, 1 green and 2 blue. Lane ``l`` of DE beat ``k`` of a line
carries column ``X = k * PPC + l`` and is element ``[l]`` of the port, bits
``24 l + 23 : 24 l``.

Video timing
------------

Input lines
~~~~~~~~~~~

A line starts in a clock in which ``vid_hsync_i`` is high and was low in the
clock before. After reset the value before the first clock counts as low.
Lines are numbered over the whole stream from the first line start after
reset, blanking lines included. For input line ``n``, ``I(n)`` is its start
clock and ``len(n) = I(n + 1) - I(n)`` its length. Offsets are counted from
the start clock, which is offset 0.

- ``hs(n)`` is the number of clocks from the start in which HSYNC stays high.
- ``vs(n)`` is the value of ``vid_vsync_i`` in the start clock.
- A line with at least one DE clock is active. ``ds(n)`` is the offset of its
  first DE clock and ``de(n)`` the offset after its last DE clock.
- A frame starts at a rising edge of ``vid_vsync_i``. Its active lines are
  numbered from 0, and its width W and height H are FRAME_SIZE as written by
  the end of the clock in which the edge is seen at the pins.
- The ring count of an active line is the number of active lines since reset
  before it. It places the line in the ring.

Timing rules
~~~~~~~~~~~~

A frame that breaks one of these rules sets GEOMETRY. Its output pixels are
not specified, its output timing is still the replay below, and the next frame
that keeps them is exact.

.. list-table::
   :header-rows: 1

   * - rule
     - requirement
   * - G1
     - ``vid_vsync_i`` changes only in the start clock of a line.
   * - G2
     - DE is low in every clock in which HSYNC or VSYNC is high.
   * - G3
     - DE is contiguous within a line.
   * - G4
     - Every line is 64 to 8191 clocks long (``LineClocksMin``,
       ``LineClocksMax``).
   * - G5
     - With ``e(n) = de(n)`` for an active line and ``hs(n)`` for a blank
       line, ``e(n) + 2 <= len(n)`` and ``e(n) + 2 <= len(n + LD)``
       (``FrontPorchMin``).
   * - G6
     - For consecutive active lines ``n`` and ``n + 1``,
       ``len(n) - de(n) + ds(n + 1) >= 32`` and
       ``len(n + LD) - de(n) + ds(n + 1) >= 32`` (``HBlankMin``).
   * - G7
     - A frame has exactly H active lines, in consecutive lines, and each has
       exactly BEATS DE clocks.
   * - G8
     - At the output, the first DE clock of active line 0 comes at least
       ``vblank_min(W) = 6 C + 80`` clocks after the clock in which
       ``out_vsync_o`` rises (see Output timing).
   * - G9
     - W is at least 320 (``MinWidth``), which FRAME_SIZE enforces.

Rules G5 and G6 hold for the line as received and for the same line replayed
LD lines later, because the output line takes the length of a later input
line. A 120 Hz timing paced on the 80 MHz clock, with lines of 539 and 540
clocks, keeps every rule with a DE of 480 clocks.

Output timing
~~~~~~~~~~~~~

Output line ``n`` replays input line ``n``. It starts in clock

``O(n) = I(n + LD) + D``

and lasts until ``O(n + 1)``, so its length is ``len(n + LD)``. In the clock
at offset ``k`` of output line ``n``, ``out_hsync_o`` is ``k < hs(n)``,
``out_de_o`` is ``ds(n) <= k < de(n)`` and ``out_vsync_o`` is ``vs(n)``.
Offsets of 8191 and more are taken as 8191. For a line that breaks G3, DE is
replayed from its first DE clock to its last.

Output lines whose input line started before the first input frame start
after reset are idle: DE, HSYNC, VSYNC and the pixels are low. The first output
frame is therefore the first whole input frame after reset, and its VSYNC is
the first that ``out_vsync_o`` shows. The output stays idle from the clock in
which ``rst_ni`` falls. Output line ``n`` exists only once input line
``n + LD`` has started, so an input that stops leaves its last LD lines
undisplayed.

``V`` denotes the clock ``O(n)`` of an output line with ``vs(n) = 1`` and
``vs(n - 1) = 0``, the output VSYNC. The output frame that follows ``V``
replays the input frame that started LD lines and D clocks earlier, with that
frame's W and H.

Output pixels
-------------

Output pixel ``(X, Y)`` of an output frame is lane ``X mod PPC`` of beat
``X / PPC`` of active output line ``Y``. For each channel it is either the
bilinear blend of four source pixels of the same input frame or the fill
colour of the frame. The frame's settings (enable, commit mode, fill) are CTRL
and FILL as written by the end of the clock before ``V``, that is without a
write whose access phase is in ``V``.

When the frame is disabled, the source position of every pixel and channel is
``(X, Y)`` and every pixel with ``X < W`` equals its input pixel.

Source positions
~~~~~~~~~~~~~~~~

All values below are integers. ``>>`` is an arithmetic shift right (floor
division by a power of two), ``clamp(x, lo, hi)`` is ``min(max(x, lo), hi)``
and ``sat(x, n)`` clamps ``x`` to an ``n``-bit two's complement range.

A source position is held as ``(su, sv)`` in 1/32 pixel, so the column is
``su >> 5`` and the horizontal weight ``su & 31``. In a disabled frame
``su = 32 X`` and ``sv = 32 Y``.

In an enabled frame, band ``j = Y >> 5`` uses vertex rows ``j`` and ``j + 1``,
and cell ``i = X >> 5`` uses vertex columns ``i`` and ``i + 1``. Vertex
``(i, j, c)`` has the transformed position ``(TU, TV)`` and validity of the
vertex transform below, computed with the pose of row ``j``.

1. Vertical interpolation, with ``y = Y & 31``:
   ``CU(i) = (32 - y) TU(i, j, c) + y TU(i, j + 1, c)``, the same for ``CV``
   from ``TV``.
   A column is valid when both vertices are.
2. Horizontal interpolation, with ``x = X & 31``:
   ``PU = (32 - x) CU(i) + x CU(i + 1)``, the same for ``PV``.
3. Rounding: ``su = (PU + 2^12) >> 13`` and ``sv = (PV + 2^12) >> 13``.

Every step is exact up to the final rounding. Vertex ``i`` is at most C - 1
for every beat of the line, because PPC divides 32.

Vertex transform
~~~~~~~~~~~~~~~~

The vertex table holds, for vertex column ``i`` (0 to VCM - 1), vertex row
``j`` (0 to VRM - 1) and channel ``c``, entry
``e = 3 (j * VCM + i) + c``, with the lens offsets ``DU`` (bits 15:0) and
``DV`` (bits 31:16) in 16-bit two's complement with 4 fraction bits. The pose
is the nine coefficients of POSE0 to POSE8, each a 20-bit two's complement
integer: ``H00, H01, H10, H11, H22`` (POSE0, 1, 3, 4, 8) with 18 fraction
bits, ``H02, H12`` (POSE2, 5) with 6 fraction bits and ``H20, H21`` (POSE6,
7) with 30 fraction bits.

1. Position in 1/16 pixel: ``PX = 512 i + DU``, ``PY = 512 j + DV``.
2. Homogeneous sums, exact:
   ``NU = H00 PX + H01 PY + H02 * 2^16`` and
   ``NV = H10 PX + H11 PY + H12 * 2^16``
   (value times ``2^22``), ``NW = H20 PX + H21 PY + H22 * 2^16`` (value times
   ``2^34``).
3. Domain: the vertex is valid when ``2^33 <= NW < 2^35``, that is the
   denominator is in ``[1/2, 2)``. An invalid vertex sets POSE, and its cells
   give fill (below).
4. Mantissa: when ``NW >= 2^34``, ``s = 0`` and ``M = NW >> 10``, otherwise
   ``s = 1`` and ``M = NW >> 9``. ``M`` is in ``[2^24, 2^25)``.
5. Seed: ``X0 = floor((2^24 + d) / (2 d))`` with ``d = 129 + 2 ((M >> 18) & 63)``,
   the reciprocal of the midpoint of the seed interval with 16 fraction
   bits (65028 for index 0, 32897 for index 63).
6. First Newton step: ``E1 = 2^41 - M X0``,
   ``X1 = (X0 (E1 >> 16)) >> 16``.
7. Second Newton step: ``E2 = 2^49 - M X1``,
   ``Yr = (X1 (E2 >> 20)) >> 26``, the reciprocal of ``M / 2^24`` with 26
   fraction bits.
8. Quotients: ``QU = (NU >> 12) Yr`` and
   ``TU = sat(((QU << s) + 2^27) >> 28, 24)``, the same for ``TV`` from
   ``NV``. ``TU`` and ``TV`` carry 8 fraction bits.

With the identity pose and zero offsets, ``TU = 8192 i`` and ``TV = 8192 j``
exactly, and integer or 1/64 pixel translations are exact as well.

Coordinate accuracy
~~~~~~~~~~~~~~~~~~~

The reference evaluates, in double precision and from the same stored offsets
and coefficients, the exact homography at every vertex and then the same
bilinear interpolation. The difference of ``su / 32`` and ``sv / 32`` from
the reference is bounded as follows, for a vertex of magnitude ``|u|``.

.. list-table::
   :header-rows: 1

   * - source
     - bound in pixels
   * - ``NU >> 12`` truncation, divided by a denominator of at least 1/2
     - ``2^-9`` = 0.00195
   * - mantissa truncation, relative
     - ``2^-24``
   * - seed, relative: half a seed interval plus the seed rounding
     - ``2^-7 + 2^-16``
   * - after step 6, relative: the square of the seed error plus
       truncations of ``2^-24`` and ``2^-23``
     - ``6.2e-5``
   * - after step 7, relative: the square of the above plus ``2^-28`` and
       ``2^-25``
     - ``4.3e-8``
   * - reciprocal of the denominator, relative, all terms
     - ``1.1e-7``, times ``|u|``
   * - rounding of ``TU`` and ``TV``
     - ``2^-9`` = 0.00195
   * - vertex total
     - ``0.0039 + 1.1e-7 |u|``
   * - vertical and horizontal interpolation
     - exact, a convex combination of vertex errors
   * - final rounding to 1/32
     - ``2^-6`` = 0.0156

A vertex below the saturation limit (``|u| < 32768``) is within 0.0075 pixel,
so every source coordinate is within 0.0231 pixel of the reference, under the
required 1/16. Within the geometry limits a blended pixel takes no weight from
a saturated vertex, because a vertex beyond ``2^15`` pixels next to one inside
the frame breaks the step limits. A test measures the largest error over the
generated set.

Classification and taps
~~~~~~~~~~~~~~~~~~~~~~~

Each pixel and channel with source position ``(su, sv)`` in active line
``Y`` is classified by the first rule that applies.

.. list-table::
   :header-rows: 1

   * - order
     - condition
     - result
   * - 1
     - a vertex of its cell (``(i, j)``, ``(i + 1, j)``, ``(i, j + 1)``,
       ``(i + 1, j + 1)``) is invalid
     - fill
   * - 2
     - ``X >= W``
     - fill
   * - 3
     - ``su < 0``, ``su >= 32 W``, ``sv < 0`` or ``sv >= 32 H``
     - fill
   * - 4
     - ``r0 = sv >> 5`` is below ``Y - R`` or above ``Y + R``
     - fill, RANGE
   * - 5
     - a tap lies outside the group window (see Group window)
     - fill, WINDOW
   * - 6
     - a tap word is not present in time
     - fill, LATE
   * - 7
     - otherwise
     - blend

The taps of a blended pixel are columns ``c0 = su >> 5`` and
``c1 = min(c0 + 1, W - 1)`` and rows ``r0 = sv >> 5`` and
``r1 = min(r0 + 1, H - 1)``, so a tap one past the last column or row repeats
the edge pixel. With ``S(r, c)`` the channel value of the input frame's active
line ``r`` at column ``c``, ``fx = su & 31`` and ``fy = sv & 31``:

``T = S(r0, c0) (32 - fx) + S(r0, c1) fx``

``B = S(r1, c0) (32 - fx) + S(r1, c1) fx``

``out = (T (32 - fy) + B fy + 512) >> 10``

``out`` is at most 255. A filled channel shows the channel of FILL. With zero
fractions the output equals ``S(r0, c0)``.

Group window
~~~~~~~~~~~~

Each beat of a line and each channel has a window of three rows ``a`` to
``a + 2`` and two 16-pixel words, columns ``16 w0`` to ``16 w0 + 31``. The
window is found from every lane of the beat whose class is not 1 (invalid
vertex), using taps clamped to the frame and to the reach:

- ``c = clamp(su >> 5, 0, W - 1)``, ``c' = min(c + 1, W - 1)``;
- ``r = clamp(sv >> 5, max(0, Y - R), min(H - 1, Y + R))``,
  ``r' = min(r + 1, H - 1)``.

For a blended lane these are its taps. With ``cmin`` the smallest ``c``,
``rmin`` the smallest ``r`` and ``rmax`` the largest ``r'`` of the beat,
``w0 = cmin >> 4``, and ``a`` is updated beat by beat:

- at the first beat of the line with such a lane, ``a = rmin``;
- else when ``rmin < a``, ``a = rmin``;
- else when ``rmax > a + 2``, ``a = rmax - 2``;
- else ``a`` is kept;

and in every case ``a`` is then clamped to ``Y - R`` to ``Y + R - 1``. A beat
without such a lane keeps the window. A blended lane whose ``r0`` or ``r1``
is outside ``a`` to ``a + 2``, or whose ``c1`` is above ``16 w0 + 31``, is
filled and sets WINDOW. Within the geometry limits this never happens.

Geometry limits
~~~~~~~~~~~~~~~

Within these limits no pixel sets RANGE, WINDOW or LATE, and the output of
every frame that keeps the timing rules is bit-exact to this specification.
They hold for every channel, every active line and every pair of neighbouring
positions ``X`` and ``X + 1`` below ``BEATS * PPC``.

.. list-table::
   :header-rows: 1

   * - limit
     - value
   * - horizontal source step ``su(X + 1) - su(X)``
     - 0 to 48 (0 to 3/2 pixel)
   * - vertical source step ``sv(X + 1) - sv(X)``
     - -2 to 2 (-1/16 to 1/16 pixel)
   * - rows of every position inside the frame
     - ``r0`` within ``Y - R`` to ``Y + R``
   * - vertex denominators
     - every vertex of the frame valid

Outside the limits the engine never hangs, loses timing or drops an input
pixel. The pixels of a line that sets LATE are not specified, and the next
frame within the limits is exact. Whether LATE is set depends on the ring
arbitration and is not predicted by the model.

Registers
---------

APB addresses are byte offsets and bits 1:0 of PADDR are ignored. An access
to an offset not listed, a write to a read-only register and a refused vertex
table access end with PSLVERR high, change nothing and read as zero. Reserved
bits read as zero and ignore writes. A write takes effect at the edge that
ends its access phase, and a read returns the register value of its access
phase. A MESH_DATA read takes exactly one wait state, and every other access
completes without wait states.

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
     - 0x47465250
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
     - RING_LINES
     - 15:8
     - RO
     - build
     - Lines of the ring.
   * -
     -
     - REACH
     - 23:16
     - RO
     - build
     - R.
   * -
     -
     - LINE_DELAY
     - 31:24
     - RO
     - build
     - LD.
   * - 0x08
     - MAX_SIZE
     - WIDTH
     - 11:0
     - RO
     - build
     - ``max_width``.
   * -
     -
     - HEIGHT
     - 27:16
     - RO
     - build
     - ``max_height``.
   * - 0x0C
     - MESH_SIZE
     - COLUMNS
     - 7:0
     - RO
     - build
     - VCM.
   * -
     -
     - ROWS
     - 23:16
     - RO
     - build
     - VRM.
   * - 0x10
     - CTRL
     - ENABLE
     - 0
     - RW
     - 0
     - Mapping enable, taken at output VSYNC.
   * -
     -
     - BAND
     - 1
     - RW
     - 0
     - Commit mode, 0 frame, 1 band. Taken at output VSYNC.
   * - 0x14
     - FRAME_SIZE
     - WIDTH
     - 11:0
     - RW
     - ``max_width``
     - Frame width, clamped on write to 320 to ``max_width``. Taken at input
       VSYNC.
   * -
     -
     - HEIGHT
     - 27:16
     - RW
     - ``max_height``
     - Frame height, clamped on write to 1 to ``max_height``. Taken at input
       VSYNC.
   * - 0x18
     - FILL
     - COLOR
     - 23:0
     - RW
     - 0
     - Fill colour as a pixel. Taken at output VSYNC.
   * - 0x1C
     - COMMIT
     - COMMIT
     - 0
     - WO
     - 0
     - Writing one copies POSE0 to POSE8 into the committed pose in one
       clock. Reads as zero.
   * - 0x20 to 0x40
     - POSE0 to POSE8
     - COEF
     - 19:0
     - RW
     - identity
     - Pending coefficients ``H00, H01, H02, H10, H11, H12, H20, H21, H22`` at
       0x20 + 4 k. Bits 31:20 read as copies of bit 19. The reset value is
       0x40000 for POSE0, POSE4 and POSE8 and zero otherwise, for pending and
       committed alike.
   * - 0x44
     - MESH_ADDR
     - ADDR
     - 13:0
     - RW
     - 0
     - Vertex table entry of the next MESH_DATA access.
   * - 0x48
     - MESH_DATA
     - DU
     - 15:0
     - RW
     - none
     - Horizontal offset of entry MESH_ADDR. An accepted access increments
       MESH_ADDR.
   * -
     -
     - DV
     - 31:16
     - RW
     - none
     - Vertical offset of entry MESH_ADDR.
   * - 0x4C
     - STATUS
     - RANGE
     - 0
     - W1C
     - 0
     - A pixel was filled for reach.
   * -
     -
     - WINDOW
     - 1
     - W1C
     - 0
     - A tap was outside its group window.
   * -
     -
     - LATE
     - 2
     - W1C
     - 0
     - A window word was late.
   * -
     -
     - GEOMETRY
     - 3
     - W1C
     - 0
     - An input frame broke a timing rule.
   * -
     -
     - POSE
     - 4
     - W1C
     - 0
     - A vertex denominator was outside ``[1/2, 2)``.
   * -
     -
     - OUT_FRAME
     - 5
     - W1C
     - 0
     - Set at every output VSYNC.
   * -
     -
     - IN_FRAME
     - 6
     - W1C
     - 0
     - Set at every input VSYNC rising edge.
   * -
     -
     - ACTIVE
     - 8
     - RO
     - 0
     - ENABLE of the current output frame.
   * -
     -
     - ACTIVE_BAND
     - 9
     - RO
     - 0
     - BAND of the current output frame.
   * - 0x50
     - IRQ_EN
     - IRQ_EN
     - 6:0
     - RW
     - 0
     - Interrupt enable of STATUS bits 6:0.
   * - 0x54
     - OUT_FRAMES
     - COUNT
     - 31:0
     - RO
     - 0
     - Output VSYNCs. Wraps.
   * - 0x58
     - OUT_LINE
     - LINE
     - 11:0
     - RO
     - 0
     - Active output lines started since the last output VSYNC.
   * - 0x5C
     - RANGE_COUNT
     - COUNT
     - 31:0
     - RW
     - 0
     - Pixels with at least one channel filled for reach. Saturates at
       0xFFFFFFFF. Any write clears it.

The pose in the table is the pending set. The committed set is not readable.
STATUS event bits are set in the clock after the event and cleared by writing
one. ``irq_o`` in clock ``t + 1`` is the OR of STATUS bits 6:0 masked by
IRQ_EN, both as in clock ``t``.

.. list-table:: When events are set
   :header-rows: 1

   * - event
     - STATUS shows it from
   * - RANGE and its count, pixel at the output in clock ``p``
     - ``p - 20``
   * - WINDOW and LATE, pixel at the output in clock ``p``
     - ``p - 4``
   * - OUT_FRAME, OUT_FRAMES, OUT_LINE cleared, ACTIVE and ACTIVE_BAND of
       the new frame
     - ``V + 1``
   * - OUT_LINE increment, active output line ``n``
     - ``O(n) + 1``
   * - IN_FRAME, ``vid_vsync_i`` rising in clock ``t``
     - ``t + 2``
   * - POSE, vertex row started in ``T``
     - no later than ``T + 3 C + 33``
   * - GEOMETRY, input frame ``f``
     - no later than the output VSYNC after output frame ``f``

APB
~~~

The APB port follows the AMBA APB protocol without PPROT and PSTRB, with the
request and response fields of the codec.

.. list-table:: ``gfbc_reproject_apb_req_t`` and ``gfbc_reproject_apb_rsp_t``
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

PADDR, PWRITE and PWDATA must hold from the setup phase into the access
phase. PRDATA and PSLVERR are zero outside an access phase and while PREADY
is low.

Vertex table access
~~~~~~~~~~~~~~~~~~~

The vertex table holds ENTRIES 32-bit entries in SRAM. It is never cleared,
by reset or otherwise, and its contents after power-up are unknown. A
MESH_DATA access is accepted when ENABLE is 0 both in CTRL and in the current
output frame (STATUS.ACTIVE) and MESH_ADDR is below ENTRIES, all as they are
in the setup phase of the transfer. Otherwise it is refused with PSLVERR,
MESH_ADDR is unchanged and the table is unchanged. An accepted write stores
PWDATA at MESH_ADDR, an accepted read returns the entry, and both leave
MESH_ADDR one higher. A MESH_DATA read, accepted or refused, takes exactly one
wait state: PREADY is low in the first clock of its access phase, and PRDATA
or PSLVERR comes with PREADY high in the second. MESH_ADDR moves at the edge
that ends the second clock. A MESH_DATA write has no wait state. Software therefore writes CTRL.ENABLE to 0, waits for
STATUS.ACTIVE to clear at the next output VSYNC, and then loads the table.

Pose commit modes
-----------------

The host writes the nine pending coefficients and then COMMIT, which copies
all nine into the committed set at the edge that ends its access phase. A
pose being rewritten is therefore never used half old and half new.

In frame mode every vertex row of an output frame uses the committed set as
it is in clock ``V``. In band mode each vertex row uses the committed set as
it is in the clock in which its transform starts. A COMMIT whose access phase
is in that clock is not used by the row, and the first row that starts later
uses it. Vertex rows are transformed only in enabled frames, at these clocks:

.. list-table:: Transform starts
   :header-rows: 1

   * - vertex row
     - start clock
   * - 0
     - ``V + 1``
   * - 1
     - ``V + 1 + 3 C``
   * - ``j + 1``, ``1 <= j <= ceil(H / 32) - 1``
     - ``O(n) + 1``, output line ``n`` being active line ``32 j - 1``

Band ``j`` (active lines ``32 j`` to ``32 j + 31``) is drawn from rows ``j``
and ``j + 1``. A pose committed during scanout in band mode therefore applies
from the first band whose lower row starts after the commit, and that band
interpolates between the two poses.

Meeting requests
----------------

.. list-table::
   :header-rows: 1

   * - case
     - outcome
   * - COMMIT in the clock of a transform start, band mode
     - not used by that row, used by the next row that starts
   * - COMMIT in clock ``V``, frame mode
     - not used by the frame, used by the next frame
   * - COMMIT in clock ``V``, band mode
     - used by row 0, which starts in ``V + 1``
   * - POSE write in the clock of a transform start or of ``V``
     - changes only the pending set
   * - CTRL or FILL write in clock ``V``
     - not taken at that ``V``, taken at the next one
   * - ENABLE or BAND change
     - takes effect for the whole frame from the next ``V``, so the panel
       never sees a change inside a frame
   * - vertex table access with its setup phase in clock ``V`` that clears
       the active enable
     - refused, because the enable of clock ``V`` is still set
   * - FRAME_SIZE write with its access phase in the clock in which
       ``vid_vsync_i`` rises at the pins, or earlier
     - used by that input frame
   * - FRAME_SIZE write one clock later
     - used from the next input frame
   * - input VSYNC and output VSYNC in one clock
     - independent
   * - STATUS clear in the clock of an event of the same bit
     - the bit stays set
   * - RANGE_COUNT write in a clock with pixels filled for reach
     - the count becomes the pixels of that clock
   * - counter or STATUS read in the clock of a change
     - the value before the change
   * - IRQ_EN write
     - ``irq_o`` follows from the second clock after the access phase

Reset
-----

A reset abandons every line, frame and transform in progress and returns
every register and counter to its reset value, so the engine is disabled, in
frame mode, with the identity pose pending and committed and the maximum
frame size. The vertex table, the line ring and the transformed vertex rows
keep their contents. Software need not reload the vertex table after a
reset, but it must enable the engine again.

.. list-table:: Ports in and after reset
   :header-rows: 1

   * - port
     - in reset
     - from the first clock after reset
   * - video in
     - ignored
     - a line starts at HSYNC high and a frame at VSYNC high, the value before
       the first clock counting as low. Output starts with the first frame
       that starts after reset.
   * - video out
     - DE, HSYNC, VSYNC and pixels low from the clock in which ``rst_ni``
       falls
     - idle until the first input frame after reset has been delayed by LD
       lines and D clocks
   * - APB
     - PREADY low from the clock in which ``rst_ni`` falls, so no transfer
       completes and no register changes
     - a transfer whose setup phase is in the first clock after reset
       completes without wait states, except for the one wait state of a
       MESH_DATA read. A transfer whose setup phase was in reset completes
       one clock after its first access phase outside reset, and a MESH_DATA
       read two clocks after it. A transfer set up before the clock in which
       ``rst_ni`` falls and not completed before it is abandoned by the reset
       and completed as one whose setup phase was in reset. It is decided on
       the register values after reset, so a MESH_DATA access is accepted and
       uses entry 0.
   * - interrupt
     - low from the clock in which ``rst_ni`` falls
     - follows STATUS and IRQ_EN

No port accepts a transfer while the logic behind it is in reset.

Schedule proofs
---------------

This section shows that within the timing rules and the geometry limits every
ring read meets its deadline, no write is forced, every read sees the written
row and every vertex row is ready in time. The fetch design is that of the
units document: per channel and bank a slot of one row and two words, updated
by refills (two reads, when the window needs a row its bank does not hold),
advances (one read per valid slot when ``w0`` grows by one) and the initial
load of the three window rows at the first beat of a line. The updates of
the beat whose coordinates reach the fetcher in clock ``t`` are applied in
``t + 15``. Each bank issues its reads in order, one a clock, from ``t + 5``
and before ``t + 14``, while fewer than 4 reads wait for their slot.

The proof is given at PPC 4. At PPC 2 every rate below is half or less.

Window motion
~~~~~~~~~~~~~

Let ``m(g)`` and ``M(g)`` be the smallest and largest clamped vertical
position (``sv`` clamped as ``r`` is, divided by 32) over the lanes of beat
``g``. Clamping keeps the limits, so ``M(g) - m(g) <= 3/16`` and both move by
at most 1/4 from one beat to the next. The window moves up to ``floor(m)``
when ``m < a`` and down to ``floor(M) - 1`` when ``M >= a + 2``.

A refill of a bank loads row ``x`` when ``x`` enters the window. When the
window moved up, ``x = a`` and ``x <= m < x + 1``. The next refill of that
bank needs ``x + 4`` in the window (``M >= x + 3``, so ``m`` rises by more
than ``2 - 3/16``) or ``x - 4`` (``m`` falls by more than 3), at least 8
beats later at 1/4 a beat. When the window moved down, ``x = a + 2`` and
``x - 1 <= M < x``, and the next refill is again at least 8 beats later by
the same count. At the first beat of a line the bottom window row can be
refilled after 5 beats (``m`` falls by just over one row), and the spare bank
is loaded for the first time at any beat. So in ``n`` consecutive beats a
bank has at most ``F(n)`` refills, with ``F(n) = 1`` for ``n <= 5`` and
``2 + floor((n - 6) / 8)`` above.

The leftmost clamped column grows by at most 6 a beat, so ``w0`` grows at most
``A(n) = ceil(3 n / 8)`` times in ``n`` beats, and never in two consecutive
beats.

Bank budget
~~~~~~~~~~~

In any 16 clocks of a line, leaving out the initial load, a bank serves at
most 6 advance reads (0.375 a clock), 2 refills
of 2 reads (0.25, which covers a reversal of ``v`` at a cell boundary) and 4
writes of the input line (0.25), at most 14 clocks or 0.875.

Read deadlines
~~~~~~~~~~~~~~

Let ``N(s)`` be the largest number of updates of one bank applied in
``s + 1`` consecutive clocks. A beat updates a bank at most twice, so
``N(0) = 2``, and ``N(s) <= A(s + 1) + 2 F(s + 1)``, which gives 3, 4, 4, 4,
7, 7, 7 for ``s = 1`` to 7 and at most ``5 (s + 1) / 8 + 3.5`` above. In every
case ``N(s) <= s + 2``.

Update ``k`` of a bank, seen in clock ``t_k`` and applied in ``a_k =
t_k + 15``, is issued in ``s_k = max(t_k + 5, a_(k-4) + 1, s_(k-1) + 1)``
while no write is forced. Unrolled, ``s_k`` is the largest of
``t_(k-j) + 5 + j`` and ``a_(k-j-4) + 1 + j`` over ``j >= 0``. The first term
is at most ``a_k - 2`` because ``j + 1`` updates span at least ``j - 1``
clocks, more than the ``j - 8`` it needs. The second is at most ``a_k - 2`` because ``j + 5`` updates span at
least ``j + 3`` clocks, which is ``N(s) <= s + 2``. So every read is issued
by ``t + 13``, its data is registered at the fetch input in ``t + 14`` and
it is applied in ``t + 15``.

Write buffer
~~~~~~~~~~~~

A read issued in ``[t, t + T)`` belongs to an update applied between ``t + 2``
and ``t + T - 2``, or to one of the 4 that may wait in the queue, so a bank
serves at most ``N(T - 4) + 4`` reads in ``T`` clocks. A channel receives at
most ``ceil(T / 4)`` words in ``T`` clocks, all for the bank of the input
line, and writes them in the clocks without a read. The largest of
``ceil(T / 4) - T + min(T, N(T - 4) + 4)`` over all ``T`` is 4, so the buffer
holds at most 4 words and one arriving. The forced write at 7 never happens
within the limits, and 8 entries leave margin. In 32 clocks a bank serves at
most 23 reads, so the buffer drains within 32 clocks of the last word of a
line, before the first word of the next line (``HBlankMin``).

Read after write
~~~~~~~~~~~~~~~~

Output line ``n`` (active line ``Y``) reads rows ``Y - R`` to ``Y + R + 1``.
The youngest, input line ``n + LD - 1``, has its last DE clock at
``I(n + LD) - 3`` at the latest (G5), its last word in the write buffer from
``I(n + LD) - 1`` and written by ``I(n + LD) + 30``. The first read of line
``Y`` is issued at ``O(n) + ds(n) - 16 >= I(n + LD) + 49``. The oldest row,
``Y - R``, is overwritten by the active line whose ring count is
``ring_lines`` higher, which is input line ``n + LD + 2`` or later. Its first
word is written at ``I(n + LD + 2) + 5 = O(n + 2) - 59`` or later, which is
after ``O(n + 1)`` by G4, while the last read of line ``Y`` is issued before
``O(n + 1)``. The window is clamped to the reach but not to the frame, so near
the bottom of a frame rows ``H`` and ``H + 1`` can be window rows. They may
hold the next frame's lines or words not yet written, and they are never
blended, because every tap row is at most ``H - 1``.

Vertex rows
~~~~~~~~~~~

A vertex row started in ``T`` is readable from ``T + 3 C + 33``. The line
setup of active line ``Y`` reads it in ``O(n) + ds(n) - 42``. For row
``j + 1``, started at ``O(n) + 1`` with ``n`` the active line ``32 j - 1``,
G6 gives ``O(n + 1) + ds(n + 1) - O(n) >= ds(n) + BEATS + 32``, so the row is
ready when ``BEATS - 3 C >= 43``, which holds for every width
from 320 (the least is 45, at ``W = 321`` and PPC 4). Rows 0 and 1 are ready
at ``V + 6 C + 34``, and G8 puts the line setup of line 0 at
``V + 6 C + 38`` or later.

Minimum blanking
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - minimum
     - value
     - what it covers
   * - front porch (G5)
     - 2 clocks
     - the replayed DE and HSYNC end inside the output line
   * - horizontal blanking (G6)
     - 32 clocks
     - line setup (16), drain of the fetch queues before the next line's
       first beat reaches the fetcher, a vertex row within one line
   * - line length (G4)
     - 64 clocks
     - the oldest ring row outlives the last read of the line
   * - vertical blanking (G8)
     - ``6 C + 80`` clocks
     - vertex rows 0 and 1, transform latency, line setup and lookahead
       (446 clocks at width 1920, 566 at 2560)
