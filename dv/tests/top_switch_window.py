"""Qualify window of the data switch, with and without an MSE-alarm retrain."""

import cocotb
from lormodel.slots import FFE_MAIN, FFE_PRECURSOR, FFE_TAPS, PAIRS, PHASES, Sizes, ffe_entry
from lortb import LorTest, RandomSource, regmap, run_uvm_test
from top_common import STATE_NAMES, check, program, wait_state

ECHO, FFE, DFE, EXPORT, DATA = 2, 3, 5, 6, 7
ADC_RAILS = (-1024, 1023)
SLICE_DELAY = 8
LAT_ERR = 9
ANNOUNCE_LEAD = 32
LAT_OUT = 12
SKEW_MAX = 12
SWITCH_WINDOW = 24
ALARM_ENABLE = 1 << 31
ALIGN_ENABLE = 1

# A step of 31 rounds every FFE error term to 0, so each update that is made
# takes exactly tz(c, LEAK) off the tap and the taps count the qualified errors
STEP = 31
LEAK = 8
GROUP_FFE = FFE << 24 | LEAK << 16 | STEP << 8 | STEP
TAP_VALUE = (1 << 21) - 1

# Export is held long enough for the first tap reads, and again after a retrain
# so that no second switch window opens before the last reads
ANNOUNCE_DELAY = 160
SECOND_READS = 60
# Round cycle of a read that the next access can still meet
NEXT_SLOT = 9
ROUND_CYCLES = 3 * PHASES
SIZES = Sizes.build(True)


def leak(value):
    magnitude = abs(value) >> LEAK
    return value - (magnitude if value >= 0 else -magnitude)


def leak_steps(first, last, limit=10_000):
    """Number of leak steps from `first` to `last`, or None if `last` is never met."""
    value = first
    for count in range(limit):
        if value == last:
            return count
        if leak(value) == value:
            return None
        value = leak(value)
    return None


def signed(word):
    return word - (1 << 32) if word & 1 << 31 else word


def round_cycle(tap):
    entry = ffe_entry(SIZES, 0, tap)
    return 3 * entry.phase + entry.slot


def phase_taps():
    """One adapted FFE tap of every round phase, never the main tap or the first precursor."""
    taps = {}
    for tap in range(FFE_TAPS):
        if tap in (FFE_MAIN, FFE_PRECURSOR):
            continue
        taps.setdefault(ffe_entry(SIZES, 0, tap).phase, tap)
    return [taps[phase] for phase in range(PHASES)]


def slot_order(keys):
    """(pair, tap) in an order in which each access meets its slot soon after the last."""
    left = list(keys)
    ordered = []
    cycle = 0
    while left:
        key = min(left, key=lambda k: (round_cycle(k[1]) - cycle - NEXT_SLOT) % ROUND_CYCLES)
        left.remove(key)
        ordered.append(key)
        cycle = round_cycle(key[1])
    return ordered


class QualifyRule:
    """Windows in which the FFE of a pair takes an update, by the specification.

    The group adapts from the FFE state to data. The error of index n = T - 9
    is qualified when n is valid, was not sliced in residual mode outside the
    echo state and lies outside the pair's switch window. The window of an
    announcement in T_a covers n_p to n_p + length - 1 and ends with the
    first export window after T_a.
    """

    def __init__(self, states, skew, align, length=SWITCH_WINDOW, end="export"):
        self.states = states
        self.length = length
        self.end = end
        self.switches = []
        for window in sorted(states):
            if states[window] == EXPORT and states.get(window + 1) == DATA:
                self.switches.append((window, self.last_window(window),
                                      switch_indices(window, skew, align)))

    def last_window(self, announce):
        """Last window that still slices under the window of this announcement."""
        later = sorted(w for w in self.states if w > announce)
        if self.end == "never":
            return None
        if self.end == "retrain":
            return next((w - 1 for w in later if self.states[w] < DATA), None)
        first = next((w for w in later if self.states[w] == EXPORT), None)
        if first is None or self.end == "export":
            return first
        return first - 1

    def blocked(self, pair, index):
        sliced = index + SLICE_DELAY
        for announce, last, indices in reversed(self.switches):
            if announce >= sliced:
                continue
            start = indices[pair]
            return start <= index < start + self.length and (last is None or sliced <= last)
        return False

    def updated(self, pair, window):
        if not FFE <= self.states[window] <= DATA:
            return False
        index = window - LAT_ERR
        if index < 0:
            return False
        slicing = self.states[index + SLICE_DELAY]
        if slicing < FFE and slicing != ECHO:
            return False
        return not self.blocked(pair, index)

    def count(self, pair, phase, first, last):
        return sum(self.updated(pair, window) for window in range(first, last)
                   if window % PHASES == phase)


