import numpy as np

from model_drive import Run, random_words, short_config
from lormodel.slots import FFE_MAIN, FFE_PRECURSOR, PHASES, Sizes, echo_entry, ffe_entry

ZERO = [0] * 4
CTRL = 0x04
CTRL_START = 1
GAIN_INIT = 0x4C
FFE_BASE = 0xA000
ECHO_BASE = 0x8000
# Stated 0x110 (272) in a register with 8 guard bits
WORD = 0x0001_1000
STATED = WORD >> 8
MAIN = 4096
# The FFE output of index n is made from the taps held in window n + 6
FILTER_AGE = 6


def precursor_addr(pair):
    return FFE_BASE + 0x40 * pair + 4 * FFE_PRECURSOR


def rnd(value, shift):
    return (value + (1 << (shift - 1))) >> shift


def sat(value, width):
    return max(-(1 << (width - 1)), min((1 << (width - 1)) - 1, value))


def idle_xf(adc, gain):
    """FFE input in idle, where no canceller, BLW or gain loop has moved."""
    return sat(rnd(rnd(adc << 15, 11) * (gain << 4), 13), 13)


def idle_soft(xf, n, precursor):
    """FFE output of index n with only the main tap and tap 3 set."""
    early = xf[n - FFE_MAIN + 1] if n >= FFE_MAIN - 1 else 0
    late = xf[n - FFE_MAIN] if n >= FFE_MAIN else 0
    return sat(rnd(MAIN * late + precursor * early, 12), 14)


class HeldRun(Run):
    """Run whose CTRL writes take effect in given windows, with the registers
    held in every window recorded after that window's writes."""

    def __init__(self, cfg, ctrl):
        super().__init__(cfg)
        self.ctrl = ctrl
        self.held = []

    def step(self, adc, tx, lpi=0, data_start=0):
        T = self.model.window
        if T in self.ctrl:
            self.cfg.write(CTRL, self.ctrl[T])
        self.held.append(self.model.coefficients())
        return super().step(adc, tx, lpi, data_start)

    def precursor(self, pair=0):
        return [int(c["ffe"][pair, FFE_PRECURSOR]) for c in self.held]


def idle_run(count, schedule, seed=3):
    """Idle model that starts with REF_PAIR 1, takes WORD into tap 3 of pair 0
    and then the REF_PAIR of `schedule` (window to value) from those windows on."""
    cfg = short_config(start=False)
    cfg.write(CTRL, 1 << 4)
    run = HeldRun(cfg, {T: pair << 4 for T, pair in schedule.items()})
    adc, _ = random_words(np.random.default_rng(seed), count, adc_range=1000)
    access = run.model.coef_request(precursor_addr(0), True, WORD, window=2, slot=0)
    assert not access.err
    for T in range(count):
        run.step(adc[T], ZERO)
    xf = [idle_xf(word[0], cfg.settings().gain_init) for word in adc]
    return run, xf, access.slot_window + 2


def reference_pair_held(schedule, window):
    value = 1
    for start in sorted(schedule):
        if start <= window:
            value = schedule[start]
    return value


def check_pair_zero_output(run, xf, schedule, visible, count):
    soft = run.stream("s", 8)[:, 0]
    differing = 0
    for n in range(len(soft)):
        held = n + FILTER_AGE
        stored = visible <= held and all(reference_pair_held(schedule, w) != 0
                                         for w in range(visible, held + 1))
        precursor = STATED if stored else 0
        assert soft[n] == idle_soft(xf, n, precursor), (n, precursor)
        differing += idle_soft(xf, n, STATED) != idle_soft(xf, n, 0)
    assert differing > count // 2


def test_new_reference_pair_holds_tap_three_at_zero_from_its_first_window():
    count, change = 70, 30
    schedule = {change: 0}
    run, xf, visible = idle_run(count, schedule)
    taps = run.precursor()
    assert taps[visible - 1] == 0 and taps[visible] == WORD
    assert taps[change - 1] == WORD
    assert taps[change:] == [0] * (count - change)
    check_pair_zero_output(run, xf, schedule, visible, count)


def test_stored_value_is_gone_when_the_pair_stops_being_the_reference():
    count, pinned, released = 90, 30, 50
    schedule = {pinned: 0, released: 1}
    run, xf, visible = idle_run(count, schedule)
    read = run.model.coef_request(precursor_addr(0), False, window=count, slot=0)
    for _ in range(8):
        run.model.step(ZERO, ZERO)
    taps = run.precursor()
    assert taps[pinned - 1] == WORD
    assert taps[pinned:] == [0] * (count - pinned)
    assert read.rdata == 0
    check_pair_zero_output(run, xf, schedule, visible, count)


def test_one_window_as_the_reference_pair_clears_the_register():
    count, pinned = 60, 30
    schedule = {pinned: 0, pinned + 1: 1}
    run, xf, visible = idle_run(count, schedule)
    taps = run.precursor()
    assert taps[pinned - 1] == WORD
    assert taps[pinned:] == [0] * (count - pinned)
    check_pair_zero_output(run, xf, schedule, visible, count)


def test_pending_write_back_does_not_bring_the_value_back():
    # An echo write in the precursor's round phase queues every tap of that
    # phase, with tap 3 of pair 0 still at WORD, to land after the pin
    size = Sizes.build(False)
    phase = ffe_entry(size, 0, FFE_PRECURSOR).phase
    tap = next(j for j in range(size.ec_taps) if echo_entry(size, 1, j).phase == phase)
    cfg = short_config(start=False)
    cfg.write(CTRL, 1 << 4)
    run = HeldRun(cfg, {})
    write = run.model.coef_request(precursor_addr(0), True, WORD, window=2, slot=0)
    echo = run.model.coef_request(ECHO_BASE + 0x400 + 4 * tap, True, 0x1234, window=20, slot=0)
    change = echo.slot_window + 1
    run.ctrl[change] = 0
    assert echo.slot_window % PHASES == phase and change > write.slot_window + 2
    for T in range(change + 10):
        run.step(ZERO, ZERO)
    taps = run.precursor()
    assert taps[change - 1] == WORD
    assert taps[change:] == [0] * (len(taps) - change)
    assert run.held[-1]["ec_head"][1, tap] == 0x1234


def test_released_pair_adapts_tap_three_from_zero():
    # The same run without the write is the reference trajectory
    count, pinned, released, start = 600, 20, 30, 40
    adc, tx = random_words(np.random.default_rng(8), count, adc_range=500, tx_range=300)
    ctrl = {pinned: 0, released: 1 << 4, start: CTRL_START | 1 << 4}
    runs = []
    for written in (True, False):
        cfg = short_config(ffe=100000, start=False, **{hex(GAIN_INIT): 256})
        cfg.write(CTRL, 1 << 4)
        run = HeldRun(cfg, ctrl)
        if written:
            assert not run.model.coef_request(precursor_addr(0), True, WORD, window=2).err
        for T in range(count):
            run.step(adc[T], tx[T])
        runs.append(run)
    written, plain = runs
    assert written.held[pinned - 1]["ffe"][0, FFE_PRECURSOR] == WORD
    assert written.out[-1].seq_state == 3
    for T in range(pinned, count):
        for group, values in written.held[T].items():
            assert np.array_equal(values, plain.held[T][group]), (T, group)
    tap = written.precursor()
    assert tap[released:start] == [0] * (start - released)
    assert tap[-1] != 0 and len(set(tap[start:])) > 10
    for T in range(pinned + 12, count):
        assert written.out[T].rx_soft == plain.out[T].rx_soft, T
