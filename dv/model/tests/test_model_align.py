import numpy as np
import pytest

from lormodel import align as align_rule
from lormodel import config as reg
from model_drive import Run, freeze_all, short_config

PAIR = 1
MAIN = 4
MAIN_REGISTER = 4096 << 8
CURSOR_REGISTER = 2048 << 8
SIXTEENTH = 256
# Windows from the first FFE-state window, with AGC and echo of 8 windows each
FFE_FIRST = 17
# Dwell 2: the check decides in the fourth FFE window, the lanes read the move 3 later
MOVED_WINDOW = FFE_FIRST + 6


def align_ctrl(enable=1, dwell=2, minus=6, plus=20, settle=0, level=0):
    return enable | dwell << 4 | minus << 8 | level << 12 | plus << 16 | settle << 24


def align_config(skew=(0, 0, 0, 0), frozen=True, ffe=400, nxt=400, dfe=40, **writes):
    # Hold level 0 releases the loop at once, so only the settle time counts
    # No gears either, so the loop is frequency-locked from its release
    cfg = short_config(agc=8, echo=8, ffe=ffe, nxt=nxt, dfe=dfe,
                       **{"0xEC": 0x2000_0000, "0x114": 0x0602, "0x110": align_ctrl(), **writes})
    cfg.write(reg.SKEW, sum(d << 4 * p for p, d in enumerate(skew)))
    if frozen:
        freeze_all(cfg)
    return cfg


def preload(run, precursor, seed=5, postcursor=0):
    rng = np.random.default_rng(seed)
    ffe = rng.integers(-(1 << 16), 1 << 16, (4, 16))
    ffe[:, MAIN] = MAIN_REGISTER
    ffe[0, MAIN - 1] = 0
    ffe[PAIR, MAIN - 1] = precursor << 8
    ffe[PAIR, MAIN + 1] = postcursor << 8
    dfe = rng.integers(-(1 << 15), 1 << 15, (4, 24))
    run.model.set_coefficients(ffe=ffe, dfe=dfe)
    return ffe.copy(), dfe.copy()


def step_quiet(run, count, seed=9):
    rng = np.random.default_rng(seed + len(run.out))
    for _ in range(count):
        run.step(rng.integers(-200, 200, 4).tolist(), rng.integers(-300, 300, 4).tolist())


def align_read(cfg):
    word = cfg.read(reg.ALIGN)
    return [((word >> 2 * p & 3) ^ 2) - 2 for p in range(4)]


def expected_move(ffe, dfe, step):
    """Registers of one pair after a move, written out tap by tap."""
    new_ffe = [0] * 16
    new_dfe = [0] * 24
    for k in range(16):
        if k == MAIN:
            new_ffe[k] = MAIN_REGISTER
        elif step > 0:
            new_ffe[k] = int(ffe[k - 1]) if k >= 1 else 0
        else:
            new_ffe[k] = int(ffe[k + 1]) if MAIN < k < 15 else 0
    for k in range(24):
        if step > 0:
            new_dfe[k] = int(dfe[k])
        else:
            new_dfe[k] = CURSOR_REGISTER if k == 0 else int(dfe[k - 1])
    return new_ffe, new_dfe


@pytest.mark.parametrize("step,precursor", [(-1, -1536), (1, 20 * SIXTEENTH)])
def test_move_in_each_direction(step, precursor):
    run = Run(align_config(), keep_coefficients=True)
    ffe, dfe = preload(run, precursor)
    step_quiet(run, FFE_FIRST + 12)
    states = run.loops["state"]
    assert states[FFE_FIRST - 1] == 2 and states[FFE_FIRST] == 3

    # Dwell 2: the check asks in four windows and decides in the fourth
    decided = FFE_FIRST + 3
    moved = decided + 3
    held = run.coefficients
    new_ffe, new_dfe = expected_move(ffe[PAIR], dfe[PAIR], step)
    assert (held[moved - 1]["ffe"][PAIR] == ffe[PAIR]).all()
    assert (held[moved - 1]["dfe"][PAIR] == dfe[PAIR]).all()
    assert held[moved]["ffe"][PAIR].tolist() == new_ffe
    assert held[moved]["dfe"][PAIR].tolist() == new_dfe
    for p in (0, 2, 3):
        assert (held[moved]["ffe"][p] == ffe[p]).all()
        assert (held[moved]["dfe"][p] == dfe[p]).all()
    align = [out.debug["align"] for out in run.out]
    assert align[moved - 1] == (0, 0, 0, 0)
    assert align[moved] == tuple(step if p == PAIR else 0 for p in range(4))
    q = np.array(run.loops["q"])
    assert not q[decided + 1:decided + 12, PAIR].any()


