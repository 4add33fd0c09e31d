Memmingen-CICQ results
======================

These are the figures behind the summary tables of the README, with the runs
that produced them. Every figure names the make target that measured it and
the commit of the RTL it was taken on. A figure taken on an earlier commit of
the gang RTL that is not in this history names commit 54b12b0, as the README
states. Place and route and the synthesis runs name each unit's commit in
their tables.

Continuous integration
----------------------

``.ci/run`` starts the targets of the test command side by side. Lint and
elaboration take one core each, the proofs three, the tests three quarters of
the cores and the mutants three eighths, within a budget half above the core
count, and a target starts when enough of the budget is free. Lint,
elaboration and the proofs end early, so the tests then have the machine to
themselves.

``bash .ci/run`` on a clean clone of commit 9439559, whose reset pins reach
only their synchronizers, with an empty HOME and nothing else running passed
in 28 minutes 0 seconds on an 8-core machine: lint 10:39, elab 6:52,
coverage 27:50 (253 top-level tests passed and 1 expected failure, 99.8% of
lines, 99.6% of branches, 111 of 111 cover points), formal 15:02 (30 of 30)
and mutants 16:33 (54 rows: 42 killed, 10 equivalent, 2 waived, none
survived). The same run on commit 72e1405, which changes documents only,
passed in 32 minutes 47 seconds, over the aim of 30 minutes: lint 12:46, elab
8:21, coverage 32:32, formal 18:33 and mutants 18:14.

``bash .ci/run`` with ``CI_CORES=6`` on a clean clone of commit 4b8ac70, whose
reset pins reach only their synchronizers, with an empty HOME, passed in 44
minutes 41 seconds beside a layout, the 32-port synthesis timing and ``make
gate``: lint 14:22, elab 8:18, coverage 44:28 (253 top-level tests passed and
1 expected failure), formal 16:49 (30 of 30) and mutants 25:09 (54 rows: 42
killed, 10 equivalent, 2 waived, none survived).

``bash .ci/run`` on a clean clone of commit 5af72ff, which adds congestion
marking, with an empty HOME and nothing else running passed in 24 minutes 44
seconds on an 8-core machine on 2026-12-23: lint 9:39, elab 6:24, coverage
24:33 (246 top-level tests passed and 3 expected failures), formal 13:14 (30
of 30) and mutants 14:45 (54 rows). A run of an earlier commit of the same
work, with a layout and a synthesis beside it, took 51 minutes 15 seconds.

``bash .ci/run`` on a clean clone with an empty HOME passed in 21 minutes 22
seconds on an 8-core machine on 2026-12-22, on commit f8e7510, with nothing
else running, within its aim of 30 minutes on 8 cores. It passed in 19 minutes
53 seconds on commit 6b64e87, before the link-reset hold of the gang switch
and its test. An earlier run on a copy with the RTL of commit 54b12b0 passed
in 28 minutes 16 seconds with a layout and a model build of ``make measure``
beside it, and the last run before port ganging, on commit 8314ad0, passed in
26 minutes 17 seconds.

.. list-table::
   :header-rows: 1
   :widths: 22 8 28 22 20

   * - Target
     - Cores
     - Commit f8e7510, alone
     - Commit 6b64e87, alone
     - Before port ganging
   * - ``make lint``
     - 1
     - 8:12
     - 8:02
     - 10:49
   * - ``make elab``
     - 1
     - 5:31
     - 5:19
     - 7:23
   * - ``make coverage``
     - 6
     - 21:12 (194 top-level tests passed and 3 expected failures, and 13 unit
       benches)
     - 19:41 (193 tests and 3 expected failures, 13 benches)
     - 26:01 (125 tests, 11 benches)
   * - ``make formal``
     - 3
     - 12:47 (30 tasks, 2,048 s of CPU)
     - 12:16 (30 tasks, 1,984 s of CPU)
     - 15:22 (24 tasks)
   * - ``make mutants`` (40 rows)
     - 3
     - 10:47
     - 9:29
     - 11:52 (30 rows)

``make coverage`` sets the time. In the run of f8e7510 the six longest 32-port
modules (``test_drain``, ``test_latency``, ``test_uniform``, ``test_credit``,
``test_traffic_set`` and ``test_permutation``) took 8 to 10.5 minutes each.
The eighteen 8-port module runs took about 20 minutes of test time together,
on slots that the 32-port modules leave free, and ``test_gang_set`` took 82
seconds at 32 ports. No test was moved to ``make measure``. The run was timed
on 8 cores only. On a machine with two cores every target gets one or two
cores, and the run was not timed there.

One run of the gang tree on another machine failed in ``make coverage`` when
it could not create a log folder, and took 29 minutes to get there. It was not
reproduced here. The likeliest cause is a full disk, because the mutant run
then kept about 9 GB of models. ``.ci/run`` now prints the free disk at each
target's end, the mutant run deletes each mutant's models once it is judged,
and a module that cannot write its folder fails with the reason.

Performance runs
----------------

Every ``make measure`` figure of the README but the gang rows comes from one
``make measure`` run on the RTL of commit 3d1288c, in which all 33 tests of
the eight modules passed. The run took 2 hours with ``JOBS=2 PARALLEL=2`` on a
machine shared with a layout and a synthesis. The build of the model took 8
minutes of it, and ``test_classes``, the longest module, took 61 minutes. The
timeout-limit row of the scheduler bench is from ``make -C dv/unit osched`` on
seed 7, on the same RTL. ``make measure`` was not run again on the
port-ganging RTL, where the modules of ``make test`` check the ports on short
windows only.

The gang rows are from commit f8e7510, at 32 ports with seed 1. They come from
``test_gang_traffic`` and ``test_gang_latency`` run with the windows and
settings of ``make measure`` through ``dv/env/run.py``, in six runs side by
side split by its test filter (``-k``) after one build of the model, with
nothing else running. Every test passed, which includes the check of each test
against its target and the traffic set and multicast of ``test_gang_traffic``
at 32 ports with 10 packets per input. The whole run took 13 minutes 24
seconds, and the longest test (``test_gang_fan_in_out``) 12 minutes. A run on
commit 6b64e87, before the link-reset hold of the gang switch, and one on an
earlier commit of the gang RTL gave the same figures. At 32 ports the latency
test times each pair once under each of its five lane skews, whatever
``LATENCY_ROUNDS`` asks beyond five, so the run at the ``make test`` setting
that gave these rows is the same as the ``make measure`` run.

At 32 ports ``make test`` runs ``test_contain`` only in part and on short
windows. Under ``make measure`` its ten older tests passed whole at 32 ports
on the RTL of commit 3d1288c, ``test_both_resets`` with one release order. The
two newer tests (``test_multicast_disabled_output`` and
``test_hol_timeout_commit_zero``) and the second release order have run at 4
ports only. The full read of every statistics counter of every port runs in
``make measure`` only, in ``test_output_disable_live`` (*Full statistics read*
in *Memmingen-CICQ verification*).

