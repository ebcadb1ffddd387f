"""AFE agent: ADC words from the closed loop, PGA and phase codes back."""

from pyuvm import uvm_agent, uvm_analysis_port, uvm_driver, uvm_monitor

from .pins import ADC_W, PAIRS, PGA_RESET, PGA_W, TX_W, BenchError, WordRecord, pack, unpack

AFE_CODE_LATENCY = 4


class AfeDriver(uvm_driver):
    """Drives word n in slot 1 of window n - 1 (or during reset for word 0),
    with the codes that the design held in window n - 4."""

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
        if word <= self.driven_word:
            return
        if word > 0 and timebase.next_slot() != 1:
            return
        if word > 0 and word - 1 > self.driven_word:
            raise BenchError(f"AFE driver skipped word {word - 1}")

        codes_window = word - AFE_CODE_LATENCY
        if codes_window >= 0:
            pga, phase_code = run.codes[codes_window]
        else:
            pga, phase_code = [PGA_RESET] * PAIRS, 0
        words = run.source.adc(word, pga, phase_code)
        if run.clips is not None:
            words = run.clips.apply(words, word)
        run.adc[word] = words
        run.codes.pop(codes_window - 4, None)
        if word > 64:
            run.adc.pop(word - 64, None)
        self.dut.afe_adc_i.value = pack(words, ADC_W)
        self.driven_word = word


class AfeMonitor(uvm_monitor):
    """Codes and role of every window, and reset values while in reset."""

    def build_phase(self):
        self.ap = uvm_analysis_port("ap", self)
        self.env = None
        self.held = None

    def observe(self, pins, sample, captured):
        timebase = pins.timebase
        codes = (sample.pga, sample.phase_code)
        if timebase.window is None or timebase.window < 0:
            entering_reset = timebase.in_reset and not timebase.settled_in_reset()
            if not entering_reset:
                if sample.pga != pack([PGA_RESET] * PAIRS, PGA_W) or sample.phase_code != 0:
                    raise BenchError(f"cycle {sample.cycle}: codes {unpack(sample.pga, PGA_W)} "
                                     f"phase {sample.phase_code} outside a window, expected reset values")
            self.held = None
            return
        if timebase.slot == 0:
            self.held = codes + (sample.role_master,)
            pga = unpack(sample.pga, PGA_W)
            self.env.run.codes[timebase.window] = (pga, sample.phase_code)
            self.ap.write(("afe", timebase.window, pga, sample.phase_code, sample.role_master))
        elif self.held is not None and codes + (sample.role_master,) != self.held:
            raise BenchError(f"cycle {sample.cycle}: AFE codes changed inside window "
                             f"{timebase.window} (slot {timebase.slot})")


class InputMonitor(uvm_monitor):
    """Words at the ADC and PCS inputs in every strobe cycle."""

    def build_phase(self):
        self.ap = uvm_analysis_port("ap", self)
        self.dut = None

    def observe(self, pins, sample, captured):
        if captured is None:
            return
        dut = self.dut
        adc = unpack(int(dut.afe_adc_i.value), ADC_W, is_signed=True)
        tx = unpack(int(dut.pcs_tx_i.value), TX_W, is_signed=True)
        record = WordRecord(index=captured, adc=adc, tx=tx, lpi=int(dut.pcs_lpi_i.value),
                            data_start=int(dut.pcs_data_start_i.value), cycle=sample.cycle)
        self.ap.write(record)


class AfeAgent(uvm_agent):
    def build_phase(self):
        self.driver = AfeDriver("driver", self)
        self.monitor = AfeMonitor("monitor", self)
