import numpy as np
import pytest

from model_drive import Run, short_config
from lormodel import Config, RefModel

ZERO = [0] * 4

# Address, implemented bits
NEW_FIELDS = {
    0x00C0: 0x0007FFFF, 0x00C4: 0x0000FFFF, 0x00C8: 0xFFFFFFFF, 0x00CC: 0xFFFFFFFF,
    0x00D0: 0xFFFFFFFF, 0x00D4: 0xFFFFFFFF, 0x00D8: 0xFFFFFFFF, 0x00DC: 0x800FFFFF,
    0x00E0: 0xFFFFFFFF, 0x00E4: 0xFFFFFF30,
}


@pytest.mark.parametrize("addr,bits", sorted(NEW_FIELDS.items()))
def test_new_fields_keep_implemented_bits(addr, bits):
    cfg = Config()
    assert cfg.write(addr, 0xFFFFFFFF)
    assert cfg.read(addr) == bits
    assert cfg.write(addr, 0x12345678, strobe=0b0010)
    assert cfg.read(addr) == (bits & ~0x0000FF00) | (0x5600 & bits)


# Slave-role acquisition: KP_ACQ 2, KI_ACQ 6, STEP 8192 and START 8192 at reset
@pytest.mark.parametrize("addr,reset,bits", [(0x0114, 0x2000_0602, 0xFFFF_1F1F),
                                             (0x0118, 0x0000_2000, 0x0000_FFFF)])
def test_gear_and_acquisition_start_registers(addr, reset, bits):
    cfg = Config()
    assert cfg.read(addr) == reset
    assert cfg.write(addr, 0xFFFFFFFF)
    assert cfg.read(addr) == bits
    assert cfg.write(addr, 0)
    assert cfg.read(addr) == 0
    cfg.write(addr, 0x0000_0007)
    s = cfg.settings()
    if addr == 0x0118:
        assert s.ted_freq_start == 7
    else:
        assert (s.ted_kp_acq, s.ted_ki_acq, s.ted_gear_step) == (7, 0, 0)


def test_new_fields_decode():
    cfg = Config()
    cfg.write(0xC0, 0x0005_2A81)
    cfg.write(0xC4, 0x1234)
    for number in range(5):
        cfg.write(0xC8 + 4 * number, 1000 + number)
    cfg.write(0xDC, 0x8003_0040)
    cfg.write(0xE0, 0xDEADBEEF)
    cfg.write(0xE4, 0x0131_1421)
    s = cfg.settings()
    assert (s.ted_target, s.ted_slew, s.ted_deadband, s.ted_acquire) == (0x81, 0x2A, 5, 0x1234)
    assert s.mse_threshold == (1000, 1001, 1002, 1003, 1004)
    assert (s.alarm_enable, s.retrain_state, s.alarm_holdoff) == (True, 3, 0x40)
    assert s.alarm_threshold == 0xDEADBEEF
    assert (s.diag_pair, s.diag_first_tap, s.diag_tap_length) == (2, 0x14, 0x0131)


def test_diag_start_is_a_pulse_that_reads_zero():
    cfg = Config()
    cfg.write(0xE4, 0x0001_0501)
    assert cfg.read(0xE4) == 0x0001_0500
    assert cfg.take_diag_start() and not cfg.take_diag_start()
    # START in a byte that is not strobed does nothing
    cfg.write(0xE4, 0x1, strobe=0b0010)
    assert not cfg.take_diag_start()


def test_read_only_status_registers_ignore_writes():
    cfg = Config()
    for addr in (0xE8, 0xF0, 0xFC, 0x100, 0x104, 0x108):
        before = cfg.read(addr)
        assert cfg.write(addr, 0x5A5A5A5A)
        assert cfg.read(addr) == before


def test_irq_enable_and_w1c_cover_ten_bits():
    cfg = Config()
    cfg.write(0x10, 0xFFFFFFFF)
    assert cfg.read(0x10) == 0x3FF
    cfg.raise_irq(0xFFFF)
    assert cfg.read(0x0C) == 0x3FF and cfg.irq == 1
    cfg.write(0x0C, 0x0FF)
    assert cfg.read(0x0C) == 0x300 and cfg.irq == 1
    cfg.write(0x10, 0x0FF)
    assert cfg.irq == 0
    cfg.write(0x0C, 0x300, strobe=0b0001)
    assert cfg.read(0x0C) == 0x300
    cfg.write(0x0C, 0x300, strobe=0b0010)
    assert cfg.read(0x0C) == 0


class IrqRun(Run):
    """Clears IRQ_STATUS after every window, so each bit shows the events of one window."""

    def __init__(self, cfg):
        super().__init__(cfg)
        self.irq_status = []

    def step(self, adc, tx, lpi=0, data_start=0):
        out = super().step(adc, tx, lpi, data_start)
        self.irq_status.append(self.cfg.read(0x0C))
        self.cfg.write(0x0C, 0x1FF)
        return out


def test_event_windows():
    cfg = short_config(echo=2)
    model_run = IrqRun(cfg)
    count = 30
    adc = [ZERO] * count
    adc[4] = [0, 1023, 0, 0]
    adc[20] = [-1024, 0, 0, 0]
    data_start = [int(T == 12) for T in range(count)]
    model_run.run(adc, [ZERO] * count, data_start=data_start)
    events = model_run.irq_status
    states = model_run.loops["state"]
    changes = [T for T in range(1, count) if states[T] != states[T - 1]]
    assert changes == [1, 2, 4, 5, 6, 7, 13]
    assert [T for T in range(count) if events[T] & 8] == changes
    assert [T for T in range(count) if events[T] & 1] == [7]
    assert [T for T in range(count) if events[T] & 2] == [13]
    assert [T for T in range(count) if events[T] & 4] == [5, 21]


def test_impulse_event_follows_the_counting_rule():
    # Threshold 256: training errors of -512 on zero input are impulses from
    # index 0 on (window 9), counted in window 9 and signalled in window 10
    cfg = short_config(ffe=100, **{"0x54": 0x0100_0000})
    run = IrqRun(cfg)
    count = 20
    run.run([ZERO] * count, [ZERO] * count)
    events = run.irq_status
    assert [T for T in range(count) if events[T] & 128] == list(range(10, 20))
    assert cfg.read(0x90) >> 16 == 10
    # A threshold of 0 disables the test
    quiet = IrqRun(short_config(ffe=100))
    quiet.run([ZERO] * count, [ZERO] * count)
    assert not any(value & 128 for value in quiet.irq_status)


def test_snr_status_follows_the_mse_one_window_later():
    cfg = short_config(ffe=100, **{"0x58": 0})
    model = RefModel(cfg)
    mse, snr = [], []
    for _ in range(14):
        model.step(ZERO, ZERO)
        mse.append(cfg.read(0x80))
        snr.append(cfg.read(0xF0))
    # MSE_SHIFT 0: the MSE is the last squared error, 512^2 from window 10 on.
    # 2^18 has m = 18, i = 0: 14187 - round(2560 * 18 * log10 2) = 14187 - 13871
    assert mse[9] == 0 and mse[10] == 1 << 18
    assert snr[10] == 0xFFFF and snr[11] == 14187 - 13871
    assert np.all(np.array(snr[11:]) == 316)
