# Herschel-BIB

Herschel-BIB is a beam-induced-background filter block for a double-layer pixel module of a muon-collider
tracker. It takes 16 hit words per cycle at 96 MHz, clusters both layers, pairs bottom and top clusters into
stubs, filters the stubs through a SECDED-protected acceptance table that you can refresh under traffic, and
sends one framed 32-bit stub stream. It is written in SystemVerilog for the IHP SG13G2 process.

```
 hit buses 2 x 8 ─> intake ─> mask ─> time corr ─> clusterers ─┬─> top store ────┐
 (one word per bus per cycle, never stalled)        16 + merge  │                 ├─> correlator ─> table ─> packer ─> framer ─> 32-bit words
                                                                └─> bottom store ─┘    8 lanes      2 copies  1,024 stubs
 hit buses ─> spy capture, trigger rings (16 x 4 crossings) ─> raw segment sender ─> framer (between stub frames)
 fast commands ─> crossing control (numbers, window, watchdog, resync, swap, trigger) ─> every unit
 I2C ─> slow control (triplicated registers, counters, mask and table access) ─> every unit
```

## Features

- Intake checks of parity, bus range, duplicate pixels (merged), order and a per-bus hit cap, with every
  rejected word counted by cause.
- Programmed pixel mask in SECDED SRAM per bus lane, written only between readout windows.
- Auto-mask of eight entries per bus lane (64 per layer), fed by candidate slots that count the crossings in
  which their pixel fired over a programmable `N` against a threshold `T`.
- ToT time-walk and column-group time correction.
- Column-streaming clustering at one hit per cycle per bus, with a 64-entry open-cluster table, both edge
  columns of a bus in SECDED SRAM, merges across the seven bus boundaries of each layer and a 512-cluster
  SECDED body queue per bus.
- Per-region cluster stores with SECDED, double-buffered by crossing.
- Eight correlator lanes that search their own and the neighbouring regions through a window of four row
  bands of 32 entries and keep the best two candidates of every bottom cluster.
- Acceptance table in two copies of active and shadow banks with SECDED on every lookup, a programmable
  default decision on a double error, a scrubber, a readback CRC and a swap at a requested crossing boundary.
- Stub packer with a 1,024-stub SECDED buffer and per-crossing truncation, and a framer that sends one frame
  per crossing with a trailer of hit and stub accounting, error flags and a CRC-16.
- Raw-hit spy readout of one bus in one crossing of 2^k, sent between stub frames in segments with their own
  CRC (build option).
- Occupancy histograms with a 16-bit saturating bin per column per layer, read over I2C (build option).
- Triggered readout buffer: the raw words of the last four crossings of every bus in a SECDED ring per bus, and
  a trigger fast command that sends one earlier crossing in full as raw segments, with at most two crossings
  held and every refused or dropped trigger counted (build option).
- Raw segments of the spy and the trigger buffer share one sender and start only where they cannot delay a
  stub frame.
- Triplicated configuration registers, state machines, crossing sequencers, queue pointers and credit
  counters, a triplicated reset synchronizer, and SEU and SECDED counters.

## Release

The main branch holds release 1.0 of the block with the triggered readout buffer added after it, one
crossing bank per slot in the boundary stores, auto-mask decisions of held hits taken with their own
crossing's settings, a corrected end of edge-column runs, two deadlines per crossing that free its slot
before the crossing four starts later takes it, one correlator window band per top at every row tolerance, and
a stub packer reader that takes the buffer port when its output would run short. The `VERSION` register reads `0x0100` until the next release. `rtl/hsl_default.f` builds it with the
spy readout, the time-walk correction, the histograms and the triggered readout buffer, and
`rtl/hsl_reduced.f` without them. Every figure under Measured results was measured on this RTL unless its row
says otherwise. No test shows a frame that differs from the model's without an error flag, and no test shows a
hang. The block misses two of the specification's targets, the trailer latency with dense boundary columns or
unevenly spread clusters, and the area budget. Known issues lists them with every check that was skipped,
waived or missed.

## Documents

