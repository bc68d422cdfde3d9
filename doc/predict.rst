Predictive mode
===============

``gfbc_predict`` codes every block in the predictive mode of the interface
specification (section Encoding, Predictive mode) and computes its squared
error for the mode decision. It takes the block from the palette engine's tap
and returns the result exactly ``PredictLatency`` (14) clocks later, in the
clock in which the palette result of the same block appears. The unit is a
fixed-latency pipeline without stalls. A block may arrive every second clock
at most, and an assertion checks the spacing.

Each channel is coded by its own ``gfbc_predict_channel``, which holds the
step code, both reconstruction chains and the channel's share of the error.
The three channels share no logic, so the unit is three channel modules side
by side and one stage that adds their errors and gathers the codes into the
result. A channel module contains every logic path of the chain and can be
placed and routed on its own.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - type
     - description
   * - ``block_valid_i``
     - in
     - 1
     - block valid, one clock per block, at least 2 clocks apart
   * - ``block_i``
     - in
     - ``block_t``
     - the 16 source pixels, the address is not used
   * - ``result_valid_o``
     - out
     - 1
     - result valid, 14 clocks after ``block_valid_i``
   * - ``result_o``
     - out
     - ``predict_result_t``
     - base color, step codes, residual codes of pixels 1 to 15 and the
       predictive error

``gfbc_predict_channel`` has the ports below. Its ``Latency`` parameter must
equal ``PredictLatency - 1`` (13), and elaboration stops with an error
otherwise.

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - type
     - description
   * - ``rst_ni``
     - in
     - 1
     - the unit's staged reset, clears the valid bits only
   * - ``valid_i``
     - in
     - 1
     - block valid
   * - ``source_i``
     - in
     - ``channel_t [16]``
     - the 16 source values of the channel
   * - ``valid_o``
     - out
     - 1
     - outputs valid, ``Latency`` clocks after ``valid_i``
   * - ``base_o``
     - out
     - ``channel_t``
     - source value of pixel 0
   * - ``step_o``
     - out
     - 3
     - step code
   * - ``residual_o``
     - out
     - 2 x 15
     - residual codes of pixels 1 to 15
   * - ``error_o``
     - out
     - ``error_t``
     - sum of the 15 squared errors of the channel, at most ``15 * 255^2``

Pipeline
--------

Clock ``t`` is the clock in which ``block_valid_i`` is high. Each row of the
table gives the work done in one clock, which is registered at its end. Rows
``t`` to ``t + 12`` are in every channel module, and the squares and sums of
a pixel follow its step by one and two clocks.

.. list-table::
   :header-rows: 1

   * - clock
     - stage
     - work
   * - ``t``
     - input
     - source values registered
   * - ``t + 1``
     - step code
     - neighbour differences, threshold flags, step code
   * - ``t + 2``
     - first bounds
     - ``D`` and ``3 D``, bounds of pixels 1 and 8, pixel 0 as the prediction
       of both chains
   * - ``t + 3``
     - step 0
     - pixels 1 and 8, bounds of pixels 2 and 9
   * - ``t + 4``
     - step 1
     - pixels 2 and 9, squares of pixels 1 and 8
   * - ``t + 5`` to ``t + 9``
     - steps 2 to 6
     - pixels 3 to 7 and 10 to 14, squares and sums of the pixels before
   * - ``t + 10``
     - step 7
     - pixel 15, squares of pixels 7 and 14
   * - ``t + 11``
     - squares
     - square of pixel 15
   * - ``t + 12``
     - channel sum
     - the channel error is complete
   * - ``t + 13``
     - block sum
     - predictive error, codes gathered into ``result_o``
   * - ``t + 14``
     - result
     - ``result_valid_o`` high

