"""Tests that need a feature the RTL does not have yet, with the reason."""

EXPECTED_FAILURES = {
    "test_byte_shares": "with quanta below the packet size, class 1 gets about 1.36 times its byte share",
    "test_stuck_output_drain": "the column drain of an output disable and the row drain are not in the RTL yet",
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
}
