"""Start-up restart, interrupt sources and counter saturation."""

import time

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer
from cocotb.utils import get_sim_time
from lormodel.model import SWITCH_WINDOW
from lortb import ChannelSource, ClipBursts, LorTest, RandomSource, regmap, run_uvm_test
from lortb.pins import ADC_W, PERIOD_PS, TX_W, pack
from top_common import (FFE_MAIN_TAP, FFE_PRECURSOR, STATE_NAMES, StateLog, check, program,
                        wait_state)

IDLE, AGC, ECHO, FFE, NEXT, DFE, EXPORT, DATA = range(8)
FFE_MAIN_WORD = 0x0010_0000
CLEAR_LAND = 5

# Taps read before and after the restart clear: a few of every block
SAMPLE_TAPS = ([("echo", p, j) for p in range(4) for j in (0, 7, 8, 31)]
               + [("next", c, j) for c in (0, 5, 11) for j in (0, 11)]
               + [("ffe", p, k) for p in range(4) for k in (0, 3, 4, 5, 15)]
               + [("dfe", i, k) for i in range(4) for k in (1, 24)])


# The export check only counts an average that has run for 2^(MSE_SHIFT + 2) windows
# of the DFE phase, so the restart cases shorten the average to fit their phases
SHORT_AVERAGE = 6


class StartupRestart(LorTest):
    """MSE_THRESH_DATA of 1 fails the export check, so the start-up begins again."""

    durations = {"DURATION_AGC": 600, "DURATION_ECHO": 300, "DURATION_FFE": 300,
                 "DURATION_NEXT": 200, "DURATION_DFE": 400, "MSE_CTRL": SHORT_AVERAGE}

    def configure(self, env):
        env.make_source = lambda run: ChannelSource(3, 12, True)

    async def read_sample(self, env):
        values = {}
        for block, number, tap in SAMPLE_TAPS:
            record = await env.read(regmap.coef_address(block, number, tap))
            check(not record.slverr, f"{block} {number} tap {tap}: PSLVERR on a valid tap")
            values[(block, number, tap)] = (record.data, record.window)
        return values

    async def body(self):
        env = self.env
        log = StateLog(env)
        await env.start_bench()
        await program(env, {**self.durations, "MSE_THRESH_DATA": 1,
                            "IRQ_ENABLE": regmap.IRQ_RESTART})
        await env.write("CTRL", regmap.CTRL_START)
        await wait_state(env, DFE, limit=3000)
        before = await self.read_sample(env)
        for block in ("echo", "next", "ffe", "dfe"):
            adapted = [value for (name, _, tap), (value, _) in before.items()
                       if name == block and not (name == "ffe" and tap >= FFE_PRECURSOR)]
            check(any(adapted), f"every sampled {block} tap is 0 before the restart")

        restart = None
        while restart is None:
            await env.pins.cycles(3 * 20)
            restart = log.first_change(0, DFE, AGC)
            check(env.run.model.window < 4000, "no restart after the DFE phase")
        self.results["restart window"] = restart
        check(log.states[restart - 1] == DFE, "restart not entered from the DFE phase")

        # Front end and timing loop back at their reset values from the window after
        await env.pins.until_window(restart + 4)
        pga = (await env.read("PGA")).data
        phase = (await env.read("PHASE")).data
        gains = [(await env.read(f"GAIN_{pair}")).data for pair in range(4)]
        check(pga == 0x2020_2020 and phase == 0, f"PGA 0x{pga:08X} PHASE {phase} after the restart")
        check(gains == [128] * 4, f"GAIN after the restart {gains}, GAIN_INIT is 128")
        restarts = (await env.read("RESTARTS")).data
        check(restarts == 1, f"RESTARTS 0x{restarts:08X} after one restart")
        pending = (await env.read("IRQ_STATUS")).data
        check(pending & regmap.IRQ_RESTART, f"IRQ_STATUS 0x{pending:03X} without RESTART")
        check(env.pins.sample.irq == 1, "irq_o low with RESTART pending and enabled")

        # Every coefficient reads 0 once the clear round has landed
        # The clear round begins at the first window of round phase 0 after W + 3
        clear_round = restart + 4 + (-(restart + 4)) % 4
        await env.pins.until_window(clear_round + CLEAR_LAND)
        after = await self.read_sample(env)
        for (block, number, tap), (value, window) in after.items():
            check(log.states[window] == AGC, f"{block} {number} tap {tap} read outside AGC")
            expected = FFE_MAIN_WORD if block == "ffe" and tap == FFE_MAIN_TAP else 0
            check(value == expected,
                  f"{block} {number} tap {tap} reads 0x{value:08X} after the restart clear")
        self.results["taps read after the clear"] = len(after)

        # With the check off the second start-up exports
        await env.write("MSE_THRESH_DATA", 0)
        await wait_state(env, EXPORT, limit=3000)
        check(log.first_change(restart, AGC, ECHO) is not None, "start-up did not run again from AGC")


