"""Scoreboard: the design against the bit-exact model in every window."""

import time

import numpy as np
from pyuvm import uvm_analysis_port, uvm_component, uvm_subscriber

from . import regmap
from .pins import BenchError, SecondRecord

COMPARED_FIELDS = ("pga", "phase_code", "role_master", "seq_state", "tx_mode", "rx_valid",
                   "rx_soft", "rx_dec", "rx_erasure")
SECOND_FIELDS = ("rx_valid", "rx_soft", "rx_dec", "rx_erasure")
IRQ_STATUS = regmap.addr_of("IRQ_STATUS")
IRQ_ENABLE = regmap.addr_of("IRQ_ENABLE")
CTRL = regmap.addr_of("CTRL")
STATUS_ADDRS = [regmap.addr_of(name) for name in sorted(regmap.STATUS_NAMES)]


def _imp(name, parent, function):
    return uvm_subscriber.uvm_AnalysisImp(name, parent, function)


TRACE_SPAN = 5
TRACE_STREAMS = ("adc", "ec", "nx", "xf", "s", "e", "v", "x", "mode", "qualify", "impulse",
                 "soft", "dec", "erasure")


def format_debug(debug):
    # The model fills its streams in on first access, and old ones may be gone
    for key in getattr(debug, "STREAMS", ()):
        try:
            debug[key]
        except (KeyError, AttributeError, IndexError):
            pass
    lines = []
    for key, value in debug.items():
        if isinstance(value, np.ndarray):
            value = value.tolist()
        lines.append(f"    {key}: {value}")
    return "\n".join(lines)


