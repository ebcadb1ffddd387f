"""Slave-role cases with the partner off in frequency, and the acquisition against the master role."""

import cocotb
from lortb import ChannelSource, regmap, run_uvm_test
from top_common import STATE_NAMES, check, program
from top_link import DATA, STARTUP, LinkTest

CODES = 1024
ECHO, FFE = 2, 3
REF_PAIR = 0
RAILS = (-1024, 1023)
# Clip block length after a clipped word, before CLIP_HOLD
CLIP_SPAN = 24
KP_ACQ, KI_ACQ = 2, 6
GEAR_MAX = 15


def field(value, low, width):
    return value >> low & ((1 << width) - 1)


def gear_register(step):
    return step << 16 | KI_ACQ << 8 | KP_ACQ


class SlaveAcquisition(LinkTest):
    """The partner runs 100 ppm fast on the short channel. The loop acquires from
    window START of the echo state and shifts gear every STEP running windows."""

    length = 1
    seed = 1
    options = {"ppm": 100.0}
    master = False
    start = 300
    step = 400
    ffe_windows = 300

    def configure(self, env):
        options = {"master": True} if self.master else self.options
        env.make_source = lambda run: ChannelSource(self.length, self.seed, True, **options)

    def hook(self, run, window, out):
        self.states[window] = out.seq_state
        self.codes[window] = int(out.phase_code)
        self.railed[window] = run.adc[window][REF_PAIR] in RAILS
        if out.seq_state == ECHO:
            self.echo.append(window)

    async def body(self):
        env = self.env
        self.states, self.codes, self.railed, self.echo = {}, {}, {}, []
        await env.start_bench()
        env.scoreboard.window_hooks.append(self.hook)
        await program(env, {**STARTUP, "TED_FREQ": self.start,
                            "TED_GEAR": gear_register(self.step)})
        role = regmap.CTRL_ROLE_MASTER if self.master else 0
        await env.write("CTRL", regmap.CTRL_START | role | REF_PAIR << 4)

        # PHASE in every window, STATUS as well near the end of the echo state
        gears, locked = {}, {}
        echo_last = None
        while echo_last is None or env.run.model.window <= echo_last + self.ffe_windows:
            window = env.run.model.window
            check(window < 10_000, f"no FFE state by window {window}")
            if echo_last is None and self.states.get(window - 1) == FFE:
                echo_last = self.echo[-1]
            late = echo_last is None and self.echo and \
                window - self.echo[0] >= STARTUP["DURATION_ECHO"] - 64
            if late and window % 4 == 0:
                record = await env.read("STATUS")
                locked[record.window] = bool(record.data & regmap.STATUS_FREQ_LOCKED)
            else:
                record = await env.read("PHASE")
                gears[record.window] = field(record.data, 24, 4)

        echo_first = self.echo[0]
        check(echo_last - echo_first + 1 == STARTUP["DURATION_ECHO"],
              f"echo state in windows {echo_first} to {echo_last}")
        self.results["echo state"] = (echo_first, echo_last)
        self.results["FREQ_LOCKED reads near the end of echo"] = len(locked)
        check(locked and not any(locked.values()),
              f"FREQ_LOCKED read in echo windows {sorted(w for w, on in locked.items() if on)}, "
              f"the loop is not released there")
        if self.master:
            self.check_master(gears, echo_first, echo_last)
        else:
            self.check_slave(gears, echo_first, echo_last)

    def running_windows(self, echo_first, echo_last):
        """Acquisition windows with the reference pair qualified.

        In the echo state the slicer qualifies every residual, so only the clip
        block of the reference pair, rebuilt here from its ADC words, keeps Q low.
        """
        hold = field(regmap.BY_NAME["IMPULSE"].reset, 0, 8)
        block, blocks = 0, {}
        for window in range(echo_last + 1):
            blocks[window] = block
            block = CLIP_SPAN + hold if self.railed[window] else max(block - 1, 0)
        return [window for window in range(echo_first + self.start, echo_last + 1)
                if blocks[window] == 0]

    def expected_shifts(self, running):
        """Windows from which PHASE.GEAR reads one more, from the Gears rule."""
        loop_gain = regmap.BY_NAME["LOOP_GAIN"].reset
        ted_kp, ted_ki = field(loop_gain, 16, 5), field(loop_gain, 24, 5)
        gear, count, shifts = 0, 0, []
        for window in running:
            last = (min(KP_ACQ + gear, ted_kp), min(KI_ACQ + 2 * gear, ted_ki)) == (ted_kp, ted_ki) \
                or gear == GEAR_MAX
            if last:
                break
            if count + 1 >= self.step:
                gear, count = gear + 1, 0
                shifts.append(window + 1)
            else:
                count += 1
        return shifts, gear

    def check_slave(self, gears, echo_first, echo_last):
        running = self.running_windows(echo_first, echo_last)
        check(running, "no qualified acquisition window in the echo state")
        shifts, final = self.expected_shifts(running)
        self.results["qualified acquisition windows"] = len(running)
        self.results["expected gear shifts in windows"] = shifts
        check(final >= 1 and shifts[-1] <= echo_last,
              f"the programming gives gear shifts {shifts} in an echo state ending at {echo_last}")

        # Every read against the gear that the rule gives for its window. The
        # loop reaches its last gear in the echo state and never shifts again.
        for shift in shifts:
            check(shift - 1 in gears and shift in gears,
                  f"no PHASE read on both sides of the expected gear shift in window {shift}")
        wrong = [(window, gear) for window, gear in sorted(gears.items())
                 if gear != sum(shift <= window for shift in shifts)]
        check(not wrong, f"PHASE.GEAR against shifts expected in windows {shifts}: "
              f"(window, gear) {wrong[:6]}")

        # The phase stands still until the first acquisition window runs, then moves
        first = running[0]
        still = {self.codes[window] for window in range(first + 1)}
        check(len(still) == 1, f"phase codes {sorted(still)} up to the first acquisition window {first}")
        moves = sum(self.codes[window] != self.codes[window - 1]
                    for window in range(first + 1, echo_last + 1))
        self.results["code changes in the acquisition"] = moves
        self.results["code at acquisition start and end of echo"] = (self.codes[first],
                                                                    self.codes[echo_last])
        check(moves > 0, f"the phase code stays {self.codes[first]} through the acquisition")

    def check_master(self, gears, echo_first, echo_last):
        # The master-role loop starts in the FFE state, so the code first moves in
        # the window after the first FFE window
        still = {self.codes[window] for window in range(echo_last + 2)}
        check(len(still) == 1, f"master role: phase codes {sorted(still)} up to the first FFE window")
        shifted = sorted(window for window, gear in gears.items() if gear != 0)
        check(not shifted, f"master role: PHASE.GEAR nonzero in windows {shifted[:6]}")
        self.results["code through the echo state"] = self.codes[echo_last]


