Design review
=============

The architecture plan was reviewed before design work by reviewers who had no part in it and were given only
the requirements and the plan. The later changes to the architecture (the row-band window, the four-band
comparison, the head copy, the auto-mask rule, the fragment store code, the store error counting, the clusterer
storage, the body queues and the layout units) were reviewed in the same way. The tables below keep the faults
that were shown, each with its failing case.

The RTL of the output path (crossing control, stub packer, framer and spy readout, with their wiring in the
top level) was read against the specification on the release RTL. No fault was found. The reading found one rule
missing from the specification, how the watchdog counts while it is disabled, which Watchdog in the interface
specification gives. ``stop_during_output`` and ``spy_hold_edge`` were added for cases that no test checked.
The framer, spy readout, crossing control and stub packer of the current RTL differ from the release, and the raw segment
sender is new. The reading has not been repeated on them.

Tests are named by their folder under ``dv/unit/`` or their case file under ``dv/tests/cases/`` and run in
``make test``. Other runs are named by their make target.

.. list-table::
   :header-rows: 1
   :widths: 5 33 7 33 22

   * - ID
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - R1
     - After reset, hits are processed against mask and table SRAMs that were never written, and I2C is deaf
       until the first crossing start, so nothing can be loaded.
     - High
     - I2C works from reset release. The block writes a valid code word into every mask and table word. Hits
       and crossing starts wait for run enable, and a swap takes effect at once while not running.
     - ``startup``, ``startup_reduced``, ``slow_ctrl``, the RAM wrapper's read-before-write assertion
   * - R2
     - A 32-entry open-cluster table rejects hit 33 of 128 isolated hits in one column, and a hot column split
       by ToA loses about 224 hits.
     - High
     - 64 open entries and an early close rule. A hit that finds the table full leaves as a flagged one-pixel
       cluster, so no hit is dropped.
     - ``cluster_layer``, ``clusterer_smoke``, ``resync_hot``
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
     - Spy data leaves in short framed segments, only while no stub frame waits. The default stub limit lets
       one frame fit the minimum spacing.
     - ``spy_latency``, ``spy_full_load``, ``spy_readout``
   * - R5
     - A crossing start one cycle after an inserted one opens an extra crossing, and after resync the watchdog
       opens windows on noise.
     - High
     - A real start within the guard interval replaces the inserted one. A low-bit mismatch reloads the counter
       and flags the frame. Reset and resync disarm the watchdog.
     - ``front_crossing``, ``watchdog``, ``watchdog_edge``, ``resync_silence``, ``id_mismatch``
   * - R6
     - A top fragment on the first column of bus r with no partner is stored past the head band, so a bottom
       cluster in region r-1 never sees it.
     - High
     - Every merger output centred on a region's first columns goes to that region's left-edge section, sensor
       edges included. Lanes read the left-edge section first.
     - ``correlation``, ``corr_smoke``, ``cluster_layer``
   * - R7
     - The boundary merge after the crossing end takes 128 cycles for alternate-row boundary columns, and
       latency was measured from the window end.
     - High
     - The window also closes after a programmable number of idle cycles, and latency is measured from the
       last hit.
     - ``latency``, ``cluster_layer``
   * - R8
     - With three bottoms and one top per column, the top stream runs ahead and fills the window, and what is
       dropped depends on arbitration timing.
     - Medium
     - Tops enter only up to the reach of the bottom at the head. A top is dropped only when one bottom's reach
       holds more than the window.
     - ``correlation``
   * - R9
     - A bend-window write between storing and correlating a crossing leaves the head band recorded for the old
       reach, and a mask write lands inside a crossing.
     - Medium
     - Data settings are taken as a set at each crossing start. Mask writes wait until no window is open.
     - ``config_change``, ``mask_traffic``, ``front_layer``
   * - R10
     - Order is checked before duplicates, so a repeated pixel is rejected as out of order and never merged.
     - Medium
     - The duplicate check comes before the order check.
     - ``duplicate``, ``front_layer``
   * - R11
     - 512 isolated hits on each of buses 0 and 1 overflow regions 0 and 1 by 256 each.
     - Medium
     - None. One macro per region is what lets all regions work in parallel. The limit of 256 per region is
       specified, and overflow is counted and flagged.
     - ``correlation``, ``corr_smoke``
   * - R12
     - A lane whose neighbours' clusters sit at the shared edges reads up to 768 tops, and one bottom's reach
       can hold more than the window.
     - Low
     - None beyond counting and flagging window overflow. The latency budget is stated for the generator's
       full-load mix.
     - ``dense_edge``, ``correlation``
   * - S1
     - An upset in a lane's boundary marker hangs the chain or moves that lane into the next crossing.
     - High
     - Markers and crossing slots travel in triplicated delay lines. Every pointer, count and state that
       sequences a crossing is triplicated.
     - ``seu``, ``front_layer``
   * - S2
     - One upset in the reset synchronizer resets the whole chip and erases the table.
     - High
     - Three reset synchronizers, each resetting one copy of every triplicated register. All other logic is
       reset from their majority.
     - ``common_reset``
   * - S3
     - The boundary merge matches the left column as it streams in, so it misses clusters when the left bus
       reaches its last column first, and the result depends on bus timing.
     - High
     - The merge of a boundary starts once both neighbouring buses have finished the crossing.
     - ``cluster_layer``
   * - S4
     - Idle close ends a window before its hits arrive, and a late real start cannot reopen it.
     - High
     - The idle count starts with the crossing's first hit. In an inserted crossing it waits for the guard
       interval or the real start, and a late start restarts the window.
     - ``front_crossing``, ``watchdog_edge``
   * - S5
     - The auto-mask never finds a hot pixel on a busy bus, because the first pixels of a crossing hold every
       candidate slot.
     - Medium
     - Replaced by the rule of A1.
     - ``automask_hot_busy``, ``automask``
   * - S6
     - The latency budget leaves out the reads of the neighbour's tail band before the first lookup.
     - Medium
     - Both candidates of a bottom cluster are looked up in one cycle, so a lane processes one bottom cluster
       per cycle after its tail band.
     - ``latency``, ``correlation``
   * - W1
     - With about 1,000 top clusters per layer, a bottom's widened reach holds about 43 tops, so a 32-entry
       window drops tops.
     - High
     - The window is split by row into four bands of 32 entries.
     - ``cluster_rate``, ``latency``, ``correlation``
   * - W2
     - 256 clusters per region, bend window 15, ``ROW_TOLERANCE`` 511: a top that enters every band its row
       tolerance reaches needs about 86 entries per band.
     - High
     - A top enters its own band only, and a bottom is compared with every band its row range reaches, at
       every row tolerance.
     - ``even_regions``, ``row_tolerance_sweep``, ``corr_window_rate``, ``correlation``
   * - W3
     - A top at ``row_half`` 127 within row tolerance of bottoms at 125 and 130 could fill both candidate
       slots of one bottom if it both entered two bands and was compared with both.
     - High
     - A top is held in one band only, and the bottom reads every band its row range reaches, so no top is
       compared twice with one bottom.
     - ``correlation``
   * - W4
     - Bottoms at rows 0 and 255 with a row tolerance of 20 reach below band 0 and above band 3.
     - Medium
     - The bands of a bottom are clamped to 0 and 3, and a top enters no band outside the sensor.
     - ``correlation``
   * - W5
     - A top near a band edge targets two bands, one of them full with tops that only a later bottom needs,
       while the head needs the top. Waiting for both bands hangs the lane.
     - High
     - A top enters its own band only. When the head needs a top whose band is full, it is counted in
       ``window_dropped``.
       Otherwise it waits. The specification defines a window-limited crossing from the data alone.
     - ``window_overflow``, ``correlation``
   * - W6
     - With registered eviction compares, an entry behind the new bound still reads as occupied in the cycle
       after a bottom reaches the head, so a top could be dropped while a place was about to free.
     - Medium
     - A top is dropped only after the eviction bound has been unchanged for a cycle.
     - ``correlation``
   * - W7
     - The top queue runs empty between the passes of one bottom, and a readiness test on the queue alone
       stalls the head.
     - Low
     - Readiness is held until the bottom leaves the head.
     - ``correlation``
   * - W8
     - Head and tail bands marked for the largest reach cost up to about 60 cycles per lane at small bend
       windows.
     - Medium
     - The store marks the bands from the bend window and the neighbour's region offset of the crossing.
     - ``corr_smoke``, ``config_change``, ``latency``
   * - B1
     - A bottom at ``row_half`` 128 with a row tolerance of 511 misses the top at 127 in band 0 if its bands
       come from its own row alone.
     - High
     - The band mask is made from the clamped ends of the bottom's row range.
     - ``even_regions``, ``correlation``
   * - B2
     - A bottom at ``row_half`` 127 with a row tolerance of 9 reaches bands 0 and 1 while band 2 holds tops
       within its bend window.
     - Low
     - Bands outside the mask are disabled before the range checks.
     - ``correlation``
   * - B3
     - Band 1 is full with tops that only later bottoms need while the head needs one more.
     - Medium
     - As W5 and W6. The comparison never changes which tops a band holds.
     - ``window_overflow``, ``correlation``
   * - B4
     - An abort in the middle of a bottom's comparison leaves a partial best two.
     - Medium
     - A bottom is issued in exactly one cycle and counted as processed in that cycle, and no merge state is
       kept between bottoms.
     - ``correlation_abort``, ``correlation_abort_timing``, ``aborted_correlation``
   * - B5
     - One stage that forms ``bend`` and then negates it adds twice.
     - Medium
     - ``bend`` and ``-bend`` (and ``dt`` and ``-dt``) are formed side by side, and the sign selects.
     - ``correlation``
   * - B6
     - The four-band comparison costs four times the compares and about 8,900 pipeline flops per lane.
     - Medium
     - None. Accepted, because a bottom then takes one cycle at any row tolerance.
     - ``even_regions``, ``make synth-unit UNIT=hsl_correlation``
   * - H1
     - 256 clusters per region, ``BEND_WINDOW`` 15, ``ROW_TOLERANCE`` 511 and 512 stubs: the window fill before
       each lane's first bottom pushes the trailer past 700 cycles.
     - High
     - A head copy of each region's first 32 body clusters in flops, a copy stream beside the SRAM stream and a
       second write port in each band, so the window takes two tops per cycle while it fills.
     - ``even_regions_wide_latency``, ``even_regions``, ``latency``, ``full_load``
   * - H2
     - A copy taken from the write data keeps a top whose SRAM word took a double error after its write.
     - High
     - The copy is read back from the SRAM and decoded. The own lane counts its errors and drops an entry with
       a double error.
     - ``sram_errors``, ``store_error_counting``
   * - H3
     - The two streams are not in one order, so a top that only a later bottom needs could fill a band while
       the head still needs a top of the other stream.
     - High
     - While both streams run, a top enters only when the head reaches it or it lies no further than the other
       stream's next top.
     - ``even_regions``, ``cluster_rate``, ``window_overflow``, ``correlation``, ``corr_smoke``
   * - H4
     - A read-back issued in the done cycle writes the copy after a lane that starts at once has read it.
     - Medium
     - The read-back stops two cycles before the done marker takes effect, and a word not read back is read
       from the SRAM. An assertion (``CopyReadWritten``) checks the order.
     - Every top-level test, ``correlation_abort``, ``aborted_correlation``
   * - H5
     - Region 5 with ``REGION_OFFSET`` 15 beside region 6 with -16 at ``BEND_WINDOW`` 15 delays lane 5's first
       comparison past the window-fill budget.
     - Medium
     - None. The latency budget of the specification is stated for equal region offsets and names this case.
     - ``even_regions``
   * - A1
     - A hot pixel at a high column of a bus with 200 hits per crossing, ``N`` 16 and ``T`` 8, is not masked
       for over 1,000 crossings, because low-column noise refills the candidate slots.
     - High
     - Free slots go to the first eligible hits after a pointer that moves past every pixel that takes a slot.
       A candidate that fired once is released after the next crossing without a hit.
     - ``automask_hot_busy``, ``automask``
   * - A2
     - The first hit of a crossing is the pixel that qualified at the end of the crossing before, and the
       lane's compare registers still hold the old decision.
     - Medium
     - The last decision of each lane is compared with the first hit of the next crossing.
     - ``automask``
   * - A3
     - A lane's eight entries are in use and a ninth pixel reaches ``T``.
     - Medium
     - The candidate is released and counted in ``CNT_AUTOMASK_FULL``.
     - ``automask_noisy``
   * - A4
     - ``AUTOMASK_CONTROL.clear`` is written while a window is open.
     - Medium
     - The clear is held until no window is open and shown in ``AUTOMASK_STATUS.clear_pending``.
     - ``automask_config``, ``automask_clear_free``
   * - F1
     - A flip in a fragment store word corrupts a merged cluster with nothing in the frame or counters.
     - High
     - Both fragment stores carry SECDED. A double error takes the run out of the walk and sets
       ``fragment_double``.
     - ``cluster_layer``, ``fragment_store_errors``
   * - C1
     - A double flip in a top word read only by the neighbour lane is dropped without a count or flag.
     - High
     - Every read counts its errors, whichever lane it serves.
     - ``store_double_uncounted``, ``store_error_counting``, ``sram_double_flips``
   * - P1
     - One clusterer is about 316,000 cells and the chip about 6.6 million, which cannot go through the layout
       flow on a 24 GB machine.
     - High
     - Plain line-buffer storage, merges in the open-cluster table, edge stores and body queues in SRAM, and a
       budget of 80,000 cells and 12,000 flops per clusterer. The budget is missed, as the README's Known
       issues state.
     - ``make pnr-unit PNR_UNIT=hsl_clusterer:Bus=3`` (Layout by units)
   * - P2
     - With one column-parity bit per stored row, a row two columns back looks current, so a hit joins a
       cluster it does not touch.
     - High
     - A row written two or more columns back or in an earlier crossing never looks current. A label absorbed
       by a merge stays taken through the next column.
     - ``cluster_storage``, ``stale_rows_crossings``
   * - P3
     - 64 one-pixel clusters closing in one cycle break the flop budget of a close queue.
     - Medium
     - Closing clusters wait in their table entries or in an SRAM queue.
     - ``cluster_storage``
   * - P4
     - A fully hot first column of bus 3 with late hits in column 191 ends the merge about 250 cycles after the
       last hit if the right side is read as a list.
     - High
     - Both edge columns are stored by row group in SRAM and read once each as a stream in row order while the
       crossing streams.
     - ``hot_right_column_latency``, ``hot_right_column_640``
   * - P5
     - 256 one-pixel fragments in column 256 wrap fragment numbers sized to the table, and the merger joins the
       wrong clusters.
     - High
     - Only a cluster that holds a table entry gets a fragment number, so numbers never wrap (asserted).
     - ``cluster_storage``, ``hot_edge_column_split``
   * - P6
     - Reading the tail band and the own region as two streams does not help while the window takes one top
       per cycle.
     - Medium
     - As H1.
     - ``even_regions_wide_latency``, ``even_regions``, ``latency``
   * - D1
     - One flipped bit in a flow-control counter that no crossing resets stops the output for good or loses
       stubs in later frames.
     - High
     - Every queue keeps its pointers and count in a triplicated register, and so do the correlator lanes'
       credit counters. The table lanes and the packer keep no credit counter.
     - ``seu_flow_control``, ``seu_every_register``, ``seu``, ``common_fifo``
   * - D2
     - A second time-correction write while one waits is dropped with no flag or count.
     - Medium
     - Each layer queues two writes, which covers the fastest I2C rate against the longest busy stretch.
     - ``time_corr_burst``
   * - D3
     - A write that lowers ``WD_PERIOD`` below the cycles already counted stops the watchdog from inserting a
       start.
     - Low
     - The watchdog compares greater or equal.
     - ``watchdog_lowered``, ``watchdog``, ``watchdog_edge``
   * - D4
     - The crossing controller and the packer clamp settings that the register bank already drives clamped.
     - Low
     - None. Each clamp is against a constant and costs no measurable slack, and it keeps each unit safe on
       its own.
     - ``front_crossing``, ``packer_flow``, ``slow_ctrl``
   * - D5
     - A counter clear also drops the events registered in the cycle before it.
     - Low
     - The specification gives the two lost cycles.
     - ``slow_counters``, ``hist_clear_counters``
   * - D6
     - Nothing stops crossing N + 4 from taking the slot of crossing N before N's trailer is sent.
     - Low
     - Every crossing has two deadlines, counted from the start two crossings later, which is at least 640
       cycles before the slot is taken again because no three starts fall within 640 cycles (Readout window
       in the interface specification). At the correlation deadline a crossing still being correlated is
       stopped as at an abort, and the packer truncates every stub it passes from then on. At the frame
       deadline its unsent stubs count as truncated and its frame ends with its own trailer. The packer
       asserts that no end record of a slot is still queued when the slot is taken, the correlation control
       that a slot's settings hold while its crossing is compared, and the framer that the tag of the slot it
       frames is unchanged until the trailer header.
     - ``slot_reuse_overload``, ``stub_buffer_full``, ``spy_full_load``, ``late_starts_slot_reuse``,
       ``paired_starts_whole_frames``, ``slot_deadline_whole_frames``, ``slot_deadline_latency``,
       ``packer_cut``, ``correlation_deadline``
   * - D7
     - An upset in the correlation unit's settings copies or the stores' keep bounds changes stubs for up to
       three cycles.
     - Medium
     - These copies are triplicated registers without reset that follow their sets every cycle.
     - ``seu``, ``corr_smoke``, ``correlation``
   * - D8
     - The scan positions of the boundary-column run scans are plain flops, so an upset can split or lose a
       merge.
     - Medium
     - Each scan keeps its position and run valid flag in a triplicated register.
     - ``seu``, ``boundary_neighbour``, ``cluster_layer``
   * - D9
     - The SECDED code is used at 70 and 71 data bits, which no proof or unit test covered.
     - Low
     - Proofs and unit test at both widths.
     - ``secded_70``, ``secded_71``, ``common_secded``
   * - D10
     - A crossing without clusters takes its store buffer at its end and aborts a correlation two crossings
       back, which the specification did not state.
     - Low
     - The specification states the rule. No change to the logic.
     - ``empty_crossing_abort``
   * - D11
     - A late real start changes the crossing number before the spy takes its sampling decision.
     - Low
     - The spy holds each slot's decision from the start in a triplicated register.
     - ``spy_readout``, ``spy_late_number``, ``spy_truncate``, ``spy_ratio``
   * - D12
     - Comments and an assertion that misled: the held-candidates assertion did not check the valid bits.
     - Low
     - Comments moved, and the assertion also holds ``cand_valid_o``.
     - ``table_lookup``, ``correlation``
   * - Q1
     - A layer holds a crossing open while any cluster of a later crossing streams into a body queue, so a
       dense boundary crossing followed by a busy bus never completes in time.
     - Medium
     - Only clusters of the crossing in front hold that crossing.
     - ``body_queue_backlog``
   * - Q2
     - A real start just after the guard interval of an inserted crossing with dense boundary columns fills a
       128-entry body queue while the merge runs.
     - Medium
     - Each body queue holds 512 clusters in a SECDED single-port SRAM with a four-entry write stage and an
       eight-entry head in flops. Errors are counted and flagged (``queue_double``).
     - ``cluster_body_queue``, ``cluster_layer``, ``cluster_layer_inserted``, ``body_queue_errors``,
       ``body_queue_inserted_backlog``, ``inserted_first_column_stream``, ``sram_single_flips``

