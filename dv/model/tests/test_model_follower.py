from lormodel.follower import CROSS_HOLD, Follower

MASTER = dict(enabled=True, master=True)


def run(follower, targets, slew=1, deadband=2, acquire=0, **flags):
    """Steps the follower on phi = u << 14 for every u. Returns codes, positions and events."""
    settings = dict(MASTER, **flags)
    codes, positions, events = [], [], []
    for T, u in enumerate(targets):
        codes.append(follower.code)
        positions.append(follower.position)
        event = follower.step(T, (u % (1 << 14)) << 14, slew, deadband, acquire, **settings)
        if event:
            events.append(event)
    return codes, positions, events


def acquired_follower():
    follower = Follower()
    follower.acquired = True
    return follower


def test_slew_limits_the_step_rate_once_acquired():
    codes, _, events = run(acquired_follower(), [100] * 40, slew=5)
    # The timer starts at 0, so steps are taken in windows 5, 10, 15 and held one window later
    steps = [T for T in range(1, 40) if codes[T] != codes[T - 1]]
    assert steps == list(range(6, 40, 5))
    assert codes[-1] == len(steps) and not events


def test_steps_every_window_before_acquisition():
    follower = Follower()
    codes, _, _ = run(follower, [100] * 20, slew=5, acquire=3)
    assert codes == list(range(20)) and not follower.acquired

    # Three windows at d = 0 set the bit from window 3, then the slew limit applies
    follower = Follower()
    acquired, positions = [], []
    for T, u in enumerate([0] * 3 + [100] * 17):
        acquired.append(follower.acquired)
        positions.append(follower.position)
        follower.step(T, u << 14, 5, 2, 3, True, True)
    assert acquired == [False] * 3 + [True] * 17
    # The timer ran through the windows at d = 0, so the first step is taken in window 5
    assert positions == [0] * 6 + [1] * 5 + [2] * 5 + [3] * 4


def test_deadband():
    codes, _, _ = run(Follower(), [2] * 10 + [-2] * 10)
    assert set(codes) == {0}
    codes, _, _ = run(Follower(), [3] * 10)
    # Steps while d = 3 - o > 2, so o stops at 1
    assert codes == [0] + [1] * 9
    follower = Follower()
    follower.position = 5
    codes, _, _ = run(follower, [2] * 10)
    assert codes == [5] + [4] * 9
    # From code 0 the same distance down crosses at once, since nothing crossed before
    codes, _, events = run(Follower(), [-3] * 10)
    assert codes[:2] == [0, 1023] and [e.forward for e in events] == [False]
    # Right after a forward crossing it waits for the hysteresis
    follower = Follower()
    follower.last = 1
    codes, _, events = run(follower, [-3] * 10)
    assert set(codes) == {0} and not events and follower.last == 1


def test_first_crossing_needs_only_the_deadband():
    follower = Follower()
    follower.position = 1020
    # d = 3 at the boundary code crosses, like any other step
    codes, positions, events = run(follower, [1023 + 3] * 10)
    assert positions[:5] == [1020, 1021, 1022, 1023, 1024] and len(events) == 1
    assert events[0].window == 4 and events[0].forward and follower.last == 1
    # d = 2 stays inside the deadband
    follower = Follower()
    follower.position = 1023
    _, positions, events = run(follower, [1023 + 2] * 10)
    assert set(positions) == {1023} and not events


def test_crossing_back_needs_the_hysteresis_and_holds():
    follower = Follower()
    follower.position = 1020
    # Back in the symbol just left by a backward crossing, d = 18 at the boundary
    # (deadband 2 + 16) is not enough to cross forward
    follower.last = -1
    codes, positions, events = run(follower, [1020 + 21] * 30)
    assert positions[4] == 1023 and positions[-1] == 1023 and not events
    codes, positions, events = run(follower, [1023 + 19] * 12 + [1023 + 40] * 20)
    assert len(events) == 1
    crossing = events[0]
    # d = 19 crosses at the first window, held in window 1
    assert crossing.window == 1 and crossing.forward
    assert positions[1] == 1024 and codes[1] == 0
    # Held for 18 windows after the hold load, so the next step is taken in window 19
    assert positions[2:20] == [1024] * 18 and positions[20] == 1025


