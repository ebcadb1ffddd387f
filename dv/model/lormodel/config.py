"""Register file of lor_csr as the datapath and software see it."""

from dataclasses import dataclass

from .align import AlignSettings

BLOCK_ID = 0x4C4F4543

# Addresses
ID = 0x0000
CTRL = 0x0004
STATUS = 0x0008
IRQ_STATUS = 0x000C
IRQ_ENABLE = 0x0010
DURATION_AGC = 0x0014
DURATION_ECHO = 0x0018
DURATION_FFE = 0x001C
DURATION_NEXT = 0x0020
DURATION_DFE = 0x0024
DURATION_REFRESH = 0x0028
GROUP_EC_HEAD = 0x0030
GROUP_EC_TAIL = 0x0034
GROUP_NEXT = 0x0038
GROUP_FFE = 0x003C
GROUP_DFE = 0x0040
LOOP_START = 0x0044
LOOP_GAIN = 0x0048
GAIN_INIT = 0x004C
AGC = 0x0050
IMPULSE = 0x0054
MSE_CTRL = 0x0058
SKEW = 0x0060
PAIR_MAP = 0x0064
MSE_BASE = 0x0080
COUNT_BASE = 0x0090
PGA = 0x00A0
PHASE = 0x00A4
GAIN_BASE = 0x00A8
TED_CTRL = 0x00C0
TED_ACQUIRE = 0x00C4
MSE_THRESH_BASE = 0x00C8
ALARM_CTRL = 0x00DC
ALARM_THRESH = 0x00E0
DIAG_CTRL = 0x00E4
RESTARTS = 0x00E8
TED_HOLD = 0x00EC
SNR_BASE = 0x00F0
DIAG_TAP = 0x0100
DIAG_AMPLITUDE = 0x0104
DIAG_DISTANCE = 0x0108
ALIGN = 0x010C
ALIGN_CTRL = 0x0110
TED_GEAR = 0x0114
TED_FREQ = 0x0118
COEF_WINDOW = 0x8000

# Writable registers: reset value and implemented bits
RW_REGS = {
    CTRL: (0, 0x0000_0037),
    IRQ_ENABLE: (0, 0x0000_03FF),
    DURATION_AGC: (8192, 0x000F_FFFF),
    DURATION_ECHO: (60000, 0x000F_FFFF),
    DURATION_FFE: (100000, 0x000F_FFFF),
    DURATION_NEXT: (60000, 0x000F_FFFF),
    DURATION_DFE: (100000, 0x000F_FFFF),
    DURATION_REFRESH: (256, 0x000F_FFFF),
    GROUP_EC_HEAD: (0x0200_0907, 0x8F1F_1F1F),
    GROUP_EC_TAIL: (0x0200_0B09, 0x8F1F_1F1F),
    GROUP_NEXT: (0x0400_0B09, 0x8F1F_1F1F),
    GROUP_FFE: (0x0300_0C09, 0x8F1F_1F1F),
    GROUP_DFE: (0x0300_0100, 0x8F1F_1F1F),
    LOOP_START: (0x0003_0303, 0x000F_0F0F),
    LOOP_GAIN: (0x0A03_060A, 0x1F1F_1F1F),
    GAIN_INIT: (128, 0x0000_FFFF),
    AGC: (0x0100_0200, 0x07FF_07FF),
    IMPULSE: (0x0000_0010, 0x3FFF_00FF),
    MSE_CTRL: (10, 0x0000_000F),
    SKEW: (0, 0x0000_FFFF),
    PAIR_MAP: (0x0000_00E4, 0x0000_0FFF),
    TED_CTRL: (0x0002_4008, 0x0007_FFFF),
    TED_ACQUIRE: (0x1000, 0x0000_FFFF),
    TED_HOLD: (0x2000_000F, 0xFFFF_001F),
    TED_GEAR: (0x2000_0602, 0xFFFF_1F1F),
    TED_FREQ: (0x0000_2000, 0x0000_FFFF),
    MSE_THRESH_BASE: (0, 0xFFFF_FFFF),
    MSE_THRESH_BASE + 4: (50, 0xFFFF_FFFF),
    MSE_THRESH_BASE + 8: (8, 0xFFFF_FFFF),
    MSE_THRESH_BASE + 12: (8, 0xFFFF_FFFF),
    MSE_THRESH_BASE + 16: (1024, 0xFFFF_FFFF),
    ALARM_CTRL: (0, 0x800F_FFFF),
    ALARM_THRESH: (0, 0xFFFF_FFFF),
    # START is a pulse and reads 0
    DIAG_CTRL: (0, 0xFFFF_FF30),
    ALIGN_CTRL: (0x1014_A681, 0xFF1F_FFF1),
}

