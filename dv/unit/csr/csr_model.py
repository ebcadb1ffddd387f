"""Cycle model of lor_csr, written from the register map in doc/interface.rst."""

NUM_PAIRS = 4
SEQ_EXPORT = 6
SEQ_DATA = 7

# Read-write registers: address, implemented bits, reset value
RW_REGS = {
    0x0004: (0x0000_0037, 0),                 # CTRL
    0x0010: (0x0000_0007, 0),                 # IRQ_ENABLE
    0x0014: (0x000F_FFFF, 8192),              # DURATION_AGC
    0x0018: (0x000F_FFFF, 120000),            # DURATION_ECHO
    0x001C: (0x000F_FFFF, 80000),             # DURATION_FFE
    0x0020: (0x000F_FFFF, 60000),             # DURATION_NEXT
    0x0024: (0x000F_FFFF, 60000),             # DURATION_DFE
    0x0028: (0x000F_FFFF, 256),               # DURATION_REFRESH
    0x0030: (0x8F1F_1F1F, 0x0200_0D0A),       # GROUP_EC_HEAD
    0x0034: (0x8F1F_1F1F, 0x0200_110E),       # GROUP_EC_TAIL
    0x0038: (0x8F1F_1F1F, 0x0400_0F0C),       # GROUP_NEXT
    0x003C: (0x8F1F_1F1F, 0x0300_0A07),       # GROUP_FFE
    0x0040: (0x8F1F_1F1F, 0x0500_0200),       # GROUP_DFE
    0x0044: (0x000F_0F0F, 0x0003_0303),       # LOOP_START
    0x0048: (0x1F1F_1F1F, 0x0E0C_0610),       # LOOP_GAIN
    0x004C: (0x0000_FFFF, 128),               # GAIN_INIT
    0x0050: (0x07FF_07FF, 0x0180_0300),       # AGC
    0x0054: (0x3FFF_00FF, 0x0000_0010),       # IMPULSE
    0x0058: (0x0000_000F, 10),                # MSE_CTRL
    0x0060: (0x0000_FFFF, 0),                 # SKEW
    0x0064: (0x0000_0FFF, 0x0000_00E4),       # PAIR_MAP
}

ID_VALUE = 0x4C4F4543
RO_ADDRS = ([0x0000, 0x0008, 0x000C, 0x00A0, 0x00A4]
            + [0x0080 + 4 * p for p in range(NUM_PAIRS)]
            + [0x0090 + 4 * p for p in range(NUM_PAIRS)]
            + [0x00A8 + 4 * p for p in range(NUM_PAIRS)])
MAPPED = set(RW_REGS) | set(RO_ADDRS)

GROUP_ADDRS = [0x0030, 0x0034, 0x0038, 0x003C, 0x0040]


def field(value, lsb, width):
    return (value >> lsb) & ((1 << width) - 1)


def pack(fields):
    """Pack (width, value) pairs, first pair in the most significant bits."""
    word = 0
    for width, value in fields:
        assert 0 <= value < (1 << width), (width, value)
        word = (word << width) | value
    return word


def cfg_word(regs):
    """The csr_cfg_t the datapath should see for a register image."""
    ctrl = regs[0x0004]
    skew = regs[0x0060]
    pair_map = regs[0x0064]
    loop_gain = regs[0x0048]
    agc = regs[0x0050]
    impulse = regs[0x0054]
    loop_start = regs[0x0044]
    fields = [(1, field(ctrl, 0, 1)), (1, field(ctrl, 2, 1)), (2, field(ctrl, 4, 2))]
    fields += [(4, field(skew, 4 * p, 4)) for p in reversed(range(NUM_PAIRS))]
    fields += [(2, field(pair_map, 2 * i, 2)) for i in reversed(range(NUM_PAIRS))]
    fields += [(4, field(pair_map, 8, 4))]
    fields += [(16, field(regs[0x004C], 0, 16))]
    fields += [(5, field(loop_gain, lsb, 5)) for lsb in (0, 8, 16, 24)]
    fields += [(11, field(agc, 0, 11)), (11, field(agc, 16, 11))]
    fields += [(8, field(impulse, 0, 8)), (14, field(impulse, 16, 14))]
    fields += [(4, field(regs[0x0058], 0, 4))]
    for addr in reversed(GROUP_ADDRS):
        word = regs[addr]
        fields += [(1, field(word, 31, 1)), (4, field(word, 24, 4)), (5, field(word, 0, 5)),
                   (5, field(word, 8, 5)), (5, field(word, 16, 5))]
    fields += [(20, field(regs[a], 0, 20)) for a in (0x14, 0x18, 0x1C, 0x20, 0x24, 0x28)]
    fields += [(4, field(loop_start, lsb, 4)) for lsb in (0, 8, 16)]
    return pack(fields)


