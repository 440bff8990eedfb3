Acceptance table, stub packer and framer
========================================

This note describes how the back end of the chain is built: the acceptance table (``hsl_table`` with eight
``hsl_table_lane`` instances and one ``hsl_table_ctrl``), the stub packer (``hsl_packer``), the framer (``hsl_framer``), the
spy readout, the raw segment sender and the triggered readout buffer. What you see
at the chip ports is specified in the interface specification. This note adds the internal behaviour that you
need when you integrate, debug or extend these units.

Acceptance table
----------------

The table is built from eight lanes (``hsl_table_lane``) and one control unit (``hsl_table_ctrl``).
``hsl_table`` holds the instances and their wiring, and forms ``cand_ready_o``, ``end_ready_o`` and ``seu_o``
at its ports with one gate each from register outputs of the units. Neither unit has a path from an input to an
output, so each can be laid out alone against the unit constraints.

.. list-table:: Table units
   :header-rows: 1

   * - Unit
     - Contents
   * - ``hsl_table_lane`` (one per region)
     - The region's four RAMs, the lookup pipeline, the lane's stub queue, the SECDED decode of lookup,
       scrub and readback words, the corrected scrub words and their encoding for the repair, and the CRC
       term of each readback word
   * - ``hsl_table_ctrl``
     - Bank and crossing tracking, the start-up writer, shadow writes, the scrub and readback sequencers,
       the address and request of every maintenance access, error counts, the readback CRC and the end
       record

Every lane has the same netlist. The copy that candidate 0 reads is the lane input ``first_copy_i``, which
the table ties high for regions 4 to 7.

Each unit is laid out alone with the unit constraints (``syn/hsl_unit.sdc``) and the default floorplan of
``syn/pnr/config.mk``, in which the automatic macro placement places the lane's eight macros. Their figures
after route are given in Layout by units, under Results.

Each region lane owns macro ``r`` of both copies and both banks, which is four 256 x 72 single-port RAMs
(64 data bits and 8 SECDED check bits). A lane accepts one candidate pair per cycle. Candidate 0 is looked up in
copy 0 for lanes 0 to 3 and in copy 1 for lanes 4 to 7, and candidate 1 in the other copy, so a bottom cluster
with two candidates costs one cycle. The macro word is ``address[11:4]`` and the entry is the nibble selected
by ``address[3:0]``.

A lookup takes four cycles: the RAM read, a register on the read data, the SECDED decode with entry select and
the default decision, and the lane's stub queue. The scrubber's read words pass through the same read data
register and decoders, because its slot keeps lookups out of the lane in the cycle of the read. The queue holds four pairs, and ``cand_ready_o`` is low
whenever the queue could not take every lookup in flight, so a lane whose stubs are not taken stalls its own
lookups and no other lane. The room is worked out each cycle from the queue count and the valid bits of the two
stages in flight, which is a 3-bit compare. No credit counter is kept, because an upset in one would change the
lane's flow control for good, while an upset in a valid bit is gone once that lookup has left. Only accepted candidates leave, as ``stub_valid_o[r][1:0]``, and both stubs of a
pair are taken together by ``stub_ready_i[r]``.

.. list-table:: Lane stalls
   :header-rows: 1

   * - Condition
     - Effect on ``cand_ready_o[r]``
   * - Start-up writes not finished
     - low on every lane
   * - ``end_valid_i`` high, or an end record waiting at ``end_valid_o``
     - low on every lane
   * - Scrub read of region ``r`` (one cycle in 16)
     - low on lane ``r``
   * - Scrub repair write in region ``r``
     - low on lane ``r``
   * - Stub queue cannot hold every lookup in flight
     - low on lane ``r``

Lookups are served whether or not ``run_i`` is set, so that a crossing still in the pipeline when you clear
``run_enable`` finishes normally.

Banks and swaps
~~~~~~~~~~~~~~~

