"""A follow write-back read in window T_d + 2 of a second move by -1 is dropped."""

from lormodel import align
from lormodel import config as reg
from model_drive import Run
from test_model_align import FFE_FIRST, PAIR, align_config, align_ctrl, preload, step_quiet
from test_model_gain_race import DFE_STILL, GAIN_INIT, LOOP_START_NO_GAIN, set_gain

CURSOR_REGISTER = 2048 << 8
PRECURSOR = 3
SIXTEENTH = 256
BLOCK_LAST = 29
MOVE_DELAY = 3
# DFE tap 1 of every pair is read in round phase 0
TAP_ONE_PHASE = 0
# Written into DFE tap 1 before the later move by -1, above the return floor
TAP_ONE_WORD = 3000 << 8


def ffe_address(tap):
    return 0xA000 + 0x40 * PAIR + 4 * tap


def dfe_address(tap):
    return 0xA100 + 0x80 * PAIR + 4 * (tap - 1)


def window_write(run, addr, value):
    """Coefficient window write requested in the next window, served in the tap's slot."""
    access = run.model.coef_request(addr, True, value & 0xFFFF_FFFF, window=run.model.window)
    assert not access.err
    return access


def step_to(run, window):
    step_quiet(run, window - run.model.window)


def decisions(run):
    return [(move.decided, move.pair, move.step) for move in run.model.aligner.decisions]


def test_second_minus_move_drops_the_follow_write_back():
    cfg = align_config(**{"0x110": align_ctrl(dwell=0)})
    cfg.write(reg.GROUP_DFE, DFE_STILL)
    cfg.write(reg.LOOP_START, LOOP_START_NO_GAIN)
    run = Run(cfg, keep_coefficients=True)
    preload(run, 20 * SIXTEENTH)

    # Move by +1 in the first FFE window
    step_to(run, FFE_FIRST + 4)
    first = FFE_FIRST
    assert decisions(run) == [(first, PAIR, 1)]

    # Move by -1 right after the block, which starts the follow counter
    window_write(run, ffe_address(PRECURSOR), -2000 << 8)
    second = first + BLOCK_LAST + 1
    step_to(run, second + MOVE_DELAY + 1)
    assert decisions(run)[1:] == [(second, PAIR, -1)]
    assert run.model.aligner.follow[PAIR] == align.FOLLOW_WINDOWS - 1
    assert run.model.aligner.reference[PAIR] == GAIN_INIT

    # Precursor asking again while the check is off, and tap 1 away from the start
    cfg.write(reg.ALIGN_CTRL, align_ctrl(dwell=0, enable=0))
    window_write(run, ffe_address(PRECURSOR), -2000 << 8)
    step_to(run, second + BLOCK_LAST + 1)
    window_write(run, dfe_address(1), TAP_ONE_WORD)

    # Third move decided in window T_d with T_d + 2 in round phase 0. The gain is
    # raised after the phase-0 window before, so only the read of T_d + 2 scales.
    decided = run.model.window + 4
    decided += (TAP_ONE_PHASE - 2 - decided) % 4
    step_to(run, decided - 1)
    raised = GAIN_INIT + (GAIN_INIT >> 3) + 6
    set_gain(run, raised)
    step_to(run, decided)
    cfg.write(reg.ALIGN_CTRL, align_ctrl(dwell=0))
    step_to(run, decided + 3)
    assert decisions(run)[2:] == [(decided, PAIR, -1)]
    aligner = run.model.aligner
    assert aligner.follow[PAIR] > 0
    # The rule acted on the read of T_d + 2: the reference stepped by an eighth
    assert aligner.reference[PAIR] == GAIN_INIT + (GAIN_INIT >> 3)

    held = run.coefficients
    moved = decided + MOVE_DELAY
    read = int(held[decided + 2]["dfe"][PAIR, 0])
    assert read == TAP_ONE_WORD
    assert read + (read >> 3) != CURSOR_REGISTER

    # Counter and reference restart at the move edge
    step_to(run, moved + 1)
    assert aligner.follow[PAIR] == align.FOLLOW_WINDOWS - 1
    assert aligner.reference[PAIR] == raised
    assert [out.debug["align"][PAIR] for out in run.out[moved - 1:moved + 1]] == [0, -1]

    # Tap 1 holds the start unscaled through the block, tap 2 the old tap 1
    step_to(run, decided + BLOCK_LAST + 1)
    for T in range(moved, decided + BLOCK_LAST + 1):
        assert int(held[T]["dfe"][PAIR, 0]) == CURSOR_REGISTER, T
        assert int(held[T]["dfe"][PAIR, 1]) == read, T
    assert aligner.reference[PAIR] == raised
