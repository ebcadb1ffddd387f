"""Top-level tests of lor_top, reduced size unless marked slow."""

import os
import resource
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
    # The simulator is a child process, so its processor time tells the cost of a
    # case also on a loaded machine
    children = resource.getrusage(resource.RUSAGE_CHILDREN)
    try:
        lorsim.run(build, "lor_top", module, filelist=filelist, testcase=testcase,
                   seed=seed, extra_env=extra)
    finally:
        used = resource.getrusage(resource.RUSAGE_CHILDREN)
        cpu = used.ru_utime + used.ru_stime - children.ru_utime - children.ru_stime
        line = (f"{module} {testcase or ''} {env or ''}: {time.monotonic() - start:.1f} s wall, "
                f"{cpu:.1f} s processor")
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


# About 83,300 windows, 14 to 22 minutes on the shared machine
@pytest.mark.slow
def test_align_depths():
    run_top("top_align", "lor_reduced.f", "top_reduced", testcase="align_depths")


def test_align_short():
    run_top("top_align", "lor_reduced.f", "top_reduced", testcase="align_short")


@pytest.mark.xfail(reason="pairs 1 and 2 move by +1 in the FFE state, but the old main tap "
                   "stays in tap M + 1 beside the new one, the gain loop then takes the "
                   "moved pairs' digital gain to 0 and they never retrain (7 % of the data "
                   "decisions right); the design matches the model", strict=False)
def test_align_plus():
    run_top("top_align", "lor_reduced.f", "top_reduced", testcase="align_plus")


@pytest.mark.slow
@pytest.mark.parametrize("case", [
    "pair_skew_link",
    pytest.param("quiet_after_drift_link", marks=pytest.mark.xfail(
        reason="pair 0's MSE after the refresh is 2.7 times its level before the quiet, "
        "also on the design before the frequency acquisition", strict=False)),
    pytest.param("modulo_wrap_link", marks=pytest.mark.xfail(
        reason="pair 1 decides 98.3 % of the symbols next to the wrap point right, "
        "against 99 %", strict=False)),
])
def test_link_after_full_startup(case):
    run_top("top_link", "lor_reduced.f", "top_reduced", testcase=case)


# The short crossing cases hold the reference pair's ADC word, which drives the
# follower one code per window in the direction the case picks. The working-link cases
# take about 22,600 windows to reach data and cross with far-end ramps.
@pytest.mark.parametrize("case", [
    "cross_both_ways",
    "two_backward",
    "frozen_round_trip",
    "skewed_swap",
    "steady_code",
    "path_length",
    "hold_search",
    "blocked_edge",
    "blocked_startup",
    pytest.param("working_link", marks=pytest.mark.slow),
    pytest.param("cross_both_ways_link", marks=pytest.mark.slow),
    pytest.param("path_length_link", marks=pytest.mark.slow),
])
def test_master(case):
    run_top("top_master", "lor_reduced.f", "top_reduced", testcase=case)


# Frequency acquisition in the shortened echo state, and the same registers in the
# master role, where nothing may move before the FFE state
@pytest.mark.parametrize("case", ["slave_acquisition", "master_acquisition"])
def test_acquisition(case):
    run_top("top_slave", "lor_reduced.f", "top_reduced", testcase=case)


@pytest.mark.slow
@pytest.mark.xfail(reason="one code wrap in data mode by window 40,126 where two are expected",
                   strict=False)
def test_slave_ppm():
    run_top("top_slave", "lor_reduced.f", "top_reduced", testcase="slave_ppm")


def test_startup_restart():
    run_top("top_events", "lor_reduced.f", "top_reduced", testcase="startup_restart")


def test_noisy_startup_restart():
    run_top("top_events", "lor_reduced.f", "top_reduced", testcase="noisy_startup_restart")


def test_interrupts():
    run_top("top_events", "lor_reduced.f", "top_reduced", testcase="interrupts")


def test_retrain_in_switch_window():
    run_top("top_events", "lor_reduced.f", "top_reduced", testcase="retrain_in_switch_window")


def test_shortest_startup():
    run_top("top_events", "lor_reduced.f", "top_reduced", testcase="shortest_startup")


def test_back_to_back_restarts():
    run_top("top_events", "lor_reduced.f", "top_reduced", testcase="back_to_back_restarts")


@pytest.mark.slow
def test_counter_saturation():
    run_top("top_events", "lor_reduced.f", "top_reduced", testcase="counter_saturation")


def test_coefficient_window():
    run_top("top_window", "lor_reduced.f", "top_reduced", testcase="coefficient_window")


# Decision history held through data mode, CTRL.REF_PAIR taken by a window write in its
# first access cycle, and PHASE_ACQUIRED after quiet and refresh
@pytest.mark.parametrize("case", [
    "retrain_history_ffe",
    "retrain_history_next",
    "retrain_history_dfe",
    "retrain_echo_dfe",
])
def test_held_history(case):
    run_top("top_history", "lor_reduced.f", "top_reduced", testcase=case)


def test_window_reference_pair():
    run_top("top_window", "lor_reduced.f", "top_reduced", testcase="window_reference_pair")


def test_acquired_after_refresh():
    run_top("top_master", "lor_reduced.f", "top_reduced", testcase="acquired_after_refresh")


def test_clip_freeze():
    run_top("top_window", "lor_reduced.f", "top_reduced", testcase="clip_freeze")


def test_diag_reflections():
    run_top("top_diag", "lor_reduced.f", "top_reduced", testcase="diag_reflections")


@pytest.mark.slow
@pytest.mark.xfail(reason="pair 3 reports DIAG_TAP 127 where the channel's reflection at 60 m "
                   "peaks at tap 126; not located", strict=False)
def test_diag_reflections_full():
    run_top("top_diag", "lor_full.f", "top_full", testcase="diag_reflections_full")


@pytest.mark.slow
def test_full_100m_30k():
    run_top("top_full", "lor_full.f", "top_full", testcase="bit_exact_100m")


@pytest.mark.slow
def test_full_10m_startup():
    run_top("top_full", "lor_full.f", "top_full", testcase="startup_10m")


# About 16,000 windows, 3 to 25 minutes on the shared machine. Without the return
# pairs 2 and 3 of seed 4, pairs 1 and 2 of seed 8 and pair 0 of seed 26 slide back
# after their move by -1, and pair 1 of seed 18 stalls at -1.
@pytest.mark.parametrize("seed", [4, 8, 18, 26])
def test_align_slide(seed):
    run_top("top_align_slide", "lor_reduced.f", "top_reduced", testcase="align_slide",
            env={"LOR_SLIDE_SEED": str(seed)})