NOISY_DB = -20.0
THRESHOLDS = [f"MSE_THRESH_{phase}" for phase in ("ECHO", "FFE", "NEXT", "DFE", "DATA")]


class NoisyStartupRestart(LorTest):
    """Short phases on a channel with noise 46 dB above the default leave every average
    far above the reset MSE_THRESH_DATA, so the start-up restarts from AGC and runs
    again. The phases alone would fail the check too, at 90,000 to 120,000 on the
    default channel, so the noise only keeps the case failing if they grow."""

    durations = {"DURATION_AGC": 600, "DURATION_ECHO": 300, "DURATION_FFE": 300,
                 "DURATION_NEXT": 200, "DURATION_DFE": 400, "MSE_CTRL": SHORT_AVERAGE}

    def configure(self, env):
        env.make_source = lambda run: ChannelSource(3, 12, True, noise_db=NOISY_DB)

    async def body(self):
        env = self.env
        log = StateLog(env)
        levels = {}
        env.scoreboard.window_hooks.append(
            lambda run, window, out: levels.__setitem__(
                window, [run.model.cfg.read(regmap.addr_of(f"MSE_{pair}")) for pair in range(4)]))
        await env.start_bench()
        for name in THRESHOLDS:
            record = await env.read(name)
            check(record.data == regmap.BY_NAME[name].reset,
                  f"{name} reads 0x{record.data:08X} before the start, reset value "
                  f"0x{regmap.BY_NAME[name].reset:08X}")
            # The echo phase runs to its duration at reset, and every other threshold is on
            check((record.data == 0) == (name == "MSE_THRESH_ECHO"),
                  f"{name} reads 0x{record.data:08X} before the start")
        await program(env, {**self.durations, "IRQ_ENABLE": regmap.IRQ_RESTART})
        await env.write("CTRL", regmap.CTRL_START)

        restart = None
        while restart is None:
            await env.pins.cycles(3 * 20)
            restart = log.first_change(0, DFE, AGC)
            check(log.first_change(0, DFE, EXPORT) is None, "the noisy start-up exported")
            check(env.run.model.window < 4000, "no restart after the DFE phase")
        threshold = regmap.BY_NAME["MSE_THRESH_DATA"].reset
        check(max(levels[restart - 1]) >= threshold,
              f"restart with every MSE under {threshold} ({levels[restart - 1]})")
        self.results["restart window"] = restart
        self.results["MSE at the end of the DFE phase"] = levels[restart - 1]

        restarts = (await env.read("RESTARTS")).data
        check(restarts == 1, f"RESTARTS 0x{restarts:08X} after one restart")
        pending = (await env.read("IRQ_STATUS")).data
        check(pending & regmap.IRQ_RESTART, f"IRQ_STATUS 0x{pending:03X} without RESTART")
        await wait_state(env, ECHO, limit=1000)
        check(log.first_change(restart, AGC, ECHO) is not None,
              "start-up did not run again from AGC")


ONE_WINDOW_PHASES = {"DURATION_AGC": 1, "DURATION_ECHO": 1, "DURATION_FFE": 1,
                     "DURATION_NEXT": 1, "DURATION_DFE": 1}


