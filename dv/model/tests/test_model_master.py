import numpy as np
import pytest

from master_drive import Steered, frozen, main_tap_model, master_config
from model_drive import Run

SKEW = (0, 12, 5, 3)
PAIR_MAP = (2, 0, 3, 1)
POLARITY = (1, 0, 0, 1)


def rnd(v, s):
    return (v + (1 << (s - 1))) >> s


def sat(v, w):
    return int(min(max(v, -(1 << (w - 1))), (1 << (w - 1)) - 1))


def rs(v, s):
    """Half away from zero, written with a division so it is independent of the model."""
    if s == 0:
        return v
    magnitude = (abs(v) + (1 << (s - 1))) // (1 << s)
    return magnitude if v >= 0 else -magnitude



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
    assert not backward.forward and forward.forward
    assert codes[C - 1] == 0 and codes[C:D] == [1023] * (D - C) and codes[D] == 0
    # The hold counter keeps the code for 18 windows after the crossing
    assert D - C == 19
    realign = [out.realign for out in steered.run.out]
    assert [T for T, r in enumerate(realign) if r is not None] == [C, D]
    assert steered.model.cfg.read(0xA4) == codes[-1]


@pytest.fixture(scope="module", params=(4, 6))
def main_tap(request, tmp_path_factory):
    """FFE main tap M and the model built with it."""
    return request.param, main_tap_model(request.param, tmp_path_factory.getbasetemp())


def test_qualify_block_and_loops_hold(main_tap):
    M, model_class = main_tap
    steered = Steered(master_config(), model_class=model_class)
    steered.hold(30)
    event = steered.cross(False)
    steered.hold(60)
    q = np.array(steered.run.loops["q"])
    gain = np.array(steered.run.loops["gain_acc"])
    S = event.shift_window
    for T in range(12, len(q)):
        blocked = S - 2 <= T <= S + 36 + M
        assert q[T].tolist() == [not blocked] * 4, T
        if blocked:
            assert (gain[T + 1] == gain[T]).all(), T
    assert (gain[S + 38 + M] != gain[S + 37 + M]).any()


def test_close_realignments_block_the_union():
    steered = Steered(master_config())
    steered.hold(30)
    first = steered.cross(False)
    second = steered.cross(True)
    steered.hold(70)
    assert second.window == first.window + 19
    q = [bool(row.all()) for row in steered.run.loops["q"]]
    assert not any(q[first.shift_window - 2:second.shift_window + 41])
    assert q[first.shift_window - 3] and q[second.shift_window + 41]


def test_monitor_skips_the_block(main_tap):
    M, model_class = main_tap
    # Errors of 100 soft units or more count as impulses
    steered = Steered(master_config(**{"0x54": 100 << 16}), model_class=model_class)
    counts = [steered.model.impulse_count]
    for T in range(110):
        down = T >= 30 and not steered.events
        steered.step(steered.model.follower.position - (40 if down else 0))
        counts.append(steered.model.impulse_count)
    event = steered.events[0]
    shift = steered.model.cfg.settings().mse_shift
    S = event.shift_window
    e = steered.run.stream("e", 9)
    impulse = steered.run.stream("impulse", 9)
    states = steered.run.loops["state"]
    mse = steered.run.loops["mse_acc"]
    skipped = counted = 0
    for T in range(len(steered.run.out) - 1):
        n = T - 9
        blocked = S - 2 <= T <= S + 36 + M
        runs = 1 <= states[T] <= 7 and n >= 0 and not blocked
        want = [min(a - (a >> shift) + int(e[n, p]) ** 2, (1 << 40) - 1) if runs else a
                for p, a in enumerate(mse[T])]
        assert list(mse[T + 1]) == want, T
        step = [int(i) if runs else 0 for i in impulse[n]]
        assert list(counts[T + 1]) == [c + i for c, i in zip(counts[T], step)], T
        skipped += blocked and impulse[n].any()
        counted += runs and impulse[n].any()
    assert skipped > 10 and counted > 10