def test_status_register_reads_the_alignment():
    cfg = align_config()
    run = Run(cfg)
    preload(run, -2000)
    step_quiet(run, FFE_FIRST + 6)
    assert align_read(cfg) == [0, 0, 0, 0]
    step_quiet(run, 1)
    assert align_read(cfg) == [0, -1, 0, 0]
    assert cfg.read(reg.ALIGN) == 0b11 << 2


@pytest.mark.parametrize("level,moves", [(-1536, True), (-1535, False)])
def test_minus_level_is_inclusive(level, moves):
    cfg = align_config()
    run = Run(cfg)
    preload(run, level)
    step_quiet(run, FFE_FIRST + 20)
    assert (run.out[-1].debug["align"][PAIR] == -1) == moves


# The precursor must also lie 1536 below the first postcursor tap
@pytest.mark.parametrize("postcursor,moves", [(-464, True), (-465, False), (-2000, False),
                                              (3000, True)])
def test_minus_move_needs_the_precursor_below_the_postcursor(postcursor, moves):
    cfg = align_config()
    run = Run(cfg)
    preload(run, -2000, postcursor=postcursor)
    step_quiet(run, FFE_FIRST + 20)
    assert (run.out[-1].debug["align"][PAIR] == -1) == moves


def test_postcursor_never_holds_a_plus_move():
    cfg = align_config()
    run = Run(cfg)
    preload(run, 20 * SIXTEENTH, postcursor=3000)
    step_quiet(run, FFE_FIRST + 20)
    assert run.out[-1].debug["align"][PAIR] == 1


def test_dwell_restarts_when_the_precursor_recovers():
    cfg = align_config()
    run = Run(cfg)
    ffe, _ = preload(run, -2000)
    # Three asking windows, one window back at zero, then four asking windows
    step_quiet(run, FFE_FIRST + 3)
    ffe[PAIR, MAIN - 1] = 0
    run.model.set_coefficients(ffe=ffe)
    step_quiet(run, 1)
    ffe[PAIR, MAIN - 1] = -2000 << 8
    run.model.set_coefficients(ffe=ffe)
    step_quiet(run, 12)
    align = [out.debug["align"][PAIR] for out in run.out]
    decided = FFE_FIRST + 4 + 3
    assert align[decided + 2] == 0 and align[decided + 3] == -1


def test_hysteresis_keeps_the_pair_after_a_move():
    cfg = align_config()
    run = Run(cfg)
    preload(run, -2000)
    step_quiet(run, 200)
    align = [out.debug["align"][PAIR] for out in run.out]
    # The move leaves 0 in the precursor, which asks for nothing
    assert align[-1] == -1
    assert sum(1 for a, b in zip(align, align[1:]) if a != b) == 1
    assert run.model.coefficients()["ffe"][PAIR, MAIN - 1] == 0


def test_alignment_range_ends_at_one():
    cfg = align_config()
    run = Run(cfg)
    ffe, _ = preload(run, 24 * SIXTEENTH)
    step_quiet(run, 60)
    assert run.out[-1].debug["align"][PAIR] == 1
    # A precursor still above the level cannot move the pair past +1
    ffe = run.model.coefficients()["ffe"].copy()
    ffe[PAIR, MAIN - 1] = 24 * SIXTEENTH << 8
    run.model.set_coefficients(ffe=ffe)
    step_quiet(run, 60)
    assert run.out[-1].debug["align"][PAIR] == 1


def test_reference_pair_and_disabled_check_never_move():
    cfg = align_config(**{"0x110": align_ctrl(enable=0)})
    run = Run(cfg)
    preload(run, -3000)
    step_quiet(run, 60)
    assert run.out[-1].debug["align"] == (0, 0, 0, 0)

    cfg = align_config()
    run = Run(cfg)
    ffe, dfe = preload(run, -3000)
    ffe[0, MAIN - 1] = 0
    ffe[2, MAIN - 1] = -3000 << 8
    run.model.set_coefficients(ffe=ffe)
    cfg.write(reg.CTRL, cfg.read(reg.CTRL) | 2 << 4)
    step_quiet(run, 60)
    # Pair 2 is the reference now and keeps its alignment
    assert run.out[-1].debug["align"] == (0, -1, 0, 0)


