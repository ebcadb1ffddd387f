"""Cycle driver for lor_ec and lor_next: time base, transmit line and update ports."""

import random

from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, Timer

from canc_model import COEF_W, EST_W, GUARD, PHASES, SLOTS, TX_W, Canceller, to_signed

NUM_PAIRS = 4
# The estimate of window n is held in window n + 4
EST_DELAY = 4
# Windows from the realignment to its shift window S
SHIFT_DELAY = 4


def pack(words, width):
    value = 0
    for i, word in enumerate(words):
        value |= (word & ((1 << width) - 1)) << (width * i)
    return value


def unpack(value, count, width):
    return [(value >> (width * i)) & ((1 << width) - 1) for i in range(count)]


class CancBench:
    """Drives one canceller unit cycle by cycle and checks it against the model.

    Inputs of cycle k are driven at the falling edge inside that cycle, so the
    rising edge that ends it samples them, and outputs are read after that.
    """

    def __init__(self, dut, unit, seed):
        self.dut = dut
        self.unit = unit
        self.rng = random.Random(seed)
        if unit == "ec":
            self.port_est = dut.ec_rxf_est_s4_o
            self.port_read = dut.ec_lms_coef_o
            self.port_write = dut.lms_ec_coef_i
            self.port_wen = dut.lms_ec_wen_i
            self.port_line = dut.afe_ec_txline_s0_i
            self.port_realign = dut.ted_ec_realign_i
        else:
            self.port_est = dut.nx_rxf_est_s4_o
            self.port_read = dut.nx_lms_coef_o
            self.port_write = dut.lms_nx_coef_i
            self.port_wen = dut.lms_nx_wen_i
            self.port_line = dut.afe_nx_txline_s0_i
            self.port_realign = dut.ted_nx_realign_i
        self.line_depth = len(self.port_line) // (NUM_PAIRS * TX_W)
        # The regressor age moves with the FFE main tap, so only the full
        # line is longer than 224 ages
        full = self.line_depth > 224
        if unit == "ec":
            self.num_canc = NUM_PAIRS
            taps = 224 if full else 32
            # Tail taps weigh 2^2 head LSBs (k = 2)
            make = lambda: Canceller(taps, 32 if full else 8, 18, 12, 2, 0,
                                     (taps // 3 + PHASES) // PHASES)
            self.aggressor = list(range(NUM_PAIRS))
        else:
            self.num_canc = NUM_PAIRS * (NUM_PAIRS - 1)
            taps = 48 if full else 12
            make = lambda: Canceller(taps, taps, 14, 14, 0, 2, taps // 12)
            self.aggressor = []
            for victim in range(NUM_PAIRS):
                others = [p for p in range(NUM_PAIRS) if p != victim]
                self.aggressor += others
        self.full = full
        self.models = [make() for _ in range(self.num_canc)]
        self.lms_lanes = self.models[0].lms_lanes
        assert len(self.port_read) == self.num_canc * self.lms_lanes * COEF_W
        self.history = [[] for _ in range(NUM_PAIRS)]
        self.cycle_count = 0
        self.est_seen = []
        self.checked = 0
        # Realignment held in window C, shifting at the end of window C + 3
        self.realign = None
        self.shift_windows = []

    # Time base of the current cycle
    @property
    def slot(self):
        return self.cycle_count % SLOTS

    @property
    def window(self):
        return self.cycle_count // SLOTS - 1

    @property
    def phase(self):
        return self.window % PHASES

    def tx(self, pair, window, age):
        index = window - age
        return self.history[pair][index] if 0 <= index < len(self.history[pair]) else 0

    async def start(self):
        self.dut._log.info("%s unit, %s size", self.unit, "full" if self.full else "reduced")
        # Reset is pulsed before the clock starts, so the registers without
        # reset still hold their random initial values at the first edge. The
        # pulse starts high because the simulator resets only on the falling
        # edge of rst_ni.
        self.dut.rst_ni.value = 1
        await Timer(1, unit="ns")
        self.dut.rst_ni.value = 0
        self.dut.tb_i.value = 0
        self.port_line.value = 0
        self.port_write.value = 0
        self.port_wen.value = 0
        self.port_realign.value = 0
        await Timer(3, unit="ns")
        self.dut.rst_ni.value = 1
        await Timer(1, unit="ns")
        Clock(self.dut.clk_i, 2, unit="ns").start(start_high=False)

    async def start_random(self):
        """Start, settle for five windows and load random coefficients and words."""
        await self.start()
        for _ in range(5 * SLOTS):
            await self.cycle()
        await self.load_all(lambda canc, model, tap: self.random_register(model, tap),
                            lambda: self.random_words())

    def announce(self, forward, restore):
        """Hold a realignment in the next window that starts; returns that window C."""
        assert self.realign is None, "a realignment is already pending"
        window = self.window if self.slot == 0 else self.window + 1
        self.realign = (window, forward, restore)
        self.shift_windows.append(window + SHIFT_DELAY - 1)
        return window

    def write_blocked(self, window=None):
        """Windows S - 1 and S carry no write-back."""
        window = self.window if window is None else window
        return any(window in (last, last + 1) for last in self.shift_windows)

    def drive_line(self):
        words = []
        for pair in range(NUM_PAIRS):
            words += [self.tx(pair, self.window, age) for age in range(self.line_depth)]
        self.port_line.value = pack(words, TX_W)

    async def cycle(self, next_words=None, writes=None):
        """Run one cycle. next_words holds t(n) for the four pairs and is used
        when this cycle starts window n; writes maps (canceller, lms lane) to a
        register word."""
        writes = writes or {}
        await FallingEdge(self.dut.clk_i)
        slot, window, phase = self.slot, self.window, self.phase
        if slot == 0 and window >= 0:
            words = next_words or [0] * NUM_PAIRS
            for pair in range(NUM_PAIRS):
                self.history[pair].append(to_signed(words[pair], TX_W))
            self.drive_line()
        run = 1 if window >= 0 else 0
        self.dut.tb_i.value = (run << 5) | ((slot == 2) << 4) | (slot << 2) | (phase % PHASES)
        wen = [0] * (self.num_canc * self.lms_lanes)
        data = [0] * (self.num_canc * self.lms_lanes)
        for (canc, lane), word in writes.items():
            wen[canc * self.lms_lanes + lane] = 1
            data[canc * self.lms_lanes + lane] = word
        self.port_wen.value = pack(wen, 1)
        self.port_write.value = pack(data, COEF_W)
        realign = 0
        if self.realign is not None and self.realign[0] == window:
            realign = 4 | (self.realign[1] << 1) | self.realign[2]
        self.port_realign.value = realign
        assert not (writes and self.write_blocked(window)), "stimulus writes next to a shift"
        await ReadOnly()

        # Estimates of window n - 4
        est = [to_signed(v, EST_W) for v in unpack(int(self.port_est.value), self.num_canc, EST_W)]
        for canc, model in enumerate(self.models):
            expected = model.estimate(window - EST_DELAY)
            assert est[canc] == expected, (
                f"canceller {canc} window {window} slot {slot}: estimate {est[canc]}, "
                f"expected {expected} (exact sum {model.exact(window - EST_DELAY)})")
        if slot == 0:
            self.est_seen.append((window - EST_DELAY, est))
            self.checked += 1

        # Update port reads
        shown = unpack(int(self.port_read.value), self.num_canc * self.lms_lanes, COEF_W)
        for canc, model in enumerate(self.models):
            for lane in range(self.lms_lanes):
                expected = model.presented(lane, phase, slot)
                seen = shown[canc * self.lms_lanes + lane]
                assert seen == expected, (
                    f"canceller {canc} lms lane {lane} window {window} phase {phase} slot {slot}: "
                    f"read {to_signed(seen, COEF_W)}, expected {to_signed(expected, COEF_W)}")

        # Lanes read this slot, then the writes land at the end of the cycle
        for canc, model in enumerate(self.models):
            pair = self.aggressor[canc]
            model.read_slot(window, slot, lambda age, p=pair, n=window: self.tx(p, n, age))
            model.partial.pop(window - EST_DELAY - 2, None)
        for (canc, lane), word in writes.items():
            self.models[canc].write(lane, phase, slot, word)
        if self.realign is not None and window == self.realign[0] + SHIFT_DELAY - 1 and slot == 2:
            for model in self.models:
                model.shift(self.realign[1], self.realign[2])
            self.realign = None
        self.cycle_count += 1
        return shown

    # Stimulus helpers
    def random_words(self, full_scale=0.0):
        words = []
        for _ in range(NUM_PAIRS):
            if self.rng.random() < full_scale:
                words.append(self.rng.choice([-512, 511]))
            else:
                words.append(self.rng.randrange(-512, 512))
        return words

    def random_register(self, model, tap, log_uniform=True):
        """Random full register for a tap, sign-extended to CoefW."""
        width = model.reg_w(tap)
        if log_uniform:
            bits = self.rng.randrange(GUARD, width)
            value = self.rng.randrange(-(1 << bits), 1 << bits)
        else:
            value = self.rng.randrange(-(1 << (width - 1)), 1 << (width - 1))
        return value & ((1 << COEF_W) - 1)

    async def load_all(self, value_of, words_of=None):
        """Write every tap once through the update port, which takes one round."""
        while self.phase != 1 or self.slot != 0:
            await self.cycle(next_words=words_of() if words_of else None)
        for _ in range(SLOTS * PHASES):
            writes = {}
            for canc, model in enumerate(self.models):
                for lane in range(self.lms_lanes):
                    tap = model.written_tap(lane, self.phase, self.slot)
                    if tap is not None:
                        writes[(canc, lane)] = value_of(canc, model, tap) & ((1 << COEF_W) - 1)
            await self.cycle(next_words=words_of() if words_of else None, writes=writes)