| Document | File | Content |
|---|---|---|
| Herschel-BIB interface specification | `doc/interface.rst` | Ports, crossings, data rules, frame, registers and reset |
| Front end | `doc/front_end.rst` | Design note of crossing control, intake, masking, time correction and histograms |
| Clusterer design note | `doc/clusterer.rst` | Design note of the clusterers and boundary mergers |
| Cluster stores and stub correlator | `doc/correlator.rst` | Design note of the stores and correlator lanes |
| Acceptance table, stub packer and framer | `doc/table_and_frame.rst` | Design note of the table, packer, framer, spy readout, raw segment sender and triggered readout buffer |
| Slow control | `doc/slow_control.rst` | Design note of the I2C target, registers and counters |
| Layout by units | `doc/layout.rst` | Layout units, their budgets and the layout result of every unit |
| Verification plan | `doc/verification.rst` | Test plan, testbench and results |
| Design review | `doc/design_review.rst` | Review findings, their fixes and the tests named for them |
| Herschel-BIB register map | `sw/hsl_regs.h` | Register addresses and fields for software |
| Tool bindings | `tools/README.rst` | The tools that run each step, and their versions |

## Building and testing

You need the tools listed in `tools/README.rst` on the path and `PDK_ROOT` set to the folder that holds the
`ihp-sg13g2` kit. The test command is:

```
make ci
```

It runs these targets side by side and the mutants once the tests have ended. `.ci/run` installs the packages
it needs and calls it.

| Target | What it runs |
|---|---|
| `make coverage-ci` | The tests of `dv/coverage/ci_tests.txt` in Verilator, against 90% of the RTL's lines and branches and every cover property |
| `make formal` | SymbiYosys proofs of the SECDED code, the voter, swap at a crossing boundary and packer conservation |
| `make test` | Every unit and top-level test on fixed seeds with assertions on, then a check that a listed known failure which also fails for an unlisted reason fails (`make test-known-failures`) |
| `make lint` | Verilator `-Wall` and slang on the default build and on the build without options |
| `make elab` | Synthesis lint of both builds: no latch, combinational loop, undriven or multiply driven net |
| `make mutants` | The one-line RTL faults of `dv/mutants/mutants.tsv`, each in a copy, against its test |

`.ci/run` in a fresh clone on an eight-core machine took 52 minutes with these step times: coverage 2,992 s,
tests 925 s and mutants 282 s after them, proofs 1,251 s, lint 383 s and synthesis lint 7 s. The longest
chain of CI is the coverage step, which misses the requirements' aim of half an hour. The proofs start longest
first, every step runs its own jobs, and the tests start in the order of their recorded run times.

These targets run on their own, outside CI:

| Target | What it runs |
|---|---|
| `make coverage` | Every test of both builds in Verilator with line and branch coverage of the RTL against 90% |
| `make seu-full` | The top-level upset test with 20,000 upsets |
| `make sram-flips-full` | The top-level double-flip test over 200 frames |
| `make synth` | Synthesis of the default build and timing at the slow and fast corners before placement |
| `make synth-unit UNIT=NAME` | Synthesis of one unit alone, with its table of cells, flops and macros |
| `make pnr` | Synthesis, layout at the slow and fast corners and an equivalence proof of the routed netlist, for each unit of `PNR_UNITS` |
| `make pnr-unit PNR_UNIT=UNIT[:NAME=VALUE]` | The same for one unit, with one parameter of its instance in the top |
| `make gate-tmr` | Every copy bit of every triplicated register has a flop of its own in the netlist |
| `make gate-seu`, `make gate-reset` | One recorded top-level case replayed on the netlist with 200 upsets, and from unknown state |
| `make equiv-units` | Equivalence of the netlists of the smaller units with their RTL |

`make gate-seu` and `make gate-reset` take the netlist of `make synth`, or with `GATE_UNITS="UNIT[:NAME=VALUE]..."`
the routed netlists of the named units in place of their RTL. The design is too large for the layout flow on
one machine, so `make pnr` lays it out unit by unit from one configuration and one SDC (`syn/pnr/`,
`syn/hsl_unit.sdc`), and every module that holds logic lies in one of its units (see Units in Layout by units).

## Measured results

Every figure was measured on the current RTL unless its row says otherwise. Latency is counted from the cycle
in which the last hit of the crossing is on the pins to the last trailer word, with `IDLE_CLOSE` set to 8. The
layout result of every unit is in Layout by units under Results, and the results by test in the Verification
plan under Results.

