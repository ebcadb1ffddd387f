"""APB4 agent driven cycle by cycle from the pin loop."""

from cocotb.triggers import Event
from pyuvm import (uvm_agent, uvm_analysis_port, uvm_driver, uvm_monitor, uvm_sequence,
                   uvm_sequence_item, uvm_sequencer)

from .pins import ApbRecord


class ApbItem(uvm_sequence_item):
    """One transfer. finish_slot asks for completion at the edge ending that slot,
    and not_before holds the setup phase back until the given cycle."""

    def __init__(self, name="apb_item", write=False, addr=0, data=0, strobe=0xF, prot=0,
                 finish_slot=None, not_before=None):
        super().__init__(name)
        self.write = write
        self.addr = addr
        self.data = data
        self.strobe = strobe if write else 0
        self.prot = prot
        self.finish_slot = finish_slot
        self.not_before = not_before
        self.record = None
        self.finished = Event()

    def __str__(self):
        kind = "write" if self.write else "read"
        return f"APB {kind} 0x{self.addr:04X} data 0x{self.data:08X} strobe {self.strobe:X}"


class ApbDriver(uvm_driver):
    def build_phase(self):
        self.current = None
        self.phase = "idle"
        self.dut = None

    async def run_phase(self):
        while True:
            item = await self.seq_item_port.get_next_item()
            self.current = item
            await item.finished.wait()
            self.seq_item_port.item_done()

    def _ready_to_start(self, pins):
        item = self.current
        if item is None:
            return False
        if item.not_before is not None and pins.timebase.cycle < item.not_before:
            return False
        if item.finish_slot is None:
            return True
        slot = pins.timebase.next_slot()
        return slot is not None and (slot + 1) % 3 == item.finish_slot

    def drive(self, pins):
        dut = self.dut
        if self.phase == "setup":
            dut.penable_i.value = 1
            self.phase = "access"
        elif self.phase in ("idle", "done"):
            if self.phase == "done":
                self.phase = "idle"
            if self._ready_to_start(pins):
                item = self.current
                dut.paddr_i.value = item.addr
                dut.pwrite_i.value = int(item.write)
                dut.pwdata_i.value = item.data if item.write else 0
                dut.pstrb_i.value = item.strobe
                dut.pprot_i.value = item.prot
                dut.psel_i.value = 1
                dut.penable_i.value = 0
                self.phase = "setup"
            else:
                dut.psel_i.value = 0
                dut.penable_i.value = 0

    def transfer_done(self, record):
        item = self.current
        item.record = record
        self.current = None
        self.phase = "done"
        item.finished.set()

    def abort(self):
        """Drops the transfer in flight, used when rst_n falls."""
        self.phase = "idle"
        self.dut.psel_i.value = 0
        self.dut.penable_i.value = 0


class ApbMonitor(uvm_monitor):
    """Publishes every transfer at the cycle in which it completes."""

    def build_phase(self):
        self.ap = uvm_analysis_port("ap", self)
        self.setup_ap = uvm_analysis_port("setup_ap", self)
        self.driver = None
        self.wait_states = 0

    def observe(self, pins, sample, captured):
        driver = self.driver
        if driver.phase == "setup":
            timebase = pins.timebase
            self.setup_ap.write((driver.current, timebase.cycle, timebase.window, timebase.slot))
            return
        if driver.phase != "access":
            self.wait_states = 0
            return
        if not sample.pready:
            self.wait_states += 1
            return
        item = driver.current
        timebase = pins.timebase
        record = ApbRecord(write=item.write, addr=item.addr,
                           data=item.data if item.write else sample.prdata,
                           strobe=item.strobe, prot=item.prot, slverr=sample.pslverr,
                           cycle=timebase.cycle, window=timebase.window, slot=timebase.slot,
                           wait_states=self.wait_states)
        self.wait_states = 0
        self.ap.write(record)
        driver.transfer_done(record)


class ApbAgent(uvm_agent):
    def build_phase(self):
        self.sequencer = uvm_sequencer("sequencer", self)
        self.driver = ApbDriver("driver", self)
        self.monitor = ApbMonitor("monitor", self)

    def connect_phase(self):
        self.driver.seq_item_port.connect(self.sequencer.seq_item_export)
        self.monitor.driver = self.driver


class ApbTransfers(uvm_sequence):
    """Runs a list of items in order and keeps their results."""

    def __init__(self, items, name="apb_transfers"):
        super().__init__(name)
        self.items = list(items)

    async def body(self):
        for item in self.items:
            await self.start_item(item)
            await self.finish_item(item)


async def apb_run(sequencer, items):
    sequence = ApbTransfers(items)
    await sequence.start(sequencer)
    return [item.record for item in sequence.items]


async def apb_write(sequencer, addr, data, strobe=0xF, **kwargs):
    records = await apb_run(sequencer, [ApbItem(write=True, addr=addr, data=data,
                                                strobe=strobe, **kwargs)])
    return records[0]


async def apb_read(sequencer, addr, **kwargs):
    records = await apb_run(sequencer, [ApbItem(write=False, addr=addr, **kwargs)])
    return records[0]
