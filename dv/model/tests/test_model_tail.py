"""Echo head and tail taps against the LMS theory on a single-tap echo."""

import numpy as np
import pytest

from lormodel import RefModel
from lormodel.lms import GUARD
from model_drive import short_config

HEAD_TAPS = 8
# Tail stated LSB is 2^2 EST per TX LSB
TAIL_SHIFT = 2
EST_PER_ADC = 1 << 15
WORD = 256
WINDOWS = 8000
# One tap per pair: (pair, tap, echo gain in ADC LSB per TX LSB)
ECHOES = ((0, 6, 0.5), (1, 16, 0.1), (2, 31, -0.2), (3, 0, 0.25))
# Tap j meets the word two symbols older than j at the nominal line offset
AHEAD = 2


def stated_target(tap, gain):
    """True tap in stated LSBs, from the rounded ADC word the stimulus sends."""
    est = round(gain * WORD) / WORD * EST_PER_ADC
    return est if tap < HEAD_TAPS else est / (1 << TAIL_SHIFT)


def step_fraction(tap, mu, gain_register):
    """Share of the remaining tap error removed by one update.

    The error reaches the engine in soft units (8 per ADC LSB at unity gain)
    scaled by the digital gain, and the step is normalized by the gain
    exponent, so the fraction is 8 (g / 256) t^2 LSB / 2^(8 + mu + x) with
    the stated tap LSB in ADC LSB per TX LSB and 8 guard bits.
    """
    exponent = gain_register.bit_length() - 1 - 8
    lsb = 1.0 / EST_PER_ADC * (1 if tap < HEAD_TAPS else 1 << TAIL_SHIFT)
    return 8 * gain_register / 256 * WORD ** 2 * lsb / 2 ** GUARD / 2 ** (mu + exponent)


def dead_zone(tap, gain_register):
    """Largest tap error whose residual rounds to a zero error, in stated LSBs.

    The error LSB is one soft unit, 256 / (8 g) ADC LSB at gain g.
    """
    error_lsb = 256 / (8 * gain_register)
    lsb = 1.0 / EST_PER_ADC * (1 if tap < HEAD_TAPS else 1 << TAIL_SHIFT)
    return error_lsb / 2 / WORD / lsb


def tap_value(model, pair, tap):
    registers = model.coefficients()
    if tap < HEAD_TAPS:
        return int(registers["ec_head"][pair, tap]) >> GUARD
    return int(registers["ec_tail"][pair, tap - HEAD_TAPS]) >> GUARD


# Tail MU_ACQ two above the head gives both banks the same step per EST
@pytest.mark.parametrize("head_mu", [3, 4])
def test_head_and_tail_follow_the_lms_theory(head_mu):
    tail_mu = head_mu + TAIL_SHIFT
    cfg = short_config(agc=2, echo=100000, **{"0x30": 0x0200_0D00 | head_mu,
                                              "0x34": 0x0200_0F00 | tail_mu})
    gain_register = cfg.settings().gain_init
    model = RefModel(cfg, reduced=True)
    rng = np.random.default_rng(5)
    words = rng.choice([-WORD, WORD], size=(WINDOWS, 4))
    delay = {pair: tap + AHEAD for pair, tap, _ in ECHOES}
    scale = {pair: gain for pair, _, gain in ECHOES}

    trace = {pair: [] for pair in delay}
    first_update = None
    for T in range(WINDOWS):
        adc = [int(round(scale[p] * words[T - delay[p], p])) if T >= delay[p] else 0
               for p in range(4)]
        out = model.step(adc, [int(word) for word in words[T]])
        if first_update is None and out.debug["qualify"].any():
            first_update = T
        if T % 250 == 249:
            for pair, tap, _ in ECHOES:
                trace[pair].append((T + 1, tap_value(model, pair, tap)))

    assert first_update is not None
    for pair, tap, gain in ECHOES:
        target = stated_target(tap, gain)
        mu = head_mu if tap < HEAD_TAPS else tail_mu
        fraction = step_fraction(tap, mu, gain_register)
        slack = dead_zone(tap, gain_register) + 1
        for window, value in trace[pair]:
            assert abs(value) <= abs(target) + slack, (pair, tap, window, value)
            if window < 1000:
                continue
            updates = (window - first_update) / 4
            expected = target * (1 - (1 - fraction) ** updates)
            assert abs(value - expected) <= 0.04 * abs(target) + slack, \
                (pair, tap, window, value, expected)
        assert abs(trace[pair][-1][1] - target) <= slack, (pair, tap, trace[pair][-1], target)

    # Every other tap stays near zero
    registers = model.coefficients()
    head = registers["ec_head"] >> GUARD
    tail = registers["ec_tail"] >> GUARD
    for pair, tap, _ in ECHOES:
        others_head = np.delete(head[pair], tap) if tap < HEAD_TAPS else head[pair]
        others_tail = np.delete(tail[pair], tap - HEAD_TAPS) if tap >= HEAD_TAPS else tail[pair]
        assert np.abs(others_head).max() <= 16
        assert np.abs(others_tail).max() <= 4
