from collections import Counter

import pytest

from lormodel.slots import PhaseTaps, Sizes, dfe_entry, echo_entry, ffe_entry, next_entry


@pytest.mark.parametrize("reduced", [False, True])
def test_every_lane_serves_twelve_taps(reduced):
    sizes = Sizes.build(reduced)
    cycles = Counter()
    for pair in range(4):
        for j in range(sizes.ec_taps):
            e = echo_entry(sizes, pair, j)
            cycles[(e.lane, e.phase, e.slot)] += 1
        for k in range(16):
            e = ffe_entry(sizes, pair, k)
            cycles[(e.lane, e.phase, e.slot)] += 1
    for c in range(12):
        for j in range(sizes.next_taps):
            e = next_entry(sizes, c, j)
            cycles[(e.lane, e.phase, e.slot)] += 1
    lanes = 4 * sizes.lanes_per_pair + 12 * sizes.lanes_per_next
    assert lanes == (128 if not reduced else 28)
    # one tap per lane and cycle, every cycle of every lane used
    assert set(cycles.values()) == {1}
    assert len(cycles) == lanes * 12


def test_dfe_lanes():
    cycles = Counter()
    for pair in range(4):
        for k in range(1, 25):
            e = dfe_entry(pair, k)
            cycles[(e.lane, e.phase, e.slot)] += 1
    assert set(cycles.values()) == {1}
    assert len(cycles) == 8 * 12


def test_hand_worked_positions():
    sizes = Sizes.build(False)
    # echo tap 40: u = 13, lane 3, phase 1, slot 1
    e = echo_entry(sizes, 0, 40)
    assert (e.lane, e.phase, e.slot) == (3, 1, 1)
    e = echo_entry(sizes, 2, 223)
    assert (e.lane, e.phase, e.slot) == (40 + 18, 2, 1)
    # FFE tap 0: class 0, u = 75, lane 18, phase 3
    e = ffe_entry(sizes, 1, 0)
    assert (e.lane, e.phase, e.slot) == (20 + 18, 3, 0)
    # FFE tap 15: class 2, u = 74 + 5 = 79, lane 19, phase 3
    e = ffe_entry(sizes, 0, 15)
    assert (e.lane, e.phase, e.slot) == (19, 3, 2)
    # FFE tap 10: class 2, u = 74, lane 18, phase 2
    e = ffe_entry(sizes, 0, 10)
    assert (e.lane, e.phase, e.slot) == (18, 2, 2)
    # NEXT canceller 5 tap 47: u = 15, lane 80 + 20 + 3, phase 3, slot 2
    e = next_entry(sizes, 5, 47)
    assert (e.lane, e.phase, e.slot) == (103, 3, 2)
    # DFE tap 13 of pair 1: v = 36, lane 3, cycle 0
    e = dfe_entry(1, 13)
    assert (e.lane, e.phase, e.slot) == (3, 0, 0)
    e = dfe_entry(3, 24)
    assert (e.lane, e.phase, e.slot) == (7, 3, 2)


def test_reduced_positions():
    sizes = Sizes.build(True)
    assert [sizes.ec_class_size(s) for s in range(3)] == [11, 11, 10]
    e = ffe_entry(sizes, 0, 10)
    assert (e.lane, e.phase, e.slot) == (2, 2, 2)
    e = ffe_entry(sizes, 3, 4)
    assert (e.lane, e.phase, e.slot) == (12 + 3, 3, 0)
    assert sizes.tx_depth == 45


@pytest.mark.parametrize("reduced", [False, True])
def test_phase_lists_partition_taps(reduced):
    sizes = Sizes.build(reduced)
    taps = PhaseTaps(sizes)
    assert sorted(sum((t.tolist() for t in taps.echo), [])) == list(range(sizes.ec_taps))
    assert sorted(sum((t.tolist() for t in taps.ffe), [])) == list(range(16))
    assert sorted(sum((t.tolist() for t in taps.next), [])) == list(range(sizes.next_taps))
    assert sorted(sum((t.tolist() for t in taps.dfe), [])) == list(range(1, 25))
    # the phase of a tap does not depend on its pair
    for pair in range(4):
        for j in range(sizes.ec_taps):
            assert echo_entry(sizes, pair, j).phase == echo_entry(sizes, 0, j).phase
        for k in range(1, 25):
            assert dfe_entry(pair, k).phase == dfe_entry(0, k).phase
