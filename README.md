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
both, and no known data corruption or hang is open for ports that are not
ganged. Port ganging, the first item of the later work, is in the RTL and
its top-level tests run at 8 ports and, for the traffic set, multicast,
throughput and latency, at 32 ports. Its proofs at 4 ports are bounded,
and two of them also unbounded. At 32 ports the design with ganging meets
both clocks at both corners in `make synth`, and every leaf unit of the
gang RTL passes `make pnr` (see *Place and route*).

`make formal` proves the invariants at 4 ports and 2 classes, bounded on
one column with every gang port tied off and unbounded on the crosspoint
and the scheduler alone, and the gang invariants at 4 ports with the
group ganged, bounded and, for the sets of an output gang, by induction.
The known issues at the end list each check that is weaker than asked for
and each target that is missed or measured only in part, with its reason.

Some figures below were taken on earlier commits of the gang RTL that are
not in this history. Such a figure names commit 54b12b0, the commit that
completes the gang RTL, where the files that the figure depends on were the
same as in 54b12b0 when it was taken, and says otherwise where they were not.

## Release 1.0

Release 1.0 is tag `v1.0` on commit 7313171, the last commit before port
ganging. It holds every unit and feature of the requirements at 32 ports
and none of the later work. On its RTL:

| Check | Result | Make |
|---|---|---|
| Synthesis at 32 ports, ASAP7, slow and fast corners | every unit and the top meet both clocks, with at least a tenth of the period as setup slack | `make synth` |
| Place and route of the eight leaf units at 4 ports | every net routed, no router violation, positive slack at both corners (second table of *Place and route*) | `make pnr` |
| Synthesized 4-port netlist in Icarus Verilog from an unknown state | every control output known after reset, `test_smoke` and the counters as the model expects | `make gate` |
| CI on a clean clone | passed in 25 minutes 47 seconds when the commit was made | `.ci/run` |

The release ships with the known issues at the end of this page that do
not concern port ganging, each with its reason there. None of them is a
known data corruption or hang.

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
| Port ganging: four aligned ports as one 400 Gb/s port, with lanes, pads, lane errors, per-lane egress credit, the two-step gang commit, gang drains and statistics at the leader | Built and tested at 8 ports (one gang and four ports, and two gangs) in nine top-level modules and the unit benches, at 4 ports in `test_gang_smoke`, and at 32 ports (four gangs and sixteen ports, and eight gangs) in the traffic set, multicast, throughput and latency tests. Bounded proofs at 4 ports, two of them also by induction. Meets both clocks in `make synth` at 32 ports. Every leaf unit laid out at 4 ports in `make pnr` |

The port count is set per build by the define `MCQ_NUM_PORTS` (32 by default,
4 for the small build, 8 for most gang tests).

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
| `make coverage` | The tests of `make test`, the unit benches and the 4-port and 8-port modules instrumented, merged line, branch and cover-point coverage, failing under 90% or on an unhit cover point |
| `make formal` | The SymbiYosys proofs of one column at 4 ports, the gang proofs at 4 ports and the unbounded proofs of the crosspoint and the scheduler alone, three at a time |
| `make mutants` | The mutant table applied to copies of the RTL, each run against the test that kills it |
| `make measure` | The top-level tests behind the measured results, at 32 ports on full windows (outside CI) |
| `make seeds` | The random top-level modules at 4 ports on seeds 2 to 11 (outside CI) |
| `make synth` | Synthesis of every unit at 32 ports on ASAP7 and OpenSTA at the slow and fast corners (outside CI) |
| `make pnr` | Place and route of every leaf unit at 4 ports on ASAP7, with the routed timing at both corners (outside CI) |
| `make gate` | The synthesized 4-port netlist in Icarus Verilog: the reset check from an unknown state, the smoke test and the gang smoke test with the four ports ganged (outside CI) |
| `make model` | The two Murphi models of the credit protocol and the column pipeline (outside CI) |

`make -C dv top TOP_TESTS="test_smoke:4"` runs one module at 4 ports, and
`test_smoke:4m` runs it on the RAM macros. The gang modules
(`test_gang_traffic`, `test_gang_lanes`, `test_gang_commit`,
`test_gang_egress`, `test_gang_latency`, `test_gang_contain`,
`test_gang_cases`, `test_gang_review` and `test_gang_settings`) run at 8
ports in `make test`, for example `TOP_TESTS="test_gang_lanes:8"`, and
`test_gang_smoke` runs at 4 ports with the one group ganged.
`test_gang_set` runs the gang traffic set and multicast at 32 ports in
`make test`, and `make measure` runs `test_gang_traffic` and
`test_gang_latency` at 32 ports. `make test` runs the 32-port
throughput, latency, drain and credit-loss tests on short windows and the
class tests at 4 ports, to keep CI short. `make measure` runs them at 32
ports on windows of 20,000 link cycles (4,000 for the drain under load),
with all 1,024 input-output pairs for the cut-through latency, 1,000 class 0
probes, and the containment tests whole. `dv/Makefile` sets every window, and
you can override any of them on the command line (`WINDOW=20000`, for
example).

`bash .ci/run` on a clean clone with an empty HOME passed in 21 minutes 22
seconds on this 8-core machine on 2026-12-22, on commit f8e7510, with
nothing else running, and in 19 minutes 53 seconds on commit 6b64e87, before
the link-reset hold of the gang switch and its test. An earlier run on a
copy with the RTL of commit 54b12b0 passed in 28 minutes 16 seconds with a
layout and a model build of `make measure` beside it, and the last run
before port ganging, on commit 8314ad0, in 26 minutes 17 seconds. *Known
issues* says where the time goes.

