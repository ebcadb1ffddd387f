"""Decision history held through data mode and used again after a retrain."""

import cocotb
from lormodel.fixed import rnd, rs, sat, wrap
from lormodel.slots import DFE_TAPS, TAPS_PER_LANE, dfe_entry
from lortb import LorTest, RandomSource, regmap, run_uvm_test
from top_common import STATE_NAMES, check, program, wait_state

ECHO, FFE, NEXT, DFE, EXPORT, DATA = 2, 3, 4, 5, 6, 7
RESIDUAL, TRAINING, DATAMODE = range(3)
PAIRS = 4
SLICE_DELAY = 8
LAT_ERR = 9
OUTPUT_DELAY = 12
# A register write lands two windows after the window of its slot
LAND_DELAY = 2

STARTUP = {"DURATION_AGC": 1, "DURATION_ECHO": 20, "DURATION_FFE": 30, "DURATION_NEXT": 20,
           "DURATION_DFE": 30, "MSE_THRESH_DATA": 0, "MSE_CTRL": 4,
           "LOOP_START": 0x000F_0303}
ANNOUNCE_DELAY = 3
DATA_BEFORE_WRITES = 40
# Stated DFE taps in quarter soft units, odd and even taps of opposite sign
ODD_TAP = 1500
EVEN_TAP = -1300
GUARD = 8
DFE_WIDTH = 12 + 2 + GUARD
ALARM_ENABLE = 1 << 31
# Round cycle of a read or write that the next access can still meet
NEXT_SLOT = 9


def stated_tap(tap):
    return ODD_TAP if tap % 2 else EVEN_TAP


def round_cycle(pair, tap):
    entry = dfe_entry(pair, tap)
    return 3 * entry.phase + entry.slot


def slot_order(taps):
    """(pair, tap) in an order in which each access meets its slot soon after the last."""
    left = list(taps)
    ordered = []
    cycle = 0
    while left:
        tap = min(left, key=lambda key: (round_cycle(*key) - cycle - NEXT_SLOT) % TAPS_PER_LANE)
        left.remove(tap)
        ordered.append(tap)
        cycle = round_cycle(*tap)
    return ordered


class HistoryWatch:
    """Decision history of every pair by the slicer rule, as it stands before each index.

    The history is all +1 after a residual-mode index, takes the decision of every
    training index and holds through data mode.
    """

    def __init__(self, env):
        self.history = [[1] * DFE_TAPS for _ in range(PAIRS)]
        self.before = {}
        self.modes = {}
        self.expected = {}
        self.checked = []
        self.sensitive = set()
        self.states = {}
        self.q = {}
        self.errors = {}
        env.scoreboard.window_hooks.append(self.hook)

    def hook(self, run, window, out):
        model = run.model
        self.states[window] = out.seq_state
        self.q[window] = [bool(value) for value in model.q_eff]
        self.errors[window - LAT_ERR] = [int(value) for value in model.e[window - LAT_ERR]]
        index = window - SLICE_DELAY
        modes = [int(value) for value in model.mode[index]]
        decisions = [int(value) for value in model.a[index]]
        s = [int(value) for value in model.s[index]]
        self.before[index] = [list(row) for row in self.history]
        for pair in range(PAIRS):
            mode = modes[pair]
            last = self.modes.get(index - 1, [RESIDUAL] * PAIRS)[pair]
            if mode == TRAINING and last == DATAMODE:
                self.expect_retrained(index, pair, s[pair])
            if mode == RESIDUAL:
                self.history[pair] = [1] * DFE_TAPS
            elif mode == TRAINING:
                self.history[pair] = [decisions[pair]] + self.history[pair][:-1]
        self.modes[index] = modes

        due = self.expected.pop(window, None)
        if due is not None:
            index, values = due
            for pair, (soft, decision) in values.items():
                seen = (int(out.rx_soft[pair]), int(out.rx_dec[pair]))
                check(seen == (soft, decision),
                      f"window {window}: lane {pair} soft and decision {seen} for the first "
                      f"training index {index} after the retrain, the held history gives "
                      f"{(soft, decision)}")
            self.checked.append((index, values))

    def expect_retrained(self, index, pair, s):
        """The first training index after data mode, with the written taps and the held history."""
        held = self.history[pair]
        entry = self.expected.setdefault(index + OUTPUT_DELAY, (index, {}))
        entry[1][pair] = training_slice(s, held)
        # The case only tells the rule apart if a history one entry late gives another output
        if training_slice(s, [held[0]] + held[:-1]) != entry[1][pair]:
            self.sensitive.add(index)


