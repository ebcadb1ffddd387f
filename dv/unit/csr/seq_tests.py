"""lor_seq alone: state walk, convergence, the wait for a quiet alignment, restarts, alarm and
retrain, events and decodes."""

import random

import cocotb

from csr_model import GROUP_ADDRS, NUM_PAIRS, field, pack
from window_bench import WindowBench, default_regs

DURATION_ADDRS = {1: 0x0014, 2: 0x0018, 3: 0x001C, 4: 0x0020, 5: 0x0024, 9: 0x0028}
IDLE, AGC, ECHO, FFE, NEXT, DFE, EXPORT, DATA, QUIET, REFRESH = range(10)
DFE_GROUP = 4
THRESH_ADDRS = {ECHO: 0x00C8, FFE: 0x00CC, NEXT: 0x00D0, DFE: 0x00D4}
THRESH_DATA = 0x00D8
ALARM_CTRL = 0x00DC
ALARM_THRESH = 0x00E0
MSE_CTRL = 0x0058
TED_FREQ = 0x0118
COUNT_MAX = (1 << 20) - 1
RESTART_AGC = 19
# irq_events_t bits
IRQ_EXPORT_READY, IRQ_DATA_MODE, IRQ_CLIP, IRQ_STATE, IRQ_MSE_ALARM, IRQ_RETRAIN, IRQ_RESTART = range(7)


class SeqModel:
    def __init__(self):
        self.state = IDLE
        self.count = 0
        self.restart_agc = False
        self.alarm_timer = [0] * NUM_PAIRS
        self.restart = 0
        self.mse_alarm = 0
        self.restarts = 0
        self.retrains = 0
        self.events = 0

    def outputs(self, regs):
        st = self.state
        adapting = ECHO <= st <= DATA
        groups = []
        for g, addr in enumerate(GROUP_ADDRS):
            word = regs[addr]
            start = field(word, 24, 4)
            enable = (adapting and st >= start and not field(word, 31, 1)
                      and not (g == DFE_GROUP and st >= EXPORT))
            mu = field(word, 0, 5) if st == start else field(word, 8, 5)
            groups.append((int(enable), mu, field(word, 16, 5)))
        group_word = 0
        for enable, mu, leak in reversed(groups):
            group_word = (group_word << 11) | pack([(1, enable), (5, mu), (5, leak)])
        loop_start = regs[0x0044]
        loops = [int(st == AGC)]
        loops += [int(adapting and st >= field(loop_start, lsb, 4)) for lsb in (0, 8, 16)]
        loops += [int(AGC <= st <= DATA), int(st in (QUIET, REFRESH))]
        freq_start = field(regs[TED_FREQ], 0, 16)
        loops += [int(st == ECHO and freq_start != 0 and self.count >= freq_start)]
        loop_word = pack([(1, bit) for bit in loops])
        tx_mode = 0 if st == IDLE else 1 if st <= EXPORT else 2
        return {"state": st, "group": group_word, "loop": loop_word,
                "export_ready": int(st == EXPORT), "tx_mode": tx_mode, "restart": self.restart,
                "mse_alarm": self.mse_alarm, "restarts": self.restarts,
                "retrains": self.retrains}

    def advance(self, regs, lpi, data_start, mse, line_block=0, quiet=1):
        st = self.state
        settle = 1 << (field(regs[MSE_CTRL], 0, 4) + 2)
        settled = self.count + 1 >= settle
        alarm = regs[ALARM_CTRL]
        armed = field(alarm, 31, 1) and st == DATA and settled
        holdoff = max(field(alarm, 0, 16), 1)
        over = [m > regs[ALARM_THRESH] for m in mse]
        fire = [armed and over[p] and self.alarm_timer[p] + 1 >= holdoff for p in range(NUM_PAIRS)]

        nxt = st
        restart = retrain = False
        if st == IDLE and field(regs[0x0004], 0, 1):
            nxt = AGC
        elif st in DURATION_ADDRS:
            floor = RESTART_AGC if st == AGC and self.restart_agc else 1
            length = max(field(regs[DURATION_ADDRS[st]], 0, 20), floor)
            done = self.count + 1 >= length
            if st in THRESH_ADDRS:
                threshold = regs[THRESH_ADDRS[st]]
                done = done or (settled and threshold != 0 and all(m < threshold for m in mse))
            # The DFE phase ends only in a window where the alignment is quiet
            if st == DFE and not quiet:
                done = False
            if done:
                if st == REFRESH:
                    nxt = DATA
                elif st == DFE:
                    data = regs[THRESH_DATA]
                    if data == 0 or not settled or all(m < data for m in mse):
                        nxt = EXPORT
                    else:
                        nxt = AGC
                        restart = True
                else:
                    nxt = st + 1
        elif st == EXPORT and data_start:
            nxt = DATA
        elif st == DATA and lpi:
            nxt = QUIET
        elif st == DATA and any(fire):
            target = field(alarm, 16, 4)
            nxt = target if AGC <= target <= DFE else ECHO
            retrain = True
        elif st == QUIET and not lpi:
            nxt = REFRESH

        # A crossing blocked at the end of the line range restarts the
        # start-up before data, whatever else this edge would do
        if line_block and AGC <= st <= EXPORT:
            nxt = AGC
            restart, retrain = True, False

        self.alarm_timer = [min(self.alarm_timer[p] + 1, 0xFFFF) if armed and over[p] else 0
                            for p in range(NUM_PAIRS)]
        self.count = 0 if nxt != st or restart else min(self.count + 1, COUNT_MAX)
        self.restart_agc = restart or (self.restart_agc and nxt == AGC)
        self.restart = int(restart)
        if retrain:
            self.mse_alarm = sum(int(f) << p for p, f in enumerate(fire))
            self.retrains = min(self.retrains + 1, 0xFFFF)
        if restart:
            self.restarts = min(self.restarts + 1, 0xFFFF)
        self.events = (int(nxt == EXPORT and st != EXPORT) << IRQ_EXPORT_READY
                       | int(nxt == DATA and st == EXPORT) << IRQ_DATA_MODE
                       | int(nxt != st) << IRQ_STATE
                       | int(retrain) << IRQ_MSE_ALARM | int(retrain) << IRQ_RETRAIN
                       | int(restart) << IRQ_RESTART)
        self.state = nxt


