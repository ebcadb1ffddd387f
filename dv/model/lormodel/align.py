"""Per-pair symbol alignment: the precursor check, the move it decides and the return
after a failed move by -1."""

from dataclasses import dataclass, replace

import numpy as np

from .slots import FFE_MAIN, PAIRS

ALIGN_MIN = -1
ALIGN_MAX = 1
# Thresholds are in sixteenths of the main tap, 4096 / 16 stated LSB
LEVEL_UNIT = 256
SETTLE_UNIT = 256
SETTLE_MAX = 0xFFFF
COUNT_MAX = 0xFFFF

# Windows counted from the window T_d in which the check decides a move
MOVE_DELAY = 3
BLOCK_FIRST = 1
BLOCK_LAST = 29
CARRY_FIRST = 1
CARRY_LAST = 2

# Sequencer states of the check and of the final choice
STATE_FFE = 3
STATE_NEXT = 4
STATE_DFE = 5
STATE_EXPORT = 6
STATE_REFRESH = 9

# Model switch for comparisons only: False runs the move without the rule that
# follows the gain after a move by -1 (not a register, the hardware always has it)
FOLLOW_GAIN = True
# After a move by -1, DFE tap 1 follows the gain in eighths for this many windows,
# in the round phase of its slot (tap 1 of every pair is read in phase 0)
FOLLOW_WINDOWS = 4095
FOLLOW_PHASE = 0
# Model switch for comparisons only: False runs without any return after a move by -1
RETURN_RULE = True
# Model switch for comparisons only: False gives the earlier return, which changed only
# the deskew depth and only after a slide-back
RETURN_TAPS = True
# A pair moved by -1 slides back once DFE tap 1 falls below the training level less an
# eighth
RETURN_SHIFT = 3
# A pair stalls when its MSE is still at least 2^STALL_MSE_SHIFT once STALL_WINDOWS
# windows have passed since its move edge (AlignStallWindows, AlignStallMseShift)
STALL_WINDOWS = 512
STALL_MSE_SHIFT = 17
# Model switch for comparisons only: False runs without the retry of a returned pair
RETRY_RULE = True
# A pair that returned once is moved again under an MSE of 2^RETRY_MSE_SHIFT
# (AlignRetryMseShift), and a second return keeps its check off until a restart
RETRY_MSE_SHIFT = 12
RETURN_COUNT_MAX = 2


@dataclass(frozen=True)
class Move:
    """A move of one pair's FFE by one tap, decided in window `decided`. A return
    (`undo`) has step +1 and restores the registers saved at the move by -1."""
    decided: int
    pair: int
    step: int
    undo: bool = False

    @property
    def window(self):
        """First window whose lanes read the moved coefficients."""
        return self.decided + MOVE_DELAY

    def blocks(self, T):
        return self.decided + BLOCK_FIRST <= T <= self.decided + BLOCK_LAST

    def carries(self, T):
        return self.decided + CARRY_FIRST <= T <= self.decided + CARRY_LAST

    def in_flight(self, T):
        return self.decided < T < self.window

    def over(self, T):
        return T > self.decided + BLOCK_LAST


@dataclass(frozen=True)
class AlignSettings:
    enable: bool
    minus: int
    plus: int
    dwell: int
    settle: int
    level: int = 0


def move_taps(row, step, main_value):
    """One pair's FFE registers after a move, the main tap keeping its value.

    A move by +1 delays the whole filter by one index: tap k takes tap k - 1,
    so the old main value lands in tap M + 1, tap 0 takes 0 and the old
    first precursor is dropped. A move by -1 cannot advance the filter, since
    the main tap cannot follow, so the precursor taps take 0 and every
    postcursor tap takes its successor, with the last tap taking 0.
    """
    moved = np.zeros_like(row)
    if step > 0:
        moved[1:] = row[:-1]
    else:
        moved[FFE_MAIN + 1:-1] = row[FFE_MAIN + 2:]
    moved[FFE_MAIN] = main_value
    return moved


def move_feedback(row, step, cursor_value):
    """One pair's DFE registers after a move.

    A move by +1 delays the filter output by one index, so the taps stay.
    After a move by -1 the old cursor is the first postcursor, so tap 1
    takes the training level and tap k takes tap k - 1.
    """
    if step > 0:
        return row.copy()
    moved = np.zeros_like(row)
    moved[1:] = row[:-1]
    moved[0] = cursor_value
    return moved


