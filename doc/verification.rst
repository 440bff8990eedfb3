Verification plan
=================

The block is checked at the top level against a transaction-level reference model written in C from the
interface specification. The testbench drives the ports of ``hsl_top`` only, through bus-functional models of
the hit buses, the fast-command line and an I2C controller, and compares every output frame with the model's
frame for the same crossing. Expected values never come from the design.

Environment
-----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Part
     - Function
   * - ``dv/model/hsl_model.c``
     - Crossing model. It mirrors every register write, takes the configuration set at each crossing start,
       and turns the words of one crossing into the expected frame: window end (length, idle close, resync,
       next start), intake checks in the specified order with duplicate merge, masking, time correction,
       clustering and boundary merge, store discards, pairing and table lookup, truncation, trailer fields and
       flags. It also parses the output stream and checks each frame.
   * - ``dv/model/hsl_model_cluster.c``, ``dv/model/hsl_model_pair.c``
     - Clustering with boundary merge, and store rules, pairing, ranking and table lookup. These are shared with
       the unit testbenches of the clusterer and the correlator.
   * - ``dv/model/hsl_model_automask.c``
     - Auto-mask of every lane: entries, candidate slots and the pointer, carried from crossing to crossing and
       updated hit by hit in bus order with the end-of-crossing step. It takes ``enable``, ``N`` and ``T`` with the
       configuration set, holds a clear until the specified crossing start, and mirrors the auto-mask registers
       and counters.
   * - ``dv/model/hsl_model_spy.c``
     - Spy readout. It decides at each crossing start whether the crossing is sampled, copies the words of the
       spied bus inside the window, and builds the expected segments with their CRC. It parses the spy segments
       of the output stream and decides from their arrival whether a sampled crossing was captured or skipped.
   * - ``dv/model/hsl_model_trigger.c``
     - Triggered readout. It keeps the four ring slots with the kept words of every bus, moves the write slot at
       each counted start past held slots, resolves each trigger command by the specified rules and orders the
       segments of the crossing being sent in rounds. It parses the trigger segments of the output stream,
       releases a crossing at the last word of its last segment, and mirrors the trigger registers and
       counters. Planted ring errors are decoded with the model's own SECDED.
   * - ``dv/model/hsl_model_hist.c``
     - Occupancy histograms. Each crossing counted at its start adds the columns of the words that the intake
       accepted, and ``HIST_DATA`` reads return the bin at the mirrored ``HIST_ADDR``.
   * - ``dv/model/hsl_model_secded.c``
     - An extended Hamming SECDED encoder and decoder of its own, with a self-test of every single and double
       error at the data widths in use.
   * - ``dv/model/hsl_gen.c``
     - Crossing generator on a seed: in-time signal pairs with a bend of at most one pixel, out-of-time pairs,
       steep pairs, wide clusters, uniform noise, and a fill to a given number of hits per bus. Two further
       modes load the correlator: clusters of two to four pixels that fill every bus to an exact hit count
       without touching each other or a bus boundary, and an even grid of four one-pixel clusters per column
       in both layers. It also makes the acceptance table, which accepts small even bends in the central time
       bin with a quality that depends on the entry, so a wrong entry index shows up in the stub words, and
       optionally every bend in chosen regions.
   * - ``dv/tb/tb.sv``
     - Testbench ``tb``: clock, reset, the design, the components below, an open-drain SDA with a pull-up, a
       cycle watchdog and the test selection.
   * - ``dv/tb/hsl_tb_hit_bfm.sv``
     - Hit-bus driver (instance ``hits``). It drives one crossing cycle by cycle from the model's word lists,
       with the start, late start, resync, swap, calibration and invalid commands the test asks for, and hands
       the crossing to the model. It also drives idle cycles with stray hits.
   * - ``dv/tb/hsl_tb_fcmd_bfm.sv``
     - Fast-command driver (instance ``fcmd``). The hit-bus driver sends its commands through it, and tests
       send single words or runs of invalid words.
   * - ``dv/tb/hsl_tb_i2c_bfm.sv``
     - I2C controller (instance ``i2c``) with register reads, writes and checks against the model's mirror.
       Every word written is passed to the model when its second byte is acknowledged.
   * - ``dv/tb/hsl_tb_out_monitor.sv``, ``dv/tb/hsl_tb_scoreboard.sv``
     - Output monitor (instance ``monitor``), which checks idle words during reset and known outputs, and the
       scoreboard (instance ``sb``), which hands every word to the model's frame checker, waits for the
       expected frames, compares the reject counters and prints the verdict.
   * - ``dv/tb/tb_sequences.svh``
     - Reset, table load and bring-up, RAM requests and random traffic, shared by the test cases.
   * - ``dv/tb/tb_tests.svh`` and the ``dv/tb/tb_tests_*.svh`` files it includes
     - The test cases, selected by ``+test=NAME``, one file per feature: start-up and SRAM errors
       (``errors``), correlator capacity and corner cases (``corr``), auto-mask (``automask``), spy readout
       and histograms (``spy``), histogram, readback and SECDED counting (``checks``), configuration writes
       under traffic (``config``), upsets and SRAM flips (``upsets``), body queues (``body_queue``), readback
       restart, scrub repair, correlation abort and overload (``corners``), clusterer storage (``cluster``),
       edge-column stores (``edge``) and triggered readout (``trigger``).
   * - ``dv/tb/hsl_seu_injector.sv``
     - Upset injector, bound into every ``hsl_tmr_reg``. Each instance registers itself at time zero and, when
       picked, forces one bit of one copy for one cycle.
   * - ``dv/tb/hsl_ram_probe.sv``
     - RAM error injector, bound into every ``hsl_ram_sp``. A request selects RAMs by depth, width and parts of
       the instance path, and flips chosen bits of one word at once, after the next write or read of it, or
       just before the next read. Waiting for an access lets a test hit a word whose address it cannot know,
       such as the first store word of a crossing or a buffer word on its way out. A request can also set or
       compare a whole word, which the table preload uses. ``+ram_list`` prints every RAM with its shape and
       path.

The bring-up of a top-level test writes every table word but the last into both copies of the shadow bank
through the RAM probes, encoded by the model's own SECDED encoder, while the model takes the same
``TABLE_ADDR`` and ``TABLE_DATA`` writes that an I2C load gives it. The last word is written over I2C, so
``TABLE_ADDR`` and the data registers end as they would after a full load. ``startup``, ``startup_reduced``,
``reset_mid``, ``swap_mid``, ``table_scrub``, ``automask_reset_mid`` and ``spy_reset`` load the whole table over
I2C, and after each load the testbench compares every word of both shadow copies, data and check bits, with
the model's code word. With ``+table_i2c`` every bring-up loads the whole table over I2C.

Checks
------

Every frame is checked on its own and against the model:

* The CRC-16 is recomputed from the received words.
* The trailer header carries the header's crossing number.
* Per layer, received equals clustered plus masked plus the five in-window rejects.
* Emitted plus truncated equals passed, and emitted equals the number of stub words.
* The header equals the model's, which covers the crossing number, the flags and the bank select, so no
  crossing is looked up in a bank other than the one the model assigns.
* Every trailer field and flag equals the model's, and the stub words equal the model's as a multiset.

The specification leaves the exact stubs of a crossing open in three cases only, and only these loosen the
check:

* A store region receives more than 256 clusters. Which clusters are lost depends on arrival order, so the
  stubs of the lanes that read that region are checked one by one: each must come from a stored pair whose
  table entry passes with the quality in the stub. A bottom region touches its own lane and a top region the
  lane and its two neighbours. Every other lane is checked exactly, and ``store_region_full`` is always exact.
* The crossing is window limited, as Stub formation defines it, and its trailer reports ``window_dropped``
  above zero. Every lane is then checked as real pairs. A window-limited crossing that reports no drop has
  lost nothing and is checked exactly. In any other crossing ``window_dropped`` must be zero.
* The trailer reports ``bottoms_unprocessed`` (correlation aborted by the next crossing but one), or stubs
  are truncated. The stubs must then be a subset of the model's passed set.

In a loose check ``stubs_passed``, ``stubs_emitted``, ``stubs_truncated`` and ``table_double`` are free, but
every flag must still follow its count (``window_overflow``, ``store_region_full``, ``correlation_aborted``,
``stub_truncated``, ``table_double``). A stub of the model that does not arrive must be explained by
truncation, ``store_region_full``, ``window_dropped`` or ``bottoms_unprocessed``, or the frame fails as a silent
loss. Each frame prints the check it got (exactly, as a subset, or as real pairs) and the reason, and the tests
``cluster_rate``, ``even_regions``, ``boundary_neighbour`` and ``sensor_edge`` fail any frame that does not get
the exact check.

When stubs differ, the checker prints the stub fields and the model's clusters of both layers around it.

Idle words are accepted anywhere between the header and the last trailer body word, as the specification
allows, and are left out of the CRC. Any other control word inside a frame is an error. The unit test
``frame_checker`` feeds the checker frames with an idle word in each kind of gap, which must pass, and frames
with a control word between stubs, a header in the trailer body, an idle pattern without the control bit and a
stub between frames, which must each be reported.

The model knows the SRAM errors that a test plants. A corrected error must leave every frame unchanged and
is counted. A double error in a mask word unmasks that word for the crossing and sets ``mask_double``, one in a
store word drops that cluster and counts ``store_double``, and one in a stub buffer word drops one to four
stubs of that word, which must appear as truncated with ``stub_buffer_double`` set. A test can also plant an error
in the code of every stub of a crossing, which counts each stub read for sending and drops every one of them on
a double error. A store word is counted once by each lane that reads it.
The specification fixes that a bottom word is read once, by its own lane, and that a top word is read by every
lane with a bottom that has it within the bend window, but leaves open whether another lane of its own or a
neighbour region reads it, as long as that lane has a bottom at all. The model then gives ``store_double`` and the
store counters as a range from the sure reads to the possible ones, ``store_double`` must follow its count, and an
aborted correlation lowers the range to zero. A double error in a body queue word counts ``CNT_QUEUE_DOUBLE``
once, sets ``queue_double`` and drops the clusters of the word whose code words it hits. Which body clusters of
the bus share that word is not specified, so the model requires the test to make them all alike and without a
candidate pair, and fails otherwise. A double error in a fragment store word takes the fragment out of the boundary walk from the run that reads it, so a
fragment not yet merged there is dropped, and it sets ``fragment_double``. A spy buffer word with a planted
error counts once when its segment is checked, and a double error sets exactly that segment's flag. Where a full stub buffer
may truncate a crossing, its emitted and truncated counts are left free, but they must add up to the passed
count, the emitted count must not exceed the stub limit's and ``stub_truncated`` must follow the truncated
count.
Every spy segment is checked the same way. Its CRC is recomputed, its count must equal its hit words, and the
whole segment (header, hit words, segment number, count, dropped, flags and CRC) must equal the model's next
segment of the oldest capture still being sent. A segment inside a stub frame is an error, and so is a capture's
first segment before its window has closed.

Whether a sampled crossing is captured or skipped depends on when the earlier segments left. The model decides it
when the next segment arrives: a captured crossing must have found at most one earlier capture still holding its
place at its start, and a skipped one at least two. A capture frees its place when the testbench sees its last
word no later than five cycles after the start command, and a decision within two cycles of that edge is
accepted either way. At the end of a spy test the testbench waits until every capture that may not be skipped
has been sent, and then counts the remaining ones as skipped.

Trigger segments (frame type 2) are taken out of the output stream before spy segments and stub frames. Each
one's CRC is recomputed, and the whole segment, from the header to the CRC, must equal the model's next segment
of the crossing being sent, in the specified round order. A segment while no crossing is held is an error, and
so is a segment header more than ten cycles after the last cycle of a window whose stub frame has not yet
ended. A planted ring error is decoded by the model: a single error must leave the word corrected and a double
error must send the data bits as stored with ``double_error`` set, and both count when their segment is
checked. The testbench sends a trigger command in the cycle that the test sets and the model resolves it then,
after a start in the same cycle. A crossing is released when the testbench sees its last word, a few cycles after
the design releases it, so a release within 12 cycles after a start or a trigger fails the test as a case
whose outcome the testbench cannot know. At the end of a trigger test the testbench waits
until every held crossing has been sent, reads ``TRIGGER_STATUS`` and the nine trigger counters and checks that
``CNT_TRIG_RECEIVED`` equals served plus refused plus dropped.

At the end of most tests the testbench reads the per-layer reject counters and other counters over I2C and
compares them with the model's running totals. The output must be idle during reset and free of unknown values
after it.

Random double flips
~~~~~~~~~~~~~~~~~~~

``sram_double_flips`` flips two bits in random words while crossings run, so the model cannot know what a
flip does. The testbench gives the model the kind of SRAM and the cycle of every flip, and the model decides
for each frame which flips could have reached its crossing. The rule follows from when a word is written and
read:

* A mask or table word keeps its error until it is written again. The design never rewrites such a word in
  this test, so the test flips the same two bits back about 1,300 cycles (two crossings) later. A table flip
  can reach every frame whose last word had not been seen at the flip and whose crossing started no later than
  two cycles after the repair. A mask flip can reach the same frames if their window ended no more than 32
  cycles before the flip (the margin covers the intake's read of the mask).
* A fragment store, edge-column store, body queue, cluster store, stub buffer or spy buffer word is written
  by its crossing before the crossing reads it. A flip can therefore reach only a crossing that had started (two cycles of
  margin) and whose frame had not been sent. A crossing that starts later writes the word again before it reads it.

A frame that carries no double-error flag beyond the model's (``mask_double``, ``fragment_double``,
``edge_double``, ``queue_double``, ``store_double``, ``table_double``, ``stub_buffer_double``) gets the exact check, so any
difference without a flag fails it. A frame that carries such a flag fails unless a flip of that kind could reach it. Its header and
the trailer fields before the earliest stage that a flagged kind feeds must equal the model's. The later fields
are free, but the frame must still be consistent on its own: the CRC, the per-layer accounting, emitted plus
truncated equal to passed, and every flag following its count, ``store_double`` included.

.. list-table::
   :header-rows: 1
   :widths: 20 45 35

   * - Kind flagged
     - Trailer fields that may differ
     - Stubs
   * - Mask, with pixels masked
     - clustered and masked of each layer, and every field from the cluster counts on
     - not compared
   * - Mask, with nothing masked (as in the test)
     - none, only the flag
     - exact
   * - Fragment store
     - every field from the cluster counts on
     - not compared
   * - Body queue
     - every field from the cluster counts on
     - not compared
   * - Edge-column store
     - every field from the cluster counts on
     - not compared
   * - Cluster store
     - every field from ``store_double`` on
     - not compared
   * - Table
     - every field from ``stubs_passed`` on
     - not compared
   * - Stub buffer
     - ``stubs_emitted`` and ``stubs_truncated``
     - a subset of the model's, no more than it emits