The valid bits of the channel modules and of the result stage are reset
through the unit's reset stage (``gfbc_reset_stage``), which follows
``rst_ni`` as the specification gives under Reset distribution. Data
registers have neither a reset nor a load enable and take new values in every
clock, so ``result_o`` is meaningful only while ``result_valid_o`` is high. A
reset clears the valid bits, which drops every block in flight, and no result
appears for it. The result stage takes its valid bit from the first channel,
and an assertion checks that the three channels agree.

Step code
---------

The 15 neighbour pairs of a channel are the pixel and its parent in the
reconstruction chain (pixel 8 pairs with pixel 0). Each absolute difference is
compared with the seven thresholds ``T[0]`` to ``T[6]``, and the flags of a
threshold are ORed over the 15 pairs. The step code is the number of
thresholds with a flag set. The thresholds rise with the code, so this count
equals the smallest code whose threshold is not below the largest difference,
and it saturates at 7 for a difference above 48. Comparing against constants
and ORing is faster than a maximum tree followed by the compare.

Chain steps
-----------

The top chain codes pixels 1 to 7 and the bottom chain pixels 8 to 15, both
from pixel 0. One step of each chain is done in every clock, so the bottom
chain takes eight clocks and the top chain ends one clock earlier.

The residual decisions are moved from the difference ``e`` to the source
value, so that the prediction meets only constants of its own step. With the
source value ``s``, the bounds and the decisions, taken in this order, are

.. list-table::
   :header-rows: 1

   * - bound
     - value
     - decision
   * - above
     - ``max(s - 2 D, 0)``
     - 01 when the prediction is below it
   * - source
     - ``s``
     - 00 when the prediction is below or equal
   * - below
     - ``min(s + 2 D, 255)``
     - 10 when the prediction is below or equal, 11 otherwise

Clamping the bounds to the channel range does not change a decision, because
the prediction is itself in that range. The bounds of a pixel are formed one
clock before its step from the registered source and ``D``. A step then
compares the registered prediction with the three bounds while the four
candidates ``pred + 3 D``, ``pred + D``, ``pred - D`` and ``pred - 3 D`` are
formed and clamped beside the compares, and the compare results select the
code and the candidate. The path of a step is one adder with its clamp and a
four-way selection.

Each stage carries only what later clocks read: the two predictions, the
bounds of the next pixel of each chain, the source values not yet reached, the
source of the pixels just coded for their squares, the residual codes made so
far and the running sum. Source values are dropped after the step that
needs them, and a chain that has ended carries nothing.

Error
-----

The squared error of a pixel is the square of the magnitude of
``recon - source``, at most 16 bits. It is formed in the clock after the
pixel's step, from the registered reconstruction and the source carried with
it, and added to the running sum of the channel one clock later. The channel
sum is at most ``15 * 255^2`` (20 bits). The three channel sums are added in
the result stage, and the block sum is at most ``45 * 255^2`` and fits in
``ErrorWidth`` (22) bits.

Assertions
----------

.. list-table::
   :header-rows: 1

   * - module
     - assertion
     - property
   * - ``gfbc_predict``
     - ``BlockSpacing``
     - no block in the clock after a block
   * - ``gfbc_predict``
     - ``ChannelsAligned``
     - the valid bits of the three channels are equal
   * - ``gfbc_predict``
     - ``ResultLatency``, ``ResultOrigin``
     - a result exactly ``PredictLatency`` clocks after every block and at no
       other time
   * - ``gfbc_predict``
     - ``ResultKnown``
     - no unknown bit in a valid result
   * - ``gfbc_predict``
     - ``FlatBlockExact``
     - a block with all step codes at 0 has an error of 0
   * - ``gfbc_predict_channel``
     - ``OutputLatency``, ``OutputKnown``
     - outputs valid exactly ``Latency`` clocks after the input and known
   * - ``gfbc_predict_channel``
     - ``FlatChannelExact``
     - a channel with step code 0 has an error of 0
   * - ``gfbc_predict_channel``
     - ``ErrorInRange``
     - the channel error is at most ``15 * 255^2``
