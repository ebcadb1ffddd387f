"""lor_seq alone: state walk, phase lengths, schedule decodes and low-power states."""

import random

import cocotb

from csr_model import GROUP_ADDRS, field, pack
from window_bench import WindowBench, default_regs

DURATION_ADDRS = {1: 0x0014, 2: 0x0018, 3: 0x001C, 4: 0x0020, 5: 0x0024, 9: 0x0028}
IDLE, AGC, ECHO, FFE, NEXT, DFE, EXPORT, DATA, QUIET, REFRESH = range(10)
DFE_GROUP = 4


class SeqModel:
    def __init__(self):
        self.state = IDLE
        self.count = 0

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
        loop_word = pack([(1, bit) for bit in loops])
        tx_mode = 0 if st == IDLE else 1 if st <= EXPORT else 2
        return {"state": st, "group": group_word, "loop": loop_word,
                "export_ready": int(st == EXPORT), "tx_mode": tx_mode}

    def advance(self, regs, lpi, data_start):
        st = self.state
        nxt = st
        if st == IDLE and field(regs[0x0004], 0, 1):
            nxt = AGC
        elif st in DURATION_ADDRS:
            length = max(field(regs[DURATION_ADDRS[st]], 0, 20), 1)
            if self.count + 1 >= length:
                nxt = DATA if st == REFRESH else st + 1
        elif st == EXPORT and data_start:
            nxt = DATA
        elif st == DATA and lpi:
            nxt = QUIET
        elif st == QUIET and not lpi:
            nxt = REFRESH
        if nxt != st or st not in DURATION_ADDRS:
            self.count = 0
        else:
            self.count += 1
        self.state = nxt


def sample(dut):
    return lambda: {"state": int(dut.seq_all_state_o.value), "group": int(dut.seq_lms_group_o.value),
                    "loop": int(dut.seq_all_loop_o.value),
                    "export_ready": int(dut.seq_csr_export_ready_o.value),
                    "tx_mode": int(dut.seq_pcs_tx_mode_o.value)}


async def run_walk(dut, seed, windows, cfg_churn):
    rng = random.Random(seed)
    bench = WindowBench(dut)
    model = SeqModel()
    regs = default_regs()
    for state, addr in DURATION_ADDRS.items():
        regs[addr] = rng.choice([0, 1, 2, 3, 5, 8])
    start_window = rng.randrange(1, 12)
    inputs = {"lpi": 0, "data_start": 0}

    def drive():
        bench.set_cfg(regs)
        dut.afe_seq_lpi_s0_i.value = inputs["lpi"]
        dut.afe_seq_data_start_s0_i.value = inputs["data_start"]

    await bench.start(drive)
    visited = set()
    for window in range(windows):
        if window == start_window:
            regs[0x0004] |= 1
        inputs["data_start"] = int(rng.random() < 0.08)
        if model.state in (DATA, QUIET, REFRESH) and rng.random() < 0.15:
            inputs["lpi"] ^= 1
        if cfg_churn and rng.random() < 0.1:
            addr = rng.choice(GROUP_ADDRS)
            regs[addr] = (rng.getrandbits(32) & 0x801F1F1F) | rng.randrange(10) << 24
            regs[addr] &= ~(int(rng.random() < 0.7) << 31)
            regs[0x0044] = pack([(12, 0), (4, rng.randrange(10)), (4, 0), (4, rng.randrange(10)),
                                 (4, 0), (4, rng.randrange(10))])
        seen = await bench.step(drive=drive, sample=sample(dut))
        expected = model.outputs(regs)
        assert seen == expected, f"window {window}: seen {seen} expected {expected}"
        visited.add(model.state)
        model.advance(regs, inputs["lpi"], inputs["data_start"])
    return visited


@cocotb.test()
async def start_up_walk(dut):
    visited = await run_walk(dut, seed=1, windows=400, cfg_churn=False)
    assert visited == set(range(10)), f"states visited {sorted(visited)}"


@cocotb.test()
async def walk_with_schedule_changes(dut):
    visited = set()
    for seed in range(2, 6):
        visited |= await run_walk(dut, seed=seed, windows=300, cfg_churn=True)
    assert visited == set(range(10)), f"states visited {sorted(visited)}"


@cocotb.test()
async def stays_idle_without_start(dut):
    bench = WindowBench(dut)
    regs = default_regs()

    def drive():
        bench.set_cfg(regs)
        dut.afe_seq_lpi_s0_i.value = 1
        dut.afe_seq_data_start_s0_i.value = 1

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

    def drive():
        bench.set_cfg(regs)
        dut.afe_seq_lpi_s0_i.value = 0
        dut.afe_seq_data_start_s0_i.value = 0

    await bench.start(drive)
    states = []
    for _ in range(40):
        states.append((await bench.step(drive=drive, sample=sample(dut)))["state"])
    assert states[0] == IDLE and states[1] == AGC, states[:3]
    for state, length in durations.items():
        assert states.count(state) == max(length, 1), f"state {state}: {states}"
    assert states[-1] == EXPORT
