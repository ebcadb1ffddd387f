from types import SimpleNamespace

import numpy as np
import pytest

from lormodel import lms
from model_drive import Run, short_config

AGGRESSORS = [a for p in range(4) for a in range(4) if a != p]
VICTIMS = [c // 3 for c in range(12)]

# group register: mu_acquire, mu_track, leak, start
GROUPS = {
    "ec_head": (0x30, 3, 4, 6, 2),
    "ec_tail": (0x34, 5, 6, 0, 2),
    "next": (0x38, 4, 5, 3, 4),
    "ffe": (0x3C, 6, 7, 5, 3),
    "dfe": (0x40, 0, 2, 4, 5),
}
WIDTHS = {"ec_head": 26, "ec_tail": 20, "next": 22, "ffe": 22, "dfe": 22}
MAIN = 4
PRECURSOR = 3
# Canceller regressor age of tap 0: error latency 9 plus the main tap
AGE = 9 + MAIN
# Look-ahead of the transmit line, which reads two words back at the nominal offset
AHEAD = 2


def group_word(mu_acquire, mu_track, leak, start, freeze=False):
    return mu_acquire | mu_track << 8 | leak << 16 | start << 24 | int(freeze) << 31


def rs(v, s):
    """Round half away from zero, as |v| / 2^s rounded half up with v's sign."""
    v, s = np.broadcast_arrays(np.asarray(v), np.asarray(s))
    magnitude = (np.abs(v) + ((1 << s) >> 1)) >> s
    return np.where(v < 0, -magnitude, magnitude)


def exponent(g):
    """Leading-one position of the gain minus 8, by bit test."""
    return np.array([max((b for b in range(16) if int(x) >> b & 1), default=0) - 8 if x else -8
                     for x in g])


def tz(v, s):
    return np.where(v >= 0, v >> s, -((-v) >> s))


def sat(v, w):
    return np.clip(v, -(1 << (w - 1)), (1 << (w - 1)) - 1)


def phases(reduced):
    """Round phase of every tap, worked out from the slot table rules."""
    ec_taps = 32 if reduced else 224
    class_size = [len(range(c, ec_taps, 3)) for c in range(3)]
    echo = np.array([(j // 3) % 4 for j in range(ec_taps)])
    ffe = []
    for k in range(16):
        c = 0 if k < 5 else 1 if k < 10 else 2
        ffe.append((class_size[c] + k - 5 * c) % 4)
    nxt = np.array([(j // 3) % 4 for j in range(12 if reduced else 48)])
    dfe = np.array([((k - 1) % 12) // 3 for k in range(1, 25)])
    return echo, np.array(ffe), nxt, dfe


def lms_run(reduced, count=420, seed=4, ref_pair=2, threshold=300, frozen=()):
    cfg = short_config(agc=1, echo=40, ffe=40, nxt=40, dfe=150, **{"0x4C": 100})
    for name, (addr, acq, track, leak, start) in GROUPS.items():
        cfg.write(addr, group_word(acq, track, leak, start, name in frozen))
    cfg.write(0x04, 1 | ref_pair << 4)
    cfg.write(0x54, threshold << 16 | 3)
    run = Run(cfg, reduced=reduced, keep_coefficients=True)
    rng = np.random.default_rng(seed)
    head = 8 if reduced else 32
    run.model.set_coefficients(ec_head=rng.integers(-(1 << 20), 1 << 20, (4, head)),
                               dfe=rng.integers(-(1 << 12), 1 << 12, (4, 24)))
    adc = rng.integers(-300, 300, (count, 4))
    adc[rng.random((count, 4)) < 0.004] = 1023
    tx = rng.integers(-512, 512, (count, 4))
    run.run(adc.tolist(), tx.tolist())
    return run, cfg


def expected_q(run, hold):
    states = run.loops["state"]
    clip_block = np.zeros(4, dtype=np.int64)
    q = []
    for T in range(len(states)):
        own = run.streams["qualify"][T] != 0
        q.append(own & (clip_block == 0) & (states[T] not in (8, 9)))
        clipped = np.isin(np.array(run.adc[T]), (-1024, 1023))
        clip_block = np.where(clipped, 24 + hold, np.maximum(clip_block - 1, 0))
    return np.array(q)


@pytest.mark.parametrize("reduced", [False, True])
def test_partial_update_bit_exact(reduced):
    run, cfg = lms_run(reduced)
    ref_pair = 2
    states = run.loops["state"]
    coef = run.coefficients
    tx = np.array(run.tx)
    xf = np.array(run.streams["xf"])      # window W holds xf(W - 6)
    a_hist = np.array(run.streams["a"])   # window W holds a(W - 9)
    q_all = expected_q(run, 3)
    assert np.array_equal(q_all, np.array(run.loops["q"]))
    echo_phase, ffe_phase, next_phase, dfe_phase = phases(reduced)
    head = 8 if reduced else 32

    def tx_at(pair, index):
        index = np.asarray(index)
        return np.where(index >= 0, tx[np.maximum(index, 0), pair], 0)

    def xf_at(index):
        window = np.asarray(index) + 6
        return np.where(window >= 0, xf[np.maximum(window, 0)].T, 0)

    def a_at(index):
        window = np.asarray(index) + 9
        return np.where(window >= 0, a_hist[np.maximum(window, 0)].T, 1)

    counts = {name: 0 for name in GROUPS}
    halves = {name: 0 for name in GROUPS}
    for T in range(1, len(states) - 2):
        state = states[T]
        e = np.array(run.streams["e"][T])
        q = q_all[T]
        normal = exponent(run.loops["gain"][T])
        before, visible, after = coef[T], coef[T + 1], coef[T + 2]
        for name, (addr, acq, track, leak, start) in GROUPS.items():
            enabled = 2 <= state <= 7 and state >= start and not (name == "dfe" and state >= 6)
            mu = acq if state == start else track
            if name in ("ec_head", "ec_tail", "next"):
                mu = np.clip(mu + normal, 0, 31)[VICTIMS if name == "next" else slice(None)][:, None]
            c = before[name]
            if name == "ec_head":
                taps = np.nonzero(echo_phase[:head] == T % 4)[0]
                reg = np.array([tx_at(p, T - AGE - AHEAD - taps) for p in range(4)])
                mask = np.repeat(q[:, None], len(taps), axis=1)
                product = e[:, None] * reg
            elif name == "ec_tail":
                taps = np.nonzero(echo_phase[head:] == T % 4)[0]
                reg = np.array([tx_at(p, T - AGE - AHEAD - head - taps) for p in range(4)])
                mask = np.repeat(q[:, None], len(taps), axis=1)
                product = e[:, None] * reg
            elif name == "next":
                taps = np.nonzero(next_phase == T % 4)[0]
                reg = np.array([tx_at(AGGRESSORS[k], T - AGE - AHEAD - taps) for k in range(12)])
                mask = np.repeat(q[VICTIMS][:, None], len(taps), axis=1)
                product = e[VICTIMS][:, None] * reg
            elif name == "ffe":
                taps = np.nonzero((ffe_phase == T % 4) & (np.arange(16) != MAIN))[0]
                reg = xf_at(T - 9 - taps)
                mask = np.repeat(q[:, None], len(taps), axis=1)
                mask[ref_pair, taps == PRECURSOR] = False
                product = e[:, None] * reg
            else:
                taps = np.nonzero(dfe_phase == T % 4)[0]
                # The DFE regressor is 4 a, for taps with two fraction bits
                reg = 4 * a_at(T - 9 - (taps + 1))
                mask = np.repeat(q[:, None], len(taps), axis=1)
                product = e[:, None] * reg
            step = (-1 if name == "ffe" else 1) * rs(product, mu)
            lk = tz(c[:, taps], leak) if leak else 0
            new = sat(c[:, taps] + step - lk, WIDTHS[name])
            expected = np.where(mask & enabled, new, c[:, taps])
            half = (product % (1 << mu) == (1 << mu) >> 1) & (mu > 0) & mask & enabled
            halves[name] += int(np.count_nonzero(half & (product < 0)))
            assert np.array_equal(after[name][:, taps], expected), (T, name)
            assert np.array_equal(visible[name][:, taps], c[:, taps]), (T, name)
            counts[name] += int(np.count_nonzero(expected != c[:, taps]))
    # every group was really updated, and fixed taps never moved
    assert all(counts[name] > 50 for name in GROUPS), counts
    # Negative exact halves, where rounding away from zero differs from half
    # up. The DFE adapts only at its acquisition shift of 0 here, which has none.
    assert all(halves[name] > 0 for name in GROUPS if name != "dfe"), halves
    ffe_all = np.array([c["ffe"] for c in coef])
    assert np.all(ffe_all[:, :, MAIN] == 4096 << 8)
    assert np.all(ffe_all[:, ref_pair, PRECURSOR] == 0)
    assert np.any(ffe_all[:, (ref_pair + 1) % 4, PRECURSOR] != 0)
    # the clip hold and the impulse threshold both skipped updates
    assert not q_all[100:].all()


def test_frozen_group_untouched():
    run, _ = lms_run(False, count=200, frozen=("ec_tail", "ffe"))
    first, last = run.coefficients[0], run.coefficients[-1]
    assert np.array_equal(first["ec_tail"], last["ec_tail"])
    assert np.array_equal(first["ffe"], last["ffe"])
    assert not np.array_equal(first["ec_head"], last["ec_head"])


def test_export_dfe_is_stated_taps():
    run, _ = lms_run(False, count=60)
    assert np.array_equal(run.model.export_dfe(), run.model.coefficients(landed=True)["dfe"] >> 8)


def step_plan(groups):
    """One tap per case, each with its own error pair."""
    count = len(groups)
    group = np.array([lms.GROUPS.index(g) for g in groups], dtype=np.int64)
    return SimpleNamespace(
        key=np.arange(count), index=np.arange(count), pair=np.arange(count), group=group,
        sign=np.where(group == lms.GROUPS.index("ffe"), -1, 1),
        high=np.full(count, 1 << 40), low=np.full(count, -(1 << 40)))


def model_steps(products, regressors, mu):
    """Register changes of the model's update from zero, echo head and FFE taps."""
    count = len(products)
    plan = step_plan(["ec_head"] * count + ["ffe"] * count)
    error = np.concatenate([products, products])
    regressor = np.concatenate([regressors, regressors])
    flat = np.zeros(2 * count, dtype=np.int64)
    table = np.ones(2 * count, dtype=bool)
    shift = np.full(len(lms.GROUPS), mu, dtype=np.int64)
    leak = np.zeros(len(lms.GROUPS), dtype=np.int64)
    new = lms.update(plan, flat, error, table, shift, leak, regressor)
    return new[:count], new[count:]


@pytest.mark.parametrize("mu", range(32))
def test_step_rounds_half_away_from_zero(mu):
    limit = 1 << 25
    products = np.arange(-4096, 4097, dtype=np.int64)
    if mu > 0:
        # every exact half and its neighbours, of both signs, up to the lane's range
        whole = np.arange(-(limit >> mu), (limit >> mu) + 1, max(1, (limit >> mu) // 2000))
        halves = (whole << mu) + (1 << (mu - 1))
        products = np.concatenate([products, halves - 1, halves, halves + 1])
    products = products[np.abs(products) <= limit]
    kept, negated = model_steps(products, np.ones_like(products), mu)
    assert np.array_equal(kept, rs(products, mu))
    assert np.array_equal(negated, -rs(products, mu))


def test_training_halves():
    # e t / 2^9 with t = +/-256 is e / 2 on an exact half for odd e, and rounds
    # to (e + 1) / 2 in magnitude with the sign of e t
    error = np.array([1, -1, 1, -1, 3, -3, 5, 0], dtype=np.int64)
    tx = np.array([256, 256, -256, -256, 256, 256, -256, 256], dtype=np.int64)
    kept, negated = model_steps(error, tx, 9)
    assert kept.tolist() == [1, -1, -1, 1, 2, -2, -3, 0]
    assert negated.tolist() == [-1, 1, 1, -1, -2, 2, 3, 0]
    # the Notation examples, and mu = 0 passing the product through
    kept, _ = model_steps(np.array([-6, -5, 6, -7]), np.ones(4, dtype=np.int64), 2)
    assert kept.tolist() == [-2, -1, 2, -2]
    kept, _ = model_steps(np.array([-3, 3]), np.ones(2, dtype=np.int64), 0)
    assert kept.tolist() == [-3, 3]
