"""Top-level environment of lor_top."""

import cocotb
from cocotb.triggers import Timer
from pyuvm import uvm_env

from . import regmap
from .afe import AfeAgent, InputMonitor
from .apb import ApbAgent, ApbItem, apb_read, apb_run, apb_write
from .coverage import LorCoverage, sample_reset
from .pcs import PcsAgent
from .pins import BenchError, PinLoop
from .scoreboard import LorScoreboard

EXPORT_STATE = 6
MASTER_EXPORT_WINDOWS = 32
# The datapath leaves soft reset two cycles after the clearing write and
# strobes in its third cycle, so the first strobe is five cycles after the
# cycle in which the write completes.
SOFT_RELEASE_TO_STROBE = 5
# Entry into soft reset goes through the datapath's synchronizer
SOFT_ENTRY_GRACE = 3
# STATUS.DP_READY rises four cycles after the clearing write, so the copy still
# follows a write that completes up to two cycles after it
SOFT_RELEASE_FOLLOWED = 2


class Run:
    """Everything that restarts with the datapath: model, source and histories."""

    def __init__(self, index, source, model, clips=None):
        self.index = index
        self.source = source
        self.model = model
        self.clips = clips
        self.codes = {}
        self.tx_modes = {}
        self.adc = {}
        self.tx = {}
        self.words = {}
        self.afe = {}
        self.pending = []
        self.raised = {}
        self.status_history = {}
        self.states = {}
        self.uncertain = 0
        self.lpi_spans = []
        self.announce_word = None
        self.announce_delay = 4
        self.auto_announce = True
        self.export_seen = None
        self.last_state = 0


class IrqMonitor:
    """irq_o in slot 2 of every window.

    irq_o is a registered copy of |(IRQ_STATUS & IRQ_ENABLE), so it is checked
    against the register contents of the cycle before (slot 1).
    """

    def __init__(self, scoreboard):
        self.scoreboard = scoreboard
        self.expected = None

    def observe(self, pins, sample, captured):
        window = pins.timebase.window
        if window is None or window < 0:
            self.expected = None
        elif pins.timebase.slot == 1:
            self.expected = self.scoreboard.irq_expectation()
        elif pins.timebase.slot == 2 and self.expected is not None:
            self.scoreboard.irq_export.write((window, sample.irq, self.expected))


