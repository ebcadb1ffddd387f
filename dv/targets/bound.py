#!/usr/bin/env python3
"""Slicer SNR that the FFE and DFE structure can reach on the lorchan channel."""

import argparse
import sys
from concurrent.futures import ProcessPoolExecutor
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from lorchan import Channel, TX_TRAINING  # noqa: E402
from lorchan import channel as chan  # noqa: E402
from lorchan import plant as plant_model  # noqa: E402

PAIRS = 4
FFE_TAPS = 16
DFE_TAPS = 24
EC_TAPS = 224
EC_HEAD = 32
NEXT_TAPS = 48

# Tap j meets the word 2 + j symbols old at the nominal line offset
LINE_AHEAD = 2

# Stated coefficient LSBs in ADC LSB per TX LSB
EC_HEAD_LSB = 2.0 ** -15
EC_TAIL_LSB = 2.0 ** -13
NEXT_LSB = 2.0 ** -13

# Data-mode symbol powers: our uniform 10-bit words and the partner's
# precoded output, uniform over [-1024, 1024) soft units
TX_POWER = (1024.0 ** 2 - 1) / 12
SYMBOL_POWER = 1024.0 ** 2 / 3
PAM16_POWER = 64.0 ** 2 * 85.0
SOFT_PER_INPUT = 8.0
INPUT_FRACTION_BITS = 3

AGC_BLOCK = 256
AGC_BLOCKS = 32
AGC_LOW = 0x100
AGC_HIGH = 0x200

TARGET_SCALE = 2048


def settle_pga(channel, low=AGC_LOW, high=AGC_HIGH):
    """PGA codes after the AGC state, with both ends in PAM-2 training."""
    codes = np.full(PAIRS, chan.PGA_CENTRE)
    for block in range(AGC_BLOCKS):
        start = block * AGC_BLOCK
        channel.our_tx_block(start, AGC_BLOCK, TX_TRAINING)
        peak = np.abs(channel.adc_block(start, AGC_BLOCK, codes, 0)).max(axis=1)
        codes = np.where(peak >= high, np.maximum(codes - 1, 0),
                         np.where(peak < low, np.minimum(codes + 1, 63), codes))
    return codes


class PairLink:
    """Far-end pulse and noise of one pair at the ADC, in ADC LSB."""

    def __init__(self, channel, pair, pga_code, residue):
        plant = channel.plant
        self.scale = chan.ADC_SCALE * float(chan.pga_gain(pga_code))
        table = plant.far_table[pair]
        # Fine pulse p(t), t in symbols after launch, 1/1024 UI apart
        self.fine = table[:-1].T.ravel() * self.scale / chan.SOFT_FULL_SCALE
        self.phases = plant_model.FAR_PHASES
        self.peak = np.argmax(np.abs(self.fine)) / self.phases
        self.delay = plant.far_delay[pair]
        self.residue = residue

        thermal = (10 ** (channel.noise_db / 20) * self.scale) ** 2
        self.white = thermal
        self.colour = np.zeros(FFE_TAPS)
        if residue:
            self.white += 1.0 / 12
            per_lsb = self.scale / chan.TX_FULL_SCALE
            echo = plant.near[pair, pair] * per_lsb
            quant = EC_HEAD * EC_HEAD_LSB ** 2 + (EC_TAPS - EC_HEAD) * EC_TAIL_LSB ** 2
            quant += 3 * NEXT_TAPS * NEXT_LSB ** 2
            self.white += TX_POWER * quant / 12
            tails = [echo[:LINE_AHEAD], echo[LINE_AHEAD + EC_TAPS:]]
            for aggressor in range(PAIRS):
                if aggressor != pair:
                    crosstalk = plant.near[pair, aggressor] * per_lsb
                    tails += [crosstalk[:LINE_AHEAD], crosstalk[LINE_AHEAD + NEXT_TAPS:]]
            for tail in tails:
                for lag in range(min(FFE_TAPS, tail.size)):
                    self.colour[lag] += TX_POWER * np.dot(tail[:tail.size - lag], tail[lag:])
            self.head_peak = np.abs(echo[LINE_AHEAD:LINE_AHEAD + EC_HEAD]).max()
            self.tail_peak = np.abs(echo[LINE_AHEAD + EC_HEAD:LINE_AHEAD + EC_TAPS]).max()

    def pulse(self, times):
        position = np.asarray(times) * self.phases
        index = np.clip(position, 0, self.fine.size - 1)
        return np.interp(index, np.arange(self.fine.size), self.fine)


