import numpy as np

from model_drive import Run, freeze_all, short_config
from lormodel import RefModel


def rnd(v, s):
    return (v + (1 << (s - 1))) >> s


def rs(v, s):
    """Half away from zero, written with a division so it is independent of the model."""
    magnitude = (abs(v) + (1 << (s - 1))) // (1 << s)
    return magnitude if v >= 0 else -magnitude


def sat(v, w):
    return int(min(max(v, -(1 << (w - 1))), (1 << (w - 1)) - 1))


def test_agc_blocks():
    # HIGH 768, LOW 384
    cfg = short_config(agc=1024, **{"0x50": 0x0180_0300})
    model = RefModel(cfg)
    peaks = {0: 1023, 100: 800, 300: 500, 900: -1024, 768: 700}
    pga = []
    for T in range(1100):
        word = peaks.get(T, 50)
        pga.append(model.step([word, 0, -400, 383], [0] * 4).pga)
    pga = np.array(pga)
    # blocks end in windows 256, 512, 768 and 1024, codes change one window later
    assert pga[:258, 0].tolist() == [32] * 257 + [31]
    assert pga[257:514, 0].tolist() == [31] * 256 + [31]
    assert pga[769, 0] == 31 and pga[1025, 0] == 30 and pga[1099, 0] == 30
    assert pga[1025, 1] == 36
    assert pga[1025, 2] == 32
    assert pga[1025, 3] == 36


def test_agc_code_limits():
    cfg = short_config(agc=256 * 40)
    model = RefModel(cfg)
    for _ in range(256 * 40 + 2):
        out = model.step([0, 1023, 0, 0], [0] * 4)
    assert out.pga == [63, 0, 63, 63]
    assert cfg.read(0xA0) == 63 | 0 << 8 | 63 << 16 | 63 << 24


def _training_loops(count=600, **writes):
    cfg = short_config(ffe=100000, **writes)
    freeze_all(cfg)
    run = Run(cfg)
    rng = np.random.default_rng(21)
    adc = (rng.integers(-60, 60, (count, 4)) + np.array([40, -30, 0, 90])).tolist()
    tx = rng.integers(-512, 512, (count, 4)).tolist()
    run.run(adc, tx)
    return run, cfg


def test_gain_blw_and_junction():
    run, cfg = _training_loops(**{"0x48": 0x0E0C_060E, "0x4C": 300})
    states = run.loops["state"]
    gain = np.array(run.loops["gain_acc"])
    blw = np.array(run.loops["blw_acc"])
    q = np.array(run.loops["q"])
    e_all = np.array(run.streams["e"])
    v_all = np.array(run.streams["v"])
    moved = 0
    for T in range(len(states) - 1):
        e, v = e_all[T], v_all[T]
        on = 3 <= states[T] <= 7
        if states[T] == 0:
            expected_gain = [300 << 8] * 4
        else:
            expected_gain = [min(max(int(gain[T, p]) - rs(int(e[p]) * int(v[p]), 14), 0), (1 << 24) - 1)
                             if on and q[T, p] else int(gain[T, p]) for p in range(4)]
        assert gain[T + 1].tolist() == expected_gain, T
        expected_blw = [sat(int(blw[T, p]) + (int(e[p]) << 6), 32) if on and q[T, p] else int(blw[T, p])
                        for p in range(4)]
        assert blw[T + 1].tolist() == expected_blw, T
        moved += int(np.any(gain[T + 1] != gain[T]))
    assert moved > 100
    assert gain[0].tolist() == [300 << 8] * 4
    # steps that are no multiple of 2^14, where a plain floor would differ
    assert np.count_nonzero((e_all * v_all) % 16384) > 100

    # junction with the loop values of the right windows
    adc = np.array(run.adc)
    ec = np.array(run.streams["ec"])
    nx = np.array(run.streams["nx"])
    xf = np.array(run.streams["xf"])
    for n in range(len(states) - 6):
        w = [sat(int(blw[n + 4, p]) >> 4, 27) for p in range(4)]
        g = gain[n + 5] >> 4
        for p in range(4):
            r = (int(adc[n, p]) << 15) - int(ec[n + 4, p]) - int(nx[n + 4, 3 * p:3 * p + 3].sum()) - w[p]
            assert xf[n + 6, p] == sat(rnd(rnd(r, 11) * int(g[p]), 13), 13), (n, p)


