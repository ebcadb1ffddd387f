"""Master-role output follower, loop limit, phase acquisition and realignment events."""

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
# A realignment restores only this soon after the previous one
RESTORE_TIMER_MAX = 1023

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
    restore: bool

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
        # Direction of the last realignment since reset or restart, for the restore flag
        self.last_forward = None
        self.restore_timer = RESTORE_TIMER_MAX

    def restart(self):
        """Start-up restart. The hold keeps a crossing away from the clear round."""
        self.clear()
        self.hold = CROSS_HOLD

    @property
    def code(self):
        return self.position & CODE_MASK

    def limit(self, phi, deadband):
        """phi' clamped to within DEADBAND + 17 codes of o. Returns it and whether it clamped."""
        lead = deadband + LEAD_MARGIN
        d = wrap((phi >> PHI_POSITION_LSB) - self.position, POSITION_W)
        if d > lead:
            return ((self.position + lead) & POSITION_MASK) << PHI_POSITION_LSB, True
        if d < -lead:
            return ((self.position - lead) & POSITION_MASK) << PHI_POSITION_LSB, True
        return phi, False

    def step(self, T, phi, slew, deadband, acquire, enabled, master, inhibit=False):
        """Moves to the values held in window T + 1. Returns the Realignment held there, if any.

        inhibit keeps the follower at the boundary code instead of crossing.
        """
        if not (enabled and master):
            self.acquired = False
            return None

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
        crossing = step != 0 and following >> CODE_W != position >> CODE_W
        if crossing and (inhibit or abs(d) <= deadband + CROSS_HYSTERESIS):
            step = 0
            crossing = False
            following = position

        self.count = min(self.count + 1, acquire) if abs(d) <= deadband else 0
        self.acquired = self.acquired or (acquire != 0 and self.count == acquire)
        self.hold = CROSS_HOLD if crossing else max(self.hold - 1, 0)
        self.timer = 1 if step else min(self.timer + 1, SLEW_TIMER_MAX)
        recent = self.restore_timer < RESTORE_TIMER_MAX
        self.restore_timer = 0 if crossing else min(self.restore_timer + 1, RESTORE_TIMER_MAX)
        self.position = following
        if not crossing:
            return None

        forward = step > 0
        restore = recent and self.last_forward is not None and self.last_forward != forward
        self.last_forward = forward
        return Realignment(T + 1, forward, restore)
