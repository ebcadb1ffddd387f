"""Timing loop state through quiet and refresh, and the PAIR_MAP that a DFE window
access takes in cycle A."""

import numpy as np
import pytest

from model_drive import short_config
from lormodel import RefModel

EXPORT, DATA, QUIET, REFRESH = 6, 7, 8, 9
CTRL, DURATION_REFRESH, TED_ACQUIRE, TED_HOLD, TED_GEAR, TED_FREQ = (
    0x04, 0x28, 0xC4, 0xEC, 0x114, 0x118)
ROLE_MASTER = 1 << 2
PHI_MASK = (1 << 28) - 1
MASTER_EXPORT_WINDOWS = 32
DATA_BEFORE = 80
QUIET_WINDOWS = 30
REFRESH_WINDOWS = 20
DATA_AFTER = 80
# A held loop on random words never gets under 2^1, and its MSE stays above 2^2
HELD = 25 << 16 | 1


def rs(value, shift):
    magnitude = (abs(value) + (1 << (shift - 1))) // (1 << shift)
    return magnitude if value >= 0 else -magnitude


def loop_state(model):
    timing, follower = model.timing, model.follower
    return {
        "phi": timing.phi, "integ": timing.integ, "hold": timing.hold_count,
        "released": timing.released, "gear": timing.gear, "gear_count": timing.gear_count,
        "position": follower.position, "timer": follower.timer,
        "follower_hold": follower.hold, "acquire_count": follower.count,
        "settle": model.aligner.settle,
    }


def low_power_run(master, registers, seed=3):
    """Short start-up on random words, data, quiet, refresh and data again.

    Returns, per window, the state held in it and the loop state held in it and
    in the window after.
    """
    cfg = short_config(agc=20, echo=20, ffe=20, nxt=20, dfe=20, start=False,
                       **{hex(DURATION_REFRESH): REFRESH_WINDOWS, **registers})
    cfg.write(CTRL, 1 | (ROLE_MASTER if master else 0))
    model = RefModel(cfg, reduced=True)
    rng = np.random.default_rng(seed)
    windows = []
    export_first = quiet_first = None
    while True:
        T = model.window
        state = model.state
        if state == EXPORT and export_first is None:
            export_first = T
        data_start = int(state == EXPORT and T >= export_first + MASTER_EXPORT_WINDOWS)
        if quiet_first is None and sum(w["state"] == DATA for w in windows) == DATA_BEFORE:
            quiet_first = T
        lpi = int(quiet_first is not None and quiet_first <= T < quiet_first + QUIET_WINDOWS)
        before = loop_state(model)
        acquired = bool(model.follower.acquired)
        adc = rng.integers(-300, 300, 4).tolist()
        tx = rng.integers(-256, 256, 4).tolist()
        out = model.step(adc, tx, lpi=lpi, data_start=data_start)
        windows.append({"state": out.seq_state, "held": before, "next": loop_state(model),
                        "acquired": acquired, "code": out.phase_code})
        after = [w["state"] for w in windows[quiet_first or len(windows):]]
        if quiet_first is not None and after.count(DATA) > DATA_AFTER:
            return windows
        assert T < 5000, "no low-power round by window 5000"


def quiet_span(windows):
    states = [w["state"] for w in windows]
    first = states.index(QUIET)
    back = next(T for T in range(first, len(states)) if states[T] == DATA)
    assert set(states[first:back]) == {QUIET, REFRESH}
    assert states[back - REFRESH_WINDOWS:back] == [REFRESH] * REFRESH_WINDOWS
    return first, back


def held_over(windows, first, back, names):
    """Windows of quiet and refresh in which any of `names` changed at the window's end."""
    return [(T, name) for T in range(first, back) for name in names
            if windows[T]["next"][name] != windows[T]["held"][name]]


def moved_in_data(windows, first, back, name):
    before = [T for T in range(first - DATA_BEFORE, first)
              if windows[T]["next"][name] != windows[T]["held"][name]]
    after = [T for T in range(back, back + DATA_AFTER)
             if windows[T]["next"][name] != windows[T]["held"][name]]
    return before, after


def test_slave_hold_counter_and_phase_stand_in_quiet_and_refresh():
    windows = low_power_run(False, {hex(TED_HOLD): HELD, hex(TED_FREQ): 0})
    first, back = quiet_span(windows)
    assert held_over(windows, first, back, ("hold", "released", "integ", "gear", "gear_count")) == []
    # With I at 0 the phase only moves by a search step
    assert all(windows[T]["next"]["phi"] == windows[T]["held"]["phi"] for T in range(first, back))
    before, after = moved_in_data(windows, first, back, "hold")
    assert len(before) == DATA_BEFORE and len(after) == DATA_AFTER
    flips = [T for T in range(first - DATA_BEFORE, back + DATA_AFTER)
             if windows[T]["next"]["phi"] != windows[T]["held"]["phi"]]
    assert all(not first <= T < back for T in flips)
    # 25 enabled windows from one search step to the next, counted past the quiet
    enabled = [T for T in range(first - DATA_BEFORE, back + DATA_AFTER) if not first <= T < back]
    positions = [enabled.index(T) for T in flips]
    assert len(flips) >= 4
    assert all(b - a == 25 for a, b in zip(positions, positions[1:]))
    assert any(a < first <= b for a, b in zip(flips, flips[1:]))