def solve(link, tau, main, pinned):
    """MMSE FFE (main tap fixed, precursor pinned or not) and ideal 24-tap DFE.

    The decided symbol's sample at `tau` symbols after launch sits at FFE tap
    `main`. Returns slicer SNR in dB, the FFE normalized to the main tap and
    the FFE output response q[j] to the symbol j later than the decided one.
    """
    taps = np.array([k for k in range(FFE_TAPS) if not (pinned and k == main - 1)])
    span = np.arange(-FFE_TAPS - 2, FFE_TAPS + DFE_TAPS + 96)
    # Column of symbol j, rows of FFE tap k: p(tau + main - k - j)
    rows = main - taps
    grid = link.pulse(tau + rows[:, None] - span[None, :])
    keep = (span > 0) | (span < -DFE_TAPS) | (span == 0)
    cursor = grid[:, span == 0][:, 0]
    interferers = grid[:, keep & (span != 0)]

    lags = np.abs(rows[:, None] - rows[None, :])
    colour = np.where(lags < FFE_TAPS, link.colour[np.minimum(lags, FFE_TAPS - 1)], 0.0)
    noise = link.white * np.eye(taps.size) + colour
    extra = 0.0
    for _ in range(2 if link.residue else 1):
        cov = SYMBOL_POWER * (interferers @ interferers.T + np.outer(cursor, cursor)) + noise
        cov += extra * np.eye(taps.size)
        weights = np.linalg.solve(cov, cursor * SYMBOL_POWER)
        ratio = float(cursor @ weights)
        ffe = np.zeros(FFE_TAPS)
        ffe[taps] = weights / weights[list(taps).index(main)]
        # The FFE input LSB in ADC LSB is 8 times the main-tap-normalized cursor
        # gain, over the input's fraction bits
        input_lsb = SOFT_PER_INPUT * float(cursor @ ffe[taps]) / 2 ** INPUT_FRACTION_BITS
        extra = input_lsb ** 2 / 12
    mmse = 1.0 - ratio
    unbiased = max(ratio / mmse - 1.0, 1e-12)
    snr = 10 * np.log10(unbiased * SYMBOL_POWER / PAM16_POWER)
    shift = np.arange(-3, 4)
    response = np.array([ffe[taps] @ link.pulse(tau + rows - j) for j in shift])
    response /= ffe[taps] @ cursor
    return snr, ffe, dict(zip(shift.tolist(), response.tolist())), input_lsb


def rising_crossing(value, lo, hi):
    """First phase in [lo, hi] where value() goes from <= 0 to > 0."""
    grid = np.linspace(lo, hi, 41)
    values = np.array([value(t) for t in grid])
    for left in range(grid.size - 1):
        if values[left] <= 0 < values[left + 1]:
            a, b = grid[left], grid[left + 1]
            for _ in range(12):
                mid = (a + b) / 2
                if value(mid) <= 0:
                    a = mid
                else:
                    b = mid
            return (a + b) / 2
    return None


def criterion_phase(link, main, pinned, target, lo, hi):
    """Phase where the FFE output's first precursor is TARGET / 2048 of the cursor."""
    return rising_crossing(lambda tau: solve(link, tau, main, pinned)[2][1] - target / TARGET_SCALE,
                           lo, hi)


def mm_phase(link, main, pinned, lo, hi):
    """Phase where Mueller-Muller settles with the DFE running, first pre- and postcursor equal."""
    def value(tau):
        q = solve(link, tau, main, pinned)[2]
        return q[1] - q[-1]
    return rising_crossing(value, lo, hi)


def pair_snr(link, tau, main, pinned):
    """SNR at phase `tau` for the alignment whose cursor is the largest sample,
    and for the neighbouring alignment."""
    tau -= np.floor(tau - link.peak + 0.5)
    other = tau - 1 if tau > link.peak else tau + 1
    return solve(link, tau, main, pinned)[0], solve(link, other, main, pinned)[0]


