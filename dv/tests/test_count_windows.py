"""Top-level tests of the gain load before window 0 and the counter windows."""

import pytest

from test_top import run_top

MODEL_GAIN = ("the design holds the old GAIN_INIT in window 0, but the model loads the gain "
              "of window 0 from the copy held in window 0, so the scoreboard fails the read")


@pytest.mark.parametrize("case", ["clip_count", "impulse_count", "restart_count",
                                  "retrain_count"])
def test_count_windows(case):
    run_top("top_count_windows", "lor_reduced.f", "top_reduced", testcase=case)


@pytest.mark.parametrize("case", [
    pytest.param("gain_after_hard_reset", marks=pytest.mark.xfail(strict=True,
                                                                  reason=MODEL_GAIN)),
    "gain_after_soft_reset",
    pytest.param("gain_written_in_soft_reset", marks=pytest.mark.xfail(
        strict=True, reason="the design holds a GAIN_INIT written in soft reset in window 0, "
        "not the copy loaded before the soft reset, and the model agrees")),
    pytest.param("gain_written_behind_release", marks=pytest.mark.xfail(strict=True,
                                                                        reason=MODEL_GAIN)),
])
def test_gain_before_window_0(case):
    run_top("top_count_windows", "lor_reduced.f", "top_reduced", testcase=case)
