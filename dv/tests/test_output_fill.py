"""Depth changes before a pair has filled its deskew FIFO, reduced size."""

import pytest

from test_top import run_top


@pytest.mark.parametrize("case", ["deep_change", "one_short", "change_back"])
def test_output_fill(case):
    run_top("top_output_fill", "lor_reduced.f", "top_reduced", testcase=case)
