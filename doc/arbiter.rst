Frame memory arbiter
====================

``gfbc_arbiter`` owns the single port of the frame memory. It queues the
packer's words in a write FIFO, turns the decoder's row fetch commands into
reads, and returns read data to the decoder tagged with its bank and word
index. Every request leaves from one request register, so ``mem_req_o`` is
driven by flip-flops only.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - type
     - description
   * - ``write_valid_i``
     - in
     - 1
     - packer word valid, one clock per word, no backpressure
   * - ``write_i``
     - in
     - ``write_t``
     - word address and 128-bit word
   * - ``overrun_o``
     - out
     - 1
     - one-clock pulse per dropped word, in the clock after the word
   * - ``fetch_valid_i``
     - in
     - 1
     - fetch command valid, held until accepted
   * - ``fetch_ready_o``
     - out
     - 1
     - fetch command accepted in this clock when valid is high
   * - ``fetch_i``
     - in
     - ``fetch_cmd_t``
     - bank, base address and word count of a row
   * - ``cancel_i``
     - in
     - ``RowBanks`` (2)
     - one-clock pulse per bank, abandons that bank's fetch
   * - ``data_valid_o``
     - out
     - 1
     - read data valid
   * - ``data_o``
     - out
     - ``fetch_data_t``
     - bank, word index within the command and read data, defined only while
       ``data_valid_o`` is high
   * - ``mem_req_o``
     - out
     - ``mem_req_t``
     - frame memory request
   * - ``mem_rsp_i``
     - in
     - ``mem_rsp_t``
     - frame memory response

Write FIFO
----------

The write FIFO is a ``gfbc_fifo`` of ``write_fifo_depth`` entries of
``write_t`` (16 x 146 flip-flops at the default). Its storage is built from
flip-flops and is limited to 4,096 bits, so ``write_fifo_depth`` is 4, 8 or
16. ``gfbc_top`` stops elaboration at any other depth.

Every accepted word is pushed into the FIFO. The head moves into the request
register in every clock in which the register is free or its request is taken.
An empty FIFO shows the word being pushed as its head, so a word that arrives
while the FIFO is empty and the register is free passes through in the same
clock and reaches the memory port one clock after it arrives.

The storage is split into slices of at most 48 bits (four slices of 37, 37,
37 and 35 bits at the default). Each slice has its own one-hot write select and
one-hot read select in flip-flops, decoded in the clock before from the next
pointers, so that no enable or select loads more than one slice. An entry
slice loads when a word is pushed and its write select is set. The read select
is all zero while the FIFO is empty, and the head is then the word being
pushed, formed as an AND-OR of the entries and the input word.

The storage enables depend only on the word's arrival and the count at the
start of the clock. ``mem_rsp_i.ready`` arrives late in the clock (3.75 ns of
the 12.5 ns period are given to the input) and drives only these flip-flops:

- the FIFO pointers, count, read selects and the copies of its empty flag;
- the valid, write, address and read record fields of the request register,
  its port copies of valid and write, and the idle flag copies of its write
  data slices;
- the two slot advance flags (``advance_q``);
- the first read tracking stage.

The next request is chosen without ``ready``, so outside the FIFO ``ready``
only decides whether the request register loads it or holds its request.

The write data field of the request register loads
in four slices of 32 bits. Each slice has its own copy of the FIFO pop, formed
from its own copy of the idle flag of the request register, so ``ready``
reaches the 128 data flip-flops through four gates.

Each copy of a select or flag carries the ``keep`` attribute so that synthesis
does not merge identical flip-flops. Assertions check that the copies agree.

The FIFO depth counts every word accepted and not yet taken by the memory,
including a write held in the request register. A word that arrives while that
count equals ``write_fifo_depth`` at the start of the clock is dropped, even if
the memory takes a write in the same clock, and ``overrun_o`` pulses in the
next clock. With ``ready`` held low from an empty state, exactly
``write_fifo_depth`` words are kept and every later word is counted as an
overrun. Words that are kept reach the memory in order, each exactly once.

Request register
----------------

The request register loads a new request in every clock in which it is empty
or its request is taken, so the port sustains one request per clock. The
choice is made in this order:

1. the head of the FIFO;
2. the word arriving on ``write_i`` when the FIFO is empty;
3. the next read of a fetch command, when the FIFO is empty and no word
   arrives in this clock.

A read is therefore presented only when the FIFO is empty, and once presented
it is held unchanged until taken, while later words wait in the FIFO behind
it. The write data field is loaded only for writes and keeps its old value
while a read is presented. Reset clears ``valid`` at once, so a presented
request is withdrawn and is not a transfer.

The valid and write bits of ``mem_req_o`` come from port copies that drive
nothing but the port. ``rst_ni`` clears them directly, and they stay clear
until the reset stage releases. The copies inside the unit feed the handshake
and are cleared through the reset stage. The port copies are written by their
own block with the ``keep`` attribute, and an assertion checks that both
copies agree.

Write latency
~~~~~~~~~~~~~

Clock ``t`` is the clock in which ``write_valid_i`` is high.