Coverage and proofs
-------------------

The clean-clone CI run of commit 4b8ac70, whose port handshakes are gated by
the synchronized hold, gave 99.8% of lines (2,268 of 2,272), 99.6% of
branches (889 of 893) and 111 of 111 cover points. The lines and branches not
hit are at lines 256, 257, 292 and 293 of ``mcq_ingress_gang.v``, the two
scheduler branches below, and lines 575 and 576 of ``mcq_colread.v``, the
idle egress side finding a word that is not a first word, which the run of
commit 5af72ff hit and the run of commit aa415d0 did not.

The coverage and proof figures below are from a clean-clone ``.ci/run`` of
commit aa415d0, which adds residence stamping, with the targets ``lint elab
coverage formal`` only, on an 8-core machine shared with a layout and mutant
runs. It passed in 43 minutes 37 seconds, a time that says nothing of CI
alone. The clean-clone CI run of commit 5af72ff, which adds congestion
marking, gave 99.8% of lines (2,267 of 2,271), 99.6% of branches (889 of 893)
and 111 of 111 cover points, with every column proof at the depths below and
30 of 30 proof tasks passed. Its holes are the osched branches below, the
guard of ``mcq_ingress_gang.v``, now at lines 292 and 293, and lines 256 and
257 of the same file, a lane that is closed on the last beat of a packet
that it fills, which the tests of that commit do not reach. Every line of the
column reader is hit in that run. The column proofs tie every gang port off, and the gang proofs of the
last four proof rows cover ganging at 4 ports. *Formal proofs*, *Unbounded
unit proofs* and *Gang proofs* in *Memmingen-CICQ verification* give the
harnesses, depths and task times.

.. list-table::
   :header-rows: 1
   :widths: 34 14 36 16

   * - Check
     - Target
     - Result
     - Make
   * - Line coverage of the RTL, unit benches and 4-port and 8-port top-level
       tests merged
     - at least 90%
     - 99.9% (2,212 of 2,215)
     - ``make coverage``
   * - Branch coverage, the same
     - at least 90%
     - 99.7% (862 of 865)
     - ``make coverage``
   * - Cover points of the test plan
     - every point hit
     - 103 of 103 (95 in the RTL, 8 events in the testbench).
       ``c_gang_store_forward`` is hit in the scheduler bench only, because it
       cannot be reached at the ports, and ``c_seen_fill`` 43 times in
       ``test_gang_lanes`` and ``test_gang_cases``
     - ``make coverage``
   * - Order of packets per input, output and class, 4 ports
     - proved
     - bounded to depth 21
     - ``make formal``
   * - Exactly once: each packet frees its words and advances its count once,
       4 ports
     - proved
     - bounded to depth 14
     - ``make formal``
   * - Cut-through: no read passes the write pointer, 4 ports
     - proved
     - bounded to depth 15
     - ``make formal``
   * - Progress of a class 0 head, and of a class 1 head with class 0 idle, 4
       ports
     - within the stated bound (33 core cycles at this size)
     - bounded to depth 40
     - ``make formal``
   * - No egress gap inside a packet while ``m_axis_tready`` is high, 4 ports
     - proved
     - bounded to depth 30
     - ``make formal``
   * - Reach of every column proof: a region wrap, a read and a discard in one
       row, two rows granted, and a progress head behind every other row
     - reached within the proof's depth
     - reached by step 20 at the latest
     - ``make formal``
   * - Crosspoint alone, 2 classes of 4 words: exactly once, read behind
       write, in-order frees and pushes, with the scheduler side free within
       its contract
     - proved
     - proved by k-induction in four assertion groups
     - ``make formal``
   * - Scheduler alone, 4 ports, 2 classes: commands in push order per row and
       class, no packet served twice
     - proved
     - proved by k-induction
     - ``make formal``
   * - Scheduler alone: a complete class 0 head, and a class 1 head with class
       0 idle, starts within the stated bound less the 3 crosspoint cycles (30
       core cycles)
     - proved
     - induction step passed with a base case bounded to depth 22
     - ``make formal``
   * - Crosspoints of an input gang's set in a port column, 4 ports: same open
       packet, words held, descriptors and departures
     - proved
     - bounded to depth 15, and the departures in one cycle proved by
       k-induction
     - ``make formal``
   * - Crosspoints of a set between an input gang and an output gang, 4 ports:
       the same, with departures in the same cycle in all four columns
     - proved
     - proved by k-induction
     - ``make formal``
   * - Packets of an input gang through an output gang, 4 ports, class 0, no
       link errors: each lane sends every packet once, in order, word 4b + j
       in beat b, pads with zero data
     - proved
     - bounded to depth 24
     - ``make formal``
   * - Reach of the gang proofs: a set departs, a set wraps its region, a pad
       leaves, two packets leave every lane
     - reached within the proof's depth
     - reached by step 21 at the latest
     - ``make formal``
   * - Random top-level modules at 4 ports on seeds 2 to 11
     - pass
     - 40 of 40 module runs of ``test_uniform``, ``test_classes``,
       ``test_drain`` and ``test_contain`` passed on the RTL before port
       ganging, and were not rerun since
     - ``make seeds``

Coverage by unit, from ``make coverage`` in the same run, counts lines and
branches after the exclusions in ``dv/coverage/exclusions.txt``:

.. list-table::
   :header-rows: 1
   :widths: 16 16 16 52

   * - Unit
     - Lines
     - Branches
     - Lines not hit
   * - cfg
     - 199 of 199
     - 96 of 96
     -
   * - colread
     - 153 of 155
     - 49 of 49
     - ``mcq_colread.v`` 492, 493
   * - common
     - 63 of 63
     - 25 of 25
     -
   * - contain
     - 118 of 118
     - 43 of 43
     -
   * - credit
     - 104 of 104
     - 40 of 40
     -
   * - ingress
     - 369 of 370
     - 131 of 132
     - ``mcq_ingress_gang.v`` 286, 287 (the branch of 286 and the line 287 it
       guards)
   * - osched
     - 489 of 489
     - 171 of 173
     - ``mcq_osched.v`` 174, ``mcq_osched_tracker.v`` 63 (branches)
   * - stats
     - 236 of 236
     - 83 of 83
     -
   * - top
     - 71 of 71
     - 52 of 52
     -
   * - xpoint
     - 287 of 287
     - 123 of 123
     -

One branch of ``mcq_ingress_gang.v`` and the line it guards (286 and 287) are
not hit: the pop of a link-loss marker by an idle lane that holds no packet.
Reading the ingress finds it unreachable. A link-loss marker is written only
by a gap inside a lane packet, so it follows a word that is not the lane
packet's last, and every state that a lane enters on popping such a word pops
the marker itself. A group cannot switch while a lane is inside a packet. The
branch stays as a guard. The other points not hit are the idle state of the
egress link side seeing a word that is not a first word (``mcq_colread``), and
the push and progress-export race branches in ``mcq_osched`` and
``mcq_osched_tracker``.

