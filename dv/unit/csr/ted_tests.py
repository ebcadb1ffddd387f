"""lor_ted alone: first-precursor timing detector, restart clear and the loop filter against a Python model."""

import random

import cocotb

from csr_model import NUM_PAIRS
from window_bench import WindowBench, default_regs, loop_word, slicer_word, to_signed

SOFT_MIN, SOFT_MAX = -8192, 8191
ERR_MIN, ERR_MAX = -8192, 8191


class TedModel:
    def __init__(self):
        self.err_prev = [0] * NUM_PAIRS
        self.integ = 0
        self.phase = 0
        self.saturated = 0

    def code(self):
        return (self.phase >> 14) & 0x3FF

    def advance(self, err, rebuilt, qualify, enable, restart, ref_pair, kp, ki, target):
        r = ref_pair
        sign = 1 if rebuilt[r] >= 0 else -1
        ted = (target << 7) - (sign * self.err_prev[r] << 9)
        assert -(1 << 23) <= ted < (1 << 23)
        if restart:
            self.integ = 0
            self.phase = 0
        elif enable and qualify[r]:
            integ = self.integ + (ted >> ki)
            if integ > (1 << 31) - 1 or integ < -(1 << 31):
                self.saturated += 1
            integ = min(max(integ, -(1 << 31)), (1 << 31) - 1)
            self.phase = (self.phase + (ted >> kp) + (self.integ >> 8)) % (1 << 28)
            self.integ = integ
        self.err_prev = list(err)


def random_value(rng, extreme):
    if extreme:
        return rng.choice([SOFT_MIN, SOFT_MAX, SOFT_MIN + 1, 512, -512, 0, -1])
    return rng.randrange(SOFT_MIN, SOFT_MAX + 1)


async def run_loop(dut, seed, windows, kp_range, ki_range, extreme_rate, pattern=False,
                   restart_rate=0.0):
    rng = random.Random(seed)
    bench = WindowBench(dut)
    model = TedModel()
    regs = default_regs()
    now = {}

    def new_inputs():
        now["err"] = [random_value(rng, rng.random() < extreme_rate) for _ in range(NUM_PAIRS)]
        now["rebuilt"] = [random_value(rng, rng.random() < extreme_rate) for _ in range(NUM_PAIRS)]
        now["qualify"] = [int(rng.random() < 0.85) for _ in range(NUM_PAIRS)]
        now["enable"] = int(rng.random() < 0.9)
        now["restart"] = int(rng.random() < restart_rate)
        # In pattern bursts the error of one window and the symbol sign of the
        # next agree, so the detector sits at a rail and drives the integrator
        # to saturation
        window = bench.window + 1
        if pattern and (window // 100) % 5 != 4:
            sign = 1 if window < 1200 else -1
            now["err"] = [sign * ERR_MAX] * NUM_PAIRS
            now["rebuilt"] = [512] * NUM_PAIRS
        if rng.random() < 0.05:
            regs[0x0004] = rng.randrange(4) << 4
        if rng.random() < 0.05:
            regs[0x0048] = rng.randrange(*kp_range) << 16 | rng.randrange(*ki_range) << 24
        if rng.random() < 0.05:
            regs[0x00C0] = rng.choice([0, 3, 255, rng.randrange(256)])

    def drive():
        bench.set_cfg(regs)
        dut.slc_ted_out_s9_i.value = slicer_word(
            [{"err": e, "rebuilt": x} for e, x in zip(now["err"], now["rebuilt"])])
        dut.slc_ted_qualify_i.value = sum(q << p for p, q in enumerate(now["qualify"]))
        dut.seq_ted_loop_i.value = loop_word(ted=now["enable"])
        dut.seq_ted_restart_i.value = now["restart"]

    regs[0x0048] = rng.randrange(*kp_range) << 16 | rng.randrange(*ki_range) << 24
    regs[0x00C0] = 3
    now.update(err=[0] * 4, rebuilt=[0] * 4, qualify=[0] * 4, enable=0, restart=0)
    await bench.start(drive)
    restarts = 0
    for window in range(windows):
        new_inputs()
        seen = await bench.step(drive=drive, sample=lambda: int(dut.ted_afe_phase_o.value))
        assert seen == model.code(), f"window {window}: phase code {seen} expected {model.code()}"
        restarts += now["restart"]
        model.advance(now["err"], now["rebuilt"], now["qualify"], now["enable"], now["restart"],
                      (regs[0x0004] >> 4) & 3, (regs[0x0048] >> 16) & 31, (regs[0x0048] >> 24) & 31,
                      regs[0x00C0] & 0xFF)
    # The integrator and phase inside the unit must match as well
    seen = await bench.step(drive=drive, sample=lambda: (to_signed(int(dut.integ_q.value), 32),
                                                         int(dut.phase_q.value)))
    assert seen == (model.integ, model.phase), f"loop state {seen}, expected {(model.integ, model.phase)}"
    assert restarts > 0 or restart_rate == 0
    return model


@cocotb.test()
async def loop_typical_gains(dut):
    await run_loop(dut, seed=3, windows=1500, kp_range=(8, 16), ki_range=(10, 20), extreme_rate=0.1)


@cocotb.test()
async def loop_strong_gains_and_saturation(dut):
    model = await run_loop(dut, seed=4, windows=2000, kp_range=(0, 4), ki_range=(0, 2),
                           extreme_rate=0.6, pattern=True)
    assert model.saturated > 0, "the integrator never saturated"


@cocotb.test()
async def loop_all_shifts(dut):
    await run_loop(dut, seed=5, windows=1500, kp_range=(0, 32), ki_range=(0, 32), extreme_rate=0.3)


@cocotb.test()
async def restart_clears_the_loop(dut):
    """Restart windows, some with the loop enabled and qualified, clear the
    integrator and the phase at their end edge."""
    model = await run_loop(dut, seed=6, windows=1500, kp_range=(2, 10), ki_range=(4, 12),
                           extreme_rate=0.3, restart_rate=0.02)
    assert model.integ != 0 or model.phase != 0, "the loop never moved"


@cocotb.test()
async def target_alone_moves_the_phase(dut):
    """With zero error the detector is 128 TARGET, so the phase walks forward at a
    rate set by the target and the gains alone."""
    bench = WindowBench(dut)
    regs = default_regs()
    regs[0x0048] = 4 << 16 | 31 << 24
    regs[0x00C0] = 200

    def drive():
        bench.set_cfg(regs)
        dut.slc_ted_out_s9_i.value = slicer_word([{"err": 0, "rebuilt": -512}] * NUM_PAIRS)
        dut.slc_ted_qualify_i.value = 0xF
        dut.seq_ted_loop_i.value = loop_word(ted=1)
        dut.seq_ted_restart_i.value = 0

    await bench.start(drive)
    windows = 400
    for _ in range(windows):
        await bench.step(drive=drive)
    seen = await bench.step(drive=drive, sample=lambda: (to_signed(int(dut.integ_q.value), 32),
                                                         int(dut.phase_q.value)))
    # ted = 25600 every window: prop step 1600, integ step 25600 >> 31 = 0
    assert seen == (0, windows * 1600), seen
