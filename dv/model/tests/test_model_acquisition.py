"""Slave-role frequency acquisition on the echo state's residual."""

import numpy as np
import pytest

from model_drive import freeze_all, short_config
from lormodel import RefModel
from lormodel.timing import acquisition_detector

CTRL = 0x04
STATUS = 0x08
LOOP_START = 0x44
LOOP_GAIN = 0x48
GAIN_INIT = 0x4C
MSE_CTRL = 0x58
PHASE = 0xA4
TED_CTRL = 0xC0
TED_HOLD = 0xEC
TED_GEAR = 0x114
TED_FREQ = 0x118
ROLE_MASTER = 1 << 2
FREQ_LOCKED = 1 << 10

IDLE, AGC, ECHO, FFE, NEXT, DFE, EXPORT, DATA, QUIET, REFRESH = range(10)
PHI_MOD = 1 << 28
HALF_SYMBOL = 1 << 23
CLIP_WINDOW = 24
CLIP_HOLD = 16
ADC_LIMITS = (-1024, 1023)


def rs(v, s):
    """Half away from zero, written with a division so it is independent of the model."""
    if s == 0:
        return v
    magnitude = (abs(v) + (1 << (s - 1))) // (1 << s)
    return magnitude if v >= 0 else -magnitude


def sat(v, w):
    return int(min(max(v, -(1 << (w - 1))), (1 << (w - 1)) - 1))


def sg(v):
    return 1 if v >= 0 else -1


def expected_acquisition_ted(error, error_last, error_before):
    z = error - rs(error_last, 1)
    z_last = error_last - rs(error_before, 1)
    return 512 * (sg(z) * z_last - sg(z_last) * z)


# Detector values worked by hand from the specification's formula
TRIPLES = [
    ((0, 0, 0), 0),
    ((3, 1, 0), -512),
    # rs(-1, 1) = -1: a floor or truncating halving gives -512
    ((0, -1, 0), 0),
    # rs(-3, 1) = -2: rnd or tz gives -1 and 1536
    ((5, -3, 0), 2048),
    # rs(3, 1) = 2 and rs(-7, 1) = -4: rnd gives 0, floor -1024
    ((-4, 3, -7), -512),
    # z(n) = 0 takes sg = +1
    ((1, 1, 5), -1024),
    ((7, 1, 1), -3072),
    ((2, 0, 0), -1024),
    ((-5, -9, -2), -4096),
    ((-10, -6, 3), 512),
    # 14-bit extremes
    ((8191, 8191, -8192), 4194304),
    ((-8192, -8192, 8191), 4194304),
    ((8191, -8192, 8191), -512),
    ((-8192, 8191, -8192), 512),
    ((-8192, 0, -8191), 2097152),
    ((0, 8191, 0), -2096640),
]


@pytest.mark.parametrize("errors,ted", TRIPLES, ids=[str(t[0]) for t in TRIPLES])
def test_acquisition_detector_values(errors, ted):
    assert expected_acquisition_ted(*errors) == ted
    assert acquisition_detector(*errors) == ted


def test_acquisition_detector_on_random_errors():
    rng = np.random.default_rng(11)
    triples = rng.integers(-8192, 8192, (3000, 3)).tolist()
    # Small odd values keep the halving's rounding in play
    triples += rng.integers(-9, 10, (3000, 3)).tolist()
    for errors in triples:
        assert acquisition_detector(*errors) == expected_acquisition_ted(*errors), errors


class Setup:
    """The register values of one run, written to a Config and kept for the prediction."""

    def __init__(self, agc=12, echo=40, ffe=60, start=5, ref_pair=2, master=False,
                 kp=3, ki=10, kp_acq=2, ki_acq=6, gear_step=7, level=2, hold_step=6,
                 ted_start=FFE, target=8):
        self.agc, self.echo, self.ffe = agc, echo, ffe
        self.start, self.ref_pair, self.master = start, ref_pair, master
        self.kp, self.ki, self.kp_acq, self.ki_acq = kp, ki, kp_acq, ki_acq
        self.gear_step, self.level, self.hold_step = gear_step, level, hold_step
        self.ted_start, self.target = ted_start, target
        self.mse_shift = 1

    def config(self):
        # GAIN_INIT 32 makes the FFE input equal to the ADC word, and with the
        # gain and BLW loops off, no transmit words and every group frozen the
        # error of index n is adc(n - 4) in residual mode
        writes = {
            CTRL: self.ref_pair << 4 | (ROLE_MASTER if self.master else 0),
            LOOP_START: self.ted_start << 16 | 15 << 8 | 15,
            LOOP_GAIN: self.ki << 24 | self.kp << 16 | 0x060A,
            GAIN_INIT: 32,
            MSE_CTRL: self.mse_shift,
            TED_CTRL: 0x0002_4000 | self.target,
            TED_HOLD: self.hold_step << 16 | self.level,
            TED_GEAR: self.gear_step << 16 | self.ki_acq << 8 | self.kp_acq,
            TED_FREQ: self.start,
        }
        cfg = short_config(agc=self.agc, echo=self.echo, ffe=self.ffe,
                           **{hex(addr): value for addr, value in writes.items()})
        freeze_all(cfg)
        return cfg

    def gains(self, gear):
        if self.master or self.gear_step == 0:
            return self.kp, self.ki
        return min(self.kp_acq + gear, self.kp), min(self.ki_acq + 2 * gear, self.ki)

    def last_gear(self, gear):
        return self.gear_step == 0 or self.gains(gear) == (self.kp, self.ki) or gear == 15


