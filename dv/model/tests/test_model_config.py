import pytest

from lormodel import Config
from lormodel import config as reg

RESETS = {
    0x0000: 0x4C4F4543, 0x0004: 0, 0x0008: 0x20, 0x000C: 0, 0x0010: 0,
    0x0014: 8192, 0x0018: 120000, 0x001C: 80000, 0x0020: 60000, 0x0024: 60000,
    0x0028: 256, 0x0030: 0x02000D0A, 0x0034: 0x0200110E, 0x0038: 0x04000F0C,
    0x003C: 0x03000A07, 0x0040: 0x05000200, 0x0044: 0x00030303, 0x0048: 0x0E0C0610,
    0x004C: 128, 0x0050: 0x01800300, 0x0054: 0x10, 0x0058: 10, 0x0060: 0,
    0x0064: 0xE4, 0x0080: 0, 0x0084: 0, 0x0088: 0, 0x008C: 0, 0x0090: 0,
    0x0094: 0, 0x0098: 0, 0x009C: 0, 0x00A0: 0x20202020, 0x00A4: 0,
    0x00A8: 128, 0x00AC: 128, 0x00B0: 128, 0x00B4: 128,
}


@pytest.mark.parametrize("addr,value", sorted(RESETS.items()))
def test_reset_values(addr, value):
    # STATUS reads DP_READY once the datapath is out of reset
    assert Config().read(addr) == value


def test_decoded_reset_fields():
    s = Config().settings()
    head, tail, nxt, ffe, dfe = s.groups
    assert (head.mu_acquire, head.mu_track, head.leak, head.start, head.freeze) == (10, 13, 0, 2, False)
    assert (tail.mu_acquire, tail.mu_track, tail.start) == (14, 17, 2)
    assert (nxt.mu_acquire, nxt.mu_track, nxt.start) == (12, 15, 4)
    assert (ffe.mu_acquire, ffe.mu_track, ffe.start) == (7, 10, 3)
    assert (dfe.mu_acquire, dfe.mu_track, dfe.start) == (0, 2, 5)
    assert (s.start_gain, s.start_blw, s.start_ted) == (3, 3, 3)
    assert (s.gain_shift, s.blw_shift, s.ted_kp, s.ted_ki) == (16, 6, 12, 14)
    assert (s.agc_high, s.agc_low) == (768, 384)
    assert (s.clip_hold, s.impulse_threshold, s.mse_shift) == (16, 0, 10)
    assert s.pair_map == (0, 1, 2, 3)
    assert s.polarity == (0, 0, 0, 0)
    assert s.skew == (0, 0, 0, 0)


def test_unmapped_and_coefficient_window_error():
    cfg = Config()
    for addr in (0x002C, 0x005C, 0x0068, 0x007C, 0x00B8, 0x0100, 0x7FFC, 0x8000, 0xFFFC):
        assert cfg.slverr(addr)
        assert cfg.write(addr, 0xFFFFFFFF) is False
        assert cfg.read(addr) == 0
    assert cfg.read(0x0014) == 8192


def test_strobe_and_reserved_bits():
    cfg = Config()
    assert cfg.write(0x0030, 0xFFFFFFFF, strobe=0b0101)
    assert cfg.read(0x0030) == 0x021F0D1F
    cfg.write(0x0030, 0xFFFFFFFF)
    assert cfg.read(0x0030) == 0x8F1F1F1F
    assert cfg.settings().groups[0].freeze
    cfg.write(0x0004, 0xFFFFFFFF)
    assert cfg.read(0x0004) == 0x37


def test_read_only_writes_ignored():
    cfg = Config()
    assert cfg.write(0x0000, 0)
    assert cfg.write(0x00A0, 0)
    assert cfg.read(0x0000) == 0x4C4F4543
    assert cfg.read(0x00A0) == 0x20202020


def test_irq_w1c_and_level():
    cfg = Config()
    cfg.raise_irq(reg.IRQ_EXPORT_READY | reg.IRQ_CLIP)
    assert cfg.read(0x000C) == 5
    assert cfg.irq == 0
    cfg.write(0x0010, 4)
    assert cfg.irq == 1
    cfg.write(0x000C, 4)
    assert cfg.read(0x000C) == 1
    assert cfg.irq == 0
    cfg.write(0x000C, 1, strobe=0b0010)
    assert cfg.read(0x000C) == 1


def test_skew_clamps_at_twelve():
    cfg = Config()
    cfg.write(0x0060, 0xFDC5)
    assert cfg.settings().skew == (5, 12, 12, 12)


def test_pair_map_decode():
    cfg = Config()
    cfg.write(0x0064, 0x0A1B)
    s = cfg.settings()
    assert s.pair_map == (3, 2, 1, 0)
    assert s.polarity == (0, 1, 0, 1)


def test_settings_follow_writes():
    cfg = Config()
    first = cfg.settings()
    cfg.write(0x0054, 0x00200008)
    second = cfg.settings()
    assert first.impulse_threshold == 0 and second.impulse_threshold == 32
    assert second.clip_hold == 8
