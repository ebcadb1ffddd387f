"""Canceller shift and FFE line gap of a master-role realignment."""

import numpy as np

from .fixed import sat_array
from .slots import FFE_MAIN, PAIRS

GUARD = 8
HEAD_W = 18 + GUARD
TAIL_W = 12 + GUARD
TAIL_SHIFT = 2


class CancellerShift:
    """End guards and the kept head-tail difference of every canceller."""

    def __init__(self, sizes):
        self.echo_guard = np.zeros(PAIRS, dtype=np.int64)
        self.echo_kept = np.zeros(PAIRS, dtype=np.int64)
        self.next_guard = np.zeros(3 * PAIRS, dtype=np.int64)
        self.head = sizes.ec_head

    def apply(self, ec_head, ec_tail, near, forward, restore):
        """Moves every register by one tap, in place on the bank views."""
        head = self.head
        line = np.concatenate((ec_head, ec_tail), axis=1)
        moved, self.echo_guard = _move(line, forward, restore, self.echo_guard)

        # Head and tail boundary
        if forward:
            first_tail = sat_array(line[:, head - 1] >> TAIL_SHIFT, TAIL_W)
            moved[:, head] = first_tail
            self.echo_kept = line[:, head - 1] - (first_tail << TAIL_SHIFT)
        else:
            last_head = line[:, head] << TAIL_SHIFT
            if restore:
                last_head = sat_array(last_head + self.echo_kept, HEAD_W)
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
