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
physical unit (`mcq_column`), as in the reference switch chip. The documents
are in `doc/`:

| Document | Contents |
|---|---|
| *Memmingen-CICQ interface* (`doc/interface.rst`) | The specification at the ports: packets, credit protocol, registers, statistics, containment, port ganging, resets |
| *Memmingen-CICQ architecture* (`doc/architecture.rst`) | Units, buses, pipelines, RAMs, budgets, protocol models, synthesis and layout method |
| *Memmingen-CICQ design review* (`doc/design_review.rst`) | The review of the plan and of later architecture changes |
| *Memmingen-CICQ verification* (`doc/verification.rst`) | Test plan, cover points, proofs, corner cases, seeds and mutants |
| *Memmingen-CICQ results* (`doc/results.rst`) | The runs behind the figures below, with the detail tables |

Software includes `sw/mcq_regs.h`, from which the testbench takes every
register address, stride and field.

## State

Every feature of the requirements is in the RTL, wired into `mcq_top` and run
by top-level tests against the reference model, and no known data corruption
or hang within the specification is open for ports that are not ganged. Of the later work, port
ganging, plane spraying, residence stamping and congestion marking are built
and tested as the features table gives, and dynamic shared thresholds are not
built. The known
issues at the end list each check that is weaker than asked for and each
target that is missed or measured only in part, with its reason.

Some figures were taken on earlier commits of the gang RTL that are not in
this history. Such a figure names commit 54b12b0, the commit that completes
the gang RTL, where the files that the figure depends on were the same as in
54b12b0 when it was taken, and says otherwise where they were not.

## Release 1.0

Release 1.0 is tag `v1.0` on commit 7313171, the last commit before port
ganging. A copy of the repository can come without its tags, so the commit is
the reference. It holds every unit and feature of the requirements at 32 ports
and none of the later work. On its RTL:

| Check | Result | Make |
|---|---|---|
| Synthesis at 32 ports, ASAP7, slow and fast corners | every unit and the top meet both clocks, with at least a tenth of the period as setup slack | `make synth` |
| Place and route of the eight leaf units at 4 ports | every net routed, no router violation, positive slack at both corners (*Release 1.0* in *Memmingen-CICQ results*) | `make pnr` |
| Synthesized 4-port netlist in Icarus Verilog from an unknown state | every control output known after reset, `test_smoke` and the counters as the model expects | `make gate` |
| CI on a clean clone | passed in 25 minutes 47 seconds when the commit was made | `.ci/run` |

