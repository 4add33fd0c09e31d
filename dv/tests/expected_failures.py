"""Tests that need a feature the RTL does not have yet, with the reason."""

EXPECTED_FAILURES = {}
