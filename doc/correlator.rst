Cluster stores and stub correlator
==================================

The correlation block (``hsl_correlation``) holds the clusters of each crossing in two cluster stores, one
per layer, and runs eight correlator lanes, one per column region, that pair bottom clusters with top
clusters and hand the best two candidates of every bottom cluster to the acceptance table. The block holds
only these instances and a control module (``hsl_correlation_ctrl``) with the sequencer, the lane settings, the
top read arbiters (``hsl_correlation_reads``) and the event counts. This note
describes how the block meets the rules of the interface specification (sections Cluster stores, Stub
formation and Acceptance table) and what you can expect from it in cycles.

Cluster stores
--------------

Each store has one SRAM of 256 words per region and per crossing buffer, so a layer uses 16 SRAMs. A word
holds the 41 bits of ``store_data_t`` and 7 SECDED check bits. Crossing ``k`` is written to buffer
``k mod 2`` of both layers, so one crossing can be written while the previous one is correlated.

A cluster on region port ``r`` is written two cycles after it arrives. It is registered, then checked
against the discard rules, encoded and placed relative to the bands, and in the next cycle it gets its
address and is written. Body clusters are placed from address 0
upwards and left-edge clusters from address 255 downwards, so both sections share the region's 256 words.
A cluster that finds 256 words in use is dropped and counted as region full.

A cluster that arrives in the same cycle as its layer's done pulse belongs to the crossing that the pulse
closes. Clusters that arrive before a layer's first done pulse after reset are taken as slot 0, and every
later crossing as the slot after the previous done pulse, which is how the discard rules find the
crossing's own configuration set.

Each region buffer keeps these counts, triplicated:

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``total``
     - words in use, body and left-edge section together
   * - ``edge_count``
     - left-edge clusters, at addresses 255 down to ``256 - edge_count``
   * - ``body_count``
     - body clusters, at addresses 0 to ``body_count - 1``
   * - ``head_end``
     - body clusters before the first one whose column in the region exceeds ``REGION_OFFSET[r-1] +
       BEND_WINDOW + 5``
   * - ``tail_start``
     - one past the last body cluster whose column in the region is below ``122 + REGION_OFFSET[r+1] -
       BEND_WINDOW``
   * - ``copied``
     - body clusters at addresses 0 to ``copied - 1`` that the head copy holds (top store only)

The head band of region ``r`` holds the tops that the bottom clusters of region ``r - 1`` can reach, and its
tail band those that the bottom clusters of region ``r + 1`` can reach, each widened by the order slack
described below. Both marks use the bend window and the neighbour's region offset of the crossing being
written, from its configuration set, so a neighbour lane reads exactly ``[0, head_end)`` of the region to its
right and ``[tail_start, body_count)`` of the region to its left. The thresholds are prepared per crossing slot
in two register stages, one add each, and a body cluster is compared against them by its column within the
region (``col_half`` bits 6 to 0). A band can be empty, for example with ``REGION_OFFSET`` -16 and a bend
window of 0.

Head copy
~~~~~~~~~

Each region of the top store keeps its first 32 body clusters in flops as well, one copy per crossing buffer,
so that its own lane can take them in while the SRAM serves the tail band to the neighbour lane. The copy is
filled by reading each body word back from the SRAM in a cycle in which the write buffer's SRAM is free,
starting from address 0, and it keeps the decoded column within the region, ``row_half``, ``time_min`` and the
single and double error flags of that read (26 bits). A region therefore holds 2 x 32 x 26 = 1,664 copy bits,
and the top store 13,312. The read-back starts in the cycle after the claim and stops two cycles before the
done marker takes effect, so ``copied`` is final before any lane can start on the crossing and every word it
counts has been written into the copy. Words that were not read back in time are read from the SRAM by the
own lane instead. The own lane reads one copy entry per cycle, with one cycle of latency.

Because the copy holds what the SRAM returned at the read-back, an error planted in a word before its
read-back is seen by the own lane through the copy exactly as through the SRAM. Its single and double flags are
counted when the own lane takes the entry, as for an SRAM read, and an entry with a double error is dropped.
An upset that strikes the SRAM word after its read-back is seen only by the neighbour lane that reads the head
band from the SRAM, and that read counts it.