A spy segment with ``double_error`` set may carry any hit words, and a segment without it must equal the
model's. At the end of the test ``CNT_TABLE_DOUBLE`` must equal the sum of ``table_double`` over all frames and
``CNT_STORE_DOUBLE`` the sum of ``store_double``. Every other double-error counter must be at least the number
of frames or segments that carry its flag, a counter of a kind that was never flipped must read zero, and at
least one double error must have been detected, the scrubber's included.

An eighth of the flips go into each kind of SRAM. Mask and table flips, and half of the flips into the
fragment stores, body queues, cluster stores and spy buffer, go into a random word of a random RAM of the kind,
half of the time among its first 32 words, where the stores and the spy buffer keep a crossing's words. The
other flips into those four kinds go into the next word written in any RAM of the kind. Every stub buffer flip
goes into the next word read for sending, because a stub word can be rewritten stub by stub after its first
write. The two bits of a flip at an access are drawn over the width of the narrowest RAM of the kind (94 bits
for a body queue). Such a flip is withdrawn if no access comes within 64 cycles, or 700 for the fragment
stores, body queues and stub buffer, which are used in bursts. A body queue uses its SRAM only while it holds
more than its eight-entry head, so many of its flips are withdrawn or land in words that are written again
before they are read. A body queue pair that falls in both clusters of a word makes two single errors, which
count once in ``CNT_QUEUE_SINGLE``. A random word is skipped if a pair already sits in it, because four flipped
bits can make another code word. Half of the pairs are neighbouring bits, as in a multiple-cell upset. The
crossings carry 24 one-pixel fragments on each side of every bus boundary, so that the mergers read fragments
back from their stores, and the spy copies a bus of layer 0 in every crossing.

Frames checked loosely
~~~~~~~~~~~~~~~~~~~~~~

Every frame of ``latency``, ``mask_traffic``, ``cluster_rate``, ``even_regions``, ``boundary_neighbour`` and
``sensor_edge`` must get the exact check. These tests check some frames loosely, each for a reason that the
specification allows:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Loose frames and reason
   * - ``full_load``
     - Every frame, because 512 random pixels per bus give about 490 clusters per region and every store region
       overflows. Lanes whose regions did not overflow are checked exactly.
   * - ``resync_hot``
     - The crossing with a fully hot column of alternating times, which puts 256 one-pixel clusters into one
       column and overflows its store region. It is window limited as well. All other frames are exact.
   * - ``window_overflow``
     - The two crowded crossings, which are window limited on purpose. The random crossings after them are
       exact.


Initial state
-------------

In both simulators the design of every test starts from random values drawn from the test's seed:
Verilator with ``+verilator+rand+reset+2``, the simulator through the runner's random start of ``tb.u_dut`` in a
top-level test and of every RTL module in a unit test, while the testbench starts from X. A test therefore
cannot pass on an initial value that the design does not set itself. ``RANDOM_INIT=0`` starts the design from X
in the simulator instead, which is the way to look for an output that stays unknown after reset.

The RAM model reports a read of a word that was never written, except at the first clock edge. A register whose
asynchronous reset net starts low from a random value sees no falling edge in simulation, so it keeps its
random value until that edge, where silicon would already hold it in reset, and a read there is not a design
fault.


Seeds and random stimulus
-------------------------

Every random value that a test drives is drawn by the testbench's own generators, so you get the same
stimulus in the simulator and in Verilator. The crossings of a top-level test come from the C generator,
seeded by ``+gen_seed``. All other draws come from the named streams of ``dv/tb/hsl_tb_random_pkg.sv``: the
data of bus cycles without a hit, stray hits in idle cycles, upset targets and their spacing, the signal pairs
and reset times of the spy cases, and every draw of the unit benches. Each stream is a splitmix64 sequence
started from the seed and the stream's number. A process draws only from its own stream (a lane driver from
``StreamLane`` plus its lane, backpressure from ``StreamReady``), so the values do not depend on the order in
which a simulator runs the processes of one time step. The top-level testbench seeds the streams from
``+gen_seed``, or else from the ``+seed`` that the runner passes with the case file's seed, and stops when
neither is given. ``$urandom``, ``$random`` and ``randomize()`` are not used, because each simulator has its
own sequence for them. Upset targets are numbered in the order of their instance paths, because the
injectors register in whatever order the simulator starts them.

Tests
-----

Each top-level test is a file in ``dv/tests/cases`` with a fixed seed, and ``make test`` runs every one. ``R``
and the other letters with numbers refer to the findings in Design review.

``edge_columns_latency``, ``edge_columns_overflow_latency``, ``edge_columns_back_to_back``,
``edge_density_random_latency``, ``three_row_edges_latency``, ``edge_columns_idle_close_latency`` and
``uneven_regions_latency`` miss the latency target and are listed in ``dv/tests/known_failures.txt``.
Their rows accept the latency error with the figure it gives and a verdict of one testbench error, and nothing else, so any other
failure of these tests (a frame that differs from the model, a counter, a design assertion, the cycle
watchdog) still fails ``make test``. The Tests guide in ``dv/tests/`` gives the rule.


Start-up, reset and random traffic
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 58 24

   * - Test
     - What it checks
     - Covers
   * - ``startup``, ``startup_reduced``
     - An I2C read at 400 kHz that starts in the first cycle after reset release, identification and default
       register values, init done, register readback (time-walk entries read zero in the reduced build), hits
       and fast commands before run enable (no frame, hits counted out of window, commands not counted), table
       load, swap while stopped, first frames.
     - R1, reset and start-up
   * - ``init_order``
     - A ``STATUS`` read that starts in the first cycle after reset release is sampled about 920 cycles later
       and must show ``init_done`` clear, because the 1,024 words of a mask RAM cannot be written sooner.
     - Reset and start-up
   * - ``register_map``
     - Every configuration register that is not clamped, the first and last entries of the time-walk and offset
       tables, ``TABLE_ADDR`` and the spy selection written with all ones, all zeros and alternating bits, each
       read back against the model. Writes to the read-only registers and to unlisted addresses, which read as
       zero, and a ``STATUS`` write that clears refusal flags that were clear. Traffic after a reset.
     - Register map
   * - ``register_clamp``
     - ``WINDOW_LENGTH``, ``HIT_CAP`` and ``STUB_LIMIT`` written with the same patterns, in range, at their
       limits and past them, each read back against the model.
     - Register map
   * - ``i2c_fast_plus``
     - Every I2C access at an SCL of 1 MHz (half period of 48 cycles): bring-up with the last table word, single
       register writes and reads against the model, a burst write and burst read of ``RT_EDGE0`` to ``4``,
       accesses under traffic, counters, six shadow table words checked in both RAM copies and the readback CRC
       of both copies against the model's table.
     - I2C target
   * - ``counter_saturation``
     - 8,200 cycles of out-of-window words on all 16 buses, 65,600 invalid fast commands and 17 crossings of
       512 parity errors on every bus. ``CNT_REJ_WINDOW``, ``CNT_REJ_PARITY`` and ``CNT_FCMD_INVALID`` must
       read 65,535, every frame must match the model, and after ``CONTROL.clear_counters`` the counters read
       zero and count again.
     - Counter saturation and clear
   * - ``reset_mid``
     - Reset asserted asynchronously in mid-crossing while hits arrive, an I2C read in the first cycle after
       release, then a full restart.
     - Reset under traffic
   * - ``stop_mid_window``
     - ``run_enable`` cleared in a gap of a spied crossing's words, 110 to 320 cycles after its start, with a
       swap pending from a fast command. The crossing's frame and spy segments must hold only the words before
       the gap, and the 187 words a layer after it count in ``CNT_REJ_WINDOW``. While stopped, a start,
       calibration, swap and invalid command change nothing, and ``STATUS`` shows the swap still pending. After
       ``run_enable`` is set again the swap applies to the first crossing, which has no calibration flag.
     - Stopping the block
   * - ``stop_during_output``
     - ``run_enable`` cleared after a spied crossing with 400 signal pairs has closed its window, while its stub
       frame and both captures are still unsent. The frame and every segment must leave while the block is
       stopped and match the model, and after ``run_enable`` is set again three more crossings and their
       segments must match too.
     - Stopping the block with output pending
   * - ``random_a``, ``random_b``, ``random_c_reduced``
     - Random mixes and spacings, default and reduced build.
     - All units

Hit intake, masking and readout window
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 58 24

   * - Test
     - What it checks
     - Covers
   * - ``rejects``
     - Parity, range, duplicate, order and hit-cap rejects on crafted words, a duplicate after the cap, then a
       random crossing with a cap of 10. Trailer counts and ``CNT_REJ_*``.
     - Hit intake
   * - ``hit_cap_limits``
     - A cap of 0 rejects every word that passes parity and range, including a repeated and a falling pixel,
       on crafted words and a random crossing. A cap of 1 accepts one word, merges its repeat, rejects a falling
       pixel as out of order and the later words over the cap. ``HIT_CAP`` written as 1,023 is used as 512 in an inserted crossing that a late start extends to
       542 words on one bus. Trailer counts, ``hit_cap_reached`` and ``CNT_REJ_*``.
     - Hit intake
   * - ``duplicate``
     - Repeated pixels merge with the earlier ToA and the larger ToT, which changes the Δt bin of the stub and
       the time-walk entry used. A repeat after an order reject and a non-adjacent repeat.
     - R10
   * - ``window``
     - Window length, idle close after a gap, a late first hit that must not close the window, window length
       zero taken as one, stray hits while no window is open.
     - Readout window, R7
   * - ``mask_traffic``
     - Mask writes that complete inside a window apply from the next crossing. Mask fetch and readback.
     - R9, pixel masking
   * - ``mask_errors``
     - A single error in one mask word of each layer (hits stay masked and a fetch returns the corrected
       word), a second error in each (the word masks nothing and ``mask_double`` is set), then the words
       rewritten. ``CNT_MASK_SINGLE`` and ``CNT_MASK_DOUBLE`` after every crossing.
     - Pixel masking, no silent corruption
   * - ``mask_fetch_refused``
     - One transfer from ``MASK_DATA`` writes a mask word 55 cycles after a crossing start and then
       ``MASK_CMD``, whose fetch arrives 18 SCL periods later while the window still holds the write. The fetch
       must be refused: ``STATUS.mask_refused`` set, ``MASK_ADDR`` advanced by the write alone, the flag cleared
       by writing one, the written word fetched back and masking from the next crossing. The same transfer while
       no window is open writes one word and fetches the next without a refusal, and the fetch returns that
       word.
     - Mask refusal

Fast commands, crossings and watchdog
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 58 24

   * - Test
     - What it checks
     - Covers
   * - ``fcmd_invalid``
     - Every single-bit corruption of every valid command, undefined types, non-zero payloads, a corrupted
       resync inside a window, a calibration pulse.
     - Fast commands
   * - ``id_mismatch``
     - A start with a wrong id, and a start with one flipped bit that must start nothing.
     - R5
   * - ``watchdog``
     - Inserted start after period plus tolerance, real starts one and five cycles after an inserted one
       (late), counters.
     - R5
   * - ``watchdog_edge``
     - Real start at period plus tolerance and at period plus tolerance plus one, where the real start wins.
     - R5
   * - ``calibration_inserted_start``
     - A calibration in the cycle of an inserted start and one cycle before it sets the flag of the inserted
       crossing, and one cycle after it sets the flag of the next crossing. The ``calibration`` header flag of
       every crossing.
     - Watchdog, fast commands
   * - ``watchdog_lowered``
     - ``WD_PERIOD`` lowered from 3,000 to 640 about 2,000 cycles after the last start. A start is inserted at
       once and the next real start follows within the new limit.
     - D3, watchdog
   * - ``watchdog_enable_between``
     - ``CONTROL.watchdog_enable`` written about 2,270 cycles after a real start, then about 670 cycles after
       the next one. A stream of one hit per cycle gives the cycle of the first inserted start through its
       received count. It must come 977 to 1,001 cycles after the SCL rise of the write's last data bit (the
       limit plus one, and up to 24 cycles for the write to pass the synchronizers and filters), as the only
       frame between the two starts. The second inserted crossing, placed by the same delay, is checked
       against the model, and ``CNT_WATCHDOG`` reads 2.
     - Watchdog enabled between two starts
   * - ``resync_silence``
     - Resync followed by 5,000 cycles of silence and stray hits with the watchdog enabled: no crossing is
       inserted, the next crossing is numbered 0.
     - R5
   * - ``resync_hot``
     - Resync in the middle of a fully hot column, crossing counter cleared, hot boundary columns with
       alternating times (open-cluster table overflow).
     - R2, requirement corner case

Configuration under traffic
~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 58 24

   * - Test
     - What it checks
     - Covers
   * - ``config_change``
     - Correlator, window, cap, offset, time-walk, time-bin and stub-limit registers written during traffic in
       bursts. Each write counts from the next crossing start.
     - R9
   * - ``time_corr_burst``
     - One I2C transfer of 31 words to ``TIMEWALK0[1..31]`` and one of 16 words to ``OFFSET1`` at the fastest
       SCL rate while crossings run back to back with 512-cycle windows. Every entry reads back as written and
       every frame matches the model.
     - D2, time correction
   * - ``spy_hist_write_at_start``
     - ``SPY_CONTROL.enable``, ``SPY_SELECT``, ``SPY_RATIO``, ``HIST_CONTROL.enable`` and ``HIST_CROSSINGS``
       each written 25 times with alternating values, with a crossing start 2 to 26 cycles after the SCL rise of
       the write's last data bit. The testbench reads each crossing's use of the value from its spy segments
       or ``HIST_COUNT``. Because the specification does not fix the cycle of a write against the pins, the test
       requires one write delay after the last data bit that fits all 125 trials: a start after the write uses
       the new value, a start four or more cycles before the write the old one, and a start in the cycle of
       the write or one to three cycles before it either. The trials of every register must fall on both sides of that
       write cycle, each crossing gives one stub frame and no sampled crossing is skipped.
     - Where requests meet

