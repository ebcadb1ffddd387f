import numpy as np

from lormodel.history import Line, Ring


def test_line_across_buffer_moves():
    line = Line(2, depth=7, chunk=5)
    pushed = []
    for k in range(40):
        values = [k, -3 * k]
        line.push(values)
        pushed.append(values)
        expected = np.array(([[0, 0]] * 7 + pushed)[-7:]).T
        assert np.array_equal(line.recent(7), expected)
        assert np.array_equal(line.ages(np.array([0, 6])), expected[:, [6, 0]])


def test_ring_by_index():
    ring = Ring(3, size=8, fill=1)
    assert ring[-2].tolist() == [1, 1, 1]
    for n in range(20):
        ring[n] = [n, n + 1, n + 2]
    assert ring[19].tolist() == [19, 20, 21]
    assert ring.gather(np.array([19, 12])).tolist() == [[19, 12], [20, 13], [21, 14]]
