#!/usr/bin/env python3
"""Long data-mode run at 30 m, bit-exact model: loop state stays bounded and the link is held."""

import argparse
import sys
import time

import numpy as np

import closedloop as loop
from lormodel.slots import FFE_MAIN, FFE_TAPS

PHI_MASK = (1 << 28) - 1
# A whole symbol of phase would put the cursor into the next ADC word
SYMBOL = 1 << 24
INTEGRATOR_LIMIT = (1 << 31) - 1
GAIN_LIMIT = (1 << 24) - 1
# 14 stated bits and 8 guard bits
FFE_LIMIT = 1 << 21
# Every figure must stay under half of its limit
MARGIN = 2
# The loop settles within a few thousand windows of the switch
SETTLE = 4_000
BLOCK = 20_000
SKIP = 24
# A slicer that has lost the partner errs on about 15 symbols in 16
MAX_SYMBOL_ERRORS = 0.05


class LongRun:
    """The closed loop of closedloop.run_link with the loop state tracked in every window."""

    def __init__(self, model, channel, windows):
        self.model = model
        self.channel = channel
        self.windows = windows
        self.states = np.zeros(windows, dtype=np.int8)
        self.unwrapped = np.zeros(windows, dtype=np.int64)
        self.integrator = np.zeros(windows, dtype=np.int64)
        self.gain = np.zeros((loop.PAIRS, windows), dtype=np.int64)
        self.error = np.zeros((loop.PAIRS, windows), dtype=np.int16)
        self.mode = np.zeros((loop.PAIRS, windows), dtype=np.int8)
        self.qualify = np.zeros((loop.PAIRS, windows), dtype=bool)
        self.decision = np.zeros((loop.PAIRS, windows), dtype=np.int8)
        self.ffe_peak = np.zeros((loop.PAIRS, FFE_TAPS), dtype=np.int64)
        self.ffe_at_data = None
        self.entered = {}
        self.announce = None
        self.length = 0

    def run(self, data_windows, progress=50_000):
        model, channel = self.model, self.channel
        codes = {}
        tx_mode = 0
        phi_last = 0
        unwrapped = 0
        start = time.time()
        for T in range(self.windows):
            tx = channel.our_tx(T, tx_mode)
            pga, phase = codes.pop(T, ([32] * loop.PAIRS, 0))
            out = model.step(channel.adc(T, pga, phase), tx, data_start=int(T == self.announce))
            state = out.seq_state
            self.entered.setdefault(state, T)
            codes[T + loop.AFE_LATENCY] = (out.pga, out.phase_code)
            tx_mode = out.tx_mode
            self.states[T] = state

            # phi wraps at 2^28 by design, so we follow it by its steps
            step = (model.phi - phi_last) & PHI_MASK
            if step >= 1 << 27:
                step -= 1 << 28
            unwrapped += step
            phi_last = model.phi
            self.unwrapped[T] = unwrapped
            self.integrator[T] = model.integ
            self.gain[:, T] = model.gain_acc

            if T >= 9:
                debug = out.debug
                self.error[:, T - 9] = debug["e"]
                self.qualify[:, T - 9] = debug["qualify"]
                self.mode[:, T - 9] = debug["mode"]
                self.decision[:, T - 9] = debug["dec"]
            if state == loop.DATA:
                if self.ffe_at_data is None:
                    self.ffe_at_data = model.ffe.copy()
                np.maximum(self.ffe_peak, np.abs(model.ffe), out=self.ffe_peak)

            if state == loop.EXPORT and self.announce is None:
                skew = model.cfg.settings().skew
                self.announce = channel.partner.announce(model.export_dfe(), skew,
                                                         main_tap=loop.FFE_MAIN)
            if T % progress == progress - 1:
                print(f"  window {T + 1:,}: state {loop.STATE_NAMES[min(state, 7)]}, "
                      f"{time.time() - start:.0f} s", flush=True)
            self.length = T + 1
            if loop.DATA in self.entered and T >= self.entered[loop.DATA] + data_windows:
                break
        self.seconds = time.time() - start
        self.ffe_end = model.ffe.copy()


def block_errors(run, offsets, first, last):
    """Symbol errors and data-mode indices per pair in blocks of BLOCK indices, scored with
    the offsets found at the start of the stretch."""
    errors, counts = [], []
    for begin in range(first, last, BLOCK):
        error_row, count_row = [], []
        for pair in range(loop.PAIRS):
            index = np.arange(begin, min(begin + BLOCK, last))
            index = index[run.mode[pair, index] == loop.DATA_MODE]
            if offsets[pair] is None or index.size == 0:
                error_row.append(0)
                count_row.append(0)
                continue
            symbols = np.array([run.channel.cursor_symbol(n - FFE_MAIN, pair) for n in index])
            sent = run.channel.partner.levels[pair, symbols + offsets[pair]]
            error_row.append(int(np.sum(run.decision[pair, index] != sent)))
            count_row.append(index.size)
        errors.append(error_row)
        counts.append(count_row)
    return np.array(errors), np.array(counts)


