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
- ToT time-walk and column-group time correction.
- Column-streaming clustering at one hit per cycle per bus, with an open-cluster table of 64 entries, a flagged
  one-pixel fallback when it is full, and a merge of fragments across the seven bus boundaries of each layer.
- Per-region cluster stores with SECDED, double-buffered by crossing.
- Eight correlator lanes that search their own and the neighbouring regions and keep the best two candidates of
  each bottom cluster.
- Acceptance table in two copies of active and shadow banks, eight region macros each, with SECDED on every
  lookup, a programmable default decision on a double error, a scrubber, a readback CRC and a swap at a
  requested crossing boundary.
- Stub packer with a 1,024-stub SECDED buffer and per-crossing truncation, and a framer that sends one frame per
  crossing with a trailer of hit and stub accounting, error flags and a CRC-16.
- Triplicated configuration registers, state machines and crossing sequencers, a triplicated reset
  synchronizer, and SEU and SECDED counters.

The auto-mask, the raw-hit spy readout and the occupancy histograms are not built yet (see Known issues).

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

Two longer targets run on their own:

| Target | What it runs |
|---|---|
| `make coverage` | Every test in Verilator with line and branch coverage of the RTL against 90% |
| `make seu-full` | The top-level upset test with 20,000 upsets |

## Measured results

Each figure names the make target that measured it. Figures that are missing were not measured.

| Target from the requirements | Figure | Measured by |
|---|---|---|
| 4,096 hits per layer per crossing at full bus rate, no hit dropped | Met: at 640-cycle spacing every hit is accounted for in the trailer and no correlation is aborted | `make test` (`top/full_load`) |
| Trailer within 700 cycles of the crossing's last hit with at most 512 stubs passed | Met: 676 cycles with 504 stubs passed in regions 0 to 3 and a rejected second candidate per bottom cluster, 650 to 652 cycles under full load | `make test` (`top/latency`, `top/full_load`) |
| 20,000 upsets in triplicated flops under traffic, no output difference | Met: 20,000 upsets, 276 frames, no difference from the model | `make seu-full` |
| Every active table word scrubbed within 32,768 cycles at full lookup load | A sweep takes 4,096 cycles by construction; four forced single errors were repaired within 4,200 cycles under lookup load | `make test` (`unit/table_lookup`) |
| Clustering throughput | 8.00 hits per cycle per layer under full load | `make test` (`unit/cluster_layer`) |
| Both corners close at 96 MHz | Not measured: the full design has not been synthesized or laid out | none |

Latency is counted from the cycle in which the last hit of the crossing is on the pins to the last trailer word,
with `IDLE_CLOSE` set to 8. The CI-sized upset test (`top/seu`, 1,000 upsets) runs in `make test`.

## Known issues

| Item | Reason |
|---|---|
| Auto-mask not built | Its rule is in the specification. The occupancy counters and the 64 entries per layer are later work. |
| Spy readout not built | `SpyEnable` is accepted and has no effect yet, so the spy segments of the frame format do not appear. |
| Occupancy histograms not built | `HistogramEnable` is accepted and has no effect yet. |
| Timing at 96 MHz not shown | The full design has not been synthesized (`make synth`), laid out (`make pnr`) or checked for equivalence, and no gate-level upset test was run. These targets do not exist yet. |
| Boundary merger queue checks | Each adds up to three in-flight entries to a 4-bit count before its compare, which is more than one operation in that stage. |
| Correlator bands sized for the largest reach | The head and tail bands of every region are read for the largest reach the registers allow, whatever the crossing's settings. This costs up to about 60 cycles of latency per lane at small bend windows. |
| Correlator window under dense load | With 32 window entries, a region with about four top clusters per column drops tops at any bend window. Drops are counted and flagged, and the frame check falls back to counts and subsets. |
| Top-level SRAM errors | Single and double errors in the mask, store and stub-buffer SRAMs, and a double error on the word the scrubber is correcting, are tested only in the unit tests or not at all. |
| Coverage not measured | `make coverage` does not pass yet and is not in CI. The top-level testbench fails in Verilator (an SRAM read-before-write check fires under random initial values, and the received-hit counts differ from the simulator's), and the coverage build of `unit/slow_ctrl` does not finish. The unit tests alone reached 99.2% of lines and 96.1% of branches of the files they cover, and two cover points of the table (`ReadbackRestart`, `RepairDropped`) were never hit. |
| Random initial state | The simulator runs start from unknown values. Random initial values are used only in Verilator, whose top-level runs do not pass yet. |
| Surviving mutants | M26, M28, M29, M37 and M40 survive their tests and are listed with their reasons in `dv/tests/known_failures.txt`. M13 is proved equivalent and waived. |

## Layout

| Folder | Content |
|---|---|
| `rtl/` | RTL with the file lists `hsl_default.f` and `hsl_reduced.f` |
| `dv/` | Reference model, generator, testbenches, tests, proofs and mutants |
| `doc/` | Specification and design notes |
| `syn/` | Timing constraints |
| `sw/` | Register header |
| `tools/` | Bindings of the team's tools |
