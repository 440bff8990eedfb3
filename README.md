# Herschel-BIB

Herschel-BIB is a beam-induced-background filter block for a double-layer pixel module of a muon-collider
tracker. It takes 16 hit words per cycle at 96 MHz, clusters both layers, pairs bottom and top clusters into
stubs, filters the stubs through a SECDED-protected acceptance table that you can refresh under traffic, and
sends one framed 32-bit stub stream. It is written in SystemVerilog for the IHP SG13G2 process.

```
 hit buses 2 x 8 ─> intake ─> mask ─> time corr ─> clusterers ─┬─> top store ────┐
 (one word per bus per cycle, never stalled)        16 + merge  │                 ├─> correlator ─> table ─> packer ─> framer ─> 32-bit words
                                                                └─> bottom store ─┘    8 lanes      2 copies  1,024 stubs
 fast commands ─> crossing control (numbers, window, watchdog, resync, swap)  ─> every unit
 I2C ─> slow control (triplicated registers, counters, mask and table access) ─> every unit
```

## Features

- Intake checks of parity, bus range, duplicate pixels (merged), order and a per-bus hit cap, with every
  rejected word counted by cause.
- Programmed pixel mask in SECDED SRAM per bus lane, written only between readout windows.
- Auto-mask of eight entries per bus lane (64 per layer), fed by eight candidate slots per lane that count the
  crossings in which their pixel fired over a programmable `N` against a threshold `T`. A pointer sweeps the bus
  so that busy buses are searched evenly, every auto-masked hit is counted as masked, and a pixel that qualifies
  while its lane's entries are full is counted.
- ToT time-walk and column-group time correction.
- Column-streaming clustering at one hit per cycle per bus. The line buffer is plain storage of label and time
  per row, and merges are recorded in an open-cluster table of 64 entries through which every stored label is
  translated. A flagged one-pixel fallback applies when the table is full. Fragments are merged across the
  seven bus boundaries of each layer through SECDED-protected fragment stores, and the clusters of each bus
  wait in a SECDED body queue of 512 clusters in SRAM.
- Per-region cluster stores with SECDED, double-buffered by crossing, with head and tail bands marked for each
  crossing's own bend window and region offset.
- Eight correlator lanes that search their own and the neighbouring regions through a window of four row bands
  of 32 entries, compare each bottom cluster with every band its row reach covers in one cycle, and keep the
  best two candidates. While the window fills, a lane takes tops from two streams, its neighbour's tail band
  from SRAM and its own region's first 32 clusters from a copy in flops.
- Acceptance table in two copies of active and shadow banks, eight region macros each, with SECDED on every
  lookup, a programmable default decision on a double error, a scrubber, a readback CRC and a swap at a
  requested crossing boundary.
- Stub packer with a 1,024-stub SECDED buffer and per-crossing truncation, and a framer that sends one frame per
  crossing with a trailer of hit and stub accounting, error flags and a CRC-16.
- Raw-hit spy readout of one bus in one crossing of 2^k, sent between stub frames in 16-word segments with
  their own CRC, from a SECDED buffer of two 512-word halves (build option).
- Occupancy histograms with a 16-bit saturating bin per column per layer, counted at full rate and read over
  I2C (build option).
- Triplicated configuration registers, state machines, crossing sequencers, queue pointers, credit counters and
  auto-mask state, a triplicated reset synchronizer, and SEU and SECDED counters.

## Documents

| Document | Content |
|---|---|
| `doc/interface.rst` | Specification of the ports, crossings, data rules, frame, registers and reset |
| `doc/front_end.rst`, `doc/clusterer.rst`, `doc/correlator.rst`, `doc/table_and_frame.rst`, `doc/slow_control.rst` | Design notes of the units |
| `doc/verification.rst` | Test plan and testbench |
| `doc/design_review.rst` | Review findings and the tests that cover them |
| `sw/hsl_regs.h` | Register header for software |
| `tools/README.rst` | The tools that run each step, and their versions |

## Building and testing

You need the tools listed in `tools/README.rst` on the path and `PDK_ROOT` set to the folder that holds the
`ihp-sg13g2` kit. The test command is:

```
make ci
```

