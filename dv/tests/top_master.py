"""Master-role cases on the reduced channel: realignments across the symbol boundary."""

import cocotb
from lortb import ChannelSource, LorTest, regmap, run_uvm_test
from top_common import STATE_NAMES, check, program, wait_state
from top_link import MIN_CORRECT, LinkWatch

EXPORT, DATA = 6, 7
# LOOP_START.TED at reset
LOOP_STATE = 3
CODES = 1024
# Past the boundary by this many codes, beyond the hysteresis of 16 plus the deadband
CROSS_MARGIN = 48
# Largest far-end phase step, a fifth of a symbol, so the decisions keep the loop on track
STEP_UI = 0.2
# Windows after a realignment in which its outputs and second reads are still due
REALIGN_SPAN = 48
# The bubble or second read of a realignment held in window C leaves by window C + 19
OUTPUT_DELAY = 20

STARTUP = {"DURATION_AGC": 512, "DURATION_ECHO": 1500, "DURATION_FFE": 1500,
           "DURATION_NEXT": 600, "DURATION_DFE": 600}
# One code step per window so that a crossing takes hundreds of windows, not tens of thousands
TED_RESET = regmap.BY_ADDR[regmap.addr_of("TED_CTRL")].reset
FAST_TED = TED_RESET & ~(0xFF << 8) | 1 << 8
# The short start-up never trains the reference pair down to the hold level, so the loop runs at once
TED_HOLD = 0
GROUPS = ("GROUP_EC_HEAD", "GROUP_EC_TAIL", "GROUP_NEXT", "GROUP_FFE", "GROUP_DFE")
# A start state that is never reached stops a group's updates. FREEZE would also stop crossings.
START_NEVER = 15 << 24
START_FIELD = 15 << 24
REDUCED_HEAD_TAPS = 8
# Reduced window: 4 x 32 echo, 12 x 12 NEXT, 4 x 16 FFE and 4 x 24 DFE taps
TOTAL_TAPS = 128 + 144 + 64 + 96
# Every canceller tap with a neighbour ahead, less the converted first tail tap of each echo
SHIFTED_TAPS = 4 * (32 - 1 - 1) + 12 * (12 - 1)
STATUS_PHASE_ACQUIRED = 1 << 7


class MasterWatch:
    """Phase code, realignments and receive outputs of every compared window."""

    def __init__(self, env):
        self.codes = {}
        self.states = {}
        self.maps = {}
        self.skews = {}
        self.events = []
        self.reads = []
        env.scoreboard.window_hooks.append(self.hook)

    def hook(self, run, window, out):
        settings = run.model.cfg.settings()
        self.codes[window] = int(out.phase_code)
        self.states[window] = out.seq_state
        self.maps[window] = tuple(settings.pair_map)
        self.skews[window] = tuple(settings.skew)
        if out.realign is not None:
            self.events.append((window, bool(out.realign.forward), bool(out.realign.restore),
                                out.seq_state))
        if out.rx_valid:
            self.reads.append((window, 0, list(out.rx_erasure), list(out.rx_soft)))
        if out.rx_second_valid:
            self.reads.append((window, 1, list(out.rx_second_erasure), list(out.rx_second_soft)))

    def code_span(self, first, last):
        return [self.codes[window] for window in range(first, last) if window in self.codes]