def test_window_writes_straddling_the_move_are_carried():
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

    # No coefficient moves with the line, so every tap keeps its register up to the write
    original = line(held[0])
    checks = ((first, early, C + 8), (second, late, C + 9), (third, plain, C + 6))
    for tap, access, visible in checks:
        assert line(held[visible - 1])[0, tap] == int(original[0, tap]), tap
        assert line(held[visible])[0, tap] == access.wdata, tap


def test_acquisition_holds_the_integrator():
    steered = Steered(master_config(acquire=20))
    steered.hold(80)
    acquired = [out.phase_acquired for out in steered.run.out]
    integ = steered.run.loops["integ"]
    # The loop runs from window 9, whose reference-pair error (index 0) is the
    # first qualified one, and d stays 0, so the count reaches 20 in window 29
    assert acquired.index(1) == 29 and all(acquired[29:])
    assert integ[29] != integ[12]
    assert set(integ[29:]) == {integ[29]}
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


def test_restart_clears_the_follower_and_walks_the_line_back():
    # FFE up to window 1202, NEXT 1203, DFE 1204..1207 and a failed export check.
    # MSE_SHIFT 0 gives S = 4, so the four DFE windows are enough for the check to count
    cfg = master_config(acquire=4, **{"0x1C": 1200, "0x24": 4, "0x58": 0, "0xD8": 1})
    steered = Steered(cfg)
    steered.walk_to_code(1023, True, limit=1100)
    forward = steered.cross(True)
    # The realignment keeps Q low up to S + 40, and acquisition counts only
    # the windows in which the loop runs
    steered.hold(60)
    assert steered.run.out[-1].phase_acquired == 1
    restart = steered.hold_until_state(1, limit=200)
    assert restart == 1208
    # 19 AGC windows after the restart and one echo window
    assert steered.hold_until_state(3, limit=40) == restart + 20
    out = steered.run.out
    W = [T for T, o in enumerate(out) if o.debug["restart"]]
    assert len(W) == 1 and out[W[0]].seq_state == 1
    W = W[0]
    assert out[W].phase_acquired == 1 and out[W].phase_code == 0
    assert out[W + 1].phase_acquired == 0 and out[W + 1].phase_code == 0
    assert steered.model.follower.position == 0
    enabled = steered.window
    backward = steered.cross(False)
    steered.hold(6)
    # The restart loaded the hold with 18, and it only counts down in enabled windows
    assert backward.window == enabled + 19
    assert forward.forward and not backward.forward
    # The line follows the forward crossing, then walks back from window W + 5
    offsets = [o.debug["line_offset"] for o in steered.run.out]
    assert offsets[forward.shift_window - 1] == 0 and offsets[forward.shift_window] == 1
    assert set(offsets[forward.shift_window:W + 5]) == {1}
    assert set(offsets[W + 5:backward.shift_window]) == {0}
    assert offsets[backward.shift_window] == -1


@pytest.mark.parametrize("early", [0, 1])
def test_line_move_next_to_the_restart_clear(early):
    # FFE 3..29, NEXT 30, DFE 31..34, failed export check, restart window 35. MSE_SHIFT 0
    # gives S = 4, so the four DFE windows are enough for the export check to count
    steered = frozen(**{"0x1C": 27, "0x24": 4, "0x58": 0, "0xD8": 1})
    steered.hold(34 - early)
    steered.step(steered.model.follower.position - 40)
    steered.hold(20)
    states = steered.run.loops["state"]
    assert states[30] == 4 and states[31:35] == [5] * 4 and states[35] == 1
    assert [T for T, o in enumerate(steered.run.out) if o.debug["restart"]] == [35]
    event = steered.events[0]
    assert event.window == 35 - early and not event.forward
    held = steered.run.coefficients
    S = event.shift_window
    # The move leaves every register where it is
    for group in ("ec_head", "ec_tail", "next"):
        assert (held[S][group] == held[0][group]).all()
    # Clear round 40..43, every canceller tap reads 0 from window 45
    assert line(held[44]).any() and not line(held[45]).any()
    assert not held[45]["next"].any()


