Memmingen-CICQ verification
===========================

The block is verified by simulation against a transaction-level reference
model, by formal proofs of its invariants at a small size, by coverage of the
RTL and of a list of cover points, and by deliberate test bugs (mutants). The
reference model, the adapter models and the tests are written from
*Memmingen-CICQ interface*. The top-level tests take every register address,
stride, field and command bit from the software header ``sw/mcq_regs.h``,
whose ``#define`` lines ``dv/env/mcq_regs.py`` evaluates as C expressions,
and only the datapath sizes from ``rtl/include/mcq_defs.vh``. A name that
the header does not define, or that cannot be evaluated, stops the test.
The statistics bench reaches the counters through the forwarded register
port of ``mcq_stats`` and takes register addresses and fields from the
header too. The other unit benches drive internal ports, whose encodings
belong to the RTL, so they keep the include file.

Test plan and cover points
--------------------------

``make coverage`` runs every test of ``make test`` on builds instrumented for
Verilator line, branch and user coverage, with assertions on, and then
merges the data with ``verilator_coverage``, so CI can run it in place of
``make test``. The unit benches (``COVERAGE=1`` in ``dv/unit/Makefile``) and
the 4-port top-level modules (``run.py --coverage 4``) are instrumented. The
32-port modules run in the same target on the plain 32-port build, which
already takes the longest to build and run, so lines that only a 32-port
build elaborates are not measured. ``make test`` still builds and runs
everything without instrumentation.

The report covers the shipped RTL under ``rtl/``, less the bound checkers in
``rtl/check`` and the macro model ``rtl/common/fakeregfile_128x64.v``. It
prints the lines and branches of each unit (a folder of ``rtl/``) for each
data file and then merged, followed by the lines of every remaining hole.
The annotated sources are written to ``build/coverage/annotate``. The target
fails when the merged lines or branches fall below 90%, when a test fails,
when a data file is missing or a line of it or of the ``verilator_coverage``
output cannot be read, or when a cover point below is never hit. Note that
Verilator puts no line point on a continuous assignment, so the line
figures measure procedural code.

Every exclusion is listed with its reason in ``dv/coverage/exclusions.txt``.
An exclusion names the text of a source line, so it follows the line when
the file changes, and one that matches nothing fails the report. The file
also names any cover point that may stay unhit as a known issue.

Each cover point is a ``cover property`` in a checker bound from
``rtl/check``, most of them in the ``*_cover.sv`` files. Verilator 5.052
counts these under ``--coverage-user``, and the report reads the counts from
the merged data by name. Events that have no RTL signal, such as the two sideband events and
the residence events, are counted by the testbench instead
(``testbench_events.txt`` in the test folder), the sideband ones by its
lossy sideband tap.

.. list-table::
   :header-rows: 1
   :widths: 28 22 50

   * - Cover point
     - Where
     - Tests that hit it
   * - ``c_mode_one_class0``, ``c_mode_two_class0`` and ``c_mode_two_class1``,
       ``c_mode_four_class0`` to ``c_mode_four_class3``: a packet written in
       each row mode and class
     - ``mcq_ingress_cover``
     - ``test_classes``, ``test_review``, ``test_drain_basic``
   * - ``c_hdr_crc``, ``c_hdr_class``, ``c_hdr_len_zero``, ``c_hdr_len_max``,
       ``c_hdr_mask_empty``, ``c_hdr_mask_range``: each condition of header
       rule 2 on a first word
     - ``mcq_ingress_cover``
     - ``test_errors`` (``c_hdr_crc`` and ``c_hdr_class`` also
       ``test_review``)
   * - ``c_hdr_len_unit``, ``c_hdr_len_min``, ``c_hdr_out_disabled``: each
       condition of header rule 3
     - ``mcq_ingress_cover``
     - ``test_errors``, ``test_contain``
   * - ``c_hdr_beats``: a length that disagrees with the beats
     - ``mcq_ingress_cover``
     - ``test_errors``, ``test_cut_through``
   * - ``c_drop_protocol``, ``c_drop_disabled``, ``c_drop_marked``,
       ``c_drop_link_loss``, ``c_drop_length``, ``c_drop_credit_viol``: each
       input drop reason
     - ``mcq_stats_cover``
     - statistics bench, ``test_errors``, ``test_contain``,
       ``test_drain_basic``, ``test_drain_cases``
   * - ``c_discard_marked``, ``c_discard_errored``, ``c_discard_disabled``,
       ``c_discard_drain``, ``c_discard_timeout``, ``c_out_poisoned``: each
       output discard reason and a poisoned packet
     - ``mcq_stats_cover``
     - statistics bench, ``test_errors``, ``test_contain``, ``test_drain``,
       ``test_drain_basic``, ``test_ecc``
   * - ``c_cut_through_start``, ``c_store_forward_start``: a read started
       before and after the last word is written
     - ``mcq_osched_cover``
     - scheduler bench, ``test_cut_through``, ``test_classes``
   * - ``c_ct_on_under_load``, ``c_ct_off_under_load``: cut-through turned on
       and off with a packet in progress
     - ``mcq_osched_cover``
     - ``test_drain_cases``
   * - ``c_window_full``: a scheduler window of 8 packets full
     - ``mcq_osched_window_cover``
     - scheduler bench, ``test_classes``, ``test_contain``
   * - ``c_xpoint_full``: a class region in use with less room than a
       320-byte packet
     - ``mcq_xpoint_cover``
     - crosspoint bench, ``test_classes``, ``test_cut_through``
   * - ``c_egress_credit_zero``: a packet in progress with no egress credit
     - ``mcq_osched_cover``
     - scheduler bench, most top-level tests
   * - ``c_egress_stuck``, ``c_stuck_filler``: the stuck-egress rule and its
       filler word
     - ``mcq_osched_cover``
     - scheduler bench, ``test_contain``, ``test_review``
   * - ``c_refill_one_round``, ``c_refill_many_rounds``: deficit refills of one
       round and of more than one
     - ``mcq_osched_class_cover``
     - scheduler bench, ``test_classes``, ``test_review``
   * - ``c_drain_discard``, ``c_drain_keep``: a row drain that ends with and
       without discard
     - ``mcq_contain_cover``
     - ``test_drain``, ``test_ecc``, ``test_drain_basic``,
       ``test_drain_cases``
   * - ``c_drain_back_to_wait``: a word seen in the confirm window, so the
       drain goes back to waiting
     - ``mcq_contain_cover``
     - ``test_drain_basic``
   * - ``c_gang_join``, ``c_gang_split``, ``c_gang_drain_done``: a group
       that gangs, one that splits, and a drain of a gang's leader that ends
     - ``mcq_contain_cover``
     - drain unit bench, ``test_gang_contain``, ``test_gang_commit``
       (``c_gang_join`` also every gang module that forms a gang)
   * - ``c_gang_window_abort``: a switch window broken off by a late word,
       with no command or link reset behind it
     - ``mcq_contain_cover``
     - drain unit bench, ``test_gang_contain``, ``test_gang_cases``
   * - ``c_gang_link_reset_restart``: a switch after a window that the link
       reset broke off
     - ``mcq_contain_cover``
     - drain unit bench (``test_gang_switch_link_reset_window`` and
       ``test_gang_switch_link_reset_held``), ``test_gang_cases``
   * - ``c_commit_refused_row``, ``c_commit_refused_index``,
       ``c_commit_refused_column``: a row commit that fails its checks, a
       command to a port at ``NUM_PORTS`` or above, a column commit with a
       zero quantum
     - ``mcq_cfg_cover``
     - ``test_drain_basic``, ``test_drain_cases``
   * - ``c_timeout_window_head``, ``c_timeout_next_register``: a head-of-line
       timeout discard from a window head and from a next register
     - ``mcq_osched_cover``
     - scheduler bench, ``test_coverage_timeout``, ``test_contain``,
       ``test_drain_basic``
   * - ``c_inject_data``, ``c_inject_side``, ``c_inject_desc``: an injection
       into each target, with ``c_ecc_data_corrected``,
       ``c_ecc_data_uncorrected``, ``c_ecc_desc_corrected`` and
       ``c_ecc_desc_uncorrected``
     - ``mcq_stats_cover``
     - statistics bench, ``test_ecc``
   * - ``c_core_reset_mid_input``, ``c_core_reset_mid_output``,
       ``c_link_reset_mid_input``, ``c_link_reset_mid_output``: each reset
       asserted inside an ingress and an egress packet
     - ``mcq_top_cover``
     - ``test_resets``, ``test_contain``, ``test_drain_cases``
   * - ``tb_credit_word_dropped``, ``tb_credit_word_corrupted``: a sideband
       word dropped and one corrupted
     - testbench (``credit_tap.py``)
     - ``test_classes`` and ``test_credit`` at 4 ports, ``test_credit`` at 32
       ports
   * - ``tb_residence_stamped``, ``tb_residence_saturated``,
       ``tb_residence_commit``: a stamped residence delivered, a saturated
       one, and a commit of the enable under traffic
     - testbench (``residence.py``)
     - ``test_residence`` at 4 ports
   * - ``c_stamped_port``, ``c_stamped_gang``: a packet decided as stamped
       at a port row and at the leader of an input gang
     - ``mcq_ingress_cover``
     - ingress bench, ``test_residence`` (``c_stamped_gang`` at 8 ports)
   * - ``c_residence_mid_packet_port``, ``c_residence_mid_packet_gang``: a
       packet that ends while the enable differs from its own decision
     - ``mcq_ingress_cover``
     - ingress bench (``test_port_stamps``, ``test_gang_stamps``),
       ``test_residence`` (``c_residence_mid_packet_port``)
   * - ``c_residence_commit``: a ``GLOBAL_COMMIT`` that turns residence
       stamping on or off
     - ``mcq_cfg_cover``
     - register block bench, ``test_residence``
   * - ``c_header_residence``, ``c_residence_saturated``,
       ``c_residence_aged``: a header written with its residence, a
       residence saturated by its value below the age guard (65,536 to
       2^22 - 1), and a first word read with the aged bit
     - ``mcq_colread_check``
     - column reader bench, crosspoint and column reader bench,
       ``test_residence`` (``c_header_residence`` and
       ``c_residence_saturated``)
   * - ``c_aged_read``, ``c_guard_aged``: a crosspoint read with the aged
       bit, and an age tick that finds packets held at the last tick
     - ``mcq_xpoint_check``, ``mcq_xpoint_guard_check``
     - crosspoint bench, crosspoint and column reader bench
   * - ``c_mark_packet``, ``c_mark_exact``, ``c_mark_one_below``,
       ``c_mark_gang``: a packet marked, one marked with 16 H exactly equal
       to T Z, one left unmarked a word below the least count that marks,
       and a gang leader marking
     - ``mcq_xpoint_cover``
     - crosspoint bench (``xp_mark_boundary``, ``xp_mark_gang`` and the
       random marking tests), ``test_marking``
   * - ``c_header_marked``, ``c_header_mark_kept``: a header word written
       with the switch's mark, and a sender's mark kept
     - ``mcq_colread_check``
     - column reader bench (``test_mark_header``), ``test_marking``
   * - ``c_mark_commit``, ``c_mark_member``: a ``COL_COMMIT`` that changes
       the marking settings, and a member column of an output gang carrying
       its leader's
     - ``mcq_cfg_cover``
     - register block bench (``test_col_mark_commit_latency``,
       ``test_col_mark_gang``), ``test_marking``
   * - ``c_congested_all``, ``c_congested_read``: every column counting a
       marked packet in one cycle, and a count in the cycle of a read of the
       counter
     - ``mcq_stats_cover``
     - statistics bench (``test_out_congested``)
   * - Register map: every register at its reset value after the power-on
       reset, a link reset alone and a core reset alone, walking ones and
       zeros and byte strobes on every writable field, reserved bits, ignored
       writes to read-only registers, refused unmapped and unaligned
       accesses, the commit, drain and interrupt registers, and every row,
       column and statistics address of ``sw/mcq_regs.h``. ``GANG`` and
       ``GANG_STATUS`` are walked as the other registers, and every global
       commit is made with ``GANG`` at 0, so no group is ganged
     - testbench (``test_registers.py``)
     - ``test_registers``
   * - Resets at any phase: each reset pin dropped between link edges
       under full load on all three streams, twelve times for each reset
       and four more times with no backpressure, and both pins low from
       time zero on random initial state. The three link edges that sample
       the pin low see the ports run. A packet that finishes leaving then
       is delivered whole, and so is one that finishes entering before a
       link reset. From the fourth such edge up to the first edge that
       samples the pin high, ``s_axis_tready``, ``m_axis_tvalid`` and
       ``m_credit_tvalid`` are low on every port, except for the filler
       word of a core reset alone. The first word offered on each stream
       after the release completes, and the model, the adapters and the
       counters agree at the end
     - testbench (``test_reset_phase.py``)
     - ``test_reset_phase``
   * - Column reader: the three worked check values of the code, a
       single-bit error at every position class of every lane (a data bit,
       check bits 0 to 6 and the overall parity bit), double-bit and
       high-syndrome errors, side parity failures, a word with one corrected
       and one uncorrectable lane, words with two and four corrected lanes,
       a stored error flag, a stuck-egress filler, and a core or link reset
       alone inside an egress packet, all under ``m_axis_tready``
       backpressure. The egress words, ECC, packet and residence events and
       egress credits are checked against the bench's own SECDED model.
       As a lane of an output gang, the reader sends its share of each
       packet size as one packet with zero pads, puts the error of any lane
       on every lane's last word, pads included, and ends a packet cut under
       the stuck-egress rule with a filler word. Random gang packets with
       errors on any lane run under random backpressure, and a port ignores
       the other lanes' poison and its lane number
     - testbench (``dv/unit/test_colread.py``)
     - column reader bench (``make -C dv/unit colread``)
   * - Crosspoint in a gang: the leader of an input gang in a port column,
       also cutting through, slices in a gang column, a port row sending to
       a gang column, a slice refused for lack of free words, head-of-line
       timeouts and the set clear of a stopped leader in a discard drain
     - testbench (``dv/unit/test_xpoint.py``)
     - crosspoint bench, ``xp_gang_input_port_column``,
       ``xp_gang_input_cut_through``, ``xp_gang_column_slices``,
       ``xp_port_to_gang``, ``xp_gang_refusal``, ``xp_gang_timeout``,
       ``xp_gang_stopped_clear``
   * - Scheduler in a gang: reads of input-gang sets in a port column,
       their discards in a drain and on timeout, an output gang leader with
       its lanes drained unevenly and starting a packet only with room for
       its share on every lane, discards on a disabled output gang with one
       lane held, and a member column that returns its credits to the leader
     - testbench (``dv/unit/test_osched.py``)
     - scheduler bench, ``os_gang_input_rows``, ``os_gang_input_discards``,
       ``os_gang_output_leader``, ``os_gang_output_disable``,
       ``os_gang_member_idle``
   * - Gang switch and gang drain: a pending group switches 32 cycles after
       its rows, columns and every acknowledge settle and the core copy of
       the link reset is low, never while one of its rows is in a drain or
       the link reset is seen, and a drain of a gang's leader holds,
       discards and applies all four rows together
     - testbench (``dv/unit/test_contain.py``)
     - drain unit bench at 4 and 8 ports (``make -C dv/unit contain
       contain8``), ``test_gang_switch_window``,
       ``test_gang_switch_waits_for_drain``, ``test_gang_drain``,
       ``test_gang_switch_link_reset_window``,
       ``test_gang_switch_link_reset_held``, ``a_switch_link_reset``
   * - Gang registers: a ``GANG`` commit marks the changing groups pending,
       a switch takes the target and a later commit replaces it, members of
       an active gang carry the leader's row and column settings, enables
       and status, a drain naming a member row is refused, and the split
       applies the member row commits held while ganged
     - testbench (``dv/unit/test_cfg.py``)
     - register block bench at 8 ports (``make -C dv/unit cfg``),
       ``test_gang_commit``, ``test_gang_follow``, ``test_gang_drain_refused``,
       ``test_gang_split_commit``, ``a_member_held``, ``a_member_split``
   * - Residence stamping in the units: the arrival stamp and the
       decision of ports and input gangs, the stamp wrap, the age guard,
       and the saturated residence of a packet held past 2^24 core cycles,
       as listed under *Residence tests*
     - testbench (``dv/unit/test_ingress.py``, ``dv/unit/test_residence.py``)
     - ingress bench (``make -C dv/unit ingress``), crosspoint and column
       reader bench (``make -C dv/unit residence``)
   * - Residence stamping at the ports: the bound on every stamped copy,
       saturation behind a held egress, commits under traffic and
       ``MAX_RES``, as listed under *Residence tests*
     - testbench (``dv/tests/test_residence.py``)
     - ``test_residence`` at 4, 8 and 32 ports
   * - Port ganging at the ports: traffic, lane events, the gang commit,
       egress lanes, cut-through latency and containment of gangs, as
       listed under *Gang tests*
     - testbench (``dv/tests/test_gang_*.py``)
     - ``test_gang_traffic``, ``test_gang_lanes``, ``test_gang_commit``,
       ``test_gang_egress``, ``test_gang_latency``, ``test_gang_contain``,
       ``test_gang_cases``, ``test_gang_review``, ``test_gang_settings``,
       ``test_gang_split``, all at 8 ports, and ``test_gang_set`` at 32
       ports

