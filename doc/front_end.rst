Front end
=========

The front end turns the raw bus words of each layer into corrected hits for the clusterers. It consists of
one crossing controller for the whole block and one front layer per layer. A front layer has eight lanes,
one per bus, each with an intake stage and a pixel mask, followed by a shared time-correction unit and the
per-crossing hit accounting.

.. list-table::
   :header-rows: 1

   * - Module
     - Function
   * - ``hsl_crossing_ctrl``
     - Decodes fast commands, opens and closes readout windows, numbers crossings, runs the watchdog and
       attaches table swaps to crossing starts. Holds the crossing tags and configuration sets per slot.
   * - ``hsl_front_layer``
     - Lanes, time correction and accounting of one layer, and the shared end-marker delay line.
   * - ``hsl_intake``
     - Parity, range, duplicate, order and hit-cap checks of one bus.
   * - ``hsl_mask``
     - SECDED-protected mask SRAM of one bus, its start-up sweep and its slow-control access.
   * - ``hsl_automask``
     - Auto-mask entries, candidate slots and pointer of one bus, with their compare and decision stages.
   * - ``hsl_time_corr``
     - Time-walk and column-group offset tables of a layer, and the subtraction and clamp of all eight lanes.
   * - ``hsl_hit_stats``
     - Per-crossing counts of a layer and the per-cycle counter increments.
   * - ``hsl_histogram``
     - Occupancy bins of the 64 columns of one bus (histogram option).
   * - ``hsl_histogram_ctrl``
     - Decides which crossings are counted, and keeps ``HIST_COUNT`` and the busy flag (histogram option).

Crossing slots
--------------

The crossing controller looks at the fast command and the 16 hit-valid bits in the cycle they arrive and
describes that cycle in a slot record two cycles later (``FrontAlignDelay``). The lanes delay their bus words
by the same two cycles, so a word and its slot meet in the intake decision stage. The look-ahead lets the
controller mark a cycle as the last of its window when the following cycle starts a new crossing, carries a
resync, or finds the block stopped. A slot has these fields:

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``open``
     - The words of that cycle lie in a readout window.
   * - ``first``
     - First cycle of a crossing's window.
   * - ``last``
     - Last cycle of the window. Every window has exactly one first and one last cycle, which may coincide.
   * - ``index``
     - Crossing slot, counting 0, 1, 2, 3, 0 from the first crossing after reset. A late start keeps the slot
       of the inserted crossing it replaces.

The configuration set of a crossing is taken at its start. The front set (``cfg_front_o``) is delayed so that
it lines up with the slot, and the back set is held per slot until the crossing four slots later starts.
``window_idle_o`` is set once no window has been open for 16 cycles. By then every lane pipeline is empty, so
mask and time-table writes are applied only while it is set.

The crossing controller decides the cases below, which the specification leaves open.

* Hit words that arrive while the block is not running are outside every window, so they are rejected and
  counted as out of window.
* The watchdog is disarmed while the block is not running. Its timer restarts at every crossing start,
  inserted or real. A real start in the cycle in which the watchdog would insert one wins, and so does a
  resync, which also disarms it.
* An inserted start closes an open window exactly as a real start does.
* A real start replaces the inserted crossing only while the inserted crossing's window is still open. When
  ``WINDOW_LENGTH`` has already closed it, the real start opens a new crossing.
* A late start restarts both the window length and the idle count of the crossing, using the crossing's own
  configuration set.
* A calibration command in the same cycle as an inserted start applies to that crossing.
* A resync while no window is open clears the crossing counter and flags no crossing.
* A swap request that is pending when the block stops stays pending until the next crossing start. A
  request while one is pending is ignored, also while stopped and also in the cycle in which the pending
  request is applied.

Lane pipeline
-------------

Each lane has a fixed pipeline. The cycle numbers count from the cycle ``P`` in which a word is on the pins.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Stage
   * - P + 1
     - Pin register.
   * - P + 2
     - Parity and range flags registered, intake decision against the slot of cycle P.
   * - R + 3
     - Released hit registered, mask SRAM read.
   * - R + 4
     - Mask word registered as it leaves the SRAM. Auto-mask compare.
   * - R + 5
     - SECDED decode, auto-mask decision and mask decision.
   * - R + 6
     - Time-walk term subtracted.
   * - R + 7
     - Offset subtracted and result clamped.
   * - R + 8
     - ``valid_o`` and ``hit_o``.

