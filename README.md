# Memmingen-CICQ

Memmingen-CICQ is a 32-port buffered-crossbar (CICQ) switch for an accelerator
scale-up fabric, at 100 Gb/s per port. Every input owns a 4 KB crosspoint
buffer in every output column, so a packet of 32 to 320 bytes is switched
whole, with no segmentation. The fabric adapter at each input sends a packet
only when it holds credit for every crosspoint of the packet's destination
mask, and the switch returns that credit as cumulative departure counts on a
64-bit sideband stream per port. The mechanism follows *Design of a 32x32
Variable-Packet-Size Buffered Crossbar Switch Chip* (crosspoint buffers,
round-robin output schedulers with back-to-back transmission, credit
schedulers with changed-first and sweep order).

The RTL is Verilog-2005. The testbench is cocotb on Verilator, with a Python
reference model of the fabric and 32 adapter models.

## Block diagram

```
             link clock 390.625 MHz  |  core clock 450 MHz
                                     |
 s_axis[r] -> mcq_port[r]: mcq_ingress --row bus, 4 stages--> mcq_xpoint[r][0..31]
                                     |                              |
 m_credit[r] <- mcq_port[r]: mcq_credit <--departures------------------+
                                     |
             mcq_column[c]: mcq_xpoint[0..31][c] --push, progress--> mcq_osched[c]
                                     |           <--commands--------
             m_axis[c] <- mcq_colread[c] <--read tree, 3 stages-- mcq_xpoint[0..31][c]
                                     |
             APB4, irq <-> mcq_cfg;  mcq_reset makes the domain resets
```

A column of 32 crosspoints with its scheduler and column reader is the
physical unit (`mcq_column`), as in the reference switch chip. The
specification is in `doc/interface.rst` (ports, packets, credit protocol,
registers, resets) and `doc/architecture.rst` (units, pipelines, RAMs,
budgets). The review of the plan is in `doc/design_review.rst`. Software
includes `sw/mcq_regs.h`.

## Features

| Feature | State |
|---|---|
| 32 ingress and 32 egress AXI4-Stream ports of 256 bits, credit sideband, APB4, interrupt | Built |
| Header checks with header CRC, discard-marked writes, protocol-error drops | Built |
| Length-mismatch closing, link-gap truncation with errored filler | Built |
| Crosspoints with per-class circular regions, descriptor SECDED, credit-violation check | Built |
| Round-robin output scheduler, lookahead, back-to-back one-word packets | Built |
| Three-stage read tree, data SECDED, poison marking, no-gap egress | Built |
| Cumulative 8-bit counts, changed-first pick, forced sweep, CRC-16, mode and epoch | Built |
| Unicast and multicast in one-class mode, store-and-forward | Built and tested at 32 ports |
| Shadow registers with row, column and global commit | Built |
| Core and link resets, each alone, in mid-traffic | Built and tested |
| Classes 2 and 4 per row, byte-deficit round robin, cut-through | Built and tested at 32 ports, byte shares off with small quanta (see known issues) |
| Column drain of a disabled output with the stuck-egress rule, row-drain and timeout discards in the column | Built, tested in the scheduler's unit test |
| Row drain, repartition with mode and epoch change, input disable | Built, tested at 4 ports |
| Head-of-line timeout | Built, one directed test at 4 ports |
| Statistics counters per port and class, interrupt aggregation, `ECC_INJECT` | Built, tested in the statistics unit test |

The port count is set per build by the define `MCQ_NUM_PORTS` (32 by default,
4 for the small build).

## Running

The tools are Verilator 5.052, slang, Yosys with `read_slang`, Verible, rumur
and Python 3 with cocotb 2.1, cocotbext-axi and cocotbext-apb. `make synth`
also needs the OpenROAD flow scripts with the ASAP7 platform (found through
`FLOW_HOME`) and OpenSTA. `.ci/run`
installs the Debian and Python packages into `build/`, checks the EDA tools
on the path, runs the test command below and then `make mutants`.

The test command is:

