"""Transmit line moves shared by the lor_ec and lor_next benches."""

from canc_bench import EST_DELAY, NUM_PAIRS, CancBench
from canc_model import COEF_W, LINE_OFFSET_MAX, PHASES, SLOTS, TX_W, sat, to_signed

# Windows from the first window that holds a new follower position to the
# first window with the moved line. Taken from the line rule, not from the
# bench model, so that the directed offsets do not share its delay.
MOVE_DELAY = 4
LINE_AHEAD = 2


def read_line(bench):
    """Every age of every line as the port shows it now."""
    value = int(bench.port_line.value)
    lines = []
    for pair in range(NUM_PAIRS):
        base = pair * bench.line_depth
        lines.append(tuple(to_signed(value >> (TX_W * (base + age)), TX_W)
                           for age in range(bench.line_depth)))
    return tuple(lines)


async def step(bench, **inputs):
    """One bench cycle that also keeps the line port of its window.

    The line is held for the whole window, so every slot must show the same
    ages.
    """
    window, slot = bench.window, bench.slot
    shown = await bench.cycle(**inputs)
    if window >= 0:
        lines = read_line(bench)
        if not hasattr(bench, "raw_lines"):
            bench.raw_lines = {}
        record = bench.raw_lines
        if window in record:
            assert lines == record[window], (
                f"window {window}: the line changed between slots, slot {slot} differs")
        else:
            record[window] = lines
    return shown


async def run_windows(bench, count, words=None):
    """Run whole windows, random words unless a word function is given."""
    for _ in range(count * SLOTS):
        if bench.slot == 0:
            await step(bench,
                       next_words=words() if words else bench.random_words(full_scale=0.05))
        else:
            await step(bench)


async def to_window_start(bench):
    while bench.slot != 0:
        await step(bench)


def check_line_steps(bench, first, last, fixed_coefficients=False):
    """Hold, single shift and double advance between neighbouring windows.

    The offset may change by one place per window. Age a of window T then
    holds what age a - k held in window T - 1, with k = 1 - (o[T] - o[T - 1]),
    so a forward move (k = 0) holds the line and a backward one (k = 2)
    advances it by two. The k newest ages take the words just sent. With
    fixed coefficients a held line must also repeat the estimate. Returns the
    number of holds and double advances seen.
    """
    lines = bench.raw_lines
    estimates = dict(bench.est_seen)
    holds = advances = 0
    for window in range(first + 1, last):
        change = bench.offset_trace[window] - bench.offset_trace[window - 1]
        assert abs(change) <= 1, f"window {window}: the offset moved by {change} places"
        shift = 1 - change
        for pair in range(NUM_PAIRS):
            now, before = lines[window][pair], lines[window - 1][pair]
            for age in range(bench.line_depth):
                if age >= shift:
                    expected = before[age - shift]
                else:
                    index = window - LINE_AHEAD - bench.offset_trace[window] - age
                    expected = bench.line.words[pair].get(index, 0) if index >= 0 else 0
                assert now[age] == expected, (
                    f"pair {pair} window {window}: age {age} holds {now[age]}, expected "
                    f"{expected} after a line step of {shift} places")
        if shift == 0:
            holds += 1
            if fixed_coefficients and window in estimates and window - 1 in estimates:
                assert estimates[window] == estimates[window - 1], (
                    f"window {window}: a held line gave estimates {estimates[window]}, "
                    f"the window before gave {estimates[window - 1]}")
        advances += shift == 2
    return holds, advances


async def follow(bench, plan, words=None):
    """Hold each follower position of the plan for its number of windows.

    Returns the first window of the plan.
    """
    await to_window_start(bench)
    first = bench.window
    for target, count in plan:
        bench.target = target
        await run_windows(bench, count, words)
    return first


