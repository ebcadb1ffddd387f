import numpy as np
import pytest

from master_drive import Steered, master_config
from model_drive import freeze_all

SKEW = (0, 12, 5, 3)
PAIR_MAP = (2, 0, 3, 1)
POLARITY = (1, 0, 0, 1)


def rnd(v, s):
    return (v + (1 << (s - 1))) >> s


def sat(v, w):
    return int(min(max(v, -(1 << (w - 1))), (1 << (w - 1)) - 1))


def frozen(reduced=True, keep_coefficients=True, seed=9, **writes):
    cfg = master_config(**writes)
    freeze_all(cfg)
    steered = Steered(cfg, reduced=reduced, keep_coefficients=keep_coefficients)
    rng = np.random.default_rng(seed)
    size = steered.model.size
    steered.model.set_coefficients(
        ec_head=rng.integers(-(1 << 25), 1 << 25, (4, size.ec_head)),
        ec_tail=rng.integers(-(1 << 19), 1 << 19, (4, size.ec_tail)),
        next=rng.integers(-(1 << 21), 1 << 21, (12, size.next_taps)))
    if keep_coefficients:
        steered.run.coefficients = [steered.model.coefficients()]
    return steered


def line(coefficients):
    return np.concatenate((coefficients["ec_head"], coefficients["ec_tail"]), axis=1)


def test_crossing_events_and_phase_code():
    steered = frozen(keep_coefficients=False)
    steered.hold(6)
    backward = steered.cross(False)
    steered.hold(10)
    forward = steered.cross(True)
    steered.hold(10)
    codes = [out.phase_code for out in steered.run.out]
    C, D = backward.window, forward.window
    assert (backward.forward, backward.restore) == (False, False)
    assert (forward.forward, forward.restore) == (True, True)
    assert codes[C - 1] == 0 and codes[C:D] == [1023] * (D - C) and codes[D] == 0
    # The hold counter keeps the code for 18 windows after the crossing
    assert D - C == 19
    realign = [out.realign for out in steered.run.out]
    assert [T for T, r in enumerate(realign) if r is not None] == [C, D]
    assert steered.model.cfg.read(0xA4) == codes[-1]


def test_canceller_shift_back_and_forth():
    steered = frozen(reduced=False)
    steered.hold(6)
    backward = steered.cross(False)
    steered.hold(10)
    forward = steered.cross(True)
    steered.hold(10)
    held = steered.run.coefficients
    S1, S2 = backward.shift_window, forward.shift_window
    original = line(held[0])
    H = 32
    expected = np.zeros_like(original)
    expected[:, :-1] = original[:, 1:]
    expected[:, H - 1] = original[:, H] * 4
    near = held[0]["next"]
    expected_near = np.zeros_like(near)
    expected_near[:, :-1] = near[:, 1:]
    for T, coefficients in enumerate(held[:len(steered.run.out)]):
        want = expected if S1 <= T < S2 else original
        want_near = expected_near if S1 <= T < S2 else near
        assert (line(coefficients) == want).all(), T
        assert (coefficients["next"] == want_near).all(), T


def test_two_forward_shifts_fill_zero():
    steered = frozen()
    steered.walk_to_code(1023, True)
    first = steered.cross(True)
    steered.walk_to_code(1023, True)
    second = steered.cross(True)
    steered.hold(6)
    assert not first.restore and not second.restore
    held = steered.run.coefficients
    original = line(held[0])
    after = line(held[second.shift_window])
    assert (after[:, :2] == 0).all() and (after[:, 2:8] == original[:, :6]).all()
    assert (after[:, 8] == [sat(int(v) >> 2, 20) for v in original[:, 6]]).all()
    assert (after[:, 9] == [sat(int(v) >> 2, 20) for v in original[:, 7]]).all()
    assert (after[:, 10:] == original[:, 8:-2]).all()
    assert (held[second.shift_window - 1]["next"][:, 1:] == held[0]["next"][:, :-1]).all()


def test_qualify_block_and_loops_hold():
    cfg = master_config()
    steered = Steered(cfg)
    steered.hold(30)
    event = steered.cross(False)
    steered.hold(60)
    q = np.array(steered.run.loops["q"])
    gain = np.array(steered.run.loops["gain_acc"])
    C = event.window
    for T in range(12, len(q)):
        blocked = C + 2 <= T <= C + 44
        assert q[T].tolist() == [not blocked] * 4, T
        if blocked:
            assert (gain[T + 1] == gain[T]).all(), T
    assert (gain[C + 46] != gain[C + 45]).any()


