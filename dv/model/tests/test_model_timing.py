"""Slave-role timing loop: flywheel, gears and FREQ_LOCKED."""

import numpy as np
import pytest

from model_drive import freeze_all, short_config
from lormodel import RefModel

STATUS = 0x08
PHASE = 0xA4
RESTARTS = 0xE8
LOOP_GAIN = 0x48
TED_HOLD = 0xEC
TED_GEAR = 0x114
ALARM_CTRL = 0xDC
ALARM_THRESH = 0xE0
ALARM_ENABLE = 1 << 31
EXPORT, DATA, QUIET, REFRESH = 6, 7, 8, 9
ZERO = [0] * 4
PHI_MOD = 1 << 28
# 100 ppm of the symbol rate in the integrator: 2^24 phi LSB per symbol, I is 256 times the step
PPM_100 = round(2 ** 24 * 1e-4 * 256)


def rs(v, s):
    """Half away from zero, written with a division so it is independent of the model."""
    magnitude = (abs(v) + (1 << (s - 1))) // (1 << s)
    return magnitude if v >= 0 else -magnitude


def sat(v, w):
    return int(min(max(v, -(1 << (w - 1))), (1 << (w - 1)) - 1))


class Recorder:
    """Steps a model, answers export with a data announcement and keeps what each window held."""

    def __init__(self, cfg):
        self.model = RefModel(cfg)
        self.cfg = cfg
        self.rows = []

    def step(self, adc, lpi=0):
        data_start = int(self.model.state == EXPORT)
        out = self.model.step(adc, ZERO, lpi=lpi, data_start=data_start)
        debug = out.debug
        self.rows.append(dict(
            state=out.seq_state, phi=debug["phi"], integ=debug["integ"], gear=debug["gear"],
            q=bool(debug["q"][0]), e=int(debug["e"][0]),
            x=int(debug["x"][0]), mode=int(debug["mode"][0]), code=out.phase_code,
            status=self.cfg.read(STATUS), phase=self.cfg.read(PHASE)))
        return out

    def column(self, name):
        return np.array([row[name] for row in self.rows])


def _detector(rows, T, target):
    sign = 1 if rows[T]["x"] >= 0 else -1
    return target * 128 - sign * rows[T - 1]["e"] * 512


def _gear_gains(gear, kp_acq, ki_acq, kp, ki):
    return min(kp_acq + gear, kp), min(ki_acq + 2 * gear, ki)


def test_flywheel_turns_the_phase_in_quiet_and_refresh():
    cfg = short_config(**{"0x58": 1, "0x28": 40, hex(TED_GEAR): 0, hex(TED_HOLD): 0})
    freeze_all(cfg)
    rec = Recorder(cfg)
    rec.model.integ = -PPM_100
    rng = np.random.default_rng(5)
    lpi = [int(30 <= T < 90) for T in range(200)]
    for T in range(200):
        rec.step(rng.integers(-300, 300, 4).tolist(), lpi[T])

    states = rec.column("state")
    phi = rec.column("phi")
    integ = rec.column("integ")
    held = np.flatnonzero((states == QUIET) | (states == REFRESH))
    assert len(held) >= 90, "quiet and refresh were not reached"
    for T in held:
        assert integ[T + 1] == integ[T], T
        assert phi[T + 1] == (phi[T] + rs(int(integ[T]), 8)) % PHI_MOD, T
    # The partner slides by 0.1 UI per 1,000 windows at 100 ppm, so the code must move
    first, last = held[0], held[-1] + 1
    turned = (int(phi[last]) - int(phi[first])) % PHI_MOD
    assert turned == (len(held) * rs(int(integ[first]), 8)) % PHI_MOD
    codes = rec.column("code")
    assert codes[first] != codes[last]
    assert all(codes[T] == (phi[T] >> 14) & 1023 for T in range(len(codes)))


