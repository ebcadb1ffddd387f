import time

import numpy as np

from model_drive import Run, short_config
from lormodel import RefModel


def _fields(out):
    return (out.pga, out.phase_code, out.role_master, out.seq_state, out.tx_mode,
            out.rx_valid, out.rx_soft, out.rx_dec, out.rx_erasure)


def test_outputs_of_window_t_ignore_word_t():
    rng = np.random.default_rng(30)
    adc = rng.integers(-1024, 1024, (300, 4)).tolist()
    tx = rng.integers(-512, 512, (300, 4)).tolist()
    first = RefModel(short_config(echo=50, ffe=50, **{"0x48": 0x0604_0608}))
    second = RefModel(short_config(echo=50, ffe=50, **{"0x48": 0x0604_0608}))
    for T in range(300):
        a = first.step(adc[T], tx[T], lpi=0, data_start=0)
        b = second.step([1023, -1024, 0, 5], [511, -512, 3, 0], lpi=1, data_start=1)
        assert _fields(a) == _fields(b)
        second.reset()
        for word in range(T + 1):
            second.step(adc[word], tx[word])
        if T > 40:
            break


def test_quiet_and_refresh_hold_every_loop():
    cfg = short_config(agc=2, echo=20, ffe=20, nxt=20, dfe=20, **{"0x28": 30, "0x48": 0x0604_0608})
    run = Run(cfg, keep_coefficients=True)
    rng = np.random.default_rng(3)
    count = 260
    adc = rng.integers(-300, 300, (count, 4)).tolist()
    tx = rng.integers(-512, 512, (count, 4)).tolist()
    data_start = [int(T == 100) for T in range(count)]
    lpi = [int(150 <= T < 190) for T in range(count)]
    run.run(adc, tx, lpi, data_start)
    states = run.loops["state"]
    quiet = [T for T, s in enumerate(states) if s in (8, 9)]
    assert states[151] == 8 and states[191] == 9 and states[221] == 7
    assert len(quiet) == 40 + 30
    for T in quiet:
        assert not np.any(run.loops["q"][T])
        if T + 1 in quiet:
            # The slave role's flywheel keeps turning the phase by the held integrator
            integ = run.loops["integ"][T]
            turn = (integ + (1 << 7) - (integ < 0)) >> 8
            assert run.loops["integ"][T + 1] == integ
            assert run.loops["phi"][T + 1] == (run.loops["phi"][T] + turn) % (1 << 28)
            assert run.loops["gain_acc"][T + 1].tolist() == run.loops["gain_acc"][T].tolist()
            assert run.loops["blw_acc"][T + 1].tolist() == run.loops["blw_acc"][T].tolist()
            assert run.loops["mse_acc"][T + 1].tolist() == run.loops["mse_acc"][T].tolist()
    # no coefficient moves from two windows after quiet starts until refresh ends
    for T in range(quiet[0] + 2, quiet[-1] + 2):
        for group, values in run.coefficients[T].items():
            assert np.array_equal(values, run.coefficients[T + 1][group]), (T, group)
    assert states[quiet[-1] + 1] == 7
    assert run.loops["mse_acc"][quiet[-1] + 2].tolist() != run.loops["mse_acc"][quiet[-1]].tolist()


def test_full_size_speed():
    cfg = short_config(echo=2, ffe=2, nxt=2, dfe=100000)
    model = RefModel(cfg)
    rng = np.random.default_rng(1)
    count = 3000
    adc = rng.integers(-200, 200, (count, 4)).tolist()
    tx = rng.integers(-512, 512, (count, 4)).tolist()
    start = time.process_time()
    for T in range(count):
        model.step(adc[T], tx[T])
    per_window = (time.process_time() - start) / count
    # 400,000 windows in well under ten minutes of CPU time
    assert per_window * 400_000 < 600, per_window
