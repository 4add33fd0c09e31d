Memmingen-CICQ verification
===========================

The block is verified by simulation against a transaction-level reference
model, by formal proofs of its invariants at a small size, by coverage of the
RTL and of a list of cover points, and by deliberate test bugs (mutants). The
reference model, the adapter models and the tests are written from
``interface.rst``.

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
``rtl/check/*_cover.sv``. Verilator 5.052 counts these under
``--coverage-user``, and the report reads the counts from the merged data by
name. The two sideband events have no RTL signal, so the lossy sideband tap
of the testbench counts them (``testbench_events.txt`` in the test folder).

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
     - ``test_classes`` at 4 ports, ``test_credit`` at 32 ports

Unless the table says otherwise, the top-level tests named are the 4-port
runs. The scheduler, crosspoint and statistics benches reach some points
with random stimulus, and the top-level tests reach them through the ports.

Formal proofs
-------------

Corner cases and seeds
----------------------
