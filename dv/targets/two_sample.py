#!/usr/bin/env python3
"""Pairs that see every partner symbol as two samples, closed loop on the bit-exact model.

Slave role, reduced size unless --size full. On every pair but the reference pair
r, ADC word w carries 12 x(w) / 64 + 22 x(w - 1) / 64 ADC LSB, with x the partner's
channel symbol in soft units, and pair r carries 12 x(w) / 64. The pairs on two
samples settle with the cursor on the larger one and move by -1 in the FFE or NEXT
state. A run passes when every pair decides at least 99 % of its training symbols
right from ALIGN_DONE on and its data decisions match its own partner symbol at
least twice as often as any other symbol up to two places away.
"""

import argparse
import math
import sys
import time
from concurrent.futures import ProcessPoolExecutor

import numpy as np

import closedloop as loop
from lorchan import Channel
from lorchan.partner import BLOCK
from lormodel import config as regs
from lormodel.slots import FFE_MAIN

PAIRS = 4
TRAINING_MODE = 1
SWITCH_WINDOW = 24
DATA_WINDOWS = 1_200
MIN_CORRECT = 0.99
# In this short start-up the cancellers end far from converged, so even a pair that
# holds its alignment decides only about 30 to 50 % of the data symbols right. A data lane
# follows the partner when its own symbol matches at least twice as often as any
# symbol up to two places away.
LANE_MARGIN = 2.0
OFFSETS = range(-2, 3)
SEEDS = tuple(range(1, 9))
DFE_STATE = 5
FOLLOW_WINDOWS = 4095
# Windows after a move edge from which the MSE of a pair moved by -1 is reported
GRACES = (256, 512, 1024, 2048)
# Training decisions scored at the end of the training phases
TAIL_TRAINING = 800

# The bench's register writes put the AGC state in this window
BENCH_AGC = 10

# ADC LSB per soft unit in 64ths: the sample of the current symbol, then the one of
# the previous symbol
CURSOR = 12
POSTCURSOR = 22
SCALE = 64

# Symbols from the partner's launch to the cursor of a pair at SKEW depth 0
ARRIVAL = 16
SKEW_DEPTHS = 13
ADC_MIN = -1024
ADC_MAX = 1023

# Short echo and NEXT, in ADC LSB per transmit LSB from tap 4 on, under 60 LSB a tap
# in training. The echo state leaves about half of the echo, and the error that
# remains at the moves is what lets a pair slide back.
NEAR_ONSET = 4
ECHO_ENVELOPE = (0.07, 0.21, 0.14, 0.084, 0.049, 0.028, 0.014, 0.007)
NEXT_ENVELOPE = (0.014, 0.042, 0.028, 0.014)
NEAR_TAPS = NEAR_ONSET + len(ECHO_ENVELOPE)

REGISTERS = {
    "DURATION_AGC": 300,
    "DURATION_ECHO": 4000,
    "DURATION_FFE": 3000,
    "DURATION_NEXT": 1500,
    "DURATION_DFE": 6000,
    "MSE_CTRL": 6,
    "GROUP_FFE": 0x0300_0805,
    "TED_HOLD": 0x0000_000F,
    "TED_GEAR": 0,
    "TED_FREQ": 0,
    "ALIGN_CTRL": 0x0114_0651,
    "MSE_THRESH_DATA": 0,
}
# At full size the echo state is shorter, and the tail bank is frozen because the
# echo fits the head taps
FULL_REGISTERS = {
    **REGISTERS,
    "DURATION_ECHO": 1200,
    "DURATION_FFE": 2500,
    "DURATION_NEXT": 1000,
    "DURATION_DFE": 800,
    "GROUP_EC_TAIL": 0x8200_0B09,
}
ADDRESSES = {**{name: getattr(regs, name) for name in FULL_REGISTERS if hasattr(regs, name)},
             "MSE_THRESH_DATA": regs.MSE_THRESH_BASE + 16}