The release ships with the known issues at the end of this page that do not
concern port ganging. Its RTL also has the reset pin fault that commit
1146c28 mends: the port handshakes are gated with the raw reset pins, so a pin
that falls between two link edges can tear the ingress, egress and credit FIFO
pointers that a link reset keeps, which can corrupt data and lose credits. The
row of a core reset pulse below the minimum width, outside the specification,
applies to it too.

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
| Core and link resets, each alone and together, in mid-traffic and at random phases of either clock, with each reset pin reaching only its synchronizers | Built and tested (`test_resets` at 4 and 32 ports, `test_reset_phase` at 4 ports), the pin fan-out checked by `make elab` |
| ASAP7 register-file macros behind the RAM wrapper | Built, simulated in the unit tests and one top-level test, and synthesized |
| Port ganging: four aligned ports as one 400 Gb/s port, with lanes, pads, lane errors, per-lane egress credit, the two-step gang commit, gang drains and statistics at the leader | Built and tested at 8 ports (one gang and four ports, and two gangs) in nine top-level modules and the unit benches, at 4 ports in `test_gang_smoke`, and at 32 ports (four gangs and sixteen ports, and eight gangs) in the traffic set, multicast, throughput and latency tests. Bounded proofs at 4 ports, two of them also by induction. Meets both clocks in `make synth` at 32 ports. Every leaf unit laid out at 4 ports in `make pnr` |
| Plane spraying, the switch's part: the 128-bit fabric header, `PLANE_ID` with the plane check as a header rule 2 case and its `IN_PLANE` counter, and source stamping in the column reader (`STAMP_CTRL`), all off after reset | Built and tested at 4 and 8 ports (`test_plane_check`), at 32 ports with the traffic set and the cut-through pairs (`test_plane_set`), and end to end on 2 planes of 8 ports and 4 planes of 4 ports with spraying and reorder in the adapter model (`test_planes`, `test_planes_faults`), and with group 1 ganged on both planes of 8 ports beside four ports (`test_planes_gang`) |
| Residence stamping: a 24-bit core time base and arrival stamp, a per-packet stamped flag decided at the ingress header check (`STAMP_CTRL` bit 1), an age guard in every crosspoint, and the residence written into header bits [103:88] by the column reader, saturating at 0xFFFF as `MAX_RES` now does, off after reset | Built and tested in the ingress, crosspoint and column reader benches, in a bench of one crosspoint and one column reader held past 2^24 core cycles, and at the top at 4, 8 and 32 ports (`test_residence`), with the port-to-port bound checked on every stamped packet |
| Congestion marking: `COL_MARK` per output with an enable and a threshold per class in sixteenths of the class's region, decided by the crosspoint at the read command of a packet's first word (16 held words against the threshold times the region size), header bit 85 set by the column reader and never cleared, `OUT_CONGESTED` per output, off after reset | Built and tested in the crosspoint, column reader, register block and statistics benches, and at the top at 4 and 8 ports with exact marks behind held outputs (`test_marking`), under load, incast, commits and at gangs (`test_marking_load`), and with the latency targets (`test_marking_targets`); uniform load and the latency targets also at 32 ports under `make measure` |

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
targets side by side within a budget of cores, logs each to
`build/ci/<target>.log`, and ends with each target's time and a line such as
`ci: 5 passed, 0 failed`. `CI_TARGETS` and `CI_CORES` override the targets
and the cores.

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
| `make synth` | Synthesis of every unit at 32 ports on ASAP7 and OpenSTA at the slow and fast corners, failing on a port timed on the wrong clock, a negative slack, a missing figure or less than 222 ps of core setup slack (outside CI) |
| `make pnr` | Place and route of every leaf unit at 4 ports on ASAP7, with the routed timing at both corners (outside CI) |
| `make gate` | The synthesized 4-port netlist in Icarus Verilog: the reset check from an unknown state, the smoke test and the gang smoke test with the four ports ganged (outside CI) |
| `make model` | The Murphi models of the credit protocol, its shared class thresholds and the column pipeline (outside CI) |

`make -C dv top TOP_TESTS="test_smoke:4"` runs one module at 4 ports, and
`test_smoke:4m` runs it on the RAM macros. The gang modules run at 8 ports
(`TOP_TESTS="test_gang_lanes:8"`, for example), and *Gang tests* in
*Memmingen-CICQ verification* lists them with their sizes. `make test` runs
the 32-port throughput, latency, drain and credit-loss tests on short windows
and the class tests at 4 ports, to keep CI short, and `make measure` runs
them at 32 ports on the windows given below. `dv/Makefile` sets every window,
and you can override any of them on the command line (`WINDOW=20000`, for
example).

## Measured results

The figures are at 32 ports with seed 1 unless the row says otherwise.
`make measure` uses a throughput and byte-share window of 20,000 link cycles
after 2,000 of warm-up, 6,000 link cycles of credit loss, all 1,024
input-output pairs for the latency, 1,000 class 0 probes, a window of 4,000
link cycles after 1,000 of warm-up for the drain under load, and the
containment tests whole (the held output for 10,000 link cycles, 128
one-word packets from every input). The `make measure` rows of commit 3d1288c
come from one run, which was not repeated on the port-ganging RTL, and the
gang rows from the two gang modules run with the same settings (*Performance
runs* in *Memmingen-CICQ results*).