Mutants
-------

*Mutants* in *Memmingen-CICQ verification* describes the draws and the
equivalence proofs. The table has 54 rows. Of them, 42 are killed, 10 are
proved equivalent and 2 are waived, and none survived, but the rows come
from two runs on different RTL, as below. The clean-clone CI run of commit
5af72ff then ran all 54 rows together on the marking RTL and gave the same
outcome (*Continuous integration*).

A draw on the congestion marking lines, ``mutate.py draw --since f71837e
--total 6 --seed 8`` over every unit, gave five rows and was run outside the
table. m63 (the reset value of the marking unit's written flag) was proved
equivalent by eqy, m64 (the leader term of the mark decision) and m66 (a
threshold field width in the register block) were killed by the crosspoint
and register block benches, and m65 (the reset value of the active
``COL_MARK`` enable) by the new register block test
``test_col_reset_settings``, which checks every column's active settings
after a reset. m67, the reset value of the column's copy of the marking
enable, survived ``test_held_fill``. Reading the RTL finds it unobservable,
because no read command reaches a crosspoint in the first cycle after a
reset, but its eqy proof, which needs the scheduler whole, did not finish
within the 900-second limit of a proof. The draw was therefore not added to
the table, and ``test_col_reset_settings`` is kept in the register block
bench.

The residence draw (m56 to m62) was run with ``python3 dv/mutants/mutate.py
run --jobs 2 --proof-jobs 2`` and the row ids, the command behind ``make
mutants`` for those rows only. It ran on the RTL of commit 48a68ff, except
that ``rtl/include/mcq_defs.vh`` was that of f71837e. That file adds the
congestion marking macros and also moves ``MCQ_REG_STAT_LAST`` from 0xC4 to
0xC8, which ``mcq_stats`` reads as the last mapped field of a port's
statistics, so the statistics unit is not quite that of 48a68ff. In the first
run m59, m60 and m61 were killed and the other four survived their tests.
The second run had the three eqy configs and ``test_age_tick``, and the row
of m62 named that test. The 8-core machine was shared with other jobs at a
load average above 20, which the times below include.

.. list-table::
   :header-rows: 1
   :widths: 8 32 12 32 16

   * - Row
     - Line
     - Result
     - Test or proof
     - Time
   * - m56
     - ``mcq_column.v`` reset of the age tick copy
     - Equivalent
     - ``eqy/m56.eqy``
     - 286 s
   * - m57
     - ``mcq_top.v`` lane select of a port
     - Equivalent
     - ``eqy/m57.eqy``
     - 160 s
   * - m58
     - ``mcq_ingress_core.v`` reset of the kept stamped flag
     - Equivalent
     - ``eqy/m58.eqy``
     - 132 s
   * - m59
     - ``mcq_ingress.v`` FIFO data into the core
     - Killed
     - ``test_min_to_one`` at 4 ports
     - 21 s
   * - m60
     - ``mcq_xpoint_guard.v`` count of held packets
     - Killed
     - ``xp_age_guard``
     - 8 s
   * - m61
     - ``mcq_xpoint_guard.v`` count at the tick before last
     - Killed
     - ``xp_age_guard``
     - 13 s
   * - m62
     - ``mcq_colread.v`` reset of the age tick
     - Killed
     - ``test_age_tick`` (column reader bench)
     - 8 s

The other 47 rows were last run together on the RTL of 9adf3c1, as below,
and have not been run on the residence RTL. Rows m23, m37, m42, m46 and m54
lie in lines that residence stamping moved, and their recorded lines were
moved with them. The 54 rows have not run together in one ``make mutants``.

Each row of the gang draw (m38 to m47) was run alone or beside one other
with ``mutate.py run``, on the loaded 8-core machine, after the unmutated
8-port model was built:

.. list-table::
   :header-rows: 1
   :widths: 8 32 12 32 16

   * - Row
     - Line
     - Result
     - Test or proof
     - Time
   * - m38
     - ``mcq_ingress_gang.v`` filler flag
     - Killed
     - ``test_lane_events_cut_through`` at 8 ports
     - about 80 s
   * - m39
     - ``mcq_ingress_gang.v`` beat count reset
     - Equivalent
     - ``eqy/m39.eqy``
     - 76 s
   * - m40
     - ``mcq_ingress_core.v`` block vector take
     - Killed
     - ``a_block_at_boundary`` in ``test_gang_commit`` at 8 ports
     - 252 s with the model build
   * - m41
     - ``mcq_ingress_gang.v`` gap marker
     - Killed
     - ``test_link_reset_during_discard`` at 8 ports
     - 27 s
   * - m42
     - ``mcq_column.v`` member lane row
     - Equivalent
     - ``eqy/m42.eqy``
     - 374 s (117 s in CI as one partition)
   * - m43
     - ``mcq_top.v`` gang credit return
     - Killed
     - ``test_lanes_random_ready`` at 8 ports
     - 93 s
   * - m44
     - ``mcq_osched_cmd.v`` side discard last
     - Equivalent
     - ``eqy/m44.eqy``
     - 15 s
   * - m45
     - ``mcq_osched.v`` last lane of a beat
     - Killed
     - ``os_gang_output_leader``
     - 131 s
   * - m46
     - ``mcq_xpoint.v`` read valid reset
     - Killed
     - ``xp_gang_column_slices``
     - 47 s
   * - m47
     - ``mcq_contain.v`` pad row of a group
     - Killed
     - ``test_gang_switch_window`` (4 ports)
     - 11 s

All 47 rows, with the plane draw (m48 to m55), ran together in ``make
mutants`` of a clean-clone ``.ci/run`` of commit 9adf3c1 in 18 minutes 15
seconds on three cores, beside the other targets and a layout. Of the 47, 38
were killed, 7 were proved equivalent (m24, m33, m34, m39, m42, m44 and m49,
which took 502 s), 2 are waived as below, and none survived. The run failed
in another target, in plane tests whose harness was then fixed, so the table's
figures stand. Rows m23, m37, m42, m46 and m54 were then moved to their lines
after residence stamping, with their old text.

All 40 rows ran together in ``make mutants`` of the clean-clone ``.ci/run`` on
the copy with the RTL of commit 54b12b0, in 9 minutes 48 seconds on three
cores. Of the 40, 32 were killed and 6 were proved equivalent by eqy (m24,
m33, m34, m39, m42 and m44, as *Equivalence proofs* in *Memmingen-CICQ
verification* describes). None survived, and 2 are waived with their reasons
in ``dv/mutants/waivers.tsv``. The first is m23, a credit-return width that
could only matter if the link clock were faster than the core clock. The
second is m14, a fourth step of the class search that the pointer's reachable
values make redundant and that eqy could not prove. The lines of m25
(``mcq_cfg.v``) and m47 (``mcq_contain.v``) had been moved to their new place
in the table after the drain outputs were registered and the gang state was
copied, and both were killed in that run (38 s and 9 s).

Synthesis and timing
--------------------

``make synth`` synthesizes the 32-port design on ASAP7 and times every unit at
both corners by the method of *Synthesis and timing* in *Memmingen-CICQ
architecture*. The crosspoint RAMs are ``fakeregfile_128x64`` macros, and
``syn/sta.tcl`` stops on a port without a minimum and a maximum delay. The
delays of the gang ports between the ports and between the columns of a group,
and their reason, are in ``syn/constraint.sdc``.

A whole run on commit f76ba7b, whose reset pins reach only their
synchronizers and whose port handshakes are gated by the link register
``link_port_hold``, met every check of ``make synth``: every unit port meets
flops of its own clock or a synchronizer only, every figure is present, no
slack is negative at either corner, and every unit and the top keep at least a
tenth of the period as setup slack on both clocks. The core setup slack is
``mcq_xpoint`` 715 ps (9,214 cells, 738 flops), ``mcq_osched`` 285 ps, the
least, ``mcq_colread`` 1,234 ps, ``mcq_ingress`` 981 ps, ``mcq_credit`` 1,402
ps, ``mcq_cfg`` 912 ps, ``mcq_contain`` 1,028 ps, ``mcq_stats`` 1,101 ps,
``mcq_column`` 373 ps, ``mcq_port`` 981 ps and ``mcq_top`` 376 ps (501 cells,
270 flops), with 1,576 ps of link setup slack at the top. The least hold slack
is 21 ps in the crosspoint at the fast corner. The whole design has 16,421,889
cells, 2,061,714 flops and 6,144 macros in 3,832,909 um2. The netlists took 27
minutes with two jobs, and the timing 53 minutes with two jobs beside two
layouts and a CI run, of which the column's timing model took 20 minutes.

A whole run on commit 9adf3c1, which adds the plane check, its ``IN_PLANE``
counter and source stamping to the registered gang settings, took 33 minutes
with two jobs beside a layout, the proofs and simulations. Every unit and the
top meet both clocks at both corners with at least a tenth of the period as
core setup slack: ``mcq_xpoint`` 937 ps (6,852 cells, 600 flops),
``mcq_osched`` 285 ps, ``mcq_colread`` 1,231 ps (28,095 cells, 8,239 flops),
``mcq_ingress`` 1,023 ps (25,141 cells, 6,723 flops), ``mcq_credit`` 1,402 ps,
``mcq_cfg`` 872 ps (43,627 cells, 9,748 flops), ``mcq_contain`` 1,028 ps,
``mcq_stats`` 1,091 ps (330,314 cells, 47,858 flops), ``mcq_column`` 373 ps,
``mcq_port`` 1,023 ps and ``mcq_top`` 376 ps. The least hold slack is 20 ps in
the crosspoint at the fast corner, and the least crossing slack 1,134 ps in
the ingress. The whole design has 13,950,763 cells, 1,910,575 flops and 6,144
macros in 3,539,472 um2.

A whole run on commit 4b66859, which adds residence stamping and congestion
marking, took 26 minutes with two jobs beside a layout and a CI run. Every
unit and the top meet both clocks at both corners with at least a tenth of the
period as core setup slack: ``mcq_xpoint`` 764 ps (9,122 cells, 738 flops),
``mcq_osched`` 285 ps, ``mcq_colread`` 1,234 ps (28,823 cells, 8,371 flops),
``mcq_ingress`` 981 ps (25,461 cells, 6,780 flops), ``mcq_credit`` 1,402 ps,
``mcq_cfg`` 912 ps (52,599 cells, 11,766 flops), ``mcq_contain`` 1,028 ps,
``mcq_stats`` 1,101 ps (334,662 cells, 48,914 flops), ``mcq_column`` 373 ps,
``mcq_port`` 981 ps and ``mcq_top`` 376 ps. The least hold slack is 27 ps in
the crosspoint at the fast corner, and the least crossing slack 1,113 ps in
the ingress. The whole design has 16,323,571 cells, 2,061,713 flops and 6,144
macros in 3,817,690 um2, against 13,950,763 cells and 1,910,575 flops on
commit 9adf3c1. The crosspoint's age guard accounts for about 100 flops and
its marking limits for 40, and the four limit multipliers for most of the
1,433 cells that the crosspoint gained with marking.

The run before it, on commit 6847dc8, built the marking limit from the
command's class in the cycle before the read. The crosspoint alone had 630 ps,
but the column failed at -374 ps (288 endpoints) and the top at -94 ps (32
endpoints), on paths from the gang lane setting through the multiplexer that
gives a member column its leader's commands, into the multiply of every
crosspoint. Commit 4b66859 keeps one limit per class instead (*Congestion
marking* in *Memmingen-CICQ architecture*).

A whole run on commit ed63ca5, which registers the settings that
``mcq_cfg`` selects for a gang member and the head-of-line timeout flag of the
crosspoint, took 48 minutes with two jobs beside simulations and the proofs.
Every unit and the top meet both clocks at both corners with at least a tenth
of the period as core setup slack: ``mcq_xpoint`` 937 ps, ``mcq_osched`` 285
ps, ``mcq_colread`` 1,231 ps, ``mcq_ingress`` 940 ps, ``mcq_credit`` 1,402 ps,
``mcq_cfg`` 943 ps (43,623 cells, 9,740 flops), ``mcq_contain`` 1,028 ps,
``mcq_stats`` 1,107 ps, ``mcq_column`` 373 ps, ``mcq_port`` 940 ps and
``mcq_top`` 376 ps. The top's worst path now runs from the row discard
register of ``mcq_contain`` into the columns, and the column's from its
quanta input into the scheduler's class pick.

The tables below are from a whole run on commit ef4bc51, which took 18 minutes with
three jobs on an 8-core machine that was also running the layout of the drain
unit, ``make gate`` and 8-port simulations. Every unit and the top meet both
clocks at both corners. The top's core setup slack (44 ps) and the column's
(212 ps) are positive but below a tenth of the period. An earlier run on the
RTL of commit 54b12b0, before the link-reset term of the gang switch, gave the
same figures except for the drain unit (5,008 cells, 754 um2, 1,049 ps of core
setup slack, 47 ps of hold slack) and the top (516 cells, 267 flops).

Each table lists the cells, flops and macros of a unit without the units it
contains, and the worst slack of the unit with the units it contains. Setup
slack is at the slow corner and hold slack at the fast corner. Crossing is the
worst slack of the paths between the two clocks, which are bounded at one core
period. The timing is taken before placement, with ideal clocks, no wire load
and no reset paths.

Leaf units (``make synth``, commit ef4bc51):

.. list-table::
   :header-rows: 1
   :widths: 14 9 9 8 7 9 9 9 9 8 9

   * - Unit
     - Instances
     - Cells
     - Flops
     - Macros
     - Area (um2)
     - Setup, core (ps)
     - Setup, link (ps)
     - Crossing (ps)
     - Hold, core (ps)
     - Hold, link (ps)
   * - mcq_xpoint
     - 1024
     - 6490
     - 596
     - 6
     - 2451
     - 760
     - -
     - -
     - 23
     - -
   * - mcq_osched
     - 32
     - 139667
     - 21493
     - 0
     - 18325
     - 285
     - -
     - -
     - 48
     - -
   * - mcq_colread
     - 32
     - 28322
     - 8209
     - 0
     - 4952
     - 1231
     - 1730
     - 1578
     - 37
     - 49
   * - mcq_ingress
     - 32
     - 25555
     - 6717
     - 0
     - 4235
     - 940
     - 1616
     - 1138
     - 37
     - 49
   * - mcq_credit
     - 32
     - 11121
     - 2024
     - 0
     - 1633
     - 1402
     - 1721
     - 1445
     - 37
     - 49
   * - mcq_cfg
     - 1
     - 37856
     - 6892
     - 0
     - 5413
     - 880
     - -
     - -
     - 37
     - -
   * - mcq_contain
     - 1
     - 5039
     - 1020
     - 0
     - 760
     - 1028
     - -
     - -
     - 46
     - -
   * - mcq_stats
     - 1
     - 327624
     - 46802
     - 0
     - 44370
     - 1107
     - -
     - -
     - 47
     - -

Units that contain others (``make synth``, commit ef4bc51):

.. list-table::
   :header-rows: 1
   :widths: 14 9 9 8 7 9 9 9 9 8 9

   * - Unit
     - Instances
     - Cells
     - Flops
     - Macros
     - Area (um2)
     - Setup, core (ps)
     - Setup, link (ps)
     - Crossing (ps)
     - Hold, core (ps)
     - Hold, link (ps)
   * - mcq_column
     - 32
     - 812
     - 185
     - 0
     - 124
     - 212
     - 1730
     - 1578
     - 23
     - 49
   * - mcq_port
     - 32
     - 0
     - 0
     - 0
     - 0
     - 940
     - 1616
     - 1138
     - 37
     - 49
   * - mcq_top
     - 1
     - 519
     - 269
     - 0
     - 121
     - 44
     - 1591
     - 2057
     - 37
     - 37

Summed over the instances, the whole design has 13,592,062 cells, 1,901,383
flops and 6,144 macros in 3.50 mm2 (3,497,483 um2) of cell and macro area
(``make synth``, commit ef4bc51). The scheduler's descriptor windows (8
entries per crosspoint and class, 128 windows per column) hold 19,712 of its
21,493 flops.