``test_reset_phase`` lets the filler word of a core reset leave at any edge
while the pin is low, because *Resets* places it only in the last core
cycles of the reset, and it does not check the ports in the cycles after the
first edge that samples the pin high, which *Resets* gives only as a few
cycles.

Unless the table says otherwise, the top-level tests named are the 4-port
runs. The scheduler, crosspoint and statistics benches reach some points
with random stimulus, and the top-level tests reach them through the ports.

Two gang cover points are hit only by particular tests. ``c_gang_store_forward``,
a port row pushing a packet that is not yet complete to an output gang, cannot
be reached at the ports, as reading the RTL shows, and carries an exclusion in
``dv/coverage/exclusions.txt``. The crosspoint of a port row in a gang's
column never pushes before the packet is complete, so the scheduler's own
store-and-forward masking is a second guard, hit only by the scheduler bench,
which drives the pushes itself. ``test_port_to_cut_through_gang`` sends from
ports to an output gang whose leader column cuts through at one and at two
beats and checks the packets against the model. ``c_seen_fill``, a gang lane
that has seen its reset marker while the packet is filled, is hit by
``test_link_reset_lane_ahead``, whose resets are held for the minimum width.

Formal proofs
-------------

``make formal`` proves the block's invariants with SymbiYosys on one column
at 4 ports: the real ``mcq_column`` with its ``mcq_xpoint`` units, its
``mcq_osched`` and its ``mcq_colread``. The harness is
``dv/formal/mcq_formal_column.sv`` and the tasks are in
``dv/formal/column.sby``. The unbounded proofs of the crosspoint and the
scheduler alone are described under *Unbounded unit proofs* below, and the
proofs of port ganging under *Gang proofs*.
``dv/formal/run.py`` runs every task listed in its
table, three at a time by default (``--jobs``), and prints one line per task
with the property, the size, the engine, the result (proved, bounded to depth
N, covered, or failed with the reason), the depth and the wall and CPU time.
It exits non-zero when a task fails, is undecided, times out or cannot run.
Each task has a budget of 2,400 seconds of wall time (``--timeout``). The
longest task (progress class 0) took 739 seconds beside a layout and
simulations, and a CI run shares the cores with the tests and the mutants.
Logs,
counterexamples and cover traces are in ``build/formal``. You can run single
tasks by name, or by file and name where two files share one, for example
``python3 dv/formal/run.py --jobs 2 once_cover xpoint:prove``.

Every column proof is bounded model checking from reset with ``abc bmc3``.
A bounded proof shows that no trace of that many core cycles after reset
breaks the property. Each proof has a cover task of the same harness and
depth in ``mode cover`` (``smtbmc yices``), which must reach every cover
statement within that depth. An unreached cover fails ``make formal``,
because a proof that never gets there shows nothing about it.

Harness and size
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Setting
   * - Ports
     - 4 (``MCQ_NUM_PORTS=4``) for every proof
   * - Classes
     - Two-class mode with regions of 8 words, class 0 at RAM rows 0 to 7
       and class 1 at rows 8 to 15
   * - Packets
     - 1 to 3 words (``MCQ_FORMAL_MAX_WORDS=3``)
   * - RAMs
     - 16 rows (``MCQ_RAM_KEEP_ROWS=16``). The order proof keeps 72 bits of
       a data row, the first SECDED lane (``MCQ_RAM_KEEP_W=72``). The other
       proofs write zero data and keep 21 bits (``MCQ_RAM_KEEP_W=21``), the
       width of the descriptor RAM, which is kept whole in every proof. The
       bits that are not kept read as zero
   * - Clocks
     - The link clock is the core clock. All three resets are asserted for
       the first two cycles, and every other register and RAM row starts at
       any value
   * - Free inputs
     - Row words and gaps, headers, marks, link errors and packets cut
       short, the cut-through mode and threshold, quanta, output enable,
       drain with discard, head-of-line ticks and a timeout of 0 to 3,
       ``m_axis_tready``
   * - Held off
     - Row apply (repartition), error injection, credit violations and
       ganging. Every gang input of the column is tied to its port-mode
       value

The size reduction is made by defines that the product also builds with. The
RAM wrapper stores only the first ``MCQ_RAM_KEEP_W`` bits of the first
``MCQ_RAM_KEEP_ROWS`` rows, and the harness keeps its regions inside them. In
the order proof only data lane 0 is driven, and only its bits 0 and 1, which
mark the two tracked packets. The arrival stamp, the side error flag and the
side parity are abstracted as zero, so ``m_axis_tuser``, the residence time
and the ECC and output events are not checked by the proofs. None of them
steers a command or the egress framing.

The sby script runs ``opt -full`` before ``setundef -anyseq``. The
frontend leaves about 3,500 undefined mux inputs in the variable
part-select writes of the crosspoint age queue and the per-entry writes of
the scheduler windows. ``opt -full`` resolves them as synthesis does, and
without it each would become a free input in every cycle. The script also
maps the RAMs to flops (``memory_map``). With SMT arrays the cover tasks did
not get past step 10 in five minutes, and mapped they finish in about a
minute.

Assumptions
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Assumption
     - Reason
   * - A row keeps its header fields (class, words, units, mark, select)
       for the whole packet, and a packet ends on its declared word or
       earlier with the error flag set
     - The row bus rules of the ingress (*Length against beats* and *Link
       loss* in *Memmingen-CICQ interface*)
   * - A first word asks for no more words than its class has free,
       counted as words written minus words freed
     - The adapter never exceeds its credit
   * - Only classes 0 and 1 are sent
     - Two-class mode, classes 2 and 3 have no region
   * - The cut-through threshold is 1 to the largest packet, and the
       settings stay constant after reset
     - Settings change only through a commit at a safe point
   * - For the egress gap and progress proofs, the words of a packet arrive
       on consecutive cycles
     - At equal clocks the ingress delivers one word per cycle
   * - For progress, the output is enabled, ``m_axis_tready`` is high, no
       row drains and no head-of-line tick comes. For class 1, no class 0
       packet is sent
     - The conditions of the bound in *Progress bound* of *Memmingen-CICQ
       architecture*. Class 0 is strict and can hold class 1 off without
       bound

Properties
~~~~~~~~~~

Two packets of one row and class are tracked, picked by the solver: the
first and any later one. The harness follows the first through its
crosspoint by counting the older packets of its class ahead of it, so every
read, discard and departure of the first is known.

.. list-table::
   :header-rows: 1
   :widths: 14 46 40

   * - Property
     - Assertions
     - SVA twin
   * - Order
     - ``a_order``: a word of the second packet leaves ``m_axis`` only after
       the first packet's last word has left or the first was discarded.
       ``a_first_leaves_once``: no word of the first leaves after that
     - ``mcq_xpoint_ledger_check`` ``a_order``: the first word read after a
       departure carries the arrival stamp of the oldest packet
   * - Exactly once
     - ``a_occupancy``: every class's used words equal the words written
       minus the words freed on the command bus. ``a_no_double_free``,
       ``a_departure_once`` (every departure has a complete packet not yet
       departed), ``a_read_or_discard``, ``a_words_freed_once`` and
       ``a_words_freed_all`` (the first tracked packet frees exactly its own
       words, by reads or by one discard, at its departure)
     - ``mcq_xpoint_ledger_check``, same names, with a queue of every
       written packet
   * - Cut-through
     - ``a_read_written``: a read finds a word that is written and not
       freed. ``a_read_behind_write``: each read of the first tracked packet
       names a word written in an earlier cycle. Cut-through and
       store-and-forward are both open to the solver
     - ``mcq_xpoint_ledger_check`` ``a_read_behind_write``
   * - Progress
     - ``a_progress``: a complete head of the class waits less than
       B\ :sub:`0` of *Progress bound* for its first command, 33 core cycles
       at N = 4, W = 3, R = 1 and E = 0. Run for class 0, and for class 1
       with class 0 idle
     - ``mcq_xpoint_progress_check`` ``a_progress`` for class 0, with the
       bound for the build's port count
   * - Egress gap
     - ``a_no_gap``: inside a packet, ``m_axis_tvalid`` stays high while
       ``m_axis_tready`` has stayed high since the packet's first word
     - ``mcq_egress_gap_check`` ``a_no_gap``

Every twin is concurrent SVA in ``rtl/check``, bound to the real unit and
listed in ``rtl/check/check.f``, so it runs in every Verilator build of
``make test`` and in ``make lint``.

Every cover task reaches these statements:

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Cover
     - Reached when
   * - ``c_region_wrap``
     - A class region's write pointer steps past the region end while the
       class still holds words and has freed some, so the pointers did not
       fall back to the base on the way
   * - ``c_read_and_discard``
     - One crosspoint has applied a read and a discard
   * - ``c_two_rows_granted``
     - The round robin has started reads of two rows of one class (in the
       progress proofs, of the class under proof)
   * - ``c_wait_behind_all_rows``
     - Progress only. A complete head of the class under proof is still
       waiting after a packet of each of the other three rows of its class
       has started
   * - ``c_second_leaves``
     - Order only. A word of the second tracked packet leaves after the
       first has left
   * - ``c_first_departs``
     - Exactly once only. The first tracked packet departs after a read
   * - ``c_read_while_open``
     - Cut-through only. The first tracked packet is read while its last
       word is not yet written
   * - ``c_packet_leaves_whole``
     - Egress gap only. The last word of a packet of two or more words
       leaves with ``m_axis_tready`` high since its first word

The exactly-once and cut-through proofs found one fault that simulation had
not (row 35 of *Memmingen-CICQ design review*). A cut-through packet that a
row drain or a disabled output discarded in the cycle its early close arrived
was discarded with the declared words of its push, so the crosspoint freed
words of the next packet. The scheduler now takes the final words of a
candidate that closes in the cycle it starts.

Depths
~~~~~~

The depths follow from the column's latencies as the cover traces show them.
Reset takes steps 0 and 1, so the first row word is at step 2. A row word
is written into its crosspoint one cycle later, reaches the command bus six
cycles after the row bus in cut-through, and leaves ``m_axis`` seventeen
cycles after the row bus.

A class region of 8 words wraps at the earliest when a row sends 8 words of
one class back to back from step 2 and the first packet is read before the
eighth word is written, which is step 10. A read and a discard in one row
come at the earliest at step 11, one command after the first read. The
round robin has started packets of two rows by step 10. Every cover task
therefore needs a depth of at least 12, and every proof is at least that
deep.

