"""Per-pair echo, NEXT and far-end responses of one cable installation."""

from dataclasses import dataclass

import numpy as np

from . import cable

NUM_PAIRS = 4

ECHO_TAPS_FULL = 1024
NEXT_TAPS_FULL = 64
ECHO_TAPS_REDUCED = 32
NEXT_TAPS_REDUCED = 12
FAR_TAPS = 96
FAR_PHASES = 1024

REDUCED_MAX_METRES = 10.0

# The full-size echo is built on a longer time grid than the far end, because
# the skin-effect tail of the far-end reflection runs for a thousand symbols
# at 100 m and a shorter period would fold it back onto the kept taps.
NEAR_BUILD_SYMBOLS = 4096

# Transmit edge to echo and NEXT onset, in symbols. Our sampling instant at
# phase code 0 lies up to one symbol after the edge (sample_offset), so the
# onset is always at least 4 symbols after it, as the interface asks.
AFE_LATENCY = 5.0


@dataclass
class Plant:
    near: np.ndarray          # [victim, aggressor, tap], echo on the diagonal
    far_table: np.ndarray     # [pair, phase, tap]
    far_delay: np.ndarray     # bulk far-end delay per pair, symbols
    pair_metres: np.ndarray
    next_loss_db: np.ndarray  # [victim, aggressor] at 100 MHz, 0 on the diagonal
    sample_offset: float      # our sampling instant after our transmit edge, symbols
    placed: np.ndarray        # [reflection, pair, tap], echo part of each placed reflection
    near_fine: dict           # (victim, aggressor) -> fine-grid pulse behind near


def _reflections(rng, metres):
    """Connector and structural reflections as (distance, coefficient) pairs."""
    points = []
    panel = min(2.0, metres / 2)
    points.append((panel, rng.choice([-1, 1]) * rng.uniform(0.03, 0.05)))
    if metres > 4.0:
        points.append((metres - 2.0, rng.choice([-1, 1]) * rng.uniform(0.03, 0.05)))
    points.append((metres, rng.choice([-1, 1]) * rng.uniform(0.08, 0.12)))

    # Structural return loss, a small random mismatch every half metre
    step = 0.5
    for distance in np.arange(step, metres, step):
        points.append((distance, rng.normal(0.0, 0.008)))
    return points


def _sum_of_paths(freq, paths):
    """Sum of weight * cable(2 distance) over (distance, weight) paths."""
    # Above 2 GHz the AFE filters are 95 dB down, so the paths are summed
    # below it only to keep the build fast
    inband = freq < 2e9
    # Raise the cable to a fractional length with the phase unwrapped. The
    # principal log would wrap every 99 MHz and ring on as a tone.
    metre = cable.cable(freq[inband], 1.0)
    per_metre = np.log(np.abs(metre)) + 1j * np.unwrap(np.angle(metre))
    distances = np.array([distance for distance, _ in paths])
    weights = np.array([weight for _, weight in paths])
    total = np.zeros_like(freq, dtype=complex)
    for start in range(0, distances.size, 32):
        chunk = slice(start, start + 32)
        total[inband] += weights[chunk] @ np.exp(np.outer(2 * distances[chunk], per_metre))
    return total


def _echo_transfer(freq, rng, metres):
    hybrid_gain = rng.uniform(0.45, 0.7)
    rising = 1j * freq / 80e6
    hybrid = hybrid_gain * (0.7 + 0.3 * rising / (1 + rising))
    return hybrid + _sum_of_paths(freq, _reflections(rng, metres))


def _next_transfer(freq, rng, metres, reduced, loss_db):
    couplings = [(0.0, 1.0), (min(2.0, metres / 2), rng.uniform(0.5, 0.9))]
    if not reduced:
        for distance in np.arange(3.0, min(metres, 15.0), 1.0):
            couplings.append((distance, rng.normal(0.0, 0.15)))
    signed = [(distance, rng.choice([-1, 1]) * weight) for distance, weight in couplings]
    derivative = 1j * freq / cable.NEXT_REFERENCE_HZ
    transfer = derivative * _sum_of_paths(freq, signed)

    # Scale the 10 to 100 MHz average of the coupling, with its f slope taken
    # out, to the drawn NEXT loss. A single-frequency fit would let a notch at
    # 100 MHz blow up the rest of the band.
    band = (freq >= 10e6) & (freq <= cable.NEXT_REFERENCE_HZ)
    level = np.sqrt(np.mean(np.abs(transfer[band] / derivative[band]) ** 2))
    return transfer * (10 ** (-loss_db / 20) / level)