| Target | Cores | Commit f8e7510, alone | Commit 6b64e87, alone | Before port ganging |
|---|---|---|---|---|
| `make lint` | 1 | 8:12 | 8:02 | 10:49 |
| `make elab` | 1 | 5:31 | 5:19 | 7:23 |
| `make coverage` | 6 | 21:12 (194 top-level tests passed and 3 expected failures, and 13 unit benches) | 19:41 (193 tests and 3 expected failures, 13 benches) | 26:01 (125 tests, 11 benches) |
| `make formal` | 3 | 12:47 (30 tasks, 2,048 s of CPU) | 12:16 (30 tasks, 1,984 s of CPU) | 15:22 (24 tasks) |
| `make mutants` (40 rows) | 3 | 10:47 | 9:29 | 11:52 (30 rows) |

## Measured results

Figures below are at 32 ports with seed 1 unless the row says otherwise, and
the last column names the make target that measured each one. `make measure`
uses a throughput and byte-share window of 20,000 link cycles after 2,000 of
warm-up, 6,000 link cycles of credit loss, all 1,024 input-output pairs for
the latency, 1,000 class 0 probes, a window of 4,000 link cycles after 1,000
of warm-up for the drain under load, and the containment tests whole (the
held output for 10,000 link cycles, 128 one-word packets from every input).
Every `make measure` row but the gang rows comes from one `make measure`
run on the RTL of commit 3d1288c, in which all 33 tests of the eight
modules passed. The run
took 2 hours with `JOBS=2 PARALLEL=2` on a machine shared with a layout and
a synthesis. The build of the model took 8 minutes of it, and
`test_classes`, the longest module, took 61 minutes. The last row is from
the scheduler bench of `make test` (`make -C dv/unit osched`, seed 7) on
the same RTL. `make measure` was not run again on the port-ganging RTL,
where the modules of `make test` check the ports on short windows only.

The gang rows are from commit f8e7510, at 32 ports with seed 1, from
`test_gang_traffic` and `test_gang_latency` run with the windows and
settings of `make measure` through `dv/env/run.py`, in six runs side by
side split by its test filter (`-k`) after one build of the model, with
nothing else running. Every test passed, which includes the checks of each
test against its target and the traffic set and multicast of
`test_gang_traffic` at 32 ports with 10 packets per input. The whole run
took 13 minutes 24 seconds, the longest test (`test_gang_fan_in_out`) 12
minutes. A run on commit 6b64e87, before the link-reset hold of the gang
switch, and one on an earlier commit of the gang RTL gave the same figures.
At 32 ports the latency test times each pair once under each of its five
lane skews, whatever `LATENCY_ROUNDS` asks beyond five, so the run at the
`make test` setting that gave these rows is the same as the `make measure`
run.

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
| Gang cut-through latency, unloaded, from the last word of the first beat in to the first word out, every pair of eight gangs, 32 to 320 bytes, lanes skewed by up to 4 link cycles or not, threshold 1 | at most 30 core cycles | worst 26.5, mean 26.2 core cycles (64 pairs, 320 packets) | `test_gang_to_gang` | `make measure` |
| The same from every gang to every port outside its group, over six layouts of four gangs and sixteen ports | at most 30 core cycles | worst 26.5, mean 26.3 core cycles (224 pairs, 1,120 packets), and worst 26.5 for the 56 gang-to-gang pairs of those layouts | `test_gang_to_port` | `make measure` |
| Permutation between the eight gangs, each to the next, 10-word packets, one class | at least 99% of the ideal output-queued switch at every gang output, in beats | 100.0% at every gang output (20,000 of 20,000 beats, 83.3% of the word slots) | `test_gang_permutation_max` | `make measure` |
| The same, random sizes | at least 99% of the ideal switch at every gang output, in beats | 100.0% at every gang output (20,000 of 20,000 beats, 78.8% to 79.2% of the word slots) | `test_gang_permutation_random` | `make measure` |
| Four gangs, each fed by four ports at full load and sending to those four ports at full load, random sizes, one class | at least 99% of the ideal switch at every output | 100.0% at every gang (20,000 of 20,000 beats), worst port 99.90% (15,481 of 15,497 words) | `test_gang_fan_in_out` | `make measure` |
| Four gangs and sixteen ports, uniform random unicast at 95% load, four classes, 96-link-cycle round trip, a gang drawn as often as four ports | at least 99% of the ideal switch at every output | 100.0% at every gang (20,000 of 20,000 beats), worst port 99.92% (16,515 of 16,529 words) | `test_gang_mixed_uniform` | `make measure` |
| The same in the scheduler alone, class 0 reading at link rate | within L (192 core cycles, plus 16 per other discard) | single requests in 4 to 9 core cycles, 88 at once in 667 (limit 1,584) | `os_timeout_limit` | `make test` |

## Verification

`doc/verification.rst` gives the test plan, the cover points, the proofs,
the corner cases and the seeds. The coverage and proof figures below are
from the clean-clone `.ci/run` of commit f8e7510.
The column proofs tie every gang port off, and the gang proofs of the last
four rows of the table cover ganging at 4 ports.