The top's worst path runs from the leader's row settings that ``mcq_cfg``
keeps for a member row into the columns (44 ps), and its crossing paths have
2,057 ps. The column's worst path (212 ps) runs from its copy of the timeout
limit through the scheduler's class pick, and the scheduler's own worst path
is 285 ps (385 ps before port ganging). On the RTL of release 1.0 (commit
7313171), before port ganging, every unit and the top met both clocks at both
corners with at least a tenth of the period as setup slack, the top's worst
path being 269 ps from a drain state register of ``mcq_contain`` into the
columns.

The first run on the gang RTL, on an earlier commit, missed the core clock at
the top by 1,808 ps with 48,545 failing endpoints. The gang-active bits of
``mcq_cfg`` each drove 170 loads unbuffered (1,360 ps at the slow corner). In
``mcq_contain`` they selected between a member row's own drain state and its
leader's in one gate that drove the row discard input of all 32 columns (2,814
ps against 1,006 ps required). Two changes closed it. ``mcq_contain`` now
drives its row hold, discard and apply outputs from registers loaded with the
next-state terms, which keeps their cycle (*Port ganging* in *Memmingen-CICQ
architecture*). ``mcq_top`` holds a copy of the gang state for each port and
its column, loaded from the state's next value in ``mcq_cfg`` and kept apart
from the other copies in synthesis. A run with the copies merged back into one
register by synthesis still missed by 459 ps with 1,056 failing endpoints.

