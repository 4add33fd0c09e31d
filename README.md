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
in `doc/design_review.rst`. Software includes `sw/mcq_regs.h`.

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
| Head-of-line timeout | Built and tested at 4 ports and in the unit tests |
| Statistics per port and class, drops by reason, ECC counts, maximum residence, interrupt aggregation | Built, compared with the model at the end of every top-level test |
| `ECC_INJECT` error injection into the data lanes, side bits and descriptors | Built and tested at 4 ports |
| Core and link resets, each alone and together, in mid-traffic | Built and tested |
| ASAP7 register-file macros behind the RAM wrapper, `make synth` with OpenSTA | Built, see Synthesis and timing |

The port count is set per build by the define `MCQ_NUM_PORTS` (32 by default,
4 for the small build).

## Running

The tools are Verilator 5.052, slang, Yosys with `read_slang`, Verible, rumur,
the OpenROAD flow scripts with the ASAP7 platform, OpenSTA, and Python 3 with
cocotb 2.1, cocotbext-axi and cocotbext-apb. `.ci/run` installs the Debian and
Python packages into `build/`, checks the EDA tools on the path, runs the test
command below and then `make mutants`.

The test command is:

```
make lint test elab
```

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang `-Wextra -Werror` on the 32-port and 4-port builds, again with the bound checkers, and slang on the 32-port build with the RAM macros |
| `make test` | Unit tests of `mcq_xpoint`, `mcq_osched`, `mcq_stats` and `mcq_contain`, then the top-level tests (`dv/Makefile` lists them), with assertions on and random initial state, on every core |
| `make elab` | Yosys elaboration of the 4-port design whole and the 32-port design split at the column, failing on any latch, loop, undriven or multiply driven net |
| `make measure` | The top-level tests behind the measured results, at 32 ports on full windows (outside CI) |
| `make synth` | Synthesis of every unit on ASAP7 and OpenSTA at the slow and fast corners (outside CI) |
| `make model` | The two Murphi models of the credit protocol (outside CI) |
| `make mutants` | The mutant table applied to copies of the RTL, each run against its test |

`make -C dv top TOP_TESTS="test_smoke:4"` runs one module at 4 ports. `make
test` runs the 32-port throughput, latency, drain and credit-loss tests on
short windows and the class tests at 4 ports, to keep CI short. `make
measure` runs them at 32 ports on windows of 20,000 link cycles (4,000 for
the drain under load), with all 1,024 input-output pairs for the cut-through
latency and 1,000 class 0 probes. `dv/Makefile` sets every window, and you can
override any of them on the command line (`WINDOW=20000`, for example).

## Measured results

Figures below are at 32 ports with seed 1 unless the row says otherwise, and
the last column names the make target that measured each one. `make measure`
uses a throughput and byte-share window of 20,000 link cycles after 2,000 of
warm-up, 6,000 link cycles of credit loss, all 1,024 input-output pairs for
the latency, 1,000 class 0 probes, and a window of 4,000 link cycles after
1,000 of warm-up for the drain under load. The row marked *earlier RTL* was
measured by `make measure` before the last two scheduler changes (the
byte-deficit refill and the timeout rule for a stalled output). On the
current RTL the store-and-forward phase of `test_cut_through_pairs` ran into
the test's cycle watchdog, which the statistics reads had outgrown, so that
test failed in `make measure` after its first two phases had passed. The
watchdog is now sized by the rounds, and the full-size run has not been
repeated.

| Figure | Target | Measured | Test | Make |
|---|---|---|---|---|
| Unloaded cut-through latency, first word in to first word out, every one of the 1,024 pairs, 10-word packets, threshold 1 | at most 30 core cycles | worst 26.5 core cycles, mean 25.6 (832 pairs at 25, 192 at 26) | `test_cut_through_pairs` | `make measure` |
| The same at threshold 15, where the packet is complete first | none | worst 35.7, mean 35.7 core cycles | `test_cut_through_pairs` | `make measure` |
| The same in store-and-forward | none | worst 35.7, mean 35.7 core cycles (earlier RTL) | `test_cut_through_pairs` | `make measure` |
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
| One-word packets from all 32 inputs to one output | no idle egress cycle while packets wait | 0 idle cycles | `test_one_word_burst` | `make test` |
| One crosspoint streaming one-word packets | back-to-back egress | 0 idle cycles | `test_one_xp_stream` | `make test` |

## Mutants