.. list-table::
   :header-rows: 1
   :widths: 16 10 74

   * - Proof
     - Depth
     - Reason
   * - Exactly once
     - 14
     - The covers need 12, and the first packet departs at step 10. Depth
       14 checks the ledger on every command up to three steps after the
       region wraps
   * - Cut-through
     - 15
     - The first tracked packet is read while open at step 9. Depth 15
       checks every read up to four steps after the region wraps
   * - Order
     - 21
     - The second tracked packet leaves at the earliest at step 20, when two
       one-word packets of one row follow each other from step 2, so depth 21
       is the least that checks ``a_order`` at all
   * - Egress gap
     - 30
     - The first word leaves at step 19, and a packet of two words ends at
       step 20. Depth 30 lets eleven cycles of egress pass, enough for
       packets of several rows to leave back to back while
       ``m_axis_tready`` toggles
   * - Progress
     - 40
     - The first complete head exists at step 3, so its wait can reach
       B\ :sub:`0` = 33 at step 36, and a depth below 37 checks nothing.
       A head waits behind a packet of each other row at step 11. Depth 40
       checks the whole bound for every head complete by step 6, which
       includes a head behind a three-word packet of each other row sent
       from step 2

Results
~~~~~~~

The figures are from ``python3 dv/formal/run.py --jobs 3 --timeout 2400``
on an 8-core machine that also ran a layout and two model builds (load
average about 9), as part of one run of the 28 tasks that ``make formal``
had then on the port-ganging RTL, which passed in 1,512 s of wall time and 4,304 s of
CPU time. These 12 tasks took 3,027 s of CPU time, against 1,935 s in the
last run before port ganging. The cause of the rise was not looked into.

.. list-table::
   :header-rows: 1
   :widths: 24 14 8 30 12 12

   * - Task
     - Engine
     - Depth
     - Result
     - Wall (s)
     - CPU (s)
   * - ``progress0``
     - ``abc bmc3``
     - 40
     - Bounded to depth 40
     - 560
     - 563
   * - ``progress1``
     - ``abc bmc3``
     - 40
     - Bounded to depth 40
     - 470
     - 473
   * - ``gap``
     - ``abc bmc3``
     - 30
     - Bounded to depth 30
     - 306
     - 310
   * - ``once``
     - ``abc bmc3``
     - 14
     - Bounded to depth 14
     - 476
     - 478
   * - ``cut_through``
     - ``abc bmc3``
     - 15
     - Bounded to depth 15
     - 316
     - 324
   * - ``order``
     - ``abc bmc3``
     - 21
     - Bounded to depth 21
     - 192
     - 200
   * - ``gap_cover``
     - ``smtbmc yices``
     - 30
     - Covered, the last at step 20
     - 115
     - 118
   * - ``order_cover``
     - ``smtbmc yices``
     - 21
     - Covered, the last at step 20
     - 125
     - 129
   * - ``progress0_cover``
     - ``smtbmc yices``
     - 40
     - Covered, the last at step 11
     - 90
     - 93
   * - ``progress1_cover``
     - ``smtbmc yices``
     - 40
     - Covered, the last at step 11
     - 92
     - 89
   * - ``once_cover``
     - ``smtbmc yices``
     - 14
     - Covered, the last at step 11
     - 87
     - 84
   * - ``cut_through_cover``
     - ``smtbmc yices``
     - 15
     - Covered, the last at step 11
     - 83
     - 78

The steps at which each cover was reached:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Cover
     - Step
   * - ``c_read_while_open``
     - 9
   * - ``c_region_wrap``, ``c_two_rows_granted``, ``c_first_departs``
     - 10
   * - ``c_read_and_discard``, ``c_wait_behind_all_rows``
     - 11
   * - ``c_second_leaves``, ``c_packet_leaves_whole``
     - 20

``abc bmc3`` is the fastest engine tried for the proofs. On the
exactly-once task, ``smtbmc`` with ``yices`` and with ``bitwuzla`` took
minutes per step from steps 11 and 12 on, where ``abc bmc3`` took 21 s and
89 s for those steps.

What the proofs leave out
~~~~~~~~~~~~~~~~~~~~~~~~~

A bounded proof holds only up to its depth after reset. The depths reach
every cover but not much further, because the time per step grows quickly
past the covers. For exactly once, steps 12 and 13 took 52 s and 225 s of
CPU time, and each step of the cut-through proof past step 11 took about
four times the one before.

* The exactly-once proof at depth 14 and the cut-through proof at depth 15
  check the commands of the first three and four steps after a region
  wraps. The packet written across the region end is not read within the
  depth, and neither proof reaches the 17 cycles from a row word to
  ``m_axis``, so a read that waits for egress credit is not seen.
* The order proof at depth 21 sees the second tracked packet leave only
  right behind the first. A packet of another row between the two needs a
  deeper trace, and step 21 ran for 8 minutes without an answer.
* The egress gap proof at depth 30 sees the first eleven egress cycles, so
  the egress FIFO never fills and no read waits for egress credit.
* The progress proofs at depth 40 check the whole bound only for heads that
  are complete by step 6. A head complete later is checked only for the
  part of its wait inside the depth. Depth 45, which would hold the whole
  wait of a head complete at step 11, misses the budget of about 40 CPU
  minutes (2,400 s) for all column proofs. For class 0, depth 41 took
  1,172 s of CPU time and step 41 did not finish in 600 s more. As every
  step from 38 on took longer than the one before, depth 45 needs at least
  3,500 s for each progress task, 7,000 s for the two, which is about
  4,600 s over the budget before any other task runs.

The link clock runs at the core rate, so the clock ratio and the crossing
jitter of the egress FIFO are left to simulation (``test_cut_through`` and
the egress checkers in every test). Four-class mode, the byte-deficit bound
with several loaded classes, repartition, descriptor and data ECC errors,
credit violations and packets longer than 3 words are not covered.

Unbounded unit proofs
---------------------

The invariants live in two units, so ``make formal`` also proves them on
each unit alone, without a bound, with the other side of the unit free
within the contract of the specification. ``dv/formal/xpoint.sby`` holds the
crosspoint proofs and ``dv/formal/osched.sby`` the scheduler proofs. Each
file also has a cover task that shows its harness is not vacuous. The proofs
are k-induction with ``smtbmc`` and yices, strengthened by lemmas that are
asserted and so proved together with the properties. Every property and
every lemma on the unit's own state has a concurrent SVA twin in a bound
checker. Lemmas that only tie the unit to the harness's own ledger or
models have none.

Crosspoint
~~~~~~~~~~

``dv/formal/mcq_formal_xpoint.sv`` drives one ``mcq_xpoint`` in two-class
mode, class 0 at word 0 and class 1 at word 4, each region 4 words
(``MCQ_FORMAL_REGION_WORDS=4``). The data RAM is cut to 8 rows of 21 bits
and its read data is left unconnected, so the data array drops out of the
model. The descriptor RAM is kept whole. Packets are 1 to 80 units (1 to 10
words), so a packet larger than its region is refused as a credit
violation. The harness keeps a ledger of the packets written to each class
(tags, lengths, marks and error flags in write order), the words held, the
oldest word and the next write address, the pushes and the words read from
the head.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Assumption
     - Reason
   * - A packet keeps its select, class, words, units and mark from its
       first word to its last, and ends on its declared word or earlier
       with the error flag set. Its length is 1 to 80 units and its class
       0 or 1
     - *Length against beats*, *Link loss* and the header rules of
       *Memmingen-CICQ interface*
   * - A read names the head of its class, pushed in an earlier cycle, and
       a word that is written: below the final words of a complete packet,
       or below the words that the progress export shows for the open
       packet. The read of the last word carries the last flag
     - *Output scheduler* in *Memmingen-CICQ architecture*
   * - A discard names the pushed head of its class before any of its words
       is read, once the packet is complete, with its final words
     - *Output scheduler* in *Memmingen-CICQ architecture*
   * - The apply comes only with the crosspoint empty and no word, packet,
       command or push on its way
     - *Row drain* in *Memmingen-CICQ interface*
   * - ECC injection is held off
     - A descriptor double-bit error stops the crosspoint, which the ledger
       does not model

Left free are the row words and the gaps between them, marks, link errors,
packets cut short, credit violations, the cut-through enable and threshold
in every cycle, the drain discard, head-of-line ticks and the timeout limit,
and the order, interleaving and timing of commands of the two classes.

.. list-table::
   :header-rows: 1
   :widths: 20 50 30

   * - Group
     - Assertions
     - SVA twin in ``mcq_xpoint_queue_check``
   * - Exactly once
     - ``a_occupancy`` (used words equal words written minus words freed),
       ``a_no_double_free``, ``a_departure_once`` (every departure has a
       complete packet not yet departed), ``a_departure`` (one departure for
       each last read or discard), ``a_write_taken``, ``a_violation``
     - ``a_write_taken``, ``a_violation``, ``a_departure``, and
       ``mcq_xpoint_ledger_check`` for the first three
   * - Read behind the write
     - ``a_read_written`` and ``a_read_order`` (a read names the oldest word
       of its class that was written in an earlier cycle and not freed),
       ``a_write_order``, ``a_write_region``, ``a_data_collision``
     - ``a_read_order``, ``a_write_order``, ``a_write_region``, and
       ``mcq_xpoint_check`` for ``a_data_collision``
   * - In-order frees and pushes
     - ``a_read_order`` for words, ``a_push_tag`` and ``a_push_open``
       (pushes follow the write order of the class), the push fields, and
       the progress export (``a_close_words``, ``a_export_open``,
       ``a_export_done``)
     - The same names
   * - Lemmas
     - Ledger sums, the four class pointers, the push accounting and window
       credit, the open record and tags, the command and push registers,
       the export stages and the descriptor RAM entries
     - ``l_held``, ``l_pointers``, ``l_desc_count``, ``l_granted``,
       ``l_credit`` and the others of the unit's own state

One induction over every assertion did not finish within 5 minutes, so the
assertions are proved in four groups (``prove``, ``desc_ram``,
``desc_ring``, ``desc_read``). Each task proves its own group in a cycle
after every group held, with the other groups turned into assumptions
delayed by one cycle (``chformal -assert2assume`` and ``chformal -delay
1``), and each group holds from reset. The four tasks together prove every
assertion in every reachable state, and ``make formal`` fails if any of the
four does. The cover task reaches a region wrap with a word still held, a
read and a discard in one run, a region holding four complete packets, the
window credit used up, a cut-through read of an open packet, a packet cut
short, a credit violation and an apply after a departure, all within 9
cycles.

The gang inputs of the crosspoint are tied to port mode, and its free input
is driven on every last read and every discard, as the scheduler drives it
for a port row. The proof leaves out ganging, one-class and four-class mode,
larger regions, a change of regions at the apply, the data RAM contents
(SECDED of data words and the stamp are left to simulation), ECC injection
with the stop and clear of a crosspoint, and the head-of-line timeout
request. It does not show that the
real scheduler keeps the contract, which the scheduler proofs and the column
proofs cover, and it does not prove progress. Because the bases are fixed in
the proof, the SVA twin of ``l_desc_count`` rests in simulation from a change
of the region bases until the pointers follow them, one cycle after the
apply. ``test_soak`` found that a repartition otherwise trips it.
``mcq_xpoint_queue_check`` runs in builds of up to 8 ports (the 4-port
top-level tests, the crosspoint unit benches and ``make lint``) and is left
out of the 32-port build. At 4 ports it took ``test_traffic_set`` from 8 to
14 seconds, and with its 1,024 instances at 32 ports a CI run of ``make
coverage`` had finished 3 of its 12 32-port modules after 36 minutes. ``abc pdr`` on an earlier
harness with 8-word regions was still at its sixth frame after 400 seconds,
and the split tasks with 8-word regions did not finish within 3 minutes each.

Output scheduler
~~~~~~~~~~~~~~~~

``dv/formal/mcq_formal_osched.sv`` drives one ``mcq_osched`` at 4 ports with
classes 0 and 1 and packets of 1 to 3 words (W = 3). In place of the
crosspoints it holds a model of each row's crosspoint side: the open packet
with its tag and words written, the complete packets not yet pushed per
class, the window credit of 8 per class, the descriptor read stage and push
register, and the two-cycle progress export. The solver chooses when packets
start, how long they are, whether they are marked or cut short, and which
eligible class is pushed in each cycle. The egress credit comes from a model
of the column that returns only credits of words already read.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Assumption
     - Source
   * - A row writes one packet at a time, each with the next 4-bit tag, of
       1 to 3 words, and a packet can end early
     - *Crosspoint* in *Memmingen-CICQ architecture*, *Link loss* in
       *Memmingen-CICQ interface*
   * - Complete packets of a class are pushed in arrival order, one push
       per row and cycle, while the class has fewer than 8 packets pushed
       and not freed. An open packet is pushed only in a cut-through column
       once its words reach the threshold, only while no complete packet of
       its class waits, and without a mark
     - *Crosspoint* in *Memmingen-CICQ architecture*
   * - A push arrives two cycles after it is picked, the progress export is
       delayed by the same two cycles, and the done tag is all ones after
       reset
     - *Output scheduler* in *Memmingen-CICQ architecture*
   * - The cut-through mode, the threshold (1 to 3) and the quanta stay
       constant after reset, and the quanta of classes 1 to 3 are not 0
     - *Commit and safe points* in *Memmingen-CICQ interface*
   * - For progress, the output is enabled, no row drains, the words of a
       packet are written on consecutive cycles, and every egress credit
       returns within 15 core cycles of its read command. For class 1, no
       class 0 packet is sent
     - *Progress bound* and *Column read and egress* in *Memmingen-CICQ
       architecture*, with ``m_axis_tready`` high and the link at the core
       rate

