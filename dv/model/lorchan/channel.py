"""Closed-loop channel: our transmitter, the cable plant, the AFE and the partner."""

import math

import numpy as np

from . import cable
from . import plant as plant_model
from .partner import BLOCK, NUM_PAIRS, Partner

ADC_MIN = -1024
ADC_MAX = 1023
PHASE_STEPS = 1024
PGA_CENTRE = 32
PGA_DB_PER_STEP = 0.5

# ADC LSB per unit of launch amplitude at PGA code 32
ADC_SCALE = 1000.0

# Launch amplitude is 1.0 at the edge of the soft range, 1024 soft units. Our
# TX LSB is two soft units, so PAM-2 at +/-8 levels is +/-256 and the
# precoded range fills the 10-bit word.
SOFT_FULL_SCALE = 1024.0
TX_FULL_SCALE = 512.0
TX_TRAIN = 256

TX_SILENCE = 0
TX_TRAINING = 1
TX_DATA = 2

DEFAULT_NOISE_DB = -66.0


def pga_gain(code):
    return 10 ** (PGA_DB_PER_STEP * (np.asarray(code, dtype=float) - PGA_CENTRE) / 20)


def quantize(analog):
    return np.clip(np.floor(analog + 0.5), ADC_MIN, ADC_MAX).astype(np.int64)