`make mutants` applies the 30 rows of `dv/mutants/mutants.tsv`, deliberate
test bugs, each to a copy of the RTL and runs its test. Rows m15, m17, m18,
m21 and m12 left the table because their lines are gone, and m31 to m35 were
drawn in the statistics and drain units. 15 rows are in control logic and 15
elsewhere. In the last runs of each row, 25 are killed, 3 are proved
equivalent by eqy at 4 ports (m24 on the row-bus fields qualified by their
valid bit, m33 and m34 in `mcq_stats`, configs in `dv/mutants/eqy/`), and 2
are waived with their reasons in `dv/mutants/waivers.tsv`: m23, a
credit-return width that could only matter if the link clock were faster than
the core clock, and m14, a fourth step of the class search that the pointer's
reachable values make redundant and that eqy could not prove. The 30 rows
were not run together again after the last fixes (see known issues).

## Synthesis and timing

`make synth` synthesizes the 32-port design on ASAP7 (RVT cells) with the
crosspoint RAMs as `fakeregfile_128x64` macros, and times every unit with
OpenSTA at the slow corner (SS, 0.63 V, 100 C) and the fast corner (FF,
0.77 V, 25 C), with a 450 MHz core clock and a 390.625 MHz link clock.
Each unit is synthesized once and timed alone with the units it contains.
The top is timed with timing models of the column and the port.
`doc/architecture.rst` (Synthesis and timing) gives the method and the
constraints. A full run takes about an hour on three cores.

The tables list the cells, flops and macros of each unit without the units
it contains, and the worst slack of each unit with the units it contains.
Setup slack is at the slow corner and hold slack at the fast corner.
Crossing is the worst slack of the paths between the two clocks, which are
bounded at one core period. The timing is taken before placement, with ideal
clocks, no wire load and no reset paths, so every slack is an upper bound.

Leaf units of the current RTL (`make synth TIMED_UNITS="mcq_osched mcq_xpoint
mcq_colread mcq_ingress mcq_credit mcq_cfg mcq_contain mcq_stats"`):

| Unit | Instances | Cells | Flops | Macros | Area (um2) | Setup, core (ps) | Setup, link (ps) | Crossing (ps) | Hold, core (ps) | Hold, link (ps) |
|---|---|---|---|---|---|---|---|---|---|---|
| mcq_xpoint | 1024 | 6516 | 583 | 6 | 2454 | 777 | - | - | 27 | - |
| mcq_osched | 32 | 139661 | 21587 | 0 | 18308 | -66 (29 failing) | - | - | 48 | - |
| mcq_colread | 32 | 28043 | 8183 | 0 | 4903 | 1513 | 1651 | 1602 | 37 | 49 |
| mcq_ingress | 32 | 22535 | 6325 | 0 | 3869 | 977 | 1624 | 1053 | 37 | 49 |
| mcq_credit | 32 | 11121 | 2024 | 0 | 1633 | 1402 | 1721 | 1445 | 37 | 49 |
| mcq_cfg | 1 | 34104 | 6852 | 0 | 5072 | 922 | - | - | 37 | - |
| mcq_contain | 1 | 3825 | 683 | 0 | 541 | 1389 | - | - | 46 | - |
| mcq_stats | 1 | 324197 | 46801 | 0 | 44067 | 1055 | - | - | 47 | - |

The scheduler misses the core clock at the slow corner by 66 ps, on the path
from the progress input `s_prog_open_tag` to the round-robin mask of the
side-discard arbiter (see known issues). The descriptor windows of the
scheduler (8 entries per crosspoint and class, 128 windows per column) hold
20,224 of its 21,587 flops.

The column, the port and the top were last synthesized and timed on the RTL
before `mcq_contain` and `mcq_stats` were added, with these figures:

| Unit | Instances | Cells | Flops | Macros | Area (um2) | Setup, core (ps) | Setup, link (ps) | Crossing (ps) | Hold, core (ps) | Hold, link (ps) |
|---|---|---|---|---|---|---|---|---|---|---|
| mcq_top | 1 | 249 | 11 | 0 | 28 | 1167 | 1554 | - | 37 | 37 |
| mcq_column | 32 | 38 | 5 | 0 | 5 | 917 | 1646 | 1503 | 19 | 49 |
| mcq_port | 32 | 0 | 0 | 0 | 0 | 1050 | 1602 | 1122 | 37 | 49 |

At that point the whole design had 10.3 million cells, 1.40 million flops
and 6,144 macros, in 3.06 mm2 of cell and macro area, and the windows held
15,104 flops per column: 43% of the column's flops but about 6% of its area,
most of which is the crosspoint macros.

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
test that fails, or a weakness found by a test, a review, a model or by
reading.

- `mcq_osched` misses the 450 MHz core clock at the slow corner by 66 ps (29
  endpoints), from the progress input `s_prog_open_tag` through the tag
  compare to the mask register of the side-discard arbiter. The same path had
  479 ps of slack before the timeout rule for a stalled output added the next
  registers to the side discards. One synthesis run was made on the current
  RTL. The fix (registering the side-discard requests and qualifying them
  again in the grant cycle) is not built.
