#!/usr/bin/env python3
"""Moves by -1 on the reduced 1 m channel: the top-level alignment stimuli run
closed-loop on the bit-exact model, with a verdict per run.

  short   the AlignShort stimulus of dv/tests/top_align.py (pairs 1 and 2 move by -1)
  skew    the pair_skew_link stimulus of dv/tests/top_link.py, started later by OFFSET
          windows (AGC from window 7 + OFFSET, as in the bench with OFFSET 0)
  fixed   the AlignShort start-up with one pair DELAY of a symbol behind the others

A run passes when every pair decides at least 99 % of the partner's symbols right
over the last 800 data-mode indices, scored as the bench scores them (the symbol
whose largest sample falls in word n - M, less the pair's alignment).
"""

import argparse
import sys
import time
from concurrent.futures import ProcessPoolExecutor

import numpy as np

import closedloop as loop
from lorchan import Channel, cable
from lormodel import align as align_rule
from lormodel import config as regs
from lormodel.slots import FFE_MAIN

PAIRS = 4
SWITCH_WINDOW = 24
DATA_WINDOWS = 1_200
SCORED = 800
MIN_CORRECT = 0.99
# The bench writes CTRL.START so that the AGC state begins in this window
BENCH_AGC = 7

# dv/tests/top_align.py, SHORT_STARTUP and AlignShort
SHORT_STARTUP = {"DURATION_AGC": 1536, "DURATION_ECHO": 2000, "DURATION_FFE": 6000,
                 "DURATION_NEXT": 2000, "DURATION_DFE": 2000,
                 "GROUP_EC_HEAD": 0x0200_0305, "GROUP_EC_TAIL": 0x0200_0507,
                 "GROUP_NEXT": 0x0400_0507, "GROUP_FFE": 0x0300_0907,
                 "LOOP_START": 0x000F_0303, "TED_FREQ": 0, "TED_GEAR": 0, "TED_HOLD": 0}
SHORT_DELAY = (1.54, 12.91, 0.91, 1.54)
SHORT_LIMIT = 16_000
SHORT_OFFSET = 0

# dv/tests/top_link.py, WORKING_STARTUP and PairSkewLink
WORKING_STARTUP = {"DURATION_AGC": 2048, "DURATION_ECHO": 20000, "DURATION_FFE": 20000,
                   "DURATION_NEXT": 10000, "DURATION_DFE": 20000, "TED_FREQ": 0,
                   "TED_GEAR": 0}
SKEW_ALIGN_CTRL = 0x01140181
SKEW_DELAY = (0.0, 2.5, 0.5, 1.5)
SKEW_LIMIT = 80_000

SKEW_OFFSETS = (0, 7, 15, 34, 50, 72, 94)
FIXED_DELAYS = (0.37, 0.41, 0.45, 0.5, 0.54, 0.58, 0.62)


def align_ctrl(minus, dwell=4, plus=20, level=0, settle=0, enable=1):
    return enable | dwell << 4 | minus << 8 | level << 12 | plus << 16 | settle << 24


def pulse_samples(channel, pair, theta, word=0):
    """As dv/tests/top_link.py: far-end pulse of one pair at phase `theta`."""
    position = np.array([channel._partner_position(word, theta, pair)])
    whole, rows = channel._far_rows(position, pair)
    peak = int(np.argmax(np.abs(rows[0])))
    return rows[0], peak, int(whole[0]) + cable.LEAD_SYMBOLS - peak


def training_phase_depths(channel, ref_pair):
    """As dv/tests/top_link.py: SKEW depths at the phase the reference pair trains on."""
    def precursor(theta):
        row, peak, _ = pulse_samples(channel, ref_pair, theta)
        return abs(row[peak - 1] / row[peak])

    theta = min((0.0, 0.5), key=precursor)
    first = [pulse_samples(channel, pair, theta)[2] for pair in range(PAIRS)]
    return [symbol - min(first) for symbol in first]


# MINUS of the short and fixed cases (AlignShort writes 7)
SHORT_MINUS = 7


def stimulus(case, value, minus=SHORT_MINUS):
    """Channel, register writes by name, depths rule, AGC window and window limit."""
    if case == "short":
        channel = Channel(length_m=1, seed=1, reduced=True, pair_delay=SHORT_DELAY)
        writes = {**SHORT_STARTUP, "ALIGN_CTRL": align_ctrl(minus=minus)}
        return channel, writes, channel.deskew(), BENCH_AGC + int(value), SHORT_LIMIT
    if case == "fixed":
        first = SHORT_DELAY[0]
        channel = Channel(length_m=1, seed=1, reduced=True,
                          pair_delay=(first, first + value, first, first))
        writes = {**SHORT_STARTUP, "ALIGN_CTRL": align_ctrl(minus=minus)}
        return channel, writes, channel.deskew(), BENCH_AGC, SHORT_LIMIT
    channel = Channel(length_m=1, seed=1, reduced=True, pair_delay=SKEW_DELAY)
    writes = {**WORKING_STARTUP, "ALIGN_CTRL": SKEW_ALIGN_CTRL}
    return (channel, writes, training_phase_depths(channel, 0), BENCH_AGC + int(value),
            SKEW_LIMIT + int(value))