CFG_WIDTH = 1 + 1 + 2 + 16 + 8 + 4 + 16 + 20 + 22 + 8 + 14 + 4 + 5 * 20 + 6 * 20 + 12


class Status:
    """Datapath status inputs, packed as csr_status_t."""

    def __init__(self):
        self.state = 0
        self.export_ready = 0
        self.pga = [32] * NUM_PAIRS
        self.phase = 0
        self.mse = [0] * NUM_PAIRS
        self.clip = [0] * NUM_PAIRS
        self.impulse = [0] * NUM_PAIRS
        self.gain = [128] * NUM_PAIRS

    def word(self):
        fields = [(4, self.state), (1, self.export_ready)]
        fields += [(6, self.pga[p]) for p in reversed(range(NUM_PAIRS))]
        fields += [(10, self.phase)]
        fields += [(32, self.mse[p]) for p in reversed(range(NUM_PAIRS))]
        fields += [(16, self.clip[p]) for p in reversed(range(NUM_PAIRS))]
        fields += [(16, self.impulse[p]) for p in reversed(range(NUM_PAIRS))]
        fields += [(16, self.gain[p]) for p in reversed(range(NUM_PAIRS))]
        return pack(fields)


STATUS_WIDTH = 4 + 1 + 24 + 10 + 128 + 64 + 64 + 64


def strobe_mask(strobe):
    return sum(0xFF << (8 * b) for b in range(4) if (strobe >> b) & 1)


class CsrModel:
    def __init__(self):
        self.reset()

    def reset(self):
        self.regs = {a: r for a, (_, r) in RW_REGS.items()}
        self.irq_status = 0
        self.irq = 0
        self.export_prev = 0
        self.state_prev = 0
        self.pready = 0
        self.error = 0
        self.cfg = cfg_word(self.regs)

    @staticmethod
    def is_error(addr):
        word = addr & 0xFFFC
        return word >= 0x8000 or word not in MAPPED

    def read(self, addr, status, dp_ready):
        word = addr & 0xFFFC
        if word in RW_REGS:
            return self.regs[word]
        if word == 0x0000:
            return ID_VALUE
        if word == 0x0008:
            return (status.state | status.export_ready << 4 | dp_ready << 5
                    | int(status.state in (SEQ_DATA, SEQ_DATA + 1, SEQ_DATA + 2)) << 6)
        if word == 0x000C:
            return self.irq_status
        if word == 0x00A0:
            return sum(status.pga[p] << (8 * p) for p in range(NUM_PAIRS))
        if word == 0x00A4:
            return status.phase
        for p in range(NUM_PAIRS):
            if word == 0x0080 + 4 * p:
                return status.mse[p]
            if word == 0x0090 + 4 * p:
                return status.clip[p] | status.impulse[p] << 16
            if word == 0x00A8 + 4 * p:
                return status.gain[p]
        return 0

    def prdata(self, bus, status, dp_ready):
        """Read data driven in the current cycle."""
        if bus["psel"] and bus["penable"] and not bus["pwrite"] and not self.is_error(bus["paddr"]):
            return self.read(bus["paddr"], status, dp_ready)
        return 0

    def step(self, bus, status, dp_ready, clip_event, win_edge):
        """Advance one clock edge. bus holds psel, penable, pwrite, paddr, pwdata, pstrb."""
        psel, penable = bus["psel"], bus["penable"]
        addr = bus["paddr"]
        error = self.is_error(addr)
        complete = psel and penable and self.pready
        write = complete and bus["pwrite"] and not error

        data_switch = int(status.state == SEQ_DATA and self.state_prev == SEQ_EXPORT)
        irq_set = (int(status.export_ready and not self.export_prev)
                   | data_switch << 1 | int(clip_event) << 2)
        irq_clear = 0
        if write and (addr & 0xFFFC) == 0x000C:
            irq_clear = bus["pwdata"] & strobe_mask(bus["pstrb"]) & 0x7

        next_irq = int((self.irq_status & self.regs[0x0010] & 0x7) != 0)
        if win_edge or not dp_ready:
            self.cfg = cfg_word(self.regs)

        if complete:
            self.error = 0
        elif psel:
            self.error = int(error)

        if write and (addr & 0xFFFC) in RW_REGS:
            word = addr & 0xFFFC
            mask = strobe_mask(bus["pstrb"])
            value = (self.regs[word] & ~mask) | (bus["pwdata"] & mask)
            self.regs[word] = value & RW_REGS[word][0]

        self.irq_status = (self.irq_status & ~irq_clear) | irq_set
        self.irq = next_irq
        self.export_prev = status.export_ready
        self.state_prev = status.state
        self.pready = 1
