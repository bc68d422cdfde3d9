Palette engine
==============

``gfbc_palette`` computes the palette mode of every block as the specification
defines it under Encoding: initialization, ``lloyd_iters`` Lloyd stages and the
final stage with its reorder. It is a fixed pipeline with an initiation interval
of 2 clocks. It has no stall and no handshake, and a block that enters is always
completed unless a reset intervenes.

A block enters as one 16-pixel record, but only the initialization sees all 16
pixels at once. Everything after it handles a block as two beats of eight
points, the top row (pixels 0 to 7) followed one clock later by the bottom row
(pixels 8 to 15). Each Lloyd stage and the final stage therefore compare eight
points a clock against all four centroids, 32 distances a clock.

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
   * - ``block_valid_i``
     - in
     - 1
     - one-clock pulse per block, at least 2 clocks apart
   * - ``block_i``
     - in
     - ``block_t``
     - 16 pixels and the word address, sampled with ``block_valid_i`` only
   * - ``tap_valid_o``
     - out
     - 1
     - the block is on ``tap_o`` in this clock
   * - ``tap_o``
     - out
     - ``block_t``
     - the input block unchanged, for the predictive path
   * - ``result_valid_o``
     - out
     - 1
     - the result is on ``result_o`` in this clock
   * - ``result_o``
     - out
     - ``palette_result_t``
     - reordered entries, indices of pixels 1 to 15, palette error and address

With ``block_valid_i`` in clock 0, ``result_valid_o`` is high in clock
``14 + 13 * lloyd_iters`` and ``tap_valid_o`` exactly ``PredictLatency`` (14)
clocks earlier. The outputs carry valid data only in the clock of their valid
pulse.

.. list-table:: Latency
   :header-rows: 1

   * - ``lloyd_iters``
     - result
     - tap
   * - 1
     - 27
     - 17
   * - 2
     - 40
     - 30
   * - 3
     - 53
     - 43
   * - 4
     - 66
     - 56

A reset drops every block in flight. No valid pulse leaves the engine for a
block that entered before the reset.

Pipeline
--------

.. list-table:: Stages, counted from the clock of ``block_valid_i``
   :header-rows: 1

   * - stage
     - module
     - clocks
     - first beat enters in clock
   * - initialization
     - ``gfbc_palette_init``
     - 5
     - 0 (whole block)
   * - Lloyd stage ``s`` (0 to ``lloyd_iters - 1``)
     - ``gfbc_lloyd_stage``
     - 13
     - ``5 + 13 s``
   * - final stage
     - ``gfbc_palette_final``
     - 9
     - ``5 + 13 * lloyd_iters``

The stage latencies follow from two parameters of ``gfbc_palette``: the
latency of ``gfbc_nearest_centroid`` (6 clocks) and the divide steps per clock
(3). A Lloyd stage takes the nearest-centroid latency plus 3 clocks plus 12
divided by the steps per clock, and the final stage the nearest-centroid
latency plus 3. The alignment of the stages, the tap and the result is derived
from them.

The points travel in one delay line in ``gfbc_palette``, eight points per
position. The first beat of a block is at position ``p`` in clock ``p``, and
the second beat one position behind it. Every position loads in every clock.
The bottom row waits one clock in a register of its own, and position 1 takes
it in the clock after ``block_valid_i``, selected by a registered copy of
``block_valid_i``. The initialization reads the whole block again in clock 2,
from positions 1 (second beat) and 2 (first beat). A Lloyd stage reads its
points at two positions, at its entry for the assignment and six positions
later for the cluster sums. The tap is formed from two adjacent positions,
the second beat at position ``L - 11`` and the first at ``L - 10``, where
``L`` is the latency, so it needs no register of its own.

A value that changes only once per block, such as the word address or the
centroids that a stage needs again after its beats have passed, is carried by
``gfbc_block_relay``. Its first copy follows the input in every clock and
holds the value in the clock after the load. Copy ``k`` loads ``2 k - 1``
clocks after the value from copy ``k - 1``. Because blocks are at least 2
clocks apart, copy ``k`` holds the value in clocks ``2 k`` and ``2 k + 1``
after the load. The word address moves through such a relay with one copy for
every two positions of the delay line, and slot ``m`` holds it while the first
beat is at position ``2 m`` or ``2 m + 1``.

