"""PSLVERR cycle by cycle, and the role output against the configuration copy."""

import random
import re
from pathlib import Path

import cocotb
from lortb import ApbItem, LorTest, RandomSource, regmap, run_uvm_test
from lortb.pins import BenchError
from top_common import FFE_MAIN_TAP, FFE_PRECURSOR, check

INTERFACE = Path(__file__).resolve().parents[2] / "doc" / "interface.rst"
SEED = 31
COEF_BASE = 0x8000
CTRL = 0x0004
CTRL_MASK = 0x37
SOFT_RESET = 1 << 1
ROLE_MASTER = 1 << 2
REF_PAIR_SHIFT = 4
SLOTS = 3
ROUND_PHASES = 4

# DP_READY around a soft reset, counted from the cycle in which the CTRL write completes
SOFT_SET_TO_LOW = 2
SOFT_CLEAR_TO_HIGH = 4
# After rst_n rises DP_READY is low for at least two cycles whatever the
# synchronizer depth, and then high from the cycle before the first strobe
HARD_RELEASE_LOW = 2

# Access cycles of an errored transfer, from cycle A
NO_WAIT = 1
REFUSED_CYCLES = 3

# Window blocks of the reduced build: base, stride, blocks, first tap, taps
WINDOW_BLOCKS = {
    "echo": (0x8000, 0x400, 4, 0, 32),
    "next": (0x9000, 0x100, 12, 0, 12),
    "ffe": (0xA000, 0x40, 4, 0, 16),
    "dfe": (0xA100, 0x80, 4, 1, 24),
}


def documented_registers():
    """Word addresses of the plain registers, from the register map of interface.rst."""
    text = INTERFACE.read_text()
    table = text[text.index("Register map\n"):text.index("\nInterrupts\n")]
    addresses = set()
    for addr, per_pair in re.findall(r"^   \* - (0x[0-9A-Fa-f]{4})( \+ 4p)?\n     - \w+\n",
                                     table, re.M):
        for pair in range(4 if per_pair else 1):
            addresses.add(int(addr, 16) + 4 * pair)
    return addresses


def window_tap(addr):
    """(block, number, tap) behind a window address, None outside every block."""
    for block, (base, stride, blocks, first, taps) in WINDOW_BLOCKS.items():
        number, offset = divmod(addr - base, stride)
        if 0 <= number < blocks and offset >> 2 < taps:
            return block, number, first + (offset >> 2)
    return None


def window_address(block, number, tap):
    base, stride, _, first, _ = WINDOW_BLOCKS[block]
    return base + stride * number + 4 * (tap - first)


def documented_error(addr, write, strobe, ref_pair, dp_ready, plain):
    """Reason for PSLVERR that the documents give, None for a transfer without error."""
    addr &= 0xFFFC
    if addr < COEF_BASE:
        return None if addr in plain else "unmapped register"
    if not dp_ready:
        return "datapath not ready"
    tap = window_tap(addr)
    if tap is None:
        return "outside the window blocks"
    if write and strobe != 0xF:
        return "partial strobe"
    block, number, index = tap
    if write and block == "ffe" and index == FFE_MAIN_TAP:
        return "FFE main tap"
    if write and block == "ffe" and index == FFE_PRECURSOR and number == ref_pair:
        return "pinned precursor"
    return None


class Transfer:
    def __init__(self, setup, addr, write, strobe, data):
        self.setup = setup
        self.addr = addr & 0xFFFC
        self.write = write
        self.strobe = strobe
        self.data = data
        self.reason = None
        self.served = False
        self.access_cycles = 0
        self.csr_ready = False
        self.done = None

    def __str__(self):
        kind = "write" if self.write else "read"
        return f"{kind} 0x{self.addr:04X} strobe {self.strobe:X} with setup in cycle {self.setup}"


