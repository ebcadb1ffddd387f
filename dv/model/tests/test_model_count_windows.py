"""Windows from which the model's event counters count, and its gain before window 0."""

from lormodel import Config, RefModel
from lormodel import config as reg
from model_drive import short_config

IDLE, AGC, ECHO, FFE, NEXT, DFE, EXPORT, DATA = range(8)
PAIRS = 4
GAIN_RESET = 128
START = 1
# Groups and loops wait for state 15, so a training error is the soft value of the
# ADC word through the FFE main tap, less or more 512
HELD_GROUPS = 0x0F00_0000
HELD_LOOPS = 0x000F_0F0F
IMPULSE_THRESHOLD = 2000
# ADC word to impulse: main tap 4, slicer 9 windows, counted one window later
IMPULSE_LATENCY = 14


def held(cfg):
    for addr in reg.GROUP_ADDRS:
        cfg.write(addr, cfg.read(addr) | HELD_GROUPS)
    cfg.write(reg.LOOP_START, HELD_LOOPS)
    return cfg


class Trace:
    """Steps the model on planned words and keeps, per window, the state, the interrupt
    bits pulsed and the counter registers held."""

    def __init__(self, cfg):
        self.cfg = cfg
        self.model = RefModel(cfg, reduced=True)
        self.planned = {}
        self.states, self.pulses, self.counts, self.restarts = [], [], [], []
        self.data_start = None

    def step(self):
        cfg = self.cfg
        window = self.model.window
        words = [0] * PAIRS
        for pair, word in self.planned.get(window, {}).items():
            words[pair] = word
        pulses = []
        cfg.raise_irq = lambda bits: (pulses.append(bits), Config.raise_irq(cfg, bits))
        try:
            out = self.model.step(words, [256, -256, 256, -256],
                                  data_start=int(window == self.data_start))
        finally:
            del cfg.raise_irq
        self.states.append(out.seq_state)
        self.pulses.append(sum(pulses))
        self.counts.append([cfg.read(reg.COUNT_BASE + 4 * p) for p in range(PAIRS)])
        self.restarts.append(cfg.read(reg.RESTARTS))

    def run_to(self, window):
        while self.model.window <= window:
            self.step()

    def pulse_windows(self, bit):
        return [window for window, bits in enumerate(self.pulses) if bits & bit]

    def step_windows(self, values):
        return [window for window in range(1, len(values)) if values[window] != values[window - 1]]


def test_clip_counts_from_its_pulse_window():
    trace = Trace(short_config(start=False))
    for word, pair, rail in ((7, 2, 1023), (30, 0, -1024), (31, 0, -1024), (31, 3, 1023)):
        trace.planned.setdefault(word, {})[pair] = rail
    trace.run_to(60)
    assert trace.pulse_windows(reg.IRQ_CLIP) == [8, 31, 32]
    for pair, windows in ((0, [31, 32]), (2, [8]), (3, [32])):
        field = [counts[pair] & 0xFFFF for counts in trace.counts]
        assert trace.step_windows(field) == windows
        assert field[windows[-1]] == len(windows)
    assert all(counts[1] == 0 for counts in trace.counts)


def test_impulse_counts_from_its_pulse_window():
    cfg = held(short_config(ffe=200))
    cfg.write(reg.IMPULSE, IMPULSE_THRESHOLD << 16 | 0x10)
    trace = Trace(cfg)
    trace.planned = {40: {1: 900}, 70: {3: -900}}
    trace.run_to(120)
    assert all(state == FFE for state in trace.states[40:100])
    expected = [40 + IMPULSE_LATENCY, 70 + IMPULSE_LATENCY]
    assert trace.pulse_windows(reg.IRQ_IMPULSE) == expected
    for pair, window in ((1, expected[0]), (3, expected[1])):
        field = [counts[pair] >> 16 for counts in trace.counts]
        assert trace.step_windows(field) == [window]
        assert field[-1] == 1


