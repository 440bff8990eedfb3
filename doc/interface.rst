Herschel-BIB interface specification
====================================

Herschel-BIB reduces the hit stream of a double-layer pixel module to stubs. Each layer has 512 columns and
256 rows and delivers its hits on eight 32-bit buses. The block clusters the hits of each layer, pairs bottom
clusters with top clusters into stubs, asks an acceptance table which stubs to keep, and sends the kept stubs
in one framed 32-bit word stream. Everything runs on one 96 MHz clock.

This document states what you see at the ports and in the registers. It is written so that a testbench and
a reference model can be built from it alone. Layer 0 is the bottom layer and layer 1 the top layer.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 10 12 56

   * - Port
     - Direction
     - Width
     - Function
   * - ``clk_i``
     - in
     - 1
     - 96 MHz detector clock. Every other input is sampled on its rising edge.
   * - ``rst_ni``
     - in
     - 1
     - Asynchronous active-low reset. Release is synchronized inside the block.
   * - ``hit_valid_i[layer][bus]``
     - in
     - 2 x 8
     - A hit word is present on ``hit_data_i[layer][bus]`` in this cycle. There is no ready signal.
   * - ``hit_data_i[layer][bus]``
     - in
     - 2 x 8 x 32
     - Hit word (see `Hit word`_). Bus ``b`` covers columns ``64b`` to ``64b+63``.
   * - ``fast_cmd_i``
     - in
     - 8
     - Fast-command word, one per cycle (see `Fast commands`_).
   * - ``out_data_o``
     - out
     - 32
     - Output word, one per cycle (see `Output frames`_).
   * - ``out_ctrl_o``
     - out
     - 1
     - Set on header, trailer header and idle words, clear on stub and trailer body words.
   * - ``i2c_scl_i``
     - in
     - 1
     - I2C clock, oversampled in ``clk_i``.
   * - ``i2c_sda_i``
     - in
     - 1
     - I2C data as seen on the pad.
   * - ``i2c_sda_oe_o``
     - out
     - 1
     - Pulls SDA low when set. The pad is open drain.

Build parameters of ``hsl_top``:

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Function
   * - ``SpyEnable``
     - 1
     - Raw-hit spy readout present.
   * - ``TimeWalkEnable``
     - 1
     - ToT time-walk correction present.
   * - ``HistogramEnable``
     - 1
     - Occupancy histograms present.
   * - ``TriggerEnable``
     - 1
     - Triggered readout buffer present.
   * - ``I2cAddress``
     - ``7'h48``
     - 7-bit I2C target address.

The default build has all four options and the reduced build none of them.

Hit word
--------

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 31:23
     - column
     - 0 to 511
   * - 22:15
     - row
     - 0 to 255
   * - 14:7
     - ToA
     - time of arrival in front-end time units
   * - 6:2
     - ToT
     - time over threshold
   * - 1
     - parity
     - makes the XOR of all 32 bits zero
   * - 0
     - spare
     - ignored, included in the parity

Fast commands
-------------

A fast-command word is ``{type[2:0], payload[3:0], parity}``, and a valid word has even parity over all eight
bits. Because every valid word has even parity, one flipped bit always gives an invalid word, never another
valid one.

.. list-table::
   :header-rows: 1

   * - Type
     - Command
     - Payload
     - Example word
   * - ``000``
     - no operation
     - ``0000``
     - ``0x00``
   * - ``001``
     - trigger
     - ``0000``
     - ``0x21``
   * - ``011``
     - crossing start
     - low four bits of the crossing number
     - ``0x60`` for crossing 0
   * - ``101``
     - resync
     - ``0000``
     - ``0xA0``
   * - ``110``
     - calibration pulse
     - ``0000``
     - ``0xC0``
   * - ``111``
     - table swap
     - ``0000``
     - ``0xE1``

A word with odd parity, an undefined type (``010``, ``100``, and ``001`` in a build without the triggered
readout buffer) or a non-zero payload on a type other
than crossing start is ignored and counted in ``CNT_FCMD_INVALID``. Fast commands are ignored while the block
is not running (see `Reset and start-up`_).

Crossings
---------

Readout window
~~~~~~~~~~~~~~

A crossing starts in the cycle in which the crossing-start command is on ``fast_cmd_i``. Hit words that arrive
in that cycle and later belong to the crossing while its readout window is open. The window closes at the
first of these events:

* ``WINDOW_LENGTH`` cycles have passed, so the last cycle of the window is the start cycle plus
  ``WINDOW_LENGTH - 1`` (1 to 512, default 512).
* ``IDLE_CLOSE`` consecutive cycles with no hit on any of the 16 buses have passed, counted from the first
  hit of the crossing (0 disables this, default 0). The cycle that completes the count is the last of the
  window. The count does not start before the first hit, so a crossing whose hits come late is not closed
  early.
* A resync command arrives. The resync cycle is outside the window.
* The next crossing start arrives. Its cycle belongs to the new crossing.

Crossing starts must be at least 640 cycles apart, and ``WD_PERIOD`` must be at least 640. The one exception is a
real start in any cycle after the guard interval of an inserted start (see `Watchdog`_), while real starts stay at
least 640 cycles apart. No more than two crossing starts therefore ever fall within 640 cycles. Inside the block
each crossing occupies one of four crossing slots, used in turn from slot 0 after reset. A slot holds its
crossing's number, flags, settings and trailer counts until the trailer has been sent, and the crossing four starts
later takes the slot again. With starts 640 cycles apart that is at least 2,560 cycles after the first one started.
Real starts that each arrive just after the guard interval of an inserted start give two starts every
``WD_PERIOD + WD_TOLERANCE + WD_GUARD + 2`` cycles, so a slot can be taken again after twice that (1,284 cycles at
a ``WD_PERIOD`` of 640 with ``WD_TOLERANCE`` and ``WD_GUARD`` at 0).

So that every crossing has left before its slot is taken again, each crossing has two deadlines, counted from the
start cycle ``D`` of the crossing two starts later. The slot is taken again 640 cycles after ``D`` at the
earliest, because no three starts fall within 640 cycles.

* Correlation deadline, cycle ``D + 555``. A crossing that is still being correlated then is stopped as at an
  abort (see `Cluster stores`_), and one whose correlation has not started never starts. Every stub that the
  crossing passes from this cycle on is truncated (see `Stub packing`_).
* Frame deadline, cycle ``D + 579``. If the crossing's frame has not left, the stubs of the crossing still in the
  stub buffer are dropped and counted as truncated, and the frame ends with its trailer.

A crossing whose trailer leaves within the latency budget (see `Latency`_) is never stopped or cut. Its window
closes at least 129 cycles before ``D``, also when it is an inserted crossing, so its trailer leaves by
``D + 571``, and its last stub reaches the stub buffer at least 25 cycles before its last trailer word. A crossing that passes more stubs than its frame
can carry in time loses the rest, counted and flagged. With real starts just after inserted ones and
``STUB_LIMIT`` above 512 that can happen at the specified hit rate.

A hit word that arrives while no window is open is rejected as out of window (see
`Hit intake`_). It belongs to no crossing and is counted only in the layer's ``CNT_REJ_WINDOW`` counter.

Crossing number and id check
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The block keeps a 16-bit crossing counter, which is zero after reset and after resync. At a crossing start the
crossing takes the counter's value as its number and the counter then increments. If the payload of the start
command differs from the low four bits of the counter, the crossing number becomes the counter with its low
four bits replaced by the payload, the header flag ``id_mismatch`` is set and ``CNT_ID_MISMATCH`` increments.
The counter then continues from that number plus one.

Watchdog
~~~~~~~~

When ``CONTROL.watchdog_enable`` is set, the watchdog expects each crossing start within ``WD_PERIOD`` plus
``WD_TOLERANCE`` cycles of the previous one. The watchdog is armed by a real crossing start and disarmed by
reset and by resync. If no start has arrived ``WD_PERIOD + WD_TOLERANCE`` cycles after the previous start, the
block inserts a crossing start itself in the next cycle. The inserted crossing takes the next crossing number,
carries the header flag ``inserted`` and increments ``CNT_WATCHDOG``. A real crossing start that arrives within
``WD_GUARD`` cycles after an inserted one replaces it. No new crossing is opened. The inserted crossing keeps
its number, its header flag ``late`` is set, ``CNT_LATE_START`` increments, the id check is made against the
inserted crossing's number, and its readout window and idle count restart from the real start cycle. Hits
received in the inserted crossing before the real start stay in that crossing. The idle count of an inserted
crossing does not run until its guard interval has ended or the real start has arrived. A real start replaces
the inserted one only while the inserted crossing's window is still open. Otherwise it opens a new crossing.
While ``CONTROL.watchdog_enable`` is clear the watchdog's count stays at zero, so a watchdog that is enabled
between two starts counts from the cycle of the write, not from the previous start.

The watchdog timer restarts at every crossing start, inserted or real, so a start is inserted in cycle
``S + WD_PERIOD + WD_TOLERANCE + 1`` after the previous start in cycle ``S``. A real start or a resync in that
cycle wins and nothing is inserted. A late real start also restarts the watchdog timer. If a write lowers
``WD_PERIOD`` or ``WD_TOLERANCE`` below the cycles already counted since the previous start, the start is inserted
in the cycle after the new value applies. An inserted start closes an open window just as a real start does, and a
calibration command in the same cycle applies to the inserted crossing. The watchdog is disarmed while the block
is not running.

Resync and calibration
~~~~~~~~~~~~~~~~~~~~~~

A resync command closes the open window at once. That crossing is finished normally and its header carries the
flag ``resync``. The crossing counter is cleared, the watchdog is disarmed and hit words are rejected as out of
window until the next crossing start. A resync while no window is open only clears the counter and disarms the
watchdog. A calibration command sets the header flag ``calibration`` of the next crossing to start.

Configuration set
~~~~~~~~~~~~~~~~~

Every register that shapes the data (window, idle close, hit cap, ToA window, time-correction tables, and all
correlator, table-address and truncation settings) is taken as a set at each crossing start, and the crossing is
processed with that set to the end, even while the next crossing already arrives. A register write therefore
takes effect from the next crossing start. Writes to the time-correction tables and the pixel mask are applied
only while no window is open, which has the same effect.

Hit processing
--------------

Hit intake
~~~~~~~~~~

Each of the 16 buses has its own intake lane, which takes one word per cycle and never stalls. A word that
arrives outside every window is rejected as out of window. Inside a window the checks are made in this order,
and the first that fails gives the reject cause:

#. Parity. The XOR of all 32 bits must be zero.
#. Range. The column must lie in the bus's own 64 columns.
#. Duplicate. A word for the same pixel (column and row) as the previous accepted word of this bus in this
   crossing is merged into that hit. The merged hit keeps the earlier (smaller) ToA and the larger ToT, and the
   second word is counted as a duplicate reject.
