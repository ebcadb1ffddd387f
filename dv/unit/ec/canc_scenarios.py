"""Canceller scenarios shared by the lor_ec and lor_next benches."""

from canc_bench import EST_DELAY, CancBench
from canc_model import COEF_W, EST_W, GUARD, PHASES, SLOTS, to_signed

EST_MAX = (1 << (EST_W - 1)) - 1
EST_MIN = -(1 << (EST_W - 1))


def windows(bench, reduced, full):
    return full if bench.full else reduced


async def random_stream(dut, unit):
    """Random words and coefficients, then read-modify-write and fresh writes mid-stream."""
    bench = CancBench(dut, unit, seed=11)
    await bench.start_random()

    # The engine writes back three cycles after it reads
    pending = []
    for _ in range(windows(bench, 1200, 800) * SLOTS):
        writes = {}
        due = [entry for entry in pending if entry[0] == bench.cycle_count]
        pending = [entry for entry in pending if entry[0] != bench.cycle_count]
        for _, canc, lane, word in due:
            writes[(canc, lane)] = word
        for canc, model in enumerate(bench.models):
            for lane in range(bench.lms_lanes):
                if (canc, lane) in writes or bench.rng.random() > 0.15:
                    continue
                tap = model.written_tap(lane, bench.phase, bench.slot)
                if tap is not None and bench.rng.random() < 0.5:
                    writes[(canc, lane)] = bench.random_register(model, tap)
        words = bench.random_words(full_scale=0.05) if bench.slot == 0 else None
        read_cycle, read_phase, read_slot = bench.cycle_count, bench.phase, bench.slot
        shown = await bench.cycle(next_words=words, writes=writes)

        for canc, model in enumerate(bench.models):
            for lane in range(bench.lms_lanes):
                tap = model.tap_at(PHASES * lane + read_phase, read_slot)
                if tap is None or bench.rng.random() > 0.3:
                    continue
                width = model.reg_w(tap)
                value = to_signed(shown[canc * bench.lms_lanes + lane], COEF_W)
                value += bench.rng.randrange(-(1 << 12), 1 << 12)
                value = max(-(1 << (width - 1)), min((1 << (width - 1)) - 1, value))
                pending.append((read_cycle + 3, canc, lane, value & ((1 << COEF_W) - 1)))

    inside = sum(1 for _, est in bench.est_seen for v in est if EST_MIN < v < EST_MAX)
    total = sum(len(est) for _, est in bench.est_seen)
    dut._log.info("checked %d windows, %d of %d estimates unsaturated", bench.checked, inside, total)
    assert inside > total // 4, "too few unsaturated estimates for a meaningful check"


