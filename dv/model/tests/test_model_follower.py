from lormodel.follower import Follower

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


def test_slew_limits_the_step_rate():
    codes, _, events = run(Follower(), [100] * 40, slew=5)
    # The timer starts at 0, so steps are taken in windows 5, 10, 15 and held one window later
    steps = [T for T in range(1, 40) if codes[T] != codes[T - 1]]
    assert steps == list(range(6, 40, 5))
    assert codes[-1] == len(steps) and not events


def test_deadband():
    codes, _, _ = run(Follower(), [2] * 10 + [-2] * 10)
    assert set(codes) == {0}
    codes, _, _ = run(Follower(), [3] * 10)
    # Steps while d = 3 - o > 2, so o stops at 1
    assert codes[1:] == [0] + [1] * 8
    follower = Follower()
    follower.position = 5
    codes, _, _ = run(follower, [2] * 10)
    assert codes[2:] == [4] * 8
    # From code 0 the same distance down would cross, which needs the hysteresis
    codes, _, events = run(Follower(), [-3] * 10)
    assert set(codes) == {0} and not events


def test_crossing_needs_the_hysteresis_and_holds():
    follower = Follower()
    follower.position = 1020
    # d = 18 at the boundary (deadband 2 + 16) is not enough to cross
    codes, positions, events = run(follower, [1020 + 21] * 30)
    assert positions[4] == 1023 and positions[-1] == 1023 and not events
    codes, positions, events = run(follower, [1023 + 19] * 12 + [1023 + 40] * 20)
    assert len(events) == 1
    crossing = events[0]
    # d = 19 crosses at the first window, held in window 1
    assert crossing.window == 1 and crossing.forward and not crossing.restore
    assert positions[1] == 1024 and codes[1] == 0
    # Held for 18 windows after the hold load, so the next step is taken in window 19
    assert positions[2:20] == [1024] * 18 and positions[20] == 1025


def test_backward_crossing_and_restore_sequence():
    follower = Follower()
    _, positions, events = run(follower, [-20] * 3)
    assert positions[2] == (1 << 14) - 1 and len(events) == 1
    assert events[0].window == 2 and not events[0].forward and not events[0].restore
    # Straight back up: a forward crossing that restores
    _, positions, events = run(follower, [25] * 30)
    assert [e.forward for e in events] == [True] and events[0].restore
    # The hold ran out in window 17 of this run, so the crossing is held from window 18
    assert events[0].window == 18 and positions[18:] == [0] * 12
    # Down twice: the first restores, the second goes the same way and does not
    follower.position = 0
    _, _, first = run(follower, [-20] * 30)
    follower.position = 0
    _, _, second = run(follower, [-20] * 30)
    assert [(e.forward, e.restore) for e in first + second] == [(False, True), (False, False)]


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
