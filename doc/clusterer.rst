Clusterer design note
=====================

Each layer has one ``hsl_cluster_layer``. It holds eight ``hsl_clusterer`` instances, one per bus, and seven
``hsl_boundary_merger`` instances, one per boundary between neighbouring buses. Clusters that touch no bus
boundary leave through a queue of their bus, and fragments go to the merger of their boundary. A region output
takes at most one cluster per cycle, and the clusters of one crossing leave before any of the next.

Clusterer pipeline
------------------

A clusterer takes one hit per cycle and never stalls. Each stage holds at most one 16-bit add or compare
in series, and a minimum or maximum of two values counts as one compare. Where a stage needs more, the
compares are made side by side and the rest is selection. The stages are listed below.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - input
     - Registers the hit, the crossing end marker and the ToA window of the crossing.
   * - bounds
     - Forms the time bounds ``time - TOA_WINDOW`` and ``time + TOA_WINDOW`` (clamped), ``x - 1``, ``y - 1``,
       ``y + 1`` and the close key of the hit.
   * - neighbours
     - Reads rows ``y - 1``, ``y`` and ``y + 1`` of the line buffer and the saved overwritten row, and tests
       every source against column and window at once. It also compares every close key of the table with
       the hit position. The hit in the next stage is forwarded, and so is the close key that it writes.
   * - label
     - Compares the stored labels with the labels of the previous hit and with each other, then picks the
       surviving label, the merges, the closes due at this position, the overflow decision and the
       allocation. It writes the line buffer and the first-column rows.
   * - record
     - Reads the records of the merged clusters and writes the surviving entry. The minimum and maximum
       fields over the hit and its four neighbours come from one level of pairwise compares.

The line buffer holds 256 rows of ``{valid, column, time, label}``. A merge relabels every row that carries an
absorbed label in the same cycle, so a label read from the buffer is at most one hit old. The label stage
marks each slot whose stored label has since become the previous hit's survivor, and every later test uses
either the stored label or that survivor. The row relabel of a merge therefore needs no compare after the
merge decision. Only the hits at ``(x - 1, y - 1..y + 1)`` and ``(x, y - 1)`` can be earlier neighbours, and when
row ``y - 1`` already holds column ``x``, its column ``x - 1`` content is found in the saved overwritten row.
Because every stage reads state written by the hit before it and forwards that hit, the pipeline accepts one
hit per cycle through any merge pattern.

ToT sums
~~~~~~~~

The ToT sum is the one field that cannot be folded as a minimum or maximum, so it is kept apart from the
record in an accumulator per table entry. A hit adds its own ToT and the sums of the entries it absorbs to the
surviving entry in three stages: two saturating adds of the absorbed sums, one add of the two partial
sums, and one add into the survivor's accumulator. An absorbed accumulator is read and cleared in the
record stage. An operand still on its way to an absorbed entry is sent to the survivor instead, and for
the last add this is decided one cycle early, so that the add reads its entry without a compare. An
accumulator is also cleared when its cluster leaves. A cluster that is flushed at the crossing end together
with its last hit can leave before that hit's last add, so the emission adds the operand of the last stage
when it targets the leaving entry. Overflow hits take their ToT from the record.

Emission reads the record, then the ToT accumulator, and registers the cluster in a third stage.

Open table and close queue
--------------------------

The table has 66 entries. Each entry is free, open or closed and waiting. An open entry keeps the position of its
last hit, which is also the position that decides its close, because a joining hit is always the newest hit of
the cluster. The close key is ``(c + 1, R + 1)``, or ``(c, R + 1)`` in the last column of the bus, and every
open entry is compared with the hit position in parallel. Open plus waiting entries never exceed 65 while the
emission runs every cycle, so two spare entries are enough beside the 64 open ones. The overflow test needs only
to know whether at most two entries are not open after the closes, which a small saturating tree answers
without a counter. An overflow hit takes a spare entry as a closed one-pixel cluster and leaves through the same
queue.

Closed entries leave one per cycle in closing order. The entries closed at one hit position, with an overflow
hit at that position, get one close group number, and the emission takes the lowest-numbered entry of the
oldest group. The flush at the crossing end gets the next number, also when it comes with a hit, so the hit's
closes leave before the flushed clusters. A group number is issued only for a
non-empty group, so the emission moves to the next group in the cycle that takes the last entry of the current
one and loses no cycle. Group numbers are seven bits wide, which covers the 66 entries that can wait at once.

Boundary merge
--------------

A fragment of the last column of a bus has exactly one run in that column under the close rule, so the run is
known when its hits arrive and is numbered in row order. The record, the run and a wide flag go to the left
store of the merger at that number. Fragments of the first column can gain runs until they close, so their rows
are kept per crossing in a 256-row array with the same relabelling as the line buffer. When a fragment leaves,
its rows are relabelled with its fragment number and marked final.

