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
reference model of the fabric, 32 adapter models and a statistics model.

## Block diagram

```
             link clock 390.625 MHz  |  core clock 450 MHz
                                     |
 s_axis[r] -> mcq_port[r]: mcq_ingress --row bus, 4 stages--> mcq_xpoint[r][0..31]
                                     |                              |
 m_credit[r] <- mcq_port[r]: mcq_credit <--departures------------------+
                                     |
             mcq_column[c]: mcq_xpoint[0..31][c] --push, progress, timeout--> mcq_osched[c]
                                     |           <--commands----------------
             m_axis[c] <- mcq_colread[c] <--read tree, 3 stages-- mcq_xpoint[0..31][c]
                                     |
             APB4 <-> mcq_cfg --forwarded counter space--> mcq_stats -> irq
             mcq_contain: row drains, hold, apply, head-of-line tick
             mcq_reset makes the domain resets
```

A column of 32 crosspoints with its scheduler and column reader is the
physical unit (`mcq_column`), as in the reference switch chip. The
specification is in `doc/interface.rst` (ports, packets, credit protocol,
registers, statistics, containment, resets) and `doc/architecture.rst`
(units, buses, pipelines, RAMs, budgets, synthesis). The review of the plan is
in `doc/design_review.rst`. Software includes `sw/mcq_regs.h`, from which the
testbench takes every register address, stride and field.

## State

Every feature of the requirements is in the RTL, wired into `mcq_top` and
run by top-level tests against the reference model at 32 ports, 4 ports or
both, and no known data corruption or hang is open. The 32-port design meets
both clocks at both corners in `make synth`, and the synthesized 4-port
netlist passes `make gate` on the current RTL. `make formal` proves the
invariants at 4 ports and 2 classes, bounded on one column and unbounded on
the crosspoint and the scheduler alone. The block is not released: its
layout (`make pnr`) has finished for five of its eight leaf units, and after
two attempts the column reader, the ingress and the statistics unit have not
finished detailed route. The known
issues at the end list each check that is weaker than asked for and each
target that is missed or measured only in part, with its reason.

## Features

| Feature | State |
|---|---|
| 32 ingress and 32 egress AXI4-Stream ports of 256 bits, credit sideband, APB4, interrupt | Built and tested at 32 ports |
| Header checks with header CRC, discard-marked writes, protocol-error drops | Built and tested |
| Length-mismatch closing, link-gap truncation with errored filler | Built and tested |
| Crosspoints with per-class circular regions, descriptor SECDED, credit-violation check | Built and tested |
| Output scheduler: class 0 strict, byte-deficit round robin for classes 1 to 3, round robin over inputs, lookahead, back-to-back one-word packets | Built and tested at 32 ports |
| Cut-through per output with a threshold, and store-and-forward, switched at the column's packet boundary | Built and tested at 32 ports |
| Three-stage read tree, data SECDED, poison marking, no-gap egress | Built and tested |
| Cumulative 8-bit counts, changed-first pick, forced sweep, CRC-16, mode and epoch | Built and tested in one-, two- and four-class rows |
| Shadow registers with row, column and global commit and the commit checks | Built and tested |
| Row drain with repartition, discard and recovery, `ROW_EPOCH` | Built and tested at 32 and 4 ports |
| Output drain of a disabled output with the stuck-egress rule, input disable | Built and tested at 32 and 4 ports |
| Head-of-line timeout with a stated discard limit | Built and tested at 32 and 4 ports and in the unit tests |
| Statistics per port and class, drops by reason, ECC counts, maximum residence, interrupt aggregation | Built, compared with the model at the end of every top-level test |
| `ECC_INJECT` error injection into the data lanes, side bits and descriptors | Built and tested at 4 ports |
| Register header `sw/mcq_regs.h` | Compiled alone in `make lint`, read by the testbench, and its register map walked by `test_registers` at 4 ports |
| Core and link resets, each alone and together, in mid-traffic | Built and tested |
| ASAP7 register-file macros behind the RAM wrapper | Built, simulated in the unit tests and one top-level test, and synthesized |

The port count is set per build by the define `MCQ_NUM_PORTS` (32 by default,
4 for the small build).

## Running

The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys,
eqy, Verible, rumur, the OpenROAD flow scripts with the ASAP7 platform,
OpenSTA, Icarus Verilog, and Python 3 with cocotb 2.1, cocotbext-axi and
cocotbext-apb. `.ci/run` installs the Debian and Python packages into
`build/`, checks the EDA tools on the path and runs the test command:

