"""lor_ted alone: first-precursor timing detector, restart clear, the loop filter, the
slave-role flywheel and gears and the master-role follower against a Python model."""

import random

import cocotb

from csr_model import NUM_PAIRS
from window_bench import WindowBench, default_regs, loop_word, slicer_word, to_signed

SOFT_MIN, SOFT_MAX = -8192, 8191
ERR_MIN, ERR_MAX = -8192, 8191


FOLLOW_BITS = 14
FOLLOW_MOD = 1 << FOLLOW_BITS
CODE_BITS = 10
CROSS_HYSTERESIS = 16
CROSS_HOLD = 18
LINE_OFFSET_MAX = 2
GEAR_MAX = 15
TED_GEAR = 0x0114
LIMIT_MARGIN = CROSS_HYSTERESIS + 1
DATA_SETTLE = 64
HALF_SYMBOL = 1 << 23
HOLD_STEP_MARGIN = 1
SEQ_EXPORT = 6
SLEW_MAX = 255


def rs(value, shift):
    """Shift with halves rounded away from zero."""
    if shift == 0:
        return value
    return (value + (1 << (shift - 1)) - (value < 0)) >> shift


def training(sign):
    """Slicer output of a training decision, sign +1 or -1."""
    return {"dec": 8 * sign, "sign": int(sign < 0), "unreduced": 512 * sign, "rebuilt": 512 * sign}


def data(unreduced, rebuilt=0, dec=1):
    """Slicer output in data mode, where the decision is odd."""
    return {"dec": dec | 1, "unreduced": unreduced, "rebuilt": rebuilt}


RESIDUAL = {}


def detector(target, symbol, err_prev):
    """ted from the Timing loop section, symbol the reference pair's slicer output."""
    if symbol.get("dec", 0) & 1:
        return (target << 7) - rs(3 * symbol["unreduced"] * err_prev, 2)
    sign = -1 if symbol.get("sign", 0) else 1
    return (target << 7) - sign * (err_prev << 9)


def acquisition_detector(err, err_prev, err_before):
    """ted while the slave role acquires: with z(n) = e(n) - rs(e(n - 1), 1),
    (sg(z(n)) z(n - 1) - sg(z(n - 1)) z(n)) 2^9, where sg(0) is +1."""
    z = err - rs(err_prev, 1)
    z_prev = err_prev - rs(err_before, 1)
    sign = 1 if z >= 0 else -1
    sign_prev = 1 if z_prev >= 0 else -1
    return (sign * z_prev - sign_prev * z) * 512


def follow_diff(u, o):
    """(u - o) mod 2^14 read as a signed 14-bit number."""
    d = (u - o) % FOLLOW_MOD
    return d - FOLLOW_MOD if d >= FOLLOW_MOD // 2 else d


def whole_symbols(o):
    """o[13:10] read as a signed 4-bit number."""
    f = o >> CODE_BITS
    return f - 16 if f >= 8 else f


def gear_last(gear, kp_acq, ki_acq, kp, ki, step=1):
    """STEP 0 runs at KP and KI at once, which counts as the last gear."""
    return step == 0 or gear == GEAR_MAX or (kp_acq + gear >= kp and ki_acq + 2 * gear >= ki)


def gear_word(kp_acq, ki_acq, step):
    """TED_GEAR: [4:0] KP_ACQ, [12:8] KI_ACQ, [31:16] STEP."""
    return step << 16 | ki_acq << 8 | kp_acq


def gear_fields(word):
    return word & 31, word >> 8 & 31, word >> 16 & 0xFFFF


class TedModel:
    """Timing loop and master-role follower, from the Timing loop and Master
    role sections. The outputs of window T are read before advance(T)."""

    def __init__(self):
        self.err_prev = [0] * NUM_PAIRS
        self.err_before = [0] * NUM_PAIRS
        self.integ = 0
        self.phase = 0
        self.saturated = 0
        self.clamps = 0
        # Clamps that kept an integrator step out, below and above
        self.clamped_integ = [0, 0]
        # Follower
        self.pos = 0
        self.since_step = 0
        self.hold = 0
        # Direction of the last crossing while the code stays near the boundary
        self.last = 0
        self.acq_count = 0
        self.acquired = 0
        self.settle = 0
        self.released = 0
        self.hold_count = 0
        self.hold_steps = 0
        self.realign = (0, 0)
        self.steps = 0
        self.blocked = 0
        self.crossings = []
        # Line range block of the last window and the one before it
        self.line_block = 0
        self.line_block_prev = 0
        self.range_blocks = 0
        # Slave-role gears
        self.gear = 0
        self.gear_count = 0
        self.flywheel_windows = 0
        self.acquiring_windows = 0

    def acquiring(self, master, freq):
        """Slave-role frequency acquisition until the hold releases."""
        return bool(freq and not master and not self.released)

    def detect(self, err, symbols, ref_pair, target, master=0, freq=0):
        """ted of this window, err the errors of this window."""
        r = ref_pair
        if self.acquiring(master, freq):
            return acquisition_detector(err[r], self.err_prev[r], self.err_before[r])
        return detector(target, symbols[r], self.err_prev[r])

    def code(self, master=0):
        if master:
            return self.pos & 0x3FF
        return (self.phase >> 14) & 0x3FF

    def line_target(self):
        return whole_symbols(self.pos)

    def freq_locked(self, master, hold_level, kp, ki, gear):
        """Slave role, released and in the last gear, from the values held in the window."""
        kp_acq, ki_acq, step = gear
        released = hold_level == 0 or self.released
        return int(not master and released and gear_last(self.gear, kp_acq, ki_acq, kp, ki, step))

    def irq(self):
        return int(self.line_block and not self.line_block_prev)

    def _range_block(self, d, slew, deadband, acquired):
        """Whether the follower would take a crossing that leaves the line range."""
        allowed = self.hold == 0 and (not acquired or self.since_step >= max(slew, 1))
        step = 1 if d > 0 else -1
        if not allowed or abs(d) <= self._band(step, deadband):
            return 0
        new_pos = (self.pos + step) % FOLLOW_MOD
        if (new_pos >> CODE_BITS) == (self.pos >> CODE_BITS):
            return 0
        return int(abs(whole_symbols(new_pos)) > LINE_OFFSET_MAX)

    def advance(self, err, symbols, qualify, enable, restart, ref_pair, kp, ki, target,
                master=0, slew=0, deadband=0, acquire=0, window=None, state=0, block=False,
                hold_level=0, hold_step=0, mse_ref=0, gear=(0, 0, 0), freq=0):
        """block: a diagnostics search is busy or a canceller group is frozen.
        mse_ref: the reference pair's MSE status held in this window.
        gear: TED_GEAR's KP_ACQ, KI_ACQ and STEP.
        freq: the sequencer's frequency acquisition window."""
        r = ref_pair
        acquiring = self.acquiring(master, freq)
        ted = self.detect(err, symbols, r, target, master, freq)
        assert -(1 << 27) <= ted < (1 << 27)
        self.realign = (0, 0)
        self.err_before = list(self.err_prev)
        self.err_prev = list(err)
        block = block or state == SEQ_EXPORT or self.settle > 0
        self.settle = DATA_SETTLE if state == SEQ_EXPORT else max(self.settle - 1, 0)
        kp_acq, ki_acq, gear_step = gear
        gear_on = not master and gear_step != 0
        self.line_block_prev = self.line_block
        if restart:
            self.integ = 0
            self.phase = 0
            self.pos = 0
            self.since_step = 0
            self.hold = CROSS_HOLD
            self.last = 0
            self.acq_count = 0
            self.acquired = 0
            self.released = 0
            self.hold_count = 0
            self.line_block = 0
            self.gear = 0
            self.gear_count = 0
            return
        held = hold_level != 0 and not self.released
        acquired_now = self.acquired
        d = follow_diff(self.phase >> 14, self.pos)
        line_block = int(bool(master and enable) and
                         self._range_block(d, slew, deadband, acquired_now))
        self.line_block = line_block
        self.range_blocks += line_block

        # Gains of the current gear
        kp_used, ki_used = kp, ki
        if gear_on:
            kp_used = min(kp_acq + self.gear, kp)
            ki_used = min(ki_acq + 2 * self.gear, ki)

        # Loop equations. In the slave role the integrator turns the phase in
        # every window.
        integ, phase = self.integ, self.phase
        running = bool((enable and not held or acquiring) and qualify[r])
        self.acquiring_windows += int(acquiring and running)
        if running:
            integ = self.integ + rs(ted, ki_used)
            if integ > (1 << 31) - 1 or integ < -(1 << 31):
                self.saturated += 1
            integ = min(max(integ, -(1 << 31)), (1 << 31) - 1)
            phase = (self.phase + rs(ted, kp_used) + rs(self.integ, 8)) % (1 << 28)
            if acquired_now:
                integ = self.integ
            if line_block:
                integ = self.integ
        elif not master:
            phase = (self.phase + rs(self.integ, 8)) % (1 << 28)
            self.flywheel_windows += int(self.integ != 0)

        # Loop limit against the position held in this window, in the
        # windows in which the loop runs
        if master and enable and qualify[r] and not held:
            limit = deadband + LIMIT_MARGIN
            lead = follow_diff(phase >> 14, self.pos)
            if abs(lead) > limit:
                phase = ((self.pos + (limit if lead > 0 else -limit)) % FOLLOW_MOD) << 14
                self.clamps += 1
                self.clamped_integ[lead > 0] += int(integ != self.integ)
                integ = self.integ
        # Hold: half a symbol every STEP windows far above the release level
        searched = False
        if enable and held:
            if mse_ref < 1 << (hold_level + HOLD_STEP_MARGIN):
                self.hold_count = 0
            elif hold_step and self.hold_count + 1 >= hold_step:
                phase ^= HALF_SYMBOL
                self.hold_count = 0
                self.hold_steps += 1
                searched = True
            else:
                self.hold_count = min(self.hold_count + 1, 0xFFFF)
        if enable and mse_ref < 1 << hold_level:
            self.released = 1
        self.integ, self.phase = integ, phase

        # Gear of the next window, and whether it is the last
        if gear_on and running and not gear_last(self.gear, kp_acq, ki_acq, kp, ki):
            if self.gear_count + 1 >= gear_step:
                self.gear += 1
                self.gear_count = 0
            else:
                self.gear_count += 1

        if master and enable:
            # Acquisition counts the windows in which the loop runs inside the
            # deadband, and a search step starts it again
            if running:
                self.acq_count = min(self.acq_count + 1, acquire) if abs(d) <= deadband else 0
            elif searched:
                self.acq_count = 0
            if acquire != 0 and self.acq_count == acquire:
                self.acquired = 1
            self._follow(d, slew, deadband, window, acquired_now, block, line_block)
        else:
            self.acquired = 0

    def _band(self, step, deadband):
        """Only a crossing back against the last one needs the hysteresis."""
        return deadband + CROSS_HYSTERESIS if step == -self.last else deadband

    def _follow(self, d, slew, deadband, window, acquired, block, line_block):
        allowed = self.hold == 0 and (not acquired or self.since_step >= max(slew, 1))
        step = 0
        if allowed:
            if d > deadband:
                step = 1
            elif d < -deadband:
                step = -1
        new_pos = (self.pos + step) % FOLLOW_MOD
        crossing = step != 0 and (new_pos >> CODE_BITS) != (self.pos >> CODE_BITS)
        band = self._band(step, deadband)
        if crossing and (abs(d) <= band or block or line_block):
            if block and abs(d) > band:
                self.blocked += 1
            step, new_pos, crossing = 0, self.pos, False
        if crossing:
            self.last = step
        elif CROSS_HYSTERESIS <= self.pos % (1 << CODE_BITS) <= (1 << CODE_BITS) - 1 - CROSS_HYSTERESIS:
            self.last = 0
        self.hold = max(self.hold - 1, 0)
        if step:
            self.pos = new_pos
            self.since_step = 1
            self.steps += 1
        else:
            self.since_step = min(self.since_step + 1, SLEW_MAX)
        if crossing:
            forward = step > 0
            self.realign = (1, int(forward))
            self.hold = CROSS_HOLD
            self.crossings.append((window, forward))


