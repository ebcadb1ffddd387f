#!/usr/bin/env python3
"""Data-mode slicer SNR of the bit-exact model against the double-precision model."""

import argparse
import sys
from concurrent.futures import ProcessPoolExecutor

import numpy as np

import bound
import closedloop as loop

LENGTHS = (1, 30, 100)
BUDGET_DB = 0.5
SCORED = 4_000
MAX_SYMBOL_ERRORS = 0.05
# A half-skew pair may lose this much more against its bound than at zero skew
ALIGN_MARGIN_DB = 1.0
NO_SKEW = (0.0, 0.0, 0.0, 0.0)


def make_channel(length, seed, skew_percent, half_skew, zero_skew=False, ppm=0.0):
    if zero_skew:
        return loop.Channel(length_m=length, seed=seed, ppm=ppm, skew_percent=0.0,
                            pair_delay=NO_SKEW)
    return loop.new_channel(length, seed, ppm=ppm, skew_percent=skew_percent,
                            half_skew=half_skew)


def measure(kind, length, seed, writes, settle, span, skew_percent, half_skew, zero_skew=False,
            ppm=0.0):
    cfg = loop.make_config(loop.parse_writes(writes))
    model = loop.make_model(kind, cfg)
    channel = make_channel(length, seed, skew_percent, half_skew, zero_skew, ppm)
    link = loop.run_link(model, kind, channel, 600_000, data_windows=settle + span + 16)
    decisions = [(move.decided, move.pair, move.step) for move in model.aligner.decisions]
    # A return after a slide-back is listed with the step "return"
    decisions = sorted(decisions + [(window, pair, "return")
                                    for window, pair in model.aligner.returns])
    if loop.DATA not in link.entered:
        print(f"{length:>6.0f}m {seed:>5}  {kind}{' zero skew' if zero_skew else ''}: no data mode "
              f"in {link.windows:,} windows, {link.seconds:.0f} s, moves (window, pair, step) "
              f"{decisions}", flush=True)
        return None
    snr = loop.slicer_snr(link, settle, span)
    rates, _ = loop.symbol_errors(link, channel, SCORED)
    return snr, rates, link.seconds, tuple(model.aligner.align), decisions


def pair_bounds(length, seed, writes, skew_percent, half_skew, zero_skew):
    cfg = loop.make_config(loop.parse_writes(writes)).settings()
    channel = make_channel(length, seed, skew_percent, half_skew, zero_skew)
    return bound.pair_bounds(channel, cfg.ted_target, ref_pair=cfg.ref_pair)


def alignment_check(results, bounds, kind, length, seed):
    """Each half-skew pair within ALIGN_MARGIN_DB of its bound less the zero-skew gap."""
    half, zero = results[(kind, length, seed, False)], results[(kind, length, seed, True)]
    if half is None or zero is None:
        print(f"         {kind}: alignment check cannot run, no data mode")
        return False
    half_bound, zero_bound = bounds[(length, seed, False)], bounds[(length, seed, True)]
    ok = True
    lines = []
    for p in range(loop.PAIRS):
        gap = zero_bound[p] - zero[0][p]
        need = half_bound[p] - gap - ALIGN_MARGIN_DB
        passed = bool(np.isfinite(half[0][p]) and half[0][p] >= need)
        ok &= passed
        lines.append(f"{half[0][p]:.2f} >= {half_bound[p]:.1f} - {gap:.2f} - 1 "
                     f"({'ok' if passed else 'miss'})")
    print(f"         {kind} half skew, alignment {half[3]}: " + ", ".join(lines))
    return ok