It runs these targets side by side, the mutants once the tests have ended, and `.ci/run` installs the
packages it needs and calls it:

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the default build and on the build without options |
| `make elab` | Synthesis lint of both builds: no latch, combinational loop, undriven or multiply driven net |
| `make formal` | SymbiYosys proofs of the SECDED code, the voter, swap at a crossing boundary and packer conservation |
| `make test` | Every unit and top-level test on fixed seeds with assertions on |
| `make mutants` | The deliberate one-line RTL faults of `dv/mutants/mutants.tsv`, each in a copy, against its test |

These targets run on their own, outside the per-landing CI:

| Target | What it runs |
|---|---|
| `make coverage` | Every test in Verilator with line and branch coverage of the RTL against 90% |
| `make seu-full` | The top-level upset test with 20,000 upsets |
| `make sram-flips-full` | The top-level double-flip test over 200 frames |
| `make synth` | Synthesis of the default build and timing at the slow and fast corners before placement, with a table of cells, flops and macros per unit |
| `make synth-unit UNIT=NAME` | Synthesis of one unit alone, with its table of cells, flops and macros |
| `make pnr` | Synthesis, layout with the stock OpenROAD flow at the slow and fast corners, a summary of the routed result and an equivalence proof, for each unit of `PNR_UNITS` in turn |
| `make gate-tmr` | Every copy bit of every triplicated register has a flop of its own in the netlist |
| `make gate-seu`, `make gate-reset` | One recorded top-level case replayed on the netlist with 200 upsets, and from unknown state |
| `make equiv-units` | Equivalence of the netlists of the smaller units with their RTL |

## Measured results

Each figure names the make target that measured it. Figures that are missing were not measured. The figures
of `make synth`, `make gate-tmr`, `make gate-seu`, `make gate-reset`, `make equiv-units` and `make seu-full`
were measured on earlier RTL, before the queue pointers, credit counters, correlator lane settings, store
bounds and cluster scan positions were triplicated, and before the plain line buffer, the SRAM body queues
and the two-stream window fill (see Known issues).

| Target from the requirements | Figure | Measured by |
|---|---|---|
| 4,096 hits per layer per crossing at full bus rate, no hit dropped | Met: at 640-cycle spacing every hit is accounted for in the trailer, both with random pixels and with clusters of two to four pixels, whose frames all match the model exactly | `make test` (`top/full_load`, `top/cluster_rate`) |
| Trailer within 700 cycles of the crossing's last hit with at most 512 stubs passed | Met in every test that checks it, at worst: 610 cycles with 504 stubs passed in regions 0 to 3, 574 cycles with 480 stubs at full rate, 509 cycles under full load, 613 cycles with the spy sampling every crossing, 678 cycles with 256 clusters in every region and 512 stubs at a row tolerance of 511, 610 cycles with a fully hot right-side column and late left-side hits. The specification's budget per stage holds for equal region offsets (see Known issues) | `make test` (`top/latency`, `top/cluster_rate`, `top/full_load`, `top/spy_latency`, `top/even_regions`, `top/even_regions_wide_latency`, `top/hot_right_column_latency`) |
| 20,000 upsets in triplicated flops under traffic, no output difference | Met: 20,000 upsets, 276 frames, no difference from the model, `CNT_SEU` 39,997 (on earlier RTL). In CI, 1,000 upsets with no difference, 1,000 with the auto-mask active, and two upsets in every queue pointer and credit counter (94 registers) with every frame exact | `make seu-full`, `make test` (`top/seu`, `top/automask_seu`, `top/seu_flow_control`) |
| No silent corruption from single or double flips in SRAM words | Single and double errors planted in the mask, cluster store, fragment store, table, stub buffer, body queue and spy buffer SRAMs are corrected or flagged and counted, and every frame matches the model. Single flips in 245 random words of all 127 RAMs under traffic are corrected with every frame exact. Double flips in random words of every kind of SRAM under traffic: every frame is exact or carries the double-error flag of a kind whose flip could reach it, in CI over 10 frames and outside CI over 200 frames with 1,146 flip pairs. Not met for a double error in a top cluster's store word that only a neighbour lane reads (see Known issues) | `make test` (`top/sram_errors`, `top/fragment_store_errors`, `top/table_double`, `top/spy_secded`, `top/store_error_counting`, `top/stub_buffer_error_counting`, `top/sram_single_flips`, `top/sram_double_flips`, `unit/cluster_body_queue`, `unit/cluster_layer`), `make sram-flips-full` |
| Every active table word scrubbed within 32,768 cycles at full lookup load | A sweep takes 4,096 cycles by construction. Four forced single errors were repaired within 4,200 cycles under lookup load, and a single error in a word of every macro was repaired once with a second error planted right after the scrub read | `make test` (`unit/table_lookup`, `top/table_scrub`) |
| Both corners close at 96 MHz | Met after route for the six units laid out so far (table below). The whole design is timed only before placement with ideal clocks, on earlier RTL: worst setup slack +0.939 ns at the slow corner and +4.673 ns at the fast corner. The table, the cluster units, the correlation unit and the top have no routed figure (see Known issues) | `make pnr`, `make synth` |
| Triplication survives synthesis | 446 triplicated registers, 43,527 of 43,527 copy bits with a flop of their own | `make gate-tmr` |
| Netlist upset run | 200 upsets forced into triplicated flops named from the netlist over a recorded three-crossing case, 48,321 cycles, 90 frame words and 3 trailers, no output difference. Run in the project simulator, because Icarus ran out of memory on the netlist | `make gate-seu` |
| Netlist from unknown state | Every control output is known from the release of reset on, and equal to the recording | `make gate-reset` |

