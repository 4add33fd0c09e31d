"""Tests that need a feature the RTL does not have yet, with the reason."""

EXPECTED_FAILURES = {
    "test_link_reset_short_pulse": "a link reset released before its synchronized copy arrives "
                                   "leaves tready high in the next link cycle, and a gang packet "
                                   "whose words move then is lost (pulse below the minimum "
                                   "reset width)",
}
