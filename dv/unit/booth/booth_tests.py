"""Booth multiplier: carry-save rows against Python products."""

import random

import cocotb
from cocotb.triggers import Timer


def to_signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


@cocotb.test()
async def random_and_corner_products(dut):
    aw = len(dut.a_i)
    bw = len(dut.b_i)
    pw = aw + bw
    rng = random.Random(7)
    corners = [-(1 << (aw - 1)), (1 << (aw - 1)) - 1, 0, 1, -1]
    bcorners = [-(1 << (bw - 1)), (1 << (bw - 1)) - 1, 0, 1, -1]
    cases = [(a, b) for a in corners for b in bcorners]
    cases += [(rng.randrange(-(1 << (aw - 1)), 1 << (aw - 1)),
               rng.randrange(-(1 << (bw - 1)), 1 << (bw - 1))) for _ in range(3000)]
    for a, b in cases:
        dut.a_i.value = a & ((1 << aw) - 1)
        dut.b_i.value = b & ((1 << bw) - 1)
        await Timer(1, "ns")
        got = to_signed(int(dut.sum_o.value) + int(dut.carry_o.value), pw)
        assert got == a * b, f"a={a} b={b}: expected {a * b}, seen {got}"