Layout units and register slices
--------------------------------

The split of the design into layout units was reviewed the same way: the table lanes and control unit, the
correlation control unit with its settings registers, the registered mismatch flags and counter events, the
stub packer's input slice, the unit constraints, the boundary merger's walk from flops and the open-cluster
table.

.. list-table::
   :header-rows: 1
   :widths: 5 33 7 33 22

   * - ID
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - L1
     - Two units that each meet the unit constraints can fail the path between them. With the 0.25 ns
       uncertainty an output may arrive 10.417 - 0.25 - 5.0 = 5.167 ns after the edge, and an input may take
       5.167 ns from its 5.0 ns arrival. Joined, the path takes 10.334 ns plus the wire against 10.167 ns,
       so it fails by 0.167 ns before any wire, where the constraints promise 0.417 ns for the wire.
     - Medium
     - The unit constraints give outputs 5.5 ns and inputs 5.0 ns, which add up to the cycle less the
       uncertainty plus 0.333 ns for the wire, and every unit is laid out on them.
     - ``make pnr``
   * - L2
     - While the block is stopped, a swap arrives at the table in the last cycle in which ``readback_busy``
       is set. The pass ends anyway, because the readback sees the shadow bank's safety one cycle late.
       ``readback_busy`` clears and the CRC registers hold the CRC of the bank that has just become active,
       where the specification restarts the readback on the new shadow bank. One cycle earlier the readback
       restarts.
     - Low
     - ``readback_busy`` clears only in a cycle in which the shadow bank is still safe, so the late restart
       catches a change in the last busy cycle. This is a register input, not a RAM request, so the unit port
       rule still holds.
     - ``table_readback_swap``
   * - L3
     - An invalid fast command reaches the counter events in the cycle in which the counters are cleared, and
       ``CNT_FCMD_INVALID`` then reads 1. The specification says that events of the clear cycle are lost.
       Events that pass through the top-level event register are lost in the two cycles before the clear and
       counted from the clear cycle on. Auto-mask and spy events are lost in the clear cycle and the cycle
       before it.
     - Low
     - The specification leaves the outcome free for an event in the clear cycle or the two cycles before it,
       and fixes it for every other event.
     - ``counter_clear_events``
   * - L4
     - The measured column of the latency table did not add up: its stage rows, its Total row and the
       measured end of crossing 1 of ``even_regions_wide_latency`` gave three different figures.
     - Low
     - The table gives the budget of every stage and the measured total of that crossing only.
     - ``even_regions_wide_latency``