```
make lint test elab
```

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang `-Wextra -Werror` on the 32-port and 4-port builds, again with the bound checkers, and slang on the 32-port build with the RAM macros |
| `make test` | Unit tests of `mcq_xpoint` and `mcq_osched`, then the top-level tests (`dv/Makefile` lists them), with assertions on and random initial state |
| `make elab` | Yosys elaboration of the 4-port design whole and the 32-port design split at the column, failing on any latch, loop, undriven or multiply driven net |
| `make measure` | The top-level tests behind the measured results, at 32 ports on full windows (outside CI) |
| `make model` | The two Murphi models of the credit protocol (outside CI) |
| `make mutants` | The mutant table applied to copies of the RTL, each run against its test |
| `make synth` | Synthesis of the 32-port design with the crosspoint RAMs as ASAP7 macros, and OpenSTA at the slow and fast corners for every unit (outside CI) |

`make -C dv top TOP_TESTS="test_smoke:4"` runs one module at 4 ports. `make
test` runs the 32-port throughput and credit-loss tests on windows of 3,000
link cycles and the class tests at 4 ports, to keep CI short. `make measure`
runs them at 32 ports on windows of 20,000 link cycles, with all 1,024
input-output pairs for the cut-through latency and 1,000 class 0 probes.
`dv/Makefile` sets every window, and you can override any of them on the
command line (`WINDOW=20000`, for example).

## Measured results

Figures below are at 32 ports with seed 1 unless the row says otherwise, and
the last column names the make target that measured each one. `make measure`
uses a throughput and byte-share window of 20,000 link cycles after 2,000 of
warm-up, 6,000 link cycles of credit loss, all 1,024 input-output pairs for
the latency, and 1,000 class 0 probes. The first test of each module fails
its scoreboard on the filler words sent at power-up (see known issues), and
its figure is unaffected.

| Figure | Target | Measured | Test | Make |
|---|---|---|---|---|
| Unloaded cut-through latency, first word in to first word out, every one of the 1,024 pairs, 10-word packets, threshold 1 | at most 30 core cycles | worst 26.5 core cycles (23 link cycles), mean 26.0 | `test_cut_through_pairs` | `make measure` |
| The same at threshold 15, where the packet is complete first | none | worst 36.9, mean 36.0 core cycles | `test_cut_through_pairs` | `make measure` |
| The same in store-and-forward | none | worst 35.7, mean 35.7 core cycles | `test_cut_through_pairs` | `make measure` |
| Class 0, first word in to first word out, classes 1 to 3 at full load from every input to every output, egress ready | at most 52 core cycles | worst 49.5 core cycles over 1,000 probes, mean 37.6 | `test_class0_bound` | `make measure` |
| Byte shares of classes 1 to 3 overloading one output, quanta 20, 40 and 80 (80 to 320 bytes), random sizes | each within 3% of 1:2:4 | 1.51, 0.91 and 0.92 times the quantum share (missed) | `test_byte_shares` | `make measure` |
| Byte shares, quanta 60, 120 and 240, at 4 ports over 6,000 link cycles | each within 3% of 1:2:4 | 1.011, 0.997 and 0.999 times the quantum share | `test_byte_shares_large` | `make test` |
| Uniform random unicast at 95% load, four classes, 96-link-cycle round trip, worst output | at least 99% of offered load | 99.89% (19,162 of 19,184 words), mean 99.99% | `test_uniform_four_classes` | `make measure` |
| Lost credit word healed, one word in 500 dropped or corrupted, two-class rows | within 64 link cycles | worst 25 link cycles (408 words lost), 37 for a count lost twice | `test_credit_loss_two_classes` | `make measure` |
| The same, four-class rows | within 64 link cycles, 128 for a count lost twice | worst 45 link cycles (422 words lost), 43 for a count lost twice | `test_credit_loss_four_classes` | `make measure` |
| Permutation, 10-word packets, one class | at least 99% of line rate | 100.0% on every output (20,000 of 20,000 words) | `test_permutation_max` | `make measure` |
| Permutation, random sizes, one class | at least 99% of line rate | 99.99% or more on every output (worst 19,999 of 20,000 words) | `test_permutation_random` | `make measure` |
| Uniform random unicast at 95% load, one class, worst output | at least 99% of offered load | 99.93% (19,088 of 19,102 words), mean 100.0% | `test_uniform` | `make measure` |
| Lost credit word healed, one word in 500 dropped or corrupted, one class | within 64 link cycles | worst 13 link cycles (382 words lost), 12 for a count lost twice, no bad count accepted | `test_credit_loss` | `make measure` |
| Switch share of the credit loop | at most 24 link cycles | 22.5 to 23.5 link cycles | `test_credit_loop` | `make measure` |
| One-word packets from all 32 inputs to one output | no idle egress cycle while packets wait | 0 idle cycles | `test_one_word_burst` | `make test` |
| One crosspoint streaming one-word packets | back-to-back egress | 0 idle cycles | `test_one_xp_stream` | `make test` |

