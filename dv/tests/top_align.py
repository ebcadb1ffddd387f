"""Symbol alignment moves on the reduced 1 m link, at deskew depths 0 and 12."""

import cocotb
from lortb import regmap, run_uvm_test
from lortb.pins import BenchError
from top_common import STATE_NAMES, check, program
from top_link import DATA, MIN_CORRECT, LinkTest, LinkWatch

FFE, NEXT = 3, 4
PAIRS = range(4)

# Echo, FFE and NEXT long enough for the reset steps to train every pair on 1 m,
# about 82,000 windows to export
ALIGN_STARTUP = {"DURATION_AGC": 2048, "DURATION_ECHO": 20000, "DURATION_FFE": 30000,
                 "DURATION_NEXT": 10000, "DURATION_DFE": 20000}

# Fast canceller and FFE steps with the timing loop never started (LOOP_START.TED 15),
# so the sampling phase stays where the channel has it at reset. About 13,550 windows
# to data. A shorter AGC state leaves the PGA high enough for the data-mode words to
# clip, and about 1.5 % of the outer levels are then decided wrong.
SHORT_STARTUP = {"DURATION_AGC": 1536, "DURATION_ECHO": 2000, "DURATION_FFE": 6000,
                 "DURATION_NEXT": 2000, "DURATION_DFE": 2000,
                 "GROUP_EC_HEAD": 0x0200_0305, "GROUP_EC_TAIL": 0x0200_0507,
                 "GROUP_NEXT": 0x0400_0507, "GROUP_FFE": 0x0300_0907,
                 "LOOP_START": 0x000F_0303, "TED_FREQ": 0, "TED_GEAR": 0, "TED_HOLD": 0}

# The short start-up with the timing loop running from the FFE state at slow gains
# (TED_KP 6, TED_KI 16) and no hold. The loop walks the phase about half a symbol
# earlier over the FFE state, slowly enough that the DFE and the gain keep the other
# pairs on the sample they first trained on.
PLUS_STARTUP = {**SHORT_STARTUP, "DURATION_FFE": 16000, "LOOP_START": 0x0003_0303,
                "LOOP_GAIN": 0x1006_060A}

# Lane offsets searched around the channel's cursor symbol
LANE_OFFSETS = range(-3, 4)


def align_ctrl(minus, dwell=4, plus=20, level=0, settle=0, enable=1):
    return enable | dwell << 4 | minus << 8 | level << 12 | plus << 16 | settle << 24


class AlignWatch:
    """Alignment of every pair as the model holds it, window by window."""

    def __init__(self, env):
        self.moves = []
        self.last = [0] * 4
        env.scoreboard.window_hooks.append(self.hook)

    def hook(self, run, window, out):
        align = regmap.align_of(run.model.cfg.read(regmap.addr_of("ALIGN")))
        for pair in PAIRS:
            if align[pair] != self.last[pair]:
                self.moves.append((window, pair, align[pair] - self.last[pair],
                                   STATE_NAMES[out.seq_state]))
        self.last = align