def build(length_m, seed, reduced, skew_percent=1.5, pair_delay=None, reflections=()):
    """Plant of one installation.

    pair_delay adds a far-end delay in symbols per pair on top of the length
    spread, and reflections places connectors as (distance in metres,
    reflection coefficient) on every pair, on top of the drawn ones.
    """
    if reduced and length_m > REDUCED_MAX_METRES:
        raise ValueError(f"reduced channel spans at most {REDUCED_MAX_METRES} m")
    for distance, _ in reflections:
        if not 0.0 < distance < length_m:
            raise ValueError(f"reflection at {distance} m lies outside the {length_m} m cable")
    rng = np.random.default_rng([seed, 0x5EED])
    freq = cable.frequency_grid()
    front = cable.front(freq)

    # Near-end grid
    near_freq = freq if reduced else cable.frequency_grid(NEAR_BUILD_SYMBOLS)
    near_front = cable.front(near_freq) * cable.delay(near_freq, AFE_LATENCY)

    echo_taps = ECHO_TAPS_REDUCED if reduced else ECHO_TAPS_FULL
    next_taps = NEXT_TAPS_REDUCED if reduced else NEXT_TAPS_FULL
    # Fine samples that near_at can reach, up to a shift of one symbol
    echo_keep = (cable.LEAD_SYMBOLS + echo_taps + 3) * cable.OVERSAMPLE
    next_keep = (cable.LEAD_SYMBOLS + next_taps + 3) * cable.OVERSAMPLE
    sample_offset = rng.uniform(0.0, 1.0)

    # Pairs differ in length by up to skew_percent, which sets the skew
    spread = rng.uniform(-1.0, 1.0, NUM_PAIRS)
    pair_metres = length_m * (1 + spread * skew_percent / 100)
    next_loss = np.zeros((NUM_PAIRS, NUM_PAIRS))
    near = np.zeros((NUM_PAIRS, NUM_PAIRS, echo_taps))
    placed = np.zeros((len(reflections), NUM_PAIRS, echo_taps))
    near_fine = {}
    for victim in range(NUM_PAIRS):
        echo = cable.pulse(near_freq, near_front * _echo_transfer(near_freq, rng, pair_metres[victim]))
        near[victim, victim] = cable.sample(echo, sample_offset, echo_taps)
        # Placed connectors draw nothing from rng, so a seed keeps its plant
        for number, path in enumerate(reflections):
            part = cable.pulse(near_freq, near_front * _sum_of_paths(near_freq, [path]))
            placed[number, victim] = cable.sample(part, sample_offset, echo_taps)
            near[victim, victim] += placed[number, victim]
            echo = echo + part
        near_fine[victim, victim] = echo[:echo_keep]
        for aggressor in range(NUM_PAIRS):
            if aggressor == victim:
                continue
            next_loss[victim, aggressor] = rng.uniform(35.0, 45.0)
            coupling = _next_transfer(near_freq, rng, length_m, reduced,
                                      next_loss[victim, aggressor])
            crosstalk = cable.pulse(near_freq, near_front * coupling)
            near[victim, aggressor, :next_taps] = cable.sample(crosstalk, sample_offset, next_taps)
            near_fine[victim, aggressor] = crosstalk[:next_keep]

    # The current word never carries its own transmit symbol
    near[:, :, 0] = 0.0
    placed[:, :, 0] = 0.0

    far_table = np.zeros((NUM_PAIRS, FAR_PHASES + 1, FAR_TAPS))
    for pair in range(NUM_PAIRS):
        far = cable.pulse(freq, front * cable.cable(freq, pair_metres[pair], with_delay=False))
        far_table[pair] = cable.phase_table(far, FAR_TAPS, FAR_PHASES)
    far_delay = pair_metres * cable.DELAY_PER_METRE
    if pair_delay is not None:
        far_delay = far_delay + np.asarray(pair_delay, dtype=float)

    return Plant(near=near, far_table=far_table, far_delay=far_delay,
                 pair_metres=pair_metres, next_loss_db=next_loss,
                 sample_offset=sample_offset, placed=placed, near_fine=near_fine)


def near_at(plant, shift):
    """Echo and NEXT [victim, aggressor, tap] sampled `shift` symbols after the
    slave-role instants, tap 0 included.

    The master role samples the near end at the partner's phase, so the
    responses move by up to one symbol with the phase code.
    """
    echo_taps = plant.near.shape[2]
    next_taps = NEXT_TAPS_REDUCED if echo_taps == ECHO_TAPS_REDUCED else NEXT_TAPS_FULL
    near = np.zeros_like(plant.near)
    for (victim, aggressor), fine in plant.near_fine.items():
        taps = echo_taps if victim == aggressor else next_taps
        near[victim, aggressor, :taps] = cable.sample(fine, plant.sample_offset + shift, taps)
    return near
