"""Transmit delay lines with their line offset, and the FFE line gap of a master-role realignment."""

from collections import deque

import numpy as np

from .follower import LINE_OFFSET_MAX
from .history import Line
from .slots import FFE_MAIN, PAIRS

# Look-ahead R of the input buffer in front of every line
LINE_AHEAD = 2
# f[T - 3] sets the offset held in window T + 1
TARGET_DELAY = 4


class TransmitLines:
    """The four transmit lines, read through the line offset o_line.

    We keep the plain word history and read it R + o_line ages back, which is
    what a line that holds or advances two places at every move holds, since
    the offset moves by at most one place per window.
    """

    def __init__(self, depth):
        self.words = Line(PAIRS, depth + LINE_AHEAD + LINE_OFFSET_MAX)
        self.offset = 0
        self.targets = deque([0] * TARGET_DELAY, maxlen=TARGET_DELAY)

    @property
    def skip(self):
        return LINE_AHEAD + self.offset

    def take(self, target, words):
        """f[T] and t(T) of window T."""
        self.targets.append(target)
        self.words.push(words)

    def recent(self, count):
        """Line ages count-1 down to 0 held in this window, oldest first."""
        head = self.words.head - self.skip
        return self.words.buf[:, head - count:head]

    def gather(self, offsets):
        """Line entries at flat offsets from the current line age 0 position."""
        return self.words.buf.ravel()[offsets + self.words.head - self.skip]

    def advance(self):
        """o_line[T+1] = o_line[T] + sgn(f[T-3] - o_line[T])."""
        self.offset += int(np.sign(self.targets[0] - self.offset))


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
