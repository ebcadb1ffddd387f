"""The DFE state ends only in a window in which the symbol alignment is quiet, and
ALIGN_DONE is set by the first export window at the latest (specification, Sequencer,
Convergence, and Symbol alignment, Final choice, restart and retrain)."""

import pytest

from lorfloat import FloatModel
from lormodel import align
from lormodel import config as reg
from model_drive import Run
from test_model_align import MAIN, PAIR, SIXTEENTH, align_config, align_ctrl, preload, \
    step_quiet
from test_model_slide_back import set_tap_one, step_mse, step_to

AGC, ECHO, FFE, NEXT, DFE, EXPORT = 1, 2, 3, 4, 5, 6
RESTART_AGC_WINDOWS = 19
# FFE from window 17, NEXT from 47, DFE from 57
FFE_WINDOWS = 30
NEXT_WINDOWS = 10
NEXT_LAST = 56
PRECURSOR = {-1: -2000, 1: 24 * SIXTEENTH}
MSE_THRESH_DFE = reg.MSE_THRESH_BASE + 12
MSE_THRESH_DATA = reg.MSE_THRESH_BASE + 16
# An average over four windows, trusted after 16 windows of a state
MSE_SHIFT = 2


def wait_run(dfe=1, **writes):
    """Dwell 0, so a pair decides in the first window its precursor asks."""
    cfg = align_config(ffe=FFE_WINDOWS, nxt=NEXT_WINDOWS, dfe=dfe,
                       **{"0x110": align_ctrl(dwell=0), **writes})
    run = Run(cfg)
    preload(run, 0)
    return run


def ask(run, step, window):
    """The precursor of PAIR asks for `step` from `window` on."""
    step_to(run, window)
    ffe = run.model.coefficients()["ffe"].copy()
    ffe[PAIR, MAIN - 1] = PRECURSOR[step] << 8
    run.model.set_coefficients(ffe=ffe)


def moves(run):
    return [(move.decided, move.pair, move.step) for move in run.model.aligner.decisions]


def states_and_done(run):
    return run.loops["state"], [out.debug["align_done"] for out in run.out]


def plain_sequence(dfe_windows, restart, length):
    """State and ALIGN_DONE of every window without a move: idle, then 8 AGC, 8 echo,
    30 FFE and 10 NEXT windows, DFE for `dfe_windows`, then export or a restart, with
    the bit held from the second DFE window until the end of the restart window. The
    AGC state of a restart lasts 19 windows."""
    states = [0] + [AGC] * 8 + [ECHO] * 8 + [FFE] * FFE_WINDOWS + [NEXT] * NEXT_WINDOWS
    states += [DFE] * dfe_windows
    done = [0] * (NEXT_LAST + 2) + [1] * dfe_windows
    if restart:
        states += [AGC] * RESTART_AGC_WINDOWS + [ECHO] * 8
    states += [FFE if restart else EXPORT] * (length - len(states))
    done += [0 if restart else 1] * (length - len(done))
    return states, done


# DFE duration, the DFE window from which every MSE is under the DFE threshold, and
# whether the export check fails
@pytest.mark.parametrize("dfe,converged,restart", [
    (1, None, False),
    (3, None, False),
    (200, 40, False),
    (200, 40, True),
])
def test_run_without_a_move_is_unchanged(dfe, converged, restart):
    writes = {"0x58": MSE_SHIFT, hex(MSE_THRESH_DFE): 1000 if converged else 0,
              hex(MSE_THRESH_DATA): 50 if restart else 0}
    run = wait_run(dfe=dfe, **writes)
    length = NEXT_LAST + 80
    # Every pair asks for nothing, and the MSE is over the DFE threshold until
    # `converged` windows into the DFE state
    dfe_first = NEXT_LAST + 1
    step_mse(run, dfe_first, 100)
    if converged:
        step_mse(run, converged, 5000)
    step_mse(run, length - len(run.out), 100)
    assert moves(run) == [] and run.model.aligner.returns == []
    dfe_windows = converged + 1 if converged else dfe
    states, done = plain_sequence(dfe_windows, restart, length)
    assert run.loops["state"] == states
    assert [out.debug["align_done"] for out in run.out] == done
    assert run.model.restart_window == (dfe_first + dfe_windows if restart else None)


@pytest.mark.parametrize("step", [-1, 1])
def test_move_in_the_last_next_window(step):
    run = wait_run()
    ask(run, step, NEXT_LAST)
    # A move by -1 holds the DFE state until the gain following has run out
    last = NEXT_LAST + 3 + align.FOLLOW_WINDOWS if step < 0 else NEXT_LAST + 3
    step_quiet(run, last + 3 - len(run.out))
    states, done = states_and_done(run)
    assert moves(run) == [(NEXT_LAST, PAIR, step)]
    assert run.model.aligner.returns == []
    assert states[NEXT_LAST] == NEXT
    assert states[NEXT_LAST + 1:last + 1] == [DFE] * (last - NEXT_LAST)
    assert states[last + 1] == EXPORT
    # ALIGN_DONE from the first export window on
    assert done[last] == 0 and done[last + 1:last + 3] == [1, 1]