class ShortestStartup(LorTest):
    """Every phase one window long, too short for the export check, then 300 windows of
    data."""

    def configure(self, env):
        env.make_source = lambda run: RandomSource(47 + run)

    async def body(self):
        env = self.env
        await env.start_bench()
        await program(env, ONE_WINDOW_PHASES)
        await env.write("CTRL", regmap.CTRL_START)
        data = await wait_state(env, DATA, limit=100)
        await env.pins.until_window(data + 300)
        self.results["data from window"] = data


# One-window phases but for a DFE phase as long as the shortest average, so that the
# export check counts
CHECKED_DFE = 5
CHECKED_PHASES = {**ONE_WINDOW_PHASES, "DURATION_DFE": CHECKED_DFE, "MSE_CTRL": 0}
# Shortest AGC state after a start-up restart, whatever DURATION_AGC holds
RESTART_AGC_FLOOR = 19


def checked_states(start, last):
    """States of the checked start-up from the window that holds START up to `last`,
    with the windows that begin a start-up restart."""
    states, restarts = {start: IDLE}, []
    agc, window = 1, start + 1
    while window <= last:
        phases = [AGC] * agc + [ECHO, FFE, NEXT] + [DFE] * CHECKED_DFE
        for offset, state in enumerate(phases):
            states[window + offset] = state
        window += len(phases)
        restarts.append(window)
        agc = RESTART_AGC_FLOOR
    return {w: s for w, s in states.items() if w <= last}, [w for w in restarts if w <= last]


class BackToBackRestarts(LorTest):
    """Short adaptation phases and a failed export check restart the start-up in
    every round, so restart windows and their clear rounds fall in every round phase.
    The AGC state after a restart lasts 19 windows, so a round takes 27 windows and
    every clear round lands inside the AGC state of its own restart."""

    def configure(self, env):
        env.make_source = lambda run: RandomSource(47 + run)

    async def body(self):
        env = self.env
        log = StateLog(env)
        await env.start_bench()
        # An MSE_SHIFT of 0 makes the MSE the last squared error, so the export check
        # fails from the first round on
        await program(env, {**CHECKED_PHASES, "MSE_THRESH_DATA": 1})
        record = await env.write("CTRL", regmap.CTRL_START)
        start = record.window + (2 if record.slot == 2 else 1)
        await env.pins.cycles(3 * 480)

        # The scoreboard checks every read against the model
        restarts = await env.read("RESTARTS")
        states, expected = checked_states(start, restarts.window)
        check(restarts.data == len(expected),
              f"RESTARTS {restarts.data} in window {restarts.window}, expected "
              f"{len(expected)} with restart windows {expected}")
        phases = {window % 4 for window in expected}
        check(len(expected) >= 16 and phases == {0, 1, 2, 3},
              f"restart windows {expected} do not cover every round phase")
        for block, number, tap in SAMPLE_TAPS:
            record = await env.read(regmap.coef_address(block, number, tap))
            check(not record.slverr, f"{block} {number} tap {tap}: PSLVERR on a valid tap")

        # The tap reads take many windows, so the log holds every window up to the count
        for window, state in states.items():
            check(log.states.get(window) == state,
                  f"state {log.states.get(window)} in window {window}, the start-up with "
                  f"START held from window {start} gives {STATE_NAMES[state]}")
        self.results["restarts"] = restarts.data
        self.results["restart windows"] = expected


