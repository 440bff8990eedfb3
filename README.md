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
  one-pixel fallback when it is full, and a merge of fragments across the seven bus boundaries of each layer.
- Per-region cluster stores with SECDED, double-buffered by crossing, with head and tail bands marked for each
  crossing's own bend window and region offset.
- Eight correlator lanes that search their own and the neighbouring regions through a window of four row bands
  of 32 entries, and keep the best two candidates of each bottom cluster.
- Acceptance table in two copies of active and shadow banks, eight region macros each, with SECDED on every
  lookup, a programmable default decision on a double error, a scrubber, a readback CRC and a swap at a
  requested crossing boundary.
- Stub packer with a 1,024-stub SECDED buffer and per-crossing truncation, and a framer that sends one frame per
  crossing with a trailer of hit and stub accounting, error flags and a CRC-16.
- Raw-hit spy readout of one bus in one crossing of 2^k, sent between stub frames in 16-word segments with
  their own CRC, from a SECDED buffer of two 512-word halves (build option).
- Occupancy histograms with a 16-bit saturating bin per column per layer, counted at full rate and read over
  I2C (build option).
- Triplicated configuration registers, state machines, crossing sequencers and auto-mask state, a triplicated
  reset synchronizer, and SEU and SECDED counters.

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

It runs these targets in turn, and `.ci/run` installs the packages it needs and calls it:

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the default build and on the build without options |
| `make elab` | Synthesis lint of both builds: no latch, combinational loop, undriven or multiply driven net |
| `make formal` | SymbiYosys proofs of the SECDED code, the voter, swap at a crossing boundary and packer conservation |
| `make mutants` | The deliberate one-line RTL faults of `dv/mutants/mutants.tsv`, each in a copy, against its test |
| `make test` | Every unit and top-level test on fixed seeds with assertions on |

These targets run on their own, outside the per-landing CI:

| Target | What it runs |
|---|---|
| `make coverage` | Every test in Verilator with line and branch coverage of the RTL against 90% |
| `make seu-full` | The top-level upset test with 20,000 upsets |
| `make synth` | Synthesis of the default build and timing at the slow and fast corners before placement |
| `make gate-tmr` | Every copy bit of every triplicated register has a flop of its own in the netlist |
| `make gate-seu`, `make gate-reset` | One recorded top-level case replayed on the netlist with 200 upsets, and from unknown state |

## Measured results

Each figure names the make target that measured it. Figures that are missing were not measured.

| Target from the requirements | Figure | Measured by |
|---|---|---|
| 4,096 hits per layer per crossing at full bus rate, no hit dropped | Met: at 640-cycle spacing every hit is accounted for in the trailer, both with random pixels and with clusters of two to four pixels, whose frames all match the model exactly | `make test` (`top/full_load`, `top/cluster_rate`) |
| Trailer within 700 cycles of the crossing's last hit with at most 512 stubs passed | Met at a row tolerance of 8 or less: 616 cycles with 504 stubs passed in regions 0 to 3 and a rejected second candidate per bottom cluster, 575 to 581 cycles with 480 stubs at full rate, 519 to 532 cycles under full load, 683 cycles with the spy sampling every crossing, 692 cycles with 256 clusters in every region. Missed above 8 (see Known issues) | `make test` (`top/latency`, `top/cluster_rate`, `top/full_load`, `top/spy_latency`, `top/even_regions`) |
| 20,000 upsets in triplicated flops under traffic, no output difference | Met: 20,000 upsets, 276 frames, no difference from the model, `CNT_SEU` 39,997. In CI, 1,000 upsets with no difference, and 1,000 with the auto-mask active (204 of them in its registers) | `make seu-full`, `make test` (`top/seu`, `top/automask_seu`) |
| Every active table word scrubbed within 32,768 cycles at full lookup load | A sweep takes 4,096 cycles by construction. Four forced single errors were repaired within 4,200 cycles under lookup load, and a single error in a word of every macro was repaired once with a second error planted right after the scrub read | `make test` (`unit/table_lookup`, `top/table_scrub`) |
| Both corners close at 96 MHz | Not met before placement, on the design before the auto-mask, spy readout, histograms and row-band window were added: slow corner worst setup slack -2.674 ns (the clusterers only, every other unit +2.08 ns or better), fast corner +4.707 ns | `make synth` |
| Triplication survives synthesis | 352 triplicated registers, 19,005 of 19,005 copy bits with a flop of their own | `make gate-tmr` |

Other figures:

| Figure | Value | Measured by |
|---|---|---|
| Clustering throughput | 8.00 hits per cycle per layer under full load | `make test` (`unit/cluster_layer`) |
| Auto-mask detection, `N` 16 and `T` 8 | A hot pixel on a quiet bus is masked from the ninth crossing, one on a bus with 200 other hits per crossing from crossing 59 | `make test` (`top/automask_hot_busy`) |
| Correlator window | At most 28 tops of one band in a bottom's reach with 256 clusters in every region, so no drop below the capacity of 32 | `make test` (`top/even_regions`) |
| Size before placement | 5,770,636 cells, 677,449 flops, 171 SRAM macros, 95.0 mm², on the design before the auto-mask, spy readout, histograms and row-band window were added | `make synth` |

