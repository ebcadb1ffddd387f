"""Canceller shift and FFE line gap of a master-role realignment."""

import numpy as np

from .fixed import sat_array
from .slots import FFE_MAIN, PAIRS

GUARD = 8
TAIL_W = 12 + GUARD
TAIL_SHIFT = 2


class CancellerShift:
    """End guards and the head and tail boundary guard of every canceller."""

    def __init__(self, sizes):
        self.echo_guard = np.zeros(PAIRS, dtype=np.int64)
        self.boundary_guard = np.zeros(PAIRS, dtype=np.int64)
        self.next_guard = np.zeros(3 * PAIRS, dtype=np.int64)
        self.head = sizes.ec_head

    def apply(self, ec_head, ec_tail, near, forward, restore):
        """Moves every register by one tap, in place on the bank views."""
        head = self.head
        line = np.concatenate((ec_head, ec_tail), axis=1)
        moved, self.echo_guard = _move(line, forward, restore, self.echo_guard)

        # Head and tail boundary
        if forward:
            self.boundary_guard = line[:, head - 1].copy()
            moved[:, head] = sat_array(line[:, head - 1] >> TAIL_SHIFT, TAIL_W)
        else:
            last_head = line[:, head] << TAIL_SHIFT
            # A first tail tap that changed since the forward shift wins over the guard
            if restore:
                kept = sat_array(self.boundary_guard >> TAIL_SHIFT, TAIL_W)
                last_head = np.where(line[:, head] == kept, self.boundary_guard, last_head)
            moved[:, head - 1] = last_head

        ec_head[...] = moved[:, :head]
        ec_tail[...] = moved[:, head:]
        near[...], self.next_guard = _move(near, forward, restore, self.next_guard)


def _move(line, forward, restore, guard):
    """Line moved by one tap, and the register that left it as the new guard."""
    moved = np.empty_like(line)
    fill = guard if restore else 0
    if forward:
        leaving = line[:, -1].copy()
        moved[:, 1:] = line[:, :-1]
        moved[:, 0] = fill
    else:
        leaving = line[:, 0].copy()
        moved[:, :-1] = line[:, 1:]
        moved[:, -1] = fill
    return moved, leaving


def close_gap(line):
    """Inserts a zero behind the main tap of a Line that has just taken its newest entry.

    Ages up to the main tap stay, age M + 1 takes 0 and every older age takes
    the entry one age younger, so the oldest entry leaves.
    """
    head = line.head
    first = head - line.depth
    last = head - 1 - (FFE_MAIN + 1)
    line.buf[:, first:last] = line.buf[:, first + 1:last + 1].copy()
    line.buf[:, last] = 0