Throughput and latency
~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 58 24

   * - Test
     - What it checks
     - Covers
   * - ``full_load``
     - 512 hits on every bus at full rate at 640-cycle spacing. The accounting must equal what was sent.
     - Throughput target
   * - ``latency``
     - Two crossings with 504 passing stubs, all in regions 0 to 3, each bottom with a second candidate that
       the table rejects and regions 1 and 2 holding exactly 256 top clusters, then signal-rich random
       crossings, with ``IDLE_CLOSE`` set to 8. The latency from the last hit to the last trailer word must not
       exceed 700 cycles.
     - Latency target, R3, R7
   * - ``cluster_rate``
     - Three crossings of 512 hits on every bus at full rate and 640-cycle spacing, all in clusters of two to
       four pixels, so that no region holds more than 256 clusters, with 60 signal pairs in every region. Every
       frame must be exact, at most 512 stubs pass, and the latency from the last hit to the last trailer word
       must not exceed 700 cycles.
     - Throughput and latency targets, W1
   * - ``even_regions_wide_latency``
     - The same crossings, and the two at a row tolerance of 511 must also meet the latency target.
     - Latency target
   * - ``even_regions_offset_low_latency``
     - The even grid of ``even_regions`` at a bend window of 15 with every ``REGION_OFFSET`` at -16, so that
       the tops at bend 0 lie eight columns left of their bottoms and every lane reads the tail band of its
       left neighbour. The table accepts bends -2, 0 and 2. One crossing at a row tolerance of 8 passes 504
       stubs and one at 511 passes 512. Every frame must be exact, and each crossing must meet the latency
       target on its own.
     - Latency target at the lowest region offset
   * - ``even_regions_offset_high_latency``
     - The same with every ``REGION_OFFSET`` at 15 and a table of bends -3 and -1, so that the best tops lie
       seven and eight columns right of their bottoms. The crossings pass 505 and 512 stubs.
     - Latency target at the highest region offset
   * - ``uneven_regions_latency``
     - Region 2 holds 201 one-pixel top clusters three rows apart (86 in column 189, 86 in column 187 and 29
       in column 185), and region 3 a one-pixel bottom and top in every column from 192 to 255, in rows
       ``64k`` of even columns and ``64k + 32`` of odd ones, all at ToA 100. Every bus sends one hit per
       cycle from the start, with ``BEND_WINDOW`` 2, ``ROW_TOLERANCE`` 64 and ``IDLE_CLOSE`` 8, and the
       table accepts bends -2, 0 and 2, so every bottom passes two stubs. Columns 187 and 189 each leave 22
       table-full clusters. Two crossings 1,400 cycles apart. Every frame must be exact, each must pass 512
       stubs with no full store region and no dropped top, and the latency must not exceed 700 cycles. It is
       a known failure.
     - Latency target with clusters spread unevenly over the regions
   * - ``slot_reuse_overload``
     - Eight crossings of 1,016 passing stubs at 640-cycle spacing with ``STUB_LIMIT`` at 1,024 and every
       crossing spied on a full bus, so the output lags as far as the buffers allow. The framer's assertion
       that a slot keeps its tag until the trailer header is sent must hold, and every frame balances.
     - D6, crossing slots
   * - ``late_starts_slot_reuse``
     - At ``WD_PERIOD`` 640 with ``WD_TOLERANCE`` and ``WD_GUARD`` at 0, every real start comes one cycle after
       the watchdog's insertion, so a slot is taken again 1,284 cycles after it was last taken. The real starts
       carry heavy crossings of five kinds in turn: 504 pairs, full bus rate, full edge columns, overflowing edge
       columns, and 1,016 pairs at a ``STUB_LIMIT`` of 1,024, the first two of them 641 cycles apart to put the
       output behind. Every frame must match the model, with one frame per crossing in crossing order and the
       ``inserted`` flag on the inserted crossings only. A frame whose stubs a full buffer or a frame cut
       truncates is held only to emitting no more stubs than the model and to balancing its counts.
     - D6, crossing slots, watchdog
   * - ``paired_starts_whole_frames``
     - At ``WD_PERIOD`` 640 with ``WD_TOLERANCE`` and ``WD_GUARD`` at 0, four real starts 642 cycles apart are
       each followed 641 cycles later by an inserted start, and the watchdog is turned off after the last
       insertion. Each real crossing has one-pixel hits on both layers in columns ``64b + 1`` to ``64b + 32``
       of buses 0 to 3, at rows ``g`` and ``g + 4`` with ``g`` at 0 and 128 in even columns and 64 and 192 in
       odd ones, all at ToA 100. With ``WINDOW_LENGTH`` 128, ``BEND_WINDOW`` 0, ``ROW_TOLERANCE`` 8 and
       ``STUB_LIMIT`` 1,024, every bottom passes two stubs, 1,024 in all. Every crossing must give one frame
       with its own header and trailer, in crossing order and before its slot is taken again, with
       ``stubs_emitted + stubs_truncated = stubs_passed``, ``stub_truncated`` set exactly when a stub is
       truncated, and every frame otherwise equal to the model's.
     - D6, crossing slots, frame cut
   * - ``slot_deadline_whole_frames``
     - At ``WD_PERIOD`` 640 with ``WD_TOLERANCE`` and ``WD_GUARD`` at 0, ``BEND_WINDOW`` 0, ``ROW_TOLERANCE`` 8
       and a table of bend 0 in every region, crossing 0 carries 512 hits on every bus at full rate, in two-row
       clusters at rows ``64k`` of even columns and ``64k + 32`` of odd ones, so 2,048 stubs pass against a
       ``STUB_LIMIT`` of 600. The watchdog inserts crossing 1, and crossing 2 starts one cycle later with
       one-pixel hits at ToA 200 in both columns of every boundary, which end in the last cycle of its window
       and are all discarded. Crossing 3 is inserted, crossing 4 starts one cycle later and takes crossing 0's
       slot, and a resync outside any window ends the insertions. Every crossing must give one frame with its
       own header and trailer header numbers, in crossing order and before its slot is taken again, with
       balanced stub counts and ``stub_truncated`` and ``correlation_aborted`` following their counts.
       Crossing 0 may pass and emit no more stubs than the model, and the other frames must equal the model's.
       Crossing 0 is stopped at its correlation deadline and its frame leaves before crossing 4 starts.
     - D6, crossing slots, frame cut
   * - ``slot_deadline_latency``
     - At ``WD_PERIOD`` 640 with ``WD_TOLERANCE`` and ``WD_GUARD`` at 0, ``BEND_WINDOW`` 15,
       ``ROW_TOLERANCE`` 0, every ``REGION_OFFSET`` at -16 and a table of bends 0 and -4 in region 3, crossing
       0 and the inserted crossing 1 each carry the full-rate grid of ``slot_deadline_whole_frames`` through a
       whole window and pass 512 stubs. A real start closes crossing 1's window, and an inserted start and a
       real start one cycle later follow. Both 512-stub frames must equal the model's with no stub truncated
       and end within 700 cycles of their last hit. ``slot_deadline_latency_wide`` runs the same with the
       table in region 4 at a row tolerance of 511.
     - Latency target, crossing slots, frame cut
   * - ``row_tolerance_latency``
     - Two crossings of the full-rate grid 640 cycles apart at ``BEND_WINDOW`` 15, ``ROW_TOLERANCE`` 2 and
       every ``REGION_OFFSET`` at -16, with a table of bends 0 and -4 in region 3, so each passes 512 stubs.
       Half the tops lie one row above a band edge. Each frame must match the model, end within 700 cycles of
       its last hit and hold no idle word.
     - Latency target at a small row tolerance
   * - ``row_tolerance_sweep``
     - One crossing of the full-rate grid, on its own, for every ``ROW_TOLERANCE`` from 1 to 8 at each common
       ``REGION_OFFSET`` of -16, -15, -8, 0, 8 and 15, with a table of the best two bends at each offset in
       region 3. Each frame must match the model, end within 700 cycles of its last hit and hold no idle word,
       and the test prints one line per setting. ``row_tolerance_sweep_region7`` runs the same in region 7, and
       ``row_tolerance_sweep_offsets_m16``, ``_m9``, ``_m2``, ``_p5`` and ``_p12`` run region 3 at every offset
       from -16 to -10, -9 to -3, -2 to 4, 5 to 11 and 12 to 15.
     - Latency target at every small row tolerance

Clustering and boundary merge
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 58 24

   * - Test
     - What it checks
     - Covers
   * - ``cluster_table_full``
     - 128 one-pixel clusters in one column of a bus on both layers, then on the top layer alone.
       ``table_full_clusters`` in every trailer and ``CNT_CLUSTER_TABLE_FULL``.
     - Open-cluster table
   * - ``cluster_last_column``
     - Clusters that reach the last column of every bus from the column before it, with the largest row in
       either column, a merge in the last column, and the same shapes in the middle of the bus.
     - Close rule of the last column
   * - ``close_order``
     - A bottom cluster at columns 176 and 177 closed by the last hit of its bus at column 189, after a
       random crossing. Every frame must be exact.
     - Close rule, stub formation
   * - ``stale_rows_crossings``
     - On every bus of both layers, columns of hits one to five columns apart whose rows alternate between two
       sets one row apart, so every hit sits next to a row stored two or more columns back. The same crossing
       again, then hits in columns 1 and 2 next to those rows. Every frame must be exact.
     - Clustering, design review P2
   * - ``hot_edge_column_split``
     - Column 256 fully hot with ToA alternating 20 and 60 at a ``TOA_WINDOW`` of 10, so every row is a
       one-pixel cluster and the table fills after row 63, with a one-pixel partner in column 255 every fourth
       row, in time with the even rows or the odd ones. On both layers, then on the bottom layer alone, then
       random crossings. Trailer counts (``table_full_clusters``, ``fragments_merged``, clusters) and
       ``CNT_CLUSTER_TABLE_FULL`` against the model.
     - Open-cluster table, boundary merge, design review P5
   * - ``hot_right_column_latency``
     - Column 192, the first column of bus 3, fully hot on both layers from the first cycle, as 64 clusters of
       four rows with alternating times or as one wide cluster. Bus 2 sends a pixel every four cycles and ends
       the crossing with rows 250 and 251 of column 191, whose fragment merges with the right side's last row
       group. Four crossings 1,200 cycles apart with ``IDLE_CLOSE`` set to 8. Every frame must be exact, and the
       latency from the last hit to the last trailer word must not exceed 700 cycles.
     - Latency target, design review P4
   * - ``hot_right_column_640``
     - The same crossings 640 cycles apart, so the next crossing's right side arrives while the last one's
       left side is merged.
     - Latency target, design review P4
   * - ``edge_columns_latency``
     - The two columns on each side of boundaries 1, 3, 5 and 7 full on both layers, in four-row clusters with
       times alternating 20 apart, so every bus sends 512 hits and both fragment tables of each boundary fill.
       The right side is then shifted by two rows, so each right cluster touches two left ones, without and
       with one time for every hit. Last, one full column a side at every boundary and 64 pairs in column 20,
       which pass 512 stubs. Two crossings of each, 640 cycles apart. Every frame must be exact, and the
       latency from the last hit to the last trailer word must not exceed 700 cycles.
     - Latency target, boundary merge
   * - ``edge_columns_overflow_latency``
     - Both edge columns of every boundary full on both layers in one-row clusters, with one row in four or
       eight in time and the others at two times that the stores discard. The first 64 rows of each right
       side fill its open-cluster table and the other 192 leave as overflow clusters, and 64 clusters in
       column 62 hold the table of bus 0 so that 131 of the first 132 rows of column 63 overflow as well. Four
       crossings 1,200 cycles apart, two phases of the in-time rows, 472 stubs each. Every frame must be
       exact, ``table_full_clusters`` and ``CNT_CLUSTER_TABLE_FULL`` must match the model, and the latency
       must not exceed 700 cycles.
     - Latency target, open-cluster table, boundary merge
   * - ``edge_columns_back_to_back``
     - Three pairs of crossings 640 cycles apart, each pair from an idle block: two of the 512-stub
       crossings of ``edge_columns_latency``, then one of ``edge_columns_overflow_latency`` before and after
       such a crossing. Every frame must be exact, and both crossings of each pair must meet the latency
       target.
     - Latency target, boundary merge at the minimum spacing
   * - ``edge_density_random_latency``
     - 20 crossings 640 cycles apart with ``IDLE_CLOSE`` set to 8. For each boundary and crossing the density
       of each edge column is drawn from empty to full, as four-row clusters with alternating times and the
       right side moved down by zero to three rows, or in one boundary of four as the one-row clusters of
       ``edge_columns_overflow_latency``. Both layers get the same hits and the busiest bus sends at full
       rate. Every frame must be exact, and every crossing that passes at most 512 stubs must meet the
       latency target. ``+first`` and ``+spacing`` replay one crossing alone.
     - Latency target, boundary merge
   * - ``three_row_edges_latency``
     - Three-row fragments in rows ``4f`` to ``4f + 2`` of both edge columns of every boundary on both layers,
       with times alternating 20 and 40 from one fragment to the next, and 64 one-pixel clusters in column
       20 with the same times. Bus 7 has hits in its first column only, and every bus sends one hit per
       cycle up to the last cycle of the window. At a bend window of 0 and a row tolerance of 8 every bottom
       has one top in time, so 512 stubs pass. Two crossings 1,400 cycles apart. Every frame must be exact,
       each must pass 512 stubs with no table-full cluster, full store region or dropped top, and the
       latency must not exceed 700 cycles. It is a known failure.
     - Latency target, boundary merge
   * - ``edge_columns_idle_close_latency``
     - Two of the 512-stub crossings of ``edge_columns_latency`` 640 cycles apart with ``IDLE_CLOSE`` set to
       8. Every frame must be exact, each must pass 512 stubs with no table-full cluster, full store region
       or dropped top, and the latency must not exceed 700 cycles. It is a known failure.
     - Latency target, boundary merge at the minimum spacing
   * - ``boundary_neighbour``
     - At every bus boundary, bottom clusters merged across it (one to four columns, one or two rows) whose top
       match lies in the neighbouring region, some of them merged too, without and with region offsets of
       four half-pixels in both directions. Every frame must be exact.
     - Requirement corner case
   * - ``boundary_neighbour_runs``
     - At every bus boundary, bottom and top clusters merged from fragments of two runs a side, through their
       first runs, through their second runs only, or around a run of another fragment, with the earliest time
       on either side. Their best tops lie in the neighbour region among tops of their own region, including a
       tie in ``|bend|`` between the two regions, bends of 15 and 16 on both sides and a bottom across the edge
       of row bands 1 and 2. Three settings of region offsets (none, and four half-pixels alternating both ways)
       at row tolerances of 8, 8 and 12, each with the layers as placed and swapped, at a bend window of 15
       with a table that accepts every bend. Every frame must be exact.
     - Requirement corner case
   * - ``inserted_start_boundary_banks``
     - At ``WD_PERIOD`` 640 with ``WD_TOLERANCE`` and ``WD_GUARD`` at 0, a real start one cycle after an
       inserted one, where it and the crossing before carry the edge columns of every boundary on both layers,
       the earlier one up to its last window cycle. At the default ``ROW_TOLERANCE`` and at 0, every frame must
       match the model, no assertion may fire and all 896 merges of each crossing must be made. At 0 the real
       start must also pass its 128 stubs with ``window_dropped`` 0.
     - Boundary stores of crossings two slots apart