Head-of-line timeout requests are held low in every task, and the gang
inputs are tied to port mode. The lemmas ``l_gang_settings``,
``l_gang_current``, ``l_gang_command`` and ``l_gang_lane_credit`` hold the
scheduler's registered gang settings, the read and free selects, gang flags
and pad lanes of its packet in progress and of its command, and its lane
credits at their port values. The induction needs them because it starts
from any state. They hold only because the harness ties the gang inputs off,
so they have no twin.

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - Task
     - Assertions
     - SVA twin
   * - ``order``
     - A pushed packet of a row and class, chosen by the solver, is followed
       by counting the older packets that start before it. A marked packet
       is discarded and never read, a discard finds its packet complete and
       frees exactly its words, and a read sequence ends on its last word
     - ``mcq_osched_check`` ``a_marked_discarded``, ``a_discard_words``,
       ``a_read_words``, on a queue of every pushed packet
   * - ``once``
     - For every row and class: a first command finds a packet pushed and
       not started, no first command comes while a read sequence is open,
       every other command continues an open read sequence, and a read
       sequence is as long as its packet
     - ``mcq_osched_check`` ``a_start_pushed``, ``a_read_continues``,
       ``a_read_words``
   * - ``progress0``, ``progress1``
     - The oldest packet of a row chosen by the solver gets its first
       command within 30 core cycles of the first cycle in which the
       scheduler sees it complete. Class 0 with class 1 traffic, and class
       1 with no class 0 traffic
     - ``mcq_osched_check`` ``a_progress_zero``, ``a_progress_one``, with
       the bound of the build's port count less 3
   * - Lemmas
     - Window entries, next registers, the packet in progress, the
       registered side pick, the counts of pushed and started packets and of
       window credit, the open packets against the export records, and the
       egress credit held and outstanding
     - ``mcq_osched_window_check``, ``mcq_osched_cmd_check``
       (``a_cur_sel``, ``a_cur_index``), ``mcq_osched_side_check``
       (``a_pick_onehot``, ``a_pick_head``), and ``mcq_osched_check``
       (``a_next_held``, ``a_next_packet``)

The stated bound counts from the last word written. At 4 ports, W = 3 and
equal clocks it is 8 + 5 x (3 + 2) = 33 core cycles. Three of its 8 pipeline
cycles pass in the crosspoint before the scheduler can see the head
complete (the descriptor read and the push register, or the two cycles of
export delay for a packet pushed open), so the scheduler proofs count from
the push or the close and prove the other 30 cycles. The bound holds with
margin at this size: with the bound lowered to 14 cycles the class 0 proof
still passed, and a cover reached a wait of 13 cycles (a 3-word class 1
packet that the late choice had committed, then a 3-word class 0 packet of
each of the other three rows). Those two runs are not in ``osched.sby``.

``order`` and ``once`` are proved by ``smtbmc`` with induction depth 3. A
progress proof is two tasks: the induction step (``smtbmc --induction``,
k = 22), which SymbiYosys reports as undecided on its own and ``run.py``
reports as "induction step passed" only when its log says so, and the base
case to the same depth with ``abc bmc3`` (``progress0_base``,
``progress1_base``), because the ``smtbmc`` base case took over 5 minutes.
Both must pass. The cover task reaches two rows of class 0 granted in turn,
a class 0 head waiting while a packet of every other row starts, and a
discard and a read of one row, by cycle 11.

The crosspoint side is a model written from the specification, so the
proofs show that the scheduler keeps its rules for every input the model
allows, not that ``mcq_xpoint`` drives only such inputs. The column proofs
cover the two together. Head-of-line timeouts and their discards, classes 2
and 3, byte-deficit arbitration between several loaded classes, packets
longer than 3 words, changes of mode or quanta after reset, and resets
after the first are not in the proofs. The 15-cycle credit return is an
assumption derived from the stage counts and is not checked against
``mcq_colread``, and a head that its crosspoint pushes late is counted only
from its push. Two lemmas on the scheduler's own state have no twin
(``l_incomplete``, ``l_current_written``).

Gang proofs
-----------

``make formal`` proves the rules of port ganging at 4 ports with the one
group ganged, with the harness ``dv/formal/mcq_formal_gang.sv`` and the
tasks in ``dv/formal/gang.sby``. The harness drives rows 0 to 3 as input
gang 0 and is built in one of two ways:

- The input harness places one port column, a real ``mcq_column`` whose
  ``cfg_col_gang`` is low and whose four rows are ganged. The set of every
  packet is the column's four crosspoints.
- The output harness (``MCQ_FORMAL_GANG_OUTPUT``) places four columns as
  output gang 0, wired as ``mcq_top`` wires them: the leader's command and
  read metadata go to the members, the members' egress credits to the
  leader, and the poison and the set clear are exchanged. Lane j of the
  input gang writes only column j, so the set of every packet is the
  diagonal (j, j), and the other twelve crosspoints stay empty.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Setting
   * - Classes
     - Two-class mode with regions of 4 words (``MCQ_FORMAL_REGION_WORDS=4``),
       class 0 at RAM rows 0 to 3 and class 1 at rows 4 to 7, the leader's
       regions in every row
   * - Packets
     - 1 to 6 words (``MCQ_FORMAL_MAX_WORDS=6``), so 1 or 2 beats, with pads
       in the last beat of every length but 4
   * - RAMs
     - 8 rows (``MCQ_RAM_KEEP_ROWS=8``). The input harness writes zero data
       and keeps 21 bits of a row, the output harness keeps the first
       SECDED lane (72 bits)
   * - Clocks and reset
     - As in the column proofs
   * - Free inputs
     - Beats, gaps between packets, headers, the cut-through mode and
       threshold and the quanta. The input harness also leaves free the
       error flag of the last beat, the row select, marks, the output enable,
       head-of-line ticks with a timeout of 0 to 3, and ``m_axis_tready``.
       The output harness leaves free the ``m_axis_tready`` of each lane
   * - Held off
     - Gang switches (the group is ganged from reset), repartition, drains,
       error injection and credit violations. The output harness also holds
       off marks, link errors, the output disable and timeouts, so that every
       packet must leave. It sends class 0 only, because order holds per
       class and its egress check numbers the packets across the gang

The harness keeps to these rules of its environment:

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Assumption
     - Reason
   * - The four rows move one beat per cycle in lock step. Each row carries
       exactly S words of a packet with the leader's header fields and one
       error flag on its last beat, and a packet's beats come in
       consecutive cycles
     - The ingress of an input gang (*Lane errors* in *Memmingen-CICQ
       interface*), checked in simulation by ``mcq_ingress_gang_check``
   * - A first beat asks for no more than the class's free words, counted
       as slices of S words charged minus the slices returned by the set's
       departures, oldest first
     - The adapter charges each crosspoint of a set with the slice size
   * - Only classes 0 and 1 are sent, the threshold is 1 to 6, and the
       settings stay constant after reset
     - As in the column proofs

Every property below compares crosspoint j of the set with the leader, lane
0, in every cycle after reset.

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - Property
     - Meaning
     - SVA twin
   * - ``a_set_open``
     - Every crosspoint holds the same open packet (class, tag, words
       written, length and mark) and the same tag counts
     - ``mcq_gang_set_check`` ``a_set_open``, with each member's tags taken
       relative to its count at the switch
   * - ``a_set_used``
     - Per class, the words held plus the words read from the head slice
       are equal. A port column reads an input gang's words one row at a
       time, so the words held alone differ inside a packet
     - ``mcq_gang_set_check`` ``a_set_used``. Across an output gang,
       ``mcq_gang_egress_check`` ``a_set_empty`` (the empty flags of a set
       between two gangs are equal)
   * - ``a_set_descriptor``, ``a_member_queue``
     - Every member queues a descriptor in the cycle the leader's packet
       ends, equal to the leader's, and the members' queues are of equal
       length, so they hold the same entries. The leader queues none for a
       packet that it pushed open
     - ``mcq_gang_set_check``, same names
   * - ``a_set_departure``
     - The four crosspoints depart in the same cycle, in the same class
     - ``mcq_gang_set_check`` ``a_set_departure`` for an input gang in a
       port column, and ``mcq_gang_egress_check`` ``a_set_departure`` for
       every set of an output gang, from an input gang or from a port row
   * - ``a_lane_sent_once``, ``a_lane_order``, ``a_lane_framing``
     - Output harness. Packet n carries n mod 32 in every word. Each lane
       sends the packets in order, each once and never one that has not
       been sent to the switch. Beat b of a lane is packet word 4b + j or a
       pad with zero data, and ``m_axis_tlast`` marks beat S
     - ``mcq_gang_egress_check`` ``a_lane_word_once`` and ``a_lane_order``:
       each lane sends one word per beat that the leader's scheduler reads
       and does not drop, in order, with ``m_axis_tlast`` on the beats that
       end a packet. The twin does not see which packet a word belongs to

Pointers are not compared. Each crosspoint returns its pointers to the
region base when it is idle, and in a port column the leader can be idle
one cycle before the members, so a set's slices can sit at different
addresses of their regions.

``mcq_gang_set_check`` is bound into ``mcq_colread`` and reaches the
column's crosspoints by upward names, because the simulator builds every
column as a block of its own, and a checker bound to ``mcq_column`` would
also land on the block's stub. It sees the four crosspoints of an input
gang in a port column, and nothing of the other columns. It runs in builds
of up to 8 ports. ``mcq_gang_egress_check`` is bound to ``mcq_top`` and sees
only the ports of the columns: the departures, the registered empty flags,
the leader's read metadata and the egress streams. The words held and the
descriptors of a set across an output gang are therefore checked by the
proof alone. The egress ledger starts at a reset of the whole block and
stops at a reset of one domain, because that ends packets with filler words
of its own.

Two more gang checks are weaker than their port versions. The crosspoint
progress bound (``mcq_xpoint_progress_check``) is not checked in the columns
of an output gang, because a column sees only its own lane's ``tready``. The
crosspoint queue checker rests in a crosspoint once that crosspoint has run in
slice mode, until the next reset.

The cover tasks reach these statements:

.. list-table::
   :header-rows: 1
   :widths: 28 52 20

   * - Cover
     - Reached when
     - Step
   * - ``c_set_departs``
     - A set departs while its class still holds words
     - 9
   * - ``c_set_wrap``
     - The leader and lane 3 write past the region end while the class
       holds words and has freed some
     - 10
   * - ``c_pad_leaves``
     - Output harness. A pad leaves lane 3
     - 20
   * - ``c_second_packet_leaves``
     - Output harness. Every lane has sent two whole packets
     - 21

.. list-table::
   :header-rows: 1
   :widths: 16 10 74

   * - Proof
     - Depth
     - Reason
   * - ``input``
     - 15
     - The set wraps its region at step 10, so the proof checks every
       write, read and departure up to four steps after the wrap. Depth 16
       took 359 s, over the budget of 5 minutes per task
   * - ``output``
     - 24
     - The first words leave at step 20, and every lane has sent two
       packets at step 21, so depth 24 checks the egress of the first
       packets of a trace and every write and departure of the set up to
       step 23

The figures below are from ``python3 dv/formal/run.py --jobs 1``, one task
at a time, on the same 8-core machine while other jobs ran on it. The two
induction tasks, described under *Induction* below, were measured in a
later run of the same kind. The six tasks take about 11 minutes of one
core, about 4 minutes of ``make formal`` at three tasks at a time.

.. list-table::
   :header-rows: 1
   :widths: 24 14 8 30 12 12

   * - Task
     - Engine
     - Depth
     - Result
     - Wall (s)
     - CPU (s)
   * - ``input``
     - ``abc bmc3``
     - 15
     - Bounded to depth 15
     - 122
     - 112
   * - ``input_cover``
     - ``smtbmc yices``
     - 15
     - Covered, the last at step 10
     - 55
     - 47
   * - ``output``
     - ``abc bmc3``
     - 24
     - Bounded to depth 24
     - 161
     - 171
   * - ``output_cover``
     - ``smtbmc yices``
     - 24
     - Covered, the last at step 21
     - 203
     - 193
   * - ``output_sets``
     - ``smtbmc yices``
     - 1
     - Proved by k-induction
     - 107
     - 102
   * - ``input_departure``
     - ``smtbmc yices``
     - 1
     - Proved by k-induction
     - 40
     - 36

The output proof sees two packets leave each lane, so lanes that drift
apart by more than a packet under uneven ``m_axis_tready`` are left to
simulation (``test_gang_egress``). Gang switches, drains and output disables
of a gang, stuck egress, packets of 3 beats, two classes at an output gang
and port rows sending to an output gang are not in the proofs, and the
order of an input gang's packets at the egress of a port column is not
proved.

Induction
~~~~~~~~~

Two more tasks prove part of the gang properties without a bound, by
k-induction with ``smtbmc`` and yices at depth 1:

- ``output_sets`` proves every set property of the output harness:
  ``a_set_open``, ``a_set_used``, ``a_set_descriptor``, ``a_member_queue``
  and ``a_set_departure``.
- ``input_departure`` proves ``a_set_departure`` of the input harness.

Both read the harness with ``MCQ_FORMAL_GANG_LEMMAS``, which adds the lemmas
below, and remove the assertions that the induction does not close with
``chformal -remove``. The lemmas are assertions, so each task proves them
together with its properties. With the lemmas the properties are inductive
in one step: every state in which they all hold, reset included, leads to
one in which they hold again. The bounded tasks and their covers are built
without the define and are unchanged.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Lemma
     - Meaning
   * - ``l_gang_settings``
     - The leader column's scheduler holds the gang settings that the
       harness ties (every row ganged, the four rows as one set in a port
       column, the leader of an output gang). In the first cycle after reset
       it still holds its reset values, with no packet started or picked
   * - ``l_cur_sel``
     - The packet in progress belongs to row 0 and is a gang packet. Its
       read select names one row of the set, and its free select names the
       whole set
   * - ``l_cmd_sel``
     - The same for the registered command: at most one row read, the whole
       set or nothing freed, and the gang flag set whenever a row is named
   * - ``l_member_command``, ``l_member_counts``
     - Output harness. Every member holds the leader's registered command,
       departure, read valid and slice free count, and the same used words
       and head reads per class

Only row 0 is written and only its crosspoint leads a set, so the leader's
scheduler never names rows 1 to 3. The lemmas rest on that and on the tied
gang settings, so they have no SVA twin. Without the reset case of
``l_gang_settings`` the step fails in the first cycle after a reset, when
the settings still hold their reset values.

The other gang properties stay bounded. Each failed induction step starts
from a state that no trace from reset reaches:

