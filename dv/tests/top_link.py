"""Closed-loop link cases on the reduced channel."""

import cocotb
import numpy as np
from lorchan import cable
from lortb import ChannelSource, LorTest, regmap, run_uvm_test
from top_common import FFE_MAIN_TAP, LAT_OUT, STATE_NAMES, check, program, wait_state

DATA, QUIET, REFRESH = 7, 8, 9
DATA_MODE = 2
SWITCH_WINDOW = 24
MSE_ADDRS = [regmap.addr_of(f"MSE_{pair}") for pair in range(4)]

# Short phases for the reduced channel, about 4,700 windows to export. The link is
# not converged by then, so these runs check the arithmetic and the sequencing only.
STARTUP = {"DURATION_AGC": 512, "DURATION_ECHO": 1500, "DURATION_FFE": 1500,
           "DURATION_NEXT": 600, "DURATION_DFE": 600}
# Phases with which the reset steps give a working link on 1 m, about 72,000 windows.
# The slave-role acquisition and the gears are off. On the reduced channel with this
# short echo state the acquisition failed quiet_after_drift_link's refresh check at
# either start and kept modulo_wrap_link from data, and these cases are about what
# comes after the start-up.
WORKING_STARTUP = {"DURATION_AGC": 2048, "DURATION_ECHO": 20000, "DURATION_FFE": 20000,
                   "DURATION_NEXT": 10000, "DURATION_DFE": 20000, "TED_FREQ": 0,
                   "TED_GEAR": 0}

# Alignment check of pair_skew_link: ENABLE 1, DWELL 8, MINUS 1, LEVEL 0, PLUS 20 and
# SETTLE 1. In this FFE phase the reference loop is released about 9,300 windows in,
# after one hold step. On their first alignment the half-symbol pairs then reach a
# precursor of only -0.34 of the main tap and an MSE of 5,500 at best before the DFE
# phase, so the reset MINUS of 6 and LEVEL of 10 never let the check ask. MINUS 1 asks
# from -1/16 of the main tap and LEVEL 0 drops the MSE condition. With 256 windows of
# settle time and the reset dwell the pairs move about 500 windows after the release,
# which leaves them 10,000 windows of the FFE phase to train on the new alignment.
# PLUS keeps its reset value, since a pair on its better alignment keeps the precursor
# small. Whether every moved pair trains again depends on the noise and symbols it
# meets. With this bench's start (AGC from window 7) the link holds, with pair 2 right
# at the 99 % limit. In the model it also held with the start 7 and 15 windows later,
# and one pair was lost with the start 6 windows earlier or 34 and 94 windows later.
ALIGN_CTRL = 0x01140181

# A working link decides at least this share of the partner's levels right
MIN_CORRECT = 0.99


def pulse_samples(channel, pair, theta, word=0):
    """Far-end pulse of one pair at sampling phase `theta` (UI) in ADC word `word`, one
    sample per symbol of age, the age of its largest sample and that sample's symbol."""
    position = np.array([channel._partner_position(word, theta, pair)])
    whole, rows = channel._far_rows(position, pair)
    peak = int(np.argmax(np.abs(rows[0])))
    return rows[0], peak, int(whole[0]) + cable.LEAD_SYMBOLS - peak


def training_phase_depths(channel, ref_pair):
    """SKEW depths at the phase on which the reference pair trains.

    While the reference pair cannot train the timing hold flips the phase by half a
    symbol, and it cannot train where the sample before its largest one, the pinned
    precursor, holds a large part of the cursor. Of the two phases we take the one
    with the smaller pinned precursor.
    """
    def precursor(theta):
        row, peak, _ = pulse_samples(channel, ref_pair, theta)
        return abs(row[peak - 1] / row[peak])

    theta = min((0.0, 0.5), key=precursor)
    first = [pulse_samples(channel, pair, theta)[2] for pair in range(4)]
    return [symbol - min(first) for symbol in first]


class LinkWatch:
    """Scores every data-mode decision at the PCS outputs against the partner's level.

    The scoreboard has compared the outputs with the model before the hook runs,
    so the model's slicer streams describe the design's outputs too.
    """

    def __init__(self, env):
        self.env = env
        self.states = {}
        self.mse = {}
        self.scored = {pair: [] for pair in range(4)}
        env.scoreboard.window_hooks.append(self.hook)

    def hook(self, run, window, out):
        model = run.model
        self.states[window] = out.seq_state
        self.mse[window] = tuple(model.cfg.read(MSE_ADDRS[pair]) for pair in range(4))
        if not out.rx_valid:
            return
        settings = model.cfg.settings()
        align = regmap.align_of(model.cfg.read(regmap.addr_of("ALIGN")))
        channel = run.source.channel
        for lane in range(4):
            pair = settings.pair_map[lane]
            index = window - LAT_OUT - settings.skew[pair] + align[pair]
            start = model.switch_index[pair]
            if start is None or index < start + SWITCH_WINDOW:
                continue
            if int(model.mode[index][pair]) != DATA_MODE:
                continue
            symbol = channel.cursor_symbol(index - FFE_MAIN_TAP, pair) - align[pair]
            level = int(channel.partner.levels[pair, symbol])
            decision = -out.rx_dec[lane] if settings.polarity[lane] else out.rx_dec[lane]
            soft = int(model.s[index][pair])
            self.scored[pair].append((window, index, symbol, level, decision, soft))

    def mse_at(self, window):
        return self.mse[window]

    def correct_share(self, pair, last=None):
        rows = self.scored[pair][-last:] if last else self.scored[pair]
        if not rows:
            return 0.0
        return sum(level == decision for _, _, _, level, decision, _ in rows) / len(rows)