def test_no_crossing_from_export_to_the_end_of_the_data_settle():
    steered = Steered(master_config(**{"0x1C": 10}))
    steered.walk_to_code(5, True, limit=10)
    export = steered.hold_until_state(6, limit=40)
    announce = steered.announce(-40)
    steered.hold(80, -40)
    states = steered.run.loops["state"]
    assert states[export - 1] == 5 and announce >= export + 32 and states[announce + 1] == 7
    # Down steps go on to the boundary code, and the crossing waits until T_a + 64 has passed
    codes = [out.phase_code for out in steered.run.out]
    assert codes[export:export + 6] == [5, 4, 3, 2, 1, 0]
    assert set(codes[export + 5:announce + 66]) == {0}
    assert [event.window for event in steered.events] == [announce + 66]
    assert codes[announce + 66] == 1023


def test_no_crossing_while_a_search_is_busy():
    steered = Steered(master_config())
    steered.hold(9)
    steered.model.cfg.write(0xE4, 1)
    start = steered.window
    steered.hold(1)
    steered.hold(40, -40)
    # Reduced size: busy up to three rounds after the first window of round phase 0 after
    # the start, and the step of the window after that is held one window later
    first = (start + 4) // 4 * 4
    assert [event.window for event in steered.events] == [first + 14]


@pytest.mark.parametrize("group, waits", [(0x30, True), (0x34, True), (0x38, True),
                                          (0x3C, False), (0x40, False)])
def test_freeze_of_a_canceller_stops_crossings(group, waits):
    steered = Steered(master_config())
    steered.hold(9)
    cfg = steered.model.cfg
    cfg.write(group, cfg.read(group) | 1 << 31)
    begin = steered.window
    steered.hold(20, -40)
    cfg.write(group, cfg.read(group) & ~(1 << 31))
    steered.hold(3, -40)
    windows = [event.window for event in steered.events]
    assert windows == ([begin + 21] if waits else [begin + 1])


def wrap14(v):
    v &= (1 << 14) - 1
    return v - (1 << 14) if v >> 13 else v


# Windows in which the test forces I to either end of its range
FORCED = (20, 80)


def run_loop(master, deadband=3, windows=140):
    """Lets the loop run on its own with the integrator forced far out at two points."""
    # The slave run keeps the gears off, so TED_KP and TED_KI apply throughout
    writes = {} if master else {"0x114": 0}
    run = Run(master_config(deadband=deadband, master=master, **writes), reduced=True)
    model = run.model
    rng = np.random.default_rng(17)
    positions = []
    for T in range(windows):
        if T in FORCED:
            model.integ = (1 << 31) - 1 if T == FORCED[0] else -(1 << 31)
        positions.append(model.follower.position)
        run.step(rng.integers(-300, 300, 4).tolist(), rng.integers(-512, 512, 4).tolist())
    return run, positions


def expected_loop(run, T, positions, master, deadband):
    """phi and I held in window T + 1, from the Timing loop equations and the Loop limit."""
    cfg = run.model.cfg.settings()
    phi, integ = run.loops["phi"][T], run.loops["integ"][T]
    ted = run.out[T].debug["ted"]
    running = 3 <= run.loops["state"][T] <= 7 and run.loops["q"][T][cfg.ref_pair]
    if not running:
        # The slave role's phase keeps turning at the integrator's frequency
        turned = phi if master else (phi + rs(integ, 8)) % (1 << 28)
        return turned, integ, False
    following = (phi + rs(ted, cfg.ted_kp) + rs(integ, 8)) % (1 << 28)
    integ_next = min(max(integ + rs(ted, cfg.ted_ki), -(1 << 31)), (1 << 31) - 1)
    if not master:
        return following, integ_next, False
    limit = deadband + 17
    o = positions[T]
    d = wrap14((following >> 14) - o)
    if d > limit:
        return ((o + limit) % (1 << 14)) << 14, integ, True
    if d < -limit:
        return ((o - limit) % (1 << 14)) << 14, integ, True
    return following, integ_next, False