class Prediction:
    """Windows 0 to count - 1 worked out from the specification for the reference pair."""

    def __init__(self, setup, adc, inject=None):
        self.setup = setup
        inject = inject or {}
        count = len(adc)
        r = setup.ref_pair
        words = [row[r] for row in adc]

        # Sequencer: idle, then AGC, echo and FFE for their durations
        self.state = [IDLE] + [AGC] * setup.agc + [ECHO] * setup.echo + [FFE] * count
        self.state = self.state[:count]
        self.echo_first = 1 + setup.agc
        self.ffe_first = self.echo_first + setup.echo

        # Slicer errors by index, FFE main tap only: s(n) = adc(n - 4)
        self.error, self.qualify = [], []
        for n in range(count):
            s = words[n - 4] if n >= 4 else 0
            slicing = self.state[n + 8] if n + 8 < count else FFE
            if slicing <= ECHO:
                self.error.append(s)
                self.qualify.append(slicing == ECHO)
            else:
                self.error.append(sat(s - 512 * sg(s), 14))
                self.qualify.append(True)

        rows = []
        mse_acc, clip_block = 0, 0
        integ, phi, gear, gear_count = 0, 0, 0, 0
        released, hold_count = False, 0
        for T in range(count):
            if T in inject:
                phi, integ = inject[T]
            state = self.state[T]
            n = T - 9
            row = dict(state=state, integ=integ, phi=phi, gear=gear, released=released,
                       mse=mse_acc >> setup.mse_shift, acquiring=False, running=False,
                       searched=False, ted=None, q=False)
            q = n >= 0 and self.qualify[n] and clip_block == 0 and state not in (QUIET, REFRESH)
            row["q"] = q
            count_in_state = T - self.echo_first if state == ECHO else None
            enabled = ECHO <= state <= DATA and state >= setup.ted_start
            held = setup.level != 0 and not released
            acquiring = (not setup.master and setup.start != 0 and state == ECHO
                         and count_in_state >= setup.start and not released)
            row["acquiring"] = acquiring
            if acquiring:
                ted = expected_acquisition_ted(self.at(n), self.at(n - 1), self.at(n - 2))
            else:
                # Residual and training modes, sg(x) with x = 0 or 512 a
                x = 512 * sg(words[n - 4]) if n >= 4 and self.state[n + 8] > ECHO else 0
                ted = 128 * setup.target - 512 * sg(x) * self.at(n - 1)
            row["ted"] = ted
            running = q and (acquiring or (enabled and not held))
            row["running"] = running
            kp, ki = setup.gains(gear)

            # Loop or flywheel
            if running:
                phi = (phi + rs(ted, kp) + rs(integ, 8)) % PHI_MOD
                integ = sat(integ + rs(ted, ki), 32)
                if not setup.master and setup.gear_step and not setup.last_gear(gear):
                    if gear_count + 1 >= setup.gear_step:
                        gear, gear_count = gear + 1, 0
                    else:
                        gear_count += 1
            elif not setup.master:
                phi = (phi + rs(integ, 8)) % PHI_MOD

            # Half-symbol search while enabled and held
            mse = row["mse"]
            if enabled and held:
                if mse < 1 << (setup.level + 1):
                    hold_count = 0
                elif setup.hold_step and hold_count + 1 >= setup.hold_step:
                    phi ^= HALF_SYMBOL
                    hold_count = 0
                    row["searched"] = True
                else:
                    hold_count = min(hold_count + 1, 0xFFFF)
            released = released or (enabled and mse < 1 << setup.level)

            # Monitor and clip block
            if AGC <= state <= DATA and n >= 0:
                mse_acc = min(mse_acc - (mse_acc >> setup.mse_shift) + self.error[n] ** 2,
                              (1 << 40) - 1)
            clipped = words[T] in ADC_LIMITS
            clip_block = CLIP_WINDOW + CLIP_HOLD if clipped else max(clip_block - 1, 0)
            rows.append(row)
        self.rows = rows

    def at(self, n):
        return self.error[n] if n >= 0 else 0

    def column(self, name):
        return [row[name] for row in self.rows]