| Target | Figure | Make target |
|---|---|---|
| 4,096 hits per layer per crossing at full bus rate, no hit dropped | Met: in full-rate crossings at 640-cycle spacing every frame equals the model's, so every hit is accounted for in the trailer | `make test` (`top/full_load`, `top/cluster_rate`) |
| Trailer within 700 cycles of the last hit with at most 512 stubs passed | Not met with dense boundary columns or unevenly spread clusters: 749 cycles in `top/edge_columns_latency` (a full column of fragments on both sides of every boundary, 512 stubs), 902 in `top/edge_columns_overflow_latency` (overflowing one-row edge fragments, 472 stubs), 902 in `top/edge_columns_back_to_back` (472 stubs in back-to-back crossings of that kind) and 887 in `top/edge_density_random_latency` (random edge density, 254 stubs). 749 cycles with 512 stubs also in `top/three_row_edges_latency` and `top/edge_columns_idle_close_latency`, and 748 in `top/uneven_regions_latency` (clusters spread unevenly over the regions). `top/dense_edge`, with every cluster at one region edge, also misses 700 cycles. Met in every other latency test, at worst 693 cycles in `top/even_regions_offset_low_latency` (512 stubs, `REGION_OFFSET` -16 in every region), 685 in `top/even_regions_wide_latency` (512 stubs, row tolerance 511), 677 in the row tolerance sweeps (512 stubs of an even grid with half its tops on band edges, every row tolerance from 1 to 8 at every common region offset from -16 to 15, no idle word inside any frame) and in `top/slot_deadline_latency` (two 512-stub crossings, the second an inserted one followed by paired starts), 620 in `top/latency` (504 stubs), 619 in `top/spy_latency` (the spy sampling every crossing), 613 in `top/trigger_full_load_640` (504 stubs while a triggered crossing is sent), 575 in `top/cluster_rate` (480 stubs at full rate) and 445 in `top/full_load` | `make test` (`top/edge_columns_latency`, `top/edge_columns_overflow_latency`, `top/edge_columns_back_to_back`, `top/edge_density_random_latency`, `top/three_row_edges_latency`, `top/edge_columns_idle_close_latency`, `top/uneven_regions_latency`, `top/even_regions_offset_low_latency`, `top/even_regions_wide_latency`, `top/spy_latency`, `top/trigger_full_load_640`, `top/latency`, `top/cluster_rate`, `top/full_load`, `top/dense_edge`, `top/row_tolerance_sweep*`, `top/row_tolerance_latency`, `top/slot_deadline_latency`) |
| 20,000 upsets in triplicated flops under traffic, no output difference | Not run on the current RTL. In CI, `top/seu`, `top/seu_every_register` and `top/automask_seu` flip copies of triplicated registers drawn from all of them, the trigger buffer's among them, with every frame equal to the model's | `make seu-full`, `make test` |
| No silent corruption from single or double flips in SRAM words | Met in the runs made: `top/sram_single_flips` corrects every single flip with every frame exact, `top/sram_double_flips` finds no silent corruption from the double flips of ten crossings, and `top/trigger_ring_errors` and `unit/trigger_readout` correct, count and flag the errors planted in trigger ring words. The 200-crossing run was not made on the current RTL | `make test`, `make sram-flips-full` |
| Every active table word scrubbed within 32,768 cycles at full lookup load | Met: one slot in 16 of each 256-word macro gives a sweep of 4,096 cycles by construction, and four single errors planted under lookup load were repaired within 4,200 cycles | `make test` (`unit/table_lookup`, `top/table_scrub`) |
| Both corners close at 96 MHz | Met by every layout unit: after route all 27 layout units meet both corners, at worst +0.059 ns setup (`hsl_spy`) and +0.051 ns hold (`hsl_table_lane`), both at the slow corner, with no DRC or antenna violation. The whole design is timed only before placement, with ideal clocks: worst setup slack +0.704 ns at the slow corner and +4.667 ns at the fast corner (see Known issues) | `make pnr`, `make pnr-unit`, `make synth` |
| Area within the specification's budget (2.5 million cells, 80,000 cells and 12,000 flops per clusterer) | Not met: one inner clusterer has 287,430 cells and 31,312 flops after route. Synthesis of the whole design gives 5,064,292 cells, 790,748 flops and 263 SRAM macros before placement, against 2.5 million cells, of which the 16 clusterers hold 3,324,944 cells and 464,558 flops. The triggered readout buffer has 97,501 cells, 15,110 flops and 16 macros after route, and the raw segment sender 2,310 cells | `make pnr`, `make pnr-unit`, `make synth` |
| Triplication survives synthesis | Met in the routed netlists of both front layers, the boundary merger, the crossing and top controls, the correlation control, three correlator lanes, the triggered readout buffer and the stub packer, which replace their RTL in twelve instances: 43,281 of 43,281 copy bits of 446 registers with a flop of their own. The whole synthesized netlist of the current RTL was not checked | `make gate-tmr` with `GATE_UNITS` |
| Netlist upset run, no output difference | Met with the same twelve routed instances in place of their RTL: 200 upsets in their triplicated flops, every output word equal to the recording. The whole synthesized netlist was not run on the current RTL | `make gate-seu` with `GATE_UNITS` |
| Netlist from unknown state, every control output known after reset | Met with the same twelve routed instances, started from X with the rest of the design. The whole synthesized netlist was not run on the current RTL | `make gate-reset` with `GATE_UNITS` |
| Routed netlists equal to the RTL | Met: all 27 layout units proved equal, with every X of the RTL matched by any value. `make equiv-units` was not rerun on the current RTL | `make pnr`, `make pnr-unit` |
| 90% of lines and branches, every cover property hit | Met by the CI selection: 97.2% of lines (943 of 970) and 98.6% of branches (1,353 of 1,372), 31 of 31 cover properties hit. `make coverage` over every test was not run on the current RTL | `make coverage-ci` |
| Hot pixel auto-masked, `N` 16 and `T` 8 | Masked from crossing 8 on a quiet bus and from crossing 58 on a bus with 200 other hits per crossing, counting from crossing 0 | `make test` (`top/automask_hot_busy`) |
| Clustering throughput | 8.00 hits per cycle per layer under full load (24,576 hits in 3,072 cycles) | `make test` (`unit/cluster_layer`) |
| Trigger rate beside 504-stub frames at full load | 2 trigger segments in every 640-cycle spacing and 14 in every 960-cycle spacing, as the specification gives, with every stub frame within 614 cycles, so a full-load crossing takes 256 spacings at 640 cycles | `make test` (`top/trigger_full_load_640`, `top/trigger_full_load_960`) |
| Correlator window occupancy with 256 clusters in every region | At most 25 tops of one band in a bottom's reach, against 32 entries, so nothing is dropped | `make test` (`top/even_regions`) |