def test_timing_loop():
    run, cfg = _training_loops(**{"0x48": 0x0604_0610, "0x04": 0x21, "0xC0": 37, "0x114": 0})
    states = run.loops["state"]
    phi = run.loops["phi"]
    integ = run.loops["integ"]
    q = np.array(run.loops["q"])
    e = np.array(run.streams["e"])   # window W holds e(W - 9)
    x = np.array(run.streams["x"])   # window W holds x(W - 9)
    codes = [o.phase_code for o in run.out]
    moved = 0
    for T in range(1, len(states) - 1):
        sign = 1 if x[T, 2] >= 0 else -1
        ted = 37 * 128 - sign * int(e[T - 1, 2]) * 512
        if 3 <= states[T] <= 7 and q[T, 2]:
            assert integ[T + 1] == sat(integ[T] + rs(ted, 6), 32)
            assert phi[T + 1] == (phi[T] + rs(ted, 4) + rs(integ[T], 8)) % (1 << 28)
            moved += 1
        else:
            # Slave role: the phase keeps turning at the integrator's frequency
            assert integ[T + 1] == integ[T]
            assert phi[T + 1] == (phi[T] + rs(integ[T], 8)) % (1 << 28)
        assert codes[T] == (phi[T] >> 14) & 1023
    assert moved > 300
    assert len(set(codes)) > 5


def test_timing_loop_data_mode():
    # Reference pair 2, no hold, data from window 9 (switch index 29) with random
    # precoder taps, so the rebuilt x and the unreduced decision v part ways
    cfg = short_config(**{"0x48": 0x0604_0610, "0x04": 0x21, "0xC0": 37, "0xEC": 0,
                          "0x114": 0})
    freeze_all(cfg)
    run = Run(cfg)
    rng = np.random.default_rng(8)
    run.model.set_coefficients(dfe=rng.integers(-(1 << 16), 1 << 16, (4, 24)))
    count = 400
    adc = rng.integers(-300, 300, (count, 4)).tolist()
    data_start = [int(T == 8) for T in range(count)]
    run.run(adc, [[0] * 4] * count, data_start=data_start)

    states = run.loops["state"]
    phi = run.loops["phi"]
    integ = run.loops["integ"]
    q = np.array(run.loops["q"])
    e = np.array(run.streams["e"])
    v = np.array(run.streams["v"])
    x = np.array(run.streams["x"])
    mode = np.array(run.streams["mode"])
    data, differs = 0, 0
    for T in range(1, count - 1):
        sign = 1 if x[T, 2] >= 0 else -1
        old = 37 * 128 - sign * int(e[T - 1, 2]) * 512
        if mode[T, 2] == 2:
            ted = 37 * 128 - rs(3 * int(v[T, 2]) * int(e[T - 1, 2]), 2)
        else:
            ted = old
        if 3 <= states[T] <= 7 and q[T, 2]:
            assert integ[T + 1] == sat(integ[T] + rs(ted, 6), 32), T
            assert phi[T + 1] == (phi[T] + rs(ted, 4) + rs(integ[T], 8)) % (1 << 28), T
            if mode[T, 2] == 2:
                data += 1
                differs += int(ted != old)
        else:
            assert integ[T + 1] == integ[T], T
            assert phi[T + 1] == (phi[T] + rs(integ[T], 8)) % (1 << 28), T
    assert data > 300
    assert differs > 250
    # The rebuilt x leaves the precoder's range, v stays within the slicer's
    assert np.abs(x[mode[:, 2] == 2, 2]).max() > 1024
    assert np.abs(v[:, 2]).max() <= 9152


def test_monitor_average():
    cfg = short_config(ffe=100000, **{"0x58": 3})
    freeze_all(cfg)
    run = Run(cfg)
    rng = np.random.default_rng(21)
    reads = []
    for T in range(300):
        run.step(rng.integers(-200, 200, 4).tolist(), [0] * 4)
        reads.append([cfg.read(0x80 + 4 * p) for p in range(4)])
    states = run.loops["state"]
    e = np.array(run.streams["e"])
    acc = [0] * 4
    for T in range(len(states)):
        assert reads[T] == [min(a >> 3, (1 << 32) - 1) for a in acc], T
        if 1 <= states[T] <= 7 and T >= 9:
            acc = [a - (a >> 3) + int(e[T, p]) ** 2 for p, a in enumerate(acc)]
    assert min(reads[-1]) > 0


