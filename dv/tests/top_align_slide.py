"""Moves by -1 on pairs that see every partner symbol as two samples."""

import os
import sys
from pathlib import Path

import cocotb
import numpy as np
from lortb import ChannelSource, LorTest, regmap, run_uvm_test
from top_common import FFE_MAIN_TAP, LAT_OUT, check, program, wait_state
from top_link import DATA, DATA_MODE, SWITCH_WINDOW

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "targets"))
import two_sample  # noqa: E402

AGC, EXPORT = 1, 6
TRAINING_MODE = 1
STATUS_EXPORT_READY = 1 << 4
PAIRS = range(4)
DFE_TAPS = 24
GUARD = 8
# A pair still at -1 must hold DFE tap 1 above the training level less an eighth,
# or its return after a slide-back is due
SLIDE_FLOOR = two_sample.SLIDE_FLOOR


class TwoSampleSource(ChannelSource):
    """The channel of dv/targets/two_sample.py behind the AFE driver."""

    def __init__(self, seed, steps="reset"):
        self.channel, self.ref_pair, self.writes = two_sample.stimulus(seed, steps=steps)
        self.name = f"two-sample channel seed {seed}, {steps} steps"


class LaneWatch:
    """Every lane's decision at the PCS outputs once the alignment is final, with the
    partner symbol that the lane must carry.

    The scoreboard has compared the outputs with the model before the hook runs, so
    the model's streams of the index behind a lane describe the design too. Rows are
    kept from the end of the last block known so far, and once the run is over only
    the indices from scoring_start() on count.
    """

    def __init__(self, env):
        self.rows = {pair: [] for pair in PAIRS}
        self.done = None
        self.states = {}
        self.channel = env.run.source.channel
        env.scoreboard.window_hooks.append(self.hook)

    def start(self, aligner):
        """First window whose training decisions are scored."""
        return two_sample.scoring_start(self.done, two_sample.event_windows(aligner))

    def hook(self, run, window, out):
        model = run.model
        self.states[window] = out.seq_state
        if self.done is None and model.cfg.read(regmap.addr_of("STATUS")) & regmap.STATUS_ALIGN_DONE:
            self.done = window
        if not out.rx_valid:
            return
        decided = two_sample.event_windows(model.aligner)
        after_blocks = max(decided, default=-two_sample.BLOCK_LAST) + two_sample.BLOCK_LAST + 1
        if self.done is None and window < after_blocks:
            return
        settings = model.cfg.settings()
        align = regmap.align_of(model.cfg.read(regmap.addr_of("ALIGN")))
        channel = run.source.channel
        for lane in PAIRS:
            pair = settings.pair_map[lane]
            index = window - LAT_OUT - settings.skew[pair] + align[pair]
            mode = int(model.mode[index][pair])
            start = model.switch_index[pair]
            if mode not in (TRAINING_MODE, DATA_MODE) or (
                    mode == DATA_MODE and index < start + SWITCH_WINDOW):
                continue
            if self.done is None and index < after_blocks - two_sample.INDEX_LAG:
                continue
            decision = -out.rx_dec[lane] if settings.polarity[lane] else out.rx_dec[lane]
            check(decision == int(model.dec[index][pair]),
                  f"window {window}: lane {lane} carries {decision}, the model decided "
                  f"{int(model.dec[index][pair])} for index {index} of pair {pair}")
            symbol = channel.cursor_symbol(index - FFE_MAIN_TAP, pair) - align[pair]
            self.rows[pair].append((window, mode, symbol, decision, index))

    def final(self, aligner):
        """Drops the rows ahead of the scoring start, once the run has no move left."""
        first = self.start(aligner) - two_sample.INDEX_LAG
        for pair in PAIRS:
            self.rows[pair] = [row for row in self.rows[pair] if row[4] >= first]

    def shares(self, pair, mode, last=None):
        """Share of the lane's decisions in `mode` that match the partner symbol at
        each offset from the one it must carry, and the count, over the `last` rows
        when given."""
        rows = [row for row in self.rows[pair] if row[1] == mode]
        if last is not None:
            rows = rows[-last:]
        if not rows:
            return {}, 0
        symbols = np.array([row[2] for row in rows])
        decisions = np.array([row[3] for row in rows])
        levels = self.channel.partner.levels[pair]
        return ({offset: float(np.mean(decisions == levels[symbols + offset]))
                 for offset in two_sample.OFFSETS}, len(rows))


