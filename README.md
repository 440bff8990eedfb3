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
  translated. A flagged one-pixel fallback applies when the table is full. The rows of both boundary columns
  of a bus are written once into SECDED single-port SRAM by groups of four rows, with fragment numbers linked
  on merges instead of rewritten. Fragments are merged across the seven bus boundaries of each layer through
  SECDED-protected fragment stores, and the clusters of each bus wait in a SECDED body queue of 512 clusters
  in SRAM.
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
| `make pnr-unit PNR_UNIT=UNIT[:NAME=VALUE]` | The same for one unit, with one parameter of its instance in the top |
| `make gate-tmr` | Every copy bit of every triplicated register has a flop of its own in the netlist |
| `make gate-seu`, `make gate-reset` | One recorded top-level case replayed on the netlist with 200 upsets, and from unknown state |
| `make gate-seu GATE_UNITS="UNIT[:NAME=VALUE]..."` | The same with the routed netlists of the named units of `make pnr-unit` in place of the RTL of every instance with the same parameters |
| `make equiv-units` | Equivalence of the netlists of the smaller units with their RTL |

## Measured results

Each figure names the make target that measured it. Figures that are missing were not measured. `make synth`,
`make seu-full`, `make gate-tmr`, `make gate-seu`, `make gate-reset` and the proofs of the clusterer and the
boundary merger by `make equiv-units` were run on the RTL before the last two changes of the clusterer, and so
were the layouts and proofs of every unit in the table below except the clusterer, the correlation unit and
`hsl_table`. The first change reworked the clusterer's edge columns (segments of rows, a registered group
pick, a root look-up over two cycles and registered links), and the second moves the emission to the next
crossing in the cycle that takes the last waiting entry, which adds four stages of triplicated control state
to every clusterer. Both change the clusterer alone. The latency rows and the figures of
`make synth-unit UNIT=hsl_cluster_layer` were measured with the first change, and the clusterer's layout, the
proof of its routed netlist and its gate-level replays with both. The equivalence figures of the table and the front layers
from `make equiv-units` are from earlier RTL. All of these runs except the clusterer's came before the
correlation unit's mismatch flag was registered at its output, which changes that unit alone. The correlation
unit's first row in the table of layouts below was run after that change.

