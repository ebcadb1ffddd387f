"""lor_lms with Python stand-ins for the coefficient owners."""

import os
import random
from collections import Counter, defaultdict

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge

import lms_model as m

# Packed layouts of the package structs
GROUP_CTRL_W = 11
SLICER_OUT_W = 66
SLICER_ERR_LSB = 10

m.configure(os.environ.get("LOR_LMS_SIZE", "reduced"))

PORTS = {
    # name: (input, output, write enable, lanes per row)
    "ec": ("ec_lms_coef_i", "lms_ec_coef_o", "lms_ec_wen_o", m.EC_PORT_LANES),
    "ffe": ("ffe_lms_coef_i", "lms_ffe_coef_o", "lms_ffe_wen_o", m.FFE_PORT_LANES),
    "nx": ("nx_lms_coef_i", "lms_nx_coef_o", "lms_nx_wen_o", m.NEXT_LANES),
    "slc": ("slc_lms_coef_i", "lms_slc_coef_o", "lms_slc_wen_o", m.DFE_LANES),
}
PORT_ROWS = {"ec": m.NUM_PAIRS, "ffe": m.NUM_PAIRS, "nx": m.NUM_NEXT, "slc": 1}


def to_signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def pack(values, width):
    word = 0
    for i, value in enumerate(values):
        word |= (value & ((1 << width) - 1)) << (i * width)
    return word


def unpack(word, width, count):
    return [(word >> (i * width)) & ((1 << width) - 1) for i in range(count)]


def flat(port, port_lane):
    return port_lane[0] if port == "slc" else port_lane[0] * PORTS[port][3] + port_lane[1]


class Scenario:
    """Random draws of one test. Every draw takes the bench's generator."""

    windows = 120
    enable_prob = 0.9
    qualify_prob = 0.9

    def mu(self, rng, group):
        return rng.choice([0, 1, 2, 3, rng.randrange(4, 12), rng.randrange(12, 32)])

    def leak(self, rng, group):
        return rng.choice([0, 0, 1, rng.randrange(2, 10), rng.randrange(10, 32)])

    def err(self, rng):
        return rng.randrange(-(1 << (m.ERR_W - 1)), 1 << (m.ERR_W - 1))

    def tx(self, rng):
        return rng.randrange(-(1 << (m.TX_W - 1)), 1 << (m.TX_W - 1))

    def coef(self, rng, group):
        width = m.REG_WIDTH[group]
        return rng.randrange(-(1 << (width - 1)), 1 << (width - 1))

    def ref_pair(self, rng, window):
        return rng.randrange(m.NUM_PAIRS)


