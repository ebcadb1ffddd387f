import numpy as np
import pytest

from master_drive import Steered, frozen, idle_groups, master_config

STATUS = 0x08
IRQ_STATUS = 0x0C
IRQ_ENABLE = 0x10
PHASE = 0xA4
RESTARTS = 0xE8
DIAG_CTRL = 0xE4
DIAG_TAP = 0x100
DIAG_DISTANCE = 0x108
LINE_BLOCK = 1 << 9
AHEAD = 2
# Realignment timing: the lines move in S = C + 4, and Q is low from S - 2 to S + 36 + M
SHIFT_DELAY = 4
FFE_MAIN = 4
DEADBAND = 2
TOP = 3 * 1024 - 1
BOTTOM = (1 << 14) - 2 * 1024

AGGRESSORS = [a for p in range(4) for a in range(4) if a != p]


def sat(v, w):
    return int(min(max(v, -(1 << (w - 1))), (1 << (w - 1)) - 1))


def rnd(v, s):
    return (v + (1 << (s - 1))) >> s


def signed3(value):
    return value - 8 if value >= 4 else value



def restart_windows(steered):
    return [T for T, out in enumerate(steered.run.out) if out.debug["restart"]]


def expected_offsets(steered):
    """o_line held in every window, from the crossings and restarts through the line rule."""
    count = len(steered.run.out)
    change = {event.window: 1 if event.forward else -1 for event in steered.events}
    restarts = set(restart_windows(steered))
    target, whole = [], 0
    for T in range(count):
        whole += change.get(T, 0)
        if T - 1 in restarts:
            whole = 0
        target.append(whole)
    offsets = [0]
    for T in range(count - 1):
        last = target[T - 3] if T >= 3 else 0
        offsets.append(offsets[T] + int(np.sign(last - offsets[T])))
    return offsets


def check_estimates(steered, offsets, first, last):
    """Every echo and NEXT estimate against the sum over the transmit words at the offset."""
    tx = np.array(steered.run.tx)
    ec = steered.run.stream("ec", 4)
    nx = steered.run.stream("nx", 4)
    for n in range(first, last):
        coefficients = steered.run.coefficients[n]
        head = [[int(v) >> 8 for v in row] for row in coefficients["ec_head"]]
        tail = [[int(v) >> 8 for v in row] for row in coefficients["ec_tail"]]
        near = [[int(v) >> 8 for v in row] for row in coefficients["next"]]

        def word(pair, j):
            m = n - AHEAD - offsets[n] - j
            return int(tx[m, pair]) if m >= 0 else 0

        for p in range(4):
            total = sum(h * word(p, j) for j, h in enumerate(head[p]))
            total += 4 * sum(h * word(p, j + len(head[p])) for j, h in enumerate(tail[p]))
            assert ec[n, p] == sat(total, 27), (n, p)
        for c in range(12):
            total = 4 * sum(m * word(AGGRESSORS[c], j) for j, m in enumerate(near[c]))
            assert nx[n, c] == sat(total, 27), (n, c)


def line_offsets(steered):
    return [out.debug["line_offset"] for out in steered.run.out]


def walk_and_cross(steered, forward):
    """Walks the code to the boundary and crosses. Returns the realignment."""
    steered.walk_to_code(1023 if forward else 0, forward)
    return steered.cross(forward)


@pytest.mark.parametrize("reduced", [True, False])
def test_straight_back_returns_every_estimate(reduced):
    steered = frozen(reduced=reduced)
    steered.hold(6)
    backward = steered.cross(False)
    steered.hold(10)
    forward = steered.cross(True)
    steered.hold(30)
    offsets = expected_offsets(steered)
    S1, S2 = backward.shift_window, forward.shift_window
    assert offsets == [0] * S1 + [-1] * (S2 - S1) + [0] * (len(offsets) - S2)
    assert line_offsets(steered) == offsets
    # No coefficient ever moves
    first = steered.run.coefficients[0]
    for held in steered.run.coefficients:
        for group in ("ec_head", "ec_tail", "next"):
            assert (held[group] == first[group]).all()
    check_estimates(steered, offsets, 0, len(steered.run.out) - 4)
    # Same words and coefficients on a line that never moved: equal before S1 and from S2 on
    still = frozen(reduced=reduced)
    still.hold(len(steered.run.out))
    assert set(line_offsets(still)) == {0}
    moved, kept = steered.run.stream("ec", 4), still.run.stream("ec", 4)
    last = len(moved) - 4
    assert (moved[:S1] == kept[:S1]).all() and (moved[S2:last] == kept[S2:last]).all()
    assert (moved[S1:S2] != kept[S1:S2]).any(axis=1).all()
    # One place back, so every estimate is the one the still line gives a word later
    assert (moved[S1:S2] == kept[S1 + 1:S2 + 1]).all()
    moved, kept = steered.run.stream("nx", 4), still.run.stream("nx", 4)
    assert (moved[S2:last] == kept[S2:last]).all()


