"""Tap counts and the constant LMS slot table."""

from dataclasses import dataclass

import numpy as np

SLOTS = 3
PHASES = 4
TAPS_PER_LANE = SLOTS * PHASES
PAIRS = 4
FFE_TAPS = 16
DFE_TAPS = 24
FFE_MAIN = 4
FFE_PRECURSOR = 3
FFE_CLASS_FIRST = (0, 5, 10)
# Canceller regressor age of tap 0: error latency plus the FFE main tap
TX_AGE = 9 + FFE_MAIN


def ffe_class(tap):
    return 0 if tap < 5 else 1 if tap < 10 else 2


@dataclass(frozen=True)
class Sizes:
    ec_taps: int
    ec_head: int
    next_taps: int

    @classmethod
    def build(cls, reduced=False):
        return cls(32, 8, 12) if reduced else cls(224, 32, 48)

    @property
    def ec_tail(self):
        return self.ec_taps - self.ec_head

    @property
    def tx_depth(self):
        return self.ec_taps + TX_AGE

    def ec_class_size(self, slot):
        return (self.ec_taps + SLOTS - 1 - slot) // SLOTS

    @property
    def lanes_per_pair(self):
        return (self.ec_taps + FFE_TAPS) // TAPS_PER_LANE

    @property
    def lanes_per_next(self):
        return self.next_taps // TAPS_PER_LANE


@dataclass(frozen=True)
class SlotEntry:
    lane: int
    phase: int
    slot: int


def echo_entry(sizes, pair, tap):
    u = tap // SLOTS
    return SlotEntry(sizes.lanes_per_pair * pair + u // PHASES, u % PHASES, tap % SLOTS)


def ffe_entry(sizes, pair, tap):
    c = ffe_class(tap)
    u = sizes.ec_class_size(c) + tap - FFE_CLASS_FIRST[c]
    return SlotEntry(sizes.lanes_per_pair * pair + u // PHASES, u % PHASES, c)


def next_entry(sizes, canceller, tap):
    u = tap // SLOTS
    base = PAIRS * sizes.lanes_per_pair + sizes.lanes_per_next * canceller
    return SlotEntry(base + u // PHASES, u % PHASES, tap % SLOTS)


def dfe_entry(pair, tap):
    """DFE tap numbers run from 1 to 24. Lanes are the add-only DFE lanes."""
    v = DFE_TAPS * pair + tap - 1
    cycle = v % TAPS_PER_LANE
    return SlotEntry(v // TAPS_PER_LANE, cycle // SLOTS, v % SLOTS)


class PhaseTaps:
    """Tap indices of every group, split by round phase."""

    def __init__(self, sizes):
        self.echo = []
        self.ffe = []
        self.next = []
        self.dfe = []
        for phase in range(PHASES):
            echo = [j for j in range(sizes.ec_taps) if echo_entry(sizes, 0, j).phase == phase]
            ffe = [k for k in range(FFE_TAPS) if ffe_entry(sizes, 0, k).phase == phase]
            nxt = [j for j in range(sizes.next_taps) if next_entry(sizes, 0, j).phase == phase]
            dfe = [k for k in range(1, DFE_TAPS + 1) if dfe_entry(0, k).phase == phase]
            self.echo.append(np.array(echo, dtype=np.int64))
            self.ffe.append(np.array(ffe, dtype=np.int64))
            self.next.append(np.array(nxt, dtype=np.int64))
            self.dfe.append(np.array(dfe, dtype=np.int64))
