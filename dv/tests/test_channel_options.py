"""Channel options that the top-level tests use."""

import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from lorchan import Channel  # noqa: E402
from lorchan import cable, plant  # noqa: E402


def _drive(ch, count, mode, start=0):
    words = []
    for T in range(start, start + count):
        ch.our_tx(T, mode)
        words.append(ch.adc(T, [32] * 4, 0))
    return np.array(words).T


def test_pair_delay_moves_only_that_pair():
    plain = Channel(length_m=10, seed=31, reduced=True)
    late = Channel(length_m=10, seed=31, reduced=True, pair_delay=(0, 2.5, 0, 0))
    assert late.plant.far_delay - plain.plant.far_delay == pytest.approx([0, 2.5, 0, 0])
    assert np.array_equal(late.plant.near, plain.plant.near)

    first, second = _drive(plain, 3000, 1), _drive(late, 3000, 1)
    assert np.array_equal(first[[0, 2, 3]], second[[0, 2, 3]])
    assert not np.array_equal(first[1], second[1])
    # Half a symbol of the delay shows as a cursor two or three symbols earlier
    assert plain.cursor_symbol(2500, 1) - late.cursor_symbol(2500, 1) in (2, 3)


def test_placed_reflection_returns_after_its_round_trip():
    metres = 8.0
    plain = plant.build(10, 32, True)
    placed = plant.build(10, 32, True, reflections=[(metres, 0.2)])
    assert np.allclose(placed.near - plain.near,
                       np.einsum("pq,pt->pqt", np.eye(4), placed.placed[0]), atol=1e-12)
    # The round trip plus the AFE latency and the filters' group delay of about a symbol
    expected = 2 * metres * cable.DELAY_PER_METRE + plant.AFE_LATENCY
    for pair in range(4):
        peak = int(np.argmax(np.abs(placed.placed[0, pair])))
        assert expected <= peak <= expected + 2.5
        assert placed.placed[0, pair, peak] > 0
    with pytest.raises(ValueError):
        plant.build(10, 32, True, reflections=[(12.0, 0.1)])


def test_quiet_silences_the_partner_and_drifts_the_echo():
    ch = Channel(length_m=10, seed=33, reduced=True, noise_db=None)
    ref = Channel(length_m=10, seed=33, reduced=True, noise_db=None)
    _drive(ch, 1000, 1)
    _drive(ref, 1000, 1)
    spans = ch.quiet(1200, 1600, echo_gain=1.05)
    for pair, (first, stop) in enumerate(spans):
        assert stop - first in range(398, 403)
    _drive(ch, 1000, 1, start=1000)
    _drive(ref, 1000, 1, start=1000)

    for pair, (first, stop) in enumerate(spans):
        assert not ch.partner.sent[pair, first:stop].any()
        assert ch.partner.sent[pair, first - 1] != 0 and ch.partner.sent[pair, stop] != 0

    # After the span the near end is the old echo times 1.05
    tx = ch._tx[:, ch._pad:ch._pad + 2000]
    for pair in range(4):
        echo = np.convolve(tx[pair], ch.plant.near[pair, pair])[:2000] / 512.0
        near = ch._near(1700, 200)[pair] / 512.0
        base = ref._near(1700, 200)[pair] / 512.0
        assert np.allclose(near - base, 0.05 * echo[1700:1900], atol=1e-12)
        assert np.allclose(ch.echo(1800)[pair], 1.05 * ch.plant.near[pair, pair])
        assert np.allclose(ch.echo(1400)[pair], 1.025 * ch.plant.near[pair, pair])


def test_quiet_block_and_single_words_agree():
    single = Channel(length_m=10, seed=34, reduced=True)
    block = Channel(length_m=10, seed=34, reduced=True)
    _drive(single, 500, 1)
    block.our_tx_block(0, 500, 1)
    block.adc_block(0, 500, [32] * 4, 0)
    for ch in (single, block):
        ch.quiet(700, 900, echo_gain=0.97)
    words = _drive(single, 1000, 1, start=500)
    block.our_tx_block(500, 1000, 1)
    assert np.array_equal(words, block.adc_block(500, 1000, [32] * 4, 0))


def test_forced_levels_reach_the_precoder():
    ch = Channel(length_m=10, seed=35, reduced=True)
    _drive(ch, 2000, 1)
    announce = ch.partner.announce(np.zeros((4, 24), dtype=np.int64))
    first = max(ch.partner.data_start) + 10
    pattern = np.tile([15, -15], 50)
    ch.partner.force_levels(2, first, pattern)
    _drive(ch, 1000, 2, start=2000)
    assert announce >= 2000
    assert np.array_equal(ch.partner.levels[2, first:first + 100], pattern)
    # With zero taps the precoder sends the level itself
    assert np.array_equal(ch.partner.sent[2, first:first + 100], 64 * pattern)


def _far_only(ch, start, codes):
    """Analog words from `start` on, one per code, with our transmitter silent."""
    ch.our_tx_block(start, len(codes), 0)
    return np.concatenate([ch.analog(start + number, 1, code) for number, code in enumerate(codes)],
                          axis=1)


