"""Gain load before window 0 and the windows from which the event counters count."""

import cocotb
from lortb import ApbItem, LorTest, RandomSource, regmap, run_uvm_test
from top_common import STATE_NAMES, Word0Check, check, program, wait_state

IDLE, AGC, ECHO, FFE, NEXT, DFE, EXPORT, DATA = range(8)
START = regmap.CTRL_START
SOFT = regmap.CTRL_SOFT_RESET
GAIN_RESET = regmap.BY_NAME["GAIN_INIT"].reset
GAIN_COPIED = 200
GAIN_LATE = 96

# Every group and loop waits for state 15, which never comes, so the slicer sees
# the ADC word through the FFE main tap at the GAIN_INIT gain alone
HELD = {name: regmap.BY_NAME[name].reset | 0x0F00_0000
        for name in ("GROUP_EC_HEAD", "GROUP_EC_TAIL", "GROUP_NEXT", "GROUP_FFE", "GROUP_DFE")}
HELD["LOOP_START"] = 0x000F_0F0F

# With zero words a training error is 512 soft units, and a word of 900 at GAIN_INIT
# 128 gives 4 * 900 - 512
IMPULSE_THRESHOLD = 2000
IMPULSE_WORD = 900
# The word's index is ADC word + 4 (main tap), its error is held 9 windows after
# that and counted in the window after
IMPULSE_LATENCY = 4 + 9 + 1


class PlannedWords(RandomSource):
    """Zero ADC words but for the ones a test plans, random transmit words."""

    def __init__(self, seed):
        super().__init__(seed, amplitude=0)
        self.planned = {}

    def adc(self, index, pga_codes, phase_code):
        words = [0] * 4
        for pair, word in self.planned.pop(index, {}).items():
            words[pair] = word
        return words

    def plan(self, index, pair, word):
        self.planned.setdefault(index, {})[pair] = word


class IrqRise:
    """First cycle of irq_o high since the last arm(), as (window, slot)."""

    def __init__(self, env):
        self.first = None
        self.armed = False
        env.pins.monitors.append(self)

    def arm(self):
        self.first = None
        self.armed = True

    def observe(self, pins, sample, captured):
        timebase = pins.timebase
        if not self.armed or self.first is not None or timebase.window is None:
            return
        if sample.irq:
            self.first = (timebase.window, timebase.slot)


async def reads_by_window(env, name, first, last):
    """`name` read back to back from window first to last, first read of each window."""
    check(env.run.model.window < first, f"window {first} already reached before the reads")
    await env.pins.until_window(first - 1, slot=2)
    seen = {}
    while True:
        record = await env.read(name)
        if record.window > last:
            return seen
        seen.setdefault(record.window, record.data)


def check_step(seen, name, window, before, increment):
    """The word steps by `increment` in `window` and in no other window read."""
    for around in (window - 1, window, window + 1):
        check(around in seen, f"{name} not read in window {around}")
    for read_window, value in sorted(seen.items()):
        expected = before + (increment if read_window >= window else 0)
        check(value == expected,
              f"{name} reads 0x{value:08X} in window {read_window}, expected 0x{expected:08X} "
              f"with the event in window {window}")


class CountTest(LorTest):
    """Zero ADC words, one planned event, its interrupt as the only enabled source."""

    irq_bit = 0

    def configure(self, env):
        env.make_source = lambda run: PlannedWords(61 + run)

    async def prepare(self, env, writes):
        self.rise = IrqRise(env)
        await env.start_bench()
        await program(env, {**HELD, "IRQ_ENABLE": self.irq_bit, **writes})
        await env.write("IRQ_STATUS", regmap.IRQ_BITS)
        check((await env.read("IRQ_STATUS")).data == 0, "IRQ_STATUS not clear before the event")
        self.rise.arm()

    def check_pulse(self, window, what):
        # The status bit is set at the end of slot 0 and irq_o is one cycle behind it
        check(self.rise.first == (window, 2),
              f"irq_o first high at (window, slot) {self.rise.first} for the {what}, "
              f"expected ({window}, 2)")
        self.results[f"{what} pulse window"] = window

    @staticmethod
    def log_states(env):
        states = {}
        env.scoreboard.window_hooks.append(
            lambda run, window, out: states.__setitem__(window, out.seq_state))
        return states

    async def start(self, env):
        record = await env.write("CTRL", START)
        return record.window + (2 if record.slot == 2 else 1)


class ClipCount(CountTest):
    """A word on the positive rail of pair 2 in idle."""

    irq_bit = regmap.IRQ_CLIP
    pair = 2

    async def body(self):
        env = self.env
        await self.prepare(env, {})
        word = env.run.model.window + 12
        env.run.source.plan(word, self.pair, 1023)
        window = word + 1
        seen = await reads_by_window(env, f"COUNT_{self.pair}", window - 3, window + 3)
        check_step(seen, f"COUNT_{self.pair}", window, 0, 1)
        self.check_pulse(window, "clip")
        for pair in range(4):
            count = (await env.read(f"COUNT_{pair}")).data
            check(count == (1 if pair == self.pair else 0), f"COUNT_{pair} 0x{count:08X}")


