"""Hardware and soft resets in mid-traffic, in every sequencer state."""

import random

import cocotb
from lortb import ApbItem, LorTest, RandomSource, regmap, run_uvm_test
from top_common import STATE_NAMES, Word0Check, check, program, wait_state

SEED = 23
WORD0 = [777, -555, 333, -1000]
START = regmap.CTRL_START
SOFT = regmap.CTRL_SOFT_RESET
DURATIONS = {"DURATION_AGC": 40, "DURATION_ECHO": 30, "DURATION_FFE": 30,
             "DURATION_NEXT": 30, "DURATION_DFE": 30, "DURATION_REFRESH": 20}


class ResetTest(LorTest):
    def configure(self, env):
        env.make_source = lambda run: RandomSource(SEED + run, word0=WORD0)

    async def start_traffic(self, env):
        await program(env, DURATIONS)
        await env.write("CTRL", START)
        env.run.announce_delay = 12

    async def soft_reset(self, env, follow_up, release=START):
        """Soft reset held for a while, then released with follow_up transfers
        queued back to back behind the clearing write."""
        await env.write("CTRL", START | SOFT)
        await env.pins.cycles(30)
        check(not env.pins.sample.strobe, "strobe high in soft reset")
        status = (await env.read("STATUS")).data
        check(status & regmap.STATUS_DP_READY == 0, f"STATUS 0x{status:08X} in soft reset")
        coef = await env.read(0x8000 + 4 * self.rng.randrange(0x2000))
        check(coef.slverr, "coefficient window answered without PSLVERR in soft reset")
        for reg in regmap.REGISTERS:
            await env.read(reg.addr)
        await env.write("CTRL", START | SOFT)
        await env.pins.cycles(12)
        check(not env.pins.sample.strobe, "strobe high after SOFT_RESET was written again")
        return await env.transfers([ApbItem(write=True, addr=regmap.addr_of("CTRL"), data=release)]
                                   + follow_up)

    async def body(self):
        env = self.env
        self.rng = random.Random(SEED)
        word0 = Word0Check(env)
        await env.start_bench()
        await env.pins.until_window(20)
        check(word0.checked == 1, "word 0 was not checked after the first reset")

        # Hard reset in mid-traffic, first access in the first cycle after rst_n rises
        await self.start_traffic(env)
        await wait_state(env, 3)
        await env.pins.cycles(3 * 7 + 1)
        records = await env.hard_reset(6, [
            ApbItem(addr=regmap.addr_of("ID")),
            ApbItem(addr=regmap.addr_of("CTRL")),
            ApbItem(write=True, addr=regmap.addr_of("GAIN_INIT"), data=200),
            ApbItem(addr=regmap.addr_of("STATUS")),
            ApbItem(addr=regmap.addr_of("GAIN_INIT")),
        ], apb_offset=0)
        check(records[0].data == regmap.BLOCK_ID and records[1].data == 0,
              "ID or CTRL wrong in the first accesses after a hard reset")
        check(records[4].data == 200, "GAIN_INIT write in the first cycles after reset lost")
        await env.pins.until_window(20)
        check(word0.checked == 2, "word 0 was not checked after the hard reset")

        # Soft reset in mid-traffic, accesses right behind the release
        await self.start_traffic(env)
        await wait_state(env, 4)
        await env.pins.cycles(3 * 5 + 2)
        records = await self.soft_reset(env, [
            ApbItem(addr=regmap.addr_of("STATUS")),
            ApbItem(write=True, addr=regmap.addr_of("GAIN_INIT"), data=96),
            ApbItem(addr=0x8000),
            ApbItem(addr=regmap.addr_of("STATUS")),
            ApbItem(addr=regmap.addr_of("DURATION_ECHO")),
        ])
        # DP_READY may already be high here, so the read either fails or sees a cleared tap
        check(records[3].data == 0, "coefficient window read after soft reset returned "
              f"0x{records[3].data:08X}")
        check(records[5].data == DURATIONS["DURATION_ECHO"], "register lost in soft reset")
        await env.pins.until_window(20)
        check(word0.checked == 3, "word 0 was not checked after the soft reset")
        self.results["first accesses"] = [f"cycle {r.cycle} window {r.window} slot {r.slot}"
                                          for r in records[1:3]]

        # Both kinds of reset in every state
        order = [1, 2, 5, 6, 7, 8, 9, 0, 3, 4]
        for turn in range(2):
            for number, state in enumerate(order):
                hard = (number + turn) % 2 == 1
                await program(env, {"GAIN_INIT": 128 + 8 * number})
                await self.start_traffic(env)
                env.run.announce_delay = 6
                if state in (8, 9):
                    data_window = await wait_state(env, 7)
                    span = 40 if state == 8 else 4
                    env.run.lpi_spans = [(data_window + 4, data_window + 4 + span)]
                if state:
                    await wait_state(env, state)
                else:
                    await self.soft_reset(env, [], release=0)
                    await env.pins.until_window(30)
                await env.pins.cycles(self.rng.randrange(1, 9))
                if hard:
                    await env.hard_reset(self.rng.randrange(2, 7))
                else:
                    await self.soft_reset(env, [ApbItem(addr=regmap.addr_of("STATUS"))])
                await env.pins.until_window(20)
                kinds = self.results.setdefault(f"resets in {STATE_NAMES[state]}", [])
                kinds.append("hard" if hard else "soft")
        # Every run but the one replaced by the first hardware reset reached window 13
        check(word0.checked == env.runs - 1, f"word 0 checked in {word0.checked} of "
              f"{env.runs - 1} runs")
        await env.pins.until_window(200)


@cocotb.test()
async def resets(dut):
    await run_uvm_test(ResetTest)
