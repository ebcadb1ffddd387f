"""Top-level tests of lor_top, reduced size unless marked slow."""

import os
import sys
import time
from pathlib import Path

import pytest

DV = Path(__file__).resolve().parents[1]
# The cocotb runner hands this process's sys.path to the simulator
for path in (DV, DV / "model", DV / "tb", DV / "tests"):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))
import lorsim  # noqa: E402

PYTHONPATH = os.pathsep.join(sys.path)


def run_top(module, filelist, build, testcase=None, seed=12345, env=None):
    extra = {"PYTHONPATH": PYTHONPATH,
             "LOR_COVERAGE_DIR": str(lorsim.build_root() / build)}
    extra.update(env or {})
    start = time.monotonic()
    try:
        lorsim.run(build, "lor_top", module, filelist=filelist, testcase=testcase,
                   seed=seed, extra_env=extra)
    finally:
        line = f"{module} {testcase or ''} {env or ''}: {time.monotonic() - start:.1f} s wall"
        print(line)
        with open(lorsim.build_root() / "top_wall_times.txt", "a") as log:
            log.write(line + "\n")


def test_scoreboard_self_check():
    run_top("top_selfcheck", "lor_reduced.f", "top_reduced")


def test_registers():
    run_top("top_regs", "lor_reduced.f", "top_reduced")


def test_resets():
    run_top("top_resets", "lor_reduced.f", "top_reduced")


@pytest.mark.parametrize("seed", [1, 2, 3, 4])
def test_random_closed_loop(seed):
    run_top("top_random", "lor_reduced.f", "top_reduced", testcase="random_closed_loop",
            env={"LOR_RANDOM_SEED": str(seed)})


def test_pair_skew_startup():
    run_top("top_link", "lor_reduced.f", "top_reduced", testcase="pair_skew_startup")


def test_quiet_after_drift():
    run_top("top_link", "lor_reduced.f", "top_reduced", testcase="quiet_after_drift")


def test_modulo_wrap():
    run_top("top_link", "lor_reduced.f", "top_reduced", testcase="modulo_wrap")


@pytest.mark.slow
@pytest.mark.parametrize("case", ["pair_skew_link", "quiet_after_drift_link", "modulo_wrap_link"])
def test_link_after_full_startup(case):
    run_top("top_link", "lor_reduced.f", "top_reduced", testcase=case)


# The crossing cases steer the loop over a symbol boundary with far-end phase
# steps. Their short start-up leaves no working link, and even with one the loop
# on 1 m loses the partner after a step of a fifth of a symbol, so they stay out
# of the default run and are expected to fail until they are rebuilt.
CROSSING = pytest.mark.slow, pytest.mark.xfail(
    reason="no crossing within 8,000 windows: the loop does not follow 0.2 UI far-end steps",
    strict=False)


@pytest.mark.parametrize("case", [
    pytest.param("cross_both_ways", marks=CROSSING),
    pytest.param("two_backward", marks=CROSSING),
    pytest.param("frozen_round_trip", marks=CROSSING),
    pytest.param("skewed_swap", marks=CROSSING),
    "steady_code",
    pytest.param("path_length", marks=CROSSING),
    "hold_forward",
    pytest.param("working_link", marks=pytest.mark.slow),
])
def test_master(case):
    run_top("top_master", "lor_reduced.f", "top_reduced", testcase=case)


def test_startup_restart():
    run_top("top_events", "lor_reduced.f", "top_reduced", testcase="startup_restart")


def test_interrupts():
    run_top("top_events", "lor_reduced.f", "top_reduced", testcase="interrupts")


def test_shortest_startup():
    run_top("top_events", "lor_reduced.f", "top_reduced", testcase="shortest_startup")


def test_restart_in_clear_round():
    run_top("top_events", "lor_reduced.f", "top_reduced", testcase="restart_in_clear_round")


@pytest.mark.slow
def test_counter_saturation():
    run_top("top_events", "lor_reduced.f", "top_reduced", testcase="counter_saturation")


def test_coefficient_window():
    run_top("top_window", "lor_reduced.f", "top_reduced", testcase="coefficient_window")


def test_clip_freeze():
    run_top("top_window", "lor_reduced.f", "top_reduced", testcase="clip_freeze")


def test_diag_reflections():
    run_top("top_diag", "lor_reduced.f", "top_reduced", testcase="diag_reflections")


@pytest.mark.slow
def test_diag_reflections_full():
    run_top("top_diag", "lor_full.f", "top_full", testcase="diag_reflections_full")


@pytest.mark.slow
def test_full_100m_30k():
    run_top("top_full", "lor_full.f", "top_full", testcase="bit_exact_100m")


@pytest.mark.slow
def test_full_10m_startup():
    run_top("top_full", "lor_full.f", "top_full", testcase="startup_10m")