class Interrupts(LorTest):
    """Raises every slave-role IRQ_STATUS source on random words, clears each by W1C,
    and sets CLIP in the very cycle of its W1C."""

    dfe_duration = 64
    mse_ctrl = 4

    def configure(self, env):
        env.make_source = lambda run: RandomSource(41 + run)
        env.make_clips = lambda run: ClipBursts(43, rate=0.0)

    async def collect(self, env, seen, windows):
        """Reads IRQ_STATUS every few windows and clears what it finds."""
        stop = env.run.model.window + windows
        while env.run.model.window < stop:
            await env.pins.cycles(3 * 7)
            pending = (await env.read("IRQ_STATUS")).data
            if pending:
                seen |= pending
                await env.write("IRQ_STATUS", pending)
        return seen

    async def body(self):
        env = self.env
        await env.start_bench()
        await program(env, {"DURATION_AGC": 40, "DURATION_ECHO": 40, "DURATION_FFE": 40,
                            "DURATION_NEXT": 40, "DURATION_DFE": self.dfe_duration,
                            "MSE_CTRL": self.mse_ctrl,
                            "MSE_THRESH_DATA": 1, "IMPULSE": 200 << 16 | 4,
                            "IRQ_ENABLE": regmap.IRQ_BITS})
        env.run.announce_delay = 8
        seen = 0
        await env.write("CTRL", regmap.CTRL_START)
        seen = await self.collect(env, seen, 300)
        check(seen & regmap.IRQ_RESTART, f"no RESTART after a failed export check (0x{seen:03X})")

        # Export and data, then the alarm on the random words and its retrain
        await program(env, {"MSE_THRESH_DATA": 0, "ALARM_THRESH": 1,
                            "ALARM_CTRL": 1 << 31 | ECHO << 16 | 4})
        seen = await self.collect(env, seen, 600)

        # Clips, a diagnostics search
        env.run.clips.place(env.run.model.window + 20, 2, 3, rail=-1024)
        await program(env, {"DIAG_CTRL": regmap.DIAG_START | 1 << 4 | 2 << 8 | 50 << 16})
        seen = await self.collect(env, seen, 120)
        self.results["sources seen"] = f"0x{seen:03X}"
        # LINE_BLOCK needs a crossing blocked at the edge of the line range in the master
        # role, which these random words cannot give, so it is left to the crossing cases
        raisable = regmap.IRQ_BITS & ~regmap.IRQ_LINE_BLOCK
        check(seen == raisable, f"interrupt sources seen 0x{seen:03X}, expected all of "
              f"0x{raisable:03X}")

        # A W1C of CLIP that completes in the slot-0 cycle of its event keeps the bit
        await env.write("ALARM_CTRL", 0)
        await env.write("IRQ_STATUS", regmap.IRQ_BITS)
        word = env.run.model.window + 12
        env.run.clips.place(word, 0, 1)
        await env.pins.until_window(word, slot=1)
        record = await env.write("IRQ_STATUS", regmap.IRQ_CLIP, finish_slot=0)
        check((record.window, record.slot) == (word + 1, 0),
              f"W1C completed in window {record.window} slot {record.slot}, planned {word + 1} slot 0")
        pending = (await env.read("IRQ_STATUS")).data
        check(pending & regmap.IRQ_CLIP, f"CLIP lost to a W1C in its event cycle (0x{pending:03X})")
        await env.write("IRQ_STATUS", regmap.IRQ_CLIP)
        pending = (await env.read("IRQ_STATUS")).data
        check(not pending & regmap.IRQ_CLIP, f"CLIP still set after its W1C (0x{pending:03X})")
        await env.pins.cycles(3 * 20)
        self.results["state at the end"] = STATE_NAMES[env.scoreboard.last_out.seq_state]


class RetrainInSwitchWindow(Interrupts):
    """Interrupts with the shorter DFE phase and average, where the alarm retrains
    while the switch window of every pair is still open."""

    dfe_duration = 40
    mse_ctrl = 3

    async def body(self):
        retrains = []

        def hook(run, window, out):
            if out.seq_state == ECHO and run.states.get(window - 1) == DATA:
                retrains.append((window, list(run.model.switch_index)))

        self.env.scoreboard.window_hooks.append(hook)
        await super().body()

        # Residual-mode errors of the switch window must stay unqualified in the echo state
        check(retrains, "no retrain from data")
        window, switch = retrains[0]
        first_residual = window - 8
        open_pairs = [p for p, start in enumerate(switch)
                      if start is not None and first_residual < start + SWITCH_WINDOW]
        check(open_pairs, f"retrain in window {window} after the switch windows {switch}")
        self.results["retrain window"] = window
        self.results["pairs retrained in their switch window"] = open_pairs


