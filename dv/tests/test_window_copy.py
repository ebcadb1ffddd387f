"""Top-level tests of the timing loop through quiet and refresh and of the PAIR_MAP copy."""

import pytest

from test_top import run_top


@pytest.mark.parametrize("case", ["master_quiet", "slave_search", "slave_running"])
def test_loop_quiet(case):
    run_top("top_window_copy", "lor_reduced.f", "top_reduced", testcase=case)


@pytest.mark.parametrize("case", ["pair_map_copy", "pair_map_at_release"])
def test_pair_map_copy(case):
    run_top("top_window_copy", "lor_reduced.f", "top_reduced", testcase=case)