## Known issues

- The trailer misses 700 cycles when boundary columns are dense. `top/edge_columns_latency` takes 749 cycles
  with a full column of four-row fragments on both sides of every boundary and 512 stubs passed, because the
  last bus's 64 first-column fragments close only at the crossing end and pass the flush, the merge and one
  store region one per cycle. `top/edge_columns_overflow_latency` (902 cycles), `top/edge_columns_back_to_back`
  (902) and `top/edge_density_random_latency` (887) fail for the same reason and are listed known failures.
  Meeting 700 needs about four clusters per cycle from the flush into the store, which is not built.
- `top/three_row_edges_latency` (three-row fragments in both edge columns of every boundary, every bus ending
  in the window's last cycle) and `top/edge_columns_idle_close_latency` (two full-edge crossings 640 cycles apart
  with `IDLE_CLOSE` 8) also take 749 cycles with 512 stubs and are listed known failures.
- The design misses the specification's area budget. Synthesis of the whole design gives 5,064,292 cells
  before placement against 2.5 million, and one inner clusterer has 287,430 cells and 31,312 flops after route
  against 80,000 and 12,000, because the
  clusterer's records, line buffer and edge link arrays stay in flops for their several reads and writes per
  cycle.
- The whole design is laid out only unit by unit: no top-level floorplan places the routed units and times the
  wires between them. Before placement `make synth` shows negative hold at SRAM inputs, output ports and short
  register paths (worst -1.009 ns at the slow corner), which the router's repair of each unit removes.
- Mutants M13, M50, M61, M78 and M81 survive their tests and have proofs of equivalence that run outside CI
  (`dv/mutants/eqy/prove.sh`). On the current RTL the proofs of M13, M50 and M61 passed, the proof of M78 had not
  ended after an hour and is undecided, and the proof of M81 was not run. The proof of M61 covers the synthesized logic only. The proof of M81 assumes
  three properties of the correlation sequencer's inputs, which `dv/tb/hsl_end_record_check.sv` asserts in
  every top-level test but which are not proved for the design.
- The netlist upset run uses the project simulator, not Icarus Verilog as specified: Icarus 13 was killed
  for lack of memory while it compiled the whole synthesized netlist (`GATE_SIMULATOR=icarus make gate-seu`).
- Crossings with every cluster at one region edge (`top/dense_edge`) drop tops as window overflow and miss
  700 cycles: the latency budget holds for the generator's full-load mix, and each drop is counted and flagged.
- The latency budget holds only when clusters are spread evenly over the regions. `top/uneven_regions_latency`
  takes 748 cycles with 512 stubs although no store region fills and no window drops a top: region 2 holds 201
  isolated top clusters in three columns and region 3 a bottom and a top in each of its 64 columns, and every
  bottom passes two stubs. It is a listed known failure.