class TwoSampleChannel(Channel):
    """Channel of the case: fixed words whatever the PGA and phase codes.

    Our transmitter and the link partner are those of lorchan. Pair p's cursor
    symbol in word w is w - ARRIVAL + skew[p], so the channel's deskew is `skew`.
    """

    def __init__(self, seed, ref_pair, skew, echo, crosstalk, reduced=True):
        super().__init__(length_m=1, seed=seed, reduced=reduced, noise_db=None)
        self.ref_pair = ref_pair
        self.skew = list(skew)
        # Word w carries x(w - lag) as its first sample
        self.lag = np.array([ARRIVAL - depth - (pair != ref_pair)
                             for pair, depth in enumerate(skew)], dtype=np.int64)
        near = np.zeros((PAIRS, PAIRS, NEAR_TAPS))
        for victim in range(PAIRS):
            for aggressor in range(PAIRS):
                if victim == aggressor:
                    near[victim, victim, NEAR_ONSET:] = echo[victim]
                else:
                    taps = crosstalk[victim, aggressor]
                    near[victim, aggressor, NEAR_ONSET:NEAR_ONSET + len(taps)] = taps
        self.near = near
        self._short_flat = near[:, :, ::-1].reshape(PAIRS, -1).copy()
        self._dither = {}

    def _dither_block(self, index):
        if index not in self._dither:
            rng = np.random.default_rng([self.seed, 0x2D, index])
            self._dither = {index: rng.integers(-1, 2, (PAIRS, BLOCK))}
        return self._dither[index]

    def _partner_symbol(self, word, theta):
        return int(word)

    def cursor_symbol(self, word, pair):
        return int(word) - ARRIVAL + self.skew[pair]

    def analog(self, start, count, phase_code):
        raise NotImplementedError("the two-sample channel gives ADC words only")

    def echo(self, word):
        raise NotImplementedError("the two-sample channel has no cable plant")

    def adc(self, T, pga_codes, phase_code):
        if T != self.next_word:
            raise ValueError(f"ADC words must be drawn in order, expected word {self.next_word}")
        if T > self.tx_count:
            raise ValueError("our transmit words up to this ADC word were never drawn")
        self._grow(T + 1)
        self.theta[T] = self._advance_phase(phase_code)

        history = self._tx[:, self._pad + T - NEAR_TAPS + 1:self._pad + T + 1]
        near = self._short_flat @ history.ravel()

        newest = T - int(self.lag.min())
        self.partner.launch(newest)
        sent = self.partner.sent
        block, offset = divmod(T, BLOCK)
        dither = self._dither_block(block)[:, offset]
        words = []
        for pair in range(PAIRS):
            symbol = T - int(self.lag[pair])
            far = CURSOR * float(sent[pair, symbol]) if symbol >= 0 else 0.0
            if pair != self.ref_pair and symbol >= 1:
                far += POSTCURSOR * float(sent[pair, symbol - 1])
            value = math.floor(far / SCALE + float(near[pair]) + float(dither[pair]) + 0.5)
            words.append(min(max(value, ADC_MIN), ADC_MAX))
        self.next_word = T + 1
        return words


def draw(seed, near_scale=1.0):
    """Reference pair, SKEW depths, echo and NEXT of one seed, the echo and NEXT scaled
    by `near_scale`."""
    rng = np.random.default_rng([seed, 0x25])
    ref_pair = int(rng.integers(PAIRS))
    skew = rng.integers(0, SKEW_DEPTHS, PAIRS)
    skew = [int(depth) for depth in skew - skew.min()]

    def taps(envelope):
        signs = rng.choice([-1.0, 1.0], len(envelope))
        return near_scale * signs * rng.uniform(0.5, 1.0, len(envelope)) * np.asarray(envelope)

    echo = np.array([taps(ECHO_ENVELOPE) for _ in range(PAIRS)])
    crosstalk = {(victim, aggressor): taps(NEXT_ENVELOPE)
                 for victim in range(PAIRS) for aggressor in range(PAIRS) if victim != aggressor}
    return ref_pair, skew, echo, crosstalk