class LorEnv(uvm_env):
    """Agents around lor_top with the scoreboard and coverage.

    Tests set make_source (a function of the run number returning a word
    source), reduced and optionally make_clips before the run phase.
    """

    def build_phase(self):
        self.apb = ApbAgent("apb", self)
        self.afe = AfeAgent("afe", self)
        self.pcs = PcsAgent("pcs", self)
        self.inputs = InputMonitor("inputs", self)
        self.scoreboard = LorScoreboard("scoreboard", self)
        self.coverage = LorCoverage("coverage", self)
        self.dut = cocotb.top
        self.pins = PinLoop(self.dut)
        self.reduced = True
        self.make_source = None
        self.make_clips = None
        self.run = None
        self.runs = 0
        self.cfg = None
        self.mirror = regmap.RegisterMirror()
        self.soft_release_cycle = None

    def connect_phase(self):
        dut = self.dut
        for component in (self.apb.driver, self.afe.driver, self.pcs.tx_driver,
                          self.pcs.ctrl_driver, self.inputs):
            component.dut = dut
        for component in (self.afe.driver, self.afe.monitor, self.pcs.tx_driver,
                          self.pcs.ctrl_driver, self.pcs.rx_monitor, self.scoreboard):
            component.env = self

        self.inputs.ap.connect(self.scoreboard.word_export)
        self.afe.monitor.ap.connect(self.scoreboard.afe_export)
        self.pcs.rx_monitor.ap.connect(self.scoreboard.window_export)
        self.apb.monitor.ap.connect(self.scoreboard.apb_export)
        self.apb.monitor.setup_ap.connect(self.scoreboard.setup_export)
        self.scoreboard.cov_ap.connect(self.coverage.window_export)
        self.scoreboard.coef_ap.connect(self.coverage.coef_export)
        self.scoreboard.window_hooks.append(self._announce_hook)

        # Transmit words are drawn before the ADC word of the same index
        self.pins.drivers = [self.apb.driver, self.pcs.tx_driver, self.afe.driver,
                             self.pcs.ctrl_driver]
        # irq_o is read before the APB monitor, which applies a write that
        # only takes effect at the end of the cycle
        self.pins.monitors = [self.inputs, self.afe.monitor, self.pcs.rx_monitor,
                              IrqMonitor(self.scoreboard), self.apb.monitor, self]

    # Runs
    def new_run(self):
        from lormodel import Config, RefModel
        if self.cfg is None:
            self.cfg = Config()
        model = RefModel(self.cfg, reduced=self.reduced)
        self.runs += 1
        clips = self.make_clips(self.runs) if self.make_clips else None
        self.run = Run(self.runs, self.make_source(self.runs), model, clips)
        return self.run

    def observe(self, pins, sample, captured):
        if captured == 0 and self.soft_release_cycle is not None:
            expected = self.soft_release_cycle + SOFT_RELEASE_TO_STROBE
            if sample.cycle != expected:
                raise BenchError(f"first strobe after soft reset at cycle {sample.cycle}, "
                                 f"expected {expected}")
            self.soft_release_cycle = None

    # Resets
    async def hard_reset(self, cycles=8, apb_items=None, apb_offset=0, grace=0):
        """Pulls rst_n low for `cycles` cycles. Optional APB items are queued so
        that their setup phase is driven `apb_offset` cycles after the release."""
        await self.pins.write_phase()
        self.dut.rst_n.value = 0
        self.apb.driver.abort()
        sample_reset("hard", self.run.last_state if self.run else 0)
        self.pins.timebase.enter_reset(grace=grace)
        self.cfg = None
        self.mirror = regmap.RegisterMirror()
        self.soft_release_cycle = None
        self.new_run()

        await self.pins.cycles(grace)
        for _ in range(max(cycles - grace, 1)):
            await self.pins.cycles(1)
            sample = self.pins.sample
            if sample.pready:
                raise BenchError(f"cycle {sample.cycle}: pready_o high while rst_n is low")
        release = self.pins.timebase.cycle
        task = None
        if apb_items:
            for item in apb_items:
                item.not_before = release + apb_offset
            task = cocotb.start_soon(apb_run(self.apb.sequencer, apb_items))
        await self.pins.write_phase()
        self.dut.rst_n.value = 1
        self.pins.timebase.leave_reset()
        if task is not None:
            return await task
        return None

    def ctrl_written(self, old, new, record):
        """Follows CTRL.SOFT_RESET from the APB monitor."""
        was = bool(old & regmap.CTRL_SOFT_RESET)
        now = bool(new & regmap.CTRL_SOFT_RESET)
        if now and not was:
            sample_reset("soft", self.run.last_state)
            self.scoreboard.flush_pending()
            self.pins.timebase.enter_reset(grace=SOFT_ENTRY_GRACE)
            self.new_run()
        elif was and not now:
            self.pins.timebase.leave_reset()
            self.soft_release_cycle = record.cycle

    def copy_follows(self, cycle):
        """Whether the datapath's copy takes a write completed in `cycle` at once,
        as it does while STATUS.DP_READY is low. After rst_n no write completes
        that early, so only a soft reset is followed."""
        if self.pins.timebase.in_reset:
            return True
        release = self.soft_release_cycle
        return release is not None and cycle <= release + SOFT_RELEASE_FOLLOWED

    # Data switch
    def _announce_hook(self, run, window, out):
        # Every entry into export, the first and one after each retrain, gets its own announcement
        if out.seq_state != EXPORT_STATE:
            run.export_seen = None
            return
        if run.export_seen is None:
            run.export_seen = window
            run.announce_word = None
        if not run.auto_announce or run.announce_word is not None:
            return
        if window < run.export_seen + run.announce_delay:
            return
        settings = run.model.cfg.settings()
        earliest = window + 1
        # The master role takes no data start in the first 32 windows of export
        if settings.role_master:
            earliest = max(earliest, run.export_seen + MASTER_EXPORT_WINDOWS)
        # The partner counts the deskew depth from index n + 11, so it takes the
        # FIFO depth SKEW + 1 - a_p to meet the switch index at every alignment
        align = regmap.align_of(run.model.cfg.read(regmap.addr_of("ALIGN")))
        depth = [skew + 1 - shift for skew, shift in zip(settings.skew, align)]
        run.announce_word = run.source.announce(run.model.export_dfe(), depth, earliest)
        if run.announce_word <= window:
            raise BenchError(f"announce planned for word {run.announce_word}, already past")

    # Convenience for tests
    async def write(self, name_or_addr, data, strobe=0xF, **kwargs):
        addr = regmap.addr_of(name_or_addr) if isinstance(name_or_addr, str) else name_or_addr
        return await apb_write(self.apb.sequencer, addr, data, strobe, **kwargs)

    async def read(self, name_or_addr, **kwargs):
        addr = regmap.addr_of(name_or_addr) if isinstance(name_or_addr, str) else name_or_addr
        return await apb_read(self.apb.sequencer, addr, **kwargs)

    async def transfers(self, items):
        return await apb_run(self.apb.sequencer, items)

    def idle_inputs(self):
        dut = self.dut
        for name in ("psel_i", "penable_i", "pwrite_i", "paddr_i", "pwdata_i", "pstrb_i",
                     "pprot_i", "pcs_lpi_i", "pcs_data_start_i", "afe_adc_i", "pcs_tx_i"):
            getattr(dut, name).value = 0

    async def start_bench(self, reset_cycles=8):
        """Clock, pin loop and the first hardware reset."""
        self.idle_inputs()
        # Verilator applies an asynchronous reset on its falling edge only, so
        # rst_n starts high and falls before the first clock edge. Every flop
        # and bound checker then leaves its random power-up state at once.
        self.dut.rst_n.value = 1
        await Timer(1, unit="ps")
        self.dut.rst_n.value = 0
        self.new_run()
        await Timer(1, unit="ns")
        self.pins.start()
        # Flops with an asynchronous reset only see a reset that is low from
        # time zero at the first clock edge, so the first cycles are not checked.
        await self.hard_reset(reset_cycles, grace=2)


__all__ = ["ApbItem", "LorEnv", "Run"]