class LorScoreboard(uvm_component):
    def build_phase(self):
        self.word_export = _imp("word_export", self, self.write_word)
        self.window_export = _imp("window_export", self, self.write_window)
        self.afe_export = _imp("afe_export", self, self.write_afe)
        self.apb_export = _imp("apb_export", self, self.write_apb)
        self.irq_export = _imp("irq_export", self, self.write_irq)
        self.setup_export = _imp("setup_export", self, self.write_setup)
        self.cov_ap = uvm_analysis_port("cov_ap", self)
        self.coef_ap = uvm_analysis_port("coef_ap", self)
        self.env = None
        self.windows_compared = 0
        self.reads_checked = 0
        self.writes_checked = 0
        self.coef_checked = 0
        self.coef_pending = None
        self.csr_ready = False
        self.second_reads = 0
        self.seconds_compared = 0
        self.window_hooks = []
        self.last_out = None
        self.started = time.monotonic()

    def end_of_elaboration_phase(self):
        self.env.pins.monitors.append(self)

    # Inputs
    def write_word(self, record):
        self.env.run.words[record.index] = record

    def write_afe(self, item):
        _, window, pga, phase_code, role = item
        self.env.run.afe[window] = (pga, phase_code, role)

    def write_window(self, record):
        if isinstance(record, SecondRecord):
            self._compare_second(record)
            return
        run = self.env.run
        window = record.window
        word = run.words.pop(window, None)
        afe = run.afe.pop(window, None)
        if word is None or afe is None:
            raise BenchError(f"window {window}: word or AFE codes never seen")

        self._apply_pending(run, window)
        model = run.model
        if model.window != window:
            raise BenchError(f"model is at window {model.window}, design at window {window}")
        # Every event pulse of the window counts, also one whose bit is already set,
        # because a W1C in the same cycle leaves such a bit set too
        cfg = self.env.cfg
        pulses = []
        cfg.raise_irq = lambda bits: (pulses.append(bits), type(cfg).raise_irq(cfg, bits))
        try:
            out = model.step(word.adc, word.tx, lpi=word.lpi, data_start=word.data_start)
        finally:
            del cfg.raise_irq
        run.status_history[window] = {addr: model.cfg.read(addr) for addr in STATUS_ADDRS}
        run.status_history.pop(window - 8, None)
        raised = 0
        for bits in pulses:
            raised |= bits
        run.raised[window] = raised & regmap.IRQ_BITS

        seen = {
            "pga": afe[0], "phase_code": afe[1], "role_master": afe[2],
            "seq_state": record.seq_state, "tx_mode": record.tx_mode,
            "rx_valid": record.rx_valid, "rx_soft": record.rx_soft,
            "rx_dec": record.rx_dec, "rx_erasure": record.rx_erasure,
        }
        for name in COMPARED_FIELDS:
            expected = out[name]
            if isinstance(expected, (list, tuple, np.ndarray)):
                expected = [int(v) for v in expected]
            else:
                expected = int(expected)
            if seen[name] != expected:
                raise BenchError(
                    f"{run.source.name}: window {window} (cycle {record.cycle}) field {name}: "
                    f"expected {expected}, seen {seen[name]}\n  model internals:\n"
                    f"{format_debug(out.debug)}{self._lane_trace(run, window, name, seen[name], expected)}")
        self.windows_compared += 1
        if self.windows_compared % 1000 == 0:
            self.logger.info(f"{self.windows_compared} windows compared, state {out.seq_state}, "
                             f"{time.monotonic() - self.started:.0f} s")
        self.last_out = out
        run.last_state = out.seq_state
        run.states[window] = out.seq_state
        run.states.pop(window - 64, None)
        self.cov_ap.write((run, record, word, out, raised))
        for hook in list(self.window_hooks):
            hook(run, window, out)

    def _compare_second(self, record):
        """Slot 1 against the model's second read of the same window."""
        out = self.last_out
        window = record.window
        if out is None or self.env.run.model.window != window + 1:
            return
        for name in SECOND_FIELDS:
            expected = out["rx_second_" + name[3:]]
            expected = [int(v) for v in expected] if isinstance(expected, (list, tuple)) else int(expected)
            seen = getattr(record, name)
            if seen != expected:
                raise BenchError(f"{self.env.run.source.name}: window {window} slot 1 (cycle "
                                 f"{record.cycle}) field {name}: expected {expected}, seen {seen}")
        self.seconds_compared += 1
        if out["rx_second_valid"]:
            self.second_reads += 1

    @staticmethod
    def _lane_trace(run, window, name, seen, expected):
        """Streams of the symbol index behind a wrong receive output."""
        if not name.startswith("rx_") or name == "rx_valid":
            return ""
        settings = run.model.cfg.settings()
        lines = []
        for lane in range(4):
            if seen[lane] == expected[lane]:
                continue
            pair = settings.pair_map[lane]
            index = window - 12 - settings.skew[pair]
            lines.append(f"  lane {lane} is pair {pair} (polarity {settings.polarity[lane]}), "
                         f"index {index}:")
            for stream in TRACE_STREAMS:
                ring = getattr(run.model, stream, None)
                if ring is None or not hasattr(ring, "data"):
                    continue
                # Back to the index under the FFE main tap, which feeds this soft value
                values = [int(ring[n][pair]) for n in range(index - TRACE_SPAN, index + 1)]
                lines.append(f"    {stream}[{index - TRACE_SPAN}..{index}]: {values}")
        return "\n" + "\n".join(lines)

    def _apply_pending(self, run, window):
        keep = []
        for effective, addr, data, strobe in run.pending:
            if effective <= window:
                self.env.cfg.write(addr, data, strobe)
            else:
                keep.append((effective, addr, data, strobe))
        run.pending = keep

    def flush_pending(self):
        run = self.env.run
        for _, addr, data, strobe in run.pending:
            self.env.cfg.write(addr, data, strobe)
        run.pending = []

    # Interrupt level
    def irq_expectation(self):
        """Level that |(IRQ_STATUS & IRQ_ENABLE) has in the current cycle, or None
        while an event and a W1C of the same bit leave it open."""
        enable = self.env.mirror.read(IRQ_ENABLE)
        if self.env.run.uncertain & enable:
            return None
        return int(self.expected_irq_status() & enable != 0)

    def write_irq(self, item):
        window, level, want = item
        if want is None or level == want:
            return
        states = [self.env.run.states.get(w) for w in range(window - 3, window + 1)]
        raise BenchError(f"window {window} slot 2: irq_o {level}, expected {want} from the "
                         f"registers in slot 1 (IRQ_STATUS 0x{self.expected_irq_status():X}, "
                         f"IRQ_ENABLE 0x{self.env.mirror.read(IRQ_ENABLE):X}, states of "
                         f"windows {window - 3} to {window}: {states})")

    def expected_irq_status(self):
        return self.env.cfg.irq_status & regmap.IRQ_BITS

    # Coefficient window
    def write_setup(self, item):
        """Hands a window access to the model in its setup cycle. The request
        itself is taken in the first access cycle (cycle A), one cycle later."""
        apb_item, _, window, slot = item
        self.coef_pending = None
        addr = apb_item.addr & 0xFFFC
        if addr < regmap.COEF_BASE:
            return
        env = self.env
        run = env.run
        timebase = env.pins.timebase
        if timebase.in_reset:
            self.coef_pending = ("reset", run, timebase.settled_in_reset())
            return
        # DP_READY rises in the cycle before the first strobe. The strobe is seen
        # only in cycle A, so an access set up before it is decided there.
        if window is None:
            self.coef_pending = ("early", run, (apb_item, timebase.cycle, self.csr_ready))
            return
        ref_pair = env.mirror.read(CTRL) >> 4 & 3
        request_window, request_slot = (window + 1, 0) if slot == 2 else (window, slot + 1)

        # PAIR_MAP is the one of the configuration copy held in the window of cycle A.
        # The model holds the copy of the window it stepped last, so we add the pending
        # writes that take effect by the window of cycle A.
        pair_map_addr = regmap.addr_of("PAIR_MAP")
        pair_map = env.cfg.read(pair_map_addr)
        for effective, written, data, strobe in run.pending:
            if written == pair_map_addr and effective <= request_window:
                mask = regmap.BY_ADDR[written].mask & regmap.strobe_mask(strobe)
                pair_map = pair_map & ~mask | data & mask

        access = run.model.coef_request(
            addr, apb_item.write, apb_item.data, window=request_window, slot=request_slot,
            strobe=apb_item.strobe,
            pair_map=tuple(pair_map >> (2 * lane) & 3 for lane in range(4)), ref_pair=ref_pair)
        self.coef_pending = ("served", run, (access, access.slot_window))

    def _decide_early(self):
        _, run, (apb_item, setup, csr_ready) = self.coef_pending
        if self.env.pins.timebase.first_strobe == setup + 1:
            # The setup cycle is slot 1 of window -1 in the model's count of cycles
            self.write_setup((apb_item, setup, -1, 1))
        else:
            self.coef_pending = ("not ready", run, csr_ready)

    def observe(self, pins, sample, captured):
        if not int(self.env.dut.rst_n.value):
            self.csr_ready = False
            return
        self.csr_ready |= bool(sample.pready)
        pending = self.coef_pending
        if pending and pending[0] == "early" and pins.timebase.cycle == pending[2][1] + 1:
            self._decide_early()

    def _check_coef(self, record, addr):
        if self.coef_pending[0] == "early":
            self._decide_early()
        kind, run, detail = self.coef_pending
        self.coef_pending = None
        where = (f"APB {'write' if record.write else 'read'} 0x{addr:04X} completed at cycle "
                 f"{record.cycle} (window {record.window} slot {record.slot})")
        if kind == "not ready":
            if not record.slverr or (not record.write and record.data):
                raise BenchError(f"{where}: PSLVERR {record.slverr} data 0x{record.data:08X} "
                                 "with DP_READY low in the setup cycle, expected PSLVERR and 0")
            # Before lor_csr has left its own reset PREADY is low anyway
            if detail and record.wait_states:
                raise BenchError(f"{where}: {record.wait_states} wait states with DP_READY low "
                                 "in the setup cycle, expected none")
            self.coef_checked += 1
            return
        if kind == "reset" or run is not self.env.run:
            if not record.slverr or (not record.write and record.data):
                raise BenchError(f"{where}: PSLVERR {record.slverr} data 0x{record.data:08X} "
                                 "with the datapath in reset, expected PSLVERR and 0")
            if kind == "reset" and detail and record.wait_states:
                raise BenchError(f"{where}: {record.wait_states} wait states in reset, expected none")
            self.coef_checked += 1
            return

        access, slot_window = detail
        done = 3 * record.window + record.slot
        if record.slverr != int(access.err):
            raise BenchError(f"{where}: PSLVERR {record.slverr}, expected {int(access.err)}")
        if done != access.done:
            raise BenchError(f"{where}: expected completion in window {access.done // 3} slot "
                             f"{access.done % 3}, request in cycle {access.request}, tap slot "
                             f"in cycle {access.slot_cycle}")
        if not record.write:
            expected = 0 if access.err else access.rdata
            if expected is None:
                raise BenchError(f"{where}: the model has not served the read yet")
            if record.data != expected:
                raise BenchError(f"{where}: read 0x{record.data:08X}, expected 0x{expected:08X} "
                                 f"({access.target})")
        self.coef_checked += 1
        self.coef_ap.write((run, access, slot_window))

    # APB
    def write_apb(self, record):
        env = self.env
        run = env.run
        addr = record.addr & 0xFFFF
        if addr >= regmap.COEF_BASE:
            if self.coef_pending is None:
                raise BenchError(f"APB access 0x{addr:04X} at cycle {record.cycle} without a setup phase")
            self._check_coef(record, addr)
            return
        mapped = regmap.is_mapped(addr)
        if record.slverr != int(not mapped):
            raise BenchError(f"APB {'write' if record.write else 'read'} 0x{addr:04X} at cycle "
                             f"{record.cycle}: PSLVERR {record.slverr}, expected {int(not mapped)}")
        if not mapped:
            return
        reg = regmap.BY_ADDR[addr & 0xFFFC]

        if record.write:
            self.writes_checked += 1
            if reg.access == "RO":
                return
            old = env.mirror.read(reg.addr)
            env.mirror.write(reg.addr, record.data, record.strobe)
            if reg.addr == IRQ_STATUS:
                cleared = record.data & regmap.strobe_mask(record.strobe) & regmap.IRQ_BITS
                if record.window is not None and cleared & run.raised.get(record.window, 0):
                    run.uncertain |= cleared & run.raised[record.window]
                else:
                    run.uncertain &= ~cleared
                env.cfg.write(reg.addr, record.data, record.strobe)
                return
            if env.copy_follows(record.cycle):
                env.cfg.write(reg.addr, record.data, record.strobe)
                run.model.follow_copy()
            else:
                effective = env.pins.timebase.effective_window(record.window, record.slot)
                run.pending.append((effective, reg.addr, record.data, record.strobe))
            if reg.addr == CTRL:
                env.ctrl_written(old, env.mirror.read(reg.addr), record)
            return

        self.reads_checked += 1
        expected, mask = self._expected_read(reg, record)
        if expected is None:
            self.reads_checked -= 1
            return
        if (record.data ^ expected) & mask:
            near = [window for window, values in sorted(self.env.run.status_history.items())
                    if values.get(reg.addr) == record.data]
            raise BenchError(f"APB read {reg.name} at cycle {record.cycle} (window {record.window} "
                             f"slot {record.slot}): 0x{record.data:08X}, expected 0x{expected:08X} "
                             f"(mask 0x{mask:08X}); the model holds the value seen in windows {near}")

    def _expected_read(self, reg, record):
        env = self.env
        run = env.run
        timebase = env.pins.timebase
        full = 0xFFFF_FFFF
        if reg.name == "IRQ_STATUS":
            mask = full & ~run.uncertain
            if record.window is not None and record.slot != 2:
                mask &= ~run.raised.get(record.window, 0)
            return self.expected_irq_status(), mask
        if reg.name not in regmap.STATUS_NAMES:
            return env.mirror.read(reg.addr), full
        if timebase.in_reset:
            if not timebase.settled_in_reset():
                return None, 0
            if reg.name == "STATUS":
                return 0, full
            return run.model.cfg.read(reg.addr), full
        if record.window is None or record.window < 0:
            mask = full & ~regmap.STATUS_DP_READY if reg.name == "STATUS" else full
            return run.model.cfg.read(reg.addr), mask
        if run.model.window != record.window + 1:
            raise BenchError(f"status read in window {record.window} but the model is at "
                             f"window {run.model.window}")
        return run.model.cfg.read(reg.addr), full
