#!/usr/bin/env python3
"""Stage-by-stage comparison of the bit-exact and double-precision models on one channel."""

import argparse
import sys
import time

import numpy as np

import closedloop as loop
from lormodel.lms import GROUPS, gain_exponents
from lormodel.slicer import DFE_FRACTION
from lormodel.slots import FFE_MAIN

PAIRS = 4
STATE_NAMES = ("idle", "AGC", "echo", "FFE", "NEXT", "DFE", "export", "data")
DFE_STATE = STATE_NAMES.index("DFE")
# Index recorded after window T, old enough that both models have sliced it
LAG = 12
SPAN = 2_000
# Data indices left out after the switch, past the switch window and the loops' settling
SWITCH_SETTLE = 2_000

# Register LSB of every coefficient group in the double-precision model's units
REGISTER_LSB = {"ec_head": 2.0 ** -23, "ec_tail": 2.0 ** -21, "next": 2.0 ** -21,
                "ffe": 2.0 ** -20, "dfe": 2.0 ** -(8 + DFE_FRACTION)}
STAGES = ("residual", "gain", "xf", "s", "e")


class Recorder:
    """Per-index streams of both models, in ADC LSB (residual) or soft units."""

    def __init__(self, windows):
        shape = (len(STAGES), 2, PAIRS, windows)
        self.values = np.zeros(shape)
        self.qualify = np.zeros((2, PAIRS, windows), dtype=bool)
        self.mode = np.zeros((PAIRS, windows), dtype=np.int64)
        self.tx = np.zeros((PAIRS, windows))
        self.used = {}

    def put(self, stage, model, n, values):
        self.values[STAGES.index(stage), model, :, n] = values


def run(args):
    cfg_fixed = loop.make_config(loop.parse_writes(args.writes))
    cfg_float = loop.make_config(loop.parse_writes(args.writes))
    fixed = loop.make_model("fixed", cfg_fixed)
    real = loop.make_model("float", cfg_float)
    if args.zero_skew:
        channel = loop.Channel(length_m=args.length, seed=args.seed, skew_percent=0.0,
                               pair_delay=(0.0,) * PAIRS)
    else:
        channel = loop.new_channel(args.length, args.seed, half_skew=args.half_skew)

    windows = args.windows
    record = Recorder(windows)
    codes = {}
    tx_mode = 0
    announce = None
    entered = {}
    coefficients = {}
    start = time.time()
    for T in range(windows):
        tx = channel.our_tx(T, tx_mode)
        pga, phase = codes.pop(T, ([32] * PAIRS, 0))
        adc = channel.adc(T, pga, phase)

        # Loop state that the junction of index T - 5 uses in this window
        n_junction = T - 5
        if n_junction >= 0:
            w_fixed = [loop_value >> 4 for loop_value in fixed.blw_acc_last]
            record.used[n_junction % 64] = (
                np.array(w_fixed, dtype=float) / 2.0 ** 15, real.blw_last.copy(),
                np.array(fixed.gain_acc, dtype=float) / 2.0 ** 16, real.gain.copy())

        start_pulse = int(T == announce)
        out = fixed.step(adc, tx, data_start=start_pulse)
        real.step(adc, tx, data_start=start_pulse)
        record.tx[:, T] = tx

        state = out.seq_state
        if state not in entered:
            entered[state] = T
            if T > 0:
                coefficients[state] = (fixed.coefficients(), snapshot_float(real))
        codes[T + loop.AFE_LATENCY] = (out.pga, out.phase_code)
        tx_mode = out.tx_mode

        if n_junction >= 0:
            w_fixed, w_float, g_fixed, g_float = record.used.pop(n_junction % 64)
            n = n_junction
            est_fixed = fixed.ec[n] + fixed.nx[n].reshape(PAIRS, 3).sum(axis=1)
            adc_n = fixed.adc[n].astype(float)
            record.put("residual", 0, n, adc_n - est_fixed / 2.0 ** 15 - w_fixed)
            record.put("residual", 1, n, adc_n - real.est[n] - w_float)
            record.put("gain", 0, n, g_fixed)
            record.put("gain", 1, n, g_float)
            record.put("xf", 0, n, fixed.xf[n])
            record.put("xf", 1, n, 8.0 * real.xf_line[:, 0])
        n = T - LAG
        if n >= 0:
            record.put("s", 0, n, fixed.s[n])
            record.put("s", 1, n, real.s[n])
            record.put("e", 0, n, fixed.e[n])
            record.put("e", 1, n, real.e[n])
            record.qualify[0, :, n] = fixed.qualify[n].astype(bool)
            record.qualify[1, :, n] = real.qualify[n] != 0
            record.mode[:, n] = fixed.mode[n]

        # The PCS answers export ready with the partner's announcement; the
        # partner precodes with the taps of the model chosen by --precoder
        if state == loop.EXPORT and announce is None:
            taps = fixed.export_dfe() if args.precoder == "fixed" else real.export_dfe()
            depth = [d + 1 - a for d, a in zip(cfg_fixed.settings().skew, fixed.aligner.align)]
            announce = channel.partner.announce(taps, depth, main_tap=FFE_MAIN)
        if loop.DATA in entered and T >= entered[loop.DATA] + args.data_windows:
            break
        if args.progress and T % args.progress == args.progress - 1:
            print(f"  window {T + 1}, {time.time() - start:.0f} s", flush=True)
    last = T + 1
    coefficients["end"] = (fixed.coefficients(), snapshot_float(real))
    return record, entered, coefficients, last, channel