class LinkTest(LorTest):
    length = 10
    seed = 1
    options = {}
    ref_pair = 0
    startup = STARTUP

    def configure(self, env):
        env.make_source = lambda run: ChannelSource(self.length, self.seed, True, **self.options)

    async def bring_up(self, env, registers=None):
        """Reset, program the short start-up and run until data mode."""
        await env.start_bench()
        self.watch = LinkWatch(env)
        await program(env, {**self.startup, **(registers or {})})
        await env.write("CTRL", regmap.CTRL_START | self.ref_pair << 4)
        data = await wait_state(env, DATA, limit=100_000)
        self.results["data from window"] = data
        return data

    async def run_until(self, env, window):
        while env.run.model.window < window:
            await env.pins.cycles(3 * 50)

    def check_decisions(self, last):
        shares = [self.watch.correct_share(pair, last) for pair in range(4)]
        self.results["correct data decisions per pair"] = [round(share, 4) for share in shares]
        for pair, share in enumerate(shares):
            check(len(self.watch.scored[pair]) >= last,
                  f"pair {pair}: only {len(self.watch.scored[pair])} data decisions scored")
            check(share >= MIN_CORRECT, f"pair {pair}: {share:.3f} of the last {last} data "
                  f"decisions match the partner, at least {MIN_CORRECT} expected")


class PairSkewStartup(LinkTest):
    """Pair 1 arrives two and a half symbols after pair 0, the reference pair, and
    pairs 2 and 3 half and one and a half symbols after it."""

    seed = 4
    options = {"pair_delay": (0.0, 2.5, 0.5, 1.5)}

    def depths(self, env):
        return env.run.source.deskew()

    async def body(self):
        env = self.env
        await env.start_bench()
        self.watch = LinkWatch(env)

        # Depths that put one partner symbol on every lane, written while idle
        depths = self.depths(env)
        self.results["SKEW depths"] = depths
        await program(env, {**self.startup,
                            "SKEW": sum(depth << (4 * p) for p, depth in enumerate(depths))})
        await env.write("CTRL", regmap.CTRL_START | self.ref_pair << 4)
        data = await wait_state(env, DATA, limit=100_000)
        self.results["data from window"] = data
        await self.run_until(env, data + 1200)
        self.data = data
        for pair in range(4):
            check(len(self.watch.scored[pair]) >= 1000,
                  f"pair {pair}: {len(self.watch.scored[pair])} data-mode outputs")


class PairSkewLink(PairSkewStartup):
    """The same skew after a full start-up on 1 m, where every pair must follow the
    partner and every lane carry the same partner symbol."""

    length = 1
    seed = 1
    startup = {**WORKING_STARTUP, "ALIGN_CTRL": ALIGN_CTRL}

    def depths(self, env):
        return training_phase_depths(env.run.source.channel, self.ref_pair)

    async def body(self):
        await super().body()
        self.check_decisions(last=800)
        for window in range(self.data + 900, self.data + 1000):
            symbols = {rows[2] for pair in range(4) for rows in self.watch.scored[pair]
                       if rows[0] == window}
            check(len(symbols) == 1, f"window {window}: lanes carry partner symbols {symbols}")


