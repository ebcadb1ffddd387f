#!/usr/bin/env python3
"""Recovered-phase jitter in the slave role with the partner at +100 and -100 ppm."""

import argparse
import sys
from concurrent.futures import ProcessPoolExecutor

import numpy as np

import closedloop as loop

LIMIT_UI = 1 / 64
SCORED = 4_000
MAX_SYMBOL_ERRORS = 0.05


def measure(ppm, length, seed, writes, settle, span, kind, skew_percent, half_skew):
    cfg = loop.make_config(loop.parse_writes(writes))
    model = loop.make_model(kind, cfg)
    channel = loop.new_channel(length, seed, ppm=ppm, skew_percent=skew_percent,
                               half_skew=half_skew)
    link = loop.run_link(model, kind, channel, 600_000, data_windows=settle + span)
    if loop.DATA not in link.entered:
        return None
    first = link.entered[loop.DATA] + settle
    codes = link.phase[first:first + span]
    unwrapped = np.unwrap(codes * (2 * np.pi / 1024)) * (1024 / (2 * np.pi))
    index = np.arange(unwrapped.size)
    trend = np.polyval(np.polyfit(index, unwrapped, 1), index)
    rms_ui = np.std(unwrapped - trend) / 1024
    slope_ppm = np.polyfit(index, unwrapped, 1)[0] / 1024 * 1e6
    rates, _ = loop.symbol_errors(link, channel, SCORED)
    return rms_ui, slope_ppm, codes.size, rates.max()


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--length", type=float, default=100)
    parser.add_argument("--writes", default="", help="register writes ADDR=VALUE,... before start")
    parser.add_argument("--settle", type=int, default=20_000, help="data windows before measuring")
    parser.add_argument("--span", type=int, default=40_000, help="windows measured")
    parser.add_argument("--kind", choices=("fixed", "float"), default="fixed")
    parser.add_argument("--skew-percent", type=float, default=1.5, help="pair length spread")
    parser.add_argument("--half-skew", action="store_true",
                        help="other pairs half a symbol behind pair 0, no spread")
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()

    offsets = (100.0, -100.0)
    with ProcessPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(measure, ppm, args.length, args.seed, args.writes,
                               args.settle, args.span, args.kind, args.skew_percent,
                               args.half_skew)
                   for ppm in offsets]
        results = [future.result() for future in futures]

    failed = False
    print(f"{'ppm':>6} {'rms UI':>9} {'rms codes':>10} {'drift ppm':>10}  limit {LIMIT_UI:.5f} UI")
    for ppm, result in zip(offsets, results):
        if result is None:
            print(f"{ppm:>+6.0f}  no data mode reached")
            failed = True
            continue
        rms_ui, slope, count, worst = result
        print(f"{ppm:>+6.0f} {rms_ui:>9.5f} {rms_ui * 1024:>10.2f} {slope:>+10.1f}  over {count} windows,"
              f" symbol error rate up to {worst:.3f}")
        if count < args.span or not rms_ui <= LIMIT_UI or worst >= MAX_SYMBOL_ERRORS:
            failed = True
    print("FAIL" if failed else "PASS")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