Other figures:

| Figure | Value | Measured by |
|---|---|---|
| Clustering throughput | 8.00 hits per cycle per layer under full load | `make test` (`unit/cluster_layer`) |
| Auto-mask detection, `N` 16 and `T` 8 | A hot pixel on a quiet bus is masked from the ninth crossing, one on a bus with 200 other hits per crossing from crossing 59 | `make test` (`top/automask_hot_busy`) |
| Correlator window | At most 28 tops of one band in a bottom's reach with 256 clusters in every region, so no drop below the capacity of 32 | `make test` (`top/even_regions`) |
| Size before placement | 6,582,988 cells, 800,211 flops, 173 SRAM macros, 108.0 mm² (earlier RTL) | `make synth` |
| One clusterer (bus 3, two crossing banks), slow corner | 313,595 cells and 31,310 flops, against the budget of 80,000 and 12,000; 328,931 cells and 31,596 flops before the plain line buffer | unit synthesis of `hsl_clusterer` with `Bus=3` and `NumBanks=2`, which `make synth-unit` cannot yet set |
| One cluster layer | 2,632,060 cells, 267,219 flops, 44 macros; the layer's own logic 50,972 cells and 8,629 flops with the body queues in SRAM, against 195,595 and 44,332 with them in flops | `make synth-unit UNIT=hsl_cluster_layer` |
| Correlation unit | 896,025 cells, 150,799 flops, worst setup slack +3.196 ns at the slow corner before placement | unit synthesis of `hsl_correlation` before `make synth-unit` existed |
| Equivalence of unit netlists | The framer, packer, crossing control, slow control, table and both front layers are proved equal to their RTL | `make equiv-units` |
| Line and branch coverage | 96.6% of lines (803 of 831) and 97.8% of branches (1,125 of 1,150) of the RTL, 20 of the 21 cover properties, over the 69 of 146 tests that ran in Verilator on this round's RTL: every unit test, `top/rejects`, `top/readback_restart`, `top/startup`, `top/time_corr_burst` and `top/hist_reduced` (not a sign-off figure) | `make coverage` in parts (`dv/coverage/run.sh --resume`), merged with `dv/coverage/run.sh --report` |

Units laid out with the stock flow, one config and SDC for all, slack in ns after route as worst and total
negative, each routed netlist proved equal to its RTL (`make pnr`, run unit by unit with `make pnr-unit`):

