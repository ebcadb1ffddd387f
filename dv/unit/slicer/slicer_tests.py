"""lor_slicer unit tests against the symbol-level model."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

from slicer_model import (AGC, ANNOUNCE_LEAD, COEF_W, DATA, DATA_MODE, DFE, DFE_LANES, DFE_TAPS,
                          DFE_FRACTION, DFE_W, ECHO, EXPORT, FFE, IDLE, LAT_PCS, NEXT, NUM_PAIRS, QUIET,
                          REBUILD_SHIFT, REFRESH, RESIDUAL, SKEW_MAX, SOFT_W, TRAINING, DfeTaps,
                          SlicerModel, realign_blocked, rnd, sat, to_signed)

FIELDS = [("soft", "out_soft_o", SOFT_W), ("unreduced", "out_unreduced_o", SOFT_W),
          ("rebuilt", "out_rebuilt_o", SOFT_W), ("err", "out_err_o", SOFT_W),
          ("dec", "out_dec_o", 5), ("sign", "out_sign_o", 1), ("impulse", "out_impulse_o", 1),
          ("erasure", "out_erasure_o", 1), ("qualify", "out_qualify_o", 1),
          ("valid", "out_valid_o", 1)]
SIGNED_FIELDS = {"soft", "unreduced", "rebuilt", "err", "dec"}


class Scenario:
    """Inputs of every window, indexed by window number."""

    def __init__(self, states, skews=(0, 0, 0, 0), threshold=0):
        self.windows = len(states)
        self.state = list(states)
        self.soft = [[0] * NUM_PAIRS for _ in states]
        self.clip = [[0] * NUM_PAIRS for _ in states]
        self.hold = [0] * self.windows
        self.threshold = [threshold] * self.windows
        self.skews = [list(skews) for _ in states]
        self.writes = {}
        self.realignments = set()
        # Alignment a_p held in every window, the pairs whose block is held
        # and the moves that act at the edge ending a window
        self.aligns = [[0] * NUM_PAIRS for _ in states]
        self.align_block = [[0] * NUM_PAIRS for _ in states]
        self.moves = {}
        # later and undo of the pairs without a move, which must not matter
        self.stray = {}

    def preload(self, rng, first_window, tap_range):
        """Write every DFE tap once through the update port, in four windows.

        The range of each pair is in soft units, and the stated taps carry
        DFE_FRACTION more bits."""
        def draw(lane):
            top = tap_range[lane // 2] << DFE_FRACTION
            return rng.randrange(-top, top)
        self.load(rng, first_window, draw)

    def load(self, rng, first_window, stated_of_lane, lanes=range(DFE_LANES)):
        """Write every tap of the lanes once with the stated value the lane's
        function gives and random guard bits."""
        for w in range(first_window, first_window + 4):
            for slot in range(3):
                self.writes[(w, slot)] = {lane: stated_of_lane(lane) << 8 | rng.randrange(256)
                                          for lane in lanes}

    def first_data_window(self):
        return self.state.index(DATA)

    def switch_index(self, pair):
        t_a = self.first_data_window() - 1
        return (t_a + ANNOUNCE_LEAD - LAT_PCS - min(self.skews[t_a][pair], SKEW_MAX)
                + self.aligns[t_a][pair])


def field(value, pair, width, signed):
    raw = (value >> (pair * width)) & ((1 << width) - 1)
    return to_signed(raw, width) if signed else raw


def pack(values, width):
    word = 0
    for i, v in enumerate(values):
        word |= (v & ((1 << width) - 1)) << (i * width)
    return word


class Bench:
    def __init__(self, dut, scenario):
        self.dut = dut
        self.sc = scenario
        self.model = SlicerModel()
        self.taps = DfeTaps()
        self.checks = 0
        self.errors = []
        self.seen = []
        self.mode_count = {}
        self.block_count = [0, 0]
        self.qualify_seen = {}
        # Model registers right before and after the moves of every window edge
        self.before_moves = {}
        self.after_moves = {}

    def error(self, text):
        if len(self.errors) < 20:
            self.dut._log.error(text)
        self.errors.append(text)

    def compare(self, label, expected, seen):
        self.checks += 1
        if expected != seen:
            self.error(f"{label}: expected {expected}, seen {seen}")

    async def reset(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_i, 10, "ns").start())
        dut.rst_ni.value = 0
        for name in ("tb_slot_i", "tb_phase_i", "tb_win_edge_i", "tb_run_i", "cfg_skew_i",
                     "cfg_impulse_threshold_i", "seq_state_i", "seq_hold_i", "realign_valid_i",
                     "soft_i", "clip_block_i", "coef_i", "wen_i", "align_pair_i", "align_block_i",
                     "align_apply_i", "align_later_i", "align_undo_i"):
            getattr(dut, name).value = 0
        for _ in range(3):
            await RisingEdge(dut.clk_i)

    def drive(self, window, slot):
        dut, sc = self.dut, self.sc
        w = max(window, 0)
        live = window >= 0
        dut.tb_slot_i.value = slot
        dut.tb_phase_i.value = window % 4
        dut.tb_win_edge_i.value = int(slot == 2)
        dut.tb_run_i.value = int(live)
        dut.cfg_skew_i.value = pack(sc.skews[w] if live else [0] * NUM_PAIRS, 4)
        dut.cfg_impulse_threshold_i.value = sc.threshold[w] if live else 0
        dut.seq_state_i.value = sc.state[w] if live else IDLE
        dut.seq_hold_i.value = sc.hold[w] if live else 0
        dut.realign_valid_i.value = int(window in sc.realignments)
        moves = sc.moves.get(window, {})
        dut.align_pair_i.value = pack(sc.aligns[w] if live else [0] * NUM_PAIRS, 2)
        dut.align_block_i.value = pack(sc.align_block[w] if live else [0] * NUM_PAIRS, 1)
        dut.align_apply_i.value = pack([int(p in moves) for p in range(NUM_PAIRS)], 1)
        stray_later, stray_undo = sc.stray.get(window, ([0] * NUM_PAIRS, [0] * NUM_PAIRS))
        dut.align_later_i.value = pack([int(moves[p] >= 0) if p in moves else stray_later[p]
                                        for p in range(NUM_PAIRS)], 1)
        dut.align_undo_i.value = pack([int(moves[p] == 0) if p in moves else stray_undo[p]
                                       for p in range(NUM_PAIRS)], 1)
        dut.soft_i.value = pack(sc.soft[w] if live else [0] * NUM_PAIRS, SOFT_W)
        dut.clip_block_i.value = pack(sc.clip[w] if live else [0] * NUM_PAIRS, 1)
        writes = sc.writes.get((window, slot), {})
        dut.coef_i.value = pack([writes.get(lane, 0) for lane in range(DFE_LANES)], COEF_W)
        dut.wen_i.value = pack([int(lane in writes) for lane in range(DFE_LANES)], 1)
        return writes

    def check_outputs(self, window, expected):
        dut, sc = self.dut, self.sc
        values = {port: int(getattr(dut, port).value) for _, port, _ in FIELDS}
        hist = int(dut.dec_hist_o.value)
        qualify = int(dut.qualify_o.value)
        blocked = realign_blocked(window, sc.realignments)
        self.compare(f"window {window} slc_mon_realign_block", int(blocked),
                     int(dut.realign_block_o.value))
        self.compare(f"window {window} slc_mon_align_block", pack(sc.align_block[window], 1),
                     int(dut.align_block_o.value))
        for p in range(NUM_PAIRS):
            exp = expected[p]
            for key, port, width in FIELDS:
                seen = field(values[port], p, width, key in SIGNED_FIELDS)
                self.compare(f"window {window} pair {p} {key}", exp[key], seen)
            seen_hist = [(hist >> (p * DFE_TAPS + k)) & 1 for k in range(DFE_TAPS)]
            self.compare(f"window {window} pair {p} dec_hist", exp["dec_hist"], seen_hist)
            exp_q = (exp["qualify"] & (1 - sc.clip[window][p]) & (1 - sc.hold[window]) &
                     (1 - blocked) & (1 - sc.align_block[window][p]))
            self.compare(f"window {window} pair {p} slc_all_qualify", exp_q, (qualify >> p) & 1)
            self.qualify_seen[(window, p)] = (qualify >> p) & 1
            if exp["qualify"] and not sc.clip[window][p] and not sc.hold[window]:
                self.block_count[blocked] += 1
            key = (exp["mode"], exp["qualify"], exp["impulse"])
            self.mode_count[key] = self.mode_count.get(key, 0) + 1
            seen_out = {k: field(values[port], p, width, k in SIGNED_FIELDS)
                        for k, port, width in FIELDS}
            seen_out["dec_hist"] = seen_hist
            self.seen.append((window - 9, p, seen_out))

    def check_readback(self, window, slot):
        coef = int(self.dut.coef_o.value)
        for lane in range(DFE_LANES):
            seen = (coef >> (lane * COEF_W)) & ((1 << COEF_W) - 1)
            exp = self.taps.present(lane, window % 4, slot)
            self.compare(f"window {window} slot {slot} lane {lane} readback", exp, seen)

    async def run(self):
        sc = self.sc
        await self.reset()
        snapshots = {}
        expected = {}
        self.drive(-1, 0)
        self.dut.rst_ni.value = 1
        for cycle in range(3 * (sc.windows + 1)):
            window, slot = cycle // 3 - 1, cycle % 3
            if cycle:
                await RisingEdge(self.dut.clk_i)
                writes = self.drive(window, slot)
            else:
                writes = {}
            if slot == 0:
                snapshots[window] = self.taps.stated()
            await FallingEdge(self.dut.clk_i)
            if window >= 0:
                self.check_readback(window, slot)
            if slot == 0 and window >= 0:
                self.check_outputs(window, expected.pop(window - 1))
            if slot == 2:
                w = max(window, 0)
                live = window >= 0
                expected[window] = self.model.slice(
                    window, sc.state[w] if live else IDLE,
                    sc.soft[w] if live else [0] * NUM_PAIRS,
                    snapshots.get(window - 1, [[0] * DFE_TAPS] * NUM_PAIRS),
                    sc.skews[w] if live else [0] * NUM_PAIRS, sc.threshold[w] if live else 0,
                    sc.aligns[w] if live else [0] * NUM_PAIRS)
            for lane, word in writes.items():
                self.taps.write(lane, window % 4, slot, word)
            # A move acts at the window edge, after the write-backs landing
            # there. Step 0 is a return.
            if slot == 2 and window in sc.moves:
                self.before_moves[window] = [list(regs) for regs in self.taps.regs]
                for p, step in sc.moves[window].items():
                    if step < 0:
                        self.taps.move_earlier(p)
                    elif step == 0:
                        self.taps.give_back(p)
                self.after_moves[window] = [list(regs) for regs in self.taps.regs]

    def finish(self, minimum=None):
        self.dut._log.info(f"{self.checks} comparisons, {len(self.errors)} mismatches, "
                           f"modes seen {sorted(self.mode_count.items())}")
        assert self.checks > 0, "nothing was compared"
        assert not self.errors, f"{len(self.errors)} mismatches, first: {self.errors[0]}"
        for key, count in (minimum or {}).items():
            got = sum(v for k, v in self.mode_count.items() if all(
                a is None or a == b for a, b in zip(key, k)))
            assert got >= count, f"only {got} results of kind {key}, wanted {count}"


def states_from(plan):
    states = []
    for state, count in plan:
        states += [state] * count
    return states


@cocotb.test()
async def modulo_corners(dut):
    """PAM-16 slicing at the outermost levels and at every wrap point."""
    rng = random.Random(11)
    corners = [-1024, -1023, -1000, -961, -960, -959, -897, -896, -895, -129, -128, -127,
               -65, -64, -63, -1, 0, 1, 63, 64, 65, 127, 128, 895, 896, 959, 960, 961, 1000,
               1023]
    values = []
    for wrap in range(-4, 4):
        values += [sat(2048 * wrap + c, SOFT_W) for c in corners]
    values += [-8192, -8191, -8129, -8128, -8127, 8127, 8128, 8129, 8191, -7168, 7167]
    values += [rng.randrange(-8192, 8192) for _ in range(100)]
    start = 70
    states = states_from([(IDLE, 6), (FFE, 14), (DATA, start - 20 + len(values) + 4)])
    sc = Scenario(states, skews=(12, 12, 12, 12))
    sc.preload(rng, 1, [2048, 2048, 64, 1])
    for i, v in enumerate(values):
        for p in range(NUM_PAIRS):
            sc.soft[start + i][p] = values[(i + 7 * p) % len(values)]
    bench = Bench(dut, sc)
    await bench.run()
    # The corners start after the switch window of every pair
    assert all(sc.switch_index(p) + 8 + 24 <= start for p in range(NUM_PAIRS))
    bench.finish({(DATA_MODE, 1, None): 4 * len(values)})


@cocotb.test()
async def dfe_training(dut):
    """Training decisions and errors with random taps loaded and updated through the port."""
    rng = random.Random(23)
    states = states_from([(IDLE, 8), (ECHO, 10), (FFE, 150), (NEXT, 100), (DFE, 150)])
    sc = Scenario(states)
    sc.preload(rng, 0, [2048, 256, 64, 16])
    for w in range(len(states)):
        for p in range(NUM_PAIRS):
            kind = rng.random()
            if kind < 0.7:
                sc.soft[w][p] = rng.choice((-512, 512)) + rng.randrange(-400, 400)
            elif kind < 0.9:
                sc.soft[w][p] = rng.randrange(-8192, 8192)
            else:
                sc.soft[w][p] = rng.choice((-8192, 8191, 0, -1))
    # Random updates while training, to check which tap values each index uses
    for w in range(30, len(states) - 10):
        for slot in range(3):
            lanes = {lane: rng.randrange(1 << COEF_W) for lane in range(DFE_LANES)
                     if rng.random() < 0.3}
            if lanes:
                sc.writes[(w, slot)] = lanes
    bench = Bench(dut, sc)
    await bench.run()
    bench.finish({(TRAINING, 1, 0): 4 * 380})


@cocotb.test()
async def dfe_sum_extremes(dut):
    """Training with the DFE sum at both ends of its range and with taps below one soft unit.

    Pair 0 holds every tap at the most negative stated value, so with all
    decisions +1 the sum sits at -24 * 8192. Pair 1 first decides -1 on
    negative input with zero taps and then gets the same taps, which holds the
    sum at +24 * 8192. Pair 2 has tap 1 at half a soft unit, small fractions
    elsewhere and input near zero, where the rounding of the sum decides.
    Pair 3 has random full-range taps."""
    rng = random.Random(29)
    states = states_from([(IDLE, 8), (FFE, 40), (DFE, 160)])
    sc = Scenario(states)
    low = -(1 << (DFE_W - 1))

    def first_load(lane):
        if lane < 2:
            return low
        if lane < 4:
            return 0
        if lane < 6:
            return rng.randrange(-3, 4)
        return rng.randrange(low, -low)

    sc.load(rng, 0, first_load)
    first = next(w for w in range(4) if DfeTaps.lane_tap(4, (w - 1) % 4, 0) == (2, 0))
    sc.writes[(first, 0)][4] = 2 << 8 | rng.randrange(256)
    sc.load(rng, 60, lambda lane: low, lanes=(2, 3))
    for w in range(len(states)):
        sc.soft[w][0] = rng.randrange(-8192, 8192)
        sc.soft[w][1] = rng.randrange(-8192, 0) if w < 60 else rng.randrange(-8192, 8192)
        sc.soft[w][2] = rng.randrange(-3, 3)
        sc.soft[w][3] = rng.choice((rng.randrange(-8192, 8192), rng.choice((-8192, 8191))))
    bench = Bench(dut, sc)
    await bench.run()
    bench.finish({(TRAINING, 1, 0): 4 * 150})
    stats = bench.model.stats
    dut._log.info(f"training sum coverage {stats}")
    assert stats["sum_low"] >= 100, f"only {stats['sum_low']} sums at the bottom of the range"
    assert stats["sum_high"] >= 100, f"only {stats['sum_high']} sums at the top of the range"
    assert stats["tie"] >= 50, f"only {stats['tie']} rounding ties"
    assert stats["rounding_decides"] >= 10, \
        f"only {stats['rounding_decides']} decisions set by the rounding of the sum"


async def switch_case(dut, plan, skews, seed):
    rng = random.Random(seed)
    states = states_from(plan)
    sc = Scenario(states, skews=skews)
    sc.preload(rng, 0, [64, 64, 64, 64])
    for w in range(len(states)):
        sc.hold[w] = int(states[w] in (QUIET, REFRESH))
        for p in range(NUM_PAIRS):
            sc.soft[w][p] = rng.randrange(-1500, 1500)
    bench = Bench(dut, sc)
    await bench.run()
    return sc, bench


@cocotb.test()
async def data_switch_per_pair(dut):
    """Each pair switches to data at its own index and skips the switch window."""
    plan = [(IDLE, 4), (AGC, 4), (ECHO, 6), (FFE, 6), (NEXT, 4), (DFE, 4), (EXPORT, 10),
            (DATA, 90), (QUIET, 8), (REFRESH, 8), (DATA, 30)]
    skews = (0, 5, 12, 15)
    sc, bench = await switch_case(dut, plan, skews, 31)
    bench.finish({(DATA_MODE, 0, 0): 4 * 24, (DATA_MODE, 1, None): 100})
    # The first data index of every pair against the announcement rule
    for p in range(NUM_PAIRS):
        n_p = sc.switch_index(p)
        modes = {n: out for n, q, out in bench.seen if q == p}
        assert modes[n_p - 1]["dec"] in (8, -8), f"pair {p} left training early"
        assert modes[n_p]["dec"] % 2 == 1, f"pair {p} did not switch at index {n_p}"
        assert all(modes[n]["qualify"] == 0 for n in range(n_p, n_p + 24)), \
            f"pair {p} qualified inside its switch window"
        assert modes[n_p + 24]["qualify"] == 1, f"pair {p} still blocked after its switch window"


@cocotb.test()
async def retrain_in_switch_window(dut):
    """A retrain to echo before the switch windows end leaves the rest of them unqualified."""
    plan = [(IDLE, 4), (AGC, 4), (ECHO, 6), (FFE, 6), (NEXT, 4), (DFE, 4), (EXPORT, 10),
            (DATA, 30), (ECHO, 40)]
    skews = (0, 5, 12, 15)
    sc, bench = await switch_case(dut, plan, skews, 41)
    bench.finish({(RESIDUAL, 0, 0): 40})
    retrain = sc.state.index(ECHO, sc.first_data_window())
    for p in range(NUM_PAIRS):
        n_p = sc.switch_index(p)
        modes = {n: out for n, q, out in bench.seen if q == p}
        residual = range(retrain - 8, n_p + 24)
        assert len(residual) > 0, f"pair {p} left its switch window before the retrain"
        assert all(modes[n]["qualify"] == 0 for n in residual), \
            f"pair {p} qualified a residual error inside its switch window"
        assert modes[n_p + 24]["qualify"] == 1, f"pair {p} still blocked after its switch window"


@cocotb.test()
async def data_switch_through_quiet(dut):
    """Quiet before the switch and SKEW writes after the announcement move no switch."""
    plan = [(IDLE, 4), (ECHO, 4), (FFE, 8), (EXPORT, 6), (DATA, 6), (QUIET, 5), (REFRESH, 6),
            (DATA, 70)]
    states = states_from(plan)
    first_data = states.index(DATA)
    skews = [(13, 1, 6, 2) if w < first_data - 2 else (3, 0, 12, 7) if w < first_data else
             (0, 12, 1, 15) for w in range(len(states))]

    rng = random.Random(37)
    sc = Scenario(states)
    sc.skews = [list(d) for d in skews]
    sc.preload(rng, 0, [64, 64, 64, 64])
    for w in range(len(states)):
        sc.hold[w] = int(states[w] in (QUIET, REFRESH))
        for p in range(NUM_PAIRS):
            sc.soft[w][p] = rng.randrange(-1500, 1500)
    bench = Bench(dut, sc)
    await bench.run()
    bench.finish({(DATA_MODE, 0, 0): 4 * 24})
    for p in range(NUM_PAIRS):
        n_p = sc.switch_index(p)
        seen = {n: out for n, q, out in bench.seen if q == p}
        assert seen[n_p - 1]["dec"] in (8, -8) and seen[n_p]["dec"] not in (8, -8, 0), \
            f"pair {p} did not switch at index {n_p}"


@cocotb.test()
async def impulse_and_qualify(dut):
    """Impulse threshold, residual qualify in echo only, clip block and hold.

    Large residual-mode errors in echo stay qualified, because they are never
    impulses."""
    rng = random.Random(41)
    plan = [(IDLE, 12), (AGC, 20), (ECHO, 60), (FFE, 60), (EXPORT, 20), (DATA, 120)]
    states = states_from(plan)
    sc = Scenario(states, skews=(2, 9, 0, 12), threshold=300)
    sc.preload(rng, 0, [128, 128, 128, 128])
    for w in range(len(states)):
        if w > 170:
            sc.threshold[w] = 40
        if 120 <= w < 130:
            sc.threshold[w] = 0
        if 130 <= w < 138:
            sc.threshold[w] = 8192
        sc.hold[w] = int(rng.random() < 0.1)
        for p in range(NUM_PAIRS):
            sc.clip[w][p] = int(rng.random() < 0.15)
            if 130 <= w < 138:
                sc.soft[w][p] = rng.choice((-8192, 8191, -7700, 7700))
            elif states[w] == ECHO:
                sc.soft[w][p] = rng.randrange(-450, 450)
            else:
                sc.soft[w][p] = rng.choice((-512, 512)) + rng.randrange(-600, 600)
    bench = Bench(dut, sc)
    await bench.run()
    bench.finish({(TRAINING, 0, 1): 20, (DATA_MODE, 0, 1): 20, (TRAINING, 1, 0): 20,
                  (DATA_MODE, 1, 0): 20, (0, 1, 0): 4 * 30, (0, 0, 0): 4 * 30})


def precoder_channel(sc, rng, taps, first_index):
    """Partner transmit symbols and the soft values they produce.

    The partner sends +1 before training, random PAM-2 in training and
    Tomlinson-Harashima precoded PAM-16 from each pair's switch index on. The
    channel is 1 + sum b_k z^-k at the slicer input, with a little noise."""
    sent = {}
    for p in range(NUM_PAIRS):
        n_p = sc.switch_index(p)
        history = [512] * DFE_TAPS
        sent[p] = {}
        b = taps[p]
        for n in range(-9, sc.windows - 8):
            tail = rnd(sum(b[k] * history[k] for k in range(DFE_TAPS)), REBUILD_SHIFT)
            if n >= n_p:
                level = 64 * (2 * rng.randrange(16) - 15)
                x = ((level - tail + 1024) & 2047) - 1024
            elif n >= first_index:
                x = rng.choice((-512, 512))
            else:
                x = 512
            sent[p][n] = x
            history = [x] + history[:-1]
            if n + 8 >= 0:
                sc.soft[n + 8][p] = sat(x + tail + rng.randrange(-60, 61), SOFT_W)
    return sent


@cocotb.test()
async def rebuild_against_precoder(dut):
    """Rebuilt symbols equal what a Tomlinson-Harashima precoder sent."""
    rng = random.Random(53)
    plan = [(IDLE, 6), (ECHO, 10), (FFE, 30), (NEXT, 10), (DFE, 10), (EXPORT, 10), (DATA, 330)]
    states = states_from(plan)
    sc = Scenario(states, skews=(3, 0, 9, 12))
    sc.preload(rng, 0, [64, 64, 64, 64])
    # Taps as the model will state them, to drive the channel
    taps = DfeTaps()
    for (window, slot), lanes in sorted(sc.writes.items()):
        for lane, word in lanes.items():
            taps.write(lane, window % 4, slot, word)
    stated = taps.stated()
    sent = precoder_channel(sc, rng, stated, states.index(FFE) - 8)
    bench = Bench(dut, sc)
    await bench.run()
    bench.finish({(DATA_MODE, 1, 0): 4 * 250})
    checked = 0
    for n, p, out in bench.seen:
        if n >= sc.switch_index(p):
            assert out["rebuilt"] == sent[p][n], \
                f"pair {p} index {n}: rebuilt {out['rebuilt']}, precoder sent {sent[p][n]}"
            checked += 1
        elif n >= states.index(FFE) - 8 + DFE_TAPS:
            assert out["rebuilt"] == sent[p][n], f"pair {p} index {n}: training decision wrong"
    assert checked >= 4 * 250, f"only {checked} rebuilt symbols checked"


@cocotb.test()
async def realign_block(dut):
    """Qualify is low in windows C + 2 to C + 44 of every realignment held in window C.

    One realignment stands alone and two pairs of them come 19 windows apart,
    the closest the follower allows, so their blocks overlap."""
    rng = random.Random(61)
    plan = [(IDLE, 6), (ECHO, 10), (FFE, 250), (EXPORT, 10), (DATA, 150)]
    states = states_from(plan)
    sc = Scenario(states, skews=(0, 4, 8, 12))
    sc.preload(rng, 0, [64, 64, 64, 64])
    alone = 30
    sc.realignments = {alone, 120, 139, 250, 269, 330}
    for w in range(len(states)):
        for p in range(NUM_PAIRS):
            sc.soft[w][p] = rng.choice((-512, 512)) + rng.randrange(-300, 300)
            if w > 100:
                sc.clip[w][p] = int(rng.random() < 0.05)
        if w > 100:
            sc.hold[w] = int(rng.random() < 0.05)
    bench = Bench(dut, sc)
    await bench.run()
    bench.finish({(TRAINING, 1, 0): 4 * 200, (DATA_MODE, 1, 0): 4 * 50})
    assert bench.block_count[1] >= 4 * 150, f"only {bench.block_count[1]} errors blocked"
    assert bench.block_count[0] >= 4 * 150, f"only {bench.block_count[0]} errors passed"
    # The edges of the lone block, from the shift window S = C + 4 of the specification
    shift = alone + 4
    for window, want in ((shift - 3, 1), (shift - 2, 0), (shift + 40, 0), (shift + 41, 1)):
        for p in range(NUM_PAIRS):
            seen = bench.qualify_seen[(window, p)]
            assert seen == want, f"window {window} pair {p}: qualify {seen}, expected {want}"


@cocotb.test()
async def align_moves(dut):
    """Alignment moves in training: a move by -1 starts DFE tap 1 at the training
    level and moves the other taps one place along after the write-backs of the
    same edge, a move by +1 leaves the taps, and the block drops qualify."""
    rng = random.Random(71)
    plan = [(IDLE, 4), (ECHO, 6), (FFE, 300), (NEXT, 100)]
    states = states_from(plan)
    sc = Scenario(states, skews=(0, 3, 9, 12))
    sc.preload(rng, 0, [256, 256, 256, 256])
    counts = {"earlier": 0, "later": 0, "write_at_move": 0}
    for w in range(len(states)):
        for p in range(NUM_PAIRS):
            sc.soft[w][p] = rng.choice((-512, 512)) + rng.randrange(-400, 400)
            sc.align_block[w][p] = int(rng.random() < 0.2)
        if w > 20 and rng.random() < 0.15:
            pair = rng.randrange(NUM_PAIRS)
            step = rng.choice((1, -1))
            sc.moves[w] = {pair: step}
            counts["earlier" if step < 0 else "later"] += 1
        # Write-backs in the windows around the moves, some at the move edge
        if w > 20 and rng.random() < 0.3:
            slot = rng.randrange(3)
            lanes = rng.sample(range(DFE_LANES), rng.randrange(1, DFE_LANES + 1))
            sc.writes[(w, slot)] = {lane: rng.randrange(-(1 << 21), 1 << 21) & ((1 << COEF_W) - 1)
                                    for lane in lanes}
            if slot == 2 and w in sc.moves:
                counts["write_at_move"] += 1
    bench = Bench(dut, sc)
    await bench.run()
    bench.finish({(TRAINING, 1, 0): 4 * 200})
    dut._log.info(f"moves {counts}")
    assert min(counts.values()) >= 5, f"too few cases: {counts}"


@cocotb.test()
async def data_switch_with_alignment(dut):
    """Each pair switches at T_a + 32 - 12 - d_p + a_p with the SKEW and alignment of
    the announcement window, at both ends of the deskew range."""
    plan = [(IDLE, 4), (AGC, 4), (ECHO, 6), (FFE, 6), (NEXT, 4), (DFE, 4), (EXPORT, 10),
            (DATA, 90)]
    rng = random.Random(41)
    states = states_from(plan)
    sc = Scenario(states, skews=(0, 12, 0, 12))
    first_data = states.index(DATA)
    for w in range(len(states)):
        # The alignment of the announcement window counts, not a later one
        sc.aligns[w] = [-1, 1, 1, -1] if w < first_data else [0, 0, -1, 1]
        for p in range(NUM_PAIRS):
            sc.soft[w][p] = rng.randrange(-1500, 1500)
    sc.preload(rng, 0, [64, 64, 64, 64])
    bench = Bench(dut, sc)
    await bench.run()
    bench.finish({(DATA_MODE, 0, 0): 4 * 24})
    for p in range(NUM_PAIRS):
        n_p = sc.switch_index(p)
        seen = {n: out for n, q, out in bench.seen if q == p}
        assert seen[n_p - 1]["dec"] in (8, -8) and seen[n_p]["dec"] % 2 == 1, \
            f"pair {p} did not switch at index {n_p}"


def slice_kind(out):
    """Slicer mode of a seen result, from its decision."""
    if out["dec"] == 0:
        return RESIDUAL
    return DATA_MODE if out["dec"] % 2 else TRAINING


@cocotb.test()
async def dfe_history_after_data(dut):
    """Retrains after data mode and after a single echo window use the history as held.

    The history holds through data mode, so the first training index after a
    retrain reads a(m), a(m-1), .. of the last training index m, and the
    regressor of every data-mode index starts at a(m). In the second data
    episode pair 0 spends exactly one window in data mode. A single echo
    window sets the history to +1 right before training starts again."""
    rng = random.Random(83)
    plan = [(IDLE, 4), (ECHO, 6), (FFE, 40), (EXPORT, 10), (DATA, 45), (FFE, 40), (ECHO, 1),
            (FFE, 30), (EXPORT, 10), (DATA, 28), (FFE, 30), (EXPORT, 10), (DATA, 40), (ECHO, 1),
            (FFE, 30)]
    states = states_from(plan)
    sc = Scenario(states, skews=(0, 4, 9, 12))
    sc.preload(rng, 0, [256, 128, 64, 256])
    for w in range(len(states)):
        for p in range(NUM_PAIRS):
            if states[w] == DATA:
                sc.soft[w][p] = rng.randrange(-1500, 1500)
            else:
                sc.soft[w][p] = rng.choice((-512, 512)) + rng.randrange(-400, 400)
    bench = Bench(dut, sc)
    await bench.run()
    bench.finish({(TRAINING, 1, 0): 4 * 150, (DATA_MODE, None, 0): 4 * 30})

    # The regressor rule on the seen decisions, around every change of mode
    counts = {"data_to_training": 0, "single_data": 0, "residual_to_training": 0}
    for p in range(NUM_PAIRS):
        seen = {n: out for n, q, out in bench.seen if q == p}
        indices = sorted(n for n in seen if n >= 0)
        run = 0
        for n in indices[1:]:
            kind, before = slice_kind(seen[n]), slice_kind(seen[n - 1])
            if kind == DATA_MODE:
                run = run + 1 if before == DATA_MODE else 1
                held = seen[n - 1]["dec_hist"] if before == DATA_MODE else \
                    [seen[n - 1]["sign"]] + seen[n - 1]["dec_hist"][:-1]
                assert seen[n]["dec_hist"] == held, f"pair {p} index {n}: data-mode regressor"
            elif kind == TRAINING and before == DATA_MODE:
                counts["data_to_training"] += 1
                counts["single_data"] += run == 1
                assert seen[n]["dec_hist"] == seen[n - 1]["dec_hist"], \
                    f"pair {p} index {n}: first training regressor after data mode"
            elif kind == TRAINING and before == RESIDUAL:
                counts["residual_to_training"] += 1
                assert seen[n]["dec_hist"] == [0] * DFE_TAPS, \
                    f"pair {p} index {n}: first training regressor after residual mode"
    dut._log.info(f"mode changes {counts}")
    assert counts["data_to_training"] == 2 * NUM_PAIRS, f"mode changes {counts}"
    assert counts["single_data"] == 1, f"mode changes {counts}"
    assert counts["residual_to_training"] == 3 * NUM_PAIRS, f"mode changes {counts}"


@cocotb.test()
async def align_returns(dut):
    """Returns after moves by -1: taps 1 to 23 take the next tap after the
    write-backs of the return edge and tap 24 the copy kept at the move, with
    and without updates in between. Without updates the return gives back the
    taps the move started from."""
    rng = random.Random(79)
    plan = [(IDLE, 4), (ECHO, 6), (FFE, 400), (NEXT, 100)]
    states = states_from(plan)
    sc = Scenario(states, skews=(0, 3, 9, 12))
    sc.preload(rng, 0, [256, 256, 256, 256])
    counts = {"earlier": 0, "later": 0, "return": 0, "quiet": 0, "adapted": 0,
              "write_at_move": 0, "write_at_return": 0}
    pending = {}
    quiet_returns = []
    for w in range(len(states)):
        for p in range(NUM_PAIRS):
            sc.soft[w][p] = rng.choice((-512, 512)) + rng.randrange(-400, 400)
            sc.align_block[w][p] = int(rng.random() < 0.2)
        sc.stray[w] = ([rng.randrange(2) for _ in range(NUM_PAIRS)],
                       [rng.randrange(2) for _ in range(NUM_PAIRS)])
        if w <= 20 or w >= len(states) - 2:
            continue
        moves = {}
        for p in range(NUM_PAIRS):
            if p in pending:
                if pending[p]["due"] == w:
                    moves[p] = 0
            elif rng.random() < 0.05:
                moves[p] = rng.choice((1, -1, -1))
                if moves[p] < 0 and rng.random() < 0.8:
                    pending[p] = dict(start=w, due=min(w + rng.randrange(1, 40), len(states) - 3),
                                      quiet=rng.random() < 0.5)
        if moves:
            sc.moves[w] = moves
        # Updates, none to a pair between its move and a quiet return
        quiet_lanes = {lane for lane in range(DFE_LANES) for p in [lane // 2]
                       if p in pending and pending[p]["quiet"] and moves.get(p, 0) >= 0}
        free = [lane for lane in range(DFE_LANES) if lane not in quiet_lanes]
        # Most returns after updates also get one at their own edge
        edge_lanes = [2 * p + rng.randrange(2) for p, step in moves.items()
                      if step == 0 and not pending[p]["quiet"] and rng.random() < 0.7]
        if edge_lanes or (free and rng.random() < 0.5):
            slot = 2 if edge_lanes else rng.randrange(3)
            lanes = set(rng.sample(free, rng.randrange(1, len(free) + 1)) + edge_lanes)
            sc.writes[(w, slot)] = {lane: rng.randrange(-(1 << 21), 1 << 21) & ((1 << COEF_W) - 1)
                                    for lane in lanes}
            if slot == 2:
                for p, step in moves.items():
                    if any(lane // 2 == p for lane in lanes):
                        counts["write_at_move" if step else "write_at_return"] += 1
        for p, step in moves.items():
            counts["earlier" if step < 0 else "later" if step > 0 else "return"] += 1
            if step == 0:
                entry = pending.pop(p)
                counts["quiet" if entry["quiet"] else "adapted"] += 1
                if entry["quiet"]:
                    quiet_returns.append((p, entry["start"], w))
    bench = Bench(dut, sc)
    await bench.run()
    bench.finish({(TRAINING, 1, 0): 4 * 300})
    dut._log.info(f"moves {counts}")
    for p, start, end in quiet_returns:
        assert bench.after_moves[end][p] == bench.before_moves[start][p], \
            f"pair {p}: the return in window {end} does not undo the move in window {start}"
    assert min(counts.values()) >= 5, f"too few cases: {counts}"
