import numpy as np
import pytest

from master_drive import Steered, idle_groups, main_tap_model, master_config
from model_drive import step_until

MAIN_TAPS = (4, 6)
# Twice the 1024 codes of a walk at SLEW 1, for the holds after a crossing
WALK_LIMIT = 2 * 1024


@pytest.fixture(scope="module", params=MAIN_TAPS)
def main_tap(request, tmp_path_factory):
    """FFE main tap M and the model built with it."""
    return request.param, main_tap_model(request.param, tmp_path_factory.getbasetemp())


def rnd(v, s):
    return (v + (1 << (s - 1))) >> s


def sat(v, w):
    return int(min(max(v, -(1 << (w - 1))), (1 << (w - 1)) - 1))


def steered_run(skew=(0, 0, 0, 0), pair_map=(0, 1, 2, 3), polarity=(0, 0, 0, 0), main_tap=None,
                **writes):
    main, model_class = main_tap or (4, None)
    cfg = master_config(**writes)
    idle_groups(cfg)
    cfg.write(0x60, sum(d << 4 * p for p, d in enumerate(skew)))
    cfg.write(0x64, sum(p << 2 * i for i, p in enumerate(pair_map))
              | sum(b << 8 + i for i, b in enumerate(polarity)))
    steered = Steered(cfg, model_class=model_class)
    steered.main = main
    rng = np.random.default_rng(23)
    ffe = rng.integers(-(1 << 19), 1 << 19, (4, 16))
    ffe[:, main] = 4096 << 8
    steered.model.set_coefficients(ffe=ffe, dfe=rng.integers(-(1 << 15), 1 << 15, (4, 24)))
    return steered


@pytest.mark.parametrize("forward", [False, True])
def test_ffe_line_closes_the_gap_behind_the_main_tap(forward, main_tap):
    steered = steered_run(main_tap=main_tap)
    M = steered.main
    if forward:
        steered.walk_to_code(1023, True)
    else:
        steered.hold(20)
    event = steered.cross(forward)
    steered.hold(40)
    S = event.shift_window
    taps = steered.model.ffe >> 8
    xf = steered.run.stream("xf", 6)
    s = steered.run.stream("s", 8)

    def entry(n, k):
        m = n - k
        if forward or n < S + M or m >= S:
            return int(xf[m, p]) if m >= 0 else 0
        return 0 if m == S - 1 else int(xf[m + 1, p])

    for p in range(4):
        for n in range(S - 20, S + 25):
            y = sum(int(taps[p, k]) * entry(n, k) for k in range(16))
            assert s[n, p] == sat(rnd(y, 12), 14), (p, n)


def lane_streams(steered, skew, pair_map, polarity, gaps):
    """Expected symbols per lane from the slicer streams, with the realignments applied.

    gaps maps an index n_w to True (forward, n_w dropped) or False (backward,
    a placeholder before n_w).
    """
    soft = steered.run.stream("soft", 9)
    dec = steered.run.stream("dec", 9)
    streams = []
    for lane, p in enumerate(pair_map):
        symbols = []
        for n in range(max(skew) - skew[p], len(soft)):
            if n in gaps:
                if gaps[n]:
                    continue
                symbols.append((0, 0, 1))
            value, level = int(soft[n, p]), int(dec[n, p])
            if polarity[lane]:
                value, level = min(-value, 8191), -level
            symbols.append((value, level, 0))
        streams.append(symbols)
    return streams


def seen_streams(steered):
    streams = [[] for _ in range(4)]
    for out in steered.run.out:
        for soft, dec, erasure in out.rx_symbols:
            for lane in range(4):
                streams[lane].append((soft[lane], dec[lane], erasure[lane]))
    return streams


def check_streams(steered, skew, pair_map, polarity, events):
    # Index n_w = S + M repeats or skips a symbol
    gaps = {e.shift_window + steered.main: e.forward for e in events}
    expected = lane_streams(steered, skew, pair_map, polarity, gaps)
    seen = seen_streams(steered)
    for lane in range(4):
        # The newest indices are still in the FIFOs
        assert len(seen[lane]) >= len(expected[lane]) - 15
        assert seen[lane] == expected[lane][:len(seen[lane])], lane
        assert sum(symbol[2] for symbol in seen[lane]) == sum(not e.forward for e in events)


SKEW = (0, 12, 5, 3)
PAIR_MAP = (2, 0, 3, 1)
POLARITY = (1, 0, 0, 1)