- Input harness, ``a_set_open``, ``a_set_used``, ``a_set_descriptor`` and
  ``a_member_queue``. The step of depth 1 fails on counts out of range, such
  as head reads past the beats of a packet and a slice free count that
  wraps, each a local fact of the crosspoint. The failure that no local
  lemma removes was found by a step of depth 4. It starts with the adapter's
  charge of class 0 at 254 words, which no 4-word region allows, and the
  crosspoints of the set holding different counts (the leader 3 words with
  one free, the member in row 1 5 words). A 2-beat packet starts, the leader
  refuses it as a credit violation and the member takes it. A port column
  reads the rows of a set one at a time, so their words held differ inside a
  packet, and only the adapter's credit keeps every row clear of a
  violation. An invariant that the charge equals the words held plus the
  words still to come needs the size of each departing packet to equal the
  adapter's oldest charge of its class. That is the exactly-once ledger of
  the column through the descriptor RAM, the push stages, the scheduler
  window, the next register, the packet in progress and the command
  registers, which the column proofs check only to depth 14. The descriptor
  and queue properties rest on the same agreement on first beats.
- Output harness, ``a_lane_sent_once``, ``a_lane_order`` and
  ``a_lane_framing``. Lane 3 sends a word while its count of packets sent
  equals the number of packets sent into the switch, so its egress FIFO
  holds a word of no packet. Closing them needs the packet numbers followed
  through the data RAM, the column reader and the egress FIFO of every lane.

``abc pdr`` was also run on each harness with the lemmas and every
assertion, for 10 minutes each. It closed none of the properties above and
had reached frame 12 on the input harness and frame 15 on the output
harness.

Registered drain outputs
~~~~~~~~~~~~~~~~~~~~~~~~

The row hold, discard and apply outputs of ``mcq_contain`` were moved into
registers loaded from the next-state terms, to meet the core clock at 32
ports. The new unit was checked once against the unit before the change,
at 4 ports, with a SymbiYosys miter that drives both from the same free
inputs and assumes only that the gang state changes in the cycle after a
switch pulse of the group or in the cycle after reset, as ``mcq_cfg``
drives it. ``abc pdr`` proved every output equal in every cycle after
reset, and ``smtbmc`` found no difference to depth 30. The miter compares
against a copy of the earlier source, so it is not kept in ``make formal``.

Corner cases and seeds
----------------------

The corner cases of the requirements run against the reference model and the
statistics model at both sizes. ``make test`` runs them on short windows, at
4 ports or on short 32-port windows, to keep CI short, and ``make measure``
runs them whole at 32 ports. The table names the test of each case and the
size that each target runs.

.. list-table::
   :header-rows: 1
   :widths: 26 24 25 25

   * - Corner case
     - Test
     - ``make test``
     - ``make measure``
   * - One-word packets from all 32 inputs to one output, back to back
     - ``test_one_word_burst``, ``test_one_word_burst_late_error``
     - 32 ports, 20 packets per input, and 4 ports
     - 32 ports, 128 packets per input
   * - Link error on the last word after cut-through began
     - ``test_one_word_burst_late_error``, ``test_ct_link_error``
     - 4 ports, four rows
     - 32 ports, every row
   * - Multicast to all outputs with one egress held off
     - ``test_multicast_held_output``
     - 4 ports for 10,000 link cycles, 32 ports for 1,000
     - 32 ports for 10,000 link cycles
   * - Input link lost mid-packet under full load
     - ``test_link_loss_under_load``
     - 4 ports
     - 32 ports, 1,000 link cycles of load
   * - Output disabled under load
     - ``test_output_disable_live``
     - 4 ports, and 32 ports for 400 link cycles
     - 32 ports, 1,000 link cycles of load
   * - One row repartitioned while the others run at load
     - ``test_repartition_load``
     - 32 ports, 1,500 link cycles
     - 32 ports, 4,000 link cycles
   * - Head-of-line timeout while class 0 saturates the output
     - ``test_hol_timeout_saturated``
     - 4 ports
     - 32 ports

The figures below were measured at 32 ports on seed 1 with the settings of
``make measure``, each test run alone through ``COCOTB_TEST_FILTER`` rather
than in one ``make measure`` run. The held multicast and the timeout runs
used the model built before the testbench held its framing checks off until
the first reset, which changes nothing after that reset.

.. list-table::
   :header-rows: 1
   :widths: 30 22 30 18

   * - Figure
     - Target
     - Measured
     - Test
   * - One-word packets, 128 from each of the 32 inputs to one output
     - No idle egress cycle while packets wait
     - 4,096 words out, 0 idle cycles
     - ``test_one_word_burst``
   * - One crosspoint per output streaming 400 one-word packets
     - Back-to-back egress
     - 0 idle cycles on the worst output
     - ``test_one_xp_stream``
   * - Link error on the last word after cut-through began, every row
     - Sent with ``tuser`` on the last word, counts returned
     - 32 of 32 packets sent errored with ``tuser`` on the last word, first
       word out 26.5 to 27.6 core cycles after the first word in, counts
       returned
     - ``test_one_word_burst_late_error``
   * - Multicast to all 32 outputs, one output held for 10,000 link cycles
     - Every copy once, the other outputs at least 99% of offered load
     - 384 packets delivered at all 32 outputs, the worst other output at
       99.56%, the held output's 384 copies within 2,198 link cycles of its
       release, counts returned
     - ``test_multicast_held_output``
   * - Input link lost inside a unicast and a multicast packet at 100% load
     - Packet closed by a filler word, counts returned
     - Both packets closed by a filler word and sent nowhere, 5,091 other
       packets delivered, counts returned
     - ``test_link_loss_under_load``
   * - Output disabled at 95% load
     - No new packet after the boundary, counts returned
     - Nothing new on the output after the boundary, 10 packets discarded in
       its column, counts returned, every counter of every port as the
       model
     - ``test_output_disable_live``
   * - Timed-out class 1 heads while class 0 saturates the output
     - Discarded by T x 1,024 + L core cycles
     - 24 heads, each count back 58 to 842 core cycles short of T x 1,024
       after its last word in, output busy in 5,357 of 5,357 link cycles
     - ``test_hol_timeout_saturated``

The repartition under load keeps its figure in the README
(``test_repartition_load``) and was not rerun with these.

``make measure`` sets ``MCQ_CONTAIN_FULL=1``, ``MCQ_CONTAIN_CYCLES=1000``,
``MCQ_HOLD_CYCLES=10000``, ``MCQ_TIMEOUT_TICKS=2`` and
``MCQ_BURST_PACKETS=128`` for these runs. You can give the same variables to
``make -C dv top`` to run one case whole.

Timeout limit
~~~~~~~~~~~~~

``test_hol_timeout_saturated`` puts two-class rows on the switch and lets
class 0 from two inputs, at 60% load each, saturate one output while
``m_axis_tready`` stays high. Other inputs then send one class 1 packet at a
time to that output, at random phases of the timeout tick, with
``HOL_TIMEOUT`` at 2. Class 0 is served first, so every class 1 head waits
until it times out. The test times each head from its last word at the
ingress port to its count at the adapter model and expects that time to lie
between (T - 1) x 1,024 core cycles and T x 1,024 + L core cycles plus the
switch's 24-link-cycle share of the credit loop. L is the timeout discard
limit of the specification (Head-of-line timeout), 192 core cycles plus 16
for every other discard of the column in that time. The test also checks
that the output moved a word in at least 99% of the link cycles.

At the top level the limit is measured with at most 8 timed-out heads in a
column. The scheduler bench (``os_timeout_limit``) measures 88 at once.

Limits of three directed tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Three directed tests check less than the rule that they cover.

- ``test_hol_timeout_commit_zero`` sees a discard only as a count on the
  sideband, whose delay is bounded by the switch share of the credit loop. It
  checks that no count arrives later than that bound after the commit of 0,
  that no head is discarded at a later tick and that ``OUT_DISC_TIMEOUT``
  equals the heads discarded. It cannot tell a discard in the third core
  cycle after the commit from one a few cycles later.
- ``test_sideband_rate`` checks one word in every link cycle, the sweep order
  and the gap of every group, but not the round-robin order among changed
  groups.
- ``test_drain_end_race`` finds the drain end from reads of ``DRAIN_STATUS``,
  which can disagree by two core cycles, and takes the earliest.

Gang tests
~~~~~~~~~~

The gang tests run at 8 ports in ``make test``, the smallest build with a
gang beside four ports or with two gangs side by side. At 32 ports the
tests use two layouts: four gangs beside sixteen ports, which gangs every
other group (``GANG`` = 0x55), and eight gangs (0xFF). The 8-port build
keeps the groups it has of these masks, which gives one gang beside four
ports and two gangs. Every other group is ganged rather than the lower half,
so that each quarter of the switch has a gang beside ports, with port
indices below and above every gang.

``test_gang_set`` runs the traffic set and multicast at 32 ports in
``make test``, as one test per layout with two packets per input and case
(``MCQ_SET_PACKETS``). ``make measure`` runs ``test_gang_traffic`` and
``test_gang_latency`` at 32 ports. Past 8 ports the latency test sends the
pairs that share no input or output at once, and times each pair once under
each of the five lane skews.

With two packets per input and case, full load in ``test_gang_set`` is a short
burst. Sustained full load into and out of gangs runs at 8 ports in ``make
test`` and at 32 ports under ``make measure``. The gang commit, the lane
events, the egress lanes and the containment of gangs are tested at 8 ports
only.

A test gangs its groups by writing ``GANG`` and ``GLOBAL_COMMIT`` with the
traffic of the changing groups held, and ``test_gang_commit`` makes the
switch under load instead. The delivered packets are checked against the
reference model, and the counters against the statistics model once the
traffic has drained. You run one module with, for example,
``make -C dv top TOP_TESTS=test_gang_lanes:8``.