def random_value(rng, extreme):
    if extreme:
        return rng.choice([SOFT_MIN, SOFT_MAX, SOFT_MIN + 1, 512, -512, 0, -1])
    return rng.randrange(SOFT_MIN, SOFT_MAX + 1)


def random_symbol(rng, extreme):
    """Any slicer mode. Data-mode values are the slicer's odd multiples of 64
    half of the time and any 14-bit value otherwise, so that the rounding
    meets every remainder. The rebuilt symbol is random, as it must not
    matter."""
    mode = rng.randrange(3)
    if mode == 0:
        return RESIDUAL
    if mode == 1:
        return training(rng.choice([1, -1]))
    if rng.random() < 0.5:
        unreduced = 64 * (2 * rng.randrange(-64, 64) + 1)
    else:
        unreduced = random_value(rng, extreme)
    return data(unreduced, rebuilt=random_value(rng, False), dec=rng.randrange(32))


async def run_loop(dut, seed, windows, kp_range, ki_range, extreme_rate, pattern=False,
                   restart_rate=0.0, gears=False):
    rng = random.Random(seed)
    bench = WindowBench(dut)
    model = TedModel()
    regs = default_regs()
    regs[0x00EC] = 0
    regs[TED_GEAR] = 0
    now = {}

    def new_inputs():
        now["err"] = [random_value(rng, rng.random() < extreme_rate) for _ in range(NUM_PAIRS)]
        now["symbols"] = [random_symbol(rng, rng.random() < extreme_rate)
                          for _ in range(NUM_PAIRS)]
        now["qualify"] = [int(rng.random() < 0.85) for _ in range(NUM_PAIRS)]
        now["enable"] = int(rng.random() < 0.9)
        now["restart"] = int(rng.random() < restart_rate)
        # In pattern bursts the error of one window and the symbol of the next
        # agree, so the detector sits at a rail and drives the integrator to
        # saturation. Training and data-mode bursts alternate.
        window = bench.window + 1
        if pattern and (window // 100) % 5 != 4:
            sign = 1 if window < 1200 else -1
            now["err"] = [sign * ERR_MAX] * NUM_PAIRS
            symbol = data(SOFT_MAX) if (window // 100) % 2 else training(1)
            now["symbols"] = [symbol] * NUM_PAIRS
        if rng.random() < 0.05:
            regs[0x0004] = rng.randrange(4) << 4
        if rng.random() < 0.05:
            regs[0x0048] = rng.randrange(*kp_range) << 16 | rng.randrange(*ki_range) << 24
        if rng.random() < 0.05:
            regs[0x00C0] = rng.choice([0, 3, 255, rng.randrange(256)])
        if gears and rng.random() < 0.02:
            regs[TED_GEAR] = gear_word(rng.randrange(32), rng.randrange(32),
                                       rng.choice([0, 1, 2, 7, 30]))

    def drive():
        bench.set_cfg(regs)
        dut.slc_ted_out_s9_i.value = slicer_word(
            [{"err": e, **x} for e, x in zip(now["err"], now["symbols"])])
        dut.slc_ted_qualify_i.value = sum(q << p for p, q in enumerate(now["qualify"]))
        dut.seq_ted_loop_i.value = loop_word(ted=now["enable"])
        dut.seq_ted_restart_i.value = now["restart"]

    regs[0x0048] = rng.randrange(*kp_range) << 16 | rng.randrange(*ki_range) << 24
    regs[0x00C0] = 3
    now.update(err=[0] * 4, symbols=[RESIDUAL] * 4, qualify=[0] * 4, enable=0, restart=0)
    await bench.start(drive)
    restarts = 0
    for window in range(windows):
        new_inputs()
        seen = await bench.step(drive=drive, sample=lambda: (int(dut.ted_afe_phase_o.value),
                                                             int(dut.ted_csr_gear_o.value),
                                                             int(dut.ted_csr_freq_locked_o.value)))
        expected = (model.code(), model.gear,
                    model.freq_locked(0, 0, (regs[0x0048] >> 16) & 31, (regs[0x0048] >> 24) & 31,
                                      gear_fields(regs[TED_GEAR])))
        assert seen == expected, f"window {window}: code, gear, lock {seen} expected {expected}"
        restarts += now["restart"]
        model.advance(now["err"], now["symbols"], now["qualify"], now["enable"], now["restart"],
                      (regs[0x0004] >> 4) & 3, (regs[0x0048] >> 16) & 31, (regs[0x0048] >> 24) & 31,
                      regs[0x00C0] & 0xFF, gear=gear_fields(regs[TED_GEAR]))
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
async def loop_with_gears(dut):
    """Random TED_GEAR settings, some with gears off, under random loop traffic."""
    model = await run_loop(dut, seed=7, windows=2500, kp_range=(0, 16), ki_range=(4, 24),
                           extreme_rate=0.2, restart_rate=0.005, gears=True)
    assert model.gear > 0, model.gear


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
    regs[0x00EC] = 0
    regs[TED_GEAR] = 0
    regs[0x0048] = 4 << 16 | 31 << 24
    regs[0x00C0] = 200

    def drive():
        bench.set_cfg(regs)
        dut.slc_ted_out_s9_i.value = slicer_word([{"err": 0, **training(-1)}] * NUM_PAIRS)
        dut.slc_ted_qualify_i.value = 0xF
        dut.seq_ted_loop_i.value = loop_word(ted=1)
        dut.seq_ted_restart_i.value = 0

    await bench.start(drive)
    windows = 400
    for _ in range(windows):
        await bench.step(drive=drive)
    seen = await bench.step(drive=drive, sample=lambda: (to_signed(int(dut.integ_q.value), 32),
                                                         int(dut.phase_q.value)))
    # ted = 25600 every window: prop step 1600, integ step rs(25600, 31) = 0
    assert seen == (0, windows * 1600), seen


@cocotb.test()
async def detector_forms(dut):
    """The detector of every form against the Timing loop section, read in
    slot 1: exact halves and quarters of 3 v e of either sign, zero products,
    the extremes of both operands and the rebuilt symbol set against the
    decision. Reference pair 2 is set apart from the others."""
    bench = WindowBench(dut)
    regs = default_regs()
    regs[0x00EC] = 0
    regs[0x0004] = 2 << 4
    cases = [(data(2), 1), (data(-2), 1), (data(2), -3), (data(-2), -3), (data(1), 2),
             (data(1), 1), (data(-1), 1), (data(1), 3), (data(-1), 3), (data(3), -1),
             (data(0), -5), (data(-64), 0), (data(SOFT_MIN), ERR_MIN), (data(SOFT_MIN), ERR_MAX),
             (data(SOFT_MAX), ERR_MIN), (data(SOFT_MAX), ERR_MAX), (data(8128, -8128), -8192),
             (data(-8128, 8128), 63), (data(-960, 1024, dec=31), -64),
             (training(1), ERR_MIN), (training(-1), ERR_MIN), (training(-1), 7),
             (RESIDUAL, ERR_MAX), (RESIDUAL, -1)]
    now = {}

    def drive():
        bench.set_cfg(regs)
        outs = [{"err": -now["err"], **training(-1)} for _ in range(NUM_PAIRS)]
        outs[2] = {"err": now["err"], **now["symbol"]}
        dut.slc_ted_out_s9_i.value = slicer_word(outs)
        dut.slc_ted_qualify_i.value = 0
        dut.seq_ted_loop_i.value = loop_word(ted=1)
        dut.seq_ted_restart_i.value = 0

    now.update(err=0, symbol=RESIDUAL)
    await bench.start(drive)
    halves = 0
    for target in (0, 255, 37):
        regs[0x00C0] = target
        for symbol, err_prev in cases:
            now.update(err=err_prev, symbol=RESIDUAL)
            await bench.step(drive=drive)
            now.update(err=0, symbol=symbol)
            seen = await bench.step(drive=drive, sample=lambda: to_signed(int(dut.ted.value), 28))
            expected = detector(target, symbol, err_prev)
            assert seen == expected, f"{symbol} after error {err_prev}: ted {seen}, expected {expected}"
            if symbol.get("dec", 0) & 1:
                halves += (3 * symbol["unreduced"] * err_prev) % 4 == 2
    assert halves >= 12, halves


# Master role. The phase is steered through the detector: with TARGET 0, a
# positive symbol and a constant error e, ted = -512 e, so with KP 4 the code
# moves by -e / 512 per qualified window.
CTRL = 0x0004
LOOP_GAIN = 0x0048
TED_CTRL = 0x00C0
TED_ACQUIRE = 0x00C4
FROZEN_GROUPS = (0x0030, 0x0034, 0x0038)
TED_HOLD = 0x00EC
FREEZE = 1 << 31
DRIFT_KP = 4
SEQ_FFE, SEQ_DATA = 3, 7
IRQ_LINE_BLOCK = 9


def read_realign(dut):
    """Valid and forward bits of realign_t, its two top fields."""
    width = len(dut.ted_all_realign_o)
    word = int(dut.ted_all_realign_o.value)
    return (word >> (width - 1) & 1, word >> (width - 2) & 1)


def drift_error(codes_per_window):
    return max(min(round(-512 * codes_per_window), ERR_MAX), ERR_MIN)


def ted_ctrl(slew, deadband, target=0):
    return deadband << 16 | slew << 8 | target


class MasterRun:
    """Steps lor_ted window by window against TedModel. Each window the code,
    realignment and acquired bit seen in slot 1 must match the model."""

    def __init__(self, dut):
        self.dut = dut
        self.bench = WindowBench(dut)
        self.model = TedModel()
        self.regs = default_regs()
        self.regs[CTRL] = 1 << 2
        self.regs[LOOP_GAIN] = DRIFT_KP << 16 | 31 << 24
        self.regs[TED_CTRL] = ted_ctrl(1, 0)
        self.regs[TED_ACQUIRE] = 0
        self.regs[TED_HOLD] = 0
        self.regs[TED_GEAR] = 0
        self.now = dict(err=[0] * NUM_PAIRS, symbols=[training(1)] * NUM_PAIRS, qualify=[1] * NUM_PAIRS,
                        enable=0, restart=0, state=SEQ_FFE, diag_busy=0, mse=[0] * NUM_PAIRS,
                        freq=0)
        self.seen = []

    def drive(self):
        self.bench.set_cfg(self.regs)
        now = self.now
        self.dut.slc_ted_out_s9_i.value = slicer_word(
            [{"err": e, **x} for e, x in zip(now["err"], now["symbols"])])
        self.dut.slc_ted_qualify_i.value = sum(q << p for p, q in enumerate(now["qualify"]))
        self.dut.seq_ted_loop_i.value = loop_word(ted=now["enable"], freq=now["freq"])
        self.dut.seq_ted_restart_i.value = now["restart"]
        self.dut.seq_ted_state_i.value = now["state"]
        self.dut.mon_ted_diag_busy_i.value = now["diag_busy"]
        self.dut.mon_ted_mse_i.value = sum(m << (32 * p) for p, m in enumerate(now["mse"]))

    async def start(self):
        await self.bench.start(self.drive)

    def _sample(self):
        dut = self.dut
        realign = read_realign(dut)
        return dict(code=int(dut.ted_afe_phase_o.value), realign=realign,
                    acquired=int(dut.ted_csr_phase_acquired_o.value),
                    u=int(dut.phase_q.value) >> 14, pos=int(dut.follow_pos_q.value),
                    integ=to_signed(int(dut.integ_q.value), 32),
                    line_target=to_signed(int(dut.ted_afe_line_target_o.value), 3),
                    line_block=int(dut.ted_csr_line_block_o.value),
                    seq_block=int(dut.ted_seq_line_block_o.value),
                    gear=int(dut.ted_csr_gear_o.value),
                    freq_locked=int(dut.ted_csr_freq_locked_o.value),
                    ted=to_signed(int(dut.ted.value), 28))

    def _sample_irq(self):
        return int(self.dut.ted_csr_irq_o.value)

    async def step(self, drift=None, **inputs):
        """Run one window. drift sets every pair's error for a phase drift in
        codes per window, the other keywords set inputs directly and hold
        them, except restart, which lasts one window."""
        if drift is not None:
            self.now["err"] = [drift_error(drift)] * NUM_PAIRS
        self.now["restart"] = 0
        self.now.update(inputs)
        window = self.bench.window + 1
        irq, seen = await self.bench.step(drive=self.drive, sample=self._sample,
                                          first=self._sample_irq)
        m, regs, now = self.model, self.regs, self.now
        master = regs[CTRL] >> 2 & 1
        frozen = any(regs[a] & FREEZE for a in FROZEN_GROUPS)
        expected = dict(code=m.code(master), realign=m.realign, acquired=m.acquired,
                        u=m.phase >> 14, pos=m.pos, integ=m.integ, line_target=m.line_target(),
                        line_block=m.line_block, seq_block=m.line_block, gear=m.gear,
                        freq_locked=m.freq_locked(master, regs[TED_HOLD] & 0x1F,
                                                  regs[LOOP_GAIN] >> 16 & 31,
                                                  regs[LOOP_GAIN] >> 24 & 31,
                                                  gear_fields(regs[TED_GEAR])),
                        ted=m.detect(now["err"], now["symbols"], regs[CTRL] >> 4 & 3,
                                     regs[TED_CTRL] & 0xFF, master, now["freq"]))
        assert seen == expected, f"window {window}: saw {seen}, expected {expected}"
        expected_irq = m.irq() << IRQ_LINE_BLOCK
        assert irq == expected_irq, f"window {window}: irq {irq:#x}, expected {expected_irq:#x}"
        seen["irq"] = irq
        seen["window"] = window
        self.seen.append(seen)
        m.advance(now["err"], now["symbols"], now["qualify"], now["enable"], now["restart"],
                  regs[CTRL] >> 4 & 3, regs[LOOP_GAIN] >> 16 & 31, regs[LOOP_GAIN] >> 24 & 31,
                  regs[TED_CTRL] & 0xFF, master, regs[TED_CTRL] >> 8 & 0xFF,
                  regs[TED_CTRL] >> 16 & 7, regs[TED_ACQUIRE], window, now["state"],
                  bool(now["diag_busy"] or frozen), regs[TED_HOLD] & 0x1F, regs[TED_HOLD] >> 16,
                  now["mse"][regs[CTRL] >> 4 & 3], gear_fields(regs[TED_GEAR]), now["freq"])
        return seen

    def crossings(self):
        return [(s["window"], s["realign"][1]) for s in self.seen if s["realign"][0]]


@cocotb.test()
async def follower_random(dut):
    """Drift segments in both directions around the code boundary with random
    slew, deadband, acquisition, hold, crossing blocks, qualify, enable and
    restarts."""
    rng = random.Random(11)
    run = MasterRun(dut)
    await run.start()
    acquired = 0
    restarts = 0
    for _ in range(40):
        run.regs[TED_CTRL] = ted_ctrl(rng.choice([0, 1, 1, 2, 3, 5, 8]), rng.randrange(8),
                                      rng.choice([0, 0, 3, 200]))
        run.regs[TED_ACQUIRE] = rng.choice([0, 3, 20, 100])
        run.regs[LOOP_GAIN] = rng.randrange(3, 6) << 16 | rng.randrange(10, 32) << 24
        drift = rng.uniform(-3, 3) if rng.random() < 0.8 else 0.0
        run.now["state"] = rng.choice([3, 4, 5, 5, 6, 7, 7])
        run.now["diag_busy"] = int(rng.random() < 0.1)
        run.now["mse"] = [rng.choice([0, 900, 5000, 70000, (1 << 32) - 1])
                          for _ in range(NUM_PAIRS)]
        if rng.random() < 0.3:
            run.regs[TED_HOLD] = rng.choice([0, 10, 29, 31]) | rng.choice([0, 1, 7, 40]) << 16
        for address in FROZEN_GROUPS:
            set_freeze(address, rng.random() < 0.05)(run)
        for _ in range(rng.randrange(40, 250)):
            noise = rng.uniform(-0.5, 0.5)
            restart = int(rng.random() < 0.002)
            restarts += restart
            symbols = [training(rng.choice([1, 1, 1, -1]))] * NUM_PAIRS
            seen = await run.step(drift=drift + noise, symbols=symbols,
                                  qualify=[int(rng.random() < 0.9)] * NUM_PAIRS,
                                  enable=int(rng.random() < 0.97), restart=restart)
            acquired += seen["acquired"]
    crossings = run.crossings()
    forward = [c for c in crossings if c[1]]
    backward = [c for c in crossings if not c[1]]
    assert forward and backward, crossings
    assert acquired and restarts and run.model.steps > 200, (acquired, restarts, run.model.steps)
    assert run.model.blocked and all(run.model.clamped_integ), (run.model.blocked,
                                                                 run.model.clamped_integ)
    assert run.model.hold_steps and run.model.released, run.model.hold_steps


@cocotb.test()
async def follower_slew_and_deadband(dut):
    """Before acquisition the follower steps in every window. Once acquired a
    fast drift is followed one code per SLEW windows, the loop phase is held
    within DEADBAND + 17 codes of the position, and a settled phase leaves the
    follower exactly DEADBAND codes behind."""
    run = MasterRun(dut)
    slew, deadband = 5, 3
    run.regs[TED_CTRL] = ted_ctrl(slew, deadband)
    await run.start()

    def moves(seen):
        return [s["window"] for prev, s in zip(seen, seen[1:]) if s["code"] != prev["code"]]

    for _ in range(200):
        await run.step(drift=0.9, enable=1)
    gaps = {b - a for a, b in zip(moves(run.seen), moves(run.seen)[1:])}
    assert gaps == {1, 2}, gaps
    run.regs[TED_ACQUIRE] = 1
    for _ in range(100):
        seen = await run.step(drift=0.0, enable=1)
    assert seen["acquired"] == 1
    first = len(run.seen)
    for _ in range(300):
        await run.step(drift=2.0, enable=1)
    fast = moves(run.seen[first + 2:])
    gaps = {b - a for a, b in zip(fast, fast[1:])}
    assert len(fast) >= 50 and gaps == {slew}, (len(fast), gaps)
    leads = {follow_diff(s["u"], prev["pos"])
             for prev, s in zip(run.seen[first:], run.seen[first + 1:])}
    assert max(leads) == deadband + LIMIT_MARGIN and run.model.clamps > 100, \
        (leads, run.model.clamps)
    for _ in range(4000):
        seen = await run.step(drift=0.0, enable=1)
    diff = follow_diff(seen["u"], seen["pos"])
    assert diff == deadband, f"settled {diff} codes behind, deadband {deadband}"


async def crossing_case(dut, drift, deadband):
    """Drift slowly across a symbol boundary and straight back. The first
    crossing needs only the deadband, the crossing back waits for DEADBAND +
    17 codes, and the code holds after each."""
    run = MasterRun(dut)
    run.regs[TED_CTRL] = ted_ctrl(1, deadband)
    await run.start()
    for number, (sign, lead) in enumerate(((1, deadband + 1),
                                           (-1, deadband + CROSS_HYSTERESIS + 1))):
        for _ in range(9000):
            seen = await run.step(drift=sign * drift, enable=1)
            if seen["realign"][0]:
                break
        crossing = run.crossings()
        assert len(crossing) == number + 1, crossing
        window, forward = crossing[-1]
        assert forward == int(sign * drift > 0)
        before = [s for s in run.seen if s["window"] == window - 1][0]
        assert before["code"] == (1023 if forward else 0)
        # The difference that allowed the crossing was seen in window C - 1
        diff = follow_diff(before["u"], before["pos"])
        assert abs(diff) == lead, diff
        since = crossing[-2][0] if number else 0
        waited = [s for s in run.seen
                  if s["code"] == before["code"] and since < s["window"] < window]
        if number:
            assert len(waited) > 8 * CROSS_HYSTERESIS - 8, len(waited)
        else:
            assert len(waited) < 8 * (deadband + 2), len(waited)
        for _ in range(CROSS_HOLD + 3):
            await run.step(drift=sign * drift, enable=1)
        codes = [s["code"] for s in run.seen if s["window"] >= window]
        assert len(set(codes[:CROSS_HOLD + 1])) == 1 and codes[CROSS_HOLD + 1] != codes[0], codes


@cocotb.test()
async def crossing_forward(dut):
    await crossing_case(dut, drift=0.125, deadband=2)


@cocotb.test()
async def crossing_backward(dut):
    await crossing_case(dut, drift=-0.125, deadband=5)


async def until_crossing(run, drift, limit=3000):
    for _ in range(limit):
        seen = await run.step(drift=drift, enable=1)
        if seen["realign"][0]:
            return seen["realign"]
    raise AssertionError("no crossing")


EDGE_KI = 12
EDGE_DRIFT = 0.5
CODE_MAX = (1 << CODE_BITS) - 1


def edge_distance(pos, sign):
    """Codes between the position and the boundary code at the end of its symbol
    in direction sign."""
    code = pos & CODE_MAX
    return CODE_MAX - code if sign > 0 else code


def lead_bound(seen, move):
    """Largest |d'| that the loop equations can give from the window of seen,
    for a phase move of move LSBs, knowing phi only to the code."""
    return abs(follow_diff(seen["u"], seen["pos"])) + 1 + abs(move) // (1 << 14)


async def walk_to_edge(run, sign):
    while run.model.line_target() != sign * LINE_OFFSET_MAX:
        assert await until_crossing(run, sign * 1.0) == (1, int(sign > 0))


async def back_off(run, sign, codes):
    """Drift away from the end of the range until the follower is codes codes inside it."""
    for _ in range(4 * codes + 200):
        seen = await run.step(drift=-sign * 1.0, enable=1)
        if edge_distance(seen["pos"], sign) >= codes:
            assert run.model.line_target() == sign * LINE_OFFSET_MAX
            return
    raise AssertionError("the follower did not leave the edge")


async def approach(run, sign, stop):
    """Half a code per window towards the end of the range, so the follower keeps
    up with the phase, until stop(seen)."""
    for _ in range(4000):
        seen = await run.step(drift=sign * EDGE_DRIFT, enable=1, symbols=[training(1)] * NUM_PAIRS,
                              qualify=[1] * NUM_PAIRS)
        if stop(seen):
            return seen
    raise AssertionError("approach did not finish")


async def edge_block(run, sign):
    """Run into the end of the line range in direction sign at half a code per
    window. The first blocked crossing passes its threshold by one code, so the
    loop limit is many codes away and only the block can keep the integrator
    step rs(ted, KI) out. Every window from there until the limit could engage
    must hold I and the position, with one interrupt. Returns the first blocked
    window and the number of such windows."""
    deadband = run.regs[TED_CTRL] >> 16 & 7
    kp, ki = run.regs[LOOP_GAIN] >> 16 & 31, run.regs[LOOP_GAIN] >> 24 & 31
    assert run.regs[TED_ACQUIRE] == 0
    limit = deadband + LIMIT_MARGIN
    ted = detector(run.regs[TED_CTRL] & 0xFF, training(1), drift_error(sign * EDGE_DRIFT))
    integ_step = rs(ted, ki)
    assert integ_step != 0, ted
    start = run.bench.window + 1
    seen = await approach(run, sign, lambda s: run.model.line_block)
    window = seen["window"]
    assert window >= start + 3, (window, start)

    # The window before ran the loop freely
    before = run.seen[-2]
    assert seen["line_block"] == 0 and seen["integ"] == before["integ"] + integ_step, (before, seen)

    # The blocked window: a crossing out of the range just past the threshold
    assert edge_distance(seen["pos"], sign) == 0, seen
    assert whole_symbols(seen["pos"]) == sign * LINE_OFFSET_MAX, seen
    assert follow_diff(seen["u"], seen["pos"]) == sign * (deadband + 1), seen
    assert lead_bound(seen, rs(ted, kp) + rs(seen["integ"], 8)) <= limit, seen
    assert run.model.integ == seen["integ"], \
        f"window {window}: the model moved I to {run.model.integ} in a blocked window"

    held = seen
    count = 0
    while True:
        after = await run.step(drift=sign * EDGE_DRIFT, enable=1)
        assert after["line_block"] == 1 and after["realign"] == (0, 0), after
        assert after["irq"] == int(count == 0) << IRQ_LINE_BLOCK, after
        assert (after["pos"], after["integ"]) == (held["pos"], held["integ"]), \
            f"blocked window {held['window']}: I {held['integ']} to {after['integ']}, " \
            f"position {held['pos']} to {after['pos']}"
        count += 1
        if lead_bound(after, rs(ted, kp) + rs(after["integ"], 8)) > limit:
            return window, count
        held = after


@cocotb.test()
async def line_range_blocks_at_both_ends(dut):
    """Two crossings each way reach the ends of the line range, and the third is
    blocked. The follower waits at the boundary code and the integrator holds,
    first in windows that only the block can hold and then in a steady block
    where the loop limit clamps as well. LINE_BLOCK is set from the next window
    for as long as the block lasts and the interrupt fires once per run of
    blocked windows. A restart brings the target back to 0."""
    run = MasterRun(dut)
    run.regs[TED_CTRL] = ted_ctrl(1, 1)
    run.regs[LOOP_GAIN] = DRIFT_KP << 16 | EDGE_KI << 24
    await run.start()
    await walk_to_edge(run, 1)
    assert run.seen[-1]["line_target"] == 2
    first, alone = await edge_block(run, 1)
    assert alone >= CROSS_HYSTERESIS, alone
    for _ in range(1500):
        seen = await run.step(drift=1.0, enable=1)
        assert not seen["realign"][0], seen
    assert seen["code"] == CODE_MAX and seen["pos"] >> 10 == 2
    blocked = [s["window"] for s in run.seen if s["line_block"]]
    assert blocked == list(range(first + 1, run.bench.window + 1)), blocked[:5]
    assert [s["window"] for s in run.seen if s["irq"]] == [first + 1]
    held = {s["integ"] for s in run.seen if s["window"] >= first}
    assert len(held) == 1 and run.model.clamps > 1000, (held, run.model.clamps)

    # The held integrator keeps the phase at the limit until the detector
    # turns, then the block ends and the status clears
    for _ in range(40):
        seen = await run.step(drift=0.0, enable=1)
    assert seen["line_block"] == 1
    for _ in range(40):
        seen = await run.step(drift=-1.0, enable=1)
    assert seen["line_block"] == 0 and seen["irq"] == 0
    for _ in range(4):
        assert await until_crossing(run, -1.0) == (1, 0)
    assert run.seen[-1]["line_target"] == -2
    mark = run.bench.window + 1
    first, alone = await edge_block(run, -1)
    assert alone >= CROSS_HYSTERESIS, alone
    for _ in range(1500):
        seen = await run.step(drift=-1.0, enable=1)
        assert not seen["realign"][0], seen
    assert seen["code"] == 0 and seen["line_target"] == -2
    blocked = [s["window"] for s in run.seen if s["line_block"] and s["window"] >= mark]
    assert blocked == list(range(first + 1, run.bench.window + 1)), blocked[:5]
    assert [s["window"] for s in run.seen if s["irq"] and s["window"] >= mark] == [first + 1]
    held = {s["integ"] for s in run.seen if s["window"] >= first}
    assert len(held) == 1, held

    # A block in data or quiet keeps the same rule, the unit does not restart itself
    for state in (SEQ_DATA, 8, 9):
        seen = await run.step(drift=-1.0, enable=1, state=state)
    await run.step(enable=0, restart=1)
    seen = await run.step(enable=0)
    assert (seen["pos"], seen["u"], seen["line_target"], seen["line_block"]) == (0, 0, 0, 0)


def set_inputs(**inputs):
    def apply(run):
        run.now.update(inputs)
    return apply


@cocotb.test()
async def line_block_whatever_the_inhibits(dut):
    """At either end of the range a crossing out of it counts as blocked, and
    holds the integrator, while a diagnostics search, export, the data settle
    or a frozen canceller group inhibits the crossing as well. A disabled
    window is not blocked, and a crossing back into the range never is."""
    run = MasterRun(dut)
    deadband = 2
    run.regs[TED_CTRL] = ted_ctrl(1, deadband)
    run.regs[LOOP_GAIN] = DRIFT_KP << 16 | EDGE_KI << 24
    inhibits = [("diagnostics", set_inputs(diag_busy=1), set_inputs(diag_busy=0)),
                ("export", set_inputs(state=SEQ_EXPORT), set_inputs(state=SEQ_DATA))]
    inhibits += [(f"freeze {address:#06x}", set_freeze(address, 1), set_freeze(address, 0))
                 for address in FROZEN_GROUPS]
    await run.start()
    for sign in (1, -1):
        await walk_to_edge(run, sign)
        for name, apply, clear in inhibits:
            await back_off(run, sign, 40)
            apply(run)
            _, alone = await edge_block(run, sign)
            assert alone >= CROSS_HYSTERESIS, (name, alone)
            clear(run)

        # Data settle: the announcement comes a few codes before the boundary,
        # so the block falls inside the 64 windows that follow it
        await back_off(run, sign, 40)
        run.now["state"] = SEQ_EXPORT
        await approach(run, sign, lambda s: edge_distance(s["pos"], sign) <= 4)
        announced = run.bench.window
        run.now["state"] = SEQ_DATA
        first, alone = await edge_block(run, sign)
        assert 1 <= first - announced <= DATA_SETTLE and alone >= CROSS_HYSTERESIS, \
            (first, announced, alone)

        # A disabled window is not blocked
        await run.step(drift=sign * 1.0, enable=0)
        seen = await run.step(drift=sign * 1.0, enable=0)
        assert seen["line_block"] == 0

        # Back into the range
        if sign > 0:
            for _ in range(DATA_SETTLE + 4):
                await run.step(drift=0.0, enable=1)
            assert await until_crossing(run, -1.0) == (1, 0)
            assert run.seen[-1]["line_target"] == 1
            assert not any(s["line_block"] for s in run.seen[-5:])


async def hold_flip_case(dut, master):
    """A held loop steps by flipping phi bit 23, so a phase with a whole-symbol
    part and bit 23 set keeps its whole-symbol part. LEVEL 0 runs the loop at
    once, and an MSE above 0 never releases it, so writing a LEVEL afterwards
    holds a loop that has moved."""
    run = MasterRun(dut)
    run.regs[CTRL] = master << 2
    run.regs[TED_CTRL] = ted_ctrl(1, 0)
    run.regs[LOOP_GAIN] = DRIFT_KP << 16 | 14 << 24
    await run.start()
    big = [1 << 20] * NUM_PAIRS
    for _ in range(1800):
        seen = await run.step(drift=1.0, enable=1, mse=big)
    assert seen["u"] >> 10 == 1 and seen["u"] & 512, seen
    run.regs[TED_HOLD] = 10 | 50 << 16
    whole = seen["u"] >> 10
    for _ in range(400):
        seen = await run.step(drift=1.0, enable=1, mse=big)
        assert seen["u"] >> 10 == whole, seen
    assert run.model.hold_steps >= 7
    return run


@cocotb.test()
async def hold_step_flips_the_half_symbol_master(dut):
    """The follower walks between the two phases of the search without a crossing."""
    run = await hold_flip_case(dut, master=1)
    assert len(run.crossings()) == 1 and run.seen[-1]["line_target"] == 1


@cocotb.test()
async def hold_step_flips_the_half_symbol_slave(dut):
    """The flywheel term is added to the phase before the flip."""
    run = await hold_flip_case(dut, master=0)
    assert run.model.integ != 0 and run.model.flywheel_windows >= 400


@cocotb.test()
async def acquisition_holds_the_integrator(dut):
    """PHASE_ACQUIRED sets after TED_ACQUIRE windows inside the deadband, the
    integrator then holds while the phase still moves, and the bit clears when
    the loop is disabled or restarts."""
    run = MasterRun(dut)
    acquire = 50
    run.regs[TED_CTRL] = ted_ctrl(1, 2)
    run.regs[LOOP_GAIN] = 8 << 16 | 31 << 24
    await run.start()
    for _ in range(10):
        await run.step(enable=0)
    # Move away from the symbol boundary and settle with acquisition off
    for _ in range(200):
        await run.step(err=[-4000] * NUM_PAIRS, enable=1)
    for _ in range(300):
        seen = await run.step(err=[0] * NUM_PAIRS, enable=1)
    assert 20 < seen["pos"] < 1000 and abs(follow_diff(seen["u"], seen["pos"])) <= 2, seen
    run.regs[TED_ACQUIRE] = acquire
    run.regs[LOOP_GAIN] = 8 << 16 | 12 << 24
    start = run.bench.window + 1
    for _ in range(acquire + 5):
        await run.step(enable=1)
    first = [s["window"] for s in run.seen if s["acquired"]][0]
    assert first == start + acquire, (first, start)
    held = run.seen[-1]["integ"]
    for _ in range(200):
        seen = await run.step(err=[300] * NUM_PAIRS, enable=1)
    assert seen["integ"] == held and seen["acquired"] == 1, (seen, held)
    assert run.model.integ + (-512 * 300 >> 12) * 200 != held
    assert abs(follow_diff(seen["u"], run.seen[-200]["u"])) > 5
    await run.step(enable=0)
    seen = await run.step(enable=0)
    assert seen["acquired"] == 0
    for _ in range(400):
        seen = await run.step(err=[0] * NUM_PAIRS, enable=1)
    assert seen["acquired"] == 1
    await run.step(enable=0, restart=1)
    seen = await run.step(enable=0)
    assert (seen["acquired"], seen["integ"], seen["pos"]) == (0, 0, 0)
    # A disabled window keeps the count
    for _ in range(20):
        await run.step(enable=1)
    for _ in range(5):
        await run.step(enable=0)
    start = run.bench.window + 1
    for _ in range(acquire - 20 + 3):
        await run.step(enable=1)
    first = [s["window"] for s in run.seen if s["acquired"] and s["window"] >= start][0]
    assert first == start + acquire - 20, (first, start)


@cocotb.test()
async def acquired_again_with_the_loop_idle(dut):
    """A disabled loop clears PHASE_ACQUIRED and keeps its full count. The bit
    is held again from the second enabled window although Q_r is still low,
    and the integrator hold and the slew limit follow it from that window."""
    run = MasterRun(dut)
    rng = random.Random(31)
    slew, acquire = 4, 8
    run.regs[TED_CTRL] = ted_ctrl(slew, 2)
    run.regs[TED_ACQUIRE] = acquire
    run.regs[LOOP_GAIN] = 0x10090600
    await run.start()

    def noise():
        return [rng.randint(-300, 300)] * NUM_PAIRS

    for _ in range(5):
        await run.step(enable=0)
    for _ in range(40):
        seen = await run.step(err=noise(), enable=1)
    assert seen["acquired"] == 1 and run.model.acq_count == acquire, seen
    for _ in range(10):
        seen = await run.step(err=noise(), enable=0)
        assert run.model.acq_count == acquire
    assert seen["acquired"] == 0
    held = seen["integ"]
    idle = [await run.step(err=noise(), enable=1, qualify=[0] * NUM_PAIRS) for _ in range(4)]
    assert [s["acquired"] for s in idle] == [0, 1, 1, 1], idle
    first = len(run.seen)
    for _ in range(60):
        seen = await run.step(err=[-8000] * NUM_PAIRS, enable=1, qualify=[1] * NUM_PAIRS)
        assert seen["acquired"] == 1 and seen["integ"] == held, seen
    moves = [s["window"] for prev, s in zip(run.seen[first - 1:], run.seen[first:])
             if s["pos"] != prev["pos"]]
    gaps = {b - a for a, b in zip(moves, moves[1:])}
    assert len(moves) >= 10 and gaps == {slew}, (moves, gaps)


@cocotb.test()
async def slave_role_has_no_follower(dut):
    """In the slave role the code is phi[23:14] and there is neither a
    realignment nor an acquired phase, whatever the follower settings."""
    rng = random.Random(12)
    run = MasterRun(dut)
    run.regs[CTRL] = 0
    run.regs[TED_ACQUIRE] = 1
    await run.start()
    for _ in range(3000):
        seen = await run.step(drift=1.5 + rng.uniform(-4, 4), enable=1)
        assert seen["realign"] == (0, 0) and seen["acquired"] == 0
    assert seen["pos"] == 0 and len({s["code"] for s in run.seen}) > 500


async def blocked_crossing(dut, block, release, expected_delay=1):
    """Drive the position to code 1023 with a crossing block on, hold it there
    for a while, release the block and expect the realignment right after."""
    run = MasterRun(dut)
    run.regs[TED_CTRL] = ted_ctrl(1, 2)
    block(run)
    await run.start()
    for _ in range(1200):
        seen = await run.step(drift=1.0, enable=1)
        if seen["code"] == 1023:
            break
    for _ in range(60):
        seen = await run.step(drift=1.0, enable=1)
        assert seen["code"] == 1023 and seen["realign"] == (0, 0), seen
    assert run.model.blocked > 30
    release(run)
    first = run.bench.window + 1
    for _ in range(expected_delay + 5):
        await run.step(drift=1.0, enable=1)
    assert run.crossings() == [(first + expected_delay, 1)], (run.crossings(), first)


def set_freeze(address, value):
    def apply(run):
        run.regs[address] = run.regs[address] | FREEZE if value else run.regs[address] & ~FREEZE
    return apply


@cocotb.test()
async def no_crossing_in_export(dut):
    def block(run):
        run.now["state"] = SEQ_EXPORT

    def release(run):
        run.now["state"] = SEQ_DATA

    # The first 64 data windows after the announcement block as well
    await blocked_crossing(dut, block, release, expected_delay=DATA_SETTLE + 1)


@cocotb.test()
async def no_crossing_during_diagnostics(dut):
    def block(run):
        run.now["diag_busy"] = 1

    def release(run):
        run.now["diag_busy"] = 0

    await blocked_crossing(dut, block, release)


@cocotb.test()
async def no_crossing_while_frozen(dut):
    for address in FROZEN_GROUPS:
        await blocked_crossing(dut, set_freeze(address, 1), set_freeze(address, 0))


@cocotb.test()
async def restart_loads_the_hold(dut):
    """After a restart the follower waits CROSS_HOLD enabled windows before its
    first step."""
    run = MasterRun(dut)
    run.regs[TED_CTRL] = ted_ctrl(1, 0)
    await run.start()
    for _ in range(50):
        await run.step(drift=1.0, enable=1)
    await run.step(enable=0, restart=1)
    for _ in range(5):
        await run.step(enable=0)
    start = run.bench.window + 1
    for _ in range(CROSS_HOLD + 5):
        await run.step(drift=1.0, enable=1)
    first = [s["window"] for s in run.seen if s["window"] >= start and s["pos"] != 0][0]
    assert first == start + CROSS_HOLD + 1, (first, start)


@cocotb.test()
async def hold_until_trained(dut):
    """The loop stays held while the reference MSE is at or above 2^LEVEL and
    runs from the window after it falls below. A pair just under twice the
    release level is never stepped."""
    run = MasterRun(dut)
    run.regs[CTRL] = 1 << 4
    run.regs[LOOP_GAIN] = DRIFT_KP << 16 | 12 << 24
    run.regs[TED_HOLD] = 10 | 3 << 16
    await run.start()
    mse = [100000, 2047, 100000, 100000]
    for _ in range(300):
        seen = await run.step(drift=1.0, enable=1, mse=mse)
        assert (seen["u"], seen["integ"]) == (0, 0), seen
    release = run.bench.window + 1
    await run.step(drift=1.0, enable=1, mse=[100000, 1023, 100000, 100000])
    for _ in range(20):
        seen = await run.step(drift=1.0, enable=1, mse=[100000] * 4)
    moved = [s["window"] for s in run.seen if s["u"] != 0]
    assert moved[0] == release + 2, (moved[0], release)
    assert run.model.hold_steps == 0


@cocotb.test()
async def hold_steps_half_a_symbol(dut):
    """Far above the level the held phase moves by half a symbol every STEP
    enabled windows, and a restart clears the count and the release."""
    run = MasterRun(dut)
    run.regs[CTRL] = 0
    step = 100
    run.regs[TED_HOLD] = 10 | step << 16
    await run.start()
    for _ in range(10):
        await run.step(enable=0, mse=[1 << 11] * 4)
    start = run.bench.window + 1
    for _ in range(3 * step + 5):
        await run.step(drift=1.0, enable=1)
    jumps = [(s["window"], s["code"]) for prev, s in zip(run.seen, run.seen[1:])
             if s["code"] != prev["code"]]
    assert jumps == [(start + step, 512), (start + 2 * step, 0), (start + 3 * step, 512)], jumps
    await run.step(enable=0, restart=1)
    for _ in range(step + 5):
        seen = await run.step(drift=1.0, enable=1)
    assert seen["code"] == 512 and run.model.hold_steps == 4


@cocotb.test()
async def hold_level_at_the_top(dut):
    """With LEVEL 31 the step level 2^32 lies above every MSE, so a held pair
    at the largest MSE is never stepped and the release needs MSE < 2^31. With
    LEVEL 30 the same pair is stepped every STEP windows."""
    run = MasterRun(dut)
    run.regs[CTRL] = 0
    run.regs[TED_HOLD] = 31 | 1 << 16
    await run.start()
    for _ in range(20):
        seen = await run.step(enable=1, mse=[(1 << 32) - 1] * 4)
        assert seen["u"] == 0, seen
    for _ in range(5):
        seen = await run.step(enable=1, mse=[1 << 31] * 4)
        assert seen["u"] == 0, seen
    assert run.model.hold_steps == 0 and not run.model.released
    step = 4
    run.regs[TED_HOLD] = 30 | step << 16
    start = run.bench.window + 1
    for _ in range(2 * step + 1):
        await run.step(enable=1, mse=[(1 << 32) - 1] * 4)
    jumps = [(s["window"], s["code"]) for prev, s in zip(run.seen, run.seen[1:])
             if s["code"] != prev["code"]]
    assert jumps == [(start + step, 512), (start + 2 * step, 0)], jumps
    run.regs[TED_HOLD] = 31 | 1 << 16
    held_at = run.seen[-1]["u"]
    release = run.bench.window + 1
    await run.step(drift=1.0, enable=1, mse=[(1 << 31) - 1] * 4)
    for _ in range(4):
        await run.step(drift=1.0, enable=1, mse=[(1 << 32) - 1] * 4)
    moved = [s["window"] for s in run.seen if s["window"] > release and s["u"] != held_at]
    assert run.model.released and moved[0] == release + 2, (moved, release)


@cocotb.test()
async def slave_flywheel_in_every_state(dut):
    """Once the integrator holds a frequency, the slave-role phase advances by
    rs(I, 8) in every window in which the loop does not run: quiet, refresh,
    an echo-state retrain, idle and unqualified windows. A restart clears it."""
    run = MasterRun(dut)
    run.regs[CTRL] = 0
    run.regs[LOOP_GAIN] = 8 << 16 | 9 << 24
    await run.start()
    for _ in range(400):
        await run.step(drift=1.0, enable=1)
    # Each segment reads the unit after its first window, whose inputs are
    # already the segment's own, and checks the closed form 300 windows later
    for state, enable, qualify in ((8, 0, 1), (9, 0, 1), (2, 0, 1), (0, 0, 0), (SEQ_DATA, 1, 0)):
        inputs = dict(drift=3.0, enable=enable, state=state, qualify=[qualify] * NUM_PAIRS)
        await run.step(**inputs)
        integ = to_signed(int(dut.integ_q.value), 32)
        phase = int(dut.phase_q.value)
        assert integ > 1 << 16, integ
        for _ in range(300):
            await run.step(**inputs)
        assert to_signed(int(dut.integ_q.value), 32) == integ, state
        assert int(dut.phase_q.value) == (phase + 300 * rs(integ, 8)) % (1 << 28), state
    await run.step(enable=0, restart=1)
    for _ in range(20):
        seen = await run.step(enable=0)
    assert (seen["u"], seen["integ"]) == (0, 0)


GEAR_KP, GEAR_KI = 5, 12


@cocotb.test()
async def slave_gears_step_up(dut):
    """With KP_ACQ 1, KI_ACQ 4 and STEP 10 the gear moves up every 10 running
    windows until KP 5 and KI 12 are reached at gear 4, where FREQ_LOCKED sets.
    Disabled and unqualified windows do not count, and a restart goes back to
    gear 0."""
    run = MasterRun(dut)
    run.regs[CTRL] = 0
    run.regs[LOOP_GAIN] = GEAR_KP << 16 | GEAR_KI << 24
    run.regs[TED_GEAR] = gear_word(1, 4, 10)
    await run.start()
    running = 0
    for i in range(90):
        enable, qualify = int(i % 7 != 3), int(i % 5 != 1)
        seen = await run.step(drift=0.3, enable=enable, qualify=[qualify] * NUM_PAIRS)
        gear = min(running // 10, 4)
        assert (seen["gear"], seen["freq_locked"]) == (gear, int(gear == 4)), (i, seen)
        running += enable & qualify
    assert seen["freq_locked"] == 1
    await run.step(enable=0, restart=1)
    seen = await run.step(enable=0)
    assert (seen["gear"], seen["freq_locked"]) == (0, 0)
    # STEP 0 turns the gears off, the loop uses KP and KI at once and counts
    # as locked
    run.regs[TED_GEAR] = gear_word(1, 4, 0)
    for _ in range(60):
        seen = await run.step(drift=0.3, enable=1)
        assert (seen["gear"], seen["freq_locked"]) == (0, 1)
    # Locked at once when the acquisition gains already reach the limits
    run.regs[TED_GEAR] = gear_word(7, 20, 3)
    await run.step(enable=0, restart=1)
    seen = await run.step(drift=0.3, enable=1)
    assert (seen["gear"], seen["freq_locked"]) == (0, 1)
    # FREQ_LOCKED waits for the release of a held loop
    run.regs[TED_HOLD] = 10
    await run.step(enable=0, restart=1)
    for _ in range(5):
        seen = await run.step(drift=0.3, enable=1, mse=[1 << 12] * NUM_PAIRS)
        assert (seen["gear"], seen["freq_locked"]) == (0, 0)
    await run.step(drift=0.3, enable=1, mse=[100] * NUM_PAIRS)
    seen = await run.step(drift=0.3, enable=1)
    assert (seen["gear"], seen["freq_locked"]) == (0, 1)


@cocotb.test()
async def slave_gears_stop_at_fifteen(dut):
    """A gear that cannot reach KP stops at 15, which counts as the last gear.
    The master role has no gears."""
    run = MasterRun(dut)
    run.regs[CTRL] = 0
    run.regs[LOOP_GAIN] = 31 << 16 | 31 << 24
    run.regs[TED_GEAR] = gear_word(0, 0, 1)
    await run.start()
    for window in range(20):
        seen = await run.step(drift=0.2, enable=1)
        assert (seen["gear"], seen["freq_locked"]) == (min(window, 15), int(window >= 15))
    run.regs[CTRL] = 1 << 2
    for _ in range(3):
        seen = await run.step(drift=0.2, enable=1, restart=1)
    for _ in range(20):
        seen = await run.step(drift=0.2, enable=1)
        assert (seen["gear"], seen["freq_locked"]) == (0, 0)


# Slave-role frequency acquisition. The sequencer's window bit stands for the
# echo state from TED_FREQ.START on, and LOOP_START.TED is later, so the loop
# itself is disabled.
SEQ_ECHO = 2
ACQ_HOLD_LEVEL = 10


def acquisition_run(dut, ref_pair=2):
    run = MasterRun(dut)
    run.regs[CTRL] = ref_pair << 4
    run.regs[TED_HOLD] = ACQ_HOLD_LEVEL | 4 << 16
    run.now.update(state=SEQ_ECHO, mse=[1 << 20] * NUM_PAIRS)
    return run


@cocotb.test()
async def acquisition_detector_values(dut):
    """While acquiring, ted is the sign-decision detector of z(n) = e(n) -
    rs(e(n - 1), 1) on the reference pair, checked against the formula
    computed here from the errors driven: extremes, odd negative errors whose
    half rounds away from zero, and z of exactly 0. The master role keeps the
    training detector."""
    rng = random.Random(21)
    run = acquisition_run(dut)
    run.regs[TED_GEAR] = gear_word(8, 16, 0)
    run.regs[LOOP_GAIN] = 20 << 16 | 30 << 24
    await run.start()
    sequence = [ERR_MAX, ERR_MAX, ERR_MIN, ERR_MIN, ERR_MAX, ERR_MIN, -3, -2, -1, 0, -1, -1,
                5, 3, 2, 1, 1, 0, 0, -7, -4, -2, -1]
    sequence += [rng.randrange(ERR_MIN, ERR_MAX + 1) for _ in range(150)]
    sequence += [rng.randrange(-8, 9) for _ in range(150)]
    history = [0, 0]
    zeros = rounded = 0
    for err in sequence:
        others = [rng.randrange(ERR_MIN, ERR_MAX + 1) for _ in range(NUM_PAIRS)]
        others[2] = err
        seen = await run.step(err=others, freq=1, symbols=[training(rng.choice([1, -1]))] * 4,
                              qualify=[int(rng.random() < 0.5)] * NUM_PAIRS)
        expected = acquisition_detector(err, history[-1], history[-2])
        assert seen["ted"] == expected, (err, history[-2:], seen["ted"], expected)
        zeros += int(err - rs(history[-1], 1) == 0)
        rounded += int(history[-1] < 0 and history[-1] % 2 == 1)
        history.append(err)
    assert zeros >= 10 and rounded >= 50, (zeros, rounded)
    assert run.model.acquiring_windows > 100, run.model.acquiring_windows

    # Master role: the window bit does not change the detector
    run.regs[CTRL] = 2 << 4 | 1 << 2
    history = [history[-1]]
    for _ in range(40):
        err = rng.randrange(ERR_MIN, ERR_MAX + 1)
        symbol = training(rng.choice([1, -1]))
        seen = await run.step(err=[err] * NUM_PAIRS, freq=1, symbols=[symbol] * NUM_PAIRS)
        assert seen["ted"] == detector(run.regs[TED_CTRL] & 0xFF, symbol, history[-1]), seen
        history.append(err)


@cocotb.test()
async def acquisition_runs_the_loop_and_gears(dut):
    """Acquisition windows run the loop at the gear gains and count for the
    gears. Before the window bit and after the release the disabled slave loop
    only turns the flywheel, also when the bit comes back in a later echo
    state."""
    rng = random.Random(22)
    run = acquisition_run(dut)
    kp_acq, ki_acq, step = 2, 6, 16
    run.regs[TED_GEAR] = gear_word(kp_acq, ki_acq, step)
    run.regs[LOOP_GAIN] = 9 << 16 | 16 << 24
    await run.start()

    def errors():
        return [rng.randrange(-600, 601) for _ in range(NUM_PAIRS)]

    # Before START windows into the echo state
    for _ in range(30):
        seen = await run.step(err=errors(), freq=0, enable=0)
    assert (seen["integ"], seen["u"], seen["gear"]) == (0, 0, 0), seen

    # Acquisition, the gear moving every STEP qualified windows
    qualified = 0
    for window in range(200):
        qualify = int(rng.random() < 0.8)
        seen = await run.step(err=errors(), freq=1, enable=0, qualify=[qualify] * NUM_PAIRS)
        assert seen["gear"] == min(qualified // step, 7), (window, seen, qualified)
        qualified += qualify
    assert seen["gear"] == 7 and seen["integ"] != 0, seen
    acquired = run.model.acquiring_windows
    assert acquired == qualified, (acquired, qualified)

    # Later states: enabled and held above the release level, then released
    for _ in range(20):
        await run.step(err=errors(), freq=0, enable=1, state=SEQ_FFE)
    for _ in range(30):
        await run.step(err=errors(), freq=0, enable=1, mse=[100] * NUM_PAIRS)
    assert run.model.released

    # A retrain into the echo state: the bit is set again but the loop has released
    seen = await run.step(err=errors(), freq=1, enable=0, state=SEQ_ECHO, mse=[1 << 20] * 4)
    integ, phase = seen["integ"], seen["u"]
    for _ in range(100):
        seen = await run.step(err=errors(), freq=1, enable=0)
        assert seen["integ"] == integ, seen
    assert run.model.acquiring_windows == acquired


@cocotb.test()
async def acquisition_not_in_master_role(dut):
    """The window bit does nothing in the master role: with the loop disabled
    the phase, the integrator, the follower and the gear stay at 0."""
    rng = random.Random(23)
    run = acquisition_run(dut)
    run.regs[CTRL] = 2 << 4 | 1 << 2
    run.regs[TED_GEAR] = gear_word(2, 6, 4)
    await run.start()
    for _ in range(150):
        seen = await run.step(err=[rng.randrange(-4000, 4001) for _ in range(NUM_PAIRS)], freq=1,
                              enable=0)
        assert (seen["integ"], seen["u"], seen["pos"], seen["gear"]) == (0, 0, 0, 0), seen
    assert run.model.acquiring_windows == 0


@cocotb.test()
async def acquisition_with_search(dut):
    """With LOOP_START.TED at the echo state the loop is enabled and held while
    it acquires, so a half-symbol search step can fall in a running window and
    flips the updated phase."""
    rng = random.Random(24)
    run = acquisition_run(dut)
    run.regs[TED_GEAR] = gear_word(4, 8, 8)
    run.regs[TED_HOLD] = ACQ_HOLD_LEVEL | 3 << 16
    await run.start()
    for _ in range(120):
        await run.step(err=[rng.randrange(-300, 301) for _ in range(NUM_PAIRS)], freq=1,
                       enable=1, qualify=[int(rng.random() < 0.9)] * NUM_PAIRS)
    assert run.model.hold_steps >= 20 and run.model.acquiring_windows >= 80, \
        (run.model.hold_steps, run.model.acquiring_windows)


class AcquisitionLoop:
    """Slave-role loop with the window bit as its only run condition, from the
    loop equations, the acquisition detector and the gear rules."""

    def __init__(self, kp, ki, gear):
        self.kp, self.ki = kp, ki
        self.kp_acq, self.ki_acq, self.step = gear
        self.history = [[0, 0] for _ in range(NUM_PAIRS)]
        self.integ = self.phase = self.gear = self.count = 0

    def detector(self, err, ref_pair):
        before, prev = self.history[ref_pair]
        return acquisition_detector(err[ref_pair], prev, before)

    def window(self, err, ref_pair, qualify, freq, restart=0):
        ted = self.detector(err, ref_pair)
        for pair in range(NUM_PAIRS):
            self.history[pair] = [self.history[pair][1], err[pair]]
        if restart:
            self.integ = self.phase = self.gear = self.count = 0
            return ted
        kp = min(self.kp_acq + self.gear, self.kp)
        ki = min(self.ki_acq + 2 * self.gear, self.ki)
        if freq and qualify[ref_pair]:
            integ = min(max(self.integ + rs(ted, ki), -(1 << 31)), (1 << 31) - 1)
            self.phase = (self.phase + rs(ted, kp) + rs(self.integ, 8)) % (1 << 28)
            self.integ = integ
            if not gear_last(self.gear, self.kp_acq, self.ki_acq, self.kp, self.ki, self.step):
                if self.count + 1 >= self.step:
                    self.gear, self.count = self.gear + 1, 0
                else:
                    self.count += 1
        else:
            self.phase = (self.phase + rs(self.integ, 8)) % (1 << 28)
        return ted

    def expect(self, err, ref_pair, freq):
        """What the unit shows in this window, read before window()."""
        expected = dict(integ=self.integ, u=self.phase >> 14, gear=self.gear)
        if freq:
            expected["ted"] = self.detector(err, ref_pair)
        return expected


def check_window(seen, expected, window):
    assert {key: seen[key] for key in expected} == expected, (window, seen, expected)


async def check_full_phase(run, loop):
    phase = await run.bench.step(drive=run.drive, sample=lambda: int(run.dut.phase_q.value))
    assert phase == loop.phase, (phase, loop.phase)


@cocotb.test()
async def acquisition_after_ref_pair_change(dut):
    """CTRL.REF_PAIR changes while acquiring. The first detector value after
    each change pairs the new reference pair's error with its own last two
    errors, and I, phi and the gear follow the loop equations from there."""
    rng = random.Random(25)
    run = acquisition_run(dut, ref_pair=2)
    gear = (3, 8, 12)
    run.regs[TED_GEAR] = gear_word(*gear)
    run.regs[LOOP_GAIN] = 9 << 16 | 16 << 24
    loop = AcquisitionLoop(9, 16, gear)
    await run.start()

    # The errors of the other pairs differ, so a single shared history would
    # give another value in the window of the change
    changes = distinct = 0
    ref_pair = 2
    for window, new_pair in enumerate([2] * 60 + [0] * 45 + [3] * 40 + [1] * 35 + [2] * 30):
        err = [rng.randrange(-3000, 3001) for _ in range(NUM_PAIRS)]
        qualify = [int(rng.random() < 0.8) for _ in range(NUM_PAIRS)]
        if new_pair != ref_pair:
            changes += 1
            qualify[new_pair] = 1
            shared = acquisition_detector(err[new_pair], *reversed(loop.history[ref_pair]))
            distinct += int(shared != loop.detector(err, new_pair))
            ref_pair = new_pair
            run.regs[CTRL] = ref_pair << 4
        expected = loop.expect(err, ref_pair, freq=1)
        seen = await run.step(err=err, freq=1, enable=0, qualify=qualify)
        loop.window(err, ref_pair, qualify, freq=1)
        check_window(seen, expected, window)
    assert changes == 4 and distinct == changes, (changes, distinct)
    assert loop.gear >= 5 and loop.integ != 0, (loop.gear, loop.integ)
    await check_full_phase(run, loop)


@cocotb.test()
async def acquisition_restart_clears(dut):
    """A start-up restart halfway through a gear's count clears I, phi, the
    gear and its counter from the next window on. The phase then stands
    still until the window bit comes back, and acquisition starts again from
    zero with a full STEP to the next gear."""
    rng = random.Random(26)
    run = acquisition_run(dut)
    step = 10
    gear = (2, 6, step)
    run.regs[TED_GEAR] = gear_word(*gear)
    run.regs[LOOP_GAIN] = 9 << 16 | 16 << 24
    loop = AcquisitionLoop(9, 16, gear)
    await run.start()

    def errors():
        return [rng.randrange(-2000, 2001) for _ in range(NUM_PAIRS)]

    async def window(freq, state=SEQ_ECHO, restart=0, qualify=None):
        err = errors()
        qualify = qualify or [int(rng.random() < 0.8)] * NUM_PAIRS
        expected = loop.expect(err, 2, freq)
        seen = await run.step(err=err, freq=freq, enable=0, state=state, qualify=qualify,
                              restart=restart)
        loop.window(err, 2, qualify, freq, restart)
        check_window(seen, expected, run.bench.window)
        return seen

    # Acquire into gear 3 and stop with the counter partway
    for _ in range(10):
        await window(freq=0)
    for _ in range(50):
        await window(freq=1)
    while loop.count == 0:
        await window(freq=1)
    assert loop.gear >= 3 and loop.integ != 0, (loop.gear, loop.integ)
    count_before = loop.count

    # Restart window in an acquisition window, then idle and the echo state again
    await window(freq=1, restart=1, qualify=[1] * NUM_PAIRS)
    for _ in range(15):
        seen = await window(freq=0, state=0)
        assert (seen["integ"], seen["u"], seen["gear"]) == (0, 0, 0), seen
    for _ in range(10):
        seen = await window(freq=0)
    assert (seen["integ"], seen["u"], seen["gear"]) == (0, 0, 0), seen

    # First acquisition window from zero, at the gains of gear 0
    err = errors()
    ted = loop.detector(err, 2)
    seen = await run.step(err=err, freq=1, enable=0, qualify=[1] * NUM_PAIRS)
    loop.window(err, 2, [1] * NUM_PAIRS, freq=1)
    assert (seen["integ"], seen["u"], seen["gear"]) == (0, 0, 0), seen
    assert (loop.integ, loop.phase) == (rs(ted, 6), rs(ted, 2) % (1 << 28)), (loop.integ, ted)

    # A counter left over from before the restart would shift early
    running = 1
    for _ in range(3 * step):
        qualify = [int(rng.random() < 0.8)] * NUM_PAIRS
        seen = await window(freq=1, qualify=qualify)
        assert seen["gear"] == running // step, (seen, running, count_before)
        running += qualify[2]
    await check_full_phase(run, loop)
