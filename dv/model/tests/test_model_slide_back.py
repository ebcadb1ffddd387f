"""Return of a pair whose move by -1 fails, after a slide-back or a stall
(specification, Symbol alignment)."""

import numpy as np
import pytest

from lorfloat import FloatModel
from lormodel import align
from lormodel.align import Aligner, Move
from model_drive import Run
from test_model_align import MAIN, MAIN_REGISTER, MOVED_WINDOW, PAIR, align_config, \
    check_carried_write, preload, step_quiet

DECIDED = MOVED_WINDOW - 3
BLOCK_END = DECIDED + 29
RETURN_FLOOR = 1792
RETRY_LEVEL = 1 << 12


def set_tap_one(run, stated, pair=PAIR):
    dfe = run.model.coefficients()["dfe"].copy()
    dfe[pair, 0] = stated << 8
    run.model.set_coefficients(dfe=dfe)


def step_to(run, window):
    step_quiet(run, window - len(run.out))


def moved_run(skew=(0, 0, 0, 0), **writes):
    run = Run(align_config(skew=skew, **writes), keep_coefficients=True)
    ffe, dfe = preload(run, -2000)
    step_to(run, BLOCK_END + 1)
    align_held = [out.debug["align"][PAIR] for out in run.out]
    assert align_held[MOVED_WINDOW - 1:MOVED_WINDOW + 1] == [0, -1]
    return run, ffe, dfe


def expected_return(ffe, dfe, saved_ffe, saved_dfe):
    """Registers of one pair after a return, written out tap by tap."""
    new_ffe = [0] * 16
    for k in range(16):
        if k == MAIN:
            new_ffe[k] = MAIN_REGISTER
        elif k < MAIN or k == MAIN + 1:
            new_ffe[k] = int(saved_ffe[k])
        else:
            new_ffe[k] = int(ffe[k - 1])
    new_dfe = [int(dfe[k + 1]) for k in range(23)] + [int(saved_dfe[23])]
    return new_ffe, new_dfe


def held_align(run):
    return [out.debug["align"][PAIR] for out in run.out]


def step_mse(run, count, mse):
    """Steps with MSE_p held at `mse` for every pair. The monitor is overwritten
    ahead of every window, so the held value does not depend on the words."""
    shift = run.cfg.settings().mse_shift
    for _ in range(count):
        run.model.mse_acc = [mse << shift] * 4
        step_quiet(run, 1)


def test_return_gives_back_the_registers_of_the_move():
    run, ffe, dfe = moved_run()
    # What the LMS engine might have learned since the move
    edited_ffe = run.model.coefficients()["ffe"].copy()
    edited_ffe[PAIR, 1] = 777 << 8
    edited_ffe[PAIR, MAIN + 1] = -333 << 8
    edited_ffe[PAIR, 9] = 1234 << 8
    edited_ffe[PAIR, 15] = -55 << 8
    run.model.set_coefficients(ffe=edited_ffe)
    edited_dfe = run.model.coefficients()["dfe"].copy()
    edited_dfe[PAIR, 4] = 4321 << 8
    edited_dfe[PAIR, 23] = -99 << 8
    run.model.set_coefficients(dfe=edited_dfe)
    set_tap_one(run, RETURN_FLOOR - 1)
    T = len(run.out)
    before = {group: run.model.coefficients()[group].copy() for group in ("ffe", "dfe")}
    step_quiet(run, 40)

    assert run.model.aligner.returns == [(T, PAIR)]
    assert run.model.aligner.stalls == []
    align_held = held_align(run)
    assert align_held[T:T + 4] == [-1, -1, -1, 0]
    held = run.coefficients
    # The edits above were made ahead of window T, so they show from T + 1
    for window in range(T + 1, T + 3):
        assert (held[window]["ffe"][PAIR] == before["ffe"][PAIR]).all(), window
        assert (held[window]["dfe"][PAIR] == before["dfe"][PAIR]).all(), window
    new_ffe, new_dfe = expected_return(before["ffe"][PAIR], before["dfe"][PAIR],
                                       ffe[PAIR], dfe[PAIR])
    assert held[T + 3]["ffe"][PAIR].tolist() == new_ffe
    assert held[T + 3]["dfe"][PAIR].tolist() == new_dfe
    for p in (0, 2, 3):
        assert (held[T + 3]["ffe"][p] == before["ffe"][p]).all()
        assert (held[T + 3]["dfe"][p] == before["dfe"][p]).all()