def snapshot_float(model):
    return {"echo": model.echo.copy(), "next": model.next.copy(), "ffe": model.ffe.copy(),
            "dfe": model.dfe.copy()}


def db(power):
    return 10 * np.log10(np.maximum(power, 1e-12))


def stage_table(record, first, last, title):
    """Mean squared value per pair of each stage in both models and of their difference.

    The residual and FFE input are referred to the slicer (soft units) through
    the double-precision model's gain and FFE main tap, 8 g.
    """
    index = np.arange(first, last)
    keep = record.qualify[0][:, index] & record.qualify[1][:, index]
    gain = record.values[STAGES.index("gain"), 1][:, index]
    print(f"{title}: indices {first} to {last - 1}, dB of soft units squared per pair "
          "(bit-exact, double precision, difference)")
    for stage in ("residual", "xf", "s", "e"):
        values = record.values[STAGES.index(stage)][:, :, index]
        scale = 8.0 * gain if stage == "residual" else 1.0
        line = []
        for p in range(PAIRS):
            mask = keep[p] if keep[p].any() else np.ones(index.size, dtype=bool)
            a = values[0, p, mask] * (scale[p, mask] if stage == "residual" else 1.0)
            b = values[1, p, mask] * (scale[p, mask] if stage == "residual" else 1.0)
            line.append(f"{db(np.mean(a ** 2)):6.1f} {db(np.mean(b ** 2)):6.1f} "
                        f"{db(np.mean((a - b) ** 2)):6.1f}")
        print(f"  {stage:>8}: " + " | ".join(line))
    values = record.values[STAGES.index("gain")][:, :, index]
    ratio = np.mean(values[0] / np.maximum(values[1], 1e-9), axis=1)
    print("      gain: bit-exact / double precision " + " ".join(f"{r:.4f}" for r in ratio)
          + ", bit-exact gain " + " ".join(f"{g:.4f}" for g in values[0].mean(axis=1)))


def quantization_table(record, first, last, fixed_ffe):
    """Error power added by the FFE input and output rounding of the bit-exact model."""
    index = np.arange(first, last)
    xf = record.values[STAGES.index("xf"), 0][:, index]
    residual = record.values[STAGES.index("residual"), 0][:, index]
    gain = record.values[STAGES.index("gain"), 0][:, index]
    exact = 8.0 * residual * np.floor(gain * 2 ** 12) / 2 ** 12
    taps = (fixed_ffe >> 8) / 2.0 ** 12
    power = np.sum(taps ** 2, axis=1)
    print("  FFE input rounding, referred to the slicer: "
          + " ".join(f"{db(np.mean((xf[p] - exact[p]) ** 2) * power[p]):6.1f}" for p in range(PAIRS)))
    saturated = np.mean(np.abs(xf) >= 4095, axis=1)
    print("  FFE input at its 13-bit limit: " + " ".join(f"{s:.2e}" for s in saturated))