| Target from the requirements | Figure | Measured by |
|---|---|---|
| 4,096 hits per layer per crossing at full bus rate, no hit dropped | Met: at 640-cycle spacing every hit is accounted for in the trailer, both with random pixels and with clusters of two to four pixels, whose frames all match the model exactly | `make test` (`top/full_load`, `top/cluster_rate`) |
| Trailer within 700 cycles of the crossing's last hit with at most 512 stubs passed | Not met with full boundary columns: 745 cycles with a full column of fragments on both sides of every boundary and 512 stubs passed (see Known issues). Met in every other test that checks it, at worst: 616 cycles with 504 stubs passed in regions 0 to 3, 574 cycles with 480 stubs at full rate, 510 cycles under full load, 638 cycles with the spy sampling every crossing, 682 cycles with 256 clusters in every region and 512 stubs at a row tolerance of 511, 422 cycles with a fully hot right-side column and late left-side hits. The specification's budget per stage holds for equal region offsets (see Known issues) | `make test` (`top/latency`, `top/cluster_rate`, `top/full_load`, `top/spy_latency`, `top/even_regions`, `top/even_regions_wide_latency`, `top/hot_right_column_latency`, `top/edge_columns_latency`) |
| 20,000 upsets in triplicated flops under traffic, no output difference | Met: 20,000 upsets, 277 frames, no difference from the model, `CNT_SEU` 39,994. In CI, 1,000 upsets with no difference, 1,000 with the auto-mask active, and two upsets in every queue pointer and credit counter (94 registers) with every frame exact | `make seu-full`, `make test` (`top/seu`, `top/automask_seu`, `top/seu_flow_control`) |
| No silent corruption from single or double flips in SRAM words | Single and double errors planted in the mask, cluster store, fragment store, edge-column store, table, stub buffer, body queue and spy buffer SRAMs are corrected or flagged and counted, and every frame matches the model. Single flips in 245 random words of 155 RAMs under traffic are corrected with every frame exact. Double flips in random words of every kind of SRAM under traffic: every frame is exact or carries the double-error flag of a kind whose flip could reach it, in CI over 10 frames and outside CI over 200 frames with 1,216 flip pairs, 145 of them in edge-column stores | `make test` (`top/sram_errors`, `top/fragment_store_errors`, `top/table_double`, `top/spy_secded`, `top/store_error_counting`, `top/stub_buffer_error_counting`, `top/body_queue_errors`, `top/edge_store_errors`, `top/edge_double_reuse`, `top/sram_single_flips`, `top/sram_double_flips`, `top/store_double_uncounted`, `unit/cluster_body_queue`, `unit/cluster_layer`, `unit/edge_store_errors`), `make sram-flips-full` |
| Every active table word scrubbed within 32,768 cycles at full lookup load | A sweep takes 4,096 cycles by construction. Four forced single errors were repaired within 4,200 cycles under lookup load, and a single error in a word of every macro was repaired once with a second error planted right after the scrub read | `make test` (`unit/table_lookup`, `top/table_scrub`) |
| Both corners close at 96 MHz | Met after route for every unit in the table below but the table unit, the correlation unit on its present RTL included. The whole design is timed only before placement with ideal clocks: worst setup slack +0.883 ns at the slow corner and +4.772 ns at the fast corner, while synthesis's own layout estimate misses the clock by 0.99 ns and its estimate at the mapping corner by 3.25 ns. The table, the cluster layer and the top have no routed figure (see Known issues) | `make pnr`, `make pnr-unit`, `make synth` |
| Triplication survives synthesis | 688 triplicated registers, 65,607 of 65,607 copy bits with a flop of their own | `make gate-tmr` |
| Netlist upset run | 200 upsets forced into triplicated flops named from the netlist over a recorded three-crossing case, 48,757 cycles, 106 frame words and 3 trailers, no output difference. Run in the project simulator, because Icarus ran out of memory on the netlist | `make gate-seu` |
| Netlist from unknown state | Every control output is known from the release of reset on, and equal to the recording | `make gate-reset` |
| Routed units in the RTL | The routed netlists of the crossing control, framer, packer, slow control and bottom-layer cluster store, each alone and all five together, of both front layers, each alone and both together, of both cluster stores together, of the boundary merger in the two instances of boundary 1, of the correlator lane of region 0, of the inner clusterer in the two instances of bus 3 and of the whole correlation unit, with the rest in RTL: every copy bit has a flop of its own (3,237 in the bottom-layer store, 7,551 in all five, 9,498 in both stores, 30,492 in both front layers, 132 in the two mergers, 288 in the lane, 1,290 in the two clusterers, 16,104 in the correlation unit), 200 upsets in the units' triplicated flops over the same 48,757 cycles give no output difference in 106 frame words and 3 trailers, and from unknown state every control output is known from the release of reset on (table in `doc/verification.rst`) | `make gate-seu`, `make gate-reset` with `GATE_UNITS` |

Other figures:

