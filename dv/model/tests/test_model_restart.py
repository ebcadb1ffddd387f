import numpy as np
import pytest

from model_drive import Run, freeze_all, short_config, step_until
from test_model_line_move import edge_run, push, restart_windows
from lormodel import RefModel
from lormodel.slots import (FFE_MAIN, FFE_PRECURSOR, PHASES, SLOTS, Sizes, dfe_entry, ffe_entry,
                            next_entry)

ZERO = [0] * 4
MSE_THRESH_ECHO = 0xC8
MSE_THRESH_FFE = 0xCC
MSE_THRESH_DATA = 0xD8
DURATION_AGC = 0x14
RESTART_AGC = 19
# Margin on the programmed phases for the first training error and the export check
PHASE_MARGIN = 32


def _states(cfg, count, data_start=None):
    run = Run(cfg)
    run.run([ZERO] * count, [ZERO] * count, data_start=data_start)
    return run, [o.seq_state for o in run.out]


def test_echo_ends_on_convergence_after_the_dwell():
    # Zero input gives zero residual errors, so the MSE is 0 and the echo phase
    # ends once it has lasted S = 2^(1 + 2) = 8 windows
    cfg = short_config(echo=1000, ffe=5, **{"0x58": 1, hex(MSE_THRESH_ECHO): 1})
    _, states = _states(cfg, 20)
    assert states[:13] == [0, 1] + [2] * 8 + [3, 3, 3]


def test_zero_threshold_runs_to_the_duration():
    cfg = short_config(echo=20, **{"0x58": 1})
    _, states = _states(cfg, 30)
    assert states[2:22] == [2] * 20 and states[22] == 3


def test_training_phase_needs_every_pair_below_threshold():
    # In training with zero input every error is -512. With MSE_SHIFT = 1 the
    # average runs A' = A - A/2 + 2^18 from the first training error on.
    def ffe_length(threshold):
        cfg = short_config(ffe=200, **{"0x58": 1, hex(MSE_THRESH_FFE): threshold})
        freeze_all(cfg)
        _, states = _states(cfg, 220)
        return states.count(3)

    # The FFE phase starts in window 3, and the first error (index 0) arrives in window 9
    average, mse = 0, []
    for T in range(3, 203):
        mse.append(average >> 1)
        if T >= 9:
            average = average - (average >> 1) + 512 * 512
    # The phase ends at the first count >= 7 with every MSE below the threshold. Without
    # the dwell, 300000 would end it in its first window.
    assert mse[7] == 131072
    for threshold, length in ((1, 200), (131072, 200), (131073, 8), (300000, 8)):
        assert ffe_length(threshold) == length


def _restart_config(**writes):
    # The export check needs a DFE phase of S = 2^(0 + 2) = 4 windows. The average is
    # then the last squared error, far above the timing hold level, so the loop runs
    # without a hold.
    loops = {"0x48": 0x0E0C_0610, "0x50": 0x0180_0300, "0xEC": 0}
    cfg = short_config(agc=256, echo=1, ffe=1, nxt=2, dfe=4,
                       **{hex(MSE_THRESH_DATA): 100, "0x4C": 200, "0x58": 0}, **loops, **writes)
    return cfg


