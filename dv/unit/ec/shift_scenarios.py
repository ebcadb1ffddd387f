"""Realignment shift scenarios shared by the lor_ec and lor_next benches."""

from canc_bench import EST_DELAY, SHIFT_DELAY, CancBench
from canc_model import COEF_W, EST_W, GUARD, PHASES, SLOTS, sat, to_signed


class ShiftBench:
    """Constant transmit words, so every estimate is a plain coefficient sum."""

    def __init__(self, bench, word):
        self.bench = bench
        self.word = word

    async def step(self, count=1, writes=None):
        shown = None
        for _ in range(count):
            words = [self.word] * 4 if self.bench.slot == 0 else None
            shown = await self.bench.cycle(next_words=words, writes=writes)
            writes = None
        return shown

    async def read_all(self):
        """Every register of every canceller, taken from the update port reads."""
        bench = self.bench
        while bench.phase != 0 or bench.slot != 0:
            await self.step()
        regs = [[None] * model.taps for model in bench.models]
        for _ in range(SLOTS * PHASES):
            phase, slot = bench.phase, bench.slot
            shown = await self.step()
            for canc, model in enumerate(bench.models):
                for lane in range(bench.lms_lanes):
                    tap = model.tap_at(PHASES * lane + phase, slot)
                    if tap is not None:
                        regs[canc][tap] = to_signed(shown[canc * bench.lms_lanes + lane], COEF_W)
        assert all(value is not None for canc in regs for value in canc)
        return regs

    async def realign(self, forward, restore):
        """Announce a realignment and run until the estimates around it are out."""
        bench = self.bench
        shift_window = bench.announce(forward, restore) + SHIFT_DELAY
        while bench.window <= shift_window + 2 + EST_DELAY:
            await self.step()
        return shift_window

    async def write_tap(self, canc, tap, value):
        """Write one register in its own update slot."""
        bench = self.bench
        lane = tap // SLOTS
        while not (bench.phase == (lane % PHASES + 1) % PHASES and bench.slot == tap % SLOTS):
            await self.step()
        await self.step(writes={(canc, lane // PHASES): value & ((1 << COEF_W) - 1)})
        await self.step(SLOTS)

    def check_estimates(self, shift_window, old, new):
        """Words up to S - 1 use the old set and words from S on the new one."""
        seen = dict(self.bench.est_seen)
        for canc, model in enumerate(self.bench.models):
            for window in range(shift_window - 2, shift_window + 2):
                regs = old if window < shift_window else new
                total = sum((regs[canc][tap] >> GUARD) * model.weight(tap)
                            for tap in range(model.taps))
                expected = sat((total * self.word) << model.out_shift, EST_W)
                assert seen[window][canc] == expected, (
                    f"canceller {canc}: estimate of word {window} is {seen[window][canc]}, "
                    f"expected {expected} (shift window {shift_window})")


def forward_move(model, old):
    """Spec rule without restore: tap j takes tap j - 1 and tap 0 takes 0."""
    new = [0] + old[:-1]
    head = model.head_taps
    if head < model.taps:
        new[head] = sat(old[head - 1] >> model.tail_shift, model.reg_w(head))
    return new


def backward_move(model, old):
    """Spec rule without restore: tap j takes tap j + 1 and the last tap takes 0."""
    new = old[1:] + [0]
    head = model.head_taps
    if head < model.taps:
        new[head - 1] = old[head] << model.tail_shift
    return new


def expect_regs(bench, seen, expected, what):
    for canc, model in enumerate(bench.models):
        for tap in range(model.taps):
            assert seen[canc][tap] == expected[canc][tap], (
                f"{what}: canceller {canc} tap {tap} is {seen[canc][tap]}, "
                f"expected {expected[canc][tap]}")


async def shift_rules(dut, unit):
    """Forward and backward moves, exact restores, double moves, the end guard and the boundary."""
    bench = CancBench(dut, unit, seed=53)
    await bench.start()
    model0 = bench.models[0]
    head = model0.head_taps
    boundary = head < model0.taps
    shifter = ShiftBench(bench, word=5)
    await shifter.step((model0.taps + 6) * SLOTS)

    def moderate(canc, model, tap):
        width = model.reg_w(tap) - 3
        return bench.rng.randrange(-(1 << (width - 1)), 1 << (width - 1))

    def moved(rule, regs):
        return [rule(model, regs[canc]) for canc, model in enumerate(bench.models)]

    async def move(forward, restore, old):
        shift_window = await shifter.realign(forward, restore)
        new = await shifter.read_all()
        shifter.check_estimates(shift_window, old, new)
        return new

    await bench.load_all(moderate, lambda: [shifter.word] * 4)
    before = await shifter.read_all()

    # One step and straight back
    after = await move(True, False, before)
    expect_regs(bench, after, moved(forward_move, before), "forward")
    after = await move(False, True, after)
    expect_regs(bench, after, before, "backward restore")
    after = await move(False, False, after)
    expect_regs(bench, after, moved(backward_move, before), "backward")
    after = await move(True, True, after)
    expect_regs(bench, after, before, "forward restore")

    # Two steps the same way fill zeros, and a restore returns only the last
    # one, because the next step in the same direction no longer restores
    once = await move(True, False, before)
    twice = await move(True, False, once)
    expect_regs(bench, twice, moved(forward_move, once), "second forward")
    assert all(regs[0] == 0 and regs[1] == 0 for regs in twice)
    after = await move(False, True, twice)
    expect_regs(bench, after, once, "restore after two forward moves")
    after = await move(False, False, after)
    expect_regs(bench, after, moved(backward_move, once), "backward after a restore")
    once = await move(False, False, after)
    twice = await move(False, False, once)
    expect_regs(bench, twice, moved(backward_move, once), "second backward")
    assert all(regs[-1] == 0 and regs[-2] == 0 for regs in twice)
    after = await move(True, True, twice)
    expect_regs(bench, after, once, "restore after two backward moves")

    if not boundary:
        dut._log.info("shift rules checked without a head and tail boundary")
        return

    # Boundary conversion just inside and just outside the tail range, then
    # at the ends of the head range
    shift = model0.tail_shift
    tail_w = model0.reg_w(head)
    head_w = model0.reg_w(head - 1)
    tail_max = (1 << (tail_w - 1)) - 1
    tail_min = -(1 << (tail_w - 1))
    cases = [
        ([((tail_max + 1) << shift) - 1, tail_min << shift, (tail_max + 1) << shift,
          (tail_min << shift) - 1], [tail_max, tail_min, tail_max, tail_min]),
        ([(1 << (head_w - 1)) - 1, -(1 << (head_w - 1))], [tail_max, tail_min]),
    ]
    for values, converted in cases:
        def boundary_load(canc, model, tap, values=values):
            if tap == head - 1:
                return values[canc % len(values)]
            return moderate(canc, model, tap)

        await bench.load_all(boundary_load, lambda: [shifter.word] * 4)
        before = await shifter.read_all()
        after = await move(True, False, before)
        expect_regs(bench, after, moved(forward_move, before), "forward at the boundary")
        for canc, regs in enumerate(after):
            assert regs[head] == converted[canc % len(converted)], (
                f"canceller {canc}: boundary tap {regs[head]} from {before[canc][head - 1]}")
        after = await move(False, True, after)
        expect_regs(bench, after, before, "restore of the boundary tap")

    # A first tail tap written between the moves with another value keeps it
    # on the way back, scaled up, and every other tap is restored
    after = await move(True, False, before)
    written = []
    for canc, regs in enumerate(after):
        value = bench.rng.randrange(-(1 << (tail_w - 1)), 1 << (tail_w - 1))
        if value == regs[head]:
            value = value + 1 if value < tail_max else value - 1
        written.append(value)
        await shifter.write_tap(canc, head, value)
    middle = await shifter.read_all()
    for canc, regs in enumerate(middle):
        assert regs[head] == written[canc], (
            f"canceller {canc}: first tail tap {regs[head]} after writing {written[canc]}")
    after = await move(False, True, middle)
    expected = [list(regs) for regs in before]
    for canc, regs in enumerate(expected):
        regs[head - 1] = written[canc] << shift
    expect_regs(bench, after, expected, "restore after a write of the first tail tap")

    # Writing back the value the forward move gave it counts as unchanged.
    # The last head taps are reloaded first with values that the tail format
    # cannot hold, so the guard and the scaled tail tap differ.
    def uneven_load(canc, model, tap):
        if tap == head - 1:
            value = (bench.rng.randrange(tail_max, tail_max << 2) << shift) | 3
            return -value if canc % 2 else value
        return moderate(canc, model, tap)

    await bench.load_all(uneven_load, lambda: [shifter.word] * 4)
    before = await shifter.read_all()
    after = await move(True, False, before)
    for canc, regs in enumerate(after):
        await shifter.write_tap(canc, head, regs[head])
    after = await move(False, True, await shifter.read_all())
    expect_regs(bench, after, before, "restore after rewriting the same first tail tap")

    # Without the restore flag the boundary guard is not used
    forward = await move(True, False, after)
    after = await move(False, False, forward)
    expect_regs(bench, after, moved(backward_move, forward), "backward without restore")
    dut._log.info("shift rules checked")


async def shift_stream(dut, unit):
    """Random words and updates with realignments every few windows."""
    bench = CancBench(dut, unit, seed=71)
    await bench.start_random()

    pending = []
    last_forward = None
    next_realign = bench.window + 6
    moves = 0
    for _ in range((400 if bench.full else 900) * SLOTS):
        if bench.slot == 0 and bench.window >= next_realign and bench.realign is None:
            forward = bench.rng.random() < 0.5
            restore = last_forward is not None and forward != last_forward
            bench.announce(forward, restore)
            last_forward = forward
            moves += 1
            next_realign = bench.window + bench.rng.randrange(9, 24)

        # Read-modify-write three cycles apart, dropped next to a shift
        writes = {}
        due = [entry for entry in pending if entry[0] == bench.cycle_count]
        pending = [entry for entry in pending if entry[0] != bench.cycle_count]
        blocked = bench.write_blocked()
        for _, canc, lane, word in due:
            if not blocked:
                writes[(canc, lane)] = word
        read_cycle, read_phase, read_slot = bench.cycle_count, bench.phase, bench.slot
        words = bench.random_words(full_scale=0.05) if bench.slot == 0 else None
        shown = await bench.cycle(next_words=words, writes=writes)
        for canc, model in enumerate(bench.models):
            for lane in range(bench.lms_lanes):
                tap = model.tap_at(PHASES * lane + read_phase, read_slot)
                if tap is None or bench.rng.random() > 0.3:
                    continue
                width = model.reg_w(tap)
                value = to_signed(shown[canc * bench.lms_lanes + lane], COEF_W)
                value = sat(value + bench.rng.randrange(-(1 << 12), 1 << 12), width)
                pending.append((read_cycle + 3, canc, lane, value & ((1 << COEF_W) - 1)))

    taken = sum(model.guard_taken for model in bench.models)
    refused = sum(model.guard_refused for model in bench.models)
    dut._log.info("%d realignments, %d windows checked, boundary guard taken %d and refused %d "
                  "times over all cancellers", moves, bench.checked, taken, refused)
    assert moves >= 20, "too few realignments for a meaningful check"