The intake holds the previous accepted word of its bus, because a following duplicate is merged into it.
A held hit is released when a new word of its crossing is accepted, or one cycle after the last slot. ``R`` is
the pin cycle of the word that releases it, or the cycle after the window's last cycle. A hit therefore
reaches ``valid_o`` at least 9 cycles after its own word was on the pins.

For a window whose last cycle is ``L``, ``last_o`` and ``slot_o`` appear in cycle ``L + 9``, together with the
crossing's final hit, if any. Every hit of the crossing appears in or before that cycle, and no hit of the next
crossing appears before the cycle after it. ``stats_valid_o`` appears in the same cycle ``L + 9``.
``window_idle_o`` rises in cycle ``L + 17`` at the earliest.

The end marker and its slot number do not travel with the lane data. They pass through one triplicated delay
line shared by the eight lanes, and the intake, the accounting and the outputs each take their tap from it. An
upset in a lane register can corrupt one hit but never move a lane into another crossing.

Intake
------

The checks follow the order of the specification. The intake keeps the previous accepted pixel, the count
of accepted words and the held hit of its bus, and it resets all three at the first slot of each crossing.
Out-of-window words are only counted. A duplicate keeps the smaller ToA and the larger ToT, and it is merged
even in the last slot of a window, because the held hit leaves only in the following cycle. ``HIT_CAP`` is
clamped to 512 when the crossing takes its set, and a value of 0 rejects every checked word as over the cap.

Pixel mask
----------

A lane's mask SRAM holds 1,024 words of 16 data and 6 check bits. After reset every lane writes all words as
zero, one per cycle, and ``init_done_o`` rises after 1,024 cycles. Hits are not looked up before then, because
the block cannot run.

A mask access from the register bank is held in a triplicated one-entry register of the addressed lane, and
it waits there until ``window_idle_o`` is set and the start-up sweep has finished. A request to a lane whose
register is busy is dropped, which the register bank reports as refused. ``mask_busy_o`` stays set until the
write is done, or until a fetched word is in ``mask_rdata_o``. Fetched words are corrected, and a fetch counts
single and double errors in the same way as a lookup. The word read from the SRAM is registered before it is decoded, so the
macro's access time and the decoder fall in separate cycles.

A lookup with a double error does not mask the hit, sets the crossing's ``mask_double`` flag and counts one
double error. A single error is corrected and counted. The error counts leave the layer as per-cycle
increments of at most seven. Larger bursts are kept in a backlog and passed on in the following cycles, so no
count is lost.

Auto-mask
---------

Each ``hsl_mask`` holds an ``hsl_automask`` that works beside the SRAM read, so the lane keeps its latency. The
compare stage (R + 4) takes the hit from the SRAM address register and compares its pixel, as a 14-bit value
``{local column, row}``, with the eight entries and eight candidate slots, and checks it against the pointer. The
results are registered. The decision stage (R + 5) runs in the same cycle as the SECDED decode, uses the
decoded programmed-mask bit to decide whether the hit takes part, and applies at most one of the actions of the
specification: mask, count a candidate, or take a slot. A qualifying candidate writes the lowest free entry in
the same cycle, so one hit per cycle can never produce two entry writes. The stage ends with the end-of-crossing
step when the end-marker tap ``AutomaskStage`` (two ahead of the mask statistics tap) shows the last slot. That is
the cycle in which the hit flushed after the window's last cycle is decided, and that hit is applied before the
step. A hit of the next crossing is decided one cycle later at the earliest, also when the next start directly
follows the window, because the intake holds the first word of a crossing until the next word or the flush.

Each compare and update is one 14-bit compare or one 10-bit decrement. The candidate keeps the hits it still
needs and its slack as down counters, loaded with ``T - 1`` and ``N - T`` when it takes its slot, so the
window of ``N`` crossings needs no third counter and the release test is a compare with zero.

