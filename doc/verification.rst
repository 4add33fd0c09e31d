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
ports every check reads every port.

Seeds
~~~~~

``make test`` runs each test on its own fixed seed. ``make seeds`` reruns
``test_uniform``, ``test_classes``, ``test_drain`` and ``test_contain`` at 4
ports on the seeds in ``SEEDS`` (2 to 11 unless you set it). A run seed other
than 1 is folded into the seed of every test and into the random initial
state of the model, and ``run.py`` prints one result line per seed and
module. A seed that fails can be kept in ``make test`` as a ``TOP_TESTS``
entry of the form ``test_drain:4:7`` (module, ports, seed).
