#!/usr/bin/env python3
"""Start-up from reset to data mode on the 100 m channel, bit-exact model."""

import argparse
import sys

import closedloop as loop

LIMIT = 400_000

# Data mode only counts once the decisions follow the partner's symbols. A
# slicer that has lost them errs on about 15 symbols in 16.
SCORED = 4_000
MAX_SYMBOL_ERRORS = 0.05


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--ppm", type=float, default=0.0, help="partner frequency offset")
    parser.add_argument("--writes", default="", help="register writes ADDR=VALUE,... before start")
    parser.add_argument("--skew-percent", type=float, default=1.5, help="pair length spread")
    parser.add_argument("--half-skew", action="store_true",
                        help="other pairs half a symbol behind pair 0, no spread")
    parser.add_argument("--kind", choices=("fixed", "float"), default="fixed")
    parser.add_argument("--data", type=int, default=SCORED + 200,
                        help="data windows to run after the switch")
    args = parser.parse_args()

    cfg = loop.make_config(loop.parse_writes(args.writes))
    model = loop.make_model(args.kind, cfg)
    channel = loop.new_channel(100, args.seed, ppm=args.ppm, skew_percent=args.skew_percent,
                               half_skew=args.half_skew)
    link = loop.run_link(model, args.kind, channel, LIMIT + 1 + args.data,
                         data_windows=args.data, progress=50_000)

    print(f"100 m start-up, seed {args.seed}, partner {args.ppm:+g} ppm, {args.kind} model, "
          f"{link.seconds:.0f} s")
    entered = sorted(link.entered.items(), key=lambda item: item[1])
    for (state, first), following in zip(entered, entered[1:] + [(None, None)]):
        span = "" if following[1] is None else f"{following[1] - first:>9,}"
        print(f"  {loop.STATE_NAMES[state]:<16} from window {first:>9,} {span}")
    print("  error power at the end of each state (dB, soft units squared):")
    for state, power in loop.phase_mse(link):
        print(f"    {loop.STATE_NAMES[state]:<16} " + " ".join(f"{v:6.1f}" for v in power))
    if loop.DATA not in link.entered:
        print(f"FAIL: no data mode within {LIMIT:,} symbols")
        return 1
    total = link.entered[loop.DATA]
    print(f"  total to data mode {total:,} symbols (limit {LIMIT:,})")
    rates, offsets = loop.symbol_errors(link, channel, SCORED)
    snr = loop.slicer_snr(link, 64, SCORED)
    print("  data-mode symbol error rate per pair: " + " ".join(f"{v:.4f}" for v in rates)
          + f" (offsets {offsets})")
    print("  data-mode slicer SNR per pair (dB): " + " ".join(f"{v:.2f}" for v in snr))
    if total > LIMIT:
        print("FAIL: start-up too long")
        return 1
    if not (rates < MAX_SYMBOL_ERRORS).all():
        print(f"FAIL: data mode reached but the symbol error rate is not below {MAX_SYMBOL_ERRORS}")
        return 1
    print("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
