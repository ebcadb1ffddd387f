#!/usr/bin/env python3
"""Far-end phase step across the symbol boundary in data mode, master role, bit-exact model."""

import argparse
import sys
import time

import numpy as np

import closedloop as loop
from lorchan import Channel

CODES = 1024
# Past the boundary by this many codes, beyond the hysteresis and the deadband
CROSS_MARGIN = 48
BLOCK = 256
SETTLE = 4_000
SCORED = 4_000
# A slicer that has lost the partner errs on about 15 symbols in 16
MAX_SYMBOL_ERRORS = 0.05
RECOVERED_DB = 1.0
# An approach stops this many codes short of the boundary
APPROACH_GAP = 16
MASTER_EXPORT_WINDOWS = 32


class Stepper:
    """The closed loop of closedloop.run_link, kept open so that the channel can change
    between runs. Streams are indexed by window (index T - 9 for the slicer ones)."""

    def __init__(self, model, channel, windows):
        self.model = model
        self.channel = channel
        self.link = loop.Link(phase=np.zeros(windows, dtype=np.int64),
                              error=np.zeros((loop.PAIRS, windows)),
                              qualify=np.zeros((loop.PAIRS, windows), dtype=bool),
                              mode=np.zeros((loop.PAIRS, windows), dtype=np.int64),
                              decision=np.zeros((loop.PAIRS, windows), dtype=np.int64))
        self.states = np.zeros(windows, dtype=np.int64)
        self.realignments = []
        self.codes = {}
        self.tx_mode = 0
        self.window = 0

    def run(self, count, until_data=None):
        link, channel, model = self.link, self.channel, self.model
        start = time.time()
        for T in range(self.window, self.window + count):
            tx = channel.our_tx(T, self.tx_mode)
            pga, phase = self.codes.pop(T, ([32] * loop.PAIRS, 0))
            out = model.step(channel.adc(T, pga, phase), tx, data_start=int(T == link.announce))
            state = out.seq_state
            link.entered.setdefault(state, T)
            self.codes[T + loop.AFE_LATENCY] = (out.pga, out.phase_code)
            self.tx_mode = out.tx_mode
            link.phase[T] = out.phase_code
            self.states[T] = state
            if out.realign is not None:
                self.realignments.append(out.realign)
            if T >= 9:
                debug = out.debug
                link.error[:, T - 9] = debug["e"]
                link.qualify[:, T - 9] = debug["qualify"]
                link.mode[:, T - 9] = debug["mode"]
                link.decision[:, T - 9] = debug["dec"]
            # The master role takes no data start in the first 32 windows of export
            if state == loop.EXPORT and link.announce is None:
                link.announce = channel.partner.announce(model.export_dfe(),
                                                         model.cfg.settings().skew,
                                                         earliest=T + MASTER_EXPORT_WINDOWS,
                                                         main_tap=loop.FFE_MAIN)
            if T % 50_000 == 49_999:
                print(f"  window {T + 1}: state {loop.STATE_NAMES[min(state, 7)]}, code "
                      f"{out.phase_code}, {time.time() - start:.0f} s", flush=True)
            self.window = T + 1
            if until_data is not None and loop.DATA in link.entered \
                    and T >= link.entered[loop.DATA] + until_data:
                break
        link.windows = self.window
        link.seconds += time.time() - start


def block_snr(link, first, last):
    """Slicer SNR per pair in blocks of BLOCK indices, qualified data-mode errors only."""
    rows = []
    for start in range(first, last - BLOCK + 1, BLOCK):
        row = []
        for pair in range(loop.PAIRS):
            index = np.arange(start, start + BLOCK)
            keep = index[(link.mode[pair, index] == loop.DATA_MODE) & link.qualify[pair, index]]
            power = np.mean(link.error[pair, keep] ** 2) if keep.size > BLOCK // 4 else np.inf
            row.append(10 * np.log10(loop.PAM16_POWER / power))
        rows.append(row)
    return np.array(rows)


