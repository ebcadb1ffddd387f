"""lor_align against a window model written from the Symbol alignment section."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from unit_bench import pack, reset_then_clock, to_signed

PAIRS = 4
FFE_W = 14
DFE_W = 14
ALIGN_W = 2
SLOTS = 3
PHASES = 4
LEVEL = 256
SETTLE_UNIT = 256
COUNT_MAX = 0xFFFF
BLOCK_LAST = 29
APPLY_DELAY = 2
FOLLOW_WINDOWS = 4095
# Stated DFE tap 1 under the training level (512 soft units, 2048 stated) less
# an eighth shows a slide-back after a move by -1
RETURN_LEVEL = 2048 - 2048 // 8
# A pair at -1 also fails when its MSE is still at least 2^17 once the first
# 512 of its 4095 follow windows are over
STALL_WINDOWS = 512
STALL_MSE = 1 << 17
# A pair that returned once is moved again only under this MSE, and a second
# return ends its check until a restart
RETRY_MSE = 1 << 12
LAST_RETURNS = 2
# FFE taps 0-4, 5-9 and 10-15 are read in slots 0, 1 and 2
CLASS_TAPS = (5, 5, 6)
MAIN_TAP = 4

STATE_IDLE, STATE_AGC, STATE_ECHO, STATE_FFE, STATE_NEXT = 0, 1, 2, 3, 4
STATE_DFE, STATE_EXPORT, STATE_DATA, STATE_QUIET, STATE_REFRESH = 5, 6, 7, 8, 9


def ctrl_word(enable, dwell, minus, plus, settle, level):
    return enable | (dwell << 4) | (minus << 8) | (level << 12) | (plus << 16) | (settle << 24)


def read_slot(tap):
    first = 0
    for slot, taps in enumerate(CLASS_TAPS):
        if tap < first + taps:
            return slot
        first += taps
    raise ValueError(tap)


PRE_SLOT = read_slot(MAIN_TAP - 1)
POST_SLOT = read_slot(MAIN_TAP + 1)


def minus_asks(ctrl, pre, post):
    """The precursor and the first postcursor both past the MINUS level."""
    level = -LEVEL * ctrl["minus"]
    return ctrl["minus"] and pre <= level and pre - post <= level


class AlignModel:
    """a_p, k_p, h_p, z_p, u, ALIGN_DONE and the moves in flight, one step per window."""

    def __init__(self):
        self.align = [0] * PAIRS
        self.done = False
        self.count = [0] * PAIRS
        self.follow = [0] * PAIRS
        self.returns = [0] * PAIRS
        self.settle = 0
        # Quiet in the window last stepped
        self.quiet = True
        # Each move or return is [decided window, pair, step, dropped, return]
        self.moves = []

    def block(self, pair, T):
        return any(m[1] == pair and m[0] + 1 <= T <= m[0] + BLOCK_LAST for m in self.moves)

    def carry(self, T):
        return any(m[0] + 1 <= T <= m[0] + APPLY_DELAY for m in self.moves)

    def apply(self, pair, T, restart):
        """Step of the move of `pair` that acts at the edge ending T, else 0. A
        restart held in T drops it."""
        if restart:
            return 0
        for decided, move_pair, step, dropped, _ in self.moves:
            if move_pair == pair and decided + APPLY_DELAY == T and not dropped:
                return step
        return 0

    def undo(self, pair, T, restart):
        """A return of `pair` acts at the edge ending T."""
        return self.apply(pair, T, restart) != 0 and any(
            m[1] == pair and m[0] + APPLY_DELAY == T and m[4] for m in self.moves)

    def waits_for_retry(self, p):
        return self.returns[p] == 1 and self.align[p] == 0

    def stalled(self, p, w):
        return (0 < self.follow[p] <= FOLLOW_WINDOWS - STALL_WINDOWS
                and w["mse"][p] >= STALL_MSE)

    def step(self, T, w):
        """Values held in window T + 1 from the inputs held in window T."""
        ctrl = w["ctrl"]
        if w["role_master"]:
            settled = w["acquired"]
        else:
            settled = w["freq_locked"] and self.settle >= SETTLE_UNIT * ctrl["settle"]
        decided = []
        events = []
        # Failed move by -1, a slide-back on DFE tap 1 or a stall, held in window T
        open_to_fail = [self.align[p] == -1 and STATE_FFE <= w["state"] <= STATE_DFE
                        and not self.done and not self.block(p, T) for p in range(PAIRS)]
        returning = [open_to_fail[p] and (w["tap"][p] < RETURN_LEVEL or self.stalled(p, w))
                     for p in range(PAIRS)]
        for p in range(PAIRS):
            if open_to_fail[p]:
                if w["tap"][p] == RETURN_LEVEL - 1:
                    events.append("return_edge")
                elif w["tap"][p] == RETURN_LEVEL:
                    events.append("return_edge_kept")
                if w["tap"][p] >= RETURN_LEVEL:
                    if self.stalled(p, w):
                        events.append("stall_return")
                    elif (self.follow[p] == FOLLOW_WINDOWS - STALL_WINDOWS + 1
                          and w["mse"][p] >= STALL_MSE):
                        events.append("stall_grace")
                    elif self.follow[p] and w["mse"][p] == STALL_MSE - 1:
                        events.append("stall_mse_under")
            elif (self.align[p] == -1 and self.done and STATE_FFE <= w["state"] <= STATE_DFE
                  and (w["tap"][p] < RETURN_LEVEL or self.stalled(p, w))):
                events.append("return_done")
            if returning[p]:
                events.append(f"return_{'dfe' if w['state'] == STATE_DFE else 'check'}")
                decided.append([T, p, 1, False, True])
        for p in range(PAIRS):
            under_level = ctrl["level"] == 0 or w["mse"][p] < 1 << ctrl["level"]
            if not under_level and ctrl["enable"] and w["state"] in (STATE_FFE, STATE_NEXT):
                events.append("mse_gate")
            checked = (ctrl["enable"] and p != w["ref_pair"] and settled and under_level
                       and not self.done and not self.block(p, T) and not returning[p])
            first_try = self.returns[p] == 0 and w["state"] in (STATE_FFE, STATE_NEXT)
            retry_open = (self.waits_for_retry(p) and STATE_FFE <= w["state"] <= STATE_DFE
                          and w["mse"][p] < RETRY_MSE)
            active = checked and (first_try or retry_open)
            pre = w["pre"][p]
            post = w["post"][p]
            asks = minus_asks(ctrl, pre, post) or (ctrl["plus"] and pre >= LEVEL * ctrl["plus"])
            if checked and asks and STATE_FFE <= w["state"] <= STATE_DFE:
                if self.returns[p] == LAST_RETURNS:
                    events.append("returned_held")
                elif self.returns[p] == 1 and self.align[p] != 0:
                    events.append("retry_off_zero")
                elif self.waits_for_retry(p) and not retry_open:
                    events.append("retry_mse_gate")
            if (active and self.returns[p] == 1 and asks
                    and w["mse"][p] in (RETRY_MSE - 1, RETRY_MSE)):
                events.append("retry_mse_edge")
            delta = 0
            if active:
                if minus_asks(ctrl, pre, post) and self.align[p] > -1:
                    delta = -1
                elif ctrl["plus"] and pre >= LEVEL * ctrl["plus"] and self.align[p] < 1:
                    delta = 1
            if delta == 0:
                self.count[p] = 0
            elif self.count[p] + 1 >= 1 << ctrl["dwell"]:
                self.count[p] = 0
                decided.append([T, p, delta, False, False])
                events.append(f"decide_{'up' if delta > 0 else 'down'}")
                if self.returns[p]:
                    events.append(f"retry_{'dfe' if w['state'] == STATE_DFE else 'check'}")
            else:
                self.count[p] = min(self.count[p] + 1, COUNT_MAX)
            if active and pre in (-LEVEL * ctrl["minus"], LEVEL * ctrl["plus"]):
                events.append("level_equal")
            old_minus = ctrl["minus"] and pre <= -LEVEL * ctrl["minus"]
            if active and old_minus and self.align[p] > -1:
                if minus_asks(ctrl, pre, post):
                    if pre - post == -LEVEL * ctrl["minus"]:
                        events.append("post_equal")
                else:
                    events.append("post_refused")
            if (active and ((minus_asks(ctrl, pre, post) and self.align[p] == -1)
                            or (ctrl["plus"] and pre >= LEVEL * ctrl["plus"]
                                and self.align[p] == 1))):
                events.append("limit_refused")
            if (ctrl["enable"] and p != w["ref_pair"] and self.block(p, T)
                    and w["state"] in (STATE_FFE, STATE_NEXT)):
                events.append("blocked_check")
        if w["loop_ted"] and w["freq_locked"]:
            self.settle = min(self.settle + 1, COUNT_MAX)
        # Quiet: nothing decided in T or in flight in it, and no pair following
        flying = any(m[0] + 1 <= T <= m[0] + APPLY_DELAY for m in self.moves)
        self.quiet = not decided and not flying and not any(self.follow)
        if self.quiet:
            events.append("quiet")
        elif decided:
            events.append("loud_decided")
        elif flying:
            events.append("loud_flying")
        else:
            events.append("loud_following")
        waiting = any(self.waits_for_retry(p) for p in range(PAIRS))
        if STATE_DFE <= w["state"] <= STATE_REFRESH and not self.done:
            if not self.quiet:
                events.append("done_waits_return" if any(returning) else "done_waits")
            elif w["state"] == STATE_DFE and waiting:
                events.append("done_waits_retry")
            else:
                events.append("done_export_waiting" if waiting else "done")
                self.done = True
        for p in range(PAIRS):
            step = self.apply(p, T, w["restart"])
            if step:
                self.align[p] += step
                events.append("undone" if self.undo(p, T, w["restart"]) else "applied")
            if returning[p]:
                self.follow[p] = 0
                self.returns[p] = min(self.returns[p] + 1, LAST_RETURNS)
            elif step < 0:
                self.follow[p] = FOLLOW_WINDOWS
            elif self.follow[p]:
                self.follow[p] -= 1
        self.moves.extend(decided)
        if w["restart"]:
            for m in self.moves:
                if m[0] >= T - APPLY_DELAY and not m[3]:
                    m[3] = True
                    events.append("return_dropped" if m[4] else "dropped")
            self.align = [0] * PAIRS
            self.done = False
            self.count = [0] * PAIRS
            self.follow = [0] * PAIRS
            self.returns = [0] * PAIRS
            self.settle = 0
        self.moves = [m for m in self.moves if T + 1 <= m[0] + BLOCK_LAST]
        return events


class Stimulus:
    """Sequencer walk with restarts, loop flags and precursors that sit past
    the levels for stretches."""

    def __init__(self, rng, post_rng, tap_rng, stall_rng):
        self.rng = rng
        self.post_rng = post_rng
        self.tap_rng = tap_rng
        self.stall_rng = stall_rng
        self.stall_mode = [None] * PAIRS
        self.stall_left = [0] * PAIRS
        self.state = STATE_IDLE
        self.left = 3
        self.restart_next = False
        self.role_master = 0
        self.acquired = 0
        self.freq_locked = 0
        self.loop_ted = 1
        self.ref_pair = 0
        self.new_ctrl()
        self.pre_mode = [0] * PAIRS
        self.pre_left = [0] * PAIRS
        self.post_mode = [0] * PAIRS
        self.post_left = [0] * PAIRS
        self.tap_mode = [0] * PAIRS
        self.tap_left = [0] * PAIRS
        self.mse = [0] * PAIRS

    def new_ctrl(self):
        rng = self.rng
        self.ctrl = {
            "enable": int(rng.random() < 0.9),
            "dwell": rng.choice([0, 0, 1, 2, 3, 4]),
            "minus": rng.choice([0, 1, 4, 6, 6, 15]),
            "plus": rng.choice([0, 1, 12, 20, 20, 31]),
            "settle": rng.choice([0, 0, 1, 2]),
            "level": rng.choice([0, 0, 10, 15]),
        }

    def pre_value(self, p):
        rng = self.rng
        if self.pre_left[p] == 0:
            self.pre_left[p] = rng.randrange(1, 40)
            minus = LEVEL * self.ctrl["minus"]
            plus = LEVEL * self.ctrl["plus"]
            self.pre_mode[p] = rng.choice([
                0, rng.randrange(-minus - 300, -minus + 1) if minus else 0,
                -minus, -minus + 1, plus, plus - 1,
                min(rng.randrange(plus, plus + 300), (1 << (FFE_W - 1)) - 1),
                -(1 << (FFE_W - 1)), (1 << (FFE_W - 1)) - 1,
                rng.randrange(-(1 << (FFE_W - 1)), 1 << (FFE_W - 1))])
        self.pre_left[p] -= 1
        if rng.random() < 0.03:
            return rng.randrange(-(1 << (FFE_W - 1)), 1 << (FFE_W - 1))
        return self.pre_mode[p]

    def post_value(self, p, pre):
        """First postcursor, often on either side of pre + the MINUS level."""
        rng = self.post_rng
        low, high = -(1 << (FFE_W - 1)), (1 << (FFE_W - 1)) - 1
        if self.post_left[p] == 0:
            self.post_left[p] = rng.randrange(1, 40)
            self.post_mode[p] = rng.choice(["zero", "edge", "edge", "near", "random", "low",
                                            "high"])
        self.post_left[p] -= 1
        mode = self.post_mode[p]
        if mode == "edge":
            value = pre + LEVEL * self.ctrl["minus"] + rng.choice([-1, 0, 0, 1])
        elif mode == "near":
            value = pre + rng.randrange(-300, 300)
        elif mode == "random":
            value = rng.randrange(low, high + 1)
        elif mode == "low":
            value = low
        elif mode == "high":
            value = high
        else:
            value = 0
        return min(max(value, low), high)

    def tap_value(self, p):
        """DFE tap 1, mostly above the return level with stretches on or under it."""
        rng = self.tap_rng
        low, high = -(1 << (DFE_W - 1)), (1 << (DFE_W - 1)) - 1
        if self.tap_left[p] == 0:
            self.tap_left[p] = rng.randrange(1, 400)
            # Long stretches above the level let a pair reach the end of the stall grace
            self.tap_mode[p] = rng.choice([
                2048, 2048, 2048, 2048, 2048, 2048, 3300, 3300, 3300, RETURN_LEVEL, RETURN_LEVEL,
                RETURN_LEVEL - 1, RETURN_LEVEL - 1, rng.randrange(0, RETURN_LEVEL), low, high,
                None])
        self.tap_left[p] -= 1
        mode = self.tap_mode[p]
        return rng.randrange(low, high + 1) if mode is None else mode

    def stall_mse(self, p, mse):
        """MSE of the training states, often raised to the stall level or just under it."""
        rng = self.stall_rng
        if self.stall_left[p] == 0:
            self.stall_left[p] = rng.randrange(1, 100)
            self.stall_mode[p] = rng.choice([None, None, STALL_MSE, STALL_MSE - 1,
                                             rng.randrange(STALL_MSE, 1 << 32)])
        self.stall_left[p] -= 1
        return mse if self.stall_mode[p] is None else self.stall_mode[p]

    def window(self):
        rng = self.rng
        restart = 0
        if self.restart_next:
            restart = 1
            self.restart_next = False
            self.state = STATE_AGC
            self.left = rng.randrange(1, 4)
        else:
            self.left -= 1
            if self.left <= 0:
                order = {STATE_IDLE: STATE_AGC, STATE_AGC: STATE_ECHO, STATE_ECHO: STATE_FFE,
                         STATE_FFE: STATE_NEXT, STATE_NEXT: STATE_DFE, STATE_DFE: STATE_EXPORT,
                         STATE_EXPORT: STATE_DATA, STATE_DATA: STATE_QUIET,
                         STATE_QUIET: STATE_REFRESH, STATE_REFRESH: STATE_DATA}
                self.state = order[self.state]
                # The DFE state runs long enough for a pair to slide back or stall there
                lengths = {STATE_FFE: (150, 700), STATE_NEXT: (50, 300), STATE_DFE: (2, 500)}
                low, high = lengths.get(self.state, (2, 12))
                self.left = rng.randrange(low, high)
                if self.state == STATE_DATA and rng.random() < 0.5:
                    self.restart_next = True
                if self.state == STATE_DATA and rng.random() < 0.2:
                    # Retrain into the FFE phase keeps the choice
                    self.state = STATE_FFE
            if self.state in (STATE_FFE, STATE_NEXT) and rng.random() < 0.001:
                self.restart_next = True
        if rng.random() < 0.003:
            self.new_ctrl()
        if rng.random() < 0.002:
            self.role_master ^= 1
        if rng.random() < 0.01:
            self.acquired ^= 1
        if rng.random() < 0.01:
            self.freq_locked ^= 1
        if rng.random() < 0.005:
            self.loop_ted ^= 1
        for p in range(PAIRS):
            if rng.random() < 0.02:
                level = rng.choice([10, 10, 15])
                self.mse[p] = rng.choice([0, rng.randrange(1 << level), rng.randrange(1 << level),
                                          (1 << level) - 1, 1 << level, rng.randrange(1 << 32)])
                # Retry level, from its own stream so the draws above stay as they were
                if self.stall_rng.random() < 0.3:
                    self.mse[p] = self.stall_rng.choice([RETRY_MSE - 1, RETRY_MSE,
                                                         self.stall_rng.randrange(RETRY_MSE)])
        if self.state in (STATE_IDLE, STATE_AGC) and rng.random() < 0.05:
            self.ref_pair = rng.randrange(PAIRS)
        pre = [self.pre_value(p) for p in range(PAIRS)]
        mse = list(self.mse)
        if STATE_FFE <= self.state <= STATE_DFE:
            mse = [self.stall_mse(p, mse[p]) for p in range(PAIRS)]
        return {
            "ctrl": dict(self.ctrl),
            "state": self.state,
            "restart": restart,
            "role_master": self.role_master,
            "acquired": self.acquired,
            "freq_locked": self.freq_locked,
            "loop_ted": self.loop_ted,
            "ref_pair": self.ref_pair,
            "pre": pre,
            "post": [self.post_value(p, pre[p]) for p in range(PAIRS)],
            "tap": [self.tap_value(p) for p in range(PAIRS)],
            "mse": mse,
        }


INPUTS = ["tb_run_i", "tb_win_edge_i", "tb_slot_i", "tb_phase_i", "role_master_i", "ref_pair_i",
          "align_ctrl_i", "state_i", "loop_ted_i", "restart_i", "acquired_i", "freq_locked_i",
          "pre_i", "post_i", "mse_i", "tap_i"]


def random_taps(rng, width=FFE_W):
    return [rng.randrange(-(1 << (width - 1)), 1 << (width - 1)) for _ in range(PAIRS)]


async def drive_window(dut, T, w, model, rng, post_rng, tap_rng):
    """Drive window T slot by slot, compare every slot with the model and step it."""
    ctrl = w["ctrl"]
    for slot in range(SLOTS):
        await FallingEdge(dut.clk)
        dut.tb_run_i.value = 1
        dut.tb_win_edge_i.value = int(slot == SLOTS - 1)
        dut.tb_slot_i.value = slot
        dut.tb_phase_i.value = T % PHASES
        dut.role_master_i.value = w["role_master"]
        dut.ref_pair_i.value = w["ref_pair"]
        dut.align_ctrl_i.value = ctrl_word(ctrl["enable"], ctrl["dwell"], ctrl["minus"],
                                           ctrl["plus"], ctrl["settle"], ctrl["level"])
        dut.mse_i.value = pack(w["mse"], 32)
        dut.state_i.value = w["state"]
        dut.loop_ted_i.value = w["loop_ted"]
        dut.restart_i.value = w["restart"]
        dut.acquired_i.value = w["acquired"]
        dut.freq_locked_i.value = w["freq_locked"]
        # The taps of window T are the ones of their read slots. Other slots
        # show what a write-back of the next window would leave.
        pre = w["pre"] if slot == PRE_SLOT else random_taps(rng)
        post = w["post"] if slot == POST_SLOT else random_taps(post_rng)
        dut.pre_i.value = pack(pre, FFE_W)
        dut.post_i.value = pack(post, FFE_W)
        # The slicers read DFE tap 1 in slot 0, ahead of its write-back
        tap = w["tap"] if slot == 0 else random_taps(tap_rng, DFE_W)
        dut.tap_i.value = pack(tap, DFE_W)
        await ReadOnly()

        seen_align = [to_signed(int(dut.align_o.value) >> (ALIGN_W * p), ALIGN_W)
                      for p in range(PAIRS)]
        assert seen_align == model.align, (
            f"window {T} slot {slot}: alignment {seen_align}, expected {model.align}")
        assert int(dut.align_done_o.value) == int(model.done), (
            f"window {T} slot {slot}: done {int(dut.align_done_o.value)}, "
            f"expected {int(model.done)}")
        block = int(dut.block_o.value)
        apply = int(dut.apply_o.value)
        later = int(dut.later_o.value)
        undo = int(dut.undo_o.value)
        for p in range(PAIRS):
            expected = model.block(p, T)
            assert (block >> p) & 1 == int(expected), (
                f"window {T} pair {p}: block {(block >> p) & 1}, expected {int(expected)}")
            step = model.apply(p, T, w["restart"])
            assert (apply >> p) & 1 == int(step != 0), (
                f"window {T} pair {p}: apply {(apply >> p) & 1}, expected {int(step != 0)}")
            if step:
                assert (later >> p) & 1 == int(step > 0), (
                    f"window {T} pair {p}: later {(later >> p) & 1}, step {step}")
            expected = model.undo(p, T, w["restart"])
            assert (undo >> p) & 1 == int(expected), (
                f"window {T} pair {p}: undo {(undo >> p) & 1}, expected {int(expected)}")
        assert int(dut.carry_o.value) == int(model.carry(T)), (
            f"window {T}: carry {int(dut.carry_o.value)}, expected {int(model.carry(T))}")
        follow = int(dut.follow_o.value)
        expected = sum(1 << p for p in range(PAIRS) if model.follow[p])
        assert follow == expected, f"window {T} slot {slot}: follow {follow:04b}, {expected:04b}"
        # The sequencer samples the quiet flag at the window edge only
        if slot == SLOTS - 1:
            seen_quiet = int(dut.quiet_o.value)

    events = model.step(T, w)
    assert seen_quiet == int(model.quiet), (
        f"window {T}: quiet {seen_quiet}, expected {int(model.quiet)}")
    return events


@cocotb.test()
async def random_training(dut):
    rng = random.Random(11)
    # The postcursor draws from its own stream, so it leaves the other cases as they were
    post_rng = random.Random(12)
    # So do the DFE taps
    tap_rng = random.Random(13)
    # And the MSE near the stall level
    stall_rng = random.Random(14)
    model = AlignModel()
    stimulus = Stimulus(rng, post_rng, tap_rng, stall_rng)
    counts = {}

    await reset_then_clock(dut, INPUTS)

    windows = 60000
    for T in range(windows):
        w = stimulus.window()
        ctrl = w["ctrl"]
        for event in await drive_window(dut, T, w, model, rng, post_rng, tap_rng):
            counts[event] = counts.get(event, 0) + 1
        if w["restart"]:
            counts["restart"] = counts.get("restart", 0) + 1
        if not w["role_master"] and model.settle >= SETTLE_UNIT and ctrl["settle"]:
            counts["slave_settle"] = counts.get("slave_settle", 0) + 1

    dut._log.info("cases: %s", counts)
    for key in ["decide_up", "decide_down", "applied", "dropped", "done", "restart",
                "level_equal", "limit_refused", "blocked_check", "slave_settle", "mse_gate",
                "post_refused", "post_equal", "return_check", "return_dfe", "return_edge",
                "return_edge_kept", "done_waits", "returned_held", "undone", "stall_return",
                "stall_mse_under", "retry_check", "retry_dfe", "retry_mse_gate", "retry_mse_edge",
                "retry_off_zero", "done_waits_retry", "done_export_waiting", "quiet",
                "loud_decided", "loud_flying", "loud_following"]:
        assert counts.get(key, 0) >= 2, f"case {key} seen {counts.get(key, 0)} times"


async def reset_case(dut):
    """Reset across clock edges between cases, so the checkers see the cleared state."""
    await FallingEdge(dut.clk)
    dut.tb_run_i.value = 0
    dut.rst_n.value = 0
    await FallingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1


# Pair 2 in the FFE state with MINUS 6 (level 1536), PLUS 20 (level 5120) and
# DWELL 2. The old rule moved every case with a precursor of -2000.
TAP_CASES = [
    (-2000, -464, -1),
    (-2000, -465, 0),
    (-2000, -2000, 0),
    (-2000, 3000, -1),
    (20 * LEVEL, 3000, 1),
]


@cocotb.test()
async def postcursor_cases(dut):
    rng = random.Random(5)
    for name in INPUTS:
        getattr(dut, name).value = 0
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start(start_high=False))
    pair = 2
    ctrl = {"enable": 1, "dwell": 2, "minus": 6, "plus": 20, "settle": 0, "level": 0}
    for pre, post, expected in TAP_CASES:
        await reset_case(dut)
        model = AlignModel()
        events = []
        w = {"ctrl": ctrl, "state": STATE_FFE, "restart": 0, "role_master": 1, "acquired": 1,
             "freq_locked": 1, "loop_ted": 1, "ref_pair": 0,
             "pre": [pre if p == pair else 0 for p in range(PAIRS)],
             "post": [post if p == pair else 0 for p in range(PAIRS)],
             "tap": [2048] * PAIRS, "mse": [0] * PAIRS}
        # Four windows of asking, the move acts at the edge two windows after the decision
        for T in range(12):
            events += await drive_window(dut, T, w, model, rng, rng, rng)
        seen = to_signed(int(dut.align_o.value) >> (ALIGN_W * pair), ALIGN_W)
        dut._log.info("precursor %d, postcursor %d: alignment %d, events %s",
                      pre, post, seen, sorted(set(events)))
        assert seen == expected, (
            f"precursor {pre}, postcursor {post}: alignment {seen}, expected {expected}")


def moved_window(T, pair, state, tap, mse, restart=0):
    """Pair 1 asks for -1 in windows 0 to 3 (DWELL 2) and moves at the edge
    ending window 5, so a_p = -1 and h_p = 4095 are held from window 6."""
    return {"ctrl": {"enable": 1, "dwell": 2, "minus": 6, "plus": 20, "settle": 0, "level": 0},
            "state": state, "restart": restart, "role_master": 1, "acquired": 1,
            "freq_locked": 1, "loop_ted": 1, "ref_pair": 0,
            "pre": [-2000 if p == pair and (T < 4 or T >= 34) else 0 for p in range(PAIRS)],
            "post": [-464 if p == pair and (T < 4 or T >= 34) else 0 for p in range(PAIRS)],
            "tap": [tap if p == pair else 2048 for p in range(PAIRS)],
            "mse": [mse if p == pair else 0 for p in range(PAIRS)]}


async def start_cases(dut):
    for name in INPUTS:
        getattr(dut, name).value = 0
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start(start_high=False))


def pair_bits(signal, pair):
    return (int(signal.value) >> pair) & 1


# The block of the move ends with window 32. From window 33 DFE tap 1 of pair 1
# reads `tap` and the state is `state`. Each case gives a_p, the follow flag
# and ALIGN_DONE held in window 40. From window 34 the precursor asks for -1
# again, which would move a pair at a_p = 0 from window 40. A return decided
# in window 33 holds apply, later and undo in window 35 and a_p = 0 from 36.
# A pair returned in the DFE state waits there for its retry, and a pair that
# still follows the gain in export keeps the alignment loud, so neither sets
# ALIGN_DONE.
RETURN_CASES = [
    (RETURN_LEVEL - 1, STATE_FFE, 0, 0, 0),
    (RETURN_LEVEL, STATE_FFE, -1, 1, 0),
    (-8192, STATE_NEXT, 0, 0, 0),
    (RETURN_LEVEL - 1, STATE_DFE, 0, 0, 0),
    (RETURN_LEVEL, STATE_DFE, -1, 1, 0),
    (RETURN_LEVEL - 1, STATE_EXPORT, -1, 1, 0),
]


@cocotb.test()
async def return_cases(dut):
    rng = random.Random(6)
    await start_cases(dut)
    pair = 1
    for tap, state, align, follow, done in RETURN_CASES:
        await reset_case(dut)
        model = AlignModel()
        events = []
        trace = []
        undo = []
        for T in range(41):
            late = T >= 33
            w = moved_window(T, pair, state if late else STATE_FFE, tap if late else 2048, 0)
            events += await drive_window(dut, T, w, model, rng, rng, rng)
            trace.append(to_signed(int(dut.align_o.value) >> (ALIGN_W * pair), ALIGN_W))
            undo.append(pair_bits(dut.undo_o, pair))
        seen = (trace[-1], pair_bits(dut.follow_o, pair), int(dut.align_done_o.value))
        dut._log.info("tap %d, state %d: a_p, follow, done %s, events %s", tap, state, seen,
                      sorted(set(events)))
        assert trace[5] == 0 and all(a == -1 for a in trace[6:36]), (
            f"tap {tap}, state {state}: alignment by window {trace}")
        assert seen == (align, follow, done), (
            f"tap {tap}, state {state}: a_p, follow and ALIGN_DONE {seen} in window 40, "
            f"{(align, follow, done)} expected")
        returned = align == 0
        assert undo == [int(returned and T == 35) for T in range(41)], (
            f"tap {tap}, state {state}: undo by window {undo}")


# From window 33 pair 1 holds DFE tap 1 `tap` and MSE `mse` in state `state`,
# with a retrain into the FFE state from window 40 when `retrain` is set. Its
# follow counter reads 4101 - T, so the grace of 512 windows ends with window
# 517 and a stall is decided in window 518 at the earliest. Each case gives
# the return window or None and ALIGN_DONE held in window 530. A pair that
# stalls in the DFE state then waits there for a retry that its MSE keeps
# off, so ALIGN_DONE stays clear. Export does not set ALIGN_DONE while the
# pair follows the gain, so after the retrain the pair still returns.
STALL_CASES = [
    (2048, STALL_MSE, STATE_FFE, False, 518, 0),
    (2048, STALL_MSE - 1, STATE_FFE, False, None, 0),
    (3300, (1 << 32) - 1, STATE_NEXT, False, 518, 0),
    (2048, STALL_MSE, STATE_DFE, False, 518, 0),
    (2048, STALL_MSE, STATE_EXPORT, True, 518, 0),
    (RETURN_LEVEL - 1, STALL_MSE, STATE_EXPORT, True, 40, 0),
]


@cocotb.test()
async def stall_cases(dut):
    rng = random.Random(7)
    await start_cases(dut)
    pair = 1
    windows = 531
    for tap, mse, state, retrain, decided, done in STALL_CASES:
        await reset_case(dut)
        model = AlignModel()
        events = []
        trace = []
        undo = []
        for T in range(windows):
            if T < 33:
                w = moved_window(T, pair, STATE_FFE, 2048, 0)
            else:
                late_state = STATE_FFE if retrain and T >= 40 else state
                w = moved_window(T, pair, late_state, tap, mse)
            events += await drive_window(dut, T, w, model, rng, rng, rng)
            trace.append(to_signed(int(dut.align_o.value) >> (ALIGN_W * pair), ALIGN_W))
            undo.append(pair_bits(dut.undo_o, pair))
        dut._log.info("tap %d, MSE %d, state %d, retrain %s: events %s", tap, mse, state,
                      retrain, sorted(set(events)))
        name = f"tap {tap}, MSE {mse}, state {state}, retrain {retrain}"
        last = windows if decided is None else decided + 3
        assert all(a == -1 for a in trace[6:last]), f"{name}: a_p -1 ends early"
        assert all(a == 0 for a in trace[last:]), f"{name}: a_p from window {last} {trace[last:]}"
        expected = [int(decided is not None and T == decided + 2) for T in range(windows)]
        assert undo == expected, f"{name}: undo in windows {[T for T in range(windows) if undo[T]]}"
        assert int(dut.align_done_o.value) == done, f"{name}: ALIGN_DONE {done} expected"
        if decided is not None:
            assert pair_bits(dut.follow_o, pair) == 0, f"{name}: follow still set"


# A slide-back return decided in window 33 acts at the edge ending 35. A
# start-up restart held in `restart` drops it when that edge ends the restart
# window or comes later, and its block still runs to window 62 (the move's
# block ran from window 4 to 32).
RESTART_CASES = [(34, False), (35, False), (36, True)]


@cocotb.test()
async def restart_cases(dut):
    rng = random.Random(8)
    await start_cases(dut)
    pair = 1
    for restart, applied in RESTART_CASES:
        await reset_case(dut)
        model = AlignModel()
        events = []
        trace = []
        undo = []
        block = []
        for T in range(70):
            if T < 33:
                w = moved_window(T, pair, STATE_FFE, 2048, 0)
            elif T < restart:
                w = moved_window(T, pair, STATE_FFE, RETURN_LEVEL - 1, 0)
            else:
                w = moved_window(T, pair, STATE_AGC, RETURN_LEVEL - 1, 0, int(T == restart))
            events += await drive_window(dut, T, w, model, rng, rng, rng)
            trace.append(to_signed(int(dut.align_o.value) >> (ALIGN_W * pair), ALIGN_W))
            undo.append(pair_bits(dut.undo_o, pair))
            block.append(pair_bits(dut.block_o, pair))
        dut._log.info("restart in window %d: events %s", restart, sorted(set(events)))
        assert undo == [int(applied and T == 35) for T in range(70)], (
            f"restart {restart}: undo in windows {[T for T in range(70) if undo[T]]}")
        assert ("return_dropped" in events) != applied, f"restart {restart}: events {events}"
        # The restart clears a_p at the edge ending its window, the return at the one ending 35
        cleared = min(restart, 35) + 1
        assert all(a == -1 for a in trace[6:cleared]) and all(a == 0 for a in trace[cleared:]), (
            f"restart {restart}: alignment by window {trace}")
        assert block == [int(4 <= T <= 32 or 34 <= T <= 62) for T in range(70)], (
            f"restart {restart}: block by window {block}")


def retry_window(T, case):
    """Pair 1 moves by -1 as in moved_window and slides back from window 33, so
    the return is decided in 33, a_p = 0 and z_p = 1 are held from window 36 and
    its block ends with window 62. From window 34 the precursor asks for -1
    again (for +1 from `plus` on), the pair's MSE reads `mse` and the state
    follows `states`. DFE tap 1 reads under the return level from window 33 up
    to `low_until` (to the end when None). A restart held in window `restart`
    is followed by two AGC windows and the FFE state."""
    pair = 1
    state = STATE_FFE
    for start, later_state in case["states"]:
        if T >= start:
            state = later_state
    restart = case.get("restart")
    if restart is not None and T >= restart:
        state = STATE_AGC if T < restart + 2 else STATE_FFE
    plus = case.get("plus")
    if plus is not None and T >= plus:
        pre, post = 20 * LEVEL, 0
    elif T < 4 or T >= 34:
        pre, post = -2000, -464
    else:
        pre, post = 0, 0
    low_until = case["low_until"]
    low = 33 <= T and (low_until is None or T < low_until)
    return {"ctrl": {"enable": 1, "dwell": 2, "minus": 6, "plus": 20, "settle": 0,
                     "level": case.get("level", 0)},
            "state": state, "restart": int(T == restart), "role_master": 1, "acquired": 1,
            "freq_locked": 1, "loop_ted": 1, "ref_pair": 0,
            "pre": [pre if p == pair else 0 for p in range(PAIRS)],
            "post": [post if p == pair else 0 for p in range(PAIRS)],
            "tap": [RETURN_LEVEL - 1 if p == pair and low else 2048 for p in range(PAIRS)],
            "mse": [case["mse"] if p == pair and T >= 34 else 0 for p in range(PAIRS)]}


FIRST = [(5, -1, 0), (35, 1, 1)]
RETRIED = FIRST + [(68, -1, 0)]

# With the retry open from window 63, four windows of asking decide it in
# window 66 and it acts at the edge ending 68. A second slide-back is decided
# once its block has ended, in window 96, and acts at the edge ending 98. Each
# case gives the windows that hold apply with its step and undo, a_p held in
# the last window and the first window that reads ALIGN_DONE (None for never).
RETRY_CASES = [
    ("MSE just under 2^12", {"states": [], "mse": RETRY_MSE - 1, "low_until": 40},
     RETRIED, -1, None),
    ("MSE at 2^12", {"states": [], "mse": RETRY_MSE, "low_until": 40}, FIRST, 0, None),
    ("retry in the NEXT state", {"states": [(34, STATE_NEXT)], "mse": 0, "low_until": 40},
     RETRIED, -1, None),
    ("retry in the DFE state", {"states": [(34, STATE_DFE)], "mse": RETRY_MSE - 1,
                                "low_until": 40}, RETRIED, -1, None),
    ("no retry in export", {"states": [(34, STATE_EXPORT)], "mse": RETRY_MSE - 1,
                            "low_until": 40}, FIRST, 0, 37),
    ("DFE waits for the retry", {"states": [(34, STATE_DFE), (100, STATE_EXPORT)],
                                 "mse": RETRY_MSE, "low_until": 40}, FIRST, 0, 101),
    ("LEVEL 10 over", {"states": [], "mse": 1024, "level": 10, "low_until": 40},
     FIRST, 0, None),
    ("LEVEL 10 under", {"states": [], "mse": 1023, "level": 10, "low_until": 40},
     RETRIED, -1, None),
    ("LEVEL 15 under 2^12", {"states": [], "mse": RETRY_MSE - 1, "level": 15,
                             "low_until": 40}, RETRIED, -1, None),
    ("LEVEL 15 at 2^12", {"states": [], "mse": RETRY_MSE, "level": 15, "low_until": 40},
     FIRST, 0, None),
    ("second return, z_p = 2", {"states": [], "mse": RETRY_MSE - 1, "low_until": None},
     RETRIED + [(98, 1, 1)], 0, None),
    ("second return in DFE", {"states": [(34, STATE_DFE)], "mse": RETRY_MSE - 1,
                              "low_until": None}, RETRIED + [(98, 1, 1)], 0, 100),
    ("no retry at a_p = -1", {"states": [], "mse": RETRY_MSE - 1, "low_until": 40,
                              "plus": 96}, RETRIED, -1, None),
    ("first try at a_p = -1", {"states": [], "mse": 0, "low_until": 33, "plus": 34},
     [(5, -1, 0), (39, 1, 0), (72, 1, 0)], 1, None),
    ("restart clears z_p", {"states": [], "mse": RETRY_MSE, "low_until": 40, "restart": 70},
     FIRST + [(77, -1, 0)], -1, None),
]


@cocotb.test()
async def retry_cases(dut):
    rng = random.Random(9)
    await start_cases(dut)
    pair = 1
    windows = 140
    for name, case, applies, align, done_from in RETRY_CASES:
        await reset_case(dut)
        model = AlignModel()
        events = []
        seen_applies = []
        trace = []
        done = []
        for T in range(windows):
            events += await drive_window(dut, T, retry_window(T, case), model, rng, rng, rng)
            a_p = to_signed(int(dut.align_o.value) >> (ALIGN_W * pair), ALIGN_W)
            trace.append(a_p)
            done.append(int(dut.align_done_o.value))
            if pair_bits(dut.apply_o, pair):
                step = 1 if pair_bits(dut.later_o, pair) else -1
                seen_applies.append((T, step, pair_bits(dut.undo_o, pair)))
        dut._log.info("%s: applies %s, events %s", name, seen_applies, sorted(set(events)))
        assert seen_applies == applies, f"{name}: applies {seen_applies}, expected {applies}"
        assert trace[-1] == align, f"{name}: a_p {trace[-1]} in the last window, {align} expected"
        expected = [int(done_from is not None and T >= done_from) for T in range(windows)]
        assert done == expected, (
            f"{name}: ALIGN_DONE from window {done.index(1) if 1 in done else None}, "
            f"expected {done_from}")


def quiet_window(T, pre):
    """Pairs ask through `pre`, a map from pair to the precursor of window T.
    DFE tap 1 of pair 1 slides back from window 33 on, and its MSE from window
    34 keeps a returned pair from its retry."""
    return {"ctrl": {"enable": 1, "dwell": 2, "minus": 6, "plus": 20, "settle": 0, "level": 0},
            "state": STATE_FFE, "restart": 0, "role_master": 1, "acquired": 1,
            "freq_locked": 1, "loop_ted": 1, "ref_pair": 0,
            "pre": [pre.get(p, 0) for p in range(PAIRS)],
            "post": [-464 if pre.get(p, 0) < 0 else 0 for p in range(PAIRS)],
            "tap": [RETURN_LEVEL - 1 if p == 1 and T >= 33 else 2048 for p in range(PAIRS)],
            "mse": [RETRY_MSE if T >= 34 else 0 for p in range(PAIRS)]}


def up_in(pairs, first, last, T):
    return {p: 20 * LEVEL for p in pairs} if first <= T <= last else {}


# Each case gives its precursors by window, the number of windows and the
# windows that are not quiet. A move by +1 decided in T_d is loud in T_d and
# its two flight windows. A move by -1 of pair 2 keeps h_p above 0 for 4095
# windows from its edge (windows 6 to 4100). The move by -1 of pair 1 slides
# back, and its return decided in 33 clears h_p and flies in 34 and 35.
QUIET_CASES = [
    ("nothing asked", lambda T: {}, 20, set()),
    ("move by +1", lambda T: up_in([2], 0, 3, T), 20, set(range(3, 6))),
    ("two pairs by +1", lambda T: up_in([2], 0, 3, T) | up_in([3], 3, 6, T), 20,
     set(range(3, 9))),
    ("return ends the following", lambda T: {1: -2000} if T < 4 else {}, 50, set(range(3, 36))),
    ("following runs out", lambda T: {2: -2000} if T < 4 else {}, 4110, set(range(3, 4101))),
]


@cocotb.test()
async def quiet_cases(dut):
    rng = random.Random(10)
    await start_cases(dut)
    for name, pre, windows, loud in QUIET_CASES:
        await reset_case(dut)
        model = AlignModel()
        quiet = []
        for T in range(windows):
            await drive_window(dut, T, quiet_window(T, pre(T)), model, rng, rng, rng)
            # Still in the last slot of window T, ahead of its edge
            quiet.append(int(dut.quiet_o.value))
        seen = {T for T in range(windows) if not quiet[T]}
        assert seen == loud, (
            f"{name}: loud windows {sorted(seen)[:8]}..{sorted(seen)[-3:] if seen else []}, "
            f"expected {min(loud) if loud else None} to {max(loud) if loud else None}")


# Pair 1 moves by -1 in window 3 and holds DFE tap 1 at 2048 through the DFE
# state from window 34, so its gain following ends with window 4100 and
# ALIGN_DONE reads 1 from window 4102. A retrain into the FFE state from window
# 4110 then shows a slide-back (DFE tap 1 at `tap`), which must not return the
# pair while ALIGN_DONE is held. The stall test needs h_p above 0, so it
# cannot apply once ALIGN_DONE is held.
HELD_CASES = [(RETURN_LEVEL - 1, 0), (-(1 << (DFE_W - 1)), STALL_MSE)]


@cocotb.test()
async def done_holds_cases(dut):
    rng = random.Random(15)
    await start_cases(dut)
    pair = 1
    windows = 4130
    for tap, mse in HELD_CASES:
        await reset_case(dut)
        model = AlignModel()
        events = []
        done = []
        trace = []
        for T in range(windows):
            if T < 34:
                w = moved_window(T, pair, STATE_FFE, 2048, 0)
            elif T < 4110:
                w = moved_window(T, pair, STATE_DFE, 2048, 0)
            else:
                w = moved_window(T, pair, STATE_FFE, tap, mse)
            events += await drive_window(dut, T, w, model, rng, rng, rng)
            done.append(int(dut.align_done_o.value))
            trace.append(to_signed(int(dut.align_o.value) >> (ALIGN_W * pair), ALIGN_W))
        name = f"tap {tap}, MSE {mse}"
        dut._log.info("%s: events %s", name, sorted(set(events)))
        assert done == [int(T >= 4102) for T in range(windows)], (
            f"{name}: ALIGN_DONE from window {done.index(1) if 1 in done else None}")
        assert all(a == -1 for a in trace[6:]), f"{name}: a_p left -1"
        assert pair_bits(dut.undo_o, pair) == 0 and "return_done" in events, (
            f"{name}: the return was not tried with ALIGN_DONE held")
