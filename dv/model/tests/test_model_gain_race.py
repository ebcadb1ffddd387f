"""After a move by -1, DFE tap 1 of the moved pair follows the gain in eighths.

Without it the gain loop raises a moved pair's gain faster than DFE tap 1 can
follow, and in a short start-up the pair fails to retrain (specification, Symbol
alignment, The move).
"""

import sys
from pathlib import Path

from lormodel import align
from lormodel import config as reg
from model_drive import Run
from test_model_align import FFE_FIRST, PAIR, align_config, preload, step_quiet

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "targets"))

import align_starts  # noqa: E402

CURSOR_REGISTER = 2048 << 8
# DFE group on in the FFE state with steps too small to move a tap, and the gain
# loop never started, so only the rule changes DFE tap 1 and the test sets the gain
DFE_STILL = 0x0300_1F1F
LOOP_START_NO_GAIN = 0x0003_030F
GAIN_INIT = 128
# Dwell 2: the check decides in the fourth FFE window, the lanes read the move 3 later
MOVED = FFE_FIRST + 6


def follow_config():
    cfg = align_config()
    cfg.write(reg.GROUP_DFE, DFE_STILL)
    cfg.write(reg.LOOP_START, LOOP_START_NO_GAIN)
    return cfg


def tap_one(run, pair=PAIR):
    """DFE tap 1 register held in the window after the last one stepped."""
    return int(run.model.coefficients()["dfe"][pair, 0])


def set_gain(run, gain):
    run.model.gain_acc = [gain << 8 if p == PAIR else g for p, g in enumerate(run.model.gain_acc)]


def step_to(run, window):
    step_quiet(run, window - run.model.window)


def test_tap_one_follows_the_gain_in_eighths(monkeypatch):
    # The DFE state lasts until the rule ends, and the random words raise the MSE
    # above the stall level within it, so the stall test is held off to let the
    # move stand
    monkeypatch.setattr(align, "STALL_MSE_SHIFT", 32)
    run = Run(follow_config())
    _, dfe = preload(run, -1536)
    # aligner.align is the alignment held in the window after the last one stepped
    step_to(run, MOVED - 1)
    assert run.model.aligner.align[PAIR] == 0
    step_to(run, MOVED + 1)
    aligner = run.model.aligner
    assert aligner.align[PAIR] == -1
    assert aligner.reference[PAIR] == GAIN_INIT
    assert aligner.follow[PAIR] == align.FOLLOW_WINDOWS - 1
    assert tap_one(run) == CURSOR_REGISTER

    # The gain up by an eighth of the reference: tap 1 read in the next phase-0
    # window (32) is written back times 9/8, held from window 34
    step_to(run, 30)
    set_gain(run, GAIN_INIT + GAIN_INIT // 8)
    step_to(run, 33)
    assert tap_one(run) == CURSOR_REGISTER
    step_to(run, 34)
    up = CURSOR_REGISTER + (CURSOR_REGISTER >> 3)
    assert tap_one(run) == up
    assert aligner.reference[PAIR] == 144

    # Down by an eighth of the new reference (144 - 18): times 7/8 in window 36
    set_gain(run, 126)
    step_to(run, 38)
    down = up - (up >> 3)
    assert tap_one(run) == down
    assert aligner.reference[PAIR] == 126

    # Short of an eighth (126 + 15): no step
    set_gain(run, 140)
    step_to(run, 60)
    assert tap_one(run) == down
    assert aligner.reference[PAIR] == 126

    # The other pairs never follow
    for p in (0, 2, 3):
        assert tap_one(run, p) == dfe[p, 0]
        assert aligner.follow[p] == 0

    # The rule ends FOLLOW_WINDOWS windows after the move
    last = MOVED + align.FOLLOW_WINDOWS - 1
    step_to(run, last + 1)
    assert aligner.follow[PAIR] == 0
    set_gain(run, 200)
    step_to(run, last + 12)
    assert tap_one(run) == down


def test_move_by_plus_one_does_not_follow():
    run = Run(follow_config())
    preload(run, 20 * 256)
    step_to(run, MOVED + 1)
    assert run.model.aligner.align[PAIR] == 1
    assert run.model.aligner.follow == [0] * 4


def test_moved_pairs_retrain_in_the_short_start_up(rule=True):
    """The AlignShort stimulus of dv/tests/top_align.py, with the AGC state from
    window 14: pairs 1 and 2 move by -1 in the FFE state (windows 9,047 and
    9,408), and every pair decides at least 99 % of the partner's symbols right
    in data mode. Without the rule pair 2 decides 76 % right."""
    try:
        result = align_starts.run_case("short", 7, rule)
    finally:
        align.FOLLOW_GAIN = True
    assert sorted((pair, step) for _, pair, step in result["moves"]) == [(1, -1), (2, -1)]
    assert result["pass"], align_starts.describe(result)