class Bench:
    def __init__(self, dut, scenario, seed):
        self.dut = dut
        self.sc = scenario
        self.rng = random.Random(seed)
        self.taps = m.all_taps()
        self.by_round = defaultdict(list)
        self.owner = {}
        for tap in self.taps:
            self.by_round[tap.round_pos].append(tap)
            self.owner[(tap.port, flat(tap.port, tap.port_lane), tap.round_pos)] = tap
        self.regs = {tap: scenario.coef(self.rng, tap.group) for tap in self.taps}
        self.tx_line = [[0] * m.TX_LINE_DEPTH for _ in range(m.NUM_PAIRS)]
        self.ffe_line = [[0] * m.FFE_LINE_DEPTH for _ in range(m.NUM_PAIRS)]
        self.dec_hist = [[0] * m.DFE_TAPS for _ in range(m.NUM_PAIRS)]
        self.err = [0] * m.NUM_PAIRS
        self.qualify = [0] * m.NUM_PAIRS
        self.ctrl = {g: (0, 0, 0) for g in m.GROUPS}
        self.ref_pair = 0
        self.pending = defaultdict(dict)
        self.writes = defaultdict(list)
        self.stats = Counter()
        self.errors = []

    def check_sizes(self):
        dut = self.dut
        assert len(dut.afe_lms_txline_s0_i) == m.NUM_PAIRS * m.TX_LINE_DEPTH * m.TX_W
        assert len(dut.ffe_lms_xline_s6_i) == m.NUM_PAIRS * m.FFE_LINE_DEPTH * m.TX_W
        assert len(dut.slc_lms_out_s9_i) == m.NUM_PAIRS * SLICER_OUT_W
        assert len(dut.seq_lms_group_i) == len(m.GROUPS) * GROUP_CTRL_W
        for port, (name_in, _, name_wen, lanes) in PORTS.items():
            assert len(getattr(dut, name_in)) == PORT_ROWS[port] * lanes * m.COEF_W, port
            assert len(getattr(dut, name_wen)) == PORT_ROWS[port] * lanes, port

    # New window values
    def new_window(self, window):
        rng, sc = self.rng, self.sc
        for p in range(m.NUM_PAIRS):
            self.tx_line[p] = [sc.tx(rng)] + self.tx_line[p][:-1]
            self.ffe_line[p] = [sc.tx(rng)] + self.ffe_line[p][:-1]
            self.dec_hist[p] = [rng.randrange(2)] + self.dec_hist[p][:-1]
            self.err[p] = sc.err(rng)
            self.qualify[p] = int(rng.random() < sc.qualify_prob)
        for g in m.GROUPS:
            self.ctrl[g] = (int(rng.random() < sc.enable_prob), sc.mu(rng, g), sc.leak(rng, g))
        self.ref_pair = sc.ref_pair(rng, window)

    def drive_window(self):
        dut = self.dut
        dut.afe_lms_txline_s0_i.value = pack(
            [v for p in range(m.NUM_PAIRS) for v in self.tx_line[p]], m.TX_W)
        dut.ffe_lms_xline_s6_i.value = pack(
            [v for p in range(m.NUM_PAIRS) for v in self.ffe_line[p]], m.TX_W)
        dut.slc_lms_dec_hist_s9_i.value = pack(
            [b for p in range(m.NUM_PAIRS) for b in self.dec_hist[p]], 1)
        dut.slc_lms_out_s9_i.value = pack(
            [(e & ((1 << m.ERR_W) - 1)) << SLICER_ERR_LSB for e in self.err], SLICER_OUT_W)
        dut.slc_lms_qualify_i.value = pack(self.qualify, 1)
        words = []
        for g in m.GROUPS:
            enable, mu, lam = self.ctrl[g]
            words.append((enable << 10) | (mu << 5) | lam)
        dut.seq_lms_group_i.value = pack(words, GROUP_CTRL_W)
        cfg_w = len(dut.cfg_i)
        dut.cfg_i.value = self.ref_pair << (cfg_w - 4)

    def regressor(self, tap):
        if tap.kind == "ffe":
            return to_signed(self.ffe_line[tap.source_pair][tap.age], m.TX_W)
        if tap.kind == "dfe":
            return -1 if self.dec_hist[tap.source_pair][tap.age] else 1
        return to_signed(self.tx_line[tap.source_pair][tap.age], m.TX_W)

    # Model of one read
    def expect(self, tap):
        enable, mu, lam = self.ctrl[tap.group]
        err = self.err[tap.err_pair]
        coef = self.regs[tap]
        if tap.fixed(self.ref_pair):
            self.stats["fixed"] += 1
            return False, None
        if not enable:
            self.stats["skip_disabled"] += 1
            return False, None
        if not self.qualify[tap.err_pair]:
            self.stats["skip_qualify"] += 1
            return False, None
        x = self.regressor(tap)
        product = err * x
        width = m.REG_WIDTH[tap.group]
        if mu > 0 and product % (1 << mu) == 1 << (mu - 1):
            self.stats["half_pos" if product > 0 else "half_neg"] += 1
        if lam > 0 and coef < 0 and coef % (1 << lam):
            self.stats["leak_neg_inexact"] += 1
        if lam > 0 and coef > 0 and coef >> lam:
            self.stats["leak_pos"] += 1
        step = m.rnd(product, mu)
        raw = coef + (-step if tap.group == "ffe" else step) - m.leak(coef, lam)
        if raw > (1 << (width - 1)) - 1:
            self.stats[f"sat_hi_{width}"] += 1
        if raw < -(1 << (width - 1)):
            self.stats[f"sat_lo_{width}"] += 1
        return True, m.update(tap.group, coef, err, x, mu, lam)

    def drive_coefs(self, round_pos):
        for port, (name_in, _, _, lanes) in PORTS.items():
            words = []
            for index in range(PORT_ROWS[port] * lanes):
                tap = self.owner.get((port, index, round_pos))
                # An idle port lane shows junk, which the engine must not use
                words.append(self.regs[tap] if tap else self.rng.getrandbits(m.COEF_W))
            getattr(self.dut, name_in).value = pack(words, m.COEF_W)

    def check_writes(self, cycle):
        expected = self.pending.pop(cycle, {})
        for port, (_, name_out, name_wen, lanes) in PORTS.items():
            count = PORT_ROWS[port] * lanes
            wens = unpack(int(getattr(self.dut, name_wen).value), 1, count)
            words = unpack(int(getattr(self.dut, name_out).value), m.COEF_W, count)
            for index in range(count):
                tap, decide, value = expected.get(index_key := (port, index), (None, False, None))
                if wens[index] != int(decide):
                    self.errors.append(f"cycle {cycle} {index_key} {tap}: write enable "
                                       f"{wens[index]}, expected {int(decide)}")
                    continue
                if not decide:
                    continue
                seen = to_signed(words[index], m.COEF_W)
                if seen != value:
                    self.errors.append(f"cycle {cycle} {tap}: wrote {seen}, expected {value}")
                self.regs[tap] = seen
                self.writes[tap].append(cycle)

    async def reset(self):
        dut = self.dut
        dut.rst_ni.value = 0
        dut.tb_i.value = 0
        dut.cfg_i.value = 0
        for port, (name_in, _, _, _) in PORTS.items():
            getattr(dut, name_in).value = 0
        self.drive_window()
        cocotb.start_soon(Clock(dut.clk_i, 10, "ns").start())
        await ClockCycles(dut.clk_i, 3)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1

    async def run(self):
        self.check_sizes()
        await self.reset()
        # Two cycles before the first strobe belong to no window
        total = 3 * (self.sc.windows + 1) + 3
        for cycle in range(total):
            if cycle > 0:
                await FallingEdge(self.dut.clk_i)
            self.check_writes(cycle)
            slot = cycle % 3
            window = cycle // 3 - 1
            run = window >= 0 and cycle < total - 3
            phase = window % 4
            if slot == 0 and run:
                self.new_window(window)
                self.drive_window()
            round_pos = 3 * phase + slot
            self.dut.tb_i.value = (run << 5) | ((slot == 2) << 4) | (slot << 2) | phase
            self.drive_coefs(round_pos)
            if run:
                for tap in self.by_round[round_pos]:
                    decide, value = self.expect(tap)
                    self.pending[cycle + 3][(tap.port, flat(tap.port, tap.port_lane))] = (
                        tap, decide, value)
        self.dut._log.info("model events: %s", dict(sorted(self.stats.items())))
        assert not self.errors, f"{len(self.errors)} mismatches, first: " + "; ".join(
            self.errors[:8])

    def require(self, *events):
        missing = [e for e in events if self.stats[e] == 0]
        assert not missing, f"scenario never produced {missing}"


