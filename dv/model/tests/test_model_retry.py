"""A pair that returned once is moved again, once, under the retry level
(specification, Symbol alignment, Return after a failed move)."""

import numpy as np
import pytest

from lorfloat import FloatModel
from lormodel import align
from lormodel import config as reg
from lormodel.align import Aligner, AlignSettings
from test_model_align import PAIR, align_config, align_ctrl, expected_move
from test_model_slide_back import DECIDED, RETRY_LEVEL, held_align, moved_run, set_tap_one, \
    step_mse

CURSOR_REGISTER = 2048 << 8
# After a return decided in T_r the block holds the check to T_r + 29, and dwell 2
# decides in the fourth window that asks
RETRY_AFTER = 30 + 3
FFE, NEXT, DFE, EXPORT = 3, 4, 5, 6


def returned_run(**writes):
    """A pair moved by -1 and returned by a slide-back in window T_r."""
    run, _, _ = moved_run(**writes)
    set_tap_one(run, 0)
    returned = len(run.out)
    return run, returned


def moves(run):
    return [(move.decided, move.step) for move in run.model.aligner.decisions]


@pytest.mark.parametrize("mse,retries", [(RETRY_LEVEL - 1, True), (RETRY_LEVEL, False)])
def test_returned_pair_is_moved_again_under_the_level(mse, retries):
    run, returned = returned_run()
    step_mse(run, RETRY_AFTER + 40, mse)
    aligner = run.model.aligner
    assert aligner.returns == [(returned, PAIR)]
    retry = returned + RETRY_AFTER
    assert moves(run) == [(DECIDED, -1)] + ([(retry, -1)] if retries else [])
    align_held = held_align(run)
    if not retries:
        assert align_held[returned + 3:] == [0] * (len(run.out) - returned - 3)
        assert aligner.return_count == [0, 1, 0, 0]
        return

    # A move by -1 like the first, with its copies and gain following
    moved = retry + 3
    assert align_held[moved - 1:moved + 1] == [0, -1]
    held = run.coefficients
    new_ffe, new_dfe = expected_move(held[moved - 1]["ffe"][PAIR], held[moved - 1]["dfe"][PAIR], -1)
    assert held[moved]["ffe"][PAIR].tolist() == new_ffe
    assert held[moved]["dfe"][PAIR].tolist() == new_dfe
    assert int(held[moved]["dfe"][PAIR, 0]) == CURSOR_REGISTER
    assert aligner.follow[PAIR] == align.FOLLOW_WINDOWS - (len(run.out) - moved)
    assert aligner.return_count == [0, 1, 0, 0]
    q = np.array(run.loops["q"])
    assert not q[retry + 1:retry + 30, PAIR].any()


def test_retry_waits_for_the_level():
    run, returned = returned_run()
    step_mse(run, 60, RETRY_LEVEL)
    assert moves(run) == [(DECIDED, -1)]
    first = len(run.out)
    step_mse(run, 10, RETRY_LEVEL - 1)
    # The precursor has asked all along, so the dwell starts with the level
    assert moves(run) == [(DECIDED, -1), (first + 3, -1)]


def test_level_applies_to_the_retry():
    run, returned = returned_run(**{"0x110": align_ctrl(level=30)})
    run.cfg.write(reg.ALIGN_CTRL, align_ctrl(level=11))
    step_mse(run, RETRY_AFTER + 10, (1 << 11))
    assert moves(run) == [(DECIDED, -1)]
    first = len(run.out)
    step_mse(run, 10, (1 << 11) - 1)
    assert moves(run) == [(DECIDED, -1), (first + 3, -1)]


def test_retry_is_taken_once():
    run, returned = returned_run()
    retry = returned + RETRY_AFTER
    step_mse(run, RETRY_AFTER + 30 + 1, RETRY_LEVEL - 1)
    assert moves(run) == [(DECIDED, -1), (retry, -1)]

    # The retry slides back as well, and its return restores the old alignment
    set_tap_one(run, 0)
    second = len(run.out)
    step_mse(run, 120, 0)
    aligner = run.model.aligner
    assert aligner.returns == [(returned, PAIR), (second, PAIR)]
    assert aligner.return_count == [0, 2, 0, 0]
    # The precursor asks again under any level, and the check stays off
    assert run.model.coefficients()["ffe"][PAIR, 3] == -2000 << 8
    assert moves(run) == [(DECIDED, -1), (retry, -1)]
    assert held_align(run)[-1] == 0 and aligner.count[PAIR] == 0

    # A start-up restart clears the count
    aligner.restart(len(run.out))
    assert aligner.return_count == [0] * 4