| Unit | Cells | Flops | Macros | Die mm² | Setup slow | Setup fast | Hold slow | Hold fast | DRC, antenna |
|---|---|---|---|---|---|---|---|---|---|
| `hsl_crossing_ctrl` | 12,839 | 2,391 | 0 | 0.44 | +1.237 / 0 | +4.677 / 0 | +0.244 / 0 | +0.155 / 0 | 0, 0 |
| `hsl_framer` | 16,444 | 2,569 | 0 | 0.51 | +2.096 / 0 | +3.031 / 0 | +0.259 / 0 | +0.202 / 0 | 0, 0 |
| `hsl_packer` | 13,473 | 1,615 | 3 | 0.91 | +0.533 / 0 | +2.368 / 0 | +0.318 / 0 | +0.157 / 0 | 0, 0 |
| `hsl_slow_ctrl` | 14,321 | 2,297 | 0 | 0.47 | +1.509 / 0 | +4.811 / 0 | +0.183 / 0 | +0.187 / 0 | 0, 0 |
| `hsl_front_layer` (layer 0) | 164,721 | 27,737 | 8 | 7.85 | +0.834 / 0 | +2.637 / 0 | +0.344 / 0 | +0.119 / 0 | 0, 0 |
| `hsl_correlator_lane` (region 0) | 110,721 | 14,727 | 0 | 3.29 | +1.301 / 0 | +2.691 / 0 | +0.380 / 0 | +0.166 / 0 | 0, 0 |
| `hsl_table` | not routed (see Known issues) | | | | | | | | |

Latency is counted from the cycle in which the last hit of the crossing is on the pins to the last trailer word,
with `IDLE_CLOSE` set to 8.

## Known issues

