"""Tests that need a feature the RTL does not have yet, with the reason."""

EXPECTED_FAILURES = {
    "test_uniform_four_classes": "the test waits for row commits to apply without a row drain, and a row commit applies only at the end of a drain",
}
