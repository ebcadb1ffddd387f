"""Top-level tests of the timing loop through quiet and refresh."""

import pytest

from test_top import run_top


@pytest.mark.parametrize("case", ["master_quiet", "slave_search", "slave_running"])
def test_loop_quiet(case):
    run_top("top_window_copy", "lor_reduced.f", "top_reduced", testcase=case)