def test_return_undoes_a_move_on_registers_that_did_not_adapt():
    run, ffe, dfe = moved_run()
    set_tap_one(run, 0)
    T = len(run.out)
    step_quiet(run, 10)
    assert run.model.aligner.returns == [(T, PAIR)]
    held = run.coefficients[T + 3]
    assert (held["ffe"][PAIR] == ffe[PAIR]).all()
    assert (held["dfe"][PAIR] == dfe[PAIR]).all()


def test_return_is_blocked_like_a_move(monkeypatch):
    # A stall with a short grace, since the engine overwrites a preloaded tap 1
    monkeypatch.setattr(align, "STALL_WINDOWS", 30)
    monkeypatch.setattr(align, "STALL_MSE_SHIFT", 0)
    run = Run(align_config(frozen=False), keep_coefficients=True)
    preload(run, -2000)
    rng = np.random.default_rng(4)
    for _ in range(MOVED_WINDOW + 90):
        run.step(rng.integers(-600, 600, 4).tolist(), rng.integers(-300, 300, 4).tolist())
    T = MOVED_WINDOW + 30
    assert run.model.aligner.returns == [(T, PAIR)] and run.model.aligner.stalls == [(T, PAIR)]
    assert run.model.aligner.follow[PAIR] == 0
    q = np.array(run.loops["q"])
    assert not q[T + 1:T + 30, PAIR].any()
    assert q[T + 30, PAIR] or not run.streams["qualify"][T + 30][PAIR]
    # Nothing lands on the pair from the return edge until its block has drained
    held = run.coefficients
    for window in range(T + 3, T + 32):
        assert (held[window]["ffe"][PAIR] == held[T + 3]["ffe"][PAIR]).all(), window
        assert (held[window]["dfe"][PAIR] == held[T + 3]["dfe"][PAIR]).all(), window


def test_window_write_in_the_return_slots_is_carried():
    run, _, _ = moved_run()
    set_tap_one(run, 0)
    T = len(run.out)
    step_quiet(run, 1)
    assert run.model.aligner.returns == [(T, PAIR)]
    check_carried_write(run, T)


def test_return_moves_the_lane_back():
    run, _, _ = moved_run(skew=(0, 3, 0, 0))
    set_tap_one(run, RETURN_FLOOR - 1)
    T = len(run.out)
    # An MSE at the retry level keeps the pair on its old alignment
    step_mse(run, 60, RETRY_LEVEL)
    assert run.model.aligner.returns == [(T, PAIR)]
    # Output held in window T is index T - 11 - D_p, and D_p is back at SKEW + 1
    soft = run.stream("soft", 9)
    for window in range(T + 3 + 20, len(run.out)):
        assert run.out[window].rx_soft[PAIR] == int(soft[window - 11 - 4, PAIR]), window


def test_tap_one_at_the_floor_keeps_the_move():
    run, _, _ = moved_run()
    set_tap_one(run, RETURN_FLOOR)
    step_quiet(run, 40)
    assert run.out[-1].debug["align"][PAIR] == -1
    assert run.model.aligner.returns == []


def test_no_return_inside_the_move_block():
    run = Run(align_config(), keep_coefficients=True)
    preload(run, -2000)
    step_to(run, MOVED_WINDOW + 1)
    set_tap_one(run, 0)
    step_to(run, BLOCK_END + 6)
    align_held = held_align(run)
    assert align_held[BLOCK_END:BLOCK_END + 5] == [-1, -1, -1, -1, 0]
    assert run.model.aligner.returns == [(BLOCK_END + 1, PAIR)]


