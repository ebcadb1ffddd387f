"""PCS agent: transmit words, low-power and data-start requests, receive side."""

from pyuvm import uvm_agent, uvm_analysis_port, uvm_driver, uvm_monitor

from .pins import (DEC_W, PAIRS, PGA_W, SOFT_W, TX_W, BenchError, SecondRecord, WindowRecord, pack,
                   unpack)

TX_SILENCE = 0


class PcsTxDriver(uvm_driver):
    """Drives our transmit word n next to ADC word n, in the transmit mode that
    the design holds in window n - 1."""

    def build_phase(self):
        self.env = None
        self.dut = None
        self.driven_run = None
        self.driven_word = -1

    def drive(self, pins):
        run = self.env.run
        timebase = pins.timebase
        if self.driven_run is not run:
            self.driven_run = run
            self.driven_word = -1
        word = timebase.words
        if word <= self.driven_word or (word > 0 and timebase.next_slot() != 1):
            return
        tx_mode = run.tx_modes.get(word - 1, TX_SILENCE)
        words = run.source.our_tx(word, tx_mode)
        run.tx[word] = words
        run.tx.pop(word - 64, None)
        run.tx_modes.pop(word - 64, None)
        self.dut.pcs_tx_i.value = pack(words, TX_W)
        self.driven_word = word


class PcsCtrlDriver(uvm_driver):
    """pcs_lpi_i and pcs_data_start_i, set per word from the run's schedule."""

    def build_phase(self):
        self.env = None
        self.dut = None
        self.driven = None

    def drive(self, pins):
        run = self.env.run
        timebase = pins.timebase
        word = timebase.words
        if word > 0 and timebase.next_slot() != 1:
            return
        key = (id(run), word)
        if key == self.driven:
            return
        self.driven = key
        lpi = int(any(start <= word < stop for start, stop in run.lpi_spans))
        self.dut.pcs_lpi_i.value = lpi
        self.dut.pcs_data_start_i.value = int(run.announce_word == word)


class PcsRxMonitor(uvm_monitor):
    """Receive outputs, state and transmit mode, read in slot 0 of every window.

    Slot 1 may carry a second symbol after a backward realignment, so its
    receive outputs go to the scoreboard too, and slot 2 must repeat them.
    """

    def build_phase(self):
        self.ap = uvm_analysis_port("ap", self)
        self.env = None
        self.held = None

    def observe(self, pins, sample, captured):
        timebase = pins.timebase
        if timebase.window is None or timebase.window < 0:
            self.held = None
            if timebase.in_reset and not timebase.settled_in_reset():
                return
            if (sample.rx_valid or sample.rx_soft or sample.rx_dec or sample.rx_erasure
                    or sample.seq_state or sample.tx_mode):
                raise BenchError(
                    f"cycle {sample.cycle}: PCS outputs not idle outside a window: valid "
                    f"{sample.rx_valid} soft 0x{sample.rx_soft:X} dec 0x{sample.rx_dec:X} "
                    f"erasure {sample.rx_erasure:X} state {sample.seq_state} mode {sample.tx_mode}")
            return

        window = timebase.window
        held = (sample.rx_soft, sample.rx_dec, sample.rx_erasure, sample.seq_state, sample.tx_mode)
        if timebase.slot == 0:
            self.held = held
            self.env.run.tx_modes[window] = sample.tx_mode
            record = WindowRecord(
                window=window, cycle=sample.cycle,
                pga=unpack(sample.pga, PGA_W), phase_code=sample.phase_code,
                role_master=sample.role_master, seq_state=sample.seq_state,
                tx_mode=sample.tx_mode, rx_valid=sample.rx_valid,
                rx_soft=unpack(sample.rx_soft, SOFT_W, PAIRS, is_signed=True),
                rx_dec=unpack(sample.rx_dec, DEC_W, PAIRS, is_signed=True),
                rx_erasure=unpack(sample.rx_erasure, 1, PAIRS), irq=sample.irq)
            self.ap.write(record)
            return
        if timebase.slot == 1:
            self.ap.write(SecondRecord(
                window=window, cycle=sample.cycle, rx_valid=sample.rx_valid,
                rx_soft=unpack(sample.rx_soft, SOFT_W, PAIRS, is_signed=True),
                rx_dec=unpack(sample.rx_dec, DEC_W, PAIRS, is_signed=True),
                rx_erasure=unpack(sample.rx_erasure, 1, PAIRS)))
            if self.held is not None and held[3:] != self.held[3:]:
                raise BenchError(f"cycle {sample.cycle}: state or transmit mode changed inside "
                                 f"window {window} (slot 1)")
            self.held = held
            return
        if sample.rx_valid:
            raise BenchError(f"cycle {sample.cycle}: pcs_rx_valid_o high in slot {timebase.slot} "
                             f"of window {window}")
        if self.held is not None and held != self.held:
            raise BenchError(f"cycle {sample.cycle}: PCS outputs changed inside window {window} "
                             f"(slot {timebase.slot})")


class PcsAgent(uvm_agent):
    def build_phase(self):
        self.tx_driver = PcsTxDriver("tx_driver", self)
        self.ctrl_driver = PcsCtrlDriver("ctrl_driver", self)
        self.rx_monitor = PcsRxMonitor("rx_monitor", self)