def return_taps(row, saved):
    """One pair's FFE registers after a return, with `saved` the registers at the move
    by -1. The precursors and tap M + 1 come back, every later tap takes its
    predecessor and the main tap keeps its value."""
    back = row.copy()
    back[:FFE_MAIN] = saved[:FFE_MAIN]
    back[FFE_MAIN + 1] = saved[FFE_MAIN + 1]
    back[FFE_MAIN + 2:] = row[FFE_MAIN + 1:-1]
    return back


def return_feedback(row, saved_last):
    """One pair's DFE registers after a return: tap k takes tap k + 1 and the last
    tap takes its value saved at the move by -1."""
    back = np.empty_like(row)
    back[:-1] = row[1:]
    back[-1] = saved_last
    return back


def follow_step(gain, reference):
    """Direction in which DFE tap 1 follows the gain: +1 when the gain has risen by an
    eighth of the reference, -1 when it has fallen by one, else 0. A reference under 8
    has no eighth and never asks."""
    eighth = reference >> 3
    if eighth and gain >= reference + eighth:
        return 1
    if eighth and gain <= reference - eighth:
        return -1
    return 0


def follow_scale(value, direction):
    """A tap register scaled by 9/8 or 7/8 with the shift that floors."""
    return value + (value >> 3) if direction > 0 else value - (value >> 3)


def precursor_step(precursor, postcursor, align, settings):
    """Direction the first precursor asks for, 0 when it asks for none.

    A long cable makes the FFE sharpen a broad pulse with a negative tap on
    each side of the main tap. That precursor says nothing about the
    alignment, so a move by -1 also needs the precursor to lie the level
    below the first postcursor tap.
    """
    level = settings.minus * LEVEL_UNIT
    if settings.minus and precursor <= -level and precursor - postcursor <= -level \
            and align > ALIGN_MIN:
        return -1
    if settings.plus and precursor >= settings.plus * LEVEL_UNIT and align < ALIGN_MAX:
        return 1
    return 0


