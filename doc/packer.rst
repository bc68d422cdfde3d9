Mode decision and packer
========================

``gfbc_packer`` compares the palette and predictive errors of a block, packs
the winning mode into the compressed word of the interface specification
(section Compressed word) and hands it to the frame memory arbiter with the
block's word address. The palette engine and the predictive mode deliver the
two results of a block in the same clock, and an assertion checks that their
valid bits are equal in every clock.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - type
     - description
   * - ``palette_valid_i``
     - in
     - 1
     - palette result valid
   * - ``palette_i``
     - in
     - ``palette_result_t``
     - palette entries, indices of pixels 1 to 15, palette error, word address
   * - ``predict_valid_i``
     - in
     - 1
     - predictive result valid, equal to ``palette_valid_i``
   * - ``predict_i``
     - in
     - ``predict_result_t``
     - base color, step codes, residual codes, predictive error
   * - ``write_valid_o``
     - out
     - 1
     - word valid, one clock per block, 2 clocks after the results
   * - ``write_o``
     - out
     - ``write_t``
     - word address and the 128-bit word

Pipeline
--------

.. list-table::
   :header-rows: 1

   * - clock
     - work
   * - ``t``
     - both results valid, error compare, results and decision registered
   * - ``t + 1``
     - word packing and mode select, registered
   * - ``t + 2``
     - ``write_valid_o`` high

The valid bits are reset through the unit's reset stage
(``gfbc_reset_stage``). The data registers have no load enable
and take new values in every clock, so ``write_o`` is meaningful only while
``write_valid_o`` is high. The unit accepts a result in every clock, so it
places no limit on the block rate.

Mode decision
-------------

The palette mode is written when the palette error is less than or equal to
the predictive error, and the predictive mode otherwise. A tie therefore goes
to the palette mode. Both errors are unsigned 22-bit values and are compared
exactly, in the clock in which the results arrive. The outcome is registered as
four copies, one for each 32-bit slice of the word, and each copy selects its
slice from the two packed words. The copies are written by separate
``always_ff`` blocks with the ``keep`` attribute so that synthesis does not
merge them, and an assertion checks that they agree with the registered
errors.

Word packing
------------

The palette word is built from ``gfbc_pkg::palette_word_t`` with mode 00, the
15 indices and the four entries. The predictive word is built from
``gfbc_pkg::predict_word_t`` with mode 01, the three reserved bits written as
zero, the 15 residual code triples, the step codes and the base color. The
field order of both structs gives the bit positions of the interface
specification. The word address is taken from the palette result in either
mode. No other mode value is ever written.