def test_flywheel_turns_through_an_echo_state_retrain():
    cfg = short_config(echo=40, **{"0x58": 1, hex(TED_HOLD): 0,
                                   hex(TED_GEAR): 3 << 16 | 6 << 8 | 2,
                                   hex(ALARM_CTRL): ALARM_ENABLE | 2 << 16 | 3,
                                   hex(ALARM_THRESH): 1000})
    freeze_all(cfg)
    rec = Recorder(cfg)
    for T in range(160):
        rec.step(ZERO)

    states = rec.column("state")
    phi = rec.column("phi")
    integ = rec.column("integ")
    gear = rec.column("gear")
    assert cfg.read(RESTARTS) >> 16 >= 1, "no retrain"
    entered = np.flatnonzero((states[1:] == 2) & (states[:-1] == DATA)) + 1
    assert len(entered), "the retrain did not go to the echo state"
    retrain = entered[0]
    assert integ[retrain] != 0 and gear[retrain] > 0
    T = retrain
    while states[T] == 2:
        assert integ[T + 1] == integ[T], T
        assert gear[T + 1] == gear[T], T
        assert phi[T + 1] == (phi[T] + rs(int(integ[T]), 8)) % PHI_MOD, T
        T += 1
    assert T - retrain == 40


@pytest.mark.parametrize("step", [40, 0])
def test_gears_narrow_the_loop_and_set_freq_locked(step):
    kp_acq, ki_acq, kp, ki, target = 1, 4, 3, 9, 37
    cfg = short_config(ffe=100000, **{hex(LOOP_GAIN): ki << 24 | kp << 16 | 0x060A,
                                      "0xC0": target, hex(TED_HOLD): 0,
                                      hex(TED_GEAR): step << 16 | ki_acq << 8 | kp_acq})
    freeze_all(cfg)
    rec = Recorder(cfg)
    rng = np.random.default_rng(21)
    for T in range(400):
        rec.step((rng.integers(-60, 60, 4) + np.array([40, -30, 0, 90])).tolist())

    rows = rec.rows
    gear, count, running_windows = 0, 0, 0
    for T in range(1, len(rows) - 1):
        row, following = rows[T], rows[T + 1]
        if step:
            gains = _gear_gains(gear, kp_acq, ki_acq, kp, ki)
        else:
            gains = (kp, ki)
        last = gains == (kp, ki)
        assert row["gear"] == gear, T
        assert row["phase"] >> 24 == gear, T
        assert (row["status"] >> 10) & 1 == int(last), T
        running = 3 <= row["state"] <= 7 and row["q"]
        if running:
            ted = _detector(rows, T, target)
            assert following["integ"] == sat(row["integ"] + rs(ted, gains[1]), 32), T
            assert following["phi"] == (row["phi"] + rs(ted, gains[0])
                                        + rs(row["integ"], 8)) % PHI_MOD, T
            running_windows += 1
            if step and not last:
                count += 1
                if count >= step:
                    gear, count = gear + 1, 0
        else:
            assert following["integ"] == row["integ"], T
            assert following["phi"] == (row["phi"] + rs(row["integ"], 8)) % PHI_MOD, T
    assert running_windows > 300
    assert gear == (3 if step else 0)


def test_gear_waits_for_the_release_and_restart_clears_it():
    # The release level is never met on this input once the average has filled, so the
    # loop stays held and the gear at 0
    cfg = short_config(echo=20, ffe=300, dfe=50, **{"0x58": 1, hex(TED_HOLD): 2,
                                                    hex(TED_GEAR): 5 << 16 | 0x0602, "0xD8": 1})
    freeze_all(cfg)
    rec = Recorder(cfg)
    rng = np.random.default_rng(3)
    for T in range(200):
        rec.step(rng.integers(-200, 200, 4).tolist())
    assert set(rec.column("gear")) == {0}
    assert not rec.column("status")[-1] >> 10 & 1

    # Released at once (LEVEL 0): gears advance, and the failed export check clears them.
    # MSE_SHIFT 3 lets the check count after 32 windows of the DFE phase.
    cfg = short_config(ffe=300, dfe=50, **{hex(TED_HOLD): 0, hex(TED_GEAR): 5 << 16 | 0x0602,
                                           "0xD8": 1, "0x58": 3})
    freeze_all(cfg)
    rec = Recorder(cfg)
    rng = np.random.default_rng(3)
    for T in range(420):
        rec.step(rng.integers(-200, 200, 4).tolist())
    states = rec.column("state")
    gear = rec.column("gear")
    integ = rec.column("integ")
    phi = rec.column("phi")
    restart = int(np.flatnonzero((states[1:] == 1) & (states[:-1] == 5))[0]) + 1
    assert cfg.read(RESTARTS) & 0xFFFF >= 1
    assert gear[restart] > 0 and integ[restart] != 0
    assert (gear[restart + 1], integ[restart + 1], phi[restart + 1]) == (0, 0, 0)
