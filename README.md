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
- Column-streaming clustering at one hit per cycle per bus, with an open-cluster table of 64 entries, a flagged
  one-pixel fallback when it is full, and a merge of fragments across the seven bus boundaries of each layer
  through SECDED-protected fragment stores.
- Per-region cluster stores with SECDED, double-buffered by crossing, with head and tail bands marked for each
  crossing's own bend window and region offset.
- Eight correlator lanes that search their own and the neighbouring regions through a window of four row bands
  of 32 entries, compare each bottom cluster with every band its row reach covers in one cycle, and keep the
  best two candidates.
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
| `make synth` | Synthesis of the default build and timing at the slow and fast corners before placement |
| `make gate-tmr` | Every copy bit of every triplicated register has a flop of its own in the netlist |
| `make gate-seu`, `make gate-reset` | One recorded top-level case replayed on the netlist with 200 upsets, and from unknown state |
| `make equiv-units` | Equivalence of the netlists of the smaller units with their RTL |

## Measured results

Each figure names the make target that measured it. Figures that are missing were not measured. The figures
of `make synth`, `make gate-tmr`, `make gate-seu`, `make gate-reset`, `make equiv-units` and `make seu-full`
were measured on earlier RTL, before the queue pointers, credit counters, correlator lane settings, store
bounds and cluster scan positions were triplicated (see Known issues).

| Target from the requirements | Figure | Measured by |
|---|---|---|
| 4,096 hits per layer per crossing at full bus rate, no hit dropped | Met: at 640-cycle spacing every hit is accounted for in the trailer, both with random pixels and with clusters of two to four pixels, whose frames all match the model exactly | `make test` (`top/full_load`, `top/cluster_rate`) |
| Trailer within 700 cycles of the crossing's last hit with at most 512 stubs passed | Met at a row tolerance of 8: 617 cycles with 504 stubs passed in regions 0 to 3, 578 cycles with 480 stubs at full rate, 518 to 532 cycles under full load, 636 cycles with the spy sampling every crossing, 693 cycles with 256 clusters in every region. Missed at a row tolerance of 511 with 256 clusters in every region: 710 cycles with 512 stubs (see Known issues) | `make test` (`top/latency`, `top/cluster_rate`, `top/full_load`, `top/spy_latency`, `top/even_regions`, `top/even_regions_wide_latency`) |
| 20,000 upsets in triplicated flops under traffic, no output difference | Met: 20,000 upsets, 276 frames, no difference from the model, `CNT_SEU` 39,997 (on earlier RTL). In CI, 1,000 upsets with no difference, 1,000 with the auto-mask active, and two upsets in every queue pointer and credit counter (94 registers) with every frame exact | `make seu-full`, `make test` (`top/seu`, `top/automask_seu`, `top/seu_flow_control`) |
| No silent corruption from single or double flips in SRAM words | Single and double errors planted in the mask, cluster store, fragment store, table, stub buffer and spy buffer SRAMs are corrected or flagged and counted, and every frame matches the model. Single flips in 244 random words of all 111 RAMs under traffic are corrected with every frame exact | `make test` (`top/sram_errors`, `top/fragment_store_errors`, `top/table_double`, `top/spy_secded`, `top/store_error_counting`, `top/stub_buffer_error_counting`, `top/sram_single_flips`) |
| Every active table word scrubbed within 32,768 cycles at full lookup load | A sweep takes 4,096 cycles by construction. Four forced single errors were repaired within 4,200 cycles under lookup load, and a single error in a word of every macro was repaired once with a second error planted right after the scrub read | `make test` (`unit/table_lookup`, `top/table_scrub`) |
| Both corners close at 96 MHz | Setup met before placement with ideal clocks: worst slack +0.939 ns at the slow corner (spy sender, every other unit +2.0 ns or better) and +4.673 ns at the fast corner. Hold is left to layout (see Known issues) | `make synth` |
| Triplication survives synthesis | 446 triplicated registers, 43,527 of 43,527 copy bits with a flop of their own | `make gate-tmr` |
| Netlist upset run | 200 upsets forced into triplicated flops named from the netlist over a recorded three-crossing case, 48,321 cycles, 90 frame words and 3 trailers, no output difference. Run in the project simulator, because Icarus ran out of memory on the netlist | `make gate-seu` |
| Netlist from unknown state | Every control output is known from the release of reset on, and equal to the recording | `make gate-reset` |

Other figures:

| Figure | Value | Measured by |
|---|---|---|
| Clustering throughput | 8.00 hits per cycle per layer under full load | `make test` (`unit/cluster_layer`) |
| Auto-mask detection, `N` 16 and `T` 8 | A hot pixel on a quiet bus is masked from the ninth crossing, one on a bus with 200 other hits per crossing from crossing 59 | `make test` (`top/automask_hot_busy`) |
| Correlator window | At most 28 tops of one band in a bottom's reach with 256 clusters in every region, so no drop below the capacity of 32 | `make test` (`top/even_regions`) |
| Size before placement | 6,582,988 cells, 800,211 flops, 173 SRAM macros, 108.0 mm² | `make synth` |
| Equivalence of unit netlists | The framer, packer, crossing control, slow control, table and both front layers are proved equal to their RTL | `make equiv-units` |
| Line and branch coverage | 96.3% of lines and 97.7% of branches of the RTL, 16 of the 18 cover properties, over every unit test and 19 of the 58 top-level tests of the default build (not a sign-off figure) | `dv/run_tests.sh --verilator` with `COVERAGE=1` and the report of `make coverage` (not a full `make coverage`) |

