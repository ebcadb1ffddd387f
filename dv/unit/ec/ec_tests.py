"""lor_ec unit tests against the exact Python canceller model."""

import cocotb

import canc_scenarios
import shift_scenarios


@cocotb.test()
async def random_stream(dut):
    """Random words and coefficients, then read-modify-write and fresh writes mid-stream."""
    await canc_scenarios.random_stream(dut, "ec")


@cocotb.test()
async def saturation(dut):
    """Full-scale words and coefficients of both signs, and the exact saturation edges."""
    await canc_scenarios.saturation(dut, "ec")


@cocotb.test()
async def visibility(dut):
    """Tap-by-tap writes: read in window T, written back in T + 1, used from T + 2."""
    await canc_scenarios.visibility(dut, "ec")


@cocotb.test()
async def shift_rules(dut):
    """Forward and backward moves, exact restores, double moves, the end guard and the boundary."""
    await shift_scenarios.shift_rules(dut, "ec")


@cocotb.test()
async def shift_stream(dut):
    """Random words and updates with realignments every few windows."""
    await shift_scenarios.shift_stream(dut, "ec")
