"""Cycle driver for lor_ec and lor_next behind lor_afe_if: transmit words, follower position and update ports."""

import random

from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, Timer

from canc_model import COEF_W, EST_W, GUARD, PHASES, SLOTS, TX_W, Canceller, TxLine, to_signed

NUM_PAIRS = 4
# The estimate of window n is held in window n + 4
EST_DELAY = 4
LINE_OFF_W = 3

_clock_started = False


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
    The transmit words and the follower position reach the cancellers through
    the lines of lor_afe_if, which also drives the time base.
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
        else:
            self.port_est = dut.nx_rxf_est_s4_o
            self.port_read = dut.nx_lms_coef_o
            self.port_write = dut.lms_nx_coef_i
            self.port_wen = dut.lms_nx_wen_i
        self.port_line = dut.afe_all_txline_s0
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
        # The same cancellers on a line that never moves, compared in every
        # window whose offset is back at 0
        self.nominal = [make() for _ in range(self.num_canc)]
        self.lms_lanes = self.models[0].lms_lanes
        assert len(self.port_read) == self.num_canc * self.lms_lanes * COEF_W
        self.line = TxLine(NUM_PAIRS)
        self.nominal_line = TxLine(NUM_PAIRS)
        self.target = 0
        self.cycle_count = None
        self.est_seen = []
        self.checked = 0
        self.nominal_checked = 0
        self.lines_checked = 0
        self.offset_trace = {}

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
        return self.line.word(pair, window, age)

    async def start(self):
        self.dut._log.info("%s unit, %s size", self.unit, "full" if self.full else "reduced")
        # The first reset is pulsed before the clock starts, so the registers
        # without reset still hold their random initial values at the first
        # edge. The pulse starts high because the simulator resets only on the
        # falling edge of rst_ni. Later tests keep the reset low over two
        # edges, so that checks begun in the test before end inside the reset.
        global _clock_started
        self.dut.rst_ni.value = 1
        await Timer(1, unit="ns")
        self.dut.rst_ni.value = 0
        self.dut.pcs_tx_i.value = 0
        self.dut.ted_afe_line_target_i.value = 0
        self.port_write.value = 0
        self.port_wen.value = 0
        if _clock_started:
            Clock(self.dut.clk_i, 2, unit="ns").start(start_high=False)
            for _ in range(2):
                await FallingEdge(self.dut.clk_i)
            self.dut.rst_ni.value = 1
        else:
            await Timer(3, unit="ns")
            self.dut.rst_ni.value = 1
            await Timer(1, unit="ns")
            Clock(self.dut.clk_i, 2, unit="ns").start(start_high=False)
            _clock_started = True

        # The time base runs from the reset release, so we take up its slot
        # in the first cycle after it
        await FallingEdge(self.dut.clk_i)
        time_base = int(self.dut.afe_all_tb_o.value)
        assert time_base >> 5 == 0, "the time base runs before the first cycle"
        self.cycle_count = ((time_base >> 2) & 3) + 1

    async def start_random(self):
        """Start, settle for five windows and load random coefficients and words."""
        await self.start()
        for _ in range(5 * SLOTS):
            await self.cycle()
        await self.load_all(lambda canc, model, tap: self.random_register(model, tap),
                            lambda: self.random_words())

    def check_line(self, window):
        """Every age of every line, the LMS regressor ages included."""
        value = int(self.port_line.value)
        for pair in range(NUM_PAIRS):
            for age in range(self.line_depth):
                shift = TX_W * (pair * self.line_depth + age)
                seen = to_signed(value >> shift, TX_W)
                expected = self.tx(pair, window, age)
                assert seen == expected, (
                    f"pair {pair} window {window} (offset {self.line.offset(window)}): line age "
                    f"{age} holds {seen}, expected {expected}")
        self.lines_checked += 1

    async def cycle(self, next_words=None, writes=None):
        """Run one cycle. next_words holds t(n + 1) for the four pairs and is
        used when this cycle starts window n, because the line captures the
        word at the edge that ends window n; writes maps (canceller, lms lane)
        to a register word. The follower position self.target is held for the
        window that this cycle starts."""
        writes = writes or {}
        await FallingEdge(self.dut.clk_i)
        slot, window, phase = self.slot, self.window, self.phase
        run = 1 if window >= 0 else 0
        time_base = (run << 5) | ((slot == 2) << 4) | (slot << 2) | (phase % PHASES)
        assert int(self.dut.afe_all_tb_o.value) == time_base, (
            f"window {window} slot {slot}: time base {int(self.dut.afe_all_tb_o.value):#x}, "
            f"expected {time_base:#x}")
        if slot == 0:
            words = [to_signed(word, TX_W) for word in (next_words or [0] * NUM_PAIRS)]
            self.line.set_words(window + 1, words)
            self.nominal_line.set_words(window + 1, words)
            self.dut.pcs_tx_i.value = pack(words, TX_W)
            self.line.set_target(window, self.target)
            self.dut.ted_afe_line_target_i.value = self.target & ((1 << LINE_OFF_W) - 1)
        wen = [0] * (self.num_canc * self.lms_lanes)
        data = [0] * (self.num_canc * self.lms_lanes)
        for (canc, lane), word in writes.items():
            wen[canc * self.lms_lanes + lane] = 1
            data[canc * self.lms_lanes + lane] = word
        self.port_wen.value = pack(wen, 1)
        self.port_write.value = pack(data, COEF_W)
        await ReadOnly()

        # Line offset and contents of this window
        if window >= 0:
            offset = to_signed(int(self.dut.afe_all_line_offset_o.value), LINE_OFF_W)
            assert offset == self.line.offset(window), (
                f"window {window}: line offset {offset}, expected {self.line.offset(window)}")
            self.offset_trace[window] = offset
            if slot == 1:
                self.check_line(window)

        # Estimates of window n - 4
        est = [to_signed(v, EST_W) for v in unpack(int(self.port_est.value), self.num_canc, EST_W)]
        for canc, model in enumerate(self.models):
            expected = model.estimate(window - EST_DELAY)
            assert est[canc] == expected, (
                f"canceller {canc} window {window} slot {slot}: estimate {est[canc]}, "
                f"expected {expected} (exact sum {model.exact(window - EST_DELAY)})")
        if self.line.offset(window - EST_DELAY) == 0:
            for canc, model in enumerate(self.nominal):
                expected = model.estimate(window - EST_DELAY)
                assert est[canc] == expected, (
                    f"canceller {canc} window {window}: estimate {est[canc]} with the line back "
                    f"at its nominal place, {expected} on a line that never moved")
            if slot == 0:
                self.nominal_checked += 1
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
        for models, line in ((self.models, self.line), (self.nominal, self.nominal_line)):
            for canc, model in enumerate(models):
                pair = self.aggressor[canc]
                model.read_slot(window, slot,
                                lambda age, p=pair, n=window, line=line: line.word(p, n, age))
                model.partial.pop(window - EST_DELAY - 2, None)
            for (canc, lane), word in writes.items():
                models[canc].write(lane, phase, slot, word)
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