class ImpulseCount(CountTest):
    """One large word on pair 1 in the FFE state, where the pair trains."""

    irq_bit = regmap.IRQ_IMPULSE
    pair = 1

    async def body(self):
        env = self.env
        await self.prepare(env, {"DURATION_AGC": 1, "DURATION_ECHO": 1, "DURATION_FFE": 400,
                                 "IMPULSE": IMPULSE_THRESHOLD << 16 | 0x10})
        await self.start(env)
        ffe = await wait_state(env, FFE, limit=40)
        word = ffe + 20
        env.run.source.plan(word, self.pair, IMPULSE_WORD)
        window = word + IMPULSE_LATENCY
        seen = await reads_by_window(env, f"COUNT_{self.pair}", window - 3, window + 3)
        check_step(seen, f"COUNT_{self.pair}", window, 0, 1 << 16)
        self.check_pulse(window, "impulse")
        check(env.scoreboard.last_out.seq_state == FFE, "impulse counted outside the FFE state")
        for pair in range(4):
            count = (await env.read(f"COUNT_{pair}")).data
            check(count == (1 << 16 if pair == self.pair else 0), f"COUNT_{pair} 0x{count:08X}")


# One-window phases and a DFE phase as long as the shortest average, so the export
# check counts and fails on the training errors of the zero words
CHECKED_PHASES = {"DURATION_AGC": 1, "DURATION_ECHO": 1, "DURATION_FFE": 1,
                  "DURATION_NEXT": 1, "DURATION_DFE": 5, "MSE_CTRL": 0}


class RestartCount(CountTest):
    """A failed export check after a short start-up."""

    irq_bit = regmap.IRQ_RESTART

    async def body(self):
        env = self.env
        states = self.log_states(env)
        await self.prepare(env, {**CHECKED_PHASES, "MSE_THRESH_DATA": 1})
        start = await self.start(env)
        # Idle in the window that holds START, then AGC, echo, FFE, NEXT and five DFE windows
        window = start + 1 + 1 + 3 + CHECKED_PHASES["DURATION_DFE"]
        seen = await reads_by_window(env, "RESTARTS", window - 3, window + 3)
        check(states.get(window - 1) == DFE and states.get(window) == AGC,
              f"states {states.get(window - 1)} and {states.get(window)} in windows "
              f"{window - 1} and {window}, expected the DFE phase and the restart into AGC")
        check_step(seen, "RESTARTS", window, 0, 1)
        self.check_pulse(window, "restart")


# Alarm settings: armed from the fourth data window at MSE_SHIFT 0, and the holdoff
# adds HOLDOFF - 1 windows before the pair fires
ALARM_HOLDOFF = 20
ARMED_AFTER = (1 << 2) - 1


class RetrainCount(CountTest):
    """An MSE alarm in data mode retrains into the echo state."""

    irq_bit = regmap.IRQ_RETRAIN

    async def body(self):
        env = self.env
        states = self.log_states(env)
        await self.prepare(env, {**CHECKED_PHASES, "MSE_THRESH_DATA": 0, "ALARM_THRESH": 1,
                                 "ALARM_CTRL": 1 << 31 | ECHO << 16 | ALARM_HOLDOFF})
        await self.start(env)
        data = await wait_state(env, DATA, limit=200)
        firing = data + ARMED_AFTER + ALARM_HOLDOFF - 1
        window = firing + 1
        seen = await reads_by_window(env, "RESTARTS", window - 3, window + 3)
        check(states.get(firing) == DATA and states.get(window) == ECHO,
              f"states {STATE_NAMES[states.get(firing, 0)]} and "
              f"{STATE_NAMES[states.get(window, 0)]} in windows {firing} and {window}, "
              "expected data and the retrain into echo")
        check_step(seen, "RESTARTS", window, 0, 1 << 16)
        self.check_pulse(window, "retrain")
        pending = (await env.read("IRQ_STATUS")).data
        check(pending & regmap.IRQ_MSE_ALARM, f"IRQ_STATUS 0x{pending:03X} without MSE_ALARM")


def gain_expected(window, effective, old, new):
    """GAIN_p held in `window`: the gain takes the copy held before each edge, so it
    lags a write that the copy first holds in window `effective` by one window."""
    return new if window >= effective + 1 else old


class GainTest(LorTest):
    def configure(self, env):
        env.make_source = lambda run: RandomSource(67 + run)

    async def gain_reads(self, env, last=3):
        """GAIN_0 to GAIN_3 read from window 0 to `last` of the current run."""
        await env.pins.until_window(-1, slot=2)
        check(env.run.model.window == 0, "window 0 already reached before the gain reads")
        seen = {}
        while True:
            pair = sum(len(values) for values in seen.values()) % 4
            record = await env.read(f"GAIN_{pair}")
            if record.window > last:
                return seen
            seen.setdefault(record.window, []).append((pair, record.data))

    async def check_gains(self, env, word0, old, new, last=3):
        """GAIN_INIT is `old` in the copy before window 0 and `new` from window 0 on."""
        seen = await self.gain_reads(env, last)
        for window in range(last + 1):
            check(window in seen, f"GAIN_p not read in window {window}")
            expected = gain_expected(window, 0, old, new)
            for pair, value in seen[window]:
                check(value == expected, f"GAIN_{pair} reads {value} in window {window}, "
                      f"expected {expected} (GAIN_INIT {old} in the copy before window 0, "
                      f"{new} from window 0)")
        self.results["GAIN_p by window"] = {w: sorted({v for _, v in seen[w]}) for w in seen}

        # The junction takes the gain held in window 5 for word 0
        checked = word0.checked
        await env.pins.until_window(17)
        check(word0.checked == checked + 1, "soft value of word 0 not checked")


