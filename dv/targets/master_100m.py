#!/usr/bin/env python3
"""Far-end phase step or drift across the symbol boundary in data mode, master role, bit-exact model."""

import argparse
import os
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
        self.blocked = []
        self.codes = {}
        self.tx_mode = 0
        self.window = 0

    def grow(self, windows):
        link = self.link
        if windows <= link.phase.size:
            return
        extra = max(windows, 2 * link.phase.size) - link.phase.size
        for name in ("phase", "error", "qualify", "mode", "decision"):
            old = getattr(link, name)
            setattr(link, name, np.concatenate(
                [old, np.zeros(old.shape[:-1] + (extra,), dtype=old.dtype)], axis=-1))
        self.states = np.concatenate([self.states, np.zeros(extra, dtype=self.states.dtype)])

    def run(self, count, until_data=None):
        self.grow(self.window + count + 64)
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
            if model.status["line_block"]:
                self.blocked.append(T)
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


def drift(stepper, forward, every):
    """Moves the far end one code every `every` windows until the loop has crossed the
    boundary and the far end is CROSS_MARGIN codes past it. Returns the first word moved."""
    channel = stepper.channel
    sign = 1 if forward else -1
    first = channel.next_word + 8
    crossed = None
    for _ in range(CODES + CROSS_MARGIN):
        channel.far_step(channel.next_word + 8, sign / CODES)
        stepper.run(every)
        if crossed is None and any(r.window >= first for r in stepper.realignments):
            crossed = 0
        if crossed is not None:
            crossed += 1
            if crossed >= CROSS_MARGIN:
                break
    return first


