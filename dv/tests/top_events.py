"""Start-up restart and interrupt sources."""

import cocotb
from lortb import ChannelSource, ClipBursts, LorTest, RandomSource, regmap, run_uvm_test
from top_common import FFE_MAIN_TAP, FFE_PRECURSOR, STATE_NAMES, check, program, wait_state

IDLE, AGC, ECHO, FFE, NEXT, DFE, EXPORT, DATA = range(8)
FFE_MAIN_WORD = 0x0010_0000
CLEAR_LAND = 5

# Taps read before and after the restart clear: a few of every block
SAMPLE_TAPS = ([("echo", p, j) for p in range(4) for j in (0, 7, 8, 31)]
               + [("next", c, j) for c in (0, 5, 11) for j in (0, 11)]
               + [("ffe", p, k) for p in range(4) for k in (0, 3, 4, 5, 15)]
               + [("dfe", i, k) for i in range(4) for k in (1, 24)])


class StateLog:
    def __init__(self, env):
        self.states = {}
        env.scoreboard.window_hooks.append(self.hook)

    def hook(self, run, window, out):
        self.states[window] = out.seq_state

    def first_change(self, after, old, new):
        for window in sorted(self.states):
            if window > after and self.states[window] == new and self.states.get(window - 1) == old:
                return window
        return None


class StartupRestart(LorTest):
    """MSE_THRESH_DATA of 1 fails the export check, so the start-up begins again."""

    durations = {"DURATION_AGC": 600, "DURATION_ECHO": 300, "DURATION_FFE": 300,
                 "DURATION_NEXT": 200, "DURATION_DFE": 400}

    def configure(self, env):
        env.make_source = lambda run: ChannelSource(3, 12, True)

    async def read_sample(self, env):
        values = {}
        for block, number, tap in SAMPLE_TAPS:
            record = await env.read(regmap.coef_address(block, number, tap))
            check(not record.slverr, f"{block} {number} tap {tap}: PSLVERR on a valid tap")
            values[(block, number, tap)] = (record.data, record.window)
        return values

    async def body(self):
        env = self.env
        log = StateLog(env)
        await env.start_bench()
        await program(env, {**self.durations, "MSE_THRESH_DATA": 1,
                            "IRQ_ENABLE": regmap.IRQ_RESTART})
        await env.write("CTRL", regmap.CTRL_START)
        await wait_state(env, DFE, limit=3000)
        before = await self.read_sample(env)
        for block in ("echo", "next", "ffe", "dfe"):
            adapted = [value for (name, _, tap), (value, _) in before.items()
                       if name == block and not (name == "ffe" and tap >= FFE_PRECURSOR)]
            check(any(adapted), f"every sampled {block} tap is 0 before the restart")

        restart = None
        while restart is None:
            await env.pins.cycles(3 * 20)
            restart = log.first_change(0, DFE, AGC)
            check(env.run.model.window < 4000, "no restart after the DFE phase")
        self.results["restart window"] = restart
        check(log.states[restart - 1] == DFE, "restart not entered from the DFE phase")

        # Front end and timing loop back at their reset values from the window after
        await env.pins.until_window(restart + 4)
        pga = (await env.read("PGA")).data
        phase = (await env.read("PHASE")).data
        gains = [(await env.read(f"GAIN_{pair}")).data for pair in range(4)]
        check(pga == 0x2020_2020 and phase == 0, f"PGA 0x{pga:08X} PHASE {phase} after the restart")
        check(gains == [128] * 4, f"GAIN after the restart {gains}, GAIN_INIT is 128")
        restarts = (await env.read("RESTARTS")).data
        check(restarts == 1, f"RESTARTS 0x{restarts:08X} after one restart")
        pending = (await env.read("IRQ_STATUS")).data
        check(pending & regmap.IRQ_RESTART, f"IRQ_STATUS 0x{pending:03X} without RESTART")
        check(env.pins.sample.irq == 1, "irq_o low with RESTART pending and enabled")

        # Every coefficient reads 0 once the clear round has landed
        clear_round = restart + 1 + (-(restart + 1)) % 4
        await env.pins.until_window(clear_round + CLEAR_LAND)
        after = await self.read_sample(env)
        for (block, number, tap), (value, window) in after.items():
            check(log.states[window] == AGC, f"{block} {number} tap {tap} read outside AGC")
            expected = FFE_MAIN_WORD if block == "ffe" and tap == FFE_MAIN_TAP else 0
            check(value == expected,
                  f"{block} {number} tap {tap} reads 0x{value:08X} after the restart clear")
        self.results["taps read after the clear"] = len(after)

        # With the check off the second start-up exports
        await env.write("MSE_THRESH_DATA", 0)
        await wait_state(env, EXPORT, limit=3000)
        check(log.first_change(restart, AGC, ECHO) is not None, "start-up did not run again from AGC")


