"""Cycle model of lor_csr, written from the register map in doc/interface.rst."""

NUM_PAIRS = 4
NUM_NEXT = 12
SEQ_EXPORT = 6
SEQ_DATA = 7
SEQ_QUIET = 8
SEQ_REFRESH = 9
IRQ_BITS = 10
IRQ_CLIP = 2

# Read-write registers: address, stored bits, reset value
RW_REGS = {
    0x0004: (0x0000_0037, 0),                 # CTRL
    0x0010: (0x0000_03FF, 0),                 # IRQ_ENABLE
    0x0014: (0x000F_FFFF, 8192),              # DURATION_AGC
    0x0018: (0x000F_FFFF, 60000),             # DURATION_ECHO
    0x001C: (0x000F_FFFF, 100000),            # DURATION_FFE
    0x0020: (0x000F_FFFF, 60000),             # DURATION_NEXT
    0x0024: (0x000F_FFFF, 100000),            # DURATION_DFE
    0x0028: (0x000F_FFFF, 256),               # DURATION_REFRESH
    0x0030: (0x8F1F_1F1F, 0x0200_0907),       # GROUP_EC_HEAD
    0x0034: (0x8F1F_1F1F, 0x0200_0B09),       # GROUP_EC_TAIL
    0x0038: (0x8F1F_1F1F, 0x0400_0B09),       # GROUP_NEXT
    0x003C: (0x8F1F_1F1F, 0x0300_0C09),       # GROUP_FFE
    0x0040: (0x8F1F_1F1F, 0x0300_0100),       # GROUP_DFE
    0x0044: (0x000F_0F0F, 0x0003_0303),       # LOOP_START
    0x0048: (0x1F1F_1F1F, 0x0A03_060A),       # LOOP_GAIN
    0x004C: (0x0000_FFFF, 128),               # GAIN_INIT
    0x0050: (0x07FF_07FF, 0x0100_0200),       # AGC
    0x0054: (0x3FFF_00FF, 0x0000_0010),       # IMPULSE
    0x0058: (0x0000_000F, 10),                # MSE_CTRL
    0x0060: (0x0000_FFFF, 0),                 # SKEW
    0x0064: (0x0000_0FFF, 0x0000_00E4),       # PAIR_MAP
    0x00C0: (0x0007_FFFF, 0x0002_4008),       # TED_CTRL
    0x00C4: (0x0000_FFFF, 0x1000),            # TED_ACQUIRE
    0x00EC: (0xFFFF_001F, 0x2000_000F),       # TED_HOLD
    0x00C8: (0xFFFF_FFFF, 0),                 # MSE_THRESH_ECHO
    0x00CC: (0xFFFF_FFFF, 50),                # MSE_THRESH_FFE
    0x00D0: (0xFFFF_FFFF, 8),                 # MSE_THRESH_NEXT
    0x00D4: (0xFFFF_FFFF, 8),                 # MSE_THRESH_DFE
    0x00D8: (0xFFFF_FFFF, 1024),              # MSE_THRESH_DATA
    0x00DC: (0x800F_FFFF, 0),                 # ALARM_CTRL
    0x00E0: (0xFFFF_FFFF, 0),                 # ALARM_THRESH
    0x00E4: (0xFFFF_FF30, 0),                 # DIAG_CTRL, START reads 0
    0x0110: (0xFF1F_FFF1, 0x1014_A681),       # ALIGN_CTRL
    0x0114: (0xFFFF_1F1F, 0x2000_0602),       # TED_GEAR
    0x0118: (0x0000_FFFF, 0x0000_2000),       # TED_FREQ
}

CTRL = 0x0004
CTRL_REF_PAIR_LSB = 4
ALIGN_CTRL = 0x0110
TED_GEAR = 0x0114
TED_FREQ = 0x0118
IRQ_STATUS = 0x000C
IRQ_ENABLE = 0x0010
DIAG_CTRL = 0x00E4
THRESH_ADDRS = [0x00C8, 0x00CC, 0x00D0, 0x00D4, 0x00D8]
GROUP_ADDRS = [0x0030, 0x0034, 0x0038, 0x003C, 0x0040]