The top missed the core clock twice before port ganging: by 6,818 ps when one
register of ``mcq_cfg`` drove the timeout limit into every crosspoint of the
switch, and by 4,404 ps when the head-of-line tick of ``mcq_contain`` and the
injection settings of ``mcq_stats`` did the same. Each column now registers
all of them once before its crosspoints.

Place and route
---------------

``make pnr`` lays out the 4-port build by the method of *Place and route* in
*Memmingen-CICQ architecture*, and ``syn/pnr_summary.py`` prints one row per
unit from the flow's reports and a timing run of ``syn/pnr_sta.tcl`` at both
corners on the routed database. After synthesis the 4-port design has 422,623
cells and 96 macros, so every leaf unit is laid out on its own, selected by
``DESIGN_NAME``: ``mcq_xpoint`` (6,516 cells and its six macros),
``mcq_osched`` (19,608), ``mcq_colread`` (22,766), ``mcq_ingress`` (22,338),
``mcq_credit`` (3,065), ``mcq_cfg`` (4,737), ``mcq_contain`` (460) and
``mcq_stats`` (37,927).

The flow's make runs one step at a time (``-j1``), because its rules name some
outputs of a step only as prerequisites, and ``make pnr -j`` runs several
units at once. The cell counts in the tables are after placement and timing
repair, so they include buffers. The times are wall times on a machine shared
with other work, and the memory is the flow's peak.

Reset constraints
~~~~~~~~~~~~~~~~~

The three units that take ``link_core_rst`` were laid out again once it had
become a link-clock port: the column reader and the credit unit side by side
with ``NUM_CORES=3`` each, then the ingress with ``NUM_CORES=3`` beside the
32-port synthesis timing and a CI run. All three ran on commit 1146c28, whose
``syn/constraint.sdc``, ``syn/config.mk`` and unit RTL are those of commit
f76ba7b, and the routed timing used ``syn/pnr_sta.tcl`` of commit 7e4768b,
which also times every reset port and fails on one with no timed path. The
column reader and the credit unit also hold residence stamping and congestion
marking. ``syn/pnr_summary.py`` passed on all three. The other five leaf
units have no link-clock port, and their layouts below stand. Their routed
timing was not run again with the report of the reset ports.