Body queues
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 58 24

   * - Test
     - What it checks
     - Covers
   * - ``body_queue_backlog``
     - Two rounds of a crossing whose last 128 cycles fill boundary 4 of both layers with alternating rows,
       so that its merge runs long after its end, followed at 640-cycle spacing by a crossing whose bus 4
       closes a cluster almost every cycle from its start. The first crossing must complete while those
       clusters stream into the body queue of bus 4, and every frame must be exact.
     - Q1, body queues
   * - ``body_queue_errors``
     - Four times, an inserted crossing of 256 cycles (``WD_GUARD`` 255) whose last 128 cycles fill boundary 4
       of one layer, followed by a real start just after its guard interval. From that start bus 6 of the
       same layer closes 248 one-pixel clusters that nothing can pair with, which wait in the body queue of
       bus 6 while the inserted crossing merges. An error is planted in a queue SRAM word written 60 cycles
       into the crossing: in the bottom layer a single error, a double error in one cluster's code word and
       double errors in both, then double errors in both in the top layer. The queue must hold at least 32
       SRAM words at once. Every frame must be exact, the frame of each double error carries
       ``queue_double`` with one or two fewer clusters, and ``CNT_QUEUE_SINGLE``, ``CNT_QUEUE_DOUBLE`` and
       ``CNT_WATCHDOG`` match the model.
     - Q2, body queue SECDED counters
   * - ``body_queue_inserted_backlog``
     - In each layer in turn, an inserted crossing of 256 cycles (``WD_GUARD`` 255) with dense boundary
       columns at all seven boundaries, followed by a real start just after its guard interval. Each side of
       a boundary has 128 one-pixel runs in alternating rows, the left runs in the last 128 cycles, and bus 7
       also sends its first column then. From the real start bus 0 of the same layer closes 496 one-pixel
       clusters, 16 in every second column, with a time past ``RT_EDGE4``, so they wait in its body queue
       while region 0 waits for the merge of boundary 1. The testbench watches the queue's SRAM at its pins
       (``g_layer[l].u_cluster.g_body[0].u_body_fifo.u_ram``): no word may be written again before it is
       read, no word read that is not held, writes must follow address order, every word written must be
       read, at most 256 words may be held and at least 32 must be held at once (``+queue_words`` raises the
       floor). Every frame must be exact, so no cluster is lost, and ``CNT_QUEUE_SINGLE``,
       ``CNT_QUEUE_DOUBLE`` and ``CNT_WATCHDOG`` must match the model.
     - Q2, body queue depth
   * - ``inserted_first_column_stream``
     - The same sequence with an inserted crossing that sends 128 one-pixel fragments in the first column of
       bus 7 of one layer, in odd rows, in its last 128 cycles, while bus 7 streams from the real start.
       Every frame must be exact.
     - Q2, open-cluster table across crossings

Correlator
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 58 24

   * - Test
     - What it checks
     - Covers
   * - ``even_regions``
     - 256 top and 256 bottom clusters in every region, four per column 64 rows apart, at a bend window of 15:
       one crossing at a row tolerance of 8, where tops near a band edge enter both bands, and two at 511, one
       of them with region offsets from -16 to 15. Every frame must be exact, and the crossing at 8 must meet
       the latency target.
     - Window capacity, W2
   * - ``dense_edge``
     - Every cluster of both layers at the shared edge of regions 3 and 4, at row tolerances of 511 and 8.
       Every frame must match the model, and window drops must be counted and flagged. The lane cycles are
       reported, and no latency target applies.
     - R12, no deadlock on neighbour reads
   * - ``window_overflow``
     - 240 tops crowded into one band of region 3 around a column of bottoms, then the same crowd across the
       boundary of bands 0 and 1 at a row tolerance of 40, then random crossings. The crowded crossings are
       window limited. A counted drop loosens their check, and a missing stub without one fails.
     - Window capacity, W5
   * - ``sensor_edge``
     - Bottom clusters in the 14 columns next to each sensor edge at a bend window of 15, with region offsets
       of -16 and 15 that push the window past column 0 or 511, then the opposite signs, then no offset. Tops
       at the far edge lie within row tolerance, so a wrapped search would pair them. The table accepts every
       bend in regions 0 and 7. Every frame must be exact.
     - Requirement corner case
   * - ``rt_edge_unordered``
     - Random crossings with ``RT_EDGE0`` to ``4`` set to 0, 20, 80, 50, 128, then 0, 70, 30, 100, 128, then 16,
       40, 70, 110, 90, then the defaults. Each bottom must take the highest bin whose edge its time has
       reached, which the stub word carries, and every frame must be exact.
     - Stub formation, relative-time bins
   * - ``aborted_correlation``
     - Five crossings of an even grid of 256 clusters per region and layer, with a table that accepts every
       bend and a row tolerance of 511, so every bottom gives exactly two passing stubs and a crossing needs
       over 2,048 cycles in the packer. The first crossing has 4,000 cycles and the other four 640, so the
       next crossing but one aborts the second and the third. From the trailers as received: fewer
       bottoms unprocessed than stored, two passed stubs for each compared bottom, and the stub limit of 64
       emitted. The first and the last crossing must not be aborted, and random crossings afterwards are
       exact.
     - Aborted correlation, design review B4
   * - ``empty_crossing_abort``
     - Three rounds of a crossing of 2,048 bottoms that each give two passing stubs, a light crossing that
       stores clusters, and a crossing C that stores none: empty with a 512-cycle window, empty and closed by a
       resync after 64 cycles, and with out-of-time clusters only that keep its window open for 485 cycles. C
       takes the first crossing's buffer when its window closes, so the first crossing is aborted in every
       round with two passed stubs for each compared bottom, the others are not, and the round closed by the
       resync leaves the most bottoms unprocessed.
     - Store buffer of a crossing without clusters

Acceptance table
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 58 24

   * - Test
     - What it checks
     - Covers
   * - ``swap_mid``
     - A swap requested mid-crossing applies from the next start, a second request is ignored and counted, a
       shadow write while a swap is pending is refused and flagged.
     - Table refresh, no crossing in two banks
   * - ``table_double``
     - A double error planted in one word of every table macro, with ``DEFAULT_DECISION`` set to accept with
       quality 5, then signal-rich crossings. Stubs of that word carry the default decision and
       ``table_double`` and ``CNT_TABLE_DOUBLE`` count every lookup. A single error planted in another word must
       be corrected at lookup or by the scrubber without changing any frame.
     - Table SECDED
   * - ``table_scrub``
     - A single error in an unused word of every active table macro, and a second error in that word right
       after the scrubber has read it. The repair must leave the word clean, so after further sweeps
       ``CNT_SCRUB_SINGLE`` is 16 and ``CNT_SCRUB_DOUBLE`` 0. Readback CRCs and ``STATUS.readback_single`` and
       ``readback_double`` for an all-zero bank, a loaded bank, a single and a double error. A swap during a
       readback restarts it on the new shadow bank. An uncorrectable active word is counted by the scrubber
       and never written back.
     - Table scrub and readback, requirement corner case
   * - ``readback_uncorrectable``
     - ``READBACK_CRC0`` and ``1`` read 0xFFFF before any readback. A double error in two data bits of a copy 0
       word and in two check bits of a copy 1 word: ``READBACK_CRC0`` is the CRC of the table with the two data
       bits flipped, ``READBACK_CRC1`` that of the written table, ``readback_double`` is set, a second pass gives
       the same result, and no table or scrub counter moves.
     - Readback CRC over an uncorrectable word
   * - ``readback_write_refused``
     - A shadow word completed 1,140 cycles after a readback start. The write is refused, ``shadow_refused``
       and ``CNT_SHADOW_REFUSED`` show it, ``TABLE_ADDR`` still advances, and both CRCs are those of the bank
       without the word. The same word written after the pass is taken.
     - Shadow write during a readback
   * - ``readback_restart``
     - Bank 1 holds the bend 2 table and bank 0 the bend 0 table. A second readback start during a pass is
       ignored, so ``readback_busy`` is clear 2,200 cycles after the first. A swap by fast command, attached
       to a crossing start 900 cycles into a pass, and a swap by ``CONTROL`` while stopped, 1,140 cycles into a
       pass, each restart the readback on the new shadow bank. Before each swap a double error sits in a word
       that only the first part of the pass reads, and after it a single error in a word that only the
       restarted pass reads. ``STATUS`` sampled after 2,200 cycles still shows ``readback_busy``, and the
       pass ends with the CRCs of the new shadow bank, ``readback_single`` set and ``readback_double`` clear.
       Every ``STATUS`` read compares all ten bits.
     - Readback restart, ``STATUS``
   * - ``scrub_repair_dropped``
     - Both banks hold random words. In each of three rounds a single error is planted in every word of every
       macro of the active bank, so the scrubber has a repair pending in every cycle, and a swap follows about
       644, 1,145 and 2,144 cycles later under traffic. Every frame is exact. The new active bank must then hold
       exactly the model's words in both copies, so no repair was written into it. The errors left in the old
       bank are counted, and ``CNT_SCRUB_SINGLE`` must have risen by the words repaired plus at most six
       repairs dropped at the bank change. Scrub reads come every second cycle, and the delay before round 1
       is odd, so the bank changes fall on both stages of the scrub pipeline. At least one round must drop a
       repair that was already counted. Where the phase of the crossings has moved so that none of the three
       does, up to six more rounds follow with other delays, until one does. ``CNT_SCRUB_DOUBLE`` stays 0.
     - Dropped scrub repair

SRAM errors and stub buffer
~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 58 24

   * - Test
     - What it checks
     - Covers
   * - ``sram_errors``
     - Single and double errors in the store word of a lone bottom cluster and of a lone top cluster, and in
       stub buffer words on their way out. Frames, ``CNT_STORE_*`` and ``CNT_STUB_BUFFER_*``.
     - Cluster stores, stub packing, no silent corruption
   * - ``store_error_counting``
     - The lone top cluster of region 3 sits at its right edge, within the bend window of bottoms in regions
       3 and 4. A single and a double error in its store word are counted twice with both bottoms and once
       with the region 4 bottom alone, and the double error removes its stubs. A bottom in region 2 that
       cannot reach it allows one more read, so those steps expect a range. The model gives every count.
     - Cluster store SECDED counters
   * - ``stub_buffer_error_counting``
     - Crossings with one passing stub and an error in every stub code of the buffer word read for it: one
       corrected stub counted in ``CNT_STUB_BUFFER_SINGLE``, or one dropped stub counted in
       ``CNT_STUB_BUFFER_DOUBLE`` and as truncated.
     - Stub buffer SECDED counters
   * - ``fragment_store_errors``
     - Sixteen one-pixel fragment pairs across boundary 3 in both layers. The right fragments of layer 1 close
       one by one early in the window and their partners arrive from offset 450, so the sixth to twelfth right
       runs are fetched from the store after the walk has started. The error goes into the store word of the
       sixth, eighth, eleventh or seventh fragment written, in the cycle after its write. A single error is
       counted in ``CNT_FRAG_SINGLE`` with no frame change. A double error is counted in ``CNT_FRAG_DOUBLE``,
       the top fragment is dropped, its left partner leaves alone, and the frame has ``fragment_double`` set
       with one merge and one stub fewer. Every store write that the planting counts must land at the address
       of the right fragment with that number, as the specification numbers fragments.
     - Fragment store SECDED
   * - ``edge_store_errors``
     - Six fragment pairs and a lone left fragment across boundary 5 in both layers, with the hits of each
       boundary column eight cycles apart. One left fragment (rows 37 to 40) still merges when row 40 is
       emptied, one (rows 58 to 60) merges only through row 60, and one (rows 98 to 100, joined through the
       column before) merges only through row 100. Errors go into chosen words just after their write, found
       by address. In turn: no error, a single error in a left word, a double error in the left word of rows
       40 to 43, a single error in a right word with a double error in the left word of rows 100 to 103 and a
       single error below it, and in layer 0 a double error in the right word of rows 40 to 43 with a single
       error in a left word. Every frame and ``CNT_EDGE_SINGLE`` and ``CNT_EDGE_DOUBLE`` must equal the model's,
       and the trailer's cluster counts, merges and ``edge_double`` must equal the values worked out by hand
       from the specification's rule. Without a double error each layer leaves 7 clusters, with 12 merges in
       all. A double error in a left word of layer 1 also drops the lone left fragment, so that layer leaves 6
       clusters with 8 or 10 merges in all, and the one in a right word of layer 0 leaves 7 clusters with 8
       merges. Random crossings follow.
     - Edge-column store SECDED
   * - ``edge_double_reuse``
     - Double errors in the words of rows 40 to 43 of the same pattern (right in layer 0, left in layer 1),
       then four clean crossings, so the last takes the slot of the first again. Every frame must equal
       the model's, only the first frame carries ``edge_double``, and ``CNT_EDGE_DOUBLE`` reads 2.
     - Edge-column store state after a double error
   * - ``stub_buffer_full``
     - Four crossings of 1,016 passing stubs at 640-cycle spacing with ``STUB_LIMIT`` at 1,024, so that the
       buffer fills across crossings. Every trailer balances, and at least one crossing must be truncated by
       the full buffer.
     - Stub packing
   * - ``sram_single_flips``
     - A single flip in each of 245 random words of the 171 RAMs (half of them among the first 32 words of a
       RAM) during eight random crossings, never twice in one word, both counts as ``make test`` prints them. Every frame must be exact, and no
       double-error counter may move.
     - No silent corruption from a single flip
   * - ``sram_double_flips``
     - Two flipped bits in each of many words of every kind of SRAM (mask, fragment stores, edge-column stores,
       body queues, cluster stores, table banks, stub buffer, spy buffer), an eighth of the flips each, during
       ten crossings with the spy on, checked by the rule of `Random double flips`_. ``make sram-flips-full``
       runs 200 crossings outside CI. The trigger rings are left out, because this test sends no trigger and
       their words are read only for a triggered crossing. ``trigger_ring_errors`` plants their errors.
     - No silent corruption from a double flip
   * - ``store_double_uncounted``
     - A double flip in the store word of a top cluster at the right edge of region 3, with bottoms in regions
       3 and 4, then in region 4 only, checked by the same rule. The model is told of the flip, not of its
       effect.
     - No silent corruption from a double flip

