"""lor_mon alone: error sums, impulse counters, SNR and cable diagnostics against Python models."""

import math
import os
import random

import cocotb

from csr_model import NUM_PAIRS
from window_bench import WindowBench, default_regs, loop_word, slicer_word

ACC_MAX = (1 << 40) - 1
MSE_MAX = (1 << 32) - 1
ERR_MIN, ERR_MAX = -8192, 8191
IRQ_IMPULSE = 7
IRQ_DIAG_DONE = 8

# Windows after the realignment window in which the errors are skipped
REALIGN_BLOCK = (2, 44)


def snr_of(mse):
    """SNR_p in 1/256 dB from the leading one and the six bits below it."""
    if mse == 0:
        return 0xFFFF
    m = mse.bit_length() - 1
    i = (mse * 64 >> m) - 64
    value = (round(2560 * math.log10(64 * 64 * 85)) - round(2560 * math.log10(2 ** m))
             - round(2560 * math.log10(1 + i / 64)))
    return max(value, 0)


class MonModel:
    def __init__(self):
        self.acc = [0] * NUM_PAIRS
        self.impulses = [0] * NUM_PAIRS
        self.acc_saturated = 0
        self.snr = [0xFFFF] * NUM_PAIRS
        self.impulse_event = 0
        self.realignments = []
        self.skipped = 0
        self.align_skipped = 0

    def blocked(self, window):
        """The errors held in windows C + 2 to C + 44 of a realignment held in C
        are not the channel's."""
        first, last = REALIGN_BLOCK
        return any(c + first <= window <= c + last for c in self.realignments)

    def advance(self, errs, valid, impulse, enable, shift, window=0, realign=0,
                align_block=(0,) * NUM_PAIRS):
        """align_block: the pairs whose own alignment move blocks this window."""
        self.snr = [snr_of(m) for m in self.mse(shift)]
        if realign:
            self.realignments.append(window)
        if self.blocked(window):
            self.skipped += int(enable and any(valid))
            enable = 0
        counted = [enable and valid[p] and not align_block[p] for p in range(NUM_PAIRS)]
        self.align_skipped += sum(int(enable and valid[p] and align_block[p])
                                  for p in range(NUM_PAIRS))
        self.impulse_event = int(any(counted[p] and impulse[p] for p in range(NUM_PAIRS)))
        for p in range(NUM_PAIRS):
            if counted[p]:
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
                    "impulse": [0] * NUM_PAIRS, "enable": 0, "realign": 0,
                    "align_block": [0] * NUM_PAIRS}
        # Transmit line offset of lor_afe_if, signed
        self.line_offset = 0

    def drive(self):
        now = self.now
        self.bench.set_cfg(self.regs)
        outs = [{"err": now["err"][p], "valid": now["valid"][p], "impulse": now["impulse"][p]}
                for p in range(NUM_PAIRS)]
        self.dut.slc_mon_out_s9_i.value = slicer_word(outs)
        self.dut.seq_mon_loop_i.value = loop_word(mse=now["enable"])
        # The slicer raises the block bit in windows C + 2 to C + 44
        self.dut.slc_mon_realign_block_i.value = int(self.model.blocked(self.bench.window))
        self.dut.slc_mon_align_block_i.value = sum(b << p for p, b in
                                                   enumerate(self.now["align_block"]))
        self.dut.afe_mon_line_offset_i.value = self.line_offset & 7

    def sample(self):
        mse = int(self.dut.mon_csr_mse_o.value)
        counts = int(self.dut.mon_csr_impulse_count_o.value)
        snr = int(self.dut.mon_csr_snr_o.value)
        return ([(mse >> (32 * p)) & MSE_MAX for p in range(NUM_PAIRS)],
                [(counts >> (16 * p)) & 0xFFFF for p in range(NUM_PAIRS)],
                [(snr >> (16 * p)) & 0xFFFF for p in range(NUM_PAIRS)])

    def sample_irq(self):
        return int(self.dut.mon_csr_irq_o.value)

    async def start(self):
        await self.bench.start(self.drive)

    async def window(self):
        irq, seen = await self.bench.step(drive=self.drive, sample=self.sample,
                                          first=self.sample_irq)
        expected = (self.model.mse(self.regs[0x0058] & 0xF), list(self.model.impulses),
                    list(self.model.snr))
        assert seen == expected, f"window {self.bench.window}: seen {seen} expected {expected}"
        assert irq == self.model.impulse_event << IRQ_IMPULSE, \
            f"window {self.bench.window}: events {irq:#x}, impulse expected {self.model.impulse_event}"
        self.model.advance(self.now["err"], self.now["valid"], self.now["impulse"],
                           self.now["enable"], self.regs[0x0058] & 0xF, self.bench.window,
                           self.now["realign"], self.now["align_block"])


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
async def realignment_skips_errors(dut):
    """Realignments at least 19 windows apart, some close enough for their
    blocks to overlap. The errors held in each block leave the sum and the
    impulse count alone."""
    run = MonRun(dut, seed=11)
    await run.start()
    rng = run.rng
    gap = 0
    for _ in range(3000):
        run.now["err"] = [rng.randrange(ERR_MIN, ERR_MAX + 1) for _ in range(NUM_PAIRS)]
        run.now["valid"] = [int(rng.random() < 0.9) for _ in range(NUM_PAIRS)]
        run.now["impulse"] = [int(rng.random() < 0.3) for _ in range(NUM_PAIRS)]
        run.now["enable"] = int(rng.random() < 0.95)
        gap -= 1
        run.now["realign"] = int(gap <= 0 and rng.random() < 0.1)
        if run.now["realign"]:
            gap = rng.choice([19, 20, 30, 44, 45, 60, 200])
        await run.window()
    assert run.model.skipped > 500 and len(run.model.realignments) > 20


