"""lor_next unit tests against the exact Python canceller model."""

import cocotb

import canc_scenarios
import line_scenarios


@cocotb.test()
async def random_stream(dut):
    """Random words and coefficients, then read-modify-write and fresh writes mid-stream."""
    await canc_scenarios.random_stream(dut, "next")


@cocotb.test()
async def saturation(dut):
    """Full-scale words and coefficients of both signs, and the exact saturation edges."""
    await canc_scenarios.saturation(dut, "next")


@cocotb.test()
async def visibility(dut):
    """Tap-by-tap writes: read in window T, written back in T + 1, used from T + 2."""
    await canc_scenarios.visibility(dut, "next")


@cocotb.test()
async def line_moves(dut):
    """Forward, backward, straight back, two in a row and the walk back to 0."""
    await line_scenarios.line_moves(dut, "next")


@cocotb.test()
async def line_round_trip(dut):
    """Periodic words: a moved line gives the neighbouring estimate, a round trip the one before."""
    await line_scenarios.line_round_trip(dut, "next")


@cocotb.test()
async def line_stream(dut):
    """Random words, updates and follower positions with line moves at random windows."""
    await line_scenarios.line_stream(dut, "next")