.. list-table::
   :header-rows: 1
   :widths: 20 36 44

   * - Module
     - Tests
     - What it checks
   * - ``test_gang_traffic``
     - ``test_gangs_and_ports``, ``test_gangs_only``, ``test_multicast``,
       ``test_gang_permutation_max``, ``test_gang_permutation_random``,
       ``test_gang_fan_in_out``, ``test_gang_mixed_uniform``
     - The traffic set over gangs and ports, multicast masks that name
       gangs by their leaders, and the throughput of every output against
       the ideal output-queued switch, in beats at a gang and in words at a
       port. The permutation rotates the gangs by one. The fan-in and
       fan-out pairs each gang with four ports of its own, which send into
       it while it sends to them. The mixed load is four-class uniform
       unicast at 95%, in which a gang is drawn as often as four ports
   * - ``test_gang_set``
     - ``test_set_gangs_and_ports``, ``test_set_gangs_only``
     - The traffic set (minimum, maximum and random sizes, every input to
       the last gang, to the last port and to every output) and then
       multicast over gangs and ports, each case drained before the next,
       with the counters compared once at the end
   * - ``test_gang_lanes``
     - ``test_lane_events``, ``test_lane_events_cut_through``,
       ``test_link_reset_skewed``, ``test_link_resets_full_lane``,
       ``test_link_reset_short_pulse``, ``test_link_reset_lane_ahead``
     - Each lane event at the ingress of a gang on each lane in turn, and
       headers whose length disagrees with the lanes, each followed by
       packets checked word for word. Errored packets that cut through, so
       their filler words are seen at the outputs. Link resets with the
       lanes skewed. One lane fills its 16-word FIFO with a long share while
       the other lanes are held back, and 3 to 6 link resets follow in a
       row, 1, 4 or 30 link cycles apart, each held 4 to 6 link cycles past
       the ports' quiet. At the two shorter spacings the lane's ``tready``
       stays low from the fill to the release of the other lanes, so every
       reset after the third meets a full FIFO. Each lane is the full one
       in turn, and every run ends with clean packets through the gang and
       a comparison of the counters. ``tready`` must be low on every port
       in the first link cycle after each release. The last test holds the
       reset only 0 to 1 link cycles past the quiet, with a packet offered
       on every input during it. In the last test, lane 0 has taken its
       words of two one-beat packets while lane 1, 2 to 4 link cycles
       behind, has taken neither when a link reset of at least the minimum
       width starts, and each packet must be closed or dropped as the
       lane-event table gives
   * - ``test_gang_commit``
     - ``test_gang_commit_under_load``, ``test_gang_commit_no_stranded``
     - The commit and split of one group while the other ports run at full
       load, with probe packets naming the group around the switch. The
       second test sends its probes only where the outcome is fixed, lets
       none of their charge be returned by the testbench, and then sends
       traffic across every crosspoint of the group's rows and columns, so
       a probe left in a crosspoint shows as credit that never comes home
   * - ``test_gang_egress``
     - ``test_lanes_random_ready``, ``test_lanes_uneven_ready``,
       ``test_ports_into_gang_random_ready``, ``test_one_lane_held``
     - The egress lanes of a gang on independent ``m_axis_tready``, and
       each lane held in turn while the others run, then released
   * - ``test_gang_latency``
     - ``test_gang_to_gang``, ``test_gang_to_port``
     - The unloaded cut-through latency from input gangs, with the lanes
       skewed, against the target of *Targets of gangs* in *Memmingen-CICQ
       interface*. At 32 ports the gang-to-gang test times all 64 pairs of
       eight gangs. The gang-to-port test gangs six layouts in turn (0x55,
       0xAA, 0x33, 0xCC, 0x0F and 0xF0), so that any two groups differ in a
       bit of the group index and each group is ganged once beside the
       other's ports, and times the 224 gang-to-port pairs and the
       gang-to-gang pairs of those layouts
   * - ``test_gang_contain``
     - ``test_gang_registers``, ``test_gang_timeout``, ``test_gang_drain``,
       ``test_gang_output_disable``, ``test_gang_stuck_egress``,
       ``test_gang_input_disable``, ``test_gang_member_ecc``,
       ``test_gang_lane_credit_loss``, ``test_gang_core_reset``,
       ``test_gang_link_reset``, ``test_gang_drain_near_commit``,
       ``test_gang_drain_around_switch``, ``test_gang_drain_at_switch``
     - Containment of gangs: the head-of-line timeout, the drain, the
       output and input disables, stuck egress, ECC injection into member
       crosspoints, sideband loss on one lane, the resets and the gang
       registers. A drain go, a go with discard or a resume naming one row
       of a group meets a gang or a split of the group. The command is
       written from 4 core cycles before to 4 after the commit while the
       group's rows still hold packets, on each core cycle from 6 before
       to 3 after the first read of ``GANG_STATUS`` that shows the switch,
       and right after that read. Every row and command meets the second
       and third core cycle before that read. Each change is checked for the refusal,
       ``DRAIN_STATUS``, ``DRAIN_DONE``, ``ROW_EPOCH``, ``GANG_STATUS`` and
       a group that waits for the resume, and traffic through the group
       is compared with the model after it
   * - ``test_gang_cases``
     - ``test_port_to_cut_through_gang``, ``test_switch_window_abort``,
       ``test_link_reset_each_lane``, ``test_link_reset_during_discard``,
       ``test_link_reset_full_lane``, ``test_link_reset_near_switch``,
       ``test_member_descriptor_stop``, ``test_gang_register_walk``,
       ``test_commit_probes_every_cycle``, ``test_link_reset_behind_discard``,
       ``test_input_disable_last_beat``, ``test_short_reset_lane_ahead``,
       ``test_short_reset_resend``, ``test_switch_held_by_link_reset``
     - Directed cases. Errored packets from ports to an output gang whose
       leader cuts through are dropped, because the gang stores them whole,
       while the port in the same mask sends them errored. A member row
       sends while its group is pending, each packet landing in the switch
       window of the one before, and the group switches only after the row
       stops. A link reset is swept over two gang packets with each lane in
       turn 4 link cycles behind or ahead of the others, and over every
       core cycle around a gang switch and a split. A link reset also meets
       one lane that sends 40 words past its share, with each lane long in
       turn. With the lanes skewed by 4 link cycles, the reset lands from
       one word before the end of the long share to 5 words after it and
       is held 8 to 40 link cycles. With the other lanes held back until
       the long lane has 12 words in, it lands 0 to 8 link cycles after the
       other lanes' shares and is held at most 2 link cycles, so the other
       lanes wait idle at their reset markers while the long lane still
       discards. The packet counts in ``IN_LINK_LOSS`` when the reset left
       a lane short of its share after the header was accepted, and in
       ``IN_LENGTH`` otherwise, and clean packets follow on every lane. The
       same reset, held 1 to 3 link cycles, also meets a long lane whose
       16-word FIFO is full, on each lane with its start delayed 0 to 4
       link cycles. A descriptor double-bit error in a member crosspoint is counted nowhere
       and stops nothing, so its row drains without discard. ``GANG`` and ``GANG_STATUS`` are
       walked at two groups, a ``GLOBAL_COMMIT`` whose go byte is not
       written commits nothing, and a link reset alone keeps the gangs. The
       gang commit and split of ``test_gang_commit`` run again with a probe
       offered on every link cycle. A member lane in turn sends 40 words past
       its share while the other lanes take the next packet, and the reset
       lands at each word of that packet on lane 0 or once the other lanes
       have it whole. The input is disabled while a packet waits for the last
       word of a lane 4 link cycles late, with another lane short of its last
       word by a gap or an early ``tlast``. The write is swept over the core
       cycles after the late lane's second last word, and the packet counts
       once, in ``IN_DISABLED`` when its header saw the new enable, in
       ``IN_LINK_LOSS`` when the disable or the gap closed it, or in
       ``IN_LENGTH`` when the early ``tlast`` did. The gang then recovers by
       a drain, an adapter reset and the enable. Two cases run a link reset
       of 2 link cycles, one after the word of a one-beat packet on a
       lane 4 link cycles ahead of the others, and one as a packet with a
       lane event is offered, so that it is sent again whole. The last test
       gangs and splits a quiet group by the change procedure with
       ``link_rst_n`` falling 2 to 28 core cycles after the commit and held
       400 core cycles, then gangs and splits it under 12 pulses of 8 link
       cycles with gaps of 4 to 28 core cycles, while ``GANG_STATUS`` is read
       every 3 core cycles. The group must stay pending from 3 core cycles
       after the fall, and no read may show the switch before 32 core cycles
       after the last rise. A read bounds the switch to within 3 core cycles,
       so a switch up to 3 core cycles early can pass. The reset markers keep
       the group busy for about 9 core cycles after the rise, so the switch
       comes more than 32 core cycles after it with or without the hold, and
       only the falls of 25 to 28 core cycles after the commit would fail
       without it. Traffic through the group and between every pair of
       ports follows each change
   * - ``test_gang_review``
     - ``test_leader_descriptor_stop``,
       ``test_gang_credit_loss_each_lane``
     - A descriptor double-bit error in the leader crosspoint of a set,
       for a gang to a gang, a port to a gang and a gang to a port. The
       packets queued ahead of it leave, the set then moves nothing, the
       four crosspoints hold the same uncounted packets, the rest of the
       row and column keeps running, and a drain with discard clears the
       set, after which it fills to full credit again. Sideband loss of one
       word in 20 on each lane of a gang in turn, in one-, two- and
       four-class rows, with every loss healed within two words per group
       of the row
   * - ``test_gang_settings``
     - ``test_gang_member_settings``, ``test_gang_member_commit``,
       ``test_gang_pad_ecc``
     - Member rows and columns with settings unlike the leader's follow the
       leader while ganged and get their own back after a split, checked by
       region fills, errored probes, the sideband mode and register reads.
       Row and column commits naming a member of an active gang, valid and
       refused, leave the gang unchanged, and the split applies the valid
       row commit with the row's own epoch. Injected errors in the pad words
       of port columns count nothing and raise no interrupt
   * - ``test_gang_split``
     - ``test_split_settings``, ``test_split_commit_edge``,
       ``test_split_refused_commit``
     - Row and column commits to the leader and to members while ganged,
       and a member row commit left pending from before the gang formed,
       followed by a split. Each former lane then runs as a port on the
       settings that *Gang commit* gives, checked by region fills, errored
       probes into every column, packets of every class, the sideband mode
       and epoch, and ``ROW_PENDING``, ``ROW_EPOCH`` and ``COMMIT_ERROR``.
       A member row commit is written on each core cycle from six before to
       one after the first ``GANG_STATUS`` read that can show the split.
       Each must be applied at the split or stay pending until the row's
       own drain, with one boundary between the two. The commit on the
       cycle just before that read may go either way, because the
       specification does not say whether a read returns the state of its
       setup cycle or of its access cycle. On seed 1 the last commit
       applied at the split was written two cycles before that read.
       Refused member commits, a member shadow that fails the checks by
       the split, a zero quantum on a member column and a leader commit
       with no drain before the split complete the set

Link reset at a gang switch
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A gang switch is held off while a core copy of the link reset is high and for
32 core cycles after it falls (*Gang commit* in *Memmingen-CICQ interface*,
row 48 of *Memmingen-CICQ design review*), so that every reset marker meets
the four lanes of a group in one mode. Without the hold, two lanes' FIFO
pointer synchronizers that resolve a marker one core cycle apart, on either
side of a switch, would leave the lanes out of step until a core reset. In the
RTL the four synchronizers of a group are alike, so that race cannot be shown
in simulation, and the tests check the hold itself.

The drain unit bench and the assertion ``a_switch_link_reset`` check the hold
cycle by cycle. At the ports, ``test_switch_held_by_link_reset`` reads
``GANG_STATUS`` every 3 core cycles, so it bounds the switch only to within 3
core cycles. It can tell only the start of the hold from a design without it,
because the reset markers keep the group busy for about 9 core cycles after
the release, and the switch comes more than 32 core cycles after the release
either way. ``test_link_reset_near_switch`` asserts the link reset on every
core cycle from 12 before to 6 after the cycle in which ``GANG_STATUS`` first
shows a gang or a split, and the traffic through the group must agree with the
model after each.

The margin of the hold against the markers (at least about 3 core cycles
between the last possible switch and the first marker) comes from reading the
reset and ingress RTL, not from a run. A link reset pulse narrower than about
two core cycles, below the minimum width of *Resets* in *Memmingen-CICQ
interface*, can be missed by the core copy while the link side still writes
markers, and the race is then open again.

Short link reset pulses
~~~~~~~~~~~~~~~~~~~~~~~

Three tests drive link reset pulses shorter than the eight cycles of the
slower clock that *Resets* in *Memmingen-CICQ interface* asks for. Such a pulse
is outside the specification. The ports run until the third link edge that
samples ``link_rst_n`` low, so a pulse that ends about then can let a word
move that the reset which follows then cuts. No RTL change removes this,
because the synchronized reset can only start once the pin has been sampled
(row 47 of *Memmingen-CICQ design review*). The first test fails and stays in
the suite as an expected failure (``dv/tests/expected_failures.py``). The
other two failed while the pins gated the port handshakes directly and pass
since the ports run until the reset takes effect.

.. list-table::
   :header-rows: 1
   :widths: 28 32 40

   * - Test
     - Reset
     - Outcome
   * - ``test_link_reset_short_pulse``
     - Held 0 to 1 link cycles past the third sampling edge, with a packet
       offered on every input
     - Fails. ``s_axis_tready`` is high in the first link cycle after the
       release, and a gang packet whose beat moves then never reaches its
       output
   * - ``test_short_reset_lane_ahead``
     - 2 link cycles, after lane 0, running 4 link cycles ahead, took its word
       of a one-beat packet
     - Passes
   * - ``test_short_reset_resend``
     - 2 link cycles, as a gang packet with an early ``tlast`` on lane 1 is
       offered
     - Passes. Because the lanes keep moving words until the reset takes
       effect, most of its cases now close the packet as for link loss, and
       only a few send it again whole

``test_link_resets_full_lane`` holds each of its resets 4 to 6 link cycles
past the third sampling edge and passes.

Outcomes taken from the design
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Three gang tests take part of their expected outcome from the design rather
than from the model. The specification does not fix the cycle at which a
header or command meets the new gang state, so a test cannot yet compute it.

- ``test_gang_commit_under_load`` and ``test_commit_probes_every_cycle``
  decide the outcome of a probe header from the times at which ``GANG_STATUS``
  showed the change pending and switched. They accept either outcome for a
  probe within 32 link cycles of that span, a freedom that the specification
  gives only before the ``GLOBAL_COMMIT`` write. They return the charge of an
  undelivered probe in the testbench, so a probe stranded in a member
  crosspoint is caught only if later traffic crosses that crosspoint, and they
  run one group at 8 ports.
- ``test_input_disable_last_beat`` accepts any of three outcomes for a packet
  and takes the one that the counters show.
- The drain-at-switch tests of ``test_gang_contain`` infer the state a command
  met from ``s_apb_pslverr`` and ``DRAIN_STATUS``.

A probe header written in the span around a gang switch in which the
specification lets it go either way, and a split racing such a header, are
checked only by ``test_gang_commit_under_load``, which returns the charge of
such a probe itself. ``test_gang_commit_no_stranded`` checks that no charge is
stranded, but only for probes whose outcome is fixed.

When a test ends a gang, the testbench (``_dissolve_gang`` in
``dv/env/fabric_env.py``) resets each lane's adapter to the settings that the
specification gives after a split, from the row commits it has seen written
while the row was a member. It does not yet follow a member row's commit that
was pending before the gang formed (the adapter is reset to the row's earlier
settings although the row applies that commit at the split), nor a commit
written through the timed bus of ``test_gang_contain``. ``test_gang_split``
sets its adapters itself and is not affected.

Plane tests
~~~~~~~~~~~

The plane check and source stamping are tested on one switch by
``test_plane_check`` at 4 ports, and at 8 ports with group 1 ganged beside
four ports, and by ``test_plane_set`` at 32 ports, which runs the traffic set
and the cut-through pairs with both on. The model judges every header that
reaches the check inside the window of a ``PLANE_ID`` commit, and every header
word read inside the window of a ``STAMP_CTRL`` commit, under either setting,
and settles each packet once its outcome is seen.

The fabric of several planes runs on two harness builds of
``dv/tb/mcq_planes_tb.sv``: 2 planes of 8 ports (``8x2``) and 4 planes of 4
ports (``4x4``). Each plane has its own core clock, the clocks are phases
apart and the last plane runs 3% slow, and the credit delays are 72, 56, 64
and 48 link cycles. The adapter model in ``dv/env/planes.py`` sprays unicast
over the planes that hold credit, pins multicast of a source and class to one
plane, and reorders per source and class at each destination, taking the
source from the stamped header. ``test_planes`` measures one flow and uniform
load, and ``test_planes_faults`` runs an output disabled and an input link lost
on one plane (cut-through and store-and-forward), wrong planes, header bit
errors and ECC errors in word 0, pinned multicast and commits under traffic.
The losses of every run are balanced per output copy against the plane's
counters. The cover event ``tb_plane_out_of_order`` counts out-of-order
arrivals.

``test_planes_gang`` runs on 2 planes of 8 ports with group 1 ganged on both
planes beside ports 0 to 3, each gang lane sent after a fixed skew of 0 to 4
link cycles per lane and plane. The gang's adapter sprays its unicast over both
planes, and the four lanes of each output gang are paired before the reorder.
It runs one flow from port 3 into the gang and one from the gang into port 2,
each at twice the sender's line rate, uniform unicast at 95% load in four
classes, multicast of a source and class pinned to a plane, and the gang's
output disabled on one plane under load with the losses balanced per output
copy. Uniform load sends every input a share of 0.441 to the gang, so that the
gang in beats and each port in words carry the same load. Every case checks
each packet once and in order against the model and the source field of every
packet from the gang against the leader's row 4.

The plane tests leave these out:

- The commit test of ``test_planes_faults`` sends no wrong-plane header within
  64 link cycles of the commit, so the window of the header check is tested by
  ``test_plane_check`` alone.
- Drops on a disabled input are not part of any balanced run, and the
  balance in ``test_plane_check`` sees no output disable or timeout.
- ECC errors injected into lane 2 of word 0 are left out, because that lane
  carries the testbench's packet identity.