def stimulus(seed, reduced=True, near_scale=1.0):
    """Channel, reference pair and register writes by name, SKEW included."""
    ref_pair, skew, echo, crosstalk = draw(seed, near_scale)
    channel = TwoSampleChannel(seed, ref_pair, skew, echo, crosstalk, reduced)
    writes = {**(REGISTERS if reduced else FULL_REGISTERS),
              "SKEW": sum(depth << (4 * p) for p, depth in enumerate(skew))}
    return channel, ref_pair, writes


def scored(channel, pair, decisions, index, align):
    """Share of the decisions of `index` that match the partner symbol at each offset
    from the one that the alignment puts there."""
    if index.size == 0:
        return {offset: 0.0 for offset in OFFSETS}
    symbols = np.array([channel.cursor_symbol(n - FFE_MAIN, pair) for n in index]) - align
    levels = channel.partner.levels[pair]
    return {offset: float(np.mean(decisions[index] == levels[symbols + offset]))
            for offset in OFFSETS}


def lane_follows(training, data):
    """Training decisions right from ALIGN_DONE on, and data decisions that match the
    lane's own symbol clearly better than any neighbour."""
    others = max(share for offset, share in data.items() if offset)
    return training[0] >= MIN_CORRECT and data[0] >= LANE_MARGIN * others


def after_grace(decisions, minus):
    """Largest MSE of every move by -1 from GRACES[i] windows after its edge on, while
    the pair reads ALIGN -1 within the follow period."""
    peaks = []
    for move in decisions:
        if move.step >= 0:
            continue
        edge = move.decided + 3
        trace = minus[move.pair]
        peaks.append((move.decided, move.pair,
                      [max((value for T, value in trace.items()
                            if edge + grace <= T < edge + FOLLOW_WINDOWS), default=None)
                       for grace in GRACES]))
    return peaks


def run_seed(seed, agc=BENCH_AGC, writes=(), reduced=True, near_scale=1.0):
    channel, ref_pair, named = stimulus(seed, reduced, near_scale)
    cfg = loop.Config()
    for name, value in named.items():
        cfg.write(ADDRESSES.get(name, regs.SKEW), value)
    for addr, value in writes:
        cfg.write(addr, value)
    limit = sum(named[f"DURATION_{phase}"] for phase in ("AGC", "ECHO", "FFE", "NEXT", "DFE"))
    model = loop.make_model("fixed", cfg, reduced=reduced)
    runner = loop.LinkRun(model, "fixed", channel, agc + limit + 2_000 + DATA_WINDOWS)
    done = []
    dfe_mse = [None]
    # MSE held in every window in which a pair reads ALIGN -1 before ALIGN_DONE
    minus = {pair: {} for pair in range(PAIRS)}

    def hook(T, run):
        # START held in window agc - 1 puts the AGC state in window agc
        if T == agc - 1:
            cfg.write(regs.CTRL, cfg.read(regs.CTRL) | 1 | ref_pair << 4)
        if not done and model.aligner.done:
            done.append(T)
        # The hook runs ahead of window T, so the status is the one held in T - 1
        status = model.status
        if T and status["state"] == DFE_STATE:
            dfe_mse[0] = list(status["mse"])
        if T and not status["align_done"]:
            for pair, align in enumerate(status["align"]):
                if align < 0:
                    minus[pair][T - 1] = status["mse"][pair]

    began = time.time()
    runner.run(data_windows=DATA_WINDOWS, hook=hook)
    link = runner.trimmed()
    align = list(model.aligner.align)
    taps = model.export_dfe()
    aligner = model.aligner
    stalls = set(getattr(aligner, "stalls", ()))
    result = {"seed": seed, "ref": ref_pair, "skew": named["SKEW"], "align": align,
              "moves": [(m.decided, m.pair, m.step) for m in aligner.decisions],
              "returns": [(T, pair, "stall" if (T, pair) in stalls else "slide-back",
                           minus[pair].get(T)) for T, pair in aligner.returns],
              "done": done[0] if done else None, "data": link.entered.get(loop.DATA),
              "dfe_mse": dfe_mse[0], "seconds": time.time() - began, "pairs": [],
              "after_grace": after_grace(aligner.decisions, minus)}
    for pair in range(PAIRS):
        first = (done[0] if done else link.windows) - 9
        index = np.flatnonzero(link.mode[pair] == TRAINING_MODE)
        training = index[index >= first]
        tail = index[-TAIL_TRAINING:]
        data = np.flatnonzero(link.mode[pair] == loop.DATA_MODE)
        data = data[data >= data[0] + SWITCH_WINDOW] if data.size else data
        training_shares = scored(channel, pair, link.decision[pair], training, align[pair])
        data_shares = scored(channel, pair, link.decision[pair], data, align[pair])
        result["pairs"].append({
            "training": (training_shares, training.size),
            "tail": scored(channel, pair, link.decision[pair], tail, align[pair])[0],
            "data": (data_shares, data.size),
            "gain": cfg.read(regs.GAIN_BASE + 4 * pair),
            "tap1": int(taps[pair][0]),
            "mse": cfg.read(regs.MSE_BASE + 4 * pair),
            "held": bool(done and data.size >= DATA_WINDOWS // 2
                         and lane_follows(training_shares, data_shares)),
        })
    result["pass"] = all(row["held"] for row in result["pairs"])
    return result


