"""Master-role output follower, loop limit, phase acquisition, realignment events and range block."""

from dataclasses import dataclass

from .fixed import wrap
from .slots import FFE_MAIN

POSITION_W = 14
POSITION_MASK = (1 << POSITION_W) - 1
CODE_W = 10
CODE_MASK = (1 << CODE_W) - 1
PHI_POSITION_LSB = 14
CROSS_HYSTERESIS = 16
# phi may lead o by DEADBAND + LEAD_MARGIN codes, one more than a crossing needs
LEAD_MARGIN = CROSS_HYSTERESIS + 1
SLEW_TIMER_MAX = 255
# Whole-symbol positions the transmit lines can follow
LINE_OFFSET_MAX = 2
WHOLE_W = POSITION_W - CODE_W

# Delays of each consumer from the window C that first holds the new code
FFE_INPUT_LATENCY = 6
ERROR_LATENCY = 9
SHIFT_DELAY = 4
BLOCK_FIRST = SHIFT_DELAY - 2
BLOCK_LAST = SHIFT_DELAY + 36 + FFE_MAIN
CARRY_FIRST = SHIFT_DELAY - 2
CARRY_LAST = SHIFT_DELAY - 1
FFE_DELAY = SHIFT_DELAY + FFE_INPUT_LATENCY + FFE_MAIN
OUTPUT_DELAY = SHIFT_DELAY + ERROR_LATENCY + FFE_MAIN
LAST_CONSUMER = max(BLOCK_LAST, FFE_DELAY, OUTPUT_DELAY)
# The code holds until the output side has seen the realignment
CROSS_HOLD = OUTPUT_DELAY + 1


@dataclass(frozen=True)
class Realignment:
    """ted_all_realign_q as held in window C."""
    window: int
    forward: bool

    @property
    def shift_window(self):
        return self.window + SHIFT_DELAY

    def blocks(self, T):
        return self.window + BLOCK_FIRST <= T <= self.window + BLOCK_LAST

    def carries(self, T):
        return self.window + CARRY_FIRST <= T <= self.window + CARRY_LAST

    def done(self, T):
        return T > self.window + LAST_CONSUMER


class Follower:
    """Position o, slew timer, hold counter and acquisition, as held in one window."""

    def __init__(self):
        self.clear()

    def clear(self):
        self.position = 0
        self.timer = 0
        self.hold = 0
        self.count = 0
        self.acquired = False
        # Direction of the last crossing, +1 forward, -1 backward, 0 none near the boundary
        self.last = 0

    def restart(self):
        """Start-up restart. The hold keeps a crossing away until the line has walked back."""
        self.clear()
        self.hold = CROSS_HOLD

    @property
    def code(self):
        return self.position & CODE_MASK

    @property
    def whole(self):
        """f, the whole-symbol part o[13:10] read as a signed number."""
        return wrap(self.position >> CODE_W, WHOLE_W)

    def limit(self, phi, deadband):
        """phi' clamped to within DEADBAND + 17 codes of o. Returns it and whether it clamped."""
        lead = deadband + LEAD_MARGIN
        d = wrap((phi >> PHI_POSITION_LSB) - self.position, POSITION_W)
        if d > lead:
            return ((self.position + lead) & POSITION_MASK) << PHI_POSITION_LSB, True
        if d < -lead:
            return ((self.position - lead) & POSITION_MASK) << PHI_POSITION_LSB, True
        return phi, False

    def _propose(self, phi, slew, deadband):
        """Step the follower would take from phi, the distance d and whether it crosses."""
        position = self.position
        d = wrap((phi >> PHI_POSITION_LSB) - position, POSITION_W)
        step = 0
        # The slew limit only applies once the phase is acquired
        paced = not self.acquired or self.timer >= max(slew, 1)
        if self.hold == 0 and paced:
            if d > deadband:
                step = 1
            elif d < -deadband:
                step = -1
        following = (position + step) & POSITION_MASK
        # Only a crossing back needs the hysteresis, so a drift goes on through the boundary
        band = deadband + CROSS_HYSTERESIS if step == -self.last else deadband
        crossing = (step != 0 and following >> CODE_W != position >> CODE_W and abs(d) > band)
        return step, d, crossing, following

    def blocked(self, phi, slew, deadband, enabled, master):
        """b[T]: a crossing that would take f out of the line-offset range."""
        if not (enabled and master):
            return False
        _, _, crossing, following = self._propose(phi, slew, deadband)
        return crossing and abs(wrap(following >> CODE_W, WHOLE_W)) > LINE_OFFSET_MAX

    def step(self, T, phi, slew, deadband, acquire, enabled, master, inhibit=False,
             running=True, searched=False):
        """Moves to the values held in window T + 1. Returns the Realignment held there, if any.

        inhibit keeps the follower at the boundary code instead of crossing, and
        so does a crossing out of the line-offset range. running says that the
        loop ran in window T and searched that the hold took a half-symbol step.
        """
        if not (enabled and master):
            self.acquired = False
            return None

        position = self.position
        step, d, crossing, following = self._propose(phi, slew, deadband)
        out_of_range = abs(wrap(following >> CODE_W, WHOLE_W)) > LINE_OFFSET_MAX
        wants_cross = step != 0 and following >> CODE_W != position >> CODE_W
        if wants_cross and (inhibit or not crossing or out_of_range):
            step = 0
            crossing = False
            following = position

        # Acquisition counts only the windows in which the loop runs, so a loop
        # still held before its release is never taken for acquired
        if running:
            self.count = min(self.count + 1, acquire) if abs(d) <= deadband else 0
        elif searched:
            self.count = 0
        self.acquired = self.acquired or (acquire != 0 and self.count == acquire)
        self.hold = CROSS_HOLD if crossing else max(self.hold - 1, 0)
        self.timer = 1 if step else min(self.timer + 1, SLEW_TIMER_MAX)
        # A crossing is remembered until the code has moved the hysteresis away from the boundary
        if crossing:
            self.last = step
        elif CROSS_HYSTERESIS <= self.code <= CODE_MASK - CROSS_HYSTERESIS:
            self.last = 0
        self.position = following
        if not crossing:
            return None
        return Realignment(T + 1, step > 0)