#. Order. Otherwise the pixel must come strictly after the previous accepted word of this bus in this
   crossing, in column-then-row order. A word that fails does not become the previous accepted word.
#. Hit cap. At most ``HIT_CAP`` words (default 512) of a bus are accepted per crossing. Later words are
   rejected, and the trailer flag ``hit_cap_reached`` is set. A duplicate does not count towards the cap. A
   ``HIT_CAP`` of 0 rejects every word that reaches this check.

Every rejected word is counted by cause. The per-layer 16-bit saturating counters ``CNT_REJ_*`` count every
cause including out of window, and the trailer carries the per-crossing counts of the five in-window causes.

Pixel masking
~~~~~~~~~~~~~

Each lane holds a mask of its 64 x 256 pixels in a SECDED-protected SRAM of 1,024 words of 16 pixels. Pixel
(column, row) of bus ``b`` is bit ``row[3:0]`` of word ``{column - 64b, row[7:4]}``. A hit on a masked pixel is
counted as masked and goes no further. A single error in a mask word is corrected and counted in
``CNT_MASK_SINGLE``. A mask word with a double error masks nothing, so the hit passes, and it is counted in
``CNT_MASK_DOUBLE`` and flagged in the trailer (``mask_double``).

After reset the block writes every mask word as all zeros (nothing masked). You write the mask through
``MASK_ADDR`` and ``MASK_DATA``. A write is held in a one-word register of the target lane and applied only
while no window is open, and ``STATUS.mask_busy`` is set until it has been applied. A write to ``MASK_DATA``
while any lane of the same layer still has an access waiting is refused, sets ``STATUS.mask_refused``, leaves the
mask unchanged and does not advance ``MASK_ADDR``. A waiting access is held at most as long as a held table
write (see Time correction). Two ``MASK_DATA`` writes are a whole transfer apart, which is longer, so a second
write is not refused at the supported I2C rates. A ``MASK_CMD`` write that follows a ``MASK_DATA`` write in the
same transfer arrives 18 SCL periods after it, and its fetch is refused while the write still waits. A read
works the same way: writing ``MASK_CMD`` fetches the word at ``MASK_ADDR`` while no window is open, and
``MASK_DATA`` returns it once ``STATUS.mask_busy`` is clear. A
fetch returns the corrected word and counts single and double errors as a hit's read does. ``MASK_ADDR``
advances as one 14-bit value, so a run of writes continues into the next bus and layer. Because the register
address of a transfer also advances after each word, a write to ``MASK_DATA`` needs a transfer of its own.

Auto-mask
~~~~~~~~~

Each lane also has an auto-mask of eight entries, 64 per layer, that masks pixels found to fire too often.
Eight candidate slots per lane watch pixels that might qualify. A candidate counts the crossings in which its
pixel fired within a window of ``N`` crossings (``AUTOMASK_N``), and its pixel enters the auto-mask once it
has fired in ``T`` of them (``AUTOMASK_T``). A pixel is identified within its lane by its local column
(``column - 64b``) and its row, and pixels are ordered by column, then row, as on the bus.

The auto-mask works only in crossings whose configuration set has ``AUTOMASK_CONTROL.enable`` set. ``enable``,
``N`` and ``T`` belong to the configuration set taken at each crossing start, and a hit is decided with the set of
the crossing in whose window its word arrived, in whichever cycle of the window that was. ``N`` of 0 is taken
as 1. ``T`` of 0 is taken as 1 and ``T`` larger than ``N`` is taken as ``N``. In a crossing with ``enable`` clear, no
entry masks, no hit reaches a candidate, and the end-of-crossing step below is skipped, so that crossing does not
count for any candidate. Entries, candidates and the pointer keep their state.

A lane holds this state:

.. list-table::
   :header-rows: 1

   * - State
     - Content
   * - Entry (8)
     - Free, pending or active, and a pixel. An entry is pending from its write to the end of that crossing
       and masks nothing while pending.
   * - Candidate slot (8)
     - Free or in use. In use: a pixel, the hits still needed, the crossings it may still miss (slack), the
       count of crossings missed in a row (0 to 3), a repeat flag that is set once the pixel has fired in a
       crossing after the one in which it took its slot, and a flag that it fired in the current crossing.
   * - Pointer
     - Clear, or the pixel that last took a candidate slot.

Hits of an enabled crossing are taken one at a time in the order of the bus. Only a hit that the intake accepted
and that the programmed mask lets pass takes part (a merged duplicate is one hit, and a hit that passed a mask
word with a double error takes part). Because the intake accepts every pixel at most once per crossing, a
pixel fires at most once per crossing in its lane. Each such hit takes the first of these steps that applies:

#. Entry. The hit's pixel equals the pixel of an active entry. The hit is masked. It is counted as masked in the
   crossing's accounting and in ``CNT_AUTOMASK_MASKED``, and it goes no further.
#. Candidate. The hit's pixel equals the pixel of a candidate in use. The hits still needed decrease by one, the
   candidate is marked as fired in this crossing and its repeat flag is set. When the hits still needed reach
   zero the candidate qualifies (see below).
#. New candidate. The pointer is clear or the hit's pixel comes after the pointer, and a candidate slot is free.
   The hit takes a free slot with hits still needed ``T - 1``, slack ``N - T``, no crossing missed, the repeat
   flag clear, and marked as fired in this crossing. The pointer is set to the hit's pixel. With ``T`` of 1
   the candidate qualifies at once.
#. Otherwise the hit is left alone.

The hit passes on to the clusterer in steps 2 to 4, including the hit that makes its candidate qualify.

A candidate that qualifies leaves its slot at once, so the slot is free for the following hits. If the lane has
a free entry, the lowest-numbered free entry becomes pending with the candidate's pixel and
``CNT_AUTOMASK_ENTERED`` increments. If all eight entries are in use, no entry changes and
``CNT_AUTOMASK_FULL`` increments. The pixel can then take a candidate slot again and qualify again, and each time
it is counted.

At the end of every enabled crossing, after its last hit and before any hit of the next crossing, also when the
next start directly follows the window, the lane takes these steps in order:

#. If a candidate slot is free, the pointer is cleared, so the next search starts again at the first pixel of
   the bus.
#. Every pending entry becomes active. It masks from the next crossing on.
#. A candidate that fired in this crossing sets its missed count to zero. A candidate that did not fire is
   released (its slot becomes free) if its repeat flag is clear, its slack is zero or its missed count is 3.
   Otherwise its slack decreases by one and its missed count increases by one. Every fired mark is then cleared.

As a result, a candidate can miss ``N - T`` of the ``N`` crossings counted from the one in which it took its
slot, and it is released as soon as it can no longer reach ``T`` in them. It is also released after four
crossings in a row without a hit, and after the first crossing without a hit that follows its allocation, so a
pixel that fired only once holds a slot for two crossings. An entry is never released by traffic.

Because the pointer moves past every pixel that takes a slot and returns to the start only when slots are left
over, the slots sweep a busy bus from column 0 to column 63 and low columns cannot keep them filled. A pixel that
fires in every crossing of a quiet bus takes a slot in the first or second crossing in which it fires, so it is
masked from the ``T``-th or the ``(T + 1)``-th crossing after the first in which it fired. On a bus with 200
other hits per crossing spread evenly, the sweep takes about 50 crossings, so with ``N`` of 16 and ``T`` of 8
such a pixel is masked within 100 crossings.

``AUTOMASK_CONTROL.clear`` frees every entry and candidate slot of both layers and clears the pointers. It is
held until no window has been open for 16 cycles, like a mask write, and ``AUTOMASK_STATUS.clear_pending`` is set
until it has been applied, so a clear never falls within a crossing. A clear applies from the first crossing that
starts at least 8 cycles after the write and at least 24 cycles after the last cycle of the window before it. A
crossing that starts less than 8 cycles after the write, or 17 to 23 cycles after the window before it, can see
the clear or not. Counters are not cleared. A change of ``N`` or ``T`` applies to candidates that take a slot in
crossings started after the write, and candidates in use keep their counts. Reset frees every entry and
candidate, clears the pointers and sets ``enable`` to 0, ``N`` to 1000 and ``T`` to 500.

``AUTOMASK_USED0`` and ``AUTOMASK_USED1`` give the number of pending and active entries of each layer, and
``AUTOMASK_CANDIDATES0`` and ``AUTOMASK_CANDIDATES1`` the number of candidate slots in use. ``AUTOMASK_ENTRY``
registers read each entry. These registers follow the state within a few cycles, so a read during traffic can
show any state between two hits.

The entries, the candidate slots, the pointers, the per-crossing settings and the compare results of the
auto-mask are triplicated and correct themselves like the configuration registers, so one upset in them
changes no decision. The lane registers that carry a hit to the compare are shared with the data path and,
like every data pipeline, are not triplicated. An upset there can change the decision for that one hit only.

Time correction
~~~~~~~~~~~~~~~

The time of a hit relative to the crossing is

``time = clamp(ToA - TIMEWALK[layer][ToT] - OFFSET[layer][column >> 3], 0, 255)``

where ``TIMEWALK`` entries are unsigned 8-bit values, ``OFFSET`` entries are signed 8-bit values and the result
is clamped to the range 0 to 255. In the reduced build the time-walk term is zero. A table write waits until
no window is open, and a read returns the entry as applied, so a write still waiting is not yet visible.

Each layer queues up to two table writes, which are applied in the order written, so you can write a whole
table in one I2C transfer during traffic and no write is lost. The tables count as busy from a crossing start
until 16 cycles after its window closes, which is at most 783 cycles (a 512-cycle window restarted by a real
start at the end of a ``WD_GUARD`` of 255). At the fastest I2C rate (SCL half period of 12 cycles) a word
arrives every 432 cycles, so at most two writes can arrive while the tables are busy.

Hit accounting
~~~~~~~~~~~~~~

Per crossing and per layer, every received word (a word with valid inside the window) is counted exactly once as
rejected (by cause), masked or clustered:

``received = clustered + masked + rej_parity + rej_range + rej_duplicate + rej_order + rej_cap``

A clustered hit is a hit that reaches the clusterer.

Clustering
----------

Each bus is clustered on its own, in the order of its hits (column, then row). Two hits of the same bus are
neighbours when their columns differ by at most one, their rows differ by at most one and their times differ by
at most ``TOA_WINDOW`` (default 4). A cluster is a set of hits connected through neighbours, subject to the
table rule below.

