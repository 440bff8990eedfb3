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
   * - ``dv/model/hsl_model_spy.c``
     - Spy readout. It decides at each crossing start whether the crossing is sampled, copies the words of the
       spied bus inside the window, and builds the expected segments with their CRC. It parses the spy segments
       of the output stream and decides from their arrival whether a sampled crossing was captured or skipped.
   * - ``dv/model/hsl_model_hist.c``
     - Occupancy histograms. Each crossing counted at its start adds the columns of the words that the intake
       accepted, and ``HIST_DATA`` reads return the bin at the mirrored ``HIST_ADDR``.
   * - ``dv/model/hsl_model_secded.c``
     - An extended Hamming SECDED encoder and decoder of its own, with a self-test of every single and double
       error at the data widths in use.
   * - ``dv/model/hsl_gen.c``
     - Crossing generator on a seed: in-time signal pairs with a bend of at most one pixel, out-of-time pairs,
       steep pairs, wide clusters, uniform noise, and a fill to a given number of hits per bus. It also makes
       the acceptance table, which accepts small even bends in the central time bin with a quality that
       depends on the entry, so a wrong entry index shows up in the stub words.
   * - ``dv/tb/tb.sv``
     - Testbench ``tb``: clock, reset, the design, the hit and fast-command drivers, the I2C controller with an
       open-drain SDA and pull-up, the output monitor and a cycle watchdog.
   * - ``dv/tb/tb_tests.svh``, ``dv/tb/tb_tests_spy.svh``
     - The test cases, selected by ``+test=NAME``. The second file holds the spy and histogram cases.
   * - ``dv/tb/hsl_seu_injector.sv``
     - Upset injector, bound into every ``hsl_tmr_reg``. Each instance registers itself at time zero and, when
       picked, forces one bit of one copy for one cycle.
   * - ``dv/tb/hsl_ram_probe.sv``
     - RAM error injector, bound into every ``hsl_ram_sp``. On request it flips chosen bits of one word in
       every RAM of a given depth and width. Only the acceptance table uses 256 x 72 RAMs, so the test needs
       no instance path.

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

Where a capacity limit of the specification was reached (a store region over 256 clusters, more than 32 tops
in one reach) the model cannot know which clusters the design kept. The model marks such a crossing, and the
check then requires that the emitted stubs are a subset of the model's passed set, with the counts related as
above, and leaves ``store_region_full``, ``window_dropped``, the stub counts, ``table_double`` and their flags
free. When stubs are truncated, the emitted stubs must be a subset of the passed set. A frame whose trailer
reports ``bottoms_unprocessed`` (correlation aborted by the next crossing) is checked the same way, because
which bottom clusters were reached depends on timing. The number of such frames is printed.

When stubs differ, the checker prints the stub fields and the model's clusters of both layers around it.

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

Idle words between the header and the trailer header are accepted and left out of the CRC. The specification
does not yet say whether the framer may insert them there.

At the end of most tests the testbench reads the per-layer reject counters and other counters over I2C and
compares them with the model's running totals. The output must be idle during reset and free of unknown values
after it.

Tests
-----

Each test is a file in ``dv/tests/cases`` with a fixed seed. ``R`` numbers refer to the findings of the design
review.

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
   * - ``rejects``
     - Parity, range, duplicate, order and hit-cap rejects on crafted words, a duplicate after the cap, then a
       random crossing with a cap of 10. Trailer counts and ``CNT_REJ_*``.
     - Hit intake
   * - ``duplicate``
     - Repeated pixels merge with the earlier ToA and the larger ToT, which changes the Δt bin of the stub and
       the time-walk entry used. A repeat after an order reject and a non-adjacent repeat.
     - R10
   * - ``mask_traffic``
     - Mask writes that complete inside a window apply from the next crossing. Mask fetch and readback.
     - R9, pixel masking
   * - ``window``
     - Window length, idle close after a gap, a late first hit that must not close the window, window length
       zero taken as one, stray hits while no window is open.
     - Readout window, R7
   * - ``resync_hot``
     - Resync in the middle of a fully hot column, crossing counter cleared, hot boundary columns with
       alternating times (open-cluster table overflow).
     - R2, requirement corner case
   * - ``id_mismatch``
     - A start with a wrong id, and a start with one flipped bit that must start nothing.
     - R5
   * - ``fcmd_invalid``
     - Every single-bit corruption of every valid command, undefined types, non-zero payloads, a corrupted
       resync inside a window, a calibration pulse.
     - Fast commands
   * - ``watchdog``
     - Inserted start after period plus tolerance, real starts one and five cycles after an inserted one
       (late), counters.
     - R5
   * - ``watchdog_edge``
     - Real start at period plus tolerance and at period plus tolerance plus one, where the real start wins.
     - R5
   * - ``resync_silence``
     - Resync followed by 5,000 cycles of silence and stray hits with the watchdog enabled: no crossing is
       inserted, the next crossing is numbered 0.
     - R5
   * - ``config_change``
     - Correlator, window, cap, offset, time-walk, time-bin and stub-limit registers written during traffic in
       bursts. Each write counts from the next crossing start.
     - R9
   * - ``random_a``, ``random_b``, ``random_c_reduced``
     - Random mixes and spacings, default and reduced build.
     - All units
   * - ``full_load``
     - 512 hits on every bus at full rate at 640-cycle spacing. The accounting must equal what was sent.
     - Throughput target
   * - ``latency``
     - Two crossings with 504 passing stubs, all in regions 0 to 3, each bottom with a second candidate that
       the table rejects and regions 1 and 2 holding exactly 256 top clusters, then signal-rich random
       crossings, with ``IDLE_CLOSE`` set to 8. The latency from the last hit to the last trailer word must not
       exceed 700 cycles.
     - Latency target, R3, R7
   * - ``swap_mid``
     - A swap requested mid-crossing applies from the next start, a second request is ignored and counted, a
       shadow write while a swap is pending is refused and flagged.
     - Table refresh, no crossing in two banks
   * - ``reset_mid``
     - Reset asserted asynchronously in mid-crossing while hits arrive, an I2C read in the first cycle after
       release, then a full restart.
     - Reset under traffic
   * - ``table_double``
     - A double error planted in one word of every table macro, with ``DEFAULT_DECISION`` set to accept with
       quality 5, then signal-rich crossings. Stubs of that word carry the default decision and
       ``table_double`` and ``CNT_TABLE_DOUBLE`` count every lookup. A single error planted in another word must
       be corrected at lookup or by the scrubber without changing any frame.
     - Table SECDED
   * - ``seu``
     - 1,000 upsets in random copies of random triplicated registers under traffic. Every frame must match the
       model, and ``CNT_SEU`` must have counted.
     - Upset target, CI size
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
   * - ``spy_truncate``
     - An inserted crossing whose window a late start extends to 542 words on the spied bus. 512 words are
       sent, ``dropped`` is 30 and ``truncated`` is set in every segment, and the segments carry the number
       that the late start gave, although sampling used the inserted number.
     - Spy truncation
   * - ``spy_secded``
     - Errors planted in words 0 to 99 of both spy buffer halves after the first capture has been written and
       before it is sent: single errors in 98 words and double errors in two. The segments carry the corrected
       words, exactly one segment has ``double_error`` set, and ``CNT_SPY_SINGLE`` and ``CNT_SPY_DOUBLE`` count
       98 and 2.
     - Spy buffer SECDED
   * - ``spy_reduced``, ``hist_reduced``
     - Reduced build: the spy and histogram registers and counters read zero after writes, and no spy segment
       is sent.
     - Build options
   * - ``hist_bins``
     - Random crossings, a crossing while frozen, a full-load crossing and a masked pixel, then every one of the
       1,024 bins read over I2C. A read across the address wrap, clear, and a limit of two counted crossings of
       three with ``HIST_STATUS.done``.
     - Occupancy histograms
   * - ``hist_saturation``
     - 257 crossings with three fully hot columns, so their bins saturate at 65,535, then clear.
     - Histogram saturation