Upsets
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 58 24

   * - Test
     - What it checks
     - Covers
   * - ``seu``
     - 1,000 upsets in random copies of random triplicated registers under traffic. Every frame must match the
       model, and ``CNT_SEU`` must have counted.
     - Upset target, CI size
   * - ``seu_flow_control``
     - Every triplicated register that holds a queue pointer or count or a credit counter takes one upset in
       one copy, in random order, twice over, while crossings run back to back. Every frame matches the model
       and ``CNT_SEU`` counts every upset. Each group (table lanes, packer queues, cluster-layer body queues,
       merger output queues, correlator credits and output queues) must have at least one such register.
     - D1
   * - ``seu_every_register``
     - Every fourth triplicated register by rank (every one with ``+seu_stride=1``) takes one upset in one
       copy, in random order and at least 12 cycles apart, while crossings run back to back. ``CNT_SEU`` is read
       over I2C after each upset and must have moved, and every frame matches the model.
     - D1
   * - ``automask_seu``
     - 1,000 upsets in random copies of random triplicated registers while hot pixels on every bus take
       candidate slots, qualify and are masked. Every frame must match the model, and the entries must read
       back as the model's.
     - Upset target with the auto-mask

Auto-mask
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 58 24

   * - Test
     - What it checks
     - Covers
   * - ``automask_hot_busy``
     - With ``N`` of 16 and ``T`` of 8, a pixel that fires in every crossing at local column 60 of a bus that
       carries 200 other hits per crossing, and one on a quiet bus. The quiet-bus pixel must be masked from the
       ninth crossing at the latest and the busy-bus pixel within 100 crossings. Every frame is compared, so
       the masked counts show the crossing from which each entry masks. Registers, entries and counters are
       read back at the end.
     - Auto-mask sweep
   * - ``automask_noisy``
     - With ``N`` of 8 and ``T`` of 4, on every bus of both layers a pixel that fires in every crossing and one
       that fires in two of three, over the generator's background and a bus of 120 hits. Eleven pixels of one
       lane qualify against its eight entries, so ``CNT_AUTOMASK_FULL`` counts. Candidates are released after
       one hit, after two hits and four quiet crossings, and when their slack runs out. Counts and entries are
       read back at three points and all 128 entries at the end.
     - Auto-mask rule, full lane, release
   * - ``automask_config``
     - ``N`` and ``T`` changed during a window, a clear during a window, ``enable`` cleared and set again,
       ``N`` and ``T`` of 0, ``T`` larger than ``N``, and a clear while no window is open, which must leave
       ``AUTOMASK_STATUS.clear_pending`` clear and every entry free.
     - Auto-mask registers
   * - ``automask_reset_mid``
     - Reset in mid-crossing with entries in use, ``AUTOMASK_N`` read in the first cycle after release (1000),
       every auto-mask register and entry at its reset value, then traffic with the auto-mask still disabled
       and again with it enabled.
     - Reset under traffic
   * - ``automask_intake``
     - With ``HIT_CAP`` of 20, pixels that fire in every crossing but never reach the auto-mask: one in the
       programmed mask, one beyond the hit cap, one with a parity error and one out of order. None may take an
       entry. A pixel sent twice in each crossing is merged into one hit and is masked as one.
     - Auto-mask input
   * - ``automask_reduced``
     - In the reduced build, with ``N`` of 4 and ``T`` of 2, hot pixels at the first and the last pixel of a bus,
       one that fires in two of three crossings, and one at a low column of a bus with 200 hits per crossing.
     - Reduced build
   * - ``automask_clear_free``
     - With entries in use, ``AUTOMASK_CONTROL.clear`` written 2 to 7 cycles before the start of a crossing that
       has one hit on a new pixel in each layer, six times. The counts read after it must fit one of the two
       outcomes: cleared before the crossing (no entry, one candidate per layer) or after it (no entry, no
       candidate). A second clear while idle then brings the model and the design together, and every frame
       and auto-mask register must match the model.
     - Auto-mask clear whose outcome is free
   * - ``automask_clear_sweep``
     - With entries in use, a crossing with one hit on a new pixel in each layer starts at every offset from 4
       cycles before to 56 cycles after the cycle in which SCL rises for the last data bit of an
       ``AUTOMASK_CONTROL.clear`` write. A start at or before that rise must see the clear after the crossing,
       and a start that the model places at least 8 cycles after the write must see it before. A start between
       them may see either outcome, and both must be seen there. A second clear while idle brings the model and
       the design together after each start.
     - Auto-mask clear whose outcome is free
   * - ``automask_clear_after_window``
     - With the watchdog on and ``WD_GUARD`` of 200, an auto-mask clear is written 60 cycles into an inserted
       window, and a real start follows one cycle after the guard interval. ``WINDOW_LENGTH`` places that start
       12 to 28 cycles after the last cycle of the inserted window. A start up to 16 cycles after it must see
       the clear after the crossing and one from 24 cycles on before it, and the model must leave exactly the
       starts from 17 to 23 cycles free. A resync after each real crossing disarms the watchdog.
     - Auto-mask clear held over a window
   * - ``automask_held_first_hit``
     - With ``N`` and ``T`` of 3, a pixel sent in the first cycle of the first crossing after reset and
       released from the intake by the next hit of its bus must be masked on every bus in crossing 3.
       Trailers and ``CNT_AUTOMASK_MASKED0`` against the model.
     - Settings of a held hit
   * - ``automask_held_inserted_start``
     - The same pixel in the first cycle of a real start one cycle after an inserted one, the later starts in
       the watchdog's insertion cycle. It must be masked on all 16 buses three crossings later.
     - End of crossing for a held hit

Spy readout
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 58 24

   * - Test
     - What it checks
     - Covers
   * - ``spy_ratio``
     - Sampling one crossing in 1, 2, 4 and 32,768 on different spied buses, and the spy disabled. Spy registers
       and counters.
     - Spy sampling
   * - ``spy_raw_crc``
     - Raw words of every reject cause, a duplicate, a masked hit, words of all ones and all zeros and a word
       with the spare bit set on the spied bus. Captures of 16, 17 and 32 words split into segments, and an
       empty spied bus gives one segment with count 0. The CRC of every segment.
     - Captured words, segment format
   * - ``spy_full_load``
     - A capture of 512 words, then sampled crossings back to back at full load, so that later crossings can be
       skipped. Skips, captures, the latency of the stub frames.
     - Spy at full load
   * - ``spy_latency``
     - Every crossing sampled. A crossing with 512 words on the spied bus followed at minimum spacing by a
       crossing with 504 passing stubs, twice, then a signal-rich crossing, with ``IDLE_CLOSE`` set to 8. The
       trailer latency must not exceed 700 cycles.
     - R4, latency target with the spy on
   * - ``spy_resync``
     - A resync that closes a spied window while the segments of the previous capture are being sent, and a
       resync with no window open in the middle of a segment. Crossing numbers restart from 0.
     - Resync during spy readout
   * - ``spy_reset``
     - Reset asserted in the middle of a spy segment. The output is idle from then on, spy registers and
       counters read zero, and the spy works after the restart.
     - Reset during spy readout
   * - ``spy_hold_edge``
     - Two captures of 512 words, then a sampled crossing whose start command is placed from the output so
       that the last word of the first capture leaves five cycles after it, and in a second trial six cycles
       after it. ``CNT_SPY_SKIPPED`` must stay unchanged in the first trial and increment in the second.
     - Spy place release at its exact edge
   * - ``spy_truncate``
     - An inserted crossing whose window a late start extends to 542 words on the spied bus. 512 words are
       sent, ``dropped`` is 30 and ``truncated`` is set in every segment, and the segments carry the number
       that the late start gave, although sampling used the inserted number.
     - Spy truncation
   * - ``spy_late_number``
     - With ``SPY_RATIO`` 1, real starts one and two cycles after an inserted start change the low bit of the
       crossing number, once from even to odd and once from odd to even at each distance. An inserted crossing
       with an even number is captured and its segments carry the odd final number, and one with an odd number
       is not captured although its final number is even.
     - Spy sampling with late starts
   * - ``spy_secded``
     - 100 words on the spied bus, four cycles apart. Each word gets its error in the cycle after the buffer
       write of its address: a double error in words 0 and 50 and a single error in the other 98. The segments
       carry the corrected words, segments 0 and 3 have ``double_error`` set, and ``CNT_SPY_SINGLE`` and
       ``CNT_SPY_DOUBLE`` count 98 and 2.
     - Spy buffer SECDED
   * - ``spy_reduced``, ``hist_reduced``
     - Reduced build: the spy and histogram registers and counters read zero after writes, and no spy segment
       is sent.
     - Build options

Triggered readout
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 58 24

   * - Test
     - What it checks
     - Covers
   * - ``trigger_full_load_640``, ``trigger_full_load_960``
     - Twelve crossings with 512 words on every bus and 504 passing stubs each, at 640 and at 960-cycle
       spacing, with ``IDLE_CLOSE`` 8. Each bus is filled up with out-of-time blocks of pixels that form one wide
       cluster each, so that no store overflows and every stub frame is full. Triggers in crossings 2, 3 and 4
       name the crossing before: the first is sent, the second waits and the third is refused busy. The
       testbench counts the trigger segments of each spacing from crossing 3 on and fails when any spacing
       carries fewer than the specified rate (two at 640 and 14 at 960). Every trailer must leave
       within 700 cycles. Both held crossings are then sent on an idle link and checked word by word.
     - T2, T5, trigger rate, latency with triggers
   * - ``trigger_resync_held``
     - A full-load crossing is sent while a second crossing waits, and a resync comes in the next crossing.
       The waiting crossing is dropped. Five crossings follow while the first one is still sent: a trigger for
       the crossing before the resync is refused gone, one for the first crossing after it waits, and one with
       two crossings held is refused busy. Every raw word of both served crossings and the balanced counters.
     - T1, resync during readout
   * - ``trigger_window_cut``
     - Triggers one, two and three cycles after a real start for crossings whose window idle close, a window
       length of 200 and a resync cut short, with words after the window end on every bus. A trigger for the
       crossing that the resync cut and one with latency 2 two starts after the resync are refused gone, and
       latency 0 acts as 1.
     - T3, kept counts frozen at the window end
   * - ``trigger_inserted_start``
     - With the watchdog on, triggers in the cycle of inserted starts with latency 1 and with latency 3 and no
       crossing held, both served. A late real start five cycles after an inserted one with a new number and a
       trigger at cycle 10, which names the crossing before the inserted one, and a trigger one cycle after the
       next real start, which names the renumbered crossing. With a full-load crossing held, a trigger with
       latency 3 in the cycle of an inserted start whose slot move takes the named slot is refused gone.
     - T4, slot move and late starts
   * - ``trigger_truncated``
     - An inserted crossing that a late real start at cycle 30 extends to 542 words on one bus. Its 512 first
       words are sent with ``kept`` 512 and ``truncated`` set in every segment of that bus, under the number
       that the late start gave.
     - Ring truncation
   * - ``trigger_refusals``
     - A trigger with ``TRIGGER_CONTROL.enable`` clear is refused off. Triggers in four consecutive crossings of
       8 words a bus are each served. While a full-load crossing is sent and a second one waits, a trigger for
       the waiting crossing and one for a third crossing are refused busy, and triggers with latency 2 and 3 are
       refused gone because only two slots rotate. ``TRIGGER_STATUS`` with two crossings held.
     - Trigger resolution rules
   * - ``trigger_reset_mid``
     - Reset asserted inside a trigger segment. An I2C read and a trigger command in the first cycle after the
       reset, the command ignored. Trigger registers and counters read their reset values, and after the
       restart a trigger in the first crossing is refused gone and one in the second is served.
     - Reset during readout
   * - ``trigger_stop_run``
     - ``CONTROL.run_enable`` cleared while a full-load crossing is sent. The readout goes on to its last
       segment, and a trigger command while stopped is ignored and counts nowhere. After the restart a trigger
       is served, and ``CONTROL.clear_counters`` sets the trigger counters to zero.
     - Stop during readout, counter clear
   * - ``trigger_random``
     - 24 random crossings at spacings of 640 to 999 cycles, with a trigger at a random cycle in two of three,
       a second one late in the window in one of four, a resync in one of ten and a new latency from 0 to 3
       now and then. Every segment, the outcome of every trigger and the counters against the model.
     - Trigger resolution under random timing
   * - ``trigger_spy_same``
     - One crossing with 300 words on the spied bus is captured by the spy and triggered. Both are sent in
       full, each in its own segments, and both sets of counters match.
     - Spy and trigger on one crossing
   * - ``trigger_ring_errors``
     - Eight ring words of one crossing changed after its window through the RAM probe at the specified path:
       single errors in data bits, a Hamming check bit and the overall parity bit, and double errors in data
       bits, in check bits only and across both. The words are corrected or sent as stored, four segments carry
       ``double_error``, and ``CNT_TRIG_SINGLE`` and ``CNT_TRIG_DOUBLE`` count 4 and 4.
     - Trigger ring SECDED
   * - ``trigger_reduced``
     - Reduced build: trigger commands inside and between crossings count in ``CNT_FCMD_INVALID``, the trigger
       registers and counters read zero after writes, and no trigger segment is sent.
     - Build options

Histograms
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 58 24

   * - Test
     - What it checks
     - Covers
   * - ``hist_bins``
     - Random crossings, a crossing while frozen, a full-load crossing and a masked pixel, then every one of the
       1,024 bins read over I2C. A read across the address wrap, clear, and a limit of two counted crossings of
       three with ``HIST_STATUS.done``.
     - Occupancy histograms
   * - ``hist_saturation``
     - 257 crossings with three fully hot columns, so their bins saturate at 65,535, then clear.
     - Histogram saturation
   * - ``hist_reset``
     - Two counted crossings, then a reset inside the window of a third. ``HIST_COUNT`` read in the first cycle
       after the reset and the 128 bins of the hit columns read zero, the histogram registers are back at their
       reset values, and the next counted crossing starts again from zero.
     - Histogram reset
   * - ``hist_clear_counters``
     - ``CONTROL.clear_counters`` between crossings and inside the window of a counted crossing. The bins and
       ``HIST_COUNT`` keep their values and the crossing is counted in full, while ``CNT_FRAMES`` and the reject
       counters restart from zero.
     - Counter clear and histograms
   * - ``hist_clear_counted``
     - A histogram clear that ends 247 cycles into a counted crossing, between hits in early columns and hits
       from offset 450. ``HIST_COUNT`` reads zero, the bins of the columns that each bus left before the clear
       read zero, and those added later (a bus's last column at window close and a column left after
       offset 450) hold their hits. The next counted crossing makes ``HIST_COUNT`` one.
     - Histogram clear during a counted crossing
   * - ``hist_done_level``
     - ``HIST_CROSSINGS`` of 2 reached after three crossings, then lowered to 1, raised to 4 and set to 0.
       ``HIST_STATUS.done`` follows ``HIST_COUNT >= HIST_CROSSINGS`` at each step, counting resumes when it
       clears, and a histogram clear with a limit set leaves ``done`` clear.
     - Histogram limit
   * - ``hist_read_counting``
     - Two reads of two bins each while a crossing is counted, the first word sampled 49 cycles after the start
       and the second 432 cycles later. A bin whose column its bus has left reads the earlier value plus the
       crossing's words, and a bin whose column the bus still receives reads the earlier value alone, for two
       columns of one bus and for the last column of bus 0 beside the first of bus 1. After the crossings
       every bin holds all its words.
     - Histogram read during a counted crossing

