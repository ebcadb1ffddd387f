"""Random closed-loop runs on the short channel, compared with the model every window."""

import os
import random

import cocotb
from lortb import ChannelSource, ClipBursts, LorTest, regmap, run_uvm_test
from top_common import check, program

STATUS_READS = ["STATUS", "PGA", "PHASE"] + [f"{kind}_{p}" for kind in ("MSE", "COUNT", "GAIN")
                                            for p in range(4)]
AGC, ECHO = 1, 2
DATA = 7

# Start-ups of these phase lengths on the short channels end the DFE phase with
# every MSE between about 2^15 and 2^22 in model runs, so thresholds drawn from
# that span end some phases early and fail some export checks.
LEVEL_BITS = (15, 22)
# The shortened start-up after a restart, with room left for export and data
RESTART_DURATIONS = (100, 200)
RESTART_AGC_MAX = 40


def random_level(rng, low, high):
    """Even odds for every octave from 2^low up to 2^high."""
    octave = rng.randrange(low, high)
    return rng.randrange(1 << octave, 2 << octave)


class RandomClosedLoop(LorTest):
    midrun_writes = True

    def configure(self, env):
        self.seed = int(os.environ.get("LOR_RANDOM_SEED", "1"))
        self.windows = int(os.environ.get("LOR_WINDOWS", "4000"))
        self.rng = random.Random(self.seed)
        rng = self.rng
        self.length = rng.choice((1, 3, 5, 10))
        self.impulses = rng.random() < 0.5
        env.make_source = lambda run: ChannelSource(self.length, self.seed * 100 + run, True,
                                                    impulses=self.impulses)
        env.make_clips = lambda run: ClipBursts(self.seed * 7 + run, rate=1 / 1500)

    def random_setup(self):
        rng = self.rng
        skew = [rng.randrange(13) for _ in range(4)]
        if rng.random() < 0.3:
            skew[rng.randrange(4)] = rng.randrange(13, 16)
        pair_map = rng.sample(range(4), 4) if rng.random() < 0.7 else [rng.randrange(4) for _ in range(4)]
        polarity = [rng.randrange(2) for _ in range(4)]
        return {
            "SKEW": sum(depth << (4 * p) for p, depth in enumerate(skew)),
            "PAIR_MAP": sum(pair << (2 * i) for i, pair in enumerate(pair_map))
            + sum(bit << (8 + i) for i, bit in enumerate(polarity)),
            "IMPULSE": rng.choice((0, 300, 900, 1500)) << 16 | rng.randrange(0, 40),
            "MSE_CTRL": rng.randrange(4, 12),
            "DURATION_AGC": rng.choice((256, 512)),
            "DURATION_ECHO": rng.randrange(300, 700),
            "DURATION_FFE": rng.randrange(300, 700),
            "DURATION_NEXT": rng.randrange(150, 400),
            "DURATION_DFE": rng.randrange(150, 400),
            "DURATION_REFRESH": rng.randrange(10, 60),
            "IRQ_ENABLE": rng.randrange(8),
            "MSE_THRESH_FFE": rng.choice((0, random_level(rng, *LEVEL_BITS))),
            "MSE_THRESH_NEXT": rng.choice((0, random_level(rng, *LEVEL_BITS))),
            "MSE_THRESH_DFE": rng.choice((0, random_level(rng, *LEVEL_BITS))),
            "MSE_THRESH_DATA": 0 if rng.random() < 0.25 else random_level(rng, 16, 23),
        }

    def restart_setup(self):
        """Writes after a start-up restart. The export check is turned off and the
        phases are shortened, so that the second start-up reaches data in the
        windows left. DURATION_AGC may fall under the 19-window floor of a restart."""
        rng = self.rng
        setup = {"MSE_THRESH_DATA": 0, "DURATION_AGC": rng.randrange(1, RESTART_AGC_MAX)}
        for phase in ("ECHO", "FFE", "NEXT", "DFE"):
            setup[f"DURATION_{phase}"] = rng.randrange(*RESTART_DURATIONS)
        return setup

    async def body(self):
        env = self.env
        rng = self.rng
        states = set()
        restarts = []
        last_state = [0]

        def follow(run, window, out):
            states.add(out.seq_state)
            if out.seq_state == AGC and last_state[0] >= ECHO:
                restarts.append(window)
            last_state[0] = out.seq_state

        env.scoreboard.window_hooks.append(follow)
        await env.start_bench()
        setup = self.random_setup()
        await program(env, setup)
        ref_pair = rng.randrange(4)
        await env.write("CTRL", regmap.CTRL_START | ref_pair << 4)
        env.run.announce_delay = rng.randrange(4, 40)
        self.results["channel"] = f"{self.length} m, impulses {self.impulses}"
        self.results["setup"] = {name: hex(value) for name, value in setup.items()}

        # Half of the seeds go through quiet and refresh once in data mode
        lpi_pending = rng.random() < 0.5
        handled = 0
        while env.run.model.window < self.windows:
            await env.pins.cycles(rng.randrange(3, 90))
            if len(restarts) > handled:
                handled = len(restarts)
                await program(env, self.restart_setup())
            choice = rng.random()
            if choice < 0.6:
                await env.read(rng.choice(STATUS_READS), finish_slot=rng.choice((None, 0, 1, 2)))
            elif self.midrun_writes and choice < 0.7:
                await env.write("IMPULSE", rng.choice((0, 600, 1200)) << 16 | rng.randrange(40),
                                finish_slot=rng.choice((0, 1, 2)))
            elif self.midrun_writes and choice < 0.75:
                await env.write("IRQ_STATUS", rng.randrange(8), finish_slot=rng.choice((0, 1, 2)))
            out = env.scoreboard.last_out
            if lpi_pending and out is not None and out.seq_state == 7:
                start = env.run.model.window + 100
                env.run.lpi_spans = [(start, start + rng.randrange(20, 200))]
                lpi_pending = False

        self.results["windows"] = env.run.model.window
        self.results["clipped words"] = env.run.clips.count
        self.results["states seen"] = sorted(states)
        self.results["restart windows"] = restarts
        check(env.scoreboard.last_out.seq_state >= DATA,
              f"run ended in state {env.scoreboard.last_out.seq_state}, before data mode")


@cocotb.test()
async def random_closed_loop(dut):
    await run_uvm_test(RandomClosedLoop)
