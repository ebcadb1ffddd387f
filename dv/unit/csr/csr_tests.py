"""lor_csr alone: APB4 access, register map, interrupts and the configuration copy."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

from csr_model import (CFG_WIDTH, ID_VALUE, MAPPED, NUM_PAIRS, RO_ADDRS, RW_REGS,
                       STATUS_WIDTH, CsrModel, Status, cfg_word, strobe_mask)

IDLE_BUS = {"psel": 0, "penable": 0, "pwrite": 0, "paddr": 0, "pwdata": 0, "pstrb": 0}


class Bench:
    """Drives lor_csr one cycle at a time and compares every output with the model."""

    def __init__(self, dut):
        self.dut = dut
        self.model = CsrModel()
        self.status = Status()
        self.rst = 0
        self.dp_ready = 0
        self.dp_cycles = 0
        self.cycle_count = 0
        self.cfg_changes = []
        self.last_cfg = None
        dut.rst_ni.value = 0
        for name in ("psel_i", "penable_i", "pwrite_i", "paddr_i", "pwdata_i", "pstrb_i", "pprot_i",
                     "tb_i", "dp_csr_ready_i", "dp_csr_status_i", "rxf_csr_clip_event_i"):
            getattr(dut, name).value = 0
        cocotb.start_soon(Clock(dut.clk_i, 1666, unit="ps").start())
        assert len(dut.csr_all_cfg_o) == CFG_WIDTH
        assert len(dut.dp_csr_status_i) == STATUS_WIDTH

    def timebase(self):
        """Time base of lor_afe_if, counted from the datapath reset release."""
        if not self.dp_ready:
            return 0, 0, 0
        slot = self.dp_cycles % 3
        run = int(self.dp_cycles >= 3)
        phase = ((self.dp_cycles // 3) - 1) % 4 if run else 0
        win_edge = int(slot == 2)
        return run << 5 | win_edge << 4 | slot << 2 | phase, win_edge, slot

    def sample(self):
        dut = self.dut
        seen = {
            "pready": int(dut.pready_o.value),
            "pslverr": int(dut.pslverr_o.value),
            "irq": int(dut.irq_o.value),
            "cfg": int(dut.csr_all_cfg_o.value),
            "soft_reset": int(dut.csr_rst_soft_reset_o.value),
        }
        return seen

    def check(self, seen):
        m = self.model
        where = f"cycle {self.cycle_count}"
        assert seen["pready"] == m.pready, f"{where}: pready {seen['pready']} expected {m.pready}"
        assert seen["pslverr"] == m.error, f"{where}: pslverr {seen['pslverr']} expected {m.error}"
        assert seen["irq"] == m.irq, f"{where}: irq {seen['irq']} expected {m.irq}"
        assert seen["cfg"] == m.cfg, f"{where}: cfg {seen['cfg']:#x} expected {m.cfg:#x}"
        soft = (m.regs[0x0004] >> 1) & 1
        assert seen["soft_reset"] == soft, f"{where}: soft reset {seen['soft_reset']} expected {soft}"

    async def cycle(self, bus=None, clip=0, rst=None):
        """Run one cycle with the given inputs and return the outputs seen in it."""
        bus = bus or IDLE_BUS
        await FallingEdge(self.dut.clk_i)
        seen = self.sample()
        if self.rst:
            self.check(seen)
        else:
            assert seen["pready"] == 0, f"cycle {self.cycle_count}: pready high in reset"
        if self.last_cfg is not None and seen["cfg"] != self.last_cfg:
            self.cfg_changes.append(self.cycle_count)
        self.last_cfg = seen["cfg"]

        if rst is not None:
            self.rst = rst
        tb_word, win_edge, _ = self.timebase()
        dut = self.dut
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

        # Read data follows the inputs of the current cycle
        await Timer(1, "ps")
        seen["prdata"] = int(dut.prdata_o.value)
        if self.rst:
            expected = self.model.prdata(bus, self.status, self.dp_ready)
            assert seen["prdata"] == expected, (
                f"cycle {self.cycle_count}: prdata {seen['prdata']:#x} expected {expected:#x}")

        if self.rst:
            self.model.step(bus, self.status, self.dp_ready, clip, win_edge)
        else:
            self.model.reset()
        self.dp_cycles = self.dp_cycles + 1 if self.dp_ready else 0
        self.cycle_count += 1
        return seen

    async def reset(self):
        for _ in range(3):
            await self.cycle(rst=0)
        await self.cycle(rst=1)

    async def transfer(self, addr, write, data=0, strobe=0xF, clip_at_end=0, max_wait=8):
        bus = {"psel": 1, "penable": 0, "pwrite": write, "paddr": addr,
               "pwdata": data if write else 0, "pstrb": strobe if write else 0}
        await self.cycle(bus)
        access = dict(bus, penable=1)
        for _ in range(max_wait):
            ready = self.model.pready
            seen = await self.cycle(access, clip=clip_at_end if ready else 0)
            if seen["pready"]:
                return seen["prdata"], seen["pslverr"]
        raise AssertionError(f"no PREADY within {max_wait} cycles at {addr:#06x}")

    async def write(self, addr, data, strobe=0xF, clip_at_end=0):
        _, error = await self.transfer(addr, 1, data, strobe, clip_at_end)
        return error

    async def read(self, addr):
        return await self.transfer(addr, 0)

    async def idle(self, cycles):
        for _ in range(cycles):
            await self.cycle()


def expected_reset(addr):
    if addr in RW_REGS:
        return RW_REGS[addr][1]
    table = {0x0000: ID_VALUE, 0x00A0: 0x20202020}
    table.update({0x00A8 + 4 * p: 128 for p in range(NUM_PAIRS)})
    return table.get(addr, 0)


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
        await bench.idle(2)
        seen, _ = await bench.read(0x0008)
        assert seen == st.state | st.export_ready << 4 | 1 << 5 | int(st.state in (7, 8, 9)) << 6
        seen, _ = await bench.read(0x00A0)
        assert seen == sum(st.pga[p] << (8 * p) for p in range(NUM_PAIRS))
        seen, _ = await bench.read(0x00A4)
        assert seen == st.phase
        for p in range(NUM_PAIRS):
            assert (await bench.read(0x0080 + 4 * p))[0] == st.mse[p]
            assert (await bench.read(0x0090 + 4 * p))[0] == st.clip[p] | st.impulse[p] << 16
            assert (await bench.read(0x00A8 + 4 * p))[0] == st.gain[p]
    # Writes to read-only registers complete without effect
    for addr in RO_ADDRS:
        if addr == 0x000C:
            continue
        before, _ = await bench.read(addr)
        assert await bench.write(addr, rng.getrandbits(32)) == 0
        after, _ = await bench.read(addr)
        assert after == before, f"{addr:#06x} changed on a write"


@cocotb.test()
async def unmapped_and_coefficient_window(dut):
    bench = Bench(dut)
    rng = random.Random(3)
    await bench.reset()
    holes = [0x002C, 0x005C, 0x0068, 0x006C, 0x0070, 0x0078, 0x007C, 0x00B8, 0x00FC, 0x0100,
             0x7FFC]
    window = [0x8000, 0xFFFC] + [0x8000 + 4 * rng.randrange(0x2000) for _ in range(20)]
    for dp_ready in (0, 1):
        bench.dp_ready = dp_ready
        for addr in holes + window:
            before = dict(bench.model.regs)
            assert await bench.write(addr, 0xFFFFFFFF) == 1, f"{addr:#06x}: write without PSLVERR"
            data, error = await bench.read(addr)
            assert error == 1 and data == 0, f"{addr:#06x}: read {data:#x} error {error}"
            for reg in RW_REGS:
                seen, _ = await bench.read(reg)
                assert seen == before[reg], f"{reg:#06x} changed by a write to {addr:#06x}"


@cocotb.test()
async def interrupts(dut):
    bench = Bench(dut)
    await bench.reset()
    bench.dp_ready = 1
    st = bench.status

    # Clip event sets its bit, the enable drives irq
    await bench.cycle(clip=1)
    await bench.idle(2)
    assert (await bench.read(0x000C))[0] == 0x4
    assert int(dut.irq_o.value) == 0
    await bench.write(0x0010, 0x4)
    await bench.idle(2)
    assert int(dut.irq_o.value) == 1

    # W1C with the strobe off leaves the bit, with the strobe on clears it
    await bench.write(0x000C, 0x4, strobe=0x2)
    assert (await bench.read(0x000C))[0] == 0x4
    await bench.write(0x000C, 0x4, strobe=0x1)
    assert (await bench.read(0x000C))[0] == 0x0
    await bench.idle(2)
    assert int(dut.irq_o.value) == 0

    # A set in the clearing cycle wins
    await bench.cycle(clip=1)
    await bench.write(0x000C, 0x4, clip_at_end=1)
    assert (await bench.read(0x000C))[0] == 0x4
    await bench.write(0x000C, 0x4)
    assert (await bench.read(0x000C))[0] == 0x0

    # Export ready sets on its rising edge only
    st.state, st.export_ready = 6, 1
    await bench.idle(3)
    assert (await bench.read(0x000C))[0] == 0x1
    await bench.write(0x000C, 0x1)
    await bench.idle(3)
    assert (await bench.read(0x000C))[0] == 0x0

    # Data mode sets on the switch from export
    st.state, st.export_ready = 7, 0
    await bench.idle(3)
    assert (await bench.read(0x000C))[0] == 0x2
    await bench.write(0x0010, 0x2)
    await bench.idle(2)
    assert int(dut.irq_o.value) == 1
    await bench.write(0x000C, 0x7)
    await bench.idle(2)
    assert int(dut.irq_o.value) == 0

    # but not on the return from refresh, nor on a data state entered otherwise
    for state in (8, 9, 7, 0, 7):
        st.state = state
        await bench.idle(3)
    assert (await bench.read(0x000C))[0] == 0x0
    st.state, st.export_ready = 6, 1
    await bench.idle(3)
    st.state, st.export_ready = 7, 0
    await bench.idle(3)
    assert (await bench.read(0x000C))[0] == 0x3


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
        await bench.write(0x0018, value)
        await bench.idle(8)
        # The copy moves at the first window edge after the write, or at the
        # one after that when the write itself ends at a window edge
        edge_cycle = end_cycle + (2 - end_slot) + (3 if end_slot == 2 else 0)
        assert bench.cfg_changes == [edge_cycle + 1], (
            f"write ending in slot {end_slot} at cycle {end_cycle}: copy changed at "
            f"{bench.cfg_changes}, expected {edge_cycle + 1}")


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


@cocotb.test()
async def random_traffic(dut):
    """Random transfers, events and datapath resets against the cycle model."""
    bench = Bench(dut)
    rng = random.Random(2024)
    await bench.reset()
    addrs = sorted(MAPPED) + [0x002C, 0x0068, 0x00B8, 0x8000, 0x9234, 0xFFFC]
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
        addr = rng.choice(addrs)
        write = rng.randrange(2)
        data = rng.getrandbits(32)
        await bench.transfer(addr, write, data, rng.randrange(16), clip_at_end=rng.randrange(2))
        for _ in range(rng.randrange(3)):
            await bench.cycle(clip=int(rng.random() < 0.1))
    assert bench.cycle_count > 3000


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
    await bench.idle(2)
    assert bench.model.error == 0
    for addr in RW_REGS:
        seen, error = await bench.read(addr)
        assert error == 0 and seen == bench.model.regs[addr]