def run_case(case, value, rule, minus=SHORT_MINUS, kind="fixed", returns=True):
    align_rule.FOLLOW_GAIN = rule
    align_rule.RETURN_RULE = returns
    channel, writes, depths, agc, limit = stimulus(case, value, minus)
    cfg = loop.Config()
    for name, data in writes.items():
        cfg.write(getattr(regs, name), data)
    cfg.write(regs.SKEW, sum(depth << (4 * p) for p, depth in enumerate(depths)))
    model = loop.make_model(kind, cfg, reduced=True)
    runner = loop.LinkRun(model, kind, channel, limit + DATA_WINDOWS + 100)

    def start(T, run):
        # START held in window agc - 1 puts the AGC state in window agc
        if T == agc - 1:
            cfg.write(regs.CTRL, cfg.read(regs.CTRL) | 1)

    began = time.time()
    link = runner.run(data_windows=DATA_WINDOWS, hook=start)
    link = runner.trimmed()
    moves = [(m.decided, m.pair, m.step) for m in model.aligner.decisions]
    align = list(model.aligner.align)
    result = {"case": case, "value": value, "rule": rule, "kind": kind, "moves": moves, "align": align,
              "returns": list(model.aligner.returns),
              "depths": depths, "seconds": time.time() - began,
              "data": link.entered.get(loop.DATA)}
    shares, best = [], []
    for pair in range(PAIRS):
        index = np.flatnonzero(link.mode[pair] == loop.DATA_MODE)
        if index.size == 0:
            shares.append(0.0)
            best.append((0.0, 0))
            continue
        index = index[index >= index[0] + SWITCH_WINDOW][-SCORED:]
        symbols = [channel.cursor_symbol(n - FFE_MAIN, pair) - align[pair] for n in index]
        right = link.decision[pair, index] == channel.partner.levels[pair, symbols]
        shares.append(float(np.mean(right)) if index.size >= SCORED else 0.0)
        # Best share over nearby symbols, which tells a lane one symbol off from a lost pair
        best.append(max((float(np.mean(link.decision[pair, index]
                                        == channel.partner.levels[pair, np.add(symbols, k)])), k)
                        for k in range(-2, 3)))
    result["shares"] = shares
    result["best"] = best
    result["pass"] = all(share >= MIN_CORRECT for share in shares)
    return result


def describe(result):
    case, value = result["case"], result["value"]
    name = {"short": f"AlignShort start +{value}", "skew": f"pair_skew_link start +{value}",
            "fixed": f"fixed phase, pair 1 {value} behind"}[case]
    moves = ", ".join(f"pair {p} by {s:+d} in {w}" for w, p, s in result["moves"]) or "none"
    if result["returns"]:
        moves += "; " + ", ".join(f"pair {p} returns in {w}" for w, p in result["returns"])
    shares = " / ".join(f"{share:.4f}" for share in result["shares"])
    verdict = "PASS" if result["pass"] else "FAIL"
    if not result["pass"]:
        shares += " (best " + " / ".join(f"{share:.2f}@{k:+d}" for share, k in result["best"]) + ")"
    return (f"{name:<34} {result['kind']:<5} rule {'on ' if result['rule'] else 'off'}  moves: {moves}; "
            f"data from {result['data']}; right {shares}; {result['seconds']:.0f} s  {verdict}")


def main():
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--cases", default="short,skew,fixed",
                        help="comma-separated from short, skew and fixed")
    parser.add_argument("--short-offsets", default=str(SHORT_OFFSET),
                        help="start offsets of the short case, in windows after window 7")
    parser.add_argument("--offsets", default=",".join(map(str, SKEW_OFFSETS)),
                        help="start offsets of the skew case, in windows")
    parser.add_argument("--delays", default=",".join(map(str, FIXED_DELAYS)),
                        help="delays of pair 1 in the fixed case, in symbols")
    parser.add_argument("--without-rule", action="store_true",
                        help="run the model without the gain-following rule after a move by -1")
    parser.add_argument("--without-return", action="store_true",
                        help="run the model without the return of a pair that slides back")
    parser.add_argument("--minus", type=int, default=SHORT_MINUS,
                        help="ALIGN_CTRL.MINUS of the short and fixed cases")
    parser.add_argument("--kind", choices=("fixed", "float"), default="fixed",
                        help="bit-exact or double-precision model")
    parser.add_argument("--jobs", type=int, default=4)
    args = parser.parse_args()

    rule = not args.without_rule
    runs = []
    for case in args.cases.split(","):
        if case == "short":
            runs += [("short", int(v)) for v in args.short_offsets.split(",")]
        elif case == "skew":
            runs += [("skew", int(v)) for v in args.offsets.split(",")]
        elif case == "fixed":
            runs += [("fixed", float(v)) for v in args.delays.split(",")]
        else:
            parser.error(f"unknown case {case}")

    failed = 0
    with ProcessPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_case, case, value, rule, args.minus, args.kind,
                               not args.without_return) for case, value in runs]
        for future in futures:
            result = future.result()
            failed += not result["pass"]
            print(describe(result), flush=True)
    print(f"{len(runs) - failed} of {len(runs)} runs hold every pair")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