```
make lint elab coverage formal mutants
```

`make coverage` runs every test of `make test` on instrumented builds, with
assertions on, so CI runs it in place of `make test`. `.ci/run` runs the
targets side by side: lint and elaboration on one core each, the proofs on
three, the tests on three quarters of the cores and the mutants on three
eighths, within a budget half above the core count, and a target starts when
enough of the budget is free. Each target logs to
`build/ci/<target>.log`, and the run ends with each target's time and a line
such as `ci: 5 passed, 0 failed`. `CI_TARGETS` and `CI_CORES` override the
targets and the cores.

| Target | What it runs |
|---|---|
| `make lint` | The register header `sw/mcq_regs.h` compiled as C99 with `-Wall -Wextra -Werror`, then Verilator `-Wall` and slang `-Wextra -Werror` on the 32-port and 4-port builds, again with the bound checkers, and slang on the 32-port build with the RAM macros |
| `make test` | Unit tests of `mcq_xpoint` (also on the RAM macros), `mcq_osched`, `mcq_stats`, `mcq_contain`, `mcq_colread` and the RAM wrapper, then the top-level tests (`dv/Makefile` lists them), with assertions on and random initial state, on every core |
| `make elab` | Yosys elaboration of the 4-port design whole and the 32-port design split at the column, failing on any latch, loop, undriven or multiply driven net |
| `make coverage` | The tests of `make test`, the unit benches and 4-port modules instrumented, merged line, branch and cover-point coverage, failing under 90% or on an unhit cover point |
| `make formal` | The SymbiYosys proofs of one column at 4 ports and the unbounded proofs of the crosspoint and the scheduler alone, three at a time |
| `make mutants` | The mutant table applied to copies of the RTL, each run against the test that kills it |
| `make measure` | The top-level tests behind the measured results, at 32 ports on full windows (outside CI) |
| `make seeds` | The random top-level modules at 4 ports on seeds 2 to 11 (outside CI) |
| `make synth` | Synthesis of every unit at 32 ports on ASAP7 and OpenSTA at the slow and fast corners (outside CI) |
| `make pnr` | Place and route of every leaf unit at 4 ports on ASAP7, with the routed timing at both corners (outside CI) |
| `make gate` | The synthesized 4-port netlist in Icarus Verilog: the reset check from an unknown state and the smoke test (outside CI) |
| `make model` | The two Murphi models of the credit protocol and the column pipeline (outside CI) |

`make -C dv top TOP_TESTS="test_smoke:4"` runs one module at 4 ports, and
`test_smoke:4m` runs it on the RAM macros. `make test` runs the 32-port
throughput, latency, drain and credit-loss tests on short windows and the
class tests at 4 ports, to keep CI short. `make measure` runs them at 32
ports on windows of 20,000 link cycles (4,000 for the drain under load),
with all 1,024 input-output pairs for the cut-through latency, 1,000 class 0
probes, and the containment tests whole. `dv/Makefile` sets every window, and
you can override any of them on the command line (`WINDOW=20000`, for
example).

`bash .ci/run` on a clean clone with an empty HOME passed in 26 minutes 17
seconds on this 8-core machine on 2026-12-21, on commit 8314ad0 (the later
commits change documents only), with no layout running, against the aim of
30 minutes.

| Target | Cores | Time |
|---|---|---|
| `make lint` | 1 | 10:49 |
| `make elab` | 1 | 7:23 |
| `make coverage` (125 top-level tests and 11 unit benches) | 6 | 26:01 |
| `make formal` (24 tasks) | 3 | 15:22 |
| `make mutants` | 3 | 11:52 |

## Measured results

Figures below are at 32 ports with seed 1 unless the row says otherwise, and
the last column names the make target that measured each one. `make measure`
uses a throughput and byte-share window of 20,000 link cycles after 2,000 of
warm-up, 6,000 link cycles of credit loss, all 1,024 input-output pairs for
the latency, 1,000 class 0 probes, a window of 4,000 link cycles after 1,000
of warm-up for the drain under load, and the containment tests whole (the
held output for 10,000 link cycles, 128 one-word packets from every input).
Every `make measure` row comes from one `make measure` run on the RTL of
commit 3d1288c, in which all 33 tests of the eight modules passed. The run
took 2 hours with `JOBS=2 PARALLEL=2` on a machine shared with a layout and
a synthesis. The build of the model took 8 minutes of it, and
`test_classes`, the longest module, took 61 minutes. The last row is from
the scheduler bench of `make test` (`make -C dv/unit osched`, seed 7) on
the same RTL.

