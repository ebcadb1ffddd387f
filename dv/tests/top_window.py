"""Coefficient window accesses, and a clip freeze in the middle of a round."""

import cocotb
import numpy as np
from lortb import ChannelSource, ClipBursts, LorTest, regmap, run_uvm_test
from top_common import FFE_MAIN_TAP, FFE_PRECURSOR, check, program, wait_state

IDLE, AGC, ECHO, FFE, NEXT, DFE, EXPORT, DATA, QUIET, REFRESH = range(10)
READ_ACCESS_MAX = 17
WRITE_ACCESS_MAX = 18
TAIL_FREEZE = 1 << 31
ECHO_HEAD_TAPS = 8
VISIBLE = 2
ROUND = 4
# 14 stated bits in quarter soft units and 8 guard bits
DFE_BITS = 22


def word_of(value, width):
    """Read word of a register value of `width` bits."""
    value &= (1 << width) - 1
    if value >> (width - 1):
        value -= 1 << width
    return value & 0xFFFF_FFFF


class WindowTest(LorTest):
    def configure(self, env):
        env.make_source = lambda run: ChannelSource(3, 14, True)
        env.make_clips = lambda run: ClipBursts(15, rate=0.0)
        self.longest = {True: 0, False: 0}

    async def access(self, env, write, addr, data=0, strobe=0xF):
        if write:
            record = await env.write(addr, data, strobe)
        else:
            record = await env.read(addr)
        cycles = record.wait_states + 1
        self.longest[write] = max(self.longest[write], cycles)
        limit = WRITE_ACCESS_MAX if write else READ_ACCESS_MAX
        check(cycles <= limit, f"{'write' if write else 'read'} 0x{addr:04X}: access phase of "
              f"{cycles} cycles, at most {limit}")
        return record

    async def write_and_read(self, env, addr, data, expected, what):
        record = await self.access(env, True, addr, data)
        check(not record.slverr, f"{what}: write answered PSLVERR")
        value = (await self.access(env, False, addr)).data
        check(value == expected, f"{what}: reads 0x{value:08X} after writing 0x{data:08X}, "
              f"expected 0x{expected:08X}")
        return value


class CoefficientWindow(WindowTest):
    async def body(self):
        env = self.env
        await env.start_bench()
        await program(env, {"DURATION_AGC": 256, "DURATION_ECHO": 600, "DURATION_FFE": 400,
                            "DURATION_NEXT": 400, "DURATION_DFE": 2000,
                            "DURATION_REFRESH": 32})
        await env.write("CTRL", regmap.CTRL_START)
        await wait_state(env, ECHO)

        # A write takes the slot of an update and reads back whole
        await self.write_and_read(env, regmap.coef_address("echo", 2, 5), 0x0001_2345,
                                  0x0001_2345, "echo head tap during its update")
        await self.write_and_read(env, regmap.coef_address("echo", 1, 20), 0x0008_0000,
                                  0xFFF8_0000, "echo tail tap with its sign bit")

        # Writes to a frozen group stay
        await env.write("GROUP_EC_TAIL", regmap.BY_NAME["GROUP_EC_TAIL"].reset | TAIL_FREEZE)
        frozen = regmap.coef_address("echo", 3, 17)
        await self.write_and_read(env, frozen, 0x0000_7777, 0x0000_7777, "frozen tail tap")
        await env.pins.cycles(3 * 40)
        value = (await self.access(env, False, frozen)).data
        check(value == 0x7777, f"frozen tail tap changed to 0x{value:08X}")
        await env.write("GROUP_EC_TAIL", regmap.BY_NAME["GROUP_EC_TAIL"].reset)

        # Writes while a clip burst holds the pair's qualify low
        word = env.run.model.window + 4
        env.run.clips.place(word, 3, 2, rail=1023)
        await env.pins.until_window(word + 2)
        await self.write_and_read(env, regmap.coef_address("echo", 3, 3), 0x0003_0000,
                                  0x0003_0000, "echo tap in a clip freeze")

        # Taps without a register and addresses outside every block
        await wait_state(env, FFE)
        refused = [regmap.coef_address("ffe", pair, FFE_MAIN_TAP) for pair in range(4)]
        refused.append(regmap.coef_address("ffe", 0, FFE_PRECURSOR))
        outside = [0x8080, 0x8FFC, 0x9030, 0x9C00, 0xA160, 0xA300, 0xFFFC]
        for addr in refused + outside:
            record = await self.access(env, True, addr, 0x1234)
            check(record.slverr, f"write 0x{addr:04X} completed without PSLVERR")
        for addr in outside:
            record = await self.access(env, False, addr)
            check(record.slverr and record.data == 0, f"read 0x{addr:04X}: PSLVERR {record.slverr} "
                  f"data 0x{record.data:08X}")
        record = await self.access(env, True, regmap.coef_address("ffe", 1, 6), 0x55, strobe=0x3)
        check(record.slverr, "window write with partial PSTRB completed without PSLVERR")
        main = (await self.access(env, False, regmap.coef_address("ffe", 2, FFE_MAIN_TAP))).data
        check(main == 0x0010_0000, f"FFE main tap reads 0x{main:08X}")
        await self.write_and_read(env, regmap.coef_address("ffe", 1, FFE_PRECURSOR), 0xFFFF_F000,
                                  word_of(0xFFFF_F000, 22), "precursor of a non-reference pair")

        # Every tap of every block while the DFE adapts
        await wait_state(env, DFE)
        taps = regmap.coef_taps(reduced=True)
        for block, number, tap, addr in taps:
            record = await self.access(env, False, addr)
            check(not record.slverr, f"{block} {number} tap {tap}: PSLVERR on a valid tap")
        self.results["taps read"] = len(taps)

        # A write in quiet stays until the loops run again
        await program(env, {"DURATION_DFE": 1})
        await wait_state(env, DATA)
        start = env.run.model.window + 20
        env.run.lpi_spans = [(start, start + 200)]
        await wait_state(env, QUIET)
        quiet_tap = regmap.coef_address("next", 7, 4)
        await self.write_and_read(env, quiet_tap, 0x0000_0321, 0x0000_0321, "NEXT tap in quiet")
        dfe_tap = regmap.coef_address("dfe", 2, 3)
        kept = (await self.access(env, False, dfe_tap)).data
        await self.write_and_read(env, dfe_tap, 0x0010_0000, word_of(0x0010_0000, DFE_BITS),
                                  "DFE tap above the old 20-bit register")
        await self.write_and_read(env, dfe_tap, 0x0020_0000, word_of(0x0020_0000, DFE_BITS),
                                  "DFE tap with its sign bit")
        await self.write_and_read(env, dfe_tap, kept, kept, "DFE tap restored")
        await env.pins.cycles(3 * 60)
        value = (await self.access(env, False, quiet_tap)).data
        check(value == 0x321, f"NEXT tap changed to 0x{value:08X} in quiet")
        await wait_state(env, DATA)
        self.results["longest access phase (read, write)"] = (self.longest[False], self.longest[True])


