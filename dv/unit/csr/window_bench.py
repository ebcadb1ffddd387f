"""Window-stepped driver for the control units, with the time base of lor_afe_if."""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from csr_model import NUM_PAIRS, RW_REGS, cfg_word, pack

SOFT_W = 14


def to_signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def default_regs():
    return {a: r for a, (_, r) in RW_REGS.items()}


def slicer_word(outs):
    """Pack one slicer_out_t per pair (dicts with any of the fields), pair 0 lowest."""
    word = 0
    for p in reversed(range(NUM_PAIRS)):
        o = outs[p]
        mask = (1 << SOFT_W) - 1
        fields = [(14, o.get("soft", 0) & mask), (14, o.get("unreduced", 0) & mask),
                  (14, o.get("rebuilt", 0) & mask), (14, o.get("err", 0) & mask),
                  (5, o.get("dec", 0) & 0x1F), (1, o.get("sign", 0)), (1, o.get("impulse", 0)),
                  (1, o.get("erasure", 0)), (1, o.get("qualify", 0)), (1, o.get("valid", 0))]
        word = (word << 66) | pack(fields)
    return word


def loop_word(agc=0, gain=0, blw=0, ted=0, mse=0, hold=0, freq=0):
    return pack([(1, agc), (1, gain), (1, blw), (1, ted), (1, mse), (1, hold), (1, freq)])


class WindowBench:
    """Releases reset, then steps whole windows. Inputs for window T are applied
    in its slot-0 cycle and held, outputs are sampled in its slot-1 cycle."""

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.window = -1
        # Called in every cycle with (run, slot, phase) for inputs that change
        # within a window
        self.cycle_drive = None
        dut.rst_ni.value = 0
        dut.tb_i.value = 0
        cocotb.start_soon(Clock(dut.clk_i, 1666, unit="ps").start())

    def set_cfg(self, regs, diag_start=0):
        self.dut.cfg_i.value = cfg_word(regs, diag_start)

    async def _cycle(self, drive=None, sample=None):
        await FallingEdge(self.dut.clk_i)
        result = sample() if sample else None
        c = self.cycle
        slot = c % 3
        run = int(c >= 3)
        phase = ((c // 3) - 1) % 4 if run else 0
        self.dut.tb_i.value = run << 5 | int(slot == 2) << 4 | slot << 2 | phase
        if self.cycle_drive:
            self.cycle_drive(run, slot, phase)
        if drive:
            drive()
        self.cycle += 1
        return result

    async def start(self, drive=None):
        """Hold reset, release it, then run the three cycles before window 0."""
        for _ in range(3):
            await FallingEdge(self.dut.clk_i)
        if drive:
            drive()
        await FallingEdge(self.dut.clk_i)
        self.dut.rst_ni.value = 1
        self.cycle = 0
        for _ in range(3):
            await self._cycle()

    async def step(self, drive=None, sample=None, first=None):
        """Run the next window and return what sample() saw in its slot 1. With
        first, return that too, sampled in slot 0, as (first, sample)."""
        self.window += 1
        early = await self._cycle(drive=drive, sample=first)
        result = await self._cycle(sample=sample)
        await self._cycle()
        return (early, result) if first else result