def test_backward_crossing_and_straight_back():
    follower = Follower()
    _, positions, events = run(follower, [-20] * 3)
    assert positions[1] == (1 << 14) - 1 and len(events) == 1
    assert events[0].window == 1 and not events[0].forward
    assert follower.whole == -1
    # Straight back up once the hold has run out in window 16 of this run
    _, positions, events = run(follower, [25] * 30)
    assert [e.forward for e in events] == [True]
    assert events[0].window == 17 and positions[17:] == [0] * 13
    assert follower.whole == 0


def test_crossing_is_forgotten_away_from_the_boundary():
    follower = Follower()
    follower.position = 1023
    lasts = []
    for T in range(60):
        lasts.append(follower.last)
        follower.step(T, (1024 + 40) << 14, 1, 2, 0, True, True)
    # Crossing taken in window 0 and held in window 1 at code 0. The hold keeps the
    # code there up to window 19, then one step per window, so code 16 is held in
    # window 35 and the memory is 0 from window 36
    assert lasts[0] == 0 and set(lasts[1:36]) == {1} and set(lasts[36:]) == {0}
    # A step back down to code 0 then crosses on the deadband alone
    follower.position = 1024 + 16
    follower.acquired = False
    _, positions, events = run(follower, [1024 - 3] * 40)
    assert [e.forward for e in events] == [False] and positions[-1] == 1023


def test_restart_forgets_the_crossing():
    follower = Follower()
    run(follower, [-20] * 3)
    assert follower.last == -1
    follower.restart()
    assert follower.last == 0


def whole_symbols(position):
    """o[13:10] read as a signed 4-bit number, written out independently of the model."""
    value = (position % (1 << 14)) // 1024
    return value - 16 if value >= 8 else value


def test_whole_symbol_position():
    follower = Follower()
    for position in (0, 1023, 1024, 2047, 2048, 3071, 8191, 8192, (1 << 14) - 1,
                     (1 << 14) - 1024, (1 << 14) - 1025, (1 << 14) - 2048, (1 << 14) - 2049):
        follower.position = position
        assert follower.whole == whole_symbols(position), position


def blocked_run(start, targets, last=0, **flags):
    """Steps from position start and returns b and the position for every window."""
    follower = Follower()
    follower.position = start % (1 << 14)
    follower.last = last
    settings = dict(MASTER, **flags)
    marks, positions, events = [], [], []
    for T, u in enumerate(targets):
        phi = (u % (1 << 14)) << 14
        marks.append(follower.blocked(phi, 1, 2, settings["enabled"], settings["master"]))
        positions.append(follower.position)
        event = follower.step(T, phi, 1, 2, 0, **settings)
        if event:
            events.append(event)
    return marks, positions, events


def test_range_block_at_both_edges():
    # At 2 symbols plus 1023 codes the next forward crossing would give f = 3
    top = 3 * 1024 - 1
    marks, positions, events = blocked_run(top, [top + 19] * 10)
    assert all(marks) and positions == [top] * 10 and not events
    # At -2 symbols plus 0 codes the next backward crossing would give f = -3
    bottom = -2 * 1024
    marks, positions, events = blocked_run(bottom, [bottom - 19] * 10)
    assert all(marks) and positions == [bottom % (1 << 14)] * 10 and not events
    # A first crossing is blocked on the deadband alone
    marks, positions, _ = blocked_run(top, [top + 3] * 5)
    assert all(marks) and positions == [top] * 5
    # Inside the hysteresis of a crossing back there is no crossing, so there is no block either
    marks, positions, _ = blocked_run(top, [top + 18] * 5, last=-1)
    assert not any(marks) and positions == [top] * 5
    marks, positions, _ = blocked_run(bottom, [bottom - 18] * 5, last=1)
    assert not any(marks) and positions == [bottom % (1 << 14)] * 5
    # One symbol further in, the same crossings are taken
    for start, target, forward in ((top - 1024, top - 1024 + 19, True),
                                   (bottom + 1024, bottom + 1024 - 19, False)):
        marks, _, events = blocked_run(start, [target] * 3)
        assert not any(marks) and [e.forward for e in events] == [forward]


def test_range_block_ignores_the_other_inhibits():
    top = 3 * 1024 - 1
    marks, positions, _ = blocked_run(top, [top + 40] * 5, inhibit=True)
    assert all(marks) and positions == [top] * 5
    # A disabled window or the slave role never blocks
    marks, _, _ = blocked_run(top, [top + 40] * 5, enabled=False)
    assert not any(marks)
    marks, _, _ = blocked_run(top, [top + 40] * 5, master=False)
    assert not any(marks)


