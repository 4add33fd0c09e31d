"""Tests that need a feature the RTL does not have yet, with the reason."""

EXPECTED_FAILURES = {
    "test_uniform_four_classes": "the test waits for row commits to apply without a row drain, and a row commit applies only at the end of a drain",
    "test_repartition_drain": "the row drain and repartition are not in the RTL yet",
    "test_repartition_load": "the row drain and repartition are not in the RTL yet",
    "test_drain_discard_load": "the row drain is not in the RTL yet",
    "test_drain_idle": "the row drain is not in the RTL yet",
    "test_drain_go_twice": "the row drain is not in the RTL yet",
    "test_resume_without_drain": "the row drain is not in the RTL yet",
    "test_commit_pending_busy": "the row drain is not in the RTL yet",
    "test_commit_errors": "the row drain is not in the RTL yet",
    "test_recover_protocol": "the row drain is not in the RTL yet",
    "test_recover_credit_violation": "the row drain is not in the RTL yet and CREDIT_VIOL reads zero",
    "test_epoch_back_to_back": "the row drain is not in the RTL yet",
    "test_drain_link_reset": "the row drain is not in the RTL yet",
    "test_commit_error_regions": "a class below 10 words or an unused class with a nonzero size is not refused",
    "test_both_resets": "with both resets asserted the egress port sends no filler word for its open packet",
    "test_hol_timeout": "heads of a held output are not discarded on the head-of-line timeout",
}