class AlignTest(LinkTest):
    """Start-up with the alignment check on, to data mode and on for `data_windows`.

    The moves, ALIGN and ALIGN_DONE are checked against the model, ALIGN is read
    over APB in every window in which the model's check asks for a move, and the
    lanes are checked against the channel's own deskew.
    """

    length = 1
    seed = 1
    depths = None
    steps = {}
    registers = {}
    data_windows = 1200
    scored_windows = 800
    limit = 120_000
    # The channel's deskew must still be the one written at idle, so that every lane
    # carries the same partner symbol
    fixed_deskew = False

    async def body(self):
        env = self.env
        await env.start_bench()
        self.watch = LinkWatch(env)
        aligns = AlignWatch(env)

        # Deskew depths from the channel, written while idle
        depths = env.run.source.deskew()
        self.results["SKEW depths"] = depths
        if self.depths is not None:
            check(depths == self.depths, f"deskew depths {depths}, {self.depths} expected")
        await program(env, {**self.startup, **self.registers,
                            "SKEW": sum(depth << (4 * p) for p, depth in enumerate(depths))})
        control = (await env.read("ALIGN_CTRL")).data
        check(control & 1 and control == self.registers["ALIGN_CTRL"],
              f"ALIGN_CTRL reads 0x{control:08X}")
        await env.write("CTRL", regmap.CTRL_START | self.ref_pair << 4)
        reads = await self.run_to_data(env)
        data = self.data

        # Moves as the model made them, in training
        self.results["alignment moves (window, pair, step, state)"] = aligns.moves
        moved = {pair: step for _, pair, step, _ in aligns.moves}
        check(len(aligns.moves) == len(self.steps) and moved == self.steps,
              f"alignment moves {aligns.moves}, {self.steps} expected")
        for window, pair, step, state in aligns.moves:
            check(state in (STATE_NAMES[FFE], STATE_NAMES[NEXT]),
                  f"pair {pair} moved in window {window}, state {state}")
            # The scoreboard compares every read with the model's ALIGN of its window,
            # so reads on both sides of the move pin the window in the design
            before = [seen for seen, align in reads if seen < window and align[pair] == 0]
            after = [seen for seen, align in reads if window <= seen < window + 8
                     and align[pair] == step]
            check(before and after and max(before) >= window - 4,
                  f"pair {pair}: ALIGN not read on both sides of window {window}")

        # ALIGN and ALIGN_DONE from the design, against the moves of the model
        align = regmap.align_of((await env.read("ALIGN")).data)
        expected = [moved.get(pair, 0) for pair in PAIRS]
        self.results["ALIGN"] = align
        check(align == expected, f"ALIGN reads {align}, {expected} expected")
        status = (await env.read("STATUS")).data
        check(env.run.model.aligner.done, "the model holds no ALIGN_DONE in data mode")
        check(status & regmap.STATUS_ALIGN_DONE, f"STATUS 0x{status:08X} without ALIGN_DONE")

        await self.run_until(env, data + self.data_windows)
        self.check_lanes(depths, align, data + self.data_windows - self.scored_windows,
                         data + self.data_windows)
        self.check_decisions(last=self.scored_windows)
        if self.fixed_deskew:
            final = env.run.source.deskew()
            check(final == depths, f"channel deskew {final} at the end, {depths} written")

    async def run_to_data(self, env):
        """Runs to data mode and reads ALIGN in every window in which the model's
        check asks for a move or a move is in flight. Returns (window, ALIGN)."""
        board = env.scoreboard
        start = board.windows_compared
        reads = []
        while True:
            aligner = env.run.model.aligner
            if any(aligner.count) or aligner.moves:
                record = await env.read("ALIGN")
                reads.append((record.window, regmap.align_of(record.data)))
            else:
                await env.pins.cycles(3)
            out = board.last_out
            if out is not None and out.seq_state == DATA and env.run.model.window > 0:
                self.data = env.run.model.window - 1
                self.results["data from window"] = self.data
                return reads
            if board.windows_compared - start > self.limit:
                raise BenchError(f"data mode not reached within {self.limit} windows")

    def check_lanes(self, depths, align, first, last):
        """The partner symbol on every lane, found from its decisions, against the
        symbol that the channel's deskew at the end and the alignment put there."""
        channel = self.env.run.source.channel
        final = self.env.run.source.deskew()
        # Symbols a lane runs ahead of a lane at the channel's depth
        lead = [final[pair] - depths[pair] for pair in PAIRS]
        self.results["deskew depths at the end"] = final
        self.results["lane lead from the channel (symbols)"] = lead

        carried = {}
        offsets = []
        for pair in PAIRS:
            rows = [row for row in self.watch.scored[pair] if first <= row[0] < last]
            check(len(rows) >= (last - first) // 2,
                  f"pair {pair}: {len(rows)} data decisions scored in windows {first} to {last}")
            shares = {offset: sum(int(channel.partner.levels[pair, symbol + offset]) == decision
                                  for _, _, symbol, _, decision, _ in rows) / len(rows)
                      for offset in LANE_OFFSETS}
            offset = max(shares, key=shares.get)
            offsets.append((offset, round(shares[offset], 4)))
            carried[pair] = {row[0]: row[2] + offset for row in rows}
        self.results["lane offset from the channel's cursor symbol, share"] = offsets

        for pair, (offset, share) in enumerate(offsets):
            check(share >= MIN_CORRECT, f"pair {pair}: no partner symbol within "
                  f"{LANE_OFFSETS.start} to {LANE_OFFSETS.stop - 1} of the channel's cursor "
                  f"matches {MIN_CORRECT} of the decisions (best {offset}, {share})")
        for window in range(first, last):
            symbols = {carried[pair][window] - lead[pair] for pair in PAIRS
                       if window in carried[pair]}
            check(len(symbols) == 1, f"window {window}: lanes carry partner symbols "
                  f"{[carried[pair].get(window) for pair in PAIRS]}, leads {lead} expected "
                  f"from the channel's deskew {final} at SKEW {depths} and ALIGN {align}")