Latency is counted from the cycle in which the last hit of the crossing is on the pins to the last trailer word,
with `IDLE_CLOSE` set to 8.

## Known issues

| Item | Reason |
|---|---|
| Slow corner misses 96 MHz | After two rounds of fixes to the clusterers, the last full synthesis (after the first round) gave -2.674 ns in the last-column scan (`hsl_cluster_last_scan.sv`). The second round rewrote that scan as a tree and was not resynthesized as a whole. The bus-0 clusterer synthesized alone still misses by 0.27 ns, from the label stage to the control register in `hsl_clusterer.sv`. |
| Synthesis does not include the latest units | `make synth` last ran before the auto-mask, the spy readout, the histograms and the row-band correlator window were merged. The auto-mask lane synthesized alone meets 96 MHz at the slow corner (6,455 cells). The histogram bin update puts a 64-to-1 select before a 16-bit saturating add in one stage and has not been timed. |
| Hold before placement | -1.009 ns at the slow and -0.620 ns at the fast corner, at SRAM inputs and output ports with ideal clocks. This is left to the hold repair of layout, and `make pnr` does not exist yet. |
| Gate-level upset and reset runs not run | `make gate-seu` and `make gate-reset` exist, but the netlist of 5.8 million cells was not replayed. No equivalence check of the netlist was run. |
| Design size | 677,449 flops and 95 mm² before placement, mostly the clusterers' edge-row stores held in flops. Synthesis runs at low effort with the units built apart, because a flat build at medium effort ran out of memory. |
| Reads past the end of 66-entry arrays | Synthesis warns that the netlist can give any value where simulation gives X, at `hsl_cluster_close_keys.sv` (two places), `hsl_cluster_records.sv`, `hsl_cluster_emitter.sv` and `hsl_clusterer.sv`. These have not been analysed. |
| Latency above a row tolerance of 8 | A bottom cluster is then compared with up to four row bands, one per cycle. With 256 clusters in every region at a row tolerance of 511 the trailer left 1,200 to 1,257 cycles after the last hit, against the 700 of the specification (`top/even_regions`). |
| Correlator window capacity | A crossing with more than 32 tops of one row band within a bottom cluster's widened reach can drop tops. The specification defines such a crossing from the data alone, and every drop is counted in the trailer and flagged (`top/window_overflow`). The store limit of 256 clusters per region stays as before. |
| Add before compare outside the correlator | `hsl_packer.sv` (two places), `hsl_table_lane.sv` and `hsl_cluster_layer.sv` (three places) still add before a compare in one stage. Synthesis shows no failing path there. |
| `top/spy_secded` fails | `CNT_SPY_SINGLE` reads 59 after 98 spy buffer words with a planted single error were read and sent corrected. Whether the test plants some errors before the capture rewrites them or the counter misses events is not settled. |
| Spy skips depend on output load | Whether a sampled crossing is skipped depends on when earlier segments leave, so tests check captures plus skips against the sampled crossings. Only a crossing extended by a late start can overflow a capture. |
| Auto-mask bounds | The 100-crossing bound for a hot pixel on a bus with 200 hits per crossing is measured (59 crossings), not proved. A clear written within the few cycles around a crossing start where the specification leaves its outcome free is not tested. |
| Open points of the specification | Whether reset and `CONTROL.clear_counters` clear the histogram bins and `HIST_COUNT`, whether `HIST_STATUS.done` is sticky, the readback CRC over an uncorrectable word, a shadow write during a readback, and whether the store and stub-buffer error counters count per stub, per word or per read. The model takes one reading of each, and the tests do not depend on them. |
| Coverage not measured | `make coverage` was not run on this revision and is not in CI. Four top-level cases (`init_order`, `cluster_table_full`, `table_double`, `sram_errors`) have passed in Verilator with the simulator's figures, and the others have not been run there. The cover points `ReadbackRestart` and `RepairDropped` are exercised by `top/table_scrub` but not confirmed. |
| Random initial state | Top-level tests start the design from random values in the simulator. Unit tests do so only in Verilator. |
| Errors in the fragment stores | No test injects errors into the boundary mergers' fragment stores. |
| Testbench structure | The bus-functional models, monitor and scoreboard are still tasks of `dv/tb/tb.sv`, not files of their own. |
| Test run time | Every top-level test that needs stubs loads the table over I2C, about 67,000 cycles, and `top/hist_bins` reads every bin over I2C, about 450,000 cycles. |
| Waived mutant | M13 is proved equivalent and waived. |

## Layout

| Folder | Content |
|---|---|
| `rtl/` | RTL with the file lists `hsl_default.f` and `hsl_reduced.f` |
| `dv/` | Reference model, generator, testbenches, tests, proofs and mutants |
| `doc/` | Specification and design notes |
| `syn/` | Timing constraints and synthesis settings |
| `sw/` | Register header |
| `tools/` | Bindings of the team's tools |
