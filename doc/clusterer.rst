Clusterer design note
=====================

Each layer has one ``hsl_cluster_layer``. It holds eight ``hsl_clusterer`` instances, one per bus, and seven
``hsl_boundary_merger`` instances, one per boundary between neighbouring buses. Clusters that touch no bus
boundary leave through a queue of their bus, and fragments go to the merger of their boundary. A region output
takes at most one cluster per cycle, and the clusters of one crossing leave before any of the next.

Clusterer pipeline
------------------

A clusterer takes one hit per cycle and never stalls. The stages are listed below.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - input
     - Registers the hit, the crossing end marker and the ToA window of the crossing.
   * - bounds
     - Forms the time bounds ``time - TOA_WINDOW`` and ``time + TOA_WINDOW`` (clamped) and the close key of
       the hit.
   * - neighbours
     - Reads rows ``y - 1``, ``y`` and ``y + 1`` of the line buffer and the saved overwritten row, and tests
       the four earlier neighbour positions against column and time. The hit in the next stage is forwarded.
   * - label
     - Remaps labels merged or closed by the previous hit, picks the surviving label, computes the closes due
       at this position, the overflow decision and the allocation, and writes the line buffer and the
       first-column rows.
   * - record
     - Folds the records of every merged cluster and the hit into the surviving entry.

The line buffer holds 256 rows of ``{valid, column, time, label}``. A merge relabels every row that carries an
absorbed label in the same cycle, so a label read from the buffer is at most one hit old, and the label stage
corrects it from the previous hit's merge. Only the hits at ``(x - 1, y - 1..y + 1)`` and ``(x, y - 1)`` can be
earlier neighbours, and when row ``y - 1`` already holds column ``x``, its column ``x - 1`` content is found in
the saved overwritten row. Because every stage reads state written by the hit before it and forwards that hit,
the pipeline accepts one hit per cycle through any merge pattern.

Open table and close queue
--------------------------

The table has 66 entries. Each entry is free, open or closed and waiting. An open entry keeps the position of its
last hit, which is also the position that decides its close, because a joining hit is always the newest hit of
the cluster. The close key is ``(c + 1, R + 1)``, or ``(c, R + 1)`` in the last column of the bus, and every
open entry is compared with the hit position in parallel. Closed entries leave one per cycle, oldest crossing
first. Open plus waiting entries never exceed 65 while the emission runs every cycle, so two spare entries
are enough beside the 64 open ones. The overflow test needs only to know whether at most two entries are not
open after the closes, which a small saturating tree answers without a counter. An overflow hit takes a spare
entry as a closed one-pixel cluster and leaves through the same queue.

Boundary merge
--------------

A fragment of the last column of a bus has exactly one run in that column under the close rule, so the run is
known when its hits arrive and is numbered in row order. The record, the run and a wide flag go to the left
store of the merger at that number. Fragments of the first column can gain runs until they close, so their rows
are kept per crossing in a 256-row array with the same relabelling as the line buffer. When a fragment leaves,
its rows are relabelled with its fragment number. After the clusterer has emitted every cluster of the crossing,
it scans the array in row order, skipping empty rows, and sends the runs to the merger.

The merger walks the two run lists as the specification states, one step per cycle. It starts a crossing only
when both neighbouring clusterers have finished it, so the result does not depend on which bus reaches the
boundary first. A merged pair leaves at once. An unmerged left fragment leaves when its run is passed, and an
unmerged right fragment when its last run is passed. The output of boundary ``b`` goes to region ``b`` as an
edge cluster when its center lies in region ``b``, and to region ``b - 1`` as a body cluster otherwise.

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
     - 34 (seed 3)
   * - Largest delay from ``last_i`` to ``done_o``
     - 277 cycles (dense boundary columns with alternating rows)
   * - Delay for typical random crossings
     - 28 to 73 cycles

Limits
------

The region queues hold 128 clusters per bus. They fill only when a crossing follows the previous one closely
while the previous one still waits for a long merge, and an assertion reports it. The first-column rows are held
in four crossing banks of flops, so up to four crossings can be in flight.
