"""Symbol alignment moves on the reduced 1 m link, at deskew depths 0 and 12."""

import cocotb
from lortb import regmap, run_uvm_test
from top_common import STATE_NAMES, check, program, wait_state
from top_link import DATA, LinkTest, LinkWatch

FFE, NEXT = 3, 4

# Echo, FFE and NEXT long enough for the reset steps to train every pair on 1 m,
# about 82,000 windows to export
ALIGN_STARTUP = {"DURATION_AGC": 2048, "DURATION_ECHO": 20000, "DURATION_FFE": 30000,
                 "DURATION_NEXT": 10000, "DURATION_DFE": 20000}


def align_ctrl(minus, dwell=4, plus=20, level=0, settle=0):
    return 1 | dwell << 4 | minus << 8 | level << 12 | plus << 16 | settle << 24


class AlignWatch:
    """Alignment of every pair as the model holds it, window by window."""

    def __init__(self, env):
        self.moves = []
        self.last = [0] * 4
        env.scoreboard.window_hooks.append(self.hook)

    def hook(self, run, window, out):
        align = regmap.align_of(run.model.cfg.read(regmap.addr_of("ALIGN")))
        for pair in range(4):
            if align[pair] != self.last[pair]:
                self.moves.append((window, pair, align[pair] - self.last[pair],
                                   STATE_NAMES[out.seq_state]))
        self.last = align


class AlignDepths(LinkTest):
    """Pair 1 arrives twelve and a half symbols after the reference pair and pair 2
    half a symbol after it, so pair 1 is deskewed at depth 0 and the others at 12.
    Both settle with the cursor on the larger sample and move by -1 in training,
    which puts their FIFOs at 2 and 14."""

    length = 1
    seed = 1
    startup = ALIGN_STARTUP
    options = {"pair_delay": (0.0, 12.5, 0.5, 0.0)}
    depths = [12, 0, 12, 12]
    steps = {1: -1, 2: -1}
    # The precursor of the moving pairs stops near -0.34 of the main tap in this short
    # FFE phase, short of the reset MINUS of 6 sixteenths
    registers = {"ALIGN_CTRL": align_ctrl(minus=5)}

    async def body(self):
        env = self.env
        await env.start_bench()
        self.watch = LinkWatch(env)
        aligns = AlignWatch(env)

        # Deskew depths from the channel, written while idle
        depths = env.run.source.deskew()
        self.results["SKEW depths"] = depths
        check(depths == self.depths, f"deskew depths {depths}, {self.depths} expected")
        await program(env, {**self.startup, **self.registers,
                            "SKEW": sum(depth << (4 * p) for p, depth in enumerate(depths))})
        await env.write("CTRL", regmap.CTRL_START | self.ref_pair << 4)
        data = await wait_state(env, DATA, limit=120_000)
        self.results["data from window"] = data

        # One move per moving pair, in training
        self.results["alignment moves (window, pair, step, state)"] = aligns.moves
        moved = {pair: step for _, pair, step, _ in aligns.moves}
        check(len(aligns.moves) == len(self.steps) and moved == self.steps,
              f"alignment moves {aligns.moves}, {self.steps} expected")
        for window, pair, _, state in aligns.moves:
            check(state in (STATE_NAMES[FFE], STATE_NAMES[NEXT]),
                  f"pair {pair} moved in window {window}, state {state}")
        align = regmap.align_of((await env.read("ALIGN")).data)
        expected = [self.steps.get(pair, 0) for pair in range(4)]
        check(align == expected, f"ALIGN reads {align}, {expected} expected")
        status = (await env.read("STATUS")).data
        check(status & regmap.STATUS_ALIGN_DONE, f"STATUS 0x{status:08X} without ALIGN_DONE")

        # Decisions follow the partner, and the lanes line up as the channel's own
        # deskew at the end says. The loop moves the phase after SKEW is written,
        # which can shift the largest sample of a half-symbol pair by one word
        # against the others, so the depths written at the start need not hold.
        await self.run_until(env, data + 1200)
        self.check_decisions(last=800)
        final = env.run.source.deskew()
        self.results["deskew depths at the end"] = final
        for window in range(data + 1100, data + 1200):
            symbols = {rows[2] - (final[pair] - depths[pair]) for pair in range(4)
                       for rows in self.watch.scored[pair] if rows[0] == window}
            check(len(symbols) == 1, f"window {window}: lanes carry partner symbols {symbols} "
                  f"after the depth change {final} from {depths}")


@cocotb.test()
async def align_depths(dut):
    await run_uvm_test(AlignDepths)