Every lookup reads the bank given by the tag of its crossing (``tags_i[cand_slot_i].bank_select``). The unit
keeps the active bank, which is the bank of the crossing it last began to look up, together with the number
of bank changes made by crossing starts that no lookup has reached yet. A crossing begins at its first
accepted candidate, or at its end record if it has none. When a beginning crossing carries the other bank, the
active bank follows it and the count drops by one. While ``run_i`` is low, a change of ``bank_select_i`` makes
that bank active at once.

A shadow write (``table_access_i.write``) stores the word, SECDED encoded, into the shadow bank of both copies.
It is refused, with a one-cycle pulse on ``shadow_write_refused_o`` and ``table_status_o.write_refused``, in
any of these cases:

* the start-up writes are not finished,
* ``swap_pending_i`` is set,
* a bank change of a started crossing has not been reached by the lookups yet, or ``bank_select_i`` differs
  from the active bank,
* a readback is running.

The refusal therefore lasts from the request until the first crossing with the new bank has begun its
lookups. This is longer than strictly needed when the last crossing of the old bank ends well before the
next one begins, but it never lets a write reach a bank that a started crossing will still read.

If you request a swap while the block is stopped, wait until the last frame has left. A crossing still in
flight keeps the bank of its tag, and the table would then make that bank active again when the crossing
begins.

Scrubber
~~~~~~~~

The scrubber reads region ``r`` of both copies of the active bank in cycle ``2r`` of every 16, at a word
cursor that advances once per round, so a full sweep takes 4,096 cycles whatever the lookup load. A single
error is corrected and written back three cycles after the read, in a slot taken from that lane. A double
error is counted and not written back. A pending repair is dropped when the active bank changes. Events are
reported per cycle on ``scrub_single_o`` and ``scrub_double_o`` (0 to 2 each).

The lane decodes the scrubbed word, gives its single and double flags to the control unit and keeps the
corrected word. The control unit decides whether the repair goes ahead and sends the lane the request with
``maint_repair_i``, and the lane writes the kept word with fresh check bits.

Readback
~~~~~~~~

``table_access_i.readback_start`` reads all 2,048 words of the shadow bank of both copies, one word per cycle,
and forms a CRC-16 per copy over the corrected 64-bit words, each taken as its upper 32 bits and then its
lower 32 bits, from the initial value 0xFFFF. The result is in ``table_status_o.readback_crc[copy]`` when
``readback_busy`` clears, with ``readback_single`` and ``readback_double`` set if any word of either copy had
that error. The readback restarts from word 0 whenever a shadow write or a bank change could touch the shadow
bank (the same conditions that refuse a write), and ``readback_busy`` stays set until one pass completes
without interruption. A start while a readback runs is ignored, and so is a start before the start-up writes
have finished, which leaves ``readback_busy`` clear.

Each lane decodes its own readback words and registers, per copy, the CRC-16 of the corrected word taken from
a zero state, with the error flags. Because the CRC is linear, the control unit adds this term to its own CRC
shifted over 64 zero bits. The register before the control unit makes a pass end one cycle later than the
read pipeline alone would. The readback follows the safety of the shadow bank one cycle late, so a read
issued in the cycle of a bank change or a swap request is dropped by the restart in the next cycle.

End records
~~~~~~~~~~~

The end record from the correlator is taken only when every lane is empty, which means every earlier
candidate has left as a stub or was rejected. The crossing's lookup double errors are added to
``table_double`` (saturating), and the record is held at ``end_valid_o`` until ``end_ready_i``.

Stub packer
-----------

The packer takes at most two stubs per cycle from the lanes, round robin. The first lane from the pointer with
any stub is taken. When it offers a single stub, the next lane that also offers a single stub is taken with
it. Each admitted stub is SECDED encoded (32 + 7 bits) into a staging area of eight stubs. The buffer is one
single-port RAM of 256 words of four stubs. A partly filled word is written whenever the reader leaves the
port idle and is rewritten as it fills, so stubs flow out before the crossing ends.

A stub is admitted when its crossing has fewer than ``min(STUB_LIMIT, 1024)`` admitted stubs and the buffer
has room. Otherwise it is truncated. Room is kept per word, so a stub can only be written into a word whose
previous contents have all been read. When the output is blocked the buffer therefore holds between 1,021 and
1,024 stubs.

