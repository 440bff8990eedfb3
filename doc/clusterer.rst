Clusterer design note
=====================

Each layer has one ``hsl_cluster_layer``. It holds eight ``hsl_clusterer`` instances, one per bus, and seven
``hsl_boundary_merger`` instances, one per boundary between neighbouring buses. Clusters that touch no bus
boundary leave through a queue of their bus, and fragments go to the merger of their boundary. A region output
takes at most one cluster per cycle, and the clusters of one crossing leave before any of the next.

Layer modules
-------------

``hsl_cluster_layer`` holds instances and the few gates that join them. Its own logic is placed in two
modules, so that it can be laid out apart from the clusterers, mergers and body queues.

.. list-table::
   :header-rows: 1

   * - Instance
     - Module
     - Contents
   * - ``g_bus[b].u_clusterer``
     - ``hsl_clusterer``
     - Clusterer of bus ``b``.
   * - ``g_body[b].u_stage``
     - ``hsl_cluster_body_stage``
     - Body cluster record of bus ``b`` in two stages (sums and spans, then the width class and the queue
       entry), with the done pulse of the bus beside it.
   * - ``g_body[b].u_body_fifo``
     - ``hsl_cluster_body_queue``
     - Body queue of bus ``b``.
   * - ``g_merger[b].u_merger``
     - ``hsl_boundary_merger``
     - Merger of boundary ``b``, between bus ``b - 1`` and bus ``b``.
   * - ``u_control``
     - ``hsl_cluster_layer_ctrl``
     - Triplicated crossing state (``u_ctrl``), region output registers, crossing completion and settle time,
       per-crossing counts and the error sums for the counters.

Every output of the two modules comes from a register or from the voter of a triplicated register, so no
path runs from one of their inputs to one of their outputs. The logic that must pass a handshake within a
cycle stays in ``hsl_cluster_layer``:

* the routing of each emitted cluster to its body stage or to a merger, from the fragment flags of the record,
* the stop of each clusterer, which compares the registered count of its body queue with the limit,
* the pops of the body queues and merger outputs, from the queue heads, the crossing in front and the settle
  flag,
* the ToA window of the crossing being clustered, selected by its slot, and the OR of the upset flags.

The control module selects each region output from the pops, so the pop rule is written once.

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
       ``y + 1`` and the position and close keys of the hit.
   * - read
     - Reads rows ``y - 1``, ``y`` and ``y + 1`` of the line buffer and the saved replaced row, and tests every
       source against column and window at once. It marks the slots that belong to the hits one and two
       ahead, whose rows are not written yet, and finds whether the hit is in the same column as the hit
       before it or in the next one.
   * - translate
     - Maps each stored label to the label of its surviving cluster through the table. A slot of the hit two
       ahead takes that hit's label from the record stage. It also compares every close key of the table with
       the hit position, with the keys of the two hits ahead forwarded.
   * - label
     - Compares the translated labels with the labels of the previous hit and with each other, then picks the
       surviving label, the merges, the closes due at this position, the overflow decision and the
       allocation. It writes the row of the hit, repoints the table entries of the absorbed clusters and
       writes the first-column rows.
   * - record
     - Reads the records and close keys of the merged clusters and writes the surviving entry. The
       minimum and maximum fields over the hit and its four neighbours come from one level of pairwise
       compares.

A label that leaves the translate stage reflects every merge up to the hit two ahead. The hit one ahead
is in the label stage at that time, so the label stage marks each slot whose label has since become the
previous hit's survivor (an inset slot), and every later test uses either the translated label or that
survivor. Only the hits at ``(x - 1, y - 1..y + 1)`` and ``(x, y - 1)`` can be earlier neighbours. Because
every stage reads state written by the hit before it and forwards that hit, the pipeline accepts one hit per
cycle through any merge pattern.

The clusterer is split into the submodules below. ``hsl_clusterer`` keeps the pipeline registers of the
read, translate, label and record stages and the crossing sequencing, whose group numbers and crossing tags
the open table reads.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``hsl_cluster_window``
     - Input register, ToA window bounds, neighbour rows and columns, and the position and close keys.
   * - ``hsl_cluster_line_buffer``
     - Line buffer rows, valid planes, the saved replaced row, the neighbour read and the slots of the two
       hits ahead.
   * - ``hsl_cluster_roots``
     - Surviving label of every table entry, the translation of the stored labels and the repointing on a
       merge.
   * - ``hsl_cluster_labeller``
     - Label resolution of the four neighbours against the previous hit, the surviving label, and the absorbed
       and member flags.
   * - ``hsl_cluster_table``
     - Open, waiting and absorbed entries of the open table, their crossing tags and close groups, the
       free-entry and overflow test, and the emission select with the next group numbers.
   * - ``hsl_cluster_close_keys``
     - Close key of every entry, the last-column key fold and the forwarded close compares.
   * - ``hsl_cluster_records``
     - Cluster records and the record fold of the record stage, with the read port of the emission.
   * - ``hsl_cluster_emitter``
     - ToT sum pipeline, ToT accumulators, the three emission stages and the fragment counters.
   * - ``hsl_cluster_numbers``
     - First-column and last-column fragment numbers of every entry, their fold in the record stage, the links
       of merged numbers, the triplicated issue counts and the read port of the emission.
   * - ``hsl_cluster_edges``
     - Both edge columns of the bus, each an ``hsl_cluster_edge_column``.
   * - ``hsl_cluster_edge_column``
     - Store, links and run scan of one edge column, with the filters that keep late links and leaves of a
       closed crossing out of its bank.
   * - ``hsl_cluster_edge_store``
     - Rows of one edge column in single-port SRAM by groups of four, with SECDED, the write buffer of the
       open group, the present and pending masks, and the read side that passes the segments of the scanned
       bank in row order through a 32-entry queue. Its write and read pointers are a triplicated register.
   * - ``hsl_cluster_edge_links``
     - Link register, link array, linked and leave masks of one edge column and the two steps of the root
       look-up.
   * - ``hsl_cluster_edge_scan``
     - Run scan of one edge column, placed for the first and the last column, with its look-up stage. Its
       crossing tag, look-up valid flag, run position and run valid flag are a triplicated register. It
       writes back the root of every segment whose fragment has left.

