Memmingen-CICQ verification
===========================

The block is verified by simulation against a transaction-level reference
model, by formal proofs of its invariants at a small size, by coverage of the
RTL and of a list of cover points, and by deliberate test bugs (mutants). The
reference model, the adapter models and the tests are written from
``interface.rst``.

Test plan and cover points
--------------------------

Formal proofs
-------------

``make formal`` proves the block's invariants with SymbiYosys on one column:
the real ``mcq_column`` with its ``mcq_xpoint`` units, its ``mcq_osched`` and
its ``mcq_colread``. The harness is ``dv/formal/mcq_formal_column.sv``, the
tasks are in ``dv/formal/column.sby``, and ``dv/formal/run.py`` runs them in
parallel, one per core. It prints one line per property and size with
proved, bounded to depth N or failed, the wall time and the CPU time, and it
exits non-zero when any proof fails, is undecided, times out or cannot run.
Each task has a budget of 540 seconds of wall time (``--timeout``). Logs and
counterexample traces are in ``build/formal``.

The last full run of ``make formal`` took 522 seconds of wall time with the
six proofs in parallel on a shared and heavily loaded machine, and no proof
took more than 302 seconds of CPU time.

Every proof is bounded model checking with ``abc bmc3`` from reset. A
bounded proof shows that no trace of that many core cycles after reset
breaks the property. The unbounded engine ``abc pdr`` was tried on the
exactly-once and cut-through tasks at 4 ports and was still at its sixth
frame after 5 minutes, so it is not used.

Harness and size
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Setting
   * - Ports
     - 4 (``MCQ_NUM_PORTS=4``) for exactly once and cut-through. 2 for
       order, progress and the egress gap, because a word needs about 12
       cycles from its row to ``m_axis`` and a 4-port column cannot be
       unrolled that far within the budget
   * - Classes
     - Two-class mode, 8 words per class region
   * - Packets
     - 1 to 3 words at 4 ports and 1 to 2 words at 2 ports
       (``MCQ_FORMAL_MAX_WORDS``)
   * - Data RAM
     - 16 rows of 72 bits, the first SECDED lane (``MCQ_RAM_KEEP_ROWS=16``,
       ``MCQ_RAM_KEEP_W=72``). The other bits read as zero. The descriptor
       RAM (21 bits) is kept whole
   * - Clocks
     - The link clock is the core clock. All three resets are asserted for
       the first two cycles, and every other register starts at any value
   * - Free inputs
     - Row words and gaps, headers, marks, link errors and packets cut
       short, the cut-through mode and threshold, quanta, output enable,
       drain with discard, head-of-line ticks and a timeout of 0 to 3,
       ``m_axis_tready``
   * - Held off
     - Row apply (repartition), error injection and credit violations

The size reduction is made by defines that the product also builds with. The
RAM wrapper stores only the first ``MCQ_RAM_KEEP_W`` bits of the first
``MCQ_RAM_KEEP_ROWS`` rows, and the harness keeps its regions inside them.
Only data lane 0 is driven, and only its bits 0 and 1, which mark the two
tracked packets. The other data bits, the arrival stamp, the side error flag
and the side parity are abstracted as zero, so ``m_axis_tuser``, the
residence time and the ECC and output events are not checked by the proofs.
None of them steers a command or the egress framing.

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
       loss* in ``interface.rst``)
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
     - The conditions of the bound in ``architecture.rst``. Class 0 is
       strict and can hold class 1 off without bound

Properties
~~~~~~~~~~

Two packets of one row and class are tracked, picked by the solver: the
first and any later one. Their words carry marker bits 0 and 1 in the data.
The harness follows the first through its crosspoint by counting the older
packets of its class ahead of it, so every read, discard and departure of the
first is known.

.. list-table::
   :header-rows: 1
   :widths: 14 40 20 26

   * - Property
     - Assertions
     - Result
     - SVA twin
   * - Order
     - ``a_order``: a word of the second packet leaves ``m_axis`` only after
       the first packet's last word has left or the first was discarded.
       ``a_first_leaves_once``: no word of the first leaves after that
     - Bounded to depth 22 at 2 ports, 197 s CPU
     - ``mcq_xpoint_ledger_check`` ``a_order``: the first word read after a
       departure carries the arrival stamp of the oldest packet
   * - Exactly once
     - ``a_occupancy``: every class's used words equal the words written
       minus the words freed on the command bus. ``a_no_double_free``,
       ``a_departure_once`` (every departure has a complete packet not yet
       departed), ``a_read_or_discard``, ``a_words_freed_once`` and
       ``a_words_freed_all`` (the first tracked packet frees exactly its own
       words, by reads or by one discard, at its departure)
     - Bounded to depth 13 at 4 ports, 231 s CPU
     - ``mcq_xpoint_ledger_check``, same names, with a queue of every
       written packet
   * - Cut-through
     - ``a_read_written``: a read finds a word that is written and not
       freed. ``a_read_behind_write``: each read of the first tracked packet
       names a word written in an earlier cycle. Cut-through and
       store-and-forward are both open to the solver
     - Bounded to depth 13 at 4 ports, 100 s CPU
     - ``mcq_xpoint_ledger_check`` ``a_read_behind_write``
   * - Progress
     - ``a_progress``: a complete head of the class waits less than the
       bound of ``architecture.rst`` (20 core cycles at this size) for its
       first command. Run for class 0, and for class 1 with class 0 idle
     - Bounded to depth 30 at 2 ports, class 0 302 s CPU, class 1 70 s CPU
     - ``mcq_xpoint_progress_check`` ``a_progress`` for class 0, with the
       bound for the build's port count
   * - Egress gap
     - ``a_no_gap``: inside a packet, ``m_axis_tvalid`` stays high while
       ``m_axis_tready`` has stayed high since the packet's first word
     - Bounded to depth 26 at 2 ports, 70 s CPU
     - ``mcq_egress_gap_check`` ``a_no_gap``

Every twin is concurrent SVA in ``rtl/check``, bound to the real unit and
listed in ``rtl/check/check.f``, so it runs in every Verilator build of
``make test`` and in ``make lint``.

The exactly-once and cut-through proofs found one fault. A cut-through packet
that a row drain or a disabled output discarded in the cycle its early close
arrived was discarded with the declared words of its push, so the crosspoint
freed words of the next packet. The scheduler now takes the final words of
a candidate that closes in the cycle it starts.

What the proofs leave out
~~~~~~~~~~~~~~~~~~~~~~~~~

A bounded proof holds only up to its depth after reset. A head can wait 20
cycles at the earliest from about cycle 5, so the progress proofs at depth
30 cover only the heads completed in the first few cycles after reset. The
link clock runs at the core rate, so the clock ratio and the crossing jitter
of the egress FIFO are left to simulation (``test_cut_through`` and the
egress checkers in every test). The proofs at 2 ports leave out round robin
among more than two rows and packets of 3 words, which the 4-port proofs of
exactly once and cut-through still cover to their smaller depth. Four-class
mode, the byte-deficit bound with several loaded classes, repartition,
descriptor and data ECC errors, credit violations and packets longer than 3
words are not covered.

Corner cases and seeds
----------------------
