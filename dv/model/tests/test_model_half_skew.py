"""A pair half a symbol behind the reference pair on 1 m must move to its better alignment."""

import numpy as np
import pytest
from scipy.optimize import lsq_linear

from lorchan import Channel
from lorchan import channel as chan
from lormodel import Config, RefModel
from lormodel import config as reg
from lormodel.slots import FFE_MAIN

PAIRS = 4
REF_PAIR = 0
HALF_PAIR = 1
PAIR_DELAY = (0.0, 0.5, 0.0, 0.0)
FFE_TAPS = 16
DFE_TAPS = 24
AFE_LATENCY = 4
EXPORT, DATA = 6, 7
DATA_MODE = 2
# Errors of the first indices after the switch are not qualified
SWITCH_WINDOW = 24
DATA_WINDOWS = 1_500
SCORED = 1_200
MIN_CORRECT = 0.99
# Data-mode symbols are uniform over [-1024, 1024) soft units
SYMBOL_POWER = 1024.0 ** 2 / 3
# Stated FFE taps are 14 bits with 4096 for 1.0
FFE_RANGE = 2.0

# Start-up without the frequency acquisition and gears, with an FFE phase long
# enough for the pair to train under the reset MSE level of the check, move and
# train again on its new alignment
DURATIONS = {reg.DURATION_AGC: 2_048, reg.DURATION_ECHO: 20_000, reg.DURATION_FFE: 60_000,
             reg.DURATION_NEXT: 2_000, reg.DURATION_DFE: 8_000}
WRITES = {**DURATIONS, reg.TED_FREQ: 0, reg.TED_GEAR: 0}
ALIGN_ENABLE = 1


def start_up(writes):
    cfg = Config()
    for addr, value in writes.items():
        cfg.write(addr, value)
    cfg.write(reg.CTRL, cfg.read(reg.CTRL) | 1)
    model = RefModel(cfg, reduced=True)
    channel = Channel(length_m=1, seed=1, reduced=True, pair_delay=PAIR_DELAY)
    limit = sum(DURATIONS.values()) + 1_000 + DATA_WINDOWS

    codes = {}
    tx_mode = 0
    announce = None
    entered = {}
    mode = np.zeros((PAIRS, limit), dtype=np.int64)
    decision = np.zeros((PAIRS, limit), dtype=np.int64)
    for T in range(limit):
        tx = channel.our_tx(T, tx_mode)
        pga, phase = codes.pop(T, ([32] * PAIRS, 0))
        out = model.step(channel.adc(T, pga, phase), tx, data_start=int(T == announce))
        entered.setdefault(out.seq_state, T)
        codes[T + AFE_LATENCY] = (out.pga, out.phase_code)
        tx_mode = out.tx_mode
        if T >= 9:
            mode[:, T - 9] = out.debug["mode"]
            decision[:, T - 9] = out.debug["dec"]
        # The PCS answers export with the partner's data announcement
        if out.seq_state == EXPORT and announce is None:
            depth = [skew + 1 - align for skew, align in zip(cfg.settings().skew,
                                                             model.aligner.align)]
            announce = channel.partner.announce(model.export_dfe(), depth, main_tap=FFE_MAIN)
        if DATA in entered and T >= entered[DATA] + DATA_WINDOWS:
            break
    return model, channel, entered, mode[:, :T - 9], decision[:, :T - 9]


def pulse(channel, pair, word):
    """Far-end pulse of one pair at the sampling phase of ADC word `word`, one
    sample per symbol of age, in ADC input units per soft unit."""
    position = np.array([channel._partner_position(word, channel.theta[word], pair)])
    rows = channel._far_rows(position, pair)[1][0]
    return rows / chan.SOFT_FULL_SCALE