async def saturation(dut, unit):
    """Full-scale words and coefficients of both signs, and the exact saturation edges."""
    bench = CancBench(dut, unit, seed=23)
    await bench.start()
    model0 = bench.models[0]

    def extreme(signs):
        def value(canc, model, tap):
            top = 1 << (model.reg_w(tap) - 1)
            return top - 1 if signs[canc % len(signs)] > 0 else -top
        return value

    # Largest exact sums: all coefficients and words at the ends of their range
    await bench.load_all(extreme([-1, -1, 1, 1]), lambda: [-512] * 4)
    for words in ([-512] * 4, [511] * 4, None):
        for _ in range(12 * SLOTS):
            if bench.slot == 0:
                await bench.cycle(next_words=words or bench.random_words(full_scale=0.7))
            else:
                await bench.cycle()

    # Edges of the range with t = -512 at every age. For the echo canceller
    # tap 0 at -2^17 gives exactly 2^26, one above the largest estimate, and
    # tap 1 moves the sum by multiples of 512 around both edges. A NEXT
    # canceller needs four full-scale taps for the same total.
    top = 1 << (model0.head_w - 1)
    full_taps = max(1, (1 << (EST_W - 1)) // (top * 512 << model0.out_shift))
    edge_cases = []
    for h_full, h_trim in [(-top, 0), (-top, 1), (-top, -1), (top - 1, 0),
                           (top - 1, full_taps), (top - 1, full_taps + 1)]:
        stated = {tap: h_full for tap in range(full_taps)}
        stated[full_taps] = h_trim
        edge_cases.append(stated)
    for stated in edge_cases:
        def edge(canc, model, tap, stated=stated):
            return (stated.get(tap, 0) << GUARD) | bench.rng.randrange(1 << GUARD)
        await bench.load_all(edge, lambda: [-512] * 4)
        for _ in range(8 * SLOTS):
            await bench.cycle(next_words=[-512] * 4 if bench.slot == 0 else None)

    values = [v for _, est in bench.est_seen for v in est]
    dut._log.info("saturated high %d, low %d", values.count(EST_MAX), values.count(EST_MIN))
    assert values.count(EST_MAX) and values.count(EST_MIN), "both saturation levels must be reached"
    edge_low = -(1 << (EST_W - 1)) + full_taps * (512 << model0.out_shift)
    edge_high = (1 << (EST_W - 1)) - (512 << model0.out_shift)
    assert edge_high in values and EST_MIN in values and edge_low in values, \
        "the estimates just inside both edges were not produced"


async def visibility(dut, unit):
    """Tap-by-tap writes: read in window T, written back in T + 1, used from T + 2.

    The expected estimates here are worked out by hand from the timing rule,
    not taken from the model, so the model's own timing is checked as well.
    """
    bench = CancBench(dut, unit, seed=37)
    await bench.start()
    model0 = bench.models[0]
    word = -3
    constant = lambda: [word] * 4
    # Fill the whole line so every tap sees the constant word
    for _ in range((model0.taps + 8) * SLOTS):
        await bench.cycle(next_words=constant() if bench.slot == 0 else None)

    lanes = model0.lanes
    head_taps = model0.head_taps
    picks = [0, 1, 2, head_taps - 2, head_taps - 1, head_taps, head_taps + 1,
             model0.taps - 1, model0.taps - 2, 3 * (lanes // 2) + 1]
    picks += [bench.rng.randrange(model0.taps) for _ in range(6)]
    picks = [tap for tap in picks if 0 <= tap < model0.taps]
    for tap in picks:
        lane, slot = tap // SLOTS, tap % SLOTS
        lms_lane, lane_phase = lane // PHASES, lane % PHASES
        pair = bench.rng.randrange(4)
        width = model0.reg_w(tap)
        stated = bench.rng.randrange(-(1 << (width - GUARD - 1)), 1 << (width - GUARD - 1))
        register = (stated << GUARD) | bench.rng.randrange(1 << GUARD)
        weight = model0.weight(tap) << model0.out_shift

        # Window T presents the tap in its slot
        while not (bench.phase == lane_phase and bench.slot == slot):
            await bench.cycle(next_words=constant() if bench.slot == 0 else None)
        read_window = bench.window
        shown = await bench.cycle(next_words=constant() if bench.slot == 0 else None)
        assert to_signed(shown[pair * bench.lms_lanes + lms_lane], COEF_W) == 0
        await bench.cycle(next_words=constant() if bench.slot == 0 else None)
        await bench.cycle(next_words=constant() if bench.slot == 0 else None)
        assert bench.window == read_window + 1 and bench.slot == slot
        await bench.cycle(next_words=constant() if bench.slot == 0 else None,
                          writes={(pair, lms_lane): register & ((1 << COEF_W) - 1)})

        # Estimates held in windows T + 4 .. T + 10
        while bench.window <= read_window + 10:
            await bench.cycle(next_words=constant() if bench.slot == 0 else None)
        seen = {n + EST_DELAY: est[pair] for n, est in bench.est_seen}
        for held in range(read_window + 4, read_window + 11):
            expected = 0 if held - EST_DELAY < read_window + 2 else stated * word * weight
            assert seen[held] == expected, (
                f"tap {tap} read in window {read_window}: estimate held in {held} is "
                f"{seen[held]}, expected {expected}")

        # Clear the tap again at its next presentation
        while not (bench.phase == (lane_phase + 1) % PHASES and bench.slot == slot):
            await bench.cycle(next_words=constant() if bench.slot == 0 else None)
        await bench.cycle(next_words=constant() if bench.slot == 0 else None,
                          writes={(pair, lms_lane): 0})
        for _ in range((EST_DELAY + 3) * SLOTS):
            await bench.cycle(next_words=constant() if bench.slot == 0 else None)
    dut._log.info("visibility checked on %d taps", len(picks))
