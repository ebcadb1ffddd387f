import numpy as np

from model_drive import Run, freeze_all, short_config

TAPS = 24


def _retrain_run(seed):
    # Data from window 9 (switch index 28), the alarm fires in window 70 and
    # retrains to FFE, so index 63 is the first one sliced in training again
    cfg = short_config(**{"0x58": 1, "0x4C": 256, "0xDC": 1 << 31 | 3 << 16 | 55, "0xE0": 0})
    freeze_all(cfg)
    run = Run(cfg)
    rng = np.random.default_rng(seed)
    dfe = rng.integers(-(1 << 12), 1 << 12, (4, TAPS))
    run.model.set_coefficients(dfe=dfe)
    count = 90
    adc = rng.integers(-100, 100, (count, 4)).tolist()
    data_start = [int(T == 8) for T in range(count)]
    run.run(adc, [[0] * 4] * count, data_start=data_start)
    return run, dfe >> 8


def test_history_holds_through_data_mode():
    run, taps = _retrain_run(seed=5)
    states = run.loops["state"]
    assert states[70] == 7 and states[71] == 3
    s = run.stream("s", 8)
    soft = run.stream("soft", 9)
    mode = run.stream("mode", 9)
    switch, resume = 28, 63
    assert mode[switch - 1].tolist() == [1] * 4 and mode[switch].tolist() == [2] * 4
    assert mode[resume - 1].tolist() == [2] * 4 and mode[resume].tolist() == [1] * 4

    # Training decisions from our own slicer loop. The FFE state starts in window 3,
    # so training starts at index -5 on s = 0, with a history of +1 before it.
    decisions = {n: np.ones(4, dtype=np.int64) for n in range(-5 - TAPS, -5)}
    for n in range(-5, switch):
        past = np.array([decisions[n - k] for k in range(1, TAPS + 1)]).T
        # Taps in quarter soft units
        feedback = (np.einsum("ij,ij->i", taps, past) + 2) >> 2
        decisions[n] = np.where((s[n] if n >= 0 else 0) - feedback >= 0, 1, -1)

    held = np.array([decisions[switch - k] for k in range(1, TAPS + 1)]).T
    # A history that kept shifting in the newest decision through data mode
    shifted = np.repeat(decisions[switch - 1][:, None], TAPS, axis=1)
    feedback_held = (np.einsum("ij,ij->i", taps, held) + 2) >> 2
    feedback_shifted = (np.einsum("ij,ij->i", taps, shifted) + 2) >> 2
    assert np.all(feedback_held != feedback_shifted)
    expected = np.clip(s[resume] - feedback_held, -8192, 8191)
    assert soft[resume].tolist() == expected.tolist()