- Uniform load on 2 planes runs under ``make measure`` only, because the
  reorder makes the short windows of ``make test`` too noisy for its target.

Residence tests
~~~~~~~~~~~~~~~

Residence stamping is tested at the ports by ``test_residence``, whose pair
sweep runs at 32 ports, its gang case at 8 ports and its other cases at 4
ports, and in the units by two benches of their own and by new cases in the
crosspoint, column reader and register block benches.

The monitor in ``dv/env/residence.py`` times every copy at the ports as
*Port-to-port time* in the interface defines it: from the link cycle in which
the first word is accepted (the latest lane of the first beat at an input
gang) to the link cycle in which it moves (lane 0 at an output gang), with
the egress wait counted back over the cycles with ``m_axis_tvalid`` high up
to the move of the 17th earlier word. Every stamped copy is held to that
bound, with the fixed offset, the crossing term and the extra link cycle of
the first packet of a port after a reset as stated there. A copy that reads
0xFFFF needs only the lower side, so a copy whose residence is certainly
65,535 core cycles or more fails unless it reads 0xFFFF. An unstamped copy
must carry bits ``[103:88]`` exactly as sent, and most tests send random bits
there so that a stamp cannot pass for them. The model takes ``MAX_RES`` of an
output as the largest residence of its copies since the last read, exact for
a stamped copy and within the bound for an unstamped one, saturated at
0xFFFF.

.. list-table::
   :header-rows: 1
   :widths: 26 8 66

   * - Test
     - Ports
     - Case
   * - ``test_unloaded_pairs``
     - 32
     - Every input to every output, one permutation of the outputs at a time
       at threshold 1, with the 30-cycle target checked as well and
       ``MAX_RES`` read after every eighth permutation. Under ``make
       measure`` each pair is sent alone, at threshold 1 and in
       store-and-forward, and ``MAX_RES`` is read after each
   * - ``test_uniform_load``
     - 4, 32
     - Uniform random unicast at 95% load in four classes with a 96-link-cycle
       round trip (32 ports under ``make measure`` only)
   * - ``test_held_egress``
     - 4
     - Two outputs held for 58,000 link cycles (66,816 core cycles), with a
       queue of 6 packets from every input stamped at one and 3 from every
       input unstamped at the other, while the other outputs carry traffic
       for 2,000 link cycles. The
       stamped packets left in the crosspoints must read 0xFFFF under the
       bound, and at least one does. Two late packets wait about 9,000 and
       60,000 core cycles, and ``MAX_RES`` of both outputs reads 0xFFFF and
       then 0
   * - ``test_column_modes``
     - 4
     - Thresholds 1 and 4 beside store-and-forward columns, 80% load with
       multicast and egress ready 80% of link cycles
   * - ``test_commit_mid_traffic``
     - 4
     - Stamping turned on and off eight times under 85% load, every header
       sent with random residence bits. A packet may go either way when the
       span from its first word in to 30 core cycles after it meets the span
       from the start of a commit's write to 8 core cycles after its end,
       but every copy of it must go the same way. The test fails if no
       packet met a commit or no copy was left as sent
   * - ``test_max_res``
     - 4
     - ``MAX_RES`` of every output read after bursts with stamping on and off
       in turn, under egress backpressure
   * - ``test_source_and_residence``
     - 4
     - Plane check, source and residence stamping on together at threshold
       1, with random bits above the CRC
   * - ``test_gangs``
     - 8
     - Group 0 ganged beside four ports, then both groups, lanes skewed at
       random by up to 4 link cycles. Every pair is timed alone, with
       ``MAX_RES`` read after each, then run at 50% load with multicast and
       egress ready 80% of link cycles. Gang 0 stores and forwards, gang 1
       and two ports cut through

The cover events ``tb_residence_stamped`` (a stamped copy within the bound),
``tb_residence_saturated`` (a stamped copy reading 0xFFFF) and
``tb_residence_commit`` (commits of the enable with a header inside their
window) are counted by the testbench. The top-level tests leave the age
guard of residences past 2^22 core cycles to the unit bench of the crosspoint
and the column reader, make no commit of the enable under traffic at a gang,
and run no reset, ECC error or link loss with stamping on.

The unit cases check the stamp and the decision at the ingress, the age
guard, and the saturated residence at the column reader, each against the
bench's own model of the rule in the interface. You run a bench with, for
example, ``make -C dv/unit ingress``.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Bench and test
     - What it checks
   * - Ingress, ``test_port_stamps``
     - Four lanes as four ports (``dv/unit/mcq_ingress_tb.sv``), 60 packets
       per lane in each of three phases, with 5% of headers failing their
       CRC and each lane's enable flipped every 400, every 2 to 30 and
       every 1 to 4 core cycles. Every first word carries the time count of
       the cycle after its pop and the enable of its pop cycle, every later
       word carries the same flag, and every pop comes 1 to 6 core cycles
       after the link edge that accepted the word. Some packet must see the
       enable change while it is open
   * - Ingress, ``test_gang_stamps``
     - The four lanes ganged, 80 packets in each of three phases, 5% of
       headers failing their CRC and the members' enables held opposite to
       the leader's. The leader's enable is flipped every 300, every 2 to
       30 and every 1 to 6 core cycles, and each lane's share of a packet
       is sent after up to 0, 4 and 2 idle link cycles of its own. Every
       lane carries the leader's flag and first-beat stamp, the stamp is the
       count of the cycle after the first beat's pop, and the flag is a
       value that the leader's enable held from the previous first beat's
       pop to this one. Some packet must see the enable change while it is
       open, and at least half of the packets must have one value allowed
   * - Ingress, ``test_stamp_wrap``
     - The time count of every lane loaded with 2^24 - 40 while idle
       (``MCQ_WRAP_FULL=1`` counts up to it instead, about 2^24 cycles),
       then 40 packets of 1 to 3 words per lane across the wrap with one
       lane's enable flipping. The stamps must wrap to zero with the count
   * - Crosspoint and column reader, ``test_hold_past_wrap``
     - One crosspoint and its column reader (``dv/unit/mcq_residence.sv``)
       with the clocks inside the model, so that holds of millions of core
       cycles pass without the Python side, and the age tick registered as
       the column does. Packets written at chosen counts are read at
       2^24 + 20,000: two held past the wrap, stamped and not, whose 24-bit
       difference has wrapped to about 20,000, one held across one tick
       only, so not aged, with a difference above 2^22, and stamped packets
       of about 100,000, 60,000 and 3,000 core cycles. The first three and
       the 100,000 must read 0xFFFF and the younger two exactly, in the
       header of each stamped packet and in the ``MAX_RES`` event of each,
       under egress backpressure. Writes and reads keep 64 core cycles from
       every tick
   * - Crosspoint, ``xp_age_guard``, and age ticks in every crosspoint test
     - Packets of every class held across two, one and no ticks, the oldest
       of one class discarded unread, then random traffic with a tick every
       few cycles. The aged bit of every first word read is checked against
       the bench's count of ticks for the packet
   * - Column reader, ``test_residence_stamp`` and
       ``test_gang_residence_stamp``
     - 400 packets whose 24-bit differences run from 0 to 2^24, some within
       100 of 65,536, half stamped at ingress, 3% aged and a fifth with a
       bit flipped in the residence field or its lane, then 8 aged packets
       with young stamps. The field of every stamped header and every
       ``MAX_RES`` event are checked against the bench's model, and only
       lane 0 of an output gang may write the field
   * - Column reader, ``test_age_tick``, and the age tick in every column
       reader test
     - Traffic from the first cycle after the reset, then the time base
       loaded 40 core cycles before a rising and a falling toggle of bit 22
       with traffic across each, then a core reset alone and traffic again.
       ``m_age_tick`` must pulse exactly in the cycle after each toggle and
       in no other cycle, the first after each reset included
   * - Register block, ``test_residence_commit``
     - ``STAMP_CTRL`` bit 1 is a shadow that only a ``GLOBAL_COMMIT`` with
       go makes active, with bit 0 beside it

The checkers below are bound in every top-level test and in the unit
benches that ``dv/unit/Makefile`` lists for their unit, and run with
assertions on.

.. list-table::
   :header-rows: 1
   :widths: 30 24 46

   * - Assertion
     - Checker
     - Rule
   * - ``a_stamp_at_pop``
     - ``mcq_ingress_core_check``
     - A first word carries the time count of its cycle in the check stage,
       the cycle after its pop
   * - ``a_stamped_port``
     - ``mcq_ingress_core_check``
     - A port packet's flag is the enable of its header's pop cycle
   * - ``a_stamped_gang_leader``, ``a_stamped_gang_window``
     - ``mcq_ingress_core_check``
     - The leader's first beat carries the decision taken with its header,
       and that is a value the enable held since the previous first beat
   * - ``a_fields_stable``
     - ``mcq_ingress_check``
     - The stamped flag, with the other packet fields, holds on every word
       of a packet
   * - ``a_lane_stamp``
     - ``mcq_ingress_gang_check``
     - Every slice of a gang packet carries the leader's flag, and its
       first beat the leader's stamp
   * - ``a_residence_commit``
     - ``mcq_cfg_check``
     - ``cfg_stamp_residence`` changes only in the cycle after a
       ``GLOBAL_COMMIT`` write
   * - ``a_aged_first``
     - ``mcq_xpoint_check``
     - The aged bit is set only on the leader's read of a packet's first
       word
   * - ``a_counts_nested``
     - ``mcq_xpoint_guard_check``
     - The count held at the tick before last is at most the count held at
       the last tick, which is at most the count held now
   * - ``a_residence_saturated``, ``a_residence_exact``
     - ``mcq_colread_check``
     - The ``MAX_RES`` event of a first word is 0xFFFF when its aged bit is
       set or its 24-bit difference (command cycle less stamp as read) is
       65,536 or more, and the difference otherwise
   * - ``a_header_stamped``, ``a_header_unstamped``
     - ``mcq_colread_check``
     - A header word read with its stamped flag, at a port column or lane 0
       of an output gang, leaves with the saturated residence in bits
       ``[103:88]``, the source field written when source stamping is on,
       and every other bit as corrected. A header with neither stamp leaves
       as corrected

Marking tests
~~~~~~~~~~~~~

Congestion marking is tested at the ports by ``test_marking`` and
``test_marking_load``, at 4 ports with their gang cases at 8 ports, and in
the crosspoint, column reader, register block and statistics benches. The
rule, the ``COL_MARK`` fields and a ledger of the words held per input,
output and class are in ``dv/env/marking.py``, and the scoreboard takes bit
85 as the sender's bit or the predicted mark. Where marking can be on and a
test predicts no mark, it accepts either value, and ``OUT_CONGESTED`` is then
checked as a range.

``test_marking`` predicts every mark exactly. Each case holds an output's
``m_axis_tready`` low while one input fills its crosspoint, waits until every
word is written and then releases the output with no further writes, so the
held words at every read are the packet's words and those of the packets
behind it. Another input first fills the egress FIFO, so that no measured
packet is read before the release. The fills are sized so that one packet
sits exactly at 16 H = T Z and the next a word below it.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it checks
   * - ``test_held_fill``
     - 24 packets of random sizes at threshold 9, and a region filled
       exactly at threshold 16
   * - ``test_class_thresholds``
     - Rows in one-, two- and four-class mode side by side, a different
       threshold per class
   * - ``test_repartition``
     - One row drained and repartitioned twice, the marks following the new
       region size
   * - ``test_sender_bit``
     - Bit 85 sent set leaves set with marking off and on, and is counted
       only when the switch marks the packet too
   * - ``test_enable_and_limits``
     - Marking off, threshold 0 (every copy marked), thresholds 17 to 31
       (none), and the reserved bits of ``COL_MARK``
   * - ``test_gangs`` (8 ports)
     - A port filling a held output gang whose members are set to mark
       everything, and an input gang filling a held port, counted in slice
       words

``test_marking_load`` places every decision in time. With residence
stamping on, the read command of a copy reaches its crosspoint in core cycle
A + F + 1, and the tracker in ``dv/env/marking_window.py`` places the pop of
every word from its accepting link edge. A copy is certainly marked, or
certainly not, when every word within one core cycle of the window gives the
same answer, and the test fails if more than 20% of the copies are
uncertain. Every certain copy must match, and ``OUT_CONGESTED`` must equal
the marked copies of each output.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it checks
   * - ``test_uniform_marks``
     - Uniform random unicast and multicast at 95% load, four classes, a
       mix of thresholds and column modes, at 4 ports in ``make test`` and
       at 32 ports under ``make measure``
   * - ``test_incast_marks`` (8 ports)
     - Eight inputs into one output at full load, the marked share of each
       input reported
   * - ``test_commit_mid_traffic``
     - 64 ``COL_MARK`` commits under load. A copy read from the fifth core
       cycle after a commit is judged under the new setting, one read up to
       the completing cycle under the old one
   * - ``test_gang_drained`` (8 ports)
     - Held fills of an output gang and of an input gang with the lanes
       skewed at random, exact in slice words

With the margin set to zero no copy disagrees in any run, and the test logs
that count. A window moved by one core cycle at either edge fails the
uniform or the commit test without the margin, but passes with it, so the
tests do not pin the windows to the cycle. The unit benches check the
compare to the cycle: ``xp_mark_open_packet`` and ``xp_mark_setting_change``
in the crosspoint bench, with the boundary, discard and gang cases beside
them.

Full statistics read
~~~~~~~~~~~~~~~~~~~~

The statistics check normally reads every counter that the model expects to
be nonzero, the switch-wide counters and one whole port in turn at 32 ports.
A test can set ``stats_every_port`` on the environment to read every counter
of every port, including the upper words of the byte counters and
``MAX_RES``, so that a counter that moves where the model expects zero is
caught. At 32 ports that read takes about 4,600 link cycles, so only
``test_output_disable_live`` does it, and only in ``make measure``. At 4
ports every check reads every port. In the full run at 32 ports it read
1,028 counters (32 per port and the four switch-wide ones), the upper words
of the 256 byte counters and 32 ``MAX_RES`` values in 4,579 link cycles, and
none differed from the model.

Soak
~~~~

