"""Slave-role cases with the partner off in frequency."""

import cocotb
from lortb import run_uvm_test
from top_common import check
from top_link import DATA, LinkTest

CODES = 1024


class SlavePpm(LinkTest):
    """The partner runs 100 ppm fast on the short channel. The loop runs from the FFE
    phase, and its frequency term keeps the code moving through two wraps in data."""

    length = 1
    seed = 1
    options = {"ppm": 100.0}
    wraps = 2
    limit = 40_000

    async def body(self):
        env = self.env
        codes = {}
        states = {}

        def hook(run, window, out):
            codes[window] = int(out.phase_code)
            states[window] = out.seq_state

        env.scoreboard.window_hooks.append(hook)
        # With the hold the loop would wait for a reference pair that the drift keeps
        # from training, so it runs from the start of the FFE phase
        data = await self.bring_up(env, {"TED_HOLD": 0})

        wraps = []
        last = data
        while len(wraps) < self.wraps:
            check(env.run.model.window < self.limit, f"{len(wraps)} code wraps in data mode by "
                  f"window {env.run.model.window}")
            await self.run_until(env, env.run.model.window + 200)
            for window in range(last + 1, env.run.model.window):
                if states.get(window) == DATA and states.get(window - 1) == DATA and \
                        abs(codes[window] - codes[window - 1]) > CODES // 2:
                    wraps.append(window)
            last = env.run.model.window - 1
        self.results["wraps in windows"] = wraps
        self.results["PHASE at the end"] = hex((await env.read("PHASE")).data)
        check(all(state == DATA for window, state in states.items() if window > data),
              "the link left data mode")


@cocotb.test()
async def slave_ppm(dut):
    await run_uvm_test(SlavePpm)