def alignment_snr(response, cursor, noise_power):
    """Slicer SNR in dB with the decided symbol's sample `cursor` on the main tap.

    The FFE has its main tap at 1.0 and every other tap within the stated range,
    an ideal DFE removes the next DFE_TAPS postcursors, and the gain ahead of the
    FFE is free. Without the range a 16-tap FFE would move its cursor to another
    tap and both alignments would look alike.
    """
    # Tap k meets the decided symbol at age cursor + M - k and symbol j older at j more
    older = np.arange(-FFE_TAPS - 8, response.size)
    ages = cursor + FFE_MAIN - np.arange(FFE_TAPS)[:, None] + older[None, :]
    samples = np.where((ages >= 0) & (ages < response.size),
                       response[np.clip(ages, 0, response.size - 1)], 0.0)
    keep = (older <= 0) | (older > DFE_TAPS)
    rows = np.vstack([np.sqrt(SYMBOL_POWER) * samples[:, keep].T,
                      np.sqrt(noise_power) * np.eye(FFE_TAPS)])
    target = np.concatenate([np.sqrt(SYMBOL_POWER) * (older[keep] == 0),
                             np.zeros(FFE_TAPS)])
    free = np.arange(FFE_TAPS) != FFE_MAIN

    # With the gain g the taps are g f, f_M = 1 and |f_k| < FFE_RANGE
    best = np.inf
    for gain in np.geomspace(0.1, 10.0, 97) / np.abs(response).max():
        rest = target - rows[:, FFE_MAIN] * gain
        fit = lsq_linear(rows[:, free], rest, bounds=(-FFE_RANGE * gain, FFE_RANGE * gain))
        best = min(best, 2 * fit.cost)
    return 10 * np.log10(SYMBOL_POWER / best)


def better_alignment(channel, pair, word):
    """Shift of the cursor from the largest pulse sample, -1, 0 or +1, with the
    higher bound, and the margin in dB over the next best."""
    response = pulse(channel, pair, word)
    peak = int(np.argmax(np.abs(response)))
    noise_power = 10 ** (channel.noise_db / 10)
    bounds = {shift: alignment_snr(response, peak + shift, noise_power) for shift in (-1, 0, 1)}
    ranked = sorted(bounds, key=bounds.get, reverse=True)
    return ranked[0], bounds[ranked[0]] - bounds[ranked[1]], bounds


@pytest.fixture(scope="module")
def link():
    align_ctrl = Config().read(reg.ALIGN_CTRL) | ALIGN_ENABLE
    return start_up({**WRITES, reg.ALIGN_CTRL: align_ctrl})


def test_half_skewed_pair_takes_its_better_alignment(link):
    model, channel, entered, mode, decision = link
    assert DATA in entered, f"no data mode, states entered {entered}"

    scored = {}
    for pair in range(PAIRS):
        index = np.flatnonzero(mode[pair] == DATA_MODE)
        scored[pair] = index[index >= index.min(initial=0) + SWITCH_WINDOW][-SCORED:]
        assert scored[pair].size == SCORED, f"pair {pair}: {scored[pair].size} data indices"

    # Alignment the bound calls better, at the phase the reference pair settled on
    word = int(scored[REF_PAIR][-1]) - FFE_MAIN
    best = {}
    for pair in range(PAIRS):
        if pair == REF_PAIR:
            best[pair] = 0
            continue
        best[pair], margin, bounds = better_alignment(channel, pair, word)
        if pair == HALF_PAIR:
            assert best[pair] != 0 and margin > 6.0, bounds
    assert list(model.aligner.align) == [best[pair] for pair in range(PAIRS)], \
        (model.aligner.decisions, best)

    # Index n of a pair decides the symbol whose better sample falls in word n - M
    for pair in range(PAIRS):
        index = scored[pair]
        symbols = [channel.cursor_symbol(n - FFE_MAIN, pair) - best[pair] for n in index]
        right = np.mean(decision[pair, index] == channel.partner.levels[pair, symbols])
        assert right >= MIN_CORRECT, f"pair {pair}: {right:.4f} of the data symbols right"
