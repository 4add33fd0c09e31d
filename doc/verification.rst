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

Seeds
~~~~~

``make test`` runs each test on its own fixed seed. ``make seeds`` reruns
``test_uniform``, ``test_classes``, ``test_drain`` and ``test_contain`` at 4
ports on the seeds in ``SEEDS`` (2 to 11 unless you set it). A run seed other
than 1 is folded into the seed of every test and into the random initial
state of the model, and ``run.py`` prints one result line per seed and
module. A seed that fails can be kept in ``make test`` as a ``TOP_TESTS``
entry of the form ``test_drain:4:7`` (module, ports, seed).

The seeds 2 to 11 were run once with the default windows of ``make test``,
split over three ``run.py`` processes to share the machine. Every test
passed. The table gives the passed tests of each module.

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