def test_settle_time_in_the_slave_role():
    cfg = align_config(**{"0x110": align_ctrl(settle=1)})
    run = Run(cfg)
    preload(run, -2000)
    step_quiet(run, 320)
    align = [out.debug["align"][PAIR] for out in run.out]
    # The loop runs from the FFE state, so the counter reaches 256 in window
    # FFE_FIRST + 256 and the dwell of four windows follows
    decided = FFE_FIRST + 256 + 3
    assert align[decided + 2] == 0 and align[decided + 3] == -1


def test_straddling_updates_are_skipped():
    cfg = align_config(frozen=False)
    run = Run(cfg, keep_coefficients=True)
    preload(run, -2000)
    rng = np.random.default_rng(3)
    for _ in range(FFE_FIRST + 60):
        run.step(rng.integers(-600, 600, 4).tolist(), rng.integers(-300, 300, 4).tolist())
    decided = FFE_FIRST + 3
    moved = decided + 3
    q = np.array(run.loops["q"])
    block = range(decided + 1, decided + 30)
    assert not q[list(block), PAIR].any()
    assert q[decided + 30, PAIR] or not run.streams["qualify"][decided + 30][PAIR]
    # No write-back lands on the pair from the move until its block has drained
    held = run.coefficients
    for T in range(moved, decided + 32):
        assert (held[T]["ffe"][PAIR] == held[moved]["ffe"][PAIR]).all(), T
        assert (held[T]["dfe"][PAIR] == held[moved]["dfe"][PAIR]).all(), T
    # The other pairs go on adapting
    assert (held[moved]["ffe"][2] != held[decided + 31]["ffe"][2]).any()


def check_carried_write(run, decided):
    """A window write to an FFE postcursor tap of PAIR whose slot falls in one of the two
    windows after `decided`, the window of a move or return, waits one round."""
    for tap in range(MAIN + 1, 16):
        access = run.model.coef_request(0xA000 + 0x40 * PAIR + 4 * tap, True, 0x1234,
                                        window=decided, slot=0)
        if decided + 1 <= access.slot_window <= decided + 2:
            break
    else:
        pytest.fail(f"no FFE tap has its slot in windows {decided + 1} and {decided + 2}")
    planned = access.slot_window
    step_quiet(run, 24)
    assert access.slot_window == planned + 4
    held = run.coefficients
    landed = planned + 4 + 2
    # The word is the whole register, guard bits included
    assert held[landed]["ffe"][PAIR, tap] == 0x1234
    assert held[landed - 1]["ffe"][PAIR, tap] != 0x1234


def test_window_write_in_the_move_slots_is_carried():
    run = Run(align_config(), keep_coefficients=True)
    preload(run, -2000)
    decided = FFE_FIRST + 3
    step_quiet(run, decided)
    check_carried_write(run, decided)


@pytest.mark.parametrize("skew", [0, 12])
@pytest.mark.parametrize("step,precursor", [(-1, -2000), (1, 24 * SIXTEENTH)])
def test_depth_follows_the_alignment(skew, step, precursor):
    skews = (0, skew, 0, 0)
    cfg = align_config(skew=skews)
    run = Run(cfg)
    preload(run, precursor)
    step_quiet(run, FFE_FIRST + 60)
    soft = run.stream("soft", 9)
    moved = FFE_FIRST + 6
    depth = skew + 1 - step
    for T in range(moved + 20, len(run.out)):
        out = run.out[T]
        assert out.rx_valid
        # Output held in window T is index T - 11 - D_p of the pair
        assert out.rx_soft[PAIR] == int(soft[T - 11 - depth, PAIR]), T
        assert out.rx_soft[0] == int(soft[T - 12, 0]), T


def test_switch_index_takes_the_alignment(monkeypatch):
    # The DFE state waits until the gain following of the move has ended. The high
    # gain keeps the MSE above the stall level, so the stall test is held off to let
    # the move stand.
    monkeypatch.setattr(align_rule, "STALL_MSE_SHIFT", 32)
    cfg = align_config(skew=(0, 5, 0, 0), ffe=30, nxt=10, dfe=10, **{"0x4C": 1000})
    run = Run(cfg)
    preload(run, -2000)
    step_quiet(run, MOVED_WINDOW + align_rule.FOLLOW_WINDOWS + 2)
    assert run.loops["state"][-2:] == [5, 6]
    assert run.out[-1].debug["align"][PAIR] == -1
    assert run.model.status["align_done"] == 1
    announce = len(run.out)
    run.step([0] * 4, [0] * 4, data_start=1)
    step_quiet(run, 60)
    modes = run.stream("mode", 9)
    first = [int(np.flatnonzero(modes[:, p] == 2)[0]) for p in range(4)]
    assert first == [announce + 32 - 12 - d + a for d, a in zip((0, 5, 0, 0), (0, -1, 0, 0))]