@cocotb.test()
async def random_updates(dut):
    bench = Bench(dut, Scenario(), seed=1)
    await bench.run()
    bench.require("half_pos", "half_neg", "leak_neg_inexact", "leak_pos", "skip_disabled",
                  "skip_qualify", "fixed")


class Extremes(Scenario):
    """Small shifts and coefficients near their limits, so results saturate."""

    enable_prob = 1.0
    qualify_prob = 1.0

    def mu(self, rng, group):
        return rng.choice([0, 0, 1, 2])

    def leak(self, rng, group):
        return rng.choice([0, 0, 0, 1])

    def err(self, rng):
        return rng.choice([-(1 << (m.ERR_W - 1)), (1 << (m.ERR_W - 1)) - 1,
                           rng.randrange(-(1 << (m.ERR_W - 1)), 1 << (m.ERR_W - 1))])

    def tx(self, rng):
        return rng.choice([-(1 << (m.TX_W - 1)), (1 << (m.TX_W - 1)) - 1,
                           rng.randrange(-(1 << (m.TX_W - 1)), 1 << (m.TX_W - 1))])

    def coef(self, rng, group):
        top = 1 << (m.REG_WIDTH[group] - 1)
        return rng.choice([top - 1 - rng.randrange(1 << 12), -top + rng.randrange(1 << 12)])


@cocotb.test()
async def saturation_and_halves(dut):
    bench = Bench(dut, Extremes(), seed=2)
    await bench.run()
    sat = [f"sat_{side}_{w}" for side in ("hi", "lo") for w in sorted(set(m.REG_WIDTH.values()))]
    bench.require("half_pos", "half_neg", *sat)


class LeakOnly(Scenario):
    """Zero error, so every write is the leak alone. Groups go off now and then."""

    enable_prob = 0.75
    qualify_prob = 1.0

    def mu(self, rng, group):
        return rng.randrange(0, 6)

    def leak(self, rng, group):
        return rng.randrange(1, 9)

    def err(self, rng):
        return 0


@cocotb.test()
async def leak_toward_zero(dut):
    bench = Bench(dut, LeakOnly(), seed=3)
    start = dict(bench.regs)
    await bench.run()
    bench.require("leak_neg_inexact", "leak_pos", "skip_disabled")
    # A disabled group never leaks, so no register may have moved away from zero
    moved = [t for t in bench.taps if abs(bench.regs[t]) > abs(start[t])]
    assert not moved, f"registers grew under leak alone: {moved[:5]}"


class QualifyGaps(Scenario):
    enable_prob = 1.0
    qualify_prob = 0.5


@cocotb.test()
async def skip_unqualified(dut):
    bench = Bench(dut, QualifyGaps(), seed=4)
    await bench.run()
    bench.require("skip_qualify")
    assert sum(len(w) for w in bench.writes.values()) > 0, "no write at all"


class Steady(Scenario):
    """Every group on, every error qualified, one reference pair."""

    windows = 4 * 20
    enable_prob = 1.0
    qualify_prob = 1.0

    def ref_pair(self, rng, window):
        return 2


@cocotb.test()
async def every_tap_once_per_round(dut):
    bench = Bench(dut, Steady(), seed=5)
    await bench.run()
    rounds = bench.sc.windows // 4
    problems = []
    for tap in bench.taps:
        cycles = bench.writes[tap]
        if tap.fixed(2):
            if cycles:
                problems.append(f"fixed {tap} written at {cycles[:3]}")
            continue
        if len(cycles) != rounds:
            problems.append(f"{tap} written {len(cycles)} times in {rounds} rounds")
        gaps = {b - a for a, b in zip(cycles, cycles[1:])}
        if gaps - {12}:
            problems.append(f"{tap} write gaps {sorted(gaps)}")
    assert not problems, f"{len(problems)} problems: " + "; ".join(problems[:8])
