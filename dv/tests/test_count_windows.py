"""Top-level tests of the gain load before window 0 and the counter windows."""

import pytest

from test_top import run_top


@pytest.mark.parametrize("case", ["clip_count", "impulse_count", "restart_count",
                                  "retrain_count"])
def test_count_windows(case):
    run_top("top_count_windows", "lor_reduced.f", "top_reduced", testcase=case)


@pytest.mark.parametrize("case", ["gain_after_hard_reset", "gain_after_soft_reset",
                                  "gain_written_in_soft_reset", "gain_written_with_release",
                                  "gain_written_behind_release"])
def test_gain_before_window_0(case):
    run_top("top_count_windows", "lor_reduced.f", "top_reduced", testcase=case)