def test_failed_export_check_restarts_from_agc():
    cfg = _restart_config()
    cfg.write(0x10, 1 << 6)
    run = Run(cfg)
    count = 600
    run.run([ZERO] * count, [ZERO] * count)
    states = [o.seq_state for o in run.out]
    # AGC 1..256, echo 257, FFE 258, NEXT 259..260, DFE 261..264, restart window 265
    assert states[256:266] == [1, 2, 3, 4, 4, 5, 5, 5, 5, 1]
    assert states[266:521] == [1] * 255 and states[521] == 2
    assert [o.irq for o in run.out[264:267]] == [0, 1, 1]
    assert [T for T in range(count) if run.out[T].debug["restart"]] == [265, 529]

    # Front end and timing loop clear at the end of the restart window
    gain = run.loops["gain_acc"]
    assert gain[265].tolist() != [200 << 8] * 4
    assert gain[266].tolist() == [200 << 8] * 4
    assert np.all(run.loops["blw_acc"][265] != 0) and np.all(run.loops["blw_acc"][266] == 0)
    assert run.loops["phi"][265] != 0 and run.loops["integ"][265] != 0
    assert run.loops["phi"][266] == 0 and run.loops["integ"][266] == 0
    assert run.out[266].phase_code == 0
    # The first AGC block raised every code at its end, the restart returns them to 32.
    # The block counter restarts with the clear, so the second AGC state has no block end.
    assert run.out[265].pga == [33] * 4 and run.out[266].pga == [32] * 4
    assert all(o.pga == [32] * 4 for o in run.out[266:600])
    # The MSE average is kept
    assert np.all(run.loops["mse_acc"][266] > 0)


def test_restart_counter_and_interrupt():
    cfg = short_config(agc=1, echo=1, ffe=7, nxt=1, dfe=4,
                       **{hex(MSE_THRESH_DATA): 1, "0x58": 0})
    model = RefModel(cfg)
    restarts, status = [], []
    for T in range(80):
        model.step(ZERO, ZERO)
        restarts.append(cfg.read(0xE8))
        status.append(cfg.read(0x0C))
    # AGC 1, echo 2, FFE 3..9, NEXT 10, DFE 11..14, restart window 15, then AGC for
    # 19 windows and restart windows 47 and 79. With MSE_SHIFT 0 the MSE at the
    # check is the last training error squared.
    assert restarts == [0] * 15 + [1] * 32 + [2] * 32 + [3]
    assert status[14] & 1 << 6 == 0 and status[15] & 1 << 6