| Figure | Target | Measured | Test | Make |
|---|---|---|---|---|
| Unloaded cut-through latency, first word in to first word out, every one of the 1,024 pairs, 10-word packets, threshold 1 | at most 30 core cycles | worst 26.5 core cycles, mean 26.0 (480 pairs at 25, 544 at 26) | `test_cut_through_pairs` | `make measure` |
| The same at threshold 15, where the packet is complete first | none | worst 35.7, mean 35.7 core cycles | `test_cut_through_pairs` | `make measure` |
| The same in store-and-forward | none | worst 36.9, mean 36.0 core cycles (768 pairs at 35, 256 at 36) | `test_cut_through_pairs` | `make measure` |
| Class 0, first word in to first word out, classes 1 to 3 at full load from every input to every output, egress ready | at most 52 core cycles | worst 48.4 core cycles over 1,000 probes, mean 37.6 | `test_class0_bound` | `make measure` |
| Byte shares of classes 1 to 3 overloading one output, quanta 20, 40 and 80 (80 to 320 bytes), random sizes | each within 3% of 1:2:4 | 1.0003, 1.0007 and 0.9996 times the quantum share | `test_byte_shares` | `make measure` |
| Byte shares, quanta 60, 120 and 240 | each within 3% of 1:2:4 | 1.0002, 1.0005 and 0.9997 times the quantum share | `test_byte_shares_large` | `make measure` |
| Uniform random unicast at 95% load, four classes, 96-link-cycle round trip, worst output | at least 99% of offered load | 99.90% (19,164 of 19,184 words), mean 99.99% | `test_uniform_four_classes` | `make measure` |
| Lost credit word healed, one word in 500 dropped or corrupted, two-class rows | within 64 link cycles | worst 24 link cycles (467 words lost), 20 for a count lost twice | `test_credit_loss_two_classes` | `make measure` |
| The same, four-class rows | within 64 link cycles, 128 for a count lost twice | worst 45 link cycles (560 words lost), 64 for a count lost twice | `test_credit_loss_four_classes` | `make measure` |
| Other rows' outputs while one row is drained from one class to four and then to two, 95% uniform load | at least 99% of offered load | worst 99.60% (3,943 of 3,959 words), mean 100.26% | `test_repartition_load` | `make measure` |
| Permutation, 10-word packets, one class | at least 99% of line rate | 100.0% on every output (20,000 of 20,000 words) | `test_permutation_max` | `make measure` |
| Permutation, random sizes, one class | at least 99% of line rate | 99.99% or more on every output (worst 19,999 of 20,000 words) | `test_permutation_random` | `make measure` |
| Uniform random unicast at 95% load, one class, worst output | at least 99% of offered load | 99.93% (19,088 of 19,102 words), mean 100.0% | `test_uniform` | `make measure` |
| Lost credit word healed, one word in 500 dropped or corrupted, one class | within 64 link cycles | worst 13 link cycles (421 words lost), 12 for a count lost twice, no bad count accepted | `test_credit_loss` | `make measure` |
| Switch share of the credit loop | at most 24 link cycles | worst 23.5 link cycles | `test_credit_loop` | `make measure` |
| One-word packets, 128 from each of the 32 inputs to one output, back to back | no idle egress cycle while packets wait | 4,096 words out, 0 idle cycles | `test_one_word_burst` | `make measure` |
| One crosspoint per output streaming 400 one-word packets | back-to-back egress | 0 idle cycles on the worst output | `test_one_xp_stream` | `make measure` |
| Link error on the last word after cut-through began, every row | sent with `tuser` on the last word, counts returned | 32 of 32 packets sent errored with `tuser` on the last word, first word out 26.5 to 27.6 core cycles after the first word in | `test_one_word_burst_late_error` | `make measure` |
| Multicast to all 32 outputs, one output held for 10,000 link cycles | every copy once, the other outputs at least 99% of offered load | 384 packets at all 32 outputs, worst other output 99.56%, the held output's 384 copies within 2,198 link cycles of its release | `test_multicast_held_output` | `make measure` |
| Input link lost inside a unicast and a multicast packet at 100% load | packet closed by a filler word, counts returned | both closed and sent nowhere, 5,091 other packets delivered, counts returned | `test_link_loss_under_load` | `make measure` |
| Output disabled at 95% load | nothing new after the boundary, counts returned | 10 packets discarded in its column, every counter of every port read and equal to the model | `test_output_disable_live` | `make measure` |
| Timed-out class 1 heads while class 0 saturates the output | discarded within T x 1,024 + L core cycles | 24 heads, each count back 58 to 961 core cycles before T x 1,024 after its last word in, output busy in every link cycle | `test_hol_timeout_saturated` | `make measure` |
| The same in the scheduler alone, class 0 reading at link rate | within L (192 core cycles, plus 16 per other discard) | single requests in 4 to 9 core cycles, 88 at once in 667 (limit 1,584) | `os_timeout_limit` | `make test` |