- In these three tests a 512-stub frame takes 529 cycles from its header to its last trailer word, at one word
  per cycle, and its header leaves 220 cycles after the last hit. To meet 700 cycles with 512 stubs, the header
  must leave within 171 cycles.
- The latency budget is stated for equal region offsets: with offsets of 15 and -16 side by side, a lane
  starts comparing late, though every crossing of `top/even_regions` stays within 700 cycles.
- The body queue depth of 512 rests on the longest merge found, not on a proof.
- `STATUS.mask_busy` and a refused `MASK_DATA` write are seen only in `unit/slow_ctrl`, because a `STATUS` read
  or a second `MASK_DATA` write over I2C comes later than a held mask write is applied. A refused fetch is seen
  at the top (`top/mask_fetch_refused`).
- `top/sram_double_flips` checks a frame flagged by a fragment-store, cluster-store or table flip only up to
  the stage that was hit. Its random flips seldom land in a body-queue word while the word waits in the queue,
  so double errors in body-queue words are shown by `top/body_queue_errors`, which plants them in waiting words.
- `top/sram_double_flips` and `make sram-flips-full` flip no word of the trigger rings, because they send no
  trigger. Single and double errors in ring words are shown only by `top/trigger_ring_errors` and
  `unit/trigger_readout`, which plant them in the words of a triggered crossing.
- The trigger model sees a crossing released only when its last word leaves the output, a few cycles after
  the design releases the slot, so the testbench cannot know the outcome of a start or trigger within 12 cycles
  of a release. The trigger tests keep them apart, and the model fails a test that comes that close.
  `unit/trigger_readout` checks releases closer to a start, but never in the cycle of a trigger or resync.
- A crossing is stopped 555 cycles after the start two crossings later, and its frame is cut 579 cycles after
  it, so that no crossing still uses its slot when the crossing four starts later takes it (Readout window in
  the specification). No crossing within the latency budget is stopped or cut, but when real starts each
  follow the guard interval of an inserted start and `STUB_LIMIT` is above 512, crossings lose stubs, counted
  as truncated and flagged: in `top/paired_starts_whole_frames` three 1,024-stub crossings keep 1,019, 606 and
  606 of their stubs.
- A crossing whose first stub lands at place 1 or 3 of a stub buffer word sends 1 to 3 idle words more than a
  packer of fixed latency near the start of its frame (`unit/packer_rate`, a listed known failure). Every
  crossing after a 512-stub frame starts at place 0, so the latency tests are not affected, but a frame that
  follows a crossing whose stub count is not a multiple of four can spend up to three cycles more than the
  framer stage of the latency budget.
- Mutant M124, on the stub packer's buffer port rule, survives `unit/packer_rate` and is waived: it moves the
  cycle of a buffer fetch but changes no output cycle of that test.
- The deadlines do not bound the clusterers. A crossing stopped at its correlation deadline still waits for both
  layers to finish clustering it before its end record leaves. The layers finish every crossing of the tests
  long before its deadline, but the RTL does not enforce it, so a crossing whose boundary merge ran past its
  correlation deadline would hold its slot late.
- After an inserted start, a real start in any cycle after the guard interval opens a crossing that takes the
  cluster-store buffer of the crossing two starts before it. If that crossing is still being correlated, its
  correlation is aborted, counted in `bottoms_unprocessed` and flagged `correlation_aborted`, as the
  specification gives. In `top/inserted_start_boundary_banks` the crossing before the inserted start passes
  none of its 128 stubs for this reason.
- In the Verilator runs of `make coverage` and `make coverage-ci`, a design assertion that fails in a test which
  still prints `TEST PASSED` does not fail that test, because such a run goes on past a failed check and ends
  with exit status 0 (seen in a small probe, not in a project test). `make test` fails such a test.
- The random double flips, the 20,000-upset run and the gate-level upset and reset runs of the whole
  synthesized netlist were not run on the current RTL (see the rows of Measured results).
- Some cases have no test: those listed under Not covered in the Verification plan. Among them are I2C with
  the unequal SCL phases of fast mode plus, which the specification does not state (`top/i2c_fast_plus` runs
  1 MHz with equal phases), and the exact cycle in which a register write takes effect, which the
  specification does not give.

## Layout

| Folder | Content |
|---|---|
| `rtl/` | RTL with the file lists `hsl_default.f` and `hsl_reduced.f` |
| `dv/` | Reference model, generator, testbenches, tests, proofs and mutants |
| `doc/` | Specification and design notes |
| `syn/` | Timing constraints, synthesis settings and layout settings |
| `sw/` | Register header |
| `tools/` | Bindings of the team's tools |