| Figure | Target | Measured | Test | Make | Commit |
|---|---|---|---|---|---|
| Unloaded cut-through latency, first word in to first word out, every one of the 1,024 pairs, 10-word packets, threshold 1 | at most 30 core cycles | worst 26.5 core cycles, mean 26.0 (480 pairs at 25, 544 at 26) | `test_cut_through_pairs` | `make measure` | 3d1288c |
| The same at threshold 15, where the packet is complete first | none | worst 35.7, mean 35.7 core cycles | `test_cut_through_pairs` | `make measure` | 3d1288c |
| The same in store-and-forward | none | worst 36.9, mean 36.0 core cycles (768 pairs at 35, 256 at 36) | `test_cut_through_pairs` | `make measure` | 3d1288c |
| Class 0, first word in to first word out, classes 1 to 3 at full load from every input to every output, egress ready | at most 52 core cycles | worst 48.4 core cycles over 1,000 probes, mean 37.6 | `test_class0_bound` | `make measure` | 3d1288c |
| Byte shares of classes 1 to 3 overloading one output, quanta 20, 40 and 80 (80 to 320 bytes), random sizes | each within 3% of 1:2:4 | 1.0003, 1.0007 and 0.9996 times the quantum share | `test_byte_shares` | `make measure` | 3d1288c |
| Byte shares, quanta 60, 120 and 240 | each within 3% of 1:2:4 | 1.0002, 1.0005 and 0.9997 times the quantum share | `test_byte_shares_large` | `make measure` | 3d1288c |
| Uniform random unicast at 95% load, four classes, 96-link-cycle round trip, worst output | at least 99% of offered load | 99.90% (19,164 of 19,184 words), mean 99.99% | `test_uniform_four_classes` | `make measure` | 3d1288c |
| Lost credit word healed, one word in 500 dropped or corrupted, two-class rows | within 64 link cycles | worst 24 link cycles (467 words lost), 20 for a count lost twice | `test_credit_loss_two_classes` | `make measure` | 3d1288c |
| The same, four-class rows | within 64 link cycles, 128 for a count lost twice | worst 45 link cycles (560 words lost), 64 for a count lost twice | `test_credit_loss_four_classes` | `make measure` | 3d1288c |
| Other rows' outputs while one row is drained from one class to four and then to two, 95% uniform load | at least 99% of offered load | worst 99.60% (3,943 of 3,959 words), mean 100.26% | `test_repartition_load` | `make measure` | 3d1288c |
| Permutation, 10-word packets, one class | at least 99% of line rate | 100.0% on every output (20,000 of 20,000 words) | `test_permutation_max` | `make measure` | 3d1288c |
| Permutation, random sizes, one class | at least 99% of line rate | 99.99% or more on every output (worst 19,999 of 20,000 words) | `test_permutation_random` | `make measure` | 3d1288c |
| Uniform random unicast at 95% load, one class, worst output | at least 99% of offered load | 99.93% (19,088 of 19,102 words), mean 100.0% | `test_uniform` | `make measure` | 3d1288c |
| Lost credit word healed, one word in 500 dropped or corrupted, one class | within 64 link cycles | worst 13 link cycles (421 words lost), 12 for a count lost twice, no bad count accepted | `test_credit_loss` | `make measure` | 3d1288c |
| Switch share of the credit loop | at most 24 link cycles | worst 23.5 link cycles | `test_credit_loop` | `make measure` | 3d1288c |
| One-word packets, 128 from each of the 32 inputs to one output, back to back | no idle egress cycle while packets wait | 4,096 words out, 0 idle cycles | `test_one_word_burst` | `make measure` | 3d1288c |
| One crosspoint per output streaming 400 one-word packets | back-to-back egress | 0 idle cycles on the worst output | `test_one_xp_stream` | `make measure` | 3d1288c |
| Link error on the last word after cut-through began, every row | sent with `tuser` on the last word, counts returned | 32 of 32 packets sent errored with `tuser` on the last word, first word out 26.5 to 27.6 core cycles after the first word in | `test_one_word_burst_late_error` | `make measure` | 3d1288c |
| Multicast to all 32 outputs, one output held for 10,000 link cycles | every copy once, the other outputs at least 99% of offered load | 384 packets at all 32 outputs, worst other output 99.56%, the held output's 384 copies within 2,198 link cycles of its release | `test_multicast_held_output` | `make measure` | 3d1288c |
| Input link lost inside a unicast and a multicast packet at 100% load | packet closed by a filler word, counts returned | both closed and sent nowhere, 5,091 other packets delivered, counts returned | `test_link_loss_under_load` | `make measure` | 3d1288c |
| Output disabled at 95% load | nothing new after the boundary, counts returned | 10 packets discarded in its column, every counter of every port read and equal to the model | `test_output_disable_live` | `make measure` | 3d1288c |
| Timed-out class 1 heads while class 0 saturates the output | discarded within T x 1,024 + L core cycles | 24 heads, each count back 58 to 961 core cycles before T x 1,024 after its last word in, output busy in every link cycle | `test_hol_timeout_saturated` | `make measure` | 3d1288c |
| The same in the scheduler alone, class 0 reading at link rate | within L (192 core cycles, plus 16 per other discard) | single requests in 4 to 9 core cycles, 88 at once in 667 (limit 1,584) | `os_timeout_limit` | `make test` | 3d1288c |
| Gang cut-through latency, unloaded, from the last word of the first beat in to the first word out, every pair of eight gangs, 32 to 320 bytes, lanes skewed by up to 4 link cycles or not, threshold 1 | at most 30 core cycles | worst 26.5, mean 26.2 core cycles (64 pairs, 320 packets) | `test_gang_to_gang` | `make measure` | f8e7510 |
| The same from every gang to every port outside its group, over six layouts of four gangs and sixteen ports | at most 30 core cycles | worst 26.5, mean 26.3 core cycles (224 pairs, 1,120 packets), and worst 26.5 for the 56 gang-to-gang pairs of those layouts | `test_gang_to_port` | `make measure` | f8e7510 |
| Permutation between the eight gangs, each to the next, 10-word packets, one class | at least 99% of the ideal output-queued switch at every gang output, in beats | 100.0% at every gang output (20,000 of 20,000 beats, 83.3% of the word slots) | `test_gang_permutation_max` | `make measure` | f8e7510 |
| The same, random sizes | at least 99% of the ideal switch at every gang output, in beats | 100.0% at every gang output (20,000 of 20,000 beats, 78.8% to 79.2% of the word slots) | `test_gang_permutation_random` | `make measure` | f8e7510 |
| Four gangs, each fed by four ports at full load and sending to those four ports at full load, random sizes, one class | at least 99% of the ideal switch at every output | 100.0% at every gang (20,000 of 20,000 beats), worst port 99.90% (15,481 of 15,497 words) | `test_gang_fan_in_out` | `make measure` | f8e7510 |
| Four gangs and sixteen ports, uniform random unicast at 95% load, four classes, 96-link-cycle round trip, a gang drawn as often as four ports | at least 99% of the ideal switch at every output | 100.0% at every gang (20,000 of 20,000 beats), worst port 99.92% (16,515 of 16,529 words) | `test_gang_mixed_uniform` | `make measure` | f8e7510 |
| Plane check and source stamping on, unloaded cut-through latency, every one of the 1,024 pairs | at most 30 core cycles | worst 25.3 core cycles | `test_plane_cut_through_pairs` | `make test` | RTL of 3b1d26e |
| One flow, random sizes, offered at P x line rate, 4 planes of 4 ports | at least 99% of P x line rate, in order | 99.99% | `test_planes_one_flow` | `make measure` (plane modules only) | RTL of 9a59113 |
| The same, 2 planes of 8 ports | at least 99% of P x line rate, in order | 99.98% | `test_planes_one_flow` | `make measure` (plane modules only) | RTL of 9a59113 |
| Uniform random unicast at 95% of P x line rate, four classes, worst destination, 4 planes of 4 ports | at least 99% of offered load, in order | 99.91%, mean 99.99%, no reorder timeout | `test_planes_uniform` | `make measure` (plane modules only) | RTL of 9a59113 |
| The same, 2 planes of 8 ports | at least 99% of offered load, in order | 99.89%, mean 99.98%, no reorder timeout | `test_planes_uniform` | `make measure` (plane modules only) | RTL of 9a59113 |
| Group 1 ganged on both planes of 8 ports: port 3 into the gang and the gang into port 2, each at twice its own line rate | at least 99% of P x line rate, in order | 99.94% into the gang (in beats), 99.98% into port 2 | `test_planes_gang_flows` | `make measure` (this module only) | RTL of 9adf3c1, testbench of 4540f35 |
| The same layout, uniform random unicast at 95% load, four classes, the gang loaded in beats as the ports are in words | at least 99% of offered load, in order | worst port 99.92%, gang 100.0%, no reorder timeout | `test_planes_gang_uniform` | `make measure` (this module only) | RTL of 9adf3c1, testbench of 4540f35 |
| Residence stamping on, unloaded, every one of the 1,024 pairs at 32 ports, cut-through | port-to-port time less the offset less the residence between zero and the egress wait plus 2 link cycles, and at most 30 core cycles of latency | 1,024 of 1,024 stamped within the bound (0.74 to 2.04 core cycles above the offset), worst latency 26.5 core cycles, `MAX_RES` equal to the model | `test_residence_unloaded_pairs` | `make test` | aa415d0 |
| Residence stamping on, two outputs held for 66,816 core cycles at 4 ports | the later packets of the held queue read 0xFFFF, and `MAX_RES` saturates | 21 packets saturated, 445 stamped within the bound, `MAX_RES` 0xFFFF on both outputs | `test_residence_held_egress` | `make test` | aa415d0 |
| A crosspoint and a column reader holding a packet for 2^24 + 20,000 core cycles | 0xFFFF in the header and in the residence event, the packets behind it exact | 0xFFFF, and exact residences behind it | `test_residence` bench | `make test` | aa415d0 |
| Congestion marking under uniform random unicast and multicast at 95% load, four classes, mixed thresholds and column modes, residence stamping on, every copy placed in time | every copy certainly at or above its threshold marked and every one certainly below not, `OUT_CONGESTED` equal to the marked copies | 43,637 certainly marked and 63,451 certainly not, all as the rule gives, 259 uncertain (0.2%), `OUT_CONGESTED` equal on every output | `test_uniform_marks` | `make measure` (this module only) | RTL of 6847dc8 |
| Incast of eight inputs into one output at full load, 8 ports, marking on | certain copies as above, the marked share of each input reported | 199 certainly marked and 263 certainly not, all as the rule gives, 2 uncertain, marked share 36% to 50% by input | `test_incast_marks` | `make test` | RTL of 6847dc8 |
| Congestion marking on at every output with threshold 0 for every class, unloaded cut-through latency at threshold 1, every one of the 1,024 pairs, 10-word packets | at most 30 core cycles, every packet marked | worst 25.3, mean 25.3 core cycles (1,024 pairs), 1,024 of 1,024 copies marked | `test_marking_cut_through_pairs` | `make measure` (this module only) | e40701c |
| Congestion marking on at every output with mixed thresholds, class 0 probes while classes 1 to 3 load every output from every input at full load, egress ready | at most 52 core cycles | worst 49.5, mean 37.3 core cycles over 1,000 probes, 363 probes marked as predicted, 4,205 of 10,399 copies of classes 1 to 3 marked | `test_marking_class0_bound` | `make measure` (this module only) | e40701c |

