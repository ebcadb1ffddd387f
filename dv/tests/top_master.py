"""Master-role cases on the reduced channel: realignments across the symbol boundary."""

import random

import cocotb
from lortb import ChannelSource, ClipBursts, LorTest, RandomSource, regmap, run_uvm_test
from top_common import FFE_MAIN_TAP, LAT_OUT, STATE_NAMES, check, program, wait_state
from top_link import MIN_CORRECT, LinkWatch

AGC, ECHO, EXPORT, DATA = 1, 2, 6, 7
# LOOP_START.TED at reset
LOOP_STATE = 3
CODES = 1024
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
STATUS_PHASE_ACQUIRED = 1 << 7
# TED_CTRL.DEADBAND at reset
DEADBAND = TED_RESET >> 16 & 7
PHASE = regmap.addr_of("PHASE")
STATUS = regmap.addr_of("STATUS")

# Settings with which the reduced 1 m channel gives a working link in the master role,
# data from about window 22,600. The loop runs from the start of the FFE phase, because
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
# A far-end delay that leaves the data-mode code just below the boundary, at about 1004
# one symbol back
FAR_BELOW = 0.40
# PHASE is read in every window from a crossing window C to C + 8 and from a restart
# window W to W + 8
EVENT_READS = 9
# Reads start this many codes ahead of the boundary, so none of those windows is missed
NEAR_BOUNDARY = 32
# Nonzero taps on the pairs that do not steer the loop: the echo of pairs 1 to 3, the
# NEXT of pair 0 into each (canceller 3 p), and FFE taps next to the main tap, so that
# the estimate of word S also reaches an output after a forward realignment, which drops
# index S + M
LINE_PAIRS = (1, 2, 3)
LINE_ECHO_TAPS = (0, 3, 6)
LINE_NEXT_TAPS = (0,)
LINE_FFE_TAPS = (3, 5)
# Canceller tap j has its slot in round cycle j mod 12, and the next write can meet a
# slot about nine cycles after the last one
ROUND_CYCLES = 12
NEXT_SLOT = 9
# Echo windows after a restart before the MSE of the tapped pairs is read
ECHO_MSE_WINDOWS = 100


class PhaseReads:
    """PHASE read over the APB in every window while the code is near the boundary or
    a restart or realignment is recent. The scoreboard checks every read against the model."""

    def __init__(self, test):
        self.test = test
        self.offsets = {}
        self.paused = False
        self.task = cocotb.start_soon(self.run())

    def wanted(self):
        watch = self.test.watch
        window = self.test.window - 1
        code = watch.codes.get(window)
        if self.paused or code is None:
            return False
        if min(code, CODES - code) <= NEAR_BOUNDARY:
            return True
        recent = range(window - EVENT_READS, window + 1)
        return (any(event[0] in recent for event in watch.events)
                or any(watch.states.get(earlier) == AGC for earlier in recent))

    async def run(self):
        while True:
            if self.wanted():
                record = await self.test.env.read("PHASE")
                self.offsets[record.window] = signed(record.data >> 16, 3)
            else:
                await self.test.env.pins.cycles(3)

    def around(self, first, what):
        """The design's line offsets read in windows first to first + 8."""
        span = range(first, first + EVENT_READS)
        missing = [window for window in span if window not in self.offsets]
        check(not missing, f"PHASE not read in windows {missing} after the {what}")
        return [self.offsets[window] for window in span]

    def check_realignments(self, events):
        """The offset moves at the edge into S = C + 4, by one place the crossing's way."""
        for window, forward, _ in events:
            seen = self.around(window, f"realignment in window {window}")
            step = 1 if forward else -1
            expected = [seen[0]] * 4 + [seen[0] + step] * 5
            check(seen == expected, f"line offsets {seen} read in windows {window} to "
                  f"{window + 8} after a {'forward' if forward else 'backward'} crossing, "
                  f"expected {expected}")
        return len(events)