def coefficient_table(record, fixed_regs, real_taps, first, last):
    """Slicer error power that each group's difference between the models would add."""
    index = np.arange(first, last)
    tx_power = np.mean(record.tx[:, index] ** 2, axis=1)
    gain = record.values[STAGES.index("gain"), 1][:, index].mean(axis=1)
    xf_power = np.mean(record.values[STAGES.index("xf"), 0][:, index] ** 2, axis=1)
    data = np.any(record.mode[:, index] == loop.DATA_MODE)
    regressor_dfe = (1024.0 ** 2 / 3) / 512.0 ** 2 if data else 1.0

    head = fixed_regs["ec_head"] * REGISTER_LSB["ec_head"]
    tail = fixed_regs["ec_tail"] * REGISTER_LSB["ec_tail"]
    echo = np.concatenate((head, tail), axis=1)
    rows = {
        "echo head": (echo[:, :32] - real_taps["echo"][:, :32]) ** 2 @ np.ones(32)
        * tx_power * (8 * gain) ** 2,
        "echo tail": (echo[:, 32:] - real_taps["echo"][:, 32:]) ** 2 @ np.ones(echo.shape[1] - 32)
        * tx_power * (8 * gain) ** 2,
    }
    near = fixed_regs["next"] * REGISTER_LSB["next"] - real_taps["next"]
    near_power = (near ** 2).sum(axis=1).reshape(PAIRS, 3)
    aggressor = [a for p in range(PAIRS) for a in range(PAIRS) if a != p]
    rows["NEXT"] = np.array([sum(near_power[p, i] * tx_power[aggressor[3 * p + i]]
                                 for i in range(3)) for p in range(PAIRS)]) * (8 * gain) ** 2
    ffe = fixed_regs["ffe"] * REGISTER_LSB["ffe"] - real_taps["ffe"]
    rows["FFE"] = (ffe ** 2).sum(axis=1) * xf_power
    dfe = fixed_regs["dfe"] * REGISTER_LSB["dfe"] - real_taps["dfe"]
    rows["DFE"] = (dfe ** 2).sum(axis=1) * regressor_dfe
    stated = (fixed_regs["dfe"] >> 8) / 2.0 ** DFE_FRACTION - real_taps["dfe"]
    rows["DFE stated"] = (stated ** 2).sum(axis=1) * regressor_dfe
    for name, power in rows.items():
        print(f"  {name:>10}: " + " ".join(f"{db(value):6.1f}" for value in power))

    # A difference of one sign over a whole group is a drift, not gradient noise
    tail_stated = REGISTER_LSB["ec_tail"] * 2 ** 8
    drift = {"echo tail": (echo[:, 32:] - real_taps["echo"][:, 32:]).mean(axis=1) / tail_stated,
             "NEXT": near.reshape(PAIRS, -1).mean(axis=1) / (REGISTER_LSB["next"] * 2 ** 8)}
    print("  mean difference in stated LSBs: " + ", ".join(
        f"{name} " + " ".join(f"{value:+.2f}" for value in values) for name, values in drift.items()))


def canceller_shifts(cfg, state, gain):
    """Step shift mu_p of the echo head, echo tail and NEXT groups per pair in a state."""
    exponent = gain_exponents(np.floor(gain * 2 ** 8).astype(np.int64))
    shifts = []
    for number, name in enumerate(GROUPS[:3]):
        group = cfg.groups[number]
        if state < group.start or group.freeze:
            shifts.append(f"{name} off")
            continue
        mu = group.mu_acquire if state == group.start else group.mu_track
        shifts.append(f"{name} " + " ".join(str(int(np.clip(mu + x, 0, 31))) for x in exponent))
    return ", ".join(shifts)