@cocotb.test()
async def alignment_move_skips_its_pair(dut):
    """A pair's own alignment move blocks its errors for 29 windows, out of the
    sum and the impulse count, while the other pairs count on. Moves of
    different pairs overlap, and some fall inside a realignment block."""
    run = MonRun(dut, seed=12)
    run.regs[0x0058] = 3
    await run.start()
    rng = run.rng
    left = [0] * NUM_PAIRS
    gap = 0
    for _ in range(2500):
        run.now["err"] = [rng.randrange(-3000, 3000) for _ in range(NUM_PAIRS)]
        run.now["valid"] = [int(rng.random() < 0.95) for _ in range(NUM_PAIRS)]
        run.now["impulse"] = [int(rng.random() < 0.2) for _ in range(NUM_PAIRS)]
        run.now["enable"] = 1
        for p in range(NUM_PAIRS):
            if left[p] == 0 and rng.random() < 0.01:
                left[p] = 29
        run.now["align_block"] = [int(n > 0) for n in left]
        left = [max(n - 1, 0) for n in left]
        gap -= 1
        run.now["realign"] = int(gap <= 0 and rng.random() < 0.01)
        if run.now["realign"]:
            gap = 60
        await run.window()
    assert run.model.align_skipped > 500 and len(run.model.realignments) > 5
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
    # A saturated counter still raises the event
    irq = await bench.step(drive=run.drive, first=run.sample_irq)
    assert irq[0] == 1 << IRQ_IMPULSE, f"events {irq[0]:#x}"


def check_snr_examples():
    """Hand-worked values of the SNR rule."""
    assert snr_of(1000) == 6507
    assert snr_of(1) == 14187
    assert snr_of(0) == 0xFFFF
    assert snr_of(MSE_MAX) == 0


