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
   * - ``dv/tb/tb_tests.svh``, ``dv/tb/tb_tests_errors.svh``
     - The test cases, selected by ``+test=NAME``. The second file holds the SRAM error, readback, start-up
       and open-cluster table cases.
   * - ``dv/tb/hsl_seu_injector.sv``
     - Upset injector, bound into every ``hsl_tmr_reg``. Each instance registers itself at time zero and, when
       picked, forces one bit of one copy for one cycle.
   * - ``dv/tb/hsl_ram_probe.sv``
     - RAM error injector, bound into every ``hsl_ram_sp``. A request selects RAMs by depth, width and parts of
       the instance path, and flips chosen bits of one word at once, after the next write or read of it, or
       just before the next read. Waiting for an access lets a test hit a word whose address it cannot know,
       such as the first store word of a crossing or a buffer word on its way out. ``+ram_list`` prints
       every RAM with its shape and path.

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

Idle words are accepted anywhere between the header and the last trailer body word, as the specification
allows, and are left out of the CRC. Any other control word inside a frame is an error. The unit test
``frame_checker`` feeds the checker frames with an idle word in each kind of gap, which must pass, and frames
with a control word between stubs, a header in the trailer body, an idle pattern without the control bit and a
stub between frames, which must each be reported.

The model knows the SRAM errors that a test plants. A corrected error must leave every frame unchanged and
is counted. A double error in a mask word unmasks that word for the crossing and sets ``mask_double``, one in a
store word drops that cluster and counts ``store_double``, and one in a stub buffer word drops one to four
stubs of that word, which must appear as truncated with ``stub_buffer_double`` set. Where a full stub buffer
may truncate a crossing, its emitted and truncated counts are left free, but they must add up to the passed
count, the emitted count must not exceed the stub limit's and ``stub_truncated`` must follow the truncated
count.

At the end of most tests the testbench reads the per-layer reject counters and other counters over I2C and
compares them with the model's running totals. The output must be idle during reset and free of unknown values
after it.

Initial state
-------------

In both simulators the design of a top-level test starts from random values drawn from the test's seed:
Verilator with ``+verilator+rand+reset+2``, the simulator through the runner's random start of ``tb.u_dut``.
A test therefore cannot pass on an initial value that the design does not set itself. ``RANDOM_INIT=0`` starts
the design from X in the simulator instead, which is the way to look for an output that stays unknown after
reset.

The RAM model reports a read of a word that was never written, except at the first clock edge. A register
whose asynchronous reset net starts low from a random value sees no falling edge in simulation, so it keeps
its random value until that edge, where silicon would already hold it in reset. Under random initial values
the mask RAMs, the fragment stores and the stub buffer were read at that edge, while ``rst_ni`` was low, and
the check counted this simulation artifact as a design fault.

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
   * - ``init_order``
     - A ``STATUS`` read that starts in the first cycle after reset release is sampled about 920 cycles later
       and must show ``init_done`` clear, because the 1,024 words of a mask RAM cannot be written sooner.
     - Reset and start-up
   * - ``cluster_table_full``
     - 128 one-pixel clusters in one column of a bus on both layers, then on the top layer alone.
       ``table_full_clusters`` in every trailer and ``CNT_CLUSTER_TABLE_FULL``.
     - Open-cluster table
   * - ``cluster_last_column``
     - Clusters that reach the last column of every bus from the column before it, with the largest row in
       either column, a merge in the last column, and the same shapes in the middle of the bus.
     - Close rule of the last column
   * - ``mask_errors``
     - A single error in one mask word of each layer (hits stay masked and a fetch returns the corrected
       word), a second error in each (the word masks nothing and ``mask_double`` is set), then the words
       rewritten. ``CNT_MASK_SINGLE`` and ``CNT_MASK_DOUBLE`` after every crossing.
     - Pixel masking, no silent corruption
   * - ``sram_errors``
     - Single and double errors in the store word of a lone bottom cluster and of a lone top cluster, and in
       stub buffer words on their way out. Frames, ``CNT_STORE_*`` and ``CNT_STUB_BUFFER_*``.
     - Cluster stores, stub packing, no silent corruption
   * - ``table_scrub``
     - A single error in an unused word of every active table macro, and a second error in that word right
       after the scrubber has read it. The repair must leave the word clean, so after further sweeps
       ``CNT_SCRUB_SINGLE`` is 16 and ``CNT_SCRUB_DOUBLE`` 0. Readback CRCs and ``STATUS.readback_single`` and
       ``readback_double`` for an all-zero bank, a loaded bank, a single and a double error. A swap during a
       readback restarts it on the new shadow bank. An uncorrectable active word is counted by the scrubber
       and never written back.
     - Table scrub and readback, requirement corner case
   * - ``stub_buffer_full``
     - Four crossings of 1,016 passing stubs at 640-cycle spacing with ``STUB_LIMIT`` at 1,024, so that the
       buffer fills across crossings. Every trailer balances, and at least one crossing must be truncated by
       the full buffer.
     - Stub packing