def training_slice(s, history):
    """Soft value and decision of a training index with the written taps."""
    feedback = sum(stated_tap(tap) * history[tap - 1] for tap in range(1, DFE_TAPS + 1))
    z = s - rnd(feedback, 2)
    return sat(z, 14), 8 if z >= 0 else -8


class HistoryTest(LorTest):
    group_dfe = None
    seed = 61

    def configure(self, env):
        env.make_source = lambda run: RandomSource(self.seed + run, amplitude=300)

    async def start_link(self):
        env = self.env
        await env.start_bench()
        self.watch = HistoryWatch(env)
        registers = dict(STARTUP)
        if self.group_dfe is not None:
            registers["GROUP_DFE"] = self.group_dfe
        await program(env, registers)
        env.run.announce_delay = ANNOUNCE_DELAY
        await env.write("CTRL", regmap.CTRL_START)

    async def write_dfe_taps(self):
        """Every DFE tap of every lane through the window, 40 windows into data."""
        env = self.env
        data = await wait_state(env, DATA, limit=2000)
        await env.pins.until_window(data + DATA_BEFORE_WRITES)
        taps = [(pair, tap) for pair in range(PAIRS) for tap in range(1, DFE_TAPS + 1)]
        for pair, tap in slot_order(taps):
            record = await env.write(regmap.coef_address("dfe", pair, tap),
                                     stated_tap(tap) << GUARD)
            check(not record.slverr, f"DFE tap {tap} of lane {pair}: write answered PSLVERR")
        return data

    async def retrain(self, state):
        """Every pair's MSE lies above a threshold of 0, so the alarm retrains at once."""
        env = self.env
        await program(env, {"ALARM_THRESH": 0, "ALARM_CTRL": ALARM_ENABLE | state << 16})
        window = await wait_state(env, state, limit=1000)
        await env.write("ALARM_CTRL", 0)
        check(self.watch.states.get(window - 1) == DATA,
              f"{STATE_NAMES[state]} entered in window {window} from "
              f"{STATE_NAMES[self.watch.states.get(window - 1)]}, not from data")
        return window


class RetrainHistory(HistoryTest):
    """The first index sliced in training after a retrain must use the history held
    since the last training index before data mode."""

    state = FFE

    async def body(self):
        env = self.env
        await self.start_link()
        await self.write_dfe_taps()
        window = await self.retrain(self.state)
        await env.pins.until_window(window + OUTPUT_DELAY)
        check(not self.watch.expected, f"outputs {sorted(self.watch.expected)} never checked")
        indices = [index for index, _ in self.watch.checked]
        check(indices == [window - SLICE_DELAY],
              f"first training indices {indices} checked, retrain in window {window}")
        values = self.watch.checked[0][1]
        check(len(values) == PAIRS, f"first training index checked on lanes {sorted(values)}")
        check(indices[0] in self.watch.sensitive, "a history one entry late gives the same "
              f"outputs for index {indices[0]}, so the case does not test the rule")
        self.results["retrain window"] = window
        self.results["first training soft and decision per lane"] = values


class RetrainNextHistory(RetrainHistory):
    state = NEXT
    seed = 73


class RetrainDfeHistory(RetrainHistory):
    state = DFE
    seed = 79


