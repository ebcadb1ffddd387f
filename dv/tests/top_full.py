"""Full-size closed-loop runs, bit-exact against the model in every window."""

import os

import cocotb
from lortb import ChannelSource, LorTest, regmap, run_uvm_test
from top_common import STATE_NAMES, check, program, wait_state

STATUS_READS = ["STATUS", "PGA", "PHASE", "GAIN_0", "MSE_1", "COUNT_2"]

# Short phases that still take the 10 m link through every state
STARTUP_10M = {"DURATION_AGC": 1024, "DURATION_ECHO": 6000, "DURATION_FFE": 5000,
               "DURATION_NEXT": 3000, "DURATION_DFE": 3000}


class FullRun(LorTest):
    reduced = False
    length = 100
    seed = 1

    def configure(self, env):
        env.make_source = lambda run: ChannelSource(self.length, self.seed, False)

    async def poll_status(self, env, windows, every=997):
        """Runs until the model has stepped `windows` windows, reading status now and then."""
        turn = 0
        while env.run.model.window < windows:
            await env.pins.cycles(3 * every)
            await env.read(STATUS_READS[turn % len(STATUS_READS)], finish_slot=turn % 3)
            turn += 1


class BitExact100m(FullRun):
    async def body(self):
        env = self.env
        windows = int(os.environ.get("LOR_WINDOWS", "30000"))
        await env.start_bench()
        await env.write("CTRL", regmap.CTRL_START)
        await self.poll_status(env, windows)
        out = env.scoreboard.last_out
        self.results["windows"] = env.run.model.window
        self.results["final state"] = STATE_NAMES[out.seq_state]
        self.results["final PGA codes"] = out.pga
        check(env.scoreboard.windows_compared >= windows, "run ended early")


class Startup10m(FullRun):
    length = 10
    seed = 2

    async def body(self):
        env = self.env
        await env.start_bench()
        await program(env, STARTUP_10M)
        await env.write("CTRL", regmap.CTRL_START)
        entered = {}
        for state in range(1, 8):
            entered[STATE_NAMES[state]] = await wait_state(env, state, limit=30_000)
        await self.poll_status(env, entered["data"] + 2000, every=199)
        self.results["state entry windows"] = entered
        self.results["announce word"] = env.run.announce_word
        self.results["windows"] = env.run.model.window
        decisions = env.scoreboard.last_out.rx_dec
        check(all(dec % 2 for dec in decisions), f"data-mode decisions {decisions} are not odd levels")


@cocotb.test()
async def bit_exact_100m(dut):
    await run_uvm_test(BitExact100m)


@cocotb.test()
async def startup_10m(dut):
    await run_uvm_test(Startup10m)
