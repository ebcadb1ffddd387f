"""FFE tap 3 of a pair that becomes and then stops being the reference pair."""

import cocotb
from lormodel import Config, RefModel
from lormodel.config import RW_REGS
from lortb import ChannelSource, LorTest, RandomSource, regmap, run_uvm_test
from top_common import FFE_MAIN_TAP, FFE_PRECURSOR, check, program, rnd, sat, wait_state

FFE = 3
# Stated 0x110 (272) with 8 guard bits
WORD = 0x0001_1000
STATED = WORD >> 8
MAIN = 4096
PAIR = 0
OTHER = 1
# Lane soft output of window W is s(W - 12), made from the taps held in window W - 6
LANE_INDEX_AGE = 12
FILTER_AGE = 6
SPAN = 40
FFE_FREEZE = 1 << 31


def effect_window(record):
    """First window whose configuration copy holds a register write."""
    return record.window + (2 if record.slot == 2 else 1)


def idle_xf(adc, gain):
    """FFE input in idle, where the cancellers, BLW and gain loop have not moved."""
    return sat(rnd(rnd(adc << 15, 11) * (gain << 4), 13), 13)


class ReferenceTapTest(LorTest):
    """Idle steps shared by both cases: REF_PAIR 1, WORD into tap 3 of pair 0,
    then REF_PAIR 0 and REF_PAIR 1 again, each held for SPAN windows."""

    async def ctrl(self, value):
        record = await self.env.write("CTRL", value)
        check(not record.slverr, f"CTRL write 0x{value:08X} answered PSLVERR")
        return effect_window(record)

    async def read_precursor(self, pair, expected, what):
        record = await self.env.read(regmap.coef_address("ffe", pair, FFE_PRECURSOR))
        check(not record.slverr and record.data == expected,
              f"{what}: tap 3 of pair {pair} reads 0x{record.data:08X} (PSLVERR {record.slverr}), "
              f"expected 0x{expected:08X}")
        return record

    async def pin_and_release(self):
        env = self.env
        await env.pins.until_window(2)
        await self.ctrl(OTHER << 4)
        record = await env.write(regmap.coef_address("ffe", PAIR, FFE_PRECURSOR), WORD)
        check(not record.slverr, "write to tap 3 of pair 0 with REF_PAIR 1 answered PSLVERR")
        # The write lands at the edge ending its done cycle, one window after its slot
        self.visible = record.window + 1
        await self.read_precursor(PAIR, WORD, "written with REF_PAIR 1")
        await env.pins.until_window(self.visible + SPAN)

        self.pinned = await self.ctrl(PAIR << 4)
        await self.read_precursor(PAIR, 0, "after REF_PAIR 0")
        await env.pins.until_window(self.pinned + SPAN)

        self.released = await self.ctrl(OTHER << 4)
        await self.read_precursor(PAIR, 0, "after REF_PAIR 1 again")
        await env.pins.until_window(self.released + SPAN)
        self.results["tap 3 visible, pinned, released in window"] = (
            self.visible, self.pinned, self.released)


class PinnedInIdle(ReferenceTapTest):
    """Every lane soft value in idle against the FFE with the main tap and tap 3 alone."""

    def configure(self, env):
        env.make_source = lambda run: RandomSource(29 + run)

    def hook(self, run, window, out):
        self.lanes[window] = list(out.rx_soft)
        self.adc[window] = list(run.adc[window])
        self.gain[window] = run.model.cfg.settings().gain_init

    def precursor_held(self, window):
        return STATED if self.visible <= window < self.pinned else 0

    async def body(self):
        env = self.env
        self.lanes, self.adc, self.gain = {}, {}, {}
        await env.start_bench()
        env.scoreboard.window_hooks.append(self.hook)
        await self.pin_and_release()
        check(env.run.model.state == 0, "left idle")

        first = min(self.adc) + LANE_INDEX_AGE + FFE_MAIN_TAP
        differing = {STATED: 0, 0: 0}
        for window in range(first, max(self.lanes) + 1):
            late = window - LANE_INDEX_AGE - FFE_MAIN_TAP
            gain = self.gain[late]
            precursor = self.precursor_held(window - FILTER_AGE)
            for lane in range(4):
                tap = precursor if lane == PAIR else 0
                xf_late = idle_xf(self.adc[late][lane], gain)
                xf_early = idle_xf(self.adc[late + 1][lane], gain)
                expected = sat(rnd(MAIN * xf_late + tap * xf_early, 12), 14)
                check(self.lanes[window][lane] == expected,
                      f"window {window} lane {lane}: soft {self.lanes[window][lane]}, expected "
                      f"{expected} with tap 3 at {tap}")
                if lane == PAIR and window - FILTER_AGE >= self.visible:
                    swapped = sat(rnd(MAIN * xf_late + (STATED - tap) * xf_early, 12), 14)
                    differing[precursor] += swapped != expected
        # Both spans must tell the two tap values apart
        check(differing[STATED] >= SPAN // 2 and differing[0] >= SPAN,
              f"windows where tap 3 changes lane 0: {differing}")
        self.results["lane 0 windows told apart (272, 0)"] = (differing[STATED], differing[0])


