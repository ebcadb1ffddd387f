"""Booth multiplier: carry-save rows against Python products."""

import itertools
import os
import random

import cocotb
from cocotb.triggers import Timer


def to_signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def booth_bias(aw, bw):
    """Sign bias a kept-bias product carries: 2^(aw+1) at every digit weight."""
    return sum(1 << (aw + 1 + 2 * i) for i in range((bw + 1) // 2))


def operand_cases(aw, bw):
    if os.environ.get("BOOTH_EXHAUSTIVE") == "1":
        return list(itertools.product(range(-(1 << (aw - 1)), 1 << (aw - 1)),
                                      range(-(1 << (bw - 1)), 1 << (bw - 1))))
    rng = random.Random(7)
    corners = [-(1 << (aw - 1)), (1 << (aw - 1)) - 1, 0, 1, -1]
    bcorners = [-(1 << (bw - 1)), (1 << (bw - 1)) - 1, 0, 1, -1]
    cases = [(a, b) for a in corners for b in bcorners]
    cases += [(rng.randrange(-(1 << (aw - 1)), 1 << (aw - 1)),
               rng.randrange(-(1 << (bw - 1)), 1 << (bw - 1))) for _ in range(3000)]
    return cases


@cocotb.test()
async def products(dut):
    aw = len(dut.a_i)
    bw = len(dut.b_i)
    outw = len(dut.sum_o)
    keep_bias = os.environ["BOOTH_KEEP_BIAS"] == "1"
    bias = booth_bias(aw, bw)
    cases = operand_cases(aw, bw)
    assert cases, "no operands"
    for a, b in cases:
        dut.a_i.value = a & ((1 << aw) - 1)
        dut.b_i.value = b & ((1 << bw) - 1)
        await Timer(1, "ns")
        total = int(dut.sum_o.value) + int(dut.carry_o.value)
        if keep_bias:
            # Exact, so no carry may leave the top bit
            assert total == a * b + bias, (
                f"a={a} b={b}: expected {a * b + bias}, seen {total}")
        else:
            got = to_signed(total, outw)
            assert got == to_signed(a * b, outw), f"a={a} b={b}: expected {a * b}, seen {got}"
    dut._log.info("%d products checked, keep bias %d", len(cases), keep_bias)