Centroids pass from stage to stage in registers that load once per block and
hold until the next block, so a stage sees its input centroids for the clocks
of both beats.

Load enables
~~~~~~~~~~~~

A register loads in every clock unless it must hold a value for longer than
one clock, because an enable or select that reaches hundreds of flops is
buffered into long chains after placement. Registers in the pipeline are read
only in the clock after they are loaded, and the outputs carry data only with
their valid pulse, so most data registers have no enable and no reset. The
valid and last markers are reset and travel beside the data.

A register that holds a value, or that selects between two sources, takes its
enable or select from a flop with no logic after it. That flop is loaded one
clock ahead, and it is replicated so that no copy drives more than 48 flops.
Every copy, or chain of strobes, carries the ``keep`` attribute so that
synthesis does not merge identical flops. An assertion checks that the copies
agree.

.. list-table:: Registers with an enable or select (default build)
   :header-rows: 1

   * - register
     - bits
     - enable or select
     - copies
   * - delay line, position 1
     - 192
     - registered ``block_valid_i``
     - 4, one for every two points
   * - initialization centroids
     - 144
     - registered initialization valid
     - 4, one for every centroid
   * - relay copies 1 and up
     - width of the value
     - load strobe chain
     - one chain for every 48 bits
   * - dividends and divisors
     - 212
     - registered empty flag
     - 1 for every centroid (53 bits)
   * - divider quotients
     - 144
     - registered valid of the last divide clock
     - 4, one for every centroid
   * - result entries
     - 96
     - registered entry select
     - 1 for every entry (24 bits)

Initialization
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - clock
     - step
   * - 0
     - minimum and maximum trees per channel, first two levels (16 to 4
       pixels)
   * - 1
     - last two tree levels
   * - 2
     - channel ranges, widest channel, low and high candidates of every
       channel
   * - 3
     - low and high points of the widest channel, blends ``2 L + U`` and
       ``L + 2 U``
   * - 4
     - the four centroids in 8.4

The trees carry the value of their channel and the index of its pixel, not
the whole pixel. The right candidate replaces the left one only when it is
strictly beyond it, so the lowest index wins among equal values. In clock 2
the low and high pixels of every channel are selected by index from the block
in the delay line while the widest channel is found, and in clock 3 the
widest channel picks one pair of them. The pixel indices and the widest
channel are registered once for each channel of the selected pixels, so each
register drives a third of the selects. The thirds are computed as
``floor(x * 21846 / 65536)`` with ``x = 16 (2 L + U) + 1`` or
``16 (L + 2 U) + 1``. The reciprocal is a third rounded up, and the product
gives ``floor(x / 3)`` exactly for every ``x`` up to 12241, which covers every
pair of 8-bit values. The blends are registered in clock 3 and multiplied in
clock 4.

Lloyd stage
~~~~~~~~~~~

``gfbc_lloyd_stage`` has no logic of its own. It contains three sub-modules:
``gfbc_nearest_centroid`` for the assignment (clocks ``b`` to ``b + 5`` below),
``gfbc_cluster_update`` for the cluster sums, the counts, the dividends and the
relay of the input centroids (clocks ``b + 6`` to 8), and
``gfbc_centroid_divider`` for the division (clocks 9 to 12).

Clocks are counted from the entry of the first beat. Steps that work on each
beat run in clock ``b`` and ``b + 1`` for the two beats.

.. list-table::
   :header-rows: 1

   * - clock
     - step
   * - ``b``
     - points and centroid copies registered
   * - ``b + 1``
     - absolute channel differences ``|16 p - c|``, 96 per beat
   * - ``b + 2``
     - parts of the squares, 96 per beat
   * - ``b + 3``
     - squared distances, 32 per beat
   * - ``b + 4``
     - compare tree, first level
   * - ``b + 5``
     - compare tree, second level
   * - ``b + 6``
     - index of every point, cluster sums and counts of the beat
   * - 8
     - sums and counts of the two beats added, dividends formed
   * - 9 to 12
     - division, three quotient bits per clock
   * - 13
     - new centroids enter the next stage with its first beat

A stage accepts the first beat of the next block two clocks after the previous
one. The next block's assignment (clocks 0 to 5) therefore runs while the block
before it is accumulated and divided (clocks 6 to 12), and up to seven blocks
are in one stage at a time. The input centroids pass through a relay inside the
stage to be at hand for an empty cluster in clock 8.