def test_move_at_the_shift_window_and_phase_register():
    steered = frozen()
    steered.hold(40)
    phase = []
    event = steered.cross(False)
    for _ in range(10):
        steered.hold(1)
        phase.append((steered.window - 1, steered.model.cfg.read(PHASE)))
    # C is the first window that holds the wrapped code, and the lines move four windows later
    codes = [out.phase_code for out in steered.run.out]
    C = next(T for T in range(40, len(codes)) if codes[T] == 1023)
    assert codes[C - 1] == 0 and event.window == C
    S = C + SHIFT_DELAY
    assert event.shift_window == S
    offsets = line_offsets(steered)
    assert offsets[:S] == [0] * S and offsets[S:] == [-1] * (len(offsets) - S)
    # PHASE reads the offset held in the last window stepped
    for T, word in phase:
        assert signed3(word >> 16 & 7) == offsets[T], T
        assert word & 0x3FF == steered.run.out[T].phase_code
    # Backward: tap 0 of the estimate of word S meets t(S - 1), two places on from t(S - 3)
    tx = np.array(steered.run.tx)
    assert S > 40
    ec = steered.run.stream("ec", 4)
    head = steered.run.coefficients[S]["ec_head"] >> 8
    words = [tx[S - 1 - j] for j in range(head.shape[1])]
    partial = (head * np.array(words).T).sum(axis=1)
    tail = steered.run.coefficients[S]["ec_tail"] >> 8
    words = [tx[S - 1 - head.shape[1] - j] for j in range(tail.shape[1])]
    partial += 4 * (tail * np.array(words).T).sum(axis=1)
    assert (ec[S] == [sat(int(v), 27) for v in partial]).all()


def test_two_backward_and_two_forward_crossings():
    steered = frozen()
    steered.hold(6)
    first = steered.cross(False)
    second = walk_and_cross(steered, False)
    steered.hold(30)
    offsets = expected_offsets(steered)
    assert offsets[second.shift_window] == -2 and offsets[second.shift_window - 1] == -1
    assert line_offsets(steered) == offsets
    check_estimates(steered, offsets, first.shift_window - 8, len(offsets) - 4)

    steered = frozen(seed=4)
    first = walk_and_cross(steered, True)
    second = walk_and_cross(steered, True)
    steered.hold(30)
    offsets = expected_offsets(steered)
    assert [first.forward, second.forward] == [True, True]
    assert offsets[second.shift_window] == 2 and offsets[second.shift_window - 1] == 1
    assert offsets[first.shift_window] == 1 and offsets[first.shift_window - 1] == 0
    assert line_offsets(steered) == offsets
    check_estimates(steered, offsets, first.shift_window - 8, first.shift_window + 30)
    check_estimates(steered, offsets, second.shift_window - 30, len(offsets) - 4)
    # A hold repeats the estimate of the window before, since no coefficient moves
    for event in (first, second):
        S = event.shift_window
        for name in ("ec", "nx"):
            stream = steered.run.stream(name, 4)
            assert (stream[S] == stream[S - 1]).all(), (name, S)
            assert (stream[S + 1] != stream[S]).any(), (name, S)