A cluster is open from its first hit until the sweep has passed every pixel that could still join it. Let
``c`` be the cluster's last column and ``R`` the largest row of its hits in column ``c``. The cluster closes
when a hit of its bus arrives at a position after ``(c + 1, R + 1)`` in column-then-row order. If ``c`` is the
last column of the bus, it closes after ``(c, max(R, R') + 1)`` instead, where ``R'`` is the largest row of its
hits in column ``c - 1`` (or -1 if it has none there), because a later hit of the last column can still touch
the column before it. Every open cluster closes at the end of the crossing.

Each bus has an open-cluster table of 64 entries. An open cluster takes one entry. When a hit has open
neighbours in ``n`` different clusters (``n >= 2``), it merges them into one, which keeps one entry, and each
of the other ``n - 1`` entries stays taken as an absorbed entry. An absorbed entry is taken for every later hit in
column ``c`` or ``c + 1``, where ``c`` is the column of the merging hit, and is free for every hit in column
``c + 2`` or later, whether or not the merged cluster has closed in between. A closed cluster takes no entry.

A hit that has no open neighbour is tested after the closes due at its position. If the open clusters plus the
absorbed entries then taken number 64 or more, the hit leaves at once as a one-pixel cluster with the overflow
flag set and is counted in the trailer (``table_full_clusters``) and in ``CNT_CLUSTER_TABLE_FULL``. Such a
hit takes no entry, joins no later cluster and is never treated as a fragment, even in the first or last
column of its bus. Otherwise it opens a new cluster, which takes an entry.

For example, bus 0 hits at ``(0, 0)`` and ``(0, 2)`` with equal times open two clusters, and a hit at ``(1, 1)`` merges
them. From then on one cluster is open and one entry is absorbed, so two entries are taken for every hit in
column 1, and one from the first hit in column 2 or later. An entry absorbed in column 62 or 63 of the bus
therefore stays taken until the end of the crossing. At the end of the crossing every open cluster closes and
every absorbed entry is released, so each crossing starts with all 64 entries free. The rule depends only on
the hit list of the bus.

A cluster record contains:

* the center in half-pixels, ``col_half = col_min + col_max`` (0 to 1,022) and ``row_half = row_min + row_max``
  (0 to 510),
* the width class ``min(col_max - col_min + 1, 4) - 1``,
* the earliest time of its hits,
* the sum of its ToT values, saturating at 255,
* the wide flag, set when the cluster spans more than four columns or more than four rows.

Boundary merge
~~~~~~~~~~~~~~

A cluster that has a hit in the first or last column of its bus is a fragment. Fragments go through the layer's
boundary merger, which joins fragments across the seven boundaries between neighbouring buses. The sensor edges
(column 0 and column 511) have no partner, so their fragments leave alone.

The merge works on boundary runs. A run of a fragment is a maximal set of consecutive rows in which the fragment
has hits in the boundary column. Its time is the earliest time of those hits. At the boundary between bus
``b - 1`` and bus ``b``, the left runs are those in column ``64b - 1`` and the right runs those in column
``64b``. Both lists are taken in order of their first row, and a pointer walks each list:

#. Left run ``L`` and right run ``R`` are a pair when their rows overlap or touch
   (``L.first <= R.last + 1`` and ``R.first <= L.last + 1``), their times differ by at most ``TOA_WINDOW``,
   neither fragment is wide and neither has already been merged at this boundary.
#. A pair merges the two fragments into one cluster.
#. The pointer of the run with the smaller last row then advances, and both advance when the last rows are
   equal.

A fragment can have several runs on either side. It therefore merges at most once at each boundary, an unmerged
fragment leaves once its last run has been walked, and the result depends only on the hit lists. A
merged cluster has the union of the two bounding boxes, the earlier time, the saturating sum of ToT and a width
class and wide flag from its new extent. Each merge is counted in the trailer (``fragments_merged``). A
cluster's region is the region of its center, ``col_half >> 7``.

Each merger keeps the fragments of its two sides in two SRAM stores, one SECDED-protected word per fragment,
and reads a fragment's word once for each of its runs. The word is read when the run is fetched, not when the
walk reaches it. Each side takes the runs offered by its clusterer into a two-entry input buffer, which accepts
a run whenever it is not full, and a run is fetched as it leaves that buffer. Each side fetches its runs in walk order, no earlier than the write of their fragment's word,
and holds at most seven fetched runs on the left and five on the right that the walk has not yet passed
(an end-of-crossing marker counts as a run). A run whose fragment is one of the last four fragments written
on its side when the run is fetched takes the word from the write path instead, so that read cannot see a
store error, and neither can a fetched run see an error that arises after its fetch. A single
error in a word read from a store is corrected and counted in ``CNT_FRAG_SINGLE``, and the merge goes on as if
the word were intact. A word read with a double error is counted in ``CNT_FRAG_DOUBLE`` and sets the trailer
flag ``fragment_double`` of the fragment's crossing. The run that read it takes no part in any pair, and from
that run on its fragment neither merges nor leaves alone at that boundary. A fragment that had not already
merged there is therefore dropped and appears in no cluster count of the trailer. The walk itself is
unchanged, so a run on the other side that would have paired with the dropped fragment can pair with the next
candidate. Both counters count store reads, so a fragment whose word has an error is counted once for each of
its runs that read the word from a store.

Each clusterer keeps the rows of its boundary columns in SRAM, by groups of four rows (rows ``4g`` to
``4g + 3``), one SECDED-protected word per group, crossing slot and column. The word of a group that has a hit
is written once, when the column has moved past the group or the column is complete, and it is read once, when
its runs are walked, in row order. A single error in a word read is corrected and counted in ``CNT_EDGE_SINGLE``, and the walk goes
on as if the word were intact. A word read with a double error is counted in ``CNT_EDGE_DOUBLE`` and sets the
trailer flag ``edge_double`` of its crossing. Its rows and every later row of that column are then taken as
empty at that boundary for that crossing: the run list of that side ends with the last row above the word,
and the words below it are not counted. The fragments keep their records, so a fragment whose largest row in
that column is in the word or below it is never passed and leaves only if it merges through an earlier run. A
fragment that had not merged is therefore dropped and appears in no cluster count of the trailer. The walk
ends as usual, so the crossing's frame is never held back by an edge-column error.

Wide clusters are counted per crossing and never form stubs.

Body queues
~~~~~~~~~~~

Clusters that touch no bus boundary wait for their region output in a queue of their bus, which holds two
clusters per SRAM word, each as its own SECDED code word. A word read with a single error is corrected and
counted once in ``CNT_QUEUE_SINGLE``, whichever of its two clusters had the error. A word read with a
double error is counted once in ``CNT_QUEUE_DOUBLE``. Each cluster read with a double error is dropped
when it reaches the head of the queue, sets the trailer flag ``queue_double`` of its crossing, and appears in
no cluster count of the trailer. A word is read before its clusters reach the head, so it can be counted
while the crossing before theirs is still leaving.

Cluster stores
--------------

Each layer has a store that holds, per crossing and per region, up to 256 clusters. A cluster is not stored
when it can never form a stub, which is when it is wide, when a bottom cluster's time is outside
``[RT_EDGE0, RT_EDGE4)``, or when a top cluster's time is outside ``[RT_EDGE0 + DT_MIN, RT_EDGE4 - 1 + DT_MAX]``
with ``DT_MAX = DT_MIN + (8 << DT_SHIFT) - 1``. Such clusters are counted in ``clusters_discarded``. A cluster
that finds its region full is dropped and counted in ``store_region_full``. A stored word read back with a
double error is dropped by the lane that read it and counted in ``store_double``. The limit of 256 per region is
the store's, and it applies even while other regions have room.

The store is double-buffered by crossing. If a crossing's first cluster needs the buffer of a crossing that is
still being correlated, the correlation of the older crossing stops at once. A crossing in which a layer stores
no cluster takes the buffer when that layer has finished clustering it, with the same effect. Its bottom clusters not yet
processed are counted in ``bottoms_unprocessed`` and its trailer flag ``correlation_aborted`` is set exactly when
that count is not zero. A crossing that reaches its correlation deadline (see `Readout window`_) is stopped in the
same way, whether its correlation is running or has not started. A bottom cluster counts as processed once it has been compared, or once its word was
read back with a double error and dropped, so the stored bottom clusters of an aborted crossing equal the
processed ones plus ``bottoms_unprocessed``. A bottom cluster whose read was still in flight at the abort is not
processed. Bottom clusters already
compared still give their stubs. An abort that comes after every bottom cluster has been compared counts zero
and never affects the next crossing. Both layers end a crossing within a few hundred cycles of each other, so
one layer never runs two crossings ahead of the other. A lane compares at most one bottom cluster per cycle.

Store errors are counted per read, as the fragment store errors are. Every read of a word with a single error
is corrected and counted in ``CNT_STORE_SINGLE``. Every read of a word with a double error is counted in
``CNT_STORE_DOUBLE`` and in the ``store_double`` of the crossing, and the lane that made the read drops the
cluster. ``CNT_STORE_DOUBLE`` therefore advances by exactly the ``store_double`` of each crossing. A bottom
cluster is read once, by the lane of its own region, unless the correlation is aborted first. A top cluster of
region ``r`` can be read by the lanes of regions ``r - 1``, ``r`` and ``r + 1``, at most once by each in a
crossing, so the word of a top cluster is counted up to three times.

A lane reads the stores only while it has bottom clusters left to compare. A lane whose region stores no bottom
cluster reads nothing, and an aborted correlation stops reading. Lane ``r`` reads every top cluster ``T`` for
which one of its compared bottom clusters ``B`` has ``|T.col_half - B.col_half - REGION_OFFSET[r]| <=
BEND_WINDOW``, whatever their rows and times. Whether it reads the other top clusters of regions ``r - 1`` to
``r + 1`` is not specified. A top cluster that a double error removes from the candidates of a bottom cluster has
therefore been read by that bottom cluster's lane, and its crossing reports ``store_double`` above zero.

Stub formation
--------------

A stub pairs a bottom cluster ``B`` with a top cluster ``T`` of the same crossing. ``r`` is the region of ``B``.
The pair is a candidate when all of these hold:

* ``bend = T.col_half - B.col_half - REGION_OFFSET[r]`` satisfies ``|bend| <= BEND_WINDOW`` (at most 15).
  ``REGION_OFFSET`` is a signed 5-bit value in half-pixels.
* ``|T.row_half - B.row_half| <= ROW_TOLERANCE``.
* ``dt = T.time - B.time`` satisfies ``DT_MIN <= dt <= DT_MAX``, and its bin is ``(dt - DT_MIN) >> DT_SHIFT``
  (0 to 7).
* ``B.time`` lies in relative-time bin ``k`` (0 to 3), the one with ``RT_EDGE[k] <= B.time < RT_EDGE[k+1]``.
  The edges must be programmed in increasing order. Otherwise the bin is the highest ``k`` with
  ``RT_EDGE[k] <= B.time``.

``T`` can lie in region ``r``, ``r - 1`` or ``r + 1``. Region 0 has no left neighbour and region 7 no right
neighbour, and the search never wraps. Each bottom cluster keeps its best two candidates, ranked by smaller
``|bend|``, then smaller ``|dt|``, then smaller ``bend``, then smaller ``dt``. Candidates that are equal in all
four give identical stubs, so which one is kept does not matter.

Each lane compares a bottom cluster with a window of top clusters held in four row bands of 32 entries. Band
``b`` (0 to 3) is the band of the clusters with ``row_half >> 7 = b``. A top cluster enters its own band only, and
each bottom cluster is compared with every band that the rows ``B.row_half - ROW_TOLERANCE`` to ``B.row_half +
ROW_TOLERANCE`` reach, all in the same cycle, so every top cluster that can pair with ``B`` is compared with it
exactly once. A top cluster is never held in two bands, because a top near a band edge held twice would fill a
band beyond its 32 entries under an evenly spread load at a row tolerance of 2 to 8.

The clusters of a region arrive in closing order, which can trail center order by up to six half-pixels, so a
band also holds top clusters a little outside the bend window. A crossing is window limited when, for some stored
bottom cluster ``B`` of region ``r`` and some band ``b``, more than 32 stored top clusters of regions ``r - 1`` to
``r + 1`` enter band ``b`` and have ``T.col_half - B.col_half - REGION_OFFSET[r]`` from ``-BEND_WINDOW - 6`` to
``BEND_WINDOW + 12``. The window capacity is therefore 32 such top clusters per band. When no region holds more
than 256 clusters and they are spread evenly over the region's columns and rows (four per column, 64 rows apart),
a band holds about 25 of them, so no such crossing is window limited at any bend window and row tolerance.

A top cluster is dropped from the window only in a window-limited crossing. Every dropped top cluster is counted
once in ``window_dropped``, even when it misses several bands, and the crossing is flagged (``window_overflow``).
In a window-limited crossing, which top clusters are dropped, and whether any are, is not specified. In any other
crossing ``window_dropped`` is zero and every candidate is formed.

Acceptance table
----------------

Each candidate is looked up at the 15-bit address ``{r[2:0], bend[4:0], dt_bin[2:0], rt_bin[1:0],
width_class[1:0]}``, where ``bend`` is two's complement and ``width_class`` is the bottom cluster's. The table
word is ``address[14:4]`` and the entry is bits ``4e + 3`` to ``4e`` of that word for ``e = address[3:0]``.
An entry is ``{accept, quality[2:0]}``. A candidate whose entry has ``accept`` set gives a stub that passes.

The table is held in two banks. Lookups use the active bank and you write the shadow bank. Every table word is
SECDED protected. A single error found at lookup is corrected and counted (``CNT_TABLE_SINGLE``). A double error
at lookup applies ``DEFAULT_DECISION`` as the entry, is counted (``CNT_TABLE_DOUBLE`` and the trailer's
``table_double``) and flags the crossing.

After reset the block writes every word of both banks as zeros (reject everything). You write the shadow bank
through ``TABLE_ADDR`` and ``TABLE_DATA0`` to ``TABLE_DATA3``. The write of ``TABLE_DATA3`` stores the 64-bit
word ``{TABLE_DATA3, TABLE_DATA2, TABLE_DATA1, TABLE_DATA0}`` at ``TABLE_ADDR`` and increments ``TABLE_ADDR``.

A swap makes the shadow bank active and the active bank shadow. You request it with the table-swap fast command
or ``CONTROL.swap_request``. While the block is not running the swap takes effect at once, which is how the first
table is installed. While running, the request is attached to the next crossing start, and that crossing and
every later one are looked up in the new bank. No crossing is ever looked up in two banks. The header flag
``bank_select`` gives the bank a crossing used. A shadow write is refused, sets ``STATUS.shadow_refused`` and
increments ``CNT_SHADOW_REFUSED`` before start-up has finished, during a readback, and from a swap request until
the first crossing with the new bank has begun its lookups. A second request while one is pending is ignored and
counted in ``CNT_SWAP_IGNORED``. Crossings already started finish their lookups even if ``run_enable`` is
cleared. Before you swap while the block is stopped, wait until the last frame has been sent, because a crossing
still in flight uses the bank it started with.

A scrubber reads every word of the active bank in turn, one cycle in 16 on each region macro, and writes a
corrected word back in the next slot. A sweep of the bank takes 4,096 cycles. A corrected word is counted in
``CNT_SCRUB_SINGLE`` and a word with a double error in ``CNT_SCRUB_DOUBLE``, and the latter is not written back.

``CONTROL.readback_start`` reads both shadow banks from word 0 to word 2,047 and computes a CRC-16 per copy over
the corrected data, each word taken as two 32-bit words, upper first, with the same polynomial and initial value
as the frame CRC. A word with a double error enters the CRC with its 64 data bits as read, uncorrected, so the
CRC differs from that of the written table unless both flipped bits are check bits. ``STATUS.readback_busy`` is
set until one pass completes. A shadow write during the pass is refused, as above, and does not disturb it. A
swap request during the pass restarts it from word 0 once the swap has taken effect, and the pass then reads
the new shadow bank. A start while a readback runs is ignored. The results are read from ``READBACK_CRC0`` and
``READBACK_CRC1``. ``STATUS.readback_single`` and ``STATUS.readback_double`` tell whether the pass found a
corrected or an uncorrectable word in either copy. These four values follow the pass as it runs, start again
from 0xFFFF and zero when it starts or restarts, and hold its result once ``STATUS.readback_busy`` has cleared.
After reset the CRC registers read 0xFFFF. Readback errors are not counted in the counters, and the readback
writes nothing back.

Stub packing
------------

Passed stubs are collected into a 1,024-stub buffer. A passed stub is truncated when the buffer is full or when
its crossing already has ``STUB_LIMIT`` stubs in the buffer (default 600). The buffer is managed in words of
four stubs, so it counts as full with 1,021 to 1,024 stubs in it. Each stub in the buffer has its own
SECDED code and is checked once, when it is read for sending. A single error is corrected and counted in
``CNT_STUB_BUFFER_SINGLE``, so both stub-buffer counters count stubs, not buffer words. A stub read from the
buffer with a double error is dropped, counted in ``CNT_STUB_BUFFER_DOUBLE``, counted as truncated and flagged
(``stub_buffer_double``). A stub that its crossing passes from the crossing's correlation deadline on is
truncated (see `Readout window`_). When a crossing's frame is cut at its frame deadline, the stubs of that
crossing still in the buffer are dropped at once and counted as truncated, and its frame ends with its trailer.
The stub already on its way to the output is still sent. The trailer counts passed, emitted and truncated stubs,
and ``stubs_emitted + stubs_truncated = stubs_passed`` always holds. Which stubs of a crossing are truncated
is not specified.

Spy readout
-----------

The spy readout copies the raw words of one bus in a sampled fraction of crossings to the output. It is present
when ``OPTIONS.spy`` is set. With the option absent the spy registers and counters read zero and no spy segment
is ever sent.

Sampling
~~~~~~~~

A crossing is sampled when ``SPY_CONTROL.enable`` is set at its start and its crossing number ``n`` satisfies
``n mod 2^SPY_RATIO = 0`` (``SPY_RATIO`` 0 to 15, so 0 samples every crossing). The number is the one the
crossing takes at its start, after the id check. A late real start that changes the number of an inserted
crossing does not change the decision, while the segments carry the final number. ``SPY_SELECT`` gives the
spied bus, and it and ``SPY_RATIO`` are taken at the crossing start like the configuration set.

A sampled crossing is captured unless it is skipped. The spy buffer holds two captures of up to 512 words each.
A capture holds its place from its crossing start until the last word of its last segment has been sent. For
this rule a word that is on ``out_data_o`` no later than five cycles after the crossing-start command counts as
sent before that start. A sampled crossing that starts while two captures hold their places is skipped: it gives no segment and
increments ``CNT_SPY_SKIPPED``. Every captured crossing increments ``CNT_SPY_CAPTURES``, so captures plus
skips equal the sampled crossings. Whether a crossing is skipped depends on how quickly the earlier segments
leave, which depends on the stub frames. A sampled crossing is never skipped when every segment of the
captures before it has been sent by its start.

Captured words
~~~~~~~~~~~~~~

A capture holds every word that arrives on the spied bus while the crossing's window is open, which is exactly
the words counted as ``received`` for that bus, in arrival order and with all 32 bits as on the pins. Rejected
words are included, whatever the cause, and so are duplicates and masked hits. Words outside the window are
not captured. The first 512 words are kept. Later words are dropped, counted in ``CNT_SPY_DROPPED`` and
reported in the segments as ``dropped`` with the ``truncated`` flag. Because a window is at most 512 cycles
long, only an inserted crossing that a late real start extends can drop words.

Sending
~~~~~~~

A capture of ``k`` kept words is sent as ``max(1, ceil(k / 16))`` segments once its window has closed. Segment
``s`` holds words ``16s`` to ``min(16s + 15, k - 1)``, so a capture with no word gives one segment with
``count`` 0. Captures are sent in crossing order and the segments of a capture in order. The segments of a
crossing can go out before, between or after the stub frames of that and later crossings, and never inside a
stub frame.

A segment starts only where the rule of `Raw segments and stub frames`_ allows, and once started it is sent
to its end. Each segment sent increments ``CNT_SPY_SEGMENTS``.

The spy buffer is SRAM with SECDED on every word. A single error in a word read for sending is corrected and
counted in ``CNT_SPY_SINGLE``. A word read with a double error is sent with the data bits as read, sets the
segment's ``double_error`` flag and increments ``CNT_SPY_DOUBLE``. Each word is read once for sending, so both
counters count words sent.

The buffer has two halves of 512 words, and each capture takes one half, half 0 for the first capture after
reset and then the halves in turn. Kept word ``k`` of a capture (from 0) is written to word ``k`` of its half.
A word sampled from the spied bus at clock edge ``t`` is written into the buffer at edge ``t + 4``. The last
write of a capture is therefore at most four edges after the last edge of its window, and no word of the capture
is written again until the half has been freed. The words of a segment are read in order, one per cycle, each
three edges before it appears on ``out_data_o``. A word is never read before its window has closed.

Clearing ``SPY_CONTROL.enable`` stops new captures. A capture in progress is completed and every held capture
is sent. A resync or a clear of ``CONTROL.run_enable`` closes the window as usual, which ends the capture
normally, and its segments are sent. A reset discards every capture. A segment that is being sent when the
reset starts is cut off, and the output sends idle words from then on.

Triggered readout
-----------------

The triggered readout buffer keeps the raw words of the last crossings of every bus and sends one crossing in
full when a trigger command asks for it. It is present when ``OPTIONS.trigger`` is set. With the option absent
the trigger command is an invalid word, counted in ``CNT_FCMD_INVALID``, the trigger registers and counters
read zero, and no trigger segment is ever sent.

Ring
~~~~

Each of the 16 buses has a ring of four slots of 512 words. Every word that is counted as ``received`` for the
bus while a window is open (the same words that the spy captures, see `Captured words`_) is written into the
slot of its crossing, in arrival order and with all 32 bits as on the pins. The first 512 words of a bus in a
crossing are kept. Later words, which only an inserted crossing that a late real start extends can have, are
not kept and mark that bus of that crossing as truncated. The kept count of every bus is final at the end of
the crossing's window.

The slot being written is common to all buses. After reset it is slot 3. At every crossing start, real or
inserted, it moves to the next slot in the order 0, 1, 2, 3, 0 that is not held, so the first crossing after
reset takes slot 0. A late real start that replaces an inserted one does not move it, and neither does a
resync. The slot being written is never held.

Triggers
~~~~~~~~

A trigger command names the crossing that started ``TRIGGER_LATENCY`` crossing starts before the latest one
(1 to 3, and 0 is taken as 1). Every real and every inserted start is counted, except a late real start that
replaces an inserted one. An inserted start can fall in the cycle of a trigger command, and it then counts as
the latest start. With a latency of 1, for example, a trigger names the crossing before the one whose window
is open or was opened last. The named crossing's window has therefore always ended.

A trigger is resolved in the cycle in which it is decoded, by the first rule of this table that applies.
``TRIGGER_CONTROL`` and ``TRIGGER_LATENCY`` are read in that cycle.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Condition
     - Outcome
   * - ``TRIGGER_CONTROL.enable`` is clear
     - Refused, ``CNT_TRIG_REFUSED_OFF`` increments.
   * - The named crossing is not in the ring: ``TRIGGER_LATENCY`` or fewer starts have been counted since
       the last reset or resync, or a later crossing has taken its slot, by a start in the same cycle
       included
     - Refused, ``CNT_TRIG_REFUSED_GONE`` increments.
   * - The named crossing is already held, or two crossings are held
     - Refused, ``CNT_TRIG_REFUSED_BUSY`` increments.
   * - Otherwise
     - The crossing's slot is held. The crossing is sent at once if no crossing is being sent, and otherwise
       waits until the one being sent has ended.

Every decoded trigger increments ``CNT_TRIG_RECEIVED``. A held crossing increments ``CNT_TRIG_SERVED`` when
the last word of its last segment is sent, and its slot is released in that cycle. At most two crossings are
held, one being sent and one waiting, so at least two slots keep rotating. While no crossing is held and no
counter has saturated, ``CNT_TRIG_RECEIVED`` equals the sum of ``CNT_TRIG_SERVED``, the three refusal counters
and ``CNT_TRIG_DROPPED``.

A resync takes every crossing in the ring out of trigger matching, so a trigger after it can name only
crossings that started after it. The crossing being sent stays held until its last segment has been sent. A
crossing that waits to be sent is dropped, its slot is released and ``CNT_TRIG_DROPPED`` increments. Clearing
``CONTROL.run_enable`` stops new triggers, because fast commands are then ignored, but a readout goes on. A
reset releases every slot, and a segment that is being sent is cut off.

Segments
~~~~~~~~

A held crossing is sent as trigger segments (see `Trigger segments`_), each with up to 16 words of one bus.
Bus lane ``l`` is ``8 * layer + bus``. The segments go in rounds. Round ``k`` sends segment ``k`` of every lane
whose kept count is greater than ``16k``, in lane order from 0 to 15, and that segment holds the lane's kept
words ``16k`` to ``min(16k + 15, kept - 1)``. A crossing in which no bus kept a word gives one segment of lane
0 with no hit word. The last segment of the crossing carries the ``last`` flag and the kept count of every bus.

The ring is SRAM with SECDED on every word. A bus's ring is read only in cycles in which that bus writes
nothing, through a prefetch queue of one segment, so under full load its words are read between windows. A
word read with a single error is corrected and counted in ``CNT_TRIG_SINGLE``. A word read with a double
error is sent with the data bits as read, sets the segment's ``double_error`` flag and increments
``CNT_TRIG_DOUBLE``. Each word is read once, shortly before it is sent, and both counters count words sent. Each segment
sent increments ``CNT_TRIG_SEGMENTS``.

Trigger rate
~~~~~~~~~~~~

Trigger segments use the link only where stub frames leave it free (see `Raw segments and stub frames`_). The
rate that the link sustains is set by full load at the minimum crossing spacing of 640 cycles with about 500
stubs passed in every crossing. The stub frame then ends about 615 cycles after the crossing's last hit, which
leaves about 30 cycles before the next window end. A segment of 16 words takes 24 cycles of the link with its
request and grant, so two segments start in each spacing. A full-load crossing has 512 words on every bus, which is 512
segments, so it takes 256 spacings (about 164,000 cycles, or 1.7 ms) to send. At full load the link therefore
sustains one trigger in 256 crossings, and triggers beyond that rate find two crossings held and are refused
and counted in ``CNT_TRIG_REFUSED_BUSY``. At 960-cycle spacing under the same load 14 segments start in each
spacing, and a full-load crossing takes about 37 spacings.

Occupancy histograms
--------------------

The histograms count the hits of each column of both layers in 1,024 bins of 16 bits, one per column per
layer. They are present when ``OPTIONS.histograms`` is set. With the option absent the histogram registers
read zero.

Counting
~~~~~~~~

A crossing is counted when at its start ``HIST_CONTROL.enable`` is set and either ``HIST_CROSSINGS`` is zero
or ``HIST_COUNT`` is below ``HIST_CROSSINGS``. ``HIST_COUNT`` then increments, saturating at 65,535.
``HIST_STATUS.done`` is not sticky. It reads one whenever ``HIST_CROSSINGS`` is not zero and ``HIST_COUNT`` is at
least ``HIST_CROSSINGS``, and no further crossing is counted while it is set.

In a counted crossing every word that the intake accepts (see `Hit intake`_) adds one to the bin of its column
in its layer. Rejected words, including duplicates, are not counted. Masking does not matter, so a word on a
masked pixel is counted. A bin saturates at 65,535.

``HIST_STATUS.busy`` is set from the start of a counted crossing until the last of its words has been added to
the bins, which is a few cycles after its window closes.

Reading and clearing
~~~~~~~~~~~~~~~~~~~~

Bin ``{layer, column}`` is addressed by ``HIST_ADDR``. A read of any address from 0x0680 to 0x06FF
(``HIST_DATA``) returns the bin at ``HIST_ADDR`` and then increments ``HIST_ADDR``, wrapping from 1,023 to 0,
so one read transfer can read up to 128 bins in turn. The value is sampled when the read of the word begins.

A read while a crossing is being counted returns the bin as it stands. It contains the words of that crossing
that have already been added, and the words of the column that a bus is still receiving are added only when the
bus moves to another column or the window closes. To read a consistent set, clear ``HIST_CONTROL.enable`` and
wait until ``HIST_STATUS.busy`` is clear. This freezes the bins, and a crossing already being counted is
completed first.

Writing one to ``HIST_CONTROL.clear`` sets every bin and ``HIST_COUNT`` to zero in one cycle. A reset also sets
every bin and ``HIST_COUNT`` to zero. ``CONTROL.clear_counters`` clears the ``CNT_*`` counters only and changes
neither the bins nor ``HIST_COUNT``. A clear during a
counted crossing does not stop it. The bins then hold the words that are added after the clear, and
``HIST_COUNT`` stays zero for that crossing.

Output frames
-------------

Each crossing gives exactly one stub frame, in crossing order, even when it has no stub. Spy segments (see
`Spy segments`_) are sent between stub frames. Between frames the output sends idle words.

.. list-table::
   :header-rows: 1

   * - Word
     - ``out_ctrl_o``
     - Content
   * - idle
     - 1
     - ``0xBCBCBCBC``
   * - header
     - 1
     - ``{4'h1, frame_type[3:0], 2'b00, bank_select, calibration, resync, inserted, late, id_mismatch,
       number[15:0]}``, with frame type 0 for a stub frame, 1 for a spy segment and 2 for a trigger segment
   * - stub
     - 0
     - ``{col_half[9:0], row_half[8:0], bend[4:0], dt_bin[2:0], rt_bin[1:0], quality[2:0]}`` of the bottom
       cluster and the candidate. The order of stubs within a frame is free.
   * - trailer header
     - 1
     - ``{4'h2, 12'h000, number[15:0]}``
   * - trailer body
     - 0
     - 16 words of two 16-bit fields each, upper field first, in the order below

Trailer body fields, in order:

.. list-table::
   :header-rows: 1

   * - Fields
     - Content
   * - 1 to 8
     - layer 1 (top): received, clustered, masked, rej_parity, rej_range, rej_duplicate, rej_order, rej_cap
   * - 9 to 16
     - layer 0 (bottom): the same
   * - 17, 18
     - clusters of layer 1, clusters of layer 0 (after boundary merge)
   * - 19 to 30
     - fragments_merged, wide_clusters, table_full_clusters, clusters_discarded, store_region_full,
       store_double, window_dropped, bottoms_unprocessed, stubs_passed, stubs_emitted, stubs_truncated,
       table_double
   * - 31
     - error flags
   * - 32
     - CRC-16

Every count is the crossing's own and saturates at 65,535. Fields 17 and 18 count every cluster after the
boundary merge, wide and table-full clusters included. The counts that are not split by layer are the sums
of both layers. Idle words can appear inside a frame, and they are skipped by the CRC. The error flags are, from bit 15 down:
``stub_buffer_double``, ``mask_double``, ``stub_truncated``, ``table_double``, ``correlation_aborted``,
``window_overflow``, ``store_double``, ``store_region_full``, ``cluster_table_full``, ``hit_cap_reached``,
``fragment_double`` (bit 5), ``queue_double`` (bit 4), ``edge_double`` (bit 3) and three zero bits. Each flag is set when the matching event happened in the
crossing. ``window_overflow`` is set exactly when ``window_dropped`` is not zero.

The CRC-16 uses the polynomial 0x1021 and the initial value 0xFFFF, with no reflection and no final XOR. It
covers every word of the frame from the header to the last trailer body word, each taken most significant bit
first, where the last word contributes only its upper 16 bits. ``out_ctrl_o`` is not covered.

Spy segments
~~~~~~~~~~~~

A spy segment carries up to 16 raw hit words of one captured crossing (see `Spy readout`_). Its words are:

.. list-table::
   :header-rows: 1

   * - Word
     - ``out_ctrl_o``
     - Content
   * - header
     - 1
     - ``{4'h1, 4'h1, last, layer, bus[2:0], 3'b000, number[15:0]}``
   * - hit words
     - 0
     - 0 to 16 captured words, in capture order
   * - trailer header
     - 1
     - ``{4'h2, 12'h000, number[15:0]}``
   * - trailer body 1
     - 0
     - ``{3'b000, segment[4:0], 3'b000, count[4:0], dropped[15:0]}``
   * - trailer body 2
     - 0
     - ``{flags[15:0], crc[15:0]}``

``number`` is the crossing number of the captured crossing, equal to the one in its stub frame header.
``layer`` and ``bus`` name the spied bus. ``segment`` counts the segments of the capture from 0, ``last`` is set
on its final segment and ``count`` is the number of hit words in this segment. ``dropped`` is the number of
words of the capture that did not fit in the spy buffer, the same in every segment of the capture. The flags
are ``double_error`` (bit 15), set when a hit word of this segment was read from the spy buffer with a double
error, and ``truncated`` (bit 14), set in every segment of a capture whose ``dropped`` is not zero. The other
flag bits are zero. The CRC is computed as in a stub frame, over the header to the upper half of trailer body
2, and idle words inside a segment are skipped by it.

Trigger segments
~~~~~~~~~~~~~~~~

A trigger segment carries up to 16 raw words of one bus of a triggered crossing (see `Triggered readout`_).
Its words are:

.. list-table::
   :header-rows: 1

   * - Word
     - ``out_ctrl_o``
     - Content
   * - header
     - 1
     - ``{4'h1, 4'h2, last, layer, bus[2:0], 3'b000, number[15:0]}``
   * - hit words
     - 0
     - 0 to 16 kept words of the bus, in arrival order
   * - count words
     - 0
     - only in the segment with ``last`` set: 8 words, word ``i`` being ``{kept[2i][15:0], kept[2i+1][15:0]}``
       for lanes ``2i`` and ``2i + 1``
   * - trailer header
     - 1
     - ``{4'h2, 12'h000, number[15:0]}``
   * - trailer body 1
     - 0
     - ``{3'b000, segment[4:0], 3'b000, count[4:0], kept[15:0]}``
   * - trailer body 2
     - 0
     - ``{flags[15:0], crc[15:0]}``

``number`` is the crossing number of the triggered crossing, equal to the one in its stub frame header.
``segment`` counts the segments of this bus in the crossing from 0, ``count`` is the number of hit words in
this segment and ``kept`` the number of words of this bus kept in the crossing (0 to 512). The flags are
``double_error`` (bit 15), set when a hit word of this segment was read with a double error, and
``truncated`` (bit 14), set in every segment of a bus that had more than 512 words in the crossing. The other
flag bits are zero. The CRC is computed as in a stub frame, over the header to the upper half of trailer body
2, and idle words inside a segment are skipped by it. A segment has at most 28 words.

Raw segments and stub frames
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Spy and trigger segments are raw segments, and stub frames go first. A raw segment starts only in a cycle in
which no stub frame is being sent or waiting to be sent, and never from the last cycle of a window until the
last word of that crossing's stub frame has been sent. At the pins, the header of a raw segment appears on
``out_data_o`` at most 10 cycles after the last cycle of a window whose stub frame has not been sent, and a
segment that is in progress then has at most 28 words, plus any idle words inside it. It ends well before
the crossing can offer its first stub (at least 55 cycles after the window's last cycle in the top-level
tests), so a raw segment never delays a stub frame. The link's free cycles between
the end of a stub frame and the next window end still carry segments. When a spy segment and a trigger
segment are both ready, they go in turn, the spy first after reset.

Latency
-------

Under the conditions of the budget below, the last trailer word of a crossing that passes at most 512 stubs leaves
within 700 cycles of the crossing's last hit. Latency is counted from the cycle of the last hit word on
``hit_valid_i`` to the cycle of the last trailer body word on ``out_data_o``. The budget below holds when the last
cycle of the window falls within 16 cycles of the last hit (through ``IDLE_CLOSE`` or the window length) and the
stored clusters are spread evenly over the regions (at most 256 per region, as in `Stub formation`_), at any
``BEND_WINDOW`` and ``ROW_TOLERANCE`` with the same ``REGION_OFFSET`` in every region.

.. list-table::
   :header-rows: 1
   :widths: 22 60 10

   * - Stage
     - From and to
     - Budget
   * - Idle close
     - last hit to the last cycle of the window
     - 16
   * - Flush
     - window end through intake, masking and time correction
     - 7
   * - Merge
     - last column closed in every clusterer and boundary merge, until both layers have finished the crossing
     - 30
   * - Store
     - last cluster written to the lanes' start
     - 4
   * - Window fill
     - lanes' start to the first bottom cluster compared in the slowest lane
     - 64
   * - Comparison and ranking
     - first bottom cluster compared to its candidates offered to the table
     - 8
   * - Table lookup
     - first candidate offered to the first accepted stub, 4 cycles plus one for each candidate of the lane looked
       up before it
     - 28
   * - Packer
     - first accepted stub to the first stub offered to the framer, through the input slice
     - 7
   * - Framer
     - first stub offered to the last trailer word: the header, one word per stub, the idle words inside the frame
       and 17 trailer words
     - 530
   * - Total
     -
     - 694

Crossing 1 of ``even_regions_wide_latency`` (256 clusters per region and layer, ``BEND_WINDOW`` 15,
``ROW_TOLERANCE`` 511, 512 stubs passed) ends 685 cycles after its last hit, and the same load with
``REGION_OFFSET`` -16 in every region 693 cycles (``make test``, ``even_regions_offset_low_latency``).

The window fill is the time a lane needs to take in every top cluster that its first bottom cluster can reach:
the left neighbour's tail band, read from the SRAM, and about ten columns of its own region, most of them from
a copy in flops of the region's first 32 body clusters, which the lane takes in beside the SRAM reads. Once
the first stub word has left, the lanes deliver accepted stubs faster than one per cycle on average, and the
budget of the framer assumes no idle word inside the frame. Each idle word adds one cycle. When region offsets differ between neighbours, a region's SRAM serves a longer tail band to one
lane while its own lane waits, and the window fill grows by up to the difference of the two bands (about 60
cycles between a region with ``REGION_OFFSET`` 15 and a right neighbour with -16 at ``BEND_WINDOW`` 15).

The Merge budget holds only while few clusters and boundary runs are left to pass after the window end. Every
clusterer emits one cluster per cycle, every region output and store region takes one cluster per cycle, and
each boundary merger walks at most one left run per cycle. The walk of a boundary reaches a first-column
fragment only once that fragment has closed, and a fragment with no later hit on its bus closes only at the
window end. The stage therefore grows with the clusters that one bus or one region passes after the window end
and with the left runs walked after it. In ``edge_columns_latency`` (crossing 3) the 64 first-column fragments
of bus 7 have no later hit on their bus, and their 64 merged clusters all go to region 6, one per cycle. The
Merge stage then runs far past its budget, the window fill does too because the clusters are not spread evenly
over the regions, and with 512 stubs passed the last trailer word leaves 749 cycles after the last hit (``make test``), which
misses the 700 cycles above. A long Merge stage is that of the cluster layer's unit case
``boundary_dense_late``: hits on alternate rows fill both columns of every boundary, bus 7 again has hits in
its first column only, and the 128 left runs of boundary 7 are walked after the window end, so the layer is
done 207 cycles after the crossing end reaches it (``make test``, ``unit/cluster_layer``). A left column of 256 runs in that position takes the stage
past 256 cycles. Fragments that close before the window end are merged while the left column streams in and
add only a few cycles.

Registers
---------

Registers have 16-bit addresses and 16 bits of data. Unlisted addresses read as zero and ignore writes. Every
configuration register is triplicated and corrects itself. Access types: RW read-write, RO read-only, W1
write one to trigger (reads as zero), W1C write one to clear. A read of an RW register returns its fields as
written. Where a field says that a value is taken as another (``WINDOW_LENGTH`` 0 as 1, for example), the
change applies only where the value is used, and the read still returns the value written.

.. list-table::
   :header-rows: 1
   :widths: 12 22 10 12 44

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0000
     - ``CHIP_ID``
     - RO
     - 0x4842
     -
   * - 0x0001
     - ``VERSION``
     - RO
     - 0x0100
     -
   * - 0x0002
     - ``CONTROL``
     - RW/W1
     - 0x0000
     - [0] run_enable (RW), [1] watchdog_enable (RW), [2] swap_request (W1), [3] clear_counters (W1),
       [4] readback_start (W1)
   * - 0x0003
     - ``STATUS``
     - RO/W1C
     - 0x0000
     - [0] init_done, [1] running, [2] swap_pending, [3] bank_select, [4] mask_busy, [5] readback_busy,
       [6] shadow_refused (W1C), [7] mask_refused (W1C), [8] readback_single, [9] readback_double
   * - 0x0004
     - ``OPTIONS``
     - RO
     - build
     - [0] spy, [1] time walk, [2] histograms, [3] trigger
   * - 0x0010
     - ``WINDOW_LENGTH``
     - RW
     - 512
     - [9:0], 1 to 512. Zero is taken as 1 and values over 512 as 512.
   * - 0x0011
     - ``IDLE_CLOSE``
     - RW
     - 0
     - [7:0], idle cycles that close the window, 0 disables
   * - 0x0012
     - ``HIT_CAP``
     - RW
     - 512
     - [9:0], accepted words per bus per crossing, values over 512 as 512
   * - 0x0013
     - ``TOA_WINDOW``
     - RW
     - 4
     - [7:0], ToA coincidence window of clustering and boundary merge
   * - 0x0014
     - ``WD_PERIOD``
     - RW
     - 960
     - [15:0], expected cycles between crossing starts
   * - 0x0015
     - ``WD_TOLERANCE``
     - RW
     - 16
     - [7:0]
   * - 0x0016
     - ``WD_GUARD``
     - RW
     - 32
     - [7:0]
   * - 0x0020
     - ``BEND_WINDOW``
     - RW
     - 8
     - [3:0], 0 to 15 half-pixels
   * - 0x0021
     - ``ROW_TOLERANCE``
     - RW
     - 4
     - [8:0], half-pixels
   * - 0x0022
     - ``DT_MIN``
     - RW
     - 0x01FC
     - [8:0], signed, default -4
   * - 0x0023
     - ``DT_SHIFT``
     - RW
     - 0
     - [1:0], Δt bin width is ``1 << DT_SHIFT``
   * - 0x0024 to 0x0028
     - ``RT_EDGE0`` to ``RT_EDGE4``
     - RW
     - 0, 32, 64, 96, 128
     - [7:0] each
   * - 0x0030 to 0x0037
     - ``REGION_OFFSET0`` to ``7``
     - RW
     - 0
     - [4:0], signed half-pixels
   * - 0x0038
     - ``DEFAULT_DECISION``
     - RW
     - 0
     - [3:0], ``{accept, quality}`` applied on a double error at lookup
   * - 0x0039
     - ``STUB_LIMIT``
     - RW
     - 600
     - [10:0], passed stubs kept per crossing, values over 1,024 as 1,024
   * - 0x0100 to 0x011F
     - ``TIMEWALK0[0..31]``
     - RW
     - 0
     - [7:0], layer 0 time-walk table indexed by ToT. Reads zero and ignores writes in the reduced build.
   * - 0x0120 to 0x013F
     - ``TIMEWALK1[0..31]``
     - RW
     - 0
     - layer 1, as above
   * - 0x0200 to 0x023F
     - ``OFFSET0[0..63]``
     - RW
     - 0
     - [7:0] signed, layer 0 offset per group of eight columns
   * - 0x0240 to 0x027F
     - ``OFFSET1[0..63]``
     - RW
     - 0
     - layer 1, as above
   * - 0x0300
     - ``MASK_ADDR``
     - RW
     - 0
     - [13] layer, [12:10] bus, [9:0] word. Increments after each ``MASK_DATA`` write.
   * - 0x0301
     - ``MASK_DATA``
     - RW
     - 0
     - Write: queue a mask write. Read: the word fetched by ``MASK_CMD``.
   * - 0x0302
     - ``MASK_CMD``
     - W1
     - 0
     - [0] fetch the word at ``MASK_ADDR``
   * - 0x0400
     - ``TABLE_ADDR``
     - RW
     - 0
     - [10:0] table word address. Increments after each ``TABLE_DATA3`` write.
   * - 0x0401 to 0x0404
     - ``TABLE_DATA0`` to ``3``
     - RW
     - 0
     - staged table word bits [15:0] to [63:48]. Writing ``TABLE_DATA3`` stores the word.
   * - 0x0405
     - ``READBACK_CRC0``
     - RO
     - 0xFFFF
     - CRC-16 of the readback of copy 0's shadow bank, final once ``STATUS.readback_busy`` is clear
   * - 0x0406
     - ``READBACK_CRC1``
     - RO
     - 0xFFFF
     - the same for copy 1
   * - 0x0500
     - ``AUTOMASK_CONTROL``
     - RW/W1
     - 0x0000
     - [0] enable (RW), [1] clear (W1)
   * - 0x0501
     - ``AUTOMASK_STATUS``
     - RO
     - 0x0000
     - [0] clear_pending
   * - 0x0502
     - ``AUTOMASK_N``
     - RW
     - 1000
     - [9:0], crossings counted per candidate. Zero is taken as 1.
   * - 0x0503
     - ``AUTOMASK_T``
     - RW
     - 500
     - [9:0], crossings with a hit that qualify a pixel. Zero is taken as 1 and values over ``N`` as ``N``.
   * - 0x0504, 0x0505
     - ``AUTOMASK_USED0``, ``1``
     - RO
     - 0
     - [6:0], pending and active entries of layer 0 and layer 1
   * - 0x0506, 0x0507
     - ``AUTOMASK_CANDIDATES0``, ``1``
     - RO
     - 0
     - [6:0], candidate slots in use in layer 0 and layer 1
   * - 0x0580 to 0x05BF
     - ``AUTOMASK_ENTRY0[0..63]``
     - RO
     - 0
     - layer 0 entry ``8b + i`` (bus ``b``, entry ``i``): [15] in use, [14] active, [13:8] local column,
       [7:0] row. A free entry reads 0.
   * - 0x05C0 to 0x05FF
     - ``AUTOMASK_ENTRY1[0..63]``
     - RO
     - 0
     - layer 1, as above
   * - 0x0600
     - ``HIST_CONTROL``
     - RW/W1
     - 0x0000
     - [0] enable (RW), [1] clear (W1). Histogram option only.
   * - 0x0601
     - ``HIST_CROSSINGS``
     - RW
     - 0
     - [15:0], crossings to count, 0 without limit
   * - 0x0602
     - ``HIST_COUNT``
     - RO
     - 0
     - crossings counted since the last clear
   * - 0x0603
     - ``HIST_STATUS``
     - RO
     - 0x0000
     - [0] busy, [1] done
   * - 0x0604
     - ``HIST_ADDR``
     - RW
     - 0
     - [9] layer, [8:0] column. Increments after each ``HIST_DATA`` read.
   * - 0x0680 to 0x06FF
     - ``HIST_DATA``
     - RO
     - 0
     - bin at ``HIST_ADDR``
   * - 0x0700
     - ``SPY_CONTROL``
     - RW
     - 0x0000
     - [0] enable. Spy option only.
   * - 0x0701
     - ``SPY_SELECT``
     - RW
     - 0
     - [3] layer, [2:0] bus
   * - 0x0702
     - ``SPY_RATIO``
     - RW
     - 0
     - [3:0], one crossing in ``2^SPY_RATIO`` is sampled
   * - 0x0703
     - ``SPY_STATUS``
     - RO
     - 0x0000
     - [1:0] captures held (0 to 2)
   * - 0x0710
     - ``TRIGGER_CONTROL``
     - RW
     - 0x0000
     - [0] enable. Trigger option only.
   * - 0x0711
     - ``TRIGGER_LATENCY``
     - RW
     - 1
     - [1:0], crossing starts back from the latest one. Zero is taken as 1.
   * - 0x0712
     - ``TRIGGER_STATUS``
     - RO
     - 0x0000
     - [1:0] crossings held (0 to 2), [2] sending
   * - 0x0800 to 0x0805
     - ``CNT_REJ_*`` layer 0
     - RO
     - 0
     - out of window, parity, range, duplicate, order, hit cap
   * - 0x0808 to 0x080D
     - ``CNT_REJ_*`` layer 1
     - RO
     - 0
     - as above
   * - 0x0810
     - ``CNT_FCMD_INVALID``
     - RO
     - 0
     -
   * - 0x0811
     - ``CNT_WATCHDOG``
     - RO
     - 0
     - inserted crossing starts
   * - 0x0812
     - ``CNT_LATE_START``
     - RO
     - 0
     -
   * - 0x0813
     - ``CNT_ID_MISMATCH``
     - RO
     - 0
     -
   * - 0x0814
     - ``CNT_SWAP_IGNORED``
     - RO
     - 0
     -
   * - 0x0815
     - ``CNT_SHADOW_REFUSED``
     - RO
     - 0
     -
   * - 0x0816
     - ``CNT_SEU``
     - RO
     - 0
     - cycles in which any triplicated register had a mismatch
   * - 0x0817
     - ``CNT_FRAMES``
     - RO
     - 0
     - stub frames sent
   * - 0x0820
     - ``CNT_MASK_SINGLE``
     - RO
     - 0
     -
   * - 0x0821
     - ``CNT_MASK_DOUBLE``
     - RO
     - 0
     -
   * - 0x0822
     - ``CNT_STORE_SINGLE``
     - RO
     - 0
     -
   * - 0x0823
     - ``CNT_STORE_DOUBLE``
     - RO
     - 0
     -
   * - 0x0824
     - ``CNT_TABLE_SINGLE``
     - RO
     - 0
     -
   * - 0x0825
     - ``CNT_TABLE_DOUBLE``
     - RO
     - 0
     -
   * - 0x0826
     - ``CNT_SCRUB_SINGLE``
     - RO
     - 0
     -
   * - 0x0827
     - ``CNT_SCRUB_DOUBLE``
     - RO
     - 0
     -
   * - 0x0828
     - ``CNT_STUB_BUFFER_SINGLE``
     - RO
     - 0
     -
   * - 0x0829
     - ``CNT_STUB_BUFFER_DOUBLE``
     - RO
     - 0
     -
   * - 0x082A
     - ``CNT_CLUSTER_TABLE_FULL``
     - RO
     - 0
     -
   * - 0x082B
     - ``CNT_FRAG_SINGLE``
     - RO
     - 0
     - corrected fragment store words read by the boundary mergers, both layers
   * - 0x082C
     - ``CNT_FRAG_DOUBLE``
     - RO
     - 0
     - fragment store words read with a double error, both layers
   * - 0x082D
     - ``CNT_QUEUE_SINGLE``
     - RO
     - 0
     - body queue words read with a corrected error, both layers
   * - 0x082E
     - ``CNT_QUEUE_DOUBLE``
     - RO
     - 0
     - body queue words read with a double error, both layers
   * - 0x0830, 0x0831
     - ``CNT_AUTOMASK_FULL0``, ``1``
     - RO
     - 0
     - candidates of layer 0 and layer 1 that qualified while their lane had no free entry
   * - 0x0832, 0x0833
     - ``CNT_AUTOMASK_ENTERED0``, ``1``
     - RO
     - 0
     - entries written in layer 0 and layer 1
   * - 0x0834, 0x0835
     - ``CNT_AUTOMASK_MASKED0``, ``1``
     - RO
     - 0
     - hits of layer 0 and layer 1 masked by an auto-mask entry
   * - 0x0836
     - ``CNT_EDGE_SINGLE``
     - RO
     - 0
     - corrected edge-column store words read by the clusterers, both layers
   * - 0x0837
     - ``CNT_EDGE_DOUBLE``
     - RO
     - 0
     - edge-column store words read with a double error, both layers
   * - 0x0838
     - ``CNT_SPY_CAPTURES``
     - RO
     - 0
     - sampled crossings captured
   * - 0x0839
     - ``CNT_SPY_SKIPPED``
     - RO
     - 0
     - sampled crossings skipped
   * - 0x083A
     - ``CNT_SPY_DROPPED``
     - RO
     - 0
     - words that did not fit in a capture
   * - 0x083B
     - ``CNT_SPY_SEGMENTS``
     - RO
     - 0
     - spy segments sent
   * - 0x083C
     - ``CNT_SPY_SINGLE``
     - RO
     - 0
     - corrected spy buffer words
   * - 0x083D
     - ``CNT_SPY_DOUBLE``
     - RO
     - 0
     - spy buffer words with a double error
   * - 0x0840
     - ``CNT_TRIG_RECEIVED``
     - RO
     - 0
     - trigger commands decoded
   * - 0x0841
     - ``CNT_TRIG_SERVED``
     - RO
     - 0
     - triggered crossings sent to their last segment
   * - 0x0842
     - ``CNT_TRIG_REFUSED_OFF``
     - RO
     - 0
     - triggers refused while ``TRIGGER_CONTROL.enable`` was clear
   * - 0x0843
     - ``CNT_TRIG_REFUSED_GONE``
     - RO
     - 0
     - triggers whose crossing was no longer in the ring
   * - 0x0844
     - ``CNT_TRIG_REFUSED_BUSY``
     - RO
     - 0
     - triggers refused because their crossing was held or two crossings were held
   * - 0x0845
     - ``CNT_TRIG_DROPPED``
     - RO
     - 0
     - waiting crossings dropped at a resync
   * - 0x0846
     - ``CNT_TRIG_SEGMENTS``
     - RO
     - 0
     - trigger segments sent
   * - 0x0847
     - ``CNT_TRIG_SINGLE``
     - RO
     - 0
     - corrected ring words sent
   * - 0x0848
     - ``CNT_TRIG_DOUBLE``
     - RO
     - 0
     - ring words sent with a double error

The counters lie on five pages of 16 addresses: hit rejects (0x080x), control events (0x081x), memory errors
(0x082x), auto-mask and spy (0x083x), and trigger readout (0x084x). Counters are 16 bits wide and saturate at 65,535.
``CONTROL.clear_counters`` clears them all. Registers read
back the value written. The limits on ``WINDOW_LENGTH``, ``HIT_CAP`` and ``STUB_LIMIT`` apply to their use,
not to the stored value. A write to a read-only or unlisted address is acknowledged and ignored.

I2C target
~~~~~~~~~~

The target answers to ``I2cAddress``. A write transfer is START, address with write, register address high
byte, register address low byte, then data bytes, high byte first. Each complete 16-bit word is written to the
register and the register address then increments. A read transfer sets the register address with a write
transfer, then a repeated START, address with read, and reads data bytes, high byte first, with the register
address incrementing after each word, including the last word, which the controller ends with a NACK. The
register address is kept between transfers. ``TABLE_ADDR`` advances after every write of ``TABLE_DATA3``, even
one that the table refuses. A STOP ends any transfer, and a
half-written word is discarded. SCL and SDA are sampled at 96 MHz through synchronizers and a glitch filter
that ignores pulses shorter than four clock cycles. Standard mode and fast mode are supported, and the target
also works with SCL half periods down to 12 clock cycles, which the testbench uses to load tables quickly. At
half periods shorter than those of fast mode, keep SCL high for at least 12 cycles before and after each START
and STOP, and SDA high for at least 12 cycles between a STOP and the next START.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - I2C read of a counter that increments during the transfer
     - The 16-bit value is sampled once, when the read of the word begins, so the two bytes belong together.
   * - Counter clear and an increment in the same cycle
     - Events reach the counters through up to two registers, depending on the unit that reports them. An
       event that reaches the counters in the cycle of the clear or in one of the two cycles before it may be
       counted or lost. Every earlier event is cleared, every later one is counted, and every counter reads
       zero in the cycle after the clear.
   * - Mask write during traffic
     - The write waits until no window is open, so it never applies within a crossing.
   * - Time-correction table write during traffic
     - The write waits until no window is open. Up to two writes per layer wait, so a burst of any length is
       applied in full.
   * - Shadow table write while a swap is pending
     - Refused and flagged until the first crossing with the new bank has begun its lookups, which is after
       ``STATUS.swap_pending`` clears. Check ``STATUS.shadow_refused`` after the writes and repeat a refused one.
   * - Shadow table write during a readback
     - Refused and flagged. The readback goes on, and software must wait for ``STATUS.readback_busy`` to clear.
   * - Swap request during a readback
     - The swap takes effect as usual, and the readback restarts from word 0 on the new shadow bank.
   * - Swap request while one is pending
     - Ignored and counted.
   * - Shadow write in the same cycle as a swap request
     - The write is taken first, so it lands in the bank that the swap makes active.
   * - Swap request in the same cycle as a crossing start
     - The request applies to the crossing that starts in that cycle.
   * - Register write in the same cycle as a crossing start
     - The write takes effect from the next crossing start.
   * - Write of ``SPY_CONTROL``, ``SPY_SELECT``, ``SPY_RATIO``, ``HIST_CONTROL.enable`` or ``HIST_CROSSINGS``
       in the cycle of a crossing-start command or within three cycles after it
     - The order is free. The write applies either to that crossing or from the next one. These registers
       are taken a few cycles after the start by the units that use them, so the row above does not hold
       for them.
   * - Histogram clear in the same cycle as a bin update
     - The clear wins and the update is lost.
   * - Stub frame and spy segment ready in the same cycle
     - The stub frame is sent first.
   * - Spy segment and trigger segment ready in the same cycle
     - They are sent in turn, the spy first after reset.
   * - Trigger command in the cycle of an inserted crossing start
     - The inserted start counts as the latest start, and the trigger is resolved after the slot has moved.
   * - Trigger whose crossing's slot is taken by a start in the same cycle
     - Refused as gone.
   * - Trigger during an inserted crossing that a late real start then replaces
     - The trigger is resolved as usual. The late start is not counted, does not move the slot, and a later
       trigger names crossings as if it had not come.
   * - Triggers in consecutive crossings
     - Each is resolved on its own. The second crossing waits while the first is sent.
   * - Trigger while two crossings are held, or for a crossing that is held
     - Refused as busy.
   * - Resync while a crossing is sent and another waits
     - The crossing being sent is completed. The waiting one is dropped and counted.
   * - Reset during a readout
     - Every slot is released, the segment in progress is cut off and the output sends idle words.
   * - Spy capture and trigger of the same crossing
     - Both are sent in full, each in its own segments.
   * - Write of ``TRIGGER_CONTROL`` or ``TRIGGER_LATENCY`` in the cycle in which a trigger is decoded
     - The order is free. The trigger is resolved with the old or the new value.

Reset and start-up
------------------

A reset clears every register, counter and histogram bin and stops the block. While ``rst_ni`` is low and until its release has
been synchronized, no port accepts anything: hit words and fast commands are ignored, the I2C target does not
acknowledge and the output sends idle words. Hit words on the first two rising edges of ``clk_i`` after
``rst_ni`` rises are ignored, and from the third edge on they are counted in ``CNT_REJ_WINDOW``.

From the release of reset the I2C target works. At the same time the block writes every mask word and every word
of both table banks, which takes about 1,030 cycles, and then sets ``STATUS.init_done``. No register write can
complete before then, because the last data bit of a write comes 44 SCL periods after its START, which is over
1,050 cycles at the shortest half period of 12 cycles. The block runs when ``STATUS.init_done`` and
``CONTROL.run_enable`` are both set, and ``STATUS.running`` shows it. Hit words and fast commands are ignored
while the block is not running, except that hit words are counted in ``CNT_REJ_WINDOW``.
Software loads the mask and the shadow table bank, swaps the table in and then sets ``run_enable``.
A swap that is pending when the block stops stays pending until the next crossing start after the block runs
again.

Clearing ``run_enable`` while running stops new crossings from starting. A crossing whose window is open is
closed at once and finishes normally.

Protection
----------

Every configuration register, control state machine and crossing sequencer is triplicated. Each copy is
rewritten from the majority every cycle, so one upset is corrected within a cycle and does not change the
output. The crossing boundary markers and crossing slot numbers that follow the hits down the lanes travel in
triplicated delay lines shared by the lanes of a layer, so one upset can neither hang a lane nor move it into
another crossing. The pointers and counts of every queue and the correlator lanes' credit counters are
triplicated as well, and so are the slot, hold and readout state of the trigger buffer. Where a lane reserves queue room for reads in flight without a credit counter, the room is
worked out from the voted count and the valid bits in flight, so an upset in a valid bit changes at most the
words in flight. Copies that a unit derives from a configuration set to meet timing, such as the correlator
lanes' windows and the cluster stores' keep bounds and band marks, are also triplicated. These derived copies
have no reset. They load from their set in every cycle, reset included, so they hold the reset values of their
set within three clock edges after reset is asserted, and a crossing in the first cycle after reset sees them.
Each cycle in which a voter sees a mismatch increments ``CNT_SEU``. Crossing control, slow control, a
front layer, the correlation unit, the spy and the stub packer register their mismatch flags before they leave
the unit, to meet timing after layout, and a cluster store registers its flag once more inside the correlation
unit. Their mismatches are therefore counted one or two cycles late, and mismatches of different units that
lie up to two cycles apart can fall into one counted cycle. The reset synchronizer is triplicated too, and so
is the stage from which the triggered readout buffer releases its resets, so one upset in either resets
nothing. Data pipelines are not triplicated. Every SRAM word is SECDED protected and every
corrected or detected error is counted.

The SRAM words below are laid out so that a testbench can plant errors in them. Instance paths are below
``hsl_top``, and in every word the check bits sit above the data bits.

.. list-table::
   :header-rows: 1
   :widths: 26 22 52

   * - Memory
     - Word
     - Instances and addresses
   * - Acceptance table
     - ``{check[7:0], data[63:0]}``
     - ``u_table.g_lane[r].u_lane.g_copy[c].g_bank[k].u_ram``, 256 words. Table word ``w`` of copy ``c`` and
       bank ``k`` is in lane ``r = w[10:8]`` at address ``w[7:0]``.
   * - Fragment stores
     - ``{check[7:0], data[70:0]}`` (left), ``{check[7:0], data[69:0]}`` (right)
     - ``g_layer[l].u_cluster.g_merger[b].u_merger.u_left_store.u_ram`` holds the last-column fragments
       of bus ``b - 1`` and ``u_right_store.u_ram`` the first-column fragments of bus ``b``, 1,024 and 256
       words. Fragment ``n`` is at address ``{s[1:0], n[7:0]}`` (left) or ``{s[1:0], n[5:0]}`` (right) for
       crossing slot ``s``. Within a
       crossing, the hits of a boundary column are given numbers from 0 in row order: a hit that is not a
       table-full hit gets the next number when none of the clusters it joins has a hit in that column yet.
       A fragment's number is the number of its topmost hit in the column, so numbers of clusters that later
       merged are never used, and a first-column number is below 64. Its word is
       written once, when the fragment leaves the clusterer, and every read of it comes later and before the
       crossing's trailer is sent.
   * - Edge-column stores
     - ``{check[6:0], data[55:0]}`` (first column), ``{check[7:0], data[63:0]}`` (last column)
     - ``g_layer[l].u_cluster.g_bus[b].u_clusterer.u_edges.g_first.u_column.u_rows.u_ram`` holds the
       first-column rows of bus ``b`` and ``g_last.u_column.u_rows.u_ram`` the last-column rows, 256 words
       each. Rows ``4g`` to ``4g + 3`` of crossing slot ``s`` are at address ``{s[1:0], g[5:0]}``, each row as
       ``{time[7:0], number}`` at bits ``14k`` (first column, 6-bit number) or ``16k`` (last column, 8-bit
       number) for row ``4g + k``. The time of a row is the earliest time of the rows from it upward in the
       same word that have a hit and the same number without a gap. The fields of a row that has no hit are
       unused. Only the words of groups with a hit are written and read, each once per crossing, the read
       after the write and before the crossing's trailer is sent.
   * - Body queues
     - ``{check1[6:0], data1[39:0], check0[6:0], data0[39:0]}``
     - ``g_layer[l].u_cluster.g_body[b].u_body_fifo.u_ram`` holds the body clusters of bus ``b``, 256 words.
       Each word holds two clusters, the older one in ``data0``. Clusters pass through the SRAM only while
       the queue holds more than its eight-entry head in flops. Words are written in address order, which
       wraps, and each is read once.
       ``data`` is, from bit 39 down: ``col_half[9:0]``, ``row_half[8:0]``, ``width_class[1:0]``,
       ``time_min[7:0]``, ``tot_sum[7:0]``, ``wide``, ``overflow`` and the edge flag of the region output.
   * - Spy buffer
     - ``{check[6:0], word[31:0]}``
     - ``g_spy.u_spy.g_half[h].u_ram``, 512 words, as in `Spy readout`_.
   * - Trigger ring
     - ``{check[6:0], word[31:0]}``
     - ``g_trigger.u_trigger.g_lane[l].u_lane.u_ram`` holds the ring of lane ``l = 8 * layer + bus``, 2,048
       words. Kept word ``k`` of the bus in the crossing of slot ``s`` is at address ``{s[1:0], k[8:0]}``.
       It is written once, in its crossing's window, and read at most once, when its crossing is sent.