Line buffer
~~~~~~~~~~~

The line buffer holds 256 rows of ``{parity, time, label}`` (16 bits each) and two valid planes of 256 bits,
one per column parity. The label stage writes the row of every hit once, with the label that the hit was
given and the parity of its column, and sets the row's bit in the plane of that parity. A merge never rewrites
a row. The read stage reads three rows and their plane bits in each cycle. Apart from the write decode and the
plane clears, the buffer has no logic per row.

A plane is cleared when a column of its parity starts on the write side, both planes are cleared when the
column before the new one had no hit, and both are cleared at the crossing end. A row counts for a hit in
column ``x`` when its plane bit is set and its parity is that of ``x - 1`` (or of ``x`` for the row just above).
A row written in column ``x`` itself has the other parity, and a row written two or more columns back has been
cleared from its plane, so it never looks current, whatever its label names now.

The planes are cleared on the write side, two stages after the read, so a column start can still be on its
way when a hit reads the rows. The read stage therefore trusts the plane of the previous column only while
the last hit written is in column ``x - 1`` or ``x``, and the plane of its own column only while that hit is in
column ``x``. In every other case the rows that the hit could need belong to the two hits ahead and are
forwarded. The read stage ignores every row while the crossing end marker is in one of the two stages ahead
of it.

The two hits ahead have not written their rows when a hit reads them:

* A slot of the hit one ahead goes on as a forwarded slot. The label stage takes that hit's label from the
  record stage, as for any inset slot, and drops the slot if the hit overflowed.
* A slot of the hit two ahead takes that hit's label and overflow flag from the record stage in the
  translate stage.

When a row is written, the row it replaces is saved with its row number, the writer's column and whether it
held the previous column. The next hit of the same column finds the entry ``(x - 1, y - 1)`` there if its read
comes after the write, which happens when bubbles separate the two hits. An overflow hit clears its plane
bit, so it is never a neighbour.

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

The table has 66 entries. Each entry is free, open, absorbed or closed and waiting, and it carries the label
of its surviving cluster, which is its own label while it is open or waiting. Every stored label read from the
line buffer is translated through the table. When a hit merges clusters, every entry that names one of the
absorbed labels is repointed to the survivor in the same cycle, so the table stays flat and one translation is
always enough. The compare against the absorbed labels is made once per entry, over the 66 entries only.