class Aligner:
    """Alignment a_p, the dwell counters, the settle counter, the return counts and
    ALIGN_DONE."""

    def __init__(self):
        self.clear()

    def clear(self):
        self.align = (0,) * PAIRS
        self.done = False
        self.count = [0] * PAIRS
        self.settle = 0
        self.moves = []
        self.decisions = []
        # Gain-following counter and gain reference of every pair
        self.follow = [0] * PAIRS
        self.reference = [0] * PAIRS
        self.returning = []
        self.returns = []
        self.stalls = []
        # Return count z_p of every pair, saturating at RETURN_COUNT_MAX
        self.return_count = [0] * PAIRS
        # No move or return decided or in flight and no pair following, in the
        # window last advanced
        self.quiet = True
        # FFE registers and last DFE tap of every pair at its last move by -1
        self.saved = [None] * PAIRS

    def save(self, pair, ffe, dfe):
        """Keeps the registers that a move by -1 of `pair` drops, as they stand at its edge."""
        self.saved[pair] = (ffe.copy(), dfe[-1])

    def moved(self, move, ffe, dfe, main_value, cursor_value):
        """FFE and DFE registers of the pair of `move` after its edge."""
        if move.undo:
            saved_ffe, saved_last = self.saved[move.pair]
            return return_taps(ffe, saved_ffe), return_feedback(dfe, saved_last)
        return move_taps(ffe, move.step, main_value), move_feedback(dfe, move.step, cursor_value)

    def start_follow(self, pair, gain):
        """A move by -1 of `pair` lands: tap 1 follows the gain from this window on."""
        if FOLLOW_GAIN:
            self.follow[pair] = FOLLOW_WINDOWS
            self.reference[pair] = gain

    def follow_gain(self, T, gains, active):
        """Directions in which DFE tap 1 of every pair is scaled at its write-back in
        window T, from the gain and reference held in T. Steps the references and the
        counters to window T + 1. `active` is False where the tap may not change."""
        directions = [0] * PAIRS
        for p in range(PAIRS):
            if not self.follow[p]:
                continue
            if T % 4 == FOLLOW_PHASE and active:
                directions[p] = follow_step(gains[p], self.reference[p])
                self.reference[p] += directions[p] * (self.reference[p] >> 3)
            self.follow[p] -= 1
        self.close_returns()
        return directions

    def close_returns(self):
        """A returning pair stops following from the window after its return."""
        for p in self.returning:
            self.follow[p] = 0

    def blocks(self, pair, T):
        return any(move.pair == pair and move.blocks(T) for move in self.moves)

    def carries(self, T):
        return any(move.carries(T) for move in self.moves)

    def due(self, T):
        """Moves whose moved set the lanes read from window T."""
        return [move for move in self.moves if move.window == T]

    def land(self, T):
        """a_p held in window T + 1, after the move edges at the end of window T."""
        align = list(self.align)
        for move in self.due(T + 1):
            align[move.pair] += move.step
        for p in self.returning:
            if not RETURN_TAPS:
                align[p] = 0
            self.return_count[p] = min(self.return_count[p] + 1, RETURN_COUNT_MAX)
        self.align = tuple(align)

    def waits(self, pair):
        """The pair has returned once and waits on its old alignment for the retry."""
        return RETRY_RULE and self.return_count[pair] == 1 and self.align[pair] == 0

    def checked(self, pair, state, mse):
        """The state and return count let the check of `pair` run: before any return in
        FFE or NEXT, and once more after one return, through the DFE state and under
        the retry level."""
        if self.return_count[pair] == 0:
            return state in (STATE_FFE, STATE_NEXT)
        return (self.waits(pair) and STATE_FFE <= state <= STATE_DFE
                and mse < 1 << RETRY_MSE_SHIFT)

    def failed(self, T, state, tap_one, level_one, mse):
        """Pairs whose move by -1 has failed in window T, and the stalled ones among them.

        After a move by -1 the old cursor, the larger sample, is the first
        postcursor, so DFE tap 1 starts at the training level and grows. A pair
        that slides back decides on the old cursor again and drives the tap
        towards its old small value. A pair that stalls keeps the tap up but
        trains on decisions that fit neither alignment, so its error stays large
        after the grace of STALL_WINDOWS.
        """
        if not RETURN_RULE or self.done or not STATE_FFE <= state <= STATE_DFE:
            return [], []
        floor = level_one - level_one / (1 << RETURN_SHIFT)
        slid, stalled = [], []
        for p in range(PAIRS):
            if self.align[p] != ALIGN_MIN or self.blocks(p, T):
                continue
            if tap_one[p] < floor:
                slid.append(p)
            elif (RETURN_TAPS and 0 < self.follow[p] <= FOLLOW_WINDOWS - STALL_WINDOWS
                  and mse[p] >= 1 << STALL_MSE_SHIFT):
                stalled.append(p)
        return sorted(slid + stalled), stalled

    def check(self, T, settings, state, ref_pair, settled, precursor, postcursor, mse,
              tap_one=None, level_one=0):
        """Check of window T on the values held in it. Returns the moves decided."""
        decided = []
        self.returning, stalled = (([], []) if tap_one is None
                                   else self.failed(T, state, tap_one, level_one, mse))
        self.returns.extend((T, p) for p in self.returning)
        self.stalls.extend((T, p) for p in stalled)
        if RETURN_TAPS:
            self.moves.extend(Move(T, p, 1, undo=True) for p in self.returning)
        for p in range(PAIRS):
            level = settings.level == 0 or mse[p] < 1 << settings.level
            active = (settings.enable and p != ref_pair and settled and level
                      and not self.done and not self.blocks(p, T)
                      and p not in self.returning and self.checked(p, state, mse[p]))
            step = (precursor_step(precursor[p], postcursor[p], self.align[p], settings)
                    if active else 0)
            if not step:
                self.count[p] = 0
            elif self.count[p] + 1 >= 1 << settings.dwell:
                self.count[p] = 0
                decided.append(Move(T, p, step))
            else:
                self.count[p] = min(self.count[p] + 1, COUNT_MAX)
        self.moves.extend(decided)
        self.decisions.extend(decided)
        return decided

    def advance(self, T, state, counting):
        """Settle counter and ALIGN_DONE held in window T + 1, and whether the alignment
        is quiet in window T, which the sequencer needs to end the DFE state."""
        if counting:
            self.settle = min(self.settle + 1, SETTLE_MAX)
        # A pair that moved by -1 may still return while it follows the gain, and a
        # move or return decided in window T lands only at the end of T + 2
        pending = any(move.decided == T or move.in_flight(T) for move in self.moves)
        self.quiet = not pending and not any(self.follow)
        waiting = state < STATE_EXPORT and any(self.waits(p) for p in range(PAIRS))
        if STATE_DFE <= state <= STATE_REFRESH and self.quiet and not waiting:
            self.done = True
        self.moves = [move for move in self.moves if not move.over(T)]

    def restart(self, W):
        """Start-up restart in window W: a_p, the counters and the done bit clear at its end.

        A move or return whose edge is the end of W or later is dropped. Its block
        keeps running, so the write-backs it skipped stay skipped.
        """
        self.align = (0,) * PAIRS
        self.done = False
        self.count = [0] * PAIRS
        self.settle = 0
        self.follow = [0] * PAIRS
        self.returning = []
        self.return_count = [0] * PAIRS
        self.moves = [move if move.window <= W else replace(move, step=0) for move in self.moves]
