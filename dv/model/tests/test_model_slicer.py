import numpy as np
import pytest

from model_drive import Run, freeze_all, short_config
from lormodel.slicer import slice_data, slice_residual, slice_training


def test_residual():
    assert slice_residual(-77) == (-77, 0, 0, -77, 0)


@pytest.mark.parametrize("s,feedback,expected", [
    (600, 0, (88, 512, 512, 600, 8, 1)),
    (0, 0, (-512, 512, 512, 0, 8, 1)),
    (-1, 0, (511, -512, -512, -1, -8, -1)),
    (100, 1200, (312, -512, -512, -200, -8, -1)),
    (100, 1202, (311, -512, -512, -201, -8, -1)),
    (100, 1201, (312, -512, -512, -200, -8, -1)),
    (8191, -196608, (8191, 512, 512, 8191, 8, 1)),
    (-8192, 160000, (-8192, -512, -512, -8192, -8, -1)),
])
def test_training(s, feedback, expected):
    assert slice_training(s, feedback) == expected


@pytest.mark.parametrize("s,sr,level", [
    (0, 0, 64), (63, 63, 64), (127, 127, 64), (128, 128, 192), (-1, -1, -64),
    (-128, -128, -64), (-129, -129, -192), (1023, 1023, 960), (1024, -1024, -960),
    (-1024, -1024, -960), (-1025, 1023, 960), (2047, -1, -64), (2048, 0, 64),
    (8191, -1, -64), (-8192, 0, 64), (3000, 952, 960),
])
def test_data_reduction(s, sr, level):
    e, v, x, soft, dec = slice_data(s, 0)
    assert soft == sr
    assert e == sr - level
    assert -64 <= e < 64
    assert v == s - sr + level
    assert dec * 64 == level and dec % 2 == 1 and -15 <= dec <= 15
    assert x == v


def test_data_rebuild_rounds_and_saturates():
    # v = 64, sum = 4000 -> rnd(4000, 11) = 2
    assert slice_data(0, 4000)[2] == 62
    assert slice_data(0, -1023)[2] == 64
    assert slice_data(0, -1024)[2] == 64
    assert slice_data(0, -1025)[2] == 65
    assert slice_data(0, -(1 << 26))[2] == 8191


def _training_run(count, dfe):
    cfg = short_config(ffe=100000)
    freeze_all(cfg)
    cfg.write(0x4C, 256)
    run = Run(cfg)
    run.model.set_coefficients(dfe=dfe)
    rng = np.random.default_rng(9)
    adc = rng.integers(-80, 80, (count, 4)).tolist()
    run.run(adc, [[0] * 4] * count)
    return run


def test_training_with_dfe():
    rng = np.random.default_rng(2)
    dfe = rng.integers(-(1 << 14), 1 << 14, (4, 24))
    run = _training_run(400, dfe)
    taps = dfe >> 8
    states = run.loops["state"]
    s = run.stream("s", 8)
    # slicer streams from index -9 on
    streams = {name: np.array(run.streams[name])
               for name in ("a", "e", "soft", "dec", "v", "x", "mode", "qualify")}
    trained = 0
    history = np.ones((4, 24), dtype=np.int64)
    for T in range(len(states)):
        n = T - 9
        if n + 8 < 0:
            continue
        mode = streams["mode"][T]
        if states[n + 8] < 3:
            assert np.all(mode == 0)
            assert np.all(streams["a"][T] == 1)
            continue
        assert np.all(mode == 1)
        # the slicer runs on indices before 0 too, where s is still 0
        z = (s[n] if n >= 0 else 0) - (((taps * history).sum(axis=1) + 2) >> 2)
        a = np.where(z >= 0, 1, -1)
        assert np.array_equal(streams["a"][T], a)
        assert np.array_equal(streams["e"][T], np.clip(z - 512 * a, -8192, 8191))
        assert np.array_equal(streams["soft"][T], np.clip(z, -8192, 8191))
        assert np.array_equal(streams["dec"][T], 8 * a)
        assert np.array_equal(streams["v"][T], 512 * a)
        assert np.array_equal(streams["x"][T], 512 * a)
        assert np.all(streams["qualify"][T] == int(n >= 0))
        history = np.concatenate((a[:, None], history[:, :-1]), axis=1)
        trained += 1
    assert trained > 300
    assert (streams["a"] == -1).any()


def test_mode_follows_state_of_window_n_plus_8():
    cfg = short_config(echo=20, ffe=1000)
    freeze_all(cfg)
    run = Run(cfg)
    run.run([[5] * 4] * 60, [[0] * 4] * 60)
    states = run.loops["state"]
    assert states[21] == 2 and states[22] == 3
    modes = run.stream("mode", 9)[:, 0].tolist()
    assert modes[:14] == [0] * 14
    assert modes[14:] == [1] * (len(modes) - 14)
    # residual indices are qualified only when sliced in the echo state
    qualify = run.stream("qualify", 9)[:, 0].tolist()
    assert qualify[:14] == [int(states[n + 8] == 2) for n in range(14)]
