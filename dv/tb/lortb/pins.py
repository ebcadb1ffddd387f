"""Cycle loop, time base and the records that pass between bench components."""

from dataclasses import dataclass

from cocotb.clock import Clock
from cocotb.triggers import Event, FallingEdge, Timer

PERIOD_PS = 1666
# Outputs are read this long after the falling edge, just before the next
# rising edge, so they show what the design samples at that edge.
SAMPLE_DELAY_PS = 700

PAIRS = 4
ADC_W = 11
TX_W = 10
SOFT_W = 14
DEC_W = 5
PGA_W = 6
PGA_RESET = 32


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def pack(values, width):
    word = 0
    for lane, value in enumerate(values):
        word |= (int(value) & ((1 << width) - 1)) << (width * lane)
    return word


def unpack(word, width, count=PAIRS, is_signed=False):
    mask = (1 << width) - 1
    values = [(word >> (width * lane)) & mask for lane in range(count)]
    if is_signed:
        values = [signed(v, width) for v in values]
    return values


@dataclass
class WordRecord:
    """Inputs that the design captured at the end of a strobe cycle."""
    index: int
    adc: list
    tx: list
    lpi: int
    data_start: int
    cycle: int


@dataclass
class WindowRecord:
    """Outputs held in one window, read in its slot-0 cycle."""
    window: int
    cycle: int
    pga: list
    phase_code: int
    role_master: int
    seq_state: int
    tx_mode: int
    rx_valid: int
    rx_soft: list
    rx_dec: list
    rx_erasure: list
    irq: int


@dataclass
class SecondRecord:
    """Receive outputs in slot 1, where a second symbol may follow."""
    window: int
    cycle: int
    rx_valid: int
    rx_soft: list
    rx_dec: list
    rx_erasure: list


@dataclass
class ApbRecord:
    """One completed APB transfer."""
    write: bool
    addr: int
    data: int
    strobe: int
    prot: int
    slverr: int
    cycle: int
    window: object
    slot: object
    wait_states: int = 0


@dataclass
class Sample:
    """Every output port in one cycle."""
    cycle: int
    strobe: int
    pga: int
    phase_code: int
    role_master: int
    rx_soft: int
    rx_dec: int
    rx_erasure: int
    rx_valid: int
    seq_state: int
    tx_mode: int
    prdata: int
    pready: int
    pslverr: int
    irq: int

    def window_fields(self):
        return (self.pga, self.phase_code, self.role_master, self.rx_soft, self.rx_dec,
                self.rx_erasure, self.seq_state, self.tx_mode)


class BenchError(AssertionError):
    pass


@dataclass
class Timebase:
    """Slot and window of every cycle, rebuilt from the strobe.

    window is None while the datapath is in reset or before its first strobe,
    and -1 in the first strobe cycle (the one that captures word 0).
    """
    cycle: int = 0
    words: int = 0
    last_strobe: object = None
    first_strobe: object = None
    in_reset: bool = True
    reset_grace: int = 0
    reset_start: int = 0
    window: object = None
    slot: object = None

    def enter_reset(self, grace=0):
        self.in_reset = True
        self.reset_grace = grace
        self.reset_start = self.cycle
        self.words = 0
        self.last_strobe = None
        self.first_strobe = None
        self.window = None
        self.slot = None

    def leave_reset(self):
        self.in_reset = False

    def settled_in_reset(self):
        return self.in_reset and self.cycle - self.reset_start >= self.reset_grace

    def advance(self, strobe):
        """Classifies the cycle just read. Returns the word index it captures."""
        captured = None
        if self.in_reset:
            if strobe and self.settled_in_reset():
                raise BenchError(f"cycle {self.cycle}: strobe high while the datapath is in reset")
            self.window = None
            self.slot = None
            return None
        if strobe:
            if self.last_strobe is not None and self.cycle - self.last_strobe != 3:
                raise BenchError(f"cycle {self.cycle}: strobe {self.cycle - self.last_strobe} "
                                 "cycles after the previous one")
            if self.first_strobe is None:
                self.first_strobe = self.cycle
            self.window = self.words - 1
            self.slot = 2
            self.last_strobe = self.cycle
            captured = self.words
            self.words += 1
        elif self.last_strobe is not None:
            gap = self.cycle - self.last_strobe
            if gap >= 3:
                raise BenchError(f"cycle {self.cycle}: strobe missing, last one at cycle "
                                 f"{self.last_strobe}")
            self.window = self.words - 1
            self.slot = gap - 1
        else:
            self.window = None
            self.slot = None
        return captured

    def next_slot(self):
        """Slot of the cycle that follows the one read last, None if unknown."""
        if self.in_reset or self.last_strobe is None:
            return None
        return (self.cycle - self.last_strobe - 1) % 3

    def effective_window(self, window, slot):
        """First window that uses a register write completed in (window, slot)."""
        if window is None:
            return 0
        return window + (2 if slot == 2 else 1)


