"""A pair moved by -1 whose DFE tap 1 falls below the training level less an
eighth returns to alignment 0 without a tap change (specification, Symbol
alignment, Return after a slide-back)."""

import numpy as np

from lorfloat import FloatModel
from lormodel import align
from model_drive import Run
from test_model_align import MOVED_WINDOW, PAIR, align_config, preload, step_quiet

DECIDED = MOVED_WINDOW - 3
BLOCK_END = DECIDED + 29
RETURN_FLOOR = 1792


def set_tap_one(run, stated, pair=PAIR):
    dfe = run.model.coefficients()["dfe"].copy()
    dfe[pair, 0] = stated << 8
    run.model.set_coefficients(dfe=dfe)


def step_to(run, window):
    step_quiet(run, window - len(run.out))


def moved_run(skew=(0, 0, 0, 0), **writes):
    run = Run(align_config(skew=skew, **writes), keep_coefficients=True)
    preload(run, -2000)
    step_to(run, BLOCK_END + 1)
    align_held = [out.debug["align"][PAIR] for out in run.out]
    assert align_held[MOVED_WINDOW - 1:MOVED_WINDOW + 1] == [0, -1]
    return run


def test_pair_returns_without_touching_a_tap():
    run = moved_run(skew=(0, 3, 0, 0))
    set_tap_one(run, RETURN_FLOOR - 1)
    before = {group: run.model.coefficients()[group].copy() for group in ("ffe", "dfe")}
    T = len(run.out)
    step_quiet(run, 60)
    align_held = [out.debug["align"][PAIR] for out in run.out]
    assert align_held[T] == -1 and align_held[T + 1] == 0
    assert run.model.aligner.returns == [(T, PAIR)]
    assert run.model.aligner.follow[PAIR] == 0
    for group, values in before.items():
        assert np.array_equal(run.model.coefficients()[group], values), group
    # The pair's qualify is not blocked by the return
    assert all(out.debug["qualify"][PAIR] for out in run.out[T:T + 40])
    # Output held in window T is index T - 11 - D_p, and D_p is back at SKEW + 1
    soft = run.stream("soft", 9)
    for window in range(T + 4, len(run.out)):
        assert run.out[window].rx_soft[PAIR] == int(soft[window - 11 - 4, PAIR]), window


def test_tap_one_at_the_floor_keeps_the_move():
    run = moved_run()
    set_tap_one(run, RETURN_FLOOR)
    step_quiet(run, 40)
    assert run.out[-1].debug["align"][PAIR] == -1
    assert run.model.aligner.returns == []


def test_no_return_inside_the_move_block():
    run = Run(align_config(), keep_coefficients=True)
    preload(run, -2000)
    step_to(run, MOVED_WINDOW + 1)
    set_tap_one(run, 0)
    step_to(run, BLOCK_END + 4)
    align_held = [out.debug["align"][PAIR] for out in run.out]
    assert align_held[BLOCK_END] == -1 and align_held[BLOCK_END + 1] == -1
    assert align_held[BLOCK_END + 2] == 0
    assert run.model.aligner.returns == [(BLOCK_END + 1, PAIR)]


def test_no_return_once_the_choice_is_final():
    # The DFE state begins in window 57 and the follow counter runs out 4,095 windows
    # after the move, which sets the done bit
    run = Run(align_config(ffe=30, nxt=10, dfe=5000), keep_coefficients=True)
    preload(run, -2000)
    watched = MOVED_WINDOW + align.FOLLOW_WINDOWS
    step_to(run, watched + 2)
    assert run.loops["state"][-1] == 5
    done = [out.debug["align_done"] for out in run.out]
    assert done[watched] == 0 and done[watched + 1] == 1
    set_tap_one(run, 0)
    step_quiet(run, 20)
    assert run.out[-1].debug["align"][PAIR] == -1
    assert run.model.aligner.returns == []


def test_return_in_the_dfe_state_comes_before_the_done_bit():
    run = Run(align_config(ffe=30, nxt=10, dfe=5000), keep_coefficients=True)
    preload(run, -2000)
    step_to(run, 200)
    assert run.loops["state"][-1] == 5 and run.out[-1].debug["align_done"] == 0
    set_tap_one(run, 1000)
    step_quiet(run, 4)
    align_held = [out.debug["align"][PAIR] for out in run.out]
    done = [out.debug["align_done"] for out in run.out]
    assert run.model.aligner.returns == [(200, PAIR)]
    assert align_held[201] == 0
    # The return clears the follow counter, so the done bit follows at once
    assert done[201] == 0 and done[202] == 1


def test_returned_pair_is_not_moved_again():
    run = moved_run()
    set_tap_one(run, 0)
    ffe = run.model.coefficients()["ffe"].copy()
    ffe[PAIR, 3] = -2000 << 8
    run.model.set_coefficients(ffe=ffe)
    step_quiet(run, 40)
    aligner = run.model.aligner
    # The precursor asks for -1 in every window, and the check stays off
    assert [(move.decided, move.step) for move in aligner.decisions] == [(DECIDED, -1)]
    assert run.out[-1].debug["align"][PAIR] == 0
    assert aligner.returned == [False, True, False, False]
    assert aligner.count[PAIR] == 0

    # A start-up restart clears the flag
    aligner.restart(len(run.out))
    assert aligner.returned == [False] * 4


def test_move_by_plus_one_has_no_return():
    run = Run(align_config(), keep_coefficients=True)
    preload(run, 24 * 256)
    step_to(run, BLOCK_END + 1)
    set_tap_one(run, 0)
    step_quiet(run, 20)
    assert run.out[-1].debug["align"][PAIR] == 1
    assert run.model.aligner.returns == []


def test_double_precision_model_returns_too():
    model = FloatModel(align_config(), reduced=True)
    model.ffe[PAIR, 3] = -2000 / 4096
    rng = np.random.default_rng(1)

    def step(count):
        for _ in range(count):
            model.step(rng.integers(-200, 200, 4).tolist(), rng.integers(-300, 300, 4).tolist())

    step(BLOCK_END + 1)
    assert model.aligner.align[PAIR] == -1
    # Soft units here, so the floor is 448
    model.dfe[PAIR, 0] = 448.0
    step(8)
    assert model.aligner.align[PAIR] == -1
    model.dfe[PAIR, 0] = 447.0
    T = model.window
    ffe, dfe = model.ffe.copy(), model.dfe.copy()
    step(1)
    assert model.aligner.align[PAIR] == 0
    assert model.aligner.returns == [(T, PAIR)]
    assert np.array_equal(model.ffe, ffe) and np.array_equal(model.dfe, dfe)