ID_VALUE = 0x4C4F4543
ALIGN = 0x010C
RO_ADDRS = ([0x0000, 0x0008, IRQ_STATUS, 0x00A0, 0x00A4, 0x00E8, 0x0100, 0x0104, 0x0108, ALIGN]
            + [0x0080 + 4 * p for p in range(NUM_PAIRS)]
            + [0x0090 + 4 * p for p in range(NUM_PAIRS)]
            + [0x00A8 + 4 * p for p in range(NUM_PAIRS)]
            + [0x00F0 + 4 * p for p in range(NUM_PAIRS)])
MAPPED = set(RW_REGS) | set(RO_ADDRS)

WINDOW = 0x8000


def field(value, lsb, width):
    return (value >> lsb) & ((1 << width) - 1)


def pack(fields):
    """Pack (width, value) pairs, first pair in the most significant bits."""
    word = 0
    for width, value in fields:
        assert 0 <= value < (1 << width), (width, value)
        word = (word << width) | value
    return word


def cfg_word(regs, diag_start=0):
    """The csr_cfg_t the datapath should see for a register image."""
    ctrl = regs[CTRL]
    skew = regs[0x0060]
    pair_map = regs[0x0064]
    loop_gain = regs[0x0048]
    agc = regs[0x0050]
    impulse = regs[0x0054]
    loop_start = regs[0x0044]
    ted = regs[0x00C0]
    alarm = regs[0x00DC]
    diag = regs[DIAG_CTRL]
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
    fields += [(8, field(ted, 0, 8)), (8, field(ted, 8, 8)), (3, field(ted, 16, 3)),
               (16, field(regs[0x00C4], 0, 16)), (5, field(regs[0x00EC], 0, 5)),
               (16, field(regs[0x00EC], 16, 16))]
    fields += [(5, field(regs[TED_GEAR], 0, 5)), (5, field(regs[TED_GEAR], 8, 5)),
               (16, field(regs[TED_GEAR], 16, 16)), (16, field(regs[TED_FREQ], 0, 16))]
    fields += [(32, regs[a]) for a in reversed(THRESH_ADDRS)]
    fields += [(1, field(alarm, 31, 1)), (4, field(alarm, 16, 4)), (16, field(alarm, 0, 16)),
               (32, regs[0x00E0])]
    fields += [(1, diag_start), (2, field(diag, 4, 2)), (8, field(diag, 8, 8)),
               (16, field(diag, 16, 16))]
    align = regs[ALIGN_CTRL]
    fields += [(8, field(align, 24, 8)), (5, field(align, 16, 5)), (4, field(align, 12, 4)),
               (4, field(align, 8, 4)),
               (4, field(align, 4, 4)), (1, field(align, 0, 1))]
    return pack(fields)


# diag_start sits above DIAG_CTRL's fields and the ALIGN_CTRL fields
ALIGN_CTRL_WIDTH = 26
DIAG_START_BIT = ALIGN_CTRL_WIDTH + 16 + 8 + 2


CFG_WIDTH = (1 + 1 + 2 + 16 + 8 + 4 + 16 + 20 + 22 + 8 + 14 + 4 + 5 * 20 + 6 * 20 + 12
             + 8 + 8 + 3 + 16 + 5 + 16 + 5 + 5 + 16 + 16 + 5 * 32 + 1 + 4 + 16 + 32 + 1 + 2 + 8 + 16
             + ALIGN_CTRL_WIDTH)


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
        self.phase_acquired = 0
        self.mse_alarm = 0
        self.restarts = 0
        self.retrains = 0
        self.snr = [0xFFFF] * NUM_PAIRS
        self.diag_busy = 0
        self.diag_tap = 0
        self.diag_amplitude = 0
        self.diag_distance = 0
        self.line_block = 0
        self.freq_locked = 0
        self.line_offset = 0
        self.gear = 0
        self.align_done = 0
        self.align = [0] * NUM_PAIRS

    def word(self):
        fields = [(4, self.state), (1, self.export_ready)]
        fields += [(6, self.pga[p]) for p in reversed(range(NUM_PAIRS))]
        fields += [(10, self.phase)]
        fields += [(32, self.mse[p]) for p in reversed(range(NUM_PAIRS))]
        fields += [(16, self.clip[p]) for p in reversed(range(NUM_PAIRS))]
        fields += [(16, self.impulse[p]) for p in reversed(range(NUM_PAIRS))]
        fields += [(16, self.gain[p]) for p in reversed(range(NUM_PAIRS))]
        fields += [(1, self.phase_acquired), (4, self.mse_alarm), (16, self.restarts),
                   (16, self.retrains)]
        fields += [(16, self.snr[p]) for p in reversed(range(NUM_PAIRS))]
        fields += [(1, self.diag_busy), (8, self.diag_tap),
                   (18, self.diag_amplitude & 0x3FFFF), (24, self.diag_distance)]
        fields += [(1, self.line_block), (1, self.freq_locked), (3, self.line_offset & 7),
                   (4, self.gear), (1, self.align_done)]
        fields += [(2, self.align[p] & 3) for p in reversed(range(NUM_PAIRS))]
        return pack(fields)


