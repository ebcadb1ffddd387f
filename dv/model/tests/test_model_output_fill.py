import numpy as np
import pytest

from model_drive import Run, short_config

SKEW = 0x60
WINDOWS = 60
# Index n is written into the FIFOs at the edge that ends window n + 9
FIRST_WRITE = 9


def skew_word(skew):
    return sum(d << 4 * p for p, d in enumerate(skew))


def idle_run(writes, seed=5):
    """Idle model with SKEW written in the windows given, {window: skew per pair}."""
    cfg = short_config(start=False)
    cfg.write(SKEW, skew_word(writes.get(0, (0, 0, 0, 0))))
    run = Run(cfg)
    rng = np.random.default_rng(seed)
    adc = rng.integers(-300, 300, (WINDOWS, 4)).tolist()
    held = []
    for T in range(WINDOWS):
        if T in writes:
            cfg.write(SKEW, skew_word(writes[T]))
        held.append(cfg.settings().skew)
        run.step(adc[T], [0] * 4)
    return run, held


def expected_outputs(run, held):
    """Valid flag and per-pair index of every window, from the Output side rules.

    The output held in window T uses the depths held in window T - 1. A read
    needs every FIFO to hold D_p + 1 entries, and every FIFO holds all entries
    written before that edge. While reading, pair p carries index T - 12 - d_p,
    and without a read every lane keeps the symbol read last.
    """
    soft = np.array(run.streams["soft"])
    dec = np.array(run.streams["dec"])
    valid, lanes = [], []
    last = ([0] * 4, [0] * 4)
    for T in range(WINDOWS):
        if T == 0:
            valid.append(False)
            lanes.append(last)
            continue
        depth = [d + 1 for d in held[T - 1]]
        entries = max(0, T - 1 - FIRST_WRITE)
        reading = entries >= max(depth) + 1
        if reading:
            index = [T - 12 + 1 - depth[p] for p in range(4)]
            last = ([int(soft[n + 9, p]) for p, n in enumerate(index)],
                    [int(dec[n + 9, p]) for p, n in enumerate(index)])
        valid.append(reading)
        lanes.append(last)
    return valid, lanes


# Depth changes after the first read at window 12, with unskewed pairs reading
# from there. A pair holds T - 9 entries at the edge that ends window T.
CASES = {
    # Pair 1 to depth 13 in window 14, filled at the edge ending window 23
    "deep_change": ({14: (0, 12, 0, 0)}, 15, 24),
    # Depth 5 with 5 entries, short by one for a single window
    "one_short": ({14: (0, 4, 0, 0)}, 15, 16),
    # Depth 4 with exactly 5 entries realigns at once
    "exactly_filled": ({14: (0, 3, 0, 0)}, None, None),
    # Back to depth 1 while aligning ends the aligning state at once
    "change_back": ({14: (0, 12, 0, 0), 17: (0, 0, 0, 0)}, 15, 18),
    # Two pairs in two windows, the second one while already aligning
    "two_pairs": ({13: (0, 0, 6, 0), 16: (9, 0, 6, 0)}, 14, 21),
}


@pytest.mark.parametrize("case", CASES)
def test_unfilled_depth_change_returns_to_aligning(case):
    writes, first_gap, resume = CASES[case]
    run, held = idle_run(writes)
    valid, lanes = expected_outputs(run, held)

    # The windows without a read, straight from the case
    gap = set(range(first_gap, resume)) if first_gap is not None else set()
    for T, out in enumerate(run.out):
        assert out.rx_valid == (T >= 12 and T not in gap), (case, T)
        assert out.rx_valid == valid[T], (case, T)
        assert (out.rx_soft, out.rx_dec) == lanes[T], (case, T)
        assert out.rx_erasure == [0] * 4
        assert not out.rx_second_valid, (case, T)

    # Every lane keeps the symbol of the last read through the gap
    if gap:
        before = run.out[first_gap - 1]
        for T in sorted(gap):
            assert run.out[T].rx_soft == before.rx_soft, (case, T)


def test_change_before_first_read():
    # Pair 2 at depth 13 from reset, back to 1 in window 13 with 3 entries held
    run, held = idle_run({0: (0, 0, 12, 0), 13: (0, 0, 0, 0)})
    valid, lanes = expected_outputs(run, held)
    assert [T for T in range(WINDOWS) if run.out[T].rx_valid][0] == 14
    for T, out in enumerate(run.out):
        assert out.rx_valid == valid[T], T
        assert (out.rx_soft, out.rx_dec) == lanes[T], T


def test_filled_change_keeps_reading():
    # Once every FIFO has taken 14 entries, no SKEW change stops the reads
    run, held = idle_run({30: (12, 0, 7, 3), 36: (0, 12, 0, 12), 41: (5, 5, 5, 5)})
    valid, lanes = expected_outputs(run, held)
    for T, out in enumerate(run.out):
        assert out.rx_valid == (T >= 12), T
        assert out.rx_valid == valid[T], T
        assert (out.rx_soft, out.rx_dec) == lanes[T], T