def cross(stepper, args, every):
    """One movement across the boundary from the start-up in `stepper` and its report."""
    model, channel, link = stepper.model, stepper.channel, stepper.link
    data = link.entered[loop.DATA]
    rates_before, offsets = loop.symbol_errors(link, channel, SCORED, skip=SETTLE - 64)
    code = int(link.phase[link.windows - 1])
    up = CODES - code + CROSS_MARGIN
    down = code + 1 + CROSS_MARGIN
    forward = args.direction == "forward" or (args.direction == "nearest" and up <= down)
    before = block_snr(link, data + SETTLE, link.windows - 9)
    code_before = code

    if every:
        # Slow drift through the boundary, as a cable warming up would give
        step_word = drift(stepper, forward, every)
        movement = (f"far-end drift of one code every {every:,} windows from word {step_word:,}, "
                    f"{(channel.next_word - step_word) // every:,} codes")
    else:
        # Slow drift to near the boundary, then a step past it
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
            before = block_snr(link, max(link.windows - 9 - SCORED, data + SETTLE), link.windows - 9)
        fraction = (up if forward else -down) / CODES
        step_word = channel.next_word + 8
        channel.far_step(step_word, fraction)
        movement = (f"far-end step of {fraction:+.3f} UI at word {step_word:,}"
                    + (f" after an approach of {link.windows - approach_start:,} windows at one "
                       f"code every {args.approach}" if args.approach else ""))
        stepper.run(args.after)
    if every:
        stepper.run(args.after)

    print(f"{args.length:g} m master role, seed {args.seed}, data from window {data:,}, code "
          f"{code_before} after the settle time, {link.seconds:.0f} s")
    print("  symbol error rate before the move: " + " ".join(f"{v:.4f}" for v in rates_before)
          + f" (offsets {offsets})")
    print(f"  {movement} ({'forward' if forward else 'backward'} crossing expected)")
    trail = link.phase[step_word:link.windows:max((link.windows - step_word) // 8, 1)]
    print("  phase code after the start of the move: " + " ".join(str(int(c)) for c in trail)
          + f", {int(link.phase[link.windows - 1])} at the end")
    realignments = [r for r in stepper.realignments if r.window >= step_word - 8]
    for event in realignments:
        print(f"  realignment in window {event.window:,}: "
              f"{'forward' if event.forward else 'backward'}")
    line_offset = (model.cfg.read(loop.regs.PHASE) >> 16 & 7) - (8 if model.cfg.read(
        loop.regs.PHASE) >> 18 & 1 else 0)
    print(f"  line offset at the end: {line_offset:+d}, LINE_BLOCK held in "
          f"{len(stepper.blocked):,} windows"
          + (f" from window {stepper.blocked[0]:,}" if stepper.blocked else ""))

    baseline = before.mean(axis=0)
    blocks = block_snr(link, step_word, link.windows - 9)
    dip = baseline - blocks.min(axis=0)
    print("  slicer SNR before the move (dB): " + " ".join(f"{v:6.2f}" for v in baseline))
    print("  deepest dip after its start (dB): " + " ".join(f"{v:6.2f}" for v in dip))
    if realignments:
        # Dip of the crossing itself, against the blocks just before it
        at = realignments[0].window
        ahead = block_snr(link, max(at - 4 * BLOCK, step_word), at)
        around = block_snr(link, at, min(at + 8 * BLOCK, link.windows - 9))
        if ahead.size and around.size:
            print("  dip at the crossing (dB):         " + " ".join(
                f"{v:6.2f}" for v in ahead.mean(axis=0) - around.min(axis=0)))
    recovered = None
    start = realignments[0].window if realignments else step_word
    blocks = block_snr(link, start, link.windows - 9)
    for number in range(blocks.shape[0]):
        if (blocks[number:] >= baseline - RECOVERED_DB).all():
            recovered = number * BLOCK + BLOCK
            break
    states = set(stepper.states[step_word:link.windows].tolist())
    held = states == {loop.DATA}
    rates = errors_at(link, channel, link.windows - 9 - SCORED, SCORED, offsets)
    print(f"  recovery to within {RECOVERED_DB} dB of the SNR before the move, from the "
          f"{'crossing' if realignments else 'move'}: "
          + (f"{recovered:,} windows" if recovered is not None else "never"))
    print(f"  states after the start of the move: {sorted(states)}")
    print("  symbol error rate at the end, offsets as before: " + " ".join(f"{v:.4f}" for v in rates))

    if not realignments:
        print("FAIL: the loop never crossed the symbol boundary")
        return 1
    if not held or not (rates < MAX_SYMBOL_ERRORS).all():
        print("FAIL: the link was not held across the realignment")
        return 1
    print("PASS")
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--length", type=float, default=100, help="cable length in metres")
    parser.add_argument("--writes", default="", help="register writes ADDR=VALUE,... before start")
    parser.add_argument("--direction", choices=("forward", "backward", "nearest"), default="nearest")
    parser.add_argument("--after", type=int, default=30_000,
                        help="data windows after the step or the end of the drift")
    parser.add_argument("--approach", type=int, default=0,
                        help="drift the far end one code every N windows to near the boundary first")
    parser.add_argument("--drift", default="",
                        help="instead of a step, drift the far end one code every N windows "
                             "through the boundary. A list N,M,... runs each drift from the same "
                             "start-up in a forked process")
    parser.add_argument("--jobs", type=int, default=1, help="forked drifts at a time")
    parser.add_argument("--start-offset", type=float, default=0.0,
                        help="far-end phase in UI from word 0 on, which places the phase "
                             "acquired in the start-up")
    args = parser.parse_args()

    cfg = loop.make_config(loop.parse_writes(args.writes) + [(loop.regs.CTRL, 1 << 2)])
    model = loop.make_model("fixed", cfg)
    channel = Channel(length_m=args.length, seed=args.seed, master=True)
    if args.start_offset:
        channel.far_step(0, args.start_offset)

    # Up to data mode and past the settle time
    limit = 400_000 + SETTLE + SCORED
    drifts = [int(value) for value in args.drift.split(",") if value] or [0]
    stepper = Stepper(model, channel, limit + args.after)
    stepper.run(limit, until_data=SETTLE + SCORED)
    if loop.DATA not in stepper.link.entered:
        print(f"FAIL: no data mode within {limit:,} windows in the master role")
        return 1
    if len(drifts) == 1:
        return cross(stepper, args, drifts[0])

    # Every drift in its own process from the same start-up
    failed = 0
    running = {}
    for every in drifts:
        while len(running) >= max(args.jobs, 1):
            pid, status = os.wait()
            failed += status != 0
            running.pop(pid)
        pid = os.fork()
        if pid == 0:
            status = cross(stepper, args, every)
            sys.stdout.flush()
            os._exit(status)
        running[pid] = every
    for pid in list(running):
        _, status = os.waitpid(pid, 0)
        failed += status != 0
    print("FAIL: a drift lost the link" if failed else "PASS: every drift held the link")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
