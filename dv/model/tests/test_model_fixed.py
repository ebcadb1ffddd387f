import numpy as np

from lormodel.fixed import leak_array, rnd, rnd_array, sat, sat_array, tz, tz_array, wrap


def test_rnd_rounds_halves_up():
    assert rnd(3, 1) == 2
    assert rnd(-3, 1) == -1
    assert rnd(-5, 2) == -1
    assert rnd(-6, 2) == -1
    assert rnd(-7, 2) == -2
    assert rnd(1023, 9) == 2
    assert rnd(-1, 0) == -1


def test_sat_bounds():
    assert sat(8191, 14) == 8191
    assert sat(8192, 14) == 8191
    assert sat(-8193, 14) == -8192
    assert sat(-5, 14) == -5


def test_tz_shifts_toward_zero():
    assert tz(7, 1) == 3
    assert tz(-7, 1) == -3
    assert tz(-1, 4) == 0
    assert tz(-16, 4) == -1


def test_wrap_reads_low_bits_signed():
    assert wrap(2047, 11) == -1
    assert wrap(1024, 11) == -1024
    assert wrap(-1025, 11) == 1023
    assert wrap(3000, 11) == 3000 - 2048


def test_array_forms_match_scalars():
    rng = np.random.default_rng(3)
    values = rng.integers(-(1 << 30), 1 << 30, 2000)
    for shift in (0, 1, 5, 12):
        assert rnd_array(values, shift).tolist() == [rnd(int(v), shift) for v in values]
        assert tz_array(values, shift).tolist() == [tz(int(v), shift) for v in values]
    assert sat_array(values, 20).tolist() == [sat(int(v), 20) for v in values]
    assert np.all(leak_array(values, 0) == 0)
    assert leak_array(values, 3).tolist() == [tz(int(v), 3) for v in values]


def test_floor_division_reference():
    # Python's >> floors, which the spec's rnd and sat formulas rely on
    for v in range(-40, 40):
        for s in range(1, 5):
            assert rnd(v, s) == int(np.floor(v / 2**s + 0.5))