Requirement corner cases
~~~~~~~~~~~~~~~~~~~~~~~~

Each corner case of the requirements, and each error case of the SRAMs, has a directed top-level test checked
against the model:

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Case
     - Tests
   * - A cluster spanning a bus boundary whose top match lies in the neighbour region
     - ``boundary_neighbour``, ``boundary_neighbour_runs``
   * - A bend window past the sensor edge, at columns 0 and 511, with region offsets that push it out
     - ``sensor_edge``
   * - A swap request mid-crossing
     - ``swap_mid``
   * - A double error on the word that the scrubber is correcting
     - ``table_scrub`` (the second error lands between the scrub read and the repair write, while random
       crossings run)
   * - Resync mid-crossing with one column fully hot
     - ``resync_hot``
   * - Single and double errors in the mask, store and stub buffer SRAMs, read back over I2C
     - ``mask_errors``, ``sram_errors``, ``store_error_counting``, ``stub_buffer_error_counting``
   * - Single and double errors in the table, fragment store, edge-column store and spy buffer SRAMs
     - ``table_double``, ``table_scrub``, ``readback_uncorrectable``, ``fragment_store_errors``,
       ``edge_store_errors``, ``edge_double_reuse``, ``spy_secded``
   * - A single flip in any SRAM word
     - ``sram_single_flips``
   * - A double flip in any SRAM word
     - ``sram_double_flips``, ``store_double_uncounted``
   * - Truncation by a full stub buffer across crossings
     - ``stub_buffer_full``
   * - ``READBACK_CRC0`` and ``READBACK_CRC1``
     - ``readback_uncorrectable``, ``readback_write_refused``, ``readback_restart``, ``table_scrub``
   * - Every ``STATUS`` bit
     - ``readback_restart`` compares the whole register, ``swap_mid`` and ``readback_write_refused`` see
       ``swap_pending`` and ``shadow_refused`` set. The top level reads ``mask_busy`` and ``mask_refused``
       only as clear, and ``unit/slow_ctrl`` sees both set (see `Not covered`_).

Unit testbenches
----------------

The hardest units have testbenches of their own, each a folder under ``dv/unit/`` with its seeds. They check
against the same C model where it covers the unit, or against a model of their own.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Testbench
     - Unit and what it checks
   * - ``common``, ``common_crc``, ``common_fifo``, ``common_ram``, ``common_ram_macro``, ``common_reset``,
       ``common_secded``, ``common_tmr``
     - Shared blocks: CRC-16, triplicated FIFO under upsets, RAM wrapper and macro tiles, reset synchronizers,
       SECDED code at every width in use, voter
   * - ``front_layer``, ``front_layer_reduced``, ``front_crossing``, ``front_crossing_swap``
     - Intake, masking, the auto-mask set and end step of held hits, time correction and crossing control,
       with and without the build options
   * - ``automask``
     - Auto-mask rule against the model, back-to-back crossings
   * - ``clusterer_smoke``, ``cluster_layer``, ``cluster_layer_inserted``, ``cluster_storage``,
       ``cluster_merges``, ``cluster_table_full_end``, ``cluster_body_queue``, ``edge_store_errors``,
       ``edge_store_stream``
     - Clusterer and cluster layer (described below)
   * - ``cluster_crossing_end``
     - Back-to-back crossings in the cluster layer: each crossing's hits touch the rows that the one before
       left in the line buffer, and it starts one to three cycles after the crossing end of the one before
   * - ``corr_smoke``, ``correlation``, ``correlation_abort``, ``correlation_abort_timing``,
       ``correlation_dt_window``
     - Cluster stores and correlator lanes against the model, aborts at every phase
   * - ``correlation_read_events``
     - A victim crossing claimed by the crossing two later from 6 cycles before to 30 cycles after the done
       pulse that lets it start, with no error, a single error or a double error planted in its third bottom
       word of region 1. A probe bound to every RAM wrapper records each store access. No read reaches the
       victim's stores in the 30 cycles after the claim write, the claim in the start cycle (three cycles
       before the first read of an undisturbed victim) lets no read reach them, every read of the planted
       word counts its error once and a read that the claim write displaces counts none, and the stored
       bottoms equal those offered plus ``bottoms_unprocessed`` plus at most one dropped by its double error.
   * - ``table_lookup``, ``table_lookup_swap``
     - Table lookup, scrub, readback and swap
   * - ``table_readback_swap``
     - A swap while stopped in the last cycles of a readback pass
   * - ``packer_flow``, ``packer_flow_check``, ``framer_frames``, ``frame_checker``
     - Stub packer under backpressure, framer, and the testbench's own frame checker
   * - ``packer_cut``
     - Slot deadlines of the stub packer, with crossings queued behind an output held for long stretches.
       Starts come 680 to 720 cycles apart or in pairs one to 120 cycles apart, and some crossings offer the
       tail of their stubs on every lane from 6 cycles before their correlation deadline. No stub taken
       before that deadline goes unsent unless the frame deadline has passed, every stub offered after it
       is taken in the cycle it is offered and counted truncated, a cut frame's end record leaves within 8
       output cycles and before the start that takes its slot again, and crossings that a fast output
       drains are never cut.
   * - ``packer_rate``
     - Output rate of the stub packer alone, one crossing at a time from one lane, with an output that is
       always ready. Stubs arrive two per cycle in bursts of one to eight cycles separated by single empty
       cycles, or with one empty cycle after the first 2, 3, 4 or 6 cycles. The idle cycles from the first
       stub offered to the end record must equal those of an ideal packer, which sends each stub 6 cycles
       after its take or one cycle after the stub before it. Every stub leaves in the order offered, and the
       end record counts as passed exactly the stubs emitted, with none truncated. The current RTL fails this
       test. A crossing whose first stub falls at an odd place in a RAM word has one to three idle cycles more
       than the ideal (a crossing of one pair at word offset 3 has 7 where the ideal has 6).
   * - ``correlation_deadline``
     - Correlation deadline, with the crossing starts driven on the slot view. A crossing compared at its
       deadline with held or slow lanes sends no store read later than one cycle after it, ends within 40
       cycles of the deadline or of the release of its lanes, and keeps the candidates of the bottoms it
       compared. With paired starts its follower expires before it can start. A crossing whose last done
       comes from 8 cycles before to 6 after its deadline is skipped from the deadline on, with no store
       read and every stored bottom counted, also when its clusters arrive after the deadline. Crossings
       that finish or wait on ``end_ready`` across the deadline are untouched, and a crossing held for
       1,400 cycles after reset, or after a reset in mid-traffic, is never stopped.
   * - ``corr_window_rate``
     - Lane rate on an even grid of 256 clusters per region and layer, rows alternating by 32 between columns
       so that half the tops lie on a band edge, at every region offset from -16 to 15 and row tolerances 1,
       2, 5 and 8, with a bend window of 15 and the table always ready. Every bottom gets its best two bends,
       no top is dropped, and the slowest lane sends its 256 candidate pairs within 264 cycles of its first.
   * - ``spy_readout``, ``histogram``
     - Spy capture and segments, histogram bins
   * - ``trigger_readout``
     - Triggered readout buffer against a model of its own, with the testbench as segment sender (random
       start delays and gaps between reads). It checks the slot each crossing takes, triggers at every
       latency and in the cycle of an inserted start, two crossings held and a third refused, a slot taken
       by the start in the trigger cycle, a resync while one crossing is sent and one waits, a reset in
       mid-readout followed by a start in the first cycle, crossings with no word and with over 512 words on
       a bus, planted single and double ring errors, and random traffic. Every descriptor, word, count
       word, event count and the status are compared.
   * - ``slow_ctrl``, ``slow_counters``
     - I2C target, register bank and counters
   * - ``counter_clear_events``
     - Counter clear beside events: an event three cycles before the clear is cleared, one after it is counted,
       and one in the cycles between is counted at most once

The unit test ``dv/unit/cluster_layer_inserted`` runs the cluster layer testbench with the real start in the
cycle after an inserted one placed ahead of the random crossings instead of at the end, at seeds 2 and 3, so
that the random crossings are drawn differently. On seed 2 its crossing ``random_7`` has a last-column
fragment of bus 3 whose rows 119 to 121 lie in two groups of the edge store, and the second group is read
after the fragment has left. The run must still reach the merger as one run with the earliest time of all
three rows.

The cluster storage unit test (``dv/unit/cluster_storage``) runs the cluster layer testbench on its own
crossings, which probe stored line-buffer rows, labels and the open-cluster table of the clusterer. Every
cluster record and the per-crossing counts of clusters, merges, wide clusters and table-full hits must equal
the model's. The crossings run in this order, 640 cycles apart:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Crossing
     - What it checks
   * - ``stale_rows_two_columns_back``
     - On every bus, hits at one row in columns ``c`` and ``c + 2`` with nothing in column ``c + 1``, hits in
       column ``c + 3`` next to a row of column ``c`` that column ``c + 2`` left empty, column ``c + 1``
       skipped in every third group, and merges in column ``c`` whose absorbed labels can be taken again in
       column ``c + 2``. Clusters open and close in every column, so labels are reused while the old rows are
       still stored. Rows 245 of column 5, 250 of column 7 and 245 of column 8 repeat the review's case.
   * - ``stale_rows_next_crossing``
     - The same crossing again, so every stored row of the previous crossing sits where the new one looks.
   * - ``stale_rows_first_columns_after_last``
     - Hits only in columns 1 and 2 of every bus, each next to a row that the previous crossing left in
       columns 62 and 63, with column 0 empty.
   * - ``stale_rows_bubbles``
     - The stale-row crossing with half the bus cycles empty.
   * - ``table_closes_in_one_cycle``
     - 64 one-pixel clusters at rows 0, 4, ..., 252 of column 10 of every bus, then hits at rows 0 and 255 of
       column 11, which close 63 clusters at once, then isolated hits in the next three columns.
   * - ``table_closes_in_first_columns``, ``table_closes_into_last_column``
     - The same in columns 0 and 1 (fragments) and in columns 62 and 63.
   * - ``merge_chain_through_one_hit``
     - A stair of hits that each merge a cluster with one whose label was already absorbed, then one hit that
       merges three clusters, each of which absorbed another, which only time keeps apart.
   * - ``comb_merges_eight_clusters``
     - Combs of eight two-column teeth joined by a bar in the next column, three to a column, at columns 0, 20,
       40 and 61 of every bus.
   * - ``columns_of_256_hits``
     - Columns of 256 hits at 0, 127, 128, 200 and 511, and column 300 as 64 four-row clusters with alternating
       times, which fill the table exactly.
   * - ``hot_edge_column_split_by_time``, ``hot_edge_column_split_odd_rows``
     - Column 256 with times alternating 0 and 40 at a ToA window of 10, and a one-pixel fragment every fourth
       row of column 255 in time with the even or the odd rows. 192 hits leave as table-full clusters and are
       never merged.
   * - ``cluster_on_both_bus_edges``
     - On every bus a line from the first to the last column, two lines from the first column that merge inside
       the bus and go on to the last column, and a narrow pair across the next boundary.
   * - ``stale_rows_after_edges``
     - The first-column probe of the stale-row crossings after a crossing with nothing in those rows.
   * - ``stale_rows_skipped_columns``, ``stale_rows_skipped_columns_bubbles``
     - Columns of hits one to five columns apart, whose rows alternate between two sets one row apart, so
       every hit sits next to a row written two or more columns back. At full rate and with 60 percent of the
       bus cycles empty.
   * - ``absorbed_entries_fill_table``
     - 64 clusters in column 10, 32 hits in column 11 that each merge two of them, then isolated hits in
       columns 11 to 13. The absorbed entries keep the table full in columns 11 and 12 and are free in column 13.
   * - ``absorbed_entries_to_last_column``, ``absorbed_entries_in_last_column``, ``absorbed_entries_bubbles``
     - The same from column 60 and from column 61, where the last column follows, and from column 10 with half
       the bus cycles empty.
   * - ``fragment_links``, ``fragment_links_bubbles``
     - In the first column of every bus, lines at rows 0, 10, 20 and 30 joined bottom up, so the numbers of the
       lower rows link through every number above them. In the last column, one hit merges three numbered
       clusters kept apart by time and a later hit joins a fourth.

The cluster merge unit test (``dv/unit/cluster_merges``) runs the same testbench on crossings that chain
merges inside a bus and across its boundaries, checked against the model in the same way, at seeds 1 and 2.
A hit can join at most three open clusters, not four: three of its four earlier neighbours touch each other,
and three times within ``TOA_WINDOW`` of the hit cannot all be more than ``TOA_WINDOW`` apart. The crossings run in this order:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Crossing
     - What it checks
   * - ``three_way_merges_back_to_back``
     - Ladders in columns 0 and 1, 20 and 21, 40 and 41 and 62 and 63 of every bus: a column of 21 rows whose
       times alternate eight apart, beside a column with a hit at every second row at the time between, so
       that each of those hits merges three open clusters, one of them the previous hit's survivor. At the bus
       edges the two columns of every second ladder are swapped. Three ladders to a column fill the table with
       63 clusters, and 800 hits of the crossing merge three clusters.
   * - ``three_way_merges_narrow_bands``, ``three_way_merges_bubbles``
     - The same in 15 bands of four rows, so the clusters stay narrow and every edge-column ladder merges
       across its boundary, one side of each pair as a fragment of two runs. At full rate and with half the
       bus cycles empty.
   * - ``two_way_merges_every_row``, ``two_way_merges_narrow_bands``
     - The same ladders with a hit at every row of the second column, so the hits merge two clusters at a time
       in consecutive cycles (1,600 and 1,104 such hits).
   * - ``boundary_run_chains``, ``boundary_run_chains_rotated``, ``boundary_run_chains_bubbles``,
       ``boundary_run_chains_late``
     - Eight patterns of fragments with one to three runs a side at every boundary, each also mirrored left to
       right and top to bottom: interleaved runs that pair first and then meet merged fragments, a second right
       fragment that touches an already merged left one, first runs out of time with the second runs pairing, a
       run between the two runs of another fragment, a wide fragment passed over, a zipper, a staircase of
       two-row runs and a run whose earliest time is in its last row. In four orders, one with 60 percent of
       the bus cycles empty and one ending in the last cycle of its window.
   * - ``boundary_run_chains_full_table``
     - The patterns three rows apart, so the right side of every boundary meets a full table and some of its
       first-column hits leave as table-full clusters between fragments.
   * - ``boundary_runs_random_sparse``, ``boundary_runs_random_dense``, ``boundary_runs_random_full_table``,
       ``boundary_runs_random_window_2``, ``boundary_runs_random_window_6``
     - Random row segments in the two columns on each side of every boundary, with pixels present at 30, 45 or
       60 percent and times three apart, at ToA windows of 4, 2 and 6. The dense ones fill the tables.
   * - ``edge_columns_full_tables_pairs``, ``edge_columns_full_tables_offset``, ``edge_columns_one_time_chain``
     - The two columns on each side of boundaries 1, 3, 5 and 7 full, in 64 four-row clusters a side with
       alternating times, so both tables of each boundary fill and 64 pairs merge. Then the right side two rows
       down, so every right run touches two left runs, and the same with one time and every fifth row empty.
   * - ``edge_columns_one_column_a_side``
     - One full column of four-row clusters on each side of every boundary, as in the 512-stub crossing of
       ``edge_columns_latency``.
   * - ``table_flushed_at_crossing_end``, ``first_column_table_flushed``
     - 64 one-pixel clusters in column 62 or in column 0 of every bus, which stay open until the crossing end
       and then close together, as body clusters or as first-column fragments.
   * - ``first_column_table_closed_at_once``
     - 64 one-pixel fragments in column 0 of every bus, all closed by the first hit in column 63, where 64 more
       fragments open and merge with the next bus's first column.
   * - ``boundary_runs_random_0`` to ``_7``
     - Random boundary runs as above, with the fill, ToA window, empty bus cycles and start drawn from the seed.