class ClipFreeze(WindowTest):
    """A three-word clip on pair 1 in round phase 2, in the DFE phase where every
    group adapts."""

    pair = 1

    def pair_taps(self, model):
        groups = model.coefficients()
        victim = [3 * self.pair + i for i in range(3)]
        return np.concatenate((groups["ec_head"][self.pair], groups["ec_tail"][self.pair],
                               groups["next"][victim].ravel(), groups["ffe"][self.pair],
                               groups["dfe"][self.pair]))

    def hook(self, run, window, out):
        # Registers held in window + 1, after the step of window
        self.held[window + 1] = self.pair_taps(run.model)
        self.qualify[window] = bool(out.debug["q"][self.pair])

    async def body(self):
        env = self.env
        self.held = {}
        self.qualify = {}
        await env.start_bench()
        await program(env, {"DURATION_AGC": 256, "DURATION_ECHO": 300, "DURATION_FFE": 300,
                            "DURATION_NEXT": 300, "DURATION_DFE": 2000})
        await env.write("CTRL", regmap.CTRL_START)
        entry = await wait_state(env, DFE)
        env.scoreboard.window_hooks.append(self.hook)

        # Burst starting in round phase 2
        word = entry + 200
        word += (2 - word) % ROUND
        env.run.clips.place(word, self.pair, 3, rail=1023)
        probes = [regmap.coef_address("echo", self.pair, 4), regmap.coef_address("ffe", self.pair, 5)]
        await env.pins.until_window(word + 6)
        during = [(await self.access(env, False, addr)).data for addr in probes]
        await env.pins.cycles(3 * 12)
        later = [(await self.access(env, False, addr)).data for addr in probes]
        check(during == later, f"taps of pair {self.pair} changed in the freeze: {during} then {later}")
        await env.pins.until_window(word + 90)
        after = [(await self.access(env, False, addr)).data for addr in probes]

        frozen = sorted(window for window, on in self.qualify.items() if window >= word and not on)
        check(frozen, f"qualify of pair {self.pair} never dropped")
        first, last = frozen[0], frozen[-1]
        check(frozen == list(range(first, last + 1)), "qualify dropped more than once")
        self.results["frozen windows"] = (first, last)
        self.results["probes during, after"] = (during, after)

        # No update of the pair lands while frozen, and every tap moves in the next round
        for window in range(first + VISIBLE, last + VISIBLE + 1):
            moved = np.flatnonzero(self.held[window] != self.held[first + 1])
            check(moved.size == 0, f"window {window}: taps {moved.tolist()} of pair {self.pair} "
                  "changed while its qualify was low")
        resumed = self.held[last + VISIBLE + ROUND] != self.held[last + VISIBLE]
        adapted = np.ones(resumed.size, dtype=bool)
        ffe_start = ECHO_HEAD_TAPS + 24 + 3 * 12
        adapted[ffe_start + FFE_MAIN_TAP] = False
        missed = np.flatnonzero(adapted & ~resumed)
        check(missed.size == 0, f"taps {missed.tolist()} of pair {self.pair} not updated in the "
              "round after the freeze")
        check(after != during, f"probed taps of pair {self.pair} never moved after the freeze")


@cocotb.test()
async def coefficient_window(dut):
    await run_uvm_test(CoefficientWindow)


@cocotb.test()
async def clip_freeze(dut):
    await run_uvm_test(ClipFreeze)
