"""Top-level tests of window accesses around the first strobe."""

from test_top import run_top


def test_first_strobe_soft():
    run_top("top_first_strobe", "lor_reduced.f", "top_reduced", testcase="first_strobe_soft")


def test_first_strobe_hard():
    run_top("top_first_strobe", "lor_reduced.f", "top_reduced", testcase="first_strobe_hard")