def switch_rise(record, dfe_start, data_start, last):
    """Error power of both models at the end of the DFE state and in data mode."""
    before = np.arange(max(dfe_start, data_start - LAG - SPAN), data_start - LAG)
    after = np.arange(max(data_start + SWITCH_SETTLE, last - LAG - SPAN), last - LAG)
    names = ("bit-exact", "double precision")
    for model in range(2):
        levels = []
        for index in (before, after):
            error = record.values[STAGES.index("e"), model][:, index]
            keep = record.qualify[model][:, index]
            levels.append([db(np.mean(error[p, keep[p]] ** 2)) if keep[p].any() else np.nan
                           for p in range(PAIRS)])
        print(f"{names[model]} error, DFE state end / data mode (dB of soft units squared): "
              + " | ".join(f"{a:5.1f} {b:5.1f}" for a, b in zip(*levels)))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--length", type=float, default=1.0)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--writes", default="", help="register writes ADDR=VALUE,... before start")
    parser.add_argument("--half-skew", action="store_true")
    parser.add_argument("--zero-skew", action="store_true",
                        help="every pair at the same delay, no spread")
    parser.add_argument("--precoder", choices=("fixed", "float"), default="fixed",
                        help="model whose exported DFE taps the partner precodes with")
    parser.add_argument("--windows", type=int, default=600_000)
    parser.add_argument("--data-windows", type=int, default=24_000)
    parser.add_argument("--progress", type=int, default=0)
    args = parser.parse_args()
    if args.zero_skew and args.half_skew:
        parser.error("--zero-skew and --half-skew exclude each other")

    record, entered, coefficients, last, channel = run(args)
    settings = loop.make_config(loop.parse_writes(args.writes)).settings()
    print(f"{args.length:g} m, seed {args.seed}, {last} windows, precoder taps from the "
          f"{'bit-exact' if args.precoder == 'fixed' else 'double-precision'} model")
    print("The double-precision model runs on the bit-exact model's ADC words, so both see "
          "the same phase, PGA codes and partner.")
    states = sorted(entered.items(), key=lambda item: item[1])
    ends = [when for _, when in states[1:]] + [last]
    for (state, begin), end in zip(states, ends):
        if state < 2:
            continue
        stop = end - LAG
        first = max(begin, stop - SPAN)
        if stop - first < 64:
            continue
        stage_table(record, first, stop, f"{STATE_NAMES[state]} state")
        gain = record.values[STAGES.index("gain"), 0][:, stop - 1]
        print("  canceller step shifts of the bit-exact model per pair: "
              + canceller_shifts(settings, state, gain))
        key = next((s for s, w in states if w == end), "end")
        fixed_regs, real_taps = coefficients[key]
        quantization_table(record, first, stop, fixed_regs["ffe"])
        print("  coefficient difference at the state's end, slicer error power it adds (dB):")
        coefficient_table(record, fixed_regs, real_taps, first, stop)

    if loop.DATA not in entered:
        print("no data mode")
        return 1
    switch_rise(record, entered[DFE_STATE], entered[loop.DATA], last)
    first = entered[loop.DATA] + args.data_windows // 2
    stop = last - LAG
    snr = []
    for model in range(2):
        error = record.values[STAGES.index("e"), model][:, first:stop]
        keep = record.qualify[model][:, first:stop] & (record.mode[:, first:stop] == loop.DATA_MODE)
        snr.append([10 * np.log10(loop.PAM16_POWER / np.mean(error[p, keep[p]] ** 2))
                    if keep[p].any() else float("nan") for p in range(PAIRS)])
    print(f"data-mode slicer SNR over indices {first} to {stop - 1}: bit-exact "
          + " ".join(f"{v:.2f}" for v in snr[0]) + ", double precision "
          + " ".join(f"{v:.2f}" for v in snr[1]))
    return 0


if __name__ == "__main__":
    sys.exit(main())
