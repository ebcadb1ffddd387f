"""Analog responses of the cable plant and the AFE filters."""

import numpy as np
from scipy import signal

SYMBOL_RATE = 200e6
SYMBOL_TIME = 1.0 / SYMBOL_RATE

# Velocity of propagation 0.66 c, so 100 m is 101 symbols one way
DELAY_PER_METRE = 1.0 / (0.66 * 299_792_458.0) / SYMBOL_TIME

# Category 5e horizontal cable insertion loss per 100 m, f in MHz
# (ANSI/TIA/EIA-568-B.2, clause 6.4.7): 1.967 sqrt(f) + 0.023 f + 0.050 / sqrt(f) dB
CAT5E_SKIN = 1.967
CAT5E_DIELECTRIC = 0.023
CAT5E_LOW = 0.050

TX_FILTER_HZ = 140e6
RX_FILTER_HZ = 120e6
NEXT_REFERENCE_HZ = 100e6

# Fine time grid used to build every response
OVERSAMPLE = 256
BUILD_SYMBOLS = 384
# Symbols of lead-in ahead of the launch, room for the slightly acausal
# dielectric term before the pulse
LEAD_SYMBOLS = 8

DB_TO_NEPER = np.log(10.0) / 20.0


def frequency_grid(symbols=BUILD_SYMBOLS):
    count = OVERSAMPLE * symbols
    return np.fft.rfftfreq(count, d=SYMBOL_TIME / OVERSAMPLE)


def butterworth(freq, corner_hz, order):
    num, den = signal.butter(order, 2 * np.pi * corner_hz, analog=True)
    _, response = signal.freqs(num, den, worN=2 * np.pi * freq)
    return response


def front(freq):
    """Transmit and receive filters of the AFE."""
    return butterworth(freq, TX_FILTER_HZ, 2) * butterworth(freq, RX_FILTER_HZ, 2)


def delay(freq, symbols):
    return np.exp(-2j * np.pi * freq * symbols * SYMBOL_TIME)


def cable(freq, metres, with_delay=True):
    """Cable transfer over `metres`, the skin term carrying its minimum phase."""
    mhz = freq / 1e6
    scale = metres / 100.0
    skin = CAT5E_SKIN * np.sqrt(mhz) * scale * DB_TO_NEPER
    dielectric = CAT5E_DIELECTRIC * mhz * scale * DB_TO_NEPER
    low = CAT5E_LOW / np.sqrt(np.maximum(mhz, 1.0)) * scale * DB_TO_NEPER
    response = np.exp(-(skin + dielectric + low) - 1j * skin)
    if with_delay:
        response = response * delay(freq, metres * DELAY_PER_METRE)
    return response


def pulse(freq, transfer):
    """Fine-grid response to one symbol of amplitude 1 held for one symbol, on
    the grid of `freq`."""
    count = 2 * (freq.size - 1)
    hold = np.zeros(count)
    hold[:OVERSAMPLE] = 1.0
    spectrum = np.fft.rfft(hold) * transfer * delay(freq, LEAD_SYMBOLS)
    return np.fft.irfft(spectrum, count)


def sample(fine, start, count):
    """Symbol-spaced samples of a fine response, `start` in symbols after launch."""
    times = (LEAD_SYMBOLS + start + np.arange(count)) * OVERSAMPLE
    grid = np.arange(fine.size)
    return np.interp(times, grid, fine)


def phase_table(fine, count, phases):
    """Table[f, m] of the response at m - LEAD_SYMBOLS + f / phases symbols."""
    offsets = np.arange(phases + 1) / phases
    times = (np.arange(count)[None, :] + offsets[:, None]) * OVERSAMPLE
    grid = np.arange(fine.size)
    return np.interp(times.ravel(), grid, fine).reshape(phases + 1, count)
