"""Window accesses whose cycle A is the first strobe cycle, ahead of window 0."""

import pytest

from model_drive import short_config
from lormodel import RefModel

ZERO = [0] * 4
# The first strobe cycle is slot 2 of window -1 in the model's count of cycles
STROBE_WINDOW, STROBE_SLOT = -1, 2
REQUEST = 3 * STROBE_WINDOW + STROBE_SLOT
ROUND_CYCLES = 12
DECODE_CYCLES = 3
LATEST_SLOT = 14
MAIN_TAP_WORD = 0x0010_0000
# Head taps of the reduced size
ECHO_PAIR_1 = 0x8400
FFE_MAIN_PAIR_2 = 0xA080 + 4 * 4


def documented_slot(round_cycle):
    """First cycle from A + 3 on that lies in a window and has the tap's round cycle."""
    cycle = max(REQUEST + DECODE_CYCLES, 0)
    while cycle % ROUND_CYCLES != round_cycle:
        cycle += 1
    return cycle


def step_through(model, window):
    while model.window <= window:
        model.step(ZERO, ZERO)


@pytest.mark.parametrize("tap", [0, 1, 2, 5, 7])
@pytest.mark.parametrize("write", [False, True])
def test_echo_access_from_first_strobe(tap, write):
    model = RefModel(short_config(start=False), reduced=True)
    value = -5000 - tap
    access = model.coef_request(ECHO_PAIR_1 + 4 * tap, write, wdata=value & 0xFFFF_FFFF,
                                window=STROBE_WINDOW, slot=STROBE_SLOT)
    slot = documented_slot(tap % ROUND_CYCLES)
    assert not access.err and access.request == REQUEST
    assert access.slot_cycle == slot <= REQUEST + LATEST_SLOT
    assert access.done == slot + (3 if write else 2)

    # A write is visible two windows after the window of M
    step_through(model, slot // 3 + 2)
    if write:
        assert model.ec_head[1, tap] == value
        assert model.coefficients()["ec_head"][1, tap] == value
    else:
        assert access.rdata == 0
        assert model.ec_head[1, tap] == 0


def test_main_tap_read_from_first_strobe():
    model = RefModel(short_config(start=False), reduced=True)
    access = model.coef_request(FFE_MAIN_PAIR_2, False, window=STROBE_WINDOW, slot=STROBE_SLOT)
    assert not access.err and 0 <= access.slot_cycle <= REQUEST + LATEST_SLOT
    step_through(model, access.slot_window)
    assert access.rdata == MAIN_TAP_WORD