| Check | Target | Result | Make |
|---|---|---|---|
| Line coverage of the RTL, unit benches and 4-port and 8-port top-level tests merged | at least 90% | 99.9% (2,089 of 2,092) | `make coverage` |
| Branch coverage, the same | at least 90% | 99.6% (813 of 816) | `make coverage` |
| Cover points of the test plan | every point hit | 88 of 88 (86 in the RTL, 2 sideband events in the testbench). `c_gang_store_forward` is hit in the scheduler bench only, because it cannot be reached at the ports, and `c_seen_fill` 43 times in `test_gang_lanes` and `test_gang_cases` | `make coverage` |
| Order of packets per input, output and class, 4 ports | proved | bounded to depth 21 | `make formal` |
| Exactly once: each packet frees its words and advances its count once, 4 ports | proved | bounded to depth 14 | `make formal` |
| Cut-through: no read passes the write pointer, 4 ports | proved | bounded to depth 15 | `make formal` |
| Progress of a class 0 head, and of a class 1 head with class 0 idle, 4 ports | within the stated bound (33 core cycles at this size) | bounded to depth 40 | `make formal` |
| No egress gap inside a packet while `m_axis_tready` is high, 4 ports | proved | bounded to depth 30 | `make formal` |
| Reach of every column proof: a region wrap, a read and a discard in one row, two rows granted, and a progress head behind every other row | reached within the proof's depth | reached by step 20 at the latest | `make formal` |
| Crosspoint alone, 2 classes of 4 words: exactly once, read behind write, in-order frees and pushes, with the scheduler side free within its contract | proved | proved by k-induction in four assertion groups | `make formal` |
| Scheduler alone, 4 ports, 2 classes: commands in push order per row and class, no packet served twice | proved | proved by k-induction | `make formal` |
| Scheduler alone: a complete class 0 head, and a class 1 head with class 0 idle, starts within the stated bound less the 3 crosspoint cycles (30 core cycles) | proved | induction step passed with a base case bounded to depth 22 | `make formal` |
| Crosspoints of an input gang's set in a port column, 4 ports: same open packet, words held, descriptors and departures | proved | bounded to depth 15, and the departures in one cycle proved by k-induction | `make formal` |
| Crosspoints of a set between an input gang and an output gang, 4 ports: the same, with departures in the same cycle in all four columns | proved | proved by k-induction | `make formal` |
| Packets of an input gang through an output gang, 4 ports, class 0, no link errors: each lane sends every packet once, in order, word 4b + j in beat b, pads with zero data | proved | bounded to depth 24 | `make formal` |
| Reach of the gang proofs: a set departs, a set wraps its region, a pad leaves, two packets leave every lane | reached within the proof's depth | reached by step 21 at the latest | `make formal` |
| Random top-level modules at 4 ports on seeds 2 to 11 | pass | 40 of 40 module runs of `test_uniform`, `test_classes`, `test_drain` and `test_contain` passed on the RTL before port ganging, and were not rerun since | `make seeds` |

Coverage by unit (`make coverage` in that `.ci/run`, lines
and branches after the exclusions in `dv/coverage/exclusions.txt`):

| Unit | Lines | Branches | Lines not hit |
|---|---|---|---|
| cfg | 199 of 199 | 96 of 96 | |
| colread | 153 of 155 | 49 of 49 | `mcq_colread.v` 492, 493 |
| common | 63 of 63 | 25 of 25 | |
| contain | 118 of 118 | 43 of 43 | |
| credit | 104 of 104 | 40 of 40 | |
| ingress | 369 of 370 | 131 of 132 | `mcq_ingress_gang.v` 286, 287 (the branch of 286 and the line 287 it guards) |
| osched | 489 of 489 | 171 of 173 | `mcq_osched.v` 174, `mcq_osched_tracker.v` 63 (branches) |
| stats | 236 of 236 | 83 of 83 | |
| top | 71 of 71 | 52 of 52 | |
| xpoint | 287 of 287 | 123 of 123 | |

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
`mcq_xpoint_progress_check`, `mcq_egress_gap_check`, the scheduler
checkers and the gang checkers `mcq_gang_set_check` and
`mcq_gang_egress_check`) that runs in every Verilator build. The gang
checkers see less than the gang proofs (*Gang proofs* in *Memmingen-CICQ
verification*). The exactly-once proof found a fault that simulation had
not: a cut-through packet of a drained row or a disabled output, cut short by link loss in the cycle its
discard started, freed words of the next packet. It is fixed (review row
35).

## Mutants

`make mutants` applies the 40 rows of `dv/mutants/mutants.tsv`, deliberate
test bugs, each to a copy of the RTL and runs the one test function that
kills it, on the unit bench where there is one and on the 4-port model
otherwise. m26 runs at 8 ports, the smallest size with a second credit group
in a one-class row, and so do the gang rows, because 8 ports is the smallest
build with a gang beside four ports. The unmutated tree runs the same tests,
so a test that fails anyway is not a kill. Rows m15, m17, m18, m21, m12, m04
and m07 left the table because their lines are gone (m04 and m07 were
crosspoint lines rewritten for port ganging), m31 to m35 were drawn in the
statistics and drain units, and m36 and m37 in the crosspoint. The recorded
lines of m22 and m24 follow their ingress lines, which moved, those of m35,
m43 and m47 follow their lines in `mcq_contain` and `mcq_top`, and the m24
proof ties the gang ports to port mode.

Rows m38 to m47 were drawn on the lines that port ganging added or changed
since commit 7313171, with `python3 dv/mutants/mutate.py draw --since 7313171
--total 10 --seed 5 --units common ingress xpoint osched colread credit cfg
top contain stats`. The ten rows are split by the units' changed code lines.

