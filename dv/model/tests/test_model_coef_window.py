import numpy as np
import pytest

from model_drive import Run, freeze_all, random_words, short_config, step_until
from lormodel import RefModel
from lormodel.slots import FFE_MAIN, FFE_PRECURSOR, TX_AGE

ZERO = [0] * 4
# A read answers within 17 access cycles, so six windows
READ_WINDOWS = 6


def _echo_run(count, seed=4, **writes):
    # Echo adapts in residual mode from window 2 on, at unity gain, head MU_ACQ 10
    cfg = short_config(echo=100000, **{"0x4C": 256, "0x30": 0x0200_0D0A}, **writes)
    run = Run(cfg, keep_coefficients=True)
    adc, tx = random_words(np.random.default_rng(seed), count, adc_range=600)
    return run, adc, tx


def _step_to(run, adc, tx, window):
    def step():
        T = run.model.window
        run.step(adc[T], tx[T])

    step_until(step, lambda: run.model.window >= window, window - run.model.window,
               f"window {window}")


def _await_read(model, access):
    # Twice the longest read, counted from the window of its first access cycle
    limit = access.request // 3 + 2 * READ_WINDOWS - model.window
    step_until(lambda: model.step(ZERO, ZERO), lambda: access.rdata is not None, limit,
               f"the read of {access.addr:#x}")


@pytest.mark.parametrize("addr,block", [
    (0x8000 + 0x400 * 1 + 4 * 7, ("ec_head", 1, 7)),
    (0x8000 + 0x400 * 3 + 4 * 223, ("ec_tail", 3, 191)),
    (0x9000 + 0x100 * 11 + 4 * 47, ("next", 11, 47)),
    (0xA08C, ("ffe", 2, 3)),
])
def test_read_decode(addr, block):
    model = RefModel(short_config(start=False))
    group, row, column = block
    model.set_coefficients(**{group: np.arange(getattr(model, group).size).reshape(
        getattr(model, group).shape) - 50})
    access = model.coef_request(addr, write=False, window=0, slot=0)
    assert not access.err
    _await_read(model, access)
    assert access.rdata == (row * getattr(model, group).shape[1] + column - 50) & 0xFFFFFFFF


@pytest.mark.parametrize("reduced,addr", [
    (False, 0x8380), (False, 0x9C00), (False, 0xA300), (False, 0xA160), (False, 0xA2E0),
    (False, 0xFFFC),
    (True, 0x8080), (True, 0x9030), (True, 0x9C00),
])
def test_unmapped_answers_error_with_no_wait(reduced, addr):
    model = RefModel(short_config(start=False), reduced=reduced)
    for write in (False, True):
        access = model.coef_request(addr, write=write, wdata=5, window=3, slot=1)
        assert access.err
        assert (access.done_window, access.done_slot) == (3, 1)


def test_slot_timing():
    model = RefModel(short_config(start=False))
    # Echo tap 7 has round cycle 7. A is cycle 3 * 40 + 1 = 121, round cycle 1,
    # so M is cycle 127 (window 42 slot 1)
    read = model.coef_request(0x8400 + 4 * 7, write=False, window=40, slot=1)
    assert read.slot_cycle == 127 and read.slot_window == 42
    assert (read.done_window, read.done_slot) == (43, 0)
    write = model.coef_request(0x8400 + 4 * 7, write=True, wdata=1, window=40, slot=1)
    assert (write.done_window, write.done_slot) == (43, 1)
    # The slot is taken from A + 3 on, so round cycles 1 to 3 after A wait a whole round
    for tap, wait in ((13, 12), (14, 13), (15, 14), (16, 3), (12, 11)):
        access = model.coef_request(0x8000 + 4 * tap, write=False, window=40, slot=1)
        assert access.slot_cycle == 121 + wait
    # FFE tap 10 of pair 0 is class 2, position 74 + 0 = 74, phase 2: round cycle 8
    ffe = model.coef_request(0xA000 + 4 * 10, write=False, window=4, slot=0)
    assert ffe.slot_cycle == 12 + 8
    # DFE tap 1 of physical pair 3: v = 72, round cycle 0
    model.cfg.write(0x64, 0b10_01_11_00)
    dfe = model.coef_request(0xA180, write=False, window=10, slot=0)
    assert dfe.target.row == 3 and dfe.slot_cycle == 36


def test_read_returns_register_held_in_window_of_slot():
    run, adc, tx = _echo_run(120)
    access = run.model.coef_request(0x8400 + 4 * 7, write=False, window=40, slot=1)
    _step_to(run, adc, tx, 45)
    # Tap 7 is updated in the windows 2 mod 4, visible two windows later
    held = run.coefficients[42]["ec_head"][1, 7]
    assert run.coefficients[39]["ec_head"][1, 7] != held
    assert run.coefficients[44]["ec_head"][1, 7] != held
    assert access.rdata == int(held) & 0xFFFFFFFF


def test_write_lands_two_windows_after_its_slot_and_is_adapted_from():
    run, adc, tx = _echo_run(120)
    value = -123456
    # Echo tap 5 of pair 0: round cycle 5, A = 182 (round cycle 2), M = 185 in window 61
    access = run.model.coef_request(0x8000 + 4 * 5, write=True, wdata=value & 0xFFFFFFFF,
                                    window=60, slot=2)
    assert access.slot_window == 61
    _step_to(run, adc, tx, 70)
    taps = [int(c["ec_head"][0, 5]) for c in run.coefficients]
    assert taps[62] != value
    assert taps[63] == value and taps[64] == value and taps[65] == value
    # The next update is read in window 65 and starts from the written value
    error = int(run.stream("e", 9)[65 - 9][0])
    # Line age 13 + 5 at the nominal offset, behind the two-word look-ahead
    regressor = tx[65 - TX_AGE - 2 - 5][0]
    mu = 10
    assert taps[67] == value + ((error * regressor + (1 << (mu - 1))) >> mu)


