"""Channel, AFE and link partner checks against independent computations."""

import sys
import time
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from lorchan import Channel, pga_gain  # noqa: E402
from lorchan import cable, plant  # noqa: E402
from lorchan.partner import precode_fixed  # noqa: E402
from lormodel.slots import FFE_MAIN  # noqa: E402


def _drive(ch, count, mode, pga=(32, 32, 32, 32), phase=0):
    words = []
    for T in range(count):
        ch.our_tx(T, mode)
        words.append(ch.adc(T, pga, phase))
    return np.array(words).T


# Cable and plant
def test_cat5e_insertion_loss_at_100_mhz():
    loss_db = -20 * np.log10(abs(cable.cable(np.array([100e6]), 100.0)[0]))
    assert loss_db == pytest.approx(1.967 * 10 + 0.023 * 100 + 0.050 / 10, abs=1e-6)


def test_cable_delay_matches_nvp():
    assert 100 * cable.DELAY_PER_METRE == pytest.approx(101.07, abs=0.05)


def test_far_end_reflection_returns_after_202_symbols():
    echo = plant.build(100, 3, False).near
    for pair in range(4):
        response = np.abs(echo[pair, pair])
        late = 150 + int(np.argmax(response[150:]))
        assert 200 <= late <= 215


def test_pulse_holds_dc_gain():
    # A constant launch level passes the AFE filters and a short cable at about unit gain
    table = plant.build(1, 4, False).far_table
    assert table[:, 0, :].sum(axis=1) == pytest.approx(np.ones(4), abs=0.02)


def test_next_is_weaker_than_echo_and_rises_with_frequency():
    built = plant.build(30, 5, False)
    for victim in range(4):
        echo_energy = np.sum(built.near[victim, victim] ** 2)
        for aggressor in range(4):
            if aggressor == victim:
                continue
            assert 35.0 <= built.next_loss_db[victim, aggressor] <= 45.0
            response = built.near[victim, aggressor]
            assert np.sum(response ** 2) < 0.01 * echo_energy
            # A coupling that rises with f passes almost no DC
            assert abs(response.sum()) < 0.2 * np.sum(np.abs(response))


def test_reduced_plant_fits_reduced_spans():
    built = plant.build(10, 6, True)
    assert built.near.shape == (4, 4, 32)
    for victim in range(4):
        for aggressor in range(4):
            if aggressor != victim:
                assert not built.near[victim, aggressor, 12:].any()
    with pytest.raises(ValueError):
        plant.build(30, 6, True)


def test_current_word_carries_no_own_transmit():
    assert not plant.build(10, 7, False).near[:, :, 0].any()


# Channel
def test_same_seed_same_words_and_block_matches_single_steps():
    first = _drive(Channel(length_m=30, seed=9, ppm=50), 3000, 1, phase=100)
    block = Channel(length_m=30, seed=9, ppm=50)
    block.our_tx_block(0, 3000, 1)
    second = block.adc_block(0, 3000, [32] * 4, 100)
    assert np.array_equal(first, second)
    other = _drive(Channel(length_m=30, seed=10, ppm=50), 3000, 1, phase=100)
    assert not np.array_equal(first, other)


def test_near_end_is_the_convolution_of_our_words():
    ch = Channel(length_m=10, seed=11, noise_db=None)
    tx = ch.our_tx_block(0, 2000, 1)
    near = ch._near(0, 2000)
    for victim in range(4):
        expected = sum(np.convolve(tx[aggressor], ch.plant.near[victim, aggressor])[:2000]
                       for aggressor in range(4))
        assert np.allclose(near[victim], expected, atol=1e-9)


def test_training_words_and_silence():
    ch = Channel(length_m=1, seed=12)
    assert ch.our_tx(0, 0) == [0, 0, 0, 0]
    words = ch.our_tx_block(1, 4000, 1)
    assert set(np.unique(words)) == {-256, 256}
    data = ch.our_tx_block(4001, 4000, 2)
    assert data.min() >= -512 and data.max() <= 511


def test_words_must_come_in_order():
    ch = Channel(length_m=1, seed=13)
    ch.our_tx(0, 1)
    with pytest.raises(ValueError):
        ch.adc(1, [32] * 4, 0)
    ch.adc(0, [32] * 4, 0)
    ch.adc(1, [32] * 4, 0)
    with pytest.raises(ValueError):
        ch.adc(2, [32] * 4, 0)


