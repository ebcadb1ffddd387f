"""Coefficient window accesses set up around the first strobe after a reset."""

import cocotb
from lortb import ApbItem, LorTest, RandomSource, regmap, run_uvm_test
from lortb.pins import BenchError
from top_common import FFE_MAIN_TAP, check

SEED = 41
CTRL = regmap.addr_of("CTRL")
STATUS = regmap.addr_of("STATUS")
SOFT = regmap.CTRL_SOFT_RESET
DP_READY = regmap.STATUS_DP_READY

ECHO_BASE = 0x8000
ECHO_STRIDE = 0x400
FFE_BASE = 0xA000
FFE_STRIDE = 0x40
MAIN_TAP_WORD = 0x0010_0000

# Soft reset timing, counted from the cycle in which the clearing write completes
CLEAR_TO_STROBE = 5
# DP_READY is high from the cycle before the first strobe
READY_LEAD = 1
READ_ACCESS_CYCLES = 17
WRITE_ACCESS_CYCLES = 18
ROUND_CYCLES = 12
KINDS = ("echo write", "echo read", "main read")
LAST_OFFSET_AFTER_STROBE = 4


def echo_address(pair, tap):
    return ECHO_BASE + ECHO_STRIDE * pair + 4 * tap


def echo_done(first_strobe, request, tap, write):
    """Completion cycle of a served echo tap access.

    Cycle M is the first from A + 3 on that lies in a window and whose round
    cycle is the tap's (tap mod 12). Window 0 starts in the cycle after the
    first strobe F, so a window cycle c has the round cycle (c - F - 1) mod 12.
    """
    cycle = max(request + 3, first_strobe + 1)
    while (cycle - first_strobe - 1) % ROUND_CYCLES != tap % ROUND_CYCLES:
        cycle += 1
    return cycle + (3 if write else 2)


class PortLog:
    """Strobe, PREADY and the release of rst_n in every cycle, from the pins."""

    def __init__(self, dut):
        self.dut = dut
        self.strobes = []
        self.ready = []
        self.releases = []
        self.in_reset = True

    def observe(self, pins, sample, captured):
        if not int(self.dut.rst_n.value):
            self.in_reset = True
            return
        if self.in_reset:
            self.releases.append(sample.cycle)
            self.in_reset = False
        if sample.strobe:
            self.strobes.append(sample.cycle)
        if sample.pready:
            self.ready.append(sample.cycle)

    def first_strobe(self, after):
        later = [cycle for cycle in self.strobes if cycle > after]
        if not later:
            raise BenchError(f"no strobe after cycle {after}")
        return later[0]

    def csr_ready(self, release, setup):
        return any(release <= cycle < setup for cycle in self.ready)


class FirstStrobeTest(LorTest):
    def configure(self, env):
        env.make_source = lambda run: RandomSource(SEED + run)

    def access(self, kind, offset, lead):
        """Window access for a setup `lead` cycles after the first strobe.

        The write's tap comes up in A + 3 and the read's in A + 14, the latest
        cycle M, so a cycle A taken one cycle late or early moves their completion.
        """
        pair = offset % 4
        first_slot = lead + 3
        if kind == "echo write":
            tap = first_slot % ROUND_CYCLES + ROUND_CYCLES * (offset % 2)
            data = -(0x1234 + 0x31 * offset) & 0xFFFF_FFFF
            return ApbItem(write=True, addr=echo_address(pair, tap), data=data), tap
        if kind == "echo read":
            tap = (first_slot - 1) % ROUND_CYCLES + ROUND_CYCLES * (offset % 2)
            return ApbItem(addr=echo_address(pair, tap)), tap
        return ApbItem(addr=FFE_BASE + FFE_STRIDE * pair + 4 * FFE_MAIN_TAP), None

    async def judge(self, kind, tap, item, record, first, csr_ready):
        """Checks one access against DP_READY in its setup cycle."""
        setup = record.cycle - record.wait_states - 1
        ready = setup >= first - READY_LEAD
        where = (f"{kind} 0x{item.addr:04X} set up in cycle {setup}, first strobe in cycle "
                 f"{first}")
        self.outcomes.append((setup - first, kind, ready, record.wait_states))

        # DP_READY low
        if not ready:
            check(record.slverr, f"{where}: no PSLVERR with DP_READY low")
            check(item.write or record.data == 0, f"{where}: read 0x{record.data:08X}")
            if csr_ready:
                check(record.wait_states == 0, f"{where}: {record.wait_states} wait states")
                self.no_wait_checked += 1
            if item.write:
                back = await self.env.read(item.addr)
                check(not back.slverr and back.data == 0,
                      f"{where}: refused write reads back 0x{back.data:08X}")
            return

        # Served access
        limit = WRITE_ACCESS_CYCLES if item.write else READ_ACCESS_CYCLES
        check(not record.slverr, f"{where}: PSLVERR with DP_READY high")
        check(record.wait_states + 1 <= limit,
              f"{where}: access phase of {record.wait_states + 1} cycles")
        if tap is not None:
            done = echo_done(first, setup + 1, tap, item.write)
            check(record.cycle == done, f"{where}: completed in cycle {record.cycle}, "
                  f"expected {done}")
        if kind == "main read":
            check(record.data == MAIN_TAP_WORD, f"{where}: main tap 0x{record.data:08X}")
        elif kind == "echo read":
            check(record.data == 0, f"{where}: cleared tap 0x{record.data:08X}")
        else:
            back = await self.env.read(item.addr)
            check(not back.slverr and back.data == item.data,
                  f"{where}: wrote 0x{item.data:08X}, reads back 0x{back.data:08X}")
        self.served_before_window += int(setup < first + 1)

    def check_status(self, record, first):
        level = int(record.data & DP_READY != 0)
        expected = int(record.cycle >= first - READY_LEAD)
        check(level == expected, f"STATUS read in cycle {record.cycle}: DP_READY {level}, "
              f"expected {expected} with the first strobe in cycle {first}")
        self.status_reads += 1

    def check_sweep(self, name):
        by_setup = {}
        for lead, kind, ready, waits in self.outcomes:
            by_setup.setdefault(lead, []).append((kind, ready, waits))
        before = {(kind, ready) for kind, ready, _ in by_setup.get(-READY_LEAD, [])}
        check(before == {(kind, True) for kind in KINDS},
              f"{name}: setup in the cycle before the first strobe gave {sorted(before)}")
        refused = [lead for lead, _, ready, _ in self.outcomes if not ready]
        served = [lead for lead, _, ready, _ in self.outcomes if ready]
        check(len(refused) >= 3 * len(KINDS) and len(served) >= 3 * len(KINDS),
              f"{name}: {len(refused)} refused and {len(served)} served accesses")
        check(max(served) >= LAST_OFFSET_AFTER_STROBE, f"{name}: nothing set up after the strobe")
        summary = {}
        for lead, entries in sorted(by_setup.items()):
            waits = max(waits for _, _, waits in entries)
            outcome = "served" if all(ready for _, ready, _ in entries) else "refused"
            summary[lead] = f"{outcome}, up to {waits} wait states"
        self.results[f"{name} setups against the first strobe"] = summary
        self.outcomes = []

    async def start(self):
        env = self.env
        self.log = PortLog(env.dut)
        self.outcomes = []
        self.served_before_window = 0
        self.no_wait_checked = 0
        self.status_reads = 0
        env.pins.monitors.append(self.log)
        await env.start_bench()
        await env.pins.until_window(4)