.. list-table::
   :header-rows: 1
   :widths: 11 7 6 5 6 7 6 6 6 6 4 6 14 8

   * - Unit
     - Commit
     - Cells
     - Macros
     - Area (um2)
     - Utilization
     - Setup WC (ps)
     - Hold WC (ps)
     - Setup BC (ps)
     - Hold BC (ps)
     - DRC
     - Unrouted
     - Wall time, peak memory
     - Make
   * - mcq_colread
     - 1146c28
     - 27945
     - 0
     - 4351
     - 40%
     - 938
     - 59
     - 1134
     - 28
     - 0
     - 0
     - 50 min, 10.3 GB (3 threads)
     - ``make pnr``
   * - mcq_credit
     - 1146c28
     - 3094
     - 0
     - 487
     - 53%
     - 1417
     - 29
     - 1645
     - 32
     - 0
     - 0
     - 14 min (3 threads)
     - ``make pnr``
   * - mcq_ingress
     - 1146c28
     - 24999
     - 0
     - 4366
     - 43%
     - 529
     - 51
     - 1409
     - 25
     - 0
     - 0
     - 1 h 8 min, 9.9 GB (3 threads)
     - ``make pnr``

The worst slack of the paths from each link-clock reset port, in ps:

.. list-table::
   :header-rows: 1
   :widths: 16 16 17 17 17 17

   * - Unit
     - Port
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
   * - mcq_colread
     - ``link_core_rst``
     - 1534
     - 110
     - 1787
     - 92
   * - mcq_colread
     - ``link_rst``
     - 1332
     - 98
     - 1438
     - 88
   * - mcq_credit
     - ``link_core_rst``
     - 1786
     - 64
     - 1905
     - 94
   * - mcq_credit
     - ``link_rst``
     - 1790
     - 80
     - 1908
     - 101
   * - mcq_ingress
     - ``link_core_rst``
     - 1035
     - 79
     - 1416
     - 81
   * - mcq_ingress
     - ``link_rst``
     - 1038
     - 77
     - 1415
     - 74

Residence and marking RTL
~~~~~~~~~~~~~~~~~~~~~~~~~

The ingress was laid out again on commit 48a68ff, which holds the plane check
and the residence stamp. Congestion marking leaves the ingress unchanged, so
the row stands for the marking RTL too. The statistics unit was laid out on
commit 9314fbd, which adds ``OUT_CONGESTED`` to the plane and residence RTL,
and its files are unchanged since. Each ran with ``NUM_CORES=4`` and no other
layout beside it, while simulations, a synthesis and, for the statistics
unit, a CI run shared the machine. ``syn/pnr_summary.py`` passed on both.

.. list-table::
   :header-rows: 1
   :widths: 11 7 6 5 6 7 6 6 6 6 4 6 14 8

   * - Unit
     - Commit
     - Cells
     - Macros
     - Area (um2)
     - Utilization
     - Setup WC (ps)
     - Hold WC (ps)
     - Setup BC (ps)
     - Hold BC (ps)
     - DRC
     - Unrouted
     - Wall time, peak memory
     - Make
   * - mcq_ingress
     - 48a68ff
     - 24906
     - 0
     - 4355
     - 42%
     - 516
     - 54
     - 1155
     - 24
     - 0
     - 0
     - 53 min, 10.2 GB (4 threads)
     - ``make pnr``
   * - mcq_stats
     - 9314fbd
     - 40514
     - 0
     - 5683
     - 53%
     - 865
     - 87
     - 1327
     - 42
     - 0
     - 0
     - 1 h 14 min, 12.0 GB (4 threads)
     - ``make pnr``

Detailed route took five passes on the ingress (7,847, 846, 561, 14 and 0
violations) and six on the statistics unit (7,491, 695, 277, 2, 2 and 0).
The crosspoint, the column reader and the register block have not been laid
out on the residence or marking RTL, and keep their rows below.

Plane RTL
~~~~~~~~~

The register block, the crosspoint and the column reader were laid out again
on commit 9adf3c1, which registers the settings that ``mcq_cfg`` selects for a
gang member and the crosspoint's head-of-line timeout flag, adds ``PLANE_ID``
and ``STAMP_CTRL`` to the register block and source stamping to the column
reader. Each ran with ``NUM_CORES=4`` and no other layout beside it, while
simulations, the proofs and a synthesis shared the machine.
``syn/pnr_summary.py`` passed on every row.

.. list-table::
   :header-rows: 1
   :widths: 11 7 6 5 6 7 6 6 6 6 4 6 14 8

   * - Unit
     - Commit
     - Cells
     - Macros
     - Area (um2)
     - Utilization
     - Setup WC (ps)
     - Hold WC (ps)
     - Setup BC (ps)
     - Hold BC (ps)
     - DRC
     - Unrouted
     - Wall time, peak memory
     - Make
   * - mcq_xpoint
     - 9adf3c1
     - 10174
     - 6
     - 2813
     - 45%
     - 636
     - 53
     - 1215
     - 31
     - 0
     - 0
     - 16 min, 4.5 GB (4 threads)
     - ``make pnr``
   * - mcq_colread
     - 9adf3c1
     - 28000
     - 0
     - 4338
     - 41%
     - 954
     - 59
     - 1146
     - 28
     - 0
     - 0
     - 1 h 5 min, 10.4 GB (4 threads)
     - ``make pnr``
   * - mcq_cfg
     - 9adf3c1
     - 6346
     - 0
     - 986
     - 54%
     - 810
     - 39
     - 1088
     - 37
     - 0
     - 0
     - 45 min, 3.4 GB (4 threads)
     - ``make pnr``

Detailed route took six passes on the crosspoint (1,429, 184, 65, 1, 1 and 0
violations), seven on the column reader (5,996, 678, 297, 5, 4, 4 and 0) and
four on the register block (1,587, 189, 146 and 0). The ingress and the
statistics unit, whose RTL the plane check also changed, keep their earlier
rows below until they are laid out again. None of these rows has the
residence stamping RTL.

Port-ganging RTL
~~~~~~~~~~~~~~~~

This table is the layout of the port-ganging RTL of commit 54b12b0, with
the drain unit laid out again on commit ef4bc51, which adds the link-reset
term of its gang switch. ``git diff 54b12b0 ef4bc51`` touches no other
laid-out unit's folder, ``rtl/common``, ``rtl/include`` or the flow files. It
changes only ``rtl/contain``, ``rtl/top`` (which is not laid out) and the
checkers.

The column reader was laid out on a copy of the RTL of 54b12b0, whose ``rtl/``
and ``syn/`` folders were the same as in 54b12b0. The crosspoint, the
scheduler, the ingress and the register block were laid out on earlier commits
of the gang RTL that are not in this history. In each of them the unit's own
folder, ``rtl/common``, ``syn/config.mk``, ``syn/constraint.sdc`` (whose logic
is unchanged since 7313171, only its comments) and the flow scripts were the
same as in 54b12b0, and for the ingress, the scheduler, the crosspoint and the
register block also ``rtl/include/mcq_defs.vh``. The credit unit and the
statistics unit keep their rows of release 1.0 (commit 7313171), because ``git
diff 7313171 54b12b0`` is empty for their own folders, ``rtl/common`` and the
flow files. The include file has only gained the new gang and marker macros,
which neither unit uses.