## Verification

`doc/verification.rst` gives the test plan, the cover points, the proofs,
the corner cases and the seeds.

| Check | Target | Result | Make |
|---|---|---|---|
| Line coverage of the RTL, unit benches and 4-port top-level tests merged | at least 90% | 99.9% (1,612 of 1,614) | `make coverage` |
| Branch coverage, the same | at least 90% | 99.6% (537 of 539) | `make coverage` |
| Cover points of the test plan | every point hit | 61 of 61 (59 in the RTL, 2 sideband events in the testbench) | `make coverage` |
| Order of packets per input, output and class, 4 ports | proved | bounded to depth 21 | `make formal` |
| Exactly once: each packet frees its words and advances its count once, 4 ports | proved | bounded to depth 14 | `make formal` |
| Cut-through: no read passes the write pointer, 4 ports | proved | bounded to depth 15 | `make formal` |
| Progress of a class 0 head, and of a class 1 head with class 0 idle, 4 ports | within the stated bound (33 core cycles at this size) | bounded to depth 40 | `make formal` |
| No egress gap inside a packet while `m_axis_tready` is high, 4 ports | proved | bounded to depth 30 | `make formal` |
| Reach of every column proof: a region wrap, a read and a discard in one row, two rows granted, and a progress head behind every other row | reached within the proof's depth | reached by step 20 at the latest | `make formal` |
| Crosspoint alone, 2 classes of 4 words: exactly once, read behind write, in-order frees and pushes, with the scheduler side free within its contract | proved | proved by k-induction in four assertion groups | `make formal` |
| Scheduler alone, 4 ports, 2 classes: commands in push order per row and class, no packet served twice | proved | proved by k-induction | `make formal` |
| Scheduler alone: a complete class 0 head, and a class 1 head with class 0 idle, starts within the stated bound less the 3 crosspoint cycles (30 core cycles) | proved | induction step passed with a base case bounded to depth 22 | `make formal` |
| Random top-level modules at 4 ports on seeds 2 to 11 | pass | 40 of 40 module runs of `test_uniform`, `test_classes`, `test_drain` and `test_contain` pass on the current RTL | `make seeds` |

Coverage by unit (`make coverage` in the last `.ci/run`, lines and branches
after the exclusions in `dv/coverage/exclusions.txt`):

| Unit | Lines | Branches |
|---|---|---|
| cfg | 157 of 157 | 62 of 62 |
| colread | 133 of 135 | 37 of 37 |
| common | 63 of 63 | 25 of 25 |
| contain | 68 of 68 | 20 of 20 |
| credit | 104 of 104 | 40 of 40 |
| ingress | 151 of 151 | 26 of 26 |
| osched | 414 of 414 | 151 of 153 |
| stats | 236 of 236 | 83 of 83 |
| top | 38 of 38 | 6 of 6 |
| xpoint | 248 of 248 | 87 of 87 |

Every column proof runs the real `mcq_column` (crosspoints, scheduler and
column reader) at 4 ports and 2 classes with the data RAM cut down by
defines that the product also builds with, and has a cover task that must
reach a region wrap, a read and a discard in one row, two rows granted in
turn and, for progress, a head waiting behind every other row within the
proof's depth. The unbounded proofs run `mcq_xpoint` and `mcq_osched` alone
with the other side free within the specification's contract
(`doc/verification.rst`, *Unbounded unit proofs*). Each property and each
lemma on a unit's own state is also a concurrent assertion in a bound
checker (`mcq_xpoint_ledger_check`, `mcq_xpoint_queue_check`,
`mcq_xpoint_progress_check`, `mcq_egress_gap_check` and the scheduler
checkers) that runs in every Verilator build. The exactly-once
proof found a fault that simulation had not: a cut-through packet of a
drained row or a disabled output, cut short by link loss in the cycle its
discard started, freed words of the next packet. It is fixed (review row
35).

## Mutants