def test_pga_steps_half_a_db():
    assert pga_gain(44) / pga_gain(32) == pytest.approx(2.0, rel=0.01)
    quiet = _drive(Channel(length_m=100, seed=14), 4000, 1, pga=(30,) * 4)
    loud = _drive(Channel(length_m=100, seed=14), 4000, 1, pga=(42,) * 4)
    ratio = loud[:, 100:].std(axis=1) / quiet[:, 100:].std(axis=1)
    assert ratio == pytest.approx(np.full(4, pga_gain(42) / pga_gain(30)), rel=0.01)


def test_adc_clips_at_its_range():
    words = _drive(Channel(length_m=1, seed=15), 2000, 1, pga=(63,) * 4)
    assert words.min() == -1024 and words.max() == 1023


def test_phase_code_wraps_the_short_way():
    ch = Channel(length_m=1, seed=16)
    ch.our_tx(0, 1)
    ch.adc(0, [32] * 4, 0)
    ch.our_tx(1, 1)
    ch.adc(1, [32] * 4, 1000)
    assert ch.theta[1] == pytest.approx(-24 / 1024)


def test_half_ui_code_samples_the_pulse_half_a_symbol_later():
    ch = Channel(length_m=30, seed=17)
    symbol = ch.cursor_symbol(1000, 0)
    early = ch._far_rows(np.array([ch._partner_position(1000, 0.0, 0)]), 0)[1][0]
    late = ch._far_rows(np.array([ch._partner_position(1000, 0.5, 0)]), 0)[1][0]
    # The same table sampled half a symbol on, straight from the fine pulse
    position = ch._partner_position(1000, 0.5, 0)
    fraction = position - np.floor(position)
    expected = np.interp((np.arange(plant.FAR_TAPS) + fraction) * cable.OVERSAMPLE,
                         np.arange(cable.OVERSAMPLE * cable.BUILD_SYMBOLS),
                         _far_pulse(ch.plant.pair_metres[0]))
    assert np.allclose(late, expected, atol=1e-6)
    assert not np.allclose(early, late)
    assert symbol >= 0


def _far_pulse(metres, symbols=cable.BUILD_SYMBOLS):
    """Far-end pulse of one pair on a grid of `symbols`, launched LEAD_SYMBOLS in."""
    freq = cable.frequency_grid(symbols)
    return cable.pulse(freq, cable.front(freq) * cable.cable(freq, metres, with_delay=False))


def test_partner_clock_offset_slips_one_symbol_per_10000():
    ch = Channel(length_m=30, seed=18, ppm=100)
    ch.our_tx_block(0, 20001, 1)
    ch.adc_block(0, 20001, [32] * 4, 0)
    slip = ch.cursor_symbol(20000, 0) - ch.cursor_symbol(0, 0)
    assert slip in (20001, 20002, 20003)


def test_precoder_matches_the_equation():
    ch = Channel(length_m=10, seed=19)
    ch.our_tx_block(0, 3000, 1)
    ch.adc_block(0, 3000, [32] * 4, 0)
    rng = np.random.default_rng(0)
    taps = rng.integers(-300, 300, (4, 24))
    announce = ch.partner.announce(taps)
    ch.our_tx_block(3000, 3000, 2)
    ch.adc_block(3000, 3000, [32] * 4, 0)
    assert announce >= 3000
    for pair in range(4):
        first = ch.partner.data_start[pair]
        sent = ch.partner.sent[pair]
        levels = ch.partner.levels[pair]
        assert set(np.unique(sent[first - 100:first])) <= {-512.0, 512.0}
        history = [int(v) for v in sent[first - 24:first]]
        for k in range(first, first + 500):
            feedback = sum(int(b) * x for b, x in zip(taps[pair], reversed(history[-24:])))
            value = 64 * int(levels[k]) - ((feedback + 1024) >> 11)
            expected = (value + 1024) % 2048 - 1024
            assert sent[k] == expected
            assert levels[k] % 2 == 1 and -15 <= levels[k] <= 15
            history.append(expected)


def test_precode_helper_wraps_into_the_soft_range():
    history = np.full(24, 1000)
    taps = np.full(24, 100)
    value = precode_fixed(15, history, taps)
    assert -1024 <= value < 1024


