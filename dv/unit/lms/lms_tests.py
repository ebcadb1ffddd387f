"""lor_lms with Python stand-ins for the coefficient owners."""

import os
import random
from collections import Counter, defaultdict

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge

import lms_model as m
from unit_bench import pack, to_signed

# Packed layouts of the package structs
GROUP_CTRL_W = 11
SLICER_OUT_W = 66
SLICER_ERR_LSB = 10
GAIN_W = 16
# csr_cfg_t from the top: start, role, ref_pair, 4 skews, then the pair map
CFG_REF_PAIR_FROM_TOP = 4
CFG_PAIR_MAP_FROM_TOP = 28
# coef_req_t is req, write, ref_pair, index, wdata and coef_rsp_t is done,
# err, rdata
REQ_W = 49
INDEX_W = 13
REQ_REF_PAIR_LSB = 45
# realign_t is valid, forward
REALIGN_VALID_BIT = 1
# align_move_t is block, carry, apply, later and undo, one bit per pair but carry
ALIGN_MOVE_W = 4 * m.NUM_PAIRS + 1
ALIGN_CARRY_BIT = 3 * m.NUM_PAIRS

m.configure(os.environ.get("LOR_LMS_SIZE", "reduced"))

PORTS = {
    # name: (input, output, write enable, lanes per row)
    "ec": ("ec_lms_coef_i", "lms_ec_coef_o", "lms_ec_wen_o", m.EC_PORT_LANES),
    "ffe": ("ffe_lms_coef_i", "lms_ffe_coef_o", "lms_ffe_wen_o", m.FFE_PORT_LANES),
    "nx": ("nx_lms_coef_i", "lms_nx_coef_o", "lms_nx_wen_o", m.NEXT_LANES),
    "slc": ("slc_lms_coef_i", "lms_slc_coef_o", "lms_slc_wen_o", m.DFE_LANES),
}
PORT_ROWS = {"ec": m.NUM_PAIRS, "ffe": m.NUM_PAIRS, "nx": m.NUM_NEXT, "slc": 1}


def unpack(word, width, count):
    return [(word >> (i * width)) & ((1 << width) - 1) for i in range(count)]


def flat(port, port_lane):
    return port_lane[0] if port == "slc" else port_lane[0] * PORTS[port][3] + port_lane[1]


class Scenario:
    """Random draws of one test. Every draw takes the bench's generator."""

    windows = 120
    enable_prob = 0.9
    qualify_prob = 0.9
    # Windows C that hold a realignment
    realignments = ()
    # Windows T_d in which an alignment move is decided, with the pair. Moves
    # of one pair are at least 30 windows apart, as the block keeps them.
    align_decisions = ()

    def mu(self, rng, group):
        return rng.choice([0, 1, 2, 3, rng.randrange(4, 12), rng.randrange(12, 32)])

    def leak(self, rng, group):
        return rng.choice([0, 0, 1, rng.randrange(2, 10), rng.randrange(10, 32)])

    def err(self, rng):
        return rng.randrange(-(1 << (m.ERR_W - 1)), 1 << (m.ERR_W - 1))

    def tx(self, rng):
        return rng.randrange(-(1 << (m.TX_W - 1)), 1 << (m.TX_W - 1))

    def xf(self, rng):
        return rng.randrange(-(1 << (m.FFE_IN_W - 1)), 1 << (m.FFE_IN_W - 1))

    def coef(self, rng, group):
        width = m.REG_WIDTH[group]
        return rng.randrange(-(1 << (width - 1)), 1 << (width - 1))

    def ref_pair(self, rng, window):
        return rng.randrange(m.NUM_PAIRS)

    def gain(self, rng, pair):
        return 256

    def pair_map(self, rng, window):
        return [0, 1, 2, 3]

    def restart(self, rng, window):
        return False

    # CTRL.REF_PAIR of the register in the request's first cycle, where the
    # configuration copy is driven as ref_pair
    def request_ref_pair(self, bench):
        return bench.ref_pair

    # Coefficient window traffic: None for no access, or (write, index, data, gap)
    def access(self, rng, bench):
        return None