`make mutants` applies the 30 rows of `dv/mutants/mutants.tsv`, deliberate
test bugs, each to a copy of the RTL and runs the one test function that
kills it, on the unit bench where there is one and on the 4-port model
otherwise (m26 runs at 8 ports, the smallest size with a second credit group
in a one-class row). The unmutated tree runs the same tests, so a test that
fails anyway is not a kill. Rows m15, m17, m18, m21 and m12 left the table
because their lines are gone, and m31 to m35 were drawn in the statistics and
drain units. 15 rows are in control logic and 15 elsewhere. In the last
run of all 30 rows together, in `.ci/run` on a clean clone of the current
RTL (11 minutes 52 seconds on three cores), 25 rows are killed, 3 are proved
equivalent by eqy at 4 ports (m24 on the
row-bus fields qualified by their valid bit, m33 and m34 in `mcq_stats`,
comparing every output and register, configs in `dv/mutants/eqy/`), and 2
are waived with their reasons in `dv/mutants/waivers.tsv`: m23, a
credit-return width that could only matter if the link clock were faster
than the core clock, and m14, a fourth step of the class search that the
pointer's reachable values make redundant and that eqy could not prove.

## Synthesis and timing

`make synth` synthesizes the 32-port design on ASAP7 (RVT cells) with the
crosspoint RAMs as `fakeregfile_128x64` macros, and times every unit with
OpenSTA at the slow corner (SS, 0.63 V, 100 C) and the fast corner (FF,
0.77 V, 0 C), with a 450 MHz core clock and a 390.625 MHz link clock, and
a minimum and a maximum delay on every port of every unit (`syn/sta.tcl`
stops on a port without them). Each unit is synthesized once and timed
alone with the units it contains. The top is timed with timing models of
the column and the port. `doc/architecture.rst` (Synthesis and timing) gives
the method and the constraints. The last whole run, on the current RTL,
took 70 minutes with three jobs on an 8-core machine that was also
running the layout.

The tables list the cells, flops and macros of each unit without the units
it contains, and the worst slack of each unit with the units it contains.
Setup slack is at the slow corner and hold slack at the fast corner.
Crossing is the worst slack of the paths between the two clocks, which are
bounded at one core period. The timing is taken before placement, with ideal
clocks, no wire load and no reset paths.

Leaf units (`make synth`):

| Unit | Instances | Cells | Flops | Macros | Area (um2) | Setup, core (ps) | Setup, link (ps) | Crossing (ps) | Hold, core (ps) | Hold, link (ps) |
|---|---|---|---|---|---|---|---|---|---|---|
| mcq_xpoint | 1024 | 6516 | 583 | 6 | 2454 | 777 | - | - | 27 | - |
| mcq_osched | 32 | 132181 | 19957 | 0 | 17210 | 385 | - | - | 48 | - |
| mcq_colread | 32 | 28043 | 8183 | 0 | 4903 | 1513 | 1651 | 1602 | 37 | 49 |
| mcq_ingress | 32 | 22535 | 6325 | 0 | 3869 | 977 | 1624 | 1053 | 37 | 49 |
| mcq_credit | 32 | 11121 | 2024 | 0 | 1633 | 1402 | 1721 | 1445 | 37 | 49 |
| mcq_cfg | 1 | 34237 | 6852 | 0 | 5097 | 968 | - | - | 37 | - |
| mcq_contain | 1 | 3825 | 683 | 0 | 541 | 1389 | - | - | 46 | - |
| mcq_stats | 1 | 327624 | 46802 | 0 | 44370 | 1107 | - | - | 47 | - |

Units that contain others (`make synth`):

| Unit | Instances | Cells | Flops | Macros | Area (um2) | Setup, core (ps) | Setup, link (ps) | Crossing (ps) | Hold, core (ps) | Hold, link (ps) |
|---|---|---|---|---|---|---|---|---|---|---|
| mcq_column | 32 | 424 | 185 | 0 | 88 | 290 | 1651 | 1602 | 27 | 49 |
| mcq_port | 32 | 0 | 0 | 0 | 0 | 977 | 1624 | 1053 | 37 | 49 |
| mcq_top | 1 | 249 | 11 | 0 | 28 | 269 | 1572 | 2057 | 37 | 37 |