def test_retry_in_the_dfe_state():
    # FFE from window 17, NEXT from 47 and DFE from 57
    run, returned = returned_run(ffe=30, nxt=10, dfe=40)
    step_mse(run, RETRY_AFTER + 20, RETRY_LEVEL - 1)
    states = run.loops["state"]
    retry = returned + RETRY_AFTER
    assert states[returned] == NEXT and states[retry] == DFE
    assert moves(run) == [(DECIDED, -1), (retry, -1)]
    done = [out.debug["align_done"] for out in run.out]
    # The pair waits for its retry in the DFE state, then follows the gain
    assert done[states.index(DFE):] == [0] * (len(run.out) - states.index(DFE))

    # The DFE state outlasts its 40 windows until the retry's gain following ends
    moved = retry + 3
    last = moved + align.FOLLOW_WINDOWS
    step_mse(run, last + 3 - len(run.out), RETRY_LEVEL - 1)
    states = run.loops["state"]
    done = [out.debug["align_done"] for out in run.out]
    assert states[last] == DFE and states[last + 1] == EXPORT
    assert done[last] == 0 and done[last + 1] == 1
    assert run.model.aligner.returns == [(returned, PAIR)]


def test_no_retry_without_the_rule(monkeypatch):
    monkeypatch.setattr(align, "RETRY_RULE", False)
    run, returned = returned_run()
    step_mse(run, RETRY_AFTER + 40, 0)
    assert moves(run) == [(DECIDED, -1)]


SETTINGS = AlignSettings(enable=True, minus=6, plus=20, dwell=0, settle=0)


ASKING = [0, -2000, 0, 0]


@pytest.mark.parametrize("count,state,mse,active", [
    (0, FFE, 1 << 20, True),
    (0, NEXT, 1 << 20, True),
    (0, DFE, 0, False),
    (1, FFE, RETRY_LEVEL - 1, True),
    (1, NEXT, RETRY_LEVEL - 1, True),
    (1, DFE, RETRY_LEVEL - 1, True),
    (1, DFE, RETRY_LEVEL, False),
    (1, EXPORT, 0, False),
    (1, 2, 0, False),
    (2, NEXT, 0, False),
    (2, DFE, 0, False),
])
def test_check_activity(count, state, mse, active):
    aligner = Aligner()
    aligner.return_count = [0, count, 0, 0]
    decided = aligner.check(100, SETTINGS, state, 0, True, ASKING, [0] * 4, [mse] * 4)
    assert [(move.pair, move.step) for move in decided] == ([(PAIR, -1)] if active else [])


def test_retry_asks_in_either_direction_only_from_zero():
    aligner = Aligner()
    aligner.return_count = [0, 1, 0, 0]
    aligner.align = (0, 1, 0, 0)
    # A pair on +1 never waits for the retry
    assert not aligner.check(100, SETTINGS, NEXT, 0, True, ASKING, [0] * 4, [0] * 4)
    assert not aligner.waits(PAIR)
    aligner.align = (0, 0, 0, 0)
    assert aligner.waits(PAIR)
    decided = aligner.check(101, SETTINGS, DFE, 0, True, [0, 24 * 256, 0, 0], [0] * 4, [0] * 4)
    assert [(move.pair, move.step) for move in decided] == [(PAIR, 1)]


def test_double_precision_model_retries():
    model = FloatModel(align_config(), reduced=True)
    model.ffe[PAIR, 3] = -2000 / 4096
    rng = np.random.default_rng(1)

    def step(count, mse=None):
        for _ in range(count):
            if mse is not None:
                model.mse_acc = np.full(4, float(mse) * 2 ** model.cfg.settings().mse_shift)
            model.step(rng.integers(-200, 200, 4).tolist(), rng.integers(-300, 300, 4).tolist())

    step(DECIDED + 30)
    assert model.aligner.align[PAIR] == -1
    model.dfe[PAIR, 0] = 0.0
    returned = model.window
    step(RETRY_AFTER + 10, RETRY_LEVEL)
    assert model.aligner.returns == [(returned, PAIR)]
    assert [(move.decided, move.step) for move in model.aligner.decisions] == [(DECIDED, -1)]
    first = model.window
    step(10, RETRY_LEVEL - 1)
    assert [(move.decided, move.step) for move in model.aligner.decisions] == \
        [(DECIDED, -1), (first + 3, -1)]
    assert model.aligner.align[PAIR] == -1