## Verification and implementation

*Memmingen-CICQ verification* gives the test plan, the cover points, the
proofs, the corner cases, the seeds and the mutants, and *Memmingen-CICQ
results* gives the runs and the tables behind each row below.

| Check | Result | Commit | Make |
|---|---|---|---|
| Line and branch coverage of the RTL, unit benches and 4-port and 8-port top-level tests merged, target 90% | 99.8% of lines (2,268 of 2,272), 99.6% of branches (889 of 893) | 9439559 | `make coverage` |
| Cover points of the test plan | 111 of 111 hit | 9439559 | `make coverage` |
| Column proofs at 4 ports: order, exactly once, cut-through, egress gap, progress | bounded to depths 21, 14, 15, 30 and 40, every cover reached by step 20 | aa415d0 | `make formal` |
| Crosspoint and scheduler alone | proved by k-induction, the scheduler's progress as an induction step with a base case to depth 22 | aa415d0 | `make formal` |
| Gang proofs at 4 ports | the sets of an output gang and the departures of an input gang's set proved by k-induction, the rest bounded to depths 15 and 24 | aa415d0 | `make formal` |
| Mutants, 54 rows | 42 killed, 10 proved equivalent, 2 waived, none survived | 9439559 | `make mutants` |
| Random top-level modules at 4 ports, seeds 2 to 11 | 40 of 40 module runs passed | RTL before port ganging | `make seeds` |
| Synthesis at 32 ports, ASAP7, slow and fast corners, with residence stamping, congestion marking and the synchronized port hold | every unit port on its own clock, no negative slack, and every unit and the top with at least a tenth of the period (222 ps) as core setup slack: 376 ps at the top, 373 ps in the column, 715 ps in the crosspoint, 285 ps in the scheduler, the least | f76ba7b | `make synth` |
| Place and route of the eight leaf units at 4 ports | every net routed, no router violation, positive slack at both corners, at least 281 ps of setup slack at the slow corner, and in the three units with link-clock resets every reset port timed at both corners | 1146c28 (ingress, column reader, credit unit), 9314fbd (statistics), 9adf3c1, 54b12b0 or ef4bc51 by unit | `make pnr` |
| Synthesized 4-port netlist in Icarus Verilog, with residence stamping and marking off | every control output known after reset, 16 of 16 smoke and 36 of 36 gang packets, 140 counters and 4 residence times as the model expects | f11d825 | `make gate` |
| Murphi models of the credit protocol, shared class thresholds and the column pipeline | no violation in 2,867,696, 4,982,735, 414,119 and 231,986 states | 10fb22b | `make model` |
| CI on a clean clone, 8 cores | passed in 28 minutes 0 seconds | 9439559 | `.ci/run` |

