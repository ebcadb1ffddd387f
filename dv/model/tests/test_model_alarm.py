import pytest

from model_drive import Run, short_config
from lormodel import RefModel

ZERO = [0] * 4
ALARM_CTRL = 0xDC
ALARM_THRESH = 0xE0
ENABLE = 1 << 31


def _alarm_run(alarm_ctrl, count=40, lpi=None, threshold=1000):
    # Data from window 9. With MSE_SHIFT = 1 the alarm is armed from count 7 of
    # data (window 16), and training errors of -512 keep every MSE far above 1000.
    cfg = short_config(**{"0x58": 1, hex(ALARM_CTRL): alarm_ctrl, hex(ALARM_THRESH): threshold})
    cfg.write(0x10, 1 << 4 | 1 << 5)
    run = Run(cfg)
    data_start = [int(T == 8) for T in range(count)]
    run.run([ZERO] * count, [ZERO] * count, lpi=lpi, data_start=data_start)
    return run, cfg


@pytest.mark.parametrize("holdoff,retrain_state,fire,following", [
    (3, 3, 18, 3), (1, 5, 16, 5), (0, 1, 16, 1), (10, 0, 25, 2), (4, 7, 19, 2),
])
def test_alarm_fires_after_holdoff_and_retrains(holdoff, retrain_state, fire, following):
    run, cfg = _alarm_run(ENABLE | retrain_state << 16 | holdoff)
    states = [o.seq_state for o in run.out]
    assert states[8:10] == [6, 7]
    assert states[9:fire + 1] == [7] * (fire - 8)
    assert states[fire + 1] == following
    assert [o.irq for o in run.out[fire:fire + 2]] == [0, 1]
    assert cfg.read(0x0C) & 0x30 == 0x30
    assert cfg.read(0xE8) == 1 << 16
    assert cfg.read(0x08) >> 12 & 0xF == 0xF


def test_alarm_status_and_counter_change_with_the_retrain_window():
    cfg = short_config(**{"0x58": 1, hex(ALARM_CTRL): ENABLE | 3 << 16 | 3, hex(ALARM_THRESH): 1000})
    model = RefModel(cfg)
    seen = []
    for T in range(22):
        model.step(ZERO, ZERO, data_start=int(T == 8))
        seen.append((cfg.read(0xE8), cfg.read(0x08) >> 12 & 0xF))
    assert seen[18] == (0, 0) and seen[19] == (1 << 16, 0xF)


def test_alarm_disabled_or_threshold_not_exceeded():
    for ctrl, threshold in ((3 << 16 | 3, 1000), (ENABLE | 3 << 16 | 3, 0xFFFFFFFF)):
        run, cfg = _alarm_run(ctrl, threshold=threshold)
        assert all(o.seq_state == 7 for o in run.out[9:])
        assert cfg.read(0xE8) == 0 and cfg.read(0x0C) & 0x30 == 0


def test_low_power_request_in_the_firing_window_drops_the_alarm():
    count = 40
    lpi = [int(T == 18) for T in range(count)]
    run, cfg = _alarm_run(ENABLE | 3 << 16 | 3, count=count, lpi=lpi)
    states = [o.seq_state for o in run.out]
    assert states[18:21] == [7, 8, 9]
    assert cfg.read(0xE8) == 0 and cfg.read(0x0C) & 0x30 == 0


def test_alarm_timer_restarts_after_refresh():
    # Quiet in 12, refresh 13..14 (DURATION_REFRESH 2), data again from 15, so
    # the alarm is armed from window 22 and fires in 24 with HOLDOFF 3
    count = 40
    lpi = [int(T == 11) for T in range(count)]
    cfg = short_config(**{"0x58": 1, "0x28": 2, hex(ALARM_CTRL): ENABLE | 3 << 16 | 3,
                          hex(ALARM_THRESH): 1000})
    run = Run(cfg)
    data_start = [int(T == 8) for T in range(count)]
    run.run([ZERO] * count, [ZERO] * count, lpi=lpi, data_start=data_start)
    states = [o.seq_state for o in run.out]
    assert states[9:16] == [7, 7, 7, 8, 9, 9, 7]
    assert states[15:25] == [7] * 10 and states[25] == 3
