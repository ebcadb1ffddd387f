"""Delay lines and index rings for the model's per-window history."""

import numpy as np


class Line:
    """Shift register of one value per window and row, read by age."""

    def __init__(self, rows, depth, chunk=8192):
        self.depth = depth
        self.buf = np.zeros((rows, depth + chunk), dtype=np.int64)
        self.head = depth

    def push(self, values):
        if self.head == self.buf.shape[1]:
            self.buf[:, :self.depth] = self.buf[:, self.head - self.depth:self.head]
            self.head = self.depth
        self.buf[:, self.head] = values
        self.head += 1

    def recent(self, count):
        """Ages count-1 down to 0, oldest first."""
        return self.buf[:, self.head - count:self.head]

    def ages(self, age):
        return self.buf[:, self.head - 1 - age]


class Ring:
    """Values per symbol index, kept for the last `size` indices."""

    def __init__(self, rows, size=512, fill=0, data=None):
        self.mask = size - 1
        self.data = np.full((rows, size), fill, dtype=np.int64) if data is None else data

    def __setitem__(self, index, values):
        self.data[:, index & self.mask] = values

    def __getitem__(self, index):
        return self.data[:, index & self.mask]

    def gather(self, indices):
        return self.data[:, indices & self.mask]
