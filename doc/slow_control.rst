Slow control
============

The slow control connects an I2C controller on the module hybrid to the configuration registers, the
access ports of the pixel masks, time-correction tables and acceptance table, and the event counters.
It consists of an I2C target (``hsl_i2c_target``), which turns bus transfers into register reads and
writes, a register bank (``hsl_regbank``) and a counter bank (``hsl_counter_bank``). ``hsl_slow_ctrl``
joins them and times the register reads. The register map itself is given in the interface
specification, section Registers, and software sees it through ``sw/hsl_regs.h``.

::

   SCL, SDA --> sync --> SDA delay --> glitch filters --> bus state machine --> address, write, read
                                                                                      |
                         read data <-- sample and merge <-- register bank, counter bank

I2C target
----------

Both lines pass a two-flop synchronizer. SDA is then delayed by three more cycles, and each line goes
through a filter that takes a new level only after it has been seen for four consecutive cycles, so
pulses of up to three cycles (31 ns) are ignored. The SDA delay keeps a data change at the SCL falling
edge from looking like START or STOP. In addition, an SDA edge counts as START or STOP only when the
synchronized SCL has been high for the previous 12 cycles. A spike just after an SCL falling edge
delays the filtered fall by up to six cycles, and without this check a controller that releases SDA at
that edge would be seen to send STOP. Real START and STOP conditions have at least 600 ns of SCL high
before them, far more than 12 cycles.

The target samples SDA at the filtered SCL rising edge and changes its own SDA output only after a
filtered SCL falling edge, about seven cycles (75 ns) after the edge on the pin. Standard mode and fast
mode are both run in ``unit/slow_ctrl``, and the top-level test ``i2c_fast_plus`` runs SCL at 1 MHz with
equal half periods of 48 cycles. The unequal SCL phases that fast mode plus allows have not been tested.

You address a register as the specification describes. The following points complete it.

* The register address is kept between transfers. A read transfer that starts without a register
  address continues where the last transfer stopped.
* The address increments after every complete written word and after every word whose low byte has been
  read, including the last word that you NACK. After you read ``n`` words from address ``a``, the next
  read starts at ``a + n``.
* A STOP or START in the middle of a word discards the half-written word. An address byte for another
  device is not acknowledged, and the target then waits for the next START.
* A write to a read-only or unlisted register is acknowledged and has no effect.
* Because the address increments, a burst of words to ``MASK_DATA`` would continue at ``MASK_CMD``.
  Write each mask word in a transfer of its own.

Register reads
~~~~~~~~~~~~~~

A read begins when the target acknowledges its device address with the read bit, and for each further
word when the controller acknowledges the previous low byte. The register is sampled four cycles later
and the value is held until the next read begins, so the two bytes of a word always belong together.
The delay lets the time-correction and mask read data settle behind the index that the register bank
presents one cycle after the address changes. The data must therefore be valid within three cycles of
``tc_access_o`` and the ``MASK_ADDR`` layer changing.

Access ports
------------

Every request leaves the register bank one cycle after the write of its word has completed, as a
one-cycle pulse from a triplicated register.

.. list-table::
   :header-rows: 1

   * - Port
     - Pulse
     - Issued by
   * - ``swap_request_o``
     - the port itself
     - ``CONTROL.swap_request`` written as one
   * - ``table_access_o``
     - ``write``
     - a write of ``TABLE_DATA3``, with ``{TABLE_DATA3, ..., TABLE_DATA0}`` and ``TABLE_ADDR``
   * - ``table_access_o``
     - ``readback_start``
     - ``CONTROL.readback_start`` written as one
   * - ``mask_access_o``
     - ``req`` with ``we`` set
     - a write of ``MASK_DATA`` while the layer of ``MASK_ADDR`` is not busy
   * - ``mask_access_o``
     - ``req`` with ``we`` clear
     - ``MASK_CMD`` bit 0 written as one while the layer is not busy
   * - ``tc_access_o``
     - ``we``
     - a write to ``TIMEWALK0/1`` (only with ``TimeWalkEnable``) or ``OFFSET0/1``

``TABLE_ADDR`` increments in the cycle after the table write, so the write carries the old address.
``MASK_ADDR`` behaves the same way after an accepted mask write and increments as one 14-bit value,
from the last word of a bus to word 0 of the next bus and from layer 0 to layer 1. A refused mask write
or fetch sets ``STATUS.mask_refused`` and leaves ``MASK_ADDR`` unchanged, so you can repeat it once
``STATUS.mask_busy`` is clear. The busy input is one bit per layer, so a write is refused while any lane
of its layer is busy. ``TABLE_ADDR`` increments on every ``TABLE_DATA3`` write, including one that the
table refuses. After you see ``STATUS.shadow_refused`` you must rewrite from the address that was
refused.

The index fields of ``tc_access_o`` follow the register address at all times, one cycle late, which
is what the time-correction read uses. ``MASK_DATA`` reads return ``mask_rdata_i`` of the layer in
``MASK_ADDR``.

Registers
---------

Registers read back the bits of their field as written. The clamps of ``WINDOW_LENGTH``, ``HIT_CAP`` and
``STUB_LIMIT`` apply only to the configuration outputs, so a ``WINDOW_LENGTH`` of 0 reads as 0 and
configures a window of one cycle. ``CONTROL`` reads its two RW bits, and its trigger bits read as zero.

The sticky flags of ``STATUS`` are set by their events and cleared by writing one. When a new event
arrives in the same cycle as the clear, the flag stays set. ``STATUS.shadow_refused`` is set while
``table_status_i.write_refused`` is high.

Counters
--------

Each counter adds its event increment from the cycle before and saturates at 65,535. The counter bank
registers ``events_i`` first. A clear request zeroes every counter and drops the events of its own
cycle, and events from the next cycle on are counted. Counters are data and are not triplicated.

The read decoder knows five counter pages of 16 addresses: ``PageRejects`` (0x080x), ``PageControl``
(0x081x), ``PageMemory`` (0x082x, the SRAM error counters and ``CNT_CLUSTER_TABLE_FULL``),
``PageAutomaskSpy`` (0x083x, the auto-mask counters in the lower half and the spy counters in the upper half)
and ``PageTrigger`` (0x084x, the nine counters of the triggered readout buffer in the order of
``trigger_events_t``). With the trigger option absent the events of that page stay zero, so its counters read
zero.

Protection
----------

The filter states, the bus state machine with its bit counter, shift register and register address,
every configuration register, the staging registers of the mask and table, the sticky flags, the
request pulses and the read timing pipeline are held in ``hsl_tmr_reg``, which rewrites all three copies
from the vote every cycle. ``seu_o`` is the OR of their mismatch outputs. The synchronizers and the SDA
delay are single flops. An upset there lasts one cycle, which the glitch filter removes.

Verification
------------

The block has two unit testbenches. ``dv/unit/slow_ctrl`` drives a default build at address 0x48 and
a reduced build at 0x49 on one bus, with an I2C controller model and models of the mask lanes and
time-correction tables. It checks reset values, every RW register by single and burst writes,
configuration outputs and clamps, burst reads, current-address reads, NACK, STOP and repeated START in
mid-word, foreign addresses, glitches of one to three cycles on both lines, data that changes at the
SCL falling edge (also together with glitches), fast-mode and standard-mode clocks, the time-correction,
mask and table ports including refusals, the status inputs and sticky flags, counters read over I2C,
upsets forced into the triplicated registers during transfers, no ACK in reset, a reset in the middle of
a write and a transfer that starts in the first cycle after reset. ``dv/unit/slow_counters`` checks the
counter bank against a model under random events, clears, saturation and reset.