| Unit | Changed code lines | Rows |
|---|---|---|
| Ingress | 776 | 4 |
| Top (column, port, top) | 431 | 2 |
| Scheduler | 305 | 2 |
| Crosspoint | 166 | 1 |
| Drain | 136 | 1 |
| Register block | 97 | 0 |
| Column reader | 51 | 0 |

Five of the ten are in control logic, so 20 of the 40 rows are. Each new row
was run alone or beside one other with `mutate.py run`, on the loaded
8-core machine, after the unmutated 8-port model was built.

| Row | Line | Result | Test or proof | Time |
|---|---|---|---|---|
| m38 | `mcq_ingress_gang.v` filler flag | Killed | `test_lane_events_cut_through` at 8 ports | about 80 s |
| m39 | `mcq_ingress_gang.v` beat count reset | Equivalent | `eqy/m39.eqy` | 76 s |
| m40 | `mcq_ingress_core.v` block vector take | Killed | `a_block_at_boundary` in `test_gang_commit` at 8 ports | 252 s with the model build |
| m41 | `mcq_ingress_gang.v` gap marker | Killed | `test_link_reset_during_discard` at 8 ports | 27 s |
| m42 | `mcq_column.v` member lane row | Equivalent | `eqy/m42.eqy` | 374 s (117 s in CI as one partition) |
| m43 | `mcq_top.v` gang credit return | Killed | `test_lanes_random_ready` at 8 ports | 93 s |
| m44 | `mcq_osched_cmd.v` side discard last | Equivalent | `eqy/m44.eqy` | 15 s |
| m45 | `mcq_osched.v` last lane of a beat | Killed | `os_gang_output_leader` | 131 s |
| m46 | `mcq_xpoint.v` read valid reset | Killed | `xp_gang_column_slices` | 47 s |
| m47 | `mcq_contain.v` pad row of a group | Killed | `test_gang_switch_window` (4 ports) | 11 s |

The m39 proof carries the beat count from reset with PDR, the m42 proof
reads the crosspoints, the scheduler and the egress FIFO as black boxes
because the mutated row only reaches an input that the column reader leaves
unread, and the m44 proof leaves out the discard's last flag, which every
crosspoint leaves unread. The m42 proof takes the column as one partition.
Split at every matched net, it gave about 4,400 partitions, one Yosys process
each, and ran past the 900 s proof limit in one CI run on a loaded machine.
As one partition it took 111 s (`python3 dv/mutants/mutate.py prove m42` on
a machine with a load of 13), and the same config fails on a copy whose
column drives one bit of its row-empty output low.

The unit benches of the mutants are compiled at `-O1`, with every file
that Verilator writes compiled on its own. At Verilator's default `-Os` the
scheduler bench took 401 s of CPU to compile after port ganging, against
214 s before, and its largest file alone took 6 minutes.

In the same `.ci/run` (9 minutes 48 seconds on three cores), all 40 rows ran together: 32 were
killed, 6 were proved equivalent by eqy (m24 on the row-bus fields
qualified by their valid bit, m33 and m34 in `mcq_stats`, comparing every
output and register, and m39, m42 and m44 as above, configs in
`dv/mutants/eqy/`), none survived, and 2 are waived with their reasons in
`dv/mutants/waivers.tsv`: m23, a credit-return width that could only matter
if the link clock were faster than the core clock, and m14, a fourth step of
the class search that the pointer's reachable values make redundant and
that eqy could not prove. The unmutated unit models are built first, and a
mutant's build takes the objects of every generated file that it leaves
the same from them. The lines of m25 (`mcq_cfg.v`) and m47
(`mcq_contain.v`) were moved to their new place in the table after the
drain outputs were registered and the gang state was copied, and both were
killed in that run (38 s and 9 s).

## Synthesis and timing

`make synth` synthesizes the 32-port design on ASAP7 (RVT cells) with the
crosspoint RAMs as `fakeregfile_128x64` macros, and times every unit with
OpenSTA at the slow corner (SS, 0.63 V, 100 C) and the fast corner (FF,
0.77 V, 0 C), with a 450 MHz core clock and a 390.625 MHz link clock, and
a minimum and a maximum delay on every port of every unit (`syn/sta.tcl`
stops on a port without them). Each unit is synthesized once and timed
alone with the units it contains. The top is timed with timing models of
the column and the port. `doc/architecture.rst` (Synthesis and timing) gives
the method and the constraints. The delays of the gang ports between the
ports and between the columns of a group, and their reason, are in
`syn/constraint.sdc`.

The tables below are from a whole run on commit ef4bc51, which took 18
minutes with three jobs on an 8-core machine that was also running the
layout of the drain unit, `make gate` and 8-port simulations. Every unit and
the top meet both clocks at both corners. An earlier run on the RTL of
commit 54b12b0, before the link-reset term of the gang switch, gave the
same figures except for the drain unit (5,008 cells, 754 um2, 1,049 ps of
core setup slack, 47 ps of hold slack) and the top (516 cells, 267 flops). The top's core setup slack (44 ps) and the
column's (212 ps) are positive but below a tenth of the period. On the RTL of
release 1.0 (commit 7313171), before port ganging, every unit and the top
met both clocks at both corners with at least a tenth of the period as setup
slack, the top's worst path being 269 ps from a drain state register of
`mcq_contain` into the columns.

The tables list the cells, flops and macros of each unit without the units
it contains, and the worst slack of each unit with the units it contains.
Setup slack is at the slow corner and hold slack at the fast corner.
Crossing is the worst slack of the paths between the two clocks, which are
bounded at one core period. The timing is taken before placement, with ideal
clocks, no wire load and no reset paths.

Leaf units (`make synth`, commit ef4bc51):

