"""Top-level test of the follow write-back dropped at a second move by -1."""

from test_top import run_top


def test_follow_drop():
    run_top("top_follow_drop", "lor_reduced.f", "top_reduced", testcase="follow_drop")