def test_no_return_once_the_choice_is_final(monkeypatch):
    # The DFE state begins in window 57 and the follow counter runs out 4,095 windows
    # after the move, which sets the done bit. The random words keep the MSE high,
    # so the stall is held off here.
    monkeypatch.setattr(align, "STALL_MSE_SHIFT", 40)
    run = Run(align_config(ffe=30, nxt=10, dfe=5000), keep_coefficients=True)
    preload(run, -2000)
    watched = MOVED_WINDOW + align.FOLLOW_WINDOWS
    step_to(run, watched + 2)
    assert run.loops["state"][-1] == 5
    done = [out.debug["align_done"] for out in run.out]
    assert done[watched] == 0 and done[watched + 1] == 1
    monkeypatch.setattr(align, "STALL_MSE_SHIFT", 0)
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
    step_mse(run, 40, RETRY_LEVEL)
    align_held = held_align(run)
    done = [out.debug["align_done"] for out in run.out]
    assert run.model.aligner.returns == [(200, PAIR)]
    assert align_held[200:204] == [-1, -1, -1, 0]
    # The return clears the follow counter, and the done bit waits while it is in
    # flight and then while the pair waits for its retry in the DFE state
    assert run.loops["state"][-1] == 5
    assert done[201:] == [0] * (len(run.out) - 201)


def test_returned_pair_is_not_moved_again_over_the_retry_level():
    run, _, _ = moved_run()
    set_tap_one(run, 0)
    step_mse(run, 4, RETRY_LEVEL)
    ffe = run.model.coefficients()["ffe"].copy()
    ffe[PAIR, 3] = -2000 << 8
    run.model.set_coefficients(ffe=ffe)
    step_mse(run, 40, RETRY_LEVEL)
    aligner = run.model.aligner
    # The precursor asks for -1 in every window, and the check stays off
    assert [(move.decided, move.step) for move in aligner.decisions] == [(DECIDED, -1)]
    assert run.out[-1].debug["align"][PAIR] == 0
    assert aligner.return_count == [0, 1, 0, 0]
    assert aligner.count[PAIR] == 0

    # A start-up restart clears the count
    aligner.restart(len(run.out))
    assert aligner.return_count == [0] * 4


def test_restart_drops_a_late_return():
    W = 1000
    aligner = Aligner()
    aligner.moves = [Move(W - 3, 1, 1, undo=True), Move(W - 2, 2, 1, undo=True)]
    aligner.restart(W)
    kept, dropped = aligner.moves
    assert kept.step == 1 and kept.undo
    assert dropped.step == 0 and dropped.undo
    # The block of the dropped return still applies
    assert aligner.blocks(2, W + 20) and not aligner.blocks(2, W + 28)


@pytest.mark.parametrize("follow,mse,stalls", [
    (align.FOLLOW_WINDOWS - align.STALL_WINDOWS, 1 << align.STALL_MSE_SHIFT, True),
    (align.FOLLOW_WINDOWS - align.STALL_WINDOWS + 1, 1 << align.STALL_MSE_SHIFT, False),
    (1, 1 << align.STALL_MSE_SHIFT, True),
    (0, 1 << align.STALL_MSE_SHIFT, False),
    (1, (1 << align.STALL_MSE_SHIFT) - 1, False),
])
def test_stall_bounds(follow, mse, stalls):
    aligner = Aligner()
    aligner.align = (0, -1, 0, 0)
    aligner.follow = [0, follow, 0, 0]
    returning, stalled = aligner.failed(100, align.STATE_NEXT, [2048] * 4, 2048, [mse] * 4)
    assert returning == stalled == ([PAIR] if stalls else [])


def test_move_by_plus_one_has_no_return():
    run = Run(align_config(), keep_coefficients=True)
    preload(run, 24 * 256)
    step_to(run, BLOCK_END + 1)
    set_tap_one(run, 0)
    step_quiet(run, 20)
    assert run.out[-1].debug["align"][PAIR] == 1
    assert run.model.aligner.returns == []


def step_with_mse(run, count, amplitude):
    """Steps the run and gives MSE_p held in every window stepped."""
    held = []
    for _ in range(count):
        rng = np.random.default_rng(len(run.out))
        run.step(rng.integers(-amplitude, amplitude, 4).tolist(),
                 rng.integers(-300, 300, 4).tolist())
        held.append(run.model.status["mse"][PAIR])
    return held


