Design review
=============

The architecture plan was reviewed before design work by reviewers who had no part in it and were given only the
requirements and the plan. They worked concrete cases through it and reported the faults they could show. A
second review of the plan followed with the same brief. This page keeps the result. Each row names the failing
case, its severity, the fix or the reason for none, and the test or run that covers it. Tests are named by their
folder under ``dv/unit/`` or their case file under ``dv/tests/cases/``, and all of them run in ``make test``.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 28 8 30 28

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - After reset, hits are processed against mask and table SRAMs that were never written, and I2C stayed deaf
       until the first crossing start, so nothing could be loaded.
     - High
     - I2C works from reset release. The block writes a valid codeword into every mask and table word. Hits and
       crossing starts wait for run enable, and a swap takes effect at once while not running.
     - ``startup``, ``startup_reduced``, ``slow_ctrl`` (access in the first cycle after reset), the RAM
       wrapper's read-before-write assertion in every test
   * - R2
     - A 32-entry open-cluster table rejects hit 33 of 128 isolated hits in one column, and a hot column split
       by ToA loses about 224 hits.
     - High
     - 64 open entries, an early close rule, and a hit that finds the table full leaves as a flagged one-pixel
       cluster. No hit is dropped.
     - ``cluster_layer`` (128 isolated hits, hot column with same and alternating times), ``clusterer_smoke``,
       ``resync_hot``
   * - R3
     - Two table copies give 1.875 lookups per cycle, and 512 passing stubs in one region half with rejected
       second candidates need 1,093 cycles.
     - High
     - Each bank is eight region macros, so every lane has its own lookup port. Both candidates of a bottom
       cluster are looked up in one cycle, the second in the other copy.
     - ``table_lookup``, ``latency``
   * - R4
     - A spied full-bus crossing sends a 515-word spy frame that cannot be pre-empted, and the next trailer
       misses the latency target.
     - High
     - Spy data in short framed segments, only while no stub frame waits. The default stub limit lets one frame
       fit the minimum spacing.
     - Not covered. The spy readout is not built.
   * - R5
     - A crossing start one cycle after an inserted one opens an extra crossing, and after resync the watchdog
       opens windows on noise.
     - High
     - A real start within the guard interval replaces the inserted one. A low-bit mismatch reloads the counter
       and flags the frame. Reset and resync disarm the watchdog.
     - ``front_crossing``, ``watchdog``, ``watchdog_edge``, ``resync_silence``, ``id_mismatch``
   * - R6
     - A top fragment on the first column of bus r with no partner was stored past the head band, so a bottom
       cluster in region r-1 never saw it.
     - High
     - Every merger output centred on a region's first columns goes to that region's left-edge section, sensor
       edges included. Lanes read the left-edge section first.
     - ``correlation``, ``corr_smoke`` (stubs across region edges from the neighbour's left-edge section),
       ``cluster_layer``
   * - R7
     - The boundary merge after the crossing end takes 128 cycles for alternate-row boundary columns, and
       latency was measured from the window end.
     - High
     - The window also closes after a programmable number of idle cycles, and latency is measured from the last
       hit. The merge itself now waits for both neighbouring buses, see S3.
     - ``latency``, ``cluster_layer`` (dense boundary columns)
   * - R8
     - With three bottoms and one top per column, the top stream ran ahead and filled the window, and what was
       dropped depended on arbitration timing.
     - Medium
     - Top entries enter only up to the reach of the bottom at the head. An entry is dropped only when one
       bottom's reach holds more than the window.
     - ``correlation`` (dense bottoms, sparse tops)
   * - R9
     - A bend-window write between storing and correlating a crossing left the head band recorded for the old
       reach, and a mask write landed inside a crossing.
     - Medium
     - Data configuration is taken as a set at each crossing start. Bands use the largest reach the registers
       allow. Mask writes wait until no window is open.
     - ``config_change``, ``mask_traffic``, ``front_layer``
   * - R10
     - Order was checked before duplicates, so a repeated pixel was rejected as out of order and never merged.
     - Medium
     - The duplicate check comes before the order check.
     - ``duplicate``, ``front_layer``
   * - R11
     - 512 isolated hits on each of buses 0 and 1 overflow regions 0 and 1 by 256 each.
     - Medium
     - None in the architecture, because one macro per region is what lets all regions work in parallel. The
       limit of 256 per region is specified, and overflow is counted and flagged.
     - ``correlation`` (region overflow), ``corr_smoke``
   * - R12
     - A lane whose neighbours' clusters sit at the shared edges reads up to 768 top entries, and one bottom's
       reach can hold more than the window.
     - Low
     - None beyond counting and flagging window overflow. The latency budget is stated for the generator's
       full-load mix.
     - ``dense_edge`` (every cluster of both layers at the edge of regions 3 and 4, row tolerances 511 and
       8): lane 4 compares its first bottom 488 cycles after the lanes start and lane 3 after 616, 768 and 794
       tops are dropped and flagged as window overflow, and the trailers end 1,245 and 1,246 cycles after the
       last hit (1,269 and 1,278 before the head copy). ``correlation`` (dense edge)

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 6 28 8 30 28

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - An upset in a lane's boundary marker hangs the chain or moves that lane into the next crossing, and the
       upset test forced only triplicated flops.
     - High
     - Markers and crossing slots travel in triplicated delay lines shared by the lanes of a layer. Every
       pointer, count and state that sequences a crossing is triplicated, so the upset test reaches them.
     - ``seu``, ``front_layer`` (flips under traffic)
   * - S2
     - One upset in the reset synchronizer resets the whole chip and erases the table.
     - High
     - Three reset synchronizers, each resetting one copy of every triplicated register. All other logic is
       reset from their majority.
     - ``common_reset``
   * - S3
     - The boundary merge matched the left column as it streamed in, so it missed clusters when the left bus
       reached its last column first, and the result depended on bus timing.
     - High
     - The merge of a boundary starts once both neighbouring buses have finished the crossing, so it depends
       only on the hit lists.
     - ``cluster_layer`` (the review's case of a single hit at column 63)
   * - S4
     - Idle close ended a window before its hits arrived, and a late real start could not reopen it.
     - High
     - The idle count starts with the crossing's first hit. In an inserted crossing it waits for the guard
       interval or the real start, and a late start restarts the window.
     - ``front_crossing``, ``watchdog_edge``
   * - S5
     - The auto-mask never finds a hot pixel on a busy bus, because the first pixels of a crossing hold every
       candidate slot until they can no longer reach the threshold.
     - Medium
     - A candidate is released after a few crossings without a hit, counts its window from its own allocation,
       and free slots are allocated from a rotating column.
     - Not covered. The auto-mask is not built, and the rule is in the specification.
   * - S6
     - The latency budget left out the reads of the neighbour's tail band before the first lookup, giving 747
       cycles for a full lane.
     - Medium
     - Both candidates of a bottom cluster are looked up in one cycle, the second in the other table copy, so a
       lane processes one bottom cluster per cycle after its tail band.
     - ``latency``, ``correlation`` (worst lane)

Row-band window
---------------

The correlator window was redesigned after the 32-entry window was found to drop top clusters well inside the
store's capacity. The cases below were worked through the plan of the new window before its RTL was written.

.. list-table::
   :header-rows: 1
   :widths: 6 28 8 30 28

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - W1
     - With two top clusters per column (about 1,000 per layer), a bottom's reach widened by six half-pixels holds
       about 43 tops over all 256 rows, so the 32-entry window drops tops and the frame is checked only as a
       subset.
     - High
     - The window is split by row into four bands of 64 rows with 32 entries each, and a bottom cluster is
       compared with its own band. The 32 comparators are shared by the bands.
     - ``cluster_rate``, ``latency``, ``mask_traffic``, ``resync_hot`` (exact frames), ``correlation``
   * - W2
     - 256 clusters per region spread evenly, bend window 15, ``ROW_TOLERANCE`` 511. A top that enters every
       band its row tolerance reaches enters all four, so a band needs about 86 entries. Even a larger window
       cannot compare the 62 tops of one bend window with 32 comparators in one cycle.
     - High
     - Above a row tolerance of 8, a top enters its own band only, and a bottom is compared with each band its
       row range reaches, one band per cycle, with the best two kept across the passes. A band then holds about
       25 tops. Such crossings take up to four cycles per bottom cluster, which the specification states.
     - ``even_regions``, ``correlation``
   * - W3
     - A top at ``row_half`` 127 within row tolerance of bottoms at 125 (band 0) and 130 (band 1). If a top
       could both enter two bands and be compared with both, it would fill both candidate slots of one bottom.
     - High
     - At a row tolerance of 8 or less the top enters both bands and each bottom reads its own band once.
       Above 8 the top is held in band 0 only and the bottom at 130 reads bands 0 and 1. The two rules never
       apply together.
     - ``correlation`` (band edges)
   * - W4
     - Bottoms at rows 0 and 255 (``row_half`` 0 and 510) with a row tolerance of 20 reach below band 0 and
       above band 3.
     - Medium
     - The first and last band of a bottom are clamped to 0 and 3, and a top near row 0 or 255 enters no band
       outside the sensor.
     - ``correlation`` (band edges)
   * - W5
     - 40 tops in one column and one band. A top near a band edge targets two bands, one of them full with tops
       that only a later bottom needs, while the bottom at the head needs the top. Waiting for both bands would
       hang the lane.
     - High
     - When the head needs a top, the top enters every band with room, is counted once in ``window_dropped``
       and the crossing is flagged. Otherwise a top waits until all its bands have room. The specification
       defines a window-limited crossing from the data alone, and only such a crossing can drop a top.
     - ``window_overflow``, ``correlation``
   * - W6
     - With the eviction compares registered to keep one compare per stage, an entry behind the new bound still
       reads as occupied in the cycle after a bottom reaches the head, so a top could be dropped while a place
       was about to free.
     - Medium
     - A top is dropped only after the eviction bound has been unchanged for a cycle, so every entry behind it
       is already free. Otherwise it waits a cycle.
     - ``correlation`` (dense bottoms)
   * - W7
     - After its first band is compared, the bottom at the head can see the top queue run empty while the next
       top is still being read, and a readiness test on the queue alone would stall it between passes.
     - Low
     - Readiness is held from the first pass until the bottom leaves the head.
     - ``correlation``
   * - W8
     - Head and tail bands marked for the largest reach (31 half-pixels) cost up to about 60 cycles per lane at
       small bend windows. With ``REGION_OFFSET`` -16 and a bend window of 0 no bottom reaches the neighbour at
       all.
     - Medium
     - The store marks the bands from the bend window and the neighbour's region offset of the crossing being
       written, taken from its configuration set. A band can be empty.
     - ``corr_smoke`` (sensor edges with offsets), ``config_change``, ``latency``

Four-band comparison
--------------------

The comparison of one band per cycle left 1,200 to 1,257 cycles from the last hit to the trailer in
``even_regions`` at a row tolerance of 511. The window was kept and the comparison widened to all four bands in
one cycle, with the best two merged across the bands in the last two levels of the ranking tree. The cases below
were worked through the changed plan before its RTL was written.

.. list-table::
   :header-rows: 1
   :widths: 6 28 8 30 28

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - B1
     - A bottom at ``row_half`` 128, the first row of band 1, at a row tolerance of 511. Its rows reach all four
       bands, and the top at ``row_half`` 127 lies in band 0. If bands were selected from the bottom's own row
       alone, that top would be missed.
     - High
     - The band mask is made from the clamped ends of the bottom's row range, here bands 0 to 3, and a top above
       8 is held in its own band only, so the tree never sees it twice. The row checks of the entry decide the
       rest.
     - ``even_regions``, ``correlation`` (band edges)
   * - B2
     - A bottom at ``row_half`` 127 with a row tolerance of 9 reaches bands 0 and 1, while band 2 holds tops
       within its bend window but 130 rows away.
     - Low
     - Band 2 is outside the mask and its entries are disabled before the range checks. Its tops would fail the
       row check anyway.
     - ``correlation`` (row tolerances 9 and 140)
   * - B3
     - Band 1 full with 32 tops that only later bottoms need while the head needs one more top of band 1.
     - Medium
     - Unchanged from W5 and W6. The comparison reads the bands but never changes which tops they hold, so the
       window-limited condition of the specification still bounds every drop.
     - ``window_overflow``, ``correlation``
   * - B4
     - An abort while a bottom is in the middle of its comparison. With one pass per band, a bottom could be cut
       off after its first pass and leave a partial best two in the merge register.
     - Medium
     - A bottom is now issued in exactly one cycle and counted as processed in that cycle, so an abort finds it
       either not issued (counted in ``bottoms_unprocessed``) or issued (its candidates are delivered). No merge
       state is kept between bottoms.
     - ``correlation_abort``, ``correlation_abort_timing``, ``aborted_correlation``
   * - B5
     - One stage that makes ``bend`` and then negates it adds twice.
     - Medium
     - ``bend`` and ``-bend`` (and ``dt`` and ``-dt``) are subtracted side by side from the inputs, and the sign
       selects the magnitude. The comparison stage then holds one add or compare per path.
     - ``correlation`` (candidate ranking)
   * - B6
     - The extra tree levels and the wider comparison cost area. Each lane now has 768 range compares, 640
       subtractions and 253 key compares, four times the earlier figures, and about 8,900 pipeline flops
       instead of about 3,000.
     - Medium
     - Accepted, because a bottom then takes one cycle at any row tolerance. ``even_regions`` at 511 gives 710
       cycles with 512 stubs, against 693 cycles with 505 stubs at 8. The rest of the gap to 700 cycles is the
       top stream that a lane reads before its first bottom is ready, and it stays in the known issues.
     - ``even_regions``

Head copy
---------

``even_regions_wide_latency`` left 710 cycles from the last hit to the trailer, against 700. Ninety of them
were the window fill before each lane's first bottom cluster, because a region's SRAM served the neighbour lane's
tail band first and its own lane's first tops after it. Each top region now reads its first 32 body clusters back
from the SRAM into flops as it stores them, and the own lane takes them in beside its SRAM reads, so the window
takes two tops per cycle while it fills. The cases below were worked through the change before it was merged.

.. list-table::
   :header-rows: 1
   :widths: 6 28 8 30 28

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - H1
     - 256 clusters per region, ``BEND_WINDOW`` 15, ``ROW_TOLERANCE`` 511, 512 stubs passed: the first
       bottom of lanes 1 to 7 is compared 90 cycles after the lanes start (85 tops taken in), and the trailer
       ends 710 cycles after the last hit.
     - High
     - Head copy of 32 entries per region and crossing buffer (13,312 flops in the top store), a copy stream
       beside the SRAM stream, and a second write port in each window band. The first bottom is compared 59
       cycles after the start, and the trailer ends after 678 cycles (661 at a row tolerance of 8, 609 in
       ``latency``, 515 in ``full_load``). Unit synthesis of the correlation went from 794,935 to 896,025
       cells and from 134,420 to 150,799 flops, and its worst setup slack at the slow corner before placement
       from +4.024 to +3.196 ns, now in the window's second write index.
     - ``even_regions_wide_latency``, ``even_regions``, ``latency``, ``full_load``, ``cluster_rate``
   * - H2
     - A copy taken from the write data would keep a top whose SRAM word was planted with a double error right
       after its write, so the own lane would pair with a top that the specification drops.
     - High
     - The copy is filled by reading the word back from the SRAM and decoding it. The entry keeps the single and
       double flags of that read, the own lane counts them when it takes the entry, and it drops an entry with a
       double error, exactly as for an SRAM read.
     - ``sram_errors`` (errors in the first word of region 3), ``store_error_counting``
   * - H3
     - The two streams are not in one order. A top of one stream that only a later bottom reaches could fill a
       band while the head still needs a top of the other stream, and a top would be dropped in a crossing that
       is not window limited.
     - High
     - While both streams run, a top enters only when the bottom at the head reaches it or it lies no further
       than the other stream's next top, so every entry lies within six half-pixels of a recent head's reach.
       A drop still needs more than 32 tops of one band in the specification's interval. The smoke test's dense
       lane ends 315 cycles after its start, as before the change.
     - ``even_regions``, ``cluster_rate``, ``latency`` (no drop, exact frames), ``window_overflow``,
       ``correlation``, ``corr_smoke``
   * - H4
     - A read-back issued in the done cycle writes the copy three cycles later, after a lane that starts at once
       has read the entry.
     - Medium
     - The read-back stops two cycles before the done marker takes effect, and a word not read back by then is
       read from the SRAM by the own lane. An assertion checks that no lane reads an entry before it is written.
     - Every top-level test (``CopyReadWritten``), ``correlation_abort``, ``aborted_correlation``
   * - H5
     - Region 5 with ``REGION_OFFSET`` 15 beside region 6 with -16 at ``BEND_WINDOW`` 15: region 5's SRAM
       serves a tail band of about 74 tops to lane 6 while lane 5 waits for the 40 tops of its own reach that the
       copy does not hold, and lane 5 compares its first bottom 122 cycles after the start (154 before the
       change).
     - Medium
     - None. The latency budget of the specification is stated for equal region offsets, and it names this
       case.
     - ``even_regions`` (crossing 2, 448 stubs, 604 cycles)

Auto-mask rule
--------------

The auto-mask rule of the plan was changed before its RTL was written, because a study of the plan's rule on a
busy bus showed the first case below. The cases were worked through the changed rule while it was specified and
built.

.. list-table::
   :header-rows: 1
   :widths: 6 28 8 30 28

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - A1
     - A hot pixel at a high column of a bus with 200 hits per crossing, ``N`` 16 and ``T`` 8. With free slots
       taken from a start column that advances by one column per crossing, the low-column noise refills the
       slots, and the pixel took over 1,000 crossings to be masked in the worst case studied.
     - High
     - Free slots are taken by the first eligible hits after a pointer that moves past every pixel that takes a
       slot and returns to the first pixel only when a crossing leaves a slot free. A candidate that fired once
       is released after the next crossing without a hit.
     - ``automask_hot_busy`` (masked from crossing 59), ``automask`` unit test
   * - A2
     - The first hit of a crossing is the same pixel as the last hit of the crossing before, and that pixel
       qualifies at the end of the earlier crossing. The lane's compare registers still hold the old decision.
     - Medium
     - A record of the last decision of each lane is compared with the first hit of the next crossing, so the
       new entry takes effect from the next crossing start as specified.
     - ``automask`` unit test (back-to-back crossings)
   * - A3
     - A lane's eight entries are in use and a ninth pixel reaches ``T``.
     - Medium
     - The candidate is released and counted in ``CNT_AUTOMASK_FULL``, so the loss of a decision is never
       silent.
     - ``automask_noisy``
   * - A4
     - ``AUTOMASK_CONTROL.clear`` is written while a window is open, so entries would be freed in the middle of
       a crossing.
     - Medium
     - The clear is held until no window is open and shown in ``AUTOMASK_STATUS.clear_pending``. A crossing that
       starts within a few cycles of the write may or may not see it, as the specification states.
     - ``automask_config``

Fragment stores
---------------

The boundary mergers' fragment stores were built without SECDED, although the requirements allow no silent
corruption from a single or a double flip in any SRAM word. The case below was worked through the design once
SECDED was added.

.. list-table::
   :header-rows: 1
   :widths: 6 28 8 30 28

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - F1
     - A flip in a fragment store word between its write and the read of one of its runs. The walk used the
       flipped record, so a merged or unmerged cluster left with a wrong extent, time or ToT, or a fragment
       merged, left twice or never, and nothing in the frame or the counters showed it.
     - High
     - Both stores carry SECDED. A single error is corrected and counted in ``CNT_FRAG_SINGLE``. A double error
       is counted in ``CNT_FRAG_DOUBLE``, and the run that read it takes no part in the walk, so its fragment is
       dropped unless it had merged already, and the crossing's trailer flag ``fragment_double`` is set. The
       read word is registered before it is decoded, to keep the decoder off the SRAM output path.
     - ``cluster_layer`` unit test (single and double errors planted in every store word after its write)

Cluster store counting
----------------------

The cluster stores counted a top word's errors only in the lane of the word's own region. The case below came
from a top-level test of that rule and was worked through the counting of every lane before the change.

.. list-table::
   :header-rows: 1
   :widths: 6 28 8 30 28

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C1
     - A double flip in the store word of a top cluster at the right edge of region 3, with a bottom cluster in
       region 4 only. Lane 3 has nothing to compare and never reads the word, and lane 4 reads it from the tail
       band and drops it without counting, so the frame loses a stub with no ``store_double`` and
       ``CNT_STORE_DOUBLE`` unchanged. A flip after the head copy's read-back gave the same loss in the left
       neighbour's head band even when the own lane had bottoms.
     - High
     - Every read counts its errors, whichever lane it serves, so a word is counted once per lane that reads it
       and every drop is flagged in its crossing. Each region's arbiter grants one read per cycle, so the event
       sum keeps its 24 inputs and its width.
     - ``store_double_uncounted``, ``store_error_counting``, ``sram_double_flips``

Clusterer storage
-----------------

The clusterer plan was revised to fit its area budget. Line-buffer rows are plain storage that is written once
and never relabelled, merges are recorded in the open-cluster table, and the right side of each bus boundary is
stored by row group. One reviewer worked the cases below through the revised plan. The line buffer, the
open-cluster table and the edge columns are built as revised, with one difference: the rows of both edge
columns are kept in single-port SRAM by groups of four rows and read once each as a stream in row order, and
merges of numbered fragments are recorded as links in the clusterer, so the merger still walks runs as the
specification states rather than reading two words per left hit.

.. list-table::
   :header-rows: 1
   :widths: 6 28 8 30 28

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - P1
     - One clusterer is 315,787 cells and 31,516 flops, and the chip is 6.6 million cells, which cannot go
       through the layout flow on a 24 GB machine.
     - High
     - Plain line-buffer storage, merges in the open-cluster table, edge stores and large queues in SRAM, and a
       budget of 80,000 cells and 12,000 flops per clusterer. The line buffer, the body queues and the edge
       stores are done. One inner clusterer went from 320,916 cells and 31,261 flops to 175,054 cells and
       22,248 flops, and to 178,132 to 178,626 cells and 23,745 flops with the last edge-column rework,
       before the emission change. It is still over the budget: the records, the line buffer and the link
       arrays of the edge columns remain in flops.
     - ``make synth-unit UNIT=hsl_cluster_layer`` (cells, flops and macros per unit). Missed after two rounds,
       listed as a known issue with this figure.
   * - P2
     - With one column-parity bit per stored row, bus 0 hits at (5, 10), (7, 100) and (8, 10) find row 10 still
       holding column 5's entry, which looks like column 7, so (8, 10) joins a cluster it does not touch,
       possibly one that took column 5's label again after it was freed.
     - High
     - A row written two or more columns back or in an earlier crossing never looks current. A label absorbed
       by a merge stays taken through the next column, and the table-full rule of the specification counts it.
     - ``cluster_storage`` (``stale_rows_*`` crossings: hits two columns apart at one row with nothing between,
       labels absorbed and taken again, the same rows in the next crossing, first columns after last columns),
       ``stale_rows_crossings``
   * - P3
     - 64 one-pixel clusters at rows 0, 4, ..., 252 and a next column with hits at rows 0 and 255 close 63
       clusters in one cycle, and a flop queue for them breaks the flop budget.
     - Medium
     - Closing clusters wait in their table entries or in an SRAM queue.
     - ``cluster_storage`` (``table_closes_*`` in the middle of a bus, in its first columns and into its last
       column, and ``absorbed_entries_*`` for the table-full rule). The order in which clusters leave the
       clusterer is not seen at the ports and is not checked.
   * - P4
     - A fully hot first column of bus 3 stores 256 right-side entries, and the crossing's last hits are at
       rows 250 and 251 of column 191. Read as a list in row order, the merge ends about 250 cycles after the
       last hit and the trailer misses 700 cycles. At 640-cycle spacing the equivalence table is still busy
       when the next crossing arrives.
     - High
     - Both edge columns are stored by row group in single-port SRAM, double-buffered by crossing, and each
       is read once as a stream in row order by a run scan that runs while the crossing streams. The merger
       still walks runs and has no equivalence table, because merges of numbered fragments are resolved by
       links in the clusterer. The case meets the target.
     - ``hot_right_column_latency``, ``hot_right_column_640`` (every frame exact, 422 cycles from the last hit
       to the trailer on the RTL with the reworked edge columns, and 613 cycles with the rows in SRAM before
       the rework)
   * - P5
     - 256 hits in column 256 with times alternating 0 and 40 at a window of 10 give 256 one-pixel fragments.
       Fragment numbers sized to the table wrap, row 64 shares row 0's number and the merger joins the wrong
       clusters.
     - High
     - Only a cluster that holds a table entry gets a fragment number, given in row order per crossing and
       edge column, so a first column needs at most 64 numbers and a last column at most 256, and numbers
       never wrap (assertions on both). A table-full hit on an edge column leaves unmerged, as the
       specification states.
     - ``cluster_storage`` (``hot_edge_column_split_*``, ``fragment_links*``), ``hot_edge_column_split``
   * - P6
     - Reading the neighbour's tail band and the own region as two streams does not help while the window takes
       one top per cycle, and the same macros then serve two lanes at once. Reserving fewer scrub slots would
       break the requirement of one in 16.
     - Medium
     - The own region's first 32 clusters are copied into flops as they are stored, and the window takes a top
       from each stream per cycle while it fills (H1 to H5). The scrubber keeps one lookup slot in 16, and the
       specification gives the cycle budget from the last hit to the trailer.
     - ``even_regions_wide_latency`` (678 cycles), ``even_regions``, ``latency``

Reading of the RTL
------------------

The RTL was read against the specification once every unit ran at the top level. The cases below were shown
by a directed run or worked through the code.

.. list-table::
   :header-rows: 1
   :widths: 6 28 8 30 28

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - D1
     - One flipped bit in a flow-control counter that no crossing resets: the credit of a table lane, the word
       credit of the packer, or the count of a queue that is never cleared. Forcing the credit of table lane 0
       or the packer's word credit to zero for one cycle after two crossings stopped the output for good (4
       frames missing after 20,000 cycles). A wrong count in the stub queue of a table lane lost stubs in later
       frames.
     - High
     - Every queue keeps its pointers and count in a triplicated register, and so do the credit counters of
       the correlator lanes. The table lanes and the packer work out the free queue room from the voted count
       and the valid bits in flight and keep no credit counter.
     - ``seu_flow_control`` (one upset in every queue pointer and credit register under traffic),
       ``seu_every_register``, ``seu``, ``common_fifo``
   * - D2
     - A second time-correction write while one waited was dropped with no flag or count. One 31-word I2C
       transfer to ``TIMEWALK0`` during back-to-back crossings (windows of 512 cycles at 640-cycle spacing) lost 4
       writes, and later frames differed from the model.
     - Medium
     - Each layer queues two writes, which covers the fastest I2C rate against the longest busy stretch, as the
       specification gives. No write is lost.
     - ``time_corr_burst`` (31 ``TIMEWALK0`` and 16 ``OFFSET1`` words in two transfers during traffic, every
       entry read back, frames against the model)
   * - D3
     - The watchdog compared its saturating timer for equality with the limit. A write that lowered
       ``WD_PERIOD`` below the cycles already counted meant that no start was inserted at all.
     - Low
     - The compare is greater or equal, so the start is inserted as soon as the lower limit applies.
     - ``watchdog_lowered``, ``watchdog``, ``watchdog_edge``
   * - D4
     - The crossing controller clamps ``WINDOW_LENGTH`` and ``HIT_CAP``, and the packer ``STUB_LIMIT``, although
       the register bank already drives them clamped. In the packer the clamp sits in front of the admission
       compare.
     - Low
     - None. Each clamp is against a constant, so it is an OR of the upper bits and a select. Unit synthesis
       with and without the clamps differed by less than the spread between runs (packer 3.40 ns of slack with
       the clamp and 3.29 ns without, crossing controller 1.39 ns and 1.55 ns). The unit tests of both units
       drive unclamped values and check the clamp, so each unit stays safe on its own.
     - ``front_crossing``, ``packer_flow``, ``slow_ctrl``
   * - D5
     - A counter clear also dropped the events registered in the cycle before it, where the specification said
       that only the increment of the clear cycle is lost.
     - Low
     - The specification now gives the two lost cycles. The behaviour keeps every counter at zero right after
       a clear, which the counter bank asserts.
     - ``slow_counters``, ``hist_clear_counters``
   * - D6
     - Tags, back sets and trailer records are kept per crossing slot, and nothing in the RTL stops crossing
       N + 4 from taking the slot of crossing N before N's trailer is sent, which would give N's trailer the
       number of N + 4.
     - Low
     - No change to the logic. The stub buffer truncates and the spy skips rather than hold a crossing back, so
       the output stays well within four crossings. The framer asserts that the tag of the slot it frames stays
       unchanged until the trailer header is sent, and the specification states the rule.
     - ``slot_reuse_overload`` (every trailer ended at most 2,146 cycles after its crossing's start, against
       2,560), ``stub_buffer_full``, ``spy_full_load``
   * - D7
     - The correlation unit's copy of the crossing's set and the lane settings derived from it, and the cluster
       stores' keep bounds and band marks, were plain flops. They are rewritten every cycle, but an upset changed
       the bend window, row tolerance, time range or band bound for one to three cycles, so stubs could change.
     - Medium
     - These copies are triplicated registers without reset (``hsl_tmr_reg`` with ``HasReset`` cleared), whose
       flops have no reset branch. They follow their sets every cycle, as before, so a crossing in the first
       cycle after a reset still sees them. A reset value would be one cycle of wrong settings, which broke
       ``corr_smoke``. Their known-value assertion checks the vote from the cycle after the first load with
       known data, because before reset the copies hold whatever they powered up with.
     - ``seu`` (the copies are among its upset targets), ``corr_smoke``, ``correlation``, ``latency``
   * - D8
     - The scan positions of the two boundary-column run scans (current row, next row, first row of the run)
       and the valid flag of their run register were plain flops, although every pointer that sequences a
       crossing is triplicated. An upset moved a scan to another row or dropped or repeated a run, which could
       split or lose a merge at a bus boundary.
     - Medium
     - Each scan keeps its position and run valid flag in a triplicated register, the last-column scan in its
       existing control record. The function and the cycle timing are unchanged. The earliest time and the
       run word stay plain because they are data that the run valid flag qualifies. Unit synthesis of a
       clusterer with both edge columns met the clock at the slow corner with 3.68 ns to spare before and
       3.73 ns after.
     - ``seu`` (the new registers are among its upset targets), ``boundary_neighbour``, ``cluster_rate``,
       ``cluster_layer``, ``clusterer_smoke``
   * - D9
     - The fragment stores use the SECDED code at 70 and 71 data bits, but the proofs and the unit test of the
       code covered only 16, 22, 32, 41 and 64 bits, so a fault particular to those widths would go unseen.
     - Low
     - Proofs and unit test at both widths. No change to the logic.
     - ``secded_70`` and ``secded_71`` proofs, ``common_secded``
   * - D10
     - A crossing in which a layer stores no cluster takes its store buffer when that layer ends the crossing,
       which aborts a correlation of the crossing two before that still runs. The specification tied the abort
       only to the first stored cluster, so the model and the RTL could differ under sustained overload.
     - Low
     - The specification states the rule for a crossing without clusters. No change to the logic.
     - ``empty_crossing_abort``
   * - D11
     - The spy read the crossing number for its sampling decision from the slot's tag when the window's first
       slot reached it, three cycles after the start. A late real start one or two cycles after an inserted
       start had changed the number by then. With ``SPY_RATIO`` 1, an inserted crossing numbered 40 whose late
       start made it 41 was not captured, and one numbered 41 that became 40 was captured, where the
       specification bases the decision on the number at the start.
     - Low
     - The spy works out the decision of every slot each cycle in a triplicated register and holds it once
       the slot's tag is marked late. The segments still carry the final number.
     - ``spy_readout`` (late starts in the first and second cycle of a window), ``spy_late_number``,
       ``spy_truncate``, ``spy_ratio``
   * - D12
     - Text that misleads. The table's comment on lane enables sat above the lookup bank and lane activity,
       and the note on the back end said that the queues of the table lanes and the packer are not
       triplicated, although their pointers and counts are. The correlator lane's assertion on held
       candidates checked the candidates and not their valid bits.
     - Low
     - The comment sits above the lane enables, the note names every triplicated register of the table and
       packer, and the lane's assertion also holds ``cand_valid_o`` stable until ``cand_ready_i``.
     - ``table_lookup``, ``correlation``, ``corr_smoke``

Body queues
-----------

The body queues of the cluster layers held 128 clusters of 44 bits per bus in flops, 5,632 bits each, above
the 4,096 bits that the plan allows outside SRAM. Their depth was worked out from what drains them before they
were moved, and the cases below came out of it.

.. list-table::
   :header-rows: 1
   :widths: 6 28 8 30 28

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - Q1
     - A crossing with dense boundary columns in its last 128 cycles is followed at the 640-cycle spacing by
       a crossing whose bus 4 closes a cluster almost every cycle (``body_queue_backlog``). The layer held the
       first crossing open while any cluster was on its way into a body queue, whatever its crossing, so the
       second crossing's stream kept the first from completing. With the 128-entry flop queue, the queue of
       bus 4 reached 126 entries and its clusterer stopped emitting for 30 cycles, and the frames stayed exact
       only because the closed clusters could wait in the open-cluster table. With the SRAM queue the first
       crossing completed 389 cycles after its ``last_i`` and the queue held 240 clusters.
     - Medium
     - Only clusters of the crossing in front that are on their way into a body queue hold that crossing. The
       first crossing then completes 149 cycles after its ``last_i``, and the queue holds at most three
       clusters.
     - ``body_queue_backlog``
   * - Q2
     - A real crossing start arrives just after the guard interval of an inserted crossing whose boundary
       columns are dense. The next crossing streams at once, and its body clusters wait for the inserted
       crossing's merge, which can end about 213 cycles after its ``last_i``. A bus that closes one cluster
       per cycle reaches the 121 entries at which the clusterer of a 128-entry queue stops emitting.
     - Medium
     - Each body queue holds 512 clusters in a single-port SRAM of two clusters per word with SECDED, a
       four-entry write stage and an eight-entry head in flops. Errors are counted in ``CNT_QUEUE_SINGLE`` and
       ``CNT_QUEUE_DOUBLE`` and flagged in the trailer (``queue_double``).
     - ``cluster_body_queue`` (filled, wrapped, full rate, reset under traffic, planted errors),
       ``sram_single_flips``, ``cluster_layer``, and at the top level ``body_queue_errors``, which runs the
       inserted crossing case with 60-cycle-old errors in the queue SRAM. Its queue held 62 SRAM words.
       ``body_queue_inserted_backlog`` runs the case with the longest merge found, and the queue held 87
       SRAM words. ``inserted_first_column_stream`` streams on a bus whose first column the inserted crossing
       filled, which lost clusters until the clusterer's emission took a waiting entry in every cycle across
       crossing ends.