class AlignSlide(LorTest):
    """Every pair but the reference pair takes its larger sample as the cursor, moves
    by -1 in the FFE state and must decide the partner's symbols once its alignment is
    final."""

    # Two-sample seed, LOR_SLIDE_SEED. Without the return pairs 2 and 3 slide back on
    # seed 4, pairs 1 and 2 on seed 8 and pair 0 on seed 26, and pair 1 of seed 18 stalls
    # at -1 with an MSE above 100,000.
    seed = int(os.environ.get("LOR_SLIDE_SEED", "4"))
    steps = "reset"
    data_windows = 1200
    limit = 20_000

    def configure(self, env):
        env.make_source = lambda run: TwoSampleSource(self.seed, self.steps)

    def final_failures(self, ref_pair, align, taps, watch):
        """Further requirements of a variant on the state at the end of the run."""
        return []

    async def read_tap(self, pair, tap):
        word = (await self.env.read(regmap.coef_address("dfe", pair, tap))).data
        value = word - (1 << 32) if word >> 31 else word
        return value >> GUARD

    async def body(self):
        env = self.env
        await env.start_bench()
        env.run.auto_announce = False
        source = env.run.source
        watch = LaneWatch(env)
        self.results["reference pair"] = source.ref_pair
        self.results["SKEW depths"] = source.channel.skew
        await program(env, source.writes)
        await env.write("CTRL", regmap.CTRL_START | source.ref_pair << 4)
        await wait_state(env, AGC, limit=100)
        agc = min(window for window, state in watch.states.items() if state == AGC)
        self.results["AGC from window"] = agc
        expected = two_sample.BENCH_AGC[self.steps]
        check(agc == expected, f"AGC state from window {agc}, the model runs of "
              f"two_sample.py start it in window {expected}")

        # Alignment, DFE tap 1 and MSE of every pair once ALIGN_DONE is set
        while watch.done is None:
            check(env.run.model.window < self.limit,
                  f"no ALIGN_DONE within {self.limit} windows")
            await env.pins.cycles(3)
        failures = []
        align = regmap.align_of((await env.read("ALIGN")).data)
        tap_one = [await self.read_tap(pair, 1) for pair in PAIRS]
        mse = [(await env.read(f"MSE_{pair}")).data for pair in PAIRS]
        self.results["ALIGN, DFE tap 1 and MSE at ALIGN_DONE"] = (align, tap_one, mse)
        for pair in PAIRS:
            if align[pair] == -1 and tap_one[pair] <= SLIDE_FLOOR:
                failures.append(f"pair {pair} holds ALIGN -1 at ALIGN_DONE with DFE tap 1 at "
                                f"{tap_one[pair]}, not above {SLIDE_FLOOR}")

        # The partner precodes with the DFE taps read through the coefficient window
        await wait_state(env, EXPORT, limit=self.limit)
        status = (await env.read("STATUS")).data
        check(status & STATUS_EXPORT_READY, f"STATUS 0x{status:08X} in export")
        taps = np.zeros((4, DFE_TAPS), dtype=np.int64)
        for pair in PAIRS:
            for tap in range(1, DFE_TAPS + 1):
                taps[pair, tap - 1] = await self.read_tap(pair, tap)
        exported = env.run.model.export_dfe()
        check(np.array_equal(taps, exported), "DFE taps read in export differ from the model's")
        settings = env.run.model.cfg.settings()
        align = regmap.align_of((await env.read("ALIGN")).data)
        depth = [skew + 1 - shift for skew, shift in zip(settings.skew, align)]
        window = env.run.model.window
        env.run.announce_word = source.announce(taps, depth, window + 1)
        self.results["DFE tap 1 (read)"] = taps[:, 0].tolist()
        switched = await wait_state(env, DATA, limit=env.run.announce_word + 100 - window)
        self.results["data from window"] = switched

        # Alignment in the design against the model's moves
        aligner = env.run.model.aligner
        moves = [(move.decided, move.pair, move.step) for move in aligner.decisions]
        returns = list(aligner.returns)
        self.results["alignment moves (window, pair, step, state)"] = [
            (*move, watch.states.get(move[0])) for move in moves]
        self.results["returns after a failed move (window, pair, state)"] = [
            (*back, watch.states.get(back[0])) for back in returns]
        self.results["ALIGN"] = align
        self.results["ALIGN_DONE from window"] = watch.done
        watch.final(aligner)
        self.results["training scored from window"] = watch.start(aligner)
        status = (await env.read("STATUS")).data
        check(status & regmap.STATUS_ALIGN_DONE, f"STATUS 0x{status:08X} without ALIGN_DONE")
        expected = [sum(step for _, moved, step in moves if moved == pair)
                    + sum(1 for _, back in returns if back == pair) for pair in PAIRS]
        check(align == expected, f"ALIGN reads {align}, the model's moves {moves} and returns "
              f"{returns} give {expected}")

        while env.run.model.window < switched + self.data_windows:
            await env.pins.cycles(3 * 50)

        gains = [(await env.read(f"GAIN_{pair}")).data for pair in PAIRS]
        mse = [(await env.read(f"MSE_{pair}")).data for pair in PAIRS]
        self.results["gain at the end"] = gains
        self.results["MSE at the end"] = mse
        summary = []
        for pair in PAIRS:
            training, trained = watch.shares(pair, TRAINING_MODE)
            data, decided = watch.shares(pair, DATA_MODE)
            check(trained >= self.data_windows and decided >= self.data_windows // 2,
                  f"pair {pair}: {trained} training and {decided} data decisions scored "
                  f"from window {watch.start(aligner)} on")
            others = max(share for offset, share in data.items() if offset)
            best = max(data, key=data.get)
            summary.append((round(training[0], 4), round(data[0], 4), best, round(data[best], 4)))
            if not two_sample.lane_follows(training, data):
                failures.append(
                    f"pair {pair} (ALIGN {align[pair]:+d}, gain {gains[pair]}, DFE tap 1 "
                    f"{taps[pair, 0]}, MSE {mse[pair]}) decides {training[0]:.3f} of {trained} "
                    f"training symbols right, at least {two_sample.MIN_CORRECT} expected, and "
                    f"{data[0]:.3f} of {decided} data symbols against {others:.3f} at best on a "
                    f"neighbouring symbol, at least {two_sample.LANE_MARGIN} times as many "
                    f"expected (the lane matches symbol offset {best:+d} best)")
        self.results["right in training, in data, best data offset, its share"] = summary
        failures += self.final_failures(source.ref_pair, align, taps, watch)
        check(not failures, f"with training scored from window {watch.start(aligner)}: "
              + "; ".join(failures))