`make mutants` applies the 30 rows of `dv/mutants/mutants.tsv`, deliberate
test bugs, each to a copy of the RTL and runs its test: 26 are killed, 3 are
proved equivalent by eqy (m14, m17, m24, configs in `dv/mutants/eqy/`; m17
at 4 ports, m24 only on the row-bus fields qualified by their valid bit) and 1 is waived
(m23, a credit-return width that could only matter if the link clock were
faster than the core clock, with its reason in `dv/mutants/waivers.tsv`).

## Synthesis and timing

`make synth` synthesizes the 32-port design on ASAP7 (RVT cells) with the
crosspoint RAMs as `fakeregfile_128x64` macros, and times every unit with
OpenSTA at the slow corner (SS, 0.63 V, 100 C) and the fast corner (FF,
0.77 V, 25 C), with a 450 MHz core clock and a 390.625 MHz link clock.
Each unit is synthesized once and timed alone with the units it contains.
The top is timed with timing models of the column and the port.
`doc/architecture.rst` (Synthesis and timing) gives the method and the
constraints. A run takes about an hour on three cores, most of it in the
scheduler's synthesis and the column's timing. The figures below are for the
RTL before `mcq_contain` and `mcq_stats` were added.

The table lists the cells, flops and macros of each unit without the units
it contains, and the worst slack of each unit with the units it contains.
Setup slack is at the slow corner and hold slack at the fast corner.
Crossing is the worst slack of the paths between the two clocks, which are
bounded at one core period. The timing is taken before placement, with ideal
clocks, no wire load and no reset paths, so every slack is an upper bound.

| Unit | Instances | Cells | Flops | Macros | Area (um2) | Setup, core (ps) | Setup, link (ps) | Crossing (ps) | Hold, core (ps) | Hold, link (ps) |
|---|---|---|---|---|---|---|---|---|---|---|
| mcq_top | 1 | 249 | 11 | 0 | 28 | 1167 | 1554 | - | 37 | 37 |
| mcq_column | 32 | 38 | 5 | 0 | 5 | 917 | 1646 | 1503 | 19 | 49 |
| mcq_port | 32 | 0 | 0 | 0 | 0 | 1050 | 1602 | 1122 | 37 | 49 |
| mcq_xpoint | 1024 | 4876 | 343 | 6 | 2236 | 921 | - | - | 19 | - |
| mcq_osched | 32 | 104181 | 16246 | 0 | 13597 | 917 | - | - | 49 | - |
| mcq_colread | 32 | 27166 | 8094 | 0 | 4794 | 1486 | 1646 | 1503 | 37 | 49 |
| mcq_ingress | 32 | 22815 | 6303 | 0 | 3848 | 1050 | 1602 | 1122 | 37 | 49 |
| mcq_credit | 32 | 11190 | 2023 | 0 | 1634 | 1353 | 1702 | 1422 | 37 | 49 |
| mcq_cfg | 1 | 24922 | 3705 | 0 | 3322 | 1167 | - | - | 48 | - |

No path fails at either corner. The whole design has 10.3 million cells,
1.40 million flops and 6,144 macros, in 3.06 mm2 of cell and macro area.

The descriptor windows of the output scheduler (8 entries per crosspoint and
class, 128 windows per column) hold 15,104 flops per column. That is 93% of
the scheduler's flops and 43% of the column's 35,321, but only about
5,500 um2 (6%) of the column's area, most of which is the crosspoint macros.

## Credit-protocol models

`make model` runs two Murphi models with rumur (C compiled with `-O2
-mcx16`), each in under two minutes. `doc/architecture.rst` (Protocol models)
lists their sizes, checks, findings and decisions.