def test_startup_restart_counts_from_the_restart_window():
    cfg = held(short_config(dfe=5, start=False))
    cfg.write(reg.MSE_CTRL, 0)
    cfg.write(reg.MSE_THRESH_BASE + 16, 1)
    trace = Trace(cfg)
    trace.run_to(2)
    cfg.write(reg.CTRL, START)
    trace.run_to(80)
    # START held from window 3: AGC in 4, echo to NEXT in 5 to 7, DFE in 8 to 12
    restart = 13
    assert trace.states[restart - 1] == DFE and trace.states[restart] == AGC
    field = [value & 0xFFFF for value in trace.restarts]
    steps = trace.step_windows(field)
    assert steps[0] == restart
    assert steps == trace.pulse_windows(reg.IRQ_RESTART)
    # Later rounds restart every 19 + 3 + 5 windows
    assert steps[1:] == [restart + 27 * number for number in range(1, len(steps))]
    assert all(value >> 16 == 0 for value in trace.restarts)


def test_retrain_counts_from_the_window_after_firing():
    holdoff = 20
    cfg = held(short_config(dfe=5, start=False))
    cfg.write(reg.MSE_CTRL, 0)
    cfg.write(reg.ALARM_THRESH, 1)
    cfg.write(reg.ALARM_CTRL, 1 << 31 | ECHO << 16 | holdoff)
    cfg.write(reg.CTRL, START)
    trace = Trace(cfg)
    trace.run_to(20)
    assert trace.states[-1] == EXPORT
    trace.data_start = trace.model.window
    trace.run_to(80)
    data = trace.data_start + 1
    # Armed from the fourth data window, fires when the timer reaches HOLDOFF - 1
    firing = data + 3 + holdoff - 1
    assert trace.states[firing] == DATA and trace.states[firing + 1] == ECHO
    field = [value >> 16 for value in trace.restarts]
    assert trace.step_windows(field) == [firing + 1]
    assert trace.pulse_windows(reg.IRQ_RETRAIN) == [firing + 1]
    assert trace.pulse_windows(reg.IRQ_MSE_ALARM) == [firing + 1]
    assert all(value & 0xFFFF == 0 for value in trace.restarts)


def gains(model, cfg, windows):
    held_gains = []
    for _ in range(windows):
        model.step([0] * PAIRS, [0] * PAIRS)
        held_gains.append([cfg.read(reg.GAIN_BASE + 4 * p) for p in range(PAIRS)])
    return held_gains


def test_gain_after_copy_load_and_datapath_reset():
    cfg = Config()
    cfg.write(reg.GAIN_INIT, 200)
    model = RefModel(cfg, reduced=True)
    assert gains(model, cfg, 3)[1:] == [[200] * PAIRS] * 2
    model.reset()
    assert gains(model, cfg, 3) == [[200] * PAIRS] * 3


def test_gain_at_window_0_after_reset_is_the_reset_value():
    cfg = Config()
    model = RefModel(cfg, reduced=True)
    # Written after the copy stopped following, so first held in window 0
    cfg.write(reg.GAIN_INIT, 200)
    assert gains(model, cfg, 3) == [[GAIN_RESET] * PAIRS] + [[200] * PAIRS] * 2


def test_gain_at_window_0_takes_a_write_in_soft_reset():
    cfg = Config()
    cfg.write(reg.GAIN_INIT, 200)
    model = RefModel(cfg, reduced=True)
    gains(model, cfg, 4)
    model.reset()
    cfg.write(reg.GAIN_INIT, 96)
    model.follow_copy()
    assert gains(model, cfg, 3) == [[96] * PAIRS] * 3


def test_gain_at_window_0_skips_a_write_after_the_copy_stopped_following():
    cfg = Config()
    cfg.write(reg.GAIN_INIT, 200)
    model = RefModel(cfg, reduced=True)
    gains(model, cfg, 4)
    model.reset()
    cfg.write(reg.GAIN_INIT, 64)
    model.follow_copy()
    cfg.write(reg.GAIN_INIT, 96)
    assert gains(model, cfg, 3) == [[64] * PAIRS] + [[96] * PAIRS] * 2
