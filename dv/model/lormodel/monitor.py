"""SNR readout and the cable diagnostics search of the monitor."""

import math

from .slots import PHASES, SLOTS, TAPS_PER_LANE

SNR_RESET = 0xFFFF
SNR_REFERENCE = round(2560 * math.log10(64 ** 2 * 85))
SNR_MANTISSA = 6
LOG_EXPONENT = tuple(round(2560 * math.log10(2 ** m)) for m in range(32))
LOG_FRACTION = tuple(round(2560 * math.log10(1 + i / 64)) for i in range(64))

DIAG_DIST_MASK = (1 << 24) - 1
GUARD = 8


def snr(mse):
    """SNR_p in 1/256 dB from the MSE status word, through the log tables."""
    if mse == 0:
        return SNR_RESET
    m = mse.bit_length() - 1
    i = ((mse << SNR_MANTISSA) >> m) - 64
    return max(SNR_REFERENCE - LOG_EXPONENT[m] - LOG_FRACTION[i], 0)


class Search:
    """One diagnostics search, from its start window to its results."""

    def __init__(self, sizes, start_window, pair, first_tap, tap_length, tail_shift,
                 line_offset=0):
        self.sizes = sizes
        self.line_offset = line_offset
        self.tail_shift = tail_shift
        self.pair = pair
        self.first_tap = first_tap
        self.tap_length = tap_length
        self.start_window = start_window
        self.scan_window = (start_window // PHASES + 1) * PHASES
        echo_lanes = -(-sizes.ec_taps // SLOTS)
        self.rounds = -(-echo_lanes // PHASES)
        self.last_window = self.scan_window + PHASES * self.rounds
        self.best_tap = first_tap
        self.best_amplitude = 0

    def busy(self, window):
        return self.start_window < window <= self.last_window

    def visit(self, window, ec_head, ec_tail):
        """Compares the taps read in `window` with registers held in that window."""
        offset = window - self.scan_window
        if not 0 <= offset < PHASES * self.rounds:
            return
        lane, phase = divmod(offset, PHASES)
        head = self.sizes.ec_head
        for slot in range(SLOTS):
            tap = TAPS_PER_LANE * lane + SLOTS * phase + slot
            if not self.first_tap <= tap < self.sizes.ec_taps:
                continue
            if tap < head:
                amplitude = int(ec_head[self.pair, tap]) >> GUARD
            else:
                amplitude = (int(ec_tail[self.pair, tap - head]) >> GUARD) << self.tail_shift
            if abs(amplitude) > abs(self.best_amplitude):
                self.best_tap = tap
                self.best_amplitude = amplitude

    def results(self):
        """DIAG_TAP, signed DIAG_AMPLITUDE and DIAG_DISTANCE."""
        # Tap j meets the word 2 + o_line + j old, so the distance counts from nominal tap 0
        distance = (max(self.best_tap + self.line_offset, 0) * self.tap_length) & DIAG_DIST_MASK
        return self.best_tap, self.best_amplitude, distance