The table-full crossing end unit test (``dv/unit/cluster_table_full_end``) runs the same testbench on
crossings whose last hit meets a full open-cluster table, checked against the model in the same way, at seed 1.
Each of them has 128 one-pixel clusters of one time in rows 0 to 254 of one column, of which the last 64
overflow, and then a hit at row 0 of the next column, 175 time units later, which is the crossing's last hit
and overflows too. The model must give 65 table-full clusters for each. The second crossing of each pair starts
in the cycle after the first one's ``last_i``, and its first hit is driven in that cycle:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Crossing
     - What it checks
   * - ``table_full_last_hit_bus_1_last_column``, ``next_crossing_across_the_boundary``
     - The last hit in column 63 of bus 1 with ``last_i`` in its cycle, then the next crossing in columns 0
       and 1 of bus 2, on the other side of the boundary.
   * - ``table_full_last_hit_bus_0_last_column``, ``next_crossing_on_the_same_bus``
     - The same in bus 0, followed by a crossing in columns 0 and 1 of the same bus.
   * - ``table_full_last_hit_end_a_cycle_later``, ``next_crossing_after_the_end_cycle``
     - The last hit in column 63 of bus 3 with ``last_i`` one cycle later, then a crossing in bus 4.

The body queue unit testbench (``dv/unit/cluster_body_queue``) runs a queue of 16 SRAM words against a queue
model for 40,000 cycles of random pushes and pops. Some phases block the output so that the SRAM fills and
wraps, others run both sides at full rate, and one reset comes under traffic. Single and double flips are
planted in the next word to be read. Every cycle it checks the head, its double-error mark, the counts and the
error counters, and that the head is never empty at full rate while more than eight entries of the output
crossing wait.

The edge store unit testbench (``dv/unit/edge_store_errors``) runs one cluster layer with one-pixel fragment
pairs across boundary 3 and flips one or two bits of chosen edge-column store words just after their write.
The expected clusters, counts and flags follow from the specification's merge rule by hand: a single error in
every word changes nothing and is counted once per word, and a double error in a right word, a left word or
the first right word drops the fragments of that side from the word down, lets their partners leave alone and
leaves uncounted the later words of that side. One case keeps a fragment that merges through its run above the
bad word, and a clean crossing follows the errors.

The edge store stream testbench (``dv/unit/edge_store_stream``) drives two ``hsl_cluster_edge_store``
instances through their ports, one with first-column and one with last-column numbers, with four crossing
banks as in the cluster layer.
It writes columns one row per cycle and checks every row delivered, its time and number, the error counts and
that the store writes one word per present group. Adjacent rows carry different numbers, so every segment is
one row, and its first and last rows must be equal. The rule that a read needs room for four segments for each
word in flight and for the new one gives the figures it checks:

* With one present row in every group, in every other group or in every fourth group, and the consumer taking
  every row at once, each row after the first follows the one before it in the next cycle, and the delay from
  the seal (or the stream start) to done, less one cycle per word, is the same for every such column and bank.
* With two, three or four rows in every group, rows leave one per cycle.
* With the consumer stalled, the read side at rest has read every word up to the first one that would find
  more than 28 rows in the queue, counting one row less for each row taken. So 29 one-row groups or eight full
  groups are done without a pop, 30 one-row groups need one pop and nine full groups four. At rest ``bound_o``
  is the first row of the next group to read, or 256 once done. After the stall every row follows the one
  before it in the next cycle.
* While the bank two slots on is written with full groups, one row per cycle, each write takes one cycle of
  the port, so the 64 one-row words of the streamed bank leave over 84 cycles.
* In every cycle, a row below ``bound_o`` that has not been delivered must be at the head.

The error cases plant one or two flipped bits in chosen words half a cycle after their write. A single error
is corrected and counted once per word. From the first double error on, no row is delivered and no later
error is counted, including those of the words in flight behind it, the double error is counted once, and
the column is reported done with ``bound_o`` at 256, also with the consumer stalled and when the error is
read while the column is still written. Clean columns in banks 0 and 1 follow. A reset in the middle of a
stream of bank 0 must leave the head empty and done clear, and a column of bank 1 written from the first cycle
after it streams alone.

The cluster layer testbench (``dv/unit/cluster_layer``) also plants two flipped bits in each cluster of every
body queue word right after its write. It runs, twice, a dense boundary crossing with its hits at the end of
the window and a full-load crossing right after it, whose
body clusters wait in the SRAM meanwhile. For each of these crossings the clusters seen must be the model's
less some that are missing, with none changed or added, ``queue_double`` must be set exactly when a cluster is
missing, and the cluster count must be the model's less the missing clusters. The case fails unless a double
error was counted and a crossing flagged.

The same testbench then sends, four times, a crossing with dense boundary columns that ends in the last cycle of
its window, an empty inserted crossing 641 cycles after its start and a crossing with the same boundary
columns in the next cycle. The third crossing writes its boundary rows and fragments while the first is still
being walked, in the slot two after it, and every cluster of both must equal the model's.

The correlation unit testbench (``dv/unit/correlation``) checks every candidate of the block against the model.
Its band-edge crossings put a top cluster on the last row of one band and on the first row of the next, at
each of the three band boundaries of every region, with bottom clusters in both bands at exactly the row
tolerance and one half-pixel beyond it, and bottom clusters on the first and last sensor rows. They run at row
tolerances of 1 and 8, where a top enters both bands, and of 9 and 140, where a bottom is compared with
several bands. Its window crossings place 32 and 33 tops of one band in one bottom's widened reach, once spread over it and
once on its two ends with as many tops one half-pixel outside, so a reach wider than the specification's shows
up as a drop in a crossing that is not window limited.

The full upset run of 20,000 flips is the ``seu`` test with ``+seu_count=20000``. It runs outside CI (see the Tests
guide in ``dv/tests/``).

Cover points
------------

Every cover property of the RTL must be hit by the suite, and ``make coverage`` fails on one that is not.
The table names the test aimed at each.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Cover property
     - Test aimed at it
   * - ``hsl_crossing_ctrl.LateStartSeen``, ``InsertWhileOpen``
     - ``watchdog``, ``watchdog_edge``, ``front_crossing``
   * - ``hsl_time_corr.QueueFull``
     - ``time_corr_burst``
   * - ``hsl_automask.QualifiedWhileFull``
     - ``automask_noisy``
   * - ``hsl_automask.BypassAllocated``, ``BypassEntry``
     - ``automask`` (back-to-back crossings)
   * - ``hsl_automask.PointerWrapped``
     - ``automask_hot_busy``, ``automask``
   * - ``hsl_correlator_window.BandFull``, ``hsl_correlator_lane.WindowDrop``, ``CopyDrop``
     - ``window_overflow``, ``correlation`` (window crossings)
   * - ``hsl_correlator_lane.TwoTopsAdmitted``
     - ``even_regions``, ``correlation``
   * - ``hsl_correlator_lane.SeveralBands``, ``EveryBand``
     - ``even_regions`` (row tolerance 511), ``correlation`` (row tolerances 9 and 140)
   * - ``hsl_correlator_lane.TwoCandidates``
     - ``latency``
   * - ``hsl_correlation_reads.NeighbourReadDouble``
     - ``store_double_uncounted``
   * - ``hsl_correlation_ctrl.AbortRunning``, ``AbortWaiting``
     - ``aborted_correlation``, ``correlation_abort``, ``correlation_abort_timing``
   * - ``hsl_correlation_ctrl.DeadlineRunning``, ``DeadlineWaiting``
     - ``correlation_deadline``
   * - ``hsl_table_ctrl.RepairWritten``
     - ``table_scrub``
   * - ``hsl_table_ctrl.RepairDropped``
     - ``scrub_repair_dropped``
   * - ``hsl_table_ctrl.ReadbackRestart``
     - ``readback_restart``
   * - ``hsl_packer.TruncatedByLimit``
     - ``aborted_correlation``, ``packer_flow``
   * - ``hsl_packer.TruncatedBySpace``
     - ``stub_buffer_full``, ``slot_reuse_overload``
   * - ``hsl_packer.TruncatedLate``
     - ``packer_cut``

Proofs and mutants
------------------

``make formal`` runs the SymbiYosys proofs listed in the Formal proofs guide in ``dv/formal/``: SECDED correction and detection at
every data width in use, voter self-correction, swap only at a crossing boundary and packer conservation. Each
property is also written as a concurrent assertion and checked in simulation. ``make mutants`` runs the
one-line faults of ``dv/mutants/mutants.tsv`` as the Mutation tests guide in ``dv/mutants/`` describes.

Coverage
--------

Coverage is measured in Verilator by two targets. ``make coverage-ci`` is a step of ``make ci`` and runs the
tests listed in ``dv/coverage/ci_tests.txt``. ``make coverage`` builds every unit bench and both top-level
benches and runs every test of the suite, and it stays outside CI because of its run time. Each merges its
results into one report, which the Coverage guide in ``dv/coverage/`` describes, and each fails on a test that
did not run, did not pass or left no data, on a line or branch figure under 90%, and on a cover property that
was not hit. ``dv/coverage/run.sh --resume`` adds tests to an earlier run, and ``--report`` reports on what was
collected so far.