``test_soak`` runs what a user does at once, on one fixed seed, for 24,000
link cycles at 4 ports in ``make test``. Every row runs four classes. Half
the columns cut through, at random thresholds, and every column has random
quanta. Every input sends unicast and sparse multicast of random sizes in
all four classes at 70% load, and every egress port is ready in 85% of the
link cycles. About 3% of the packets carry a link error (``tuser``, an
early or late ``tlast``, a gap, or a bad header CRC), 1% have a length that
is not a multiple of 4, and one sideband word in 500 is dropped or
corrupted. In each of two rounds one cut-through output is disabled and
enabled again, one row is repartitioned to two classes and back to four,
and another row is drained with discard. The last repartition gives class 0
a region of 10 words. A second task reads status and statistics registers
at random throughout.

The test checks the following:

* Every delivered packet against the reference model, for its words, its
  order in the flow and a single delivery.
* Each register read during the traffic. Identification, parameters, input
  enables and pending bits must hold their values, the drain, pending and
  epoch bits of rows outside a drain must match the procedure, no cause
  without an event may be set and a set cause must stay set, and counters
  must never go back. ``IN_PKTS`` and ``OUT_PKTS`` must lie between the
  packets past their settle time and the packets sent.
* After the traffic, every count returned to its adapter, and every counter
  and cause against the statistics model.
* For each port, the sum of ``IN_PKTS``, ``IN_PROTO`` and ``IN_DISABLED``
  equal to the packets the input sent, and the sum of ``OUT_PKTS`` and the
  five discard counters equal to the copies written to its column. These
  sums hold whichever way a packet that met an enable write went.
* The mode and epoch of every row's credit words, drain by drain.

The environment's watchdog fails the test after three times the traffic
length plus 40,000 link cycles, and the wait for an idle switch at the end
fails after 20,000 link cycles.

Some checks are weaker than in the directed tests. Packets with a link
error go to store-and-forward columns only, because in a cut-through column
such a packet is sent with ``tuser`` or discarded depending on whether it
was pushed before its last word, which the model cannot time under load.
The link error on the last word after cut-through began is covered by
``test_one_word_burst_late_error`` and ``test_ct_link_error``. A packet whose
header check meets an enable write may go either way at every output of its
mask, so only the sums above count it exactly. ``MAX_RES`` and the upper
words of the byte counters are read only at the end, because a read clears
or latches them. Heads are not timed out, credit words are not held back,
and no ECC error is injected. A task that waits forever without simulated
time moving on is not caught by either watchdog. The APB master did this to
two tasks reading at once, until the environment serialized register
accesses.

``MCQ_SOAK_CYCLES`` and ``MCQ_SOAK_ROUNDS`` set the length and the rounds.
At 32 ports they default to 2,500 link cycles and one round, and the test
is not in ``make test``. You run it with
``make -C dv top TOP_TESTS=test_soak``.

Seeds
~~~~~

``make test`` runs each test on its own fixed seed. ``make seeds`` reruns
``test_uniform``, ``test_classes``, ``test_drain`` and ``test_contain`` at 4
ports on the seeds in ``SEEDS`` (2 to 11 unless you set it). A run seed other
than 1 is folded into the seed of every test and into the random initial
state of the model, and ``run.py`` prints one result line per seed and
module. A seed that fails can be kept in ``make test`` as a ``TOP_TESTS``
entry of the form ``test_drain:4:7`` (module, ports, seed).

The seeds 2 to 11 were run on the current RTL with the default
windows of ``make test``, before ``test_soak`` and the two newest tests of
``test_contain`` joined. Every test passed. The table gives the passed tests
of each module.

.. list-table::
   :header-rows: 1
   :widths: 16 21 21 21 21

   * - Seed
     - ``test_uniform``
     - ``test_classes``
     - ``test_drain``
     - ``test_contain``
   * - 2
     - 2 of 2
     - 7 of 7
     - 2 of 2
     - 10 of 10
   * - 3
     - 2 of 2
     - 7 of 7
     - 2 of 2
     - 10 of 10
   * - 4
     - 2 of 2
     - 7 of 7
     - 2 of 2
     - 10 of 10
   * - 5
     - 2 of 2
     - 7 of 7
     - 2 of 2
     - 10 of 10
   * - 6
     - 2 of 2
     - 7 of 7
     - 2 of 2
     - 10 of 10
   * - 7
     - 2 of 2
     - 7 of 7
     - 2 of 2
     - 10 of 10
   * - 8
     - 2 of 2
     - 7 of 7
     - 2 of 2
     - 10 of 10
   * - 9
     - 2 of 2
     - 7 of 7
     - 2 of 2
     - 10 of 10
   * - 10
     - 2 of 2
     - 7 of 7
     - 2 of 2
     - 10 of 10
   * - 11
     - 2 of 2
     - 7 of 7
     - 2 of 2
     - 10 of 10

The seeds 12 to 31 were run once in the same way with
``make -C dv seeds SEEDS=12,...,31 JOBS=2 PARALLEL=2``, on the RTL before
each column registered the head-of-line tick and the injection settings. Of the 420 tests, 415
passed. ``test_repartition_load`` of ``test_drain`` failed on seeds 15, 19,
21, 23 and 29, where the worst output of the rows not drained delivered
97.85% to 98.86% of its offered load over the 4,000-link-cycle window of
``make test``, against the 99% target. The mean over the outputs was 99.84%
to 100.26% in the same runs. The five seeds passed with
``DRAIN_WINDOW=20000``, the window of the throughput targets, with the worst
output at 99.84% to 99.94%. At 4 ports an output carries about 2,800 words
in the short window, so a difference of 32 to 63 words between the backlog
at its start and at its end decides the result. No packet was lost,
duplicated or corrupted on any seed, and no run hung.

``test_soak`` passed at 4 ports on seed 1 and on the seeds 2 to 11
(``make -C dv seeds SEED_TESTS=test_soak:4``), first on the RTL before each
column registered the tick and the injection settings and again on the
current RTL. Each seed sent
11,101 to 11,351 packets, delivered 12,193 to 12,369 copies, read 894 to 937
registers during the traffic and lost or corrupted 169 to 229 sideband
words. A run took 56 to 77 s with two at once on the loaded machine. At 32
ports (``make -C dv top TOP_TESTS=test_soak``) it passed on seed 1 with
9,382 packets sent and 10,851 copies delivered in 292 s, after 262 s to
build the model. The 32-port run was not repeated on other seeds.

Mutants
-------

A mutant is a deliberate test bug: one RTL line changed by one operator from
the fixed list in ``dv/mutants/mutate.py`` (a comparison, a logic or
arithmetic operator, a one-bit constant, an inverted condition, a number
plus one, or a dropped term). ``mutate.py draw`` picks the lines with
``shuf`` on a fixed random source, half inside ``always`` blocks (control)
and half elsewhere, and appends the rows to ``dv/mutants/mutants.tsv`` with
the draw line in its header. The table is committed before any run, and
later draws only add rows. A row leaves the table only when its line is
gone or it does not build.

With ``--since`` the draw takes only the lines added or changed since a
commit, as ``git diff`` reports them. The rows given with ``--total`` are
split among the units in proportion to their changed code lines (blank and
comment lines left out) by largest remainder, and a unit with half a row or
more gets at least one. The odd row of each unit goes to control and to
other logic in turn, so the draw as a whole stays half control.

``make mutants`` applies each row to a copy of the tree under
``build/mutants/<id>/`` and runs the test named in the row, a unit bench
with a test filter or one top-level module with ``-k``. A row is killed
when its test fails and the same test passes on the unmutated copy. A row
with a config in ``dv/mutants/eqy/`` is first checked with eqy against the
unmutated copy, and it counts as equivalent when the proof passes. At most
two survivors are waived, each with its reason in
``dv/mutants/waivers.tsv``. The unit benches of the mutants are compiled at
``-O1``, which does not change what the model computes. Every unit bench
compiles each file that Verilator writes on its own (``--output-groups 0``)
on two make jobs, and a mutant's build copies from the unmutated build the
objects of every file that the mutant leaves the same.

At Verilator's default ``-Os`` the scheduler bench took 401 s of CPU to
compile after port ganging, against 214 s before, and its largest file alone
took 6 minutes.

A row runs on the unit bench where there is one and on the 4-port model
otherwise. m26 runs at 8 ports, the smallest size with a second credit group
in a one-class row, and so do the gang rows, because 8 ports is the smallest
build with a gang beside four ports.

Draws
~~~~~

The table had 40 rows after the gang draw. Rows m15, m17, m18, m21, m12, m04
and m07 left it because their lines are gone (m04 and m07 were crosspoint
lines rewritten for port ganging). m31 to m35 were drawn in the statistics
and drain units, and m36 and m37 in the crosspoint. The recorded lines of m22 and m24 follow their
ingress lines, which moved, and those of m35, m43 and m47 follow their lines
in ``mcq_contain`` and ``mcq_top``.

Rows m38 to m47 were drawn on the lines that port ganging added or changed
since commit 7313171, with this command:

.. code-block:: sh

   python3 dv/mutants/mutate.py draw --since 7313171 --total 10 --seed 5 \
     --units common ingress xpoint osched colread credit cfg top contain stats

The ten rows are split by the units' changed code lines:

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Unit
     - Changed code lines
     - Rows
   * - Ingress
     - 776
     - 4
   * - Top (column, port, top)
     - 431
     - 2
   * - Scheduler
     - 305
     - 2
   * - Crosspoint
     - 166
     - 1
   * - Drain
     - 136
     - 1
   * - Register block
     - 97
     - 0
   * - Column reader
     - 51
     - 0

Five of the ten are in control logic, so 20 of the 40 rows are.

The plane check, source stamping and the registered gang settings were drawn
on with ``--since 492e525 --total 10 --seed 6``. The script found 234 changed
code lines in the ingress, 94 in the register block, 36 in the column reader,
27 in the crosspoint, 23 in the top and 9 in the statistics unit. Of the ten
rows it shared out, it drew 8 (m48 to m55): five in the ingress and one each
in the register block, the column reader and the crosspoint, five of them in
control logic. The register block's second row and the top's row were not
drawn. Row m40 left the table,
because the ingress line it changed was rewritten to take the plane setting
with the gang block vector. m49 changes the reset value of the gang
acknowledge register, whose first cycle after reset no one reads, and is
proved equivalent (``dv/mutants/eqy/m49.eqy``).

Residence stamping was drawn on in the same way, over the same units:

.. code-block:: sh

   python3 dv/mutants/mutate.py draw --since 9adf3c1 --total 10 --seed 7 \
     --units common ingress xpoint osched colread credit cfg top contain stats

The script found 181 changed code lines in the top, 144 in the ingress, 86
in the crosspoint (with ``mcq_xpoint_guard``), 34 in the column reader, 26
in the register block and none in the statistics unit, which residence
stamping left as it was. It shared the ten rows out as 3 to the top, 3 to
the ingress, 2 to the crosspoint and 1 each to the column reader and the
register block, and drew 7 (m56 to m62), four of them in control logic. Most changed lines of the top, the ingress and the register block are
port connections, declarations and field copies that no operator changes.
The top had one line of each kind to offer, the ingress one line outside
control logic and the register block none, so one control row of the top,
one other row of the ingress and the register block's row were not drawn.
The table now has 54 rows, 29 of them in control logic.

Three of the seven change a reset value. m56 resets the column's copy of
the age tick to one, and m58 the stamped flag that the ingress keeps for the
words after the first, and both are proved equivalent. m62 resets the
column reader's own age tick to one. The guards see that tick in the second
cycle after a core reset, and it would count only a packet whose first word
was accepted in the first cycle, which the reset row-bus stages of the
ingress rule out at the top. ``test_age_tick`` of the column reader bench
kills it at the reader's port. m57 widens the lane select of a port to three
bits, of which the port takes two, and is proved equivalent.

Equivalence proofs
~~~~~~~~~~~~~~~~~~

Ten rows have an eqy config in ``dv/mutants/eqy/``: m24, m33, m34, m39,
m42, m44, m49, m56, m57 and m58. The m24 proof compares the row-bus fields
qualified by their valid bit and ties the gang ports to port mode, and the
m33 and m34 proofs compare every output and register of ``mcq_stats``. The
m39 proof carries the beat count from reset with PDR. The m42 proof reads
the crosspoints, the scheduler and the egress FIFO as black boxes, because
the mutated row only reaches an input that the column reader leaves unread.
The m44 proof leaves out the discard's last flag, which every crosspoint
leaves unread. The m58 proof is the m24 proof with the path of the stamped
flag left unmatched in place of the packet words.

eqy compares no input of a black box, so a mutant whose effect can only
reach such an input needs that input turned into an output with ``expose
-evert``. The m57 proof reads every unit below the top as a black box and
keeps the lane inputs of the four ``mcq_port`` instances as outputs of the
top. The m56 proof reads a 4-port column with its crosspoints whole and
their RAMs, the scheduler and the column reader as black boxes. It keeps the
read data into the column reader, which carries the aged bit, and leaves the
tick copy and the guard counts unmatched, so that PDR carries them from
reset into the aged-bit registers. The sat strategy alone fails there.

Each of the m56, m57 and m58 configs fails on a copy with a real fault on
the same path: m56 on a column whose tick copy is inverted (the aged-bit
registers of all four crosspoints differ), m57 on a top that ties every lane
input to zero (ports 1 to 3 differ), and m58 on an ingress that inverts the
kept flag onto the row bus.

The m42 proof takes the column as one partition. Split at every matched net,
it gave about 4,400 partitions, one Yosys process each, and ran past the 900 s
proof limit in one CI run on a loaded machine. As one partition it took 111 s
(``python3 dv/mutants/mutate.py prove m42`` on a machine with a load of 13),
and the same config fails on a copy whose column drives one bit of its
row-empty output low. A collected partition can miss a difference between
outputs that are constants in both designs, though. A 2-bit output tied to 3
in one design and to 0 in the other passed as one collected partition, so
the m56, m57 and m58 configs are split at their matched nets, and the m42
config has not been checked against a fault of that kind.
