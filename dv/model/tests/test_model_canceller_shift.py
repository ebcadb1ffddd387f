import numpy as np
import pytest

from lormodel.realign import CancellerShift
from lormodel.slots import Sizes


def sat(v, w):
    return int(min(max(v, -(1 << (w - 1))), (1 << (w - 1)) - 1))


def registers(sizes, seed, big_boundary=False):
    rng = np.random.default_rng(seed)
    head = rng.integers(-(1 << 25), 1 << 25, (4, sizes.ec_head))
    tail = rng.integers(-(1 << 19), 1 << 19, (4, sizes.ec_tail))
    near = rng.integers(-(1 << 21), 1 << 21, (12, sizes.next_taps))
    if big_boundary:
        # Beyond the tail range after the shift by 2, on both sides
        head[0, -1] = (1 << 25) - 3
        head[1, -1] = -(1 << 25) + 5
        head[2, -1] = (1 << 21) + 7
    return head, tail, near


def shifted(sizes, head, tail, near, shifter, forward, restore):
    head, tail, near = head.copy(), tail.copy(), near.copy()
    shifter.apply(head, tail, near, forward, restore)
    return head, tail, near


@pytest.mark.parametrize("reduced", [False, True])
def test_forward_then_backward_restores_exactly(reduced):
    sizes = Sizes.build(reduced)
    H = sizes.ec_head
    head, tail, near = registers(sizes, 3, big_boundary=True)
    shifter = CancellerShift(sizes)
    h1, t1, n1 = shifted(sizes, head, tail, near, shifter, True, False)
    for p in range(4):
        line = list(head[p]) + list(tail[p])
        moved = list(h1[p]) + list(t1[p])
        assert moved[0] == 0
        assert moved[1:H] == line[:H - 1]
        assert moved[H] == sat(line[H - 1] // 4, 20)
        assert moved[H + 1:] == line[H:-1]
    assert (n1[:, 0] == 0).all() and (n1[:, 1:] == near[:, :-1]).all()
    assert t1[0, 0] == (1 << 19) - 1 and t1[1, 0] == -(1 << 19)
    assert t1[2, 0] == (1 << 19) - 1

    h2, t2, n2 = shifted(sizes, h1, t1, n1, shifter, False, True)
    assert (h2 == head).all() and (t2 == tail).all() and (n2 == near).all()


@pytest.mark.parametrize("reduced", [False, True])
def test_backward_then_forward_restores_exactly(reduced):
    sizes = Sizes.build(reduced)
    H = sizes.ec_head
    head, tail, near = registers(sizes, 4)
    shifter = CancellerShift(sizes)
    h1, t1, n1 = shifted(sizes, head, tail, near, shifter, False, False)
    for p in range(4):
        line = list(head[p]) + list(tail[p])
        moved = list(h1[p]) + list(t1[p])
        assert moved[:H - 1] == line[1:H]
        assert moved[H - 1] == line[H] * 4
        assert moved[H:-1] == line[H + 1:]
        assert moved[-1] == 0
    assert (n1[:, -1] == 0).all() and (n1[:, :-1] == near[:, 1:]).all()

    h2, t2, n2 = shifted(sizes, h1, t1, n1, shifter, True, True)
    assert (h2 == head).all() and (t2 == tail).all() and (n2 == near).all()


def test_two_shifts_the_same_way_fill_zero():
    sizes = Sizes.build(True)
    head, tail, near = registers(sizes, 5)
    shifter = CancellerShift(sizes)
    h1, t1, n1 = shifted(sizes, head, tail, near, shifter, True, False)
    h2, t2, n2 = shifted(sizes, h1, t1, n1, shifter, True, False)
    assert (h2[:, :2] == 0).all() and (h2[:, 2:] == head[:, :-2]).all()
    assert (n2[:, :2] == 0).all() and (n2[:, 2:] == near[:, :-2]).all()
    assert (t2[:, 0] == sat_rows(h1[:, -1] >> 2)).all()
    # The guard now holds the register that left second, so a way back restores only that one
    h3, t3, n3 = shifted(sizes, h2, t2, n2, shifter, False, True)
    assert (n3[:, -1] == n1[:, -1]).all() and (t3[:, -1] == t1[:, -1]).all()
    assert (h3 == h1).all() and (n3 == n1).all() and (t3 == t1).all()


def sat_rows(values):
    return np.array([sat(int(v), 20) for v in values])


def test_backward_restore_takes_the_guard_only_while_the_tail_tap_is_unchanged():
    sizes = Sizes.build(True)
    head, tail, near = registers(sizes, 6)
    shifter = CancellerShift(sizes)
    head[0, -1] = 12345
    head[1, -1] = (1 << 25) - 1
    head[2, -1] = -(1 << 25) + 3
    head[3, -1] = 12347
    h1, t1, n1 = shifted(sizes, head, tail, near, shifter, True, False)
    assert t1[:, 0].tolist() == [3086, (1 << 19) - 1, -(1 << 19), 3086]
    # Pairs 2 and 3 have adapted their first tail tap since the shift
    t1[2, 0] = 1000
    t1[3, 0] = 3087
    h2, t2, _ = shifted(sizes, h1, t1, n1, shifter, False, True)
    assert h2[:, -1].tolist() == [12345, (1 << 25) - 1, 4000, 3087 * 4]
    assert (h2[:, :-1] == head[:, :-1]).all() and (t2[:, :-1] == t1[:, 1:]).all()


def test_guard_is_taken_at_every_forward_shift():
    sizes = Sizes.build(True)
    head, tail, near = registers(sizes, 7)
    shifter = CancellerShift(sizes)
    h1, t1, n1 = shifted(sizes, head, tail, near, shifter, True, False)
    h2, t2, n2 = shifted(sizes, h1, t1, n1, shifter, True, False)
    # The guard is now the register that tap 31 held before the second shift
    h3, t3, _ = shifted(sizes, h2, t2, n2, shifter, False, True)
    assert (h3[:, -1] == h1[:, -1]).all() and (h3[:, -1] == head[:, -2]).all()


def test_backward_without_restore_ignores_the_guard():
    sizes = Sizes.build(True)
    head, tail, near = registers(sizes, 8)
    head[:, -1] = [12345, 1, -7, (1 << 25) - 1]
    shifter = CancellerShift(sizes)
    h1, t1, n1 = shifted(sizes, head, tail, near, shifter, True, False)
    h2, _, _ = shifted(sizes, h1, t1, n1, shifter, False, False)
    assert h2[:, -1].tolist() == [3086 * 4, 0, -8, ((1 << 19) - 1) * 4]
