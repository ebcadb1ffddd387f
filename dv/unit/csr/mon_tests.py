"""lor_mon alone: leaky squared-error sums and impulse counters against a Python model."""

import random

import cocotb

from csr_model import NUM_PAIRS
from window_bench import WindowBench, default_regs, loop_word, slicer_word

ACC_MAX = (1 << 40) - 1
MSE_MAX = (1 << 32) - 1
ERR_MIN, ERR_MAX = -8192, 8191


class MonModel:
    def __init__(self):
        self.acc = [0] * NUM_PAIRS
        self.impulses = [0] * NUM_PAIRS
        self.acc_saturated = 0

    def advance(self, errs, valid, impulse, enable, shift):
        for p in range(NUM_PAIRS):
            if enable and valid[p]:
                acc = self.acc[p] - (self.acc[p] >> shift) + errs[p] * errs[p]
                if acc > ACC_MAX:
                    self.acc_saturated += 1
                self.acc[p] = min(acc, ACC_MAX)
                if impulse[p]:
                    self.impulses[p] = min(self.impulses[p] + 1, 0xFFFF)

    def mse(self, shift):
        return [min(acc >> shift, MSE_MAX) for acc in self.acc]


class MonRun:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.bench = WindowBench(dut)
        self.model = MonModel()
        self.regs = default_regs()
        self.now = {"err": [0] * NUM_PAIRS, "valid": [0] * NUM_PAIRS,
                    "impulse": [0] * NUM_PAIRS, "enable": 0}

    def drive(self):
        now = self.now
        self.bench.set_cfg(self.regs)
        outs = [{"err": now["err"][p], "valid": now["valid"][p], "impulse": now["impulse"][p]}
                for p in range(NUM_PAIRS)]
        self.dut.slc_mon_out_s9_i.value = slicer_word(outs)
        self.dut.seq_mon_loop_i.value = loop_word(mse=now["enable"])

    def sample(self):
        mse = int(self.dut.mon_csr_mse_o.value)
        counts = int(self.dut.mon_csr_impulse_count_o.value)
        return ([(mse >> (32 * p)) & MSE_MAX for p in range(NUM_PAIRS)],
                [(counts >> (16 * p)) & 0xFFFF for p in range(NUM_PAIRS)])

    async def start(self):
        await self.bench.start(self.drive)

    async def window(self):
        seen = await self.bench.step(drive=self.drive, sample=self.sample)
        expected = (self.model.mse(self.regs[0x0058] & 0xF), list(self.model.impulses))
        assert seen == expected, f"window {self.bench.window}: seen {seen} expected {expected}"
        self.model.advance(self.now["err"], self.now["valid"], self.now["impulse"],
                           self.now["enable"], self.regs[0x0058] & 0xF)


@cocotb.test()
async def random_errors(dut):
    run = MonRun(dut, seed=8)
    await run.start()
    rng = run.rng
    for _ in range(3000):
        run.now["err"] = [rng.choice([rng.randrange(-64, 64), rng.randrange(ERR_MIN, ERR_MAX + 1),
                                      ERR_MIN, ERR_MAX]) for _ in range(NUM_PAIRS)]
        run.now["valid"] = [int(rng.random() < 0.9) for _ in range(NUM_PAIRS)]
        run.now["impulse"] = [int(rng.random() < 0.3) for _ in range(NUM_PAIRS)]
        run.now["enable"] = int(rng.random() < 0.9)
        if rng.random() < 0.02:
            run.regs[0x0058] = rng.randrange(16)
        await run.window()
    assert all(count > 0 for count in run.model.impulses)


@cocotb.test()
async def sum_saturation(dut):
    """Full-scale errors at the longest average reach the 40-bit ceiling, then a
    zero shift with the average held reads the 32-bit ceiling."""
    run = MonRun(dut, seed=9)
    run.regs[0x0058] = 15
    await run.start()
    run.now.update(err=[ERR_MIN, ERR_MAX, ERR_MIN, -ERR_MAX], valid=[1] * 4, impulse=[0] * 4,
                   enable=1)
    for _ in range(26000):
        await run.window()
        if run.model.acc_saturated > 8:
            break
    assert run.model.acc_saturated > 0, "the 40-bit sum never saturated"
    run.now["enable"] = 0
    run.regs[0x0058] = 0
    for _ in range(3):
        await run.window()
    assert run.model.mse(0)[0] == MSE_MAX


@cocotb.test()
async def impulse_counter_saturates(dut):
    run = MonRun(dut, seed=10)
    await run.start()
    run.now.update(err=[100] * 4, valid=[1, 1, 0, 1], impulse=[1, 0, 1, 1], enable=1)
    # 65540 counted windows, sampled without the per-window model to save time
    bench = run.bench
    for _ in range(65540):
        await bench.step(drive=run.drive)
    seen = await bench.step(drive=run.drive, sample=run.sample)
    assert seen[1] == [0xFFFF, 0, 0, 0xFFFF], f"impulse counters {seen[1]}"