class AlignRetry(AlignSlide):
    """The two-sample case with faster echo and NEXT steps. A pair whose move by -1
    fails trains under the retry level on its old alignment, so every pair but the
    reference pair must end on ALIGN -1 and decide the partner's symbols there."""

    # Two-sample seed, LOR_RETRY_SEED
    seed = int(os.environ.get("LOR_RETRY_SEED", "1"))
    steps = "fast"
    # A retry late in the DFE state keeps that state open for up to four follow periods
    limit = 35_000

    def final_failures(self, ref_pair, align, taps, watch):
        failures = []
        for pair in PAIRS:
            if pair == ref_pair:
                continue
            tail, count = watch.shares(pair, TRAINING_MODE, last=two_sample.TAIL_TRAINING)
            right = tail.get(0, 0.0)
            if align[pair] != -1:
                failures.append(f"pair {pair} ends on ALIGN {align[pair]:+d}, -1 expected")
            if taps[pair, 0] <= SLIDE_FLOOR:
                failures.append(f"pair {pair} exports DFE tap 1 at {taps[pair, 0]}, not above "
                                f"{SLIDE_FLOOR}")
            if count < two_sample.TAIL_TRAINING or right < two_sample.MIN_CORRECT:
                failures.append(f"pair {pair} decides {right:.4f} of its last {count} training "
                                f"symbols right, at least {two_sample.MIN_CORRECT} of "
                                f"{two_sample.TAIL_TRAINING} expected")
        return failures


class AlignRetryLong(AlignRetry):
    """The fast case with a DFE state of 60,000 windows. The cancellers then leave so
    little near-end residual that every lane, on -1 or on the reference pair, must
    decide every data symbol right from the end of the switch window on."""

    seed = int(os.environ.get("LOR_RETRY_SEED", "4"))
    steps = "long"
    limit = 75_000

    def final_failures(self, ref_pair, align, taps, watch):
        failures = super().final_failures(ref_pair, align, taps, watch)
        levels = watch.channel.partner.levels
        errors = []
        for pair in PAIRS:
            rows = [row for row in watch.rows[pair] if row[1] == DATA_MODE]
            wrong = int(sum(decision != levels[pair, symbol] for _, _, symbol, decision, _ in rows))
            errors.append((wrong, len(rows)))
            if wrong:
                failures.append(f"pair {pair} (ALIGN {align[pair]:+d}) decides {wrong} of "
                                f"{len(rows)} data symbols wrong, none expected")
        self.results["data symbol errors and decisions"] = errors
        return failures


@cocotb.test()
async def align_slide(dut):
    await run_uvm_test(AlignSlide)


@cocotb.test()
async def align_retry(dut):
    await run_uvm_test(AlignRetry)


@cocotb.test()
async def align_retry_long(dut):
    await run_uvm_test(AlignRetryLong)
