"""Register map of lor_top through APB, with the datapath checked every window."""

import random

import cocotb
from lortb import ApbItem, ClipBursts, LorTest, RandomSource, regmap, run_uvm_test
from top_common import check

SEED = 11
SHORT_DURATIONS = {"DURATION_AGC": 3, "DURATION_ECHO": 3, "DURATION_FFE": 3,
                   "DURATION_NEXT": 3, "DURATION_DFE": 3}


class RegisterTest(LorTest):
    def configure(self, env):
        env.make_source = lambda run: RandomSource(SEED + run)

    async def read_all(self, env, names=None):
        regs = [regmap.BY_NAME[n] for n in names] if names else regmap.REGISTERS
        items = [ApbItem(addr=reg.addr, prot=self.rng.randrange(8)) for reg in regs]
        return await env.transfers(items)

    async def body(self):
        env = self.env
        self.rng = random.Random(SEED)
        await env.start_bench()

        # Reset values, read back to back from the first cycle after rst_n rises
        records = await env.hard_reset(
            8, [ApbItem(addr=reg.addr) for reg in regmap.REGISTERS], apb_offset=0)
        check(records[0].wait_states >= 1,
              "first access after rst_n rose completed without waiting for lor_csr")
        for reg, record in zip(regmap.REGISTERS, records):
            if reg.name not in regmap.STATUS_NAMES:
                check(record.data == reg.reset,
                      f"{reg.name} reset value 0x{record.data:08X}, expected 0x{reg.reset:08X}")
        self.results["first access wait states"] = records[0].wait_states

        # Status reset values at a settled window
        await env.pins.until_window(20)
        for reg, record in zip(regmap.REGISTERS, await self.read_all(env)):
            if reg.name in regmap.STATUS_NAMES and reg.name != "STATUS":
                check(record.data == reg.reset,
                      f"{reg.name} in idle 0x{record.data:08X}, expected 0x{reg.reset:08X}")
        status = (await env.read("STATUS")).data
        check(status == regmap.STATUS_DP_READY,
              f"STATUS in idle 0x{status:08X}, expected DP_READY alone")

        # Every RW field, whole words then byte strobes
        rw_regs = [reg for reg in regmap.REGISTERS if reg.access == "RW"]
        for reg in rw_regs:
            for _ in range(3):
                value = self.rng.getrandbits(32)
                if reg.name == "CTRL":
                    value &= ~(regmap.CTRL_SOFT_RESET | regmap.CTRL_START)
                strobe = 0xF if _ == 0 else self.rng.randrange(16)
                await env.write(reg.name, value, strobe, prot=self.rng.randrange(8),
                                finish_slot=self.rng.choice((None, 0, 1, 2)))
                readback = (await env.read(reg.name)).data
                check(readback == env.mirror.read(reg.addr),
                      f"{reg.name} after write 0x{value:08X} strobe {strobe:X}: "
                      f"0x{readback:08X}, expected 0x{env.mirror.read(reg.addr):08X}")
            for bit in range(32):
                value = 0 if reg.name == "CTRL" and bit < 2 else 1 << bit
                await env.write(reg.name, value)
                readback = (await env.read(reg.name)).data
                check(readback == value & reg.mask,
                      f"{reg.name} after writing bit {bit}: 0x{readback:08X}")
            await env.write(reg.name, reg.reset)
        self.results["RW registers"] = len(rw_regs)

        # Writes to read-only registers change nothing
        for name in ("ID", "STATUS", "PGA", "PHASE", "GAIN_0", "MSE_3", "COUNT_1"):
            await env.write(name, 0xFFFF_FFFF)
        records = await self.read_all(env, ["ID", "PGA", "PHASE", "GAIN_0"])
        check(records[0].data == regmap.BLOCK_ID, "ID changed by a write")

        # Unmapped addresses and the coefficient window answer PSLVERR
        unmapped = regmap.unmapped_addresses()
        probes = [0x002C, 0x005C, 0x0068, 0x007C, 0x00B8, 0x00BC, 0x01FC, 0x7FFC]
        check(not any(regmap.is_mapped(addr) for addr in probes), "a fixed probe is a register")
        probes += self.rng.sample(unmapped, 24)
        # Window addresses outside every block of the reduced build
        probes += [0x8080, 0x83FC, 0x9030, 0xA160, 0xA300, 0xFFFC]
        items = []
        for addr in probes:
            items.append(ApbItem(write=True, addr=addr, data=self.rng.getrandbits(32)))
            items.append(ApbItem(addr=addr))
        records = await env.transfers(items)
        check(all(record.slverr for record in records), "an unmapped access completed without PSLVERR")
        check(all(record.data == 0 for record in records[1::2]), "an unmapped read returned data")
        before = dict(env.mirror.values)
        for reg, record in zip(regmap.REGISTERS, await self.read_all(env)):
            if reg.addr in before and reg.name != "IRQ_STATUS":
                check(record.data == before[reg.addr],
                      f"{reg.name} changed by an unmapped write")
        self.results["PSLVERR probes"] = len(records)

        # IRQ_STATUS: clip, export ready and data mode events, W1C with strobes
        env.run.clips = ClipBursts(SEED, rate=1 / 50)
        for name, value in SHORT_DURATIONS.items():
            await env.write(name, value)
        basic = regmap.IRQ_EXPORT_READY | regmap.IRQ_DATA_MODE | regmap.IRQ_CLIP
        await env.write("IRQ_ENABLE", basic)
        await env.write("CTRL", regmap.CTRL_START)
        for _ in range(400):
            await env.pins.cycles(3)
            if env.cfg.irq_status & basic == basic:
                break
        check(env.cfg.irq_status & basic == basic,
              f"model never raised every interrupt (IRQ_STATUS 0x{env.cfg.irq_status:X})")
        env.run.clips = None
        await env.pins.cycles(3 * 30)
        seen = (await env.read("IRQ_STATUS", finish_slot=2)).data
        check(seen & basic == basic, f"IRQ_STATUS 0x{seen:X} after all three events")
        check(env.pins.sample.irq == 1, "irq_o low with every interrupt enabled and pending")

        await env.write("IRQ_STATUS", regmap.IRQ_BITS, strobe=0x0)
        check((await env.read("IRQ_STATUS")).data == seen, "W1C with no strobe cleared bits")
        await env.write("IRQ_ENABLE", 0x0)
        await env.pins.cycles(2)
        check(env.pins.sample.irq == 0, "irq_o high with IRQ_ENABLE clear")
        await env.write("IRQ_ENABLE", regmap.IRQ_DATA_MODE)
        await env.write("IRQ_STATUS", regmap.IRQ_DATA_MODE)
        check((await env.read("IRQ_STATUS")).data == seen & ~regmap.IRQ_DATA_MODE,
              "W1C of DATA_MODE")
        await env.pins.cycles(2)
        check(env.pins.sample.irq == 0, "irq_o high after its only enabled bit was cleared")
        await env.write("IRQ_STATUS", regmap.IRQ_BITS)
        check((await env.read("IRQ_STATUS")).data == 0x0, "W1C of the remaining bits")
        await env.pins.cycles(3 * 20)
        self.results["IRQ events"] = "export ready, data mode, clip"

        # Hard reset in data mode, first access one cycle after rst_n rises
        records = await env.hard_reset(5, [ApbItem(addr=0x0004), ApbItem(addr=0x0000),
                                           ApbItem(write=True, addr=0x0064, data=0x1B)],
                                       apb_offset=1)
        check(records[0].data == 0 and records[1].data == regmap.BLOCK_ID,
              "reads after a hard reset returned wrong data")
        check((await env.read("PAIR_MAP")).data == 0x1B, "PAIR_MAP write after hard reset lost")
        await env.pins.until_window(40)


@cocotb.test()
async def registers(dut):
    await run_uvm_test(RegisterTest)