STATUS_REGS = (
    {STATUS, PGA, PHASE}
    | {MSE_BASE + 4 * p for p in range(4)}
    | {COUNT_BASE + 4 * p for p in range(4)}
    | {GAIN_BASE + 4 * p for p in range(4)}
    | {SNR_BASE + 4 * p for p in range(4)}
    | {RESTARTS, DIAG_TAP, DIAG_AMPLITUDE, DIAG_DISTANCE}
    | {ALIGN}
)

GROUP_ADDRS = (GROUP_EC_HEAD, GROUP_EC_TAIL, GROUP_NEXT, GROUP_FFE, GROUP_DFE)

IRQ_EXPORT_READY = 1
IRQ_DATA_MODE = 2
IRQ_CLIP = 4
IRQ_STATE = 8
IRQ_MSE_ALARM = 16
IRQ_RETRAIN = 32
IRQ_RESTART = 64
IRQ_IMPULSE = 128
IRQ_DIAG_DONE = 256
IRQ_LINE_BLOCK = 512
IRQ_MASK = 0x3FF

SKEW_MAX = 12


@dataclass(frozen=True)
class Group:
    mu_acquire: int
    mu_track: int
    leak: int
    start: int
    freeze: bool


@dataclass(frozen=True)
class Settings:
    """Decoded configuration copy, as the datapath holds it for one window."""
    start: bool
    soft_reset: bool
    role_master: int
    ref_pair: int
    dur_agc: int
    dur_echo: int
    dur_ffe: int
    dur_next: int
    dur_dfe: int
    dur_refresh: int
    groups: tuple
    start_gain: int
    start_blw: int
    start_ted: int
    gain_shift: int
    blw_shift: int
    ted_kp: int
    ted_ki: int
    gain_init: int
    agc_high: int
    agc_low: int
    clip_hold: int
    impulse_threshold: int
    mse_shift: int
    skew: tuple
    pair_map: tuple
    polarity: tuple
    ted_target: int
    ted_slew: int
    ted_deadband: int
    ted_acquire: int
    ted_hold_level: int
    ted_hold_step: int
    ted_kp_acq: int
    ted_ki_acq: int
    ted_gear_step: int
    ted_freq_start: int
    mse_threshold: tuple
    alarm_holdoff: int
    retrain_state: int
    alarm_enable: bool
    alarm_threshold: int
    diag_pair: int
    diag_first_tap: int
    diag_tap_length: int
    align: AlignSettings


def _field(value, low, width):
    return (value >> low) & ((1 << width) - 1)


