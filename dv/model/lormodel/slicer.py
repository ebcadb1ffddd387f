"""Per-symbol slicer arithmetic of the three modes."""

from .fixed import rnd, sat, wrap

PAM2_LEVEL = 512
PAM16_STEP = 64
# DFE taps carry two fraction bits of the soft unit
DFE_FRACTION = 2
REBUILD_SHIFT = 9 + DFE_FRACTION


def slice_residual(s):
    """Returns (e, v, x, soft, dec)."""
    return s, 0, 0, s, 0


def slice_training(s, feedback):
    """PAM-2 with the DFE sum `feedback`. Returns (e, v, x, soft, dec, a)."""
    z = s - rnd(feedback, DFE_FRACTION)
    a = 1 if z >= 0 else -1
    v = PAM2_LEVEL * a
    return sat(z - v, 14), v, v, sat(z, 14), 8 * a, a


def slice_data(s, rebuild):
    """PAM-16 modulo slicer, `rebuild` the DFE sum over past x. Returns (e, v, x, soft, dec)."""
    reduced = wrap(s, 11)
    level = ((reduced >> 7) << 7) + PAM16_STEP
    v = s - reduced + level
    x = sat(v - rnd(rebuild, REBUILD_SHIFT), 14)
    return reduced - level, v, x, reduced, level >> 6
