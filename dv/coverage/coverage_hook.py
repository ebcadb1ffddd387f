"""Pytest plugin that builds every lorsim run with Verilator coverage and keeps its data."""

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

COVERAGE_ARGS = ["--coverage-line", "--coverage-user"]
DATA = Path(os.environ.get("LOR_COVERAGE_DATA", lorsim.build_root() / "coverage_data"))

# The cocotb runner hard-codes make -j 4. We lower it because coverage builds
# share the machine with the other test runs.
cocotb_runner.MAX_PARALLEL_BUILD_JOBS = int(os.environ.get("LOR_COVERAGE_JOBS", "2"))

plain_run = lorsim.run
counter = itertools.count()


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
    stem = "_".join(tag(part) for part in (f"{index:03d}", name, test_module,
                                            kwargs.get("testcase") or "all",
                                            kwargs.get("seed", 12345)))

    # Stale files from an earlier run would be credited to this one
    build_dir.mkdir(parents=True, exist_ok=True)
    for old in [build_dir / "coverage.dat", *build_dir.glob("coverage_*.json")]:
        old.unlink(missing_ok=True)

    record = {"stem": stem, "build": name, "toplevel": toplevel, "module": test_module,
              "testcase": kwargs.get("testcase"), "seed": kwargs.get("seed", 12345),
              "test": os.environ.get("PYTEST_CURRENT_TEST", "").rsplit(" (", 1)[0],
              "status": "pass", "error": None}
    start = time.monotonic()
    try:
        plain_run(name, toplevel, test_module, *args, **kwargs)
    except BaseException as error:
        record["status"] = "fail"
        record["error"] = f"{type(error).__name__}: {error}".splitlines()[0][:300]
        raise
    finally:
        record["seconds"] = round(time.monotonic() - start, 1)
        record.update(collect(build_dir, stem))
        with open(DATA / "runs.jsonl", "a") as handle:
            handle.write(json.dumps(record) + "\n")


def pytest_configure(config):
    DATA.mkdir(parents=True, exist_ok=True)
    lorsim.run = run