Latency is counted from the cycle in which the last hit of the crossing is on the pins to the last trailer word,
with `IDLE_CLOSE` set to 8.

## Known issues

| Item | Reason |
|---|---|
| Latency at a row tolerance of 511 | With 256 clusters in every region the trailer leaves 710 cycles after the last hit with 512 stubs passed, against the 700 of the specification. After the first candidate, the 512 stub words keep the output busy. About 100 cycles go to reading the neighbour's tail band and the tops within the first bottom cluster's reach, one top per cycle, and closing the gap would need a second top stream per lane. `top/even_regions_wide_latency` checks the target and is listed in `dv/tests/known_failures.txt`. |
| Setup margin after layout | Synthesis's own estimate of the layout (wires, clock tree, port buffers) misses the 10.42 ns clock by 0.58 ns, on the clusterer's path from the label stage to the group record (`hsl_clusterer.sv`), where the timer with ideal clocks and no wires finds at least +2.7 ns in the cluster layers. Whether the routed design closes is open until `make pnr` exists. |
| Hold before placement | -0.998 ns at the slow and -0.620 ns at the fast corner, at SRAM inputs, output ports and short register paths with ideal clocks. This is left to the hold repair of layout, and `make pnr` does not exist yet. |
| Netlist runs | Icarus 13 could not compile the 5.8-million-cell netlist of an earlier revision within 12 GB, so `make gate-seu` and `make gate-reset` run in the project simulator. The clusterers, boundary mergers, correlation and the top have no equivalence proof. |
| Design size | 800,211 flops and 108 mm² before placement, mostly the clusterers' edge-row stores held in flops. Synthesis runs at low effort with the units built apart, because a flat build at medium effort ran out of memory. |
| Correlator window capacity | A crossing with more than 32 tops of one row band within a bottom cluster's widened reach can drop tops. The specification defines such a crossing from the data alone, and every drop is counted in the trailer and flagged (`top/window_overflow`). The store limit of 256 clusters per region stays as before. |
| Select before add in the emitter | `hsl_cluster_emitter.sv` selects one of 66 ToT sums and adds to it in one stage, the pattern that was split in the histogram. The add is the only arithmetic in that stage, and the cluster layers meet the slow corner with +2.7 ns. |
| Spy skips depend on output load | Whether a sampled crossing is skipped depends on when earlier segments leave, so tests check captures plus skips against the sampled crossings. Only a crossing extended by a late start can overflow a capture. |
| Auto-mask bounds | The 100-crossing bound for a hot pixel on a bus with 200 hits per crossing is measured (59 crossings), not proved. A clear written within the few cycles around a crossing start where the specification leaves its outcome free is not tested. |
| Coverage and Verilator | `make coverage` is not in CI, because it does not pass yet and would bring CI close to its two hours. Only 19 of the 58 default-build top-level tests have run with coverage, the reduced build's top-level bench has not been built in Verilator, and `hsl_ram_sp_tile.sv`, which holds only macro instances, has no coverage point, which the report counts as a failure. A top-level verilation takes about 8 GB and 19 CPU minutes, and the top-level tests ran 3 to 22 times slower than in the simulator on a loaded machine. Every top-level test that ran in Verilator gave the simulator's figures where they were compared. The cover points `ReadbackRestart` and `RepairDropped` were not hit in that run. `top/readback_restart` and `top/scrub_repair_dropped` show both events at the ports in the simulator, but they have not run in Verilator, so their cover counts are unconfirmed. |
| Stub-buffer error counting | `top/stub_buffer_error_counting` uses crossings with one passing stub, because a part-filled buffer word is rewritten and the count with more stubs depends on internal timing. |
| Netlist figures of earlier RTL | `make synth`, the gate-level runs, `make equiv-units` and `make seu-full` were not rerun after the queue pointers, credit counters, time-correction queue, correlator lane settings, store bounds and cluster scan positions were triplicated. Each changed unit was synthesized alone before and after at the slow corner: the correlation unit grew from 766,697 to 796,416 cells and its slack fell from +4.432 to +4.057 ns, the cluster stores grew by about 9,400 cells each, and no changed unit fell below +1.39 ns (crossing control, which moved within run-to-run spread). |
| Flop arrays over 4,096 bits | Each clusterer holds its line buffer (256 x 22 bits) and its edge rows (2 x 256 x 18 bits) in flops, above the architecture's 4,096-bit limit for flop arrays, because every hit reads several neighbours and relabels rows in the same cycle, which a single-port macro cannot serve. |
| STATUS bits never seen set | `STATUS.mask_busy` and `STATUS.mask_refused` are read only while clear. A mask write is held for at most one window, and a `STATUS` read over I2C is sampled about 930 cycles after it begins, so no test can catch them set. |
| Random double flips | Double errors are planted only where a test knows which frames they may change, because the model cannot predict the effect of a random double flip. |
| Abort by a crossing without clusters | A crossing in which a layer stores no cluster takes its store buffer at the end of the crossing and can abort the correlation of the crossing two before. The specification states this, but no test drives it. |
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
