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
SLIDE_FLOOR = 2048 - (2048 >> 3)


class TwoSampleSource(ChannelSource):
    """The channel of dv/targets/two_sample.py behind the AFE driver."""

    def __init__(self, seed):
        self.channel, self.ref_pair, self.writes = two_sample.stimulus(seed)
        self.name = f"two-sample channel seed {seed}"


class LaneWatch:
    """Every lane's decision at the PCS outputs from ALIGN_DONE on, with the partner
    symbol that the lane must carry.

    The scoreboard has compared the outputs with the model before the hook runs, so
    the model's streams of the index behind a lane describe the design too.
    """

    def __init__(self, env):
        self.rows = {pair: [] for pair in PAIRS}
        self.done = None
        self.states = {}
        self.channel = env.run.source.channel
        env.scoreboard.window_hooks.append(self.hook)

    def hook(self, run, window, out):
        model = run.model
        self.states[window] = out.seq_state
        if self.done is None and model.cfg.read(regmap.addr_of("STATUS")) & regmap.STATUS_ALIGN_DONE:
            self.done = window
        if self.done is None or not out.rx_valid:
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
            decision = -out.rx_dec[lane] if settings.polarity[lane] else out.rx_dec[lane]
            check(decision == int(model.dec[index][pair]),
                  f"window {window}: lane {lane} carries {decision}, the model decided "
                  f"{int(model.dec[index][pair])} for index {index} of pair {pair}")
            symbol = channel.cursor_symbol(index - FFE_MAIN_TAP, pair) - align[pair]
            self.rows[pair].append((window, mode, symbol, decision))

    def shares(self, pair, mode):
        """Share of the lane's decisions in `mode` that match the partner symbol at
        each offset from the one it must carry, and the count."""
        rows = [row for row in self.rows[pair] if row[1] == mode]
        if not rows:
            return {}, 0
        symbols = np.array([row[2] for row in rows])
        decisions = np.array([row[3] for row in rows])
        levels = self.channel.partner.levels[pair]
        return ({offset: float(np.mean(decisions == levels[symbols + offset]))
                 for offset in two_sample.OFFSETS}, len(rows))


class AlignSlide(LorTest):
    """Every pair but the reference pair takes its larger sample as the cursor, moves
    by -1 in the FFE state and must decide the partner's symbols from ALIGN_DONE on."""

    # Two-sample seed, LOR_SLIDE_SEED. Without the return pairs 2 and 3 slide back on
    # seed 4, pairs 1 and 2 on seed 8 and pair 0 on seed 26, and pair 1 of seed 18 stalls
    # at -1 with an MSE above 100,000.
    seed = int(os.environ.get("LOR_SLIDE_SEED", "4"))
    data_windows = 1200
    limit = 20_000

    def configure(self, env):
        env.make_source = lambda run: TwoSampleSource(self.seed)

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
        check(agc == two_sample.BENCH_AGC, f"AGC state from window {agc}, the model runs of "
              f"two_sample.py start it in window {two_sample.BENCH_AGC}")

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
        moves = [(move.decided, move.pair, move.step)
                 for move in env.run.model.aligner.decisions]
        returns = list(env.run.model.aligner.returns)
        self.results["alignment moves (window, pair, step)"] = moves
        self.results["returns after a failed move (window, pair)"] = returns
        self.results["ALIGN"] = align
        self.results["ALIGN_DONE from window"] = watch.done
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
                  f"from ALIGN_DONE on")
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
        check(not failures, "from ALIGN_DONE on: " + "; ".join(failures))


@cocotb.test()
async def align_slide(dut):
    await run_uvm_test(AlignSlide)