| Unit | Instances | Cells | Flops | Macros | Area (um2) | Setup, core (ps) | Setup, link (ps) | Crossing (ps) | Hold, core (ps) | Hold, link (ps) |
|---|---|---|---|---|---|---|---|---|---|---|
| mcq_xpoint | 1024 | 6490 | 596 | 6 | 2451 | 760 | - | - | 23 | - |
| mcq_osched | 32 | 139667 | 21493 | 0 | 18325 | 285 | - | - | 48 | - |
| mcq_colread | 32 | 28322 | 8209 | 0 | 4952 | 1231 | 1730 | 1578 | 37 | 49 |
| mcq_ingress | 32 | 25555 | 6717 | 0 | 4235 | 940 | 1616 | 1138 | 37 | 49 |
| mcq_credit | 32 | 11121 | 2024 | 0 | 1633 | 1402 | 1721 | 1445 | 37 | 49 |
| mcq_cfg | 1 | 37856 | 6892 | 0 | 5413 | 880 | - | - | 37 | - |
| mcq_contain | 1 | 5039 | 1020 | 0 | 760 | 1028 | - | - | 46 | - |
| mcq_stats | 1 | 327624 | 46802 | 0 | 44370 | 1107 | - | - | 47 | - |

Units that contain others (`make synth`, commit ef4bc51):

| Unit | Instances | Cells | Flops | Macros | Area (um2) | Setup, core (ps) | Setup, link (ps) | Crossing (ps) | Hold, core (ps) | Hold, link (ps) |
|---|---|---|---|---|---|---|---|---|---|---|
| mcq_column | 32 | 812 | 185 | 0 | 124 | 212 | 1730 | 1578 | 23 | 49 |
| mcq_port | 32 | 0 | 0 | 0 | 0 | 940 | 1616 | 1138 | 37 | 49 |
| mcq_top | 1 | 519 | 269 | 0 | 121 | 44 | 1591 | 2057 | 37 | 37 |

The first run on the gang RTL, on an earlier commit, missed the core clock at
the top by 1,808 ps with 48,545 failing endpoints. The gang-active bits of
`mcq_cfg` each drove 170 loads unbuffered (1,360 ps at the slow corner), and
in `mcq_contain` they selected between a member row's own drain state and
its leader's in one gate that drove the row discard input of all 32 columns
(2,814 ps against 1,006 ps required). Two changes closed it. `mcq_contain`
now drives its row hold, discard and apply outputs from registers loaded
with the next-state terms, which keeps their cycle (*Memmingen-CICQ
architecture*, Port ganging), and `mcq_top` holds a copy of the gang state
for each port and its column, loaded from the state's next value in
`mcq_cfg` and kept apart from the other copies in synthesis. A run with the
copies merged back into one register by synthesis still missed by 459 ps
with 1,056 failing endpoints. The top's worst path now runs from the
leader's row settings that `mcq_cfg` keeps for a member row into the
columns (44 ps), and its crossing paths have 2,057 ps. The column's worst
path (212 ps) runs from its copy of the timeout limit through the
scheduler's class pick, and the scheduler's own worst path is 285 ps (385
ps before port ganging).

The top missed the core clock twice before port ganging: by 6,818 ps when
one register of `mcq_cfg` drove the timeout limit into every crosspoint of
the switch, and by 4,404 ps when the head-of-line tick of `mcq_contain` and
the injection settings of `mcq_stats` did the same. Each column now
registers all of them once before its crosspoints. The scheduler's
descriptor windows (8 entries per crosspoint and class, 128 windows per
column) hold 19,712 of its 21,493 flops.

Summed over the instances, the whole design has 13,592,062 cells, 1,901,383
flops and 6,144 macros in 3.50 mm2 (3,497,483 um2) of cell and macro area
(`make synth`, commit ef4bc51).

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

The first table is the layout of the port-ganging RTL of commit 54b12b0,
with the drain unit laid out again on commit ef4bc51, which adds the
link-reset term of its gang switch. `git diff 54b12b0 ef4bc51` touches no
other laid-out unit's folder, `rtl/common`, `rtl/include` or the flow
files; it changes only `rtl/contain`, `rtl/top` (which is not laid out) and
the checkers. The column reader was laid out on a copy of the RTL of
54b12b0, whose `rtl/` and `syn/` folders were the same as in 54b12b0. The
crosspoint, the scheduler, the ingress and the register block were laid out
on earlier commits of the gang RTL that are not in this history, in each of
which the unit's own folder, `rtl/common`, `syn/config.mk`,
`syn/constraint.sdc` (whose logic is unchanged since 7313171, only its
comments) and the flow scripts were the same as in 54b12b0, and for the
ingress, the scheduler, the crosspoint and the register block also
`rtl/include/mcq_defs.vh`. The credit unit and the statistics unit keep
their rows of release 1.0 (commit 7313171), because `git diff 7313171
54b12b0` is empty for their own folders, `rtl/common` and the flow files.
The include file has only gained the new gang and marker macros, which
neither unit uses.