The sums and counts of each beat are balanced trees of three adder levels over
the eight points. They pass through two result registers in turn, so in clock
8 one holds the first beat and the other the second, and both are added.

A cluster is empty when no index of either beat matches it. This test is
taken from the index matches and not from the summed count. The flag is
registered in clock 7 from the second beat's matches and the first beat's
registered matches, so the select of the dividend in clock 8 is a flop.

Final stage
~~~~~~~~~~~

``gfbc_palette_final`` has no logic of its own either. It contains
``gfbc_palette_result`` and ``gfbc_nearest_centroid``. ``gfbc_palette_result``
rounds the centroids into the palette, which it passes to the search, and takes
back the index and distance of every point for the error, the reorder and the
result register. It also holds the palette and address relays.

.. list-table::
   :header-rows: 1

   * - clock
     - step
   * - ``b``
     - palette entries ``(c + 8) >> 4``, registered with the points
   * - ``b + 1``
     - absolute channel differences ``|p - P|``
   * - ``b + 2``
     - parts of the squares
   * - ``b + 3``
     - squared distances
   * - ``b + 4``
     - compare tree, first level
   * - ``b + 5``
     - compare tree, second level
   * - 6
     - index and distance of every point of the first beat, errors of the two
       halves of the first beat
   * - 7
     - entry of pixel 0 known, indices of both beats remapped, entry selects,
       errors of the two halves of the second beat, error of the first beat
   * - 8
     - entries swapped, block error, result register loaded
   * - 9
     - ``result_valid_o``

The indices of the first beat wait one clock, so both beats are remapped in
clock 7 with the entry of pixel 0 as the anchor. The entry selects are
registered in clock 7, and the result register picks the entries from the
palette relay with them in clock 8. The address comes from a relay of its own,
loaded with the first beat.

The swap of entry 0 with entry ``a`` and the remap of the indices use the same
function, which exchanges 0 and ``a`` and leaves other values alone. Pixel 0
always maps to entry 0 after it and has no index field.

Arithmetic widths
-----------------

All arithmetic is unsigned. Differences are formed as absolute values, since
only their squares are used.

.. list-table::
   :header-rows: 1

   * - quantity
     - bits
     - largest value
   * - centroid channel, 8.4
     - 12
     - 4080
   * - Lloyd difference ``|16 p - c|``
     - 12
     - 4080
   * - square parts ``{sq(h), sq(l)}`` and ``h l`` of a Lloyd difference
     - 24, 12
     - 16259328, 3906
   * - Lloyd distance
     - 26
     - 3 x 4080\ :sup:`2`
   * - cluster sum of one beat
     - 11
     - 8 x 255
   * - cluster sum ``S`` of the block
     - 12
     - 4080
   * - cluster count of one beat, of the block
     - 4, 5
     - 8, 16
   * - dividend ``16 S + floor(n / 2)``
     - 16
     - 65288
   * - quotient, new centroid channel
     - 12
     - 4080
   * - final difference ``|p - P|``
     - 8
     - 255
   * - final square parts ``{sq(h), sq(l)}`` and ``h l``
     - 16, 8
     - 57825, 225
   * - final distance
     - 18
     - 195075
   * - error of four points, of one beat, of the block
     - 20, 21, 22
     - 780300, 1560600, 3121200
   * - numerator and product of the thirds
     - 14, 28
     - 12241, 267416886

The dividend is the 16-bit sum of the block. Because ``floor(n / 2)`` is at
most 8, it fills the four fraction bits of ``16 S`` without a carry and is
concatenated, not added.

Divider
-------

``gfbc_centroid_divider`` divides the twelve dividends of a block by the four
counts in a pipeline of restoring division. The quotient is known to be below
4096, so the top four dividend bits start as the partial remainder, which is
then already smaller than the divisor. Each of the twelve steps shifts the next
dividend bit into the remainder, subtracts the divisor when the trial value is
not smaller, and shifts the quotient bit in from the right. A step is a 6-bit
compare and subtract. Three steps are done per clock, so the division takes 4
clocks. The registers between the clocks have no enable. The quotient register
holds the new centroids until the next block and loads under its own copies of
the last valid.

A cluster with no points is given its previous centroid as the dividend and 1
as the divisor. The divider then returns the previous centroid unchanged, and
no bypass around it is needed.

Compare tree
------------

