"""Unit bench of lor_csr."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

from csr_model import (CFG_WIDTH, CTRL, DIAG_CTRL, DIAG_START_BIT, ID_VALUE, IRQ_BITS, IRQ_ENABLE, IRQ_STATUS, MAPPED,
                       NUM_PAIRS, RO_ADDRS, RW_REGS, STATUS_WIDTH, CsrModel, Response, Status,
                       cfg_word, strobe_mask, window_index_valid)

IDLE_BUS = {"psel": 0, "penable": 0, "pwrite": 0, "paddr": 0, "pwdata": 0, "pstrb": 0}

REDUCED = os.environ.get("LOR_CSR_REDUCED") == "1"
EC_TAPS = 32 if REDUCED else 224
NEXT_TAPS = 12 if REDUCED else 48
FFE_MAIN_TAP = 4

# Longest wait from the first access cycle, from the specification's bounds
READ_DONE_MAX = 16
WRITE_DONE_MAX = 17


class LmsResponder:
    """Small stand-in for the window port of lor_lms. It takes a request in its
    first cycle, answers after a random delay within the specified bound and
    keeps every written word, so a read returns the last write."""

    def __init__(self, rng):
        self.rng = rng
        self.words = {}
        self.pending = None
        self.requests = []
        self.fixed_delay = None
        self.refuse_main_tap = True

    def stored(self, index):
        return self.words.get(index, (index * 0x9E3779B1 + 0x1234) & 0xFFFFFFFF)

    def respond(self, req, dp_ready):
        """Response for the current cycle, given the request lor_csr drives in it."""
        if not dp_ready:
            self.pending = None
            return Response()
        if req["req"] and self.pending is None:
            limit = WRITE_DONE_MAX if req["write"] else READ_DONE_MAX
            delay = self.fixed_delay if self.fixed_delay is not None else self.rng.randint(0, limit)
            self.pending = [delay, dict(req)]
            self.requests.append(dict(req))
        if self.pending is None:
            return Response()
        self.pending[0] -= 1
        if self.pending[0] >= 0:
            return Response()
        taken = self.pending[1]
        self.pending = None
        index = taken["index"]
        main_tap = 0x800 <= index < 0x840 and index % 16 == FFE_MAIN_TAP
        if taken["write"]:
            if self.refuse_main_tap and main_tap:
                return Response(done=1, err=1, rdata=self.rng.getrandbits(32))
            self.words[index] = taken["wdata"]
            return Response(done=1, rdata=self.rng.getrandbits(32))
        return Response(done=1, rdata=self.stored(index))


class Bench:
    """Drives lor_csr one cycle at a time and compares every output with the model."""

    def __init__(self, dut, seed=1):
        self.dut = dut
        self.model = CsrModel(EC_TAPS, NEXT_TAPS)
        self.status = Status()
        self.lms = LmsResponder(random.Random(seed))
        self.rst = 0
        self.dp_ready = 0
        self.dp_cycles = 0
        self.cycle_count = 0
        self.cfg_changes = []
        self.last_cfg = None
        self.diag_start_cycles = []
        dut.rst_ni.value = 0
        for name in ("psel_i", "penable_i", "pwrite_i", "paddr_i", "pwdata_i", "pstrb_i", "pprot_i",
                     "tb_i", "dp_csr_ready_i", "dp_csr_status_i", "rxf_csr_clip_event_i",
                     "dp_csr_irq_events_i", "lms_csr_coef_rsp_i"):
            getattr(dut, name).value = 0
        cocotb.start_soon(Clock(dut.clk_i, 1666, unit="ps").start())
        assert len(dut.csr_all_cfg_o) == CFG_WIDTH
        assert len(dut.dp_csr_status_i) == STATUS_WIDTH
        assert len(dut.dp_csr_irq_events_i) == IRQ_BITS

    def timebase(self):
        """Time base of lor_afe_if, counted from the datapath reset release."""
        if not self.dp_ready:
            return 0, 0, 0
        slot = self.dp_cycles % 3
        run = int(self.dp_cycles >= 3)
        phase = ((self.dp_cycles // 3) - 1) % 4 if run else 0
        win_edge = int(slot == 2)
        return run << 5 | win_edge << 4 | slot << 2 | phase, win_edge, slot

    def request_seen(self):
        word = int(self.dut.csr_lms_coef_req_o.value)
        return {"req": word >> 48 & 1, "write": word >> 47 & 1, "ref_pair": word >> 45 & 3,
                "index": word >> 32 & 0x1FFF, "wdata": word & 0xFFFFFFFF}

    def check_registered(self, seen):
        m = self.model
        where = f"cycle {self.cycle_count}"
        assert seen["irq"] == m.irq, f"{where}: irq {seen['irq']} expected {m.irq}"
        assert seen["cfg"] == m.cfg, f"{where}: cfg {seen['cfg']:#x} expected {m.cfg:#x}"
        soft = (m.regs[0x0004] >> 1) & 1
        assert seen["soft_reset"] == soft, f"{where}: soft reset {seen['soft_reset']} expected {soft}"
        expected = m.request()
        if not expected["req"]:
            assert seen["request"]["req"] == 0, f"{where}: window request without a transfer"
        else:
            assert seen["request"] == expected, f"{where}: request {seen['request']} expected {expected}"

    async def cycle(self, bus=None, clip=0, rst=None, events=0):
        """Run one cycle with the given inputs and return the outputs seen in it."""
        bus = bus or IDLE_BUS
        await FallingEdge(self.dut.clk_i)
        dut = self.dut
        seen = {
            "irq": int(dut.irq_o.value),
            "cfg": int(dut.csr_all_cfg_o.value),
            "soft_reset": int(dut.csr_rst_soft_reset_o.value),
            "request": self.request_seen(),
        }
        if self.rst:
            self.check_registered(seen)
        if self.last_cfg is not None and seen["cfg"] != self.last_cfg:
            self.cfg_changes.append(self.cycle_count)
        self.last_cfg = seen["cfg"]
        if (seen["cfg"] >> DIAG_START_BIT) & 1:
            self.diag_start_cycles.append(self.cycle_count)

        if rst is not None:
            self.rst = rst
        tb_word, win_edge, _ = self.timebase()
        rsp = self.lms.respond(seen["request"], self.dp_ready)
        dut.rst_ni.value = self.rst
        dut.psel_i.value = bus["psel"]
        dut.penable_i.value = bus["penable"]
        dut.pwrite_i.value = bus["pwrite"]
        dut.paddr_i.value = bus["paddr"]
        dut.pwdata_i.value = bus["pwdata"]
        dut.pstrb_i.value = bus["pstrb"]
        dut.pprot_i.value = 0
        dut.tb_i.value = tb_word
        dut.dp_csr_ready_i.value = self.dp_ready
        dut.dp_csr_status_i.value = self.status.word()
        dut.rxf_csr_clip_event_i.value = clip
        dut.dp_csr_irq_events_i.value = events
        dut.lms_csr_coef_rsp_i.value = rsp.word()

        # PREADY, PSLVERR and read data follow the inputs of the current cycle
        await Timer(1, "ps")
        seen["pready"] = int(dut.pready_o.value)
        seen["pslverr"] = int(dut.pslverr_o.value)
        seen["prdata"] = int(dut.prdata_o.value)
        seen["done"] = rsp.done
        where = f"cycle {self.cycle_count}"
        if self.rst:
            expected = self.model.outputs(bus, self.status, self.dp_ready, rsp)
            for key in ("pready", "pslverr", "prdata"):
                assert seen[key] == expected[key], (
                    f"{where}: {key} {seen[key]:#x} expected {expected[key]:#x}")
            self.model.step(bus, self.status, self.dp_ready, clip, win_edge, events, rsp)
        else:
            assert seen["pready"] == 0, f"{where}: pready high in reset"
            self.model.reset()
        self.dp_cycles = self.dp_cycles + 1 if self.dp_ready else 0
        self.cycle_count += 1
        return seen

    async def reset(self):
        for _ in range(3):
            await self.cycle(rst=0)
        await self.cycle(rst=1)

    async def transfer(self, addr, write, data=0, strobe=0xF, clip_at_end=0, max_wait=20,
                       events=0):
        """One APB transfer. Returns read data, PSLVERR and the number of wait cycles."""
        bus = {"psel": 1, "penable": 0, "pwrite": write, "paddr": addr,
               "pwdata": data if write else 0, "pstrb": strobe if write else 0}
        await self.cycle(bus)
        access = dict(bus, penable=1)
        for waits in range(max_wait):
            ready = self.model.pready and not self.model.req
            seen = await self.cycle(access, clip=clip_at_end if ready else 0, events=events)
            if seen["pready"]:
                self.last_waits = waits
                return seen["prdata"], seen["pslverr"]
        raise AssertionError(f"no PREADY within {max_wait} cycles at {addr:#06x}")

    async def write(self, addr, data, strobe=0xF, clip_at_end=0):
        _, error = await self.transfer(addr, 1, data, strobe, clip_at_end)
        return error

    async def read(self, addr):
        return await self.transfer(addr, 0)

    async def idle(self, cycles, events=0):
        for _ in range(cycles):
            await self.cycle(events=events)


def window_addresses(rng, count):
    """Valid and invalid window addresses, block edges first."""
    edges = []
    for p in range(NUM_PAIRS):
        edges += [0x8000 + 0x400 * p, 0x8000 + 0x400 * p + 4 * (EC_TAPS - 1),
                  0x8000 + 0x400 * p + 4 * EC_TAPS, 0x8000 + 0x400 * p + 0x3FC]
    for c in (0, 11, 12, 15):
        edges += [0x9000 + 0x100 * c, 0x9000 + 0x100 * c + 4 * (NEXT_TAPS - 1),
                  0x9000 + 0x100 * c + 4 * NEXT_TAPS]
    edges += [0xA000, 0xA03C, 0xA0FC, 0xA100, 0xA15C, 0xA160, 0xA17C, 0xA180, 0xA2DC,
              0xA2E0, 0xA2FC, 0xA300, 0xC000, 0xFFFC, 0x8FFC, 0x9FFC, 0x9C00]
    randoms = [0x8000 + 4 * rng.randrange(0x2000) for _ in range(count)]
    randoms += [rng.choice([0x8000, 0x9000, 0xA000, 0xA100]) + 4 * rng.randrange(0x100)
                for _ in range(count)]
    return edges + randoms


def expected_reset(addr):
    if addr in RW_REGS:
        return RW_REGS[addr][1]
    table = {0x0000: ID_VALUE, 0x00A0: 0x20202020}
    table.update({0x00A8 + 4 * p: 128 for p in range(NUM_PAIRS)})
    table.update({0x00F0 + 4 * p: 0xFFFF for p in range(NUM_PAIRS)})
    return table.get(addr, 0)


HOLES = [0x002C, 0x005C, 0x0068, 0x006C, 0x0070, 0x0078, 0x007C, 0x00B8, 0x00BC, 0x011C,
         0x0120, 0x7FFC]


@cocotb.test()
async def reset_values(dut):
    bench = Bench(dut)
    await bench.reset()
    for addr in sorted(MAPPED):
        data, error = await bench.read(addr)
        assert error == 0, f"{addr:#06x}: PSLVERR on a mapped register"
        assert data == expected_reset(addr), f"{addr:#06x}: read {data:#x}, reset {expected_reset(addr):#x}"
    assert bench.model.cfg == cfg_word({a: r for a, (_, r) in RW_REGS.items()})


@cocotb.test()
async def write_read_with_strobes(dut):
    bench = Bench(dut)
    rng = random.Random(11)
    await bench.reset()
    expected = {a: r for a, (_, r) in RW_REGS.items()}
    for addr, (mask, _) in RW_REGS.items():
        for strobe in [0xF, 0x0, 0x1, 0x2, 0x4, 0x8] + [rng.randrange(16) for _ in range(4)]:
            data = rng.getrandbits(32)
            error = await bench.write(addr, data, strobe)
            assert error == 0
            bytes_on = strobe_mask(strobe)
            expected[addr] = ((expected[addr] & ~bytes_on) | (data & bytes_on)) & mask
            seen, error = await bench.read(addr)
            assert error == 0
            assert seen == expected[addr], (f"{addr:#06x} strobe {strobe:#x} data {data:#x}: "
                                            f"read {seen:#x} expected {expected[addr]:#x}")
    # Every other register kept its value
    for addr in RW_REGS:
        seen, _ = await bench.read(addr)
        assert seen == expected[addr]


@cocotb.test()
async def read_only_and_status(dut):
    bench = Bench(dut)
    rng = random.Random(5)
    await bench.reset()
    bench.dp_ready = 1
    for _ in range(20):
        st = bench.status
        st.state = rng.randrange(10)
        st.export_ready = rng.randrange(2)
        st.pga = [rng.randrange(64) for _ in range(NUM_PAIRS)]
        st.phase = rng.randrange(1024)
        st.mse = [rng.getrandbits(32) for _ in range(NUM_PAIRS)]
        st.clip = [rng.getrandbits(16) for _ in range(NUM_PAIRS)]
        st.impulse = [rng.getrandbits(16) for _ in range(NUM_PAIRS)]
        st.gain = [rng.getrandbits(16) for _ in range(NUM_PAIRS)]
        st.phase_acquired = rng.randrange(2)
        st.mse_alarm = rng.randrange(16)
        st.diag_busy = rng.randrange(2)
        st.restarts = rng.getrandbits(16)
        st.retrains = rng.getrandbits(16)
        st.snr = [rng.getrandbits(16) for _ in range(NUM_PAIRS)]
        st.diag_tap = rng.getrandbits(8)
        st.diag_amplitude = rng.randrange(-(1 << 17), 1 << 17)
        st.diag_distance = rng.getrandbits(24)
        st.line_block = rng.randrange(2)
        st.freq_locked = rng.randrange(2)
        st.align_done = rng.randrange(2)
        st.line_offset = rng.randrange(-2, 3)
        st.gear = rng.randrange(16)
        st.align = [rng.choice([-1, 0, 1]) for _ in range(NUM_PAIRS)]
        await bench.idle(2)
        seen, _ = await bench.read(0x0008)
        assert seen == (st.state | st.export_ready << 4 | 1 << 5 | int(st.state in (7, 8, 9)) << 6
                        | st.phase_acquired << 7 | st.diag_busy << 8 | st.line_block << 9
                        | st.freq_locked << 10 | st.align_done << 11 | st.mse_alarm << 12)
        seen, _ = await bench.read(0x00A0)
        assert seen == sum(st.pga[p] << (8 * p) for p in range(NUM_PAIRS))
        seen, _ = await bench.read(0x00A4)
        assert seen == st.phase | (st.line_offset & 7) << 16 | st.gear << 24
        # LINE_OFFSET reads back as a signed 3-bit field
        offset = seen >> 16 & 7
        assert (offset - 8 if offset & 4 else offset) == st.line_offset
        seen, _ = await bench.read(0x010C)
        assert seen == sum((a & 3) << (2 * p) for p, a in enumerate(st.align))
        assert (await bench.read(0x00E8))[0] == st.restarts | st.retrains << 16
        assert (await bench.read(0x0100))[0] == st.diag_tap
        assert (await bench.read(0x0104))[0] == st.diag_amplitude & 0xFFFFFFFF
        assert (await bench.read(0x0108))[0] == st.diag_distance
        for p in range(NUM_PAIRS):
            assert (await bench.read(0x0080 + 4 * p))[0] == st.mse[p]
            assert (await bench.read(0x0090 + 4 * p))[0] == st.clip[p] | st.impulse[p] << 16
            assert (await bench.read(0x00A8 + 4 * p))[0] == st.gain[p]
            assert (await bench.read(0x00F0 + 4 * p))[0] == st.snr[p]
    # Writes to read-only registers complete without effect
    for addr in RO_ADDRS:
        if addr == IRQ_STATUS:
            continue
        before, _ = await bench.read(addr)
        assert await bench.write(addr, rng.getrandbits(32)) == 0
        after, _ = await bench.read(addr)
        assert after == before, f"{addr:#06x} changed on a write"


@cocotb.test()
async def unmapped_addresses(dut):
    bench = Bench(dut)
    await bench.reset()
    for dp_ready in (0, 1):
        bench.dp_ready = dp_ready
        for addr in HOLES:
            before = dict(bench.model.regs)
            assert await bench.write(addr, 0xFFFFFFFF) == 1, f"{addr:#06x}: write without PSLVERR"
            assert bench.last_waits == 0
            data, error = await bench.read(addr)
            assert error == 1 and data == 0, f"{addr:#06x}: read {data:#x} error {error}"
            for reg in RW_REGS:
                seen, _ = await bench.read(reg)
                assert seen == before[reg], f"{reg:#06x} changed by a write to {addr:#06x}"


@cocotb.test()
async def window_refused(dut):
    """Window accesses in datapath reset or outside every block end at once with PSLVERR."""
    bench = Bench(dut)
    rng = random.Random(3)
    await bench.reset()
    addresses = window_addresses(rng, 30)
    for dp_ready in (0, 1):
        bench.dp_ready = dp_ready
        for addr in addresses:
            if dp_ready and window_index_valid(addr, EC_TAPS, NEXT_TAPS):
                continue
            before = dict(bench.model.regs)
            count = len(bench.lms.requests)
            assert await bench.write(addr, 0xFFFFFFFF) == 1, f"{addr:#06x}: write without PSLVERR"
            assert bench.last_waits == 0
            data, error = await bench.read(addr)
            assert error == 1 and data == 0, f"{addr:#06x}: read {data:#x} error {error}"
            assert bench.last_waits == 0
            assert len(bench.lms.requests) == count, f"{addr:#06x}: request sent"
            assert bench.model.regs == before
    assert sum(1 for a in addresses if not window_index_valid(a, EC_TAPS, NEXT_TAPS)) >= 20

    # A window write without every byte strobe
    for addr in [a for a in addresses if window_index_valid(a, EC_TAPS, NEXT_TAPS)][:20]:
        count = len(bench.lms.requests)
        for strobe in (0x0, 0x7, 0xE, 0x1):
            assert await bench.write(addr, 0x12345678, strobe) == 1
            assert bench.last_waits == 0
        assert len(bench.lms.requests) == count, f"{addr:#06x}: request sent"


@cocotb.test()
async def window_handshake(dut):
    """Valid window accesses reach lor_lms with their index and data and wait for done."""
    bench = Bench(dut, seed=17)
    rng = random.Random(17)
    await bench.reset()
    bench.dp_ready = 1
    await bench.idle(4)
    valid = [a for a in window_addresses(rng, 60) if window_index_valid(a, EC_TAPS, NEXT_TAPS)]
    waits_seen = set()
    for addr in valid:
        index = (addr >> 2) & 0x1FFF
        data = rng.getrandbits(32)
        count = len(bench.lms.requests)
        error = await bench.write(addr, data)
        waits_seen.add(bench.last_waits)
        assert bench.last_waits <= WRITE_DONE_MAX
        assert bench.lms.requests[count:] == [{"req": 1, "write": 1, "ref_pair": 0, "index": index,
                                               "wdata": data}]
        main_tap = 0xA000 <= addr < 0xA100 and (addr >> 2) % 16 == FFE_MAIN_TAP
        assert error == int(main_tap), f"{addr:#06x}: PSLVERR {error}"
        seen, error = await bench.read(addr)
        assert error == 0
        assert bench.last_waits <= READ_DONE_MAX
        assert bench.lms.requests[-1]["index"] == index and bench.lms.requests[-1]["write"] == 0
        assert seen == bench.lms.stored(index), f"{addr:#06x}: read {seen:#x}"
        if not main_tap:
            assert seen == data
    assert len(valid) >= 30
    assert {0, 1, 2} <= waits_seen and max(waits_seen) >= 10

    # Back-to-back transfers with no idle cycle between them
    bench.lms.fixed_delay = 0
    for addr in valid[:8]:
        await bench.transfer(addr, 0)
    bench.lms.fixed_delay = None

    # Plain registers keep zero wait states between window accesses
    await bench.write(0x0058, 7)
    assert bench.last_waits == 0
    assert (await bench.read(0x0058)) == (7, 0)


@cocotb.test()
async def window_request_ref_pair(dut):
    """A window request carries the CTRL.REF_PAIR of the register in its first
    cycle A, also when the configuration copy has not yet taken it."""
    bench = Bench(dut, seed=23)
    await bench.reset()
    bench.dp_ready = 1
    await bench.idle(7)
    copy_behind = 0
    for value in (1, 0, 2, 3, 1, 0, 3, 2, 0):
        await bench.idle(value % 3)
        end_slot = (bench.dp_cycles + 1) % 3
        old = bench.model.regs[CTRL] >> 4 & 3
        await bench.write(CTRL, value << 4)
        addr = 0xA000 + 0x40 * (value ^ 1) + 4 * (FFE_MAIN_TAP - 1)
        setup = {"psel": 1, "penable": 0, "pwrite": 1, "paddr": addr, "pwdata": 0x155,
                 "pstrb": 0xF}
        await bench.cycle(setup)
        access = dict(setup, penable=1)
        seen = await bench.cycle(access)
        request = seen["request"]
        assert request["req"] == 1 and request["ref_pair"] == value, (end_slot, request)
        # The copy takes a write ending in slot 1 at the next edge, so it is
        # still behind in A for writes ending in slot 0 or 2
        copy = seen["cfg"] >> (CFG_WIDTH - 4) & 3
        assert copy == (value if end_slot == 1 else old), (end_slot, copy, value, old)
        copy_behind += int(copy != value)
        for _ in range(WRITE_DONE_MAX + 2):
            if seen["pready"]:
                break
            seen = await bench.cycle(access)
        assert seen["pready"] and bench.lms.requests[-1]["ref_pair"] == value
        await bench.idle(1)
    assert copy_behind >= 4, copy_behind


@cocotb.test()
async def window_datapath_reset(dut):
    """DP_READY falling under a held window access ends it with PSLVERR in that cycle."""
    bench = Bench(dut, seed=23)
    await bench.reset()
    bench.dp_ready = 1
    await bench.idle(4)
    bench.lms.fixed_delay = 20
    for wait_before_drop in (0, 1, 5):
        for write in (0, 1):
            addr = 0x8000 + 4 * (wait_before_drop + 3 * write)
            bus = {"psel": 1, "penable": 0, "pwrite": write, "paddr": addr,
                   "pwdata": 0x5A5A5A5A, "pstrb": 0xF}
            await bench.cycle(bus)
            access = dict(bus, penable=1)
            for _ in range(wait_before_drop):
                seen = await bench.cycle(access)
                assert seen["pready"] == 0
            bench.dp_ready = 0
            seen = await bench.cycle(access)
            assert seen["pready"] == 1 and seen["pslverr"] == 1 and seen["prdata"] == 0
            seen = await bench.cycle()
            assert seen["request"]["req"] == 0
            bench.dp_ready = 1
            await bench.idle(3)

    # The access right behind a write that sets CTRL.SOFT_RESET. The bench plays
    # the reset synchronizer, so DP_READY falls in the second cycle after the write.
    bench.lms.fixed_delay = 4
    await bench.write(0x0004, 0x2)
    bus = {"psel": 1, "penable": 0, "pwrite": 0, "paddr": 0xA004, "pwdata": 0, "pstrb": 0}
    await bench.cycle(bus)
    bench.dp_ready = 0
    seen = await bench.cycle(dict(bus, penable=1))
    assert seen["pready"] == 1 and seen["pslverr"] == 1
    assert (await bench.read(0xA004))[1] == 1
    await bench.write(0x0004, 0x0)
    await bench.idle(2)
    bench.dp_ready = 1
    await bench.idle(3)
    data, error = await bench.read(0xA004)
    assert error == 0 and data == bench.lms.stored(0x801)


@cocotb.test()
async def interrupts(dut):
    bench = Bench(dut)
    await bench.reset()
    bench.dp_ready = 1

    # Every source sets its own bit, the enable drives irq
    for bit in range(IRQ_BITS):
        if bit == 2:
            await bench.cycle(clip=1)
        else:
            await bench.cycle(events=1 << bit)
        await bench.idle(2)
        assert (await bench.read(IRQ_STATUS))[0] == 1 << bit
        assert int(dut.irq_o.value) == 0
        await bench.write(IRQ_ENABLE, 1 << bit)
        await bench.idle(2)
        assert int(dut.irq_o.value) == 1
        await bench.write(IRQ_STATUS, 1 << bit)
        await bench.write(IRQ_ENABLE, 0)
        await bench.idle(2)
        assert int(dut.irq_o.value) == 0
        assert (await bench.read(IRQ_STATUS))[0] == 0

    # The clip field of the event bundle is not a source
    await bench.cycle(events=1 << 2)
    await bench.idle(2)
    assert (await bench.read(IRQ_STATUS))[0] == 0

    # W1C honours the strobes, bits 8 and 9 sit in byte 1
    await bench.cycle(events=0x3FB, clip=1)
    assert (await bench.read(IRQ_STATUS))[0] == 0x3FF
    await bench.write(IRQ_STATUS, 0x3FF, strobe=0x1)
    assert (await bench.read(IRQ_STATUS))[0] == 0x300
    await bench.write(IRQ_STATUS, 0x300, strobe=0xD)
    assert (await bench.read(IRQ_STATUS))[0] == 0x300
    await bench.write(IRQ_STATUS, 0x300, strobe=0x2)
    assert (await bench.read(IRQ_STATUS))[0] == 0

    # A set in the clearing cycle wins
    for bit in (2, 5, 8, 9):
        await bench.cycle(events=1 << bit, clip=int(bit == 2))
        events = 0 if bit == 2 else 1 << bit
        await bench.transfer(IRQ_STATUS, 1, 1 << bit, clip_at_end=int(bit == 2), events=events)
        assert (await bench.read(IRQ_STATUS))[0] == 1 << bit
        await bench.write(IRQ_STATUS, 1 << bit)
        assert (await bench.read(IRQ_STATUS))[0] == 0

    # An enable written in the cycle of its event raises irq two cycles later
    await bench.transfer(IRQ_ENABLE, 1, 1 << 6, events=1 << 6)
    assert (await bench.cycle())["irq"] == 0
    assert (await bench.cycle())["irq"] == 1
    await bench.write(IRQ_STATUS, 0x3FF)
    await bench.idle(2)
    assert int(dut.irq_o.value) == 0


@cocotb.test()
async def configuration_copy_timing(dut):
    """A write ending in slot 0 or 1 of window T shows in T + 1, one ending in slot 2 in T + 2."""
    bench = Bench(dut)
    await bench.reset()

    # While the datapath is in reset the copy follows every write
    await bench.write(0x0014, 77)
    await bench.idle(2)
    assert int(dut.csr_all_cfg_o.value) == cfg_word(bench.model.regs)

    bench.dp_ready = 1
    await bench.idle(7)
    for value in range(100, 112):
        await bench.idle(value % 3)
        bench.cfg_changes.clear()
        setup_slot = bench.dp_cycles % 3
        end_slot = (setup_slot + 1) % 3
        end_cycle = bench.cycle_count + 1
        addr = 0x0018 if value % 2 else 0x00C8 + 4 * (value % 5)
        await bench.write(addr, value)
        await bench.idle(8)
        # The copy moves at the first window edge after the write, or at the
        # one after that when the write itself ends at a window edge
        edge_cycle = end_cycle + (2 - end_slot) + (3 if end_slot == 2 else 0)
        assert bench.cfg_changes == [edge_cycle + 1], (
            f"write ending in slot {end_slot} at cycle {end_cycle}: copy changed at "
            f"{bench.cfg_changes}, expected {edge_cycle + 1}")


@cocotb.test()
async def diagnostics_start(dut):
    """DIAG_CTRL.START gives one window of diag_start, in the window the write takes effect."""
    bench = Bench(dut)
    await bench.reset()
    bench.dp_ready = 1
    await bench.idle(7)
    for slot_wait in range(3):
        await bench.idle(slot_wait)
        bench.diag_start_cycles.clear()
        end_slot = (bench.dp_cycles % 3 + 1) % 3
        end_cycle = bench.cycle_count + 1
        await bench.write(DIAG_CTRL, 0x0040_2A11 | slot_wait << 4)
        await bench.idle(8)
        edge_cycle = end_cycle + (2 - end_slot) + (3 if end_slot == 2 else 0)
        assert bench.diag_start_cycles == [edge_cycle + 1, edge_cycle + 2, edge_cycle + 3], (
            f"write ending in slot {end_slot} at cycle {end_cycle}: start seen in "
            f"{bench.diag_start_cycles}")
        assert (await bench.read(DIAG_CTRL))[0] == (0x0040_2A11 | slot_wait << 4) & 0xFFFF_FF30

    # Two starts that take effect in the same window give one start
    while bench.dp_cycles % 3 != 1:
        await bench.idle(1)
    bench.diag_start_cycles.clear()
    await bench.write(DIAG_CTRL, 0x1)
    await bench.write(DIAG_CTRL, 0x1)
    await bench.idle(8)
    assert len(bench.diag_start_cycles) == 3
    assert bench.diag_start_cycles[2] - bench.diag_start_cycles[0] == 2

    # No start without the byte-0 strobe, nor from a write in datapath reset
    bench.diag_start_cycles.clear()
    await bench.write(DIAG_CTRL, 0x0003_0001, strobe=0xE)
    await bench.idle(8)
    assert (await bench.read(DIAG_CTRL))[0] == 0x0003_0000
    bench.dp_ready = 0
    await bench.write(DIAG_CTRL, 0x1)
    await bench.idle(3)
    bench.dp_ready = 1
    await bench.idle(10)
    assert bench.diag_start_cycles == []


@cocotb.test()
async def access_during_reset(dut):
    """A transfer that starts while lor_csr is in reset waits and then completes."""
    bench = Bench(dut)
    for _ in range(3):
        await bench.cycle(rst=0)
    bus = {"psel": 1, "penable": 0, "pwrite": 1, "paddr": 0x0010, "pwdata": 0x5, "pstrb": 0xF}
    await bench.cycle(bus, rst=0)
    access = dict(bus, penable=1)
    seen = await bench.cycle(access, rst=0)
    assert seen["pready"] == 0
    seen = await bench.cycle(access, rst=1)
    assert seen["pready"] == 0, "PREADY high in the last reset cycle"
    seen = await bench.cycle(access)
    assert seen["pready"] == 1 and seen["pslverr"] == 0
    await bench.idle(1)
    assert (await bench.read(0x0010))[0] == 0x5

    # The same for a read
    for _ in range(2):
        await bench.cycle(rst=0)
    bus = {"psel": 1, "penable": 0, "pwrite": 0, "paddr": 0x0000, "pwdata": 0, "pstrb": 0}
    await bench.cycle(bus, rst=0)
    access = dict(bus, penable=1)
    await bench.cycle(access, rst=1)
    seen = await bench.cycle(access)
    assert seen["pready"] == 1 and seen["prdata"] == ID_VALUE

    # A window read that starts in reset is sent once reset ends
    for _ in range(2):
        await bench.cycle(rst=0)
    bench.dp_ready = 1
    bus = {"psel": 1, "penable": 0, "pwrite": 0, "paddr": 0x8008, "pwdata": 0, "pstrb": 0}
    await bench.cycle(bus, rst=0)
    access = dict(bus, penable=1)
    await bench.cycle(access, rst=1)
    for _ in range(READ_DONE_MAX + 2):
        seen = await bench.cycle(access)
        if seen["pready"]:
            break
    assert seen["pready"] == 1 and seen["pslverr"] == 0 and seen["prdata"] == bench.lms.stored(2)


@cocotb.test()
async def random_traffic(dut):
    """Random transfers, events, window accesses and datapath resets against the cycle model."""
    bench = Bench(dut, seed=2024)
    rng = random.Random(2024)
    await bench.reset()
    window = window_addresses(rng, 20)
    addrs = sorted(MAPPED) + HOLES[:4] + window
    st = bench.status
    for _ in range(1500):
        choice = rng.random()
        if choice < 0.05:
            bench.dp_ready = 1 - bench.dp_ready
        elif choice < 0.15:
            st.state = rng.randrange(10)
            st.export_ready = int(st.state == 6)
            st.mse[rng.randrange(NUM_PAIRS)] = rng.getrandbits(32)
            st.pga[rng.randrange(NUM_PAIRS)] = rng.randrange(64)
            st.diag_amplitude = rng.randrange(-(1 << 17), 1 << 17)
        addr = rng.choice(addrs)
        write = rng.randrange(2)
        data = rng.getrandbits(32)
        events = rng.getrandbits(IRQ_BITS) if rng.random() < 0.2 else 0
        strobe = 0xF if rng.random() < 0.6 else rng.randrange(16)
        await bench.transfer(addr, write, data, strobe, clip_at_end=rng.randrange(2), events=events)
        for _ in range(rng.randrange(3)):
            events = rng.getrandbits(IRQ_BITS) if rng.random() < 0.1 else 0
            await bench.cycle(clip=int(rng.random() < 0.1), events=events)
    assert bench.cycle_count > 3000
    assert len(bench.lms.requests) > 50


@cocotb.test()
async def idle_bus_noise(dut):
    """Address, data and strobes may change while PSEL is low, so they must not reach PSLVERR."""
    bench = Bench(dut)
    rng = random.Random(29)
    await bench.reset()
    unmapped = [0x002C, 0x0068, 0x00B8, 0x7FFC, 0x8000, 0xFFFC]
    targets = sorted(MAPPED) + unmapped
    for dp_ready in (0, 1):
        bench.dp_ready = dp_ready
        for _ in range(60):
            addr = rng.choice(targets)
            await bench.transfer(addr, rng.randrange(2), rng.getrandbits(32), rng.randrange(16))
            held = bench.model.error

            # Noise on every line but PSEL and PENABLE
            for _ in range(rng.randrange(1, 5)):
                noise = {"psel": 0, "penable": 0, "pwrite": rng.randrange(2),
                         "paddr": rng.choice(unmapped + [rng.getrandbits(16)]),
                         "pwdata": rng.getrandbits(32), "pstrb": rng.randrange(16)}
                seen = await bench.cycle(noise)
                assert seen["pslverr"] == held, (
                    f"cycle {bench.cycle_count}: PSLVERR {seen['pslverr']} while idle, "
                    f"held {held}")
                assert seen["request"]["req"] == 0
    await bench.idle(2)
    assert bench.model.error == 0
    for addr in RW_REGS:
        seen, error = await bench.read(addr)
        assert error == 0 and seen == bench.model.regs[addr]