@pytest.mark.parametrize("grace", [align.STALL_WINDOWS, 100])
def test_stall_returns_once_the_grace_has_passed(monkeypatch, grace):
    # Every MSE passes a level of 1, so only the grace holds the return
    monkeypatch.setattr(align, "STALL_WINDOWS", grace)
    monkeypatch.setattr(align, "STALL_MSE_SHIFT", 0)
    run, ffe, dfe = moved_run(ffe=5000)
    step_to(run, MOVED_WINDOW + grace + 10)
    T = MOVED_WINDOW + grace
    aligner = run.model.aligner
    assert aligner.returns == [(T, PAIR)] and aligner.stalls == [(T, PAIR)]
    assert held_align(run)[T:T + 4] == [-1, -1, -1, 0]
    held = run.coefficients[T + 3]
    assert (held["ffe"][PAIR] == ffe[PAIR]).all()
    assert (held["dfe"][PAIR] == dfe[PAIR]).all()


def test_stall_needs_the_mse_level(monkeypatch):
    # Louder words from 20 windows after the grace raise the MSE
    grace = MOVED_WINDOW + align.STALL_WINDOWS
    monkeypatch.setattr(align, "STALL_MSE_SHIFT", 40)
    run, _, _ = moved_run(ffe=5000)
    first = len(run.out)
    held = step_with_mse(run, grace + 20 - first, 60) + step_with_mse(run, 200, 1000)
    assert run.model.aligner.returns == []

    # Rerun with the level just above the MSE held at the end of the grace
    shift = held[grace - first].bit_length()
    expected = next(T for T in range(grace, first + len(held))
                    if held[T - first] >= 1 << shift)
    assert expected > grace
    monkeypatch.setattr(align, "STALL_MSE_SHIFT", shift)
    run, _, _ = moved_run(ffe=5000)
    step_with_mse(run, grace + 20 - first, 60)
    step_with_mse(run, expected + 4 - len(run.out), 1000)
    assert run.model.aligner.returns == [(expected, PAIR)]
    assert run.model.aligner.stalls == [(expected, PAIR)]


def test_no_stall_return_after_the_follow_period(monkeypatch):
    monkeypatch.setattr(align, "STALL_MSE_SHIFT", 40)
    run, _, _ = moved_run(ffe=5000)
    step_to(run, MOVED_WINDOW + align.FOLLOW_WINDOWS + 1)
    aligner = run.model.aligner
    assert aligner.follow[PAIR] == 0 and run.loops["state"][-1] == 3
    monkeypatch.setattr(align, "STALL_MSE_SHIFT", 0)
    step_quiet(run, 40)
    assert aligner.returns == [] and run.out[-1].debug["align"][PAIR] == -1


def test_earlier_return_touches_no_tap(monkeypatch):
    monkeypatch.setattr(align, "RETURN_TAPS", False)
    run, _, _ = moved_run()
    set_tap_one(run, 0)
    T = len(run.out)
    before = {group: run.model.coefficients()[group].copy() for group in ("ffe", "dfe")}
    step_quiet(run, 40)
    assert run.model.aligner.returns == [(T, PAIR)]
    assert held_align(run)[T:T + 2] == [-1, 0]
    for group, values in before.items():
        assert np.array_equal(run.model.coefficients()[group], values), group


def test_double_precision_model_returns_too(monkeypatch):
    model = FloatModel(align_config(), reduced=True)
    model.ffe[PAIR, 3] = -2000 / 4096
    model.dfe[PAIR] = np.random.default_rng(2).uniform(-50, 50, 24)
    ffe, dfe = model.ffe.copy(), model.dfe.copy()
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
    step(3)
    assert model.aligner.returns == [(T, PAIR)]
    assert model.aligner.align[PAIR] == 0
    assert model.ffe[PAIR, 3] == 0
    # The returned registers stand from window T + 3
    step(1)
    assert np.array_equal(model.ffe, ffe) and np.array_equal(model.dfe, dfe)

    # A stall of the same pair after a second move, with every MSE above the level
    monkeypatch.setattr(align, "STALL_MSE_SHIFT", 0)
    model = FloatModel(align_config(ffe=5000), reduced=True)
    model.ffe[PAIR, 3] = -2000 / 4096
    step(MOVED_WINDOW + align.STALL_WINDOWS + 4)
    assert model.aligner.stalls == [(MOVED_WINDOW + align.STALL_WINDOWS, PAIR)]
    assert model.aligner.align[PAIR] == 0
