"""Top-level tests of the qualify window at the data switch, reduced size."""

import pytest

from test_top import run_top


@pytest.mark.parametrize("case", ["switch_window", "retrain_before_switch",
                                  "retrain_inside_switch"])
def test_switch_window(case):
    run_top("top_switch_window", "lor_reduced.f", "top_reduced", testcase=case)
