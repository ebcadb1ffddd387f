"""Fixed-point helpers shared by the model and its tests."""

import numpy as np


def rnd(value, shift):
    if shift <= 0:
        return value
    return (value + (1 << (shift - 1))) >> shift


def rs(value, shift):
    """Rounds half away from zero, so a stream of steps carries no bias."""
    if shift <= 0:
        return value
    return (value + (1 << (shift - 1)) - (value < 0)) >> shift


def sat(value, width):
    high = (1 << (width - 1)) - 1
    low = -(1 << (width - 1))
    return high if value > high else low if value < low else value


def tz(value, shift):
    return value >> shift if value >= 0 else -((-value) >> shift)


def wrap(value, width):
    """Reads the low `width` bits of `value` as a signed number."""
    half = 1 << (width - 1)
    return ((value + half) & ((1 << width) - 1)) - half


# Array forms, for int64 arrays and a scalar shift or width

def rnd_array(value, shift):
    if shift <= 0:
        return value
    return (value + (1 << (shift - 1))) >> shift


def rs_array(value, shift):
    """rs of an array, with a shift of its own for every element."""
    return (value + ((1 << shift) >> 1) - ((value < 0) & (shift > 0))) >> shift


def sat_array(value, width):
    return np.maximum(np.minimum(value, (1 << (width - 1)) - 1), -(1 << (width - 1)))


def tz_array(value, shift):
    return np.where(value >= 0, value >> shift, -((-value) >> shift))


def leak_array(value, shift):
    if shift <= 0:
        return 0
    return tz_array(value, shift)
