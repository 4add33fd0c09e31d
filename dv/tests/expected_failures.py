"""Tests that need a feature the RTL does not have yet, with the reason."""

EXPECTED_FAILURES = {
    "test_uniform_four_classes": "classes beyond one are not in the RTL yet",
}