def against_bound(checked, bounds, kind, length, seed):
    zero_run = checked[(kind, length, seed, True)]
    if zero_run is not None:
        print(f"         {kind} zero skew: " + " ".join(f"{v:.2f}" for v in zero_run[0])
              + " against the bound " + " ".join(f"{v:.1f}" for v in bounds[(length, seed, True)])
              + ", symbol errors " + " / ".join(f"{v:.4f}" for v in zero_run[1])
              + f", alignment {zero_run[3]}, {zero_run[2]:.0f} s, moves {zero_run[4]}")
    return alignment_check(checked, bounds, kind, length, seed)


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
    parser.add_argument("--zero-skew", action="store_true",
                        help="every pair at the same delay, no spread")
    parser.add_argument("--models", default="fixed,float",
                        help="models to run, comma separated (the loss needs both)")
    parser.add_argument("--against-bound", action="store_true",
                        help="with --half-skew, also run every pair at zero skew and check each "
                             "half-skew pair against its bound less the zero-skew gap")
    parser.add_argument("--ppm", type=float, default=0.0, help="partner frequency offset")
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()
    if args.against_bound and not args.half_skew:
        parser.error("--against-bound needs --half-skew")
    if args.zero_skew and args.half_skew:
        parser.error("--zero-skew and --half-skew exclude each other")

    lengths = [float(text) for text in args.lengths.split(",")]
    seeds = [int(text) for text in args.seeds.split(",")]
    runs = [(length, seed) for length in lengths for seed in seeds]
    kinds = args.models.split(",")
    jobs = [(kind, length, seed) for length, seed in runs for kind in kinds]
    with ProcessPoolExecutor(max_workers=args.jobs) as pool:
        futures = {job: pool.submit(measure, *job, args.writes, args.settle, args.span,
                                    args.skew_percent, args.half_skew, args.zero_skew, args.ppm)
                   for job in jobs}
        if args.against_bound:
            zero = {job + (True,): pool.submit(measure, *job, args.writes, args.settle, args.span,
                                              args.skew_percent, False, True, args.ppm)
                    for job in jobs}
            bounds = {(length, seed, zero_skew): pool.submit(
                pair_bounds, length, seed, args.writes, args.skew_percent, True, zero_skew)
                for length, seed in runs for zero_skew in (False, True)}
        results = {job: future.result() for job, future in futures.items()}
        if args.against_bound:
            checked = {job + (False,): result for job, result in results.items()}
            checked.update({job: future.result() for job, future in zero.items()})
            bounds = {key: future.result() for key, future in bounds.items()}

    failed = False
    if args.zero_skew or args.half_skew:
        for length, seed in runs:
            if args.against_bound:
                edges = bounds[(length, seed, False)]
                print(f"{length:>6.0f}m {seed:>5}  bound per pair, better alignment: "
                      + " ".join(f"{v:.1f}" for v in edges))
                continue
            edges = bound.pair_bounds(make_channel(length, seed, args.skew_percent, args.half_skew,
                                                   args.zero_skew),
                                      loop.make_config(loop.parse_writes(args.writes))
                                      .settings().ted_target)
            print(f"{length:>6.0f}m {seed:>5}  bound per pair, better alignment: "
                  + " ".join(f"{v:.1f}" for v in edges))
    if len(kinds) == 1:
        for length, seed in runs:
            result = results[(kinds[0], length, seed)]
            if result is None:
                print(f"{length:>6.0f}m {seed:>5}  {kinds[0]}: no data mode reached")
                failed = True
                continue
            print(f"{length:>6.0f}m {seed:>5}  {kinds[0]}: {pooled(result[0]):.2f} dB pooled ("
                  + " / ".join(f"{v:.2f}" for v in result[0]) + "), symbol errors "
                  + " / ".join(f"{v:.4f}" for v in result[1]) + f", alignment {result[3]}, "
                  + f"{result[2]:.0f} s, moves (window, pair, step) {result[4]}")
            failed |= bool(result[1].max() >= MAX_SYMBOL_ERRORS)
            if args.against_bound:
                failed |= not against_bound(checked, bounds, kinds[0], length, seed)
        print("one model only, so no loss is checked")
        print("FAIL" if failed else "PASS")
        return 1 if failed else 0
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
        if args.half_skew or args.zero_skew:
            print(f"         alignment bit-exact {fixed[3]}, double precision {real[3]}, "
                  f"moves (window, pair, step) {fixed[4]} and {real[4]}")
        if args.against_bound:
            for kind in kinds:
                failed |= not against_bound(checked, bounds, kind, length, seed)
    print("FAIL" if failed else "PASS")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