COUNT_MAX = 0xFFFF
DRIVE_PS = 100
SAMPLE_PS = 700
RESET_CYCLES = 8
# Two pairs sit on a rail and two one step inside it, which is no clip
COUNTER_ADC = (1023, -1024, 1022, -1023)
CLIPPING = (True, True, False, False)
# Short adaptation phases and a failed export check, so the start-up restarts every
# 27 windows. DURATION_AGC at the floor of the AGC state after a restart keeps the
# first round, which starts from idle, as long as the others.
RESTART_AGC = RESTART_AGC_FLOOR
RESTART_DFE = 5
RESTART_PERIOD = RESTART_AGC + 3 + RESTART_DFE
SHORT_PHASES = {"DURATION_AGC": RESTART_AGC, "DURATION_ECHO": 1, "DURATION_FFE": 1,
                "DURATION_NEXT": 1, "DURATION_DFE": RESTART_DFE, "MSE_CTRL": 0,
                "MSE_THRESH_DATA": 1, "IMPULSE": 1 << 16 | 0x10}


class FreeRun:
    """lor_top on a free-running clock with constant inputs, the model stepped alongside.

    Python touches the pins only around register accesses, so the simulator runs at
    its own speed in between. Cycle k ends at the rising edge after falling edge k.
    """

    def __init__(self, dut):
        from lormodel import Config, RefModel
        self.dut = dut
        self.cfg = Config()
        self.model = RefModel(self.cfg, reduced=True)
        self.pending = []
        self.origin = None
        self.first_strobe = None
        self.reads = 0

    async def goto(self, cycle, offset):
        delay = self.origin + cycle * PERIOD_PS + offset - get_sim_time(unit="ps")
        check(delay >= 0, f"cycle {cycle} is already past")
        if delay:
            await Timer(delay, unit="ps")

    def cycle_of(self, window, slot):
        return self.first_strobe + 1 + 3 * window + slot

    async def start(self):
        dut = self.dut
        for name in ("psel_i", "penable_i", "pwrite_i", "paddr_i", "pwdata_i", "pstrb_i",
                     "pprot_i", "pcs_lpi_i", "pcs_data_start_i"):
            getattr(dut, name).value = 0
        dut.afe_adc_i.value = pack(COUNTER_ADC, ADC_W)
        dut.pcs_tx_i.value = pack([0] * 4, TX_W)
        # Verilator applies an asynchronous reset on its falling edge only
        dut.rst_n.value = 1
        await Timer(1, unit="ps")
        dut.rst_n.value = 0
        await Timer(1, unit="ns")
        Clock(dut.clk, PERIOD_PS, unit="ps").start()
        await FallingEdge(dut.clk)
        self.origin = get_sim_time(unit="ps")
        await self.goto(RESET_CYCLES, DRIVE_PS)
        dut.rst_n.value = 1
        for cycle in range(RESET_CYCLES, RESET_CYCLES + 16):
            await self.goto(cycle, SAMPLE_PS)
            if int(dut.afe_strobe_o.value):
                self.first_strobe = cycle
                return
        check(False, "no strobe within 16 cycles of the reset release")

    async def access(self, name, window, slot, write=False, data=0):
        """One APB transfer whose access cycle is (window, slot). Plain registers answer
        without wait states."""
        dut = self.dut
        setup = self.cycle_of(window, slot) - 1
        await self.goto(setup, DRIVE_PS)
        dut.paddr_i.value = regmap.addr_of(name)
        dut.pwrite_i.value = int(write)
        dut.pwdata_i.value = data
        dut.pstrb_i.value = 0xF if write else 0
        dut.psel_i.value = 1
        await self.goto(setup, SAMPLE_PS)
        check(int(dut.afe_strobe_o.value) == int(slot == 0),
              f"strobe out of step in the cycle before window {window} slot {slot}")
        await self.goto(setup + 1, DRIVE_PS)
        dut.penable_i.value = 1
        await self.goto(setup + 1, SAMPLE_PS)
        check(int(dut.pready_o.value) == 1, f"{name}: wait state in window {window}")
        check(int(dut.pslverr_o.value) == 0, f"{name}: PSLVERR in window {window}")
        value = int(dut.prdata_o.value)
        await self.goto(setup + 2, DRIVE_PS)
        dut.psel_i.value = 0
        dut.penable_i.value = 0
        if write:
            self.pending.append((window + (2 if slot == 2 else 1), regmap.addr_of(name), data))
        return value

    def step_model(self, window):
        """Steps the model through `window`, with the writes that take effect on the way."""
        model = self.model
        while model.window <= window:
            for effective, addr, data in list(self.pending):
                if effective <= model.window:
                    self.cfg.write(addr, data)
                    self.pending.remove((effective, addr, data))
            model.step(list(COUNTER_ADC), [0] * 4)

    async def read(self, name, window):
        value = await self.access(name, window, 1)
        self.reads += 1
        self.step_model(window)
        expected = self.cfg.read(regmap.addr_of(name))
        check(value == expected, f"{name} in window {window}: 0x{value:08X}, "
              f"the model holds 0x{expected:08X}")
        return value