def expect_offsets(bench, first, offsets, what):
    """Offsets seen from window first + MOVE_DELAY on, worked out by hand.

    The line must not move before then either.
    """
    for window in range(first, first + MOVE_DELAY):
        assert bench.offset_trace[window] == 0, (
            f"{what}: line offset {bench.offset_trace[window]} in window {window}, "
            f"before the first position of window {first} can reach the line")
    for i, expected in enumerate(offsets):
        window = first + MOVE_DELAY + i
        seen = bench.offset_trace[window]
        assert seen == expected, (
            f"{what}: line offset {seen} in window {window}, expected {expected} "
            f"(positions from window {first})")


# Follower plans and the offsets they give, one per window from the first move
SETTLE = MOVE_DELAY + EST_DELAY + 4
DIRECTED = [
    ("forward and back", [(1, SETTLE), (0, SETTLE)],
     [1] * SETTLE + [0] * 4),
    ("backward and back", [(-1, SETTLE), (0, SETTLE)],
     [-1] * SETTLE + [0] * 4),
    ("straight back after a forward step", [(1, 1), (0, SETTLE)],
     [1, 0, 0, 0]),
    ("straight back after a backward step", [(-1, 1), (0, SETTLE)],
     [-1, 0, 0, 0]),
    # A restart clears the follower, which the lines see as a position of 0
    ("two backward steps in a row, walk back after a restart", [(-2, SETTLE), (0, SETTLE)],
     [-1, -2] + [-2] * (SETTLE - 2) + [-1, 0, 0]),
    ("two forward steps in a row, walk back after a restart", [(2, SETTLE), (0, SETTLE)],
     [1, 2] + [2] * (SETTLE - 2) + [1, 0, 0]),
    ("forward, then two backward steps", [(1, SETTLE), (-1, SETTLE), (0, SETTLE)],
     [1] * SETTLE + [0, -1] + [-1] * (SETTLE - 2) + [0, 0]),
    ("alternating positions", [(1, 1), (-1, 1), (1, 1), (-1, 1), (0, SETTLE)],
     [1, 0, 1, 0, 0, 0]),
    ("from one limit to the other", [(2, SETTLE), (-2, SETTLE), (0, SETTLE)],
     [1, 2] + [2] * (SETTLE - 2) + [1, 0, -1, -2] + [-2] * (SETTLE - 4) + [-1, 0, 0]),
]


async def line_moves(dut, unit):
    """Forward, backward, straight back, two in a row and the walk back to 0."""
    bench = CancBench(dut, unit, seed=53)
    await bench.start_random()
    await run_windows(bench, bench.models[0].taps + 8)

    holds = advances = 0
    for what, plan, offsets in DIRECTED:
        nominal_before = bench.nominal_checked
        first = await follow(bench, plan)
        expect_offsets(bench, first, offsets, what)
        assert bench.offset_trace[bench.window - 1] == 0
        assert bench.nominal_checked > nominal_before + 2, f"{what}: no estimate after the return"
        counts = check_line_steps(bench, first, bench.window, fixed_coefficients=True)
        holds, advances = holds + counts[0], advances + counts[1]
        dut._log.info("%s: offsets %s", what,
                      [bench.offset_trace[first + MOVE_DELAY + i] for i in range(len(offsets))])
    assert holds >= 10 and advances >= 10, (holds, advances)
    dut._log.info("%d windows, %d lines and %d estimates back at the nominal place checked",
                  bench.checked, bench.lines_checked, bench.nominal_checked)


