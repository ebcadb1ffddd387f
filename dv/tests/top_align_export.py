"""DFE taps and ALIGN from the first export window on, after a late return or move by -1."""

import cocotb
from lortb import LorTest, RandomSource, regmap, run_uvm_test
from top_common import STATE_NAMES, StateLog, check, program

FFE, NEXT, DFE, EXPORT, DATA = 3, 4, 5, 6, 7
PAIR = 1
SEED = 11
AMPLITUDE = 400

GUARD = 8
DFE_TAPS = 24
ROUND_CYCLES = 12
SLOTS = 3
READ_CYCLES = 2
FREEZE = 1 << 31
STATUS_STATE = 0xF
STATUS_EXPORT_READY = 1 << 4
STATUS_DATA_MODE = 1 << 6

# Stated FFE taps that make the check of the pair ask for -1 (MINUS 4 is -1,024)
PRECURSOR = -3000
POSTCURSOR = 0
MINUS = 4

# Windows counted from the decision T_d. The stall test sees h_p <= 4095 - 512 from
# 512 windows after the move edge, and the DFE state then ends at the edge that ends
# the first quiet window, three windows after the return decision.
MOVE_DELAY = 3
STALL_WINDOWS = 512
RETURN_DELAY = MOVE_DELAY + STALL_WINDOWS
QUIET_DELAY = 3
STALL_MSE = 1 << 17

NEXT_WINDOWS = 10
DECISION_LIMIT = 400
EXPORT_LIMIT = 6000
DATA_READS_FROM = 160

# Slave role, timing loop released and in its last gear from the start, FFE and DFE
# frozen so that only the window writes, the move and the return change their taps
STARTUP = {
    "DURATION_AGC": 32,
    "DURATION_ECHO": 64,
    "DURATION_NEXT": NEXT_WINDOWS,
    "TED_HOLD": 0,
    "TED_GEAR": 0,
    "TED_FREQ": 0,
    "GROUP_FFE": FREEZE | regmap.BY_NAME["GROUP_FFE"].reset,
    "GROUP_DFE": FREEZE | regmap.BY_NAME["GROUP_DFE"].reset,
    "MSE_THRESH_DATA": 0,
}


def align_ctrl(enable):
    return enable | MINUS << 8


def word(stated):
    return (stated << GUARD) & 0xFFFF_FFFF


def signed(value):
    return value - (1 << 32) if value >> 31 else value


def written_tap(tap):
    """Distinct stated value written into DFE tap `tap` of the pair."""
    return (-1) ** tap * (100 * tap + 37)


def dfe_round_cycle(pair, tap):
    return (DFE_TAPS * pair + tap - 1) % ROUND_CYCLES


def tap_in_slot(pair, window, slot):
    """The lowest DFE tap of `pair` whose slot falls in (window, slot)."""
    cycle = SLOTS * (window % 4) + slot
    return next(tap for tap in range(1, DFE_TAPS + 1) if dfe_round_cycle(pair, tap) == cycle)


