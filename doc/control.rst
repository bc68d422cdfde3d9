Control unit
============

``gfbc_control`` holds the APB registers, the settings copies of both sides,
the sticky status, the event counters and the interrupt. The register map and
the rules seen at the ports are those of the interface specification, section
"Control".

Settings copies
---------------

Five copies of the settings are kept in flops, all reset to the register reset
values.

.. list-table::
   :header-rows: 1

   * - copy
     - contents
     - loaded
   * - pending
     - every settings field
     - by an APB write to CTRL, FRAME_SIZE, WIN_X, WIN_Y or FILL
   * - committed
     - every settings field
     - from pending, by a write to COMMIT with bit 0 or bit 1 set
   * - scan staging
     - scan enable, W, H, fill color
     - from pending by COMMIT_NOW, or from committed by a linked input VSYNC
   * - input active
     - input enable, W, H, window
     - from committed at an input VSYNC while the input side is armed
   * - scan active
     - scan enable, W, H, fill color
     - from scan staging at a scan VSYNC while the scan side is armed

The active copies drive ``input_settings_o`` and ``scan_settings_o`` directly,
so a copy made at a VSYNC rising edge is seen by the units from the next clock.
FRAME_SIZE is clamped as it is written, so every copy holds legal sizes.

The committed copy (90 bits) and the input active copy (65 bits) are each
loaded in two slices, and each slice has its own enable flop. A COMMIT write is
decoded in its setup phase into the enable flops of the committed copy, which
load it at the edge that ends the access phase, as a decode in the access phase
would. The enable flops of the input active copy register one clock ahead that
the input side is armed and VSYNC is low, so only an AND with ``vid_vsync_i``
follows them. The copies are written by separate ``always_ff`` blocks with
the ``keep`` attribute, and assertions check that they agree with the single
decode.

Commit and arming
-----------------

Every load in a clock reads the copies and flags as they were at the start of
that clock. The outcome of a COMMIT write in the clock of a VSYNC follows from
this: the VSYNC copies the older committed set, and the commit arms the side
again for the next VSYNC.

.. list-table:: Flag updates in one clock
   :header-rows: 1

   * - event
     - input armed
     - scan armed
     - linked
   * - COMMIT write (bit 0 only)
     - set
     - unchanged
     - set
   * - COMMIT_NOW write (bit 1, with or without bit 0)
     - set
     - set
     - cleared
   * - input VSYNC edge
     - cleared unless set by a commit in the same clock
     - set when the input side was armed and linked
     - cleared when the input side was armed
   * - scan VSYNC edge
     - unchanged
     - cleared unless set in the same clock
     - unchanged

A write to COMMIT with neither bit set has no effect.

When COMMIT_NOW and a linked input VSYNC fall in the same clock, the staging
copy takes the pending set of the COMMIT_NOW, because it is the newer one. The
input side still copies the older committed set at that VSYNC and stays armed.

The linked flag is only ever set together with the input armed flag and is
cleared no later than it, so LINKED implies IN_ARMED in STATUS.

Edge detection
--------------

Each VSYNC input has its own rising-edge detector. The previous value is reset
to 0, so VSYNC high in the first clock after reset is an edge. The same edges
set STATUS bits 3 and 4 and count IN_FRAMES and SCAN_FRAMES, whether or not the
side is enabled or armed.

Status, counters and interrupt
------------------------------

Each STATUS event bit is updated as ``(status & ~clear) | set``, so an event
in the clock of a write-one-to-clear keeps the bit set. IN_FRAMES and
SCAN_FRAMES wrap at 32 bits. UNDERRUNS and OVERRUNS count one per pulse of
``underrun_i`` and ``overrun_i`` and hold at 0xFFFF. No counter can be cleared
except by reset.

``irq_o`` is the OR of STATUS bits 4:0 masked by IRQ_EN, taken from flops
without a further register, so it follows a STATUS or IRQ_EN change in the
same clock edge.

APB timing
----------

No path runs from the APB request to PRDATA or PSLVERR, because the port
budgets leave too little of the clock for a decode of PADDR between input and
output. PADDR and PWRITE are decoded in the setup phase, and the word address,
a read flag and the error are registered at the edge that ends it. PSLVERR is
the registered error. In the access phase the registered address selects
PRDATA from the register flops as they are in that clock, so a read returns
the register value of its access phase and a counter read in the clock of an
increment returns the value before it. Registering the read data itself in the
setup phase would instead return the value of the setup clock, which differs
when a VSYNC or an event updates STATUS or a counter at the end of that clock.
Both outputs are zero outside an access phase, and PRDATA is zero on an error.
Writes are decoded in the access phase, COMMIT also in the setup phase as
described above, and take effect at the clock edge that ends the access phase.

PREADY comes from a port flop that ``rst_ni`` clears directly and that loads
the output of the unit's reset stage, so it rises at the edge that ends the
first clock after reset. A setup phase in the first clock after reset is
therefore followed by an access phase with PREADY high, and a transfer that
starts after reset is never extended by wait states. A transfer whose setup
phase is in the last clock of reset has its first access phase in the first
clock after reset with PREADY low. That access phase also loads the response
flops, so the transfer completes correctly in the next clock.