async def line_round_trip(dut, unit):
    """Periodic words and fixed coefficients: a moved line gives the estimate of
    the neighbouring word, and after a round trip exactly the one before."""
    bench = CancBench(dut, unit, seed=61)
    await bench.start_random()
    period = 7
    pattern = [bench.random_words(full_scale=0.1) for _ in range(period)]
    index = [0]

    def periodic():
        words = pattern[index[0] % period]
        index[0] += 1
        return words

    # The line fills with the pattern, then one period of reference estimates
    await run_windows(bench, bench.models[0].taps + 12, periodic)
    await to_window_start(bench)
    reference_window = bench.window
    await run_windows(bench, period + EST_DELAY + 1, periodic)
    seen = dict(bench.est_seen)
    reference = {window % period: seen[window]
                 for window in range(reference_window - EST_DELAY,
                                     reference_window - EST_DELAY + period)}
    # A shifted estimate is told apart only when the words of the period differ
    assert len({tuple(est) for est in reference.values()}) == period, reference

    def expect(window, shift, what):
        est = dict(bench.est_seen)[window]
        expected = reference[(window - shift) % period]
        assert est == expected, (
            f"{what}: estimates of window {window} are {est}, expected those of the word "
            f"{-shift:+d} from it, {expected}")

    for target in (1, -1, 2, -2, 1, -1):
        first = await follow(bench, [(target, SETTLE), (0, SETTLE + abs(target))], periodic)
        last = bench.window - EST_DELAY - 1
        for window in range(first, last + 1):
            expect(window, bench.line.offset(window), f"position {target}")
        for window in range(last - 3, last + 1):
            assert bench.line.offset(window) == 0
            expect(window, 0, f"round trip through {target}")
    dut._log.info("round trips checked against %d reference windows", period)


async def line_stream(dut, unit):
    """Random words, random follower positions held for random windows, and
    read-modify-write updates in every window, the move edges included."""
    bench = CancBench(dut, unit, seed=71)
    await bench.start_random()

    pending = []
    next_move = bench.window + 6
    positions = 0
    for _ in range((400 if bench.full else 900) * SLOTS):
        if bench.slot == 0 and bench.window >= next_move:
            bench.target = bench.rng.randint(-LINE_OFFSET_MAX, LINE_OFFSET_MAX)
            positions += 1
            next_move = bench.window + bench.rng.choice([1, 1, 2, 3, 5, 8, 13, 20])

        # The engine writes back three cycles after it reads
        writes = {}
        due = [entry for entry in pending if entry[0] == bench.cycle_count]
        pending = [entry for entry in pending if entry[0] != bench.cycle_count]
        for _, canc, lane, word in due:
            writes[(canc, lane)] = word
        read_cycle, read_phase, read_slot = bench.cycle_count, bench.phase, bench.slot
        words = bench.random_words(full_scale=0.05) if bench.slot == 0 else None
        shown = await step(bench, next_words=words, writes=writes)
        for canc, model in enumerate(bench.models):
            for lane in range(bench.lms_lanes):
                tap = model.tap_at(PHASES * lane + read_phase, read_slot)
                if tap is None or bench.rng.random() > 0.3:
                    continue
                width = model.reg_w(tap)
                value = to_signed(shown[canc * bench.lms_lanes + lane], COEF_W)
                value = sat(value + bench.rng.randrange(-(1 << 12), 1 << 12), width)
                pending.append((read_cycle + 3, canc, lane, value & ((1 << COEF_W) - 1)))

    trace = [bench.offset_trace[window] for window in sorted(bench.offset_trace)]
    forward = sum(1 for a, b in zip(trace, trace[1:]) if b == a + 1)
    backward = sum(1 for a, b in zip(trace, trace[1:]) if b == a - 1)
    back_to_back = sum(1 for a, b, c in zip(trace, trace[1:], trace[2:]) if a != b and b != c)
    dut._log.info("%d positions, %d forward and %d backward line moves, %d back to back, "
                  "offsets %s, %d windows checked", positions, forward, backward, back_to_back,
                  sorted(set(trace)), bench.checked)
    assert forward >= 20 and backward >= 20, "too few line moves for a meaningful check"
    assert set(trace) == set(range(-LINE_OFFSET_MAX, LINE_OFFSET_MAX + 1)), \
        "the line offset did not cover its range"
    assert back_to_back >= 5, "too few moves in consecutive windows"
    windows = sorted(bench.raw_lines)
    holds, advances = check_line_steps(bench, windows[0], windows[-1] + 1)
    assert holds == forward and advances == backward, (holds, advances, forward, backward)
