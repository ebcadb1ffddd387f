"""Top-level tests of the timing loop through quiet and refresh and of the PAIR_MAP copy."""

import pytest

from test_top import run_top


@pytest.mark.parametrize("case", ["master_quiet", "slave_search", "slave_running"])
def test_loop_quiet(case):
    run_top("top_window_copy", "lor_reduced.f", "top_reduced", testcase=case)


def test_pair_map_copy():
    run_top("top_window_copy", "lor_reduced.f", "top_reduced", testcase="pair_map_copy")