| Unit | Commit | Cells | Macros | Area (um2) | Utilization | Setup WC (ps) | Hold WC (ps) | Setup BC (ps) | Hold BC (ps) | DRC | Unrouted | Wall time, peak memory | Make |
|---|---|---|---|---|---|---|---|---|---|---|---|---|---|
| mcq_xpoint | 54b12b0 | 9206 | 6 | 2724 | 44% | 518 | 44 | 1021 | 33 | 0 | 0 | 1 h 13 min, 4.1 GB (3 threads) | `make pnr` |
| mcq_osched | 54b12b0 | 20793 | 0 | 2818 | 51% | 281 | 49 | 1055 | 50 | 0 | 0 | 1 h 38 min, 7.0 GB (4 threads) | `make pnr` |
| mcq_colread | 54b12b0 | 27898 | 0 | 4301 | 40% | 996 | 58 | 1171 | 27 | 0 | 0 | 1 h 6 min, 10.2 GB (4 threads) | `make pnr` |
| mcq_ingress | 54b12b0 | 24811 | 0 | 4328 | 43% | 598 | 55 | 1178 | 23 | 0 | 0 | 1 h 43 min, 10.0 GB (4 threads) | `make pnr` |
| mcq_credit | 7313171 | 3097 | 0 | 486 | 53% | 1283 | 31 | 1587 | 34 | 0 | 0 | 34 min, 3.5 GB (2 threads) | `make pnr` |
| mcq_cfg | 54b12b0 | 5415 | 0 | 777 | 53% | 830 | 30 | 1098 | 34 | 0 | 0 | 41 min, 2.4 GB (2 threads) | `make pnr` |
| mcq_contain | ef4bc51 | 667 | 0 | 98 | 57% | 1073 | 27 | 1208 | 45 | 0 | 0 | 4 min, 1.2 GB (2 threads) | `make pnr` |
| mcq_stats | 7313171 | 38672 | 0 | 5418 | 53% | 896 | 91 | 1342 | 43 | 0 | 0 | 2 h 33 min, 11.9 GB (6 threads) | `make pnr` |

`syn/pnr_summary.py` passed on each of the new rows in its own run. The
ingress needed six passes of detailed route (7,814, 1,096, 630, 8, 3 and 0
violations), the scheduler seven (4,800, 507, 328, 14, 1, 1 and 0), the
crosspoint four (1,241, 85, 30 and 0), the register block
five (1,412, 144, 102, 2 and 0), the drain unit on ef4bc51 three (131, 2
and 0), and the column reader five (6,798, 643, 321, 7 and 0). The drain
unit on ef4bc51 ran beside the 32-port synthesis, and the other layouts ran
two or three at a time beside the 32-port synthesis, simulations and, for
the later ones, a CI run, so their wall times are longer than alone. The
column reader ran beside two CI runs.

The rows below were laid out on the RTL of commit 7313171, the last before
port ganging, the scheduler in a run of its own. They released the block as
1.0.

| Unit | Cells | Macros | Area (um2) | Utilization | Setup WC (ps) | Hold WC (ps) | Setup BC (ps) | Hold BC (ps) | DRC | Unrouted | Wall time, peak memory | Make |
|---|---|---|---|---|---|---|---|---|---|---|---|---|
| mcq_xpoint | 9499 | 6 | 2745 | 44% | 735 | 40 | 1056 | 19 | 0 | 0 | 50 min, 4.0 GB (2 threads) | `make pnr` |
| mcq_ingress | 22859 | 0 | 4031 | 43% | 617 | 56 | 1179 | 25 | 0 | 0 | 2 h 26 min, 9.4 GB (4 threads) | `make pnr` |
| mcq_credit | 3097 | 0 | 486 | 53% | 1283 | 31 | 1587 | 34 | 0 | 0 | 34 min, 3.5 GB (2 threads) | `make pnr` |
| mcq_cfg | 5041 | 0 | 742 | 53% | 800 | 41 | 1082 | 34 | 0 | 0 | 34 min, 2.3 GB (2 threads) | `make pnr` |
| mcq_contain | 479 | 0 | 70 | 54% | 1493 | 40 | 1642 | 47 | 0 | 0 | 6 min, 1.2 GB (2 threads) | `make pnr` |
| mcq_colread | 28726 | 0 | 4390 | 40% | 1148 | 60 | 1418 | 27 | 0 | 0 | 33 min to global route, then 1 h 14 min of detailed route, 10.5 GB (4 threads) | `make pnr` |
| mcq_stats | 38672 | 0 | 5418 | 53% | 896 | 91 | 1342 | 43 | 0 | 0 | 2 h 33 min, 11.9 GB (6 threads) | `make pnr` |
| mcq_osched | 19286 | 0 | 2594 | 51% | 322 | 52 | 1094 | 49 | 0 | 0 | 1 h 18 min, 6.6 GB (4 threads) | `make pnr` |

Every net of every unit is routed with no router violation and positive
slack at both corners, which released the block as 1.0. The crosspoint, the
credit unit, the register block and the drain unit gave the figures of
their earlier runs to the picosecond. The ingress, the column reader and
the statistics unit each needed five passes of detailed route (6,181, 636,
367, 6 and 0 violations for the ingress, 6,586, 800, 420, 4 and 0 for the
column reader, and 5,462, 675, 332, 4 and 0 for the statistics unit). The
column reader's detailed route was stopped once in its second pass to free
memory and then run again from its global route database, and the
statistics unit ran with no other layout beside it. The times are wall
times on a machine shared with simulations, and the memory is the flow's
peak. `syn/pnr_summary.py` passed on the seven units laid out on commit
7313171, and on the scheduler when it was laid out again alone on that
commit, which gave the figures of its earlier run to the picosecond and
needed five passes of detailed route (4,638, 546, 313, 4 and 0 violations).

## Gate-level check

