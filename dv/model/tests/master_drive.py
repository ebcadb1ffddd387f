"""Master-role runs whose phase accumulator is steered by the test."""

import importlib
import shutil
import sys
from pathlib import Path

import numpy as np

import lormodel
from model_drive import Run, short_config

POSITION = 1 << 14
EXPORT = 6
# The PCS must not announce in the first windows of export in the master role
ANNOUNCE_EARLIEST = 32
NEVER = 15
# Longest wait of a helper before it fails the test
WAIT_LIMIT = 4096


def master_config(slew=1, deadband=2, acquire=0, master=True, **writes):
    cfg = short_config(ffe=100000, **writes)
    cfg.write(0x04, cfg.read(0x04) | int(master) << 2)
    cfg.write(0xC0, deadband << 16 | slew << 8 | 3)
    cfg.write(0xC4, acquire)
    return cfg


def main_tap_model(main_tap, folder):
    """RefModel of a copy of the model package whose FFE main tap is main_tap.

    The copy is built in folder, so every span that the model derives from its
    main-tap constant moves with it.
    """
    if main_tap == lormodel.slots.FFE_MAIN:
        return lormodel.RefModel
    name = f"lormodel_main{main_tap}"
    package = Path(folder) / name
    if not package.exists():
        shutil.copytree(Path(lormodel.__file__).parent, package,
                        ignore=shutil.ignore_patterns("__pycache__"))
        slots = package / "slots.py"
        text = slots.read_text()
        main = f"FFE_MAIN = {lormodel.slots.FFE_MAIN}\n"
        precursor = f"FFE_PRECURSOR = {lormodel.slots.FFE_PRECURSOR}\n"
        assert text.count(main) == 1 and text.count(precursor) == 1
        text = text.replace(main, f"FFE_MAIN = {main_tap}\n")
        slots.write_text(text.replace(precursor, f"FFE_PRECURSOR = {main_tap - 1}\n"))
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))
    return importlib.import_module(name).RefModel


def idle_groups(cfg):
    """Keeps every group from adapting without its FREEZE bit, which would stop crossings."""
    for addr in (0x30, 0x34, 0x38, 0x3C, 0x40):
        cfg.write(addr, cfg.read(addr) & ~(0xF << 24) | NEVER << 24)


class Steered:
    """Sets phi before every window, so u = phi[27:14] follows the test, not the loop.

    The ADC and transmit words are random and small enough never to clip.
    """

    def __init__(self, cfg, reduced=True, keep_coefficients=False, seed=5, model_class=None):
        self.run = Run(cfg, reduced=reduced, keep_coefficients=keep_coefficients)
        if model_class is not None:
            self.run.model = model_class(cfg, reduced=reduced)
            if keep_coefficients:
                self.run.coefficients = [self.run.model.coefficients()]
        self.model = self.run.model
        self.rng = np.random.default_rng(seed)
        self.events = []

    @property
    def window(self):
        return self.model.window

    def step(self, u, data_start=0):
        if data_start and self.model.cfg.settings().role_master:
            assert self.model.state == EXPORT and self.model.count >= ANNOUNCE_EARLIEST, \
                "announcement in the first windows of export"
        self.model.phi = (u % POSITION) << 14
        adc = self.rng.integers(-300, 300, 4).tolist()
        tx = self.rng.integers(-512, 512, 4).tolist()
        out = self.run.step(adc, tx, data_start=data_start)
        if out.realign is not None:
            self.events.append(out.realign)
        return out

    def hold(self, count, offset=0):
        """Keeps u at the follower position plus offset."""
        for _ in range(count):
            self.step(self.model.follower.position + offset)

    def hold_until(self, done, limit, offset=0):
        """Holds until done() is true, failing after limit windows."""
        for _ in range(limit):
            if done():
                return self.window
            self.hold(1, offset)
        assert done(), f"still waiting after {limit} windows, state {self.model.state}"
        return self.window

    def hold_until_state(self, state, limit, offset=0):
        """Holds until the model's state is state. Returns the first window in it."""
        return self.hold_until(lambda: self.model.state == state, limit, offset)

    def announce(self, offset=0, limit=WAIT_LIMIT):
        """Holds until the earliest allowed announcement and pulses it. Returns T_a."""
        self.hold_until(lambda: self.model.state == EXPORT and self.model.count >= ANNOUNCE_EARLIEST,
                        limit, offset)
        self.step(self.model.follower.position + offset, data_start=1)
        return self.window - 1

    def cross(self, forward, limit=40):
        """Drives u past the boundary until a crossing is held, then holds u there."""
        before = len(self.events)
        for _ in range(limit):
            self.step(self.model.follower.position + (40 if forward else -40))
            if len(self.events) > before:
                return self.events[-1]
        raise AssertionError("no crossing")

    def walk_to_code(self, code, forward, limit=WAIT_LIMIT):
        """Steps the code one per window (SLEW 1) until it reaches code."""
        for _ in range(limit):
            if self.model.follower.code == code:
                return
            self.step(self.model.follower.position + (3 if forward else -3))
        assert self.model.follower.code == code, f"code {code} not reached in {limit} windows"


def frozen(reduced=True, keep_coefficients=True, seed=9, **writes):
    """Steered master-role model with the groups idle and random canceller taps."""
    cfg = master_config(**writes)
    idle_groups(cfg)
    steered = Steered(cfg, reduced=reduced, keep_coefficients=keep_coefficients)
    rng = np.random.default_rng(seed)
    size = steered.model.size
    steered.model.set_coefficients(
        ec_head=rng.integers(-(1 << 25), 1 << 25, (4, size.ec_head)),
        ec_tail=rng.integers(-(1 << 19), 1 << 19, (4, size.ec_tail)),
        next=rng.integers(-(1 << 21), 1 << 21, (12, size.next_taps)))
    if keep_coefficients:
        steered.run.coefficients = [steered.model.coefficients()]
    return steered