The compare of a hit runs one cycle before its decision, while the hit ahead of it is being decided. Because the
intake passes each pixel at most once per crossing, that hit can change what the compare saw only at a crossing
boundary, where the last hit of one crossing and the first of the next can be the same pixel. The compare stage
therefore also compares the hit with the one being decided, and the decision stage records what it did
(slot taken, entry written, pointer set, pointer cleared) for one cycle. The next decision uses that record
instead of the stale compare result. Releases at the end of a crossing need no such correction, because the
decision stage checks every candidate match against the slot's current valid bit, and a slot released in one
cycle cannot be taken again before the next.

The crossing's settings are taken from the front configuration set. When a crossing's first slot reaches the
intake, the front layer stores ``enable``, ``T - 1`` and ``N - T`` for its crossing slot, and the decision
stage reads them by the slot number of the same end-marker tap. A held hit is decided in cycle ``R + 5``, when the
tap shows cycle ``R - 1``. The hit's word arrived in that cycle or earlier in the same window, so the tap names the
hit's own crossing, also for a hit held from the window's first cycle and for a hit flushed after its last. The
register bank clamps ``N`` and ``T`` before the crossing controller takes the set.

A clear from the register bank is held in a triplicated flag per layer until ``window_idle_i`` is set and is then
applied to every lane at once. Because the lane pipelines are empty then, no hit sees a partial clear.

The front layer counts the entries and candidate slots in use per lane and then per layer, one register stage
each, and registers the entry that the register bank addresses, so a read sees the state two or three cycles
old. The per-cycle counts of auto-masked hits, written entries and full events leave the layer as increments of
at most eight for the counter bank.

Time correction
---------------

Each layer holds 32 time-walk and 64 offset entries in triplicated registers. A write from the register bank
waits in a one-entry register until ``window_idle_o`` is set, so the tables never change inside a window. A
second write to the same layer while one is still waiting is an error, which an assertion reports. The register
bank cannot produce it at I2C speed while crossings leave idle time between windows. ``tc_rdata_o`` gives the
entry at the index of ``tc_access_i`` one cycle later, from a register, and a waiting write is not visible until it has been applied. In the
reduced build the time-walk table is not built and reads as zero.

The correction subtracts the time-walk entry in one stage and the signed offset in the next, then clamps the
result to 0 to 255.

Hit accounting
--------------

The accounting counts received words and the five in-window reject causes at the intake decision, and masked
and clustered hits after the mask decision. Each group of counters closes at its own tap of the end-marker
line. The intake counts of a crossing are kept per slot until the mask counts of the same crossing are
complete, then ``stats_o`` carries both. An assertion checks on every record that the received words equal
the sum of the clustered, masked and rejected ones. ``hit_cap_reached`` is set when at least one word of the
crossing was rejected over the cap.

``rejects_o`` gives the number of words rejected per cause in each cycle, with out of window as cause 0.

Occupancy histograms
--------------------

Each lane keeps the 64 bins of its bus in flops (1,024 bits per lane), because a 16-bit bin per column per
layer is far below the size that goes to an SRAM macro. The intake passes the registered accept decision and
the word's column to the lane's ``hsl_histogram``. The lane does not touch a bin for every hit. It counts the
hits of the column it is receiving in a 9-bit pending count. When the bus moves to another column, or one
cycle after the window's last slot, the lane releases the pending count. In the next cycle it selects the bin
of the released column, and in the cycle after it adds the pending count to the bin with one 16-bit saturating
add and writes it back. Accepted words of a bus rise strictly in column-then-row order, so a column is
released at most once per cycle and a bin is never written in two neighbouring cycles from the same crossing.
A new crossing whose first word falls in the column just released starts a fresh pending count in the same
cycle, and its release can then select the bin while the previous sum is still being written. The select
takes that sum instead of the stored bin, and zero when ``HIST_CONTROL.clear`` is written in the same cycle.