class DfeTracker:
    """DFE registers by the update rule of the LMS engine, from the written values on.

    Tap k of pair p in window T adds rs(4 e a, mu) with the error of index T - 9 and
    entry k of the history held for that index (+1 for a residual-mode index), when the group is enabled and Q_p[T]
    is set. The result lands in window T + 2.
    """

    def __init__(self, watch, group, first, late=False):
        self.watch = watch
        # late reads entry k + 1 instead, to show that the case tells the two apart
        self.late = late
        self.start = group >> 24 & 0xF
        self.mu_acquire = group & 0x1F
        self.mu_track = group >> 8 & 0x1F
        initial = {(pair, tap): wrap(stated_tap(tap) << GUARD, DFE_WIDTH)
                   for pair in range(PAIRS) for tap in range(1, DFE_TAPS + 1)}
        self.values = {key: [(first, value)] for key, value in initial.items()}
        self.done = first

    def advance(self, last):
        """Applies the updates of windows up to `last`."""
        watch = self.watch
        for window in range(self.done, last + 1):
            state = watch.states[window]
            if not (ECHO <= state < EXPORT and state >= self.start):
                continue
            mu = self.mu_acquire if state == self.start else self.mu_track
            index = window - LAT_ERR
            errors = watch.errors[index]
            for (pair, tap), history in self.values.items():
                if dfe_entry(pair, tap).phase != window % 4 or not watch.q[window][pair]:
                    continue
                entry = min(tap, DFE_TAPS - 1) if self.late else tap - 1
                residual = watch.modes[index][pair] == RESIDUAL
                regressor = 4 * (1 if residual else watch.before[index][pair][entry])
                value = history[-1][1] + rs(errors[pair] * regressor, mu)
                history.append((window + LAND_DELAY, sat(value, DFE_WIDTH)))
        self.done = max(self.done, last + 1)

    def held(self, pair, tap, window):
        """The register held in `window`."""
        value = None
        for land, entry in self.values[(pair, tap)]:
            if land <= window:
                value = entry
        return value


class RetrainEchoDfe(HistoryTest):
    """The DFE adapts from the echo state and the alarm retrains into it. Its first
    updates there use errors of indices sliced in data mode and the held history."""

    group_dfe = 0x0200_0603

    async def body(self):
        env = self.env
        await self.start_link()
        await self.write_dfe_taps()
        window = await self.retrain(ECHO)
        tracker = DfeTracker(self.watch, self.group_dfe, window)
        late = DfeTracker(self.watch, self.group_dfe, window, late=True)
        taps = [(pair, tap) for pair in range(PAIRS) for tap in range(1, DFE_TAPS + 1)]
        moved = 0
        apart = 0
        for pair, tap in slot_order(taps):
            record = await env.read(regmap.coef_address("dfe", pair, tap))
            check(not record.slverr, f"DFE tap {tap} of lane {pair}: read answered PSLVERR")
            # A read serves the register held in the window of its slot, two cycles before done
            slot_window = (3 * record.window + record.slot - 2) // 3
            tracker.advance(slot_window - LAND_DELAY)
            expected = tracker.held(pair, tap, slot_window) & 0xFFFF_FFFF
            check(record.data == expected,
                  f"DFE tap {tap} of lane {pair} reads 0x{record.data:08X} in window "
                  f"{slot_window}, the update rule gives 0x{expected:08X} after the retrain "
                  f"into echo in window {window}")
            moved += expected != wrap(stated_tap(tap) << GUARD, DFE_WIDTH) & 0xFFFF_FFFF
            late.advance(slot_window - LAND_DELAY)
            apart += late.held(pair, tap, slot_window) & 0xFFFF_FFFF != expected
        check(moved, "no DFE tap moved after the retrain")
        check(apart, "a history one entry late gives the same taps, so the case does not "
              "test the rule")
        self.results["retrain window"] = window
        self.results["DFE taps read, moved from the written value, apart from entry k + 1"] = (
            len(taps), moved, apart)


@cocotb.test()
async def retrain_history_ffe(dut):
    await run_uvm_test(RetrainHistory)


@cocotb.test()
async def retrain_history_next(dut):
    await run_uvm_test(RetrainNextHistory)


@cocotb.test()
async def retrain_history_dfe(dut):
    await run_uvm_test(RetrainDfeHistory)


@cocotb.test()
async def retrain_echo_dfe(dut):
    await run_uvm_test(RetrainEchoDfe)