class MasterTest(LorTest):
    length = 1
    seed = 1
    options = {}
    startup = STARTUP
    ted = FAST_TED

    def configure(self, env):
        env.make_source = lambda run: ChannelSource(self.length, self.seed, True, master=True,
                                                    **self.options)

    async def bring_up(self, env, registers=None, state=DATA):
        await env.start_bench()
        self.watch = MasterWatch(env)
        await program(env, {**self.startup, "TED_CTRL": self.ted, "TED_HOLD": TED_HOLD,
                            **(registers or {})})
        await env.write("CTRL", regmap.CTRL_START | regmap.CTRL_ROLE_MASTER)
        reached = await wait_state(env, state, limit=100_000)
        self.results[f"{STATE_NAMES[state]} from window"] = reached
        return reached

    async def run_until(self, env, window):
        while env.run.model.window < window:
            await env.pins.cycles(3 * 50)

    @property
    def window(self):
        return self.env.run.model.window

    async def cross(self, forward, limit=8000):
        """Moves the partner's phase in steps until the loop crosses the boundary.

        The partner's symbols arrive later for a forward crossing, so the code
        climbs to 1023 and wraps, and earlier for a backward one.
        """
        env = self.env
        channel = env.run.source.channel
        count = len(self.watch.events)
        start = self.window
        while len(self.watch.events) == count:
            check(self.window - start < limit, f"no {'forward' if forward else 'backward'} "
                  f"crossing within {limit} windows, codes {self.watch.code_span(self.window - 8, self.window)}")
            code = self.watch.codes[self.window - 1]
            needed = (CODES - code if forward else code + 1) + CROSS_MARGIN
            step = min(needed / CODES, STEP_UI)
            channel.far_step(channel.next_word + 8, step if forward else -step)
            target = self.window + int(step * CODES) * 2 + 200
            while self.window < target and len(self.watch.events) == count:
                await env.pins.cycles(3 * 20)
        new = self.watch.events[count:]
        check(len(new) == 1, f"realignments {new} between two polls, expected one")
        window, was_forward, restore, state = new[0]
        check(was_forward == forward, f"window {window}: realignment forward={was_forward}, "
              f"expected forward={forward}")
        return window, restore, state

    async def settle(self, windows=REALIGN_SPAN + 16):
        await self.run_until(self.env, self.window + windows)

    def erasures_per_pair(self, first, last):
        """Erasure flags seen in windows first .. last - 1, per physical pair.

        Slot 0 reads with the pair map held in the window before, the second
        read with the map held in its own window.
        """
        counts = [0] * 4
        for window, slot, erasure, _ in self.watch.reads:
            if not first <= window < last:
                continue
            pair_map = self.watch.maps[window - 1 + slot]
            for lane in range(4):
                counts[pair_map[lane]] += erasure[lane]
        return counts

    def events_between(self, first, last):
        """Realignments whose outputs all leave inside windows first .. last - 1."""
        late = [event for event in self.watch.events if last - OUTPUT_DELAY <= event[0] < last]
        check(not late, f"realignments {late} still on their way out at window {last}")
        return [event for event in self.watch.events if first <= event[0] < last]

    def check_output_counts(self, first, last):
        """A forward realignment costs one read and a backward one adds one."""
        events = self.events_between(first, last)
        forward = sum(event[1] for event in events)
        backward = len(events) - forward
        reads = [read for read in self.watch.reads if first <= read[0] < last]
        expected = last - first - forward + backward
        check(len(reads) == expected, f"windows {first} to {last - 1}: {len(reads)} reads, "
              f"expected {expected} after {forward} forward and {backward} backward realignments")
        seconds = sum(read[1] for read in reads)
        check(seconds == backward, f"windows {first} to {last - 1}: {seconds} second reads, "
              f"{backward} backward realignments")
        erasures = self.erasures_per_pair(first, last)
        check(erasures == [backward] * 4, f"windows {first} to {last - 1}: erasures per pair "
              f"{erasures}, expected {backward} each")


class CrossBothWays(MasterTest):
    """A forward crossing, then a backward one, both in data mode."""

    async def body(self):
        env = self.env
        data = await self.bring_up(env)
        await self.run_until(env, data + 200)
        first = self.window
        forward, restore_forward, state_forward = await self.cross(True)
        await self.settle()
        backward, restore_backward, state_backward = await self.cross(False)
        await self.settle()
        last = self.window - 1
        self.results["realignments"] = self.watch.events
        check(state_forward == DATA and state_backward == DATA,
              f"realignments in states {state_forward} and {state_backward}, expected data")
        check(not restore_forward, f"window {forward}: the first crossing restores")
        check(restore_backward, f"window {backward}: the crossing straight back does not restore")
        self.check_output_counts(first, last)
        check(env.scoreboard.second_reads >= 1, "no second read was compared")


class TwoBackward(MasterTest):
    """Two backward crossings in a row, each losing one partner symbol."""

    async def body(self):
        env = self.env
        data = await self.bring_up(env)
        await self.run_until(env, data + 200)
        first = self.window
        one, _, state_one = await self.cross(False)
        await self.settle()
        two, restore_two, state_two = await self.cross(False, limit=12000)
        await self.settle()
        last = self.window - 1
        self.results["realignments"] = self.watch.events
        check(state_one == DATA and state_two == DATA,
              f"realignments in windows {one} and {two} in states {state_one} and {state_two}, "
              "expected data")
        check(not restore_two, f"window {two}: a second crossing in the same direction restores")
        events = self.events_between(first, last)
        check(len(events) >= 2 and all(not event[1] for event in events),
              f"realignments {events}, expected backward ones only")
        self.check_output_counts(first, last)


