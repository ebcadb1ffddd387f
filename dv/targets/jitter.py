#!/usr/bin/env python3
"""Slave-role link with the partner off our frequency: start-up, data-mode hold and jitter."""

import argparse
import sys
from concurrent.futures import ProcessPoolExecutor

import numpy as np

import closedloop as loop

LIMIT = 400_000
LIMIT_UI = 1 / 64
SLOPE_TOLERANCE_PPM = 1.0
SCORED = 4_000
MAX_SYMBOL_ERRORS = 0.05
# Quiet and retrain, run one after the other once the data-mode hold is done
QUIET_LEAD = 200
QUIET_ECHO_GAIN = 1.02
AFTER_EVENT = 30_000
ALARM_ENABLE = 1 << 31
ECHO = 2
# Retrain phase durations: echo, FFE, NEXT, DFE
RETRAIN_DURATIONS = (20_000, 10_000, 10_000, 20_000)
RETRAIN_ADDRS = (loop.regs.DURATION_ECHO, loop.regs.DURATION_FFE, loop.regs.DURATION_NEXT,
                 loop.regs.DURATION_DFE)


def partner_phase(channel, first, last):
    """Change of our sampling instant against the partner's symbol grid, in UI."""
    return loop.partner_instant(channel, last) - loop.partner_instant(channel, first)


def jitter(link, first, span):
    codes = link.phase[first:first + span]
    unwrapped = np.unwrap(codes * (2 * np.pi / 1024)) * (1024 / (2 * np.pi))
    index = np.arange(unwrapped.size)
    fit = np.polyfit(index, unwrapped, 1)
    rms_ui = np.std(unwrapped - np.polyval(fit, index)) / 1024
    slope_ppm = fit[0] / 1024 * 1e6
    return rms_ui, slope_ppm, codes.size


def scored(link, channel, after):
    rates, offsets = loop.symbol_errors(link, channel, SCORED, after=after)
    return float(rates.max()), offsets


def quiet_and_refresh(runner, length, after=AFTER_EVENT, echo_gain=QUIET_ECHO_GAIN):
    """lpi for `length` windows with the partner silent and the echo drifting, then refresh
    and `after` windows of data."""
    first = runner.T + QUIET_LEAD
    last = first + length
    runner.channel.quiet(first, last, echo_gain=echo_gain)
    runner.run(last + runner.model.cfg.settings().dur_refresh + after,
               lpi=lambda T: int(first <= T < last))
    link = runner.link
    states = link.states[first:runner.T]
    held = bool(np.isin(states, (loop.DATA, loop.QUIET, loop.REFRESH)).all())
    worst, _ = scored(link, runner.channel, runner.T - SCORED - 200)
    drift = partner_phase(runner.channel, first, last)
    return dict(event="quiet", windows=length, held=held, state=int(link.states[runner.T - 1]),
                errors=worst, drift=drift)


def alarm_retrain(runner, durations=RETRAIN_DURATIONS):
    """MSE alarm forced by a low threshold, retrain from the echo state with the given phases."""
    cfg = runner.model.cfg
    regs = loop.regs
    first = runner.T
    entered = {}
    durations = tuple(durations)

    def hook(T, run):
        state = int(run.link.states[T - 1])
        if T == first:
            for addr, value in zip(RETRAIN_ADDRS, durations):
                cfg.write(addr, value)
            cfg.write(regs.ALARM_THRESH, 1)
            cfg.write(regs.ALARM_CTRL, ALARM_ENABLE | ECHO << 16 | 16)
        elif state == ECHO and "echo" not in entered:
            entered["echo"] = T - 1
            cfg.write(regs.ALARM_CTRL, 0)
        elif state == loop.DATA and "echo" in entered and "data" not in entered:
            entered["data"] = T - 1

    budget = sum(durations) + 10_000
    runner.run(first + budget, hook=hook)
    result = dict(event="retrain", held=False, state=int(runner.link.states[runner.T - 1]))
    if "echo" not in entered:
        result.update(errors=1.0, drift=float("nan"))
        return result
    echo_last = entered["echo"] + durations[0]
    result["drift"] = partner_phase(runner.channel, entered["echo"], echo_last)
    if "data" not in entered:
        result["errors"] = 1.0
        return result
    runner.run(entered["data"] + AFTER_EVENT)
    states = runner.link.states[entered["data"]:runner.T]
    result["held"] = bool((states == loop.DATA).all())
    result["state"] = int(runner.link.states[runner.T - 1])
    result["errors"], _ = scored(runner.link, runner.channel, runner.T - SCORED - 200)
    result["windows"] = entered["data"] - entered["echo"]
    return result