| Figure | Value | Measured by |
|---|---|---|
| Clustering throughput | 8.00 hits per cycle per layer under full load | `make test` (`unit/cluster_layer`) |
| Auto-mask detection, `N` 16 and `T` 8 | A hot pixel on a quiet bus is masked from the ninth crossing, one on a bus with 200 other hits per crossing from crossing 59 | `make test` (`top/automask_hot_busy`) |
| Correlator window | At most 28 tops of one band in a bottom's reach with 256 clusters in every region, so no drop below the capacity of 32 | `make test` (`top/even_regions`) |
| Size before placement | 4,225,222 cells, 627,653 flops, 247 SRAM macros, 83.7 mm², against the architecture's 2.5 million cells; 6,582,988 cells and 800,211 flops before the plain line buffer, the SRAM body queues and the edge stores. By unit (copies, cells of all copies, flops): clusterers 16, 2,640,814, 338,270; correlation 1, 774,681, 123,917; front layers 2, 260,370, 55,474; boundary mergers 14, 242,380, 50,764; cluster stores 2, 117,279, 26,882; cluster layers' own logic 2, 103,006, 17,306; the rest 86,692 cells | `make synth` |
| One clusterer (buses 1 to 6, two crossing banks), slow corner | 178,132 to 178,626 cells, 23,745 flops and 3 SRAM macros on the RTL with the edge-column rework but before the emission change, against the budget of 80,000 cells and 12,000 flops. The same run gave 175,054 cells and 22,248 flops before the last edge-column rework, and 320,916 cells and 31,261 flops before the edge rows moved to SRAM. The synthesis estimate of the worst setup slack of the whole layer is -1.80 ns, from a left walk queue pointer of a boundary merger into its output stage, and the worst path of a clusterer is at -1.34 ns, from the split register of a first-column edge store into its segment queue. Before the rework the layer's estimate was -2.99 ns, and -2.52 ns before the SRAM move | `make synth-unit UNIT=hsl_cluster_layer` |
| One cluster layer | 1,527,049 cells, 213,262 flops, 65 macros on the RTL with the edge-column rework but before the emission change; the layer's own logic 51,138 cells and 8,642 flops with the body queues in SRAM, against 195,595 cells and 44,332 flops with them in flops on earlier RTL | `make synth-unit UNIT=hsl_cluster_layer` |
| Correlation unit | 898,233 cells, 150,323 flops, 32 macros. At the slow corner with ideal clocks and wires estimated by fan-out before any repair, the worst setup slack is -2.794 ns, in the window's entry write path, and synthesis's layout estimate misses the clock by 0.44 ns. A run before `make synth-unit` existed gave 896,025 cells, 150,799 flops and +3.196 ns before placement, and its slack may not have been taken the same way | `make synth-unit UNIT=hsl_correlation` |
| Equivalence of unit netlists | The routed netlists of the framer, packer, crossing control, slow control, both front layers, both cluster stores, the boundary merger, the correlator lane, the inner clusterer (bus 3, two crossing banks) and the whole correlation unit are proved equal to this RTL. Not proved after route: the table, whose layout does not route clean, the clusterers of the other buses, each of which would need its own layout, and the cluster layer and the top, which were not laid out (see Layout). With `make equiv-units`, the clusterer (bus 3, two crossing banks) and the boundary merger (two crossing banks) were proved on the RTL before the last two changes of the clusterer, and the table and both front layers on earlier RTL | `make equiv-units`, `make pnr-unit` |
| Line and branch coverage | 96.6% of lines (803 of 831) and 97.8% of branches (1,125 of 1,150) of the RTL, 20 of the 21 cover properties, over the 69 of 146 tests that ran in Verilator on the RTL before the edge-column rows moved to SRAM: every unit test, `top/rejects`, `top/readback_restart`, `top/startup`, `top/time_corr_burst` and `top/hist_reduced` (not a sign-off figure) | `make coverage` in parts (`dv/coverage/run.sh --resume`), merged with `dv/coverage/run.sh --report` |

Units laid out with the stock flow, one config and SDC for all, slack in ns after route as worst and total
negative, each routed netlist proved equal to its RTL. `make pnr` runs the units of `PNR_UNITS` in turn, and
`make pnr-unit PNR_UNIT=...` runs one. Every row was measured with `make pnr-unit`, one unit at a time with the
settings that `make pnr` uses, the clusterer and the correlation unit with four threads (`PNR_CORES=4`) and the
others with three. The top-layer cluster store and the correlator lane gave other figures than in earlier runs,
which were made before a change to the triplicated registers and the stores' set copies, and their rows give
the new runs. A whole `make pnr` run was not repeated.