class MasterAcquisition(SlaveAcquisition):
    """The same programming in the master role, with the partner loop-timed to us."""

    master = True


class SlavePpm(LinkTest):
    """The partner runs 100 ppm fast on the short channel. The loop runs from the FFE
    phase, and its frequency term keeps the code moving through two wraps in data."""

    length = 1
    seed = 1
    options = {"ppm": 100.0}
    wraps = 2
    limit = 40_000

    async def body(self):
        env = self.env
        states = {}
        entries = []
        unwrapped = {}
        samples = []
        self.results["state entries (window, state)"] = entries
        self.results["code every 2,000 windows"] = samples

        # The code taken the short way round, as the AFE takes it
        def hook(run, window, out):
            code = int(out.phase_code)
            if window - 1 in unwrapped:
                step = (code - hook.code + CODES // 2) % CODES - CODES // 2
                unwrapped[window] = unwrapped[window - 1] + step
            else:
                unwrapped[window] = code
            if not entries or entries[-1][1] != STATE_NAMES[out.seq_state]:
                entries.append((window, STATE_NAMES[out.seq_state]))
            hook.code = code
            states[window] = out.seq_state
            if window % 2000 == 0:
                samples.append(code)

        env.scoreboard.window_hooks.append(hook)
        # On the reduced channel the echo-state acquisition does not find the partner's
        # frequency, so the acquisition and the gears are off and the loop runs at the
        # tracking gains from the start of the FFE phase with the hold off
        data = await self.bring_up(env, {"TED_FREQ": 0, "TED_GEAR": 0, "TED_HOLD": 0})

        # A wrap counts when the code taken the short way round passes one more
        # multiple of 1024 than before, so a code that jitters across 0 counts once
        wraps = []
        base = unwrapped[data] // CODES
        last = data
        while len(wraps) < self.wraps:
            check(env.run.model.window < self.limit, f"{len(wraps)} code wraps in data mode by "
                  f"window {env.run.model.window}, wraps in windows {wraps}")
            await self.run_until(env, env.run.model.window + 200)
            for window in range(last + 1, env.run.model.window):
                if abs(unwrapped[window] // CODES - base) > len(wraps):
                    wraps.append(window)
            last = env.run.model.window - 1
        self.results["wraps in windows"] = wraps
        self.results["PHASE at the end"] = hex((await env.read("PHASE")).data)
        self.results["STATUS at the end"] = hex((await env.read("STATUS")).data)
        check(all(state == DATA for window, state in states.items() if window > data),
              "the link left data mode")


@cocotb.test()
async def slave_acquisition(dut):
    await run_uvm_test(SlaveAcquisition)


@cocotb.test()
async def master_acquisition(dut):
    await run_uvm_test(MasterAcquisition)


@cocotb.test()
async def slave_ppm(dut):
    await run_uvm_test(SlavePpm)