class PinLoop:
    """Runs every driver's write step at the falling edge and every monitor's
    read step just before the next rising edge, in a fixed order."""

    def __init__(self, dut):
        self.dut = dut
        self.timebase = Timebase()
        self.drivers = []
        self.monitors = []
        self.sample = None
        self.write_event = Event()
        self.read_event = Event()
        self.task = None
        self.error = None
        self.expect_error = False
        self.caught = None

    def start(self):
        import cocotb
        cocotb.start_soon(Clock(self.dut.clk, PERIOD_PS, unit="ps").start())
        self.task = cocotb.start_soon(self._run())

    def read_ports(self):
        dut = self.dut
        return Sample(
            cycle=self.timebase.cycle,
            strobe=int(dut.afe_strobe_o.value),
            pga=int(dut.afe_pga_code_o.value),
            phase_code=int(dut.afe_phase_code_o.value),
            role_master=int(dut.afe_role_master_o.value),
            rx_soft=int(dut.pcs_rx_soft_o.value),
            rx_dec=int(dut.pcs_rx_dec_o.value),
            rx_erasure=int(dut.pcs_rx_erasure_o.value),
            rx_valid=int(dut.pcs_rx_valid_o.value),
            seq_state=int(dut.pcs_seq_state_o.value),
            tx_mode=int(dut.pcs_tx_mode_o.value),
            prdata=int(dut.prdata_o.value),
            pready=int(dut.pready_o.value),
            pslverr=int(dut.pslverr_o.value),
            irq=int(dut.irq_o.value),
        )

    async def _run(self):
        try:
            while True:
                await FallingEdge(self.dut.clk)
                for driver in self.drivers:
                    driver.drive(self)
                self.write_event.set()
                self.write_event = Event()

                await Timer(SAMPLE_DELAY_PS, unit="ps")
                self.sample = self.read_ports()
                captured = self.timebase.advance(self.sample.strobe)
                for monitor in self.monitors:
                    monitor.observe(self, self.sample, captured)
                self.timebase.cycle += 1
                self.read_event.set()
                self.read_event = Event()
        except AssertionError as error:
            # A bench self-check provokes a failure on purpose and reads it here
            if self.expect_error:
                self.caught = error
                return
            self.error = error
            self.read_event.set()
            self.write_event.set()
            raise

    def check(self):
        if self.error is not None:
            raise self.error

    async def write_phase(self):
        """Returns in the next write step, after the drivers have run."""
        self.check()
        await self.write_event.wait()
        self.check()

    async def cycles(self, count=1):
        for _ in range(count):
            self.check()
            await self.read_event.wait()
        self.check()

    async def until_window(self, window, slot=0):
        """Returns after the read step of (window, slot) of the current run."""
        while True:
            await self.cycles(1)
            tb = self.timebase
            if tb.window is not None and (tb.window, tb.slot) >= (window, slot):
                return
