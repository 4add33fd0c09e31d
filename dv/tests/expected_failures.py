"""Tests that need a feature the RTL does not have yet, with the reason."""

EXPECTED_FAILURES = {
    "test_uniform_four_classes": "the test waits for row commits to apply without a row drain, and a row commit applies only at the end of a drain",
    "test_both_resets": "with both resets asserted the egress port sends no filler word for its open packet",
    "test_hol_timeout": "heads of a held output are not discarded on the head-of-line timeout",
}
