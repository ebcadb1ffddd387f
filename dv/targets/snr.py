#!/usr/bin/env python3
"""Data-mode slicer SNR of the bit-exact model against the double-precision model."""

import argparse
import sys
from concurrent.futures import ProcessPoolExecutor

import numpy as np

import closedloop as loop

LENGTHS = (1, 30, 100)
BUDGET_DB = 0.5
SCORED = 4_000
MAX_SYMBOL_ERRORS = 0.05


def measure(kind, length, seed, writes, settle, span, skew_percent, half_skew):
    cfg = loop.make_config(loop.parse_writes(writes))
    model = loop.make_model(kind, cfg)
    channel = loop.new_channel(length, seed, skew_percent=skew_percent, half_skew=half_skew)
    link = loop.run_link(model, kind, channel, 600_000, data_windows=settle + span + 16)
    if loop.DATA not in link.entered:
        return None
    snr = loop.slicer_snr(link, settle, span)
    rates, _ = loop.symbol_errors(link, channel, SCORED)
    return snr, rates, link.seconds


def pooled(snr):
    """SNR of the error power pooled over the four pairs."""
    return 10 * np.log10(np.mean(10 ** (-np.asarray(snr) / 10)) ** -1)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seeds", default="1", help="channel seeds, comma separated")
    parser.add_argument("--writes", default="", help="register writes ADDR=VALUE,... before start")
    parser.add_argument("--lengths", default=",".join(map(str, LENGTHS)))
    parser.add_argument("--settle", type=int, default=20_000, help="data windows before measuring")
    parser.add_argument("--span", type=int, default=20_000, help="indices measured")
    parser.add_argument("--skew-percent", type=float, default=1.5, help="pair length spread")
    parser.add_argument("--half-skew", action="store_true",
                        help="other pairs half a symbol behind pair 0, no spread")
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()

    lengths = [float(text) for text in args.lengths.split(",")]
    seeds = [int(text) for text in args.seeds.split(",")]
    runs = [(length, seed) for length in lengths for seed in seeds]
    jobs = [(kind, length, seed) for length, seed in runs for kind in ("fixed", "float")]
    with ProcessPoolExecutor(max_workers=args.jobs) as pool:
        futures = {job: pool.submit(measure, *job, args.writes, args.settle, args.span,
                                    args.skew_percent, args.half_skew) for job in jobs}
        results = {job: future.result() for job, future in futures.items()}

    failed = False
    print(f"{'length':>7} {'seed':>5} {'bit-exact dB':>13} {'float dB':>9} {'loss dB':>8}"
          "  per pair (bit-exact / float)")
    for length, seed in runs:
        fixed, real = results[("fixed", length, seed)], results[("float", length, seed)]
        if fixed is None or real is None:
            print(f"{length:>6.0f}m {seed:>5}  no data mode reached")
            failed = True
            continue
        fixed_db, real_db = pooled(fixed[0]), pooled(real[0])
        loss = real_db - fixed_db
        pairs = " ".join(f"{a:.2f}/{b:.2f}" for a, b in zip(fixed[0], real[0]))
        print(f"{length:>6.0f}m {seed:>5} {fixed_db:>13.2f} {real_db:>9.2f} {loss:>8.2f}  {pairs}")
        if not np.isfinite(loss) or abs(loss) > BUDGET_DB:
            failed = True
        worst = max(fixed[1].max(), real[1].max())
        if worst >= MAX_SYMBOL_ERRORS:
            print(f"         data mode not working, symbol error rate up to {worst:.3f}")
            failed = True
    print("FAIL" if failed else "PASS")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