def test_monitor_saturates_at_forty_bits():
    cfg = short_config(ffe=100000, **{"0x58": 15, "0x4C": 0xFFFF})
    freeze_all(cfg)
    model = RefModel(cfg)
    ffe = np.zeros((4, 16), dtype=np.int64)
    ffe[:, 2] = 8191 << 8
    ffe[:, 3] = 8191 << 8
    # DFE sum of -49152 keeps z far above the slicer level, so e saturates at 8191
    model.set_coefficients(ffe=ffe, dfe=np.full((4, 24), -8192 << 8))
    for T in range(24_000):
        model.step([1000, 1000, 1000, 1000], [0] * 4)
    assert model.e[T - 9].tolist() == [8191] * 4
    assert model.mse_acc == [(1 << 40) - 1] * 4
    assert cfg.read(0x80) == ((1 << 40) - 1) >> 15


def test_clip_and_impulse_counters():
    cfg = short_config(ffe=100000, **{"0x54": 100 << 16 | 5})
    freeze_all(cfg)
    run = Run(cfg)
    rng = np.random.default_rng(8)
    count = 300
    adc = rng.integers(-200, 200, (count, 4))
    adc[rng.random((count, 4)) < 0.02] = -1024
    adc[rng.random((count, 4)) < 0.02] = 1023
    reads = []
    for T in range(count):
        run.step(adc[T].tolist(), [0] * 4)
        reads.append([run.cfg.read(0x90 + 4 * p) for p in range(4)])
    clipped = np.isin(adc, (-1024, 1023)).astype(int)
    impulse = np.array(run.streams["impulse"])
    e = np.array(run.streams["e"])
    mode = np.array(run.streams["mode"])
    flagged = (mode > 0) & (np.abs(e) >= 100) & (np.arange(count)[:, None] >= 9)
    assert np.array_equal(impulse != 0, flagged)
    qualify = np.array(run.streams["qualify"])
    valid = (mode > 0) & (np.arange(count)[:, None] >= 9)
    assert np.array_equal(qualify != 0, valid & ~flagged)
    for T in range(count):
        clips = clipped[:T].sum(axis=0)
        impulses = impulse[:T].sum(axis=0)
        assert reads[T] == [int(c) | int(i) << 16 for c, i in zip(clips, impulses)]
    assert impulse.sum() > 10
    # clip hold: Q low for 24 + 5 windows after each clipped word
    q = np.array(run.loops["q"])
    for T in range(count):
        recent = clipped[max(T - 29, 0):T].any(axis=0)
        assert not np.any(q[T] & recent)


def test_residual_errors_are_never_impulses():
    cfg = short_config(echo=200, **{"0x54": 50 << 16})
    run = Run(cfg)
    run.run([[300, -300, 5, 0]] * 120, [[0] * 4] * 120)
    e = np.array(run.streams["e"])
    assert (np.abs(e[20:, :2]) >= 50).all()
    assert not np.any(run.streams["impulse"])
    assert run.model.impulse_count == [0] * 4
    # in the echo state the threshold does not apply, so a large residual
    # still trains the echo canceller
    qualify = np.array(run.streams["qualify"])
    assert qualify[20:].tolist() == [[1, 1, 1, 1]] * 100


def test_integrator_saturates():
    cfg = short_config(ffe=100000, **{"0x48": 0x0004_0610, "0x4C": 0xFFFF})
    freeze_all(cfg)
    run = Run(cfg)
    # a precursor gives the detector a steady sign
    ffe = np.zeros((4, 16), dtype=np.int64)
    ffe[:, 4] = 4096 << 8
    ffe[:, 3] = 2048 << 8
    run.model.set_coefficients(ffe=ffe)
    rng = np.random.default_rng(12)
    count = 6000
    adc = np.where(rng.random((count, 4)) < 0.5, 1000, -1000).tolist()
    run.run(adc, [[0] * 4] * count)
    integ = np.array(run.loops["integ"])
    assert integ.min() == -(1 << 31)
    assert (integ[-1000:] == -(1 << 31)).sum() > 100


def test_status_reads_follow_the_window_stepped():
    cfg = short_config(ffe=100000, **{"0x48": 0x0604_0608, "0x04": 0x11})
    freeze_all(cfg)
    model = RefModel(cfg)
    rng = np.random.default_rng(40)
    for T in range(400):
        out = model.step(rng.integers(-300, 300, 4).tolist(), [0] * 4)
        gains = [cfg.read(0xA8 + 4 * p) for p in range(4)]
        assert gains == out.debug["gain"]
        assert cfg.read(0xA4) == out.phase_code
        assert cfg.read(0xA0) == sum(code << 8 * p for p, code in enumerate(out.pga))
        assert cfg.read(0x08) & 0xF == out.seq_state
    assert len(set(gains)) > 1 and out.phase_code != 0
