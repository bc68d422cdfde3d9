Predictive mode
===============

``gfbc_predict`` codes every block in the predictive mode of the interface
specification (section Encoding, Predictive mode) and computes its squared
error for the mode decision. It takes the block from the palette engine's tap
and returns the result exactly ``PredictLatency`` (10) clocks later, in the
clock in which the palette result of the same block appears. The unit is a
fixed-latency pipeline without stalls. A block may arrive every second clock
at most, and an assertion checks the spacing.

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
     - result valid, 10 clocks after ``block_valid_i``
   * - ``result_o``
     - out
     - ``predict_result_t``
     - base color, step codes, residual codes of pixels 1 to 15 and the
       predictive error

Pipeline
--------

Clock ``t`` is the clock in which ``block_valid_i`` is high. Each row of the
table gives the work done in one clock, which is registered at its end.

.. list-table::
   :header-rows: 1

   * - clock
     - stage
     - work
   * - ``t``
     - input
     - source pixels registered
   * - ``t + 1``
     - step code
     - neighbour differences, threshold flags, step code, ``D`` and ``3 D``
       per channel
   * - ``t + 2``
     - chain 0
     - pixels 1, 2, 8 and 9
   * - ``t + 3``
     - chain 1
     - pixels 3, 4, 10 and 11
   * - ``t + 4``
     - chain 2
     - pixels 5, 6, 12 and 13
   * - ``t + 5``
     - chain 3
     - pixels 7, 14 and 15
   * - ``t + 6``
     - squares
     - 45 squared reconstruction errors
   * - ``t + 7``
     - group sums
     - four sums of up to four squares per channel
   * - ``t + 8``
     - channel sums
     - one sum per channel
   * - ``t + 9``
     - block sum
     - predictive error
   * - ``t + 10``
     - result
     - ``result_valid_o`` high

The three channels are processed side by side in every stage. The valid bit of
each stage is reset through the unit's reset stage (``gfbc_reset_stage``),
which follows ``rst_ni`` as the specification gives under Reset distribution.
Data registers have neither a reset nor a
load enable and take new values in every clock, so ``result_o`` is meaningful
only while ``result_valid_o`` is high. A reset clears the valid bits, which
drops every block in flight, and no result appears for it.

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

A chain step takes the prediction (the reconstructed parent), the source value
and ``D``, and returns the residual code and the clamped reconstruction. The
four candidate reconstructions ``pred + 3 D``, ``pred + D``, ``pred - D`` and
``pred - 3 D`` are formed and clamped in parallel with the compares of
``e - 2 D``, ``e`` and ``e + 2 D`` against zero, and the sign results select
the code and the candidate. The compares follow the difference ``e``, so a
step is two adders and a selection deep.

The bottom chain has eight steps (pixels 8 to 15) and the top chain seven
(pixels 1 to 7). Two steps of each chain are placed in each clock, which gives
four chain clocks. The first clock starts both chains from the base color.

Error
-----

The squared error of a pixel and channel is the square of the magnitude of
``recon - source``, at most 16 bits. The 45 squares are summed in three
registered adder levels of four, four and three inputs. The sum of a block is
at most ``45 * 255^2`` and fits in ``ErrorWidth`` (22) bits. The base color,
step codes and residual codes are delayed beside the sum.
