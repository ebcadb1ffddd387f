import math

import numpy as np
import pytest

from model_drive import short_config
from lormodel import RefModel
from lormodel.monitor import snr

ZERO = [0] * 4
DIAG_CTRL = 0xE4


@pytest.mark.parametrize("mse,value", [
    (1000, 6507), (1, 14187), (2, 14187 - 771), (0, 0xFFFF), (1 << 31, 0), (0xFFFFFFFF, 0),
    (348160, 1),
])
def test_snr_values(mse, value):
    # 348160 = 64^2 * 85 is 0 dB: m = 18, i = 21, LM = 13871, LF = 315
    assert snr(mse) == value


def test_snr_stays_within_the_mantissa_step_of_the_true_ratio():
    rng = np.random.default_rng(3)
    step = 2560 * math.log10(1 + 1 / 64)
    for mse in rng.integers(1, 1 << 22, 2000).tolist():
        exact = 2560 * math.log10(64 ** 2 * 85 / mse)
        assert max(exact - 1, 0) <= snr(mse) <= max(exact + step + 1, 0)


def _echo(model, pair, taps):
    """Preloads stated echo values of one pair, head and tail alike."""
    head = model.size.ec_head
    for tap, stated in taps.items():
        if tap < head:
            model.ec_head[pair, tap] = stated << 8
        else:
            model.ec_tail[pair, tap - head] = stated << 8


def _search(model, cfg, start_window, ctrl, count):
    status = []
    for T in range(count):
        if T == start_window:
            cfg.write(DIAG_CTRL, ctrl)
        model.step(ZERO, ZERO)
        status.append({name: cfg.read(addr) for name, addr in
                       (("status", 0x08), ("irq", 0x0C), ("tap", 0x100), ("amplitude", 0x104),
                        ("distance", 0x108))})
    return status


def test_search_finds_the_largest_reflection_on_one_scale():
    cfg = short_config(start=False)
    model = RefModel(cfg)
    # Tail tap 100 at 800 is 3200 on the head scale and beats head tap 20 at -3000.
    # Tap 3 lies before FIRST_TAP, pair 1 is not searched.
    _echo(model, 2, {3: 100000, 20: -3000, 100: 800, 150: -796})
    _echo(model, 1, {60: 2000})
    ctrl = 10 << 8 | 2 << 4 | 1 | 75 << 16
    status = _search(model, cfg, 5, ctrl, 90)
    # Start held in window 5, scan from window 8 for 19 rounds, results from window 85
    busy = [T for T in range(90) if status[T]["status"] >> 8 & 1]
    assert busy == list(range(6, 85))
    assert [T for T in range(90) if status[T]["irq"] & 1 << 8] == list(range(85, 90))
    assert (status[84]["tap"], status[84]["amplitude"], status[84]["distance"]) == (0, 0, 0)
    assert (status[85]["tap"], status[85]["amplitude"], status[85]["distance"]) == (100, 3200, 7500)


def test_negative_amplitude_and_tie_goes_to_the_lower_tap():
    cfg = short_config(start=False)
    model = RefModel(cfg)
    _echo(model, 0, {25: -2399, 40: 600, 41: -600})
    status = _search(model, cfg, 0, 1 | 3 << 16, 85)
    assert status[-1]["tap"] == 40 and status[-1]["amplitude"] == 2400
    model = RefModel(cfg := short_config(start=False))
    _echo(model, 0, {25: -2401, 40: 600})
    status = _search(model, cfg, 0, 1 | 3 << 16, 85)
    assert status[-1]["tap"] == 25 and status[-1]["amplitude"] == (-2401) & 0xFFFFFFFF
    assert status[-1]["distance"] == 75


def test_no_tap_takes_part():
    cfg = short_config(start=False)
    model = RefModel(cfg)
    _echo(model, 0, {5: 300})
    status = _search(model, cfg, 0, 1 | 230 << 8 | 9 << 16, 85)
    assert (status[-1]["tap"], status[-1]["amplitude"], status[-1]["distance"]) == (230, 0, 2070)


def test_start_while_busy_is_ignored():
    cfg = short_config(start=False)
    model = RefModel(cfg)
    _echo(model, 0, {50: 10})
    _echo(model, 3, {60: 20})
    status = []
    for T in range(100):
        if T == 2:
            cfg.write(DIAG_CTRL, 1 | 1 << 16)
        if T == 40:
            cfg.write(DIAG_CTRL, 1 | 3 << 4 | 1 << 16)
        model.step(ZERO, ZERO)
        status.append(cfg.read(0x100))
    # First search from window 4 ends in window 80, results from 81
    assert status[80] == 0 and status[81:] == [50] * 19


def test_search_reads_the_register_held_in_its_window():
    # Tap 200 is read in window T0 + 4 * 16 + 2. A window write served in
    # window T0 + 62 lands in T0 + 64 and is seen, one served in T0 + 66 lands too late.
    results = []
    for served in (62, 66):
        cfg = short_config(start=False)
        model = RefModel(cfg)
        _echo(model, 0, {100: 100})
        start = 4
        access = model.coef_request(0x8000 + 4 * 200, True, 500 << 8, window=start + served - 1,
                                    slot=2)
        assert access.slot_window == start + served
        status = _search(model, cfg, 0, 1, 85)
        results.append((status[-1]["tap"], status[-1]["amplitude"]))
    assert results == [(200, 2000), (100, 400)]


def test_reduced_size_scans_three_rounds():
    cfg = short_config(start=False)
    model = RefModel(cfg, reduced=True)
    _echo(model, 1, {7: -90, 31: 5})
    status = _search(model, cfg, 3, 1 | 1 << 4 | 2 << 16, 20)
    # Scan from window 4 for 3 rounds, results from window 17
    assert status[16]["tap"] == 0 and status[17]["tap"] == 7
    assert status[17]["amplitude"] == (-90) & 0xFFFFFFFF
