"""Exact integer model of the echo and NEXT cancellers and their update ports."""

SLOTS = 3
PHASES = 4
GUARD = 8
COEF_W = 26
EST_W = 27
TX_W = 10


def to_signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def sat(value, width):
    return max(-(1 << (width - 1)), min((1 << (width - 1)) - 1, value))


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
        self.end_guard = 0
        self.boundary_guard = 0
        # Backward restores that took the boundary guard and that did not
        self.guard_taken = 0
        self.guard_refused = 0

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

    def shift(self, forward, restore):
        """Realignment move of every register by one tap, at a window edge.

        Forward, tap j takes tap j - 1, the first tail tap takes the last head
        tap scaled down to tail LSBs, and the old last head tap becomes the
        boundary guard. Backward, the last head tap takes the boundary guard
        when the move restores and the first tail tap still equals the guard
        scaled down, and the first tail tap scaled up otherwise. The register
        that leaves becomes the end guard, and the emptied end takes the end
        guard when the move restores and 0 otherwise.
        """
        old = list(self.regs)
        head = self.head_taps
        fill = self.end_guard if restore else 0
        if forward:
            new = [fill] + old[:-1]
            if head < self.taps:
                new[head] = self.head_to_tail(old[head - 1])
                self.boundary_guard = old[head - 1]
            self.end_guard = old[-1]
        else:
            new = old[1:] + [fill]
            if head < self.taps:
                new[head - 1] = old[head] << self.tail_shift
                if restore:
                    if old[head] == self.head_to_tail(self.boundary_guard):
                        new[head - 1] = self.boundary_guard
                        self.guard_taken += 1
                    else:
                        self.guard_refused += 1
            self.end_guard = old[0]
        self.regs = new

    def head_to_tail(self, value):
        return sat(value >> self.tail_shift, self.reg_w(self.head_taps))

    def exact(self, window):
        return self.partial.get(window, 0)

    def estimate(self, window):
        """Estimate of a window, held four windows later."""
        return sat(self.exact(window) << self.out_shift, EST_W)