def test_announce_lands_the_first_symbol_on_the_switch_index():
    ch = Channel(length_m=100, seed=20)
    ch.our_tx_block(0, 2000, 1)
    ch.adc_block(0, 2000, [32] * 4, 0)
    skew = ch.deskew()
    announce = ch.partner.announce(np.zeros((4, 24), dtype=np.int64), skew)
    for pair in range(4):
        # Index n is decided on ADC word n - FFE_MAIN
        word = announce + 32 - 11 - skew[pair] - FFE_MAIN
        assert ch.cursor_symbol(word, pair) == ch.partner.data_start[pair]
    # With the deskew depths every lane carries the same partner symbol
    assert len(set(ch.partner.data_start)) == 1


def test_impulse_bursts_only_when_asked():
    clean = Channel(length_m=30, seed=21, noise_db=None)
    noisy = Channel(length_m=30, seed=21, noise_db=None, impulses=True)
    for ch in (clean, noisy):
        ch.our_tx_block(0, 131072, 0)
    difference = noisy.analog(0, 131072, 0) - clean.analog(0, 131072, 0)
    assert np.abs(difference).max() > 0.04
    assert np.mean(np.abs(difference).max(axis=0) > 1e-6) < 0.02


def test_block_generation_is_fast():
    ch = Channel(length_m=100, seed=22, ppm=100)
    start = time.time()
    ch.our_tx_block(0, 400_000, 1)
    words = ch.adc_block(0, 400_000, [32] * 4, 0)
    assert words.shape == (4, 400_000)
    assert time.time() - start < 60.0


# Canceller span at the edges of the line-offset range
LINE_AHEAD = 2
LINE_OFFSET_LIMITS = (-2, 2)
ECHO_SPAN = 224
NEXT_SPAN = 48
# The slicer needs 31.1 dB. Echo and NEXT that no canceller tap reaches add to the
# noise whatever the adaptation does, so we ask for 10 dB below the need, which
# costs at most 0.4 dB of it.
OUTSIDE_LIMIT_DB = -(31.1 + 10.0)


@pytest.fixture(scope="module")
def plants():
    return {}


def outside_span_db(built, offset, code):
    """Worst pair's echo and NEXT energy outside the spans, against its far-end power.

    Our data words and the partner's symbols are both uniform over the full
    scale, so the energies of the sampled responses compare directly.
    """
    near = plant.near_at(built, code / 1024)
    far = np.mean(np.sum(built.far_table ** 2, axis=2), axis=1)
    first = LINE_AHEAD + offset
    worst = -np.inf
    for victim in range(4):
        outside = 0.0
        for aggressor in range(4):
            span = ECHO_SPAN if aggressor == victim else NEXT_SPAN
            row = near[victim, aggressor]
            outside += np.sum(row[:first] ** 2) + np.sum(row[first + span:] ** 2)
        worst = max(worst, 10 * np.log10(outside / far[victim]))
    return worst


@pytest.mark.parametrize("length", [
    1, 30,
    pytest.param(100, marks=pytest.mark.xfail(
        strict=True, reason="the far-end reflection's tail runs past tap 223, about -31 dB"))])
@pytest.mark.parametrize("seed", [1, 2, 3])
def test_echo_and_next_stay_inside_the_span_at_both_offset_limits(plants, length, seed):
    built = plants.setdefault((length, seed), plant.build(length, seed, False))
    figures = {offset: max(outside_span_db(built, offset, code) for code in range(0, 1024, 64))
               for offset in LINE_OFFSET_LIMITS}
    print(f"{length} m seed {seed}: outside the span "
          + ", ".join(f"{value:.1f} dB at {offset:+d}" for offset, value in figures.items()))
    assert all(value <= OUTSIDE_LIMIT_DB for value in figures.values()), figures


def test_onset_lies_two_taps_after_nominal_tap_zero():
    # Nominal tap 0 meets the word two symbols older than the ADC word, so the
    # responses must be empty at ages 0 to 3 at every code
    for length, seed in ((1, 1), (100, 2)):
        built = plant.build(length, seed, False)
        for code in range(0, 1024, 128):
            near = plant.near_at(built, code / 1024)
            early = np.sum(near[:, :, :LINE_AHEAD + 2] ** 2, axis=2)
            total = np.sum(near ** 2, axis=2)
            assert (early <= 1e-5 * total).all(), (length, seed, code)


# Echo and NEXT the plant leaves out
DROPPED_LIMIT_DB = -60.0
REFERENCE_SYMBOLS = 8192