.. list-table::
   :header-rows: 1
   :widths: 11 7 6 5 6 7 6 6 6 6 4 6 14 8

   * - Unit
     - Commit
     - Cells
     - Macros
     - Area (um2)
     - Utilization
     - Setup WC (ps)
     - Hold WC (ps)
     - Setup BC (ps)
     - Hold BC (ps)
     - DRC
     - Unrouted
     - Wall time, peak memory
     - Make
   * - mcq_xpoint
     - 54b12b0
     - 9206
     - 6
     - 2724
     - 44%
     - 518
     - 44
     - 1021
     - 33
     - 0
     - 0
     - 1 h 13 min, 4.1 GB (3 threads)
     - ``make pnr``
   * - mcq_osched
     - 54b12b0
     - 20793
     - 0
     - 2818
     - 51%
     - 281
     - 49
     - 1055
     - 50
     - 0
     - 0
     - 1 h 38 min, 7.0 GB (4 threads)
     - ``make pnr``
   * - mcq_colread
     - 54b12b0
     - 27898
     - 0
     - 4301
     - 40%
     - 996
     - 58
     - 1171
     - 27
     - 0
     - 0
     - 1 h 6 min, 10.2 GB (4 threads)
     - ``make pnr``
   * - mcq_ingress
     - 54b12b0
     - 24811
     - 0
     - 4328
     - 43%
     - 598
     - 55
     - 1178
     - 23
     - 0
     - 0
     - 1 h 43 min, 10.0 GB (4 threads)
     - ``make pnr``
   * - mcq_credit
     - 7313171
     - 3097
     - 0
     - 486
     - 53%
     - 1283
     - 31
     - 1587
     - 34
     - 0
     - 0
     - 34 min, 3.5 GB (2 threads)
     - ``make pnr``
   * - mcq_cfg
     - 54b12b0
     - 5415
     - 0
     - 777
     - 53%
     - 830
     - 30
     - 1098
     - 34
     - 0
     - 0
     - 41 min, 2.4 GB (2 threads)
     - ``make pnr``
   * - mcq_contain
     - ef4bc51
     - 667
     - 0
     - 98
     - 57%
     - 1073
     - 27
     - 1208
     - 45
     - 0
     - 0
     - 4 min, 1.2 GB (2 threads)
     - ``make pnr``
   * - mcq_stats
     - 7313171
     - 38672
     - 0
     - 5418
     - 53%
     - 896
     - 91
     - 1342
     - 43
     - 0
     - 0
     - 2 h 33 min, 11.9 GB (6 threads)
     - ``make pnr``

``syn/pnr_summary.py`` passed on each of the new rows in its own run. The
passes of detailed route, with the violations left after each, were:

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - Unit
     - Passes
     - Violations after each pass
   * - ``mcq_ingress``
     - 6
     - 7,814, 1,096, 630, 8, 3 and 0
   * - ``mcq_osched``
     - 7
     - 4,800, 507, 328, 14, 1, 1 and 0
   * - ``mcq_xpoint``
     - 4
     - 1,241, 85, 30 and 0
   * - ``mcq_cfg``
     - 5
     - 1,412, 144, 102, 2 and 0
   * - ``mcq_contain`` (ef4bc51)
     - 3
     - 131, 2 and 0
   * - ``mcq_colread``
     - 5
     - 6,798, 643, 321, 7 and 0

The drain unit on ef4bc51 ran beside the 32-port synthesis. The other layouts
ran two or three at a time beside the 32-port synthesis, simulations and, for
the later ones, a CI run, so their wall times are longer than alone. The
column reader ran beside two CI runs.

Release 1.0
~~~~~~~~~~~

The rows below were laid out on the RTL of commit 7313171, the last before
port ganging, the scheduler in a run of its own. Every net of every unit is
routed with no router violation and positive slack at both corners, which
released the block as 1.0.

.. list-table::
   :header-rows: 1
   :widths: 11 7 5 6 7 6 6 6 6 4 6 18 8

   * - Unit
     - Cells
     - Macros
     - Area (um2)
     - Utilization
     - Setup WC (ps)
     - Hold WC (ps)
     - Setup BC (ps)
     - Hold BC (ps)
     - DRC
     - Unrouted
     - Wall time, peak memory
     - Make
   * - mcq_xpoint
     - 9499
     - 6
     - 2745
     - 44%
     - 735
     - 40
     - 1056
     - 19
     - 0
     - 0
     - 50 min, 4.0 GB (2 threads)
     - ``make pnr``
   * - mcq_ingress
     - 22859
     - 0
     - 4031
     - 43%
     - 617
     - 56
     - 1179
     - 25
     - 0
     - 0
     - 2 h 26 min, 9.4 GB (4 threads)
     - ``make pnr``
   * - mcq_credit
     - 3097
     - 0
     - 486
     - 53%
     - 1283
     - 31
     - 1587
     - 34
     - 0
     - 0
     - 34 min, 3.5 GB (2 threads)
     - ``make pnr``
   * - mcq_cfg
     - 5041
     - 0
     - 742
     - 53%
     - 800
     - 41
     - 1082
     - 34
     - 0
     - 0
     - 34 min, 2.3 GB (2 threads)
     - ``make pnr``
   * - mcq_contain
     - 479
     - 0
     - 70
     - 54%
     - 1493
     - 40
     - 1642
     - 47
     - 0
     - 0
     - 6 min, 1.2 GB (2 threads)
     - ``make pnr``
   * - mcq_colread
     - 28726
     - 0
     - 4390
     - 40%
     - 1148
     - 60
     - 1418
     - 27
     - 0
     - 0
     - 33 min to global route, then 1 h 14 min of detailed route, 10.5 GB (4
       threads)
     - ``make pnr``
   * - mcq_stats
     - 38672
     - 0
     - 5418
     - 53%
     - 896
     - 91
     - 1342
     - 43
     - 0
     - 0
     - 2 h 33 min, 11.9 GB (6 threads)
     - ``make pnr``
   * - mcq_osched
     - 19286
     - 0
     - 2594
     - 51%
     - 322
     - 52
     - 1094
     - 49
     - 0
     - 0
     - 1 h 18 min, 6.6 GB (4 threads)
     - ``make pnr``

