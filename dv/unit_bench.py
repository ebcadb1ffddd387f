"""Small helpers shared by the unit benches."""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Timer


def to_signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def pack(values, width):
    word = 0
    for i, value in enumerate(values):
        word |= (value & ((1 << width) - 1)) << (i * width)
    return word


async def reset_then_clock(dut, inputs):
    """Zero the named inputs, pulse rst_n and only then start clk."""
    for name in inputs:
        getattr(dut, name).value = 0
    dut.rst_n.value = 1
    await Timer(1, unit="ns")
    dut.rst_n.value = 0
    await Timer(3, unit="ns")
    dut.rst_n.value = 1
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start(start_high=False))
