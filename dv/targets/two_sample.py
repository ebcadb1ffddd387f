#!/usr/bin/env python3
"""Pairs that see every partner symbol as two samples, closed loop on the bit-exact model.

Slave role, reduced size unless --size full. On every pair but the reference pair
r, ADC word w carries 12 x(w) / 64 + 22 x(w - 1) / 64 ADC LSB, with x the partner's
channel symbol in soft units, and pair r carries 12 x(w) / 64. The pairs on two
samples settle with the cursor on the larger one and move by -1 in the FFE or NEXT
state, and a pair whose move fails and returns may retry once, until the DFE state
ends. A run passes when every pair decides at least 99 % of its scored training
symbols right and its data decisions match its own partner symbol at least twice as
often as any other symbol up to two places away.

Training is scored once the alignment is final: from the first window after the
block of the last move or return of the run (any pair), or from ALIGN_DONE when that
comes first. ALIGN_DONE alone would come too late, since a pair waiting for its retry
holds it open into export.

--steps fast adds faster echo and NEXT steps to the case's registers, so a returned
pair trains under the retry level. A fast run also needs every pair but the
reference pair to end on ALIGN -1 with DFE tap 1 above the slide-back level and at
least 99 % of its last 800 training decisions right.

--steps long runs the fast steps with a DFE state of 60,000 windows, which gives
the cancellers time to take the near-end residual down to where a pair on -1 decides
every data symbol right. A long run also needs what a fast run needs and no data
symbol error on any lane (the reference pair's included) against the symbol that its
alignment puts there. --without-retry turns the model's retry off for comparison.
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
from lormodel import align as align_rules
from lormodel import config as regs
from lormodel.align import BLOCK_LAST
from lormodel.slots import FFE_MAIN

PAIRS = 4
TRAINING_MODE = 1
SWITCH_WINDOW = 24
DATA_WINDOWS = 1_200
MIN_CORRECT = 0.99
# In this short start-up the cancellers end far from converged, so a pair on either
# alignment decides only about a quarter to three quarters of the data symbols right.
# A data lane follows the partner when its own symbol matches at least twice as often
# as any symbol up to two places away.
LANE_MARGIN = 2.0
OFFSETS = range(-2, 3)
SEEDS = tuple(range(1, 9))
DFE_STATE = 5
FOLLOW_WINDOWS = 4095
# Windows after a move edge from which the MSE of a pair moved by -1 is reported
GRACES = (256, 512, 1024, 2048)
# Training decisions scored at the end of the training phases
TAIL_TRAINING = 800
# Symbol index of the decision that the lanes read in a window
INDEX_LAG = 9
# Training level less an eighth, stated DFE tap 1 under which a pair at -1 returns
SLIDE_FLOOR = 2048 - (2048 >> 3)

# The bench's register writes put the AGC state in this window, one later with the
# two writes of FAST_STEPS (LONG_STEPS only changes the value of a write)
BENCH_AGC = {"reset": 10, "fast": 11, "long": 11}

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
# Faster echo and NEXT steps, under which a returned pair reaches the retry level
FAST_STEPS = {
    "GROUP_EC_HEAD": 0x0200_0707,
    "GROUP_NEXT": 0x0400_0909,
}
# The fast steps with time for the cancellers to converge before data mode
LONG_STEPS = {**FAST_STEPS, "DURATION_DFE": 60_000}
STEPS = {"reset": {}, "fast": FAST_STEPS, "long": LONG_STEPS}
# Register sets whose pairs other than the reference pair must end on -1
RETRY_STEPS = ("fast", "long")
ADDRESSES = {**{name: getattr(regs, name)
                for name in {**FULL_REGISTERS, **FAST_STEPS} if hasattr(regs, name)},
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


def stimulus(seed, reduced=True, near_scale=1.0, steps="reset"):
    """Channel, reference pair and register writes by name, SKEW included, with the
    register set `steps` of STEPS over the case's own."""
    ref_pair, skew, echo, crosstalk = draw(seed, near_scale)
    channel = TwoSampleChannel(seed, ref_pair, skew, echo, crosstalk, reduced)
    writes = {**(REGISTERS if reduced else FULL_REGISTERS), **STEPS[steps],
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


def event_windows(aligner):
    """Decision windows of every move and return of the model's aligner so far."""
    return [move.decided for move in aligner.decisions] + [T for T, _ in aligner.returns]


def scoring_start(done, decided):
    """First window whose training decisions are scored: the first window after the
    block of the last of the windows `decided` (moves and returns), or `done`, the first
    window of ALIGN_DONE, when that is earlier. None when there is neither."""
    starts = [window for window in (done,) if window is not None]
    if decided:
        starts.append(max(decided) + BLOCK_LAST + 1)
    return min(starts, default=None)


def retry_held(align, tap_one, tail):
    """A pair of the fast case ends on ALIGN -1 with DFE tap 1 above the slide-back
    level and its last training decisions right."""
    return align == -1 and tap_one > SLIDE_FLOOR and tail >= MIN_CORRECT


def error_free(rate, offset, align):
    """A lane of the long case decides every scored data symbol right, on the symbol
    that its alignment puts there. closedloop.symbol_errors() counts its offset from
    alignment 0, so a pair on -1 is right at +1."""
    return offset is not None and offset + align == 0 and rate == 0.0


def lane_follows(training, data):
    """Training decisions right once the alignment is final, and data decisions that
    match the lane's own symbol clearly better than any neighbour."""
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


def run_seed(seed, agc=None, writes=(), reduced=True, near_scale=1.0, steps="reset"):
    channel, ref_pair, named = stimulus(seed, reduced, near_scale, steps)
    agc = BENCH_AGC[steps] if agc is None else agc
    cfg = loop.Config()
    for name, value in named.items():
        cfg.write(ADDRESSES.get(name, regs.SKEW), value)
    for addr, value in writes:
        cfg.write(addr, value)
    limit = sum(named[f"DURATION_{phase}"] for phase in ("AGC", "ECHO", "FFE", "NEXT", "DFE"))
    model = loop.make_model("fixed", cfg, reduced=reduced)
    # The DFE state may wait for up to four follow periods of retries
    runner = loop.LinkRun(model, "fixed", channel,
                          agc + limit + 2_000 + 4 * (FOLLOW_WINDOWS + 3) + DATA_WINDOWS)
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
    start = scoring_start(done[0] if done else None, event_windows(aligner))
    result = {"seed": seed, "ref": ref_pair, "skew": named["SKEW"], "align": align,
              "steps": steps,
              "moves": [(m.decided, m.pair, m.step, int(link.states[m.decided]))
                        for m in aligner.decisions],
              "returns": [(T, pair, "stall" if (T, pair) in stalls else "slide-back",
                           minus[pair].get(T), int(link.states[T]))
                          for T, pair in aligner.returns],
              "done": done[0] if done else None, "data": link.entered.get(loop.DATA),
              "scored": start, "dfe_mse": dfe_mse[0], "seconds": time.time() - began,
              "pairs": [], "after_grace": after_grace(aligner.decisions, minus)}
    first = (start if start is not None else link.windows) - INDEX_LAG
    data_index = []
    for pair in range(PAIRS):
        data = np.flatnonzero(link.mode[pair] == loop.DATA_MODE)
        data_index.append(data[data >= data[0] + SWITCH_WINDOW] if data.size else data)
    counted = max(min(data.size for data in data_index), 1)
    rates, offsets = loop.symbol_errors(link, channel, counted, skip=SWITCH_WINDOW)
    for pair in range(PAIRS):
        index = np.flatnonzero(link.mode[pair] == TRAINING_MODE)
        training = index[index >= first]
        tail = index[-TAIL_TRAINING:]
        data = data_index[pair]
        training_shares = scored(channel, pair, link.decision[pair], training, align[pair])
        data_shares = scored(channel, pair, link.decision[pair], data, align[pair])
        tail_share = scored(channel, pair, link.decision[pair], tail, align[pair])[0]
        row = {
            "training": (training_shares, training.size),
            "tail": tail_share,
            "data": (data_shares, data.size),
            "symbol_errors": (float(rates[pair]), offsets[pair], counted,
                              round(float(rates[pair]) * counted)),
            "gain": cfg.read(regs.GAIN_BASE + 4 * pair),
            "tap1": int(taps[pair][0]),
            "mse": cfg.read(regs.MSE_BASE + 4 * pair),
            "held": bool(done and data.size >= DATA_WINDOWS // 2
                         and lane_follows(training_shares, data_shares)),
        }
        if steps in RETRY_STEPS and pair != ref_pair:
            row["held"] = row["held"] and retry_held(align[pair], row["tap1"], tail_share)
        if steps == "long":
            row["held"] = row["held"] and error_free(rates[pair], offsets[pair], align[pair])
        result["pairs"].append(row)
    result["pass"] = all(row["held"] for row in result["pairs"])
    return result


def describe(result):
    skew = [result["skew"] >> (4 * p) & 15 for p in range(PAIRS)]
    lines = [f"seed {result['seed']}: reference pair {result['ref']}, SKEW {skew}, "
             f"ALIGN_DONE from window {result['done']}, training scored from window "
             f"{result['scored']}, data from window {result['data']}, "
             f"{result['seconds']:.0f} s  {'PASS' if result['pass'] else 'FAIL'}"]
    for pair, row in enumerate(result["pairs"]):
        moves = ", ".join(f"{step:+d} in {window} ({loop.STATE_NAMES[state]})"
                          for window, moved, step, state in result["moves"]
                          if moved == pair) or "none"
        parts = []
        for name in ("training", "data"):
            shares, count = row[name]
            best = max(shares, key=shares.get)
            text = f"{name} {shares[0]:.4f} of {count}"
            if best:
                text += f" (best {shares[best]:.2f} at {best:+d})"
            parts.append(text)
        rate, offset, counted, errors = row["symbol_errors"]
        parts.append(f"data symbol error rate {rate:.4f} ({errors} of {counted})"
                     + (f" at offset {offset + result['align'][pair]:+d} from the alignment"
                        if offset is not None else ""))
        returns = ", ".join(f"{kind} in {window} ({loop.STATE_NAMES[state]}) at MSE {mse}"
                            for window, returned, kind, mse, state in result["returns"]
                            if returned == pair)
        if returns:
            moves += f"; return {returns}"
        dfe_mse = result["dfe_mse"][pair] if result["dfe_mse"] else None
        ending = ("reference" if pair == result["ref"]
                  else "on -1" if result["align"][pair] == -1 else "not on -1")
        lines.append(f"  pair {pair}: moves {moves}; ALIGN {result['align'][pair]:+d} "
                     f"({ending}); {'; '.join(parts)}; last {TAIL_TRAINING} training "
                     f"{row['tail']:.4f}; gain {row['gain']}, DFE tap 1 {row['tap1']}, "
                     f"MSE {row['mse']}, at the end of DFE {dfe_mse}"
                     f"{'' if row['held'] else '  FAIL'}")
    for decided, pair, peaks in result["after_grace"]:
        text = ", ".join(f"{peak} from {grace}" for grace, peak in zip(GRACES, peaks))
        lines.append(f"  pair {pair} moved by -1 in {decided}: largest MSE {text}")
    return "\n".join(lines)


def set_retry(enabled):
    """Turns the model's retry of a returned pair on or off in this process."""
    align_rules.RETRY_RULE = enabled


def main():
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--seeds", default=",".join(map(str, SEEDS)),
                        help="comma-separated stimulus seeds")
    parser.add_argument("--agc", type=int, default=None,
                        help="window in which the AGC state begins, by default that of the "
                        "bench for --steps")
    parser.add_argument("--writes", default="",
                        help="register writes ADDR=VALUE,... after the case's own")
    parser.add_argument("--size", choices=("reduced", "full"), default="reduced")
    parser.add_argument("--near-scale", type=float, default=1.0,
                        help="factor on the echo and NEXT responses")
    parser.add_argument("--steps", choices=tuple(STEPS), default="reset",
                        help="echo and NEXT steps: the case's own, FAST_STEPS, or LONG_STEPS "
                        "(FAST_STEPS with a long DFE state)")
    parser.add_argument("--without-retry", action="store_true",
                        help="runs the model with lormodel.align.RETRY_RULE off, for "
                        "comparison")
    parser.add_argument("--jobs", type=int, default=4)
    args = parser.parse_args()

    seeds = [int(seed) for seed in args.seeds.split(",")]
    writes = loop.parse_writes(args.writes)
    failed = 0
    with ProcessPoolExecutor(max_workers=args.jobs, initializer=set_retry,
                             initargs=(not args.without_retry,)) as pool:
        futures = [pool.submit(run_seed, seed, args.agc, writes, args.size == "reduced",
                               args.near_scale, args.steps) for seed in seeds]
        minus = moved = 0
        for future in futures:
            result = future.result()
            failed += not result["pass"]
            others = [pair for pair in range(PAIRS) if pair != result["ref"]]
            moved += len(others)
            minus += sum(result["align"][pair] == -1 for pair in others)
            print(describe(result), flush=True)
    print(f"{minus} of {moved} pairs other than the reference pair end on ALIGN -1")
    print(f"{len(seeds) - failed} of {len(seeds)} seeds pass")
    print("PASS" if not failed else "FAIL")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
