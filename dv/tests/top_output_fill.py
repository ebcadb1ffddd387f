"""Deskew depth changes in the first windows after a reset, before a pair has filled."""

import cocotb
from lortb import LorTest, RandomSource, regmap, run_uvm_test
from lortb.pins import WindowRecord
from top_common import check, first_soft, program

SEED = 41
LAST_WINDOW = 64
GAIN_INIT = 128
SKEW_MAX = 12
SOFT_MAX = 8191
FFE_MAIN_TAP = 4
# Index n enters the FIFOs at the edge that ends window n + 9, and with depth
# D_p it reaches the port in window n + 11 + D_p
FIRST_WRITE = 9
LAT_OUT = 11
IDENTITY = ((0, 1, 2, 3), (0, 0, 0, 0))


def skew_word(skew):
    return sum(d << 4 * p for p, d in enumerate(skew))


def map_word(pair_map, polarity):
    return (sum(p << 2 * lane for lane, p in enumerate(pair_map))
            | sum(bit << 8 + lane for lane, bit in enumerate(polarity)))


class OutputFillTest(LorTest):
    """Drives a list of SKEW changes from the reset on and checks every window's lanes.

    The sequencer stays idle, so SKEW may be written at any time, the slicer is
    in residual mode and index n carries 4 * word(n - 4) as its soft value on
    every pair (GAIN_INIT 128, nothing adapted), with decision 0.
    """

    soft_reset = False
    lanes = IDENTITY
    # (window from which SKEW is held, SKEW per pair)
    changes = ()

    def configure(self, env):
        env.make_source = lambda run: RandomSource(SEED + run)

    def hook(self, run, window, out):
        if run is self.run:
            self.adc.update(run.adc)

    def keep(self, record):
        if isinstance(record, WindowRecord) and self.env.run is self.run:
            self.records[record.window] = record
        self.deliver(record)

    async def body(self):
        env = self.env
        await env.start_bench()

        # Soft reset with the case's registers written inside it
        if self.soft_reset:
            await env.pins.until_window(30)
            await env.write("CTRL", regmap.CTRL_SOFT_RESET)
            await env.pins.cycles(12)
            await program(env, {"SKEW": 0, "PAIR_MAP": map_word(*self.lanes)})
            await env.write("CTRL", 0)
        else:
            record = await env.write("PAIR_MAP", map_word(*self.lanes))
            effective = env.pins.timebase.effective_window(record.window, record.slot)
            check(effective <= LAT_OUT, f"PAIR_MAP held from window {effective}, after the "
                  "first read")
        self.held = [(0, (0, 0, 0, 0))]

        self.run = env.run
        self.adc = {}
        self.records = {}
        board = env.scoreboard
        self.deliver = board.window_export.write_fn
        board.window_export.write_fn = self.keep
        board.window_hooks.append(self.hook)

        # SKEW writes that end in slot 2, two windows ahead of their use
        for window, skew in self.changes:
            await env.pins.until_window(window - 2)
            record = await env.write("SKEW", skew_word(skew), finish_slot=2)
            effective = env.pins.timebase.effective_window(record.window, record.slot)
            check(effective == window, f"SKEW 0x{skew_word(skew):04X} held from window "
                  f"{effective}, planned for {window}")
            self.held.append((window, tuple(min(d, SKEW_MAX) for d in skew)))
        await env.pins.until_window(LAST_WINDOW + 1)
        self.check_lanes()

    def skew_in(self, window):
        return [skew for start, skew in self.held if start <= window][-1]

    def soft(self, pair, index):
        word = index - FFE_MAIN_TAP
        return first_soft(self.adc[word][pair], GAIN_INIT) if word >= 0 else 0

    def check_lanes(self):
        """Every window against the Output side rules, computed without the model.

        The output held in window T uses the depths held in window T - 1, and
        every FIFO then holds the T - 10 entries written so far. A read takes
        place only while each pair holds D_p + 1 of them, so a depth that a pair
        has not filled brings back the aligning state. Without a read every lane
        keeps the symbol read last.
        """
        pair_map, polarity = self.lanes
        last = ([0] * 4, [0] * 4)
        gaps = []
        for T in range(1, LAST_WINDOW + 1):
            record = self.records.get(T)
            check(record is not None, f"window {T} was never read at the PCS ports")
            skew = self.skew_in(T - 1)
            entries = max(0, T - 1 - FIRST_WRITE)
            reading = entries >= max(skew) + 2
            if reading:
                soft = []
                for lane, pair in enumerate(pair_map):
                    value = self.soft(pair, T - LAT_OUT - 1 - skew[pair])
                    soft.append(min(-value, SOFT_MAX) if polarity[lane] else value)
                last = (soft, [0] * 4)
            elif T > LAT_OUT + 1:
                gaps.append(T)
                check(all(last[0]), f"window {T}: a lane held soft value 0, so a held symbol "
                      "and a cleared lane look the same")
            check(record.rx_valid == int(reading),
                  f"window {T}: pcs_rx_valid_o {record.rx_valid} with SKEW {skew} held in "
                  f"window {T - 1} and {entries} entries in every FIFO, expected {int(reading)}")
            check((record.rx_soft, record.rx_dec, record.rx_erasure) == (*last, [0] * 4),
                  f"window {T}: lanes soft {record.rx_soft} dec {record.rx_dec} erasure "
                  f"{record.rx_erasure}, expected soft {last[0]} dec {last[1]} and no erasure")
        self.results["windows without a read after window 12"] = gaps
        return gaps


class DeepChange(OutputFillTest):
    """Pair 1 goes to depth 13 with 7 entries and the lanes wait until window 24.

    A later change in window 40 finds every FIFO filled and reads on.
    """

    changes = ((16, (0, 12, 0, 0)), (40, (0, 12, 7, 0)))

    def check_lanes(self):
        gaps = super().check_lanes()
        check(gaps == list(range(17, 24)), f"no read in windows {gaps}, expected 17 to 23")


class OneShort(OutputFillTest):
    """After a soft reset pair 3 goes to depth 7 with 7 entries, one short for one window.

    Pair 0 then goes to depth 9 with exactly 10 entries held, which realigns at once.
    """

    soft_reset = True
    changes = ((16, (0, 0, 0, 6)), (19, (8, 0, 0, 6)))

    def check_lanes(self):
        gaps = super().check_lanes()
        check(gaps == [17], f"no read in windows {gaps}, expected 17 alone")


class ChangeBack(OutputFillTest):
    """Pair 2 goes to depth 13 and back to 1 three windows later, under a pair map
    with polarity. The return finds every FIFO filled and reads at once."""

    lanes = ((2, 0, 3, 1), (1, 0, 0, 1))
    changes = ((16, (0, 0, 12, 0)), (19, (0, 0, 0, 0)))

    def check_lanes(self):
        gaps = super().check_lanes()
        check(gaps == [17, 18, 19], f"no read in windows {gaps}, expected 17 to 19")


@cocotb.test()
async def deep_change(dut):
    await run_uvm_test(DeepChange)


@cocotb.test()
async def one_short(dut):
    await run_uvm_test(OneShort)


@cocotb.test()
async def change_back(dut):
    await run_uvm_test(ChangeBack)
