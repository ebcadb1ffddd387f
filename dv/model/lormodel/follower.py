"""Master-role output follower, phase acquisition and realignment events."""

from dataclasses import dataclass

from .fixed import wrap

POSITION_W = 14
POSITION_MASK = (1 << POSITION_W) - 1
CODE_W = 10
CODE_MASK = (1 << CODE_W) - 1
PHI_POSITION_LSB = 14
CROSS_HYSTERESIS = 16
SLEW_TIMER_MAX = 255

# Delays of each consumer from the window C that first holds the new code
SHIFT_DELAY = 4
BLOCK_FIRST = SHIFT_DELAY - 2
BLOCK_LAST = SHIFT_DELAY + 40
CARRY_FIRST = SHIFT_DELAY - 2
CARRY_LAST = SHIFT_DELAY - 1
FFE_DELAY = 14
OUTPUT_DELAY = 17
# The code holds until the last consumer has seen the realignment
CROSS_HOLD = OUTPUT_DELAY + 1


@dataclass(frozen=True)
class Realignment:
    """ted_all_realign_q as held in window C."""
    window: int
    forward: bool
    restore: bool

    @property
    def shift_window(self):
        return self.window + SHIFT_DELAY

    def blocks(self, T):
        return self.window + BLOCK_FIRST <= T <= self.window + BLOCK_LAST

    def carries(self, T):
        return self.window + CARRY_FIRST <= T <= self.window + CARRY_LAST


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
        # Direction of the last realignment since reset or restart, for the restore flag
        self.last_forward = None

    @property
    def code(self):
        return self.position & CODE_MASK

    def step(self, T, phi, slew, deadband, acquire, enabled, master):
        """Moves to the values held in window T + 1. Returns the Realignment held there, if any."""
        if not (enabled and master):
            self.acquired = False
            return None

        position = self.position
        d = wrap((phi >> PHI_POSITION_LSB) - position, POSITION_W)
        step = 0
        if self.timer >= max(slew, 1) and self.hold == 0:
            if d > deadband:
                step = 1
            elif d < -deadband:
                step = -1
        following = (position + step) & POSITION_MASK
        crossing = step != 0 and following >> CODE_W != position >> CODE_W
        if crossing and abs(d) <= deadband + CROSS_HYSTERESIS:
            step = 0
            crossing = False
            following = position

        self.count = min(self.count + 1, acquire) if abs(d) <= deadband else 0
        self.acquired = self.acquired or (acquire != 0 and self.count == acquire)
        self.hold = CROSS_HOLD if crossing else max(self.hold - 1, 0)
        self.timer = 1 if step else min(self.timer + 1, SLEW_TIMER_MAX)
        self.position = following
        if not crossing:
            return None

        forward = step > 0
        restore = self.last_forward is not None and self.last_forward != forward
        self.last_forward = forward
        return Realignment(T + 1, forward, restore)