class AlignDepths(AlignTest):
    """Pair 1 arrives twelve and a half symbols after the reference pair and pair 2
    half a symbol after it, so pair 1 is deskewed at depth 0 and the others at 12.
    Both settle with the cursor on the larger sample and move by -1 in training,
    which puts their FIFOs at 2 and 14."""

    startup = ALIGN_STARTUP
    options = {"pair_delay": (0.0, 12.5, 0.5, 0.0)}
    depths = [12, 0, 12, 12]
    steps = {1: -1, 2: -1}
    # The precursor of the moving pairs stops near -0.34 of the main tap in this short
    # FFE phase, short of the reset MINUS of 6 sixteenths
    registers = {"ALIGN_CTRL": align_ctrl(minus=5)}


class AlignShort(AlignTest):
    """The reference pair and pair 3 sample their pulse near its peak. Pair 2 arrives
    0.63 of a symbol before them and pair 1 twelve symbols after pair 2, where the two
    largest samples of a pulse are 0.46 and 0.58. Pair 1 is deskewed at depth 0 and the
    others at 12, and both move by -1 in the FFE state, to FIFO depths 2 and 14."""

    startup = SHORT_STARTUP
    options = {"pair_delay": (1.54, 12.91, 0.91, 1.54)}
    depths = [12, 0, 12, 12]
    steps = {1: -1, 2: -1}
    # The precursor passes -7/16 of the main tap about 4,000 windows into the FFE state.
    # Pairs moved earlier, or held back by the MSE level, lost the partner in the model.
    registers = {"ALIGN_CTRL": align_ctrl(minus=7)}
    limit = 16_000
    fixed_deskew = True


class AlignPlus(AlignTest):
    """Pairs 1 and 2 arrive 0.72 of a symbol after the reference pair, pair 1 twelve
    symbols later still, so pair 1 is deskewed at depth 0 and the others at 12. They
    train with the main tap on their larger sample, the loop then moves the phase
    until that sample lies well ahead of the peak, and the FFE starts to collect the
    later sample with a positive precursor. Both move by +1 in the FFE state, to FIFO
    depths 0 and 12."""

    startup = PLUS_STARTUP
    options = {"pair_delay": (0.0, 12.72, 0.72, 0.0)}
    depths = [12, 0, 12, 12]
    steps = {1: 1, 2: 1}
    # The precursor of a pair held ahead of its peak reached about 0.2 of the main tap
    # at most in the model, so PLUS is 2. MINUS 0 keeps pair 3, whose precursor
    # reaches -3/16 while the loop pulls, from moving by -1.
    registers = {"ALIGN_CTRL": align_ctrl(minus=0, plus=2)}
    limit = 30_000

    async def body(self):
        try:
            await super().body()
        finally:
            gains = [value >> 8 for value in self.env.run.model.gain_acc]
            self.results["digital gain at the end (model)"] = gains


@cocotb.test()
async def align_depths(dut):
    await run_uvm_test(AlignDepths)


@cocotb.test()
async def align_short(dut):
    await run_uvm_test(AlignShort)


@cocotb.test()
async def align_plus(dut):
    await run_uvm_test(AlignPlus)