The runs are walked while the crossing streams, in the order the specification gives:

* The first-column scan of a crossing starts once the bus has a hit past its first column, or at the crossing
  end. It moves down the rows one per cycle and waits at a row until its fragment has left. A run ends at the
  first row below that is empty, belongs to another fragment or is not yet final. A row that is not final
  can never join a fragment that has already closed, so the last case is a real run end.
* Left runs are taken in run order. A left run that arrives while the walk needs exactly that run goes
  straight into the walk queue. Otherwise it is read back from the left store once it is written.
* Right runs take the record of their fragment from the right store, or from a four-entry buffer of the
  fragments written last, so that runs keep flowing while fragments are still being written.

Each walk step compares the left run at the head with the first two right runs in parallel. When the first
right run ends before the left run and can neither pair nor leave as a lone fragment, its step would only move
the right pointer. The walk then steps over it and makes the step with the second right run in the same cycle.
This keeps one left run per cycle for the dense patterns in which every second right run has already merged.

The result therefore depends only on the hit lists, whichever bus reaches the boundary first. A merged pair
leaves at once. An unmerged left fragment leaves when its run is passed, and an unmerged right fragment when its
last run is passed. The output of boundary ``b`` goes to region ``b`` as an edge cluster when its center lies
in region ``b``, and to region ``b - 1`` as a body cluster otherwise.

A lower output of boundary ``b`` can only leave after its left fragment closed. By then the left bus sweeps its
last column, every body cluster that closed earlier has left before the fragment, and a body cluster that
closes later ends in column 62 or 63 of the bus. A cluster that is not wide then has a center at most six
half-pixels below the merged output, which the store's order rule allows.

Rules settled in the design
---------------------------

* A cluster that closes in the last column of its bus under the rule ``(c, R + 1)`` can still have a hit in
  the column before that touches a later hit. That later hit does not join the closed cluster, as the close
  rule requires.
* A fragment with hits in both the first and the last column of its bus (always wide) leaves as an output of
  its left boundary. At its right boundary its run takes part in the walk but produces no output.
* The fragment flags of ``cluster_t`` are zero at the layer outputs.

Measured figures
----------------

The figures below come from the cluster layer unit test (seeds 1 to 3) and the smoke test.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - Throughput under full load
     - 8.00 hits per cycle per layer (12,288 hits in 1,536 cycles)
   * - Largest open-cluster count under full load
     - 31 (seed 3)
   * - Largest delay from ``last_i`` to ``done_o``
     - 207 cycles (dense boundary columns with alternating rows)

The dense case keeps its delay for two reasons. The last bus has hits in its first column only, so its 64 first-column
fragments stay open until the crossing ends and are walked after it. The walk also takes one left run per cycle
at most, while the left bus delivers its last-column runs during the last 128 cycles of the crossing.

Limits
------

The room checks of the merger queues add up to three in-flight entries to a count of at most four bits
before they compare it. They are the only stages of the layer with an add and a compare in series, and they
are left so because the operands are four bits wide.

The region queues hold 128 clusters per bus. They fill only when a crossing follows the previous one closely
while the previous one still waits for a long merge, and an assertion reports it.

The first-column rows of each clusterer (256 rows of 18 bits per bank, in flops) and the two stores of each
merger (256 words per bank) are kept per crossing bank. The parameter ``CrossingBanks`` of
``hsl_cluster_layer`` sets the number of banks, and bank ``slot mod CrossingBanks`` serves a crossing slot.

.. list-table::
   :header-rows: 1

   * - ``CrossingBanks``
     - Crossings in flight
     - Store words per merger
   * - 4 (default)
     - 4, one per crossing slot
     - 2 x 1,024
   * - 2
     - 2
     - 2 x 512

Two banks are enough when crossing starts keep the 640-cycle spacing of the specification, because a
crossing's window is at most 512 cycles and its merge ends about 210 cycles after its end. With two banks,
each clusterer asserts ``FirstColumnBankBusy`` when a crossing writes a first-column row before the scan of the
crossing two slots earlier has ended, and each merger asserts ``LeftStoreBusy`` and ``RightStoreBusy`` when a
fragment is written before the walk of that crossing has ended.

The default keeps four banks because the cluster layer unit test sends crossings closer together than 640
cycles. With two banks, its crossing ``mid_column_end`` writes left fragments while the walk of
``boundary_dense``, two crossings earlier, is still running, ``LeftStoreBusy`` fires and the crossing's
clusters differ from the model. The top-level tests ``random_a`` and ``watchdog_edge`` pass with two banks and
no assertion.