## Known issues

Each row is a feature not finished, a target not met or not measured, a test
that fails, or a weakness found by a test, a review, a model, a proof or by
reading. The last column names the section that gives the detail.

| Issue | Reason | Detail |
|---|---|---|
| Port ganging is tested at 8 ports in nine top-level modules, at 4 ports in one and at 32 ports in three, and only two gang proofs are unbounded | Closing the other gang proofs needs the column's exactly-once ledger and the egress numbering through the data path | *Gang proofs* in *Memmingen-CICQ verification* |
| Three gang checks are weaker than the port's: the progress bound in an output gang's columns, the words held across an output gang, and the queue checker after slice mode | A column sees only its own lane's `tready`, and a checker bound to `mcq_top` cannot reach into the columns | *Gang proofs* in *Memmingen-CICQ verification* |
| `c_gang_store_forward` carries a coverage exclusion and is hit by the scheduler bench only | No port row pushes an incomplete packet to an output gang, so it cannot be reached at the ports | *Test plan and cover points* in *Memmingen-CICQ verification* |
| The tests check the link-reset hold of a gang switch, not the lane race that it prevents, and its margin against the markers comes from reading the RTL | The four synchronizers of a group are alike in simulation, so the race cannot be shown | *Link reset at a gang switch* in *Memmingen-CICQ verification* |
| One test with link reset pulses below the minimum width fails and stays in as an expected failure | A pulse that ends about when the synchronized reset starts lets a word move that the reset then cuts, and no RTL change can remove that | *Short link reset pulses* in *Memmingen-CICQ verification* |
| A core reset pulse below the minimum width can leave the egress and credit FIFOs out of step, so that delivered packets are sent again, until the next core reset | The link half of a FIFO can leave reset before the core half has entered it. The specification puts such a pulse outside its scope, and no test drives one | *Resets* in *Memmingen-CICQ interface*, row 62 of *Memmingen-CICQ design review* |
| Three gang tests take part of their expected outcome from the design | The specification does not fix the cycle at which a header or command meets the new gang state | *Outcomes taken from the design* in *Memmingen-CICQ verification* |
| A probe whose outcome at a gang switch is free, and a split racing it, are checked only by `test_gang_commit_under_load` | `test_gang_commit_no_stranded` sends only probes whose outcome is fixed | *Outcomes taken from the design* in *Memmingen-CICQ verification* |
| The testbench's gang teardown does not follow a member row commit that was pending before the gang formed, nor one written through the timed bus of `test_gang_contain` | It records only commits written while the row is a member, through the shared register write; `test_gang_split` sets its adapters itself | *Outcomes taken from the design* in *Memmingen-CICQ verification* |
| Dynamic shared thresholds, the last item of the later work, are not built | Only the Murphi model of their admission rule in the credit protocol is written, and it runs in `make model` | *Protocol models* in *Memmingen-CICQ architecture* |
| The top-level marking tests place each decision with one core cycle of margin, so a window off by one cycle at either edge would pass them | The pops and compares are timed from the ports across the clock crossing, and only the crosspoint bench checks the compare to the cycle | *Marking tests* in *Memmingen-CICQ verification* |
| No test marks a packet after a row drain clears a stopped crosspoint, or with a filler word, a discard or a refused packet in its held words under load, and the marks of classes 1 to 3 at thresholds 1 to 16 under full load are not checked in `test_marking_class0_bound` | The held-fill tests cover the rule with complete packets only, and the load tests need residence stamping on to place each compare | *Marking tests* in *Memmingen-CICQ verification* |
| Congestion marking has no mutant rows in the table, and `make pnr` has not been run on the crosspoint or the register block with it | A draw of five rows on its lines (seed 8) was run outside the table: four were killed or proved equivalent, and m67, the reset value of the column's copy of the marking enable, survived its test and its eqy proof did not finish, so the draw was not added. The layouts run one unit at a time | *Mutants* and *Place and route* in *Memmingen-CICQ results* |
| Residence stamping has not been through `make pnr` on the crosspoint or the register block, and `make gate` runs the residence and marking RTL with both enables off | The layouts run one unit at a time, and no gate-level test turns either enable on | *Place and route* and *Gate-level check* in *Memmingen-CICQ results* |
| No top-level test commits the residence enable under traffic at an input gang | `test_residence_commit_mid_traffic` runs at 4 ports, and only the ingress bench commits it under gang traffic | *Residence tests* in *Memmingen-CICQ verification* |
| The plane suite adds about 10 minutes of test time to `make test`, and uniform load on 2 planes runs under `make measure` only | The reorder makes short windows noisy, so the throughput tests need long ones | *Plane tests* in *Memmingen-CICQ verification* |
| The window of a `PLANE_ID` commit is tested on one switch only, and no balanced run drops packets on a disabled input | The multi-plane commit test keeps its wrong-plane headers away from the commit so that each outcome is certain | *Plane tests* in *Memmingen-CICQ verification* |
| The loss balance per output copy leaves out a copy refused for lack of room, the packets left in a crosspoint stopped by a descriptor error, and a packet cut at egress by a link reset | Those are counted in `CREDIT_VIOL`, nowhere, or as sent, as the specification states | *Losses per output copy* in *Memmingen-CICQ interface* |
| At 32 ports `make test` runs the gang traffic set with two packets per input and case, so full load there is a short burst | Sustained full load into and out of gangs runs at 8 ports in `make test` and at 32 ports in `make measure` | *Gang tests* in *Memmingen-CICQ verification* |
| `.ci/run` was timed on 8 cores only here, and its time varies from run to run: 28 minutes 0 seconds on commit 9439559 and 32 minutes 47 seconds on the docs-only commit 72e1405 after it, alone on the same machine, against an aim of 30 minutes, and a clean-clone run of an earlier commit took 45 minutes on another 8-core machine | `make coverage` is the long pole, and its time depends on the machine | *Continuous integration* in *Memmingen-CICQ results* |
| Four lines of `mcq_ingress_gang.v` (256, 257, 292 and 293), two lines of `mcq_colread.v` (575 and 576) and two scheduler branches are not hit | Lines 292 and 293 are the guard that reading the ingress finds unreachable. Lines 256 and 257, a lane closed on its last beat while it fills, and the column reader's lines, the idle egress side finding a word that is not a first word, were hit in earlier runs and are not reached by the tests of this commit | *Coverage and proofs* in *Memmingen-CICQ results* |
| `make gate` runs outside CI, at zero delay, on seed 1 and with three tests only | Icarus does not take the specify blocks of the cell models, so the check is functional | *Gate-level check* in *Memmingen-CICQ results* |
| The Liberty view of `fakeregfile_128x64` is used at both corners, and its model is named outside the `mcq_` prefix rule | The PDK has the view at the typical corner only, and a netlist simulates against the PDK cell's name | *RAM macros* and *Constraints* in *Memmingen-CICQ architecture* |
| Every column proof is bounded, and the progress proofs hold the whole bound only for heads complete by step 6 | The time per step grows quickly past the covers, and depth 45 misses the formal time budget | *What the proofs leave out* in *Memmingen-CICQ verification* |
| The unbounded unit proofs leave out head-of-line timeouts, four-class mode and the byte-deficit bound with several loaded classes | The crosspoint proof runs with 4-word regions, because 8-word regions did not finish, and the scheduler proof with a model of its crosspoint side | *Unbounded unit proofs* in *Memmingen-CICQ verification* |
| The SVA twins in `mcq_xpoint_queue_check` run in builds of up to 8 ports only | With 1,024 instances at 32 ports they slow `make coverage` far past the CI budget | *Crosspoint* in *Memmingen-CICQ verification* |
| Four behaviours are specified as built: the egress filler of a core reset can leave before a link reset that starts later in the core reset, the link-loss filler is written one link cycle after the gap (not visible at the ports), `OUT_POISONED` counts a poisoned packet that a link reset then cuts at the port, and `MAX_RES` uses the stamp as read | Each, found by reading the RTL against the specification, is harmless to the data | *Resets* and *Statistics* in *Memmingen-CICQ interface* |
| `make coverage` does not measure lines that only a 32-port build elaborates, nor continuous assignments, and three points are not hit | The 32-port modules run uninstrumented, and Verilator puts no line point on a continuous assignment | *Coverage and proofs* in *Memmingen-CICQ results* |
| The timeout discard limit is not model-checked | The column-pipeline model leaves out output disable, the row drain with discard, the window-head round robin and time, and two larger cases ran past five minutes | *Protocol models* in *Memmingen-CICQ architecture* |
| The head-of-line timeout limit is measured at the top level with at most 8 timed-out heads in a column | Only the scheduler bench measures many at once (88) | *Timeout limit* in *Memmingen-CICQ verification* |
| At 32 ports `make test` runs `test_contain` only in part, and two of its tests and one release order have run at 4 ports only | `make test` keeps its 32-port runs short for CI, and the `make measure` run of 3d1288c had only the ten older tests and one release order | *Performance runs* in *Memmingen-CICQ results* |
| `test_repartition_load` at 4 ports misses its 99% target on seeds 15, 19, 21, 23 and 29 of `make seeds` (worst output 97.85% to 98.86%) | The 4,000-link-cycle window of `make test` holds too few words at 4 ports for a 1% margin, and the seeds pass with `DRAIN_WINDOW=20000` | *Seeds* in *Memmingen-CICQ verification* |
| `test_soak` sends link errors to store-and-forward columns only and leaves out timeouts, held credit words and ECC errors | In a cut-through column the model cannot time whether such a packet was pushed before its last word | *Soak* in *Memmingen-CICQ verification* |
| In four-class mode a count whose healing word is lost as well can take up to 128 link cycles to arrive | This is the known limit of the specification, which the credit-loss tests hold | *Word selection* in *Memmingen-CICQ interface* |
| `test_hol_timeout_commit_zero` cannot place a discard to the cycle, and `test_sideband_rate` does not check the round robin among changed groups | The first sees a discard only as a sideband count, whose delay is bounded but not known to the cycle | *Limits of three directed tests* in *Memmingen-CICQ verification* |
| `test_drain_end_race` takes the earliest drain end that its reads show | Reads of `DRAIN_STATUS` can disagree by two core cycles | *Limits of three directed tests* in *Memmingen-CICQ verification* |
| The equivalence proof of mutant m42 takes the column as one collected partition, and a probe of eqy passed such a partition with a 2-bit output tied to different constants in the two designs, so m42 may be counted equivalent without being so | The proof was not checked against a planted fault on its own path, as the proofs of m56 to m58 were | *Equivalence proofs* in *Memmingen-CICQ verification* |
| Mutants m23 and m14 are waived, the limit of two | m23 could matter only with a link clock faster than the core clock, and eqy could not prove m14 redundant | *Mutants* in *Memmingen-CICQ results* |
| `make lint` at 32 ports needs about 6 GB for Verilator | Verilator lints the 32-port design whole | The `make lint` row of *Running* |
| The port count is a build define (`MCQ_NUM_PORTS`) instead of a top-level parameter | Verilator 5.052 cannot compile a parameterized module as a hierarchical block, and the 32-port model does not build in useful time without them | *Sizes and clocks* in *Memmingen-CICQ architecture* |
| The 32-port elaboration is split at the column, so loops that cross columns are checked in the 4-port elaboration only | Yosys with `read_slang` flattens the design, and 1,024 crosspoints take too long in one run | The `make elab` row of *Running* |
