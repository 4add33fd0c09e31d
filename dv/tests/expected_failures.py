"""Tests that need a feature the RTL does not have yet, with the reason."""

EXPECTED_FAILURES = {
    "test_link_reset_short_pulse": "a link reset released before its synchronized copy arrives "
                                   "leaves tready high in the next link cycle, and a gang packet "
                                   "whose words move then is lost (pulse below the minimum "
                                   "reset width)",
    "test_short_reset_lane_ahead": "a link reset of 2 link cycles that lands after one gang "
                                   "lane ahead of the others took its word of a one-beat packet "
                                   "loses the gang's next packet (pulse below the minimum reset "
                                   "width)",
    "test_short_reset_resend": "a gang packet with a lane event sent again whole after a link "
                               "reset of 2 link cycles leaves the gang lanes out of step (pulse "
                               "below the minimum reset width)",
}