class QuietAfterDrift(LinkTest):
    """Data, a quiet period in which the far end is silent and our echo drifts by 3 %,
    refresh and back to data with the alarm armed."""

    length = 5
    seed = 6
    mse_shift = 6
    echo_gain = 1.03
    quiet_windows = 300

    async def body(self):
        env = self.env
        settle = 1 << (self.mse_shift + 2)
        # With MSE_SHIFT 6 the DFE phase outlasts the averaging time, so the export
        # check would apply, and a short start-up never reaches the reset data
        # threshold. The check is not what this case is about, so it is turned off.
        data = await self.bring_up(env, {"MSE_CTRL": self.mse_shift, "DURATION_REFRESH": 64,
                                         "MSE_THRESH_DATA": 0,
                                         "IRQ_ENABLE": regmap.IRQ_BITS})
        await self.run_until(env, data + 2 * settle)

        # Alarm at four times the MSE that the link has settled to
        before = [(await env.read(f"MSE_{pair}")).data for pair in range(4)]
        threshold = 4 * max(before)
        await program(env, {"ALARM_THRESH": threshold,
                            "ALARM_CTRL": 1 << 31 | 2 << 16 | 16})
        self.results["MSE before quiet"] = before

        start = env.run.model.window + 40
        stop = start + self.quiet_windows
        env.run.lpi_spans = [(start, stop)]
        env.run.source.channel.quiet(start, stop, echo_gain=self.echo_gain)
        await self.run_until(env, stop + 8)
        check(self.watch.states[stop] in (QUIET, REFRESH),
              f"state {STATE_NAMES[self.watch.states[stop]]} at the end of the low-power request")
        back = await wait_state(env, DATA, limit=1000)
        await self.run_until(env, back + 3 * settle)

        states = {self.watch.states[window] for window in range(data, back + 3 * settle)}
        check(states == {DATA, QUIET, REFRESH}, f"states after data entry: {sorted(states)}")
        restarts = (await env.read("RESTARTS")).data
        check(restarts == 0, f"RESTARTS 0x{restarts:08X} after quiet and refresh")
        status = (await env.read("STATUS")).data
        check(status & regmap.STATUS_MSE_ALARM == 0, f"STATUS 0x{status:08X} shows an MSE alarm")
        pending = (await env.read("IRQ_STATUS")).data
        check(pending & (regmap.IRQ_MSE_ALARM | regmap.IRQ_RETRAIN) == 0,
              f"IRQ_STATUS 0x{pending:03X} after quiet and refresh")

        self.before = before
        self.peak = [max(self.watch.mse_at(window)[pair] for window in range(back, back + settle))
                     for pair in range(4)]
        self.after = [(await env.read(f"MSE_{pair}")).data for pair in range(4)]
        self.results["MSE peak after refresh"] = self.peak
        self.results["MSE at the end"] = self.after


class QuietAfterDriftLink(QuietAfterDrift):
    """The same after a full start-up on 1 m. The drift must show after refresh, and the
    cancellers must take it out again."""

    length = 1
    seed = 1
    startup = WORKING_STARTUP

    async def body(self):
        await super().body()
        for pair in range(4):
            check(self.peak[pair] > 1.5 * self.before[pair], f"pair {pair}: echo drift never "
                  f"showed (MSE {self.before[pair]} before, peak {self.peak[pair]})")
            check(self.after[pair] <= 1.5 * self.before[pair], f"pair {pair}: MSE "
                  f"{self.after[pair]} after refresh, {self.before[pair]} before quiet")


class ModuloWrap(LinkTest):
    """The partner sends runs of +15 and -15 in data mode, so the precoded symbols and
    the soft values cross the modulo boundary."""

    length = 3
    seed = 8
    forced = 400

    async def body(self):
        env = self.env
        data = await self.bring_up(env)
        await self.run_until(env, data + 200)

        channel = env.run.source.channel
        first = channel.partner.generated + 64
        pattern = np.resize([15, 15, -15, -15, 15, -15, -15, 15], self.forced)
        for pair in range(4):
            channel.partner.force_levels(pair, first, pattern)
        await self.run_until(env, data + 200 + self.forced + 160)

        self.correct = []
        for pair in range(4):
            rows = [row for row in self.watch.scored[pair] if first <= row[2] < first + self.forced]
            check(len(rows) >= self.forced - 40, f"pair {pair}: {len(rows)} forced symbols scored")
            wrapped = sum(not -1024 <= soft < 1024 for *_, soft in rows)
            outer = sum(abs(decision) == 15 for *_, decision, _ in rows)
            self.correct.append(sum(level == decision for _, _, _, level, decision, _ in rows) / len(rows))
            self.results[f"pair {pair}"] = (f"{len(rows)} symbols, {wrapped} beyond the modulo "
                                            f"boundary, {outer} decided at +/-15, "
                                            f"{self.correct[pair]:.3f} right")
            check(wrapped > 0, f"pair {pair}: no soft value crossed the modulo boundary")


class ModuloWrapLink(ModuloWrap):
    """The same after a full start-up on 1 m, where the +15 and -15 symbols must be
    decided right."""

    length = 1
    seed = 1
    startup = WORKING_STARTUP

    async def body(self):
        await super().body()
        for pair, share in enumerate(self.correct):
            check(share >= MIN_CORRECT, f"pair {pair}: {share:.3f} of the +/-15 symbols "
                  f"decided right, at least {MIN_CORRECT} expected")


@cocotb.test()
async def pair_skew_startup(dut):
    await run_uvm_test(PairSkewStartup)


@cocotb.test()
async def quiet_after_drift(dut):
    await run_uvm_test(QuietAfterDrift)


@cocotb.test()
async def modulo_wrap(dut):
    await run_uvm_test(ModuloWrap)


@cocotb.test()
async def pair_skew_link(dut):
    await run_uvm_test(PairSkewLink)


@cocotb.test()
async def quiet_after_drift_link(dut):
    await run_uvm_test(QuietAfterDriftLink)


@cocotb.test()
async def modulo_wrap_link(dut):
    await run_uvm_test(ModuloWrapLink)