class Bench:
    def __init__(self, dut, scenario, seed):
        self.dut = dut
        self.sc = scenario
        self.rng = random.Random(seed)
        self.taps = m.all_taps()
        self.by_round = defaultdict(list)
        self.owner = {}
        self.tap_by_key = {(t.kind, t.owner, t.index): t for t in self.taps}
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
        self.gain = [256] * m.NUM_PAIRS
        self.pair_map = [0, 1, 2, 3]
        self.restart = False
        self.realign_word = 0
        self.align_word = 0
        self.clear_windows = set()
        self.window = -1
        self.total = 3 * (scenario.windows + 1) + 3
        self.access = None
        self.next_access = 0
        self.window_written = set()
        self.pending = defaultdict(dict)
        self.writes = defaultdict(list)
        self.stats = Counter()
        self.errors = []

    def check_sizes(self):
        dut = self.dut
        assert len(dut.afe_lms_txline_s0_i) == m.NUM_PAIRS * m.TX_LINE_DEPTH * m.TX_W
        assert len(dut.ffe_lms_xline_s6_i) == m.NUM_PAIRS * m.FFE_LINE_DEPTH * m.FFE_IN_W
        assert len(dut.slc_lms_out_s9_i) == m.NUM_PAIRS * SLICER_OUT_W
        assert len(dut.seq_lms_group_i) == len(m.GROUPS) * GROUP_CTRL_W
        assert len(dut.ted_lms_realign_i) == REALIGN_VALID_BIT + 1
        assert len(dut.align_lms_move_i) == ALIGN_MOVE_W
        for port, (name_in, _, name_wen, lanes) in PORTS.items():
            assert len(getattr(dut, name_in)) == PORT_ROWS[port] * lanes * m.COEF_W, port
            assert len(getattr(dut, name_wen)) == PORT_ROWS[port] * lanes, port

    # New window values
    def new_window(self, window):
        rng, sc = self.rng, self.sc
        for p in range(m.NUM_PAIRS):
            self.tx_line[p] = [sc.tx(rng)] + self.tx_line[p][:-1]
            self.ffe_line[p] = [sc.xf(rng)] + self.ffe_line[p][:-1]
            self.dec_hist[p] = [rng.randrange(2)] + self.dec_hist[p][:-1]
            self.err[p] = sc.err(rng)
            self.qualify[p] = int(rng.random() < sc.qualify_prob)
        # The slicer holds qualify low around a realignment
        if m.realign_blocked(window, sc.realignments):
            self.qualify = [0] * m.NUM_PAIRS
            self.stats["realign_blocked"] += 1
        self.realign_word = rng.randrange(1 << REALIGN_VALID_BIT)
        if window in sc.realignments:
            self.realign_word |= 1 << REALIGN_VALID_BIT
        # Block and carry as lor_align drives them. The engine takes only the
        # block, so apply, later and undo are random.
        self.align_word = rng.randrange(1 << ALIGN_CARRY_BIT)
        for p in range(m.NUM_PAIRS):
            if m.align_blocked(window, p, sc.align_decisions):
                self.align_word |= 1 << (ALIGN_CARRY_BIT + 1 + p)
            if m.pair_held(window, p, sc.align_decisions):
                self.align_word |= 1 << ALIGN_CARRY_BIT
                self.stats["align_carry"] += 1
        for g in m.GROUPS:
            self.ctrl[g] = (int(rng.random() < sc.enable_prob), sc.mu(rng, g), sc.leak(rng, g))
        self.ref_pair = sc.ref_pair(rng, window)
        self.gain = [sc.gain(rng, p) for p in range(m.NUM_PAIRS)]
        self.pair_map = sc.pair_map(rng, window)
        self.restart = sc.restart(rng, window)
        if self.restart:
            self.clear_windows.update(m.clear_round(window))
            self.stats["restart"] += 1

    def drive_window(self):
        dut = self.dut
        dut.afe_lms_txline_s0_i.value = pack(
            [v for p in range(m.NUM_PAIRS) for v in self.tx_line[p]], m.TX_W)
        dut.ffe_lms_xline_s6_i.value = pack(
            [v for p in range(m.NUM_PAIRS) for v in self.ffe_line[p]], m.FFE_IN_W)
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
        dut.cfg_i.value = ((self.ref_pair << (cfg_w - CFG_REF_PAIR_FROM_TOP)) |
                           (pack(self.pair_map, 2) << (cfg_w - CFG_PAIR_MAP_FROM_TOP)))
        dut.rxf_lms_gain_i.value = pack(self.gain, GAIN_W)
        dut.seq_lms_restart_i.value = int(self.restart)
        dut.ted_lms_realign_i.value = self.realign_word
        dut.align_lms_move_i.value = self.align_word

    def regressor(self, tap):
        if tap.kind == "ffe":
            return to_signed(self.ffe_line[tap.source_pair][tap.age], m.FFE_IN_W)
        if tap.kind == "dfe":
            return (-1 if self.dec_hist[tap.source_pair][tap.age] else 1) << m.DFE_FRACTION
        return to_signed(self.tx_line[tap.source_pair][tap.age], m.TX_W)

    # Model of one read
    def expect(self, tap):
        enable, mu, lam = self.ctrl[tap.group]
        err = self.err[tap.err_pair]
        coef = self.regs[tap]
        if tap.fixed(self.ref_pair):
            self.stats["fixed"] += 1
            return False, None
        if self.window in self.clear_windows:
            self.stats["clear"] += 1
            return True, 0
        shift = m.step_shift(tap.group, mu, self.gain[tap.err_pair])
        if shift != mu:
            self.stats["norm_clamp" if shift in (0, m.MU_LIMIT) else
                       "norm_up" if shift > mu else "norm_down"] += 1
        mu = shift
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
            self.stats[f"half_{tap.group}"] += 1
            if product < 0:
                self.stats[f"half_neg_{tap.group}"] += 1
        if lam > 0 and coef < 0 and coef % (1 << lam):
            self.stats["leak_neg_inexact"] += 1
        if lam > 0 and coef > 0 and coef >> lam:
            self.stats["leak_pos"] += 1
        step = m.rs(product, mu)
        raw = coef + (-step if tap.group == "ffe" else step) - m.leak(coef, lam)
        if raw > (1 << (width - 1)) - 1:
            self.stats[f"sat_hi_{tap.group}"] += 1
        if raw < -(1 << (width - 1)):
            self.stats[f"sat_lo_{tap.group}"] += 1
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
                if wens[index] != int(bool(decide)):
                    self.errors.append(f"cycle {cycle} {index_key} {tap}: write enable "
                                       f"{wens[index]}, expected {int(bool(decide))}")
                    continue
                if not decide:
                    continue
                seen = to_signed(words[index], m.COEF_W)
                if seen != value:
                    self.errors.append(f"cycle {cycle} {tap}: wrote {seen}, expected {value}")
                self.regs[tap] = seen
                self.writes[tap].append(cycle)
                if decide != "window":
                    self.window_written.discard(tap)

    # Coefficient window
    def slot_of(self, cycle):
        """Whether a cycle lies in a window, and its round cycle."""
        window = cycle // 3 - 1
        return window >= 0 and cycle < self.total - 3, 3 * (window % 4) + cycle % 3

    def start_access(self, cycle, write, index, data):
        key = m.window_key(index, self.pair_map)
        tap = self.tap_by_key.get(key) if key else None
        ref_pair = self.sc.request_ref_pair(self)
        access = {"write": write, "index": index, "data": data, "start": cycle, "tap": tap,
                  "ref_pair": ref_pair}
        if tap is not None and write and ref_pair != self.ref_pair and \
                tap.kind == "ffe" and tap.index == m.FFE_PRE_TAP:
            if tap.owner == ref_pair:
                self.stats["pinned_ahead_of_copy"] += 1
            elif tap.owner == self.ref_pair:
                self.stats["released_ahead_of_copy"] += 1
        if tap is None:
            access.update(done=cycle + m.ERROR_DONE, err=1)
            self.stats["unmapped"] += 1
        elif write and m.refused(tap, ref_pair):
            access.update(done=cycle + m.ERROR_DONE, err=1)
            self.stats["refused"] += 1
        else:
            slot = cycle + m.FIRST_SLOT
            carried = False
            while True:
                if self.slot_of(slot) == (True, tap.round_pos):
                    if not (write and m.write_held(slot // 3 - 1, tap, self.sc.realignments,
                                                   self.sc.align_decisions)):
                        break
                    carried = True
                slot += 1
            if carried:
                self.stats["write_carried"] += 1
            self.count_passed(tap, write, slot // 3 - 1, carried)
            access.update(slot=slot, done=slot + (m.WRITE_DONE if write else m.READ_DONE),
                          err=0)
            bound = m.WINDOW_BOUND["carried" if carried else "write" if write else "read"]
            if access["done"] - cycle > bound:
                self.errors.append(f"model: {tap} done {access['done'] - cycle} > {bound}")
        self.access = access

    def count_passed(self, tap, write, window, carried):
        """Counts the slots served next to an event that does not concern the tap."""
        sc = self.sc
        near_line = m.line_held(window, sc.realignments)
        near_move = any(m.pair_held(window, p, sc.align_decisions) for p in range(m.NUM_PAIRS))
        if not write and (near_line or near_move):
            self.stats["read_near_shift"] += 1
        if not write:
            return
        if tap.kind in ("echo", "next") and near_move:
            self.stats["canceller_passed_move"] += 1
        if tap.kind in ("ffe", "dfe") and near_line:
            self.stats["pair_passed_line"] += 1
        if tap.kind in ("ffe", "dfe") and near_move:
            self.stats["pair_passed_move"] += 1
            if carried:
                self.stats["carried_past_move"] += 1

    def window_step(self, cycle):
        """Check the response of this cycle and drive the request for it."""
        rsp = int(self.dut.lms_csr_coef_rsp_o.value)
        done, err, rdata = rsp >> 33 & 1, rsp >> 32 & 1, rsp & 0xFFFFFFFF
        access = self.access
        if done and access is None:
            self.errors.append(f"cycle {cycle}: done without a request")
        if access is not None and (done or cycle > access["done"]):
            if not done:
                self.errors.append(f"cycle {cycle}: {access} not done in time")
            elif cycle != access["done"] or err != access["err"]:
                self.errors.append(f"cycle {cycle}: done err {err}, expected cycle "
                                   f"{access['done']} err {access['err']} for {access}")
            elif not access["write"] and not err and to_signed(rdata, 32) != access["expect"]:
                self.errors.append(f"cycle {cycle}: read {to_signed(rdata, 32)}, expected "
                                   f"{access['expect']} for {access['tap']}")
            self.drive_request(access)
            self.access = None
            self.next_access = cycle + 1
            return
        if access is None and cycle >= self.next_access and cycle < self.total - 40:
            pick = self.sc.access(self.rng, self)
            if pick is None:
                self.next_access = cycle + 1
            else:
                write, index, data, gap = pick
                if gap:
                    self.next_access = cycle + gap
                else:
                    self.start_access(cycle, write, index, data)
        self.drive_request(self.access)

    def drive_request(self, access):
        if access is None:
            self.dut.csr_lms_coef_req_i.value = 0
            return
        word = ((1 << (REQ_W - 1)) | (int(access["write"]) << (REQ_W - 2)) |
                (access["ref_pair"] << REQ_REF_PAIR_LSB) | (access["index"] << 32) |
                (access["data"] & 0xFFFFFFFF))
        self.dut.csr_lms_coef_req_i.value = word

    def window_slot(self, cycle):
        """In the access's slot: take the read word or replace the write-back."""
        access = self.access
        if access is None or access.get("slot") != cycle:
            return
        tap = access["tap"]
        if not access["write"]:
            access["expect"] = self.regs[tap]
            self.stats["read"] += 1
            if tap in self.window_written:
                self.stats["readback_written"] += 1
            return
        key = (tap.port, flat(tap.port, tap.port_lane))
        _, decide, _ = self.pending[cycle + 3][key]
        if self.window in self.clear_windows:
            self.stats["write_in_clear"] += 1
        elif decide:
            self.stats["write_over_update"] += 1
        elif not self.ctrl[tap.group][0]:
            self.stats["write_over_disabled"] += 1
        else:
            self.stats["write_over_unqualified"] += 1
        self.stats[f"write_{tap.kind}"] += 1
        self.pending[cycle + 3][key] = (tap, "window", m.written_value(tap, access["data"]))
        self.window_written.add(tap)

    async def reset(self):
        dut = self.dut
        dut.rst_ni.value = 0
        dut.tb_i.value = 0
        dut.cfg_i.value = 0
        dut.csr_lms_coef_req_i.value = 0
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
        total = self.total
        for cycle in range(total):
            if cycle > 0:
                await FallingEdge(self.dut.clk_i)
            self.check_writes(cycle)
            slot = cycle % 3
            window = cycle // 3 - 1
            run = window >= 0 and cycle < total - 3
            phase = window % 4
            if slot == 0 and run:
                self.window = window
                self.new_window(window)
                self.drive_window()
            self.window_step(cycle)
            round_pos = 3 * phase + slot
            self.dut.tb_i.value = (run << 5) | ((slot == 2) << 4) | (slot << 2) | phase
            self.drive_coefs(round_pos)
            if run:
                for tap in self.by_round[round_pos]:
                    decide, value = self.expect(tap)
                    self.pending[cycle + 3][(tap.port, flat(tap.port, tap.port_lane))] = (
                        tap, decide, value)
                self.window_slot(cycle)
        self.dut._log.info("model events: %s", dict(sorted(self.stats.items())))
        # No canceller tap is written next to a line move, in windows C + 3 and C + 4
        move_windows = {c + m.REALIGN_SHIFT + d for c in self.sc.realignments for d in (-1, 0)}
        for tap, cycles in self.writes.items():
            for cycle in cycles:
                if tap.kind in ("echo", "next") and cycle // 3 - 1 in move_windows:
                    self.errors.append(f"cycle {cycle}: {tap} written next to a line move")
        assert not self.errors, f"{len(self.errors)} mismatches, first: " + "; ".join(
            self.errors[:8])

    def require(self, *events):
        missing = [e for e in events if self.stats[e] == 0]
        assert not missing, f"scenario never produced {missing}"


@cocotb.test()
async def random_updates(dut):
    bench = Bench(dut, Scenario(), seed=1)
    await bench.run()
    bench.require("half_pos", "half_neg", "half_dfe", "leak_neg_inexact", "leak_pos",
                  "skip_disabled", "skip_qualify", "fixed",
                  *[f"half_neg_{group}" for group in m.GROUPS])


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

    def xf(self, rng):
        return rng.choice([-(1 << (m.FFE_IN_W - 1)), (1 << (m.FFE_IN_W - 1)) - 1,
                           rng.randrange(-(1 << (m.FFE_IN_W - 1)), 1 << (m.FFE_IN_W - 1))])

    def coef(self, rng, group):
        top = 1 << (m.REG_WIDTH[group] - 1)
        return rng.choice([top - 1 - rng.randrange(1 << 12), -top + rng.randrange(1 << 12)])


@cocotb.test()
async def saturation_and_halves(dut):
    bench = Bench(dut, Extremes(), seed=2)
    await bench.run()
    sat = [f"sat_{side}_{group}" for side in ("hi", "lo") for group in m.GROUPS]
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


class Gains(Scenario):
    """Canceller steps under gains from zero to full scale."""

    enable_prob = 1.0
    qualify_prob = 1.0

    def gain(self, rng, pair):
        return rng.choice([0, 1, 3, 255, 256, 257, 700, 4096, 65535, rng.randrange(1 << 16)])

    def mu(self, rng, group):
        return rng.choice([0, 1, 4, rng.randrange(4, 28), 28, 31])


@cocotb.test()
async def gain_normalization(dut):
    bench = Bench(dut, Gains(), seed=6)
    await bench.run()
    bench.require("norm_up", "norm_down", "norm_clamp")


class WindowTraffic(Scenario):
    """Reads and writes of random taps while the engine adapts."""

    windows = 900
    enable_prob = 0.7
    qualify_prob = 0.6

    def pair_map(self, rng, window):
        return rng.sample(range(m.NUM_PAIRS), m.NUM_PAIRS)

    # REF_PAIR only changes while the sequencer is idle
    def ref_pair(self, rng, window):
        return 1

    def unmapped(self, rng):
        return rng.choice([
            (rng.randrange(m.NUM_PAIRS) << 8) + rng.randrange(m.EC_TAPS, 256),
            m.WINDOW_NEXT + (rng.randrange(m.NUM_NEXT, 16) << 6) + rng.randrange(64),
            m.WINDOW_NEXT + (rng.randrange(m.NUM_NEXT) << 6) + rng.randrange(m.NEXT_TAPS, 64),
            m.WINDOW_DFE + (rng.randrange(m.NUM_PAIRS) << 5) + rng.randrange(m.DFE_TAPS, 32),
            rng.randrange(m.WINDOW_END, 1 << INDEX_W),
        ])

    def tap_access(self, rng, bench, tap, write):
        index = m.window_index(tap.kind, tap.owner, tap.index, bench.pair_map)
        return write, index, rng.getrandbits(32), 0

    def access(self, rng, bench):
        if rng.random() < 0.3:
            return False, 0, 0, rng.choice([1, 2, 5])
        if rng.random() < 0.08:
            return rng.random() < 0.5, self.unmapped(rng), rng.getrandbits(32), 0
        if rng.random() < 0.05:
            pair = rng.randrange(m.NUM_PAIRS)
            tap = bench.tap_by_key[("ffe", pair, rng.choice([m.FFE_MAIN_TAP, m.FFE_PRE_TAP]))]
            return self.tap_access(rng, bench, tap, True)
        return self.tap_access(rng, bench, rng.choice(bench.taps), rng.random() < 0.5)


@cocotb.test()
async def window_collisions(dut):
    bench = Bench(dut, WindowTraffic(), seed=7)
    await bench.run()
    bench.require("read", "write_over_update", "write_over_disabled", "write_over_unqualified",
                  "unmapped", "refused", "write_echo", "write_ffe", "write_next", "write_dfe")


class WriteThenRead(WindowTraffic):
    """Every write is read back at once, so held taps must return it exactly."""

    last = None

    def access(self, rng, bench):
        if self.last is not None:
            tap, self.last = self.last, None
            return self.tap_access(rng, bench, tap, False)
        tap = rng.choice(bench.taps)
        if m.refused(tap, bench.ref_pair):
            return self.tap_access(rng, bench, tap, False)
        self.last = tap
        return self.tap_access(rng, bench, tap, True)


class Frozen(WriteThenRead):
    """Every group frozen, as FREEZE or the DFE in export leaves it."""

    enable_prob = 0.0
    qualify_prob = 1.0


@cocotb.test()
async def window_frozen_groups(dut):
    bench = Bench(dut, Frozen(), seed=8)
    await bench.run()
    bench.require("read", "readback_written", "write_over_disabled")


class Unqualified(WriteThenRead):
    """Every group on but no error qualified, as in a clip freeze or quiet."""

    enable_prob = 1.0
    qualify_prob = 0.0


@cocotb.test()
async def window_unqualified(dut):
    bench = Bench(dut, Unqualified(), seed=9)
    await bench.run()
    bench.require("read", "readback_written", "write_over_unqualified")


class Restarts(WindowTraffic):
    """Restarts in every round phase, after the first of which the groups stay off as in AGC."""

    windows = 200
    enable_prob = 1.0
    qualify_prob = 1.0
    restart_windows = tuple(range(41, 190, 21))

    def restart(self, rng, window):
        return window in self.restart_windows

    def new_enable(self, window):
        return window < self.restart_windows[0]


@cocotb.test()
async def restart_clear(dut):
    scenario = Restarts()
    bench = Bench(dut, scenario, seed=10)
    original = bench.new_window

    def new_window(window):
        original(window)
        if not scenario.new_enable(window):
            for group, (_, mu, lam) in bench.ctrl.items():
                bench.ctrl[group] = (0, mu, lam)
            bench.drive_window()

    bench.new_window = new_window
    await bench.run()
    bench.require("restart", "clear", "write_in_clear", "read")
    # After the last clear only window writes may have left a tap nonzero
    left = [t for t in bench.taps if bench.regs[t] != 0 and not t.fixed(bench.ref_pair) and
            t not in bench.window_written]
    assert not left, f"taps not cleared: {left[:5]}"


class Realignments(WindowTraffic):
    """Window traffic and restarts around realignments.

    The first two realignments come nineteen windows apart, the closest the
    follower allows. Restarts fall in the window of a realignment and up to three
    windows after it in every round phase, the latest shift a restart can
    meet. Writes are preferred near a realignment so that many of them wait a
    round."""

    windows = 700
    enable_prob = 0.8
    qualify_prob = 0.8
    realignments = (19, 40) + tuple(range(63, 680, 23))
    restart_windows = (86, 133, 180, 227, 270, 319, 363, 410, 457, 500, 547, 594)

    def restart(self, rng, window):
        return window in self.restart_windows

    def access(self, rng, bench):
        near = any(c - 4 <= bench.window <= c + 3 for c in self.realignments)
        if near and rng.random() < 0.9:
            bench.stats["access_near_shift"] += 1
            tap = rng.choice(bench.taps)
            write = rng.random() < 0.75 and not m.refused(tap, bench.ref_pair)
            return self.tap_access(rng, bench, tap, write)
        return super().access(rng, bench)


@cocotb.test()
async def window_realign(dut):
    bench = Bench(dut, Realignments(), seed=11)
    await bench.run()
    bench.require("write_carried", "read_near_shift", "realign_blocked",
                  "write_over_update", "write_in_clear", "clear")


class AlignMoves(WindowTraffic):
    """Window traffic around alignment moves, which carry the FFE and DFE
    writes of the moving pair in windows T_d + 1 and T_d + 2 to the next round.
    Decisions fall in every round phase, next to a realignment and next to
    restarts, and cycle over the pairs other than the reference pair."""

    windows = 500
    enable_prob = 0.8
    qualify_prob = 0.8
    align_decisions = tuple((d, (0, 2, 3)[i % 3])
                            for i, d in enumerate((10, 17) + tuple(range(31, 480, 13))))
    realignments = (120, 300)
    restart_windows = (70, 201, 355)

    def restart(self, rng, window):
        return window in self.restart_windows

    def near(self, window):
        return any(d - 2 <= window <= d + 3 for d, _ in self.align_decisions)

    def pick_tap(self, rng, bench):
        return rng.choice(bench.taps)

    def access(self, rng, bench):
        if self.near(bench.window) and rng.random() < 0.9:
            bench.stats["access_near_move"] += 1
            tap = self.pick_tap(rng, bench)
            write = rng.random() < 0.75 and not m.refused(tap, bench.ref_pair)
            return self.tap_access(rng, bench, tap, write)
        return super().access(rng, bench)


@cocotb.test()
async def window_align(dut):
    bench = Bench(dut, AlignMoves(), seed=12)
    await bench.run()
    bench.require("write_carried", "align_carry", "access_near_move", "write_over_update",
                  "read", "write_ffe", "canceller_passed_move", "pair_passed_move")


class MovesFourApart(AlignMoves):
    """Two pairs decide moves four windows apart, so a write carried by the
    first move meets the second one in its next slot and must not wait again.
    Some moves share their carry windows with a realignment."""

    windows = 420
    align_decisions = tuple(
        (d + offset, pair)
        for d, pairs in zip(range(10, 380, 31), [(0, 2), (3, 0), (2, 3)] * 5)
        for offset, pair in zip((0, 4), pairs))
    realignments = (40, 102, 226)
    restart_windows = ()

    def near(self, window):
        return any(d - 2 <= window <= d + 7 for d, _ in self.align_decisions)

    # Mostly FFE and DFE taps of the pairs that move next
    def pick_tap(self, rng, bench):
        moving = {p for d, p in self.align_decisions if d - 2 <= bench.window <= d + 3}
        taps = [t for t in bench.taps if t.kind in ("ffe", "dfe") and t.owner in moving]
        if taps and rng.random() < 0.8:
            return rng.choice(taps)
        return rng.choice(bench.taps)


class RefPairAhead(WindowTraffic):
    """REF_PAIR changes every PERIOD windows in the copy, and the register
    holds the new value one window earlier, as after a CTRL write that ends at
    the edge before that window. Precursor writes start in that window and in
    the five after a change, so every access ends before the next change."""

    windows = 300
    PERIOD = 12
    ORDER = (0, 1, 0, 2, 1, 3, 2, 0, 3, 1)

    def schedule(self, window):
        return self.ORDER[max(window, 0) // self.PERIOD % len(self.ORDER)]

    def ref_pair(self, rng, window):
        return self.schedule(window)

    def request_ref_pair(self, bench):
        return self.schedule(bench.window + 1)

    def access(self, rng, bench):
        if bench.window < 0 or (bench.window + 1) % self.PERIOD > 5:
            return False, 0, 0, 1
        pairs = {bench.ref_pair, self.request_ref_pair(bench)}
        if rng.random() < 0.8:
            pair = rng.choice(sorted(pairs))
            tap = bench.tap_by_key[("ffe", pair, m.FFE_PRE_TAP)]
            return self.tap_access(rng, bench, tap, rng.random() < 0.85)
        return self.tap_access(rng, bench, rng.choice(bench.taps), rng.random() < 0.5)


@cocotb.test()
async def window_ref_pair_ahead(dut):
    """A precursor write is refused by the REF_PAIR of its first request
    cycle, not by the configuration copy held then."""
    bench = Bench(dut, RefPairAhead(), seed=14)
    await bench.run()
    bench.require("pinned_ahead_of_copy", "released_ahead_of_copy", "refused", "write_ffe",
                  "read")


@cocotb.test()
async def window_moves_four_apart(dut):
    scenario = MovesFourApart()
    for pair in range(m.NUM_PAIRS):
        own = [d for d, p in scenario.align_decisions if p == pair]
        assert all(b - a >= m.ALIGN_BLOCK_LAST + 1 for a, b in zip(own, own[1:])), pair
    bench = Bench(dut, scenario, seed=13)
    await bench.run()
    bench.require("write_carried", "carried_past_move", "pair_passed_move",
                  "canceller_passed_move", "pair_passed_line", "write_dfe", "write_ffe")
