"""Gate-level checks on a laid-out unit: reset from X, then the unit's own test."""

import json
import os

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer
from cocotb.utils import get_sim_time

from csr_model import cfg_word
from window_bench import default_regs

CYCLES_AFTER_RESET = 24


def unknown_bits(dut, names):
    """Output names whose value holds an X or Z bit."""
    return [name for name in names if not getattr(dut, name).value.is_resolvable]


@cocotb.test()
async def reset_from_x(dut):
    """Every flop starts at X. Reset is asserted and released before the first
    clock edge, so no flop can be cleared by clocking known data into it, and
    every control output must be known from then on."""
    assert get_sim_time() == 0, "the reset check must be the first test of the run"
    inputs = json.loads(os.environ["LOR_GATE_INPUTS"])
    controls = json.loads(os.environ["LOR_GATE_CONTROLS"])
    assert controls, "no control output to check"

    for name in inputs:
        getattr(dut, name).value = 0
    if "cfg_i" in inputs:
        dut.cfg_i.value = cfg_word(default_regs())
    dut.clk_i.value = 0
    dut.rst_ni.value = 1
    await Timer(1, unit="ns")

    # Some output must still be unknown here, or the run did not start from X
    before = unknown_bits(dut, controls)
    assert before, "every control output is known before reset, so the run did not start from X"
    dut._log.info("unknown before reset: %s", ", ".join(before))

    dut.rst_ni.value = 0
    await Timer(1, unit="ns")
    unknown = unknown_bits(dut, controls)
    assert not unknown, f"in reset: unknown {', '.join(unknown)}"
    dut.rst_ni.value = 1
    await Timer(1, unit="ns")

    cocotb.start_soon(Clock(dut.clk_i, 1666, unit="ps").start())
    for cycle in range(CYCLES_AFTER_RESET):
        await FallingEdge(dut.clk_i)
        unknown = unknown_bits(dut, controls)
        assert not unknown, f"cycle {cycle} after reset: unknown {', '.join(unknown)}"
    dut._log.info("%d control outputs known in reset and %d cycles after it",
                  len(controls), CYCLES_AFTER_RESET)
