"""Double-precision yardstick against the bit-exact model and a known echo."""

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from lorfloat import FloatModel  # noqa: E402
from lormodel import Config, RefModel  # noqa: E402
from lormodel import config as regs  # noqa: E402


def _config(**writes):
    cfg = Config()
    for addr, value in writes.items():
        cfg.write(getattr(regs, addr), value)
    cfg.write(regs.CTRL, 1)
    return cfg


def _echo_stimulus(windows, seed=0):
    rng = np.random.default_rng(seed)
    tx = rng.choice([-256, 256], (4, windows))
    # Physical delays 4 to 8 and 42, canceller taps 2 to 6 and 40 behind the look-ahead
    echo = np.zeros(226)
    echo[4:9] = [0.1, 0.4, -0.2, 0.1, 0.05]
    echo[42] = 0.02
    adc = np.array([np.convolve(tx[p], echo)[:windows] for p in range(4)])
    return np.round(adc).astype(np.int64), tx, echo


def test_float_echo_canceller_learns_a_known_echo():
    windows = 24_000
    adc, tx, echo = _echo_stimulus(windows)
    cfg = _config(DURATION_AGC=16, DURATION_ECHO=100_000, MSE_THRESH_BASE=0,
                  GROUP_EC_HEAD=0x02000A05, GROUP_EC_TAIL=0x02000E09)
    model = FloatModel(cfg)
    errors = np.zeros((4, windows))
    for T in range(windows):
        model.step(adc[:, T], tx[:, T])
        errors[:, T] = model.e[T - 9]
    early = errors[:, 2_000:3_000]
    late = errors[:, windows - 1_000:]
    drop_db = 10 * np.log10(np.mean(early ** 2) / np.mean(late ** 2))
    assert drop_db > 15.0
    misfit = np.sum((model.echo - echo[2:]) ** 2, axis=1) / np.sum(echo ** 2)
    assert (misfit < 0.01).all()


def test_float_follows_the_bit_exact_pipeline():
    # Same words into both models through AGC and echo training. Any latency or
    # sign difference would decorrelate the two error streams.
    windows = 2_000
    adc, tx, _ = _echo_stimulus(windows, seed=1)
    writes = dict(DURATION_AGC=300, DURATION_ECHO=100_000, GROUP_EC_HEAD=0x02000A06,
                  GROUP_EC_TAIL=0x02000E0A)
    fixed = RefModel(_config(**writes))
    real = FloatModel(_config(**writes))
    fixed_errors = np.zeros((4, windows))
    for T in range(windows):
        out = fixed.step(adc[:, T].tolist(), tx[:, T].tolist())
        real_out = real.step(adc[:, T], tx[:, T])
        assert out.seq_state == real_out["seq_state"]
        assert list(out.pga) == list(real_out["pga"])
        if T >= 9:
            fixed_errors[:, T - 9] = out.debug["e"]
    index = np.arange(1_100, windows - 10)
    fixed_part = fixed_errors[:, index]
    difference = np.sqrt(np.mean((real.e.gather(index) - fixed_part) ** 2))
    assert np.sqrt(np.mean(fixed_part ** 2)) > 50.0
    assert difference < 0.02 * np.sqrt(np.mean(fixed_part ** 2))