The full upset run of 20,000 flips is the ``seu`` test with ``+seu_count=20000``. It runs outside CI (see
``dv/tests/README.rst``).

Results
-------

The top-level suite was run in the simulator on the default and reduced builds with the seeds of the case files.
Every test except those below passed, with every frame equal to the model's.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Measurement
     - Result
   * - Latency, 504 passing stubs in regions 0 to 3 (``latency``)
     - 676 cycles from the last hit to the last trailer word, both crossings
   * - Latency, signal-rich random crossings (``latency``)
     - 259 to 276 cycles with 151 to 165 stubs
   * - Full load, 4,096 hits per layer at 640-cycle spacing (``full_load``)
     - every hit accounted for, no correlation aborted, 650 to 652 cycles from the last hit to the last trailer
       word
   * - Upsets, 1,000 under traffic (``seu``)
     - no frame difference, 337 triplicated registers reached
   * - Upsets, 20,000 under traffic (``make seu-full``)
     - 276 frames, no frame difference, ``CNT_SEU`` 39,995
   * - Latency with the spy sampling every crossing, a 512-word capture followed by 504 passing stubs
       (``spy_latency``)
     - 683 cycles from the last hit to the last trailer word, one of five sampled crossings skipped
   * - Full load with the spy sampling every crossing (``spy_full_load``)
     - 647 to 649 cycles from the last hit to the last trailer word, two of four sampled crossings skipped, 64
       segments
   * - Every histogram bin after six counted crossings, one at full load (``hist_bins``)
     - all 1,024 bins equal to the model's, 663,948 cycles simulated, most of them in I2C reads
   * - Histogram saturation (``hist_saturation``)
     - the three hot columns read 65,535 after 257 crossings, and after a clear the bins hold only the hits of
       the next crossing

``spy_secded`` fails. ``CNT_SPY_SINGLE`` reads 59 after 98 words with a planted single error were read and sent,
whichever bit was flipped, although every segment carried the corrected words and ``CNT_SPY_DOUBLE`` read 2.

Under a heavily loaded machine several top-level tests can exceed the runner's default time-out of 600 seconds,
so CI raises it to 1,500 seconds. Reading all 1,024 histogram bins over I2C takes about 450,000 cycles, and
``hist_bins`` took 1,968 seconds on such a machine and 535 seconds on a lightly loaded one.

Not covered
-----------

The following are not checked by the top-level tests:

* Single and double errors in the mask, store and stub buffer SRAMs at the top level, and a double error on
  the word the scrubber is correcting. The unit tests of the front end, the table and the packer cover them.
* ``STATUS.mask_refused``. A second mask write must arrive while the first is held, and at the specified I2C
  rates a single-word transfer takes longer than a window.
* The auto-mask, which is not built. The scrubber and the readback CRC are tested only in the table's unit test.
* A histogram clear during a counted crossing, and a histogram read while a crossing is being counted.
* Writes of the spy and histogram registers within three cycles after a crossing-start command, where the order
  is free.
* The exact set of stubs of a correlation aborted by the next crossing, and truncation by a full stub buffer
  across crossings.
* The 20,000-flip upset run in CI, and the synthesized netlist.
