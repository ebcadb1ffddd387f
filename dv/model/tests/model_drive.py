"""Stimulus and recording helpers for the model's own tests."""

import numpy as np

from lormodel import Config, RefModel

STREAMS = ("ec", "nx", "xf", "s", "e", "v", "x", "a", "mode", "qualify", "impulse", "soft", "dec")


def short_config(agc=1, echo=1, ffe=1, nxt=1, dfe=1, start=True, **writes):
    cfg = Config()
    for addr, value in ((0x14, agc), (0x18, echo), (0x1C, ffe), (0x20, nxt), (0x24, dfe)):
        cfg.write(addr, value)
    # Timer-only phases and no alarm, whatever the reset values
    for addr in (0xC8, 0xCC, 0xD0, 0xD4, 0xD8, 0xDC):
        cfg.write(addr, 0)
    for addr, value in writes.items():
        cfg.write(int(addr, 16), value)
    if start:
        cfg.write(0x04, cfg.read(0x04) | 1)
    return cfg


def step_until(step, done, limit, awaited):
    """Calls step() once a window until done() is true, failing the test after limit windows."""
    for _ in range(limit):
        if done():
            return
        step()
    assert done(), f"still waiting for {awaited} after {limit} windows"


def freeze_all(cfg):
    for addr in (0x30, 0x34, 0x38, 0x3C, 0x40):
        cfg.write(addr, cfg.read(addr) | 1 << 31)


class Run:
    """Steps a model and keeps every output, debug stream and register copy."""

    def __init__(self, cfg, reduced=False, keep_coefficients=False):
        self.model = RefModel(cfg, reduced=reduced)
        self.cfg = cfg
        self.keep_coefficients = keep_coefficients
        self.adc, self.tx, self.out = [], [], []
        self.streams = {name: [] for name in STREAMS}
        self.loops = {name: [] for name in ("state", "gain_acc", "blw_acc", "phi", "integ",
                                            "q", "clip_block", "gain", "w", "mse_acc")}
        # coefficients[T] holds the registers held in window T
        self.coefficients = [self.model.coefficients()] if keep_coefficients else None

    def step(self, adc, tx, lpi=0, data_start=0):
        out = self.model.step(adc, tx, lpi, data_start)
        self.adc.append(list(adc))
        self.tx.append(list(tx))
        self.out.append(out)
        for name in STREAMS:
            self.streams[name].append(np.array(out.debug[name]))
        for name in self.loops:
            value = out.debug[name]
            self.loops[name].append(np.array(value) if not np.isscalar(value) else value)
        if self.keep_coefficients:
            self.coefficients.append(self.model.coefficients())
        return out

    def run(self, adc, tx, lpi=None, data_start=None):
        for T in range(len(adc)):
            self.step(adc[T], tx[T], 0 if lpi is None else lpi[T],
                      0 if data_start is None else data_start[T])

    def stream(self, name, age):
        """Stream by symbol index: entry n is the value of index n."""
        values = np.array(self.streams[name])
        return values[age:]


def random_words(rng, count, adc_range=1024, tx_range=512):
    adc = rng.integers(-adc_range, adc_range, (count, 4))
    tx = rng.integers(-tx_range, tx_range, (count, 4))
    return adc.tolist(), tx.tolist()