class FrozenRoundTrip(MasterTest):
    """With adaptation stopped a crossing moves every canceller by one tap, and the
    crossing straight back returns every coefficient exactly."""

    async def read_all(self, env):
        values = {}
        for block, number, tap, addr in regmap.coef_taps(True):
            values[block, number, tap] = (await env.read(addr)).data
        return values

    async def body(self):
        env = self.env
        data = await self.bring_up(env)
        await self.run_until(env, data + 200)
        for name in GROUPS:
            reset = regmap.BY_ADDR[regmap.addr_of(name)].reset
            await env.write(name, reset & ~START_FIELD | START_NEVER)
        await self.settle(16)
        before = await self.read_all(env)

        await self.cross(True)
        await self.settle()
        moved = await self.read_all(env)
        shifted = 0
        for (block, number, tap), value in before.items():
            if block not in ("echo", "next") or (block, number, tap + 1) not in moved:
                continue
            # Taps that stay inside one bank keep the register of their neighbour
            if block == "echo" and tap + 1 == REDUCED_HEAD_TAPS:
                continue
            check(moved[block, number, tap + 1] == value, f"{block} {number} tap {tap + 1} reads "
                  f"0x{moved[block, number, tap + 1]:08X} after a forward crossing, tap {tap} "
                  f"was 0x{value:08X}")
            shifted += 1
        for key in before:
            if key[0] in ("ffe", "dfe"):
                check(moved[key] == before[key], f"{key} changed with adaptation stopped")

        _, restore, _ = await self.cross(False)
        await self.settle()
        after = await self.read_all(env)
        check(restore, "the crossing straight back does not restore")
        changed = [key for key in before if after[key] != before[key]]
        self.results["taps checked"] = (len(before), shifted)
        check(len(before) == len(regmap.coef_taps(True)) == TOTAL_TAPS,
              f"{len(before)} coefficients read, expected {TOTAL_TAPS}")
        check(shifted == SHIFTED_TAPS, f"{shifted} canceller taps compared after the forward "
              f"crossing, expected {SHIFTED_TAPS}")
        check(not changed, f"{len(changed)} coefficients differ after the round trip, first "
              f"{changed[:4]}")


class SkewedSwap(MasterTest):
    """One pair leads the others by 12 symbols, the pair map changes at the data switch
    and again while a backward realignment is on its way out."""

    options = {"pair_delay": (12.0, 12.0, 0.0, 12.0)}
    swaps = (0x1B, 0x4E)

    async def body(self):
        env = self.env
        await env.start_bench()
        self.watch = MasterWatch(env)
        depths = env.run.source.deskew()
        self.results["SKEW depths"] = depths
        check(max(depths) == 12 and sorted(depths)[:3] == [0, 0, 0],
              f"deskew depths {depths}, expected 12 on one pair and 0 on the others")
        await program(env, {**self.startup, "TED_CTRL": self.ted, "TED_HOLD": TED_HOLD,
                            "SKEW": sum(depth << (4 * p) for p, depth in enumerate(depths))})
        await env.write("CTRL", regmap.CTRL_START | regmap.CTRL_ROLE_MASTER)
        export = await wait_state(env, EXPORT, limit=100_000)
        await env.write("PAIR_MAP", self.swaps[0])
        data = await wait_state(env, DATA, limit=1000)
        self.results["data from window"] = (export, data)
        await self.run_until(env, data + 200)

        first = self.window
        crossing, _, _ = await self.cross(False)
        await self.run_until(env, crossing + 18)
        await env.write("PAIR_MAP", self.swaps[1])
        await self.settle(REALIGN_SPAN + 16 + max(depths))
        last = self.window - 1
        self.check_output_counts(first, last)

        # Every pair's placeholder leaves as many symbols after an unskewed pair's as its depth
        erased = {}
        reads = [read for read in self.watch.reads if first <= read[0] < last]
        for number, (window, slot, erasure, _) in enumerate(reads):
            pair_map = self.watch.maps[window - 1 + slot]
            for lane in range(4):
                if erasure[lane]:
                    erased[pair_map[lane]] = number
        self.results["placeholder read per pair"] = erased
        check(sorted(erased) == [0, 1, 2, 3], f"placeholders seen on pairs {sorted(erased)}")
        base = min(erased.values())
        for pair, number in erased.items():
            check(number - base == depths[pair], f"pair {pair}: placeholder in read {number}, "
                  f"{number - base} symbols after the first, depth {depths[pair]}")