STATUS_WIDTH = (4 + 1 + 24 + 10 + 128 + 64 + 64 + 64 + 1 + 4 + 32 + 64 + 1 + 8 + 18 + 24
                + 1 + 1 + 3 + 4 + 1 + 8)


def strobe_mask(strobe):
    return sum(0xFF << (8 * b) for b in range(4) if (strobe >> b) & 1)


def window_index_valid(addr, ec_taps, next_taps):
    """Whether a window byte address names a tap, from the block table."""
    offset = (addr & 0xFFFC) - WINDOW
    if offset < 0:
        return False
    if offset < 0x1000:
        return (offset % 0x400) // 4 < ec_taps
    if offset < 0x2000:
        canceller, tap = divmod(offset - 0x1000, 0x100)
        return canceller < NUM_NEXT and tap // 4 < next_taps
    if offset < 0x2100:
        return offset - 0x2000 < NUM_PAIRS * 0x40
    if offset < 0x2100 + NUM_PAIRS * 0x80:
        return ((offset - 0x2100) % 0x80) // 4 < 24
    return False


class Response:
    """coef_rsp_t from lor_lms in one cycle."""

    def __init__(self, done=0, err=0, rdata=0):
        self.done, self.err, self.rdata = done, err, rdata

    def word(self):
        return pack([(1, self.done), (1, self.err), (32, self.rdata)])


