"""The scoreboard must catch a word that reaches the model but not the design."""

import cocotb
from cocotb.triggers import Timer
from lortb import LorTest, RandomSource, run_uvm_test
from top_common import LAT_OUT, check

CORRUPT_WORD = 45
# Index 49 carries word 45 on the FFE main tap and leaves in window 49 + 12
FIRST_WRONG_WINDOW = CORRUPT_WORD + 4 + LAT_OUT


class ScoreboardSelfCheck(LorTest):
    def configure(self, env):
        env.make_source = lambda run: RandomSource(3)

    async def body(self):
        env = self.env
        await env.start_bench()
        await env.pins.until_window(30)

        board = env.scoreboard
        deliver = board.word_export.write_fn

        def corrupt(record):
            if record.index == CORRUPT_WORD:
                record.adc = [record.adc[0] + 64] + record.adc[1:]
            deliver(record)

        board.word_export.write_fn = corrupt
        env.pins.expect_error = True
        for _ in range(200):
            if env.pins.caught is not None:
                break
            await Timer(5, unit="ns")
        caught = str(env.pins.caught)
        self.results["caught"] = caught.splitlines()[0] if caught else None
        check(f"window {FIRST_WRONG_WINDOW} " in caught and "field rx_soft" in caught,
              f"corrupt word {CORRUPT_WORD} was not caught at window {FIRST_WRONG_WINDOW}: {caught}")


@cocotb.test()
async def scoreboard_self_check(dut):
    await run_uvm_test(ScoreboardSelfCheck)