class Observed:
    """Steps the model and keeps the loop state held in each window."""

    def __init__(self, setup, adc, inject=None):
        cfg = setup.config()
        model = RefModel(cfg, reduced=True)
        inject = inject or {}
        self.rows = []
        for T, words in enumerate(adc):
            if T in inject:
                model.phi, model.integ = inject[T]
            out = model.step(words, [0] * 4)
            debug = out.debug
            self.rows.append(dict(
                state=out.seq_state, integ=debug["integ"], phi=debug["phi"],
                gear=debug["gear"], released=debug["released"],
                e=int(debug["e"][setup.ref_pair]), q=bool(debug["q"][setup.ref_pair]),
                phase=cfg.read(PHASE), status=cfg.read(STATUS)))

    def column(self, name):
        return [row[name] for row in self.rows]


def stimulus(count, seed, clip_windows=(), low=20, high=100):
    """ADC words of magnitude low to high, never clipped except in clip_windows."""
    rng = np.random.default_rng(seed)
    magnitude = rng.integers(low, high, (count, 4))
    sign = rng.choice([-1, 1], (count, 4))
    adc = (magnitude * sign).tolist()
    for T, pair in clip_windows:
        adc[T][pair] = 1023
    return adc


def compare(expected, seen, names=("state", "integ", "phi", "gear", "released")):
    for T, (want, got) in enumerate(zip(expected.rows, seen.rows)):
        for name in names:
            assert got[name] == want[name], f"{name} in window {T}: {got[name]} != {want[name]}"


def test_datapath_assumptions_hold():
    # Residual errors and qualify of the reference pair, so a mismatch in the
    # later tests points at the timing loop
    setup = Setup()
    adc = stimulus(80, 1)
    expected = Prediction(setup, adc)
    seen = Observed(setup, adc)
    assert seen.column("state") == expected.state
    for T in range(9, 80):
        assert seen.rows[T]["e"] == expected.error[T - 9], T
        assert seen.rows[T]["q"] == expected.rows[T]["q"], T


@pytest.mark.parametrize("start", [1, 5, 17])
def test_acquisition_starts_in_the_window_whose_count_reaches_start(start):
    setup = Setup(start=start, echo=40)
    adc = stimulus(70, 2)
    expected = Prediction(setup, adc)
    seen = Observed(setup, adc)
    first = setup.agc + 1 + start
    acquiring = expected.column("acquiring")
    assert acquiring.index(True) == first
    assert expected.rows[first]["ted"] != 0 and expected.rows[first]["q"]
    # From START 2 on the window before is qualified, so a start one window early shows
    if start > 1:
        assert expected.rows[first - 1]["q"]
        early = expected_acquisition_ted(*(expected.at(first - 10 - k) for k in range(3)))
        assert early != 0
    integ = seen.column("integ")
    assert integ[:first + 1] == [0] * (first + 1)
    assert integ[first + 1] == rs(expected.rows[first]["ted"], setup.ki_acq)
    compare(expected, seen)


def test_loop_update_gears_and_qualify_in_acquisition_windows():
    # A clipped word on the reference pair blocks the loop for 40 windows in
    # the middle of the echo state, and a clip on another pair does nothing
    setup = Setup(start=4, echo=90, gear_step=7)
    adc = stimulus(140, 3, clip_windows=[(30, setup.ref_pair), (20, 0)])
    expected = Prediction(setup, adc)
    seen = Observed(setup, adc)
    rows = expected.rows
    acquiring = [T for T, row in enumerate(rows) if row["acquiring"]]
    blocked = [T for T in acquiring if not rows[T]["q"]]
    assert len(blocked) == CLIP_WINDOW + CLIP_HOLD
    assert max(row["gear"] for row in rows) == 2

    # Gear shifts after the 7th and 14th qualified acquisition windows
    running = [T for T in acquiring if rows[T]["q"]]
    shifts = [T for T in range(1, len(rows)) if rows[T]["gear"] != rows[T - 1]["gear"]]
    assert shifts == [running[6] + 1, running[13] + 1]

    for T in acquiring:
        row, following = rows[T], rows[T + 1]
        _, ki = setup.gains(row["gear"])
        if row["q"]:
            assert following["integ"] == sat(row["integ"] + rs(row["ted"], ki), 32)
        else:
            assert following["integ"] == row["integ"]
    compare(expected, seen)

    # PHASE.GEAR follows g, and the last gear is no frequency lock before the release
    for T, row in enumerate(seen.rows):
        assert row["phase"] >> 24 & 0xF == rows[T]["gear"], T
        assert not row["status"] & FREQ_LOCKED, T