def best_phase(link, main, pinned, lo=-1.0, hi=0.3, step=0.025):
    grid = link.peak + np.arange(lo, hi + step / 2, step)
    return max((solve(link, tau, main, pinned)[0], tau) for tau in grid)


def pair_bounds(channel, target, main_tap=4, ref_pair=0):
    """Bound of every pair at the phase the timing loop settles at, a pair other
    than the reference pair counted on its better symbol alignment."""
    codes = settle_pga(channel)
    real = [PairLink(channel, p, codes[p], residue=True) for p in range(PAIRS)]
    ref = real[ref_pair]
    tau = criterion_phase(ref, main_tap, True, target, ref.peak - 1.0, ref.peak + 0.3)
    if tau is None:
        tau = best_phase(ref, main_tap, True)[1]
    bounds = []
    for p in range(PAIRS):
        if p == ref_pair:
            bounds.append(solve(ref, tau, main_tap, True)[0])
        else:
            bounds.append(max(pair_snr(real[p], tau + ref.delay - real[p].delay, main_tap, False)))
    return bounds


def report(length, seed, args):
    """Lines of figures for one channel."""
    r = args.ref_pair
    if args.half:
        delays = tuple(0.0 if p == r else 0.5 for p in range(PAIRS))
        channel = Channel(length_m=length, seed=seed, skew_percent=0.0, pair_delay=delays)
    else:
        channel = Channel(length_m=length, seed=seed, skew_percent=args.skew_percent)
    codes = settle_pga(channel)
    ideal = [PairLink(channel, p, codes[p], residue=False) for p in range(PAIRS)]
    real = [PairLink(channel, p, codes[p], residue=True) for p in range(PAIRS)]
    ref = real[r]
    lines = [f"{length:g} m, seed {seed}, {'half-symbol skew' if args.half else 'pair spread'}, "
             f"PGA {codes.tolist()}, echo head peak {max(link.head_peak for link in real):.2f} "
             f"(range {2 ** 17 * EC_HEAD_LSB:g}), tail peak {max(link.tail_peak for link in real):.3f} "
             f"(range {2 ** 11 * EC_TAIL_LSB:g}) ADC LSB per TX LSB"]
    for main_tap in args.mains:
        best, tau_best = best_phase(ref, main_tap, True)
        ideal_best = best_phase(ideal[r], main_tap, True)[0]
        tau_ted = criterion_phase(ref, main_tap, True, args.target, ref.peak - 1.0, ref.peak + 0.3)
        tau_mm = mm_phase(ref, main_tap, True, ref.peak - 1.0, ref.peak + 0.3)
        ted, mm = ("none" if tau is None else
                   f"{solve(ref, tau, main_tap, True)[0]:.1f} dB at {tau - ref.peak:+.3f}"
                   for tau in (tau_ted, tau_mm))
        lines.append(f"  main tap {main_tap}: reference pair {r} best {best:.1f} dB at "
                     f"{tau_best - ref.peak:+.3f} UI from the peak (ideal cancellers {ideal_best:.1f}), "
                     f"target {args.target}: {ted}, MM: {mm}")
        tau_r = tau_best if tau_ted is None else tau_ted
        others = []
        for p in range(PAIRS):
            if p == r:
                continue
            largest, neighbour = pair_snr(real[p], tau_r + ref.delay - real[p].delay, main_tap, False)
            others.append(f"{p}: {largest:.1f}|{neighbour:.1f}")
        lines.append("    other pairs at that phase (largest-sample | neighbouring alignment) "
                     + ", ".join(others))
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--lengths", default="1,30,100")
    parser.add_argument("--seeds", default="1,2,3")
    parser.add_argument("--skew-percent", type=float, default=1.5)
    parser.add_argument("--half", action="store_true",
                        help="other pairs half a symbol behind, no spread")
    parser.add_argument("--target", type=int, default=3, help="TED_CTRL.TARGET")
    parser.add_argument("--ref-pair", type=int, default=0)
    parser.add_argument("--mains", default="4", help="main-tap positions to try")
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()
    args.mains = [int(v) for v in args.mains.split(",")]

    jobs = [(float(length), int(seed)) for length in args.lengths.split(",")
            for seed in args.seeds.split(",")]
    with ProcessPoolExecutor(max_workers=args.jobs) as pool:
        for text in pool.map(report, *zip(*jobs), [args] * len(jobs)):
            print(text, flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