``gfbc_nearest_centroid`` serves both the Lloyd stages (12-bit coordinates)
and the final stage (8-bit coordinates). For eight points it registers the
points and the centroids, then the absolute differences, then the sums of three
squares in two clocks, then the first level of the compare tree
(centroid 0 against 1 and 2 against 3), then the second level. At each node the
higher-index candidate wins only with a strictly smaller distance, which gives
the lowest index among equal distances.

The centroids are registered once for every group of two points, so one
register drives the differences of two points rather than eight. These copies
and the copies in the initialization carry the ``keep`` attribute so that
synthesis does not merge identical flops.

A level of the compare tree registers only the outcome of each compare, a
single bit, beside the distances it compared. The next clock selects the nearer
distance of each pair with the registered outcome before its own compare, and
the index and distance of the nearest centroid are selected from the
registered outcomes at the output. A compare therefore never drives a wide
select in the clock in which it is made.

The squared distances take two clocks in both uses. Every difference is split
into a high half ``h`` and a low half ``l`` of ``w`` bits each (6 in the Lloyd
stages, 4 in the final stage), and its square is
``{sq(h), sq(l)} + h l 2^(w + 1)``, where the braces concatenate. The first
clock registers the concatenation and the product ``h l`` of every channel,
and the second adds the six operands of a distance. A squarer, a sum
and a compare are never chained in one clock. The other long paths are the
eight-operand cluster sums and the three chained divide steps.

Layout units
------------

The Lloyd stage and the final stage are each far past the 40,000 cells at
which a unit is placed and routed alone, so layout covers them through their
sub-modules. Every register-to-register path of the two
stages lies inside one sub-module, except the paths from one sub-module into
the next. Each of those has only a register, or a register and a 2:1 select, on
one side of the port. The index and distance of the search are selected from
its last registers by ``second_pair_q``, and the palette leaves
``gfbc_palette_result`` through the rounding adders and ends at the first
registers of the search. The short side is taken to fit in the 3.75 ns that
the unit constraints give every port, so the run of the other side times the
whole path. No run checks the short side against that budget.

.. list-table:: Unit runs that cover the Lloyd stage and the final stage
   :header-rows: 1

   * - run
     - cells
     - covers
   * - ``gfbc_palette_result``
     - 2,979
     - rounding, relays, error, reorder and result of the final stage
   * - ``gfbc_cluster_update``
     - 8,704
     - cluster sums, counts, dividends and centroid relay of a Lloyd stage
   * - ``gfbc_centroid_divider``
     - 9,773
     - the divider of a Lloyd stage
   * - ``gfbc_nearest_centroid CoordWidth 8 Points 2 PointGroups 1``
     - 10,625
     - one group of the search of the final stage
   * - ``gfbc_nearest_centroid Points 2 PointGroups 1``
     - 22,599
     - one group of the search of a Lloyd stage

Only the search needs a reduced size. ``Points`` and ``PointGroups`` set the
number of points and of centroid copies, and every group of two points is the
same logic with its own copy of the centroids. One group therefore keeps the
logic depth of every path and the load of every centroid copy. The cluster
update, the divider and the result are run whole at the sizes of the stages,
with their relays at full width.

Origin of the method
--------------------

The structure follows Lloyd's algorithm as described in the reference papers,
with the number of iterations fixed and every iteration unrolled into its own
stage.

- "Design Trade-offs in Configurable FPGA Architectures for K-Means
  Clustering", section 3 (Parametrizable K-Means Architecture). The split into
  distance computation, distance comparison, point accumulation and division
  (sections 3.2 to 3.5), the dimension and centroid parallelism degrees
  (section 3.1), here both at their full values of three channels and four
  centroids, and accumulation at twice the input width (section 3.4) are taken
  from it. Section 3.3 notes that a comparator tree is the choice where speed
  matters, which is the choice made here. Its sequential divider (section 3.5)
  is replaced by the pipelined one above, because a block arrives every 2
  clocks.
- "K-means Parallelism on FPGA", chapter 3 (Methodology and Design). The
  overlap of the assignment of one group of points with the accumulation of
  the previous one in a single pipeline, and the tree-shaped comparator, are
  taken from it. Its points are read again from memory, while here the points
  of a block travel in a delay line.

Their floating-point arithmetic, memories, boards and tool flows are not used.
The initialization, the 8.4 centroids, the rounding of the mean and the
tie rules are the specification's own.