@pytest.mark.parametrize("start, master, seed", [(0, False, 4), (3, True, 5)],
                         ids=["start_zero", "master_role"])
def test_no_acquisition(start, master, seed):
    setup = Setup(start=start, master=master)
    adc = stimulus(70, seed)
    expected = Prediction(setup, adc)
    seen = Observed(setup, adc)
    assert not any(expected.column("acquiring"))
    # Through the window after the echo state, before the search can step
    window = slice(0, expected.ffe_first + 1)
    for name in ("integ", "phi", "gear"):
        assert set(seen.column(name)[window]) == {0}, name
    compare(expected, seen)


def test_no_acquisition_once_released():
    # The loop is enabled from the echo state on and LEVEL 15 releases it in
    # the first echo window, so the echo state runs the training detector
    setup = Setup(start=3, ted_start=ECHO, level=15, gear_step=5)
    adc = stimulus(70, 6)
    expected = Prediction(setup, adc)
    seen = Observed(setup, adc)
    rows = expected.rows
    echo = [T for T, row in enumerate(rows) if row["state"] == ECHO]
    assert rows[echo[1]]["released"] and not any(expected.column("acquiring"))
    assert sum(row["running"] for row in rows if row["state"] == ECHO) > 20
    compare(expected, seen)


def test_flywheel_and_search_after_the_echo_state():
    # The MSE stays above 2^(LEVEL + 1), so the loop is held through the FFE
    # phase and steps half a symbol every STEP windows
    setup = Setup(start=4, echo=40, ffe=80, level=2, hold_step=6)
    adc = stimulus(110, 7)
    expected = Prediction(setup, adc)
    seen = Observed(setup, adc)
    rows = expected.rows
    after = [T for T, row in enumerate(rows) if row["state"] == FFE][:-1]
    assert len(after) > 50
    integ = rows[after[0]]["integ"]
    assert integ != 0 and rs(integ, 8) != 0
    assert not any(rows[T]["running"] or rows[T]["released"] for T in after)
    searched = [T for T in after if rows[T]["searched"]]
    assert searched == [after[0] + k * setup.hold_step - 1
                        for k in range(1, len(searched) + 1)]
    assert len(searched) >= 8

    seen_integ = seen.column("integ")
    seen_phi = seen.column("phi")
    for T in after:
        assert seen_integ[T + 1] == integ, T
        turned = (seen_phi[T] + rs(integ, 8)) % PHI_MOD
        if T in searched:
            turned ^= HALF_SYMBOL
        assert seen_phi[T + 1] == turned, T
    compare(expected, seen)


def test_search_step_applies_to_the_flywheel_sum():
    # phi is set just below a half-symbol boundary that the flywheel crosses in
    # the first search window, where flipping bit 23 before the addition differs
    setup = Setup(start=4, echo=40, ffe=80, level=2, hold_step=6)
    adc = stimulus(80, 8)
    first = 1 + setup.agc + setup.echo
    turn = 1000
    inject = {first: (HALF_SYMBOL - 5 * turn - 500, turn * 256)}
    expected = Prediction(setup, adc, inject)
    seen = Observed(setup, adc, inject)
    search = first + setup.hold_step - 1
    assert expected.rows[search]["searched"]
    assert expected.rows[search + 1]["phi"] == 500
    compare(expected, seen)


def test_search_also_steps_in_acquisition_windows():
    # With the loop enabled from the echo state and never released, the hold's
    # search runs in the acquisition windows as well, after the loop update.
    # A longer AGC state fills the MSE average, so the first echo window does
    # not release the loop on the zero errors of indices 0 to 3
    setup = Setup(agc=20, start=4, echo=50, ted_start=ECHO, level=2, hold_step=5)
    adc = stimulus(80, 9)
    expected = Prediction(setup, adc)
    seen = Observed(setup, adc)
    rows = expected.rows
    both = [T for T, row in enumerate(rows) if row["searched"] and row["acquiring"]]
    assert len(both) >= 8 and all(rows[T]["running"] for T in both)
    compare(expected, seen)