The bands and the correlator window rely on the order in which the clusters of one section arrive. A
cluster's ``col_half`` must never be more than 6 below that of any earlier cluster of the same section and
crossing. Closing order in column-then-row sweeps gives at most 5, because a cluster is closed no more than
one column after one that closed before it and its center lies up to three half-pixels left of its last
column. The store asserts this order in simulation (``OrderSlackHeld``).

Buffers and abort
~~~~~~~~~~~~~~~~~

A layer claims buffer ``k mod 2`` for crossing ``k`` when the crossing's first cluster is stored, or at its
done pulse if nothing is stored. If crossing ``k - 2`` still holds that buffer, it is stopped:

* If its correlation is running, every lane stops reading at once, the candidates already in the lanes'
  pipelines are still delivered, and the bottom clusters not yet compared are counted in
  ``bottoms_unprocessed``.
* If its correlation has not started, it never starts and all its stored bottom clusters are counted.
* If its lanes have already finished reading, nothing is lost and nothing is counted.

A crossing whose end record reports ``bottoms_unprocessed`` above zero has lost bottom clusters, and the
downstream ``correlation_aborted`` flag should follow from that count. The write takes the SRAM port from a
read in the cycle of the claim, and no read reaches the buffer after that cycle (see Abort under Lane reads).

A crossing is stopped in the same way at its correlation deadline (Readout window in the specification), so that
it has finished with its slot's settings and tags before the crossing four starts later takes the slot. The
control keeps the deadlines of the four slots from the crossing starts in the slot view
(``hsl_slot_deadline``). When the crossing being correlated expires, it is stopped as if a claim had named it,
and a crossing that has expired by the time both layers have finished it is never started. The stub packer
truncates every stub that an expired crossing passes, so the candidates left in the lanes drain at the table's
lookup rate and the end record follows a few tens of cycles later.

Correlator lanes
----------------

Lane ``r`` reads its bottom clusters from the bottom store, left-edge section first, then the body. It
takes its top clusters from two streams at once. The copy stream holds region ``r``'s body clusters 0 to
``copied - 1`` from the head copy. The SRAM stream reads the top store in this order:

#. region ``r - 1`` tail band,
#. region ``r`` left-edge section and the body from address ``copied``,
#. region ``r + 1`` left-edge section and head band.

Lane 0 has no left source and lane 7 no right source. The search never wraps. The bottom store region is read
only by its own lane. Each top store region is read by up to three lanes through an arbiter in the control
that grants one word per cycle. The lane reading the region's tail band is granted first, because its reads
come before any comparison in that lane, and the other two alternate. While the window fills, the own lane
takes its first body clusters from the copy, so the arbiter serves only the tail band and both streams run at
one top per cycle. Each lane offers the arbiters only its oldest request, which names one region, so it never
waits on one SRAM while holding another. The head copy is served by a port of its own, so no lane can wait on
another for it. A word read with a double error is dropped by the lane that read it.

Every read counts its single and double errors, whichever lane it serves: the bottom reads, the top reads from
the SRAM and the own lane's head copy reads. A word is therefore counted once by each lane that reads it, and a
top word up to three times per crossing. The arbiter grants one read per region and cycle, so the block sees at
most 24 events of each kind per cycle (eight regions of each source). The events are registered and summed, and
the end record and the register counters add the same sums, so ``store_double`` and ``CNT_STORE_DOUBLE`` advance
together. A lane reads only while it has bottom clusters left. A bottom is compared only once each top stream
has passed its widened reach, so the lane reads every top within the bend window of a bottom that it compares,
and up to a queue of tops beyond the reach of its last one.

Lane reads
~~~~~~~~~~

The lanes and the control are separate units of the layout, and every signal between them leaves a flop. The
receiver uses it only in logic that ends in a flop of its own, so no path runs from a unit input to a unit
output. A read is therefore never granted in the cycle in which it is asked for. Instead, a lane holds one
credit for every place of each of its read queues and sends a request only against a credit. It counts a read
as returned when the word, or the news that there is none, comes back, however many cycles that took. No
signal between a lane and the control waits for a ready.