class ReleasedInTraining(ReferenceTapTest):
    """After the idle steps the link trains with REF_PAIR 1. From the pin on, the
    run must be that of a model which never took the write."""

    def configure(self, env):
        env.make_source = lambda run: ChannelSource(3, 14, True)

    def hook(self, run, window, out):
        # The scoreboard has already matched out with the design's ports
        self.shadow_cfg_follow()
        shadow = self.shadow.step(run.adc[window], run.tx[window])
        check(shadow.seq_state == out.seq_state, f"window {window}: state {out.seq_state}, "
              f"the run without the write is in {shadow.seq_state}")
        if window < self.pinned + FILTER_AGE + LANE_INDEX_AGE:
            if window >= self.visible + FILTER_AGE + LANE_INDEX_AGE:
                self.differing += shadow.rx_soft != out.rx_soft
            return
        check((shadow.rx_soft, shadow.rx_dec) == (out.rx_soft, out.rx_dec),
              f"window {window}: lanes {out.rx_soft} {out.rx_dec}, the run without the write has "
              f"{shadow.rx_soft} {shadow.rx_dec}")
        self.compared += 1

    def shadow_cfg_follow(self):
        cfg = self.env.cfg
        for addr in RW_REGS:
            value = cfg.read(addr)
            if self.shadow_cfg.read(addr) != value:
                self.shadow_cfg.write(addr, value)

    async def body(self):
        env = self.env
        self.pinned = self.visible = 1 << 30
        self.differing = 0
        self.compared = 0
        await env.start_bench()
        self.shadow_cfg = Config()
        self.shadow = RefModel(self.shadow_cfg, reduced=True)
        check(env.run.model.window == 0, f"model already at window {env.run.model.window}")
        env.scoreboard.window_hooks.append(self.hook)
        await self.pin_and_release()
        check(self.differing >= SPAN // 2, f"tap 3 changed lane 0 in {self.differing} windows only")

        # Train with pair 1 as the reference pair
        await program(env, {"DURATION_AGC": 256, "DURATION_ECHO": 600, "DURATION_FFE": 100000})
        await env.write("CTRL", regmap.CTRL_START | OTHER << 4)
        entry = await wait_state(env, FFE)
        await env.pins.until_window(entry + 600)

        # Frozen FFE, so a read is the final value of the register
        group = regmap.BY_NAME["GROUP_FFE"].reset
        await env.write("GROUP_FFE", group | FFE_FREEZE)
        await env.pins.cycles(3 * 8)
        expected = int(self.shadow.coefficients()["ffe"][PAIR, FFE_PRECURSOR]) & 0xFFFF_FFFF
        check(expected != 0, "tap 3 of pair 0 never adapted in the run without the write")
        record = await self.read_precursor(PAIR, expected, "adapted in the FFE state")
        await self.read_precursor(OTHER, 0, "reference pair in the FFE state")
        await env.write("GROUP_FFE", group)
        await env.pins.cycles(3 * 40)
        self.results["tap 3 of pair 0 in the FFE state"] = f"0x{record.data:08X}"
        self.results["windows matched with the run without the write"] = self.compared


@cocotb.test()
async def pinned_in_idle(dut):
    await run_uvm_test(PinnedInIdle)


@cocotb.test()
async def released_in_training(dut):
    await run_uvm_test(ReleasedInTraining)
