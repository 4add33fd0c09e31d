"""Tests that need a feature the RTL does not have yet, with the reason."""

EXPECTED_FAILURES = {
    "test_uniform_four_classes": "classes beyond one are not in the RTL yet",
    "test_stuck_output_drain": "the column drain of an output disable and the row drain are not in the RTL yet",
    "test_repartition_drain": "the row drain and repartition are not in the RTL yet",
    "test_repartition_load": "the row drain and repartition are not in the RTL yet",
}
