"""Symbol-level model of the slicers, the DFE tap registers and their update port."""

from collections import deque

IDLE, AGC, ECHO, FFE, NEXT, DFE, EXPORT, DATA, QUIET, REFRESH = range(10)
RESIDUAL, TRAINING, DATA_MODE = range(3)

NUM_PAIRS = 4
DFE_TAPS = 24
DFE_LANES = 8
GUARD = 8
# Stated taps in quarter soft units
DFE_W = 14
DFE_FRACTION = 2
DFE_REG_W = DFE_W + GUARD
REBUILD_SHIFT = 9 + DFE_FRACTION
COEF_W = 26
SOFT_W = 14
LAT_ERR = 9
ANNOUNCE_LEAD = 32
LAT_OUT = 11
# The PCS output of index n is held in window n + 12 + d_p - a_p
LAT_PCS = 12
SWITCH_WINDOW = 24
SKEW_MAX = 12

# Realignment held in window C: the shift window is S = C + 4 and qualify is
# low from S - 2 to S + 40
REALIGN_SHIFT = 4
REALIGN_BEFORE = 2
REALIGN_AFTER = 40


def realign_blocked(window, realignments):
    """Whether any realignment's qualify block covers the window."""
    return any(c + REALIGN_SHIFT - REALIGN_BEFORE <= window <= c + REALIGN_SHIFT + REALIGN_AFTER
               for c in realignments)


def sat(value, width):
    return max(-(1 << (width - 1)), min((1 << (width - 1)) - 1, value))


def rnd(value, shift):
    return (value + (1 << (shift - 1))) >> shift if shift else value


def to_signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


class DfeTaps:
    """DFE registers as the LMS engine sees them through the update port."""

    def __init__(self):
        self.regs = [[0] * DFE_TAPS for _ in range(NUM_PAIRS)]
        # Last tap as the last move by -1 of the pair dropped it
        self.saved = [None] * NUM_PAIRS

    @staticmethod
    def lane_tap(lane, phase, slot):
        v = 12 * lane + 3 * phase + slot
        return v // DFE_TAPS, v % DFE_TAPS

    def present(self, lane, phase, slot):
        pair, idx = self.lane_tap(lane, phase, slot)
        return self.regs[pair][idx] & ((1 << COEF_W) - 1)

    def write(self, lane, phase, slot, word):
        pair, idx = self.lane_tap(lane, (phase - 1) % 4, slot)
        self.regs[pair][idx] = to_signed(word, DFE_REG_W)

    def stated(self):
        return [[r >> GUARD for r in regs] for regs in self.regs]

    def move_earlier(self, pair):
        """Alignment move by -1: tap 1 takes the training level (2048 stated) and
        every other tap the one before it."""
        self.saved[pair] = self.regs[pair][-1]
        self.regs[pair] = [2048 << GUARD] + self.regs[pair][:-1]

    def give_back(self, pair):
        """Return after a move by -1: taps 1 to 23 take the next tap and tap 24
        the copy kept at the move."""
        self.regs[pair] = self.regs[pair][1:] + [self.saved[pair]]