def switch_indices(announce, skew, align):
    return [announce + ANNOUNCE_LEAD - LAT_OUT - min(d, SKEW_MAX) + a for d, a in zip(skew, align)]


class SwitchWindow(LorTest):
    """The plain switch, where every pair's errors of n_p to n_p + 23 are
    unqualified and n_p + 24 is qualified. The SKEW of pair 3 is clamped to 12."""

    skew = (0, 3, 7, 15)
    alarm = 0
    dfe_duration = 30
    seed = 89
    alternatives = ({"length": 0}, {"length": SWITCH_WINDOW - 1}, {"length": SWITCH_WINDOW + 1})

    def configure(self, env):
        env.make_source = lambda run: RandomSource(self.seed + run, amplitude=300)

    def hook(self, run, window, out):
        self.states[window] = out.seq_state
        words = [int(word) for word in run.model.adc[window]]
        if any(word in ADC_RAILS for word in words):
            self.clipped.append((window, words))

    async def read_taps(self, keys):
        env = self.env
        values = {}
        for pair, tap in slot_order(keys):
            record = await env.read(regmap.coef_address("ffe", pair, tap))
            check(not record.slverr, f"FFE tap {tap} of pair {pair}: read answered PSLVERR")
            # A read serves the register held in the window of its slot, two cycles before done
            slot_window = (3 * record.window + record.slot - 2) // 3
            phase = ffe_entry(SIZES, pair, tap).phase
            check(slot_window % PHASES == phase,
                  f"FFE tap {tap} of pair {pair} read in window {slot_window}, its round "
                  f"phase is {phase}")
            values[(pair, tap)] = (signed(record.data), slot_window)
        return values

    async def start(self):
        env = self.env
        self.states = {}
        self.clipped = []
        await env.start_bench()
        env.scoreboard.window_hooks.append(self.hook)
        await program(env, {
            "DURATION_AGC": 1, "DURATION_ECHO": 1, "DURATION_FFE": 1, "DURATION_NEXT": 1,
            "DURATION_DFE": self.dfe_duration, "MSE_CTRL": 0,
            "MSE_THRESH_FFE": 0, "MSE_THRESH_NEXT": 0, "MSE_THRESH_DFE": 0,
            "MSE_THRESH_DATA": 0, "GROUP_FFE": GROUP_FFE,
            "ALIGN_CTRL": regmap.BY_NAME["ALIGN_CTRL"].reset & ~ALIGN_ENABLE,
            "SKEW": sum(d << 4 * p for p, d in enumerate(self.skew)),
            "ALARM_THRESH": 0, "ALARM_CTRL": self.alarm})
        env.run.announce_delay = ANNOUNCE_DELAY
        self.keys = [(pair, tap) for pair in range(PAIRS) for tap in phase_taps()]
        for pair, tap in slot_order(self.keys):
            record = await env.write(regmap.coef_address("ffe", pair, tap), TAP_VALUE)
            check(not record.slverr, f"FFE tap {tap} of pair {pair}: write answered PSLVERR")
        await env.write("CTRL", regmap.CTRL_START)

    def check_case(self, announce, starts):
        last = max(self.states)
        left = [w for w in range(announce + 1, last + 1) if self.states[w] != DATA]
        check(not left, f"data left in window {left[:1]} after the announcement in {announce}")

    async def body(self):
        env = self.env
        await self.start()
        await wait_state(env, EXPORT, limit=200)
        first = await self.read_taps(self.keys)
        align = regmap.align_of((await env.read("ALIGN")).data)
        data = await wait_state(env, DATA, limit=ANNOUNCE_DELAY + 50)
        announce = data - 1
        check(self.states[announce] == EXPORT, f"data in window {data} not entered from export")
        starts = switch_indices(announce, self.skew, align)
        check(max(window for _, window in first.values()) <= announce,
              f"first reads end after the announcement in window {announce}")
        await env.pins.until_window(announce + SECOND_READS)
        second = await self.read_taps(self.keys)
        check(min(window for _, window in second.values())
              > max(starts) + SWITCH_WINDOW + LAT_ERR,
              f"second reads begin inside the switch windows from indices {starts}")
        self.check_case(announce, starts)
        check(not self.clipped, f"clipped ADC words {self.clipped[:4]}")

        rule = QualifyRule(self.states, self.skew, align)
        others = [QualifyRule(self.states, self.skew, align, **option)
                  for option in self.alternatives]
        apart = [0] * len(others)
        counts = {}
        for key in self.keys:
            pair, tap = key
            (before, start), (after, stop) = first[key], second[key]
            phase = start % PHASES
            steps = leak_steps(before, after)
            expected = rule.count(pair, phase, start, stop)
            check(steps == expected,
                  f"FFE tap {tap} of pair {pair} went from {before} in window {start} to "
                  f"{after} in window {stop}, {steps} leak steps where the qualify rule "
                  f"gives {expected} updates (switch windows from indices {starts})")
            counts[key] = steps
            for number, other in enumerate(others):
                apart[number] += other.count(pair, phase, start, stop) != expected
        for option, differs in zip(self.alternatives, apart):
            check(differs, f"the rule with {option} gives the same counts, so the case does "
                  "not test it")
        self.results["announcement window"] = announce
        self.results["switch indices"] = starts
        self.results["updates per (pair, tap)"] = counts


