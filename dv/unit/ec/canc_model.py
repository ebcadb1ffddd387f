"""Exact integer model of the transmit lines, the echo and NEXT cancellers and their update ports."""

SLOTS = 3
PHASES = 4
GUARD = 8
COEF_W = 26
EST_W = 27
TX_W = 10
# Line look-ahead, offset range and the delay from the follower position to
# the offset step
LINE_AHEAD = 2
LINE_OFFSET_MAX = 2
TARGET_DELAY = 3


def to_signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def sat(value, width):
    return max(-(1 << (width - 1)), min((1 << (width - 1)) - 1, value))


def sign(value):
    return (value > 0) - (value < 0)


class TxLine:
    """Transmit words, follower positions and the line offset of every window.

    Word t(n) is captured at the edge into window n. In window T the line
    offset is o[T], with o[T + 1] = o[T] + sgn(f[T - 3] - o[T]) and f[T] the
    follower position held in window T (0 before window 0 and at reset), and
    line age a holds t(T - 2 - o[T] - a).
    """

    def __init__(self, pairs):
        self.words = [{} for _ in range(pairs)]
        self.targets = {}
        self.offsets = [0]

    def set_words(self, index, words):
        for pair, word in enumerate(words):
            self.words[pair][index] = word

    def set_target(self, window, target):
        assert -LINE_OFFSET_MAX <= target <= LINE_OFFSET_MAX
        self.targets[window] = target

    def offset(self, window):
        if window <= 0:
            return 0
        while len(self.offsets) <= window:
            last = len(self.offsets) - 1
            due = self.targets.get(last - TARGET_DELAY, 0)
            self.offsets.append(self.offsets[last] + sign(due - self.offsets[last]))
        return self.offsets[window]

    def word(self, pair, window, age):
        index = window - LINE_AHEAD - self.offset(window) - age
        return self.words[pair].get(index, 0) if index >= 0 else 0


class Canceller:
    """One canceller: its tap registers and the estimates of every window.

    A tap register is updated at the end of the cycle in which the update
    port writes it, and the lanes read tap j in slot j % 3 of every window, so
    the estimate of window n uses each tap as it stood in that slot.
    """

    def __init__(self, taps, head_taps, head_w, tail_w, tail_shift, out_shift, lms_lanes):
        self.taps = taps
        self.head_taps = head_taps
        self.head_w = head_w
        self.tail_w = tail_w
        self.tail_shift = tail_shift
        self.out_shift = out_shift
        self.lms_lanes = lms_lanes
        self.lanes = (taps + SLOTS - 1) // SLOTS
        self.regs = [0] * taps
        self.partial = {}

    def reg_w(self, tap):
        return (self.head_w if tap < self.head_taps else self.tail_w) + GUARD

    def weight(self, tap):
        return 1 if tap < self.head_taps else 1 << self.tail_shift

    def stated(self, tap):
        return self.regs[tap] >> GUARD

    def tap_at(self, lane, slot):
        """Tap index in a multiply lane and slot, or None."""
        if lane >= self.lanes:
            return None
        tap = SLOTS * lane + slot
        return tap if tap < self.taps else None

    def presented(self, lms_lane, phase, slot):
        """Full register the update port shows, as an unsigned CoefW word."""
        tap = self.tap_at(PHASES * lms_lane + phase, slot)
        value = 0 if tap is None else self.regs[tap]
        return value & ((1 << COEF_W) - 1)

    def written_tap(self, lms_lane, phase, slot):
        return self.tap_at(PHASES * lms_lane + (phase - 1) % PHASES, slot)

    def read_slot(self, window, slot, tx_word):
        """Lanes read the taps of this slot; tx_word(age) gives t(window - age)."""
        total = self.partial.get(window, 0)
        for tap in range(slot, self.taps, SLOTS):
            total += self.stated(tap) * tx_word(tap) * self.weight(tap)
        self.partial[window] = total

    def write(self, lms_lane, phase, slot, word):
        tap = self.written_tap(lms_lane, phase, slot)
        if tap is not None:
            self.regs[tap] = to_signed(word, self.reg_w(tap))
        return tap

    def exact(self, window):
        return self.partial.get(window, 0)

    def estimate(self, window):
        """Estimate of a window, held four windows later."""
        return sat(self.exact(window) << self.out_shift, EST_W)