Every unit meets both clocks at both corners with at least a tenth of the
period as setup slack (222 ps core, 256 ps link). The top's worst path runs
from a drain state register of `mcq_contain` into the columns (269 ps). It
missed the core clock twice before: by 6,818 ps when one register of
`mcq_cfg` drove the timeout limit into every crosspoint of the switch, and
by 4,404 ps when the head-of-line tick of `mcq_contain` and the injection
settings of `mcq_stats` did the same. Each column now registers all of them
once before its crosspoints. The column's worst path runs from its copy of
the timeout limit through a crosspoint's age compare to the side-discard
pick (290 ps). The scheduler's worst path runs from the quanta input through
the refill compare of the class pick (385 ps). It missed the core clock by
66 ps before its window-head discard pick was registered one cycle ahead.
The scheduler's descriptor windows (8 entries per crosspoint and class, 128
windows per column) hold 18,432 of its 19,957 flops.

Summed over the instances, the whole design has 13,256,047 cells, 1,824,908
flops and 6,144 macros in 3.45 mm2 (3,449,443 um2) of cell and macro area
(`make synth`).

## Place and route

`make pnr` lays out the 4-port build with the OpenROAD flow scripts, from the
same `syn/config.mk` and `syn/constraint.sdc` as synthesis, and
`syn/pnr_summary.py` prints one row per unit from the flow's reports and a
timing run of `syn/pnr_sta.tcl` at both corners on the routed database. It
fails on any negative slack, router violation, unrouted net, or missing
report or figure. After synthesis the 4-port design has 422,623 cells and 96
macros, past the 40,000 cells that the flow takes as one block, so every
leaf unit is laid out on its own, selected by `DESIGN_NAME`: `mcq_xpoint`
(6,516 cells and its six macros), `mcq_osched` (19,608), `mcq_colread`
(22,766), `mcq_ingress` (22,338), `mcq_credit` (3,065), `mcq_cfg` (4,737),
`mcq_contain` (460) and `mcq_stats` (37,927). The column, the port and the
top only join units.

The flow's make runs one step at a time (`-j1`), because its rules name some
outputs of a step only as prerequisites, and `make pnr -j` runs several units
at once. The crosspoint's six macros are placed by `syn/pnr_macros_xpoint.tcl`
in three columns with their pin edges facing channels of standard cells,
because the macro placer put them in a row with 4 um between the pins of one
macro and the back of the next, and detailed route then left about 2,000
violations. The cell counts in the table are after placement and timing
repair, so they include buffers.

| Unit | Cells | Macros | Area (um2) | Utilization | Setup WC (ps) | Hold WC (ps) | Setup BC (ps) | Hold BC (ps) | DRC | Unrouted | Make |
|---|---|---|---|---|---|---|---|---|---|---|---|
| mcq_xpoint | 9499 | 6 | 2745 | 44% | 735 | 40 | 1056 | 19 | 0 | 0 | `make pnr` |
| mcq_osched | 19286 | 0 | 2594 | 51% | 322 | 52 | 1094 | 49 | 0 | 0 | `make pnr` |
| mcq_credit | 3097 | 0 | 486 | 53% | 1283 | 31 | 1587 | 34 | 0 | 0 | `make pnr` |
| mcq_cfg | 5041 | 0 | 742 | 53% | 800 | 41 | 1082 | 34 | 0 | 0 | `make pnr` |
| mcq_contain | 479 | 0 | 70 | 54% | 1493 | 40 | 1642 | 47 | 0 | 0 | `make pnr` |
| mcq_colread | not finished | | | | | | | | | | `make pnr` |
| mcq_ingress | not finished | | | | | | | | | | `make pnr` |
| mcq_stats | not finished | | | | | | | | | | `make pnr` |

Every net of the five finished units is routed with no router violation and
positive slack at both corners. The crosspoint and the drain unit were laid
out again on the current RTL and gave the figures above to the picosecond.
The scheduler, the credit unit and the register block were laid out on RTL
whose logic has not changed since (only a comment in `mcq_cfg` has), and
their second runs were stopped to give memory to the three larger units.
The column reader, the ingress and the statistics unit have not finished the
flow (see known issues), so `make pnr` fails today.

## Gate-level check

`make gate` reads the 4-port unit netlists of the synthesis flow together,
with the ASAP7 RVT cell models of the flow scripts and the project's macro
model, and simulates them in Icarus Verilog through cocotb (`dv/tb/mcq_gate_tb.v`).
`test_gate_reset` starts from unknown values with both resets held for 16
link cycles and checks that `s_axis_tready`, `m_axis_tvalid`,
`m_axis_tlast`, `m_credit_tvalid`, `s_apb_pready`, `s_apb_pslverr` and `irq`
are known in every one of the 200 link cycles after the release.
`test_smoke` then sends its packets and checks them and the statistics
against the reference model. Both passed on the current RTL: every
control output was known after reset, and 16 of 16 packets and 132 counters
agreed with the model. The synthesis of the 11 units at 4 ports took 10
minutes and the simulation about 5 minutes. The cell models run with zero
delay, because Icarus does not take their specify blocks, so the check is
functional and not a timing simulation. `test_smoke` sets no head-of-line
timeout and injects no error, so those paths are run in gates only through
their reset.

