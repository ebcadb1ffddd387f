"""lor_ffe against a cycle model written from the FFE, Symbol alignment and Slot
table sections, and from the rule for a return after a failed move by -1."""

import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from unit_bench import pack, reset_then_clock, to_signed

PAIRS = 4
TAPS = 16
MAIN_TAP = 4
PRE_TAP = MAIN_TAP - 1
MAIN_VALUE = 4096
GUARD = 8
REG_W = 22
COEF_W = 26
X_W = 13
FFE_W = 14
SOFT_W = 14
SOFT_SHIFT = 12
LINE_DEPTH = TAPS + 3
# A backward realignment held in window C closes the gap at the edge into
# window C + 14
GAP_DELAY = 14
# Reduced size: echo slot classes of 11, 11 and 10 taps, FFE from pair lane 2 on
ECHO_CLASS = (11, 11, 10)
FFE_CLASS_FIRST = (0, 5, 10)
FFE_LMS_BASE = 2
SLOTS = 3
PHASES = 4


def sat(value, width):
    top = (1 << (width - 1)) - 1
    return max(-top - 1, min(top, value))


def rnd(value, shift):
    return (value + (1 << (shift - 1))) >> shift


def unpack(word, count, width):
    word = int(word)
    return [to_signed(word >> (i * width), width) for i in range(count)]


def lane_tap(lane, phase, slot):
    """FFE tap at update-port lane `lane` in a phase and slot, or None."""
    position = PHASES * (FFE_LMS_BASE + lane) + phase
    if position < ECHO_CLASS[slot]:
        return None
    return FFE_CLASS_FIRST[slot] + position - ECHO_CLASS[slot]


def slot_class(tap):
    return 0 if tap < 5 else 1 if tap < 10 else 2


class FfeModel:
    """Coefficient registers, input history and the window sums of every pair."""

    def __init__(self):
        self.coef = [[0] * TAPS for _ in range(PAIRS)]
        for pair in range(PAIRS):
            self.coef[pair][MAIN_TAP] = MAIN_VALUE << GUARD
        self.x = [dict() for _ in range(PAIRS)]
        self.y = [dict() for _ in range(PAIRS)]
        # Delay line registers, ages 1 to LINE_DEPTH - 1, held in the current window
        self.line = [[0] * (LINE_DEPTH - 1) for _ in range(PAIRS)]
        # Taps dropped by the last move by -1 of every pair
        self.saved = [None] * PAIRS

    def register(self, pair, tap, ref_pair):
        if tap == PRE_TAP and pair == ref_pair:
            return 0
        return self.coef[pair][tap]

    def xf(self, pair, n):
        return self.x[pair].get(n, 0)

    def ages(self, pair, window):
        """Line ages held in window `window`, age 0 being the input word window - 6."""
        return [self.xf(pair, window - 6)] + self.line[pair]

    def edge(self, window, gap):
        """Moves every line at the edge that ends `window`. Closing a gap moves
        ages up to the main tap by one, puts 0 at MAIN_TAP + 1 and moves the
        later ages by two."""
        for pair in range(PAIRS):
            old = self.ages(pair, window)
            new = [old[age - 1] for age in range(1, LINE_DEPTH)]
            if gap:
                new = [old[age - 1] if age <= MAIN_TAP else 0 if age == MAIN_TAP + 1
                       else old[age - 2] for age in range(1, LINE_DEPTH)]
            self.line[pair] = new

    def read_slot(self, window, slot, ref_pair):
        """The lanes of slot `slot` in window n + 6 add class `slot` of y(n)."""
        n = window - 6
        for pair in range(PAIRS):
            ages = self.ages(pair, window)
            part = 0
            for tap in range(TAPS):
                if slot_class(tap) == slot:
                    stated = self.register(pair, tap, ref_pair) >> GUARD
                    part += stated * ages[tap]
            self.y[pair][n] = self.y[pair].get(n, 0) + part

    def soft(self, pair, window):
        n = window - 8
        return sat(rnd(self.y[pair].get(n, 0), SOFT_SHIFT), SOFT_W)

    def write(self, pair, tap, word):
        if tap != MAIN_TAP:
            self.coef[pair][tap] = to_signed(word, REG_W)

    def pin(self, ref_pair):
        self.coef[ref_pair][PRE_TAP] = 0

    def move(self, pair, step, ref_pair):
        """Alignment move of one pair at a window edge, after that edge's writes."""
        old = [self.register(pair, tap, ref_pair) for tap in range(TAPS)]
        if step < 0:
            self.saved[pair] = {tap: old[tap] for tap in list(range(MAIN_TAP)) + [MAIN_TAP + 1]}
        for tap in range(TAPS):
            if tap == MAIN_TAP:
                continue
            if step > 0:
                value = old[tap - 1] if tap >= 1 else 0
            else:
                value = old[tap + 1] if MAIN_TAP < tap < TAPS - 1 else 0
            self.coef[pair][tap] = value

    def give_back(self, pair, ref_pair):
        """Return after a move by -1, at a window edge after that edge's writes:
        the precursors and tap M + 1 take the copies kept at the move, and the
        later taps take the tap before them."""
        old = [self.register(pair, tap, ref_pair) for tap in range(TAPS)]
        for tap in range(TAPS):
            if tap in self.saved[pair]:
                self.coef[pair][tap] = self.saved[pair][tap]
            elif tap > MAIN_TAP + 1:
                self.coef[pair][tap] = old[tap - 1]


