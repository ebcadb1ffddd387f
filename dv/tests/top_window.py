"""Coefficient window accesses, and a clip freeze in the middle of a round."""

import cocotb
import numpy as np
from lortb import (ApbItem, ChannelSource, ClipBursts, LorTest, RandomSource, regmap,
                   run_uvm_test)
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


REF_PAIR_SHIFT = 4
ROUND_PHASES = 4
SLOTS = 3
# A refused write completes in the third access cycle, cycle A + 2
REFUSED_WAIT_STATES = 2


class WindowReferencePair(WindowTest):
    """CTRL.REF_PAIR changes right before a window write to the precursor of the pair
    that becomes or stops being the reference pair. The write takes REF_PAIR in its
    first access cycle, which already holds the new value."""

    def configure(self, env):
        env.make_source = lambda run: RandomSource(71 + run)
        self.longest = {True: 0, False: 0}

    async def ctrl_then_write(self, ref_pair, pair, value, window, slot):
        """A CTRL write that completes in (window, slot), then in the next cycle the setup
        phase of a write to the precursor of `pair`."""
        env = self.env
        ctrl = ApbItem(write=True, addr=regmap.addr_of("CTRL"), data=ref_pair << REF_PAIR_SHIFT,
                       finish_slot=slot)
        tap = ApbItem(write=True, addr=regmap.coef_address("ffe", pair, FFE_PRECURSOR),
                      data=value)
        # The driver starts the setup phase in the cycle before the slot it is to finish
        # in, so we hand it the pair two cycles ahead of that
        await env.pins.until_window(window - 1, slot=slot)
        first, second = await env.transfers([ctrl, tap])
        check((first.window, first.slot) == (window, slot),
              f"CTRL write completed in window {first.window} slot {first.slot}, planned "
              f"window {window} slot {slot}")
        setup = second.cycle - second.wait_states - 1
        check(setup == first.cycle + 1, f"window write began its setup phase in cycle {setup}, "
              f"the CTRL write completed in cycle {first.cycle}")
        return second

    def next_window(self, phase):
        window = self.env.run.model.window + 3
        return window + (phase - window) % ROUND_PHASES

    async def read_precursor(self, pair):
        addr = regmap.coef_address("ffe", pair, FFE_PRECURSOR)
        return (await self.access(self.env, False, addr)).data

    async def clear_precursor(self, pair):
        """Puts the precursor back to 0 before its pair can become the reference pair."""
        addr = regmap.coef_address("ffe", pair, FFE_PRECURSOR)
        await self.write_and_read(self.env, addr, 0, 0, f"precursor of pair {pair} cleared")

    async def body(self):
        env = self.env
        await env.start_bench()
        await env.pins.cycles(3 * 4)
        cases = []
        for number, (phase, slot) in enumerate((phase, slot) for slot in range(SLOTS)
                                               for phase in range(ROUND_PHASES)):
            refused_value = 0x0002_0000 | number
            values = {0: 0x0001_1000 + 0x111 * number, 1: 0xFFFF_0800 - 0x222 * number}

            # Pair 1 becomes the reference pair, so its precursor is pinned in cycle A
            window = self.next_window(phase)
            record = await self.ctrl_then_write(1, 1, refused_value, window, slot)
            check(record.slverr and record.wait_states == REFUSED_WAIT_STATES,
                  f"write to the precursor of the new reference pair 1 after REF_PAIR 1 in "
                  f"window {window} slot {slot}: PSLVERR {record.slverr} after "
                  f"{record.wait_states} wait states, expected PSLVERR in cycle A + 2")
            await self.access(env, True, regmap.addr_of("CTRL"), 0)
            kept = await self.read_precursor(1)
            check(kept == 0, f"precursor of pair 1 reads 0x{kept:08X} after a refused write "
                  f"of 0x{refused_value:08X}, expected 0")

            # Pair 0 stops being the reference pair, so its precursor takes the write,
            # and then pair 1 does
            for ref_pair, pair in ((1, 0), (0, 1)):
                window = self.next_window(phase)
                record = await self.ctrl_then_write(ref_pair, pair, values[pair], window, slot)
                check(not record.slverr, f"write to the precursor of pair {pair} after REF_PAIR "
                      f"{ref_pair} in window {window} slot {slot} answered PSLVERR")
                read = await self.read_precursor(pair)
                check(read == word_of(values[pair], 22), f"precursor of pair {pair} reads "
                      f"0x{read:08X} after writing 0x{values[pair]:08X}")
                await self.clear_precursor(pair)
            cases.append((window % ROUND_PHASES, slot))
        check(len(set(cases)) == ROUND_PHASES * SLOTS, f"CTRL writes in round phase and slot {cases}")
        self.results["round phases and slots of the CTRL writes"] = len(set(cases))


@cocotb.test()
async def coefficient_window(dut):
    await run_uvm_test(CoefficientWindow)


@cocotb.test()
async def clip_freeze(dut):
    await run_uvm_test(ClipFreeze)


@cocotb.test()
async def window_reference_pair(dut):
    await run_uvm_test(WindowReferencePair)
