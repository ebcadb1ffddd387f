"""Top-level tests of the DFE taps and ALIGN held from the first export window on."""

import pytest

from test_top import run_top


@pytest.mark.parametrize("first", ["tap", "align"])
@pytest.mark.parametrize("last", [515, 516])
def test_export_after_return(last, first):
    run_top("top_align_export", "lor_reduced.f", "top_reduced",
            testcase=f"return_{last}_{first}")


@pytest.mark.parametrize("first", ["tap", "align"])
def test_export_after_move(first):
    run_top("top_align_export", "lor_reduced.f", "top_reduced", testcase=f"move_{first}")