class ErrorMonitor:
    """Follows every APB transfer from the pins and checks PSLVERR in every cycle.

    The error of each transfer is predicted from the register map, the window
    blocks, CTRL.REF_PAIR as this monitor has seen it written, and DP_READY
    from the documented reset timing. No expectation comes from the design or
    the model.
    """

    def __init__(self, env):
        self.env = env
        self.dut = env.dut
        self.plain = documented_registers()
        self.armed = False
        self.reset_low = True
        self.ctrl = 0
        self.csr_ready = False
        self.await_strobe = False
        # DP_READY change points (cycle, level), level None where the documents give none
        self.dp_ready = []
        self.transfer = None
        self.last_done = None
        self.transfers = []
        self.high_cycles = 0
        self.checked_cycles = 0
        self.back_to_back = 0
        self.idle_gaps = 0
        self.waited_without_error = 0

    def dp_level(self, cycle):
        level, latest = False, None
        for start, value in self.dp_ready:
            if start <= cycle and (latest is None or start >= latest):
                level, latest = value, start
        return level

    def window_dp_ready(self, cycle, transfer):
        level = self.dp_level(cycle)
        if level is None:
            raise BenchError(f"{transfer}: cycle {cycle} lies where the documents do not give "
                             "DP_READY, so the stimulus must not place a window access there")
        return level

    def observe(self, pins, sample, captured):
        dut = self.dut
        cycle = sample.cycle
        rst_n = int(dut.rst_n.value)
        if not self.armed:
            if not rst_n:
                return
            self.armed = True

        # Reset
        if not rst_n:
            if not self.reset_low:
                self.reset_low = True
                self.transfer = None
                self.dp_ready.append((cycle, False))
            check(not sample.pslverr, f"cycle {cycle}: PSLVERR high while rst_n is low")
            self.checked_cycles += 1
            return
        if self.reset_low:
            self.reset_low = False
            self.ctrl = 0
            self.csr_ready = False
            self.await_strobe = True
            self.dp_ready += [(cycle, False), (cycle + HARD_RELEASE_LOW, None)]
        if self.await_strobe and sample.strobe:
            self.await_strobe = False
            self.dp_ready.append((cycle - 1, True))

        psel = int(dut.psel_i.value)
        penable = int(dut.penable_i.value)
        last = psel and penable and sample.pready
        transfer = self.transfer
        if psel and not penable:
            if transfer is not None and transfer.done is None:
                raise BenchError(f"cycle {cycle}: setup phase while {transfer} is in flight")
            transfer = Transfer(cycle, int(dut.paddr_i.value), bool(int(dut.pwrite_i.value)),
                                int(dut.pstrb_i.value), int(dut.pwdata_i.value))
            transfer.csr_ready = self.csr_ready
            dp_ready = True
            if transfer.addr >= COEF_BASE:
                dp_ready = self.window_dp_ready(cycle, transfer)
            transfer.reason = documented_error(transfer.addr, transfer.write, transfer.strobe,
                                               self.ctrl >> REF_PAIR_SHIFT & 3, dp_ready,
                                               self.plain)
            transfer.served = transfer.addr >= COEF_BASE and transfer.reason is None
            if self.last_done is not None:
                if cycle == self.last_done + 1:
                    self.back_to_back += 1
                else:
                    self.idle_gaps += 1
            self.transfer = transfer
        elif psel:
            if transfer is None or transfer.done is not None:
                raise BenchError(f"cycle {cycle}: access phase without a setup phase")
            transfer.access_cycles += 1
            # The transfer ends in the first cycle with DP_READY low when the
            # datapath enters reset before lor_lms answers
            if transfer.served and not self.window_dp_ready(cycle, transfer):
                transfer.served = False
                transfer.reason = "datapath reset before the answer"
                check(last, f"cycle {cycle}: {transfer} still waits with DP_READY low")
            if last:
                self.complete(transfer, cycle, sample)
        elif penable:
            raise BenchError(f"cycle {cycle}: PENABLE high with PSEL low")

        if sample.pready and not (psel and penable):
            self.csr_ready = True
        if not last:
            check(not sample.pslverr, f"cycle {cycle}: PSLVERR high outside the last cycle of a "
                  f"transfer (PSEL {psel} PENABLE {penable} PREADY {sample.pready})")
        self.high_cycles += sample.pslverr
        self.checked_cycles += 1

    def complete(self, transfer, cycle, sample):
        expected = transfer.reason is not None
        check(sample.pslverr == expected, f"cycle {cycle}: {transfer} ended with PSLVERR "
              f"{sample.pslverr}, expected {int(expected)} ({transfer.reason or 'no error'})")
        if transfer.csr_ready:
            if transfer.reason in ("FFE main tap", "pinned precursor"):
                cycles = REFUSED_CYCLES
            elif transfer.reason == "datapath reset before the answer":
                cycles = None
            elif transfer.reason is not None or transfer.addr < COEF_BASE:
                cycles = NO_WAIT
            else:
                cycles = None
            check(cycles is None or transfer.access_cycles == cycles,
                  f"cycle {cycle}: {transfer} ended after {transfer.access_cycles} access "
                  f"cycles, expected {cycles}")
        if transfer.reason is None and transfer.access_cycles > 1:
            self.waited_without_error += 1
        transfer.done = cycle
        self.last_done = cycle
        self.transfers.append(transfer)

        if transfer.write and transfer.addr == CTRL and not expected:
            mask = CTRL_MASK & regmap.strobe_mask(transfer.strobe)
            old = self.ctrl
            self.ctrl = (old & ~mask) | (transfer.data & mask)
            if self.ctrl & SOFT_RESET and not old & SOFT_RESET:
                self.dp_ready.append((cycle + SOFT_SET_TO_LOW, False))
            elif old & SOFT_RESET and not self.ctrl & SOFT_RESET:
                self.dp_ready.append((cycle + SOFT_CLEAR_TO_HIGH, True))

    def reasons(self):
        counts = {}
        for transfer in self.transfers:
            if transfer.reason is not None:
                counts[transfer.reason] = counts.get(transfer.reason, 0) + 1
        return counts