The reader fetches up to two words ahead into a small queue and sends one stub per cycle. A fetch may start
while the queue count and the read in flight leave a free place, and each fetched word carries the index of
its last stub, so neither decision needs more than a 2-bit compare. The reader is short when the queue is
empty or its head word has at most two stubs left to send. A read started then returns before the output
runs dry. A partly written word is fetched only while the reader is short, because each such fetch fills a
queue place with fewer than four stubs and the rest of the word must be fetched again. When both sides want
the port, the read wins while the reader is short or staging holds at most one word, and the write wins
otherwise. With stubs arriving at about two per cycle, the stubs of a frame therefore leave without an idle
word between them, and the intake is not held back. A stub whose word
shows a double error is dropped and counted as truncated, and the crossing's end record gets
``stub_buffer_double``. Counting it as truncated keeps ``stubs_emitted + stubs_truncated = stubs_passed`` true
in every trailer. The end record of a crossing is queued (up to four) with the stream position where its
stubs end, and it is passed to the framer only after the last stub of the crossing has been taken, so the
framer sees the stubs of one crossing followed by its end record. Crossing slots are taken in turn from 0
after reset, and the packer checks that each end record carries the slot it expects.

The packer also enforces the two deadlines of every crossing (Readout window in the specification), so that no
crossing is still in the buffer when its slot is taken again. Two ``hsl_slot_deadline`` instances watch the
crossing starts in the slot view. Each keeps timers from the latest start and from the one before it and sets a
slot's expiry bit a fixed time after the start two crossings later, 552 cycles for the correlation deadline and
576 for the frame deadline, counted from the start's pulse in the slot view. The start that takes the slot
again clears the bit. Two timers are needed because a real start can follow an inserted one by a single cycle.

While the crossing being taken in has passed its correlation deadline, the packer takes every stub offered, up to
two from each of the eight lanes in one cycle, and counts them all as passed and truncated. The correlation
stops such a crossing at the same time, so its lanes and lookups drain at once instead of waiting for the
normal intake of two stubs per cycle.

While the end record at the head of the queue belongs to a crossing past its frame deadline, the reader waits for
its read in flight and for the crossing's last stub to reach the RAM, then moves the fetch and emit pointers to
the record's stream position in one cycle, clears the word queue and returns the space of the words passed. The
stubs skipped count as truncated, without ``stub_buffer_double``. The end record then leaves as usual, so the
framer closes the frame with its own trailer before the slot holds another crossing. With the correlation
stopped at its own deadline, the settings, tags and records that the correlator, the table, the packer and the
framer keep per slot are never overwritten early, provided both layers have finished clustering the crossing by
its correlation deadline, which the deadlines do not enforce (Known issues in the README).

Framer
------

The framer sends one frame per crossing slot in turn, starting at slot 0 after reset. It starts the header as
soon as the first stub or the end record of the next crossing is available, then sends each stub as it
arrives. When the end record has arrived it waits for the six records of the slot (front, cluster and store
statistics of both layers), registers the trailer body in one cycle, then sends the trailer header and the 16
body words. Idle words (control bit set) fill every cycle in which no frame word is ready, including gaps
inside a frame. Idle words are not covered by the CRC.

.. list-table:: Trailer fields formed by the framer
   :header-rows: 1

   * - Field
     - Source
   * - ``fragments_merged``, ``wide_clusters``, ``table_full_clusters``
     - sum of both layers' cluster records, saturating
   * - ``clusters_discarded``, ``store_region_full``
     - sum of both layers' store records, saturating
   * - ``stubs_emitted``
     - stub words sent in this frame
   * - ``correlation_aborted`` flag
     - ``bottoms_unprocessed`` is not zero
   * - ``mask_double``, ``hit_cap_reached`` flags
     - either layer's front record
   * - Other flags
     - the matching count is not zero, or the end record's ``stub_buffer_double``

Spy readout
-----------

``hsl_spy`` takes the raw words and received flags of all 16 buses one cycle after the intake decision, and a
copy of the front slot delayed to match. At the first slot of a crossing it takes the sampling decision and
latches the spied layer and bus, so a change of ``SPY_SELECT`` inside a window has no effect.

