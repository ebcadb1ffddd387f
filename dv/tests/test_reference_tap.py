"""FFE tap 3 of the reference pair, reduced size."""

from test_top import run_top


def test_reference_tap_pinned_in_idle():
    run_top("top_reference_tap", "lor_reduced.f", "top_reduced", testcase="pinned_in_idle")


def test_reference_tap_released_in_training():
    run_top("top_reference_tap", "lor_reduced.f", "top_reduced", testcase="released_in_training")