def test_write_owns_the_slot_of_a_frozen_group_and_a_skipped_update():
    cfg = short_config(echo=100000)
    freeze_all(cfg)
    run = Run(cfg, keep_coefficients=True)
    adc, tx = random_words(np.random.default_rng(1), 40)
    # Frozen echo head, and NEXT before its start state (never enabled here)
    head = run.model.coef_request(0x8000 + 4 * 2, True, 0x00ABCDEF, window=5, slot=0)
    nxt = run.model.coef_request(0x9000 + 0x100 * 4 + 4 * 9, True, 0xFFFFFF00, window=5, slot=0)
    _step_to(run, adc, tx, 30)
    # 26-bit head register keeps the low 26 bits, the 22-bit NEXT register the low 22
    assert run.coefficients[head.slot_window + 2]["ec_head"][0, 2] == 0x00ABCDEF
    assert run.coefficients[head.slot_window + 1]["ec_head"][0, 2] == 0
    assert run.coefficients[29]["next"][4, 9] == -256
    assert run.coefficients[nxt.slot_window + 1]["next"][4, 9] == 0


def test_sign_extension_of_a_tail_word():
    model = RefModel(short_config(start=False))
    write = model.coef_request(0x8000 + 4 * 40, True, 0x00080000, window=0, slot=0)
    read = model.coef_request(0x8000 + 4 * 40, False, window=write.done_window + 3, slot=0)
    _await_read(model, read)
    assert model.ec_tail[0, 8] == -(1 << 19)
    assert read.rdata == 0xFFF80000


def test_fixed_and_pinned_taps():
    cfg = short_config(start=False)
    cfg.write(0x04, 2 << 4)
    model = RefModel(cfg)
    main = model.coef_request(0xA000 + 0x40 * 1 + 4 * FFE_MAIN, True, 0, window=0, slot=0)
    pinned = model.coef_request(0xA000 + 0x40 * 2 + 4 * FFE_PRECURSOR, True, 0x100, window=0, slot=0)
    other = model.coef_request(0xA000 + 0x40 * 3 + 4 * FFE_PRECURSOR, True, 0x100, window=0, slot=0)
    assert main.err and pinned.err and not other.err
    assert (main.done_window, main.done_slot) == (0, 2)
    reads = [model.coef_request(addr, False, window=0, slot=0)
             for addr in (0xA000 + 0x40 * 1 + 4 * FFE_MAIN, 0xA000 + 0x40 * 2 + 4 * FFE_PRECURSOR,
                          0xA000 + 0x40 * 3 + 4 * FFE_PRECURSOR)]
    for _ in range(8):
        model.step(ZERO, ZERO)
    assert [r.rdata for r in reads] == [0x00100000, 0, 0]
    assert model.ffe[1, FFE_MAIN] == 4096 << 8
    assert model.ffe[2, FFE_PRECURSOR] == 0 and model.ffe[3, FFE_PRECURSOR] == 0x100


def test_partial_strobe_write_is_refused():
    model = RefModel(short_config(start=False))
    access = model.coef_request(0x8000, True, 7, window=2, slot=2, strobe=0x7)
    assert access.err and (access.done_window, access.done_slot) == (2, 2)
    for _ in range(10):
        model.step(ZERO, ZERO)
    assert model.ec_head[0, 0] == 0


def test_dfe_block_follows_pair_map():
    cfg = short_config(start=False)
    cfg.write(0x64, 0b00_01_11_10)
    model = RefModel(cfg)
    access = model.coef_request(0xA100 + 0x80 * 1 + 4 * 4, True, 0x321, window=0, slot=0)
    for _ in range(access.slot_window + 3):
        model.step(ZERO, ZERO)
    assert model.dfe[3, 4] == 0x321
    assert np.count_nonzero(model.dfe) == 1


def test_late_request_matches_an_early_one():
    results = []
    for late in (False, True):
        run, adc, tx = _echo_run(80, seed=7)
        # Round cycles 9 and 10 follow A (round cycle 6) in window 31
        addr = 0x8C00 + 4 * 21
        window = 30
        if late:
            # Stepped through the window of the slot before asking
            _step_to(run, adc, tx, 32)
        write = run.model.coef_request(addr, True, 0x1234567, window=window, slot=0)
        read = run.model.coef_request(0x8C00 + 4 * 22, False, window=window, slot=0)
        assert write.slot_window == 31 and read.slot_window == 31
        _step_to(run, adc, tx, 60)
        results.append((read.rdata, [c["ec_head"][3, 21] for c in run.coefficients[30:60]]))
    assert results[0][0] == results[1][0]
    assert np.array_equal(results[0][1], results[1][1])


def test_request_after_the_slot_window_is_refused():
    model = RefModel(short_config(start=False))
    for _ in range(10):
        model.step(ZERO, ZERO)
    with pytest.raises(ValueError):
        model.coef_request(0x8000, False, window=2, slot=0)
