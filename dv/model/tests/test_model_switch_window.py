import numpy as np

from model_drive import Run, random_words, short_config

IDLE, AGC, ECHO, FFE, NEXT, DFE, EXPORT, DATA = range(8)
PAIRS = 4
SWITCH_WINDOW = 24
SLICE_DELAY = 8
ALARM_CTRL = 0xDC
ALARM_THRESH = 0xE0
ENABLE = 1 << 31


def retrain_run(announce, count, dfe=1, holdoff=1):
    """Every phase one window but DFE, and an alarm that retrains into DFE.

    With MSE_SHIFT 0 the alarm is armed from the fourth data window, and
    random words keep every MSE above a threshold of 0.
    """
    cfg = short_config(dfe=dfe, **{"0x58": 0, hex(ALARM_CTRL): ENABLE | DFE << 16 | holdoff,
                                   hex(ALARM_THRESH): 0})
    run = Run(cfg)
    adc, tx = random_words(np.random.default_rng(3), count, adc_range=300)
    run.run(adc, tx, data_start=[int(T == announce) for T in range(count)])
    return run


def qualified(run, index):
    return [bool(q) for q in run.streams["qualify"][index + SLICE_DELAY + 1]]


def test_retrain_before_the_switch_ends_the_window_at_export():
    # Announcement in 9, so n_p = 29. The alarm fires in 13, DFE in 14 and
    # export from 15, and indices 29 to 52 are sliced from window 37 on.
    announce, count = 9, 80
    run = retrain_run(announce, count)
    states = run.loops["state"]
    assert states[announce] == EXPORT and states[announce + 1:14] == [DATA] * 4
    assert states[14] == DFE and states[15:] == [EXPORT] * (count - 15)
    start = announce + 32 - 12
    for index in range(start - 2, start + SWITCH_WINDOW + 2):
        assert qualified(run, index) == [True] * PAIRS, index


def test_export_window_still_holds_the_window():
    # A 30-window DFE phase puts the first export window after the alarm at
    # T_a + 35, where n_p + 7 is sliced. That index stays unqualified and
    # n_p + 8, sliced in the next window, is qualified.
    announce, dfe = 9, 30
    run = retrain_run(announce + dfe - 1, 150, dfe=dfe)
    states = run.loops["state"]
    ta = announce + dfe - 1
    fire = ta + 4
    export = fire + 1 + dfe
    assert states[ta] == EXPORT and states[ta + 1:fire + 1] == [DATA] * 4
    assert states[fire + 1:export] == [DFE] * dfe and states[export] == EXPORT
    start = ta + 32 - 12
    boundary = export - SLICE_DELAY
    assert start < boundary < start + SWITCH_WINDOW
    assert qualified(run, start - 1) == [True] * PAIRS
    for index in range(start, boundary + 1):
        assert qualified(run, index) == [False] * PAIRS, index
    for index in range(boundary + 1, start + SWITCH_WINDOW + 2):
        assert qualified(run, index) == [True] * PAIRS, index


def test_retrain_inside_the_window_keeps_it():
    # HOLDOFF 35 fires the alarm in T_a + 38, while n_p + 10 is sliced, and the
    # rest of the window is sliced in the DFE state of the retrain
    announce, holdoff, dfe = 9, 35, 30
    ta = announce + dfe - 1
    run = retrain_run(ta, 160, dfe=dfe, holdoff=holdoff)
    states = run.loops["state"]
    fire = ta + 3 + holdoff
    assert states[fire] == DATA and states[fire + 1] == DFE
    start = ta + 32 - 12
    assert fire - SLICE_DELAY == start + 10
    assert qualified(run, start - 1) == [True] * PAIRS
    for index in range(start, start + SWITCH_WINDOW):
        assert qualified(run, index) == [False] * PAIRS, index
    assert qualified(run, start + SWITCH_WINDOW) == [True] * PAIRS