An open entry keeps its close key, ``(c + 1, R + 1)`` or ``(c, max(R, R') + 1)`` in the last column of the bus.
Outside the last column the key follows from the newest hit alone, because a joining hit is always the newest
hit of the cluster. In the last column a member can reach further down through column ``c - 1``. A hit in that
column has the key ``(c, R' + 1)`` already, so the record stage folds the key row as the largest over the hit and
its members, with the same pairwise compares as the record fields.

Every open key is compared with the hit position in the translate stage. The keys that the label and record
stages are still folding for the two hits ahead are forwarded as compare results. A folded key has passed a
position exactly when the hit's own key and every member key have passed it, so the forward is an AND over
compares made in parallel, and the label stage supplies only selections.

Freeing labels
~~~~~~~~~~~~~~

An absorbed entry can be reused only when no current row can name it. Rows that name it were written in its
merge column ``c`` or before, so it is free from the first hit in column ``c + 2``, also when the merged
cluster has closed in between. Two 66-bit sets hold the
entries absorbed in the label stage's current column and in the column before. The read stage finds whether
each hit is in the same column as the hit before it, in the next one, or further on, and the label stage
then keeps both sets, releases the older one, or releases both. The crossing end releases both.

A closed entry is free once its cluster has left, without waiting for column ``c + 2``. The close rule keeps
every later hit away from the pixels of a closed cluster, so none of its rows is ever read as a neighbour
again, and its label can stay in the buffer. The assertion ``NeighbourClosing`` checks that no hit touches a
closing cluster, and ``StoredLabelFree`` checks that every row found as a neighbour names an open or absorbed
entry.

The specification counts open clusters and absorbed entries against the 64 entries. The overflow test takes
the open flags with the passed close keys cleared, adds the absorbed entries that are still held at the hit,
and asks a small saturating tree whether at most two of the 66 entries remain. The tree reads registers
and the column flags of the read stage, and the hit only gates its result. An overflow hit takes a spare entry
as a closed one-pixel cluster and leaves through the same queue. The free entry for a new cluster and the entry
to emit are both the lowest set bit of a vector, found in a tree of pairs.

Waiting entries are not counted by the overflow test, because a closed cluster takes no entry in the
specification. They are freed in time by the following rule: while any entry waits and the body queue has
room, the emission takes one waiting entry in every cycle, across crossing ends too (see Emission order). A hit
takes at most one entry. While entries wait, the number of taken entries therefore cannot grow, and while none
wait it is at most 64 before the hit. Open, absorbed and waiting entries together never exceed 65, so two spare
entries are enough and a new cluster always finds a free entry. The assertion ``EmitWhileWaiting`` checks
that the emission takes an entry in every such cycle, and ``AllocWithoutFree`` that a free entry is found.

The rule is tightest after a crossing end that flushes 64 open clusters, for example 64 first-column
fragments that nothing closes before the end. When a real start follows an inserted crossing just after its
guard interval, the next crossing can open one cluster per cycle from the cycle after the flush. The table
then holds 64 or 65 entries until the flushed clusters have left, 64 cycles later, and every cycle in which the
emission took nothing during that time would take one more entry. Two such cycles leave no free entry.

Emission order
~~~~~~~~~~~~~~

Closed entries wait in the table and leave one per cycle in closing order, so clusters that close together
need no queue of their own. The entries closed at one hit position, with an overflow
hit at that position, get one close group number, and the emission takes the lowest-numbered entry of the
oldest group. The flush at the crossing end gets the next number, also when it comes with a hit, so the hit's
closes leave before the flushed clusters. A group number is issued only for a
non-empty group, so the emission moves to the next group in the cycle that takes the last entry of the current
one and loses no cycle. Group numbers are seven bits wide, which covers the 66 entries that can wait at once.
The issue number one and two ahead is added from the register alone, and the close and flush flags of the
label stage only select among the three, so the overflow decision is not followed by an add. Whether the
emitted entry is the last of its group is a tree test for a second candidate, not a count.

The emission moves to the next crossing in the cycle that takes the last waiting entry of the crossing in
front, found by the same tree test over the entries of that crossing, or in the first cycle in which that
crossing has ended with no entry waiting. The switch therefore loses no cycle, and the next crossing's entries
can leave while the emission stages still hold the last cluster of the one in front. The crossing's
``done_o`` travels through four stages of the triplicated control state beside that cluster, so it follows
the cluster's ``emit_valid_o`` by two cycles. When the crossing ends with its stages already empty, ``done_o``
follows in the next cycle.

Labels are seven bits wide and name one of 66 entries. Every label is allocated from the free vector, copied
from a translated label or taken from the record stage, so none is ever past the end. The record, close-key,
ToT and survivor tables are read through selects over exactly their 66 entries, which give zero for any other
label, so simulation and the netlist agree on every read. Each of these modules asserts that every label it
is given is in range.

Upsets
~~~~~~

The columns of the last hit read and of the last hit written, which decide when absorbed entries are released
and when a plane can be trusted, are part of the clusterer's triplicated control state with the crossing and
emission sequencing, and the upset injector reaches them through that register. The line buffer rows and
planes, the survivor labels and the open, absorbed and waiting sets are cluster data like the records, and
they are not triplicated. The planes are cleared at every column start and crossing end.

The fragment number issue counts are a triplicated register, and the tag of the record stage, which selects
the bank of the edge-row writes and tells the last-column scan that its crossing has left, is part of the
clusterer's triplicated control state. Each edge store keeps its open group, seal request, next pick, words in
flight, stop flag and queue pointers in a triplicated register, and each edge scan its crossing tag, look-up
valid flag, run position and run valid flag. The SRAM words, the write register and buffer, the queue entries,
the present and pending masks, the link registers and arrays and the leave masks are data.

Boundary merge
--------------

Fragments can gain runs until they close, in the first column and, under the close rule, in the last column
too. A last-column fragment can hold rows 90 and 93 of column 63 through its hits in column 62, or two runs
with another fragment's run between them. The rows of both boundary columns are kept per crossing, each row
written once with the time of its hit and a fragment number, and never rewritten when clusters merge. They
are stored by groups of four rows in SRAM (see Edge-column stores below).

Fragment numbers
~~~~~~~~~~~~~~~~

Each table entry carries a first-column number and a last-column number, each with a valid bit, in
``hsl_cluster_numbers``. The record stage folds them for every hit: a side's number is the smallest valid
number among the merged clusters, and a hit in the edge column whose clusters have no number of that side is
given the next number of the crossing. An overflow hit gets no number and writes no row. The hit's row is then
written with the folded number, so rows are written in the record stage, one stage after the label stage. The
issue counts are a triplicated register and restart at each crossing end.

Numbers are issued in row order, because every hit of an edge column arrives in row order, and the hit at the
topmost row of a fragment in that column is always the one that was issued a number. A fragment's smallest
number is therefore the number of its topmost row, and it is the number that the fragment leaves with. A
first-column number is issued only while the sweep is in column 0, where no cluster closes and no entry is
freed, so a crossing issues at most 64. A last-column crossing issues at most one number per row, 256.

When clusters that hold numbers of one side merge, every number other than the smallest is linked to it.
Links are written into a small array per side and crossing bank (64 or 256 numbers), through up to four
write ports, together with a linked mask. A link always points to a smaller number. Nothing is rewritten
per row, and the only per-entry logic is the fold over the 66 table entries.

The links of a merge are registered once before they are written, so that the write decode of the link
array starts from flops, and a link lands in the cycle after the record stage makes it. Until then its number
looks like a root of its own. That number belongs to an open cluster and is not its smallest, so it never
leaves, and the scan only waits one cycle longer at a row that carries it. A link that arrives in the cycle
in which the scan clears its bank is dropped, as it would have been cleared had it been written at once.

Finding the root of a row
~~~~~~~~~~~~~~~~~~~~~~~~~

A number's root is found in two reads of the link array: ``step(step(n))``, where ``step(n)`` is the link of
``n`` when ``n`` is linked and ``n`` itself otherwise. The row's fragment has left when the leave mask holds
its root. The leave mask is set from the numbers of each fragment as it leaves, in the emission read stage.

Two reads are enough because the scan writes back what it finds. Whenever a scan enters a row whose fragment
has left, it writes the root into the link of that row's number. Take a row with number ``n`` that is linked
to ``p``. Then ``p < n``, so the row at which ``p`` was issued lies above and has been scanned. The scan waits
at each row until its fragment has left, and ``p`` was linked to the same cluster as ``n`` before that
cluster left, so the scan wrote the final root into the link of ``p``. While the scan waits at a row, that
row's number is never linked: a link to a smaller number would name a row that the scan has passed, whose
fragment would have left already. The assertion ``CompressOpen`` checks that every root the scan writes back
has left, and ``LinksDown`` that every link points to a smaller number.

The look-up is split over two cycles. When a segment enters the scan's look-up stage, the first step of its
number is read and registered with it, and the second step and the leave mask are read in the next cycle.
While the segment waits there, its first step is read again every cycle, because a merge can still link its
number. A first step that is one cycle old can only name a number of the same cluster, and such a number is
in the leave mask only if it is the root, so an old step never makes a row look final with a wrong root. The
scan writes the root back as soon as the held segment's fragment has left, whether or not the segment is taken
in that cycle. The segment behind it reads its first step in that same cycle and misses the write, but its
second step comes a cycle later and sees it, which is all that the argument above needs.

The link, linked and leave arrays are cleared with the present mask when the scan of their bank ends.

Edge-column stores
~~~~~~~~~~~~~~~~~~

Each edge column of a bus has one single-port SRAM of 256 words through the RAM wrapper, 64 groups of four
rows per crossing bank. The RAM wrapper, with or without macros, holds its read data until its next read.
A word holds ``{time, number}`` for its four rows (56 data bits and 7 check bits in the
first column, 64 and 8 in the last), and the present mask of 256 bits per bank, in flops, says which rows hold
a hit. Rows arrive in row order and are registered once before they enter a write buffer of four entries,
in which the rows of one group gather. The buffer is written as one word, once, when a row of another group
or bank arrives or two cycles after the column is sealed. The first column is sealed when the record stage
passes it, the last column at the crossing end.

Rows of one word that follow each other and carry the same number form a segment. They belong to one
fragment, so the scan can take a whole segment with one root look-up. A row written right below a row of its
segment stores the earlier of its own time and the time stored above it, so the last row of a segment holds
the earliest time of the segment. The compare is made on the registered row, beside the number compare.

The read side serves the bank of its scan from the first row written on, in both columns. A pending mask of
64 bits per bank marks the groups whose word is written and not yet read. It is set when the buffer is
written and cleared when the word is read, so a pending group is always complete. The next group to read is
the lowest pending one, and it is kept in a register. Both candidates for the following pick, the lowest
pending group and the lowest one besides the group read now, come from flops, and the read only selects
between them. The word read is registered, decoded, registered with its present rows again, and split into
segments, which enter a 32-entry queue. A read is issued only when the queue has room for four segments for
each word in flight and for the new one, so a dense column streams at one word per cycle. Writes take the
port first, so a read waits while a write is due.

The scan takes the segment at the head of the queue into its look-up stage. It extends its run when that
segment starts at the next row, has left and has the run's root, and it ends the run when the segment does
not fit or when the read side has passed the row below the run without finding it. In the same cycle it can
start the next run with the segment, so the scan takes one segment, up to a word of rows, per cycle. The read
side reports as passed every row below the oldest group it has in flight, its lowest pending group, or the
open group, one cycle late. It reports the column done once it is sealed, its last row is written, no group
is pending and no word is in flight. The run scan then closes the column with its end-of-column marker and
clears the present, pending, linked and leave masks of the bank.

A row whose segment has entered the queue counts as passed, and the column can be reported done while the
queue still holds the segments of its last word. A run whose look-up stage is empty therefore ends on a
passed row or a done column only when the queue is empty too. Otherwise the last group of a column, read
after the seal, would be cut off from the run above it whenever the run's fragment leaves before that word
is read, and the merger would see two runs where the specification has one.

A single error in a word read is corrected and counted. The first word read with a double error stops the read
side for that crossing: it is counted, its rows and every later row are dropped, the words still in flight are
neither counted nor passed on, and the column is reported done once they have drained. Every row that the
scan has entered before then lies above the bad word, so the two-read root look-up stays exact, and a row
whose link points past a dropped row is never looked at. Each clusterer reports the corrected and the double
errors of each column, with the crossing tag of the double error, and the layer sums them for
``CNT_EDGE_SINGLE`` and ``CNT_EDGE_DOUBLE`` and sets ``edge_double`` in the crossing's trailer.

Edge store ports
~~~~~~~~~~~~~~~~

``hsl_cluster_edge_store`` has the parameters ``NumBanks`` (crossing banks, four in the layer) and
``NumberWidth`` (6 bits in the first column, 8 in the last). Cycles below are counted from the cycle in which
an input is first seen high at a rising edge. ``bound_o``, ``single_o`` and ``double_o`` are registered, and
the other outputs are decoded from registers in the same cycle.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``rst_tmr_ni``, ``rst_ni``
     - in
     - Active-low asynchronous resets, three copies for the triplicated pointers and one for the rest. After
       a reset every bank is empty, nothing is in flight and the queue is empty.
   * - ``write_i``, ``write_bank_i``, ``write_row_i``, ``write_time_i``, ``write_number_i``
     - in
     - One row per cycle. The rows of a bank arrive in increasing row order, each row once.
   * - ``seal_i``
     - in
     - One-cycle pulse in a cycle after the last row of the column. No row of the last group may follow it.
   * - ``stream_bank_i``
     - in
     - Bank that is read. It may change only while ``stream_start_i`` is low or in the cycle after
       ``stream_clear_i``.
   * - ``stream_start_i``
     - in
     - Level, held high for the whole scan. Groups are read only while it is high.
       ``hsl_cluster_edge_column`` ties it high, so both columns are read from the first row written.
   * - ``stream_sealed_i``
     - in
     - Level, high from the cycle of ``seal_i`` or later until the clear. It lets the column be done.
   * - ``stream_clear_i``
     - in
     - One-cycle pulse that ends the scan of ``stream_bank_i``. It clears the bank's present and pending
       masks, the queue, the stop flag and ``bound_o``. The scan gives it once ``done_o`` is high and the
       queue is empty.
   * - ``head_valid_o``
     - out
     - The queue holds a segment.
   * - ``head_row_o``, ``head_last_o``
     - out
     - First and last row of the segment at the head, both in the same group.
   * - ``head_time_o``, ``head_number_o``
     - out
     - Earliest time of the segment's rows and their common number.
   * - ``pop_i``
     - in
     - Takes the head segment in this cycle. Allowed only while ``head_valid_o`` is high.
   * - ``bound_o``
     - out
     - Every present row below it has entered the queue. It is the first row of the oldest group in
       flight, or else of the next group that has rows (the lowest pending group), or else of the bank's
       group in the write buffer or write register. With none of these it is 256 once the column is
       sealed and 0 before. It is 256 once the read side has stopped. It is registered, so it shows the
       state of the cycle before.
   * - ``done_o``
     - out
     - The column is sealed, no row of the bank waits in the write register or buffer, no group is pending
       (or the read side has stopped) and no word is in flight. Segments can still be in the queue.
   * - ``single_o``, ``double_o``
     - out
     - One-cycle pulse for each word read with a corrected or a double error while the read side runs,
       three cycles after its read.
   * - ``seu_o``
     - out
     - The copies of the triplicated pointers differ.

The read side keeps these delays:

* A row is registered in the cycle after it is on the pins. A group's word is written in that cycle when the
  row opens another group, and the last word of a column two cycles after ``seal_i``. A word becomes
  pending when it is written.
* The first read is issued in the cycle after ``stream_start_i`` is first high, when a group is pending and
  no write is due. The segments of a word read in cycle ``r`` are at the head from cycle ``r + 4``.
* A read is issued when the queue holds at most ``28 - 4k`` segments with ``k`` words in flight, so
  a consumer that pops every cycle gets one word per cycle, and a stalled consumer leaves the read side at
  rest with up to 32 segments in the queue.
* ``done_o`` rises in the cycle in which the segments of the last word reach the queue, ``r + 4`` for a last
  read in cycle ``r``.

Run scans
~~~~~~~~~

The runs are walked while the crossing streams, in the order the specification gives:

* The first-column scan of a crossing reads the rows while they are written, so its queue is full when the
  fragments start to leave. It takes one segment per cycle and waits at a segment until its fragment has
  left. A run ends at the first row below that is empty, has another root or has not yet left. A row whose
  fragment is still open can never join a fragment that has already left, so the last case is a real run end.
  The run carries the root as its fragment number.
* The last-column scan works the same way. Its fragments leave while the bus still streams its last column.
  Rows are written in hit order, so every row of a complete group has been swept. Each scan closes its column
  only once it is sealed: the first column when the record stage passes it, the last column when the crossing
  has left the record stage.
* Each scan looks up one number per cycle, in two reads of the link array over two cycles and one read of the
  leave mask.
* Each side of a merger takes its runs into a two-entry slice (an ``hsl_fifo``) and gives the clusterer a
  ready from the slice's fill level alone. A run is fetched as it leaves the slice, where the fetch rules are
  applied, so no path runs from a run port to a ready port and the fetch costs one cycle more.
* Runs of either side take the record of their fragment from the store of that side, or from a four-entry
  buffer of the fragments written last, so that runs keep flowing while fragments are still being written.
  Store words carry SECDED. The word read is registered before it is decoded, so a run enters its walk
  queue two cycles after it is fetched. A run read with a double error enters the queue marked, never pairs
  and closes its fragment at that boundary as a merge would, so the fragment is dropped unless it has
  already merged.
  Each side places one ``hsl_cluster_fragment_store``, which holds the SRAM with its SECDED encoder and
  decoder, the buffer of recent fragments and the read register.
* The walk forms the union of the left run's record with the records of the first two right runs beside
  its compares, so a pair only selects one of them. The merged records and the lone fragments pass through
  three emission stages (record, sums and differences, output record) into an eight-entry output queue.
  Both are in ``hsl_boundary_output``, which also keeps the room count that lets the walk step.
* The walk itself (the compares, the step and skip decisions, the unions and the merged flags) is placed in
  ``hsl_boundary_walk`` (``u_walk``). The merger keeps the input slices, the stores, the reads in flight and
  the two walk queues.

Each walk step compares the left run at the head with the first two right runs in parallel. When the first
right run ends before the left run and can neither pair nor leave as a lone fragment, its step would only move
the right pointer. The walk then steps over it and makes the step with the second right run in the same cycle.
This keeps one left run per cycle for the dense patterns in which every second right run has already merged.

Fragment numbers are sparse, because a number absorbed by a merge never leaves. The merged state of each
fragment is kept in one flag per fragment number and side, cleared when the walk of
the crossing ends. The result therefore depends only on the hit lists, whichever bus reaches the boundary first.
A merged pair leaves at once, and an unmerged fragment of either side leaves when its last run is passed. The
last run is the one that ends at the largest row of the fragment in the boundary column.

The walk never looks these flags up by fragment number. Each run copies the flag of its fragment when it
enters its walk queue, and a merge or a run read with a double error sets the copy of every queued run of
that fragment in the same cycle. The walk therefore reads the flags of the left head and of the first two
right runs from flops. The left walk queue is a six-entry FIFO behind a head register, and a run goes
straight into the head register when the FIFO is empty, so the walk starts from flops on both sides without
a cycle more on the way in. The assertions ``LeftFlagStale``, ``HeadFlagStale`` and
``NextFlagStale`` check every copy that the walk reads against the flag array.

The output of boundary ``b`` goes to region ``b`` as an edge cluster when its center lies
in region ``b``, and to region ``b - 1`` as a body cluster otherwise.

A lower output of boundary ``b`` can only leave after its left fragment closed. By then the left bus sweeps its
last column, every body cluster that closed earlier has left before the fragment, and a body cluster that
closes later ends in column 62 or 63 of the bus. A cluster that is not wide then has a center at most six
half-pixels below the merged output, which the store's order rule allows.

Queues
------

Every queue between the clusterers, the mergers and the cluster stores is listed below, with the row queue
of each edge column. Only the body queues hold more than 4,096 bits, and they are in SRAM.

.. list-table::
   :header-rows: 1

   * - Queue
     - Module
     - Entries
     - Storage per instance
   * - Body queue, one per bus
     - ``hsl_cluster_body_queue``
     - 512 of 40 bits
     - SRAM of 256 words of 94 bits, 582 bits of flops (write stage, head, read register)
   * - Output queue, one per boundary
     - ``hsl_boundary_output``
     - 8 of 44 bits
     - 352 bits of flops
   * - Run slice, two per boundary
     - ``hsl_boundary_merger``
     - 2 of 35 bits
     - 70 bits of flops
   * - Left walk queue, one per boundary
     - ``hsl_boundary_merger``
     - 7 of 125 bits (a head register and a FIFO of 6)
     - 875 bits of flops and a merged flag
   * - Right walk queue, one per boundary
     - ``hsl_boundary_merger``
     - 6 of 116 bits
     - 696 bits of flops and 6 merged flags
   * - Recent fragments, one per store side
     - ``hsl_cluster_fragment_store``
     - 4 of 82 bits (left) or 81 bits (right)
     - 328 or 324 bits of flops
   * - Edge rows, one per edge column of a bus
     - ``hsl_cluster_edge_store``
     - 32 segments of 24 bits (first column) or 26 bits (last column)
     - 768 or 832 bits of flops, a write register, a write buffer of four rows and a split register of one
       word

Body queue depth
~~~~~~~~~~~~~~~~

A body cluster leaves only when its crossing is the one in front, so the body queue of a bus must hold the
clusters of the next crossing that close before the crossing in front has left every region output and every
merger. The crossing in front completes once its merge has ended and its own clusters have left, and clusters
of the next crossing that stream in meanwhile do not hold it. Its merge has ended by ``done_o``, which the
figures measured below give at most 214 cycles after ``last_i``. With crossing starts 640 cycles apart and windows of at most 512 cycles, at least 128 of those
cycles pass before the next crossing's first hit, which leaves up to about 100 clusters to queue. The watchdog
removes that gap. A real start that arrives just after the guard interval of an inserted crossing opens the
next crossing in the cycle after the inserted one's last hit, and the inserted crossing, up to 256 cycles
long, can carry the dense boundary columns that give the longest merge. A bus can close one cluster per cycle,
so its queue must then take up to 217 clusters, over those 214 cycles and the three settle cycles, before any
can leave. A flop
queue within 4,096 bits holds at most 102 clusters of 40 bits, so the body queue is in SRAM.

The queue holds 512 clusters, as many as one bus can give in a whole crossing, in one 256-word single-port
SRAM of two clusters per word. The next crossing therefore always fits while the crossing in front leaves
before the one after the next starts. The clusterer stops emitting when seven entries of room remain, which
covers the stages in flight, and the assertion ``PushWhenFull`` checks that no cluster arrives at a full
queue.

Body queue operation
~~~~~~~~~~~~~~~~~~~~

A cluster goes straight to an eight-entry head in flops when the SRAM, its read pipeline and the write stage
are empty and the head has room, so a short queue leaves with the latency of a flop queue. Otherwise it enters
a four-entry write stage, and the two oldest staged clusters are written as one word, each with its own SECDED
check bits. When both a write and a read are due, they take turns, so each gets at least every second cycle
and one push and one pop per cycle are sustained. A read is issued only when the head has room for its two
clusters beside those of the reads in flight. The word read is registered, decoded in the next cycle and
written into the head. While the SRAM is empty, a cluster left alone in the write stage moves to the head.
When the queue streams through the SRAM with only a few clusters in it, the head can run empty for a cycle
while they are in the write stage or in a read. Each such cycle leaves one more cluster in the queue, so it
happens only until the queue holds as many clusters as that path is long.

Clusters are kept in crossing order, and the triplicated control state counts the clusters of each crossing
slot in the queue. The head therefore belongs to the crossing in front exactly when that crossing's count is
not zero, and the SRAM word carries no slot number that an error could change. A cluster read with a double
error is marked in the head and dropped when it reaches the front, and the crossing in front gets the trailer
flag ``queue_double``.

The region output takes a merger output only while the body queue has no cluster of the crossing in front on
its way to the head, so a merger output never overtakes an older body cluster. The order argument of the
boundary merge above relies on this.

Rules settled in the design
---------------------------

* No later hit can touch a cluster that has closed, so closed clusters stay in the line buffer and are never
  found as neighbours. The assertion ``NeighbourClosing`` checks it on every hit.
* A fragment with hits in both the first and the last column of its bus (always wide) leaves as an output of
  its left boundary. At its right boundary its run takes part in the walk but produces no output.
* The fragment flags of ``cluster_t`` are zero at the layer outputs.

Measured figures
----------------

The figures below are measured by ``make test`` in the cluster layer unit test (``unit/cluster_layer``, seeds 1
to 3).

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - Throughput under full load
     - 8.00 hits per cycle per layer (24,576 hits in 3,072 cycles)
   * - Largest open-cluster count under full load
     - 34 (model, seeds 1 and 3)
   * - Largest delay from ``last_i`` to ``done_o``
     - 207 cycles (dense boundary columns with alternating rows), 214 cycles when every fragment store word
       of that crossing has a double error
   * - Largest delay from ``last_i`` to ``done_o`` with random boundary runs
     - 210 cycles (``unit/cluster_merges``, seed 2, random runs at a ``TOA_WINDOW`` of 2)

The dense case keeps its delay for two reasons. The last bus has hits in its first column only, so its 64 first-column
fragments stay open until the crossing ends and are walked after it. The walk also takes one left run per cycle
at most, while the left bus delivers its last-column runs during the last 128 cycles of the crossing.

With a full column of four-row fragments on both sides of every boundary (``top/edge_columns_latency``,
crossing 3), buses 1 to 6 close their first-column fragments when their last column starts, so boundaries 1 to
6 merge while the left columns stream in and finish a few tens of cycles after ``last_i``. Bus 7 has no hit
after its first column, so its 64 first-column fragments stay open until the crossing ends, as the close rule
requires. They leave the clusterer one per cycle, each scan follows that emission a segment per cycle, and the
merged clusters reach region 6 a few cycles after their fragments.

The merge itself therefore adds only its pipeline depth. What sets the delay is that 64 clusters which close
at the crossing end pass one per cycle through one emission port, one walk and one region output, and the
store of region 6 takes one cluster per cycle. A bus whose open table is full of body clusters at the crossing
end is limited in the same way, because its body queue and its region output also pass one cluster per cycle.
Bringing the last trailer of ``top/edge_columns_latency`` within 700 cycles needs the layers done within about
40 cycles of ``last_i``, which is about four clusters per cycle from the flush through to the store.

The clusterers are timed and sized after route by ``make pnr``, and Layout by units gives their rows under
Results. A clusterer of buses 1 to 6, which has both edge columns, is well over the specification's budget of
80,000 cells and 12,000 flops. The table-full decision comes from a count over the 66 open-table entries
late in the label stage, so the clusterer sends it to the layer from a flop (``overflow_o`` and
``overflow_tag_o``, one cycle after the hit), which keeps the count out of the port's budget on the long die
of an inner clusterer.

The link arrays and their linked and leave masks hold 12,288 flops of a clusterer with both edge columns, the
present and pending masks of the edge stores 2,560 and the numbers of the table entries 1,056, and the rows
of both edge columns sit in SRAM. The pick of the next group is registered, the root look-up takes two
cycles and the links of a merge are registered, so that no path runs from the read position of an edge store
through the pick and the root look-up into the link array. A boundary merger starts its walk from flops and
forms the bounds of each left run from a registered window, so no merger path is among the worst of the layer.

Per-crossing counts
-------------------

The layer counts, per crossing slot, the fragments merged and the clusters that met a full table, and it
counts the clusters and wide clusters that leave. Each event source is matched to its slot in one stage, the
flags of a cycle are counted in a tree in the next, and the count is added to the saturating 16-bit total in
the third. The totals are final two cycles before the report at the end of the settle time, and an assertion
checks that no count is still in flight for the reported slot. A table-full event reaches the layer one
cycle after its hit, and the report of its crossing comes at least eight cycles after its total is final,
because the cluster of that hit must first leave through the emitter and the body stage. ``table_full_o``
gives the number of clusterers that reported a table-full hit in the cycle before, counted the same way.

Limits
------

The room checks of the merger queues add up to three in-flight entries to a count of at most four bits
before they compare it, and the read of a body queue adds its two reads in flight to the head count in the
same way. They are the only stages of the layer with an add and a compare in series, and they are left so
because the operands are at most five bits wide.

The link array of a last column is 256 x 8 bits per bank, 8,192 bits for the four banks, which is above the
4,096 bits up to which the RAM wrapper keeps an array in flops. It stays in flops because it takes up to four
link writes and one write-back per cycle, which a single-port SRAM cannot serve.

The look-up stage reads the link array three times per cycle: the first step of the queue head and of the
held segment, and the second step of the held segment. The writes of the array come from the link register
and the scan's own write-back, so no path runs from the record stage into the array.

A row of the open group waits in the write buffer until a later group starts or the column is sealed, so the
last-column scan can end a run only once the column has moved one group past it.

The first-column and last-column rows of each clusterer, their links and masks, and the two stores of each
merger are kept per crossing bank, one bank per crossing slot. The local parameter ``CrossingBanks`` of
``hsl_cluster_layer`` sets the number of banks, and it must equal the number of slots, because a crossing's
bank is its slot. A left store holds 256 words per bank, one per last-column number, and a right store 64,
since first-column numbers stay below 64 (parameter ``NumFragments`` of ``hsl_cluster_fragment_store``).

Each crossing keeps its banks from its first boundary row until its scans and walks have ended, which the
layer has done at most 214 cycles after its last hit in the figures measured by ``make test`` (Measured
figures). While crossing starts keep the 640-cycle spacing, no more than two crossings hold
banks at once. A real start just after the guard interval of an inserted one breaks the spacing. With
``WD_PERIOD`` at 640 and ``WD_TOLERANCE`` and ``WD_GUARD`` at 0, a real crossing that starts in cycle ``S`` is
followed by an inserted one in cycle ``S + 641`` and by the next real one in ``S + 642``, while the rows of the
first are still being walked. Three crossings then hold banks, and the one that starts two slots after a
crossing must find a bank of its own. The crossing four slots later starts at least 1,284 cycles after it, long
after its walk has ended.

Each clusterer asserts ``ColumnBankBusy`` in the column concerned when a crossing writes a boundary-column row
while the scan of the crossing four slots earlier has not ended, and each merger asserts ``LeftStoreBusy`` and
``RightStoreBusy`` when a fragment is written before the walk of that crossing has ended. The assertions count
crossings beyond the width of a slot number, because the slot numbers of the two crossings are then equal.
