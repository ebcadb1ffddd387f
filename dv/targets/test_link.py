"""Closed-loop start-up of the bit-exact model on a 1 m channel."""

import numpy as np

import closedloop as loop

# Shortened phases, every step and loop gain at its reset value
WRITES = (
    (loop.regs.DURATION_AGC, 2_048),
    (loop.regs.DURATION_ECHO, 20_000),
    (loop.regs.DURATION_FFE, 30_000),
    (loop.regs.DURATION_NEXT, 15_000),
    (loop.regs.DURATION_DFE, 30_000),
)
DATA_WINDOWS = 4_400
SCORED = 4_000
MAX_SYMBOL_ERRORS = 0.05
# A slicer that has lost the partner reads about 24 dB
MIN_SNR_DB = 30.0


def test_one_metre_start_up_follows_the_partner():
    cfg = loop.make_config(WRITES)
    model = loop.make_model("fixed", cfg)
    channel = loop.new_channel(1, seed=1)
    limit = sum(value for _, value in WRITES) + 2_000 + DATA_WINDOWS
    link = loop.run_link(model, "fixed", channel, limit, data_windows=DATA_WINDOWS)

    assert loop.DATA in link.entered, "no data mode"
    rates, offsets = loop.symbol_errors(link, channel, SCORED)
    assert (rates < MAX_SYMBOL_ERRORS).all(), (rates, offsets)
    snr = loop.slicer_snr(link, 64, SCORED)
    assert np.all(snr > MIN_SNR_DB), snr