Every exclusion in ``dv/coverage/exclusions.txt`` gives its reason. The excluded points are the checkers inside
```ifndef SYNTHESIS`` and the constant functions that size the SRAM macros. Four files hold no point at all and
are exempted by name: ``hsl_ram_sp_tile.sv``, which holds only a macro instance, and ``hsl_top.sv``,
``hsl_correlation.sv`` and ``hsl_cluster_edges.sv``, which hold only instances and continuous assignments.

CI selection
~~~~~~~~~~~~

The unit tests reach every cover property but three, and the list adds one top-level test of the default
build for each of those three. It holds no test of the reduced build, because ``unit/front_layer_reduced``
and ``unit/slow_ctrl`` reach the arms of the disabled options. A unit bench is listed when it reaches a point
or a cover property that no other listed test reaches, or when it is the only bench that elaborates a file.
The other 27 unit benches are left out to save their builds.

.. list-table::
   :header-rows: 1

   * - Top-level test
     - Cover property that only it hits
     - Test time
   * - ``scrub_repair_dropped``
     - ``hsl_table_ctrl.RepairDropped``
     - 148 s
   * - ``time_corr_burst``
     - ``hsl_time_corr.QueueFull``
     - 102 s
   * - ``store_double_uncounted``
     - ``hsl_correlation_reads.NeighbourReadDouble``
     - 62 s

The list also holds ``trigger_inserted_start``, the only test that hits ``hsl_crossing_ctrl.TriggerWithStart``,
and the unit tests of the trigger buffer and the raw segment sender. ``make coverage-ci`` runs these 45 tests
on the current RTL with every test passing, merges their data into the figures below and finds all 31 cover
properties hit.

.. list-table::
   :header-rows: 1

   * - Folder
     - Lines
     - Branches
   * - ``rtl/back/``
     - 100.0% (285 of 285)
     - 99.6% (472 of 474)
   * - ``rtl/cluster/``
     - 100.0% (338 of 338)
     - 99.6% (514 of 516)
   * - ``rtl/common/``
     - 100.0% (30 of 30)
     - 100.0% (52 of 52)
   * - ``rtl/ctrl/``
     - 84.2% (133 of 158)
     - 88.4% (99 of 112)
   * - ``rtl/front/``
     - 98.3% (115 of 117)
     - 98.6% (146 of 148)
   * - ``rtl/trigger/``
     - 100.0% (40 of 40)
     - 100.0% (68 of 68)
   * - Total, with ``rtl/hsl_top_ctrl.sv``
     - 97.2% (943 of 970)
     - 98.6% (1,353 of 1,372)

Of the 46 points that the selection misses, 36 lie in ``hsl_regbank``, in the writes and reads of the
auto-mask, histogram and spy registers, whose top-level tests are not in the selection.

In ``make ci`` on eight cores, beside the other steps, the top-level bench took 2,832 s to verilate and
compile. The unit benches were built after it, two at a time, the longest (``cluster_layer``) in 257 s. The
top-level tests took the times in the table above and ``trigger_inserted_start`` 100 s. The top-level
build is therefore most of the step, whose time CI run time gives.

Full run
~~~~~~~~

``make coverage`` runs all tests of both builds. The unit tests and the top-level tests can run as two runs of
``dv/coverage/run.sh`` side by side, and one report then merges the data of both, as the Coverage guide
describes. The listed known failures run to their verdict and leave data. ``make coverage`` has not been run
on the current RTL, so no figures of the full run are given.

Verilator builds
~~~~~~~~~~~~~~~~

``dv/run_tests.sh`` verilates with ``--unroll-count 100 --unroll-stmts 1000000``, because the loops of the
SECDED decoders are longer than Verilator's default unroll limit of 64 and would otherwise run as loops in
every decoder in every cycle. It passes ``--output-groups 0``, so that make compiles many small files in parallel
instead of a few large ones, and reads ``dv/verilator_build.mk``. That file compiles the fast path at
``-O1`` and the slow path, which runs once at start-up, at ``-O0``. The file that holds the testbench's
initial process, a single function of about 200,000 lines with every test task inlined, is also compiled at
``-O0``. Verilator runs without ``--build`` and make runs after it, because Verilator keeps its memory while
its own build compiles. The coverage build has no tracing and no threads. Each test starts as soon as its own
bench is built, so the tests of the default top-level bench run while the reduced bench and the unit benches
still build.

The ``data_position`` functions of the SECDED encoder and decoder are called with constant indices only, but
line and branch points in their loops keep Verilator from folding them, and every decoder evaluation would run
about 130,000 counter increments. ``dv/coverage/testbench.vlt`` therefore turns coverage off in these two
function bodies, and the exclusion list gives the reason. The report checks that the turned-off lines are
exactly those bodies.

CI run time
-----------

``make ci`` starts the coverage step, the proofs, the tests, lint and elab at once, and prints each step's log
whole when that step ends. The mutants wait for the tests and read their results as the baseline of the
unchanged design, so the named tests do not run twice. A table of steps, results and times closes the output.
Each step runs up to ``JOBS`` jobs of its own, so that the proofs and the two lint builds do not wait for job
slots held by the other steps. The proofs start longest first (``secded_70``, ``secded_64``, ``swap_table`` and
``secded_71``), which makes the step as long as its longest proof. The tests and the mutants each run
``JOBS`` simulations at once, and the runner starts the tests in the order of ``dv/tests/run_times.txt``,
longest first, so that ``hist_bins`` starts at once instead of after the other top-level tests. A mutant's
test run stops at its first failure that is not a time-out. ``.ci/run`` raises the time-out of one simulation
to an hour, because ``hist_bins`` reads every bin over I2C.

The steps of ``make ci`` on the current RTL, on eight cores with ``JOBS=8``, took the times below.

.. list-table::
   :header-rows: 1

   * - Step
     - Result
     - Time
   * - ``coverage-ci``
     - Passed
     - 2,992 s
   * - ``formal``
     - Passed
     - 1,251 s, as long as its longest proof (``packer_conserve``)
   * - ``test``
     - Passed
     - 925 s
   * - ``lint``
     - Passed
     - 383 s
   * - ``elab``
     - Passed
     - 7 s
   * - ``mutants``
     - Passed
     - 282 s, after the tests

The longest tests were ``automask_clear_sweep`` (336 s), ``seu_every_register`` (279 s) and ``hist_bins``
(241 s). The Formal proofs guide in ``dv/formal/`` gives the time of each proof.

Gate-level runs
---------------

Three targets check the netlist of ``make synth`` and run outside CI. ``make gate-tmr`` takes the triplicated
registers that the RTL simulation lists, with their widths, and requires a flop of its own in the netlist for
every bit of every copy. ``make gate-seu`` records the pins and output words of one top-level case (``random``,
seed 21, three crossings, a table of bend 0), whose frames the model checks in that run. The recording starts
the design from X. It then replays the recording on the netlist with the kit's cell models and the functional
models of the SRAM macros, forces 200 single flips into triplicated flops named from the netlist, and requires
every output word and ``i2c_sda_oe_o`` to equal the recording in every cycle. ``make gate-reset`` replays the
same recording from unknown state and requires ``out_ctrl_o``, ``out_data_o`` and ``i2c_sda_oe_o`` to be known
from the release of reset on, and equal to the recording for 200 cycles. The replay drives the first recorded
line before the first rising clock edge, so no edge samples undriven inputs. ``make gate-seu`` and
``make gate-reset`` run the check of ``make gate-tmr`` before the replay and stop if it fails.

The upsets are drawn between the first crossing start and the last trailer word of the recording, and each one
inverts the Q net of one copy flop for one cycle. The recorded case loads the table over I2C (``+table_i2c``),
because the replay drives only pins and cannot repeat the RAM-probe preload of the other tests.

The replay runs in the project simulator, which compiles the netlist with the kit's cell models and specify
paths off. ``GATE_SIMULATOR=icarus`` runs the same replay in Icarus Verilog, which can hold a smaller netlist
only, because its compiler runs out of memory on the full design.

Routed units in the RTL
~~~~~~~~~~~~~~~~~~~~~~~

``GATE_UNITS`` names units laid out by ``make pnr-unit``, in the form of ``PNR_UNIT``, whose routed netlists
(``6_final.v``) then replace their RTL in the three targets, while the rest of the design stays RTL with its
assertions on. For example, ``make gate-seu GATE_UNITS="hsl_framer hsl_packer"`` replays the recording with both
routed netlists and draws the 200 upsets from their triplicated flops only. ``make gate-tmr`` then checks the
copy bits of those units only, and ``make gate-reset`` starts the netlists and the RTL from X.

A routed netlist replaces every instance whose parameters all equal the values it was built with, which are
the values given with the unit and the defaults of the others. The replay copies the netlist under a module
name of its own (``hsl_cluster_store_routed_Layer0`` for ``hsl_cluster_store:Layer=0``, ``hsl_framer_routed``
for ``hsl_framer``) and the RTL module with ``_rtl`` added to its name, so no module name is defined twice. A
wrapper with the name, parameters and ports of the RTL module takes the netlist where the parameters match and
the RTL module elsewhere. For example, ``GATE_UNITS=hsl_cluster_store:Layer=0`` runs the routed bottom-layer
store in ``u_correlation.g_store[0].u_store``, while the top-layer store in ``g_store[1]`` stays RTL, and
``GATE_UNITS=hsl_boundary_merger`` runs the netlist in the merger of boundary 1 of each layer, the
default ``Boundary`` of the module. Two netlists of one module with different parameters can be named together.

The recording reports the instances whose parameters match, and the run stops if a unit has none. In the
replay, each wrapper that takes a netlist reports its instance, and the run fails unless these are exactly the
instances of the recording. The triplicated registers are named from the RTL instance, while their flops lie
one level down in the replay (``g_routed_0.u_unit``), where the upsets are forced.

The inner clusterer laid out with ``make pnr-unit PNR_UNIT=hsl_clusterer:Bus=3`` can replace only
the clusterers of bus 3, one in each layer. The bus number sets the first column of the bus, which every
cluster record carries, so the clusterers of buses 1, 2 and 4 to 6 have the same structure but other
constants, and each of them would need a layout of its own.

Equivalence of unit netlists
----------------------------

``make equiv-units`` synthesizes each of the smaller units alone, with the parameters of its instance in the top,
and proves its netlist equal to its RTL with the equivalence checker (registers free, every power-up state of
the netlist matched by one of the RTL, an X of the RTL matched whatever it holds). Only a proof passes. The
correlation unit is too large to be checked this way, and its routed netlist is proved by ``make pnr-unit``.
``make pnr`` and ``make pnr-unit`` prove every routed netlist equal to its RTL in the same way.

An ``hsl_fifo`` whose depth is not a power of two, such as the six-entry left walk queue of the boundary merger,
reads zero at the pointer values past its last entry. Reset never brings the pointer there, but the checker
cannot show that, and with an X read there it ended without an answer.

Results
-------

The figures of the specification's targets are in the README under Measured results. This section gives the results by test and by
unit.

.. list-table::
   :header-rows: 1
   :widths: 40 40 20

   * - Run
     - Result
     - Make target
   * - Unit and top-level tests on the default and reduced builds, in ``make ci``
     - 236 tests: 226 passed, and the 10 listed known failures, seven latency tests and the three seeds of
       ``packer_rate``, failed for their listed failure lines alone. The known-failure check passed: ``edge_columns_latency_watchdog``, stopped by the
       cycle watchdog, failed although its latency row is listed
     - ``make test``
   * - Proofs
     - 14 of 14 passed
     - ``make formal``
   * - Mutants
     - 96 rows: 90 killed and 6 survivors, M13, M50, M61, M78 and M81 with proofs on record in
       ``dv/mutants/proved.txt`` and M124 waived in ``dv/mutants/waivers.txt``. The step checks that each
       survivor has a proof or a waiver on record. The proofs are run outside CI by
       ``dv/mutants/eqy/prove.sh``, and on the current RTL those of M13, M50 and M61 passed, that of M78 had not ended after an hour and is
       undecided, and that of M81 was not run
     - ``make mutants``

Trigger rate
~~~~~~~~~~~~

``trigger_full_load_640`` and ``trigger_full_load_960`` count the trigger segments sent in each of nine
full-load spacings while one triggered crossing is sent beside 504-stub frames (``make test``).

.. list-table::
   :header-rows: 1
   :widths: 25 25 25 25

   * - Spacing
     - Segments per spacing
     - Specified
     - Worst latency
   * - 640 cycles
     - 2 in every spacing
     - 2
     - 614 cycles
   * - 960 cycles
     - 14 in every spacing
     - 14
     - 614 cycles

Each test fails when any full-load spacing carries fewer segments than the specification gives. A full-load
crossing takes 256 spacings to send at 640 cycles.

Latency
~~~~~~~

Latency is counted from the cycle in which the last hit of a crossing is on the pins to its last trailer
word, with ``IDLE_CLOSE`` set to 8. Every figure below is measured by ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Test
     - Worst latency and stubs passed
   * - ``latency``
     - 620 cycles, 504 stubs
   * - ``full_load``
     - 445 cycles, 21 stubs
   * - ``cluster_rate``
     - 575 cycles, 480 stubs
   * - ``even_regions`` (row tolerance 8)
     - 670 cycles, 505 stubs
   * - ``even_regions_wide_latency`` (row tolerance 511)
     - 685 cycles, 512 stubs
   * - ``even_regions_offset_low_latency`` (row tolerance 8)
     - 682 cycles, 504 stubs
   * - ``even_regions_offset_low_latency`` (row tolerance 511)
     - 693 cycles, 512 stubs
   * - ``even_regions_offset_high_latency`` (row tolerance 8)
     - 663 cycles, 505 stubs
   * - ``even_regions_offset_high_latency`` (row tolerance 511)
     - 672 cycles, 512 stubs
   * - ``spy_latency``
     - 619 cycles, 504 stubs
   * - ``trigger_full_load_640``, ``trigger_full_load_960``
     - 613 cycles, 504 stubs, while a triggered crossing is sent
   * - ``spy_full_load``
     - 460 cycles, 25 stubs
   * - ``hot_right_column_latency``
     - 417 cycles, 189 stubs
   * - ``edge_columns_latency``
     - 749 cycles, 512 stubs (known failure)
   * - ``edge_columns_overflow_latency``
     - 902 cycles, 472 stubs (known failure)
   * - ``edge_columns_back_to_back``
     - 902 cycles, 472 stubs, and 792 cycles with 512 stubs (known failure)
   * - ``edge_density_random_latency``
     - 887 cycles, 254 stubs (known failure)
   * - ``three_row_edges_latency``
     - 749 cycles, 512 stubs (known failure)
   * - ``edge_columns_idle_close_latency``
     - 749 cycles, 512 stubs (known failure)
   * - ``uneven_regions_latency``
     - 748 cycles, 512 stubs (known failure)
   * - ``slot_deadline_latency``, ``slot_deadline_latency_wide``
     - 677 cycles, 512 stubs, for the real and for the inserted crossing, no stub truncated
   * - ``row_tolerance_latency``
     - 677 cycles, 512 stubs, no idle word inside a frame
   * - ``row_tolerance_sweep``, ``row_tolerance_sweep_region7``, ``row_tolerance_sweep_offsets_m16``
     - 677 cycles, 512 stubs, no idle word inside a frame
   * - ``row_tolerance_sweep_offsets_m9``
     - 667 cycles, 512 stubs, no idle word inside a frame
   * - ``row_tolerance_sweep_offsets_m2``, ``_p5``, ``_p12``
     - 659 cycles, 512 stubs, no idle word inside a frame

Layout
~~~~~~

Layout by units gives, under Results, the row that ``make pnr-unit`` prints for every unit of
``PNR_UNITS``, with its setup and hold slack at both corners, router DRC and antenna violations and the result
of the equivalence proof of its routed netlist.

Gate-level runs
~~~~~~~~~~~~~~~

Every run replays the same recording. A row gives the triplicated registers and copy bits with a flop of
their own, the result of the upset replay and the result of the replay from unknown state.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Netlist
     - Result
   * - Whole design (``make gate-tmr``, ``make gate-seu``, ``make gate-reset``)
     - Not run on the current RTL
   * - ``GATE_UNITS="hsl_front_layer:Layer=0 hsl_front_layer:Layer=1 hsl_boundary_merger
       hsl_crossing_ctrl:TriggerEnable=1 hsl_top_ctrl:NumSeuSources=14 hsl_correlator_lane:Region=0
       hsl_correlator_lane:Region=3 hsl_correlator_lane:Region=7 hsl_trigger hsl_packer_stage
       hsl_correlation_ctrl"``, twelve instances (``make gate-tmr``, ``make gate-seu``, ``make gate-reset``)
     - 446 registers and 43,281 of 43,281 copy bits with a flop of their own, 200 upsets with every output
       word equal to the recording (106 frame words and 3 trailers over 48,757 cycles), and every control
       output known from the release of reset
   * - ``GATE_UNITS`` with the other layout units
     - Not run on the current RTL

Equivalence
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Unit
     - Result
   * - Every unit of ``make equiv-units``
     - Not run on the current RTL
   * - Every layout unit (``make pnr``, ``make pnr-unit``)
     - 27 of 27 routed netlists proved equal (Layout by units, Results)


Not covered
-----------

The following are not checked by the top-level tests:

* ``STATUS.mask_busy`` set, and a refused ``MASK_DATA`` write, at the top level. A mask access is held for at
  most 783 cycles (a window restarted by a late start). A ``STATUS`` read needs a register address of its
  own, so its word is sampled about 39 SCL periods (over 900 cycles at the shortest half period) after the
  access, and a second ``MASK_DATA`` write needs a transfer of its own. ``unit/slow_ctrl`` holds a lane busy
  and sees ``mask_busy`` set and a refused write. ``mask_fetch_refused`` sees a refused fetch at the top.
* Upsets in the lane registers that carry a hit to the auto-mask compare, which are not triplicated.
* The exact set of stubs of a correlation aborted by the next crossing, and which stubs a full stub buffer
  truncates.
* The 20,000-flip upset run in CI. The netlist upset run takes 200 upsets and runs outside CI.
* The cycle in which a register write takes effect, counted from the SCL rise of its last data bit. The
  specification does not give it, so ``watchdog_enable_between`` allows up to 24 cycles and
  ``spy_hist_write_at_start`` requires only that one such delay fits every trial. ``SPY_SELECT`` takes a
  write one cycle later than the other four registers do.
* I2C with the unequal SCL phases that fast mode plus allows (0.26 µs high against 0.5 µs low). The
  specification states standard and fast mode and equal half periods down to 12 cycles, and
  ``i2c_fast_plus`` runs 1 MHz with equal half periods of 48 cycles.