| Model | What it checks | Result |
|---|---|---|
| `model/credit_protocol.m` | One adapter, one crosspoint with two classes, lossy sideband, drains: no overfill, no free of space that is not free, agreement when quiet, no count aliasing, no deadlock | No violation |
| `model/column_pipeline.m` | Crosspoint push, tags, progress export, scheduler windows, commands, egress credits and timeout requests, cycle by cycle: no read past the write pointer, no packet both read and discarded, in-order frees, no deadlock | No violation (two configurations) |

The models leave out the credit unit's group choice and sweep, four classes,
multicast, byte-deficit arbitration, store-and-forward columns, descriptor
ECC, the read tree and egress timing, truncation inside a packet of more than
two words, and two rows with two classes each (the last two did not finish
within five minutes).

## Known issues

Each line is a feature not built yet, a target not met or not measured, a
test that fails, or a weakness found by a test, a model or by reading.

- At 32 ports `test_contain` runs only `test_output_disable_live` (400 link
  cycles of load) and `test_multicast_held_output` (a hold of 1,000 link
  cycles), and `test_resets` runs the core and link resets with 600 link
  cycles of traffic and leaves out the register sweep of
  `test_core_reset_forwarded_access`. The other containment tests (stuck
  egress, input disable, head-of-line timeout, link loss, one-word burst,
  both resets and the credit-violation counters) and the 99% target of the
  held multicast run complete at 4 ports only. `MCQ_CONTAIN_FULL=1
  MCQ_CONTAIN_CYCLES=1000 MCQ_HOLD_CYCLES=10000 MCQ_TIMEOUT_TICKS=2` and
  `MCQ_RESET_FULL=1 MCQ_RESET_CYCLES=1500` give the full runs at 32 ports.
  The short runs took 138 s (`test_contain`) and 105 s (`test_resets`) on a
  loaded 8-core machine, against about 13 minutes for the full containment
  run.
  The 99% target for the other outputs is checked only over a full hold,
  because over a short hold one packet at the edge of the window moves the
  figure by about 1%.
- At 32 ports the statistics check reads every counter that the model
  expects to be nonzero, the switch-wide counters and one whole port in turn,
  so a counter that moves where the model expects zero is caught only through
  the switch-wide counters or when its port is read whole.
- Classes 1 to 3 do not share bytes in proportion to their quanta when the
  quanta are smaller than the packets. With quanta of 20, 40 and 80 (80 to
  320 bytes) and random sizes, class 1 takes 1.51 times its share at 32
  ports, and the expected failure `test_byte_shares` shows it. With quanta of
  60, 120 and 240 every share is within 1%.
- In four-class mode a count whose healing word is lost as well can take up
  to 128 link cycles to arrive, the known limit of the specification (Credit
  sideband). The credit-loss tests hold such double losses to that limit and
  every single loss to 64 link cycles.
- `bash .ci/run` on a clean clone took 36 minutes on an 8-core machine
  against the aim of ten, before `make test` moved to short windows: about
  22 for `make lint test elab`, mostly the 32-port throughput tests, and 12
  for `make mutants`. With the short windows, the unit tests took about 4
  minutes and the top-level tests 19 minutes with two modules at once
  (`PARALLEL=2`), on the same machine while other builds kept it at a load
  of about 10, where a 32-port model ran at 20 to 30 link cycles per second.
  The whole `.ci/run` has not been timed again.
- The port count is a build define (`MCQ_NUM_PORTS`) instead of a top-level
  parameter, because Verilator 5.052 cannot compile a parameterized module
  as a hierarchical block, and the 32-port model does not build in useful
  time without hierarchical blocks.
- The 32-port elaboration is split at the column, so loops that cross
  columns are checked in the 4-port elaboration only.
- Coverage, formal proofs (SymbiYosys) and `make pnr` are not built.
  `make synth` times the design before placement only, and the top is timed
  through timing models of the column and the port, because the 32-port
  netlist does not fit in memory in one OpenSTA run.
- The simulation builds use the behavioral RAM array, so the RAM macro model
  and the wrapper's macro path are not run by `make test`.
- The protocol models leave out two rows with two classes each and truncation
  inside a packet of more than two words (each ran past five minutes), and
  the epoch rule for back-to-back drains has no directed test.
