"""Register map of lor_csr as software sees it."""

from dataclasses import dataclass

BLOCK_ID = 0x4C4F4543
COEF_BASE = 0x8000
IRQ_BITS = 0x3FF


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
    Register("IRQ_STATUS", 0x000C, "W1C", 0, IRQ_BITS),
    Register("IRQ_ENABLE", 0x0010, "RW", 0, IRQ_BITS),
    Register("DURATION_AGC", 0x0014, "RW", 8192, 0x000F_FFFF),
    Register("DURATION_ECHO", 0x0018, "RW", 60000, 0x000F_FFFF),
    Register("DURATION_FFE", 0x001C, "RW", 100000, 0x000F_FFFF),
    Register("DURATION_NEXT", 0x0020, "RW", 60000, 0x000F_FFFF),
    Register("DURATION_DFE", 0x0024, "RW", 100000, 0x000F_FFFF),
    Register("DURATION_REFRESH", 0x0028, "RW", 256, 0x000F_FFFF),
    _group("GROUP_EC_HEAD", 0x0030, 0x0200_0907),
    _group("GROUP_EC_TAIL", 0x0034, 0x0200_0B09),
    _group("GROUP_NEXT", 0x0038, 0x0400_0B09),
    _group("GROUP_FFE", 0x003C, 0x0300_0C09),
    _group("GROUP_DFE", 0x0040, 0x0300_0100),
    Register("LOOP_START", 0x0044, "RW", 0x0003_0303, 0x000F_0F0F),
    Register("LOOP_GAIN", 0x0048, "RW", 0x0A03_060A, 0x1F1F_1F1F),
    Register("GAIN_INIT", 0x004C, "RW", 128, 0x0000_FFFF),
    Register("AGC", 0x0050, "RW", 0x0100_0200, 0x07FF_07FF),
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
] + [
    Register("TED_CTRL", 0x00C0, "RW", 0x0002_4008, 0x0007_FFFF),
    Register("TED_ACQUIRE", 0x00C4, "RW", 4096, 0x0000_FFFF),
] + [
    Register(f"MSE_THRESH_{phase}", 0x00C8 + 4 * number, "RW", reset, 0xFFFF_FFFF)
    for number, (phase, reset) in enumerate((("ECHO", 0), ("FFE", 50), ("NEXT", 8),
                                             ("DFE", 8), ("DATA", 1024)))
] + [
    Register("ALARM_CTRL", 0x00DC, "RW", 0, 0x800F_FFFF),
    Register("ALARM_THRESH", 0x00E0, "RW", 0, 0xFFFF_FFFF),
    # START is a pulse and reads 0
    Register("DIAG_CTRL", 0x00E4, "RW", 0, 0xFFFF_FF30),
    Register("RESTARTS", 0x00E8, "RO", 0),
    Register("TED_HOLD", 0x00EC, "RW", 0x2000_000F, 0xFFFF_001F),
] + [
    Register(f"SNR_{p}", 0x00F0 + 4 * p, "RO", 0xFFFF) for p in range(4)
] + [
    Register("DIAG_TAP", 0x0100, "RO", 0),
    Register("DIAG_AMPLITUDE", 0x0104, "RO", 0),
    Register("DIAG_DISTANCE", 0x0108, "RO", 0),
    Register("ALIGN", 0x010C, "RO", 0),
    Register("ALIGN_CTRL", 0x0110, "RW", 0x1014_A681, 0xFF1F_FFF1),
    Register("TED_GEAR", 0x0114, "RW", 0x2000_0602, 0xFFFF_1F1F),
    Register("TED_FREQ", 0x0118, "RW", 0x0000_2000, 0x0000_FFFF),
]

BY_NAME = {reg.name: reg for reg in REGISTERS}
BY_ADDR = {reg.addr: reg for reg in REGISTERS}

# Status registers follow the datapath and are predicted by the model
STATUS_NAMES = {"STATUS", "PGA", "PHASE", "RESTARTS", "DIAG_TAP", "DIAG_AMPLITUDE",
                "DIAG_DISTANCE", "ALIGN"} | {
    f"{kind}_{p}" for kind in ("MSE", "COUNT", "GAIN", "SNR") for p in range(4)}

# CTRL fields
CTRL_START = 1 << 0
CTRL_SOFT_RESET = 1 << 1
CTRL_ROLE_MASTER = 1 << 2
STATUS_DP_READY = 1 << 5
STATUS_DIAG_BUSY = 1 << 8
STATUS_LINE_BLOCK = 1 << 9
STATUS_FREQ_LOCKED = 1 << 10
STATUS_ALIGN_DONE = 1 << 11
STATUS_MSE_ALARM = 0xF << 12
DIAG_START = 1 << 0

# IRQ_STATUS bits
IRQ_EXPORT_READY = 1 << 0
IRQ_DATA_MODE = 1 << 1
IRQ_CLIP = 1 << 2
IRQ_STATE = 1 << 3
IRQ_MSE_ALARM = 1 << 4
IRQ_RETRAIN = 1 << 5
IRQ_RESTART = 1 << 6
IRQ_IMPULSE = 1 << 7
IRQ_DIAG_DONE = 1 << 8
IRQ_LINE_BLOCK = 1 << 9

# Coefficient window blocks: name, base, stride per block, blocks, taps (full, reduced)
COEF_BLOCKS = (
    ("echo", 0x8000, 0x400, 4, (224, 32)),
    ("next", 0x9000, 0x100, 12, (48, 12)),
    ("ffe", 0xA000, 0x40, 4, (16, 16)),
    ("dfe", 0xA100, 0x80, 4, (24, 24)),
)


def align_of(value):
    """Signed alignment of every physical pair from an ALIGN read."""
    fields = [value >> (2 * pair) & 3 for pair in range(4)]
    return [field - 4 if field & 2 else field for field in fields]


def addr_of(name):
    return BY_NAME[name].addr


def is_mapped(addr):
    return (addr & 0xFFFC) in BY_ADDR


def strobe_mask(strobe):
    return sum(0xFF << (8 * byte) for byte in range(4) if strobe >> byte & 1)


def coef_address(block, number, tap):
    """Byte address of tap `tap` of one block, DFE taps numbered from 1."""
    for name, base, stride, _, _ in COEF_BLOCKS:
        if name == block:
            return base + stride * number + 4 * (tap - 1 if block == "dfe" else tap)
    raise KeyError(block)


def coef_taps(reduced):
    """Every (block, number, tap, address) of the window."""
    taps = []
    for name, base, stride, blocks, sizes in COEF_BLOCKS:
        count = sizes[1] if reduced else sizes[0]
        first = 1 if name == "dfe" else 0
        for number in range(blocks):
            for tap in range(first, first + count):
                taps.append((name, number, tap, coef_address(name, number, tap)))
    return taps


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
        self.values[BY_NAME["IRQ_STATUS"].addr] |= bits & IRQ_BITS

    def read(self, addr):
        return self.values[addr & 0xFFFC]

    def irq(self):
        return int(self.values[0x000C] & self.values[0x0010] != 0)