def test_window_writes_straddling_the_shift_are_carried():
    steered = frozen()
    steered.hold(6)
    event = steered.cross(False)
    C = event.window
    model = steered.model
    # Echo tap 3u sits in round phase u mod 4, slot 0
    first = 3 * ((C + 2) % 4)
    second = 3 * ((C + 3) % 4) + 12
    third = 3 * ((C + 4) % 4) + 12
    early = model.coef_request(0x8000 + 4 * first, True, 0x12345, window=C + 1, slot=0)
    read = model.coef_request(0x8400 + 4 * first, False, window=C + 1, slot=0)
    steered.hold(1)
    plain = model.coef_request(0x8000 + 4 * third, True, 0x54321, window=C + 2, slot=0)
    steered.hold(2)
    # Served after its window was stepped
    late = model.coef_request(0x8000 + 4 * second, True, 0x0FEDC, window=C + 2, slot=0)
    steered.hold(12)
    held = steered.run.coefficients

    assert early.slot_cycle == 3 * (C + 6) and early.done == 3 * (C + 6) + 3
    assert late.slot_cycle == 3 * (C + 7) and late.done == 3 * (C + 7) + 3
    assert plain.slot_cycle == 3 * (C + 4) and plain.done == 3 * (C + 4) + 3
    assert read.slot_cycle == 3 * (C + 2)
    assert read.rdata == int(line(held[C + 2])[1, first]) & 0xFFFF_FFFF

    original = line(held[0])
    checks = ((first, early, C + 8), (second, late, C + 9), (third, plain, C + 6))
    for tap, access, visible in checks:
        shifted = int(original[0, tap + 1])
        assert line(held[visible - 1])[0, tap] == shifted, tap
        assert line(held[visible])[0, tap] == access.wdata, tap


def test_acquisition_holds_the_integrator():
    steered = Steered(master_config(acquire=20))
    steered.hold(80)
    acquired = [out.phase_acquired for out in steered.run.out]
    integ = steered.run.loops["integ"]
    # Enabled from window 3 with d = 0, so the count reaches 20 in window 23
    assert acquired.index(1) == 23 and all(acquired[23:])
    assert integ[23] != integ[12]
    assert set(integ[23:]) == {integ[23]}
    assert steered.model.cfg.read(0x08) >> 7 & 1 == 1


def test_slave_role_has_no_follower():
    steered = Steered(master_config(acquire=20, master=False))
    steered.hold(30)
    for u in list(range(0, -60, -3)) + list(range(-60, 60, 5)):
        steered.step(u)
    out = steered.run.out
    phi = steered.run.loops["phi"]
    assert not steered.events and all(o.realign is None for o in out)
    assert all(o.phase_acquired == 0 for o in out)
    assert [o.phase_code for o in out] == [(p >> 14) & 1023 for p in phi]
    integ = steered.run.loops["integ"]
    assert len(set(integ[23:])) > 10
    assert steered.model.cfg.read(0x08) >> 7 & 1 == 0


def test_restart_clears_the_follower_and_the_restore():
    cfg = master_config(acquire=4, **{"0x1C": 1200, "0xD8": 1})
    steered = Steered(cfg)
    steered.walk_to_code(1023, True)
    forward = steered.cross(True)
    steered.hold(10)
    assert steered.run.out[-1].phase_acquired == 1
    while steered.model.state != 1:
        steered.hold(1)
    while steered.model.state != 3:
        steered.hold(1)
    out = steered.run.out
    W = [T for T, o in enumerate(out) if o.debug["restart"]]
    assert len(W) == 1 and out[W[0]].seq_state == 1
    W = W[0]
    assert out[W].phase_acquired == 1 and out[W].phase_code == 0
    assert out[W + 1].phase_acquired == 0 and out[W + 1].phase_code == 0
    assert steered.model.follower.position == 0
    backward = steered.cross(False)
    assert forward.forward and not forward.restore
    assert not backward.forward and not backward.restore


@pytest.mark.parametrize("early", [0, 1])
def test_shift_lands_before_the_restart_clear(early):
    # FFE 3..32, NEXT 33, DFE 34, failed export check, restart window 35
    steered = frozen(**{"0x1C": 30, "0xD8": 1})
    steered.hold(34 - early)
    steered.step(steered.model.follower.position - 40)
    steered.hold(20)
    states = steered.run.loops["state"]
    assert states[34] == 5 and states[35] == 1
    event = steered.events[0]
    assert event.window == 35 - early and not event.forward
    held = steered.run.coefficients
    S = event.shift_window
    before, after = line(held[S - 1]), line(held[S])
    assert (after[:, :-1] == np.concatenate((before[:, 1:8], before[:, 8:9] * 4,
                                             before[:, 9:]), axis=1)).all()
    assert (held[S]["next"][:, :-1] == held[S - 1]["next"][:, 1:]).all()
    # Clear round 40..43, every canceller tap reads 0 from window 45
    assert line(held[44]).any() and not line(held[45]).any()
    assert not held[45]["next"].any()
