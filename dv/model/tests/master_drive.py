"""Master-role runs whose phase accumulator is steered by the test."""

import numpy as np

from model_drive import Run, short_config

POSITION = 1 << 14


def master_config(slew=1, deadband=2, acquire=0, master=True, **writes):
    cfg = short_config(ffe=100000, **writes)
    cfg.write(0x04, cfg.read(0x04) | int(master) << 2)
    cfg.write(0xC0, deadband << 16 | slew << 8 | 3)
    cfg.write(0xC4, acquire)
    return cfg


class Steered:
    """Sets phi before every window, so u = phi[27:14] follows the test, not the loop.

    The ADC and transmit words are random and small enough never to clip.
    """

    def __init__(self, cfg, reduced=True, keep_coefficients=False, seed=5):
        self.run = Run(cfg, reduced=reduced, keep_coefficients=keep_coefficients)
        self.model = self.run.model
        self.rng = np.random.default_rng(seed)
        self.events = []

    @property
    def window(self):
        return self.model.window

    def step(self, u, data_start=0):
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

    def cross(self, forward, limit=40):
        """Drives u past the boundary until a crossing is held, then holds u there."""
        before = len(self.events)
        for _ in range(limit):
            self.step(self.model.follower.position + (40 if forward else -40))
            if len(self.events) > before:
                return self.events[-1]
        raise AssertionError("no crossing")

    def walk_to_code(self, code, forward):
        """Steps the code one per window (SLEW 1) until it reaches code."""
        while self.model.follower.code != code:
            self.step(self.model.follower.position + (3 if forward else -3))