The sampling decision of each crossing slot is worked out every cycle from the number in the slot's crossing
tag and held in a register, until the tag is marked late. A late real start can change the number one cycle
after the inserted start, before the first slot of the window reaches the spy, and the frozen decision keeps
the one that the number at the start gave. The capture record takes the number from the tag when the window
closes, so the segments carry the final number.

The buffer is two single-port RAMs of 512 words of 32 data and 7 check bits, one per capture, reached through
``hsl_ram_sp``. A capture only writes its own half and the sender only reads a half whose capture has closed, so
each RAM sees at most one access per cycle and the sender can stream one half while the next crossing is
captured into the other. Each half is free, capturing or ready. A capture takes the half after the one used
last, which is free exactly when fewer than two captures are held, because captures are sent in order. At the
window's last slot the capture's record (crossing number, bus, word count and dropped count) is stored with the
half. The half states, the records and the capture counters are triplicated.

``hsl_spy`` offers each segment of a held capture to the shared raw segment sender and answers its reads from
the half being sent, each word two cycles after the read, decoded and with its error flags. It frees a half
after the last segment of its capture has been sent.

Raw segment sender
------------------

``hsl_raw_sender`` sends the segments of the spy and of the trigger buffer, one segment per grant. Each source
offers a segment descriptor (frame type, crossing number, layer and bus, segment index, word count, the 16-bit
field of its trailer body and its flags) and returns every hit word two cycles after the sender reads it. When
both sources are ready the one that did not send the last segment goes first, and the spy goes first after
reset. The sequencer issues the header, up to 16 reads, the eight count words of a trigger crossing's last
segment, the trailer header and the two body words, one per cycle, and reads the first hit word with the header
so that it returns in time for its slot. The CRC is taken over the words as they leave, and the CRC half of the
last word is formed from it on the way out. Single errors are counted by the source, and a double error sets
the segment's flag.

The framer grants a segment only in its idle state, only when neither a stub nor an end record is waiting and
only while no crossing whose window has ended still waits for its stub frame, which gives stub frames priority
and keeps raw segments off the latency path. It notes the crossings in that state in a triplicated mask, one
bit per crossing slot, set from the window's last slot and cleared by the last word of the crossing's frame. In
its raw state the framer passes the sender's words to the output register and returns to idle after the last
one. A segment that is in progress at a window end ends at most 28 words later, and an assertion checks that
no stub of that crossing is offered before then. Raw words bypass the framer's CRC and do not count as frames.

Triggered readout buffer
------------------------

``hsl_trigger`` holds 16 ring lanes (``hsl_trigger_lane``), one per bus, and the slot and readout control
(``hsl_trigger_ctrl``). It takes the same raw words and received flags as the spy, one cycle after the slot
view, and the trigger and resync pulses of crossing control two cycles after their decode, in the cycle in
which a start decoded in the same cycle shows in the slot view. The control registers both pulses once more
and applies them in this order: the release after a segment end, the resync, the trigger, then any start in
that cycle. A start that shows in the cycle of the trigger pulse has therefore moved the write slot and aged
every slot before the trigger is resolved, and a start one cycle after the pulse comes after it.

Each lane counts the words of its bus in the current window, keeps the first 512 and writes each kept word
with its SECDED code into its ring at ``{write slot, word index}``. The word is registered, then encoded and
registered again before the write, because the encoder after the late-arriving input did not meet the slow
corner across the unit's die, so a word sampled from the pins at edge ``t`` is written at edge ``t + 5``. A lane reads its ring only
in cycles without a write, for the crossing being sent, one word per cycle into a prefetch queue of 16 words
through a register on the RAM output. The queue flags its head segment ready once it holds 16 words or every
word left of the lane. The unit returns a word of the lane being sent two cycles after each read, decoded, with
its error flags.

