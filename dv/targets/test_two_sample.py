"""Long two-sample case on the bit-exact model, with and without the retry."""

import pytest

import two_sample
from lormodel import align as align_rules

# With the retry off, pair 3 of seed 4 returns in the FFE state and pair 0 in the NEXT
# state, and pairs 0 and 1 of seed 8 both return in the FFE state. About 20 s a run.
SEEDS = (4, 8)


def returned_pairs(result):
    return sorted({pair for _, pair, *_ in result["returns"]})


def lane_errors(result):
    return [row["symbol_errors"][3] for row in result["pairs"]]


@pytest.fixture
def retry(request):
    saved = align_rules.RETRY_RULE
    align_rules.RETRY_RULE = request.param
    try:
        yield request.param
    finally:
        align_rules.RETRY_RULE = saved


@pytest.mark.parametrize("retry", [True], indirect=True)
@pytest.mark.parametrize("seed", SEEDS)
def test_retried_pairs_decide_every_data_symbol(seed, retry):
    result = two_sample.run_seed(seed, steps="long")
    report = two_sample.describe(result)

    assert returned_pairs(result), f"no return before the retry\n{report}"
    assert result["data"] is not None, f"no data mode\n{report}"
    for pair, row in enumerate(result["pairs"]):
        rate, offset, counted, errors = row["symbol_errors"]
        assert counted >= two_sample.DATA_WINDOWS // 2, report
        if pair != result["ref"]:
            assert result["align"][pair] == -1, f"pair {pair} not on -1\n{report}"
        assert two_sample.error_free(rate, offset, result["align"][pair]), (
            f"pair {pair}: {errors} of {counted} data symbols wrong\n{report}")
    assert result["pass"], report


@pytest.mark.parametrize("retry", [False], indirect=True)
@pytest.mark.parametrize("seed", SEEDS)
def test_returned_pairs_stay_on_zero_without_the_retry(seed, retry):
    result = two_sample.run_seed(seed, steps="long")
    report = two_sample.describe(result)

    returned = returned_pairs(result)
    assert returned, f"no return\n{report}"
    for pair in returned:
        assert result["align"][pair] == 0, f"returned pair {pair} not on 0\n{report}"
    assert sum(lane_errors(result)) > 0, f"no data symbol error without the retry\n{report}"
    assert not result["pass"], report