def errors_at(link, channel, first, count, offsets):
    """Symbol error rate per pair from index `first` with the offsets found before the step."""
    rates = []
    for pair in range(loop.PAIRS):
        index = np.arange(first, first + count)
        index = index[link.mode[pair, index] == loop.DATA_MODE]
        if index.size < count // 2 or offsets[pair] is None:
            rates.append(1.0)
            continue
        symbols = np.array([channel.cursor_symbol(n - loop.FFE_MAIN, pair) for n in index])
        sent = channel.partner.levels[pair, symbols + offsets[pair]]
        rates.append(float(np.mean(link.decision[pair, index] != sent)))
    return np.array(rates)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--length", type=float, default=100, help="cable length in metres")
    parser.add_argument("--writes", default="", help="register writes ADDR=VALUE,... before start")
    parser.add_argument("--direction", choices=("forward", "backward", "nearest"), default="nearest")
    parser.add_argument("--after", type=int, default=30_000, help="data windows after the step")
    parser.add_argument("--approach", type=int, default=0,
                        help="drift the far end one code every N windows to near the boundary first")
    args = parser.parse_args()

    cfg = loop.make_config(loop.parse_writes(args.writes) + [(loop.regs.CTRL, 1 << 2)])
    model = loop.make_model("fixed", cfg)
    channel = Channel(length_m=args.length, seed=args.seed, master=True)

    # Up to data mode and past the settle time, then the step
    limit = 400_000 + SETTLE + SCORED
    stepper = Stepper(model, channel, limit + args.after + (CODES + 64) * args.approach)
    link = stepper.link
    stepper.run(limit, until_data=SETTLE + SCORED)
    if loop.DATA not in link.entered:
        print(f"FAIL: no data mode within {limit:,} windows in the master role")
        return 1
    data = link.entered[loop.DATA]
    rates_before, offsets = loop.symbol_errors(link, channel, SCORED, skip=SETTLE - 64)
    code = int(link.phase[link.windows - 1])
    up = CODES - code + CROSS_MARGIN
    down = code + 1 + CROSS_MARGIN
    forward = args.direction == "forward" or (args.direction == "nearest" and up <= down)

    # Slow drift to near the boundary, as a cable warming up would give
    approach_start = link.windows
    if args.approach:
        sign = 1 if forward else -1
        for _ in range(CODES):
            code = int(link.phase[link.windows - 1])
            if (CODES - 1 - code if forward else code) <= APPROACH_GAP:
                break
            channel.far_step(channel.next_word + 8, sign / CODES)
            stepper.run(args.approach)
        code = int(link.phase[link.windows - 1])
        up = CODES - code + CROSS_MARGIN
        down = code + 1 + CROSS_MARGIN
    fraction = (up if forward else -down) / CODES
    step_word = channel.next_word + 8
    channel.far_step(step_word, fraction)
    first = data + SETTLE if not args.approach else max(link.windows - 9 - SCORED, data + SETTLE)
    before = block_snr(link, first, link.windows - 9)

    stepper.run(args.after)
    print(f"{args.length:g} m master role, seed {args.seed}, data from window {data:,}, code {code} "
          f"before the step, {link.seconds:.0f} s")
    print("  symbol error rate before the step: " + " ".join(f"{v:.4f}" for v in rates_before)
          + f" (offsets {offsets})")
    if args.approach:
        print(f"  approach: {link.windows - approach_start:,} windows at one code every "
              f"{args.approach}, code {code} before the step")
    print(f"  far-end step of {fraction:+.3f} UI at word {step_word:,} "
          f"({'forward' if forward else 'backward'} crossing expected)")
    trail = link.phase[step_word:link.windows:max((link.windows - step_word) // 8, 1)]
    print("  phase code after the step: " + " ".join(str(int(code)) for code in trail)
          + f", {int(link.phase[link.windows - 1])} at the end")
    realignments = [r for r in stepper.realignments if r.window >= step_word - 8]
    for event in realignments:
        print(f"  realignment in window {event.window:,}: "
              f"{'forward' if event.forward else 'backward'}, restore {event.restore}")

    baseline = before.mean(axis=0)
    blocks = block_snr(link, step_word, link.windows - 9)
    dip = baseline - blocks.min(axis=0)
    print("  slicer SNR before the step (dB): " + " ".join(f"{v:6.2f}" for v in baseline))
    print("  deepest dip after the step (dB):  " + " ".join(f"{v:6.2f}" for v in dip))
    recovered = None
    for number in range(blocks.shape[0]):
        if (blocks[number:] >= baseline - RECOVERED_DB).all():
            recovered = number * BLOCK + BLOCK
            break
    states = set(stepper.states[step_word:link.windows].tolist())
    held = states == {loop.DATA}
    rates = errors_at(link, channel, link.windows - 9 - SCORED, SCORED, offsets)
    print(f"  recovery to within {RECOVERED_DB} dB: "
          + (f"{recovered:,} windows" if recovered is not None else "never"))
    print(f"  states after the step: {sorted(states)}")
    print("  symbol error rate at the end, offsets as before: " + " ".join(f"{v:.4f}" for v in rates))

    if not realignments:
        print("FAIL: the loop never crossed the symbol boundary")
        return 1
    if not held or not (rates < MAX_SYMBOL_ERRORS).all():
        print("FAIL: the link was not held across the realignment")
        return 1
    print("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