def test_lms_regressor_follows_the_offset():
    # Only the echo head adapts, from the FFE state, with a step of 2^-16
    cfg = master_config()
    idle_groups(cfg)
    cfg.write(0x30, 3 << 24 | 16 << 8 | 16)
    steered = Steered(cfg, reduced=True, keep_coefficients=True)
    steered.hold(80)
    event = steered.cross(False)
    steered.hold(120)
    offsets = line_offsets(steered)
    tx = np.array(steered.run.tx)
    e = steered.run.stream("e", 9)
    q = steered.run.loops["q"]
    gains = steered.run.loops["gain"]
    held = steered.run.coefficients
    checked = {0: 0, -1: 0}
    S = event.window + SHIFT_DELAY
    skipped = 0
    for T in range(20, len(offsets) - 3):
        blocked = S - 2 <= T <= S + 36 + FFE_MAIN
        assert q[T].tolist() == [not blocked] * 4, T
        if not q[T].any():
            # Updates read in the block are skipped, so the taps of its round phase keep their value
            for j in range(steered.model.size.ec_head):
                if (j // 3) % 4 == T % 4:
                    assert (held[T + 2]["ec_head"][:, j] == held[T + 1]["ec_head"][:, j]).all()
                    skipped += 1
            continue
        for j in range(steered.model.size.ec_head):
            if (j // 3) % 4 != T % 4:
                continue
            for p in range(4):
                if not q[T][p]:
                    continue
                g = int(gains[T][p])
                mu = min(max(16 + g.bit_length() - 1 - 8, 0), 31)
                m = T - 15 - offsets[T] - j
                regressor = int(tx[m, p]) if m >= 0 else 0
                step = rnd(int(e[T - 9, p]) * regressor, mu)
                change = int(held[T + 2]["ec_head"][p, j]) - int(held[T + 1]["ec_head"][p, j])
                assert change == step, (T, j, p)
                checked[offsets[T]] += step != 0
    # Updates are checked on both sides of the move, with the block between them
    assert checked[0] > 50 and checked[-1] > 50 and skipped > 50


def edge_run(forward, **writes):
    """Takes f to the edge of its range in the FFE state and holds it there."""
    steered = frozen(**writes)
    cfg = steered.model.cfg
    cfg.write(IRQ_ENABLE, LINE_BLOCK)
    steered.hold(6)
    walk_and_cross(steered, forward)
    walk_and_cross(steered, forward)
    steered.walk_to_code(1023 if forward else 0, forward)
    steered.hold(20)
    return steered


def push(steered, forward, count):
    """Drives u past the boundary and records b (from STATUS), the IRQ bit and integ."""
    cfg = steered.model.cfg
    marks, pulses = [], []
    for _ in range(count):
        position = steered.model.follower.position
        steered.step(position + (40 if forward else -40))
        # STATUS held in window T shows b[T - 1]
        marks.append(cfg.read(STATUS) >> 9 & 1)
        pulses.append(cfg.read(IRQ_STATUS) >> 9 & 1)
        cfg.write(IRQ_STATUS, LINE_BLOCK)
    return marks, pulses


@pytest.mark.parametrize("forward", [True, False])
def test_block_before_data_restarts(forward):
    steered = edge_run(forward, **{"0x1C": 5000})
    edge = TOP if forward else BOTTOM
    assert steered.model.follower.position == edge and steered.model.state == 3
    begin = steered.window
    restarts = steered.model.cfg.read(RESTARTS)
    marks, pulses = push(steered, forward, 40)
    windows = restart_windows(steered)
    assert len(windows) == 1
    W = windows[0]
    # The first pushed window is blocked, so it is the last window before the restart window
    assert W == begin + 1
    assert steered.run.out[W].seq_state == 1 and steered.run.loops["state"][W - 1] == 3
    assert steered.model.cfg.read(RESTARTS) == restarts + 1
    # STATUS.LINE_BLOCK and the IRQ pulse are both in the restart window
    assert marks[:3] == [0, 1, 0]
    assert pulses[:3] == [0, 1, 0] and sum(pulses) == 1
    # Restart clear of the follower, and the walk back from window W + 5 on
    edge_offset = 2 if forward else -2
    offsets = line_offsets(steered)
    step = 1 if forward else -1
    assert offsets[W:W + 5] == [edge_offset] * 5
    assert offsets[W + 5:W + 8] == [edge_offset - step, 0, 0]
    assert offsets == expected_offsets(steered)
    check_estimates(steered, offsets, W - 10, len(offsets) - 4)
    # The follower restarts at 0 with the hold loaded, so a pushed crossing waits 19 windows
    assert steered.run.out[W + 1].phase_code == 0
    assert all(event.window >= W + 19 for event in steered.events if event.window > W)


def test_block_holds_the_integrator():
    steered = edge_run(False, **{"0x1C": 5000})
    integ = steered.run.loops["integ"]
    # The loop runs and the integrator moves while no crossing is blocked
    assert len(set(integ[-20:])) > 5
    begin = steered.window
    push(steered, False, 3)
    integ = steered.run.loops["integ"]
    assert integ[begin + 1] == integ[begin]


def data_edge(forward):
    """f at the edge of its range in data, past the settle windows of the announcement."""
    steered = edge_run(forward, **{"0x1C": 5000})
    cfg = steered.model.cfg
    cfg.write(0x1C, 1)
    announce = steered.announce()
    steered.hold(70)
    assert steered.model.state == 7 and steered.window > announce + 65
    return steered


@pytest.mark.parametrize("forward", [True, False])
def test_block_in_data_only_holds(forward):
    steered = data_edge(forward)
    cfg = steered.model.cfg
    edge = TOP if forward else BOTTOM
    begin = steered.window
    restarts = cfg.read(RESTARTS)
    marks, pulses = push(steered, forward, 30)
    integ = steered.run.loops["integ"]
    assert not restart_windows(steered) or restart_windows(steered)[-1] < begin
    assert cfg.read(RESTARTS) == restarts and steered.model.state == 7
    assert steered.model.follower.position == edge
    # b set in every pushed window, shown one window later, one IRQ pulse
    assert marks == [0] + [1] * 29
    assert pulses == [0, 1] + [0] * 28
    assert all(integ[T + 1] == integ[T] for T in range(begin, begin + 29))
    # Back inside the hysteresis the block ends, and a second push gives a second pulse
    steered.hold(5)
    assert cfg.read(STATUS) >> 9 & 1 == 0
    marks, pulses = push(steered, forward, 5)
    assert marks == [0, 1, 1, 1, 1] and pulses == [0, 1, 0, 0, 0]
    assert steered.model.state == 7


def test_block_ignores_the_freeze_inhibit():
    steered = edge_run(True, **{"0x1C": 5000})
    cfg = steered.model.cfg
    cfg.write(0x30, cfg.read(0x30) | 1 << 31)
    begin = steered.window
    push(steered, True, 3)
    assert restart_windows(steered) == [begin + 1]


@pytest.mark.parametrize("early", [0, 1])
def test_walk_back_after_a_failed_export_check(early):
    # FFE 3..25, NEXT 26, DFE 27..34, failed export check, restart window 35. MSE_SHIFT 1
    # lets the check count after 8 windows of the DFE phase.
    steered = frozen(**{"0x1C": 23, "0x24": 8, "0x58": 1, "0xD8": 1})
    steered.hold(34 - early)
    # A crossing held in window 35 - early still moves the line, which then walks back
    steered.step(steered.model.follower.position - 40)
    steered.hold(30)
    assert restart_windows(steered) == [35]
    assert [event.window for event in steered.events] == [35 - early]
    offsets = line_offsets(steered)
    assert offsets == expected_offsets(steered)
    assert offsets[30:43] == [0] * (9 - early) + [-1] * (1 + early) + [0] * 3
    check_estimates(steered, offsets, 20, len(offsets) - 4)


def test_slave_role_keeps_the_line_at_nominal():
    cfg = master_config(master=False)
    idle_groups(cfg)
    steered = Steered(cfg, reduced=True)
    steered.hold(6)
    for u in list(range(0, -3000, -37)) + list(range(-3000, 3000, 41)):
        steered.step(u)
    assert set(line_offsets(steered)) == {0}
    assert steered.model.follower.position == 0
    assert steered.model.cfg.read(STATUS) >> 9 & 1 == 0


@pytest.mark.parametrize("crossings, peak, first_tap, expected", [
    (0, 20, 0, 20), (-2, 20, 0, 18), (2, 20, 0, 22), (-2, 1, 0, 0), (-1, 5, 3, 4)])
def test_diagnostics_distance_adds_the_offset(crossings, peak, first_tap, expected):
    steered = frozen(seed=3)
    head = np.full((4, steered.model.size.ec_head), 1 << 8)
    tail = np.full((4, steered.model.size.ec_tail), 1 << 8)
    taps = np.concatenate((head, tail), axis=1)
    taps[2, peak] = -(1 << 16)
    steered.model.set_coefficients(ec_head=taps[:, :head.shape[1]], ec_tail=taps[:, head.shape[1]:])
    steered.hold(6)
    forward = crossings > 0
    for number in range(abs(crossings)):
        if number or forward:
            walk_and_cross(steered, forward)
        else:
            steered.cross(False)
    steered.hold(30)
    offset = line_offsets(steered)[-1]
    assert offset == crossings
    length = 37
    steered.model.cfg.write(DIAG_CTRL, length << 16 | first_tap << 8 | 2 << 4 | 1)
    steered.hold(30)
    cfg = steered.model.cfg
    assert cfg.read(DIAG_TAP) == peak
    assert cfg.read(DIAG_DISTANCE) == max(peak + offset, 0) * length == expected * length


def test_hold_step_keeps_the_whole_symbols():
    # Held at LEVEL 1 through a long AGC phase, a step every 40 windows, from a phase
    # two symbols back with bit 23 clear
    cfg = master_config(**{"0xEC": 40 << 16 | 1, "0x14": 100})
    steered = Steered(cfg, reduced=True)
    start = (0xE << 24) | (300 << 14) | 77
    steered.model.phi = start
    for _ in range(2400):
        out = steered.run.step(steered.rng.integers(-300, 300, 4).tolist(),
                               steered.rng.integers(-512, 512, 4).tolist())
        if out.realign is not None:
            steered.events.append(out.realign)
    phi = steered.run.loops["phi"]
    jumps = [T for T in range(1, len(phi)) if phi[T] != phi[T - 1]]
    assert len(jumps) >= 50
    assert set(phi) == {start, start ^ 1 << 23}
    assert [event.forward for event in steered.events] == [False, False]
    # The follower reaches the two phases without a block, two symbols back
    offsets = line_offsets(steered)
    assert min(offsets) == -2 and steered.model.cfg.read(STATUS) >> 9 & 1 == 0
    assert not restart_windows(steered)
    assert offsets == expected_offsets(steered)


def test_block_overrides_the_data_announcement():
    steered = edge_run(True, **{"0x1C": 5000})
    cfg = steered.model.cfg
    cfg.write(0x1C, 1)
    announce = steered.hold_until(lambda: steered.model.state == 6 and steered.model.count >= 32,
                                  limit=100)
    steered.step(steered.model.follower.position + 40, data_start=1)
    steered.hold(40)
    states = steered.run.loops["state"]
    assert states[announce] == 6 and states[announce + 1] == 1
    assert restart_windows(steered) == [announce + 1]
    assert 7 not in states[announce:]
    # No pair ever switches to data mode
    assert not (steered.run.stream("mode", 9)[announce - 9:] == 2).any()


@pytest.mark.parametrize("forward", [True, False])
def test_block_threshold_and_integrator_in_data(forward):
    # At the edge a lead inside the deadband is no crossing, so nothing is blocked and
    # the integrator runs. One code more is a blocked crossing. Both leads stay well
    # inside the loop limit, so only the block can hold the integrator.
    steered = data_edge(forward)
    cfg = steered.model.cfg
    edge = TOP if forward else BOTTOM
    sign = 1 if forward else -1
    events = len(steered.events)
    begin = steered.window
    marks = []
    for _ in range(20):
        steered.step(edge + sign * DEADBAND)
        marks.append(cfg.read(STATUS) >> 9 & 1)
    integ = steered.run.loops["integ"]
    assert marks == [0] * 20
    assert len(set(integ[begin:begin + 21])) > 5
    begin = steered.window
    marks, pulses = [], []
    for _ in range(20):
        steered.step(edge + sign * (DEADBAND + 1))
        marks.append(cfg.read(STATUS) >> 9 & 1)
        pulses.append(cfg.read(IRQ_STATUS) >> 9 & 1)
        cfg.write(IRQ_STATUS, LINE_BLOCK)
    integ = steered.run.loops["integ"]
    assert marks == [0] + [1] * 19 and pulses == [0, 1] + [0] * 18
    assert len(set(integ[begin:begin + 21])) == 1
    assert steered.model.follower.position == edge and len(steered.events) == events
    assert steered.model.state == 7 and all(W < begin for W in restart_windows(steered))
    assert set(line_offsets(steered)[begin:]) == {2 * sign}


@pytest.mark.parametrize("forward", [True, False])
def test_block_in_the_data_settle_only_holds(forward):
    # No crossing is taken in the first 64 windows of data, but a crossing out of the
    # range is blocked there all the same, and in data a block never restarts
    steered = edge_run(forward, **{"0x1C": 5000})
    cfg = steered.model.cfg
    cfg.write(0x1C, 1)
    announce = steered.announce()
    edge = TOP if forward else BOTTOM
    restarts = cfg.read(RESTARTS)
    events = len(steered.events)
    marks, pulses = push(steered, forward, 40)
    assert steered.window - 1 <= announce + 64
    states = steered.run.loops["state"]
    assert set(states[announce + 1:]) == {7}
    assert marks == [0] + [1] * 39 and pulses == [0, 1] + [0] * 38
    assert cfg.read(RESTARTS) == restarts
    assert all(W < announce for W in restart_windows(steered))
    assert steered.model.follower.position == edge and len(steered.events) == events
    assert set(line_offsets(steered)[announce:]) == {2 if forward else -2}