def _tap_phase_echo(tap):
    return (tap // SLOTS) % PHASES


def test_restart_clears_every_coefficient_in_one_round():
    cfg = _restart_config(**{"0x04": 1 | 1 << 4})
    freeze_all(cfg)
    run = Run(cfg, keep_coefficients=True)
    rng = np.random.default_rng(12)
    model = run.model
    preload = {
        "ec_head": rng.integers(-(1 << 20), 1 << 20, model.ec_head.shape),
        "ec_tail": rng.integers(-(1 << 16), 1 << 16, model.ec_tail.shape),
        "next": rng.integers(-(1 << 16), 1 << 16, model.next.shape),
        "ffe": rng.integers(-(1 << 16), 1 << 16, model.ffe.shape),
        "dfe": rng.integers(-(1 << 16), 1 << 16, model.dfe.shape),
    }
    preload["ffe"][:, FFE_MAIN] = 4096 << 8
    model.set_coefficients(**preload)
    count = 290
    run.run([ZERO] * count, [ZERO] * count)
    # Restart window 265, clear round 272..275
    sizes = Sizes.build()
    phase_of = {
        "ec_head": lambda row, tap: _tap_phase_echo(tap),
        "ec_tail": lambda row, tap: _tap_phase_echo(tap + sizes.ec_head),
        "next": lambda row, tap: next_entry(sizes, row, tap).phase,
        "ffe": lambda row, tap: ffe_entry(sizes, row, tap).phase,
        "dfe": lambda row, tap: dfe_entry(row, tap + 1).phase,
    }
    for group, values in preload.items():
        for row in range(values.shape[0]):
            for tap in range(values.shape[1]):
                kept = group == "ffe" and (tap == FFE_MAIN or (tap == FFE_PRECURSOR and row == 1))
                phase = phase_of[group](row, tap)
                # Write-back of window 272 + phase lands two windows later
                cleared = 272 + phase + 2
                before = run.coefficients[cleared - 1][group][row, tap]
                after = run.coefficients[cleared][group][row, tap]
                assert before == values[row, tap], (group, row, tap)
                assert after == (values[row, tap] if kept else 0), (group, row, tap)
    assert np.count_nonzero(run.coefficients[276]["ffe"]) > 5
    assert np.count_nonzero(run.coefficients[277]["ffe"]) == 5


def test_window_write_owns_its_slot_in_the_clear_round():
    cfg = _restart_config()
    run = Run(cfg, keep_coefficients=True)
    model = run.model
    model.set_coefficients(ec_head=np.full(model.ec_head.shape, 1000))
    # Echo tap 4 has round cycle 4, so a request in window 272 slot 0 is served in window 273
    access = model.coef_request(0x8000 + 4 * 4, True, 777, window=272, slot=0)
    assert access.slot_window == 273
    count = 280
    run.run([ZERO] * count, [ZERO] * count)
    assert run.coefficients[274]["ec_head"][0, 4] == 1000
    assert run.coefficients[275]["ec_head"][0, 4] == 777
    assert run.coefficients[275]["ec_head"][1, 4] == 0
    assert run.coefficients[279]["ec_head"][0, 4] == 777


def test_a_restart_inside_a_clear_round_keeps_that_round():
    # One-window phases, a DFE phase of S = 4 windows and a failing export check.
    # MSE_SHIFT 0 makes the MSE the last squared error, and the start waits for the
    # first training error. Zero input leaves every tap but the DFE's where it was
    # loaded. The AGC state after a restart outlasts the clear round, so a block
    # forced in the first window of the round makes the second restart.
    cfg = short_config(start=False, dfe=4, **{hex(MSE_THRESH_DATA): 1, "0x58": 0})
    run = Run(cfg, keep_coefficients=True)
    model = run.model
    rng = np.random.default_rng(5)
    groups = ("ec_head", "ec_tail", "next", "ffe", "dfe")
    preload = {group: rng.integers(-(1 << 16), 1 << 16, getattr(model, group).shape)
               for group in groups}
    preload["ffe"][:, FFE_MAIN] = 4096 << 8
    model.set_coefficients(**preload)
    run.run([ZERO] * 10, [ZERO] * 10)
    cfg.write(0x04, cfg.read(0x04) | 1)
    # AGC, echo, FFE and NEXT of one window each and the DFE phase of four
    step_until(lambda: run.step(ZERO, ZERO), lambda: run.out[-1].debug["restart"],
               1 + 1 + 1 + 1 + 4 + PHASE_MARGIN, "the first restart")
    first = len(run.out) - 1
    clear = first + 4 + (-(first + 4)) % 4
    force_block(model, {clear})
    run.run([ZERO] * 20, [ZERO] * 20)
    restarts = [T for T in range(len(run.out)) if run.out[T].debug["restart"]]
    assert restarts == [first, clear + 1]

    # Every coefficient reads 0 from window R + 5 on, before the next round lands
    before = run.coefficients[clear + 1]
    after = run.coefficients[clear + 5]
    for group in groups:
        for row in range(preload[group].shape[0]):
            for tap in range(preload[group].shape[1]):
                kept = group == "ffe" and (tap == FFE_MAIN or (tap == FFE_PRECURSOR and row == 0))
                if group != "dfe":
                    assert before[group][row, tap] == preload[group][row, tap], (group, row, tap)
                assert after[group][row, tap] == (preload[group][row, tap] if kept else 0), \
                    (group, row, tap)


def force_block(model, windows):
    """Sets b in the given windows on top of the follower's own rule.

    The timing loop never runs in AGC, so only a forced b can restart from there.
    """
    blocked = model.follower.blocked
    model.follower.blocked = lambda *args: model.window in windows or blocked(*args)


def _length(states, first):
    length = 0
    while first + length < len(states) and states[first + length] == states[first]:
        length += 1
    return length


def _check_run(agc, count, blocks=()):
    # One echo window, FFE 7, NEXT 1 and DFE 4, then a failing export check
    cfg = short_config(agc=agc, echo=1, ffe=7, nxt=1, dfe=4,
                       **{hex(MSE_THRESH_DATA): 1, "0x58": 0})
    run = Run(cfg)
    force_block(run.model, set(blocks))
    run.run([ZERO] * count, [ZERO] * count)
    states = [o.seq_state for o in run.out]
    restarts = [T for T, o in enumerate(run.out) if o.debug["restart"]]
    return run, states, restarts


@pytest.mark.parametrize("agc", [0, 1, 18, 19, 20, 30])
def test_agc_after_a_failed_export_check_lasts_at_least_19_windows(agc):
    run, states, restarts = _check_run(agc, 200)
    plain = max(agc, 1)
    stretched = max(agc, RESTART_AGC)
    assert states[1:plain + 2] == [1] * plain + [2]

    # Echo 1, FFE 7, NEXT 1 and DFE 4 windows after every AGC state
    expected = [plain + 14]
    while expected[-1] + stretched + 13 < 200:
        expected.append(expected[-1] + stretched + 13)
    assert restarts == expected
    for W in restarts:
        assert _length(states, W) == min(stretched, 200 - W)
        assert states[W - 1] == 5
    assert run.model.cfg.read(0xE8) == len(expected)


def test_agc_from_idle_keeps_its_plain_duration():
    for agc in (1, 2, 5):
        _, states, restarts = _check_run(agc, 12)
        assert not restarts
        assert states[:agc + 3] == [0] + [1] * agc + [2, 3]


@pytest.mark.parametrize("agc, offset, value, length", [(30, 5, 10, 19), (30, 25, 1, 26),
                                                        (10, 5, 30, 30), (1, 18, 30, 30),
                                                        (30, 10, 0, 19)])
def test_restart_floor_uses_the_duration_held_in_the_window(agc, offset, value, length):
    run = Run(short_config(agc=agc, echo=1, ffe=7, nxt=1, dfe=4,
                           **{hex(MSE_THRESH_DATA): 1, "0x58": 0}))
    step_until(lambda: run.step(ZERO, ZERO), lambda: run.out and run.out[-1].debug["restart"],
               max(agc, 1) + 1 + 7 + 1 + 4 + PHASE_MARGIN, "the first restart")
    W = len(run.out) - 1

    # DURATION_AGC takes the new value from window W + offset
    run.run([ZERO] * (offset - 1), [ZERO] * (offset - 1))
    run.model.cfg.write(DURATION_AGC, value)
    run.run([ZERO] * 40, [ZERO] * 40)
    states = [o.seq_state for o in run.out]
    assert _length(states, W) == length and states[W + length] == 2


@pytest.mark.parametrize("agc, offset", [(1, 10), (1, 18), (18, 0), (30, 25), (30, 29)])
def test_restart_inside_the_agc_state_starts_the_19_windows_again(agc, offset):
    first = max(agc, 1) + 14
    block = first + offset
    run, states, restarts = _check_run(agc, first + offset + 80, blocks=[block])
    stretched = max(agc, RESTART_AGC)
    assert restarts[:2] == [first, block + 1]
    assert _length(states, first) == offset + 1 + stretched
    assert states[block + 1 + stretched] == 2
    assert run.model.cfg.read(0xE8) >= 2


def test_agc_after_a_blocked_crossing_lasts_19_windows():
    # DURATION_AGC is 1, so the first AGC state lasts one window
    steered = edge_run(True, **{"0x1C": 5000})
    states = steered.run.loops["state"]
    assert steered.model.cfg.read(DURATION_AGC) == 1 and states[1:3] == [1, 2]
    push(steered, True, 25)
    W = restart_windows(steered)
    assert len(W) == 1
    W = W[0]
    states = steered.run.loops["state"]
    assert states[W - 1] == 3
    assert states[W:W + RESTART_AGC + 2] == [1] * RESTART_AGC + [2, 3]