class SteadyCode(MasterTest):
    """The reset slew limit and deadband keep the code still once the phase is acquired."""

    acquire = 512
    span = 3000

    async def body(self):
        env = self.env
        data = await self.bring_up(env, {"TED_ACQUIRE": self.acquire})
        await env.write("TED_CTRL", TED_RESET)
        start = self.window
        while not (await env.read("STATUS")).data & STATUS_PHASE_ACQUIRED:
            check(self.window - start < 20_000, "PHASE_ACQUIRED never set")
            await self.run_until(env, self.window + 100)
        acquired = self.window
        await self.run_until(env, acquired + self.span)
        codes = self.watch.code_span(acquired, acquired + self.span)
        check(len(codes) == self.span, f"{len(codes)} phase codes seen, expected {self.span}")
        steps = [(b - a + CODES // 2) % CODES - CODES // 2 for a, b in zip(codes, codes[1:]) if b != a]
        reversals = sum(1 for a, b in zip(steps, steps[1:]) if a * b < 0)
        self.results["acquired in window"] = (data, acquired)
        self.results["code steps and reversals"] = (len(steps), reversals)
        check(reversals == 0, f"{reversals} reversals of the code in {self.span} windows "
              f"after acquisition, steps {steps[:16]}")


class PathLength(MasterTest):
    """A backward then a forward realignment leave every pair's output latency as it was."""

    async def body(self):
        env = self.env
        data = await self.bring_up(env)
        await self.run_until(env, data + 200)
        first = self.window
        await self.cross(False)
        await self.settle()
        await self.cross(True)
        await self.settle()
        last = self.window - 1
        self.check_output_counts(first, last)
        # Index n leaves in window n + 11 + d_p again, one read per window
        tail = [read for read in self.watch.reads if last - 200 <= read[0] < last]
        check(len(tail) == 200 and all(read[1] == 0 for read in tail),
              "the outputs did not return to one read per window")
        soft = env.run.model.soft
        for window, _, _, values in tail:
            pair_map, skew = self.watch.maps[window - 1], self.watch.skews[window - 1]
            for lane in range(4):
                index = window - 11 - skew[pair_map[lane]]
                expected = int(soft[index][pair_map[lane]])
                check(values[lane] == expected, f"window {window} lane {lane}: soft {values[lane]}, "
                      f"index {index} of pair {pair_map[lane]} holds {expected}")


class HoldForward(MasterTest):
    """A held loop steps phi by half a symbol at a time, and the follower walks it over
    the boundary forward, without a working link."""

    startup = {"DURATION_AGC": 256, "DURATION_ECHO": 400, "DURATION_FFE": 400,
               "DURATION_NEXT": 400, "DURATION_DFE": 400}
    # The reference pair's MSE never gets under 2^1, so the loop stays held for good
    level = 1
    # Long enough for the follower to walk the 512 codes of a step before the next one
    step = 600
    crossings = 2

    async def body(self):
        env = self.env
        first = await self.bring_up(env, {"TED_HOLD": self.step << 16 | self.level},
                                    state=LOOP_STATE)
        # The third and every later odd step put phi half a symbol past a boundary
        limit = first + (2 * self.crossings + 2) * self.step
        while sum(event[1] for event in self.watch.events) < self.crossings:
            check(self.window < limit, f"{len(self.watch.events)} realignments by window "
                  f"{self.window}, codes {self.watch.code_span(self.window - 8, self.window)}")
            await self.run_until(env, self.window + 50)
        await self.settle()
        last = self.window - 1

        events = self.events_between(first, last)
        self.results["realignments"] = events
        check(len(events) >= self.crossings and all(event[1] for event in events),
              f"realignments {events}, expected forward ones only")
        check(not any(event[2] for event in events),
              f"realignments {events}: a forward one after a forward one restores")
        check(not env.run.model.ted_released, "the timing loop was released")
        span = self.watch.code_span(first, last)
        check(len(span) == last - first, f"{len(span)} windows compared in windows {first} "
              f"to {last - 1}, expected {last - first}")

        # One window without a read for every forward realignment
        read_windows = {read[0] for read in self.watch.reads if read[1] == 0}
        for window, _, _, _ in events:
            missing = [w for w in range(window, window + OUTPUT_DELAY) if w not in read_windows]
            check(len(missing) == 1, f"realignment held in window {window}: no read in "
                  f"windows {missing}, expected one bubble")
        self.check_output_counts(first, last)


# Settings with which the reduced 1 m channel gives a working link in the master role,
# data from about window 22,000. The loop runs from the start of the FFE phase, because
# the hold would wait for a reference pair that trains only at the right phase.
# The cancellers track faster, since every code step moves the sampled echo.
FAST_LINK = {"DURATION_AGC": 1024, "DURATION_ECHO": 4000, "DURATION_FFE": 8000,
             "DURATION_NEXT": 3000, "DURATION_DFE": 6000,
             "GROUP_EC_HEAD": 0x0200_0305, "GROUP_EC_TAIL": 0x0200_0507,
             "GROUP_NEXT": 0x0400_0507, "GROUP_FFE": 0x0300_0907,
             "TED_HOLD": 0}
# At the reset target of 8 the first precursor barely changes with the phase on 1 m,
# so the detector hardly sees a far-end step. A target of 32 and a proportional shift
# of 1 let the loop follow it.
FAST_TED_CTRL = FAST_TED & ~0xFF | 32
FAST_LOOP_GAIN = regmap.BY_ADDR[regmap.addr_of("LOOP_GAIN")].reset & ~(0x1F << 16) | 1 << 16


class WorkingLink(MasterTest):
    """The fast settings give decisions that follow the partner, and the loop follows a
    small far-end phase step with them."""

    step_codes = 24
    settle = 1000
    follow = 1500

    async def body(self):
        env = self.env
        await env.start_bench()
        self.watch = MasterWatch(env)
        link = LinkWatch(env)
        await program(env, {**FAST_LINK, "TED_CTRL": FAST_TED_CTRL,
                            "LOOP_GAIN": FAST_LOOP_GAIN})
        await env.write("CTRL", regmap.CTRL_START | regmap.CTRL_ROLE_MASTER)
        data = await wait_state(env, DATA, limit=100_000)
        self.results["data from window"] = data
        await self.run_until(env, data + self.settle)
        shares = [round(link.correct_share(pair, 800), 4) for pair in range(4)]
        self.results["correct data decisions per pair"] = shares
        for pair, share in enumerate(shares):
            check(share >= MIN_CORRECT, f"pair {pair}: {share:.3f} of the last 800 data "
                  f"decisions match the partner, at least {MIN_CORRECT} expected")

        # The partner's symbols arrive later, so the code must settle that much later
        channel = env.run.source.channel
        before = self.watch.codes[self.window - 1]
        channel.far_step(channel.next_word + 8, self.step_codes / CODES)
        await self.run_until(env, self.window + self.follow)
        after = self.watch.codes[self.window - 1]
        moved = (after - before + CODES // 2) % CODES - CODES // 2
        shares = [round(link.correct_share(pair, 500), 4) for pair in range(4)]
        self.results["code before and after the step"] = (before, after)
        self.results["correct decisions after the step"] = shares
        check(abs(moved - self.step_codes) <= 8, f"code moved by {moved} after a far-end step "
              f"of {self.step_codes} codes")
        for pair, share in enumerate(shares):
            check(share >= MIN_CORRECT, f"pair {pair}: {share:.3f} of the last 500 data "
                  f"decisions after the step match the partner")


@cocotb.test()
async def cross_both_ways(dut):
    await run_uvm_test(CrossBothWays)


@cocotb.test()
async def two_backward(dut):
    await run_uvm_test(TwoBackward)


@cocotb.test()
async def frozen_round_trip(dut):
    await run_uvm_test(FrozenRoundTrip)


@cocotb.test()
async def skewed_swap(dut):
    await run_uvm_test(SkewedSwap)


@cocotb.test()
async def steady_code(dut):
    await run_uvm_test(SteadyCode)


@cocotb.test()
async def path_length(dut):
    await run_uvm_test(PathLength)


@cocotb.test()
async def hold_forward(dut):
    await run_uvm_test(HoldForward)


@cocotb.test()
async def working_link(dut):
    await run_uvm_test(WorkingLink)