class CounterTrack:
    """Expected clip counts and the rule that no counter field ever falls."""

    def __init__(self, bench):
        self.bench = bench
        self.last = {}

    async def read(self, pair, window):
        name = f"COUNT_{pair}"
        value = await self.bench.read(name, window)
        fields = (value & COUNT_MAX, value >> 16)
        clips = min(window, COUNT_MAX) if CLIPPING[pair] else 0
        check(fields[0] == clips, f"{name} in window {window}: {fields[0]} clips, "
              f"{clips} words captured on the rail")
        previous = self.last.get(pair)
        if previous is not None:
            check(all(new >= old for new, old in zip(fields, previous[1])),
                  f"{name} fell from {previous[1]} in window {previous[0]} to {fields} in "
                  f"window {window}")
        self.last[pair] = (window, fields)
        return fields

    async def all_pairs(self, window):
        return [await self.read(pair, window + pair) for pair in range(4)]


def expected_restarts(window, first):
    """RESTARTS in `window` with a restart window every RESTART_PERIOD windows from `first` on."""
    if window < first:
        return 0
    return min((window - first) // RESTART_PERIOD + 1, COUNT_MAX)


async def check_restarts(bench, window, first):
    restarts = await bench.read("RESTARTS", window)
    expected = expected_restarts(window, first)
    check(restarts == expected, f"RESTARTS {restarts} in window {window}, expected {expected} "
          f"with the first restart in window {first}")


@cocotb.test()
async def counter_saturation(dut):
    """Clip counters to saturation and RESTARTS on its way, against the model and the
    restart period."""
    began = time.monotonic()
    bench = FreeRun(dut)
    track = CounterTrack(bench)
    await bench.start()

    window = 2
    for name, value in SHORT_PHASES.items():
        await bench.access(name, window, 0, write=True, data=value)
        window += 1
    await bench.access("CTRL", window, 0, write=True, data=regmap.CTRL_START)
    # START takes effect in the next window and the sequencer leaves idle at its end
    first_restart = window + 1 + 1 + RESTART_PERIOD
    for at in range(first_restart - 2, first_restart + 3 * RESTART_PERIOD):
        await check_restarts(bench, at, first_restart)

    # Clip counts reach 65,535 in window 65,535
    for at in (1_000, 20_000, 40_000, 60_000):
        await track.all_pairs(at)
        await check_restarts(bench, at + 4, first_restart)
    for at in range(65_520, 65_560):
        await track.read(at % 4, at)
    await track.all_pairs(66_000)
    cocotb.log.info(f"{bench.reads} reads against the model up to window "
                    f"{bench.model.window - 1:,}, {time.monotonic() - began:.0f} s")


@cocotb.test()
async def startup_restart(dut):
    await run_uvm_test(StartupRestart)


@cocotb.test()
async def noisy_startup_restart(dut):
    await run_uvm_test(NoisyStartupRestart)


@cocotb.test()
async def shortest_startup(dut):
    await run_uvm_test(ShortestStartup)


@cocotb.test()
async def back_to_back_restarts(dut):
    await run_uvm_test(BackToBackRestarts)


@cocotb.test()
async def interrupts(dut):
    await run_uvm_test(Interrupts)


@cocotb.test()
async def retrain_in_switch_window(dut):
    await run_uvm_test(RetrainInSwitchWindow)