def describe(result):
    skew = [result["skew"] >> (4 * p) & 15 for p in range(PAIRS)]
    lines = [f"seed {result['seed']}: reference pair {result['ref']}, SKEW {skew}, "
             f"ALIGN_DONE from window {result['done']}, data from window {result['data']}, "
             f"{result['seconds']:.0f} s  {'PASS' if result['pass'] else 'FAIL'}"]
    for pair, row in enumerate(result["pairs"]):
        moves = ", ".join(f"{step:+d} in {window}" for window, moved, step in result["moves"]
                          if moved == pair) or "none"
        parts = []
        for name in ("training", "data"):
            shares, count = row[name]
            best = max(shares, key=shares.get)
            text = f"{name} {shares[0]:.4f} of {count}"
            if best:
                text += f" (best {shares[best]:.2f} at {best:+d})"
            parts.append(text)
        returns = ", ".join(f"{kind} in {window} at MSE {mse}"
                            for window, returned, kind, mse in result["returns"]
                            if returned == pair)
        if returns:
            moves += f"; return {returns}"
        dfe_mse = result["dfe_mse"][pair] if result["dfe_mse"] else None
        lines.append(f"  pair {pair}: moves {moves}; ALIGN {result['align'][pair]:+d}; "
                     f"{'; '.join(parts)}; last {TAIL_TRAINING} training {row['tail']:.4f}; "
                     f"gain {row['gain']}, DFE tap 1 {row['tap1']}, MSE {row['mse']}, "
                     f"at the end of DFE {dfe_mse}{'' if row['held'] else '  FAIL'}")
    for decided, pair, peaks in result["after_grace"]:
        text = ", ".join(f"{peak} from {grace}" for grace, peak in zip(GRACES, peaks))
        lines.append(f"  pair {pair} moved by -1 in {decided}: largest MSE {text}")
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--seeds", default=",".join(map(str, SEEDS)),
                        help="comma-separated stimulus seeds")
    parser.add_argument("--agc", type=int, default=BENCH_AGC,
                        help="window in which the AGC state begins")
    parser.add_argument("--writes", default="",
                        help="register writes ADDR=VALUE,... after the case's own")
    parser.add_argument("--size", choices=("reduced", "full"), default="reduced")
    parser.add_argument("--near-scale", type=float, default=1.0,
                        help="factor on the echo and NEXT responses")
    parser.add_argument("--jobs", type=int, default=4)
    args = parser.parse_args()

    seeds = [int(seed) for seed in args.seeds.split(",")]
    writes = loop.parse_writes(args.writes)
    failed = 0
    with ProcessPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_seed, seed, args.agc, writes, args.size == "reduced",
                               args.near_scale) for seed in seeds]
        for future in futures:
            result = future.result()
            failed += not result["pass"]
            print(describe(result), flush=True)
    print(f"{len(seeds) - failed} of {len(seeds)} seeds have every pair follow the partner")
    print("PASS" if not failed else "FAIL")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