class GainAfterHardReset(GainTest):
    """GAIN_INIT written at the first cycle that rst_n and lor_csr allow, one cycle
    before the first strobe."""

    async def body(self):
        env = self.env
        word0 = Word0Check(env)
        await env.start_bench()
        await env.pins.until_window(10)
        records = await env.hard_reset(8, [ApbItem(write=True, addr=regmap.addr_of("GAIN_INIT"),
                                                   data=GAIN_COPIED)], apb_offset=0)
        write = records[0]
        check(write.window is None, f"GAIN_INIT write completed in window {write.window}, "
              "planned before the first strobe")
        self.results["write completed in cycle"] = write.cycle
        await self.check_gains(env, word0, GAIN_RESET, GAIN_COPIED)


IN_RESET = "in reset"
WITH_RELEASE = "with the release"
BEHIND_RELEASE = "behind the release"


class GainAfterSoftReset(GainTest):
    """GAIN_INIT taken into the copy, then a soft reset held for a while."""

    late_write = None

    async def body(self):
        env = self.env
        word0 = Word0Check(env)
        await env.start_bench()
        await env.write("GAIN_INIT", GAIN_COPIED)
        await env.pins.cycles(3 * 6)
        gain = (await env.read("GAIN_0")).data
        check(gain == GAIN_COPIED, f"GAIN_0 reads {gain} in idle after GAIN_INIT {GAIN_COPIED}")
        await env.write("CTRL", SOFT)
        await env.pins.cycles(20)
        new = GAIN_COPIED
        if self.late_write == IN_RESET:
            await env.write("GAIN_INIT", GAIN_LATE)
            new = GAIN_LATE
        await env.pins.cycles(10)
        ctrl = ApbItem(write=True, addr=regmap.addr_of("CTRL"), data=0)
        if self.late_write == WITH_RELEASE:
            # Back to back behind the clearing write, the last write that the copy follows
            release, record = await env.transfers(
                [ctrl, ApbItem(write=True, addr=regmap.addr_of("GAIN_INIT"), data=GAIN_LATE)])
            check(record.cycle == release.cycle + 2, f"GAIN_INIT write completed in cycle "
                  f"{record.cycle}, planned for cycle {release.cycle + 2}")
            new = GAIN_LATE
        else:
            (release,) = await env.transfers([ctrl])
        # The copy follows the registers until STATUS.DP_READY rises
        old = new
        if self.late_write == BEHIND_RELEASE:
            # Completes in the datapath's first cycle out of reset, two before the first strobe
            record = await env.write("GAIN_INIT", GAIN_LATE, not_before=release.cycle + 2)
            check(record.cycle == release.cycle + 3 and record.window is None,
                  f"GAIN_INIT write completed in cycle {record.cycle} (window {record.window}), "
                  f"planned for cycle {release.cycle + 3}")
            new = GAIN_LATE
        await self.check_gains(env, word0, old, new)


class GainWrittenInSoftReset(GainAfterSoftReset):
    """GAIN_INIT written again while the datapath is in soft reset."""

    late_write = IN_RESET


class GainWrittenWithRelease(GainAfterSoftReset):
    """GAIN_INIT written again in the second cycle after the write that clears SOFT_RESET."""

    late_write = WITH_RELEASE


class GainWrittenBehindRelease(GainAfterSoftReset):
    """GAIN_INIT written again three cycles after the write that clears SOFT_RESET,
    the first write that the copy no longer follows."""

    late_write = BEHIND_RELEASE


@cocotb.test()
async def clip_count(dut):
    await run_uvm_test(ClipCount)


@cocotb.test()
async def impulse_count(dut):
    await run_uvm_test(ImpulseCount)


@cocotb.test()
async def restart_count(dut):
    await run_uvm_test(RestartCount)


@cocotb.test()
async def retrain_count(dut):
    await run_uvm_test(RetrainCount)


@cocotb.test()
async def gain_after_hard_reset(dut):
    await run_uvm_test(GainAfterHardReset)


@cocotb.test()
async def gain_after_soft_reset(dut):
    await run_uvm_test(GainAfterSoftReset)


@cocotb.test()
async def gain_written_in_soft_reset(dut):
    await run_uvm_test(GainWrittenInSoftReset)


@cocotb.test()
async def gain_written_with_release(dut):
    await run_uvm_test(GainWrittenWithRelease)


@cocotb.test()
async def gain_written_behind_release(dut):
    await run_uvm_test(GainWrittenBehindRelease)