def measure(ppm, length, seed, writes, settle, span, hold, kind, skew_percent, half_skew,
            events, quiet, retrain=RETRAIN_DURATIONS, echo_gain=QUIET_ECHO_GAIN):
    cfg = loop.make_config(loop.parse_writes(writes))
    model = loop.make_model(kind, cfg)
    channel = loop.new_channel(length, seed, ppm=ppm, skew_percent=skew_percent,
                               half_skew=half_skew)
    extra = quiet + 2 * AFTER_EVENT + sum(retrain) + 20_000 if events else 0
    runner = loop.LinkRun(model, kind, channel, LIMIT + hold + extra + 1_000)
    link = runner.run(LIMIT + 1 + hold, data_windows=hold)
    result = dict(ppm=ppm, length=length, seed=seed, seconds=link.seconds)
    if loop.DATA not in link.entered:
        return result
    entry = link.entered[loop.DATA]
    result["entry"] = entry
    result["start_errors"], result["offsets"] = scored(link, channel, 0)
    states = link.states[entry:runner.T]
    result["held"] = runner.T >= entry + hold and bool((states == loop.DATA).all())
    result["end_errors"], _ = scored(link, channel, runner.T - SCORED - 200)
    result["rms_ui"], result["slope_ppm"], result["count"] = jitter(link, entry + settle, span)
    result["snr"] = loop.slicer_snr(link, max(hold - SCORED - 500, 64), SCORED).tolist()
    if events:
        result["events"] = []
        events = [lambda: alarm_retrain(runner, retrain)]
        if quiet:
            events.insert(0, lambda: quiet_and_refresh(runner, quiet, echo_gain=echo_gain))
        for event in events:
            try:
                result["events"].append(event())
            except Exception as error:  # noqa: BLE001
                # A run that cannot finish an event counts as a lost link
                result["events"].append(dict(event=repr(error), held=False, state=0,
                                             errors=1.0, drift=float("nan")))
    result["seconds"] = runner.seconds
    return result