def test_range_block_waits_for_the_hold():
    follower = Follower()
    follower.position = 3 * 1024 - 1
    follower.hold = 3
    marks = []
    for T in range(6):
        phi = ((3 * 1024 + 30) % (1 << 14)) << 14
        marks.append(follower.blocked(phi, 1, 2, True, True))
        follower.step(T, phi, 1, 2, 0, True, True)
    # A step is only allowed once the hold counter is 0
    assert marks == [False] * 3 + [True] * 3


def test_disabled_and_slave_windows_keep_the_state():
    follower = Follower()
    run(follower, [50] * 5, slew=2)
    state = (follower.position, follower.timer, follower.hold, follower.count)
    run(follower, [500] * 20, enabled=False)
    assert (follower.position, follower.timer, follower.hold, follower.count) == state
    run(follower, [500] * 20, master=False)
    assert (follower.position, follower.timer, follower.hold, follower.count) == state
    assert not follower.acquired


def test_acquisition_counter_and_bit():
    follower = Follower()
    acquired = []
    for T in range(30):
        # |d| = 3 in window 6 resets the count
        u = 3 if T == 6 else 1
        acquired.append(follower.acquired)
        follower.step(T, u << 14, 255, 2, 10, True, True)
    # Windows 7 to 16 are inside the deadband, so the bit is held from window 17
    assert acquired.index(True) == 17 and all(acquired[17:])
    assert follower.count == 10
    # Leaving the deadband keeps the bit, a disabled window clears it
    follower.step(30, 200 << 14, 255, 2, 10, True, True)
    assert follower.acquired and follower.count == 0
    follower.step(31, 1 << 14, 255, 2, 10, False, True)
    assert not follower.acquired


def test_acquire_zero_never_sets():
    follower = Follower()
    for T in range(100):
        follower.step(T, 0, 1, 2, 0, True, True)
    assert not follower.acquired and follower.count == 0


def test_inhibit_waits_at_the_boundary_code():
    follower = Follower()
    follower.position = 1020
    # Up to the boundary code, then no crossing while inhibited however far u runs
    codes, positions, events = run(follower, [1100] * 20, inhibit=True)
    assert positions[3:] == [1023] * 17 and not events
    # Other steps go on: down is no crossing
    codes, _, _ = run(follower, [1010] * 5, inhibit=True)
    assert codes == [1023, 1022, 1021, 1020, 1019]
    follower.position = 1023
    _, positions, events = run(follower, [1100] * 3)
    assert len(events) == 1 and positions[1] == 1024
    # A backward crossing waits the same way
    follower = Follower()
    _, positions, events = run(follower, [-40] * 10, inhibit=True)
    assert positions == [0] * 10 and not events


def test_restart_loads_the_hold():
    follower = Follower()
    run(follower, [-20] * 3)
    follower.acquired = True
    follower.restart()
    assert (follower.position, follower.timer, follower.hold, follower.count) == (0, 0, CROSS_HOLD, 0)
    assert CROSS_HOLD == 18 and not follower.acquired
    # No step at all until the hold has run down
    _, positions, events = run(follower, [-40] * 20)
    assert positions[:19] == [0] * 19 and positions[19] == (1 << 14) - 1
    assert len(events) == 1 and not events[0].forward


def test_limit_keeps_phi_within_reach():
    follower = Follower()
    follower.position = 100
    # D = DEADBAND + 17 codes either side of o, modulo 2^14
    assert follower.limit(119 << 14 | 0x3FFF, 2) == (119 << 14 | 0x3FFF, False)
    assert follower.limit(120 << 14, 2) == (119 << 14, True)
    assert follower.limit(81 << 14, 2) == (81 << 14, False)
    assert follower.limit((81 << 14) - 1, 2) == (81 << 14, True)
    assert follower.limit(5000 << 14, 7) == (124 << 14, True)
    follower.position = 5
    assert follower.limit(((1 << 14) - 30) << 14, 0) == (((1 << 14) - 12) << 14, True)
    follower.position = (1 << 14) - 3
    assert follower.limit(40 << 14, 1) == (15 << 14, True)