.. list-table::
   :header-rows: 1

   * - clock
     - FIFO empty, register free or taken in ``t``
   * - ``t``
     - word loaded into the request register at the end of the clock
   * - ``t + 1``
     - word presented on ``mem_req_o``, taken when ``ready`` is high

The latency is one clock against a budget of two. With ``P`` words accepted
and not yet taken at the start of clock ``t`` and ``ready`` held high, the
word is taken in clock ``t + max(1, P + R)``, where ``R`` is one when a read
is presented in clock ``t`` and zero otherwise, because that read is taken
first. A read held by a low ``ready`` delays the word until the read is
taken.

Fetch sequencing
----------------

A fetch command asks for ``count`` reads at ``base`` to ``base + count - 1``
in increasing order, delivered with word indices 0 to ``count - 1``. Each bank
has one command slot. ``fetch_ready_o`` is high when the slot of the bank on
``fetch_i.bank`` is idle or that bank is cancelled in the same clock, so a
cancel and a new command for the same bank can come in one clock.
``fetch_ready_o`` is low in reset and in the first clock after it, because it
is gated by a flip-flop that resets low. The decoder presents its first
command three clocks after a scan VSYNC at the earliest, and so never in that
clock.
The slot goes idle in the clock its last read is presented. A command with a
count of zero is accepted and issues nothing.

The slot registers follow a loaded read one clock late, to keep ``ready`` away
from them. A read loaded into the request register sets the advance flag of
its bank, and in the next clock every decision reads the slot through a view
that adds one to the address and the word index, subtracts one from the
remaining count and clears the active flag after the last read. The view is
the slot state that an immediate update would hold, and the slot registers
take the view at the end of that clock. The flag of the last read,
``last_read_q``, is registered with the slot, so the view needs no compare.
The older command flag is formed from the slot before the read of the same
clock. This differs only when that read is the other slot's last one, and the
flag is not read again before the next command rewrites it.

When both slots hold reads, the older command issues first. The decoder can
therefore issue rows 0 and 1 back to back after a scan VSYNC, and row 1
follows the last read of row 0 without a gap. The first read of a command is
presented two clocks after the command is accepted at the earliest.

``fetch_ready_o`` depends on ``fetch_i.bank`` and ``cancel_i`` in the same
clock, and ``data_valid_o`` on ``cancel_i``. Both paths are short, but they
are combinational.

Read tracking and drop marking
------------------------------

A taken read enters a two-stage shift register of records (valid, bank, word
index, dropped). The memory returns the data with ``rvalid`` in the clock the
record reaches the second stage. The data is registered, so ``data_valid_o``
follows the take by three clocks. The data register has no load enable and
takes the second stage and ``rdata`` in every clock, so ``rvalid`` drives only
the valid flip-flop.

.. list-table::
   :header-rows: 1

   * - clock
     - read path
   * - ``t``
     - read taken, record written to stage 1
   * - ``t + 1``
     - record in stage 1
   * - ``t + 2``
     - record in stage 2, ``rvalid`` and ``rdata`` from the memory
   * - ``t + 3``
     - ``data_valid_o`` and ``data_o``

A pulse on ``cancel_i[b]`` clears the slot of bank ``b`` and marks as dropped
every read of bank ``b`` that is presented or in flight. A read of bank ``b``
is thus dropped when ``cancel_i[b]`` is high in any clock from the first clock
it is presented to its ``data_valid_o`` clock, inclusive, and its data never
reaches the decoder. The mark is held per read, so a read that stays presented
through any number of cancels is still dropped when it is finally taken, and
a cancel of one bank leaves the reads of the other bank untouched. A presented
read keeps its request unchanged when it is dropped, because the memory
protocol does not allow it to be withdrawn. The assertions at the end of
``gfbc_arbiter`` check this rule against a reference record that follows each
read from its first presentation to its ``data_valid_o`` clock.

Reset clears both stages. ``rvalid`` with no record in the second stage, as
for a read taken just before a reset, is ignored. The first clock after reset
accepts a word and a response normally, and fetch commands are accepted from
the second clock.

Bandwidth
---------

The figures are for the default configuration at 1920x1200 and 120 Hz with
``clk_i`` at 80 MHz (666,667 clocks per frame, 540 clocks per scan line).

.. list-table::
   :header-rows: 1

   * - item
     - requests per clock
   * - port capacity
     - 1
   * - port capacity with ``ready`` withheld one clock in eight
     - 0.875
   * - writes at the peak rate of one block every 2 clocks
     - 0.5
   * - writes averaged over a frame (144,000 words)
     - 0.216
   * - reads averaged over a frame (144,000 words)
     - 0.216
   * - reads left at the peak write rate
     - 0.375

At 0.375 reads per clock a row of 240 words takes 640 clocks, within the
``ceil(BPR / 0.375) + 8`` (648) clocks that the specification allows, against
about 1,080 clocks of two scan lines. In the same case no more than one word
is waiting for the memory at the start of any clock, so the FIFO depth is
needed only when the memory holds ``ready`` low for longer.