| Unit | Cells | Flops | Macros | Die mm² | Setup slow | Setup fast | Hold slow | Hold fast | DRC, antenna | Measured by |
|---|---|---|---|---|---|---|---|---|---|---|
| `hsl_crossing_ctrl` | 12,839 | 2,391 | 0 | 0.44 | +1.237 / 0 | +4.677 / 0 | +0.244 / 0 | +0.155 / 0 | 0, 0 | `make pnr-unit PNR_UNIT=hsl_crossing_ctrl` |
| `hsl_framer` | 16,151 | 2,587 | 0 | 0.51 | +2.103 / 0 | +3.029 / 0 | +0.299 / 0 | +0.191 / 0 | 0, 0 | `make pnr-unit PNR_UNIT=hsl_framer` |
| `hsl_packer` | 13,473 | 1,615 | 3 | 0.91 | +0.533 / 0 | +2.368 / 0 | +0.318 / 0 | +0.157 / 0 | 0, 0 | `make pnr-unit PNR_UNIT=hsl_packer` |
| `hsl_slow_ctrl` | 14,956 | 2,381 | 0 | 0.49 | +1.319 / 0 | +4.740 / 0 | +0.290 / 0 | +0.172 / 0 | 0, 0 | `make pnr-unit PNR_UNIT=hsl_slow_ctrl` |
| `hsl_front_layer` (layer 0) | 164,721 | 27,737 | 8 | 7.85 | +0.834 / 0 | +2.637 / 0 | +0.344 / 0 | +0.119 / 0 | 0, 0 | `make pnr-unit PNR_UNIT=hsl_front_layer:Layer=0` |
| `hsl_correlator_lane` (region 0) | 115,046 | 14,912 | 0 | 3.40 | +0.943 / 0 | +2.534 / 0 | +0.437 / 0 | +0.141 / 0 | 0, 0 | `make pnr-unit PNR_UNIT=hsl_correlator_lane` |
| `hsl_front_layer` (layer 1) | 169,065 | 27,737 | 8 | 7.85 | +1.074 / 0 | +2.609 / 0 | +0.621 / 0 | +0.139 / 0 | 0, 0 | `make pnr-unit PNR_UNIT=hsl_front_layer:Layer=1` |
| `hsl_boundary_merger` (boundary 1, two crossing banks) | 25,428 | 3,626 | 4 | 1.64 | +0.176 / 0 | +2.363 / 0 | +0.225 / 0 | +0.180 / 0 | 0, 0 | `make pnr-unit PNR_UNIT=hsl_boundary_merger:NumBanks=2` |
| `hsl_cluster_store` (top layer) | 137,739 | 21,965 | 16 | 6.61 | +0.027 / 0 | +3.995 / 0 | +0.495 / 0 | +0.110 / 0 | 0, 0 | `make pnr-unit PNR_UNIT=hsl_cluster_store:Layer=1` |
| `hsl_cluster_store` (bottom layer) | 33,456 | 4,917 | 16 | 3.51 | +1.478 / 0 | +4.805 / 0 | +0.219 / 0 | +0.103 / 0 | 0, 0 | `make pnr-unit PNR_UNIT=hsl_cluster_store:Layer=0` |
| `hsl_clusterer` (bus 3, two crossing banks) | 220,219 | 23,875 | 3 | 6.39 | +1.030 / 0 | +4.439 / 0 | +0.328 / 0 | +0.131 / 0 | 0, 0 | `make pnr-unit PNR_UNIT=hsl_clusterer:Bus=3,NumBanks=2` |
| `hsl_correlation` | 1,135,587 | 150,339 | 32 | 37.26 | +0.098 / 0 | +4.091 / 0 | +0.270 / 0 | +0.079 / 0 | 0, 0 | `make pnr-unit PNR_UNIT=hsl_correlation` |
| `hsl_correlation`, before its mismatch flag was registered | 1,114,541 | 150,338 | 32 | 37.29 | -1.009 / -44.701, missed | +3.599 / 0 | +0.235 / 0 | +0.095 / 0 | 0, 0 | `make pnr-unit PNR_UNIT=hsl_correlation` |
| `hsl_table` | 41,413 cells and 64 macros before layout, on 8.05 mm². Not routed clean: 97 router DRC violations when stopped, 24 at best (see Known issues) | | | | | | | | | `make pnr-unit PNR_UNIT=hsl_table` |

