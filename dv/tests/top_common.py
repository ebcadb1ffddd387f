"""Helpers shared by the top-level test modules."""

from lortb import regmap
from lortb.pins import BenchError

STATE_NAMES = ("idle", "agc", "echo", "ffe", "next", "dfe", "export", "data", "quiet", "refresh")
FFE_MAIN_TAP = 4
FFE_PRECURSOR = FFE_MAIN_TAP - 1
LAT_OUT = 12


def check(condition, message):
    if not condition:
        raise BenchError(message)


def rnd(value, shift):
    return value if shift == 0 else (value + (1 << (shift - 1))) >> shift


def sat(value, width):
    return max(-(1 << (width - 1)), min((1 << (width - 1)) - 1, value))


def first_soft(adc0, gain):
    """Soft value of the index whose main tap holds word 0, with reset coefficients.

    Nothing has been adapted yet, so the residual is the ADC word, the junction
    applies GAIN_INIT with four more fraction bits and the FFE passes xf(0)
    through its main tap (1.0).
    """
    r4 = rnd(adc0 << 15, 11)
    xf = sat(rnd(r4 * (gain << 4), 13), 13)
    return sat(rnd(4096 * xf, 12), 14)


async def program(env, values):
    for name, value in values.items():
        await env.write(name, value)


async def wait_state(env, state, limit=100_000):
    """Waits until the model (and so the design) holds `state`."""
    board = env.scoreboard
    start = board.windows_compared
    while True:
        await env.pins.cycles(3)
        out = board.last_out
        if out is not None and out.seq_state == state and env.run.model.window > 0:
            return env.run.model.window - 1
        if board.windows_compared - start > limit:
            raise BenchError(f"state {STATE_NAMES[state]} not reached within {limit} windows")


class Word0Check:
    """Checks in every run that the soft output of the main-tap index carries word 0.

    With identity pair map, no polarity, no skew and no alignment, index 4
    comes out in window 16 and its soft value follows from word 0 and the gain
    of the last idle window up to window 4 (the gain that xf(0) uses).
    """

    def __init__(self, env):
        self.env = env
        self.gain = {}
        self.checked = 0
        env.scoreboard.window_hooks.append(self.hook)

    def hook(self, run, window, out):
        if window <= 4 and out.seq_state == 0:
            self.gain[run.index] = run.model.cfg.settings().gain_init
        if window != LAT_OUT + FFE_MAIN_TAP:
            return
        settings = run.model.cfg.settings()
        if settings.pair_map != (0, 1, 2, 3) or any(settings.polarity) or any(settings.skew):
            return
        adc0 = run.adc[0]
        gain = self.gain[run.index]
        for pair in range(4):
            expected = first_soft(adc0[pair], gain)
            check(out.rx_soft[pair] == expected,
                  f"run {run.index}: soft of index {FFE_MAIN_TAP} on pair {pair} is {out.rx_soft[pair]}, "
                  f"word 0 {adc0[pair]} at gain {gain} gives {expected}")
        self.checked += 1


CTRL = regmap.addr_of("CTRL")


class StateLog:
    """State of every compared window, which the scoreboard has matched with the model."""

    def __init__(self, env):
        self.states = {}
        env.scoreboard.window_hooks.append(self.hook)

    def hook(self, run, window, out):
        self.states[window] = out.seq_state

    def first(self, state):
        return min((window for window, held in self.states.items() if held == state),
                   default=None)

    def first_change(self, after, old, new):
        for window in sorted(self.states):
            if window > after and self.states[window] == new and self.states.get(window - 1) == old:
                return window
        return None