class AlignExport(LorTest):
    """Pair 1 moves by -1 and stalls, and the return lands at the end of the DFE state.
    From STATUS.EXPORT_READY on, every DFE tap and ALIGN must read as in data mode.

    The announcement is sampled at the strobe edge that ends the first export window
    E1, so the state is data from E1 + 2 and the burst that starts in export runs on
    into data. A bus transfer can only read either ALIGN in slot 2 of E1 or the DFE
    tap whose slot falls in slot 2 of E2 right after STATUS in slot 0 of E1, so
    `first` picks one of the two.
    """

    first = "tap"

    def configure(self, env):
        env.make_source = lambda run: RandomSource(SEED, amplitude=AMPLITUDE)

    async def body(self):
        env = self.env
        await env.start_bench()
        env.run.announce_delay = 0
        self.log = StateLog(env)
        self.failures = []
        await program(env, {**STARTUP, **self.registers()})
        await env.write("CTRL", regmap.CTRL_START)
        await self.until_state(FFE)

        # DFE taps first, so that the move shifts the written values
        for tap in range(1, DFE_TAPS + 1):
            await env.write(regmap.coef_address("dfe", PAIR, tap), word(written_tap(tap)))
        await env.write(regmap.coef_address("ffe", PAIR, 5), word(POSTCURSOR))
        await env.write(regmap.coef_address("ffe", PAIR, 3), word(PRECURSOR))

        decided = await self.decide()
        self.results["decision T_d"] = decided
        returned = decided + RETURN_DELAY

        # Move edge, stall test and return edge, unless export comes first
        reads = {}
        for window in (decided + 2, decided + MOVE_DELAY):
            reads[window] = await self.read_in(window, "ALIGN")
        await self.during_dfe(decided)
        mse = await self.read_in(returned, f"MSE_{PAIR}")
        for window in (returned + 2, returned + MOVE_DELAY):
            reads[window] = await self.read_in(window, "ALIGN")

        first_export = await self.until_export()
        early, burst, status = await self.export_reads(first_export)
        data_status, data = await self.data_reads(first_export)

        self.check_snapshot(first_export, early, burst, data)
        self.check_restored(data, data_status)
        self.check_duration(decided, first_export, status, mse, reads)
        check(not self.failures, "; ".join(self.failures))

    def registers(self):
        raise NotImplementedError

    async def decide(self):
        raise NotImplementedError

    async def during_dfe(self, decided):
        pass

    def programmed_last(self, decided):
        raise NotImplementedError

    def expect(self, condition, message):
        if not condition:
            self.failures.append(message)

    # Timing
    def export_pending(self):
        return self.env.run.model.state == EXPORT and self.log.first(EXPORT) is None

    async def until_state(self, state, limit=100_000):
        env = self.env
        start = env.run.model.window
        while self.log.first(state) is None:
            check(env.run.model.window - start < limit,
                  f"state {STATE_NAMES[state]} not reached within {limit} windows")
            await env.pins.cycles(1)
        return self.log.first(state)

    async def until_decision(self, limit):
        aligner = self.env.run.model.aligner
        start = self.env.run.model.window
        while not aligner.decisions:
            check(self.env.run.model.window - start < limit,
                  f"no alignment move within {limit} windows of window {start}")
            await self.env.pins.cycles(1)
        moves = [(move.decided, move.pair, move.step) for move in aligner.decisions]
        check(len(moves) == 1 and moves[0][1:] == (PAIR, -1),
              f"alignment moves {moves}, pair {PAIR} by -1 expected")
        return moves[0][0]

    async def read_in(self, window, name):
        """Reads a register in slot 1 of `window`. Returns None when export begins first,
        so that nothing stands in the way of the STATUS read in slot 0 of E1."""
        pins = self.env.pins
        while True:
            timebase = pins.timebase
            if self.export_pending():
                return None
            if (timebase.window, timebase.slot) >= (window - 1, 1):
                break
            await pins.cycles(1)
        record = await self.env.read(name, finish_slot=1)
        check((record.window, record.slot) == (window, 1),
              f"{name} read in window {record.window} slot {record.slot}, "
              f"window {window} slot 1 planned")
        return record.data

    async def until_export(self):
        env = self.env
        start = env.run.model.window
        while not self.export_pending():
            check(env.run.model.window - start < EXPORT_LIMIT,
                  f"no export within {EXPORT_LIMIT} windows of window {start}")
            await env.pins.cycles(1)
        first_export = env.run.model.window
        timebase = env.pins.timebase
        check(timebase.window == first_export - 1 and timebase.slot in (0, 1),
              f"export from window {first_export} seen in window {timebase.window} "
              f"slot {timebase.slot}, too late for a STATUS read in its slot 0")
        return first_export

    async def read_tap(self, tap):
        record = await self.env.read(regmap.coef_address("dfe", PAIR, tap))
        served = 3 * record.window + record.slot - READ_CYCLES
        return record.data, served

    # Reads
    async def export_reads(self, first_export):
        env = self.env
        record = await env.read("STATUS", finish_slot=0)
        check((record.window, record.slot) == (first_export, 0),
              f"STATUS read in window {record.window} slot {record.slot}, window "
              f"{first_export} slot 0 planned")
        status = record.data
        self.expect(status & STATUS_EXPORT_READY and status & STATUS_STATE == EXPORT,
                    f"STATUS reads 0x{status:08X} in window {first_export}, export expected")

        early = {}
        if self.first == "tap":
            second = first_export + 1
            tap = tap_in_slot(PAIR, second, 2)
            value, served = await self.read_tap(tap)
            check(served == SLOTS * second + 2, f"DFE tap {tap} served in cycle {served}, "
                  f"window {second} slot 2 planned")
            early[tap] = (value, second)
        else:
            record = await env.read("ALIGN", finish_slot=2)
            check((record.window, record.slot) == (first_export, 2),
                  f"ALIGN read in window {record.window} slot {record.slot}, window "
                  f"{first_export} slot 2 planned")
            early["ALIGN"] = (record.data, first_export)

        burst = {}
        for tap in range(1, DFE_TAPS + 1):
            value, served = await self.read_tap(tap)
            burst[tap] = (value, served // SLOTS)
        record = await env.read("ALIGN")
        burst["ALIGN"] = (record.data, record.window)
        self.results["first export window E1"] = first_export
        self.results["STATUS in E1"] = hex(status)
        self.results["first read after STATUS"] = {key: (hex(value), window)
                                                   for key, (value, window) in early.items()}
        self.results["burst from E1 ends in window"] = env.run.model.window
        return early, burst, status

    async def data_reads(self, first_export):
        env = self.env
        await env.pins.until_window(max(env.pins.timebase.window + 1,
                                        first_export + DATA_READS_FROM))
        states = [self.log.states.get(window) for window in range(first_export,
                                                                 first_export + 3)]
        self.expect(states == [EXPORT, EXPORT, DATA],
                    f"states {states} in windows {first_export} to {first_export + 2}, "
                    f"export, export and data expected from the announcement in "
                    f"{first_export}")
        data = {}
        for tap in range(1, DFE_TAPS + 1):
            data[tap], _ = await self.read_tap(tap)
        data["ALIGN"] = (await env.read("ALIGN")).data
        status = (await env.read("STATUS")).data
        self.results["STATUS in data"] = hex(status)
        self.results["ALIGN in data"] = regmap.align_of(data["ALIGN"])
        return status, data

    # Checks
    def check_snapshot(self, first_export, early, burst, data):
        for key, (value, window) in [*early.items(), *burst.items()]:
            name = "ALIGN" if key == "ALIGN" else f"DFE tap {key} of pair {PAIR}"
            self.expect(value == data[key],
                        f"{name} reads 0x{value:08X} in window {window} (export from "
                        f"{first_export}), 0x{data[key]:08X} in data")

    def check_restored(self, data, status):
        # A return on registers that did not adapt is the exact inverse of the move
        changed = {tap: signed(data[tap]) >> GUARD for tap in range(1, DFE_TAPS + 1)
                   if signed(data[tap]) != written_tap(tap) << GUARD}
        self.expect(not changed, f"DFE taps of pair {PAIR} in data {changed}, the written "
                    f"values {[written_tap(tap) for tap in changed]} expected after the "
                    f"move and its return")
        align = regmap.align_of(data["ALIGN"])
        self.expect(align == [0] * 4, f"ALIGN reads {align} in data, all 0 expected after "
                    "the return")
        self.expect(status & STATUS_DATA_MODE and status & regmap.STATUS_ALIGN_DONE,
                    f"STATUS reads 0x{status:08X} in data, DATA_MODE and ALIGN_DONE expected")

    def check_duration(self, decided, first_export, status, mse, reads):
        returned = decided + RETURN_DELAY
        last = first_export - 1
        expected = returned + QUIET_DELAY
        programmed = self.programmed_last(decided)
        dfe = self.log.first(DFE)
        self.results["DFE state"] = (dfe, last)
        self.results["last DFE window by duration"] = programmed
        self.results[f"MSE_{PAIR} in T_d + {RETURN_DELAY}"] = mse
        returns = list(self.env.run.model.aligner.returns)
        self.results["returns (window, pair)"] = returns

        self.expect(mse is not None and mse >= STALL_MSE,
                    f"MSE_{PAIR} reads {mse} in window {returned}, at least {STALL_MSE} "
                    "needed for the stall")
        self.expect(returns == [(returned, PAIR)], f"the model returns {returns}, "
                    f"pair {PAIR} in window {returned} expected")
        self.expect(last == expected and programmed < last,
                    f"DFE state from {dfe} to {last} (by duration to {programmed}), the "
                    f"return decided in {returned} gives {expected} as its last window")
        wrong = [window for window in range(dfe, last + 1)
                 if self.log.states.get(window) != DFE]
        self.expect(not wrong, f"windows {wrong[:4]} of the DFE state hold another state")

        # A returned pair waits for its retry, so ALIGN_DONE sets from the second export window
        self.expect(not status & regmap.STATUS_ALIGN_DONE,
                    f"STATUS reads 0x{status:08X} in window {first_export} with ALIGN_DONE, "
                    "which a pair waiting for its retry holds off to the next window")
        wanted = {decided + 2: 0, decided + MOVE_DELAY: -1, returned + 2: -1,
                  returned + MOVE_DELAY: 0}
        seen = {window: None if value is None else regmap.align_of(value)[PAIR]
                for window, value in reads.items()}
        self.results[f"ALIGN of pair {PAIR} around the move and the return"] = seen
        self.expect(seen == wanted, f"ALIGN of pair {PAIR} reads {seen} (None where export "
                    f"had begun), {wanted} expected")


class ReturnExport(AlignExport):
    """Case A: the move by -1 in the FFE state, its return in T_d + 515 and the DFE
    duration programmed to end in T_d + `offset`."""

    offset = 515

    def registers(self):
        return {"ALIGN_CTRL": align_ctrl(1)}

    async def decide(self):
        decided = await self.until_decision(DECISION_LIMIT)
        check(self.log.states.get(decided) == FFE, f"move decided in window {decided} "
              f"in state {self.log.states.get(decided)}, FFE expected")
        await self.env.write("DURATION_FFE", 1)
        return decided

    async def during_dfe(self, decided):
        dfe = await self.until_state(DFE)
        record = await self.env.write("DURATION_DFE", decided + self.offset - dfe + 1)
        taken = self.env.pins.timebase.effective_window(record.window, record.slot)
        check(taken <= decided + self.offset, f"DURATION_DFE taken from window {taken}")

    def programmed_last(self, decided):
        return decided + self.offset


class MoveExport(AlignExport):
    """Case B: the check enabled from the last NEXT window T_n, where it decides the move
    by -1, with DURATION_DFE 1."""

    def registers(self):
        return {"ALIGN_CTRL": align_ctrl(0), "DURATION_DFE": 1}

    async def decide(self):
        env = self.env
        await env.write("DURATION_FFE", 1)
        last_next = await self.until_state(NEXT) + NEXT_WINDOWS - 1
        await env.pins.until_window(last_next - 2, 1)
        record = await env.write("ALIGN_CTRL", align_ctrl(1), finish_slot=0)
        check((record.window, record.slot) == (last_next - 1, 0),
              f"ALIGN_CTRL written in window {record.window} slot {record.slot}, window "
              f"{last_next - 1} slot 0 planned")
        decided = await self.until_decision(MOVE_DELAY)
        check(decided == last_next, f"move decided in window {decided}, the last NEXT "
              f"window {last_next} expected")
        return decided

    def programmed_last(self, decided):
        return decided + 1


class Return515Tap(ReturnExport):
    offset = 515
    first = "tap"


class Return515Align(ReturnExport):
    offset = 515
    first = "align"


class Return516Tap(ReturnExport):
    offset = 516
    first = "tap"


class Return516Align(ReturnExport):
    offset = 516
    first = "align"


class MoveTap(MoveExport):
    first = "tap"


class MoveAlign(MoveExport):
    first = "align"


@cocotb.test()
async def return_515_tap(dut):
    await run_uvm_test(Return515Tap)


@cocotb.test()
async def return_515_align(dut):
    await run_uvm_test(Return515Align)


@cocotb.test()
async def return_516_tap(dut):
    await run_uvm_test(Return516Tap)


@cocotb.test()
async def return_516_align(dut):
    await run_uvm_test(Return516Align)


@cocotb.test()
async def move_tap(dut):
    await run_uvm_test(MoveTap)


@cocotb.test()
async def move_align(dut):
    await run_uvm_test(MoveAlign)