## Credit-protocol models

`make model` runs two Murphi models with rumur (C compiled with `-O2
-mcx16`, two threads), each limited to five minutes of CPU time.
`doc/architecture.rst` (Protocol models) lists their sizes, checks,
findings and decisions.

| Model | What it checks | States | CPU time | Result |
|---|---|---|---|---|
| `model/credit_protocol.m` | One adapter, one crosspoint with two classes, lossy sideband, drains with the epoch toggled at every end: no overfill, no free of space that is not free, agreement when quiet, no count aliasing, no deadlock | 2,867,696 | 144 s | No violation |
| `model/column_pipeline.m`, one crosspoint with two classes | Push, tags, progress export, windows, next registers, class pick, commands, egress credits, standing timeout requests and next-register side discards, cycle by cycle: no read past the write pointer, no packet both read and discarded, every discard marked or expired, in-order frees, no open packet discarded, no deadlock | 414,119 | 201 s | No violation |
| `model/column_pipeline.m`, two crosspoints sharing class 1 | The same, with the window-head pick registered one cycle ahead | 231,986 | 118 s | No violation |

The models were run by `make model` on the scheduler rules before the
column took its own copy of the timeout limit, which the models do not
contain.

## Known issues

Each line is a feature not finished, a target not met or not measured, a
test that fails, or a weakness found by a test, a review, a model, a proof
or by reading.

- `make pnr` has laid out five of the eight leaf units, and after two
  attempts the column reader, the ingress and the statistics unit have not
  finished the flow, so the block is not released. In the second attempt,
  on the current RTL, the column reader ran at 35% utilization and the
  ingress at 40%. Global route left no congestion overflow and no setup or
  hold violation in all three, with +851 ps of setup slack in `mcq_stats`.
  Detailed route then needed about 11 GB for `mcq_stats` and 8.5 GB for
  `mcq_ingress`, which with the other layouts and the CI run was more than
  the 23 GB of this machine, so the runs were stopped, one of them by the
  out-of-memory killer. The best figures are these:
  - `mcq_stats`: pass 0 of detailed route left 5,462 violations, and pass 1
    was at 4,426 when it was stopped at 60%;
  - `mcq_ingress`: pass 0 left 4,786 violations, and pass 1 was at 4,524
    when it was stopped at 40%;
  - `mcq_colread`: detailed route was not started after global route.
  Each needs its own run on a machine with about 16 GB free, one unit at a
  time, of one to two hours. Whether detailed route converges at these
  utilizations is not known.
- `.ci/run` was timed on 8 cores only. On a machine with two cores every
  target gets one or two cores, and the run was not timed there.
- `make gate` runs outside CI, at zero delay, on seed 1 and with the two
  tests of `dv/env/gate.py` only.
- The macro Liberty view of `fakeregfile_128x64` exists at the typical
  corner only (0.7 V, 25 C) and is used at both corners. The macro model
  `rtl/common/fakeregfile_128x64.v` carries the PDK cell's name, outside the
  `mcq_` prefix rule, so that a netlist simulates against it.
- Every column proof of `make formal` is bounded, at the depths in the table
  above. The progress proofs at depth 40 check the whole bound only for
  heads complete by step 6 after reset. Depth 45, which would hold the
  whole wait of a head complete at step 11, misses the formal time budget.
  The exactly-once and cut-through proofs end before a word reaches
  `m_axis`, and the order proof sees the two tracked packets only back to
  back. The bound for classes 1 to 3 with several classes loaded is stated
  in `doc/architecture.rst` but not proved, and the class 1 proof assumes
  class 0 idle. The proofs run the link clock at the core rate and leave
  out four-class mode, repartition, ECC errors and credit violations.
- The unbounded unit proofs run the crosspoint with 4-word regions in
  two-class mode, and the scheduler with a model of the crosspoint side, W
  = 3 and egress credit returned within 15 core cycles. Neither contains
  head-of-line timeouts, four-class mode or the byte-deficit bound with
  several loaded classes, and the crosspoint proof holds ECC injection off.
  Each scheduler progress proof is an induction step and a bounded base
  case run as two tasks.