def find_offsets(run, first, count=4_000):
    """Best partner symbol offset per pair over `count` indices from `first`."""
    offsets = []
    for pair in range(loop.PAIRS):
        index = np.arange(first, first + count)
        index = index[run.mode[pair, index] == loop.DATA_MODE]
        if index.size < count // 2:
            offsets.append(None)
            continue
        symbols = np.array([run.channel.cursor_symbol(n - FFE_MAIN, pair) for n in index])
        rates = [np.mean(run.decision[pair, index] != run.channel.partner.levels[pair, symbols + k])
                 for k in range(-2, 3)]
        offsets.append(int(np.argmin(rates)) - 2)
    return offsets


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--length", type=float, default=30)
    parser.add_argument("--data", type=int, default=200_000, help="data windows after the switch")
    parser.add_argument("--writes", default="", help="register writes ADDR=VALUE,... before start")
    args = parser.parse_args()

    cfg = loop.make_config(loop.parse_writes(args.writes))
    model = loop.make_model("fixed", cfg)
    channel = loop.new_channel(args.length, args.seed)
    limit = 400_001 + args.data + 1
    run = LongRun(model, channel, limit)
    run.run(args.data)

    print(f"{args.length:g} m long run, seed {args.seed}, bit-exact model, "
          f"{run.length:,} windows in {run.seconds:.0f} s")
    if loop.DATA not in run.entered:
        print(f"FAIL: no data mode within {limit:,} windows")
        return 1
    data = run.entered[loop.DATA]
    end = run.length
    stretch = end - data
    print(f"  data from window {data:,}, {stretch:,} data windows")
    failures = []
    if stretch < args.data:
        failures.append(f"only {stretch:,} data windows")

    # Sequencer stays in data
    left = np.flatnonzero(run.states[data:end] != loop.DATA)
    print(f"  windows out of data after the switch: {left.size}")
    if left.size:
        failures.append(f"the state left data in window {data + int(left[0]):,}")

    # Timing loop
    phase = run.unwrapped[data + SETTLE:end]
    excursion = int(phase.max() - phase.min())
    drift = int(phase[-1] - phase[0])
    integrator = int(np.abs(run.integrator[:end]).max())
    integrator_data = int(np.abs(run.integrator[data:end]).max())
    print(f"  phase excursion after the settle time: {excursion / SYMBOL:.4f} UI "
          f"(net {drift / SYMBOL:+.4f} UI), limit 1 UI, margin at {1 / MARGIN:.2f} UI")
    print(f"  integrator |I| largest: {integrator:,} over the run, {integrator_data:,} in data, "
          f"limit {INTEGRATOR_LIMIT:,}")
    if excursion * MARGIN >= SYMBOL:
        failures.append(f"phase moved {excursion / SYMBOL:.3f} UI in data mode")
    if integrator * MARGIN >= INTEGRATOR_LIMIT:
        failures.append(f"integrator reached {integrator:,}")

    # Digital gain accumulator
    gain_high = int(run.gain[:, data:end].max())
    gain_low = int(run.gain[:, data:end].min())
    print(f"  gain accumulator in data: {gain_low:,} to {gain_high:,}, limits 0 and {GAIN_LIMIT:,}")
    if gain_high * MARGIN >= GAIN_LIMIT or gain_low == 0:
        failures.append(f"gain accumulator at {gain_low:,} to {gain_high:,}")

    # FFE taps, the fixed main tap left out
    adapted = np.ones(FFE_TAPS, dtype=bool)
    adapted[FFE_MAIN] = False
    peak = run.ffe_peak[:, adapted]
    taps = np.flatnonzero(adapted)[np.argmax(peak, axis=1)]
    print("  FFE register |c| largest per pair in data (tap): "
          + " ".join(f"{int(v):,} ({tap})" for v, tap in zip(peak.max(axis=1), taps))
          + f", limit {FFE_LIMIT:,}")
    moved = np.abs(run.ffe_end - run.ffe_at_data)[:, adapted]
    print("  FFE register change over the data stretch, largest per pair: "
          + " ".join(f"{int(v):,}" for v in moved.max(axis=1)))
    if (peak * MARGIN >= FFE_LIMIT).any():
        failures.append(f"an FFE register reached {int(peak.max()):,}")

    # Decisions follow the partner through the whole stretch
    first = data + SKIP
    last = end - 9
    offsets = find_offsets(run, first)
    errors, counts = block_errors(run, offsets, first, last)
    # A block with too few data-mode indices counts as lost
    spans = np.array([min(BLOCK, last - begin) for begin in range(first, last, BLOCK)])
    rates = np.where(counts * 2 >= spans[:, None], errors / np.maximum(counts, 1), 1.0)
    print(f"  partner symbol offsets per pair: {offsets}")
    print(f"  symbol error rate per pair, blocks of {BLOCK:,} indices from index:")
    for begin, row in zip(range(first, last, BLOCK), rates):
        print(f"    {begin:>9,} " + " ".join(f"{v:.5f}" for v in row))
    total = errors.sum(axis=0) / np.maximum(counts.sum(axis=0), 1)
    print("  symbol error rate per pair over the stretch: " + " ".join(f"{v:.5f}" for v in total)
          + f" ({counts.sum():,} decisions scored)")
    if (rates >= MAX_SYMBOL_ERRORS).any():
        failures.append(f"a block of decisions errs on {MAX_SYMBOL_ERRORS:.0%} or more")

    for failure in failures:
        print(f"FAIL: {failure}")
    if failures:
        return 1
    print("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
