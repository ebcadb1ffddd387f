"""Timing loop through quiet and refresh, and the PAIR_MAP copy of the coefficient window."""

import cocotb
from lortb import ApbItem, ChannelSource, LorTest, RandomSource, regmap, run_uvm_test
from top_common import STATE_NAMES, check, program, wait_state
from top_master import (DATA_LEVEL_DELAY, DATA_SETTLE, FORWARD, HELD_LOOP_GAIN, HELD_STARTUP,
                        HELD_TED, STATUS_PHASE_ACQUIRED, TRAINING_NEUTRAL, HeldTest, MasterTest,
                        StuckReference)

DATA, QUIET, REFRESH = 7, 8, 9
CODES = 1024
HALF_SYMBOL_CODES = 512
STATUS_STATE = 0xF
STATUS_DATA_MODE = 1 << 6
PHASE_CODE = CODES - 1
PHASE_LINE_OFFSET = 7 << 16
PHASE_GEAR = 0xF << 24
QUIET_WINDOWS = 30
REFRESH_WINDOWS = 20
# Windows traced on either side of the low-power round
BEFORE = 12
AFTER = 40
PHI_MASK = (1 << 28) - 1
PHI_CODE_LSB = 14
FREQ_SHIFT = 8
# With the reference word held at FORWARD the data-mode detector reads this constant
FORWARD_DETECTOR = 156_672
# A wide integral gain, so that I turns the code a few codes through the round
SLAVE_KI = 4
SLAVE_LOOP_GAIN = HELD_LOOP_GAIN & ~(0x1F << 24) | SLAVE_KI << 24


def rs(value, shift):
    magnitude = (abs(value) + (1 << (shift - 1))) // (1 << shift)
    return magnitude if value >= 0 else -magnitude


def enabled(state, loop_start):
    """The timing loop is enabled from LOOP_START.TED to data, as a group is."""
    return loop_start <= state <= DATA


class LoopTrace:
    """Port phase code, state, MSE of pair 0 and the model's phi and I in every window."""

    def __init__(self, env):
        self.env = env
        self.states = {}
        self.mse = {}
        self.codes = {}
        self.loop = {}
        env.scoreboard.window_hooks.append(self.hook)

    def hook(self, run, window, out):
        self.states[window] = out.seq_state
        self.mse[window] = run.status_history[window][regmap.addr_of("MSE_0")]
        # The AFE monitor has just taken the code that the design drove in this window
        self.codes[window] = run.codes[window][1]
        self.loop[window] = (out.debug["phi"], out.debug["integ"])

    def code(self, window):
        return self.codes[window]