class Channel:
    """Four-pair cable, AFE and link partner, stepped one ADC word at a time."""

    def __init__(self, length_m=100, seed=1, reduced=False, ppm=0.0, impulses=False,
                 noise_db=DEFAULT_NOISE_DB, skew_percent=1.5, pair_delay=None, reflections=(),
                 master=False):
        if master and ppm != 0.0:
            raise ValueError("in the master role the partner is loop-timed, ppm must be 0")
        self.length_m = length_m
        self.master = master
        self.seed = seed
        self.reduced = reduced
        self.ppm = ppm
        self.impulses = impulses
        self.noise_db = noise_db
        self.plant = plant_model.build(length_m, seed, reduced, skew_percent, pair_delay,
                                       reflections)

        rng = np.random.default_rng([seed, 0xAFE])
        self.adc_offset = rng.uniform(-3.0, 3.0, NUM_PAIRS)
        self.start_phase = rng.uniform(0.0, 1.0)
        self._rate = 1.0 + ppm * 1e-6
        self._noise_rms = 0.0 if noise_db is None else 10 ** (noise_db / 20)

        taps = self.plant.near.shape[2]
        self._near_reversed = self.plant.near[:, :, ::-1].copy()
        self._pad = taps
        self._near_flat = self._near_reversed.reshape(NUM_PAIRS, -1)
        self._drifts = []
        self._tx = np.zeros((NUM_PAIRS, BLOCK + taps))
        self.tx_mode = np.zeros(BLOCK, dtype=np.int64)
        self.tx_count = 0
        self._tx_blocks = {}
        self._noise_blocks = {}

        # Unwrapped sampling phase of every word, in UI
        self.theta = np.zeros(BLOCK)
        self._last_code = 0
        self._last_theta = 0.0
        self.next_word = 0

        self._gain_codes = None
        self._gain = None
        self._master_near = {}
        self._far_steps = []
        self._pairs = np.arange(NUM_PAIRS)
        self._far_span = np.arange(plant_model.FAR_TAPS)
        self.partner = Partner(self, seed)

    # Storage
    def _grow(self, size):
        capacity = self.theta.size
        if size <= capacity:
            return
        while capacity < size:
            capacity *= 2
        tx = np.zeros((NUM_PAIRS, capacity + self._pad))
        tx[:, :self._tx.shape[1]] = self._tx
        self._tx = tx
        for name in ("tx_mode", "theta"):
            old = getattr(self, name)
            new = np.zeros(capacity, dtype=old.dtype)
            new[:old.size] = old
            setattr(self, name, new)

    def _tx_block(self, index):
        if index not in self._tx_blocks:
            rng = np.random.default_rng([self.seed, 3, index])
            train = np.where(rng.integers(0, 2, (NUM_PAIRS, BLOCK)) == 1, TX_TRAIN, -TX_TRAIN)
            # Precoded output is uniform over the DAC range, so we draw it so
            data = rng.integers(-512, 512, (NUM_PAIRS, BLOCK))
            self._tx_blocks = {index: (train, data)}
        return self._tx_blocks[index]

    def _noise_block(self, index):
        if index not in self._noise_blocks:
            rng = np.random.default_rng([self.seed, 4, index])
            noise = rng.normal(0.0, self._noise_rms, (NUM_PAIRS, BLOCK))
            if self.impulses:
                noise += self._bursts(np.random.default_rng([self.seed, 6, index]))
            self._noise_blocks = {index: noise}
        return self._noise_blocks[index]

    @staticmethod
    def _bursts(rng):
        """Impulse bursts, on average one per 30,000 words, coupled into every pair."""
        bursts = np.zeros((NUM_PAIRS, BLOCK))
        for _ in range(rng.poisson(BLOCK / 30_000)):
            start = int(rng.integers(0, BLOCK))
            length = int(rng.integers(8, 64))
            amplitude = rng.uniform(0.05, 0.4)
            frequency = rng.uniform(5e6, 40e6) / 200e6
            decay = length / 3
            time = np.arange(min(length, BLOCK - start))
            shape = amplitude * np.exp(-time / decay) * np.sin(
                2 * np.pi * frequency * time + rng.uniform(0, 2 * np.pi))
            weights = rng.choice([-1, 1], NUM_PAIRS) * rng.uniform(0.5, 1.0, NUM_PAIRS)
            bursts[:, start:start + time.size] += weights[:, None] * shape[None, :]
        return bursts

    def _noise(self, start, count):
        out = np.zeros((NUM_PAIRS, count))
        position = start
        while position < start + count:
            index, offset = divmod(position, BLOCK)
            take = min(start + count - position, BLOCK - offset)
            out[:, position - start:position - start + take] = self._noise_block(index)[:, offset:offset + take]
            position += take
        return out

    # Our transmitter
    def our_tx_block(self, start, count, tx_mode):
        if start != self.tx_count:
            raise ValueError(f"transmit words must be drawn in order, expected word {self.tx_count}")
        self._grow(start + count)
        position = start
        while position < start + count:
            index, offset = divmod(position, BLOCK)
            take = min(start + count - position, BLOCK - offset)
            train, data = self._tx_block(index)
            if tx_mode == TX_TRAINING:
                words = train[:, offset:offset + take]
            elif tx_mode == TX_DATA:
                words = data[:, offset:offset + take]
            else:
                words = 0
            self._tx[:, self._pad + position:self._pad + position + take] = words
            position += take
        self.tx_mode[start:start + count] = tx_mode
        self.tx_count = start + count
        if tx_mode != TX_SILENCE:
            self.partner.start_training(self._partner_symbol(start, self._last_theta))
        return self._tx[:, self._pad + start:self._pad + start + count].astype(np.int64)

    def our_tx(self, T, tx_mode):
        return [int(word) for word in self.our_tx_block(T, 1, tx_mode)[:, 0]]

    # Far-end timing
    def far_step(self, word, fraction):
        """From ADC word `word` on the partner's symbols arrive `fraction` UI later
        (earlier when negative), as after a jump of its transmit phase."""
        self.far_ramp(word, word, fraction)

    def far_ramp(self, first, last, fraction):
        """The partner's symbols arrive later by `fraction` UI spread evenly over
        ADC words `first` to `last`, and stay that much later afterwards."""
        if first < self.next_word:
            raise ValueError(f"phase step at word {first} lies before word {self.next_word}")
        if last < first:
            raise ValueError(f"ramp from word {first} ends before it, at word {last}")
        self._far_steps.append((first, last, float(fraction)))

    def _step_at(self, word):
        words = np.asarray(word)
        total = np.zeros(words.shape)
        for first, last, fraction in self._far_steps:
            # Word `first` already carries its share, so a step is a ramp of one word
            share = np.clip((words - first + 1) / (last - first + 1), 0.0, 1.0)
            total = total + fraction * share
        return total

    def _partner_position(self, word, theta, pair):
        position = (word + theta + self.start_phase) * self._rate - self.plant.far_delay[pair]
        if self._far_steps:
            position = position - self._step_at(word)
        return position

    def _partner_symbol(self, word, theta):
        position = (word + theta + self.start_phase) * self._rate
        if self._far_steps:
            position -= float(self._step_at(word))
        return int(np.floor(position))

    def _far_rows(self, position, pair):
        whole = np.floor(position)
        scaled = (position - whole) * plant_model.FAR_PHASES
        row = np.minimum(np.floor(scaled).astype(np.int64), plant_model.FAR_PHASES - 1)
        weight = scaled - row
        table = self.plant.far_table[pair]
        rows = table[row] * (1 - weight)[..., None] + table[row + 1] * weight[..., None]
        return whole.astype(np.int64), rows

    def predicted_theta(self, word):
        """Phase extrapolated from the recent trend for a word not yet sampled."""
        last = self.next_word - 1
        if last < 1 or self.master:
            return self._last_theta
        span = min(last, 1024)
        slope = (self.theta[last] - self.theta[last - span]) / span
        return self._last_theta + slope * (word - last)

    def cursor_symbol(self, word, pair):
        """Partner symbol whose largest pulse sample lands in ADC word `word`."""
        theta = self.theta[word] if word < self.next_word else self.predicted_theta(word)
        whole, rows = self._far_rows(np.array([self._partner_position(word, theta, pair)]), pair)
        peak = int(np.argmax(np.abs(rows[0])))
        return int(whole[0]) + cable.LEAD_SYMBOLS - peak

    def _far(self, words, theta):
        taps = plant_model.FAR_TAPS
        out = np.zeros((NUM_PAIRS, words.size))
        for pair in range(NUM_PAIRS):
            whole, rows = self._far_rows(self._partner_position(words, theta, pair), pair)
            newest = whole + cable.LEAD_SYMBOLS
            self.partner.launch(int(newest.max()))
            index = newest[:, None] - np.arange(taps)[None, :]
            symbols = np.where(index >= 0, self.partner.sent[pair, np.maximum(index, 0)], 0.0)
            out[pair] = np.einsum("wm,wm->w", symbols, rows)
        return out

    def _near(self, start, count, code=0):
        taps = self._near_reversed.shape[2]
        first = self._pad + start - taps + 1
        history = self._tx[:, first:self._pad + start + count]
        windows = np.lib.stride_tricks.sliding_window_view(history, taps, axis=1)
        reversed_near = self._master_table(code) if self.master else self._near_reversed
        near = np.einsum("vak,awk->vw", reversed_near, windows, optimize=True)
        words = np.arange(start, start + count)
        for first, stop, delta, change in self._drifts:
            ramp = np.clip((words - first) / (stop - first), 0.0, 1.0)
            if self.master:
                echo = np.einsum("pk,pwk->pw", reversed_near[self._pairs, self._pairs], windows)
                near += ramp * change * echo
                continue
            reversed_delta = delta.reshape(self._near_reversed.shape)
            near += ramp * np.einsum("vak,awk->vw", reversed_delta, windows, optimize=True)
        return near

    # Master role: the near end is sampled at the phase code
    def _master_table(self, code):
        """Echo and NEXT at phase code `code`, [victim, aggressor, tap] with taps reversed."""
        table = self._master_near.get(code)
        if table is None:
            if len(self._master_near) >= 64:
                self._master_near.clear()
            near = plant_model.near_at(self.plant, code / PHASE_STEPS)
            table = near[:, :, ::-1].copy()
            self._master_near[code] = table
        return table

    # Low-power quiet
    def quiet(self, start, stop, echo_gain=1.0):
        """Silences the far end over ADC words start .. stop - 1 and lets our echo
        drift to echo_gain times its response over the same words.

        The echo keeps the drifted response afterwards, as after a change of
        temperature. The partner is silent for the symbols whose main cursor
        lands in those words, and its precoder carries the zeros in its history.
        """
        if start < self.next_word or stop <= start:
            raise ValueError(f"quiet span {start} to {stop} must lie after word {self.next_word - 1}")
        spans = [(self.cursor_symbol(start, pair), self.cursor_symbol(stop - 1, pair) + 1)
                 for pair in range(NUM_PAIRS)]
        self.partner.silence(spans)
        if echo_gain != 1.0:
            delta = np.zeros_like(self.plant.near)
            for pair in range(NUM_PAIRS):
                delta[pair, pair] = (echo_gain - 1.0) * self.plant.near[pair, pair]
            self._drifts.append((start, stop, delta[:, :, ::-1].reshape(NUM_PAIRS, -1).copy(),
                                 echo_gain - 1.0))
        return spans

    def echo(self, word):
        """Echo response [pair, tap] that ADC word `word` sees, per unit of launch amplitude."""
        if self.master:
            code = int(round(self.theta[word] * PHASE_STEPS)) if word < self.next_word else self._last_code
            table = self._master_table(code)[:, :, ::-1]
            base = np.array([table[pair, pair] for pair in range(NUM_PAIRS)])
            near = base.copy()
            for first, stop, delta, change in self._drifts:
                ramp = min(max((word - first) / (stop - first), 0.0), 1.0)
                near += ramp * change * base
            return near
        near = np.array([self.plant.near[pair, pair] for pair in range(NUM_PAIRS)])
        for first, stop, delta, change in self._drifts:
            ramp = min(max((word - first) / (stop - first), 0.0), 1.0)
            reversed_delta = delta.reshape(self._near_reversed.shape)[:, :, ::-1]
            near += ramp * np.array([reversed_delta[pair, pair] for pair in range(NUM_PAIRS)])
        return near

    def _advance_phase(self, phase_code):
        if self.master:
            # The code is not unwrapped, it places each word against its own strobe
            self._last_code = int(phase_code)
            self._last_theta = int(phase_code) / PHASE_STEPS
            return self._last_theta
        change = int(phase_code) - self._last_code
        step = (change + PHASE_STEPS // 2) % PHASE_STEPS - PHASE_STEPS // 2
        # Half a symbol has no short way round, and the AFE then moves toward the
        # new code, so the held loop's search never slips a whole symbol
        if abs(change) == PHASE_STEPS // 2:
            step = change
        self._last_code = int(phase_code)
        self._last_theta += step / PHASE_STEPS
        return self._last_theta

    def analog(self, start, count, phase_code):
        """Receive signal ahead of the PGA, in launch units, with fixed codes."""
        if start != self.next_word:
            raise ValueError(f"ADC words must be drawn in order, expected word {self.next_word}")
        if start + count > self.tx_count + (0 if self.master else 1):
            raise ValueError("our transmit words up to this ADC word were never drawn")
        self._grow(start + count)
        theta = self._advance_phase(phase_code)
        self.theta[start:start + count] = theta
        signal = np.zeros((NUM_PAIRS, count))
        for first in range(start, start + count, 8192):
            chunk = min(8192, start + count - first)
            words = np.arange(first, first + chunk)
            part = self._near(first, chunk, self._last_code) / TX_FULL_SCALE
            part += self._far(words, theta) / SOFT_FULL_SCALE
            signal[:, first - start:first - start + chunk] = part
        signal += self._noise(start, count)
        self.next_word = start + count
        return signal

    def adc_block(self, start, count, pga_codes, phase_code):
        """ADC words start .. start + count - 1 with the codes held constant."""
        analog = self.analog(start, count, phase_code)
        gain = pga_gain(pga_codes)[:, None] * ADC_SCALE
        return quantize(analog * gain + self.adc_offset[:, None])

    def adc(self, T, pga_codes, phase_code):
        """The four ADC words of word T, given the codes the design held in window T - 4."""
        if T != self.next_word:
            raise ValueError(f"ADC words must be drawn in order, expected word {self.next_word}")
        if T > self.tx_count or (self.master and T == self.tx_count):
            raise ValueError("our transmit words up to this ADC word were never drawn")
        self._grow(T + 1)
        theta = self._advance_phase(phase_code)
        self.theta[T] = theta

        # Single-word copy of analog(), kept apart for speed
        taps = self._near_reversed.shape[2]
        history = self._tx[:, self._pad + T - taps + 1:self._pad + T + 1]
        if self.master:
            table = self._master_table(self._last_code)
            signal = table.reshape(NUM_PAIRS, -1) @ history.ravel()
            for first, stop, delta, change in self._drifts:
                if T > first:
                    echo = np.einsum("pk,pk->p", table[self._pairs, self._pairs], history)
                    signal += min((T - first) / (stop - first), 1.0) * change * echo
        else:
            signal = self._near_flat @ history.ravel()
            for first, stop, delta, change in self._drifts:
                if T > first:
                    signal += min((T - first) / (stop - first), 1.0) * (delta @ history.ravel())
        signal /= TX_FULL_SCALE

        position = (T + theta + self.start_phase) * self._rate - self.plant.far_delay
        if self._far_steps:
            position = position - self._step_at(T)
        whole = np.floor(position)
        scaled = (position - whole) * plant_model.FAR_PHASES
        row = np.minimum(scaled.astype(np.int64), plant_model.FAR_PHASES - 1)
        weight = (scaled - row)[:, None]
        table = self.plant.far_table
        rows = table[self._pairs, row] * (1 - weight) + table[self._pairs, row + 1] * weight
        newest = whole.astype(np.int64) + cable.LEAD_SYMBOLS
        self.partner.launch(int(newest.max()))
        index = newest[:, None] - self._far_span
        if index.min() >= 0:
            symbols = self.partner.sent[self._pairs[:, None], index]
        else:
            symbols = np.where(index >= 0, self.partner.sent[self._pairs[:, None], np.maximum(index, 0)], 0.0)
        signal += np.einsum("pm,pm->p", symbols, rows) / SOFT_FULL_SCALE

        block, offset = divmod(T, BLOCK)
        signal += self._noise_block(block)[:, offset]
        self.next_word = T + 1

        codes = tuple(int(code) for code in pga_codes)
        if codes != self._gain_codes:
            self._gain_codes = codes
            self._gain = [float(gain) * ADC_SCALE for gain in pga_gain(codes)]
        words = []
        for pair in range(NUM_PAIRS):
            value = math.floor(float(signal[pair]) * self._gain[pair] + self.adc_offset[pair] + 0.5)
            words.append(min(max(value, ADC_MIN), ADC_MAX))
        return words

    def deskew(self):
        """SKEW depths that line the four pairs up on the same partner symbol."""
        word = max(self.next_word - 1, 0)
        first = [self.cursor_symbol(word, pair) for pair in range(NUM_PAIRS)]
        return [symbol - min(first) for symbol in first]