The control keeps, for every slot, a matching bit and an age in crossing starts, which stops one past the
largest latency. A start moves the write slot to the next slot that is not held, sets its age to zero and its
matching bit, and ages the other slots. A trigger names the matching slot whose age equals the latency, so at
most one slot can be named. At the window's last slot the control freezes the kept counts and truncation marks
of all 16 lanes and the crossing number from its tag into the slot's record, which a held crossing keeps until
its release. The readout steps through rounds and lanes as the specification gives and offers the segment at
the lane pointer once that lane's queue is ready. A resync clears every matching bit and drops a waiting
crossing. The assertions check that the slot being written is never held, that at most two crossings are held
and that reads stay within the taken segment.

The unit releases its resets one edge after the rest of the block, from a stage of its own
(``hsl_reset_stage``). Each of the three reset copies sets one flop, asserted with its copy and released at
the next edge, and the untriplicated logic takes the majority of the three. The reset ports arrive late in
the cycle, and from a port the reset tree could not reach every flop of the 20.4 mm² die in time for
recovery. Nothing reaches the unit in the first cycle after reset, because the block runs only after an I2C
write.

Triplicated state
-----------------

.. list-table::
   :header-rows: 1

   * - Unit
     - Triplicated registers
   * - Table
     - active bank, seen bank select and run state, pending bank changes, open crossing and its slot, start-up
       writer, scrub phase and cursor, readback busy, cursor and shadow-bank safety, end record held
   * - Packer
     - staging base and count, fill of the word in the RAM, committed, fetch and emit pointers,
       free space, fetch in flight and the last stub of the word it fetches, crossing slot, passed, admitted,
       admitted plus one, truncated and dropped counts, double-error flag, and for each deadline the
       latest slot, the starts seen, both timers and the expiry bits
   * - Framer
     - frame state, slot and body word index, record-arrived bits of every slot
   * - Framer
     - crossings whose window has ended and whose stub frame has not been sent
   * - Spy
     - front slot copy, sampling decision of each slot, half states, next half, capture flag, half, layer,
       bus, word and dropped counts, capture records, segment being sent and its word index
   * - Raw segment sender
     - sequencer state, source, source that sent last, words left and count word index
   * - Trigger buffer
     - slot view copy, freeze request, write slot, matching bits and ages of the slots, readout phase,
       crossing being sent and waiting, lane pointer, round, segment offer, taken and sent flags, each lane's
       write count and truncation mark, read index, queue level and pointers

The stub and end-record queues inside the lanes and the packer (``hsl_fifo``) keep their pointers and count in
a triplicated register, and their entries are plain flops.

Tests
-----

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``unit/table_lookup``
     - Lookups on all lanes against a table image loaded through shadow writes, single and double errors
       forced into the RAM arrays, the default decision, per-crossing ``table_double``, refusal before
       start-up, during a pending swap and until the new bank is reached, readback CRC and flags, and repair
       of single errors within 4,200 cycles under lookup load
   * - ``unit/packer_flow``
     - Conservation and crossing order of stubs from all lanes, truncation by limit (exact count) and by a
       full buffer, a double and a single error in a buffered word, and an intake of at least 1.9 stubs per
       cycle (480 stubs in 241 or 242 cycles, depending on the seed, in ``make test``)
   * - ``unit/packer_cut``
     - Both slot deadlines, with starts 680 to 720 cycles apart or in pairs. Each crossing's stubs leave in
       the order offered up to its frame deadline, every stub offered from its correlation deadline on is
       taken at once and counted truncated, its trailer counts balance without ``stub_buffer_double``, a cut
       frame leaves within 8 cycles in which the output takes both a stub and an end record and before its
       slot is taken again, and crossings drained at full rate lose nothing
   * - ``unit/framer_frames``
     - Frame layout, header and trailer fields, and the CRC against a bit-serial CRC written from the
       specification, over 40 crossings with records arriving before and after the stubs, empty crossings
       and idle gaps
   * - ``unit/spy_readout``
     - Segments of every capture against a reference written from the specification, with sampling ratios 0 to
       3, a disabled spy, one-cycle and empty windows, full load with a select change inside the window,
       eight back-to-back full crossings with a busy output (skips counted), late starts that change the
       crossing number in the first two cycles of a window, truncation at 512 words, a
       single and a double error forced into the buffer, a reset in mid-segment, and the CRC
