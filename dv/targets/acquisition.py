#!/usr/bin/env python3
"""Mean of the slave-role acquisition detector against the partner's phase on the echo-state residual."""

import argparse
import sys
from concurrent.futures import ProcessPoolExecutor

import numpy as np

import closedloop as loop

BINS = 16
# The echo state runs long with the loop off, so the phase slides through several symbols
ECHO_WINDOWS = 100_000
FIRST = 30_000
PPM = 100.0


def sign(values):
    return np.where(values >= 0, 1.0, -1.0)


def record(length, seed):
    """Reference-pair residual and our sampling instant against the partner's grid."""
    cfg = loop.make_config([(loop.regs.DURATION_ECHO, ECHO_WINDOWS), (loop.regs.TED_FREQ, 0)])
    model = loop.make_model("fixed", cfg)
    channel = loop.new_channel(length, seed, ppm=PPM)
    runner = loop.LinkRun(model, "fixed", channel, ECHO_WINDOWS)
    link = runner.run(ECHO_WINDOWS)
    words = np.arange(ECHO_WINDOWS - 9)
    instant = loop.partner_instant(channel, words)
    return link.error[model.cfg.settings().ref_pair, :words.size], instant, link.states[:words.size]


def shape(error, instant, states, prefilter):
    """Peak of the binned mean over its standard deviation, and the mean across the symbol
    over the peak."""
    index = np.flatnonzero(states == loop.STATE_NAMES.index("echo"))
    index = index[index >= FIRST]
    z = error[index] - prefilter * error[index - 1]
    z_last = error[index - 1] - prefilter * error[index - 2]
    ted = sign(z) * z_last - sign(z_last) * z
    bins = (np.mod(instant[index], 1.0) * BINS).astype(int)
    means = np.array([ted[bins == b].mean() for b in range(BINS)])
    peak = np.ptp(means) / 2
    return peak / ted.std(), abs(means.mean()) / peak, means


def measure(length, seed):
    error, instant, states = record(length, seed)
    return length, seed, [shape(error, instant, states, prefilter) for prefilter in (0.0, 0.5)]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--lengths", default="1,30,100", help="cable lengths in metres")
    parser.add_argument("--seeds", default="1", help="channel seeds")
    parser.add_argument("--jobs", type=int, default=3)
    args = parser.parse_args()
    runs = [(float(length), int(seed)) for length in args.lengths.split(",")
            for seed in args.seeds.split(",")]
    failed = False
    with ProcessPoolExecutor(max_workers=args.jobs) as pool:
        for length, seed, shapes in pool.map(measure, *zip(*runs)):
            for prefilter, (ratio, offset, means) in zip(("none", "1 - z^-1/2"), shapes):
                print(f"{length:g} m, seed {seed}, prefilter {prefilter}: peak/sd {ratio:.2f}, "
                      f"mean/peak {offset:.2f}, means " + " ".join(f"{m:.0f}" for m in means))
            # The loop needs a zero of the mean, with the prefilter the block uses
            failed |= not shapes[1][1] < 1.0
    print("FAIL" if failed else "PASS")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
