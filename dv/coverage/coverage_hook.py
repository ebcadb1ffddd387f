"""Pytest plugin that builds every lorsim run with Verilator coverage and keeps its data."""

import hashlib
import itertools
import json
import os
import shutil
import sys
import time
from pathlib import Path

from cocotb_tools import runner as cocotb_runner

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
import lorsim  # noqa: E402

CONTROL = Path(__file__).resolve().with_name("coverage.vlt")
COVERAGE_ARGS = ["--coverage-line", "--coverage-user", str(CONTROL)]
DATA = Path(os.environ.get("LOR_COVERAGE_DATA", lorsim.build_root() / "coverage_data"))
GROUP = os.environ.get("LOR_COVERAGE_GROUP", "")

plain_run = lorsim.run
plain_build = cocotb_runner.Verilator.build
plain_build_command = cocotb_runner.Verilator._build_command
counter = itertools.count()
build_seconds = []


def build_command(self):
    """Verilator and make commands with the optimization level moved to OPT_FAST.

    A -CFLAGS level reaches every file, also the __Slow ones with the coverage
    point table and the VPI symbol table, which run once. gcc took over half an
    hour on them at -O1 for the reduced top level, so they are compiled at -O0.
    """
    commands = plain_build_command(self)
    verilate, make = commands[0], commands[-1]
    level = None
    kept = []
    arguments = iter(verilate)
    for argument in arguments:
        value = next(arguments) if argument == "-CFLAGS" else None
        if value is not None and value.startswith("-O"):
            level = value
        else:
            kept += [argument] if value is None else [argument, value]
    if level is None or make[0] != "make":
        raise RuntimeError("coverage build: the runner's commands are not the expected pair")
    verilate[:] = kept
    make += [f"OPT_FAST={level}", f"OPT_GLOBAL={level}", "OPT_SLOW=-O0"]
    return commands


def timed_build(self, *args, **kwargs):
    start = time.monotonic()
    try:
        return plain_build(self, *args, **kwargs)
    finally:
        build_seconds.append(time.monotonic() - start)


def rtl_digests():
    """Digest of every RTL file, so the report can tell runs built from other versions."""
    rtl = lorsim.SRC_ROOT / "rtl"
    return {path.relative_to(lorsim.SRC_ROOT).as_posix(): hashlib.sha1(path.read_bytes()).hexdigest()
            for path in sorted(rtl.glob("*.sv"))}


def tag(text):
    return "".join(c if c.isalnum() or c in "-_" else "-" for c in str(text))


def collect(build_dir, stem):
    """Move the run's coverage.dat and bench cover point files into DATA."""
    found = {}
    dat = build_dir / "coverage.dat"
    if dat.is_file():
        target = DATA / f"{stem}.dat"
        shutil.move(dat, target)
        found["dat"] = target.name
    points = []
    for json_file in sorted(build_dir.glob("coverage_*.json")):
        target = DATA / f"{stem}.{json_file.name}"
        shutil.move(json_file, target)
        points.append(target.name)
    found["points"] = points
    return found


def run(name, toplevel, test_module, *args, **kwargs):
    kwargs["build_args"] = list(kwargs.get("build_args") or []) + COVERAGE_ARGS
    build_dir = lorsim.build_root() / name
    index = next(counter)
    stem = "_".join(tag(part) for part in (GROUP, f"{index:03d}", name, test_module,
                                            kwargs.get("testcase") or "all",
                                            kwargs.get("seed", 12345)) if part)

    # Stale files from an earlier run would be credited to this one
    build_dir.mkdir(parents=True, exist_ok=True)
    for old in [build_dir / "coverage.dat", *build_dir.glob("coverage_*.json")]:
        old.unlink(missing_ok=True)

    record = {"stem": stem, "group": GROUP, "build": name, "toplevel": toplevel,
              "module": test_module, "testcase": kwargs.get("testcase"),
              "seed": kwargs.get("seed", 12345),
              "test": os.environ.get("PYTEST_CURRENT_TEST", "").rsplit(" (", 1)[0],
              "status": "pass", "error": None, "rtl": rtl_digests()}
    build_seconds.clear()
    start = time.monotonic()
    try:
        plain_run(name, toplevel, test_module, *args, **kwargs)
    except BaseException as error:
        record["status"] = "fail"
        record["error"] = f"{type(error).__name__}: {error}".splitlines()[0][:300]
        raise
    finally:
        record["seconds"] = round(time.monotonic() - start, 1)
        record["build_seconds"] = round(sum(build_seconds), 1)
        record.update(collect(build_dir, stem))
        with open(DATA / "runs.jsonl", "a") as handle:
            handle.write(json.dumps(record) + "\n")


def pytest_configure(config):
    DATA.mkdir(parents=True, exist_ok=True)
    lorsim.run = run
    cocotb_runner.Verilator._build_command = build_command
    cocotb_runner.Verilator.build = timed_build