The crosspoint, the credit unit, the register block and the drain unit gave
the figures of their earlier runs to the picosecond. The ingress, the column
reader and the statistics unit each needed five passes of detailed route
(6,181, 636, 367, 6 and 0 violations for the ingress, 6,586, 800, 420, 4 and 0
for the column reader, and 5,462, 675, 332, 4 and 0 for the statistics unit).
The column reader's detailed route was stopped once in its second pass to free
memory and then run again from its global route database, and the statistics
unit ran with no other layout beside it. ``syn/pnr_summary.py`` passed on the
seven units laid out on commit 7313171. It also passed on the scheduler when
that was laid out again alone on the same commit, which gave the figures of
its earlier run to the picosecond and needed five passes of detailed route
(4,638, 546, 313, 4 and 0 violations).

Gate-level check
----------------

``make gate`` simulates the 4-port unit netlists in Icarus Verilog through
cocotb (``dv/tb/mcq_gate_tb.v``), as *Gate-level simulation* in
*Memmingen-CICQ architecture* describes. ``test_gate_reset`` starts from
unknown values with both resets held for 16 link cycles and checks that
``s_axis_tready``, ``m_axis_tvalid``, ``m_axis_tlast``, ``m_credit_tvalid``,
``s_apb_pready``, ``s_apb_pslverr`` and ``irq`` are known in every one of the
200 link cycles after the release. ``test_smoke`` then sends its packets and
checks them and the statistics against the reference model.

``test_gang_smoke`` (``dv/tests/test_gang_smoke.py``) gangs the one group of
the 4-port build through ``GANG`` and ``GLOBAL_COMMIT`` with the ports
disabled, polls ``GANG_STATUS`` until the gang is active, and enables the
ports again. It then sends 36 packets from the gang to itself in four classes,
four of each size (32 bytes, 320 bytes and random) under each of three lane
skews, with 10% of egress cycles held off. In the first skew lanes 1 to 3 are
held 2, 4 and 1 link cycles, in the second lanes 0 and 2 are held 4 and 3 link
cycles, and in the third 0 to 4 link cycles are drawn per lane and packet.
Every packet is compared word for word after reassembly from the four lanes,
and the statistics once at the end.

All three tests passed in ``make gate`` on commit f11d825, whose reset pins
reach only their synchronizers, on netlists that the same make target had
synthesized at 4 ports from the identical RTL of commit 10afa4b. Every control
output was known after reset, 16 of 16 smoke packets and 36 of 36 gang
packets agreed with the model, and each test read 140 counters and 4
residence times with none wrong. The three tests took 634 s of simulation
beside a layout, and the synthesis of the 11 units about 5 minutes with two
jobs.

All three tests passed in ``make gate NUM_CORES=2`` on the RTL of commit
48a68ff, except that ``rtl/include/mcq_defs.vh`` was that of f71837e, which
adds the congestion marking macros and moves ``MCQ_REG_STAT_LAST`` to 0xC8
(*Mutants* above). The netlist has residence stamping, the plane check and
source stamping, all three off as after reset, because no test of ``make
gate`` turns them on. Every control output was known after reset, 16 of 16
smoke packets and 36 of 36 gang packets agreed with the model, and each test
read 136 counters and 4 residence times with none wrong. The run took 16
minutes 37 seconds of wall time on the shared 8-core machine beside the
mutant runs: 7 minutes 45 seconds to synthesize the 11 units one at a time,
42 s to compile and 490 s to simulate (34 s, 138 s and 289 s for the three
tests).

All three tests passed in ``make -j3 gate`` on commit 9adf3c1, with the plane
check and source stamping in the netlist (both off, as after reset), in 429
seconds of simulation beside a layout. Every control output was known after
reset, 16 of 16 smoke packets and 36 of 36 gang packets agreed with the model,
and each test read 136 counters and 4 residence times with none wrong.

All three tests passed in ``make -j4 gate`` on commit ef4bc51, earlier on the
RTL of commit 54b12b0, and before that on a copy of the gang RTL from before
synthesis was kept from merging the copies. Every control output was known
after reset, 16 of 16 smoke packets and 36 of 36 gang packets agreed with the
model, and each test found 132 counters as the model expects. The same gang
test passes on the RTL at 4 ports (``python3 dv/env/run.py
test_gang_smoke:4``).

The times below are wall times of the run on the RTL of commit 54b12b0, with
nothing else running. The run on ef4bc51 took 7 minutes 39 seconds beside the
32-port synthesis.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Part
     - Wall time
   * - Synthesis of the 11 units at 4 ports, four jobs
     - 1 min 58 s
   * - Icarus compile
     - 46 s
   * - ``test_gate_reset``
     - 43 s
   * - ``test_smoke``
     - 2 min 34 s
   * - ``test_gang_smoke``
     - 5 min 4 s

The cell models run with zero delay, because Icarus does not take their
specify blocks, so the check is functional and not a timing simulation.
Neither smoke test sets a head-of-line timeout or injects an error, and the
gang test makes no gang switch under traffic and no link event, so those paths
are run in gates only through their reset. ``make gate`` runs outside CI, on
seed 1 and with the three tests of ``dv/env/gate.py`` only.

Protocol models
---------------

``make model`` runs three Murphi models with rumur (C compiled with ``-O2
-mcx16``, two threads), each limited to five minutes of CPU time. *Protocol
models* in *Memmingen-CICQ architecture* lists their sizes, checks, findings
and decisions, and what each leaves out.

.. list-table::
   :header-rows: 1
   :widths: 22 44 11 9 14

   * - Model
     - What it checks
     - States
     - CPU time
     - Result
   * - ``model/credit_protocol.m``
     - One adapter, one crosspoint with two classes, lossy sideband, drains
       with the epoch toggled at every end: no overfill, no free of space that
       is not free, agreement when quiet, no count aliasing, no deadlock
     - 2,867,696
     - 125 s
     - No violation
   * - ``model/shared_threshold.m``, four share settings
     - The credit model with two classes sharing a crosspoint of 8 words,
       reserves of 2 and alpha from 1/4 to 16: no refusal of an adapter that
       follows the rule, no overfill, adapter view above the crosspoint's by
       unheard departures only, no count aliasing, no lockout, no deadlock
     - 4,982,735
     - 163 s
     - No violation
   * - ``model/column_pipeline.m``, one crosspoint with two classes
     - Push, tags, progress export, windows, next registers, class pick,
       commands, egress credits, standing timeout requests and next-register
       side discards, cycle by cycle: no read past the write pointer, no
       packet both read and discarded, every discard marked or expired,
       in-order frees, no open packet discarded, no deadlock
     - 414,119
     - 162 s
     - No violation
   * - ``model/column_pipeline.m``, two crosspoints sharing class 1
     - The same, with the window-head pick registered one cycle ahead
     - 231,986
     - 93 s
     - No violation

The figures are from one full ``make model`` run on commit 10fb22b. The pipeline models do not contain the column's
own copy of the timeout limit.
``make model`` needs the Debian package rumur, which ``.ci/run`` does not
install, because the models run outside CI.