class SoftRelease(FirstStrobeTest):
    """Setups from the cycle after the clearing write to past the first strobe."""

    async def released(self, item, offset):
        """Soft reset, then item set up `offset` cycles after the clearing write completes."""
        env = self.env
        await env.write(CTRL, SOFT)
        await env.pins.cycles(8)
        start = env.pins.timebase.cycle + 2
        item.not_before = start + 1 + offset
        clear, record = await env.transfers([ApbItem(write=True, addr=CTRL, data=0,
                                                     not_before=start), item])
        release = clear.cycle
        check(release == start + 1, f"clearing write set up in cycle {start} completed in "
              f"cycle {release}")
        setup = record.cycle - record.wait_states - 1
        check(setup == release + offset, f"{item} set up in cycle {setup}, planned "
              f"{release + offset}")
        await env.pins.until_window(4)
        first = self.log.first_strobe(release)
        check(first == release + CLEAR_TO_STROBE, f"first strobe in cycle {first}, clearing "
              f"write completed in cycle {release}")
        return record, first

    async def body(self):
        await self.start()
        for offset in range(1, CLEAR_TO_STROBE + LAST_OFFSET_AFTER_STROBE + 1):
            for kind in KINDS:
                item, tap = self.access(kind, offset, offset - CLEAR_TO_STROBE)
                record, first = await self.released(item, offset)
                await self.judge(kind, tap, item, record, first, csr_ready=True)
            record, first = await self.released(ApbItem(addr=STATUS), offset)
            self.check_status(record, first)
        self.check_sweep("soft reset")
        self.results["served before window 0, refused without wait, STATUS reads"] = (
            self.served_before_window, self.no_wait_checked, self.status_reads)


class HardRelease(FirstStrobeTest):
    """Setups from the cycle in which rst_n rises to past the first strobe.

    The documents give no count from rst_n to the first strobe, so the lead is
    measured on the first reset and every later reset must repeat it.
    """

    async def released(self, item, offset):
        env = self.env
        records = await env.hard_reset(6, [item], apb_offset=offset)
        record = records[0]
        release = self.log.releases[-1]
        setup = record.cycle - record.wait_states - 1
        check(setup == release + offset, f"{item} set up in cycle {setup}, planned "
              f"{release + offset}")
        await env.pins.until_window(4)
        first = self.log.first_strobe(release)
        check(first - release == self.lead, f"first strobe {first - release} cycles after "
              f"rst_n rose, {self.lead} after the first reset")
        return record, first, self.log.csr_ready(release, setup)

    async def body(self):
        await self.start()
        release = self.log.releases[-1]
        self.lead = self.log.first_strobe(release) - release
        for offset in range(self.lead + LAST_OFFSET_AFTER_STROBE + 1):
            for kind in KINDS:
                item, tap = self.access(kind, offset, offset - self.lead)
                record, first, csr_ready = await self.released(item, offset)
                await self.judge(kind, tap, item, record, first, csr_ready)
            record, first, _ = await self.released(ApbItem(addr=STATUS), offset)
            self.check_status(record, first)
        self.check_sweep("rst_n")
        self.results["rst_n to first strobe"] = self.lead
        self.results["served before window 0, refused without wait, STATUS reads"] = (
            self.served_before_window, self.no_wait_checked, self.status_reads)


@cocotb.test()
async def first_strobe_soft(dut):
    await run_uvm_test(SoftRelease)


@cocotb.test()
async def first_strobe_hard(dut):
    await run_uvm_test(HardRelease)
