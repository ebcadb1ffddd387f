"""AFE interface and receive front end against the window-level model."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

from front_model import FrontModel, NUM_PAIRS, depths


def to_signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def pack(values, width):
    word = 0
    for i, v in enumerate(values):
        word |= (v & ((1 << width) - 1)) << (i * width)
    return word


def unpack(word, count, width, signed=True):
    word = int(word)
    fields = [(word >> (i * width)) & ((1 << width) - 1) for i in range(count)]
    return [to_signed(f, width) for f in fields] if signed else fields


class Stimulus:
    """Random inputs with slowly changing modes, fixed seed."""

    def __init__(self, seed, tx_depth):
        self.rng = random.Random(seed)
        self.tx_depth = tx_depth
        self.cfg = self.new_cfg()
        self.state = 0
        self.agc_en = 0
        self.gain_en = 0
        self.blw_en = 0
        self.scale = 1
        self.clip_rate = 0.0
        self.agc_only = False
        self.bubbles = False
        self.realigns = False
        self.last_realign = None
        self.moves = False
        self.target = 0
        self.model = None

    def new_cfg(self):
        r = self.rng
        skew = [r.choice([0, 0, 1, 3, 5, 12, 13, 15]) for _ in range(NUM_PAIRS)]
        pair_map = list(range(NUM_PAIRS))
        r.shuffle(pair_map)
        if r.random() < 0.2:
            # Nothing stops software from mapping one pair to two lanes
            pair_map = [r.randrange(NUM_PAIRS) for _ in range(NUM_PAIRS)]
        return {
            "skew": skew,
            "align": [r.choice([-1, 0, 0, 1]) for _ in range(NUM_PAIRS)],
            "pair_map": pair_map,
            "polarity": [r.randrange(2) for _ in range(NUM_PAIRS)],
            "gain_init": r.choice([128, 256, 1, 0, 65535, r.randrange(1 << 16)]),
            "gain_shift": r.choice([0, 3, 12, 16, 31, r.randrange(32)]),
            "blw_shift": r.choice([0, 6, 12, 20, 31, r.randrange(32)]),
            "agc_high": r.choice([768, 1024, 200, r.randrange(2048)]),
            "agc_low": r.choice([384, 0, 1024, r.randrange(2048)]),
            "clip_hold": r.choice([0, 16, 255, r.randrange(256)]),
        }

    def adc(self):
        r = self.rng
        words = []
        for _ in range(NUM_PAIRS):
            if r.random() < self.clip_rate:
                words.append(r.choice([-1024, 1023]))
            else:
                words.append(r.randrange(-1024 // self.scale, 1024 // self.scale))
        return words

    def tx(self):
        return [self.rng.randrange(-512, 512) for _ in range(NUM_PAIRS)]

    def window(self, t):
        r = self.rng
        if r.random() < (0.0005 if self.agc_only else 0.01):
            self.cfg = self.new_cfg()
        if not self.agc_only and r.random() < 0.01:
            # One pair takes its other symbol alignment
            align = list(self.cfg["align"])
            pair = r.randrange(NUM_PAIRS)
            align[pair] = r.choice([a for a in (-1, 0, 1) if a != align[pair]])
            self.cfg = dict(self.cfg, align=align)
        if self.moves and r.random() < 0.15:
            self.target = r.randint(-2, 2)
        if self.agc_only:
            # Long steady levels, so whole AGC blocks see one amplitude
            self.agc_en = 1
            if r.random() < 0.003:
                self.scale = r.choice([1, 2, 64, 64])
        else:
            if r.random() < 0.004:
                self.agc_en ^= 1
            if r.random() < 0.02:
                self.state = r.choice([0, 1, 2, 3, 7, 8])
                self.gain_en = r.randrange(2)
                self.blw_en = r.randrange(2)
                self.scale = r.choice([1, 4, 64])
        if r.random() < 0.01:
            self.clip_rate = 0.0 if self.agc_only else r.choice([0.0, 0.0, 0.002, 0.05])
        restart = int(r.random() < (0.001 if self.agc_only else 0.004))
        est_range = (1 << 26) // (self.scale * self.scale)
        valid = [int(t >= 9)] * NUM_PAIRS
        if self.bubbles and t >= 9 and r.random() < 0.01:
            # Single-pair bubbles only while no pair holds an extra entry
            fifo = self.model
            depth = depths(self.cfg)
            settled = all(u <= d + 1 for u, d in zip(fifo.unread, depth))
            if settled and r.random() < 0.4:
                valid[r.randrange(NUM_PAIRS)] = 0
            else:
                valid = [0] * NUM_PAIRS
        # Realignments at least 9 windows apart, closer than the follower's
        # 19, because the delay pipelines take any spacing
        realign = None
        if self.realigns and t >= 20 and (self.last_realign is None or t - self.last_realign >= 9):
            if r.random() < 0.08:
                realign = r.choice(["forward", "backward", "backward"])
                self.last_realign = t
        return {
            "cfg": dict(self.cfg),
            "realign": realign,
            "target": self.target,
            "state": self.state,
            "restart": restart,
            "agc_en": self.agc_en,
            "gain_en": self.gain_en,
            "blw_en": self.blw_en,
            "ec": [r.randrange(-est_range, est_range) for _ in range(NUM_PAIRS)],
            "nx": [r.randrange(-est_range, est_range) for _ in range(3 * NUM_PAIRS)],
            "err": [r.randrange(-(1 << 13) // self.scale, (1 << 13) // self.scale)
                    for _ in range(NUM_PAIRS)],
            "unreduced": [r.randrange(-(1 << 13), 1 << 13) for _ in range(NUM_PAIRS)],
            "qualify": [int(r.random() < 0.8) for _ in range(NUM_PAIRS)],
            "valid": valid,
            "out": [(r.choice([-8192, 8191, r.randrange(-8192, 8192)]) * valid[p],
                     r.randrange(-15, 16) * valid[p],
                     r.randrange(2) * valid[p]) for p in range(NUM_PAIRS)],
        }


def drive_window(dut, win):
    cfg = win["cfg"]
    dut.cfg_skew_i.value = pack(cfg["skew"], 4)
    dut.cfg_pair_map_i.value = pack(cfg["pair_map"], 2)
    dut.cfg_polarity_i.value = pack(cfg["polarity"], 1)
    dut.cfg_gain_init_i.value = cfg["gain_init"]
    dut.cfg_gain_shift_i.value = cfg["gain_shift"]
    dut.cfg_blw_shift_i.value = cfg["blw_shift"]
    dut.cfg_agc_high_i.value = cfg["agc_high"]
    dut.cfg_agc_low_i.value = cfg["agc_low"]
    dut.cfg_clip_hold_i.value = cfg["clip_hold"]
    dut.seq_state_i.value = win["state"]
    dut.seq_restart_i.value = win["restart"]
    dut.seq_agc_i.value = win["agc_en"]
    dut.seq_gain_i.value = win["gain_en"]
    dut.seq_blw_i.value = win["blw_en"]
    dut.ec_est_i.value = pack(win["ec"], 27)
    dut.nx_est_i.value = pack(win["nx"], 27)
    dut.slc_err_i.value = pack(win["err"], 14)
    dut.slc_unreduced_i.value = pack(win["unreduced"], 14)
    dut.slc_qualify_i.value = pack(win["qualify"], 1)
    dut.slc_valid_i.value = pack(win["valid"], 1)
    dut.slc_soft_i.value = pack([o[0] for o in win["out"]], 14)
    dut.slc_dec_i.value = pack([o[1] for o in win["out"]], 5)
    dut.slc_erasure_i.value = pack([o[2] for o in win["out"]], 1)
    dut.realign_valid_i.value = int(win["realign"] is not None)
    dut.realign_forward_i.value = int(win["realign"] == "forward")
    dut.line_target_i.value = win["target"] & 7
    dut.align_i.value = pack(cfg["align"], 2)


def drive_word(dut, adc, tx, lpi, data_start):
    dut.afe_adc_i.value = pack(adc, 11)
    dut.pcs_tx_i.value = pack(tx, 10)
    dut.pcs_lpi_i.value = lpi
    dut.pcs_data_start_i.value = data_start


def zero_inputs(dut):
    for name in ["afe_adc_i", "pcs_tx_i", "pcs_lpi_i", "pcs_data_start_i", "cfg_skew_i",
                 "cfg_pair_map_i", "cfg_polarity_i", "cfg_gain_init_i", "cfg_gain_shift_i",
                 "cfg_blw_shift_i", "cfg_agc_high_i", "cfg_agc_low_i", "cfg_clip_hold_i",
                 "seq_state_i", "seq_restart_i", "seq_agc_i", "seq_gain_i", "seq_blw_i", "ec_est_i", "nx_est_i",
                 "slc_soft_i", "slc_dec_i", "slc_erasure_i", "slc_valid_i", "slc_err_i",
                 "slc_unreduced_i", "slc_qualify_i", "realign_valid_i", "realign_forward_i",
                 "line_target_i", "align_i"]:
        getattr(dut, name).value = 0


def seen_pcs(dut):
    return (bool(int(dut.pcs_rx_valid_o.value)), unpack(dut.pcs_rx_soft_o.value, 4, 14),
            unpack(dut.pcs_rx_dec_o.value, 4, 5),
            unpack(dut.pcs_rx_erasure_o.value, 4, 1, signed=False))


def seen_outputs(dut, tx_depth):
    line = int(dut.txline_s0_o.value)
    per_pair = tx_depth * 10
    return {
        "adc_s0": unpack(dut.adc_s0_o.value, 4, 11),
        "txline": [unpack(line >> (p * per_pair), tx_depth, 10) for p in range(NUM_PAIRS)],
        "line_offset": to_signed(int(dut.line_offset_o.value), 3),
        "lpi": int(dut.lpi_s0_o.value),
        "data_start": int(dut.data_start_s0_o.value),
        "phase": int(dut.tb_phase_o.value),
        "run": int(dut.tb_run_o.value),
        "pcs": seen_pcs(dut),
        "ffe_x": unpack(dut.ffe_x_o.value, 4, 13),
        "pga": unpack(dut.pga_o.value, 4, 6, signed=False),
        "clip_block": unpack(dut.clip_block_o.value, 4, 1, signed=False),
        "clip_count": unpack(dut.clip_count_o.value, 4, 16, signed=False),
        "clip_event": int(dut.clip_event_o.value),
        "gain": unpack(dut.gain_o.value, 4, 16, signed=False),
        # Loop accumulators, read through the hierarchy so a one-LSB step shows
        "gain_acc": unpack(dut.u_rxfront.gain_acc.value, 4, 24, signed=False),
        "blw_acc": unpack(dut.u_rxfront.blw_acc.value, 4, 32),
    }


def check_reset_values(dut):
    assert int(dut.afe_strobe_o.value) == 0, "strobe high in reset"
    assert int(dut.pcs_rx_valid_o.value) == 0, "valid high in reset"
    assert int(dut.pcs_rx_soft_o.value) == 0, "soft value not 0 in reset"
    assert int(dut.pcs_rx_dec_o.value) == 0, "decision not 0 in reset"
    assert unpack(dut.pga_o.value, 4, 6, signed=False) == [32] * 4, "PGA not 32 in reset"
    assert unpack(dut.gain_o.value, 4, 16, signed=False) == [128] * 4, "gain not 128 in reset"


def tally(counts, exp, model, t):
    """Counts the interesting cases seen, so a quiet run cannot pass."""
    def bump(key, hit=True):
        counts[key] = counts.get(key, 0) + int(bool(hit))

    valid, soft, _, _ = exp["pcs"]
    bump("pcs_valid", valid)
    if valid and t - 1 in model.cfg:
        cfg = model.cfg[t - 1]
        bump("pcs_negated_min", any(cfg["polarity"][i] and soft[i] == 8191 for i in range(4)))
        bump("pcs_deep_skew", max(cfg["skew"]) >= 12)
        bump("pcs_deepest", max(depths(cfg)) == 14)
        bump("pcs_depth_zero", min(depths(cfg)) == 0)
        bump("pcs_extra_entry", any(u > d + 1 for u, d in zip(model.unread, depths(cfg))))
        bump("pcs_erasure", any(exp["pcs"][3]))
    bump("pcs_second", t in model.second)
    bump("pcs_bubble", not valid and model.realign.get(t - 19) == "forward")
    bump("ffe_x_inner", any(-4096 < x < 4095 and x != 0 for x in exp["ffe_x"]))
    bump("ffe_x_sat", any(x in (-4096, 4095) for x in exp["ffe_x"]))
    bump("clip_block", any(exp["clip_block"]))
    bump("clip_free", not any(exp["clip_block"]))
    if t >= 0:
        bump("gain_moved", model.gain_acc[t] != model.gain_acc[t - 1])
        bump("gain_clamped", any(g in (0, (1 << 24) - 1) for g in model.gain_acc[t]))
        bump("blw_moved", model.blw_acc[t] != model.blw_acc[t - 1])
        bump("blw_saturated", any(abs(model.blw(t, p)) >= (1 << 26) - 1 for p in range(4)))
        bump("pga_up", any(a > b for a, b in zip(model.pga[t], model.pga[t - 1])))
        bump("pga_down", any(a < b for a, b in zip(model.pga[t], model.pga[t - 1])))
        bump("skew_change", t - 2 in model.cfg and model.cfg[t - 1]["skew"] != model.cfg[t - 2]["skew"])
        bump("align_change", t - 2 in model.cfg and model.cfg[t - 1]["skew"] == model.cfg[t - 2]["skew"]
             and model.cfg[t - 1]["align"] != model.cfg[t - 2]["align"])
        step = model.line_offset(t) - model.line_offset(t - 1)
        bump("line_hold", step == 1)
        bump("line_advance", step == -1)
        bump("line_limit", abs(model.line_offset(t)) == 2)
    if t >= 1:
        # Cases where rounding half away from zero differs from rnd() and floor
        win = model.slc[t - 1]
        shift = win["cfg"]["gain_shift"]
        if win["state"] != 0 and not win["restart"] and win["gain_en"] and shift > 0:
            for p in range(4):
                product = win["err"][p] * win["unreduced"][p]
                half = product % (1 << shift) == 1 << (shift - 1)
                bump("gain_negative_half", win["qualify"][p] and half and product < 0)
                bump("gain_positive_half", win["qualify"][p] and half and product > 0)
        if win["restart"]:
            moved = (model.gain_acc[t - 1] != model.gain_acc[t]
                     or model.blw_acc[t - 1] != [0] * 4 or model.pga[t - 1] != [32] * 4)
            bump("restart_clear", moved)
            bump("restart_in_agc", moved and win["agc_en"] and model.pga[t - 1] != [32] * 4)


async def run_segment(dut, stim, windows, tx_depth, counts):
    """Release reset and run `windows` windows, checking every window."""
    model = FrontModel(tx_depth)
    stim.model = model
    rng = stim.rng
    t = None
    cycle = 0

    # Release just after a clock edge, as the reset synchronizer does
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    while True:
        await FallingEdge(dut.clk)
        slot = int(dut.tb_slot_o.value)
        run = int(dut.tb_run_o.value)
        strobe = int(dut.afe_strobe_o.value)

        # Time base, cycle by cycle
        if cycle < 3:
            assert slot == cycle, f"cycle {cycle}: slot {slot}"
            assert run == 0, f"cycle {cycle}: run high before the first window"
        assert strobe == (slot == 2), f"cycle {cycle}: strobe {strobe} in slot {slot}"
        assert int(dut.tb_win_edge_o.value) == strobe
        cycle += 1

        if slot != 0:
            if slot == 1:
                assert int(dut.clip_event_o.value) == 0, f"window {t}: clip event in slot 1"
            if t is not None and t >= 0:
                exp = model.pcs_late(t, slot)
                seen = seen_pcs(dut)
                assert seen == exp, f"window {t} slot {slot}: pcs expected {exp}, seen {seen}"
            continue

        t = t + 1 if run else -1
        if t >= windows:
            return

        # Outputs held in window t
        exp = model.expected(t)
        seen = seen_outputs(dut, tx_depth)
        if not stim.bubbles and not stim.realigns:
            assert exp["pcs"] == exp["pcs_latency"], f"window {t}: FIFO model off the latency rule"
        del exp["pcs_latency"]
        assert not model.overflow, f"window {t}: stimulus overflowed a deskew FIFO"
        for key, value in exp.items():
            if key == "phase" and t < 0:
                value = 3
            assert seen[key] == value, f"window {t}: {key} expected {value}, seen {seen[key]}"
            counts[key] = counts.get(key, 0) + 1
        tally(counts, exp, model, t)

        # Inputs held in window t and word t + 1
        win = stim.window(t)
        drive_window(dut, win)
        adc, tx = stim.adc(), stim.tx()
        lpi, start = int(rng.random() < 0.1), int(rng.random() < 0.05)
        drive_word(dut, adc, tx, lpi, start)
        model.capture(t + 1, adc, tx, lpi, start)
        model.step(t, win)


@cocotb.test()
async def random_windows_with_resets(dut):
    tx_depth = len(dut.txline_s0_o) // (10 * NUM_PAIRS)
    cocotb.start_soon(Clock(dut.clk, 10, "ns").start())
    zero_inputs(dut)
    dut.rst_n.value = 0
    for _ in range(4):
        await FallingEdge(dut.clk)
    check_reset_values(dut)

    stim = Stimulus(2024, tx_depth)
    counts = {}
    segments = [(3000, False, False, False, True), (700, False, False, False, False),
                (2500, False, True, False, True), (4000, True, False, False, False),
                (3000, False, False, True, True)]
    for windows, agc_only, bubbles, realigns, moves in segments:
        stim.agc_only = agc_only
        stim.bubbles = bubbles
        stim.realigns = realigns
        stim.moves = moves
        stim.target = 0
        stim.last_realign = None
        if agc_only:
            stim.cfg.update(agc_high=768, agc_low=384)
            stim.clip_rate = 0.0
        await run_segment(dut, stim, windows, tx_depth, counts)

        # Reset in the middle of traffic
        dut.rst_n.value = 0
        await FallingEdge(dut.clk)
        check_reset_values(dut)
        await FallingEdge(dut.clk)
        check_reset_values(dut)
        zero_inputs(dut)
        stim.state = 0
    dut._log.info("checked fields: %s", counts)
    for key in ["pcs_valid", "pcs_second", "pcs_erasure", "pcs_bubble", "pcs_negated_min",
                "pcs_deep_skew", "pcs_deepest", "pcs_depth_zero", "pcs_extra_entry",
                "align_change", "line_hold", "line_advance", "line_limit", "ffe_x_inner", "ffe_x_sat",
                "clip_block", "clip_free", "gain_moved", "gain_clamped", "blw_moved",
                "blw_saturated", "pga_up", "pga_down", "skew_change", "gain_negative_half",
                "gain_positive_half", "restart_clear", "restart_in_agc"]:
        assert counts.get(key, 0) >= 3, f"case {key} seen {counts.get(key, 0)} times"