class LowPowerRound:
    """A quiet of QUIET_WINDOWS words and its refresh, with STATUS read in every window
    and PHASE in every other window from BEFORE windows ahead of it to AFTER windows
    into data."""

    async def low_power_round(self, env, trace):
        start = env.run.model.window + BEFORE + 4
        env.run.lpi_spans = [(start, start + QUIET_WINDOWS)]
        await env.pins.until_window(start - BEFORE, slot=1)
        status, phase = {}, {}
        back = None
        while back is None or env.run.model.window <= back + AFTER:
            window, slot = env.pins.timebase.window, env.pins.timebase.slot
            # The next access cycle follows the setup phase, two cycles on
            following = window if slot == 0 else window + 1
            name = "PHASE" if following in status else "STATUS"
            record = await env.read(name)
            (phase if name == "PHASE" else status).setdefault(record.window, record.data)
            if back is None:
                back = self.data_again(trace, start)
            check(env.run.model.window < start + QUIET_WINDOWS + REFRESH_WINDOWS + 200,
                  "data not entered again after the refresh")
        quiet = min(w for w, state in trace.states.items() if w >= start - BEFORE and state == QUIET)
        span = range(quiet - BEFORE + 4, back + AFTER + 1)
        missing = [w for w in span if w not in status]
        check(not missing, f"STATUS not read in windows {missing}")
        self.check_states(trace, status, quiet, back)
        return quiet, back, span, status, phase

    @staticmethod
    def data_again(trace, start):
        windows = sorted(w for w in trace.states if w > start)
        for w in windows:
            if trace.states[w] == DATA and trace.states.get(w - 1) == REFRESH:
                return w
        return None

    def check_states(self, trace, status, quiet, back):
        refresh = back - REFRESH_WINDOWS
        for window, value in status.items():
            if window < quiet - BEFORE + 4 or window > back + 2 * AFTER:
                continue
            state = DATA if window < quiet or window >= back else (QUIET if window < refresh
                                                                    else REFRESH)
            check(value & STATUS_STATE == state and value & STATUS_DATA_MODE,
                  f"STATUS 0x{value:04X} in window {window}, expected state "
                  f"{STATE_NAMES[state]} with DATA_MODE (quiet from {quiet}, refresh from "
                  f"{refresh}, data from {back})")

    def check_phase_reads(self, trace, phase, span, gear=0):
        read = [w for w in phase if w in span]
        check(len(read) >= len(span) // 3, f"PHASE read in only {len(read)} windows")
        for window in read:
            value = phase[window]
            check(value & PHASE_CODE == trace.code(window) and not value & PHASE_LINE_OFFSET
                  and value & PHASE_GEAR == gear << 24,
                  f"PHASE 0x{value:08X} in window {window}, the port drove code "
                  f"{trace.code(window)}, expected line offset 0 and gear {gear}")


class MasterQuiet(HeldTest, LowPowerRound):
    """The reference pair's word held so that the follower walks one code per window
    with the phase acquired. In quiet and refresh the loop is not enabled, so the code
    stands, PHASE_ACQUIRED clears and the walk goes on in data."""

    acquire = 16

    async def body(self):
        env = self.env
        trace = LoopTrace(env)
        data = await MasterTest.bring_up(self, env, {
            "LOOP_GAIN": HELD_LOOP_GAIN, "TED_ACQUIRE": self.acquire,
            "DURATION_REFRESH": REFRESH_WINDOWS}, at_export=self.write_line_taps)
        await self.to_data_level(data)
        await self.run_until(env, data + DATA_SETTLE + 2)
        await self.export_task
        status = (await env.read("STATUS")).data
        check(status & STATUS_PHASE_ACQUIRED, f"STATUS 0x{status:04X}, the phase is not "
              f"acquired {DATA_SETTLE} windows into data")

        # Walk forward, away from the boundary at code 0
        self.source.level = FORWARD
        await self.run_until(env, self.window + 40)
        walking = self.window
        quiet, back, span, status, phase = await self.low_power_round(env, trace)
        check(quiet - BEFORE > walking, f"quiet from window {quiet}, walk from {walking}")
        loop_start = DATA

        # One code per enabled window and none in the others
        steps = {w: (trace.code(w + 1) - trace.code(w)) % CODES for w in span[:-1]}
        wrong = {w: steps[w] for w in steps
                 if steps[w] != int(enabled(trace.states[w], loop_start))}
        check(not wrong, f"code steps {wrong} (window: step to the next window), quiet from "
              f"{quiet} and data again from {back}")

        # The bit is held only after enabled windows, and the walk keeps the count at 0
        acquired = True
        for window in span:
            seen = bool(status[window] & STATUS_PHASE_ACQUIRED)
            check(seen == acquired, f"PHASE_ACQUIRED {int(seen)} in window {window}, expected "
                  f"{int(acquired)} (quiet from {quiet}, data again from {back})")
            acquired = acquired and enabled(trace.states[window], loop_start)
            check(not status[window] & (regmap.STATUS_LINE_BLOCK | regmap.STATUS_FREQ_LOCKED),
                  f"STATUS 0x{status[window]:04X} in window {window}")
        self.check_phase_reads(trace, phase, span)
        self.results["quiet, data again"] = (quiet, back)
        self.results["codes at quiet, at data, at the end"] = (
            trace.code(quiet), trace.code(back), trace.code(span[-1]))


class SlaveSearch(LorTest, LowPowerRound):
    """A held slave-role loop on random words never releases and steps phi by half a
    symbol every STEP enabled windows. The search counter stands in quiet and refresh,
    and the next step in data comes after the windows it still had to count."""

    step = 25
    level = 1
    startup = {"DURATION_AGC": 30, "DURATION_ECHO": 30, "DURATION_FFE": 30,
               "DURATION_NEXT": 30, "DURATION_DFE": 30, "DURATION_REFRESH": REFRESH_WINDOWS,
               "TED_FREQ": 0}

    def configure(self, env):
        env.make_source = lambda run: RandomSource(97 + run)

    def expected_codes(self, trace, last, loop_start):
        """Code of every window up to `last` from the Hold rule, with I at 0 throughout."""
        code, count, codes, steps = 0, 0, {}, []
        for window in range(last + 1):
            codes[window] = code
            state, mse = trace.states[window], trace.mse[window]
            if not enabled(state, loop_start):
                continue
            check(mse >= 1 << self.level, f"MSE_0 {mse} in window {window} would release the loop")
            if mse < 1 << (self.level + 1):
                count = 0
            elif count + 1 >= self.step:
                code ^= HALF_SYMBOL_CODES
                count = 0
                steps.append(window)
            else:
                count += 1
        return codes, steps

    async def body(self):
        env = self.env
        trace = LoopTrace(env)
        await env.start_bench()
        await program(env, {**self.startup, "TED_HOLD": self.step << 16 | self.level})
        await env.write("CTRL", regmap.CTRL_START)
        data = await wait_state(env, DATA, limit=2000)
        await env.pins.until_window(data + 60)
        quiet, back, span, status, phase = await self.low_power_round(env, trace)
        loop_start = regmap.BY_NAME["LOOP_START"].reset >> 16 & 0xF

        # Every window's code against the search steps of the Hold rule
        last = span[-1]
        expected, steps = self.expected_codes(trace, last, loop_start)
        wrong = {w: (trace.code(w), expected[w]) for w in range(last + 1)
                 if trace.code(w) != expected[w]}
        check(not wrong, f"codes (seen, expected) {dict(list(wrong.items())[:8])}, search "
              f"steps expected at the end of windows {steps}")
        around = [w for w in steps if quiet - self.step <= w <= back + self.step]
        check(any(w < quiet for w in around) and any(w >= back for w in around),
              f"search steps {steps} do not surround quiet {quiet} to data {back}")
        check(not [w for w in steps if quiet <= w < back], f"search steps {steps} in quiet")
        for window in span:
            check(not status[window] & (regmap.STATUS_FREQ_LOCKED | STATUS_PHASE_ACQUIRED),
                  f"STATUS 0x{status[window]:04X} in window {window} of a held slave loop")
        self.check_phase_reads(trace, phase, span)
        self.results["data, quiet, data again"] = (data, quiet, back)
        self.results["search steps at the end of windows"] = steps


class SlaveRunning(LorTest, LowPowerRound):
    """The reference pair's word held in the slave role, so that the released loop runs
    on a constant detector in data and builds up I. In quiet and refresh the phase turns
    by rs(I, 8) alone with I held."""

    length = 1
    seed = 1

    def configure(self, env):
        def make_source(run):
            self.source = StuckReference(ChannelSource(self.length, self.seed, True))
            self.source.level = TRAINING_NEUTRAL
            return self.source
        env.make_source = make_source

    def expected_codes(self, trace, span):
        """Code of every window of the span from the loop equations, starting from the
        model's phi and I held in its first window."""
        phi, integ = trace.loop[span[0]]
        codes = {}
        for window in span:
            codes[window] = phi >> PHI_CODE_LSB & PHASE_CODE
            if enabled(trace.states[window], DATA):
                phi = (phi + FORWARD_DETECTOR + rs(integ, FREQ_SHIFT)) & PHI_MASK
                integ += rs(FORWARD_DETECTOR, SLAVE_KI)
            else:
                phi = (phi + rs(integ, FREQ_SHIFT)) & PHI_MASK
        return codes

    async def body(self):
        env = self.env
        trace = LoopTrace(env)
        await env.start_bench()
        await program(env, {**HELD_STARTUP, "TED_CTRL": HELD_TED, "TED_HOLD": 0,
                            "LOOP_GAIN": SLAVE_LOOP_GAIN, "TED_GEAR": 0, "TED_FREQ": 0,
                            "DURATION_REFRESH": REFRESH_WINDOWS})
        await env.write("CTRL", regmap.CTRL_START)
        data = await wait_state(env, DATA, limit=2000)
        await env.pins.until_window(data + DATA_LEVEL_DELAY)
        self.source.level = FORWARD
        await env.pins.until_window(data + 100)
        quiet, back, span, status, phase = await self.low_power_round(env, trace)

        # Detector and proportional path in data, the flywheel alone in quiet and refresh
        expected = self.expected_codes(trace, span)
        wrong = {w: (trace.code(w), expected[w]) for w in span if trace.code(w) != expected[w]}
        check(not wrong, f"codes (seen, expected) {dict(list(wrong.items())[:8])}, quiet from "
              f"{quiet} and data again from {back}")
        turned = (expected[back] - expected[quiet]) % CODES
        check(turned >= 4, f"the flywheel turned the code by only {turned} in quiet and refresh")
        for window in span:
            check(status[window] & regmap.STATUS_FREQ_LOCKED
                  and not status[window] & STATUS_PHASE_ACQUIRED,
                  f"STATUS 0x{status[window]:04X} in window {window}, the loop is released "
                  f"in its last gear")
        self.check_phase_reads(trace, phase, span)
        self.results["data, quiet, data again"] = (data, quiet, back)
        self.results["codes at quiet, at data, at the end"] = (
            trace.code(quiet), trace.code(back), trace.code(span[-1]))


IDENTITY_MAP = 0xE4
# Lane i names physical pair i + 1
ROTATED_MAP = 0x39
SLOTS = 3
# DFE tap 1 of every physical pair, positive and below 2^21, so the word is the value
MARKS = (0x1011, 0x2011, 0x3011, 0x4011)
WRITTEN = 0x0A5A
# Completion slot of the PAIR_MAP write and slot of the window access's cycle A
PLACEMENTS = ((0, 2), (0, 0), (1, 0), (1, 1), (2, 1), (2, 2), (2, 0))


def lanes(pair_map):
    return [pair_map >> (2 * lane) & 3 for lane in range(4)]


def copy_window(window, slot):
    """First window whose configuration copy holds a write completed in (window, slot)."""
    return window + (2 if slot == 2 else 1)


class PairMapCopy(LorTest):
    """A PAIR_MAP write completes in each slot of a window in idle, and a read or write
    of DFE tap 1 follows with its cycle A before and after the copy takes the write.
    The access reaches the pair that the copy held in the window of cycle A names."""

    def configure(self, env):
        env.make_source = lambda run: RandomSource(53 + run)

    async def dfe_read(self, lane):
        record = await self.env.read(regmap.coef_address("dfe", lane, 1))
        check(not record.slverr, f"read of DFE tap 1 of lane {lane} answered PSLVERR")
        return record.data

    async def dfe_write(self, lane, value):
        record = await self.env.write(regmap.coef_address("dfe", lane, 1), value)
        check(not record.slverr, f"write of DFE tap 1 of lane {lane} answered PSLVERR")

    async def check_marks(self, pair_map, marks, what):
        """Reads tap 1 of every lane through a settled pair map."""
        for lane, pair in enumerate(lanes(pair_map)):
            value = await self.dfe_read(lane)
            check(value == marks[pair], f"{what}: lane {lane} (pair {pair}) reads "
                  f"0x{value:08X}, expected 0x{marks[pair]:08X}")

    async def set_map(self, pair_map):
        record = await self.env.write("PAIR_MAP", pair_map)
        await self.env.pins.until_window(copy_window(record.window, record.slot) + 1)

    async def map_then_access(self, slot, access_slot, write, lane, value):
        """The PAIR_MAP write completes in `slot`, and the access to lane `lane` takes
        cycle A in the first cycle after it that lies in `access_slot`."""
        env = self.env
        addr = regmap.coef_address("dfe", lane, 1)
        map_item = ApbItem(write=True, addr=regmap.addr_of("PAIR_MAP"), data=ROTATED_MAP,
                           finish_slot=slot)
        # For a window access the driver's finish slot is the slot of cycle A
        access_item = ApbItem(write=write, addr=addr, data=value, finish_slot=access_slot)
        written, access = await env.transfers([map_item, access_item])
        check(written.slot == slot and not written.wait_states,
              f"PAIR_MAP write completed in slot {written.slot} after {written.wait_states} "
              f"wait states, planned slot {slot} with none")
        request = access.cycle - access.wait_states
        check(2 <= request - written.cycle <= 1 + SLOTS,
              f"cycle A {request - written.cycle} cycles after the PAIR_MAP write")
        offset = slot + request - written.cycle
        check(offset % SLOTS == access_slot, f"cycle A in slot {offset % SLOTS}, planned "
              f"{access_slot}")
        request_window = written.window + offset // SLOTS
        taken = request_window >= copy_window(written.window, slot)
        pair = lanes(ROTATED_MAP if taken else IDENTITY_MAP)[lane]
        check(not access.slverr, f"access to 0x{addr:04X} answered PSLVERR")
        return access, pair, taken, request_window - written.window

    async def body(self):
        env = self.env
        await env.start_bench()
        await env.pins.cycles(SLOTS * 4)
        for lane, mark in enumerate(MARKS):
            await self.dfe_write(lane, mark)
        await self.check_marks(IDENTITY_MAP, MARKS, "marks in idle")

        seen, reached = set(), {}
        for number, (slot, access_slot) in enumerate(PLACEMENTS):
            for write in (False, True):
                lane = number % 4
                value = WRITTEN + number
                access, pair, taken, windows = await self.map_then_access(
                    slot, access_slot, write, lane, value)
                where = (f"PAIR_MAP written in slot {slot}, {'write' if write else 'read'} of "
                         f"lane {lane} with cycle A {windows} windows on in slot {access_slot}, "
                         f"copy {'with' if taken else 'without'} the write")
                seen.add((slot, taken))
                reached.setdefault((slot, access_slot), []).append(pair)
                if write:
                    landed = list(MARKS)
                    landed[pair] = value
                    await env.pins.until_window(env.pins.timebase.window + 2)
                    await self.check_marks(ROTATED_MAP, landed, f"{where}, pair {pair} written")
                    restore = lanes(ROTATED_MAP).index(pair)
                    await self.dfe_write(restore, MARKS[pair])
                else:
                    check(access.data == MARKS[pair], f"{where}: read 0x{access.data:08X}, "
                          f"expected 0x{MARKS[pair]:08X} of pair {pair}")
                await self.set_map(IDENTITY_MAP)
                await self.check_marks(IDENTITY_MAP, MARKS, f"{where}, marks restored")

        expected = {(slot, taken) for slot in (0, 2) for taken in (False, True)} | {(1, True)}
        check(seen == expected, f"(completion slot, copy taken) covered {sorted(seen)}")
        self.results["pair reached by the read and the write, per (PAIR_MAP slot, slot of "
                     "cycle A)"] = reached


# Soft reset timing, counted from the cycle in which the clearing write completes
CLEAR_TO_STROBE = 5
READY_AFTER_CLEAR = CLEAR_TO_STROBE - 1
# Setups in the cycle before the first strobe (cycle A is the strobe cycle) and in it
RELEASE_OFFSETS = (CLEAR_TO_STROBE - 1, CLEAR_TO_STROBE)
# A write completing here changes the registers in the cycle in which DP_READY rises,
# so the copy never follows it
BEHIND_RELEASE = READY_AFTER_CLEAR - 1


class PairMapAtRelease(PairMapCopy):
    """PAIR_MAP changes around a soft reset, and a DFE tap 1 write follows with its
    cycle A in the first strobe cycle or in window 0. While DP_READY is low the copy
    follows the registers, and from window 0 on it holds every earlier write."""

    async def released_write(self, lane, value, offset, behind):
        """Soft reset, then the DFE write set up `offset` cycles after the clearing write.
        With `behind` the PAIR_MAP write completes BEHIND_RELEASE cycles after the
        clearing write, otherwise it is made in the reset."""
        env = self.env
        await env.write("CTRL", regmap.CTRL_SOFT_RESET)
        if not behind:
            await env.write("PAIR_MAP", ROTATED_MAP)
        await env.pins.cycles(8)
        start = env.pins.timebase.cycle + 2
        items = [ApbItem(write=True, addr=regmap.addr_of("CTRL"), data=0, not_before=start)]
        if behind:
            items.append(ApbItem(write=True, addr=regmap.addr_of("PAIR_MAP"), data=ROTATED_MAP,
                                 not_before=start + BEHIND_RELEASE))
        items.append(ApbItem(write=True, addr=regmap.coef_address("dfe", lane, 1), data=value,
                             not_before=start + 1 + offset))
        records = await env.transfers(items)
        released, record = records[0].cycle, records[-1]
        setup = record.cycle - record.wait_states - 1
        check(released == start + 1 and setup == released + offset,
              f"clearing write completed in cycle {released} and the DFE write set up in "
              f"cycle {setup}, planned {start + 1} and {start + 1 + offset}")
        if behind:
            check(records[1].cycle == released + BEHIND_RELEASE,
                  f"PAIR_MAP write completed {records[1].cycle - released} cycles after the "
                  f"clearing write, planned {BEHIND_RELEASE}")
        check(not record.slverr, f"DFE write set up {offset} cycles after the release "
              "answered PSLVERR")

    async def body(self):
        env = self.env
        await env.start_bench()
        await env.pins.cycles(SLOTS * 4)
        cleared = (0,) * 4
        outcomes = {}
        cases = [(offset, behind) for behind in (False, True) for offset in RELEASE_OFFSETS]
        for number, (offset, behind) in enumerate(cases * 2):
            lane = (number + 1) % 4
            value = WRITTEN + number
            await self.released_write(lane, value, offset, behind)

            # Cycle A is the strobe cycle or the first cycle of window 0
            taken = not behind or offset == CLEAR_TO_STROBE
            pair = lanes(ROTATED_MAP if taken else IDENTITY_MAP)[lane]
            landed = list(cleared)
            landed[pair] = value
            await env.pins.until_window(4)
            await self.check_marks(
                ROTATED_MAP, landed, f"write of lane {lane} with cycle A "
                f"{offset + 1 - CLEAR_TO_STROBE} cycles after the first strobe, PAIR_MAP "
                f"written {'behind the release' if behind else 'in reset'}, pair {pair} "
                "expected")
            outcomes.setdefault(("behind" if behind else "in reset", offset), []).append(pair)
            await self.set_map(IDENTITY_MAP)
        self.results["pair reached, per (PAIR_MAP write, setup after the release)"] = outcomes


@cocotb.test()
async def master_quiet(dut):
    await run_uvm_test(MasterQuiet)


@cocotb.test()
async def slave_search(dut):
    await run_uvm_test(SlaveSearch)


@cocotb.test()
async def slave_running(dut):
    await run_uvm_test(SlaveRunning)


@cocotb.test()
async def pair_map_copy(dut):
    await run_uvm_test(PairMapCopy)


@cocotb.test()
async def pair_map_at_release(dut):
    await run_uvm_test(PairMapAtRelease)