def verdict(result, span, hold):
    """Reasons the run misses, empty when it passes."""
    if "entry" not in result:
        return ["no data mode"]
    misses = []
    if result["entry"] > LIMIT:
        misses.append(f"data state only at window {result['entry']:,}")
    if result["start_errors"] >= MAX_SYMBOL_ERRORS:
        misses.append("decisions do not follow the partner after the switch")
    if not result["held"]:
        misses.append(f"data mode not held for {hold:,} windows")
    if result["end_errors"] >= MAX_SYMBOL_ERRORS:
        misses.append("decisions do not follow the partner at the end of the hold")
    if result["count"] < span or not result["rms_ui"] <= LIMIT_UI:
        misses.append("jitter over the limit")
    if not abs(result["slope_ppm"] + result["ppm"]) <= SLOPE_TOLERANCE_PPM:
        misses.append("trend slope does not match the offset")
    for event in result.get("events", ()):
        if not event["held"] or event["state"] != loop.DATA \
                or event["errors"] >= MAX_SYMBOL_ERRORS:
            misses.append(f"link lost after the {event['event']}")
    return misses


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seeds", default="1", help="channel seeds, comma separated")
    parser.add_argument("--lengths", default="100", help="cable lengths in metres, comma separated")
    parser.add_argument("--ppm", default="100,-100", help="partner offsets, comma separated")
    parser.add_argument("--writes", default="", help="register writes ADDR=VALUE,... before start")
    parser.add_argument("--settle", type=int, default=20_000, help="data windows before measuring")
    parser.add_argument("--span", type=int, default=40_000, help="windows measured")
    parser.add_argument("--hold", type=int, default=100_000,
                        help="data windows the link must hold after the switch")
    parser.add_argument("--events", action="store_true",
                        help="after the hold, a quiet and refresh cycle and an MSE-alarm retrain")
    parser.add_argument("--quiet", type=int, default=50_000,
                        help="windows of quiet, 0 for the retrain alone")
    parser.add_argument("--quiet-echo-gain", type=float, default=QUIET_ECHO_GAIN,
                        help="our echo's gain at the end of the quiet, against its start")
    parser.add_argument("--retrain", default=",".join(str(d) for d in RETRAIN_DURATIONS),
                        help="echo, FFE, NEXT and DFE windows of the retrain, or 'reset' for "
                             "the register reset values")
    parser.add_argument("--kind", choices=("fixed", "float"), default="fixed")
    parser.add_argument("--skew-percent", type=float, default=1.5, help="pair length spread")
    parser.add_argument("--half-skew", action="store_true",
                        help="other pairs half a symbol behind pair 0, no spread")
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()
    if args.events and args.kind != "fixed":
        parser.error("quiet and retrain need the bit-exact model")

    if args.retrain == "reset":
        retrain = tuple(loop.regs.RW_REGS[addr][0] for addr in RETRAIN_ADDRS)
    else:
        retrain = tuple(int(value) for value in args.retrain.split(","))
        if len(retrain) != len(RETRAIN_ADDRS):
            parser.error("--retrain takes four durations")

    runs = [(float(ppm), float(length), int(seed)) for length in args.lengths.split(",")
            for seed in args.seeds.split(",") for ppm in args.ppm.split(",")]
    with ProcessPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(measure, ppm, length, seed, args.writes, args.settle, args.span,
                               args.hold, args.kind, args.skew_percent, args.half_skew,
                               args.events, args.quiet, retrain, args.quiet_echo_gain)
                   for ppm, length, seed in runs]
        results = [future.result() for future in futures]

    failed = False
    for result in results:
        head = f"{result['length']:g} m, seed {result['seed']}, {result['ppm']:+.0f} ppm"
        if "entry" not in result:
            print(f"{head}: no data mode within {LIMIT:,} windows ({result['seconds']:.0f} s)")
            failed = True
            continue
        print(f"{head}: data state from window {result['entry']:,}, {result['seconds']:.0f} s")
        print(f"  symbol errors up to {result['start_errors']:.4f} after the switch "
              f"(offsets {result['offsets']}), {result['end_errors']:.4f} at the end of the hold, "
              f"data mode held: {result['held']}")
        print(f"  jitter {result['rms_ui']:.5f} UI rms ({result['rms_ui'] * 1024:.2f} codes) over "
              f"{result['count']} windows, trend {result['slope_ppm']:+.2f} ppm, "
              f"limit {LIMIT_UI:.5f} UI")
        print("  slicer SNR per pair (dB): " + " ".join(f"{v:.2f}" for v in result["snr"]))
        for event in result.get("events", ()):
            print(f"  {event['event']}: {event.get('windows', 0):,} windows, phase against the "
                  f"partner moved {event['drift']:+.4f} UI, then symbol errors up to "
                  f"{event['errors']:.4f}, held: {event['held']}, final state "
                  f"{loop.STATE_NAMES[event['state']]}")
        misses = verdict(result, args.span, args.hold)
        for miss in misses:
            print(f"  miss: {miss}")
        failed |= bool(misses)
    print("FAIL" if failed else "PASS")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