| Item | Reason |
|---|---|
| Clusterer area | One clusterer (bus 3, two crossing banks) synthesizes to 313,595 cells and 31,310 flops, against the architecture's budget of 80,000 cells and 12,000 flops, and the design is far over its 2.5 million cells. The line buffer is now plain storage, but the edge-column rows (18,592 flops per clusterer) are still flops relabelled on every merge and scanned by trees. Moving them to row-group SRAM with fragment numbers and equivalence records, with the merge rule that this needs, is the next step. The rest of the clusterer holds about 12,600 flops, the cluster records (4,158) being the largest part. |
| Flop arrays over 4,096 bits | Each clusterer holds its line buffer (256 x 16 bits, plain storage) and its edge rows (2 x 256 x 18 bits per edge column, relabelled) in flops, above the architecture's 4,096-bit limit for flop arrays. The line buffer needs three reads and a write per cycle, which a single-port macro cannot serve. |
| Layout | `make pnr` lays out units, not the whole design. The crossing control, framer, packer, slow control, one front layer and one correlator lane close setup and hold at both corners after route with no DRC or antenna violation, and their routed netlists are proved equal to the RTL. `hsl_table` does not route: with a 40 um macro halo, detailed routing still had 3,101 violations after 18 minutes, from congestion between its 16 long SRAM macros, whose pins sit on one edge. It stays in `PNR_UNITS`, so `make pnr` fails until it routes. The clusterer, the boundary merger, the cluster store, the correlation unit as a whole, front layer 1 and the top were not laid out, so the clusterer path that synthesis's own layout estimate puts 0.58 ns short is unmeasured after route. The gate-level runs were not repeated on routed netlists. |
| Hold before placement | Synthesis of the whole design shows negative hold at SRAM inputs, output ports and short register paths with ideal clocks (on earlier RTL). The units laid out meet hold after the router's repair. |
| Store double error read by a neighbour only | A double error in a top cluster's store word that only the neighbour lane reads drops the stub without `store_double` or `CNT_STORE_DOUBLE`, because the specification counts a top cluster's error only when its own region has a bottom to process. The requirement allows no silent corruption from a double flip. `top/store_double_uncounted` shows it and is listed in `dv/tests/known_failures.txt`. |
| Latency with unequal region offsets | The latency budget in the specification is stated for equal region offsets. With offsets of 15 and -16 side by side, a lane's first comparison starts 122 cycles after the lanes start (`top/even_regions`, crossing 2), more than the budget's window fill. Every crossing of the test stays within 700 cycles. |
| Dense region edges | With every cluster of both layers at the edge of regions 3 and 4 (`top/dense_edge`), 768 and 794 tops are dropped as window overflow and flagged, and the trailers leave 1,247 cycles after the last hit. The plan review accepts this case (R12). |
| Correlator window capacity | A crossing with more than 32 tops of one row band within a bottom cluster's widened reach can drop tops. The specification defines such a crossing from the data alone, and every drop is counted in the trailer and flagged (`top/window_overflow`). The store limit of 256 clusters per region stays as before. |
| Correlation area and margin | The window fill from two streams grew the correlation unit from 794,935 to 896,025 cells (13,312 flops of head copies) and lowered its slack before placement from +4.024 to +3.196 ns. Synthesis's own wire estimate misses by 3.05 ns on the lane-settings path, against 1.52 ns before. |
| Body queue depth | The body queue depth of 512 rests on a measured merge time of about 213 cycles, not a proof. The SRAM path of the queue is exercised by `unit/cluster_body_queue`. At the top level `top/body_queue_backlog` fills the queue only a few entries deep, and the inserted-crossing case of the review (Q2) has no top-level test. In `top/sram_double_flips` and `make sram-flips-full` no flip in a body-queue word was ever read, so `queue_double` is checked only at the cluster layer (`unit/cluster_layer`), not in the trailer. |
| Select before add in the emitter | `hsl_cluster_emitter.sv` selects one of 66 ToT sums and adds to it in one stage, the pattern that was split in the histogram. The add is the only arithmetic in that stage. |
| Spy skips depend on output load | Whether a sampled crossing is skipped depends on when earlier segments leave, so tests check captures plus skips against the sampled crossings. Only a crossing extended by a late start can overflow a capture. |
| Auto-mask bounds | The 100-crossing bound for a hot pixel on a bus with 200 hits per crossing is measured (59 crossings), not proved. `top/automask_clear_free` writes a clear 2 to 7 cycles before a crossing start, where the specification leaves its outcome free, and saw only one of the two allowed outcomes. |
| Coverage | `make coverage` does not pass and is not in CI. On this round's RTL, on a loaded machine, 69 of the 146 tests ran in Verilator: 96.6% of lines and 97.8% of branches over what ran, 20 of 21 cover properties hit (not a sign-off figure). The other 77 top-level tests did not run, because a top-level test took 4 to 32 minutes in the coverage build. Both top-level benches now build in Verilator, the reduced one in 1,623 s. `hsl_table.RepairDropped` can never be hit: every stage of the scrub pipeline is cleared when the active bank changes, so a pending repair always belongs to the active bank. A repair is really dropped one stage earlier, after its word was counted in `CNT_SCRUB_SINGLE`, and the cover property must move there (an RTL change) before the target can pass. |
| Double flips in flagged frames | `top/sram_double_flips` compares every frame that carries no new double-error flag exactly, but in a frame flagged by a fragment-store, cluster-store or table flip it compares only the fields before the stage that was hit, not the stubs. |
| Stub-buffer error counting | `top/stub_buffer_error_counting` uses crossings with one passing stub, because a part-filled buffer word is rewritten and the count with more stubs depends on internal timing. |
| Mask status bits | `STATUS.mask_busy` and `STATUS.mask_refused` are seen set only in `unit/slow_ctrl`. A mask write is held for at most one window, and a `STATUS` read over I2C is sampled about 930 cycles after it begins, so the top level cannot catch them set. |
| Netlist figures of earlier RTL | `make synth`, `make gate-tmr`, `make gate-seu`, `make gate-reset`, `make equiv-units` and `make seu-full` were not rerun on this RTL. Their figures are from a revision before the queue pointers, credit counters, correlator lane settings, store bounds and cluster scan positions were triplicated, before the plain line buffer, the SRAM body queues and the two-stream window fill. Icarus 13 could not compile the 5.8-million-cell netlist within 12 GB, so the gate-level runs use the project simulator. |
| Waived mutants | M13 and M50 are proved equivalent and waived, which uses both waivers that the requirements allow. |

## Layout

| Folder | Content |
|---|---|
| `rtl/` | RTL with the file lists `hsl_default.f` and `hsl_reduced.f` |
| `dv/` | Reference model, generator, testbenches, tests, proofs and mutants |
| `doc/` | Specification and design notes |
| `syn/` | Timing constraints and synthesis settings |
| `sw/` | Register header |
| `tools/` | Bindings of the team's tools |