No fault was found in the scrub words decoded in the lanes, the readback's CRC terms, the correlation unit's
settings registers, the delayed mismatch flags, the stub packer's input slice, the boundary merger's walk from
flops with its merged-flag copies and per-run ToA windows, or the open-cluster table in its own module.

Correlator read protocol
------------------------

The registered read protocol between the correlator lanes and the correlation control, with credits, request
queues in the control and returns counted by arrival, was reviewed the same way from its description in Cluster stores and
stub correlator.

.. list-table::
   :header-rows: 1
   :widths: 5 33 7 33 22

   * - ID
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - R1
     - A crossing ends with twelve tops beyond the reach of every bottom in a lane's top queue, and the next
       crossing starts. The note reset only the credits at ``start``, so the old tops would overflow the queue
       and enter the next crossing's window as false candidates.
     - High
     - None needed in the design: ``start`` and ``abort`` empty the bottom, head copy and top queues, the
       bounds stages, the head register and the window. Cluster stores and stub correlator
       says so.
     - ``correlation``, ``aborted_correlation``, every top-level test of consecutive crossings
   * - R2
     - A claim arrives in the cycle in which the control decides ``start`` for the claimed crossing, or two
       cycles after that crossing's end record was taken. The note neither stopped the start nor said which
       crossing a claim stops, so reads could reach the claimed buffer or the abort could hit the next
       crossing.
     - High
     - None needed in the design: ``read_hold`` is set from the claim in the next cycle whatever the start
       does, so the lanes start with their reads held and ``abort`` follows a cycle later. A claim of a
       crossing whose end record was taken stops nothing. Cluster stores and stub correlator defines the
       crossing being correlated.
     - ``correlation_abort_timing`` for claims before the start and across the end record,
       ``correlation_read_events`` for a claim in the start cycle itself
   * - R3
     - With ``REGION_OFFSET`` -16 in every region and ``BEND_WINDOW`` 15 a lane reads the whole tail band of its
       left neighbour from one SRAM before its first comparison, estimated at 85 cycles against the Window
       fill budget of 64, so the trailer could land near 710 cycles.
     - Medium
     - None. The two tests measure the trailer within the 700 cycles of the specification (figures in the
       Verification plan under Results).
     - ``even_regions_offset_low_latency``, ``even_regions_offset_high_latency``
   * - R4
     - A bottom cluster read with a double error is dropped, and an abort comes while other bottom reads are in
       flight. The specification counted a bottom as processed only once compared, so
       ``bottoms_unprocessed`` was not defined for either.
     - Low
     - The specification counts a dropped bottom as processed and one in flight at the abort as not.
     - ``correlation_abort`` for reads in flight, ``correlation_read_events`` for an abort that meets a bottom
       double error
   * - R5
     - The gate that applies ``read_hold`` to the lanes' bottom and head copy requests sits in the parent and was
       not named among the gates that no unit times, and a read that a write displaces had no stated error
       count.
     - Low
     - Layout by units names the gate. A displaced read returns nothing and counts no error, as Cluster stores
       and stub correlator states.
     - ``make pnr`` for the gate, ``correlation_read_events`` for the error counts of a displaced read