Latency is counted from the cycle in which the last hit of the crossing is on the pins to the last trailer word,
with `IDLE_CLOSE` set to 8.

## Known issues

| Item | Reason |
|---|---|
| Clusterer area | Missed after two rounds of redesign. One inner clusterer synthesizes to 178,132 to 178,626 cells and 23,745 flops on the RTL with the edge-column rework but before the emission change, and to 175,054 cells and 22,248 flops before the last edge-column rework (`make synth-unit UNIT=hsl_cluster_layer`), against the architecture's budget of 80,000 cells and 12,000 flops. The same run gave 320,916 cells and 31,261 flops before the edge rows moved to SRAM, and a synthesis of one clusterer alone before the plain line buffer gave 328,931 cells and 31,596 flops. Before the rework, of its flops, the cluster records held 4,554, the line buffer 4,608, the link arrays of both edge columns 4,864, the present, linked and leave masks 2,304 and the fragment numbers of the table entries 1,056. The design is over its 2.5 million cells (see Size before placement). |
| Edge columns against the architecture | The architecture reads the right side of a boundary by row group, at most two words per left-side hit, with equivalence records resolved in the merger. The design stores both edge columns by row group in SRAM but reads each once as a stream in row order, resolves merges of numbered fragments with link arrays in the clusterer, and keeps the run walk of the specification in the merger. |
| Clusterer timing | The synthesis estimate of the worst setup slack of a cluster layer is -1.80 ns at the slow corner, from a left walk queue pointer of a boundary merger into its output stage, and the worst clusterer path is at -1.34 ns, from the split register of a first-column edge store through the segment split and the queue position into the segment queue (`make synth-unit UNIT=hsl_cluster_layer`, before the emission change). Before the last edge-column rework the estimate was -2.99 ns, on paths from the read position of a last-column edge store through the pick of the next group, and from the head of an edge row queue through the root look-up into the link array. The rework registers the pick of the next group, splits the root look-up over two cycles and registers the links of a merge. After route an inner clusterer (bus 3, two crossing banks) now meets setup by +1.030 ns at the slow corner, from the emitter's label register `u_emitter.e1_label_q` into the first-column link register `u_edges.g_first.u_column.u_links.left_q`, against +0.067 ns with the emission change alone and +0.010 ns before either change, both on the path into the last-column link array (`make pnr-unit PNR_UNIT=hsl_clusterer:Bus=3,NumBanks=2`). The cluster layer around the clusterers has not been laid out, so the boundary mergers' paths into it are timed only by synthesis. |
| Edge column latency | With a full column of four-row fragments on both sides of every boundary and 512 stubs passed, the trailer leaves 745 cycles after the last hit, against the 700 of the requirements (`top/edge_columns_latency`, listed in `dv/tests/known_failures.txt`), on the RTL with edge columns scanned a segment per cycle. The cluster layers report done 85 cycles after the crossing ends, because the last bus holds its 64 first-column fragments until then and emits them one per cycle, and sending the 512 stubs takes the rest. With two full columns at every second boundary and 256 stubs it takes 457 cycles. |
| Flop arrays at 4,096 bits | Each clusterer holds its line buffer (256 x 16 bits, plain storage) in flops, at the architecture's 4,096-bit limit for flop arrays with its two valid planes above it, because it needs three reads and a write per cycle, which a single-port macro cannot serve. The link array of a last column is 256 x 8 bits per bank, 4,096 bits for both banks, with up to five writes per cycle. |
| Layout | `make pnr` lays out units, not the whole design. The crossing control, framer, packer, slow control, both front layers, one correlator lane, one boundary merger and both cluster stores close setup and hold at both corners after route with no DRC or antenna violation, and their routed netlists are proved equal to the RTL. The top-layer cluster store (+0.027 ns, from `cfg_back_i` to a copy of a region's tail band register) and the boundary merger (+0.176 ns, from a FIFO pointer to `merged_o`) have the least setup slack at the slow corner. `make pnr-unit PNR_UNIT=hsl_correlation` lays out the correlation unit as a whole, with its 32 store macros placed by hand in region bands at the side edges (`syn/pnr/correlation_macros.tcl`). A first run with automatic macro placement was stopped in macro placement after 12 minutes. The second run with the hand placement, on four threads, reached the end of the flow and was not stopped. Synthesis gave 881,891 cells and 150,346 flops, and the floorplan is a 37.29 mm² die (6,106 um square) at 47.9% utilisation. The slacks of each stage below were timed at both corners on that stage's database of the run. After placement, with ideal clocks, the worst setup slack was -4.796 ns at the slow corner (total -9.639 ns) and +1.319 ns at the fast corner, both into `seu_o`. The clock tree has 24,779 buffers for 150,370 sinks and insertion delays of 2.31 to 3.40 ns. After clock-tree synthesis and its repair, setup slack was -3.438 ns at the slow corner (total -468.673 ns) and +1.636 ns at the fast corner, and hold slack +0.408 ns and +0.015 ns. Global routing ended with no overflow after seven extra iterations (27,729 tracks over after the first routes, the tightest gcell at 113%), and detailed routing went from 22,839 violations to none in five iterations. After route 268 ends miss setup at the slow corner, for a total of -44.701 ns. The worst path, -1.009 ns, runs from `g_lane_cfg[1].u_lane_cfg.copy1_q[156]` to `seu_o`, which in that run ORed the voter mismatches of the whole unit with no register before the port, and its launching flop sees 2.71 ns of clock insertion delay. Another 262 ends are settings copies in `u_cfg` and in the top-layer store loaded from `cfg_back_i` (worst -0.473 ns, into `u_cfg.copy2_q[17]`), and 5 are recovery checks from `rst_ni` in the window of lane 7 (worst -0.164 ns). Setup at the fast corner and hold at both corners are met, there is no DRC or antenna violation, and the routed netlist is proved equal to the RTL. The flag has since been registered at the unit's output, and a third run on that RTL, on three threads, meets both corners: setup +0.098 ns at the slow corner, from `cfg_back_i` into a keep-bound copy of the top-layer store (`g_store[1].u_store.g_bounds[0].u_keep`), and +4.091 ns at the fast corner, hold +0.270 ns and +0.079 ns, recovery +0.451 ns, 1,135,587 cells at 52.6% utilisation, no DRC or antenna violation. The settings paths from `cfg_back_i` were not changed between the runs, so their margin of about 0.1 ns depends on placement. Its routed netlist is proved equal to the RTL. The stages after synthesis of that run were resumed by hand from the flow's own make files after the disk filled during the first try, so its total time is not a figure of `make pnr-unit`. The correlation unit stays out of `PNR_UNITS`, because its layout and proof take over an hour. One inner clusterer (bus 3, two crossing banks) also closes after route, by +1.030 ns (see Clusterer timing). The cluster layer and the top were not laid out. The whole design is 4,225,222 cells, 627,653 flops and 247 macros before placement (`make synth`), and its flat layout was not tried, because the correlation unit alone, about a quarter of the cells, took 49 minutes of layout and 22 minutes of proof on four threads with detailed routing near 9.4 GB, and a cluster layer of 1,527,049 cells and 65 macros (`make synth-unit UNIT=hsl_cluster_layer`) would not end with the rest within the 24 GB and the time of one run. A top that places the routed units as blocks needs abstracts of each unit and a floorplan of the top, and was not built. The gate-level runs have taken the routed netlists of every laid-out unit except the table (see Gate-level runs). |
| Table layout | `hsl_table` (41,413 cells and 64 macros, a 256 x 64 and a 256 x 8 macro for each of its 32 RAMs) does not route clean, so it is left out of `PNR_UNITS` and `make pnr` passes on the units that route. `make pnr-unit PNR_UNIT=hsl_table` still runs it. With the automatic macro placement, a 40 um halo and a 9.43 mm² die, the macros lay in mixed orientations with pin edges facing other macros across gaps of about 40 um. Global routing left 1,000 gcell edges over capacity, 3.9% of the die above 100% and the tightest place at 155%, and in the earlier round detailed routing ended with 3,101 violations. The macros are now placed by hand (`syn/pnr/table_macros.tcl`) on an 8.05 mm² die: each lane owns a band, its two copies sit in a left and a right column with both banks opening onto one channel, and the lane logic lies in a corridor between the columns. Because Metal2 to Metal4 are closed over the macros and Metal5 runs along them, nets between bands could cross only in the corridor and in the gaps beside the check macros, and global routing failed with 11,029 tracks of overflow until TopMetal1 was opened to routing. With it, global routing ends with 3,249 gcell edges one track over (2,270 on TopMetal1). In 49 minutes detailed routing brought the violations down from 19,672 to 24 at best, and 97 remained when the run was stopped, spacing and shorts on Metal5 and TopMetal1 over the middle lanes of the right column. The table's timing and proof after route are unmeasured. |
| Hold before placement | Synthesis of the whole design shows negative hold at SRAM inputs, output ports and short register paths with ideal clocks (worst -0.998 ns at the slow corner, `make synth`). The units laid out meet hold after the router's repair. |
| Store error counts left open | The specification fixes the reads of a top store word only for lanes with a bottom that has it within the bend window, and leaves open whether another lane of its own or a neighbour region reads it. Where such a lane exists, the model gives `CNT_STORE_SINGLE`, `CNT_STORE_DOUBLE` and `store_double` as a range, so `top/sram_errors` accepts 1 to 3 reads of its top word (the design counts 1). |
| Latency with unequal region offsets | The latency budget in the specification is stated for equal region offsets. With offsets of 15 and -16 side by side, a lane's first comparison starts 122 cycles after the lanes start (`top/even_regions`, crossing 2), more than the budget's window fill. Every crossing of the test stays within 700 cycles. |
| Dense region edges | With every cluster of both layers at the edge of regions 3 and 4 (`top/dense_edge`), 768 and 794 tops are dropped as window overflow and flagged, and the trailers leave 1,247 cycles after the last hit. The plan review accepts this case (R12). |
| Correlator window capacity | A crossing with more than 32 tops of one row band within a bottom cluster's widened reach can drop tops. The specification defines such a crossing from the data alone, and every drop is counted in the trailer and flagged (`top/window_overflow`). The store limit of 256 clusters per region stays as before. |
| Correlation area and margin | The window fill from two streams grew the correlation unit from 794,935 to 896,025 cells (13,312 flops of head copies) and lowered its slack before placement from +4.024 to +3.196 ns. Synthesis's own wire estimate misses by 3.05 ns on the lane-settings path, against 1.52 ns before. |
| Body queue depth | The body queue depth of 512 rests on a measured merge time of about 213 cycles, not a proof. The SRAM path of the queue is exercised by `unit/cluster_body_queue`. `top/body_queue_inserted_backlog` runs the inserted-crossing case of the review (Q2) at the largest size found: dense boundary columns at all seven boundaries of an inserted crossing, then a real start just after its guard interval and bus 0 closing a cluster every cycle. Region 0 finished the inserted crossing 216 cycles after the real start, and the queue held at most 87 SRAM words (174 clusters, and up to 12 more in flops) with every frame exact. The 215 clusters of the design notes were not reached, because the next crossing's clusters reach the queue some 30 cycles after its start. `top/body_queue_errors` reads back planted errors in that case, and in `top/sram_double_flips` and `make sram-flips-full` no random flip in a body-queue word was ever read. |
| Select before add in the emitter | `hsl_cluster_emitter.sv` selects one of 66 ToT sums and adds to it in one stage, the pattern that was split in the histogram. The add is the only arithmetic in that stage. |
| Spy skips depend on output load | Whether a sampled crossing is skipped depends on when earlier segments leave, so tests check captures plus skips against the sampled crossings. Only a crossing extended by a late start can overflow a capture. |
| Auto-mask bounds | The 100-crossing bound for a hot pixel on a bus with 200 hits per crossing is measured (59 crossings), not proved. `top/automask_clear_free` writes a clear 2 to 7 cycles before a crossing start, where the specification leaves its outcome free, and saw only one of the two allowed outcomes. |
| Coverage | `make coverage` does not pass and is not in CI. On the RTL before the edge-column rows moved to SRAM, on a loaded machine, 69 of the 146 tests ran in Verilator: 96.6% of lines and 97.8% of branches over what ran, 20 of 21 cover properties hit (not a sign-off figure). The other 77 top-level tests did not run, because a top-level test took 4 to 32 minutes in the coverage build. Both top-level benches now build in Verilator, the reduced one in 1,623 s. `hsl_table.RepairDropped` was never hit, because it named a pending repair for an inactive bank, which the scrub pipeline's clear on a bank change rules out. A repair is really dropped one stage earlier, after its word was counted in `CNT_SCRUB_SINGLE`, and the cover property now names that stage; the coverage run was not repeated after the change, so it has not been seen hit in Verilator. |
| Double flips in flagged frames | `top/sram_double_flips` compares every frame that carries no new double-error flag exactly, but in a frame flagged by a fragment-store, cluster-store or table flip it compares only the fields before the stage that was hit, not the stubs. |
| Stub-buffer error counting | `top/stub_buffer_error_counting` uses crossings with one passing stub, because a part-filled buffer word is rewritten and the count with more stubs depends on internal timing. |
| Mask status bits | `STATUS.mask_busy` and `STATUS.mask_refused` are seen set only in `unit/slow_ctrl`. A mask write is held for at most one window, and a `STATUS` read over I2C is sampled about 930 cycles after it begins, so the top level cannot catch them set. |
| Gate-level runs | The gate-level runs replay one recorded case of three crossings, 106 frame words in all, so they exercise a small part of the design under upsets. Icarus 13 could not compile the 5.8-million-cell netlist of an earlier revision within 12 GB, so the runs use the project simulator. A routed netlist replaces every instance with the parameters it was built with, and the crossing control, framer, packer, slow control, both front layers, both cluster stores, the boundary merger (boundary 1, both layers) and the correlator lane (region 0) have been run so. The netlist of the inner clusterer (bus 3) fits only the two clusterers of bus 3, and was run there, so the clusterers of buses 0, 1, 2 and 4 to 7 have not run a netlist. The correlation unit ran the netlist of its third layout. The table is not routed clean. |
| Waived mutant | M81 survives every test and is waived. It changes the unprocessed bottom count of the correlation end record only while that record is not valid, which no test can see at the handshake, and eqy cannot prove an equivalence that holds only over the sequence of states. M13, M50, M61 and M78 are proved equivalent and need no waiver, but the proofs run outside CI (`dv/mutants/README.rst`). The proof of M61 covers the synthesized logic only, because its fault is in simulation-only assertion code. |

## Layout

| Folder | Content |
|---|---|
| `rtl/` | RTL with the file lists `hsl_default.f` and `hsl_reduced.f` |
| `dv/` | Reference model, generator, testbenches, tests, proofs and mutants |
| `doc/` | Specification and design notes |
| `syn/` | Timing constraints and synthesis settings |
| `sw/` | Register header |
| `tools/` | Bindings of the team's tools |
