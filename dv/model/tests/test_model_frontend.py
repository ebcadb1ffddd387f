import numpy as np

from model_drive import Run, random_words, short_config


def sat(v, w):
    return np.clip(v, -(1 << (w - 1)), (1 << (w - 1)) - 1)


def rnd(v, s):
    return (v + (1 << (s - 1))) >> s


def test_junction_gain_and_ffe():
    rng = np.random.default_rng(5)
    cfg = short_config(start=False)
    cfg.write(0x4C, 300)
    run = Run(cfg)
    run.model.set_coefficients(
        ec_head=rng.integers(-(1 << 22), 1 << 22, (4, 32)),
        ec_tail=rng.integers(-(1 << 12), 1 << 12, (4, 192)),
        next=rng.integers(-(1 << 14), 1 << 14, (12, 48)),
        ffe=rng.integers(-(1 << 19), 1 << 19, (4, 16)),
    )
    ffe = run.model.ffe.copy()
    count = 600
    adc, tx = random_words(rng, count, adc_range=1024, tx_range=200)
    run.run(adc, tx)
    adc = np.array(adc)

    ec = run.stream("ec", 4)
    nx = run.stream("nx", 4)
    xf = run.stream("xf", 6)
    s = run.stream("s", 8)
    n = len(xf)
    r = (adc[:n] << 15) - ec[:n] - nx[:n].reshape(n, 4, 3).sum(axis=2)
    # GAIN_INIT 300 is 300 << 4 on the 20-bit gain, and xf has three fraction bits
    expected_xf = sat(rnd(rnd(r, 11) * (300 << 4), 13), 13)
    assert np.array_equal(xf, expected_xf)
    assert (np.abs(xf) == 4096).any() and (np.abs(xf) < 800).any()

    for p in range(4):
        y = np.convolve(xf[:, p], ffe[p] >> 8)[:len(s)]
        assert np.array_equal(s[:, p], sat(rnd(y, 12), 14))
    # residual mode in idle: error and soft output are s itself
    e = run.stream("e", 9)
    assert np.array_equal(e, s[:len(e)])
    assert np.array_equal(run.stream("soft", 9), s[:len(e)])
    assert not np.any(run.stream("dec", 9))
    assert not np.any(run.stream("qualify", 9))


def test_unity_gain_passes_adc():
    cfg = short_config(start=False)
    cfg.write(0x4C, 256)
    run = Run(cfg)
    adc = [[k % 7 - 3, -k % 5, 100, -512] for k in range(40)]
    run.run(adc, [[0] * 4] * 40)
    xf = run.stream("xf", 6)
    assert np.array_equal(xf, np.clip(8 * np.array(adc)[:len(xf)], -4096, 4095))
    # FFE at reset is the main tap alone, 4096 at four symbols
    s = run.stream("s", 8)
    assert np.array_equal(s[4:], xf[:len(s) - 4])
    assert not np.any(s[:4])


def test_gain_loads_init_from_window_0():
    cfg = short_config(start=False)
    cfg.write(0x4C, 77)
    run = Run(cfg)
    run.run([[0] * 4] * 3, [[0] * 4] * 3)
    gains = [g.tolist() for g in run.loops["gain"]]
    assert gains == [[77] * 4, [77] * 4, [77] * 4]