class CsrModel:
    def __init__(self, ec_taps, next_taps):
        self.ec_taps = ec_taps
        self.next_taps = next_taps
        self.reset()

    def reset(self):
        self.regs = {a: r for a, (_, r) in RW_REGS.items()}
        self.irq_status = 0
        self.irq = 0
        self.pready = 0
        self.error = 0
        self.diag_start = 0
        self.cfg = cfg_word(self.regs)
        self.req = 0
        self.req_write = 0
        self.req_ref_pair = 0
        self.req_index = 0
        self.req_wdata = 0

    def in_window(self, addr):
        return bool(addr & 0x8000)

    def refused(self, addr, dp_ready, write=0, strobe=0xF):
        """The access completes at once with PSLVERR."""
        if self.in_window(addr):
            return not (dp_ready and window_index_valid(addr, self.ec_taps, self.next_taps)
                        and (not write or strobe == 0xF))
        return (addr & 0xFFFC) not in MAPPED

    def read(self, addr, status, dp_ready):
        word = addr & 0xFFFC
        if word in RW_REGS:
            return self.regs[word]
        if word == 0x0000:
            return ID_VALUE
        if word == 0x0008:
            return (status.state | status.export_ready << 4 | dp_ready << 5
                    | int(status.state in (SEQ_DATA, SEQ_QUIET, SEQ_REFRESH)) << 6
                    | status.phase_acquired << 7 | status.diag_busy << 8
                    | status.line_block << 9 | status.freq_locked << 10
                    | status.align_done << 11 | status.mse_alarm << 12)
        if word == IRQ_STATUS:
            return self.irq_status
        if word == 0x00A0:
            return sum(status.pga[p] << (8 * p) for p in range(NUM_PAIRS))
        if word == 0x00A4:
            return status.phase | (status.line_offset & 7) << 16 | status.gear << 24
        if word == ALIGN:
            return sum((status.align[p] & 3) << (2 * p) for p in range(NUM_PAIRS))
        if word == 0x00E8:
            return status.restarts | status.retrains << 16
        if word == 0x0100:
            return status.diag_tap
        if word == 0x0104:
            amplitude = status.diag_amplitude & 0x3FFFF
            return amplitude | (0xFFFC0000 if amplitude >> 17 else 0)
        if word == 0x0108:
            return status.diag_distance
        for p in range(NUM_PAIRS):
            if word == 0x0080 + 4 * p:
                return status.mse[p]
            if word == 0x0090 + 4 * p:
                return status.clip[p] | status.impulse[p] << 16
            if word == 0x00A8 + 4 * p:
                return status.gain[p]
            if word == 0x00F0 + 4 * p:
                return status.snr[p]
        return 0

    def window_end(self, dp_ready, rsp):
        return self.req and (rsp.done or not dp_ready)

    def outputs(self, bus, status, dp_ready, rsp):
        """PREADY, PSLVERR and PRDATA driven in the current cycle."""
        access = bus["psel"] and bus["penable"]
        waiting = self.req and not self.window_end(dp_ready, rsp)
        fail = self.req and (not dp_ready or (rsp.done and rsp.err))
        pready = int(self.pready and not waiting)
        error = int(self.error or fail)
        data = 0
        if access and not bus["pwrite"]:
            if self.in_window(bus["paddr"]):
                if self.req and rsp.done and not fail and not self.req_write:
                    data = rsp.rdata
            elif not self.refused(bus["paddr"], dp_ready):
                data = self.read(bus["paddr"], status, dp_ready)
        return {"pready": pready, "pslverr": error, "prdata": data}

    def request(self):
        return {"req": self.req, "write": self.req_write, "ref_pair": self.req_ref_pair,
                "index": self.req_index, "wdata": self.req_wdata}

    def step(self, bus, status, dp_ready, clip_event, win_edge, events=0, rsp=None):
        """Advance one clock edge. bus holds psel, penable, pwrite, paddr, pwdata, pstrb."""
        rsp = rsp or Response()
        out = self.outputs(bus, status, dp_ready, rsp)
        psel, penable = bus["psel"], bus["penable"]
        addr = bus["paddr"]
        word = addr & 0xFFFC
        error = self.refused(addr, dp_ready, bus["pwrite"], bus["pstrb"])
        complete = psel and penable and out["pready"]
        write = complete and bus["pwrite"] and not error and not self.in_window(addr)
        mask = strobe_mask(bus["pstrb"])

        irq_set = (events & ~(1 << IRQ_CLIP)) | int(clip_event) << IRQ_CLIP
        irq_clear = 0
        if write and word == IRQ_STATUS:
            irq_clear = bus["pwdata"] & mask & ((1 << IRQ_BITS) - 1)
        start_write = write and word == DIAG_CTRL and (mask & bus["pwdata"] & 1)

        next_irq = int((self.irq_status & self.regs[IRQ_ENABLE]) != 0)
        if win_edge or not dp_ready:
            self.cfg = cfg_word(self.regs, int(self.diag_start and dp_ready))

        if not dp_ready:
            self.diag_start = 0
        elif start_write:
            self.diag_start = 1
        elif win_edge:
            self.diag_start = 0

        # Window request
        if psel and not complete and self.in_window(addr) and not error and not self.req:
            self.req = 1
            self.req_write = bus["pwrite"]
            self.req_ref_pair = self.regs[CTRL] >> CTRL_REF_PAIR_LSB & 3
            self.req_index = (addr >> 2) & 0x1FFF
            self.req_wdata = bus["pwdata"]
        elif self.window_end(dp_ready, rsp):
            self.req = 0

        if complete:
            self.error = 0
        elif psel:
            self.error = int(error)

        if write and word in RW_REGS:
            value = (self.regs[word] & ~mask) | (bus["pwdata"] & mask)
            self.regs[word] = value & RW_REGS[word][0]

        self.irq_status = (self.irq_status & ~irq_clear) | irq_set
        self.irq = next_irq
        self.pready = 1