`make gate` reads the 4-port unit netlists of the synthesis flow together,
with the ASAP7 RVT cell models of the flow scripts and the project's macro
model, and simulates them in Icarus Verilog through cocotb (`dv/tb/mcq_gate_tb.v`).
`test_gate_reset` starts from unknown values with both resets held for 16
link cycles and checks that `s_axis_tready`, `m_axis_tvalid`,
`m_axis_tlast`, `m_credit_tvalid`, `s_apb_pready`, `s_apb_pslverr` and `irq`
are known in every one of the 200 link cycles after the release.
`test_smoke` then sends its packets and checks them and the statistics
against the reference model. `test_gang_smoke` (`dv/tests/test_gang_smoke.py`)
gangs the one group of the 4-port build through `GANG` and `GLOBAL_COMMIT`
with the ports disabled, polls `GANG_STATUS` until the gang is active, and
enables it again. It then sends 36 packets from the gang to itself in four
classes, four of each size (32 bytes, 320 bytes and random) under each of
three lane skews (lanes 1 to 3 held 2, 4 and 1 link cycles, then lanes 0
and 2 held 4 and 3 link cycles, then 0 to 4 link cycles drawn per lane and
packet), with 10% of egress cycles held off. Every packet is compared word
for word after reassembly from the four lanes, and the statistics once at
the end.

All three tests passed in `make -j4 gate` on commit ef4bc51, earlier on
the RTL of commit 54b12b0, and before that on a copy of the gang RTL from
before synthesis was kept from merging the copies. Every control output was known after reset, 16 of
16 smoke packets and 36 of 36 gang packets agreed with the model, and each
test found 132 counters as the model expects. The same gang test passes on
the RTL at 4 ports (`python3 dv/env/run.py test_gang_smoke:4`).

The times below are wall times of the run on the RTL of commit 54b12b0,
with nothing else running. The run on ef4bc51 took 7 minutes 39 seconds
beside the 32-port synthesis.

| Part | Wall time |
|---|---|
| Synthesis of the 11 units at 4 ports, four jobs | 1 min 58 s |
| Icarus compile | 46 s |
| `test_gate_reset` | 43 s |
| `test_smoke` | 2 min 34 s |
| `test_gang_smoke` | 5 min 4 s |

The cell models run with zero delay, because Icarus does not take their
specify blocks, so the check is functional and not a timing simulation.
Neither smoke test sets a head-of-line timeout or injects an error, and the
gang test makes no gang switch under traffic and no link event, so those
paths are run in gates only through their reset.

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

- Port ganging is tested at 8 ports in nine top-level modules, at 4 ports
  in one and at 32 ports in three (`test_gang_set` in `make test`, and
  `test_gang_traffic` and `test_gang_latency` in `make measure`). The gang
  proofs run at 4 ports with the group ganged from reset. Only the sets of
  an output gang and the departures of an input gang's set are proved by
  induction. The rest is bounded, because closing it needs the column's
  exactly-once ledger and the egress numbering through the data path
  (*Gang proofs* in *Memmingen-CICQ verification*). The proofs leave out
  gang switches, drains, output disables, timeouts and packets of 3 beats.
  The gang commit, the lane events, the egress lanes and the containment of
  gangs are tested at 8 ports only.
- In `make synth` at 32 ports the top meets the core clock with 44 ps of
  setup slack and the column with 212 ps, both below a tenth of the period
  (222 ps). The top's worst path runs from the leader's row settings that
  `mcq_cfg` keeps for a member row into the columns.
- Gang checks that are weaker than the port's: the crosspoint progress bound
  (`mcq_xpoint_progress_check`) is not checked in the columns of an output
  gang, because a column sees only its own lane's `tready`. The words held
  by the crosspoints of a set across an output gang are not compared in
  simulation, because a checker bound to `mcq_top` cannot reach into the
  columns, which the simulator builds as hierarchical blocks. Only their
  departures and empty flags are compared there. The crosspoint queue checker
  rests in a crosspoint once it has run in slice mode, until the next reset.
- One gang cover point carries an exclusion in `dv/coverage/exclusions.txt`,
  because it cannot be reached at the ports, found by reading the RTL: a
  port row pushing a packet that is not yet complete to an output gang
  (`c_gang_store_forward`). The crosspoint of a port row in a gang's column
  never pushes before the packet is complete, so the scheduler's own
  store-and-forward masking is a second guard, hit only by the scheduler
  bench, which drives the pushes itself. `test_port_to_cut_through_gang`
  sends from ports to an output gang whose leader column cuts through at one
  and at two beats and checks the packets against the model. The cover point
  of a gang lane that has seen its reset marker while the packet is filled
  (`c_seen_fill`) is hit by `test_link_reset_lane_ahead`, whose resets are
  held for the minimum width.
- A gang switch is held off while a core copy of the link reset is high
  and for 32 core cycles after it falls (*Memmingen-CICQ design review*, the
  link reset that lands near a gang switch), so that every reset marker
  meets the four lanes of a group in one mode. Without the hold, two lanes'
  FIFO pointer synchronizers resolving a marker one core cycle apart on
  either side of a switch would leave the lanes out of step until a core
  reset. In the RTL the four synchronizers of a group are alike, so that
  race cannot be shown in simulation, and the tests check the hold itself.
  The drain unit bench and the assertion `a_switch_link_reset` check it
  cycle by cycle. At the ports, `test_switch_held_by_link_reset` reads
  `GANG_STATUS` every 3 core cycles, so it bounds the switch only to within
  3 core cycles, and it can tell only the start of the hold from a design
  without it: the reset markers keep the group busy for about 9 core
  cycles after the release, so the switch comes more than 32 core cycles
  after it either way. The margin of the hold against the markers (at
  least about 3 core cycles between the last possible switch and the first
  marker) comes from reading the reset and ingress RTL, not from a run. A
  link reset pulse narrower than about two core cycles, below the minimum
  width of *Resets*, can be missed by the core copy while the link side
  still writes markers, and then the race is open again.
  `test_link_reset_near_switch` asserts the link reset on every core cycle
  from 12 before to 6 after the cycle in which `GANG_STATUS` first shows a
  gang or a split, and the traffic through the group agrees with the model
  after each.