def test_slave_settle_counter_waits_in_quiet_and_refresh():
    # No hold level and no gear steps, so the loop is released and frequency-locked from reset
    windows = low_power_run(False, {hex(TED_HOLD): 0, hex(TED_GEAR): 0, hex(TED_FREQ): 0})
    first, back = quiet_span(windows)
    assert held_over(windows, first, back, ("settle", "integ", "gear", "gear_count")) == []
    for T in range(first, back):
        held = windows[T]["held"]
        assert windows[T]["next"]["phi"] == (held["phi"] + rs(held["integ"], 8)) & PHI_MASK, T
    before, after = moved_in_data(windows, first, back, "settle")
    assert len(before) == DATA_BEFORE and len(after) == DATA_AFTER
    assert windows[back]["held"]["settle"] == windows[first]["held"]["settle"]


@pytest.mark.parametrize("acquire", [0, 4])
def test_master_follower_stands_and_acquisition_clears(acquire):
    windows = low_power_run(True, {hex(TED_HOLD): 0, hex(TED_ACQUIRE): acquire})
    first, back = quiet_span(windows)
    names = ("phi", "integ", "position", "timer", "follower_hold", "acquire_count")
    assert held_over(windows, first, back, names) == []
    assert len(set(windows[T]["code"] for T in range(first, back + 1))) == 1
    # The timer counts every enabled window until it saturates, so it shows the data windows
    before, after = moved_in_data(windows, first, back, "timer")
    assert before and after
    acquired = [windows[T]["acquired"] for T in range(first - 1, back + 1)]
    if acquire:
        assert acquired[:2] == [True, True]
    assert acquired[2:] == [False] * (back - first)


PAIR_MAP = 0x64
IDENTITY_MAP = 0xE4
# Lane i names physical pair i + 1
ROTATED_MAP = 0x39
MARKS = (0x1011, 0x2011, 0x3011, 0x4011)
WRITTEN = 0x0A5A
ZERO = [0] * 4
# Cycle A in window 10, so the tap's slot comes up in window 11 or later
REQUEST_WINDOW = 10


def marked_model():
    model = RefModel(short_config(start=False), reduced=True)
    dfe = np.zeros_like(model.dfe)
    dfe[:, 0] = MARKS
    model.set_coefficients(dfe=dfe)
    for _ in range(REQUEST_WINDOW):
        model.step(ZERO, ZERO)
    return model


def remap_and_serve(model, access):
    """The copy takes the rotated map from the window after cycle A on."""
    model.step(ZERO, ZERO)
    model.cfg.write(PAIR_MAP, ROTATED_MAP)
    while model.window <= access.slot_window + 2:
        model.step(ZERO, ZERO)


@pytest.mark.parametrize("slot", [0, 1, 2])
@pytest.mark.parametrize("lane", range(4))
def test_dfe_read_keeps_the_pair_of_cycle_a(lane, slot):
    model = marked_model()
    access = model.coef_request(0xA100 + 0x80 * lane, False, window=REQUEST_WINDOW, slot=slot)
    assert access.target.row == lane and access.slot_window > REQUEST_WINDOW
    remap_and_serve(model, access)
    assert access.rdata == MARKS[lane]

    # With cycle A in the remapped window the lane names the next pair
    later = model.coef_request(0xA100 + 0x80 * lane, False, slot=slot)
    while later.rdata is None:
        model.step(ZERO, ZERO)
    assert later.rdata == MARKS[(lane + 1) % 4]


@pytest.mark.parametrize("slot", [0, 1, 2])
@pytest.mark.parametrize("lane", range(4))
def test_dfe_write_lands_on_the_pair_of_cycle_a(lane, slot):
    model = marked_model()
    access = model.coef_request(0xA100 + 0x80 * lane, True, WRITTEN, window=REQUEST_WINDOW,
                                slot=slot)
    remap_and_serve(model, access)
    expected = list(MARKS)
    expected[lane] = WRITTEN
    assert model.dfe[:, 0].tolist() == expected
    assert np.count_nonzero(model.dfe[:, 1:]) == 0


def test_explicit_map_overrides_the_register_copy():
    model = marked_model()
    model.cfg.write(PAIR_MAP, ROTATED_MAP)
    pair_map = tuple(IDENTITY_MAP >> (2 * lane) & 3 for lane in range(4))
    access = model.coef_request(0xA180, False, window=REQUEST_WINDOW, slot=1, pair_map=pair_map)
    while access.rdata is None:
        model.step(ZERO, ZERO)
    assert access.target.row == 1 and access.rdata == MARKS[1]