class RetrainBeforeSwitch(SwitchWindow):
    """The alarm retrains into DFE four windows after the announcement, before any
    pair slices n_p. The window holds through the DFE state and the first export
    window after the announcement, and every later index is qualified."""

    alarm = ALARM_ENABLE | DFE << 16 | 1
    alternatives = ({"end": "never"}, {"end": "before export"}, {"end": "retrain"})

    def check_case(self, announce, starts):
        fire = announce + 4
        export = fire + 1 + self.dfe_duration
        states = [self.states[window] for window in range(announce, export + 1)]
        expected = [EXPORT] + [DATA] * 4 + [DFE] * self.dfe_duration + [EXPORT]
        check(states == expected, "states from the announcement "
              f"{[STATE_NAMES[s] for s in states]}, expected a retrain into DFE in window "
              f"{fire + 1} and export in {export}")
        sliced = export - SLICE_DELAY
        for pair, start in enumerate(starts):
            check(fire - SLICE_DELAY < start <= sliced < start + SWITCH_WINDOW,
                  f"pair {pair}: switch index {start} against the alarm in {fire} and the "
                  f"first export window {export}")
        self.results["retrain window"] = fire + 1
        self.results["first export window after the announcement"] = export


class RetrainInsideSwitch(SwitchWindow):
    """HOLDOFF 35 fires the alarm while every pair slices inside its switch window,
    and the rest of each window is sliced in the DFE state and stays unqualified."""

    alarm = ALARM_ENABLE | DFE << 16 | 35
    alternatives = ({"end": "retrain"}, {"length": 0})

    def check_case(self, announce, starts):
        retrain = next(w for w in sorted(self.states) if w > announce and self.states[w] != DATA)
        fire = retrain - 1
        check(self.states[retrain] == DFE, f"state {STATE_NAMES[self.states[retrain]]} in "
              f"window {retrain} after data")
        for pair, start in enumerate(starts):
            check(start <= fire - SLICE_DELAY < start + SWITCH_WINDOW - 1,
                  f"pair {pair}: alarm in window {fire} outside the switch window from "
                  f"index {start}")
        self.results["retrain window"] = retrain


@cocotb.test()
async def switch_window(dut):
    await run_uvm_test(SwitchWindow)


@cocotb.test()
async def retrain_before_switch(dut):
    await run_uvm_test(RetrainBeforeSwitch)


@cocotb.test()
async def retrain_inside_switch(dut):
    await run_uvm_test(RetrainInsideSwitch)
