import numpy as np

from model_drive import Run, freeze_all, short_config

SKEW = (0, 12, 5, 3)
PAIR_MAP = (2, 0, 3, 1)
POLARITY = (1, 0, 0, 1)


def rnd(v, s):
    return (v + (1 << (s - 1))) >> s


def sat(v, w):
    return int(min(max(v, -(1 << (w - 1))), (1 << (w - 1)) - 1))


def wrap11(v):
    return ((v + 1024) & 2047) - 1024


def data_run(count=260, announce=80, threshold=0):
    cfg = short_config(ffe=10, nxt=10, dfe=10, **{"0x4C": 1000})
    freeze_all(cfg)
    cfg.write(0x60, sum(d << 4 * p for p, d in enumerate(SKEW)))
    cfg.write(0x64, sum(p << 2 * i for i, p in enumerate(PAIR_MAP))
              | sum(b << 8 + i for i, b in enumerate(POLARITY)))
    cfg.write(0x54, threshold << 16 | 16)
    run = Run(cfg)
    rng = np.random.default_rng(17)
    run.model.set_coefficients(dfe=rng.integers(-(1 << 15), 1 << 15, (4, 24)))
    adc = rng.integers(-300, 300, (count, 4)).tolist()
    start = [int(T == announce) for T in range(count)]
    run.run(adc, [[0] * 4] * count, data_start=start)
    return run


def test_data_switch_and_rebuild():
    announce = 80
    run = data_run(announce=announce)
    states = run.loops["state"]
    assert states[announce] == 6 and states[announce + 1] == 7
    taps = run.model.export_dfe()
    s = np.array(run.streams["s"])      # window W holds s(W - 8)
    streams = {k: np.array(run.streams[k]) for k in ("e", "v", "x", "soft", "dec", "mode", "qualify")}
    data_seen = [0] * 4
    for p in range(4):
        start = announce + 32 - 12 - SKEW[p]
        x_hist = [int(streams["x"][n + 9, p]) for n in range(start - 24, start)]
        for n in range(start - 30, len(states) - 9):
            mode = streams["mode"][n + 9, p]
            if n < start:
                assert mode == 1, (p, n)
                continue
            assert mode == 2, (p, n)
            value = int(s[n + 8, p])
            sr = wrap11(value)
            level = 128 * (sr // 128) + 64
            feedback = sum(int(taps[p, k - 1]) * x_hist[-k] for k in range(1, 25))
            x = sat(value - sr + level - rnd(feedback, 11), 14)
            got = [int(streams[k][n + 9, p]) for k in ("e", "v", "x", "soft", "dec")]
            assert got == [sr - level, value - sr + level, x, sr, level // 64], (p, n)
            assert streams["qualify"][n + 9, p] == int(n >= start + 24), (p, n)
            x_hist.append(x)
            data_seen[p] += 1
    assert min(data_seen) > 100
    assert (np.abs(s[announce + 60:]) > 1024).any()


def test_deskew_map_and_polarity():
    run = data_run()
    soft = np.array(run.streams["soft"])    # window W holds index W - 9
    dec = np.array(run.streams["dec"])
    first = 12 + max(SKEW)
    for T, out in enumerate(run.out):
        assert out.rx_valid == (T >= first)
        if T < first:
            assert out.rx_soft == [0] * 4 and out.rx_dec == [0] * 4
            continue
        for lane, p in enumerate(PAIR_MAP):
            n = T - 12 - SKEW[p]
            value, level = int(soft[n + 9, p]), int(dec[n + 9, p])
            if POLARITY[lane]:
                value, level = min(-value, 8191), -level
            assert out.rx_soft[lane] == value, (T, lane)
            assert out.rx_dec[lane] == level, (T, lane)
        assert out.rx_erasure == [0] * 4


def test_polarity_saturates_soft():
    cfg = short_config(start=False, **{"0x4C": 0xFFFF, "0x64": 0xF00 | 0xE4})
    run = Run(cfg)
    ffe = np.zeros((4, 16), dtype=np.int64)
    ffe[:, 2:4] = 8191 << 8
    run.model.set_coefficients(ffe=ffe)
    run.run([[-1000, 1000, 0, -1000]] * 40, [[0] * 4] * 40)
    assert run.streams["soft"][-1].tolist() == [-8192, 8191, 0, -8192]
    last = run.out[-1]
    assert last.rx_soft == [8191, -8191, 0, 8191]
    assert last.rx_dec == [0] * 4
