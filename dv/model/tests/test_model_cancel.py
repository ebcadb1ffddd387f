import numpy as np
import pytest

from model_drive import Run, random_words, short_config

AGGRESSORS = [[1, 2, 3], [0, 2, 3], [0, 1, 3], [0, 1, 2]]


def sat(v, w):
    return np.clip(v, -(1 << (w - 1)), (1 << (w - 1)) - 1)


def random_registers(rng, reduced):
    head, tail, nxt = (8, 24, 12) if reduced else (32, 192, 48)
    ec_head = rng.integers(-(1 << 25), 1 << 25, (4, head))
    ec_tail = rng.integers(-(1 << 19), 1 << 19, (4, tail))
    nx = rng.integers(-(1 << 21), 1 << 21, (12, nxt))
    # pair 0 small enough never to saturate
    ec_head[0] >>= 12
    ec_tail[0] >>= 12
    return ec_head, ec_tail, nx


# Tap j meets t(n - 2 - j) at the nominal line offset
AHEAD = 2


def delayed(values):
    return np.concatenate((np.zeros(AHEAD, dtype=values.dtype), values[:-AHEAD]))


# The reduced run is long enough to cross a move of the delay line buffers
@pytest.mark.parametrize("reduced,count", [(False, 700), (True, 8600)])
def test_estimates_are_exact_convolutions(reduced, count):
    rng = np.random.default_rng(11)
    cfg = short_config(start=False)
    run = Run(cfg, reduced=reduced)
    ec_head, ec_tail, nx = random_registers(rng, reduced)
    run.model.set_coefficients(ec_head=ec_head, ec_tail=ec_tail, next=nx)
    adc, tx = random_words(rng, count)
    run.run(adc, tx)
    tx = np.array(tx)

    ec_model = run.stream("ec", 4)
    for p in range(4):
        h = np.concatenate((ec_head[p] // 256, (ec_tail[p] // 256) * 4))
        expected = sat(delayed(np.convolve(tx[:, p], h)[:count - 4]), 27)
        assert np.array_equal(ec_model[:, p], expected)
    nx_model = run.stream("nx", 4)
    for p in range(4):
        for i, a in enumerate(AGGRESSORS[p]):
            c = 3 * p + i
            expected = sat(delayed(4 * np.convolve(tx[:, a], nx[c] // 256)[:count - 4]), 27)
            assert np.array_equal(nx_model[:, c], expected)
    # both the saturated and the exact range were exercised
    assert np.abs(ec_model[:, 0]).max() < (1 << 26) - 1
    assert (np.abs(ec_model) >= (1 << 26) - 1).any()


def test_estimate_latency_is_four_windows_behind_the_look_ahead():
    cfg = short_config(start=False)
    run = Run(cfg)
    head = np.zeros((4, 32), dtype=np.int64)
    head[1, 0] = 3 << 8
    run.model.set_coefficients(ec_head=head)
    tx = [[0] * 4 for _ in range(20)]
    tx[5][1] = 100
    run.run([[0] * 4] * 20, tx)
    ec = np.array(run.streams["ec"])
    # t(5) meets tap 0 in the estimate of word 7, held in window 11
    assert ec[11, 1] == 300
    assert np.count_nonzero(ec) == 1
