"""lor_ted alone: Mueller-Muller detector and the loop filter against a Python model."""

import random

import cocotb

from csr_model import NUM_PAIRS
from window_bench import WindowBench, default_regs, loop_word, slicer_word, to_signed

SOFT_MIN, SOFT_MAX = -8192, 8191


class TedModel:
    def __init__(self):
        self.soft_9 = [0] * NUM_PAIRS
        self.soft_10 = [0] * NUM_PAIRS
        self.rebuilt_10 = [0] * NUM_PAIRS
        self.integ = 0
        self.phase = 0
        self.saturated = 0

    def code(self):
        return (self.phase >> 14) & 0x3FF

    def advance(self, soft_8, rebuilt_9, qualify, enable, ref_pair, kp, ki):
        r = ref_pair
        ted = self.soft_9[r] * self.rebuilt_10[r] - self.soft_10[r] * rebuilt_9[r]
        assert -(1 << 27) <= ted < (1 << 27)
        if enable and qualify[r]:
            integ = self.integ + (ted >> ki)
            if integ > (1 << 31) - 1 or integ < -(1 << 31):
                self.saturated += 1
            integ = min(max(integ, -(1 << 31)), (1 << 31) - 1)
            self.phase = (self.phase + (ted >> kp) + (self.integ >> 8)) % (1 << 28)
            self.integ = integ
        self.soft_10 = list(self.soft_9)
        self.soft_9 = list(soft_8)
        self.rebuilt_10 = list(rebuilt_9)


def random_symbol(rng, extreme):
    if extreme:
        return rng.choice([SOFT_MIN, SOFT_MAX, SOFT_MIN + 1, 512, -512])
    return rng.randrange(SOFT_MIN, SOFT_MAX + 1)


def quadrature(n):
    return 1 if n % 4 in (0, 1) else -1


async def run_loop(dut, seed, windows, kp_range, ki_range, extreme_rate, pattern=False):
    rng = random.Random(seed)
    bench = WindowBench(dut)
    model = TedModel()
    regs = default_regs()
    now = {}

    def new_inputs():
        now["soft"] = [random_symbol(rng, rng.random() < extreme_rate) for _ in range(NUM_PAIRS)]
        now["rebuilt"] = [random_symbol(rng, rng.random() < extreme_rate) for _ in range(NUM_PAIRS)]
        now["qualify"] = [int(rng.random() < 0.85) for _ in range(NUM_PAIRS)]
        now["enable"] = int(rng.random() < 0.9)
        # In pattern bursts s(n) and x(n + 1) follow one quadrature sequence, so
        # the detector gives a steady +-2 A B and drives the integrator to its rails
        window = bench.window + 1
        if pattern and (window // 100) % 3 != 2:
            sign = 1 if (window // 300) % 2 == 0 else -1
            level = quadrature(window - 8)
            now["soft"] = [sign * 8191 * level] * NUM_PAIRS
            now["rebuilt"] = [8191 * level] * NUM_PAIRS
        if rng.random() < 0.05:
            regs[0x0004] = rng.randrange(4) << 4
        if rng.random() < 0.05:
            regs[0x0048] = rng.randrange(*kp_range) << 16 | rng.randrange(*ki_range) << 24

    def drive():
        bench.set_cfg(regs)
        dut.ffe_ted_soft_s8_i.value = sum((s & 0x3FFF) << (14 * p) for p, s in enumerate(now["soft"]))
        dut.slc_ted_out_s9_i.value = slicer_word([{"rebuilt": x} for x in now["rebuilt"]])
        dut.slc_ted_qualify_i.value = sum(q << p for p, q in enumerate(now["qualify"]))
        dut.seq_ted_loop_i.value = loop_word(ted=now["enable"])

    regs[0x0048] = rng.randrange(*kp_range) << 16 | rng.randrange(*ki_range) << 24
    now.update(soft=[0] * 4, rebuilt=[0] * 4, qualify=[0] * 4, enable=0)
    await bench.start(drive)
    for window in range(windows):
        new_inputs()
        seen = await bench.step(drive=drive, sample=lambda: int(dut.ted_afe_phase_o.value))
        assert seen == model.code(), f"window {window}: phase code {seen} expected {model.code()}"
        model.advance(now["soft"], now["rebuilt"], now["qualify"], now["enable"],
                      (regs[0x0004] >> 4) & 3, (regs[0x0048] >> 16) & 31, (regs[0x0048] >> 24) & 31)
    # The integrator and phase inside the unit must match as well
    seen = await bench.step(drive=drive, sample=lambda: (to_signed(int(dut.integ_q.value), 32),
                                                         int(dut.phase_q.value)))
    assert seen == (model.integ, model.phase), f"loop state {seen}, expected {(model.integ, model.phase)}"
    return model


@cocotb.test()
async def loop_typical_gains(dut):
    await run_loop(dut, seed=3, windows=1500, kp_range=(8, 16), ki_range=(10, 20), extreme_rate=0.1)


@cocotb.test()
async def loop_strong_gains_and_saturation(dut):
    model = await run_loop(dut, seed=4, windows=1500, kp_range=(0, 4), ki_range=(0, 3),
                           extreme_rate=0.6, pattern=True)
    assert model.saturated > 0, "the integrator never saturated"


@cocotb.test()
async def loop_all_shifts(dut):
    await run_loop(dut, seed=5, windows=1500, kp_range=(0, 32), ki_range=(0, 32), extreme_rate=0.3)
