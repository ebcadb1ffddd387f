"""Closed-loop start-up of the bit-exact model on a 1 m channel."""

import numpy as np
import pytest

import closedloop as loop
import jitter

# Shortened phases, every step and loop gain at its reset value. The echo state is a
# third of its reset length, so the frequency acquisition starts after 2,048 of its
# windows instead of 8,192 and shifts gear every 4,096 windows instead of 8,192.
WRITES = (
    (loop.regs.DURATION_AGC, 2_048),
    (loop.regs.DURATION_ECHO, 20_000),
    (loop.regs.DURATION_FFE, 30_000),
    (loop.regs.DURATION_NEXT, 15_000),
    (loop.regs.DURATION_DFE, 30_000),
    (loop.regs.TED_FREQ, 2_048),
    (loop.regs.TED_GEAR, 0x1000_0602),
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


# Slave role with the partner 100 ppm fast or slow. A quiet period of 5,000 windows would
# slide a still phase by half a symbol.
QUIET_WINDOWS = 5_000
SLOPE_TOLERANCE_PPM = 5.0
FREQ_LOCKED = 1 << 10


@pytest.mark.parametrize("ppm", (100.0, -100.0))
def test_slave_link_follows_a_partner_100_ppm_off(ppm):
    cfg = loop.make_config(WRITES)
    model = loop.make_model("fixed", cfg)
    channel = loop.new_channel(1, seed=1, ppm=ppm)
    limit = sum(value for _, value in WRITES) + 2_000 + DATA_WINDOWS
    runner = loop.LinkRun(model, "fixed", channel, limit + QUIET_WINDOWS + 2 * DATA_WINDOWS)
    link = runner.run(limit, data_windows=DATA_WINDOWS)

    assert loop.DATA in link.entered, "no data mode"
    rates, offsets = loop.symbol_errors(link, channel, SCORED)
    assert (rates < MAX_SYMBOL_ERRORS).all(), (rates, offsets)
    snr = loop.slicer_snr(link, 64, SCORED)
    assert np.all(snr > MIN_SNR_DB), snr

    # The recovered phase must run with the partner, falling for a faster partner
    codes = link.phase[link.entered[loop.DATA]:runner.T]
    unwrapped = np.unwrap(codes * (2 * np.pi / 1024)) * (1024 / (2 * np.pi))
    slope_ppm = np.polyfit(np.arange(codes.size), unwrapped, 1)[0] / 1024 * 1e6
    assert abs(slope_ppm + ppm) < SLOPE_TOLERANCE_PPM, slope_ppm
    assert cfg.read(loop.regs.STATUS) & FREQ_LOCKED, "the loop never reached its last gear"

    # Quiet and refresh, then the decisions must still follow
    event = jitter.quiet_and_refresh(runner, QUIET_WINDOWS, after=DATA_WINDOWS + 1_000)
    assert event["held"] and event["state"] == loop.DATA, event
    assert event["errors"] < MAX_SYMBOL_ERRORS, event