.. list-table::
   :header-rows: 1
   :widths: 35 12 53

   * - Signal
     - Source
     - Meaning
   * - ``start``
     - control
     - one-cycle pulse, every lane starts on the crossing in ``read_buffer``
   * - ``abort``
     - control
     - one-cycle pulse, every lane stops the running crossing
   * - ``bottom_marks``, ``left_marks``, ``own_marks``, ``right_marks``
     - control
     - section counts and band marks of the buffer being correlated, registered from the stores
   * - ``top_req``, ``top_source``, ``top_addr``
     - lane
     - one top read of the left, own or right region
   * - ``top_valid``, ``top_data``
     - control
     - the lane's oldest top read returned a usable word
   * - ``top_empty``
     - control
     - the lane's oldest top read returned no usable word (a double error, or a store write took the port)
   * - ``read_hold``
     - control
     - the buffer being correlated has been claimed, so the block stops every store read of the lanes
   * - ``done``, ``remaining``, ``drop``, ``copy_single``, ``copy_double``
     - lane
     - progress of the lane and its event counts

A top read takes the cycles below, counted from the cycle in which the lane decides it.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Cycle
     - Step
   * - 0
     - The lane has a credit and a word left in its current section. It takes the credit, advances its read
       pointer and registers the request.
   * - 1
     - The control receives the request. If the lane's request queue in the control is empty, the request goes
       to the arbiter of its region at once, otherwise it joins the queue and the queue's oldest request goes to
       the arbiter. A granted request is registered as the region's SRAM read, together with the lane it serves.
       A request that is not granted waits in the queue.
   * - 2
     - The read reaches the store.
   * - 5
     - The store returns the word with its error flags, and the control registers it for the lane that the
       read serves.
   * - 6
     - The lane receives ``top_valid`` or ``top_empty``. A usable word enters the lane's top queue, and an
       empty return gives its credit back.
   * - 7
     - The word is at the head of the top queue. Once it enters the window or is skipped, its credit can be
       taken again in cycle 8.

A credit therefore comes back eight cycles after it was taken when nothing waits. The top queue has 16 places,
so the SRAM stream runs at one top per cycle with eight reads in hand for arbiter delays. The control holds a
request queue of 16 entries per lane. A lane never has more than 16 reads outstanding, so that queue cannot
overflow and needs no flow control of its own. A lane's requests leave its queue in order and every store
region has the same read latency, so the words come back in the order in which they were asked for, also when
the stream moves on to the next region.

The head copy and bottom reads go from the lane to the store, through registers in the lane. A head copy entry
arrives two cycles after the decision and is at the head of the copy queue in the third, so the eight places of
that queue keep it at one entry per cycle. A bottom word arrives four cycles after the decision and passes the
two bounds stages before it is queued, so a bottom credit comes back after eight cycles. The bottom queue has
16 places, because a loop that only just keeps one bottom per cycle leaves idle words in a full frame. The lane counts
these returns on ``copy_valid`` and ``bottom_valid`` of the stores.

In the cycle of ``start``, a lane takes the first request of each stream from the marks that it receives in
that cycle. Its first top read reaches the store two cycles after ``start``, and the word reaches the window
six cycles after that.

A lane that has no credit left for a stream sends nothing on it until a word leaves the queue. The top queue
fills up when it holds tops beyond the reach of every bottom read so far, and the stream then waits for the
bottoms, as described under Window. A full output queue stops the comparisons, then the window, the top queue
and the requests in turn, so a stalled table costs time and loses nothing.

Abort
.....

A store claims a buffer in cycle ``C`` (see Buffers and abort) and gives its write the SRAM port in that
cycle. The control sees the claim in the same cycle, and when it names the crossing being correlated, the block
stops its reads as follows:

* From cycle ``C + 1`` the control sends no top read to the stores. It empties its request queues and drops
  any request that arrives.
* From cycle ``C + 1`` ``read_hold`` is set, and the block clears the lanes' bottom and head copy requests
  with it before they reach the stores. The lanes decide those requests in cycles ``C`` and ``C + 1`` without
  knowing of the claim.
* In cycle ``C + 2`` ``abort`` reaches the lanes. From then on a lane sends no request and takes no returned
  word. It is done as soon as its comparison, ranking and output queue are empty, without waiting for the
  reads in flight.