def sample(dut):
    return lambda: {"state": int(dut.seq_all_state_o.value), "group": int(dut.seq_lms_group_o.value),
                    "loop": int(dut.seq_all_loop_o.value),
                    "export_ready": int(dut.seq_csr_export_ready_o.value),
                    "tx_mode": int(dut.seq_pcs_tx_mode_o.value),
                    "restart": int(dut.seq_all_restart_o.value),
                    "mse_alarm": int(dut.seq_csr_mse_alarm_o.value),
                    "restarts": int(dut.seq_csr_restart_count_o.value),
                    "retrains": int(dut.seq_csr_retrain_count_o.value)}


def sample_events(dut):
    return lambda: int(dut.seq_csr_irq_o.value)


class SeqRun:
    """Drives the sequencer window by window and compares every output and
    every event pulse with SeqModel."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.bench = WindowBench(dut)
        self.model = SeqModel()
        self.regs = default_regs()
        self.inputs = {"lpi": 0, "data_start": 0, "mse": [0] * NUM_PAIRS, "line_block": 0,
                       "quiet": 1}
        self.visited = set()
        self.counts = {"restart": 0, "retrain": 0, "early": 0, "outlast": 0}

    def drive(self):
        self.bench.set_cfg(self.regs)
        self.dut.afe_seq_lpi_s0_i.value = self.inputs["lpi"]
        self.dut.afe_seq_data_start_s0_i.value = self.inputs["data_start"]
        self.dut.mon_seq_mse_i.value = sum(m << (32 * p) for p, m in enumerate(self.inputs["mse"]))
        self.dut.ted_seq_line_block_i.value = self.inputs["line_block"]
        self.dut.align_seq_quiet_i.value = self.inputs["quiet"]

    async def start(self):
        await self.bench.start(self.drive)

    async def window(self):
        model = self.model
        events, seen = await self.bench.step(drive=self.drive, sample=sample(self.dut),
                                             first=sample_events(self.dut))
        t = self.bench.window
        expected = model.outputs(self.regs)
        assert seen == expected, f"window {t}: seen {seen} expected {expected}"
        assert events == model.events, f"window {t}: events {events:#x} expected {model.events:#x}"
        self.visited.add(model.state)
        state, count = model.state, model.count
        model.advance(self.regs, self.inputs["lpi"], self.inputs["data_start"], self.inputs["mse"],
                      self.inputs["line_block"], self.inputs["quiet"])
        if state in DURATION_ADDRS and model.state != state:
            length = max(field(self.regs[DURATION_ADDRS[state]], 0, 20), 1)
            self.counts["early"] += int(count + 1 < length)
            self.counts["outlast"] += int(state == DFE and count + 1 > length)
        self.counts["restart"] += model.restart
        self.counts["retrain"] += int(model.events >> IRQ_RETRAIN & 1)


async def run_walk(dut, seed, windows, cfg_churn, mse_churn=False, block_rate=0.0, busy_rate=0.0):
    run = SeqRun(dut, seed)
    rng, regs, inputs = run.rng, run.regs, run.inputs
    for state, addr in DURATION_ADDRS.items():
        regs[addr] = rng.choice([0, 1, 2, 3, 5, 8])
    if mse_churn:
        for state, addr in DURATION_ADDRS.items():
            regs[addr] = rng.choice([1, 4, 12, 20, 40])
        regs[MSE_CTRL] = rng.randrange(3)
        regs[ALARM_CTRL] = 1 << 31 | rng.randrange(16) << 16 | rng.choice([0, 1, 3, 6])
    start_window = rng.randrange(1, 12)
    await run.start()
    for window in range(windows):
        if window == start_window:
            regs[0x0004] |= 1
        inputs["data_start"] = int(rng.random() < 0.08)
        inputs["line_block"] = int(rng.random() < block_rate)
        # Busy spells of the alignment, in every state. Without them the
        # random stream stays as it was.
        if busy_rate and inputs["quiet"]:
            inputs["quiet"] = int(rng.random() >= busy_rate)
        elif busy_rate:
            inputs["quiet"] = int(rng.random() < 0.3)
        if run.model.state in (DATA, QUIET, REFRESH) and rng.random() < (0.05 if mse_churn else 0.15):
            inputs["lpi"] ^= 1
        if cfg_churn and rng.random() < 0.1:
            addr = rng.choice(GROUP_ADDRS)
            regs[addr] = (rng.getrandbits(32) & 0x801F1F1F) | rng.randrange(10) << 24
            regs[addr] &= ~(int(rng.random() < 0.7) << 31)
            regs[0x0044] = pack([(12, 0), (4, rng.randrange(10)), (4, 0), (4, rng.randrange(10)),
                                 (4, 0), (4, rng.randrange(10))])
            regs[TED_FREQ] = rng.choice([0, 1, 2, 3, 5, 0xFFFF])
        if mse_churn:
            # MSE values near the thresholds, so every compare goes both ways
            base = rng.choice([100, 1000, 5000])
            inputs["mse"] = [max(base + rng.randrange(-150, 150), 0) for _ in range(NUM_PAIRS)]
            if rng.random() < 0.05:
                inputs["mse"][rng.randrange(NUM_PAIRS)] = rng.choice([0, 0xFFFFFFFF])
            if rng.random() < 0.05:
                for addr in list(THRESH_ADDRS.values()) + [THRESH_DATA, ALARM_THRESH]:
                    regs[addr] = rng.choice([0, 100, 1000, 1001, 5000, 0xFFFFFFFF])
            if rng.random() < 0.02:
                regs[MSE_CTRL] = rng.randrange(3)
            if rng.random() < 0.02:
                regs[ALARM_CTRL] = (int(rng.random() < 0.8) << 31 | rng.randrange(16) << 16
                                    | rng.choice([0, 1, 3, 6]))
        await run.window()
    return run


def held_inputs(bench, dut, regs, level):
    """Drive for a step: the registers, lpi, data start and line block held at
    level, and a quiet alignment."""
    def drive():
        bench.set_cfg(regs)
        dut.afe_seq_lpi_s0_i.value = level
        dut.afe_seq_data_start_s0_i.value = level
        dut.ted_seq_line_block_i.value = level
        dut.align_seq_quiet_i.value = 1
    return drive


@cocotb.test()
async def start_up_walk(dut):
    run = await run_walk(dut, seed=1, windows=400, cfg_churn=False)
    assert run.visited == set(range(10)), f"states visited {sorted(run.visited)}"


@cocotb.test()
async def walk_with_schedule_changes(dut):
    visited = set()
    for seed in range(2, 6):
        visited |= (await run_walk(dut, seed=seed, windows=300, cfg_churn=True)).visited
    assert visited == set(range(10)), f"states visited {sorted(visited)}"


@cocotb.test()
async def stays_idle_without_start(dut):
    bench = WindowBench(dut)
    regs = default_regs()

    drive = held_inputs(bench, dut, regs, 1)

    await bench.start(drive)
    for window in range(30):
        seen = await bench.step(drive=drive, sample=sample(dut))
        enables = [(seen["group"] >> (11 * g + 10)) & 1 for g in range(5)]
        assert seen["state"] == IDLE and seen["tx_mode"] == 0 and not any(enables), \
            f"window {window}: {seen}"


@cocotb.test()
async def exact_phase_lengths(dut):
    """Each timed phase of duration D holds for exactly D windows (0 acts as 1)."""
    bench = WindowBench(dut)
    regs = default_regs()
    durations = {AGC: 4, ECHO: 0, FFE: 1, NEXT: 7, DFE: 2}
    for state, length in durations.items():
        regs[DURATION_ADDRS[state]] = length
    regs[0x0004] = 1

    drive = held_inputs(bench, dut, regs, 0)

    await bench.start(drive)
    states = []
    for _ in range(40):
        states.append((await bench.step(drive=drive, sample=sample(dut)))["state"])
    assert states[0] == IDLE and states[1] == AGC, states[:3]
    for state, length in durations.items():
        assert states.count(state) == max(length, 1), f"state {state}: {states}"
    assert states[-1] == EXPORT


@cocotb.test()
async def frequency_window(dut):
    """The acquisition bit is set from TED_FREQ.START windows into the echo state
    to its end, in no other state, and never while START is 0."""
    bench = WindowBench(dut)
    regs = default_regs()
    echo_length = 20
    for state, length in {AGC: 3, ECHO: echo_length, FFE: 4, NEXT: 2, DFE: 2}.items():
        regs[DURATION_ADDRS[state]] = length
    regs[THRESH_DATA] = 0
    regs[0x0004] = 1

    drive = held_inputs(bench, dut, regs, 0)

    for start in (7, 1, echo_length - 1, echo_length, 0):
        regs[TED_FREQ] = start
        dut.rst_ni.value = 0
        await bench.start(drive)
        seen = []
        for _ in range(40):
            out = await bench.step(drive=drive, sample=sample(dut))
            seen.append((out["state"], out["loop"] & 1))
        echo = [bit for state, bit in seen if state == ECHO]
        assert len(echo) == echo_length, seen
        expected = [int(start != 0 and count >= start) for count in range(echo_length)]
        assert echo == expected, f"START {start}: {echo}"
        assert not any(bit for state, bit in seen if state != ECHO), f"START {start}: {seen}"


@cocotb.test()
async def walk_with_convergence_and_alarms(dut):
    """Random MSE around random thresholds, short settle times and the alarm on:
    early phase ends, failed export checks and retrains must all occur."""
    totals = {"restart": 0, "retrain": 0, "early": 0}
    visited = set()
    for seed in range(30, 36):
        run = await run_walk(dut, seed=seed, windows=1500, cfg_churn=seed % 2 == 1, mse_churn=True)
        visited |= run.visited
        for key in totals:
            totals[key] += run.counts[key]
    assert visited == set(range(10)), f"states visited {sorted(visited)}"
    assert all(count >= 5 for count in totals.values()), totals


async def directed_run(dut, seed):
    run = SeqRun(dut, seed)
    regs = run.regs
    for state, addr in DURATION_ADDRS.items():
        regs[addr] = 50
    regs[MSE_CTRL] = 1
    await run.start()
    return run


async def run_until(run, condition, limit=400):
    for _ in range(limit):
        await run.window()
        if condition():
            return
    raise AssertionError("condition not reached")


async def retrain_from_data(run):
    """Enters data from export, then fails the MSE of pair 2 until data is left."""
    run.inputs["mse"] = [0, 0, 0, 0]
    await run_until(run, lambda: run.model.state == EXPORT)
    run.inputs["data_start"] = 1
    await run.window()
    run.inputs["data_start"] = 0
    run.inputs["mse"] = [0, 0, 4000, 0]
    await run_until(run, lambda: run.model.state != DATA)


@cocotb.test()
async def early_end_after_settle(dut):
    """With every MSE below the threshold from the start, each adaptation phase
    lasts exactly the settle time 2^(MSE_SHIFT + 2), unless one pair sits
    exactly on the threshold."""
    run = await directed_run(dut, seed=40)
    regs = run.regs
    for addr in THRESH_ADDRS.values():
        regs[addr] = 500
    run.inputs["mse"] = [499, 10, 0, 499]
    regs[0x0004] = 1
    states = []
    while run.model.state != EXPORT and len(states) < 200:
        await run.window()
        states.append(run.model.state)
    assert [states.count(st) for st in (AGC, ECHO, FFE, NEXT, DFE)] == [50, 8, 8, 8, 8], states
    # One pair at the threshold holds a phase to its duration
    run2 = await directed_run(dut, seed=41)
    for addr in THRESH_ADDRS.values():
        run2.regs[addr] = 500
    run2.inputs["mse"] = [499, 500, 0, 0]
    run2.regs[0x0004] = 1
    await run_until(run2, lambda: run2.model.state == EXPORT)
    assert run2.counts["early"] == 0


@cocotb.test()
async def restart_on_failed_export_check(dut):
    """A DFE phase that ends with one pair above MSE_THRESH_DATA restarts from
    AGC with one restart window, one event and the counter stepped, twice, and
    then exports once the MSE is low."""
    run = await directed_run(dut, seed=42)
    regs = run.regs
    regs[THRESH_DATA] = 2000
    run.inputs["mse"] = [100, 100, 2000, 100]
    regs[0x0004] = 1
    for attempt in range(2):
        await run_until(run, lambda: run.model.restart == 1)
        await run.window()
        assert run.model.restarts == attempt + 1
    run.inputs["mse"] = [100, 100, 1999, 100]
    await run_until(run, lambda: run.model.state == EXPORT)
    assert run.counts["restart"] == 2


@cocotb.test()
async def alarm_holdoff_settle_and_retrain(dut):
    """In data the alarm waits out the settle time after entering data, needs
    HOLDOFF consecutive windows above the threshold, is reset by one window
    below it, loses to a low-power request in the firing window and retrains
    from the programmed state."""
    run = await directed_run(dut, seed=43)
    regs, inputs = run.regs, run.inputs
    regs[ALARM_THRESH] = 3000
    regs[ALARM_CTRL] = 1 << 31 | NEXT << 16 | 5
    regs[0x0004] = 1
    await run_until(run, lambda: run.model.state == EXPORT)
    inputs["data_start"] = 1
    await run.window()
    inputs["data_start"] = 0
    assert run.model.state == DATA
    # Above the threshold from the first data window: settle 8, then holdoff 5
    inputs["mse"] = [0, 3001, 0, 0]
    windows = 0
    while run.model.state == DATA:
        await run.window()
        windows += 1
    assert windows == 7 + 5 and run.model.state == NEXT, (windows, run.model.state)
    assert run.model.mse_alarm == 0b0010 and run.model.retrains == 1
    # Back in data, a dip to the threshold restarts the hold-off count
    inputs["mse"] = [0, 0, 0, 0]
    await run_until(run, lambda: run.model.state == EXPORT)
    inputs["data_start"] = 1
    await run.window()
    inputs["data_start"] = 0
    for _ in range(7 + 3):
        await run.window()
    inputs["mse"] = [3001, 0, 0, 3001]
    for _ in range(4):
        await run.window()
    inputs["mse"] = [3000, 0, 0, 3000]
    await run.window()
    inputs["mse"] = [3001, 0, 0, 3001]
    for _ in range(4):
        await run.window()
    assert run.model.state == DATA
    # The fifth window fires, but the low-power request wins
    inputs["lpi"] = 1
    await run.window()
    assert run.model.state == QUIET and run.model.retrains == 1
    # Quiet and refresh hold the timer at zero, and data settles again
    for _ in range(20):
        await run.window()
    inputs["lpi"] = 0
    await run_until(run, lambda: run.model.state == DATA)
    windows = 0
    while run.model.state == DATA:
        await run.window()
        windows += 1
    assert windows == 7 + 5 and run.model.retrains == 2 and run.model.mse_alarm == 0b1001
    # Out-of-range targets retrain from the echo phase
    regs[ALARM_CTRL] = 1 << 31 | 12 << 16 | 1
    await retrain_from_data(run)
    assert run.model.state == ECHO and run.model.retrains == 3


@cocotb.test()
async def walk_with_line_blocks(dut):
    """Random line blocks over random walks, with convergence and alarms on:
    restarts from every state AGC to export and plain holds from data on."""
    totals = {"restart": 0, "retrain": 0, "early": 0}
    visited = set()
    for seed in range(50, 54):
        run = await run_walk(dut, seed=seed, windows=1200, cfg_churn=seed % 2 == 0,
                             mse_churn=True, block_rate=0.01)
        visited |= run.visited
        for key in totals:
            totals[key] += run.counts[key]
    assert visited == set(range(10)), f"states visited {sorted(visited)}"
    assert totals["restart"] >= 10 and totals["retrain"] >= 2, totals


@cocotb.test()
async def line_block_restarts_before_data(dut):
    """A block held in any state from AGC to export makes the next window a
    restart window in AGC, with the RESTART event and the counter stepped. It
    wins over the export check, the data announcement and a phase end at the
    same edge. From data on a block changes nothing."""
    run = await directed_run(dut, seed=44)
    regs, inputs = run.regs, run.inputs
    regs[ALARM_THRESH] = 3000
    regs[ALARM_CTRL] = 1 << 31 | ECHO << 16 | 1
    regs[0x0004] = 1
    restarts = 0
    for state in (AGC, ECHO, FFE, NEXT, DFE, EXPORT):
        await run_until(run, lambda: run.model.state == state)
        # The last window of a phase, or the announcement in export
        if state in DURATION_ADDRS:
            while run.model.count + 1 < 50:
                await run.window()
        inputs["data_start"] = int(state == EXPORT)
        inputs["line_block"] = 1
        await run.window()
        inputs["line_block"] = 0
        inputs["data_start"] = 0
        restarts += 1
        assert (run.model.state, run.model.restart, run.model.restarts) == (AGC, 1, restarts)
        events = run.model.events
        assert events >> IRQ_RESTART & 1 and not events >> IRQ_EXPORT_READY & 1, events
        await run.window()
        assert run.model.restart == 0 and run.model.count == 1
    # From data on a block only holds
    await run_until(run, lambda: run.model.state == EXPORT)
    inputs["data_start"] = 1
    await run.window()
    inputs["data_start"] = 0
    assert run.model.state == DATA
    inputs["line_block"] = 1
    for _ in range(20):
        await run.window()
    assert run.model.state == DATA and run.model.restarts == restarts
    inputs["lpi"] = 1
    for _ in range(5):
        await run.window()
    assert run.model.state == QUIET
    inputs["lpi"] = 0
    await run_until(run, lambda: run.model.state == DATA)
    assert run.model.restarts == restarts
    # A retrain under a block still fires in data, then the block restarts
    inputs["line_block"] = 0
    for _ in range(10):
        await run.window()
    inputs["mse"] = [0, 0, 4000, 0]
    await run_until(run, lambda: run.model.state == ECHO)
    inputs["mse"] = [0, 0, 0, 0]
    inputs["line_block"] = 1
    await run.window()
    assert run.model.state == AGC and run.model.restarts == restarts + 1


async def agc_length(run, blocks=(), writes=None):
    """Steps through one AGC state and returns its length in windows. A line
    block is held in the windows listed in blocks, counted from the first window
    of the state, and DURATION_AGC takes the values in writes from the windows
    given as keys."""
    writes = writes or {}
    assert run.model.state == AGC
    length = 0
    while run.model.state == AGC:
        if length in writes:
            run.regs[DURATION_ADDRS[AGC]] = writes[length]
        run.inputs["line_block"] = int(length in blocks)
        await run.window()
        length += 1
    run.inputs["line_block"] = 0
    return length


@cocotb.test()
async def restart_agc_floor(dut):
    """The AGC state begun by a restart lasts max(DURATION_AGC, 19) windows and a
    restart inside it starts that count again. The AGC state entered from idle
    or by a retrain keeps its plain duration."""
    run = SeqRun(dut, seed=45)
    regs, inputs = run.regs, run.inputs
    for addr in DURATION_ADDRS.values():
        regs[addr] = 1
    regs[DURATION_ADDRS[DFE]] = 4
    regs[MSE_CTRL] = 0
    regs[THRESH_DATA] = 1000
    regs[ALARM_THRESH] = 3000
    regs[ALARM_CTRL] = 1 << 31 | AGC << 16 | 1
    # Pair 2 fails every export check, since a DFE phase of 4 windows is settled
    inputs["mse"] = [0, 0, 1000, 0]
    await run.start()
    regs[0x0004] = 1
    await run_until(run, lambda: run.model.state == AGC)
    assert run.model.restart == 0 and await agc_length(run) == 1

    async def after_restart(duration, **kwargs):
        regs[DURATION_ADDRS[AGC]] = duration
        await run_until(run, lambda: run.model.restart == 1)
        return await agc_length(run, **kwargs)

    # Failed export checks
    for duration in (1, 18, 19, 30, 0, 20):
        assert await after_restart(duration) == max(duration, RESTART_AGC), duration

    # Restarts inside the AGC state, the last one in its last window
    for duration, block in ((1, 10), (30, 25), (18, 18), (1, 0)):
        length = await after_restart(duration, blocks=(block,))
        assert length == block + 1 + max(duration, RESTART_AGC), (duration, block)

    # DURATION_AGC written under the stretched state
    for duration, writes, expected in ((30, {5: 10}, 19), (30, {25: 1}, 26), (10, {5: 30}, 30)):
        assert await after_restart(duration, writes=writes) == expected, (duration, writes)
    restarts = run.model.restarts
    # Six checks, two restarts in each of the four blocked states and three checks
    assert restarts == 6 + 2 * 4 + 3, restarts

    # A retrain into AGC is not a restart, so its AGC state keeps the plain duration
    regs[DURATION_ADDRS[AGC]] = 1
    await retrain_from_data(run)
    assert run.model.state == AGC and run.model.restart == 0 and run.model.retrains == 1
    assert await agc_length(run) == 1

    # A block inside a retrain's AGC state restarts with the floor
    regs[DURATION_ADDRS[AGC]] = 5
    await retrain_from_data(run)
    assert run.model.state == AGC and run.model.retrains == 2
    assert await agc_length(run, blocks=(2,)) == 3 + RESTART_AGC
    assert run.model.restarts == restarts + 1


async def state_length(run, state, busy=(), changes=None, limit=500):
    """Steps through one visit of state and returns its length in windows. The
    alignment is busy in the windows listed in busy, counted from the first
    window of the visit, and changes maps a window to the inputs written in it."""
    changes = changes or {}
    assert run.model.state == state, run.model.state
    length = 0
    while run.model.state == state:
        assert length < limit, f"state {state} still held after {limit} windows"
        run.inputs["quiet"] = int(length not in busy)
        for key, value in changes.get(length, {}).items():
            run.inputs[key] = value
        await run.window()
        length += 1
    run.inputs["quiet"] = 1
    return length


async def back_to_dfe(run):
    """From export through data and a retrain into the DFE state, with the
    alignment busy all the way, which only the DFE state may notice."""
    run.inputs["quiet"] = 0
    await retrain_from_data(run)
    assert run.model.state == DFE
    run.inputs["mse"] = [0] * NUM_PAIRS
    run.inputs["quiet"] = 1


def retrain_into(regs, state):
    regs[ALARM_THRESH] = 3000
    regs[ALARM_CTRL] = 1 << 31 | state << 16 | 1


@cocotb.test()
async def dfe_duration_waits_for_quiet_alignment(dut):
    """A DFE phase at its duration ends at the first window in which the
    alignment is quiet. Busy windows before the duration change nothing, and
    the other states ignore the alignment."""
    run = await directed_run(dut, seed=60)
    regs = run.regs
    regs[DURATION_ADDRS[DFE]] = 5
    regs[THRESH_ADDRS[DFE]] = 0
    retrain_into(regs, DFE)
    regs[0x0004] = 1
    # Busy from idle to NEXT, where the phases keep their plain lengths
    lengths = []
    for state in (IDLE, AGC, ECHO, FFE, NEXT):
        lengths.append(await state_length(run, state, busy=range(100)))
    assert lengths == [1, 50, 50, 8, 8], lengths
    cases = [((), 5), ((0, 1, 2), 5), (range(3, 9), 10), ((4, 6, 7), 6), ((4,), 6),
             (range(4, 40), 41), (range(0, 60), 61)]
    for number, (busy, expected) in enumerate(cases):
        if number:
            await back_to_dfe(run)
        restarts = run.model.restarts
        length = await state_length(run, DFE, busy=busy)
        assert length == expected, (list(busy), length)
        assert run.model.state == EXPORT and run.model.restarts == restarts
        assert run.model.events >> IRQ_EXPORT_READY & 1
    assert run.counts["outlast"] == 5, run.counts


@cocotb.test()
async def dfe_convergence_waits_for_quiet_alignment(dut):
    """Convergence ends the DFE phase only in a quiet window, and a later quiet
    window ends it only when either rule holds on the MSE of that window."""
    run = await directed_run(dut, seed=61)
    regs = run.regs
    regs[THRESH_ADDRS[DFE]] = 500
    retrain_into(regs, DFE)
    regs[0x0004] = 1
    await run_until(run, lambda: run.model.state == DFE)
    # Settle time 8, duration 50
    assert await state_length(run, DFE) == 8
    await back_to_dfe(run)
    assert await state_length(run, DFE, busy=range(5, 12)) == 13
    # Pair 1 above the threshold from window 10 on: the duration ends it
    await back_to_dfe(run)
    length = await state_length(run, DFE, busy=range(6, 20), changes={10: {"mse": [0, 600, 0, 0]}})
    assert length == 50 and run.model.state == EXPORT, length
    # Above the threshold for windows 10 to 15 only: converged again at 20
    await back_to_dfe(run)
    length = await state_length(run, DFE, busy=range(6, 20),
                                changes={10: {"mse": [0, 600, 0, 0]}, 16: {"mse": [0, 0, 0, 0]}})
    assert length == 21 and run.model.state == EXPORT, length


@cocotb.test()
async def export_check_waits_for_quiet_alignment(dut):
    """The export check is taken in the quiet window that ends the DFE phase,
    on the MSE and counter held in that window."""
    run = await directed_run(dut, seed=62)
    regs, inputs = run.regs, run.inputs
    for state in (AGC, ECHO, FFE, NEXT):
        regs[DURATION_ADDRS[state]] = 4
    regs[DURATION_ADDRS[DFE]] = 20
    regs[THRESH_ADDRS[DFE]] = 0
    regs[THRESH_DATA] = 2000
    inputs["mse"] = [100, 100, 2000, 100]
    regs[0x0004] = 1
    # A failed check held by a busy alignment
    await run_until(run, lambda: run.model.state == DFE)
    assert await state_length(run, DFE, busy=range(15, 30)) == 31
    assert (run.model.state, run.model.restart, run.model.restarts) == (AGC, 1, 1)
    assert run.model.events >> IRQ_RESTART & 1
    # The MSE drops below MSE_THRESH_DATA while the phase waits, so it exports
    await run_until(run, lambda: run.model.state == DFE)
    length = await state_length(run, DFE, busy=range(15, 30),
                                changes={25: {"mse": [100, 100, 1999, 100]}})
    assert length == 31 and run.model.state == EXPORT and run.model.restarts == 1, length
    # A phase shorter than the settle time that waits past it is checked
    regs[DURATION_ADDRS[DFE]] = 2
    inputs["mse"] = [100, 100, 2000, 100]
    inputs["line_block"] = 1
    await run.window()
    inputs["line_block"] = 0
    await run_until(run, lambda: run.model.state == DFE)
    assert await state_length(run, DFE, busy=range(1, 10)) == 11
    assert (run.model.state, run.model.restarts) == (AGC, 3)
    # Unless it ends before the settle time
    await run_until(run, lambda: run.model.state == DFE)
    assert await state_length(run, DFE, busy=range(1, 6)) == 7
    assert (run.model.state, run.model.restarts) == (EXPORT, 3)


@cocotb.test()
async def line_block_restart_while_alignment_busy(dut):
    """A line block restarts the start-up from a DFE state whose alignment is
    busy: before the duration, at it and while the phase waits past it."""
    run = await directed_run(dut, seed=63)
    regs = run.regs
    for state in (AGC, ECHO, FFE, NEXT):
        regs[DURATION_ADDRS[state]] = 4
    regs[DURATION_ADDRS[DFE]] = 20
    regs[THRESH_ADDRS[DFE]] = 0
    regs[0x0004] = 1
    for restarts, block in enumerate((5, 19, 30), start=1):
        await run_until(run, lambda: run.model.state == DFE)
        length = await state_length(run, DFE, busy=range(100), changes={block: {"line_block": 1}})
        assert length == block + 1, (block, length)
        assert (run.model.state, run.model.restart, run.model.restarts) == (AGC, 1, restarts)
        events = run.model.events
        assert events >> IRQ_RESTART & 1 and not events >> IRQ_EXPORT_READY & 1, events
        run.inputs["line_block"] = 0
        await run.window()
        assert run.model.restart == 0 and run.model.count == 1


@cocotb.test()
async def short_dfe_waits_for_quiet_alignment(dut):
    """DURATION_DFE of 1: three busy DFE windows hold the state for four, and a
    move decided in the last NEXT window and in flight in the two windows after
    it holds it for three. The NEXT state keeps its length."""
    run = await directed_run(dut, seed=64)
    regs = run.regs
    regs[DURATION_ADDRS[NEXT]] = 4
    regs[THRESH_ADDRS[NEXT]] = 0
    regs[DURATION_ADDRS[DFE]] = 1
    retrain_into(regs, NEXT)
    regs[0x0004] = 1
    await run_until(run, lambda: run.model.state == NEXT)
    assert await state_length(run, NEXT) == 4
    assert await state_length(run, DFE, busy=(0, 1, 2)) == 4
    assert run.model.state == EXPORT
    await retrain_from_data(run)
    run.inputs["mse"] = [0] * NUM_PAIRS
    assert await state_length(run, NEXT, busy=(3,)) == 4
    assert await state_length(run, DFE, busy=(0, 1)) == 3
    await retrain_from_data(run)
    run.inputs["mse"] = [0] * NUM_PAIRS
    assert await state_length(run, NEXT) == 4
    assert await state_length(run, DFE) == 1
    assert run.model.state == EXPORT and run.model.restarts == 0


@cocotb.test()
async def walk_with_busy_alignment(dut):
    """Random busy spells of the alignment over random walks with convergence,
    alarms and line blocks: DFE states that outlast their duration must occur,
    and no other state may notice the alignment."""
    totals = {"restart": 0, "retrain": 0, "early": 0, "outlast": 0}
    visited = set()
    for seed in range(70, 74):
        run = await run_walk(dut, seed=seed, windows=1200, cfg_churn=seed % 2 == 0,
                             mse_churn=True, block_rate=0.005, busy_rate=0.3)
        visited |= run.visited
        for key in totals:
            totals[key] += run.counts[key]
    assert visited == set(range(10)), f"states visited {sorted(visited)}"
    assert totals["outlast"] >= 5 and totals["restart"] >= 5, totals
