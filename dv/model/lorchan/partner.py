"""Link partner transmitter: silence, PAM-2 training and precoded PAM-16."""

import numpy as np

NUM_PAIRS = 4
DFE_TAPS = 24
TRAIN_SOFT = 512
LEVEL_SOFT = 64
MODULUS = 2048
# Exported taps are in quarter soft units, the double-precision ones in soft units
DFE_FRACTION = 2
REBUILD_SHIFT = 9 + DFE_FRACTION
FLOAT_SHIFT = REBUILD_SHIFT - DFE_FRACTION

# Receive path offsets that place the partner's first precoded symbol
ANNOUNCE_LEAD = 32
LATENCY_OUT = 11
FFE_MAIN_TAP = 4

BLOCK = 1 << 16


def precode_fixed(level, history, taps):
    """x = mod2048(64 a - rnd(sum b_k x(n-k), 11)) with integer taps."""
    feedback = int(np.dot(taps, history))
    value = LEVEL_SOFT * level - ((feedback + (1 << (REBUILD_SHIFT - 1))) >> REBUILD_SHIFT)
    return ((value + MODULUS // 2) % MODULUS) - MODULUS // 2


def precode_float(level, history, taps):
    value = LEVEL_SOFT * level - float(np.dot(taps, history)) / (1 << FLOAT_SHIFT)
    return ((value + MODULUS / 2) % MODULUS) - MODULUS / 2


class Partner:
    """Symbols launched by the far end, indexed by partner symbol k."""

    def __init__(self, channel, seed):
        self._channel = channel
        self._seed = seed
        self.sent = np.zeros((NUM_PAIRS, BLOCK))
        self.levels = np.zeros((NUM_PAIRS, BLOCK), dtype=np.int64)
        self.generated = -1
        self.train_start = None
        self.data_start = [None] * NUM_PAIRS
        self.taps = None
        self.announce_window = None
        self._blocks = {}
        self._silent = []
        self._forced = []

    # Level sources
    def _block(self, index):
        if index not in self._blocks:
            rng = np.random.default_rng([self._seed, 5, index])
            train = np.where(rng.integers(0, 2, (NUM_PAIRS, BLOCK)) == 1, 1, -1)
            data = 2 * rng.integers(0, 16, (NUM_PAIRS, BLOCK)) - 15
            self._blocks = {index: (train, data)}
        return self._blocks[index]

    def _levels(self, start, stop):
        index, offset = divmod(start, BLOCK)
        if offset + stop - start <= BLOCK:
            block_train, block_data = self._block(index)
            return block_train[:, offset:offset + stop - start], block_data[:, offset:offset + stop - start]
        train = np.zeros((NUM_PAIRS, stop - start), dtype=np.int64)
        data = np.zeros_like(train)
        position = start
        while position < stop:
            index, offset = divmod(position, BLOCK)
            count = min(stop - position, BLOCK - offset)
            block_train, block_data = self._block(index)
            train[:, position - start:position - start + count] = block_train[:, offset:offset + count]
            data[:, position - start:position - start + count] = block_data[:, offset:offset + count]
            position += count
        return train, data

    def _grow(self, size):
        if size <= self.sent.shape[1]:
            return
        capacity = self.sent.shape[1]
        while capacity < size:
            capacity *= 2
        for name in ("sent", "levels"):
            old = getattr(self, name)
            new = np.zeros((NUM_PAIRS, capacity), dtype=old.dtype)
            new[:, :old.shape[1]] = old
            setattr(self, name, new)

    # Quiet spans and forced levels, both set before the symbols are launched
    def silence(self, spans):
        """No signal from partner symbol first to stop - 1, per pair (first, stop)."""
        for pair, (first, stop) in enumerate(spans):
            if first <= self.generated:
                raise ValueError(f"pair {pair}: symbol {first} is already launched")
            self._silent.append((pair, first, stop))

    def force_levels(self, pair, first, levels):
        """Sends `levels` from data symbol `first` on instead of random ones."""
        if first <= self.generated:
            raise ValueError(f"pair {pair}: symbol {first} is already launched")
        self._forced.append((pair, first, np.asarray(levels, dtype=np.int64)))

    def _silent_mask(self, pair, start, stop):
        mask = np.zeros(stop - start, dtype=bool)
        for silent_pair, first, last in self._silent:
            if silent_pair == pair:
                mask[max(first, start) - start:max(min(last, stop), start) - start] = True
        return mask

    def _level(self, pair, k, drawn):
        for forced_pair, first, levels in self._forced:
            if forced_pair == pair and first <= k < first + levels.size:
                return int(levels[k - first])
        return drawn

    def start_training(self, symbol):
        if self.train_start is None:
            self.train_start = max(symbol, self.generated + 1)

    # Launch symbols up to and including k = last
    def launch(self, last):
        if last <= self.generated:
            return
        start = self.generated + 1
        if last == start and self.taps is None:
            self._launch_training(start)
            return
        self._grow(last + 1)
        train, data = self._levels(start, last + 1)
        begin = last + 1 if self.train_start is None else max(self.train_start, start)
        for pair in range(NUM_PAIRS):
            switch = self.data_start[pair]
            switch = last + 1 if switch is None else min(max(switch, begin), last + 1)
            span = slice(begin - start, switch - start)
            self.levels[pair, begin:switch] = 8 * train[pair, span]
            self.sent[pair, begin:switch] = TRAIN_SOFT * train[pair, span]
            if self._silent and switch > begin:
                quiet = self._silent_mask(pair, begin, switch)
                self.levels[pair, begin:switch][quiet] = 0
                self.sent[pair, begin:switch][quiet] = 0.0
            fixed = switch <= last and np.issubdtype(self.taps.dtype, np.integer)
            silent = self._silent_mask(pair, switch, last + 1) if self._silent else None
            for k in range(switch, last + 1):
                if silent is not None and silent[k - switch]:
                    self.levels[pair, k] = 0
                    self.sent[pair, k] = 0.0
                    continue
                history = self.sent[pair, max(k - DFE_TAPS, 0):k][::-1]
                history = np.pad(history, (0, DFE_TAPS - history.size))
                level = self._level(pair, k, int(data[pair, k - start]))
                self.levels[pair, k] = level
                if fixed:
                    self.sent[pair, k] = precode_fixed(level, history, self.taps[pair])
                else:
                    self.sent[pair, k] = precode_float(level, history, self.taps[pair])
        self.generated = last

    def _launch_training(self, k):
        """Fast path for one symbol before any switch is planned."""
        if k >= self.sent.shape[1]:
            self._grow(k + 1)
        if self.train_start is not None and k >= self.train_start:
            index, offset = divmod(k, BLOCK)
            signs = self._block(index)[0][:, offset].copy()
            for pair in range(NUM_PAIRS):
                if self._silent and self._silent_mask(pair, k, k + 1)[0]:
                    signs[pair] = 0
            self.levels[:, k] = 8 * signs
            self.sent[:, k] = TRAIN_SOFT * signs
        self.generated = k

    def announce(self, taps, skew=(0, 0, 0, 0), earliest=None, main_tap=None):
        """Plan the switch to precoded data and return the window T_a.

        The PCS must pulse pcs_data_start_i so that it is sampled with word
        T_a. Pair p then slices data from index n = T_a + 21 - skew[p], whose
        decision is taken on ADC word n - main_tap (the FFE main tap, 4 unless
        given). The partner starts precoding at the symbol whose main cursor
        falls in that word.
        """
        main_tap = FFE_MAIN_TAP if main_tap is None else main_tap
        taps = np.asarray(taps)
        if taps.shape != (NUM_PAIRS, DFE_TAPS):
            raise ValueError("taps must be 4 x 24, pair 0 first")
        self.taps = taps.copy()
        window = self._channel.next_word if earliest is None else earliest
        while True:
            first = []
            for pair in range(NUM_PAIRS):
                index = window + ANNOUNCE_LEAD - LATENCY_OUT - skew[pair]
                first.append(self._channel.cursor_symbol(index - main_tap, pair))
            if min(first) > self.generated:
                break
            window += 1
        self.data_start = first
        self.announce_window = window
        return window