No read therefore reaches the claimed buffer after cycle ``C``, and the words that return after the abort are
dropped. A read that a write displaces returns nothing and counts no error. The last word returns in cycle
``C + 4``, while the next ``start`` follows cycle ``C + 12`` at the earliest, after the drain, the end record and
the setup cycles. ``read_hold`` is cleared when the control starts the next crossing.

At a correlation deadline in cycle ``E`` the control sends no top read from ``E`` on, and ``read_hold`` and
``abort`` both reach the lanes in ``E + 1``. No store write waits for the buffer, so the reads in flight only
return to lanes that drop them.

The crossing being correlated is the one after the last end record that was taken, from that handshake to its
own. A claim in the cycle in which the control decides ``start`` does not stop the start: the lanes start in
``C + 1`` with ``read_hold`` already set, so none of their reads reaches the store, and ``abort`` follows in
``C + 2``. A claim of a crossing whose end record has been taken names no crossing being correlated and
stops nothing.

Both ``start`` and ``abort`` empty the lane's bottom, head copy and top queues, its bounds stages, its head
register and its window, and ``start`` also resets its credits and its counts of reads in flight. The output
queue keeps the stubs of the bottom clusters already compared, and a lane is done only once it is empty, so
no word of one crossing reaches the next.

Window
~~~~~~

Each bottom cluster ``B`` gets its bounds when it is read: the key ``c = B.col_half + REGION_OFFSET[r]``, the
bend range ``[c - BEND_WINDOW, c + BEND_WINDOW]``, the row and time ranges of the candidate test, the widened
reach ``[c - BEND_WINDOW - 6, c + BEND_WINDOW + 6]`` and a mask of the row bands it is compared with.

The window holds the top clusters in flops, in four row bands of 32 entries (``hsl_correlator_window``). Band
``b`` holds the tops with ``row_half >> 7 = b``, and a bottom is compared with every band from that of
``row_half - t`` to that of ``row_half + t`` for a row tolerance ``t``. All four bands are compared in the same
cycle, so a lane takes one bottom per cycle at any row tolerance, and no top is seen twice by one bottom. The band
of each top is the top two bits of its ``row_half``, taken when it enters the top queue.

The architecture's example lets a top enter every band that its row tolerance reaches and compares a bottom with
its own band only. That holds a top near a band edge in two bands. With the clusters spread evenly (four per
column, rows 64 apart, alternating by 32 rows between columns) every band then holds half as many tops again at
a row tolerance of 2 to 8, about 37 over the widened reach, so a band fills and the lane stalls or drops tops under
a load that the architecture requires to pass whole. Holding each top once and widening the bottom's band mask
instead keeps every band at about 25 such tops at every row tolerance.

* A top enters once some bottom already read reaches it (its ``col_half`` is at most the largest widened upper
  bound so far) and every band it belongs to has a free entry. The window takes one top from each stream per
  cycle. The copy stream writes first and takes the lowest free entry of a band, and the SRAM stream gets the
  next one.
* While neither stream has ended, the two streams are not in one order, so a top enters only when the bottom at
  the head reaches it or when it lies no further than the next top of the other stream. Once one stream has
  ended, the other follows the rule above alone.
* A top leaves, or is skipped without entering, once its ``col_half`` is below the largest widened lower bound
  of the bottoms that have reached the head, because no later bottom can reach it. The comparison of every
  entry with that bound is registered, so an entry is freed in the second cycle after the bound moves.
* The bottom at the head is ready once, in each stream, the next top lies beyond its widened upper bound or the
  stream has ended. Every top that it can pair with has then entered. It stays ready while the output queue
  holds it back.