Triggered readout buffer
------------------------

The plan for the triggered readout buffer (the per-bus rings, trigger resolution, readout order and the sharing
of the link with stub frames) was reviewed the same way from the requirements and the plan. The plan carries
every fix below, and Triggered readout in the interface specification states the rules.

.. list-table::
   :header-rows: 1
   :widths: 5 33 7 33 22

   * - ID
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - T1
     - A full crossing takes over 500 segments. A resync comes while bus 3 of a held crossing is on the link and
       a second crossing waits. The resync freed every slot, the write slot reached the slot being sent within
       three starts, and buses 4 to 15 went out with the new crossing's words under the old number, with valid
       codes and CRC and no flag. The waiting trigger was neither served nor refused.
     - High
     - A resync takes every slot out of matching but keeps the crossing being sent held until its last segment.
       A waiting crossing is dropped and counted, so received equals served plus refused plus dropped.
     - ``trigger_resync_held``
   * - T2
     - At 640-cycle spacing, full load and 512-stub frames, a stub frame counted as waiting from its window end
       (frame N+1 waits from cycle 1,152 while frame N ends near 1,211), so no raw segment ever started and
       every later trigger was refused.
     - High
     - A raw segment starts only while no stub frame is sent or waits, and never from the last cycle of a
       window until that crossing's frame has ended, so the gaps between full frames still carry segments.
     - ``trigger_full_load_640``, with segments per spacing reported and every trailer within 700 cycles
   * - T3
     - A trigger that named the crossing still in its window started its readout at cycle 100 of a 512-cycle
       window, so either words 101 to 511 were never sent while the counts claimed the whole crossing, or stale
       words of crossing C-4 went out as C's.
     - Medium
     - The latency counts back 1 to 3 starts from the latest one, so a named crossing's window has ended, and
       each bus's kept count is frozen at the window end.
     - ``trigger_window_cut``
   * - T4
     - With one crossing held, the watchdog inserts a start in the cycle that a trigger with latency 3 is
       decoded. The trigger held slot C-2 while the slot move picked the same slot, and C+1 overwrote it under
       C-2's number.
     - Medium
     - A trigger in the cycle of a start is resolved after the slot has moved, an assertion checks that the slot
       being written is never held, and a late real start that replaces an inserted one does not move the
       slot.
     - ``trigger_inserted_start``
   * - T5
     - At 960-cycle spacing and full load the lanes write in every cycle of the window and can read only after
       it, while the link is free for segments only inside the window. Sending bus by bus gave one segment per
       spacing, about eleven times slower than the link allows.
     - Medium
     - Every lane has a prefetch queue of one segment that fills between windows, and the segments of a held
       crossing go round-robin over the buses that still have words.
     - ``trigger_full_load_960``, with segments per spacing reported