@cocotb.test()
async def snr_over_the_range(dut):
    """Errors that walk the MSE through every leading-one position, small
    averages so the MSE moves quickly."""
    check_snr_examples()
    run = MonRun(dut, seed=11)
    run.regs[0x0058] = 1
    await run.start()
    rng = run.rng
    seen_exponents = set()
    for window in range(2500):
        scale = (window // 60) % 14
        run.now["err"] = [rng.randrange(-(1 << scale), (1 << scale)) for _ in range(NUM_PAIRS)]
        run.now["valid"] = [1] * NUM_PAIRS
        run.now["impulse"] = [0] * NUM_PAIRS
        run.now["enable"] = int(rng.random() < 0.95)
        if rng.random() < 0.01:
            run.regs[0x0058] = rng.randrange(4)
        await run.window()
        seen_exponents |= {m.bit_length() for m in run.model.mse(run.regs[0x0058] & 0xF)}
    assert len(seen_exponents) >= 20, f"MSE exponents reached {sorted(seen_exponents)}"


# Cable diagnostics, at full size unless the bench is built reduced
REDUCED = bool(os.environ.get("LOR_REDUCED"))
EC_TAPS = 32 if REDUCED else 224
EC_HEAD_TAPS = 8 if REDUCED else 32
LMS_LANES = -(-EC_TAPS // 12)
COEF_W = 26
TAIL_SCALE = 4
DIST_MASK = (1 << 24) - 1


def amplitude_of(tap, register):
    """Stated value on the head-tap LSB, the register being a signed integer."""
    stated = register >> 8
    return stated if tap < EC_HEAD_TAPS else stated * TAIL_SCALE


class DiagModel:
    """The search as the specification states it, stepped one window at a time."""

    def __init__(self):
        self.busy = 0
        self.start_window = None
        self.scan_start = None
        self.params = None
        self.best = None
        self.result = (0, 0, 0)
        self.done_window = None

    def window(self, t, start, params, read, line_offset=0):
        """Window t with diag_start held and the (pair, first, length) fields
        and the line offset held in it. read(pair, tap) gives the register the
        port shows for the tap in this window. Returns whether DIAG_DONE fires
        in window t + 1."""
        if self.busy and self.scan_start is not None and self.scan_start <= t:
            lane, phase = divmod(t - self.scan_start, 4)
            pair, first, _ = self.params
            for slot in range(3):
                tap = 12 * lane + 3 * phase + slot
                if first <= tap < EC_TAPS:
                    amp = amplitude_of(tap, read(pair, tap))
                    if abs(amp) > abs(self.best[1]):
                        self.best = (tap, amp)
        done = False
        if self.busy and t == self.scan_start + 4 * LMS_LANES:
            tap, amp = self.best
            # The distance counts from nominal tap 0, so the line offset of
            # the start window is added to the tap
            distance = max(tap + self.offset, 0) * self.params[2] & DIST_MASK
            self.result = (tap, amp, distance)
            self.busy = 0
            done = True
        elif start and not self.busy:
            self.busy = 1
            self.params = params
            self.offset = line_offset
            self.scan_start = t + 1 + (-(t + 1)) % 4
            self.best = (params[1], 0)
        return done


class CoefPort:
    """Echo registers of four pairs as the LMS update port presents them: lane
    l shows tap 12 l + 3 q + s in slot s of a window of phase q."""

    def __init__(self, rng):
        self.rng = rng
        self.regs = [[0] * EC_TAPS for _ in range(NUM_PAIRS)]

    def random_register(self, tap):
        width = 26 if tap < EC_HEAD_TAPS else 20
        return self.rng.randrange(-(1 << (width - 1)), 1 << (width - 1))

    def word(self, run, slot, phase):
        word = 0
        mask = (1 << COEF_W) - 1
        for p in reversed(range(NUM_PAIRS)):
            for lane in reversed(range(LMS_LANES)):
                tap = 12 * lane + 3 * phase + slot
                value = self.regs[p][tap] if run and tap < EC_TAPS else 0
                word = (word << COEF_W) | (value & mask)
        return word


class DiagRun(MonRun):
    def __init__(self, dut, seed):
        super().__init__(dut, seed)
        self.port = CoefPort(self.rng)
        self.diag = DiagModel()
        self.diag_start = 0
        self.bench.cycle_drive = self.drive_coef

    def drive_coef(self, run, slot, phase):
        self.dut.ec_mon_coef_i.value = self.port.word(run, slot, phase)

    def drive(self):
        super().drive()
        self.bench.set_cfg(self.regs, self.diag_start)

    def sample_diag(self):
        d = self.dut
        amp = int(d.mon_csr_diag_amplitude_o.value)
        amp -= (amp >> 17) << 18
        return (int(d.mon_csr_diag_busy_o.value),
                (int(d.mon_csr_diag_tap_o.value), amp, int(d.mon_csr_diag_distance_o.value)))

    def set_diag(self, pair, first, length):
        self.regs[0x00E4] = length << 16 | first << 8 | pair << 4

    async def diag_window(self, start=0):
        """One window with START held or not. Returns the DIAG_DONE event seen in
        slot 0 of the next window, checked against the model there."""
        self.diag_start = start
        diag_ctrl = self.regs[0x00E4]
        params = ((diag_ctrl >> 4) & 3, (diag_ctrl >> 8) & 0xFF, diag_ctrl >> 16)
        t = self.bench.window + 1
        irq, seen = await self.bench.step(drive=self.drive, sample=self.sample_diag,
                                          first=self.sample_irq)
        expected_done = getattr(self, "pending_done", False)
        assert (irq >> IRQ_DIAG_DONE) & 1 == int(expected_done), f"window {t}: events {irq:#x}"
        expected = (self.diag.busy, self.diag.result)
        assert seen == expected, f"window {t}: diag {seen} expected {expected}"
        self.pending_done = self.diag.window(t, start, params,
                                             lambda p, tap: self.port.regs[p][tap],
                                             self.line_offset)
        return expected_done


async def diag_search(run, pair, first, length, churn=0):
    """Start one search and run it to DIAG_DONE, changing churn taps a window."""
    run.set_diag(pair, first, length)
    await run.diag_window(start=1)
    for _ in range(4 * LMS_LANES + 8):
        for _ in range(churn):
            p = run.rng.randrange(NUM_PAIRS)
            tap = run.rng.randrange(EC_TAPS)
            run.port.regs[p][tap] = run.port.random_register(tap)
        # Moving the fields under a running search must not matter
        run.set_diag(run.rng.randrange(4), run.rng.randrange(256), run.rng.randrange(1 << 16))
        if await run.diag_window():
            return run.diag.result
    raise AssertionError("no DIAG_DONE")


@cocotb.test()
async def diag_reflections(dut):
    """Planted reflections in the head and the tail bank, ties between the banks,
    a first tap past the hybrid and a search that sees no tap at all."""
    run = DiagRun(dut, seed=20)
    await run.start()
    regs = run.port.regs
    for p in range(NUM_PAIRS):
        for tap in range(EC_TAPS):
            regs[p][tap] = run.rng.randrange(-300, 300)
    for _ in range(3):
        await run.diag_window()
    # Hybrid at tap 2, a fault near 10 m in the head bank and a far one in the tail
    regs[1][2] = 90000 << 8
    regs[1][20] = -1500 << 8
    regs[1][120] = 300 << 8
    result = await diag_search(run, pair=1, first=8, length=412)
    assert result == (20, -1500, 20 * 412), result
    # The tail reflection wins once it is larger on the common scale
    regs[1][120] = 400 << 8
    result = await diag_search(run, pair=1, first=8, length=412)
    assert result == (120, 1600, 120 * 412), result
    # Equal magnitudes across the banks: the lowest tap wins
    regs[2][25] = -1600 << 8
    regs[2][40] = 400 << 8
    regs[2][41] = -400 << 8
    result = await diag_search(run, pair=2, first=3, length=1)
    assert result == (25, -1600, 25), result
    # The hybrid itself when the search starts at tap 0
    result = await diag_search(run, pair=1, first=0, length=0xFFFF)
    assert result == (2, 90000, 2 * 0xFFFF), result
    # No tap takes part
    result = await diag_search(run, pair=3, first=230, length=7)
    assert result == (230, 0, 230 * 7), result


@cocotb.test()
async def diag_random(dut):
    """Random registers that change under the search, START at random times
    including while busy, every pair and first tap."""
    run = DiagRun(dut, seed=21)
    await run.start()
    for p in range(NUM_PAIRS):
        for tap in range(EC_TAPS):
            run.port.regs[p][tap] = run.port.random_register(tap)
    dones = 0
    for window in range(1500):
        for _ in range(6):
            p = run.rng.randrange(NUM_PAIRS)
            tap = run.rng.randrange(EC_TAPS)
            run.port.regs[p][tap] = run.port.random_register(tap)
        if run.rng.random() < 0.05:
            first = run.rng.choice([0, 1, EC_HEAD_TAPS - 1, EC_HEAD_TAPS, EC_TAPS - 1, EC_TAPS,
                                    255, run.rng.randrange(256)])
            run.set_diag(run.rng.randrange(4), first, run.rng.choice([0xFFFF,
                                                                      run.rng.randrange(1 << 16)]))
        # The line walks under the search, only the start window's offset counts
        if run.rng.random() < 0.2:
            run.line_offset = max(min(run.line_offset + run.rng.choice([-1, 1]), 2), -2)
        dones += await run.diag_window(start=int(run.rng.random() < 0.04))
    assert dones >= 8, f"{dones} searches completed"


@cocotb.test()
async def diag_line_offset(dut):
    """The distance is max(j + o_d, 0) times TAP_LENGTH, with o_d the line
    offset held in the start window, and DIAG_TAP stays j. A line that moves
    during the search does not change the result."""
    run = DiagRun(dut, seed=22)
    await run.start()
    regs = run.port.regs
    for p in range(NUM_PAIRS):
        for tap in range(EC_TAPS):
            regs[p][tap] = run.rng.randrange(-50, 50)
    regs[0][20] = -2000 << 8
    regs[0][1] = 5000 << 8
    for _ in range(3):
        await run.diag_window()
    for offset, first, length, expected in ((-1, 8, 412, (20, -2000, 19 * 412)),
                                            (2, 8, 412, (20, -2000, 22 * 412)),
                                            (-2, 0, 1000, (1, 5000, 0)),
                                            (-1, 1, 1000, (1, 5000, 0)),
                                            (2, 255, 0xFFFF, (255, 0, 257 * 0xFFFF & DIST_MASK)),
                                            (0, 8, 3, (20, -2000, 60))):
        run.line_offset = offset
        run.set_diag(0, first, length)
        await run.diag_window(start=1)
        run.line_offset = -offset
        for _ in range(4 * LMS_LANES + 8):
            if await run.diag_window():
                break
        assert run.diag.result == expected, (offset, run.diag.result)
