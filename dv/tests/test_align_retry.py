"""Top-level test of the retry after a failed move by -1 on the two-sample channel."""

import pytest
from test_top import run_top


# About 16,000 windows. With faster echo and NEXT steps and no retry, pairs 0 and 3 of
# seed 4 return (pair 0 in the NEXT state) and pairs 0 and 1 of seed 8 return in the
# FFE state, and every returned pair ends on ALIGN 0.
@pytest.mark.parametrize("seed", [4, 8])
def test_align_retry(seed):
    run_top("top_align_slide", "lor_reduced.f", "top_reduced", testcase="align_retry",
            env={"LOR_RETRY_SEED": str(seed)})


# About 70,000 windows, so only in the full runs. Seed 4 returns pair 3 in the FFE
# state and pair 0 in the NEXT state, and both retries come late in the DFE state.
@pytest.mark.slow
def test_align_retry_long():
    run_top("top_align_slide", "lor_reduced.f", "top_reduced", testcase="align_retry_long",
            env={"LOR_RETRY_SEED": "4"})