def test_backward_realignment_adds_a_placeholder_and_a_second_read(main_tap):
    steered = steered_run(SKEW, PAIR_MAP, POLARITY, main_tap)
    M = steered.main
    steered.hold(40)
    event = steered.cross(False)
    steered.hold(60)
    check_streams(steered, SKEW, PAIR_MAP, POLARITY, [event])
    S = event.shift_window
    counts = [len(out.rx_symbols) for out in steered.run.out]
    first = 12 + max(SKEW)
    assert counts[:first] == [0] * first
    # Index n_w is held in window S + 9 + M and written at the edge that ends it
    assert [T for T in range(first, len(counts)) if counts[T] != 1] == [S + 10 + M]
    out = steered.run.out[S + 10 + M]
    assert out.rx_valid and out.rx_second_valid
    # The slot-0 read keeps its latency n + 12 + d_p for the new index and after
    soft = steered.run.stream("soft", 9)
    for T in (S + 30, S + 40):
        for lane, p in enumerate(PAIR_MAP):
            value = int(soft[T - 12 - SKEW[p], p])
            if POLARITY[lane]:
                value = min(-value, 8191)
            assert steered.run.out[T].rx_soft[lane] == value
    # The placeholder of each lane comes out after its own depth SKEW + 1
    for lane, p in enumerate(PAIR_MAP):
        erased = [(T, slot) for T, out in enumerate(steered.run.out)
                  for slot, symbol in enumerate(out.rx_symbols) if symbol[2][lane]]
        assert erased == [(S + 11 + M + SKEW[p], 0)], lane


def test_forward_realignment_leaves_a_bubble(main_tap):
    steered = steered_run(SKEW, PAIR_MAP, POLARITY, main_tap)
    M = steered.main
    steered.walk_to_code(1023, True)
    event = steered.cross(True)
    steered.hold(60)
    check_streams(steered, SKEW, PAIR_MAP, POLARITY, [event])
    S = event.shift_window
    counts = [len(out.rx_symbols) for out in steered.run.out]
    first = 12 + max(SKEW)
    assert [T for T in range(first, len(counts)) if counts[T] != 1] == [S + 11 + M]
    bubble = steered.run.out[S + 11 + M]
    before = steered.run.out[S + 10 + M]
    assert not bubble.rx_valid and not bubble.rx_second_valid
    assert (bubble.rx_soft, bubble.rx_dec) == (before.rx_soft, before.rx_dec)


def test_two_backward_realignments_never_overflow():
    steered = steered_run(SKEW, PAIR_MAP, POLARITY)
    steered.hold(30)
    first = steered.cross(False)
    peak = []

    def walk_back():
        steered.step(steered.model.follower.position - 3)
        peak.append(max(u - d - 1 for u, d in zip(steered.model.output_side.unread, SKEW)))

    step_until(walk_back, lambda: steered.model.follower.code == 0, WALK_LIMIT, "code 0")
    second = steered.cross(False)
    for _ in range(60):
        steered.hold(1)
        peak.append(max(u - d - 1 for u, d in zip(steered.model.output_side.unread, SKEW)))
    assert not first.forward and not second.forward
    check_streams(steered, SKEW, PAIR_MAP, POLARITY, [first, second])
    # After a window edge a FIFO holds D_p + 1 entries, D_p + 2 only until slot 0 ends
    assert max(peak) == 1
    counts = [len(out.rx_symbols) for out in steered.run.out]
    assert [T for T in range(30, len(counts)) if counts[T] != 1] == [
        first.shift_window + 14, second.shift_window + 14]


def test_maximum_skew_swapped_pairs_through_data_and_a_realignment():
    skew, pair_map, polarity = (0, 0, 12, 0), (2, 3, 0, 1), (0, 1, 0, 0)
    steered = steered_run(skew, pair_map, polarity, **{"0x4C": 1000, "0x1C": 10})
    announce = steered.announce()
    steered.hold(40)
    assert steered.run.loops["state"][-1] == 7 and steered.run.loops["state"][announce - 31] == 6
    event = steered.cross(False)
    steered.hold(60)
    check_streams(steered, skew, pair_map, polarity, [event])
    modes = steered.run.stream("mode", 9)
    S = event.shift_window
    assert (modes[S:S + 20] == 2).all()
    # Lane 0 carries the deep pair, so its placeholder comes 12 windows after the others,
    # which sit at depth 1
    placeholders = {}
    for T, out in enumerate(steered.run.out):
        for slot, (_, _, erasure) in enumerate(out.rx_symbols):
            for lane in range(4):
                if erasure[lane]:
                    placeholders[lane] = (T, slot)
    assert placeholders == {0: (S + 27, 0), 1: (S + 15, 0), 2: (S + 15, 0), 3: (S + 15, 0)}
