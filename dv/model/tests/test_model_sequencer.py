import numpy as np
import pytest

from model_drive import Run, freeze_all, short_config
from lormodel import Config, RefModel
from lorfloat import FloatModel

ZERO = [0] * 4


def run_states(cfg, count, lpi=None, data_start=None):
    run = Run(cfg)
    run.run([ZERO] * count, [ZERO] * count, lpi, data_start)
    return run


def test_timed_phases():
    cfg = short_config(agc=3, echo=0, ffe=2, nxt=1, dfe=4)
    run = run_states(cfg, 20)
    states = [o.seq_state for o in run.out]
    assert states[:14] == [0, 1, 1, 1, 2, 3, 3, 4, 5, 5, 5, 5, 6, 6]
    assert all(s == 6 for s in states[12:])
    modes = [o.tx_mode for o in run.out]
    assert modes[:14] == [0] + [1] * 13


def test_start_is_seen_with_window_config():
    cfg = short_config(start=False)
    model = RefModel(cfg)
    states = []
    for T in range(6):
        if T == 2:
            cfg.write(0x04, 1)
        states.append(model.step(ZERO, ZERO).seq_state)
    # START applied before step 2 is in the copy of window 2, so AGC from window 3
    assert states == [0, 0, 0, 1, 2, 3]


def test_export_data_quiet_refresh():
    cfg = short_config(**{"0x28": 3})
    count = 40
    data_start = [0] * count
    lpi = [0] * count
    data_start[2] = 1   # still in AGC, ignored
    data_start[9] = 1
    for T in range(15, 18):
        lpi[T] = 1
    lpi[5] = 1          # before data, ignored
    run = run_states(cfg, count, lpi, data_start)
    states = [o.seq_state for o in run.out]
    assert states[:7] == [0, 1, 2, 3, 4, 5, 6]
    assert states[7:11] == [6, 6, 6, 7]
    assert states[15:24] == [7, 8, 8, 8, 9, 9, 9, 7, 7]
    assert [o.tx_mode for o in run.out][9:12] == [1, 2, 2]
    assert run.model.switch_index == [9 + 20] * 4


def test_status_register_and_irq():
    cfg = short_config()
    cfg.write(0x10, 0x3)
    # Gears off
    cfg.write(0x114, 0)
    model = RefModel(cfg)
    irq = []
    for T in range(10):
        out = model.step(ZERO, ZERO, data_start=int(T == 7))
        irq.append(out.irq)
        # Slave role with TED_GEAR.STEP 0, so FREQ_LOCKED follows the release, which the
        # first FFE window (3) gives with the MSE at 0 under 2^TED_HOLD.LEVEL
        if T in (3, 4):
            assert cfg.read(0x08) >> 10 & 1 == (T == 4), T
        if T == 6:
            # The alignment is final from the window after the first DFE window
            assert cfg.read(0x08) == 6 | 1 << 4 | 1 << 5 | 1 << 10 | 1 << 11
            # export entered, and the state changed
            assert cfg.read(0x0C) == 1 | 8
            cfg.write(0x0C, 1 | 8)
    assert cfg.read(0x08) == 7 | 1 << 5 | 1 << 6 | 1 << 10 | 1 << 11
    assert cfg.read(0x0C) == 2 | 8
    assert irq[:6] == [0] * 6 and irq[6] == 1 and irq[7] == 0 and irq[8] == 1


def test_soft_reset_keeps_registers():
    cfg = short_config()
    model = RefModel(cfg)
    for _ in range(5):
        model.step(ZERO, ZERO)
    assert model.state == 5
    model.reset()
    assert model.state == 0 and model.window == 0
    assert cfg.read(0x14) == 1
    assert model.step(ZERO, ZERO).seq_state == 0


def test_group_enables_follow_state():
    groups = {"0x30": 0x0200_0D0A, "0x34": 0x0200_110E, "0x38": 0x0400_0F0C,
              "0x3C": 0x0300_0A07, "0x40": 0x0500_0200}
    cfg = short_config(echo=2, ffe=2, nxt=2, dfe=2, **groups)
    model = RefModel(cfg)
    seen = []
    for _ in range(14):
        state = model.state
        enabled = [model._group(cfg.settings(), g)[0] for g in range(5)]
        shifts = [model._group(cfg.settings(), g)[1] for g in range(5)]
        seen.append((state, enabled, shifts))
        model.step(ZERO, ZERO)
    table = {state: (enabled, shifts) for state, enabled, shifts in seen}
    assert table[1][0] == [False] * 5
    assert table[2] == ([True, True, False, False, False], [10, 14, 15, 10, 2])
    assert table[3][0] == [True, True, False, True, False]
    assert table[3][1][:4] == [13, 17, 15, 7]
    assert table[4][0] == [True, True, True, True, False]
    assert table[5] == ([True] * 5, [13, 17, 15, 10, 0])
    assert table[6][0] == [True, True, True, True, False]
    freeze_all(cfg)
    assert [model._group(cfg.settings(), g)[0] for g in range(5)] == [False] * 5


@pytest.mark.parametrize("agc", [1, 19, 25])
def test_float_model_holds_the_agc_state_after_a_restart(agc):
    # MSE_SHIFT 0 and a DFE phase of S = 4 windows, so the export check fails on
    # random words. The start waits for the first error.
    writes = {"0x58": 0, "0xD8": 1}
    rng = np.random.default_rng(3)
    adc = rng.integers(-300, 300, (140, 4)).tolist()
    sequences = []
    for model_class in (RefModel, FloatModel):
        cfg = short_config(agc=agc, dfe=4, start=False, **writes)
        model = model_class(cfg, reduced=True)
        states = []
        for T, words in enumerate(adc):
            if T == 12:
                cfg.write(0x04, 1)
            out = model.step(words, ZERO)
            states.append(out.seq_state if model_class is RefModel else out["seq_state"])
        sequences.append(states)

    # START is held from window 12, the first AGC state keeps its plain duration and
    # every one after a restart lasts max(DURATION_AGC, 19) windows
    expected = [0] * 13
    length = agc
    while len(expected) < len(adc):
        expected += [1] * length + [2, 3, 4] + [5] * 4
        length = max(agc, 19)
    assert sequences[0] == expected[:len(adc)]
    assert sequences[1] == expected[:len(adc)]