def _quiet_channel(master=True, **options):
    """Partner in training, our echo died away: the ADC sees the far end alone."""
    ch = Channel(length_m=5, seed=36, reduced=True, noise_db=None, master=master, **options)
    ch.our_tx_block(0, 200, 1)
    ch.analog(0, 200, 0)
    _far_only(ch, 200, [0] * 100)
    return ch


def test_master_near_end_follows_the_phase_code():
    ch = Channel(length_m=10, seed=37, reduced=True, noise_db=None, master=True)
    # At code 0 the near end is the slave role's, whose tap 0 is cleared
    start = plant.near_at(ch.plant, 0.0)
    assert np.allclose(start[:, :, 1:], ch.plant.near[:, :, 1:], atol=1e-12)
    assert np.abs(start[:, :, 0]).max() < 1e-3
    # A whole symbol later every tap holds the response of the next one
    late = plant.near_at(ch.plant, 1.0)
    echo = range(4), range(4)
    assert np.allclose(late[echo][:, :-1], ch.plant.near[echo][:, 1:], atol=1e-12)
    span = plant.NEXT_TAPS_REDUCED - 1
    assert np.allclose(late[:, :, :span], ch.plant.near[:, :, 1:span + 1], atol=1e-12)

    words = 400
    ch.our_tx_block(0, words, 1)
    ch.analog(0, 300, 0)
    signal = ch.analog(300, 100, 700)
    tx = ch._tx[:, ch._pad:ch._pad + words].astype(float)
    expected_near = np.zeros((4, 100))
    middle = plant.near_at(ch.plant, 700 / 1024)
    for victim in range(4):
        for aggressor in range(4):
            full = np.convolve(tx[aggressor], middle[victim, aggressor])[:words]
            expected_near[victim] += full[300:] / 512.0
    far = ch._far(np.arange(300, 400), 700 / 1024) / 1024.0
    assert np.allclose(signal, expected_near + far, atol=1e-9)
    assert np.allclose(ch.echo(350), middle[range(4), range(4)], atol=1e-12)


def test_master_wraps_are_not_unwrapped():
    steady = _quiet_channel()
    forward = _quiet_channel()
    backward = _quiet_channel()
    reference = _far_only(steady, 300, [0] * 60)

    # 1023 -> 0 at word 330 samples words 329 and 330 at nearly the same instant
    early = _far_only(forward, 300, [1023] * 30 + [0] * 30)
    assert np.allclose(early[:, :30], reference[:, 1:31], atol=2e-3)
    assert np.allclose(early[:, 30:], reference[:, 30:], atol=1e-12)
    assert np.allclose(early[:, 29], early[:, 30], atol=2e-3)
    # 0 -> 1023 at word 330 leaves one partner symbol unsampled
    late = _far_only(backward, 300, [0] * 30 + [1023] * 30)
    assert np.allclose(late[:, :30], reference[:, :30], atol=1e-12)
    assert np.allclose(late[:, 30:59], reference[:, 31:60], atol=2e-3)
    assert np.abs(reference[:, 31:60] - reference[:, 30:59]).max() > 0.1

    with pytest.raises(ValueError):
        Channel(length_m=5, seed=36, reduced=True, master=True, ppm=10.0)
    with pytest.raises(ValueError):
        steady.adc(360, [32] * 4, 0)


@pytest.mark.parametrize("master", [False, True])
def test_far_step_delays_the_partner(master):
    stepped = _quiet_channel(master)
    delayed = _quiet_channel(master, pair_delay=(0.3, 0.3, 0.3, 0.3))
    plain = _quiet_channel(master)
    stepped.far_step(340, 0.3)
    with pytest.raises(ValueError):
        stepped.far_step(299, 0.1)
    codes = [200] * 80
    words = _far_only(stepped, 300, codes)
    assert np.array_equal(words[:, :40], _far_only(plain, 300, codes)[:, :40])
    assert np.allclose(words[:, 40:], _far_only(delayed, 300, codes)[:, 40:], atol=1e-9)
    assert stepped.cursor_symbol(360, 0) == delayed.cursor_symbol(360, 0)


@pytest.mark.parametrize("master", [False, True])
def test_far_ramp_spreads_the_delay(master):
    ramped = _quiet_channel(master)
    plain = _quiet_channel(master)
    delayed = _quiet_channel(master, pair_delay=(0.2, 0.2, 0.2, 0.2))
    ramped.far_ramp(320, 339, 0.2)
    with pytest.raises(ValueError):
        ramped.far_ramp(299, 310, 0.1)
    with pytest.raises(ValueError):
        ramped.far_ramp(350, 340, 0.1)
    codes = [200] * 80
    words = _far_only(ramped, 300, codes)
    assert np.array_equal(words[:, :20], _far_only(plain, 300, codes)[:, :20])
    assert np.allclose(words[:, 40:], _far_only(delayed, 300, codes)[:, 40:], atol=1e-9)

    # Word 329 is ten twentieths of the way, so it sits where a delay of 0.1 puts it
    halfway = _quiet_channel(master, pair_delay=(0.1, 0.1, 0.1, 0.1))
    middle = _far_only(halfway, 300, codes)
    assert np.allclose(words[:, 29], middle[:, 29], atol=1e-9)
    assert not np.allclose(words[:, 28], middle[:, 28], atol=1e-6)