``hsl_histogram_ctrl`` sees the front slot of the intake decision stage. At the first slot of a crossing it
decides whether the crossing is counted, from ``HIST_CONTROL.enable``, ``HIST_CROSSINGS`` and ``HIST_COUNT``,
and it presents that decision to all 16 lanes in the next cycle, in step with the registered accept flags.
``HIST_STATUS.busy`` covers the counted window and six cycles after its last slot, which is enough for the
release, the bin select and the bin write of the last column. The decision, the count and the busy timer are triplicated. The
bins and pending counts are data and are not.

A read of ``HIST_DATA`` selects the addressed bin in the lane and the addressed bus in the layer, each through a
register, so the value is stable two cycles after ``HIST_ADDR`` changes. The register bank samples a read four
cycles after it starts and steps ``HIST_ADDR`` once it has sampled, long before the next word of an I2C read
begins. In the reduced build the lanes hold no bins and the registers read zero.

Spy taps
--------

The intake also registers the raw 32-bit word of every bus, parity and spare bits included, next to its
``received_o`` flag. Both leave the front layer as ``spy_raw_o`` and ``spy_received_o`` for the spy readout
in the back end (see the table and frame notes). They are tied to zero when the spy option is absent.

Protection
----------

Every control register of the front end is an ``hsl_tmr_reg``: the whole state of the crossing controller, the
tags and configuration sets, the end-marker line, the mask start-up counters, the pending mask and table
accesses, the time-correction tables, and the auto-mask entries, candidate slots, pointers, compare results,
decision records, per-slot settings and pending clears. The intake registers, the lane data and the accounting counters are
not triplicated. ``seu_o`` of each unit is set in every cycle in which one of its voters sees a mismatch.
The front layer registers the OR of these flags before its own ``seu_o``, so a mismatch leaves the layer
one cycle later.

Tests
-----

The front end has four unit testbenches. ``front_crossing`` drives the crossing controller with directed
fast-command sequences and checks every slot, tag and event against the rules of the specification.
``front_layer`` drives one front layer through the crossing controller with random crossings and directed
cases, and compares every hit, end marker and accounting record with a reference model inside the
testbench. It runs with and without the time-walk table (``front_layer_reduced``). ``automask`` drives one
``hsl_automask`` directly with a cycle schedule of random crossings and compares every decision, counter pulse
and the entries after every crossing with a reference written from the specification. ``histogram`` drives the
histogram control and eight lanes with accepted-word streams in column order and compares every bin with a
reference written from the specification.

.. list-table::
   :header-rows: 1

   * - Testbench
     - Cases
   * - ``front_crossing``
     - Commands while stopped, window length with clamping, close by the next start, idle close with a late
       first hit, resync, id mismatch, calibration, invalid words, swap while stopped and running, stop in
       mid-window, watchdog insertion, late start with and without id mismatch, start after the guard, idle
       count held in the guard, resync disarming the watchdog, insertion inside an open window, reset in
       mid-window with a start in the first cycle after it.
   * - ``front_layer``
     - Every reject cause, duplicate merge in the last slot and across a crossing boundary, hit caps of 5,
       0 and over 512, mask writes and table writes between windows and during a window, clamping at both
       ends, single and double errors injected into the mask SRAM, fetches, 60 bit flips in copies of
       triplicated registers under traffic with no output difference, the auto-mask set of a hit held from
       the window's first cycle, the end step of a watchdog crossing followed one cycle later by a real start,
       a mask write in the first cycle after reset, and reset in mid-window.
   * - ``automask``
     - 3,000 crossings per seed on five seeds: pool pixels that fire in 95, 55 and 15 percent of crossings, noise
       bursts that fill the slots, clamped and changing ``N`` and ``T``, disabled crossings, programmed-masked
       hits, back-to-back crossings whose first hit repeats the last pixel of the one before, crossings that end
       on a new pixel at the end of the bus, clears between crossings, and upsets in copies of the candidate,
       entry and compare registers.
   * - ``histogram``
     - Random crossings with counting switched on and off, back-to-back crossings whose first word repeats
       the last column of the previous one, every bus accepting at full rate, a fully hot column, the
       crossing limit and ``done``, saturation after 257 hot crossings, and clear.
