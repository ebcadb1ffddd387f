import re
from pathlib import Path

import pytest

from lormodel import Config
from lormodel import config as reg

INTERFACE = Path(__file__).resolve().parents[3] / "doc" / "interface.rst"


def documented_resets():
    """Reset value of every plain register, from the register map of interface.rst."""
    text = INTERFACE.read_text()
    table = text[text.index("Register map\n"):text.index("\nInterrupts\n")]
    rows = re.findall(r"^   \* - (0x[0-9A-Fa-f]{4})( \+ 4p)?\n     - (\w+)\n     - (\w+)\n     - (\S+)\n",
                      table, re.M)
    resets = {}
    for addr, per_pair, name, _, reset in rows:
        for pair in range(4 if per_pair else 1):
            resets[int(addr, 16) + 4 * pair] = (name, int(reset, 0))
    return resets


RESETS = documented_resets()


def test_register_map_is_complete():
    assert len(RESETS) == 61
    for addr in range(0, 0x8000, 4):
        assert Config.is_mapped(addr) == (addr in RESETS), hex(addr)


@pytest.mark.parametrize("addr", sorted(RESETS), ids=lambda addr: RESETS[addr][0] + hex(addr))
def test_reset_values(addr):
    name, value = RESETS[addr]
    # STATUS reads DP_READY once the datapath is out of reset
    if name == "STATUS":
        value |= 1 << 5
    assert Config().read(addr) == value, name


def test_group_and_loop_fields_decode():
    cfg = Config()
    for addr, value in ((0x30, 0x02000D0A), (0x34, 0x0213110E), (0x38, 0x04000F0C),
                        (0x3C, 0x03000A07), (0x40, 0x85000200), (0x44, 0x00030501),
                        (0x48, 0x0E0C0610), (0x50, 0x01800300), (0x54, 0x00200010), (0x58, 10)):
        cfg.write(addr, value)
    s = cfg.settings()
    head, tail, nxt, ffe, dfe = s.groups
    assert (head.mu_acquire, head.mu_track, head.leak, head.start, head.freeze) == (10, 13, 0, 2, False)
    assert (tail.mu_acquire, tail.mu_track, tail.leak, tail.start) == (14, 17, 19, 2)
    assert (nxt.mu_acquire, nxt.mu_track, nxt.start) == (12, 15, 4)
    assert (ffe.mu_acquire, ffe.mu_track, ffe.start) == (7, 10, 3)
    assert (dfe.mu_acquire, dfe.mu_track, dfe.start, dfe.freeze) == (0, 2, 5, True)
    assert (s.start_gain, s.start_blw, s.start_ted) == (1, 5, 3)
    assert (s.gain_shift, s.blw_shift, s.ted_kp, s.ted_ki) == (16, 6, 12, 14)
    assert (s.agc_high, s.agc_low) == (768, 384)
    assert (s.clip_hold, s.impulse_threshold, s.mse_shift) == (16, 32, 10)
    assert s.pair_map == (0, 1, 2, 3)
    assert s.polarity == (0, 0, 0, 0)
    assert s.skew == (0, 0, 0, 0)


def test_unmapped_error():
    cfg = Config()
    for addr in (0x002C, 0x005C, 0x0068, 0x007C, 0x00B8, 0x00BC, 0x011C, 0x7FFC):
        assert cfg.slverr(addr)
        assert cfg.write(addr, 0xFFFFFFFF) is False
        assert cfg.read(addr) == 0
    assert cfg.read(0x0014) == 8192


def test_coefficient_window_is_not_a_plain_register():
    cfg = Config()
    for addr in (0x8000, 0xA000, 0xFFFC):
        with pytest.raises(ValueError):
            cfg.write(addr, 0)
        with pytest.raises(ValueError):
            cfg.read(addr)


def test_strobe_and_reserved_bits():
    cfg = Config()
    cfg.write(0x0030, 0x02000D0A)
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
