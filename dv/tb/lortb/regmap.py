"""Register map of lor_csr as software sees it."""

from dataclasses import dataclass

BLOCK_ID = 0x4C4F4543
COEF_BASE = 0x8000


@dataclass(frozen=True)
class Register:
    name: str
    addr: int
    access: str
    reset: int
    mask: int = 0


def _group(name, addr, reset):
    return Register(name, addr, "RW", reset, 0x8F1F_1F1F)


REGISTERS = [
    Register("ID", 0x0000, "RO", BLOCK_ID),
    Register("CTRL", 0x0004, "RW", 0, 0x0000_0037),
    Register("STATUS", 0x0008, "RO", 0),
    Register("IRQ_STATUS", 0x000C, "W1C", 0, 0x0000_0007),
    Register("IRQ_ENABLE", 0x0010, "RW", 0, 0x0000_0007),
    Register("DURATION_AGC", 0x0014, "RW", 8192, 0x000F_FFFF),
    Register("DURATION_ECHO", 0x0018, "RW", 120000, 0x000F_FFFF),
    Register("DURATION_FFE", 0x001C, "RW", 80000, 0x000F_FFFF),
    Register("DURATION_NEXT", 0x0020, "RW", 60000, 0x000F_FFFF),
    Register("DURATION_DFE", 0x0024, "RW", 60000, 0x000F_FFFF),
    Register("DURATION_REFRESH", 0x0028, "RW", 256, 0x000F_FFFF),
    _group("GROUP_EC_HEAD", 0x0030, 0x0200_0D0A),
    _group("GROUP_EC_TAIL", 0x0034, 0x0200_110E),
    _group("GROUP_NEXT", 0x0038, 0x0400_0F0C),
    _group("GROUP_FFE", 0x003C, 0x0300_0A07),
    _group("GROUP_DFE", 0x0040, 0x0500_0200),
    Register("LOOP_START", 0x0044, "RW", 0x0003_0303, 0x000F_0F0F),
    Register("LOOP_GAIN", 0x0048, "RW", 0x0E0C_0610, 0x1F1F_1F1F),
    Register("GAIN_INIT", 0x004C, "RW", 128, 0x0000_FFFF),
    Register("AGC", 0x0050, "RW", 0x0180_0300, 0x07FF_07FF),
    Register("IMPULSE", 0x0054, "RW", 0x0000_0010, 0x3FFF_00FF),
    Register("MSE_CTRL", 0x0058, "RW", 10, 0x0000_000F),
    Register("SKEW", 0x0060, "RW", 0, 0x0000_FFFF),
    Register("PAIR_MAP", 0x0064, "RW", 0x0000_00E4, 0x0000_0FFF),
] + [
    Register(f"MSE_{p}", 0x0080 + 4 * p, "RO", 0) for p in range(4)
] + [
    Register(f"COUNT_{p}", 0x0090 + 4 * p, "RO", 0) for p in range(4)
] + [
    Register("PGA", 0x00A0, "RO", 0x2020_2020),
    Register("PHASE", 0x00A4, "RO", 0),
] + [
    Register(f"GAIN_{p}", 0x00A8 + 4 * p, "RO", 128) for p in range(4)
]

BY_NAME = {reg.name: reg for reg in REGISTERS}
BY_ADDR = {reg.addr: reg for reg in REGISTERS}

# Status registers follow the datapath and are predicted by the model
STATUS_NAMES = {"STATUS", "PGA", "PHASE"} | {
    f"{kind}_{p}" for kind in ("MSE", "COUNT", "GAIN") for p in range(4)}

# CTRL fields
CTRL_START = 1 << 0
CTRL_SOFT_RESET = 1 << 1
CTRL_ROLE_MASTER = 1 << 2
STATUS_DP_READY = 1 << 5


def addr_of(name):
    return BY_NAME[name].addr


def is_mapped(addr):
    return (addr & 0xFFFC) in BY_ADDR


def strobe_mask(strobe):
    return sum(0xFF << (8 * byte) for byte in range(4) if strobe >> byte & 1)


def unmapped_addresses():
    """Every word address of the plain register space without a register."""
    return [addr for addr in range(0, COEF_BASE, 4) if addr not in BY_ADDR]


class RegisterMirror:
    """What a read of each plain register must return, as lor_csr updates it.

    RW and W1C registers change at the edge that completes the write. Status
    registers come from the model and are not kept here.
    """

    def __init__(self):
        self.values = {reg.addr: reg.reset for reg in REGISTERS if reg.access != "RO"}
        self.values[BY_NAME["ID"].addr] = BLOCK_ID

    def write(self, addr, data, strobe=0xF):
        reg = BY_ADDR.get(addr & 0xFFFC)
        if reg is None or reg.access == "RO":
            return
        mask = reg.mask & strobe_mask(strobe)
        if reg.access == "W1C":
            self.values[reg.addr] &= ~(data & mask)
        else:
            self.values[reg.addr] = (self.values[reg.addr] & ~mask) | (data & mask)

    def raise_irq(self, bits):
        self.values[BY_NAME["IRQ_STATUS"].addr] |= bits & 0x7

    def read(self, addr):
        return self.values[addr & 0xFFFC]

    def irq(self):
        return int(self.values[0x000C] & self.values[0x0010] != 0)