- Three tests with link reset pulses shorter than the eight cycles of the
  slower clock that *Resets* in *Memmingen-CICQ interface* asks for fail,
  and stay in as expected failures. The synchronized reset starts about
  three link cycles after `link_rst_n` falls, so a pulse that ends first
  leaves `s_axis_tready` high in the link cycle after its release, and a
  word moved then is cut by the reset that follows. No RTL change removes
  this, because the synchronized reset can only start once the pin has been
  sampled. `test_link_reset_short_pulse` holds the reset 0 to 1 link cycles
  past the ports' quiet with a packet offered on every input, and a gang
  packet whose beat moves after the release never reaches its output. With
  a word waiting on a full gang lane, lane 0 also takes the header of a
  packet that the reset then closes, which counts in `IN_LINK_LOSS` instead
  of `IN_LENGTH` and adds a protocol error. `test_short_reset_lane_ahead`
  asserts the reset for 2 link cycles after lane 0, running 4 link cycles
  ahead, took its word of a one-beat packet, and the next packet reaches no
  output. `test_short_reset_resend` asserts it for 2 link cycles as a gang
  packet with an early `tlast` on lane 1 is offered, and after the resend
  the lanes are out of step. Held one or three link cycles longer, both
  cases passed. `test_link_resets_full_lane` holds each of its resets 4 to
  6 link cycles past the ports' quiet and passes.
- Three gang tests take part of their expected outcome from the design
  rather than from the model. `test_gang_commit_under_load` and
  `test_commit_probes_every_cycle` decide the outcome of a probe header from
  the times at which `GANG_STATUS` showed the change pending and switched,
  and accept either outcome for a probe within 32 link cycles of that span,
  a freedom that the specification gives only before the `GLOBAL_COMMIT`
  write. They return the charge of an undelivered probe in the testbench,
  so a probe stranded in a member crosspoint is caught only if later
  traffic crosses that crosspoint, and they run one group at 8 ports.
  `test_input_disable_last_beat` accepts any of three outcomes for a packet
  and takes the one the counters show, and the drain-at-switch tests of
  `test_gang_contain` infer the state a command met from `s_apb_pslverr`
  and `DRAIN_STATUS`. The specification does not fix the cycle at which a
  header or command meets the new gang state, so a test cannot yet
  compute it.
- A probe header written in the span around a gang switch in which the
  specification lets it go either way, and a split racing such a header,
  are checked only by `test_gang_commit_under_load`, which returns the
  charge of such a probe itself. `test_gang_commit_no_stranded` checks that
  no charge is stranded, but only for probes whose outcome is fixed.
- When a test ends a gang, the testbench (`_dissolve_gang` in
  `dv/env/fabric_env.py`) restores every lane's row and column settings to
  those from before the gang. For a leader or member row committed while
  ganged this is not what the specification gives, so no test commits a
  row setting to a gang and then splits it. A row commit made to a member
  while ganged stays pending in the RTL until that row's next drain after
  the split, and the specification does not yet say when such a commit
  applies.
- At 32 ports `make test` runs the gang traffic set with two packets per
  input and case, so full load there is a short burst. Sustained full load
  into and out of gangs runs at 8 ports in `make test` and at 32 ports
  under `make measure`.
- `.ci/run` took 21 minutes 22 seconds on a clean clone of commit f8e7510
  with nothing else running, within its aim of 30 minutes on 8 cores (19
  minutes 53 seconds on 6b64e87, and 28 minutes 16 seconds on the RTL of
  54b12b0 with a layout beside it). `make coverage` sets the time. In the
  run of f8e7510, the six longest 32-port modules (`test_drain`,
  `test_latency`, `test_uniform`, `test_credit`, `test_traffic_set` and
  `test_permutation`) took 8 to 10.5 minutes each, the eighteen 8-port
  module runs about 20 minutes of test time together on slots that the
  32-port modules leave free, and `test_gang_set` 82 seconds at 32 ports. No
  test was moved to `make measure`. The run was timed on 8 cores only. On a
  machine with two cores every target gets one or two cores, and the run was
  not timed there. One run of the gang tree on another machine failed in
  `make coverage` when it could not create a log folder, and took 29 minutes
  to get there. It was not reproduced here, and the likeliest cause is a
  full disk, because the mutant run then kept about 9 GB of models.
  `.ci/run` now prints the free disk at each target's end, the mutant run
  deletes each mutant's models once it is judged, and a module that cannot
  write its folder fails with the reason.
- One branch of `mcq_ingress_gang.v` and the line it guards (286 and 287)
  are not hit in `make coverage`: the pop of a link-loss marker by an idle
  lane that holds no packet. Reading the ingress finds it unreachable. A
  link-loss marker is written only by a gap inside a lane packet, so it
  follows a word that is not the lane packet's last, and every state a lane
  enters on popping such a word pops the marker itself. A group cannot
  switch while a lane is inside a packet. The branch stays as a guard.
- `make gate` runs outside CI, at zero delay, on seed 1 and with the three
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
  ports on the RTL of commit 3d1288c, `test_both_resets` with one release order. The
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