def _reference_plant(length, seed):
    """The same installation built on a grid twice as long, every tap kept."""
    saved = plant.NEAR_BUILD_SYMBOLS, plant.ECHO_TAPS_FULL, plant.NEXT_TAPS_FULL
    plant.NEAR_BUILD_SYMBOLS = REFERENCE_SYMBOLS
    plant.ECHO_TAPS_FULL = plant.NEXT_TAPS_FULL = REFERENCE_SYMBOLS - 16
    try:
        return plant.build(length, seed, False)
    finally:
        plant.NEAR_BUILD_SYMBOLS, plant.ECHO_TAPS_FULL, plant.NEXT_TAPS_FULL = saved


def dropped_db(built, reference, code):
    """Worst pair's echo and NEXT energy that the plant misses, against its far-end power.

    Whatever the kept taps get wrong counts, so a tail folded back by a short
    build grid shows as well as one cut off.
    """
    near = plant.near_at(built, code / 1024)
    far = np.mean(np.sum(built.far_table ** 2, axis=2), axis=1)
    taps = REFERENCE_SYMBOLS - 16
    echo = np.zeros(4)
    crosstalk = np.zeros(4)
    for (victim, aggressor), fine in reference.near_fine.items():
        full = cable.sample(fine, reference.sample_offset + code / 1024, taps)
        kept = np.zeros(taps)
        kept[:near.shape[2]] = near[victim, aggressor]
        missed = np.sum((full - kept) ** 2) / far[victim]
        if victim == aggressor:
            echo[victim] = missed
        else:
            crosstalk[victim] += missed
    return 10 * np.log10(echo.max()), 10 * np.log10(crosstalk.max())


@pytest.mark.parametrize("length", [1, 30, 100])
@pytest.mark.parametrize("seed", [1, pytest.param(2, marks=pytest.mark.slow),
                                  pytest.param(3, marks=pytest.mark.slow)])
def test_plant_keeps_echo_and_next_to_60_db(plants, length, seed):
    built = plants.setdefault((length, seed), plant.build(length, seed, False))
    reference = _reference_plant(length, seed)
    assert reference.sample_offset == built.sample_offset
    figures = [dropped_db(built, reference, code) for code in range(0, 1024, 64)]
    echo = max(figure[0] for figure in figures)
    crosstalk = max(figure[1] for figure in figures)
    print(f"{length} m seed {seed}: missed echo {echo:.1f} dB, NEXT {crosstalk:.1f} dB")
    assert echo <= DROPPED_LIMIT_DB and crosstalk <= DROPPED_LIMIT_DB, (echo, crosstalk)


# The precursor of the far pulse, ahead of the lead-in, wraps to the end of
# this grid, so every sample of the circular reference counts
FAR_REFERENCE_SYMBOLS = 32768


def far_dropped_db(built):
    """Worst pair and phase of the far-end energy that the table misses, against
    the pulse energy at that phase."""
    taps = built.far_table.shape[2]
    worst = -np.inf
    for pair in range(4):
        fine = _far_pulse(built.pair_metres[pair], FAR_REFERENCE_SYMBOLS)
        for row in range(0, plant.FAR_PHASES + 1, 256):
            times = (np.arange(FAR_REFERENCE_SYMBOLS) + row / plant.FAR_PHASES) * cable.OVERSAMPLE
            full = np.interp(times, np.arange(fine.size), fine, period=fine.size)
            kept = np.zeros(FAR_REFERENCE_SYMBOLS)
            kept[:taps] = built.far_table[pair, row]
            missed = np.sum((full - kept) ** 2) / np.sum(full ** 2)
            worst = max(worst, 10 * np.log10(missed))
    return worst


# The far-end table keeps 96 taps built on the 384-symbol grid, which drops the
# slow skin-effect tail of the longer cables (-51.7 dB at 30 m, -35.7 dB at 100 m).
# Keeping it to 60 dB takes about 3,072 taps, and the block path of the channel is
# then too slow for test_block_generation_is_fast, so the longer table waits for a
# faster far-end sum.
FAR_TABLE_SHORT = "far-end table of 96 taps drops the tail of the longer cables"


@pytest.mark.parametrize("length", [
    1,
    pytest.param(30, marks=pytest.mark.xfail(strict=True, reason=FAR_TABLE_SHORT)),
    pytest.param(100, marks=pytest.mark.xfail(strict=True, reason=FAR_TABLE_SHORT)),
])
def test_plant_keeps_the_far_end_to_60_db(plants, length):
    built = plants.setdefault((length, 1), plant.build(length, 1, False))
    far = far_dropped_db(built)
    print(f"{length} m seed 1: missed far end {far:.1f} dB")
    assert far <= DROPPED_LIMIT_DB, far