class Config:
    """Register copy of the block.

    write() and read() decode exactly as lor_csr does. Status registers are
    read from the RefModel attached to this copy, as held in the window that
    the model stepped last. Coefficient window addresses take several cycles
    and go through RefModel.coef_request() instead.

    A write of DIAG_CTRL.START leaves diag_start set until the model takes
    it, in the window the write takes effect in.
    """

    def __init__(self):
        self.regs = {addr: reset for addr, (reset, _) in RW_REGS.items()}
        self.irq_status = 0
        self.diag_start = False
        self.model = None
        self._settings = None

    # APB side
    @staticmethod
    def is_mapped(addr):
        addr &= 0xFFFC
        if addr >= COEF_WINDOW:
            return False
        return addr == ID or addr == IRQ_STATUS or addr in RW_REGS or addr in STATUS_REGS

    def slverr(self, addr):
        return not self.is_mapped(addr)

    @staticmethod
    def _plain(addr):
        if addr & 0xFFFC >= COEF_WINDOW:
            raise ValueError(f"0x{addr:04X} is in the coefficient window, see RefModel.coef_request")

    def write(self, addr, value, strobe=0xF):
        """Applies an APB write. Returns False when lor_csr answers PSLVERR."""
        self._plain(addr)
        addr &= 0xFFFC
        if not self.is_mapped(addr):
            return False
        byte_mask = 0
        for byte in range(4):
            if strobe >> byte & 1:
                byte_mask |= 0xFF << (8 * byte)
        value &= 0xFFFF_FFFF
        if addr == IRQ_STATUS:
            self.irq_status &= ~(value & byte_mask) & IRQ_MASK
        elif addr in RW_REGS:
            mask = RW_REGS[addr][1] & byte_mask
            self.regs[addr] = (self.regs[addr] & ~mask) | (value & mask)
            self._settings = None
            if addr == DIAG_CTRL and value & byte_mask & 1:
                self.diag_start = True
        return True

    def read(self, addr):
        self._plain(addr)
        addr &= 0xFFFC
        if not self.is_mapped(addr):
            return 0
        if addr == ID:
            return BLOCK_ID
        if addr == IRQ_STATUS:
            return self.irq_status
        if addr in RW_REGS:
            return self.regs[addr]
        return self._read_status(addr)

    @property
    def irq(self):
        return int(self.irq_status & self.regs[IRQ_ENABLE] != 0)

    def raise_irq(self, bits):
        self.irq_status |= bits & IRQ_MASK

    def take_diag_start(self):
        start = self.diag_start
        self.diag_start = False
        return start

    def _read_status(self, addr):
        if self.model is None:
            status = _reset_status()
        else:
            status = self.model.status
        if addr == STATUS:
            alarms = sum(bit << p for p, bit in enumerate(status["mse_alarm"]))
            return (status["state"] | status["export_ready"] << 4
                    | status["dp_ready"] << 5 | status["data_mode"] << 6
                    | status["phase_acquired"] << 7 | status["diag_busy"] << 8
                    | status["line_block"] << 9 | status["freq_locked"] << 10
                    | status["align_done"] << 11 | alarms << 12)
        if addr == RESTARTS:
            return status["restart_count"] | status["retrain_count"] << 16
        if SNR_BASE <= addr < DIAG_TAP:
            return status["snr"][(addr - SNR_BASE) >> 2]
        if addr == DIAG_TAP:
            return status["diag_tap"]
        if addr == DIAG_AMPLITUDE:
            return status["diag_amplitude"] & 0xFFFF_FFFF
        if addr == DIAG_DISTANCE:
            return status["diag_distance"]
        if addr == ALIGN:
            return sum((a & 3) << (2 * p) for p, a in enumerate(status["align"]))
        if addr == PGA:
            return sum(code << (8 * p) for p, code in enumerate(status["pga"]))
        if addr == PHASE:
            return (status["phase_code"] | (status["line_offset"] & 7) << 16
                    | status["gear"] << 24)
        if addr < COUNT_BASE:
            return status["mse"][(addr - MSE_BASE) >> 2]
        if addr < PGA:
            pair = (addr - COUNT_BASE) >> 2
            return status["clip_count"][pair] | status["impulse_count"][pair] << 16
        return status["gain"][(addr - GAIN_BASE) >> 2]

    # Datapath side
    def settings(self):
        if self._settings is None:
            self._settings = self._decode()
        return self._settings

    def _decode(self):
        r = self.regs
        ctrl = r[CTRL]
        groups = []
        for addr in GROUP_ADDRS:
            v = r[addr]
            groups.append(Group(mu_acquire=_field(v, 0, 5), mu_track=_field(v, 8, 5),
                                leak=_field(v, 16, 5), start=_field(v, 24, 4),
                                freeze=bool(v >> 31 & 1)))
        loop_start = r[LOOP_START]
        loop_gain = r[LOOP_GAIN]
        pair_map = r[PAIR_MAP]
        return Settings(
            start=bool(ctrl & 1),
            soft_reset=bool(ctrl >> 1 & 1),
            role_master=ctrl >> 2 & 1,
            ref_pair=_field(ctrl, 4, 2),
            dur_agc=r[DURATION_AGC],
            dur_echo=r[DURATION_ECHO],
            dur_ffe=r[DURATION_FFE],
            dur_next=r[DURATION_NEXT],
            dur_dfe=r[DURATION_DFE],
            dur_refresh=r[DURATION_REFRESH],
            groups=tuple(groups),
            start_gain=_field(loop_start, 0, 4),
            start_blw=_field(loop_start, 8, 4),
            start_ted=_field(loop_start, 16, 4),
            gain_shift=_field(loop_gain, 0, 5),
            blw_shift=_field(loop_gain, 8, 5),
            ted_kp=_field(loop_gain, 16, 5),
            ted_ki=_field(loop_gain, 24, 5),
            gain_init=r[GAIN_INIT],
            agc_high=_field(r[AGC], 0, 11),
            agc_low=_field(r[AGC], 16, 11),
            clip_hold=_field(r[IMPULSE], 0, 8),
            impulse_threshold=_field(r[IMPULSE], 16, 14),
            mse_shift=r[MSE_CTRL],
            skew=tuple(min(_field(r[SKEW], 4 * p, 4), SKEW_MAX) for p in range(4)),
            pair_map=tuple(_field(pair_map, 2 * i, 2) for i in range(4)),
            polarity=tuple(_field(pair_map, 8 + i, 1) for i in range(4)),
            ted_target=_field(r[TED_CTRL], 0, 8),
            ted_slew=_field(r[TED_CTRL], 8, 8),
            ted_deadband=_field(r[TED_CTRL], 16, 3),
            ted_acquire=r[TED_ACQUIRE],
            ted_hold_level=_field(r[TED_HOLD], 0, 5),
            ted_hold_step=_field(r[TED_HOLD], 16, 16),
            ted_kp_acq=_field(r[TED_GEAR], 0, 5),
            ted_ki_acq=_field(r[TED_GEAR], 8, 5),
            ted_gear_step=_field(r[TED_GEAR], 16, 16),
            ted_freq_start=_field(r[TED_FREQ], 0, 16),
            mse_threshold=tuple(r[MSE_THRESH_BASE + 4 * number] for number in range(5)),
            alarm_holdoff=_field(r[ALARM_CTRL], 0, 16),
            retrain_state=_field(r[ALARM_CTRL], 16, 4),
            alarm_enable=bool(r[ALARM_CTRL] >> 31 & 1),
            alarm_threshold=r[ALARM_THRESH],
            diag_pair=_field(r[DIAG_CTRL], 4, 2),
            diag_first_tap=_field(r[DIAG_CTRL], 8, 8),
            diag_tap_length=_field(r[DIAG_CTRL], 16, 16),
            align=AlignSettings(enable=bool(r[ALIGN_CTRL] & 1), dwell=_field(r[ALIGN_CTRL], 4, 4),
                                minus=_field(r[ALIGN_CTRL], 8, 4), plus=_field(r[ALIGN_CTRL], 16, 5),
                                settle=_field(r[ALIGN_CTRL], 24, 8),
                                level=_field(r[ALIGN_CTRL], 12, 4)),
        )


def _reset_status():
    return {
        "state": 0, "export_ready": 0, "dp_ready": 1, "data_mode": 0,
        "pga": (32,) * 4, "phase_code": 0, "mse": (0,) * 4,
        "clip_count": (0,) * 4, "impulse_count": (0,) * 4, "gain": (128,) * 4,
        "phase_acquired": 0, "freq_locked": 0, "gear": 0, "diag_busy": 0, "mse_alarm": (0,) * 4,
        "line_block": 0, "line_offset": 0,
        "restart_count": 0, "retrain_count": 0, "snr": (0xFFFF,) * 4,
        "diag_tap": 0, "diag_amplitude": 0, "diag_distance": 0,
        "align": (0,) * 4, "align_done": 0,
    }
