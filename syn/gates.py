#!/usr/bin/env python3
"""Simulate a laid-out unit's netlists in Icarus with the ASAP7 cell models."""

import argparse
import json
import os
import re
import sys
from pathlib import Path

from cocotb_tools.check_results import get_results
from cocotb_tools.runner import get_runner

REPO = Path(__file__).resolve().parents[1]
DV = REPO / "dv"
CELL_GROUPS = ("AO", "INVBUF", "OA", "SIMPLE", "SEQ")

# The unit bench test that each netlist must pass after the reset check.
# Data outputs are left out of the reset check because data registers carry
# no reset (only control state is reset).
UNITS = {
    "lor_seq": {"module": "seq_tests", "test": "start_up_walk",
                "path": DV / "unit" / "csr", "data_outputs": []},
}

# Netlists of one layout run: after synthesis and after routing
STAGES = {"synth": "1_2_yosys.v", "final": "6_final.v"}


def cell_models():
    """The platform's behavioural cell models, read in place."""
    flow_home = os.environ.get("FLOW_HOME")
    if not flow_home:
        raise SystemExit("gates: FLOW_HOME is not set")
    stdcell = Path(flow_home) / "platforms" / "asap7" / "verilog" / "stdcell"
    models = []
    for group in CELL_GROUPS:
        found = sorted(stdcell.glob(f"asap7sc7p5t_{group}_RVT_TT_*.v"))
        if not found:
            raise SystemExit(f"gates: no {group} cell model in {stdcell}")
        models.append(found[0])

    # Tap, filler and decap cells of the routed netlist have no function
    empty = stdcell / "empty.v"
    if not empty.is_file():
        raise SystemExit(f"gates: no {empty}")
    return models + [empty]


def ports(netlist, unit):
    """Input and output names of the unit's module in a flat netlist."""
    text = netlist.read_text()
    head = re.search(rf"^module\s+{re.escape(unit)}\s*\(", text, re.MULTILINE)
    if not head:
        raise SystemExit(f"gates: no module {unit} in {netlist}")
    body = text[head.end():text.index("endmodule", head.end())]
    found = {"input": [], "output": []}
    for direction, name in re.findall(r"^\s*(input|output)\s+(?:\[[^\]]+\]\s*)?(\S+?)\s*;",
                                      body, re.MULTILINE):
        found[direction].append(name.lstrip("\\"))
    if not found["output"]:
        raise SystemExit(f"gates: no output port of {unit} in {netlist}")
    return found["input"], found["output"]


def run(netlist, unit, stage, build):
    setup = UNITS[unit]
    inputs, outputs = ports(netlist, unit)
    missing = [name for name in ("clk_i", "rst_ni") if name not in inputs]
    if missing:
        raise SystemExit(f"gates: {netlist} has no {', '.join(missing)}")
    unknown = sorted(set(setup["data_outputs"]) - set(outputs))
    if unknown:
        raise SystemExit(f"gates: {unit} has no output {', '.join(unknown)}")
    controls = [name for name in outputs if name not in setup["data_outputs"]]

    build_dir = build / f"{unit}_{stage}"
    runner = get_runner("icarus")
    runner.build(sources=[*cell_models(), netlist], hdl_toplevel=unit, build_dir=build_dir,
                 timescale=("1ns", "1ps"), always=True)
    # The runner hands its own sys.path to the simulator as PYTHONPATH
    for path in (REPO / "syn", setup["path"], DV):
        if str(path) not in sys.path:
            sys.path.insert(0, str(path))
    env = {
        "LOR_GATE_INPUTS": json.dumps([n for n in inputs if n not in ("clk_i", "rst_ni")]),
        "LOR_GATE_CONTROLS": json.dumps(controls),
    }
    results = runner.test(test_module=["gate_tests", setup["module"]], hdl_toplevel=unit,
                          testcase=["reset_from_x", setup["test"]], build_dir=build_dir,
                          test_dir=build_dir, extra_env=env, seed=1,
                          results_xml=str(build_dir / "results.xml"))
    tests, failed = get_results(results)
    print(f"gates: {unit} {stage} netlist ({netlist}): {tests - failed} of {tests} tests passed")
    return tests == 2 and failed == 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("pnr", type=Path, help="build folder of make pnr")
    parser.add_argument("--unit", default=os.environ.get("LOR_UNIT", "lor_seq"))
    parser.add_argument("--size", default=os.environ.get("LOR_SIZE", "reduced"))
    parser.add_argument("--build", type=Path, help="simulation folder")
    args = parser.parse_args()
    if args.unit not in UNITS:
        raise SystemExit(f"gates: no gate-level test for {args.unit}, only {', '.join(UNITS)}")

    nickname = f"{args.unit}_{args.size}"
    results = args.pnr / nickname / "results" / "asap7" / nickname / "base"
    build = args.build or args.pnr.parent / "gates"
    passed = True
    for stage, name in STAGES.items():
        netlist = results / name
        if not netlist.is_file():
            print(f"gates: no {stage} netlist {netlist}, run make pnr first", file=sys.stderr)
            passed = False
            continue
        passed &= run(netlist.resolve(), args.unit, stage, build.resolve())
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