def line_taps(seed, cancellers=True, ffe=True):
    """Random nonzero taps of LINE_PAIRS, ordered so that each write meets its slot soon."""
    rng = random.Random(seed)
    taps = []
    for pair in LINE_PAIRS:
        if cancellers:
            taps += [("echo", pair, tap) for tap in LINE_ECHO_TAPS]
            taps += [("next", 3 * pair, tap) for tap in LINE_NEXT_TAPS]
        if ffe:
            taps += [("ffe", pair, tap) for tap in LINE_FFE_TAPS]
    values = {}
    for block, number, tap in taps:
        # Stated values that keep the estimates within about 100 ADC LSB
        if block == "ffe":
            stated = 1 << 10
        elif block == "echo" and tap < HEAD_TAPS:
            stated = 1 << 11
        else:
            stated = 1 << 9
        magnitude = rng.randrange(stated // 4, stated)
        value = (magnitude if rng.random() < 0.5 else -magnitude) << 8 | rng.randrange(256)
        values[block, number, tap] = value
    ordered = []
    cycle = 0
    while taps:
        tap = min(taps, key=lambda key: (key[2] - cycle - NEXT_SLOT) % ROUND_CYCLES)
        taps.remove(tap)
        ordered.append(tap)
        cycle = tap[2] % ROUND_CYCLES
    return [(key, values[key]) for key in ordered]


def single_realignment(new, forward):
    """Window of the one realignment a poll found, which must go the asked way in data."""
    check(len(new) == 1, f"realignments {new} between two polls, expected one")
    window, was_forward, state = new[0]
    check(was_forward == forward, f"window {window}: realignment forward={was_forward}, "
          f"expected forward={forward}")
    check(state == DATA, f"realignment in window {window} in state {state}, expected data")
    return window


class MasterWatch:
    """Phase code, realignments and receive outputs of every compared window."""

    def __init__(self, env):
        self.codes = {}
        self.states = {}
        self.maps = {}
        self.skews = {}
        self.aligns = {}
        self.offsets = {}
        self.blocks = {}
        self.events = []
        self.reads = []
        self.inputs = {}
        env.scoreboard.window_hooks.append(self.hook)

    def hook(self, run, window, out):
        settings = run.model.cfg.settings()
        self.codes[window] = int(out.phase_code)
        self.states[window] = out.seq_state
        self.maps[window] = tuple(settings.pair_map)
        self.skews[window] = tuple(settings.skew)
        self.aligns[window] = regmap.align_of(run.model.cfg.read(regmap.addr_of("ALIGN")))
        status = run.status_history.get(window, {})
        offset = status.get(PHASE, 0) >> 16 & 7
        self.offsets[window] = offset - 8 if offset & 4 else offset
        self.blocks[window] = bool(status.get(STATUS, 0) & regmap.STATUS_LINE_BLOCK)
        if window >= 5:
            self.inputs[window - 5] = [int(run.model.xf[window - 5][pair]) for pair in LINE_PAIRS]
        if out.realign is not None:
            self.events.append((window, bool(out.realign.forward), out.seq_state))
        if out.rx_valid:
            self.reads.append((window, 0, list(out.rx_erasure), list(out.rx_soft),
                               list(out.rx_dec)))
        if out.rx_second_valid:
            self.reads.append((window, 1, list(out.rx_second_erasure),
                               list(out.rx_second_soft), list(out.rx_second_dec)))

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

    async def bring_up(self, env, registers=None, state=DATA, at_export=None):
        await env.start_bench()
        self.watch = MasterWatch(env)
        await program(env, {**self.startup, "TED_CTRL": self.ted, "TED_HOLD": TED_HOLD,
                            **(registers or {})})
        await env.write("CTRL", regmap.CTRL_START | regmap.CTRL_ROLE_MASTER)
        if at_export is not None:
            await wait_state(env, EXPORT, limit=100_000)
            self.export_task = cocotb.start_soon(at_export())
        reached = await wait_state(env, state, limit=100_000)
        self.results[f"{STATE_NAMES[state]} from window"] = reached
        return reached

    async def run_until(self, env, window):
        while env.run.model.window < window:
            await env.pins.cycles(3 * 50)

    @property
    def window(self):
        return self.env.run.model.window


    def check_latency(self, last, count=200):
        """Index n leaves in window n + 12 + d_p - a_p, one read per window."""
        tail = [read for read in self.watch.reads if last - count <= read[0] < last]
        check(len(tail) == count and all(read[1] == 0 for read in tail),
              "the outputs did not return to one read per window")
        soft = self.env.run.model.soft
        for window, _, _, values, _ in tail:
            pair_map, skew = self.watch.maps[window - 1], self.watch.skews[window - 1]
            align = self.watch.aligns[window - 1]
            for lane in range(4):
                pair = pair_map[lane]
                index = window - LAT_OUT - skew[pair] + align[pair]
                expected = int(soft[index][pair])
                check(values[lane] == expected, f"window {window} lane {lane}: soft {values[lane]}, "
                      f"index {index} of pair {pair} holds {expected}")

    async def line_offset(self):
        """PHASE.LINE_OFFSET read through the APB (the scoreboard checks the whole word)."""
        value = (await self.env.read("PHASE")).data >> 16 & 7
        return value - 8 if value & 4 else value

    async def settle(self, windows=REALIGN_SPAN + 16):
        await self.run_until(self.env, self.window + windows)

    def erasures_per_pair(self, first, last):
        """Erasure flags seen in windows first .. last - 1, per physical pair.

        Slot 0 reads with the pair map held in the window before, the second
        read with the map held in its own window.
        """
        counts = [0] * 4
        for window, slot, erasure, _, _ in self.watch.reads:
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


async def read_taps(env, taps):
    return {tap: (await env.read(regmap.coef_address(*tap))).data for tap in taps}


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


class StuckReference:
    """The reduced channel on every pair, except that the reference pair's ADC word
    can be held at a level set by the test. The transmit words are kept by index."""

    def __init__(self, source, pair=0):
        self.source = source
        self.channel = source.channel
        self.pair = pair
        self.level = None
        self.sent = {}
        self.name = f"{source.name}, pair {pair} held"

    def our_tx(self, index, tx_mode):
        words = self.source.our_tx(index, tx_mode)
        self.sent[index] = list(words)
        return words

    def adc(self, index, pga_codes, phase_code):
        words = list(self.source.adc(index, pga_codes, phase_code))
        if self.level is not None:
            words[self.pair] = self.level
        return words

    def announce(self, taps, skew, earliest):
        return self.source.announce(taps, skew, earliest)

    def deskew(self):
        return self.source.deskew()


# With GAIN_INIT 256, no canceller or BLW estimate and the FFE on its main tap alone,
# a held ADC word c reaches the slicer as 8c. In data mode the detector then reads a
# constant: 0 at 200, +156,672 at 400 and -56,832 at 300. At TED_KP 0 the last two move
# phi faster than the follower's one code per window, so the follower walks at exactly
# that rate, forward or backward. The reference pair is still sliced in training for
# about 30 windows after the announcement, where only 64 leaves the detector at 0.
TRAINING_NEUTRAL = 64
NEUTRAL = 200
ECHO_FORWARD = -100
FORWARD = 400
BACKWARD = 300
NEVER_GROUPS = {name: regmap.BY_ADDR[regmap.addr_of(name)].reset & ~START_FIELD | START_NEVER
                for name in GROUPS}
HELD_STARTUP = {"DURATION_AGC": 64, "DURATION_ECHO": 64, "DURATION_FFE": 64,
                "DURATION_NEXT": 64, "DURATION_DFE": 64, "GAIN_INIT": 256,
                "LOOP_START": 15 | 15 << 8 | DATA << 16, "TED_ACQUIRE": 0, **NEVER_GROUPS}
HELD_TED = TED_RESET & ~0xFFFF | 1 << 8
HELD_LOOP_GAIN = regmap.BY_ADDR[regmap.addr_of("LOOP_GAIN")].reset & ~(0x1F << 16)
# No crossing in windows T_a + 1 to T_a + 64
DATA_SETTLE = 64
# The detector reads index T - 9, decided on word T - 13, and the reference pair slices
# data from index T_a + 21
DATA_LEVEL_DELAY = 24
# Crossings in the same direction are a whole symbol apart at one code per window
SYMBOL_WALK = CODES + 64
HEAD_TAPS = 8
EST_W = 27
TAIL_SHIFT = 2
NEXT_SHIFT = 2
LINE_AHEAD = 2
FFE_INPUT_MAX = (1 << 12) - 1


class HeldTest(MasterTest):
    """Data mode on the reduced channel with the reference pair's word held, so that
    the test sets the direction in which the follower walks."""

    startup = HELD_STARTUP
    ted = HELD_TED
    pair_delay = None

    def configure(self, env):
        def make_source(run):
            plain = ChannelSource(self.length, self.seed, True, master=True,
                                  pair_delay=self.pair_delay)
            self.source = StuckReference(plain)
            self.source.level = TRAINING_NEUTRAL
            return self.source
        env.make_source = make_source

    line_seed = 5

    async def bring_up(self, env, registers=None, state=DATA):
        reached = await super().bring_up(env, {"LOOP_GAIN": HELD_LOOP_GAIN, **(registers or {})},
                                         state, at_export=self.write_line_taps)
        await self.to_data_level(reached)
        await self.run_until(env, reached + DATA_SETTLE + 2)
        await self.export_task
        self.phase_reads = PhaseReads(self)
        return reached

    async def write_line_taps(self, cancellers=True, ffe=True):
        """Writes the taps of line_taps(), which the crossings then show at the outputs."""
        start = self.window
        self.line_written = line_taps(self.line_seed, cancellers, ffe)
        for (block, number, tap), value in self.line_written:
            await self.env.write(regmap.coef_address(block, number, tap), value & 0xFFFF_FFFF)
        self.results.setdefault("line taps written in windows", []).append((start, self.window))

    async def read_line_mse(self, name):
        """MSE of the tapped pairs, which the scoreboard compares with the model."""
        values = [(await self.env.read(f"MSE_{pair}")).data for pair in LINE_PAIRS]
        self.results[f"MSE of pairs {LINE_PAIRS} {name}"] = values

    async def after_restart(self, restart, walk):
        """The walk back read over the APB, then the canceller taps written again after
        the clear round and seen through the MSE of the echo state that follows."""
        seen = self.phase_reads.around(restart, f"restart in window {restart}")
        check(seen == walk[:EVENT_READS], f"line offsets {seen} read from restart window "
              f"{restart}, expected {walk[:EVENT_READS]}")
        await self.read_line_mse("before the clear round")
        # Every tap reads 0 from window R + 5, R the first window after W + 3 with R mod 4 = 0
        clear = restart + 4 + (-(restart + 4)) % 4 + 5
        await self.run_until(self.env, clear)
        self.phase_reads.paused = True
        await self.write_line_taps(ffe=False)
        self.phase_reads.paused = False
        echo = await wait_state(self.env, ECHO, limit=1000)
        # Past the Q block of a realignment in the first windows of echo
        await self.run_until(self.env, echo + ECHO_MSE_WINDOWS)
        await self.read_line_mse("in echo after the restart")

    def check_line_moves(self, events):
        """PHASE read around every realignment, and the estimate of word S of at least one
        tapped pair inside the FFE input range, so that a wrong line shows at an output."""
        self.phase_reads.check_realignments(events)
        clear = []
        for window, _, state in events:
            shift = window + 4
            inputs = self.watch.inputs[shift]
            clear.append(sum(abs(value) < FFE_INPUT_MAX for value in inputs))
            if state == DATA:
                check(clear[-1] > 0, f"FFE inputs {inputs} of pairs {LINE_PAIRS} at shift "
                      f"window {shift} all on the rails")
        self.results["tapped pairs off the rails in each shift window"] = clear

    async def to_data_level(self, data):
        """Changes the held word once the detector has left training on the reference pair.

        A late change only lets the data-mode detector push the code a few steps
        forward, while an early one would push phi back past the boundary.
        """
        await self.env.pins.until_window(data + DATA_LEVEL_DELAY)
        self.source.level = NEUTRAL

    async def drive(self, level, forward, limit=SYMBOL_WALK + 200):
        """Holds the reference word at `level` until one realignment, then at NEUTRAL."""
        count = len(self.watch.events)
        start = self.window
        self.source.level = level
        while len(self.watch.events) == count:
            check(self.window - start < limit, f"no {'forward' if forward else 'backward'} "
                  f"crossing within {limit} windows, codes "
                  f"{self.watch.code_span(self.window - 8, self.window)}")
            await self.env.pins.cycles(3 * 4)
        self.source.level = NEUTRAL
        new = self.watch.events[count:]
        return single_realignment(new, forward)

    def check_placeholders(self, first, last):
        """An erased lane carries soft value 0 and decision 0."""
        erased = 0
        for window, slot, erasure, soft, decision in self.watch.reads:
            if not first <= window < last:
                continue
            for lane in range(4):
                if erasure[lane]:
                    erased += 1
                    check(soft[lane] == 0 and decision[lane] == 0,
                          f"window {window} slot {slot} lane {lane}: placeholder with soft "
                          f"{soft[lane]} and decision {decision[lane]}")
        return erased


class CrossBothWays(HeldTest):
    """A backward crossing in data and the forward crossing straight back."""

    async def body(self):
        env = self.env
        await self.bring_up(env)
        first = self.window
        offsets = [await self.line_offset()]
        for level, forward in ((BACKWARD, False), (FORWARD, True)):
            await self.drive(level, forward)
            await self.settle()
            offsets.append(await self.line_offset())
        last = self.window - 1
        self.results["realignments"] = self.watch.events
        self.results["line offsets"] = offsets
        check(offsets == [0, -1, 0], f"line offsets {offsets}, expected 0, -1 and 0")
        self.check_line_moves(self.watch.events)
        self.check_output_counts(first, last)
        erased = self.check_placeholders(first, last)
        check(erased == 4, f"{erased} erased lanes, expected one placeholder on each lane")
        check(env.scoreboard.second_reads >= 1, "no second read was compared")


class TwoBackward(HeldTest):
    """Random echo and NEXT taps on pairs 1 and 2, two backward crossings and one straight
    back. In every window the model's estimates must equal the convolution of the taps
    read back with our transmit words at the line offset of that window."""

    seed = 2
    echo_pairs = (1, 2)
    next_cancellers = (3, 4, 5)

    async def body(self):
        env = self.env
        # A longer AGC phase brings pairs 1 and 2 off the ADC rails, so that their FFE
        # input, and with it the estimates, mostly shows at the PCS outputs
        await self.bring_up(env, {"DURATION_AGC": 512})
        rng = random.Random(self.seed)
        taps = [("echo", pair, tap) for pair in self.echo_pairs for tap in range(32)]
        taps += [("next", number, tap) for number in self.next_cancellers for tap in range(12)]
        written = {}
        for block, number, tap in taps:
            # Stated values of a few hundred keep the estimates within about 100 ADC LSB
            stated = 1 << (11 if block == "echo" and tap < HEAD_TAPS else 9)
            value = rng.randrange(-stated, stated) << 8 | rng.randrange(256)
            written[block, number, tap] = value
            await env.write(regmap.coef_address(block, number, tap), value & 0xFFFF_FFFF)
        # The line taps of pair 3 stay and join the convolution
        taps += [key for key, _ in self.line_written if key[0] != "ffe" and key not in written]
        before = {key: signed(value, 32) for key, value in (await read_taps(env, taps)).items()}
        check({key: before[key] for key in written} == written,
              "the taps read back differ from those written")

        estimates = {}
        inputs = {}

        def keep(run, window, out):
            estimates[window] = (run.model.ec[window].tolist(), run.model.nx[window].tolist())
            inputs[window] = [int(run.model.xf[window - 5][pair]) for pair in self.echo_pairs]
        env.scoreboard.window_hooks.append(keep)
        first = self.window + 1
        offsets = [await self.line_offset()]
        for level, forward in ((BACKWARD, False), (BACKWARD, False), (FORWARD, True)):
            await self.drive(level, forward)
            await self.settle()
            offsets.append(await self.line_offset())
        last = self.window - 1
        after = {key: signed(value, 32) for key, value in (await read_taps(env, taps)).items()}
        self.results["line offsets"] = offsets
        check(offsets == [0, -1, -2, -1], f"line offsets {offsets} over two backward "
              f"crossings and one forward, expected 0, -1, -2 and -1")
        self.check_line_moves(self.watch.events)
        changed = [key for key in before if after[key] != before[key]]
        check(not changed, f"{len(changed)} canceller taps changed, first {changed[:4]}")
        self.check_output_counts(first, last)

        # Every estimate of every window from the first crossing to the end
        checked = 0
        for window in range(first, last):
            offset = self.watch.offsets[window]
            echo, near = estimates[window]
            expected_echo, expected_near = self.expected_estimates(window, offset, after)
            check(echo == expected_echo, f"window {window} at line offset {offset}: echo "
                  f"estimates {echo}, the taps give {expected_echo}")
            check(near == expected_near, f"window {window} at line offset {offset}: NEXT "
                  f"estimates {near}, the taps give {expected_near}")
            checked += 1
        self.results["windows of estimates checked"] = checked

        # The scoreboard sees a design estimate through the pair's output only while its
        # FFE input is off the rails
        clear = sum(abs(value) < FFE_INPUT_MAX for window in range(first, last)
                    for value in inputs[window]) / (len(self.echo_pairs) * (last - first))
        self.results["share of FFE inputs of pairs 1 and 2 off the rails"] = round(clear, 3)
        check(clear >= 0.5, f"only {clear:.3f} of the FFE inputs of pairs 1 and 2 are off the rails")

    def expected_estimates(self, window, offset, taps):
        sent = self.source.sent

        def word(pair, age):
            index = window - LINE_AHEAD - offset - age
            return sent[index][pair] if index >= 0 else 0

        def clamp(value):
            return max(-(1 << (EST_W - 1)), min((1 << (EST_W - 1)) - 1, value))

        echo = []
        for pair in range(4):
            head = tail = 0
            for tap in range(32):
                stated = taps.get(("echo", pair, tap), 0) >> 8
                if tap < HEAD_TAPS:
                    head += stated * word(pair, tap)
                else:
                    tail += stated * word(pair, tap)
            echo.append(clamp(head + (tail << TAIL_SHIFT)))
        near = []
        for number in range(12):
            victim, order = divmod(number, 3)
            aggressor = [pair for pair in range(4) if pair != victim][order]
            total = sum((taps.get(("next", number, tap), 0) >> 8) * word(aggressor, tap)
                        for tap in range(12))
            near.append(clamp(total << NEXT_SHIFT))
        return echo, near


class FrozenRoundTrip(HeldTest):
    """Taps written into every block of pair 3 with every group stopped. No tap moves at
    a crossing, so each reads the same after a backward crossing and after the crossing
    straight back."""

    async def body(self):
        env = self.env
        await self.bring_up(env)
        rng = random.Random(3)
        taps = [("echo", 3, tap) for tap in range(32)] + [("next", 9, tap) for tap in range(12)]
        taps += [("ffe", 3, tap) for tap in range(16) if tap != FFE_MAIN_TAP]
        taps += [("dfe", 3, tap) for tap in range(1, 25)]
        for block, number, tap in taps:
            await env.write(regmap.coef_address(block, number, tap),
                            rng.randrange(-(1 << 17), 1 << 17) & 0xFFFF_FFFF)
        before = await read_taps(env, taps)
        start = await self.line_offset()
        results = []
        for level, forward in ((BACKWARD, False), (FORWARD, True)):
            await self.drive(level, forward)
            await self.settle()
            values = await read_taps(env, taps)
            results.append((await self.line_offset(),
                            [key for key in before if values[key] != before[key]]))
        self.results["line offsets"] = (start, results[0][0], results[1][0])
        check((start, results[0][0], results[1][0]) == (0, -1, 0),
              f"line offset {start}, then {results[0][0]} and {results[1][0]}")
        self.check_line_moves(self.watch.events)
        for name, (_, changed) in zip(("backward", "forward"), results):
            check(not changed, f"{len(changed)} taps changed after the {name} crossing, "
                  f"first {changed[:4]}")


class SkewedSwap(HeldTest):
    """Pair 2 leads the others by 12 symbols, the pair map changes at the data switch
    and again while a backward realignment is on its way out."""

    pair_delay = (12.0, 12.0, 0.0, 12.0)
    swaps = (0x1B, 0x4E)

    async def body(self):
        env = self.env
        await env.start_bench()
        self.watch = MasterWatch(env)
        depths = env.run.source.deskew()
        self.results["SKEW depths"] = depths
        check(depths == [0, 0, 12, 0], f"deskew depths {depths}, expected 12 on pair 2 only")
        await program(env, {**self.startup, "TED_CTRL": self.ted, "TED_HOLD": TED_HOLD,
                            "LOOP_GAIN": HELD_LOOP_GAIN,
                            "SKEW": sum(depth << (4 * p) for p, depth in enumerate(depths))})
        await env.write("CTRL", regmap.CTRL_START | regmap.CTRL_ROLE_MASTER)
        export = await wait_state(env, EXPORT, limit=10_000)
        await env.write("PAIR_MAP", self.swaps[0])
        writes = cocotb.start_soon(self.write_line_taps())
        data = await wait_state(env, DATA, limit=1000)
        self.results["data from window"] = (export, data)
        await self.to_data_level(data)
        await self.run_until(env, data + DATA_SETTLE + 2)
        await writes
        self.phase_reads = PhaseReads(self)

        first = self.window
        crossing = await self.drive(BACKWARD, False)
        await self.run_until(env, crossing + 18)
        await env.write("PAIR_MAP", self.swaps[1])
        await self.settle(REALIGN_SPAN + 16 + max(depths))
        last = self.window - 1
        self.check_line_moves(self.watch.events)
        self.check_output_counts(first, last)
        self.check_placeholders(first, last)

        # Every pair's placeholder leaves as many reads after an unskewed pair's as its depth
        erased = {}
        reads = [read for read in self.watch.reads if first <= read[0] < last]
        for number, (window, slot, erasure, _, _) in enumerate(reads):
            pair_map = self.watch.maps[window - 1 + slot]
            for lane in range(4):
                if erasure[lane]:
                    erased[pair_map[lane]] = number
        self.results["placeholder read per pair"] = erased
        check(sorted(erased) == [0, 1, 2, 3], f"placeholders seen on pairs {sorted(erased)}")
        base = min(erased.values())
        for pair, number in erased.items():
            check(number - base == depths[pair], f"pair {pair}: placeholder in read {number}, "
                  f"{number - base} reads after the first, depth {depths[pair]}")


class PathLength(HeldTest):
    """A backward then a forward realignment leave every pair's output latency as it was
    (design review DR-8)."""

    async def body(self):
        env = self.env
        await self.bring_up(env)
        first = self.window
        await self.drive(BACKWARD, False)
        await self.settle()
        await self.drive(FORWARD, True)
        await self.settle(REALIGN_SPAN + 16 + 200)
        check(await self.line_offset() == 0, "the line offset did not return")
        last = self.window - 1
        self.check_line_moves(self.watch.events)
        self.check_output_counts(first, last)
        self.check_latency(last)


class BlockedEdge(HeldTest):
    """Backward crossings to the edge of the line-offset range, where the next one is
    blocked. In data the block only holds, and after an MSE-alarm retrain into the echo
    state the same block restarts the start-up and the line walks back to nominal."""

    async def body(self):
        env = self.env
        await self.bring_up(env, {"IRQ_ENABLE": regmap.IRQ_LINE_BLOCK | regmap.IRQ_RESTART})
        self.source.level = BACKWARD
        start = self.window
        while not any(self.watch.blocks.get(window) for window in range(start, self.window)):
            check(self.window - start < 2 * SYMBOL_WALK + 400,
                  f"no block within {2 * SYMBOL_WALK + 400} windows, realignments "
                  f"{self.watch.events}")
            await self.run_until(env, self.window + 16)
        blocked = min(window for window in range(start, self.window) if self.watch.blocks[window])
        await self.run_until(env, blocked + 32)
        crossings = [event for event in self.watch.events if event[0] >= start]
        self.results["realignments"] = crossings
        self.results["first window with LINE_BLOCK"] = blocked
        check([event[1:] for event in crossings] == [(False, DATA)] * 2,
              f"realignments {crossings}, expected two backward ones in data")

        # In data the block holds the follower at the boundary
        status = (await env.read("STATUS")).data
        check(status & regmap.STATUS_LINE_BLOCK, f"STATUS {status:#x} without LINE_BLOCK")
        check(await self.line_offset() == -2, "PHASE.LINE_OFFSET is not -2 at the block")
        pending = (await env.read("IRQ_STATUS")).data
        check(pending & regmap.IRQ_LINE_BLOCK, f"IRQ_STATUS {pending:#x} without LINE_BLOCK")
        check(not pending & regmap.IRQ_RESTART, f"IRQ_STATUS {pending:#x}: a restart in data")
        check((await env.read("RESTARTS")).data == 0, "RESTARTS counted in data")
        await env.write("IRQ_STATUS", regmap.IRQ_LINE_BLOCK)

        # A retrain into echo, where the block restarts the start-up
        await env.write("LOOP_START", HELD_STARTUP["LOOP_START"] & ~(0xF << 16) | ECHO << 16)
        # The alarm is armed once the MSE average is trusted, 2^(MSE_SHIFT + 2) windows into data
        await env.write("MSE_CTRL", 2)
        await env.write("ALARM_THRESH", 0)
        await env.write("ALARM_CTRL", 1 << 31 | ECHO << 16 | 1)
        retrain = self.window
        while not any(self.watch.states.get(window) == AGC for window in range(retrain, self.window)):
            check(self.window - retrain < 2000, "no restart within 2,000 windows of the alarm")
            await self.run_until(env, self.window + 8)
        restart = min(window for window in range(retrain, self.window)
                      if self.watch.states[window] == AGC)
        await self.run_until(env, restart + 16)
        walk = [self.watch.offsets[window] for window in range(restart, restart + 12)]
        self.results["restart window"] = restart
        self.results["line offsets from the restart window"] = walk
        check(self.watch.blocks[restart], f"LINE_BLOCK not held in restart window {restart}")
        check(self.watch.states[restart - 1] == ECHO, f"state {self.watch.states[restart - 1]} "
              f"before the restart, expected echo")
        # f is 0 from window T_r + 1, and the lines follow it four windows later
        check(walk == [-2] * 5 + [-1, 0] + [0] * 5, f"line offsets {walk} from the restart window")
        self.check_line_moves(crossings)
        restarts = (await env.read("RESTARTS")).data
        check(restarts == 1 << 16 | 1, f"RESTARTS {restarts:#x}, expected one start-up "
              f"restart and one retrain")
        # The block never lapsed between data and the restart, so LINE_BLOCK did not fire again
        check(all(self.watch.blocks[window] for window in range(blocked, restart + 1)),
              f"LINE_BLOCK lapsed between windows {blocked} and {restart}")
        pending = (await env.read("IRQ_STATUS")).data
        check(pending & regmap.IRQ_RESTART and not pending & regmap.IRQ_LINE_BLOCK,
              f"IRQ_STATUS {pending:#x}, expected RESTART without a second LINE_BLOCK")
        check(await self.line_offset() == 0, "PHASE.LINE_OFFSET did not return to 0")
        await self.after_restart(restart, walk)


class BlockedStartup(HeldTest):
    """Forward crossings in the echo state up to a line offset of +2, where the next one
    is blocked and restarts the start-up, and the line walks back to nominal."""

    async def body(self):
        env = self.env
        await env.start_bench()
        self.watch = MasterWatch(env)
        # In the echo state the slicer passes its input as the error, so a negative word
        # gives a positive detector and the follower walks forward from the first window
        self.source.level = ECHO_FORWARD
        await program(env, {**self.startup, "DURATION_ECHO": 3 * SYMBOL_WALK + 400,
                            "LOOP_START": self.startup["LOOP_START"] & ~(0xF << 16) | ECHO << 16,
                            "TED_CTRL": self.ted, "TED_HOLD": TED_HOLD,
                            "LOOP_GAIN": HELD_LOOP_GAIN,
                            "IRQ_ENABLE": regmap.IRQ_LINE_BLOCK | regmap.IRQ_RESTART})
        await env.write("CTRL", regmap.CTRL_START | regmap.CTRL_ROLE_MASTER)
        echo = await wait_state(env, ECHO, limit=1000)
        self.phase_reads = PhaseReads(self)
        # The first crossing is a whole symbol away, so the reads can wait for the taps
        self.phase_reads.paused = True
        await self.write_line_taps(ffe=False)
        self.phase_reads.paused = False
        restart = None
        while restart is None:
            check(self.window - echo < 3 * SYMBOL_WALK + 200,
                  f"no restart within {3 * SYMBOL_WALK + 200} windows of the echo state, "
                  f"realignments {self.watch.events}")
            await self.run_until(env, self.window + 16)
            later = [window for window in range(echo + 1, self.window)
                     if self.watch.states[window] == AGC]
            restart = later[0] if later else None
        await self.run_until(env, restart + 16)

        crossings = self.watch.events
        walk = [self.watch.offsets[window] for window in range(restart, restart + 12)]
        self.results["realignments"] = crossings
        self.results["restart window"] = restart
        self.results["line offsets from the restart window"] = walk
        check([event[1:] for event in crossings] == [(True, ECHO)] * 2,
              f"realignments {crossings}, expected two forward ones in the echo state")
        check(self.watch.offsets[restart - 1] == 2, "line offset before the restart is not +2")
        # b[T] is held as STATUS.LINE_BLOCK in window T + 1, the restart window
        blocks = [window for window in range(echo, restart + 1) if self.watch.blocks[window]]
        check(blocks == [restart], f"LINE_BLOCK held in windows {blocks}, expected only in "
              f"restart window {restart}")
        check(walk == [2] * 5 + [1, 0] + [0] * 5, f"line offsets {walk} from the restart window")
        self.phase_reads.check_realignments(crossings)
        restarts = (await env.read("RESTARTS")).data
        check(restarts == 1, f"RESTARTS {restarts:#x}, expected one start-up restart")
        pending = (await env.read("IRQ_STATUS")).data
        check(pending & regmap.IRQ_LINE_BLOCK and pending & regmap.IRQ_RESTART,
              f"IRQ_STATUS {pending:#x}, expected LINE_BLOCK and RESTART")
        check(await self.line_offset() == 0, "PHASE.LINE_OFFSET did not return to 0")
        await self.after_restart(restart, walk)


# Working link: the reduced 1 m channel trained in the master role, which holds data
# mode through a crossing when the far end moves by one code every RAMP_PACE windows
RAMP_CODES = 8
RAMP_PACE = 32
RAMP_LIMIT = 24


class CrossingLink(MasterTest):
    """Data mode on the working link, the code a few steps from the boundary."""

    startup = FAST_LINK
    ted = FAST_TED_CTRL
    far_delay = FAR_BELOW
    settle_data = 500

    def configure(self, env):
        delay = (self.far_delay,) * 4
        env.make_source = lambda run: ChannelSource(self.length, self.seed, True, master=True,
                                                    pair_delay=delay)

    async def bring_up(self, env, registers=None, state=DATA):
        reached = await super().bring_up(env, {"LOOP_GAIN": FAST_LOOP_GAIN, **(registers or {})},
                                         state)
        await self.run_until(env, reached + self.settle_data)
        return reached

    async def cross(self, forward):
        """Ramps the partner's phase until the loop crosses the boundary.

        The partner's symbols arrive later for a forward crossing, so the code
        climbs to 1023 and wraps, and earlier for a backward one.
        """
        channel = self.env.run.source.channel
        count = len(self.watch.events)
        sign = 1 if forward else -1
        for _ in range(RAMP_LIMIT):
            first = channel.next_word + 8
            channel.far_ramp(first, first + RAMP_CODES * RAMP_PACE - 1, sign * RAMP_CODES / CODES)
            target = self.window + RAMP_CODES * RAMP_PACE
            while self.window < target and len(self.watch.events) == count:
                await self.env.pins.cycles(3 * 20)
            if len(self.watch.events) > count:
                break
        new = self.watch.events[count:]
        check(new, f"no {'forward' if forward else 'backward'} crossing after a ramp of "
              f"{RAMP_LIMIT * RAMP_CODES} codes, codes {self.watch.code_span(self.window - 8, self.window)}")
        return single_realignment(new, forward)


class CrossBothWaysLink(CrossingLink):
    """A forward and a backward crossing on the working link, with the decisions still
    following the partner after each."""

    async def body(self):
        env = self.env
        await self.bring_up(env)
        link = LinkWatch(env)
        first = self.window
        offsets = [await self.line_offset()]
        shares = []
        for forward in (True, False):
            await self.cross(forward)
            await self.settle(REALIGN_SPAN + 800)
            offsets.append(await self.line_offset())
            shares.append([round(link.correct_share(pair, 500), 4) for pair in range(4)])
        last = self.window - 1
        self.results["realignments"] = self.watch.events
        self.results["line offsets"] = offsets
        self.results["correct decisions after each crossing"] = shares
        check(offsets == [offsets[0], offsets[0] + 1, offsets[0]],
              f"line offsets {offsets} over a forward and a backward crossing")
        self.check_output_counts(first, last)
        check(env.scoreboard.second_reads >= 1, "no second read was compared")
        for number, row in enumerate(shares):
            for pair, share in enumerate(row):
                check(share >= MIN_CORRECT, f"pair {pair}: {share:.3f} of the last 500 data "
                      f"decisions after crossing {number + 1} match the partner")


class PathLengthLink(CrossingLink):
    """A forward and a backward realignment on the working link leave every pair's
    output latency as it was (design review DR-8), with the decisions still following
    the partner."""

    async def body(self):
        env = self.env
        await self.bring_up(env)
        link = LinkWatch(env)
        first = self.window
        start = await self.line_offset()
        for forward in (True, False):
            await self.cross(forward)
            await self.settle()
        await self.settle(REALIGN_SPAN + 800)
        check(await self.line_offset() == start, "the line offset did not return")
        last = self.window - 1
        self.check_output_counts(first, last)
        self.check_latency(last)
        shares = [round(link.correct_share(pair, 500), 4) for pair in range(4)]
        self.results["realignments"] = self.watch.events
        self.results["correct decisions after the round trip"] = shares
        for pair, share in enumerate(shares):
            check(share >= MIN_CORRECT, f"pair {pair}: {share:.3f} of the last 500 data "
                  f"decisions after the round trip match the partner")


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




QUIET, REFRESH = 8, 9
REFRESH_WINDOWS = 40
LPI_WINDOWS = 10
CLIP_RAIL = 1023
STATUS_ACQUIRED_DATA = 0x8E7
STATUS_DATA = 0x867


class AcquiredAfterRefresh(MasterTest):
    """The loop is disabled in quiet and refresh, so PHASE_ACQUIRED clears there while
    the acquisition count keeps TED_ACQUIRE. A clip on the reference pair keeps Q_r low
    into the first data windows, so the loop is enabled but does not run, and the count
    it kept sets the bit again from the second data window."""

    startup = {"DURATION_AGC": 30, "DURATION_ECHO": 30, "DURATION_FFE": 30,
               "DURATION_NEXT": 30, "DURATION_DFE": 30, "DURATION_REFRESH": REFRESH_WINDOWS,
               "TED_ACQUIRE": 8, "LOOP_GAIN": 0x1009_0600}
    ted = 0x0002_0100

    def configure(self, env):
        env.make_source = lambda run: RandomSource(83 + run, amplitude=2)
        env.make_clips = lambda run: ClipBursts(89, rate=0.0)

    async def status_reads(self, first, last):
        """STATUS read back to back over windows first to last, by window."""
        env = self.env
        await env.pins.until_window(first - 1, slot=2)
        seen = {}
        while True:
            record = await env.read("STATUS")
            if record.window > last:
                return seen
            seen.setdefault(record.window, record.data)

    async def body(self):
        env = self.env
        running = {}
        env.scoreboard.window_hooks.append(
            lambda run, window, out: running.__setitem__(window, run.model.timing.running))
        data = await self.bring_up(env)
        status = (await env.read("STATUS")).data
        check(status == STATUS_ACQUIRED_DATA, f"STATUS 0x{status:03X} in data before the quiet, "
              f"expected 0x{STATUS_ACQUIRED_DATA:03X}")

        # Quiet, then refresh with the loop disabled
        start = self.window + 8
        env.run.lpi_spans = [(start, start + LPI_WINDOWS)]
        refresh = await wait_state(env, REFRESH, limit=200)
        status = (await env.read("STATUS")).data
        check(not status & STATUS_PHASE_ACQUIRED, f"STATUS 0x{status:03X} in refresh")

        # The reference pair's word on the rail from the end of refresh into data
        back = refresh + REFRESH_WINDOWS
        check(self.window < back - 6, f"refresh from window {refresh} found in window {self.window}")
        env.run.clips.place(back - 4, 0, 8, rail=CLIP_RAIL)
        seen = await self.status_reads(back - 1, back + 6)
        check(self.watch.states.get(back) == DATA and self.watch.states.get(back - 1) == REFRESH,
              f"data not entered in window {back}")
        missing = [window for window in range(back - 1, back + 7) if window not in seen]
        check(not missing, f"STATUS not read in windows {missing}")
        loop = [window for window in range(back, back + 7) if running[window]]
        check(not loop, f"the timing loop ran in windows {loop} with the reference pair clipped")
        expected = {window: STATUS_ACQUIRED_DATA for window in range(back + 1, back + 7)}
        expected[back] = STATUS_DATA
        wrong = {window: f"0x{seen[window]:03X}" for window in expected
                 if seen[window] != expected[window]}
        check(not wrong, f"STATUS in data windows from {back} (first data window): {wrong}, "
              f"expected 0x{STATUS_DATA:03X} in the first and 0x{STATUS_ACQUIRED_DATA:03X} after")
        self.results["data from windows"] = (data, back)
        self.results["STATUS from the last refresh window"] = [f"0x{seen[w]:03X}"
                                                              for w in sorted(seen)]


class HoldSearch(MasterTest):
    """A held loop flips phi by half a symbol within its symbol, so the follower walks
    512 codes there and back and never crosses the boundary."""

    startup = {"DURATION_AGC": 256, "DURATION_ECHO": 400, "DURATION_FFE": 400,
               "DURATION_NEXT": 400, "DURATION_DFE": 400}
    # The reference pair's MSE never gets under 2^1, so the loop stays held for good
    level = 1
    # Long enough for the follower to walk the 512 codes of a step before the next one
    step = 600
    flips = 4

    async def body(self):
        env = self.env
        first = await self.bring_up(env, {"TED_HOLD": self.step << 16 | self.level},
                                    state=LOOP_STATE)
        await self.run_until(env, first + (self.flips + 1) * self.step)
        last = self.window - 1
        codes = self.watch.code_span(first, last)
        check(len(codes) == last - first, f"{len(codes)} windows compared in windows {first} "
              f"to {last - 1}, expected {last - first}")
        check(not env.run.model.ted_released, "the timing loop was released")

        # Between its walks the follower rests within its deadband of one of two phases
        # half a symbol apart, and it reaches both of them
        resting = sorted({code for code, following in zip(codes, codes[1:]) if code == following})
        self.results["resting codes"] = resting
        nearest = [min(range(0, CODES, CODES // 2), key=lambda phase: abs(code - phase))
                   for code in resting]
        check(set(nearest) == {0, CODES // 2} and all(
            abs(code - phase) <= DEADBAND for code, phase in zip(resting, nearest)),
            f"resting codes {resting}, expected codes within {DEADBAND} of 0 and of 512")
        jumps = [(code, following) for code, following in zip(codes, codes[1:])
                 if abs(following - code) > 1]
        check(not self.watch.events, f"realignments {self.watch.events} with a held loop")
        check(set(self.watch.offsets[w] for w in range(first, last)) == {0},
              "the line offset moved with a held loop")
        check(not any(self.watch.blocks[w] for w in range(first, last)), "LINE_BLOCK with a held loop")
        check(not jumps, f"the code jumped instead of walking: {jumps[:4]}")
        check(await self.line_offset() == 0, "PHASE.LINE_OFFSET is not 0")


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
async def hold_search(dut):
    await run_uvm_test(HoldSearch)


@cocotb.test()
async def working_link(dut):
    await run_uvm_test(WorkingLink)


@cocotb.test()
async def blocked_edge(dut):
    await run_uvm_test(BlockedEdge)


@cocotb.test()
async def blocked_startup(dut):
    await run_uvm_test(BlockedStartup)


@cocotb.test()
async def cross_both_ways_link(dut):
    await run_uvm_test(CrossBothWaysLink)


@cocotb.test()
async def path_length_link(dut):
    await run_uvm_test(PathLengthLink)


@cocotb.test()
async def acquired_after_refresh(dut):
    await run_uvm_test(AcquiredAfterRefresh)
