"""Deskew FIFOs, pair map and polarity on the PCS side."""

from collections import deque

import numpy as np

from .slots import PAIRS

SOFT_MAX = 8191
# Written entries kept for a read, enough for the largest depth of 14 plus the spare entry
KEPT = 32
PLACEHOLDER = (0, 0, 1)


def map_lanes(entry, pair_map, polarity):
    """Per-lane soft values, decisions and erasures of one per-pair entry."""
    soft, dec, erasure = [], [], []
    for lane in range(PAIRS):
        value, level, erased = (int(v) for v in entry[:, pair_map[lane]])
        if polarity[lane]:
            value, level = min(-value, SOFT_MAX), -level
        soft.append(value)
        dec.append(level)
        erasure.append(erased)
    return soft, dec, erasure


class OutputSide:
    """The four FIFOs share their writes, and each counts its own unread entries.

    Every entry is written to all four FIFOs at once, so one list of written
    entries serves them all, and a read of pair p takes the entry unread[p]
    places from the newest. Realigning to the newest D_p + 1 entries may read
    entries again, as the RAM still holds them.
    """

    def __init__(self):
        # The RAM starts out zero, so a read past the first write gives zeros
        empty = np.zeros((3, PAIRS), dtype=np.int64)
        self.written = deque([empty] * KEPT, maxlen=KEPT)
        self.total = 0
        self.unread = [0] * PAIRS
        self.aligning = True
        self.last_depth = None
        self.first = None
        self.second = None

    def edge(self, entries, depth):
        """Window edge: the read, the writes, and a second read at the next slot-0 edge.

        entries is the list of per-pair entries written at this edge, each a
        3 x PAIRS array of soft value, decision and erasure, and depth the
        FIFO depth D_p of every pair. Sets first and second to the per-pair
        entries read, or None.
        """
        depth = list(depth)

        # The FIFOs take the same writes, so every pair holds its D_p + 1 entries
        # once the deepest one does. A depth change that leaves a pair short puts
        # the output side back to aligning, as before the first read.
        filled = self.total >= max(depth) + 1
        if filled and (self.aligning or depth != self.last_depth):
            self.unread = [d + 1 for d in depth]
        self.aligning = not filled
        self.last_depth = depth

        self.first = self.second = None
        if not self.aligning and all(u >= d + 1 for u, d in zip(self.unread, depth)):
            self.first = self._read()
        for entry in entries:
            self.written.append(entry)
            self.total += 1
            self.unread = [u + 1 for u in self.unread]
        if self.first is not None and all(u >= d + 2 for u, d in zip(self.unread, depth)):
            self.second = self._read()

    def _read(self):
        entry = np.array([self.written[-u][:, p] for p, u in enumerate(self.unread)]).T
        self.unread = [u - 1 for u in self.unread]
        return entry