def test_return_ends_the_wait_three_windows_later():
    run = wait_run()
    ask(run, -1, NEXT_LAST)
    step_to(run, 200)
    set_tap_one(run, 0)
    step_quiet(run, 8)
    states, done = states_and_done(run)
    assert run.model.aligner.returns == [(200, PAIR)]
    assert states[200:205] == [DFE] * 4 + [EXPORT]
    # The returned pair waits for its retry at the end of the DFE state, so the bit
    # follows in the second export window
    assert done[200:207] == [0] * 5 + [1, 1]
    assert [out.debug["align"][PAIR] for out in run.out[202:208]] == [-1, 0, 0, 0, 0, 0]


def test_return_in_the_last_dfe_window():
    # The pair moves in the FFE state and its gain following ends there too, so the
    # single DFE window decides the return
    ffe = 4200
    run = Run(align_config(ffe=ffe, nxt=NEXT_WINDOWS, dfe=1))
    preload(run, -2000)
    dfe_first = 17 + ffe + NEXT_WINDOWS
    step_to(run, dfe_first)
    assert run.model.aligner.follow == [0] * 4 and run.model.aligner.align[PAIR] == -1
    set_tap_one(run, 0)
    step_quiet(run, 8)
    states, done = states_and_done(run)
    assert states[dfe_first - 1] == NEXT
    assert run.model.aligner.returns == [(dfe_first, PAIR)]
    assert states[dfe_first:dfe_first + 5] == [DFE] * 4 + [EXPORT]
    assert done[dfe_first:dfe_first + 7] == [0] * 5 + [1, 1]
    # No check in export, so the waiting pair keeps its old alignment
    assert run.model.aligner.align[PAIR] == 0 and len(run.model.aligner.decisions) == 1


def test_convergence_end_waits():
    run = wait_run(dfe=100_000, **{"0x58": MSE_SHIFT, hex(MSE_THRESH_DFE): 1000})
    ask(run, -1, NEXT_LAST)
    last = NEXT_LAST + 3 + align.FOLLOW_WINDOWS
    step_mse(run, last + 3 - len(run.out), 100)
    states, done = states_and_done(run)
    assert moves(run) == [(NEXT_LAST, PAIR, -1)]
    # Converged from the 16th DFE window, held until the alignment is quiet
    assert states[NEXT_LAST + 1:last + 1] == [DFE] * (last - NEXT_LAST)
    assert states[last + 1] == EXPORT
    assert done[last] == 0 and done[last + 1] == 1


def test_export_check_restart_waits():
    # A duration of 1 would export unchecked, but the wait runs the counter past the
    # 16 windows of the average, so the check applies where the state ends
    run = wait_run(**{"0x58": MSE_SHIFT, hex(MSE_THRESH_DATA): 50})
    ask(run, -1, NEXT_LAST)
    last = NEXT_LAST + 3 + align.FOLLOW_WINDOWS
    step_mse(run, last + 3 - len(run.out), 100)
    states, _ = states_and_done(run)
    assert states[NEXT_LAST + 1:last + 1] == [DFE] * (last - NEXT_LAST)
    assert states[last + 1] == AGC
    assert run.model.restart_window == last + 1
    assert run.cfg.read(reg.RESTARTS) & 0xFFFF == 1


def test_line_block_restart_does_not_wait(monkeypatch):
    run = wait_run()
    ask(run, -1, NEXT_LAST)
    blocked = 300
    step_to(run, blocked)
    assert run.model.aligner.follow[PAIR] > 0
    monkeypatch.setattr(run.model.follower, "blocked", lambda *args: True)
    step_quiet(run, 1)
    monkeypatch.undo()
    step_quiet(run, 3)
    states, _ = states_and_done(run)
    assert states[blocked] == DFE and states[blocked + 1] == AGC
    assert run.model.restart_window == blocked + 1
    assert run.model.aligner.follow == [0] * 4


@pytest.mark.parametrize("step", [-1, 1])
def test_double_precision_model_waits(step):
    model = FloatModel(align_config(ffe=FFE_WINDOWS, nxt=NEXT_WINDOWS, dfe=1,
                                    **{"0x110": align_ctrl(dwell=0)}), reduced=True)
    states = []

    def run_to(window):
        while model.window < window:
            states.append(model.step([0] * 4, [0] * 4)["seq_state"])

    run_to(NEXT_LAST)
    model.ffe[PAIR, MAIN - 1] = PRECURSOR[step] / 4096
    last = NEXT_LAST + 3 + align.FOLLOW_WINDOWS if step < 0 else NEXT_LAST + 3
    run_to(last + 3)
    assert [(move.decided, move.step) for move in model.aligner.decisions] == [(NEXT_LAST, step)]
    assert states[NEXT_LAST] == NEXT
    assert states[NEXT_LAST + 1:last + 1] == [DFE] * (last - NEXT_LAST)
    assert states[last + 1] == EXPORT