@cocotb.test()
async def random_windows(dut):
    rng = random.Random(7)
    lanes = len(dut.coef_i) // (PAIRS * COEF_W)
    assert lanes == 2, f"{lanes} FFE update lanes, the reduced build has 2"
    model = FfeModel()
    counts = {}

    def bump(key, hit=True):
        counts[key] = counts.get(key, 0) + int(bool(hit))

    await reset_then_clock(dut, ["tb_run_i", "tb_win_edge_i", "tb_slot_i", "tb_phase_i",
                                 "ref_pair_i", "x_i", "coef_i", "wen_i", "realign_valid_i",
                                 "realign_forward_i", "align_apply_i", "align_later_i",
                                 "align_undo_i"])

    ref_pair = 0
    scale = 1
    write_rate = 0.3
    move_rate = 0.02
    windows = 3000
    realign = {}
    last_realign = -100
    # Returns due after a move by -1, some with no write to the pair in between
    pending = {}
    for window in range(windows):
        phase = window % PHASES
        # Realignments at least 9 windows apart, closer than the follower's 19
        if window - last_realign >= 9 and rng.random() < 0.03:
            realign[window] = rng.choice(["forward", "backward"])
            last_realign = window
            bump(f"realign_{realign[window]}")
        if rng.random() < 0.005:
            choice = rng.randrange(PAIRS)
            if choice not in pending:
                ref_pair = choice
                bump("ref_change")
        if rng.random() < 0.01:
            scale = rng.choice([1, 1, 8, 512])
            write_rate = rng.choice([0.0, 0.3, 0.9])
            move_rate = rng.choice([0.0, 0.02, 0.2])
        # Alignment moves of pairs other than the reference pair
        moves = {}
        for pair in range(PAIRS):
            if pair in pending:
                if pending[pair]["due"] == window:
                    moves[pair] = 0
                    bump("return")
            elif pair != ref_pair and rng.random() < move_rate:
                moves[pair] = rng.choice([1, -1])
                bump(f"move_{'later' if moves[pair] > 0 else 'earlier'}")
                if moves[pair] < 0 and rng.random() < 0.5:
                    pending[pair] = dict(due=window + rng.randrange(1, 30),
                                         quiet=rng.random() < 0.5)
        # later and undo are don't-care without apply
        later = [int(moves[p] >= 0) if p in moves else rng.randrange(2) for p in range(PAIRS)]
        undo = [int(moves[p] == 0) if p in moves else rng.randrange(2) for p in range(PAIRS)]
        for pair in range(PAIRS):
            if rng.random() < 0.02:
                value = rng.choice([-(1 << (X_W - 1)), (1 << (X_W - 1)) - 1])
            else:
                top = (1 << (X_W - 1)) // scale
                value = rng.randrange(-top, top)
            model.x[pair][window] = value

        for slot in range(SLOTS):
            await FallingEdge(dut.clk)
            dut.tb_run_i.value = 1
            dut.tb_win_edge_i.value = int(slot == SLOTS - 1)
            dut.tb_slot_i.value = slot
            dut.tb_phase_i.value = phase
            dut.ref_pair_i.value = ref_pair
            dut.realign_valid_i.value = int(window in realign)
            dut.realign_forward_i.value = int(realign.get(window) == "forward")
            dut.align_apply_i.value = pack([int(p in moves) for p in range(PAIRS)], 1)
            dut.align_later_i.value = pack(later, 1)
            dut.align_undo_i.value = pack(undo, 1)
            dut.x_i.value = pack([model.xf(p, window - 6) for p in range(PAIRS)], X_W)

            # Writes go to the tap that the lane showed one window earlier
            writes = {}
            for pair in range(PAIRS):
                for lane in range(lanes):
                    tap = lane_tap(lane, (phase - 1) % PHASES, slot)
                    quiet = pair in pending and pending[pair]["quiet"] and pair not in moves
                    quiet = quiet or (moves.get(pair, 1) == 0 and pending[pair]["quiet"])
                    if tap is not None and not quiet and rng.random() < write_rate:
                        bits = rng.randrange(GUARD, REG_W)
                        writes[(pair, lane)] = (tap, rng.randrange(-(1 << bits), 1 << bits))
            dut.wen_i.value = pack([int((p, l) in writes) for p in range(PAIRS)
                                    for l in range(lanes)], 1)
            dut.coef_i.value = pack([writes.get((p, l), (0, 0))[1] for p in range(PAIRS)
                                     for l in range(lanes)], COEF_W)
            await ReadOnly()

            # Update port reads
            shown = unpack(dut.coef_o.value, PAIRS * lanes, COEF_W)
            for pair in range(PAIRS):
                for lane in range(lanes):
                    tap = lane_tap(lane, phase, slot)
                    expected = 0 if tap is None else model.register(pair, tap, ref_pair)
                    seen = shown[pair * lanes + lane]
                    assert seen == expected, (
                        f"window {window} slot {slot} pair {pair} lane {lane} tap {tap}: "
                        f"read {seen}, expected {expected}")
                    if tap == PRE_TAP:
                        bump("pinned_read" if pair == ref_pair else "precursor_read", seen != 0
                             or pair == ref_pair)

            # First precursor for the alignment check, stated bits
            pre = unpack(dut.pre_o.value, PAIRS, FFE_W)
            for pair in range(PAIRS):
                expected = model.register(pair, PRE_TAP, ref_pair) >> GUARD
                assert pre[pair] == expected, (
                    f"window {window} slot {slot} pair {pair}: precursor {pre[pair]}, "
                    f"expected {expected}")

            # Soft values and the regressor line
            soft = unpack(dut.soft_o.value, PAIRS, SOFT_W)
            line = int(dut.xline_o.value)
            for pair in range(PAIRS):
                expected = model.soft(pair, window)
                assert soft[pair] == expected, (
                    f"window {window} slot {slot} pair {pair}: soft {soft[pair]}, "
                    f"expected {expected}")
                ages = unpack(line >> (pair * LINE_DEPTH * X_W), LINE_DEPTH, X_W)
                expected_ages = model.ages(pair, window)
                for age in range(LINE_DEPTH):
                    assert ages[age] == expected_ages[age], (
                        f"window {window} pair {pair}: line age {age} holds {ages[age]}, "
                        f"expected {expected_ages[age]}")
                if slot == 0:
                    bump("soft_saturated", abs(expected) >= (1 << (SOFT_W - 1)) - 1)
                    bump("soft_inner", 0 < abs(expected) < (1 << (SOFT_W - 1)) - 1)

            # Lanes read this slot, then the writes land at the edge
            model.read_slot(window, slot, ref_pair)
            for (pair, lane), (tap, word) in writes.items():
                model.write(pair, tap, word)
                bump(f"write_tap_{tap}")
            model.pin(ref_pair)
            if slot == SLOTS - 1:
                for pair, step in moves.items():
                    written = any(p == pair for p, _ in writes)
                    if step:
                        if pair in pending:
                            pending[pair]["before"] = [model.register(pair, tap, ref_pair)
                                                       for tap in range(TAPS)]
                        model.move(pair, step, ref_pair)
                        bump("move_with_write", written)
                        continue
                    model.give_back(pair, ref_pair)
                    bump("return_with_write", written)
                    entry = pending.pop(pair)
                    if entry["quiet"]:
                        # With no write in between the return is the exact inverse
                        after = [model.register(pair, tap, ref_pair) for tap in range(TAPS)]
                        assert after == entry["before"], (
                            f"window {window} pair {pair}: return gives {after}, "
                            f"the move started from {entry['before']}")
                        bump("return_quiet")
                    else:
                        bump("return_adapted")
        gap = realign.get(window + 1 - GAP_DELAY) == "backward"
        model.edge(window, gap)
        bump("gap_closed", gap)

    dut._log.info("cases: %s", counts)
    for key in ["move_later", "move_earlier", "move_with_write", "return", "return_quiet",
                "return_adapted", "return_with_write", "ref_change", "realign_forward", "realign_backward", "gap_closed", "pinned_read", "precursor_read", "soft_saturated", "soft_inner"] + [
            f"write_tap_{tap}" for tap in range(TAPS)]:
        assert counts.get(key, 0) >= 3, f"case {key} seen {counts.get(key, 0)} times"