The full upset run of 20,000 flips is the ``seu`` test with ``+seu_count=20000``. It runs outside CI (see
``dv/tests/README.rst``).

Results
-------

The top-level suite was run in the simulator on the default and reduced builds with the seeds of the case files.
Every test except those below passed, with every frame equal to the model's. The cases of
``tb_tests_errors.svh`` and ``startup``, ``startup_reduced``, ``reset_mid``, ``window`` and ``random_c_reduced``
were also run from random initial values of the design and passed. The mutants M26, M28, M29, M37 and M40 are
killed by ``mask_errors``, ``init_order``, ``cluster_last_column`` and ``cluster_table_full``. In Verilator,
``init_order``, ``cluster_table_full``, ``table_double`` and ``sram_errors`` passed with the same received-hit
counts, trailers and counter values as in the simulator. The rest of the top-level suite has not been run in Verilator yet.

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
   * - Double error on the word the scrubber corrects (``table_scrub``)
     - each of the 16 words repaired once and clean afterwards (``CNT_SCRUB_SINGLE`` 16, ``CNT_SCRUB_DOUBLE`` 0)
   * - Stub buffer errors (``sram_errors``)
     - a single error in each stub of a word corrected 3 times without a frame change, a double error in
       each stub of a word dropped 2 stubs, counted as truncated
   * - Full stub buffer (``stub_buffer_full``)
     - 2 of 4 crossings of 1,016 passing stubs truncated by the full buffer, every trailer balanced

Under a heavily loaded machine several top-level tests can exceed the runner's default time-out of 600 seconds,
so CI raises it to 1,500 seconds.

Run time
~~~~~~~~

A top-level test compiles in about 2.5 seconds, so its run time is almost all simulated cycles. Bring-up takes
75,288 cycles from reset release to a running block, and about 67,000 of them are the 24 table words written
over I2C at the fastest specified SCL half period of 12 cycles. A test that loads the table therefore spends
most of its time there (75,288 of the 83,942 cycles of ``table_double``). The tests that need no stubs
(``init_order``, ``cluster_table_full``, ``cluster_last_column``, ``mask_errors``) leave the table empty and
take 19,538 to 56,489 cycles, and the SRAM error checks that need stubs share one bring-up per case instead of
one per check. The runner starts the top-level tests first, so that the short unit tests fill the end of the
run.

Not covered
-----------

The following are not checked by the top-level tests:

* Errors in the fragment stores of the boundary mergers, which no test injects.
* ``STATUS.mask_refused``. A second mask write must arrive while the first is held, and at the specified I2C
  rates a single-word transfer takes longer than a window.
* The auto-mask, the spy readout and the occupancy histograms, which are not built.
* The exact set of stubs of a correlation aborted by the next crossing, and which stubs a full stub buffer
  truncates.
* The 20,000-flip upset run in CI, and the synthesized netlist.