class Interrupts(LorTest):
    """Raises every IRQ_STATUS source on random words, clears each by W1C, and sets
    CLIP in the very cycle of its W1C."""

    def configure(self, env):
        env.make_source = lambda run: RandomSource(41 + run)
        env.make_clips = lambda run: ClipBursts(43, rate=0.0)

    async def collect(self, env, seen, windows):
        """Reads IRQ_STATUS every few windows and clears what it finds."""
        stop = env.run.model.window + windows
        while env.run.model.window < stop:
            await env.pins.cycles(3 * 7)
            pending = (await env.read("IRQ_STATUS")).data
            if pending:
                seen |= pending
                await env.write("IRQ_STATUS", pending)
        return seen

    async def body(self):
        env = self.env
        await env.start_bench()
        await program(env, {"DURATION_AGC": 40, "DURATION_ECHO": 40, "DURATION_FFE": 40,
                            "DURATION_NEXT": 40, "DURATION_DFE": 40, "MSE_CTRL": 4,
                            "MSE_THRESH_DATA": 1, "IMPULSE": 200 << 16 | 4,
                            "IRQ_ENABLE": regmap.IRQ_BITS})
        env.run.announce_delay = 8
        seen = 0
        await env.write("CTRL", regmap.CTRL_START)
        seen = await self.collect(env, seen, 300)
        check(seen & regmap.IRQ_RESTART, f"no RESTART after a failed export check (0x{seen:03X})")

        # Export and data, then the alarm on the random words and its retrain
        await program(env, {"MSE_THRESH_DATA": 0, "ALARM_THRESH": 1,
                            "ALARM_CTRL": 1 << 31 | ECHO << 16 | 4})
        seen = await self.collect(env, seen, 600)

        # Clips, a diagnostics search
        env.run.clips.place(env.run.model.window + 20, 2, 3, rail=-1024)
        await program(env, {"DIAG_CTRL": regmap.DIAG_START | 1 << 4 | 2 << 8 | 50 << 16})
        seen = await self.collect(env, seen, 120)
        self.results["sources seen"] = f"0x{seen:03X}"
        check(seen == regmap.IRQ_BITS, f"interrupt sources seen 0x{seen:03X}, expected all of "
              f"0x{regmap.IRQ_BITS:03X}")

        # A W1C of CLIP that completes in the slot-0 cycle of its event keeps the bit
        await env.write("ALARM_CTRL", 0)
        await env.write("IRQ_STATUS", regmap.IRQ_BITS)
        word = env.run.model.window + 12
        env.run.clips.place(word, 0, 1)
        await env.pins.until_window(word, slot=1)
        record = await env.write("IRQ_STATUS", regmap.IRQ_CLIP, finish_slot=0)
        check((record.window, record.slot) == (word + 1, 0),
              f"W1C completed in window {record.window} slot {record.slot}, planned {word + 1} slot 0")
        pending = (await env.read("IRQ_STATUS")).data
        check(pending & regmap.IRQ_CLIP, f"CLIP lost to a W1C in its event cycle (0x{pending:03X})")
        await env.write("IRQ_STATUS", regmap.IRQ_CLIP)
        pending = (await env.read("IRQ_STATUS")).data
        check(not pending & regmap.IRQ_CLIP, f"CLIP still set after its W1C (0x{pending:03X})")
        await env.pins.cycles(3 * 20)
        self.results["state at the end"] = STATE_NAMES[env.scoreboard.last_out.seq_state]


@cocotb.test()
async def startup_restart(dut):
    await run_uvm_test(StartupRestart)


@cocotb.test()
async def interrupts(dut):
    await run_uvm_test(Interrupts)
