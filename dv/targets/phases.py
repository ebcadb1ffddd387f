#!/usr/bin/env python3
"""Per-state view of one closed-loop start-up: error, sampling phase, gain and taps."""

import argparse
import sys

import numpy as np

import bound
import closedloop as loop

SCORED = 4_000


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--model", choices=("fixed", "float"), default="float")
    parser.add_argument("--length", type=float, default=30.0)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--ppm", type=float, default=0.0, help="partner frequency offset")
    parser.add_argument("--writes", default="", help="register writes ADDR=VALUE,... before start")
    parser.add_argument("--data-windows", type=int, default=12_000)
    parser.add_argument("--every", type=int, default=20_000, help="windows between phase lines")
    parser.add_argument("--trace", type=int, default=0,
                        help="also print phase, loop frequency and error per pair every N windows")
    parser.add_argument("--half-skew", action="store_true",
                        help="other pairs half a symbol behind pair 0, no spread")
    args = parser.parse_args()

    cfg = loop.make_config(loop.parse_writes(args.writes))
    model = loop.make_model(args.model, cfg)
    channel = loop.new_channel(args.length, args.seed, ppm=args.ppm, half_skew=args.half_skew)
    ref = cfg.settings().ref_pair

    # Gain and taps of the reference pair as each state is entered
    entries = []
    integrator = []
    step = model.step

    def recording_step(adc, tx, **inputs):
        out = step(adc, tx, **inputs)
        state = out.seq_state if args.model == "fixed" else out["seq_state"]
        if not entries or entries[-1][0] != state:
            if args.model == "fixed":
                registers = model.coefficients()
                gain = np.array(out.debug["gain"]) / 256
                ffe = registers["ffe"][ref] / 2.0 ** 20
                dfe = registers["dfe"][ref] / 2.0 ** 8
            else:
                gain, ffe, dfe = model.gain.copy(), model.ffe[ref].copy(), model.dfe[ref].copy()
            entries.append((state, gain, ffe, dfe))
        integrator.append(model.integ)
        return out

    model.step = recording_step
    link = loop.run_link(model, args.model, channel, 600_000, data_windows=args.data_windows)

    # Sampling phase of the reference pair against its own pulse peak, in UI
    peak = bound.PairLink(channel, ref, bound.chan.PGA_CENTRE, residue=False).peak
    words = np.arange(link.windows)
    position = channel._partner_position(words, channel.theta[:link.windows], ref)
    offset = (position - peak + 0.5) % 1 - 0.5

    print(f"{args.model} model, {args.length:g} m, seed {args.seed}, {link.windows} windows")
    print("mean squared error, dB of soft units squared, last 2,000 indices of each state")
    for state, level in loop.phase_mse(link):
        print(f"  {loop.STATE_NAMES[state]:>15}: " + " ".join(f"{value:6.1f}" for value in level)
              + f"   enters at {link.entered[state]}, phase {offset[link.entered[state]]:+.3f} UI")
    print(f"reference pair {ref} phase from its pulse peak (mod 1 UI)")
    for T in range(0, link.windows, args.every):
        print(f"  window {T}: {offset[T]:+.3f}")
    print(f"  window {link.windows - 1}: {offset[-1]:+.3f}")
    if args.trace:
        # Unwrapped phase, so a slip through whole symbols shows
        unwrapped = position - words - peak
        print("window, state, phase from the peak (UI, unwrapped), loop frequency (ppm), "
              "error per pair (dB)")
        for T in range(0, link.windows - args.trace, args.trace):
            state = max((s for s, first in link.entered.items() if first <= T),
                        key=lambda s: link.entered[s])
            error = link.error[:, T:T + args.trace]
            level = 10 * np.log10(np.mean(error ** 2, axis=1) + 1e-12)
            ppm = integrator[T] / 2.0 ** 32 * 1e6
            print(f"  {T:7d} {loop.STATE_NAMES[state]:>15} {unwrapped[T]:+9.3f} {ppm:+9.2f} "
                  + " ".join(f"{value:6.1f}" for value in level))
    for state, gain, ffe, dfe in entries:
        print(f"  {loop.STATE_NAMES[state]:>15}: gain " + " ".join(f"{g:.3f}" for g in gain)
              + ", FFE taps 2..5 " + " ".join(f"{f:+.3f}" for f in ffe[2:6])
              + ", DFE taps 1..3 " + " ".join(f"{b:+.1f}" for b in dfe[:3]))
    if loop.DATA not in link.entered:
        print("no data mode")
        return 1
    rates, offsets = loop.symbol_errors(link, channel, SCORED)
    print("data-mode symbol error rate " + " ".join(f"{rate:.4f}" for rate in rates)
          + f" (symbol offsets {offsets})")
    first = loop.slicer_snr(link, 64, SCORED)
    print(f"slicer SNR over the first {SCORED:,} data indices " + " ".join(f"{v:.1f}" for v in first))
    data = [level for state, level in loop.phase_mse(link) if state == loop.DATA]
    if data:
        snr = 10 * np.log10(loop.PAM16_POWER) - data[0]
        print("slicer SNR over the last 2,000 data indices " + " ".join(f"{v:.1f}" for v in snr))
    return 0 if (rates < 0.05).all() else 1


if __name__ == "__main__":
    sys.exit(main())