- The column, the port and the top have not been synthesized and timed with
  `mcq_contain` and `mcq_stats` in the design, and `make synth` has not been
  run whole on the current RTL. The macro Liberty view has one corner and is
  used at both. Simulation never runs the wrapper's macro path, and the macro
  model `rtl/common/fakeregfile_128x64.v` carries the PDK cell's name, outside
  the `mcq_` prefix rule, so that a netlist simulates against it.
- Coverage, the formal proofs (SymbiYosys), the gate-level reset check and
  `make pnr` are not built.
- Head-of-line timeout discards take a command slot that no read uses, so a
  column that reads a word in every core cycle delays them past the T x 1,024
  bound. A packet that is the next to start on an output with no packet in
  progress counts as chosen, so a stalled output holds back at most one
  packet per column from the timeout.
- `make model` was not run after the drain, epoch and timeout changes. The
  credit-protocol model toggles the epoch at every drain end, as the RTL now
  does. The column-pipeline model honours a timeout request only at the
  window head, while the RTL now also discards a timed-out packet from a
  next register, so that rule has no model check. The models also leave out
  two rows with two classes each and truncation inside a packet of more than
  two words (each ran past five minutes).
- At 32 ports `test_contain` runs only `test_output_disable_live` (400 link
  cycles of load) and `test_multicast_held_output` (a hold of 1,000 link
  cycles), and `test_resets` runs the core and link resets with 600 link
  cycles of traffic and leaves out the register sweep of
  `test_core_reset_forwarded_access`. The other containment tests (stuck
  egress, input disable, head-of-line timeout, link loss, one-word burst,
  both resets and the credit-violation counters) and the 99% target of the
  held multicast run in CI at 4 ports only. `MCQ_CONTAIN_FULL=1
  MCQ_CONTAIN_CYCLES=1000 MCQ_HOLD_CYCLES=10000 MCQ_TIMEOUT_TICKS=2` and
  `MCQ_RESET_FULL=1 MCQ_RESET_CYCLES=1500` give the full runs at 32 ports.
  Of these, only the both-resets, head-of-line timeout and credit-violation
  tests were run at 32 ports on the current testbench, and they passed. The 99% target for the other
  outputs of the held multicast is checked only over a full hold, because
  over a short hold one packet at the edge of the window moves the figure by
  about 1%.
- `make test` runs the drain under load at 32 ports on a window of 1,500
  link cycles after 500 of warm-up. The 99% figure for the other rows is
  measured by `make measure` only.
- At 32 ports the statistics check reads every counter that the model
  expects to be nonzero, the switch-wide counters and one whole port in turn,
  so a counter that moves where the model expects zero is caught only through
  the switch-wide counters or when its port is read whole.
- In four-class mode a count whose healing word is lost as well can take up
  to 128 link cycles to arrive, the known limit of the specification (Credit
  sideband). The credit-loss tests hold such double losses to that limit and
  every single loss to 64 link cycles.
- `test_drain_end_race` finds the drain end from reads of `DRAIN_STATUS`,
  which can disagree by two core cycles, and takes the earliest.
- Mutants m23 and m14 are waived, the limit of two. The proofs of m33 and
  m34 take about 10 minutes each, because eqy splits `mcq_stats` into about
  3,900 partitions.
- `mcq_osched.v` holds about 800 lines, past the split guideline of about
  600 lines of logic.
- `bash .ci/run` on a clean clone, run once at the end on this 8-core
  machine while a `make measure` run and synthesis kept it at a load of 10
  to 14, took 27 minutes for the setup, `make lint` and `make test` (the
  top-level modules 15 minutes with 8 at once) and about 35 more for `make
  mutants`, against the aims of ten and thirty minutes. That run failed: two
  repartition tests failed on a drain window shortened to 1,500 link cycles,
  since put back to 4,000, so `make elab` did not run in it, and the proofs of
  mutants m14 and m24 no longer passed. After that run `make elab` passed
  alone, `test_review` at 4 ports passed alone, `test_drain` at 32 ports had
  passed with the 4,000-cycle window in `make measure`, the mutant rows m14,
  m24 and m35 were rerun alone, and the whole `.ci/run` was not run again.
- The port count is a build define (`MCQ_NUM_PORTS`) instead of a top-level
  parameter, because Verilator 5.052 cannot compile a parameterized module
  as a hierarchical block, and the 32-port model does not build in useful
  time without hierarchical blocks.
- The 32-port elaboration is split at the column, so loops that cross
  columns are checked in the 4-port elaboration only.