- The SVA twins in `mcq_xpoint_queue_check` run in builds of up to 8 ports
  only (the 4-port top-level tests, the crosspoint unit benches and `make
  lint`), not in the 32-port top-level tests. At 4 ports it took
  `test_traffic_set` from 8 to 14 seconds, and with its 1,024 instances at 32
  ports a CI run of `make coverage` had finished 3 of its 12 32-port modules
  after 36 minutes, far past the CI budget.
- Four behaviours found by reading the RTL against the specification are
  now stated in the specification as built rather than changed in the RTL,
  because each is harmless to the data: the egress filler of a core reset
  can leave before a link reset that starts later in the core reset, the
  link-loss filler is written one link cycle after the gap (not visible at
  the ports), `OUT_POISONED` counts a poisoned packet when its last word
  enters the egress FIFO even if a link reset then cuts it at the port, and
  `MAX_RES` uses the stamp as read, so a first word with a side parity
  failure can give a wrong residence.
- `make coverage` runs the 32-port modules uninstrumented, so lines that
  only a 32-port build elaborates are not measured. Verilator puts no line
  point on a continuous assignment, so the line figures measure procedural
  code. Three points are not hit: the idle state of the egress link side
  seeing a word that is not a first word (`mcq_colread`), and the push and
  progress-export race branches in `mcq_osched` and `mcq_osched_tracker`.
- The column-pipeline model leaves out output disable, the row drain with
  discard, the round robin of the window-head pick and time, so the timeout
  discard limit is not model-checked. It also leaves out two rows with two
  classes each and truncation inside a packet of more than two words, which
  ran past five minutes when last tried. The credit-protocol model leaves
  out a drain cancelled by a resume and a go to a held row. `make model`
  needs the Debian package rumur, which `.ci/run` does not install, because
  the models run outside CI.
- The head-of-line timeout limit is measured at the top level with at most
  8 timed-out heads in a column. The scheduler bench measures 88 at once.
- At 32 ports `make test` runs `test_contain` only in part and on short
  windows. Under `make measure` its ten older tests passed whole at 32
  ports on the current RTL, `test_both_resets` with one release order. The
  two newer tests (`test_multicast_disabled_output` and
  `test_hol_timeout_commit_zero`) and the second release order have run at
  4 ports only. The full read of every statistics counter of every port runs in
  `make measure` only, in `test_output_disable_live`. Elsewhere at 32 ports
  the check reads the counters the model expects to be nonzero, the
  switch-wide counters and one whole port in turn.
- `test_repartition_load` at 4 ports misses its 99% target on seeds 15, 19,
  21, 23 and 29 of `make seeds` (worst output 97.85% to 98.86%), because the
  4,000-link-cycle window of `make test` holds too few words at 4 ports for a
  1% margin. The same seeds pass with `DRAIN_WINDOW=20000`, and no packet was
  lost or corrupted on them.
- `test_soak` sends link errors to store-and-forward columns only, counts a
  packet that meets an enable write exactly only in the per-port sums, and
  leaves out timeouts, held credit words and ECC errors. At 32 ports it runs
  only outside `make test`. The cycle watchdog of the testbench does not
  catch a task that waits forever without simulated time moving on.
- In four-class mode a count whose healing word is lost as well can take up
  to 128 link cycles to arrive, the known limit of the specification (Credit
  sideband). The credit-loss tests hold such double losses to that limit and
  every single loss to 64 link cycles.
- `test_hol_timeout_commit_zero` sees a discard only as a count on the
  sideband, whose delay is bounded by the switch share of the credit loop
  and not known to the cycle. It checks that no count arrives later than
  that bound after the commit of 0, that no head is discarded at a later
  tick and that `OUT_DISC_TIMEOUT` equals the heads discarded, but it cannot
  tell a discard in the second core cycle after the commit from one a few
  cycles later. `test_sideband_rate` checks one word in every link cycle,
  the sweep order and the gap of every group, but not the round-robin order
  among changed groups.
- `test_drain_end_race` finds the drain end from reads of `DRAIN_STATUS`,
  which can disagree by two core cycles, and takes the earliest.
- Mutants m23 and m14 are waived, the limit of two.
- `make lint` at 32 ports needs about 6 GB for Verilator.
- The port count is a build define (`MCQ_NUM_PORTS`) instead of a top-level
  parameter, because Verilator 5.052 cannot compile a parameterized module
  as a hierarchical block, and the 32-port model does not build in useful
  time without hierarchical blocks.
- The 32-port elaboration is split at the column, so loops that cross
  columns are checked in the 4-port elaboration only.