# Plain writes that leave the idle datapath as it is, and read-only targets
QUIET_WRITES = ("IRQ_ENABLE", "IRQ_STATUS", "TED_ACQUIRE", "ALARM_THRESH", "MSE_THRESH_DATA",
                "DURATION_REFRESH", "ID", "STATUS", "PGA", "SNR_2")
# Least count of every reason over the whole run
LEAST = {"unmapped register": 20, "outside the window blocks": 20, "partial strobe": 10,
         "FFE main tap": 8, "pinned precursor": 8, "datapath not ready": 10,
         "datapath reset before the answer": 1}


class PslverrTiming(LorTest):
    def configure(self, env):
        env.make_source = lambda run: RandomSource(SEED + run)

    def valid_tap(self):
        block = self.rng.choice(tuple(WINDOW_BLOCKS))
        _, _, blocks, first, taps = WINDOW_BLOCKS[block]
        tap = self.rng.randrange(first, first + taps)
        if block == "ffe" and tap in (FFE_MAIN_TAP, FFE_PRECURSOR):
            tap = FFE_PRECURSOR + 2
        return window_address(block, self.rng.randrange(blocks), tap)

    def outside_tap(self):
        choice = self.rng.randrange(5)
        if choice == 0:
            return window_address("echo", self.rng.randrange(4), self.rng.randrange(32, 256))
        if choice == 1:
            return window_address("next", self.rng.randrange(12), self.rng.randrange(12, 64))
        if choice == 2:
            return 0x9C00 + 4 * self.rng.randrange(0x100)
        if choice == 3:
            return window_address("dfe", self.rng.randrange(4), self.rng.randrange(25, 33))
        return 0xA300 + 4 * self.rng.randrange((0x10000 - 0xA300) // 4)

    def tap_value(self):
        return self.rng.randrange(-0x3000, 0x3000) & 0xFFFF_FFFF

    def item(self, ref_pair):
        rng = self.rng
        kind = rng.choices(("read", "write", "unmapped", "tap read", "tap write", "outside",
                            "strobe", "main", "pinned", "precursor"),
                           weights=(8, 5, 6, 8, 6, 6, 3, 2, 3, 2))[0]
        if kind == "read":
            return ApbItem(addr=rng.choice(sorted(self.plain)))
        if kind == "write":
            reg = regmap.BY_NAME[rng.choice(QUIET_WRITES)]
            return ApbItem(write=True, addr=reg.addr, data=rng.getrandbits(16),
                           strobe=rng.randrange(16))
        if kind == "unmapped":
            addr = rng.choice(self.unmapped)
            return ApbItem(write=rng.random() < 0.5, addr=addr, data=rng.getrandbits(32))
        if kind == "tap read":
            return ApbItem(addr=self.valid_tap())
        if kind == "tap write":
            return ApbItem(write=True, addr=self.valid_tap(), data=self.tap_value())
        if kind == "outside":
            return ApbItem(write=rng.random() < 0.5, addr=self.outside_tap(),
                           data=self.tap_value())
        if kind == "strobe":
            return ApbItem(write=True, addr=self.valid_tap(), data=self.tap_value(),
                           strobe=rng.randrange(15))
        if kind == "main":
            return ApbItem(write=True, addr=window_address("ffe", rng.randrange(4), FFE_MAIN_TAP),
                           data=self.tap_value())
        if kind == "pinned":
            return ApbItem(write=True, addr=window_address("ffe", ref_pair, FFE_PRECURSOR),
                           data=self.tap_value())
        # Accepted precursor writes carry 0. The model keeps a stored precursor when its
        # pair later becomes the reference pair and the design reads it as 0.
        other = rng.choice([pair for pair in range(4) if pair != ref_pair])
        return ApbItem(write=True, addr=window_address("ffe", other, FFE_PRECURSOR), data=0)

    async def traffic(self, batches, allow_ctrl=True):
        """Batches of transfers back to back, with idle gaps between some of them."""
        env = self.env
        for _ in range(batches):
            items = []
            ref_pair = self.monitor.ctrl >> REF_PAIR_SHIFT & 3
            if allow_ctrl and self.rng.random() < 0.25:
                ref_pair = self.rng.randrange(4)
                role = self.rng.randrange(2)
                items.append(ApbItem(write=True, addr=CTRL,
                                     data=ref_pair << REF_PAIR_SHIFT | role * ROLE_MASTER))
            items += [self.item(ref_pair) for _ in range(self.rng.randrange(1, 7))]
            await env.transfers(items)
            gap = self.rng.choice((0, 0, 1, 2, 3, 7, 12))
            if gap:
                await env.pins.cycles(gap)

    async def soft_reset(self):
        """Window accesses right behind the writes that set and clear SOFT_RESET."""
        env = self.env
        ctrl = self.monitor.ctrl
        tap = self.valid_tap()
        await env.transfers([
            ApbItem(write=True, addr=CTRL, data=ctrl | SOFT_RESET),
            ApbItem(addr=tap),
            ApbItem(write=True, addr=tap, data=self.tap_value()),
            ApbItem(addr=regmap.addr_of("STATUS")),
            ApbItem(write=True, addr=window_address("ffe", 1, FFE_MAIN_TAP), data=1),
            ApbItem(addr=self.rng.choice(self.unmapped)),
        ])
        await env.pins.cycles(8)
        await self.traffic(6, allow_ctrl=False)
        await env.transfers([
            ApbItem(write=True, addr=CTRL, data=ctrl),
            ApbItem(addr=self.valid_tap()),
            ApbItem(write=True, addr=self.valid_tap(), data=self.tap_value()),
            ApbItem(addr=regmap.addr_of("ID")),
            ApbItem(addr=regmap.addr_of("STATUS")),
        ])
        await env.pins.until_window(4)

    async def body(self):
        env = self.env
        self.rng = random.Random(SEED)
        self.monitor = ErrorMonitor(env)
        self.plain = self.monitor.plain
        check(self.plain == set(regmap.BY_ADDR), "the register map of interface.rst and the "
              "bench's map differ: " + str(sorted(self.plain ^ set(regmap.BY_ADDR))))
        self.unmapped = [addr for addr in range(0, COEF_BASE, 4) if addr not in self.plain]
        env.pins.monitors.append(self.monitor)
        await env.start_bench()
        await env.pins.until_window(4)

        # Every hole of the register map, and the last word below the window
        holes = [addr for addr in self.unmapped if addr <= max(self.plain) + 4] + [COEF_BASE - 4]
        await env.transfers([ApbItem(write=write, addr=addr, data=self.rng.getrandbits(32))
                             for addr in holes for write in (False, True)])

        # Idle traffic
        await self.traffic(60)

        # Soft reset entered and left with window accesses right behind
        await self.soft_reset()
        await self.traffic(30)

        # Window accesses in the first two cycles after rst_n rises
        first = []
        for offset, write in ((0, False), (1, True)):
            first += await env.hard_reset(6, [ApbItem(write=write, addr=self.valid_tap(),
                                                      data=self.tap_value())], apb_offset=offset)
            await env.pins.until_window(4)
            await self.traffic(15)

        await self.soft_reset()
        await self.traffic(40)
        await env.pins.cycles(SLOTS * 4)

        monitor = self.monitor
        errored = [t for t in monitor.transfers if t.reason is not None]
        check(monitor.high_cycles == len(errored), f"PSLVERR high in {monitor.high_cycles} "
              f"cycles, {len(errored)} transfers ended with an error")
        reasons = monitor.reasons()
        for reason, least in LEAST.items():
            check(reasons.get(reason, 0) >= least, f"{reasons.get(reason, 0)} transfers with "
                  f"error '{reason}', the run needs at least {least}")
        check(monitor.back_to_back >= 200 and monitor.idle_gaps >= 50,
              f"{monitor.back_to_back} transfers back to back and {monitor.idle_gaps} after an "
              "idle gap")
        check(monitor.waited_without_error >= 60, f"only {monitor.waited_without_error} "
              "transfers with wait states ended without error")
        pinned_pairs = {t.addr for t in errored if t.reason == "pinned precursor"}
        check(len(pinned_pairs) == 4, f"pinned precursor refused on {len(pinned_pairs)} pairs")
        self.results["transfers"] = len(monitor.transfers)
        self.results["wait states of the window accesses after rst_n rises"] = [
            record.wait_states for record in first]
        self.results["errors by reason"] = reasons
        self.results["cycles checked"] = monitor.checked_cycles
        self.results["back to back, after a gap, waited without error"] = (
            monitor.back_to_back, monitor.idle_gaps, monitor.waited_without_error)


class RoleOutput(LorTest):
    """CTRL.ROLE_MASTER written in idle, ending in every cycle of the round."""

    def configure(self, env):
        env.make_source = lambda run: RandomSource(SEED + 7 + run)

    def observe(self, pins, sample, captured):
        if not int(self.env.dut.rst_n.value):
            return
        timebase = pins.timebase
        self.port[sample.cycle] = sample.role_master
        if timebase.window is not None and timebase.slot == 0:
            self.window_port[timebase.window] = sample.role_master

    def hook(self, run, window, out):
        self.model_role[window] = int(out.role_master)

    async def ctrl_write(self, data, window, slot, strobe=0xF):
        env = self.env
        await env.pins.until_window(window - 1, slot=slot)
        record = await env.write(CTRL, data, strobe, finish_slot=slot)
        check((record.window, record.slot) == (window, slot),
              f"CTRL write completed in window {record.window} slot {record.slot}, planned "
              f"window {window} slot {slot}")
        self.writes.append(record)
        return record

    def next_window(self, phase):
        window = self.env.run.model.window + 3
        return window + (phase - window) % ROUND_PHASES

    @staticmethod
    def effective_cycle(record):
        """Slot 0 of the window in which a write takes effect."""
        ahead = 2 if record.slot == 2 else 1
        return record.cycle + (SLOTS - record.slot) + SLOTS * (ahead - 1)

    async def body(self):
        env = self.env
        self.port = {}
        self.window_port = {}
        self.model_role = {}
        self.writes = []
        env.pins.monitors.append(self)
        env.scoreboard.window_hooks.append(self.hook)
        await env.start_bench()
        await env.pins.until_window(4)

        # Both directions in every round phase and slot, with REF_PAIR and
        # strobe-masked writes in between that must not move the role
        changes = []
        ref_pair = 0
        for slot in range(SLOTS):
            for phase in range(ROUND_PHASES):
                for role in (1, 0):
                    window = self.next_window(phase)
                    record = await self.ctrl_write(role * ROLE_MASTER | ref_pair << REF_PAIR_SHIFT,
                                                   window, slot)
                    changes.append((phase, slot, role, record))
                    ref_pair = (ref_pair + 1) % 4
                    window = self.next_window((phase + 1) % ROUND_PHASES)
                    await self.ctrl_write(role * ROLE_MASTER | ref_pair << REF_PAIR_SHIFT,
                                          window, (slot + 1) % SLOTS)
                    window = self.next_window((phase + 2) % ROUND_PHASES)
                    await self.ctrl_write((1 - role) * ROLE_MASTER, window, (slot + 2) % SLOTS,
                                          strobe=0xE)
        await env.pins.cycles(SLOTS * 6)

        # Expected port value in every cycle from the release on
        release = min(self.port)
        expected = {}
        role = 0
        pending = sorted(((self.effective_cycle(record), record) for record in self.writes),
                         key=lambda entry: (entry[0], entry[1].cycle))
        for cycle in range(release, max(self.port) + 1):
            while pending and pending[0][0] <= cycle:
                record = pending.pop(0)[1]
                if record.strobe & 1:
                    role = record.data >> 2 & 1
            expected[cycle] = role
        for cycle in sorted(self.port):
            check(self.port[cycle] == expected[cycle],
                  f"cycle {cycle}: afe_role_master_o {self.port[cycle]}, expected "
                  f"{expected[cycle]} from the CTRL writes")

        # Exact change cycles
        for phase, slot, role, record in changes:
            change = self.effective_cycle(record)
            check(self.port[change - 1] == 1 - role and self.port[change] == role,
                  f"CTRL.ROLE_MASTER {role} written in window {record.window} slot {slot}: "
                  f"the port shows {self.port[change - 1]} then {self.port[change]} in cycles "
                  f"{change - 1} and {change}")
        transitions = sum(self.port[cycle] != self.port[cycle - 1]
                          for cycle in sorted(self.port)[1:])
        check(transitions == len(changes), f"{transitions} changes of afe_role_master_o, "
              f"{len(changes)} writes that change CTRL.ROLE_MASTER")
        check(len({(phase, slot, role) for phase, slot, role, _ in changes})
              == ROUND_PHASES * SLOTS * 2, "not every round cycle and direction was written")

        # The port against the model's copy in every window
        windows = sorted(set(self.window_port) & set(self.model_role))
        check(len(windows) >= len(changes) * 3, f"only {len(windows)} windows compared")
        for window in windows:
            check(self.window_port[window] == self.model_role[window],
                  f"window {window}: afe_role_master_o {self.window_port[window]}, the model's "
                  f"copy {self.model_role[window]}")
        self.results["role changes"] = len(changes)
        self.results["cycles and windows checked"] = (len(self.port), len(windows))


@cocotb.test()
async def pslverr_timing(dut):
    await run_uvm_test(PslverrTiming)


@cocotb.test()
async def role_output(dut):
    await run_uvm_test(RoleOutput)