@pytest.mark.parametrize("deadband", [0, 3, 7])
def test_loop_limit_clamps_phi_and_holds_the_integrator(deadband):
    run, positions = run_loop(True, deadband)
    clamped = []
    for T in range(len(run.out) - 1):
        if T + 1 in FORCED:
            clamped.append(False)
            continue
        phi, integ, clamp = expected_loop(run, T, positions, True, deadband)
        assert (run.loops["phi"][T + 1], run.loops["integ"][T + 1]) == (phi, integ), T
        clamped.append(clamp)
    # Clamped both ways, and the integrator kept its forced values
    assert sum(clamped[20:80]) > 30 and sum(clamped[80:]) > 30
    integ = run.loops["integ"]
    assert sum(integ[T + 1] != integ[T] for T in range(19)) > 3
    assert run.loops["integ"][79] == (1 << 31) - 1 and run.loops["integ"][139] == -(1 << 31)
    # Before acquisition the follower steps in every window that the hold allows
    assert positions[40] - positions[30] == 10 and positions[100] - positions[90] == -10


def test_slave_role_has_no_loop_limit():
    run, positions = run_loop(False)
    far = 0
    for T in range(len(run.out) - 1):
        if T + 1 in FORCED:
            continue
        phi, integ, _ = expected_loop(run, T, positions, False, 3)
        assert (run.loops["phi"][T + 1], run.loops["integ"][T + 1]) == (phi, integ), T
        far += abs(wrap14((phi >> 14) - (run.loops["phi"][T] >> 14))) > 100
    assert far > 50


def test_follower_tracks_a_held_loop():
    # A long AGC phase builds up the MSE, so the loop stays held at LEVEL 1 and steps half a
    # symbol every 40 windows
    run = Run(master_config(**{"0xEC": 40 << 16 | 1, "0x14": 100}), reduced=True)
    rng = np.random.default_rng(4)
    positions = []
    for _ in range(300):
        positions.append(run.model.follower.position)
        run.step(rng.integers(-300, 300, 4).tolist(), rng.integers(-512, 512, 4).tolist())
    phi = run.loops["phi"]
    jumps = [T for T in range(1, 300) if phi[T] != phi[T - 1]]
    # Each step flips bit 23, so phi alternates between two codes and keeps its whole symbols
    assert len(jumps) >= 4 and all(phi[T] ^ phi[T - 1] == 1 << 23 for T in jumps)
    assert set(phi[T] for T in jumps) == {1 << 23, 0}
    # The follower walks one code per window towards u and stops inside the deadband
    first = jumps[0]
    assert positions[:first + 1] == [0] * (first + 1)
    for T in range(first, 299):
        d = (phi[T] >> 14) - positions[T]
        expected = positions[T] + (1 if d > 2 else -1 if d < -2 else 0)
        assert positions[T + 1] == expected, T
    assert max(positions) > 30 and positions[-1] < 1024


def test_a_held_loop_is_never_acquired():
    # TED_HOLD.LEVEL 1 asks for an MSE under 2, and the random words keep the
    # reference pair's MSE far above that once AGC and echo have run, so the
    # loop is enabled but never released
    steered = Steered(master_config(acquire=8, **{"0xEC": 1, "0x14": 100, "0x18": 100}))
    steered.hold(400)
    assert steered.model.state >= 3
    assert not steered.model.timing.released
    assert all(out.phase_acquired == 0 for out in steered.run.out)
    assert steered.model.cfg.read(0x08) >> 7 & 1 == 0
