"""Partial-update LMS engine over one flat array of every coefficient register."""

import numpy as np

from .fixed import rs_array
from .slicer import DFE_FRACTION
from .slots import DFE_TAPS, FFE_MAIN, FFE_PRECURSOR, FFE_TAPS, PAIRS, PHASES, TX_AGE, PhaseTaps

GUARD = 8
GROUPS = ("ec_head", "ec_tail", "next", "ffe", "dfe")
WIDTHS = (18 + GUARD, 12 + GUARD, 14 + GUARD, 14 + GUARD, 12 + DFE_FRACTION + GUARD)
# Regressor ages in window T. The model's FFE line has already taken xf(T-5)
# when the engine reads it, so xf(T-9-k) sits at age 4+k there, one more than
# the RTL line.
FFE_AGE = 4


class Bank:
    """Every coefficient register, with one view per group."""

    def __init__(self, sizes):
        shapes = ((PAIRS, sizes.ec_head), (PAIRS, sizes.ec_tail), (3 * PAIRS, sizes.next_taps),
                  (PAIRS, FFE_TAPS), (PAIRS, DFE_TAPS))
        self.offsets = []
        total = 0
        for rows, cols in shapes:
            self.offsets.append(total)
            total += rows * cols
        self.shapes = shapes
        self.flat = np.zeros(total, dtype=np.int64)

    def view(self, group, flat=None):
        number = GROUPS.index(group)
        rows, cols = self.shapes[number]
        start = self.offsets[number]
        return (self.flat if flat is None else flat)[start:start + rows * cols].reshape(rows, cols)

    def index(self, group, row, col):
        number = GROUPS.index(group)
        return self.offsets[number] + row * self.shapes[number][1] + col


class PhasePlan:
    """Taps of one round phase with their error pair, group and regressor position.

    Regressor positions are flat offsets into the delay line buffers, relative
    to the line head, so one gather per source serves every tap.
    """

    def __init__(self, bank, sizes, phase, tx_cols, xf_cols, ring_size, aggressor):
        taps = PhaseTaps(sizes)
        index, pair, group, sign, precursor = [], [], [], [], []
        tx_offset, xf_offset, dfe_rows, dfe_columns = [], [], [], []

        def add(group_name, row, col, error_pair, negate=False, is_precursor=False):
            index.append(bank.index(group_name, row, col))
            pair.append(error_pair)
            group.append(GROUPS.index(group_name))
            sign.append(-1 if negate else 1)
            precursor.append(is_precursor)

        for j in taps.echo[phase]:
            for p in range(PAIRS):
                if j < sizes.ec_head:
                    add("ec_head", p, j, p)
                else:
                    add("ec_tail", p, j - sizes.ec_head, p)
                tx_offset.append(p * tx_cols - 1 - (TX_AGE + j))
        for j in taps.next[phase]:
            for c in range(3 * PAIRS):
                add("next", c, j, c // 3)
                tx_offset.append(int(aggressor[c]) * tx_cols - 1 - (TX_AGE + j))
        for k in taps.ffe[phase]:
            if k == FFE_MAIN:
                continue
            for p in range(PAIRS):
                add("ffe", p, k, p, negate=True, is_precursor=k == FFE_PRECURSOR)
                xf_offset.append(p * xf_cols - 1 - (FFE_AGE + k))
        for k in taps.dfe[phase]:
            for p in range(PAIRS):
                add("dfe", p, k - 1, p)
                dfe_rows.append(p * ring_size)
                dfe_columns.append(k - 1)

        self.index = np.array(index, dtype=np.int64)
        self.pair = np.array(pair, dtype=np.int64)
        self.group = np.array(group, dtype=np.int64)
        self.sign = np.array(sign, dtype=np.int64)
        self.precursor = np.array(precursor, dtype=bool)
        self.position = {flat: number for number, flat in enumerate(index)}
        # Lookup key of the per-window enable table: group and pair, with the
        # FFE precursor as a sixth group so that the reference pair can skip it
        self.key = np.where(precursor, len(GROUPS), self.group) * PAIRS + self.pair
        self.tx_offset = np.array(tx_offset, dtype=np.int64)
        self.xf_offset = np.array(xf_offset, dtype=np.int64)
        self.dfe_rows = np.array(dfe_rows, dtype=np.int64)
        self.dfe_columns = np.array(dfe_columns, dtype=np.int64)
        width = np.array(WIDTHS, dtype=np.int64)[self.group]
        self.high = (1 << (width - 1)) - 1
        self.low = -(1 << (width - 1))


def build_plans(bank, sizes, tx_cols, xf_cols, ring_size, aggressor):
    return [PhasePlan(bank, sizes, phase, tx_cols, xf_cols, ring_size, aggressor)
            for phase in range(PHASES)]


def enable_table(enabled, qualify, ref_pair):
    """Per group and pair, whether an update is applied this window."""
    table = np.zeros((len(GROUPS) + 1, PAIRS), dtype=bool)
    for group, on in enumerate(enabled):
        if on:
            table[group] = qualify
    table[len(GROUPS)] = table[GROUPS.index("ffe")]
    table[len(GROUPS), ref_pair] = False
    return table.ravel()


def gain_exponents(gains):
    """Canceller step offset per pair, msb(g) - 8, and -8 for a zero gain."""
    return np.array([int(g).bit_length() - 1 - 8 if g > 0 else -8 for g in gains], dtype=np.int64)


def update(plan, flat, error, table, shift, leak, regressor, exponent=None):
    """New values of the plan's taps: the full register, or the old one where skipped.

    With `exponent` the echo and NEXT shifts of each pair are offset by its
    gain exponent, clamped to [0, 31].
    """
    on = table[plan.key]
    if not on.any():
        return None
    old = flat[plan.index]
    mu = shift[plan.group]
    if exponent is not None:
        canceller = plan.group < GROUPS.index("ffe")
        mu = np.clip(mu + np.where(canceller, exponent[plan.pair], 0), 0, 31)
    step = rs_array(error[plan.pair] * regressor, mu)
    new = old + plan.sign * step
    if leak.any():
        # A shift of 63 clears every int64 magnitude, which is a leak of 0
        lam = np.where(leak > 0, leak, 63)[plan.group]
        magnitude = np.abs(old) >> lam
        new -= np.where(old < 0, -magnitude, magnitude)
    new = np.minimum(np.maximum(new, plan.low), plan.high)
    return np.where(on, new, old)
