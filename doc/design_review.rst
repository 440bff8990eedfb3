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
     - ``correlation`` (dense edge, lane cycles and flags reported)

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
