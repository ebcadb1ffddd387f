"""Timing loop of the reference pair: detector, hold, gears and the slave-role flywheel."""

from .fixed import rs, sat

PHI_MASK = (1 << 28) - 1
HALF_SYMBOL = 1 << 23
HOLD_STEP_MARGIN = 1
HOLD_COUNT_MAX = 0xFFFF
INTEG_W = 32
FREQ_SHIFT = 8
GEAR_MAX = 15
GEAR_COUNT_MAX = 0xFFFF

TED_TARGET_SHIFT = 7
TED_ERROR_SHIFT = 9
# 3/4 v e in data mode has the mean 512 q_pre e of training
DATA_TED_SCALE = 3
DATA_TED_SHIFT = 2


def detector(target, data_mode, symbol, error_last):
    """ted of one window. symbol is x in training or residual mode, v in data mode."""
    if data_mode:
        return (target << TED_TARGET_SHIFT) - rs(DATA_TED_SCALE * symbol * error_last,
                                                 DATA_TED_SHIFT)
    sign = 1 if symbol >= 0 else -1
    return (target << TED_TARGET_SHIFT) - sign * (error_last << TED_ERROR_SHIFT)


def acquisition_detector(error, error_last, error_before):
    """ted of one window of frequency acquisition on residual-mode errors e(n), e(n-1)
    and e(n-2) of the reference pair: a symmetric Mueller-Muller detector with sign
    decisions on the prefiltered residual z(n) = e(n) - e(n-1) / 2."""
    z = error - rs(error_last, 1)
    z_last = error_last - rs(error_before, 1)
    sign = 1 if z >= 0 else -1
    sign_last = 1 if z_last >= 0 else -1
    return (sign * z_last - sign_last * z) << TED_ERROR_SHIFT


def gear_gains(cfg, gear):
    """KP and KI of gear g. STEP = 0 runs at the tracking gains from the start."""
    if cfg.ted_gear_step == 0:
        return cfg.ted_kp, cfg.ted_ki
    return (min(cfg.ted_kp_acq + gear, cfg.ted_kp),
            min(cfg.ted_ki_acq + 2 * gear, cfg.ted_ki))


def last_gear(cfg, gear):
    return gear_gains(cfg, gear) == (cfg.ted_kp, cfg.ted_ki) or gear == GEAR_MAX


class TimingLoop:
    """I, phi, the hold and the gear as held in one window."""

    def __init__(self):
        self.clear()
        self.ted = 0

    def clear(self):
        self.phi = 0
        self.integ = 0
        self.released = False
        self.hold_count = 0
        self.gear = 0
        self.gear_count = 0
        self.running = False
        self.searched = False

    def freq_locked(self, cfg):
        released = cfg.ted_hold_level == 0 or self.released
        return not cfg.role_master and released and last_gear(cfg, self.gear)

    def step(self, cfg, ted, enabled, qualified, mse_r, follower=None, line_block=False,
             acquiring=False):
        """Moves to the values held in the next window. follower is the master-role
        Follower, which limits phi and holds I once acquired. line_block holds I in a
        window whose crossing is blocked at the edge of the line-offset range."""
        self.ted = ted
        phi = self.phi
        held = cfg.ted_hold_level != 0 and not self.released
        running = (enabled and not held or acquiring) and qualified
        self.running = running
        self.searched = False
        slave = not cfg.role_master
        kp, ki = gear_gains(cfg, self.gear) if slave else (cfg.ted_kp, cfg.ted_ki)

        # Loop equations
        integ = self.integ
        if running:
            following = (phi + rs(ted, kp) + rs(integ, FREQ_SHIFT)) & PHI_MASK
            clamped = False
            if follower is not None and cfg.role_master:
                following, clamped = follower.limit(following, cfg.ted_deadband)
            if not (follower is not None and follower.acquired or clamped or line_block):
                self.integ = sat(integ + rs(ted, ki), INTEG_W)
            self.phi = following
        elif slave:
            # Flywheel: the acquired frequency keeps turning the phase through every hold
            self.phi = (phi + rs(integ, FREQ_SHIFT)) & PHI_MASK

        # Gear shift, counted in running windows
        if slave and running and cfg.ted_gear_step and not last_gear(cfg, self.gear):
            if self.gear_count + 1 >= cfg.ted_gear_step:
                self.gear += 1
                self.gear_count = 0
            else:
                self.gear_count = min(self.gear_count + 1, GEAR_COUNT_MAX)

        # Half-symbol search while held. A pair that stays above twice the level
        # cannot train at this phase, so we try the other half of the symbol. The
        # step flips bit 23, so the search never changes the whole-symbol part.
        if enabled and held:
            if mse_r < 1 << cfg.ted_hold_level + HOLD_STEP_MARGIN:
                self.hold_count = 0
            elif cfg.ted_hold_step and self.hold_count + 1 >= cfg.ted_hold_step:
                self.phi ^= HALF_SYMBOL
                self.searched = True
                self.hold_count = 0
            else:
                self.hold_count = min(self.hold_count + 1, HOLD_COUNT_MAX)
        if enabled and mse_r < 1 << cfg.ted_hold_level:
            self.released = True
        return phi