* A top is dropped only when the bottom at the head still needs it, one of its bands has no free entry (after
  the other stream's write in the same cycle) and the bound has not moved in the previous cycle. It enters the
  bands that have room and is counted once in ``window_dropped``, so a lane can count two drops in one cycle.

A full band then holds only tops between the head's widened lower bound and ``c + BEND_WINDOW + 12``. Tops of
the dropped top's own stream entered before it, so they lie at most six half-pixels past it. A top of the other
stream entered when a head at most six half-pixels past the current one reached it, or when it lay no further
than a top of the dropped top's stream that came before the dropped one, which is again at most six half-pixels
past it. A drop therefore needs more than 32 tops of one band from ``c - BEND_WINDOW - 6`` to
``c + BEND_WINDOW + 12``, which is the specification's window-limited condition. The upper end is six
half-pixels past the widened reach because tops for later bottoms can already be in the band when the head needs
a top that arrived out of order.

Candidates
~~~~~~~~~~

The comparison takes one stage (``hsl_correlator_compare``) over all 128 entries of the window. An entry whose
band is outside the bottom's mask is disabled. For each entry the stage makes the six range checks against the
bounds prepared for the bottom and five subtractions side by side: ``bend`` and ``-bend``, ``dt`` and ``-dt``,
and ``dt - DT_MIN``. The sign of ``bend`` and ``dt`` then selects the magnitude, and ``dt - DT_MIN`` is shifted
by ``DT_SHIFT`` to give the bin, so no add follows another. The ranking key is ``{invalid, |bend|, |dt|, bend >=
0, dt >= 0}``, smaller is better, which gives the specification's order of smaller ``|bend|``, then ``|dt|``,
then ``bend``, then ``dt``.

A seven-level tree keeps the best two (``hsl_correlator_rank``). Its first five levels rank each band on its own
and its last two merge the bands. The leaf level makes one key compare per pair, and every later level makes its
three key compares side by side and then selects. The last level is not registered, because the output queue
registers it. Entries that are equal in all four fields give identical stubs. The relative-time bin is the
highest ``k`` with ``RT_EDGE[k] <= B.time`` for ``k`` from 1 to 3, which matches the specification when the
edges increase.

The cost of one lane in compare and add units, each of up to 12 bits, is given below.

.. list-table::
   :header-rows: 1

   * - Unit
     - Count
   * - Range compares
     - 768
   * - Subtractions
     - 640
   * - Key compares in the tree
     - 253
   * - Pipeline flops of the comparison and tree
     - about 8,900

The eight lanes together hold 6,144 range compares, 5,120 subtractions and 2,024 key compares.

A bottom with at least one candidate gives one entry of the lane's 16-entry output queue, offered as
``cand_valid_o[r] = 2'b01`` or ``2'b11`` with the better candidate in position 0. A bottom is compared only
while the queue has room for every bottom already in the pipeline, so a stalled table stalls the lane and
loses nothing. The bottom and top read pointers keep credit counters of the places left in their queues, taken
by a read and given back when an entry leaves or a read returns nothing, so no request waits on a sum. The
credit counters are triplicated and reset at each crossing start. The bottom path of a lane (the bounds
stages, the bottom queue and its credit) is a module of its own, ``hsl_correlator_bottom`` (instance
``u_bottom``), and so is its read issue (the control state, the three read pointers, the top and head copy
credits and the counts of reads in flight), ``hsl_correlator_issue`` (instance ``u_issue``).

End of a crossing
~~~~~~~~~~~~~~~~~

A lane is done when it has compared or dropped all its bottom clusters, none of its top or head copy reads is
in flight and its output queue is empty. When every lane is done, the block waits four cycles for its counters
to settle and then offers the end record, holding it until ``end_ready_i``. No lane starts the next crossing
before that handshake. The lanes' settings for the next crossing are prepared in the three cycles after the end
record. The control registers ``start`` in the cycle in which both layers are done, and it reads the lanes'
``done`` only from the second cycle after ``start``, when it belongs to the new crossing. The control starts
every lane in the same cycle, but nothing depends on it: each lane has its own request queue and return path,
a region's SRAM keeps serving its neighbours after its own lane is done, and the control waits for every lane.
A crossing aborted before it started counts every bottom cluster that the bottom layer stores for it,
including those stored after the abort.

Settings of a crossing
~~~~~~~~~~~~~~~~~~~~~~

The crossing control keeps one configuration set per crossing slot and writes slot ``s`` in the cycle of the
crossing start that takes it, so the new set is on ``cfg_back_i`` from the next cycle. Both stores and the
sequencer (``hsl_correlation_ctrl``) register the fields they use, for every slot, in triplicated copies that
load on every cycle. Every bound, band limit and lane setting is then derived from those copies, never from the
port:

.. list-table::
   :header-rows: 1

   * - Copy
     - Cycles after the set changes on the port
   * - store keep bound, lower end
     - 2
   * - store keep bound, upper end, and head and tail band limits
     - 3
   * - lane settings of the slot being correlated
     - 3

A store uses the bounds of the slot it writes, which follows the layer's done pulses. The first cluster of a
crossing reaches a store no earlier than the crossing start plus the front-end flush (7 cycles, see Latency in
the specification), and it is compared with the bounds in the cycle after it arrives. The bounds of its slot have therefore held the new set for at least four cycles when it is written.
The lanes take their settings from the sequencer's slot, which changes only when an end record is accepted and
is then held through three setup cycles. The lanes start no earlier than the cycle in which both layers have
finished the crossing, which is at least the flush and the merge after the crossing start. A slot's set is
rewritten only when the crossing four starts later takes the slot, at least 1,284 cycles on (2,560 at the
640-cycle spacing), and at least 640 cycles after the start two crossings later. By then the crossing has passed
its correlation deadline, 555 cycles after that start, and its lanes and lookups have drained, so no crossing
meets another crossing's settings.

Assertions check both ends of this argument in every simulation. ``SettingsSettled`` in each store requires
that the set of the slot being written has not changed in the three cycles before a cluster is registered, and
in the sequencer that the set and the slot have not changed in the three cycles before the lanes start.
``SettingsHeld`` requires that the set does not change while its crossing is being compared. A testbench that
drives the block alone must therefore hold a slot's set for three cycles before the first cluster of its
crossing, as ``dv/unit/correlation`` does.

Pipeline and cycle budget
-------------------------

.. list-table::
   :header-rows: 1

   * - Step
     - Cycles
   * - store write after arrival
     - 2
   * - crossing start to first read (settings are registered and derived)
     - 4
   * - both layers done to ``start`` at the lanes
     - 1
   * - ``start`` to the first top read at the store
     - 2
   * - SRAM read, output register, SECDED decode
     - 3
   * - top word through the control to the lane
     - 1
   * - head copy read, from the lane's request register
     - 1
   * - read-back from SRAM into the head copy
     - 3
   * - bottom bounds
     - 2
   * - comparison with every band
     - 1
   * - ranking tree, the last level into the output queue
     - 7
   * - candidate offered
     - 1 after ranking

Every stage holds at most one add or compare of up to 16 bits, with its muxes. A lane takes in one top from
each stream and compares one bottom per cycle when they are ready, at any row tolerance.

The tail band of the left neighbour and the own tops within the first bottom's reach must all be taken in
before the first comparison. The own lane's first 32 body clusters come from the head copy while the SRAM
stream reads the tail band, so the window fill lasts about as long as the longer of the two. The smoke test runs
a dense lane with 256 tops near the right edge of region 0, then 192 tops and 256 bottom clusters in region 1,
each bottom with two candidates, a bend window of 2, a row tolerance of 511 and the table always ready. At that
bend window the tops of region 0 lie outside the tail band, so the lane reads none of them. ``make test``
measures these figures in ``unit/corr_smoke``:

.. list-table::
   :header-rows: 1

   * - Figure
     - Cycles after the crossing starts
   * - first candidate offered
     - 37
   * - end record offered
     - 298

At any row tolerance a lane needs about the tail length plus the larger of its bottom and top counts. With 256
tops per region, a bend window of 15 and equal region offsets, the head copy shortens the window fill,
whose budget the specification's section Latency gives. No top-level test reports the cycle in which a
lane makes its first comparison.

Testing
-------

``dv/unit/corr_smoke`` drives a few crossings with values worked out by hand: a stub inside a region,
stubs across region edges in both directions, the two sensor edges with region offsets, a region that
overflows, discarded clusters and the worst lane above. It then resets the block while a crossing is being
written and sends the directed crossing again from the first cycle after reset. The unit testbench in
``dv/unit/correlation`` checks the block against the reference model.
``dv/unit/correlation_deadline`` stops crossings at their correlation deadline while they run or wait, and
``dv/unit/corr_window_rate`` checks that a lane compares one bottom per cycle on an even grid whose tops lie on
the band edges, at every region offset.