def test_restart_returns_the_alignment_to_zero(monkeypatch):
    # An MSE of the newest squared error always fails a data threshold of 1.
    # The DFE state outlasts the wait of the done bit after the move by -1.
    # The random words keep the MSE above the stall level, so the stall test is
    # held off to let the move stand.
    monkeypatch.setattr(align_rule, "STALL_MSE_SHIFT", 32)
    cfg = align_config(ffe=30, nxt=10, dfe=4100, **{"0xD8": 1, "0x58": 0})
    run = Run(cfg)
    preload(run, -2000)
    step_quiet(run, 4200)
    states = run.loops["state"]
    restart = next(T for T in range(1, len(states)) if states[T] == 1 and states[T - 1] == 5)
    align = [out.debug["align"] for out in run.out]
    done = [out.debug["align_done"] for out in run.out]
    assert align[restart][PAIR] == -1 and done[restart] == 1
    assert align[restart + 1] == (0, 0, 0, 0) and done[restart + 1] == 0
    # The done bit waits until the follow counter has run out
    watched = MOVED_WINDOW + align_rule.FOLLOW_WINDOWS
    dfe_first = states.index(5)
    assert done[dfe_first + 1] == 0 and done[watched] == 0 and done[watched + 1] == 1


@pytest.mark.parametrize("level,moves", [(4, False), (30, True)])
def test_mse_level_holds_the_check(level, moves):
    cfg = align_config(**{"0x110": align_ctrl(level=level)})
    run = Run(cfg)
    preload(run, -2000)
    step_quiet(run, FFE_FIRST + 20)
    # Errors of a few hundred soft units keep the MSE far above 2^4
    assert run.model.status["mse"][PAIR] >= 1 << 4
    assert (run.out[-1].debug["align"][PAIR] == -1) == moves


def test_moves_four_windows_apart_carry_a_write_once():
    run = Run(align_config(), keep_coefficients=True)
    ffe, _ = preload(run, -2000)
    other = 2
    ffe[other, MAIN - 1] = 0
    run.model.set_coefficients(ffe=ffe)
    first = FFE_FIRST + 3
    second = first + 4
    step_quiet(run, first)

    # One postcursor write of each pair whose slot falls in the first move's carry windows
    def write(pair, value):
        for tap in range(MAIN + 1, 16):
            access = run.model.coef_request(0xA000 + 0x40 * pair + 4 * tap, True, value,
                                            window=first, slot=0)
            if first + 1 <= access.slot_window <= first + 2:
                return tap, access, access.slot_window
        raise AssertionError(f"no FFE tap of pair {pair} has its slot in the carry windows")

    moving_tap, moving, moving_planned = write(PAIR, 0x1234)
    still_tap, still, still_planned = write(other, 0x4321)
    step_quiet(run, 1)
    # The other pair's precursor asks from first + 1, so it decides four windows later
    ffe[other, MAIN - 1] = -2000 << 8
    run.model.set_coefficients(ffe=ffe)
    step_quiet(run, 30)

    align = [out.debug["align"] for out in run.out]
    assert align[first + 2][PAIR] == 0 and align[first + 3][PAIR] == -1
    assert align[second + 2][other] == 0 and align[second + 3][other] == -1

    # Carried once by its own pair's move, and served next to the other pair's move
    assert moving.slot_window == moving_planned + 4
    assert second + 1 <= moving.slot_window <= second + 2
    assert moving.done == moving.slot_cycle + 3
    assert moving.done - moving.request <= 29
    held = run.coefficients
    assert held[moving.slot_window + 2]["ffe"][PAIR, moving_tap] == 0x1234
    assert held[moving.slot_window + 1]["ffe"][PAIR, moving_tap] != 0x1234

    # Not carried by the move of another pair
    assert still.slot_window == still_planned
    assert held[still_planned + 2]["ffe"][other, still_tap] == 0x4321
    assert held[still_planned + 1]["ffe"][other, still_tap] != 0x4321