class SlicerModel:
    """Slices one index per window for every pair, from the specification."""

    def __init__(self):
        # Entries 1 to 24 of the decision history, newest first
        self.a_hist = [deque([1] * DFE_TAPS, maxlen=DFE_TAPS) for _ in range(NUM_PAIRS)]
        self.x_hist = [deque([0] * DFE_TAPS, maxlen=DFE_TAPS) for _ in range(NUM_PAIRS)]
        self.switch_index = None
        self.last_state = IDLE
        self.last_skews = [0] * NUM_PAIRS
        self.last_aligns = [0] * NUM_PAIRS
        self.stats = dict(sum_low=0, sum_high=0, tie=0, rounding_decides=0)

    def mode(self, window, state, pair):
        """Mode and switch-window flag for the index sliced in `window`."""
        n = window - 8
        n_p = None if self.switch_index is None else self.switch_index[pair]
        # The switch window holds in every state, so a retrain inside it does not
        # qualify the rest of it
        switch = n_p is not None and n_p <= n < n_p + SWITCH_WINDOW
        if state in (FFE, NEXT, DFE, EXPORT):
            return TRAINING, switch
        if state in (DATA, QUIET, REFRESH):
            return (DATA_MODE if n >= n_p else TRAINING), switch
        return RESIDUAL, switch

    def count_sum(self, s, dfe):
        """Coverage of the training sum: its range, ties and fraction bits."""
        extreme = DFE_TAPS << (DFE_W - 1)
        self.stats["sum_low"] += dfe == -extreme
        self.stats["sum_high"] += dfe == extreme
        self.stats["tie"] += dfe % (1 << DFE_FRACTION) == 1 << (DFE_FRACTION - 1)
        # A floored sum would have given the other decision
        floored = s - (dfe >> DFE_FRACTION) >= 0
        self.stats["rounding_decides"] += floored != (s - rnd(dfe, DFE_FRACTION) >= 0)

    def slice(self, window, state, soft, taps, skews, threshold, aligns=(0, 0, 0, 0)):
        """Results of index window - 8, given the inputs held in `window` and
        the stated taps held in the window before."""
        # The announcement is sampled in window T_a, the window before the
        # first data window, and the depths of that window count
        if state == DATA and self.last_state not in (DATA, QUIET, REFRESH):
            t_a = window - 1
            self.switch_index = [t_a + ANNOUNCE_LEAD - LAT_PCS - min(d, SKEW_MAX) + a
                                 for d, a in zip(self.last_skews, self.last_aligns)]
        self.last_state = state
        self.last_skews = list(skews)
        self.last_aligns = list(aligns)
        n = window - 8
        results = []
        for p in range(NUM_PAIRS):
            mode, switch = self.mode(window, state, p)
            s = soft[p]
            b = taps[p]
            out = dict(sign=0, erasure=0, valid=int(n >= 0))
            # The DFE regressor of this index is the history it is sliced with
            regressor = list(self.a_hist[p])
            if mode == TRAINING:
                dfe = sum(b[k] * regressor[k] for k in range(DFE_TAPS))
                z = s - rnd(dfe, DFE_FRACTION)
                self.count_sum(s, dfe)
                a = 1 if z >= 0 else -1
                out.update(soft=sat(z, SOFT_W), unreduced=512 * a, rebuilt=512 * a,
                           err=sat(z - 512 * a, SOFT_W), dec=8 * a, sign=int(a < 0))
                self.a_hist[p].appendleft(a)
            elif mode == DATA_MODE:
                sr = ((s + 1024) & 2047) - 1024
                d = 128 * (sr // 128) + 64
                v = s - sr + d
                feedback = sum(b[k] * self.x_hist[p][k] for k in range(DFE_TAPS))
                out.update(soft=sr, unreduced=v, rebuilt=sat(v - rnd(feedback, REBUILD_SHIFT), SOFT_W),
                           err=sr - d, dec=d // 64)
            else:
                out.update(soft=s, unreduced=0, rebuilt=0, err=s, dec=0)
                for k in range(DFE_TAPS):
                    self.a_hist[p][k] = 1
                regressor = list(self.a_hist[p])
            self.x_hist[p].appendleft(out["rebuilt"])
            # Residual-mode errors are never impulses
            impulse = (n >= 0 and mode != RESIDUAL and threshold != 0
                       and abs(out["err"]) >= threshold)
            out["impulse"] = int(impulse)
            out["qualify"] = int(n >= 0 and (mode != RESIDUAL or state == ECHO)
                                 and not impulse and not switch)
            out["mode"] = mode
            out["dec_hist"] = [int(a < 0) for a in regressor]
            results.append(out)
        return results
