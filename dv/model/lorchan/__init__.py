"""Four-pair 2.5GBASE-T channel for closed-loop runs of Lorient-EC.

The channel holds our transmitter, the cable plant (echo, NEXT, insertion
loss, reflections), the AFE (PGA, sampling phase, 11-bit ADC, noise) and the
link partner. It is stepped one ADC word at a time and closes the AGC and
timing loops through the codes the design drives.

    from lorchan import Channel
    ch = Channel(length_m=100, seed=1, reduced=False, ppm=0.0, impulses=False,
                 noise_db=-66.0, skew_percent=1.5, pair_delay=None, reflections=(),
                 master=False)
    tx = ch.our_tx(T, tx_mode)               # 4 transmit words for word T
    adc = ch.adc(T, pga_codes, phase_code)   # 4 ADC words for word T
    T_a = ch.partner.announce(taps, skew)    # plan the data switch
    ch.quiet(start, stop, echo_gain=1.02)    # far end silent, echo drifting

Words are drawn in order, T = 0, 1, 2 and so on. ``our_tx(T, tx_mode)`` takes
the transmit mode (0 silence, 1 PAM-2 training, 2 data) that the PCS uses for
word ``T``, which in the target scripts is ``pcs_tx_mode_o`` as held in window
``T - 1``. It must be called for every word before ``adc`` is asked for the
next one.
``adc(T, pga_codes, phase_code)`` takes the codes that the design held in
window ``T - 4`` (32 and 0 for the first four words), because the AFE applies
a code to the word sampled four windows later. ``our_tx_block`` and
``adc_block`` do the same for a run of words with fixed mode and codes, and
give the same words as the per-word calls.

Signal scale
------------

A launch amplitude of 1.0 is the edge of the soft range (1024 soft units). Our
TX LSB is two soft units, so training words are +/-256 and data words fill
[-512, 512). Our data words are drawn uniformly, which is what a precoder
puts out. At the ADC one unit of launch amplitude is 1000 LSB at PGA code 32,
and the PGA gain is 0.5 dB per code step (code 0 is -16 dB, 63 is +15.5 dB).
The words are rounded and clipped to [-1024, 1023] after a fixed DC offset of
up to 3 LSB per pair. ``noise_db`` is the rms thermal noise at the PGA input
in dB relative to a launch amplitude of 1.0.

Phase code
----------

A larger phase code samples later, by 1/1024 UI per step. In the slave role
(the default) the code moves the whole PHY clock, so echo and NEXT stay on
the symbol grid and only the far-end sampling instant moves. The AFE unwraps
the code by taking every step between consecutive words as the shorter way
round, so a wrap is a seamless rotation. The partner runs ``ppm`` faster than
our free-running clock.

With ``master=True`` the partner is loop-timed to us (``ppm`` must be 0) and
word ``n`` is sampled ``code / 1024`` UI after its own strobe on our transmit
grid. The code is not unwrapped, so a wrap from 1023 to 0 samples two words
at nearly the same instant and a wrap from 0 to 1023 skips one partner
symbol. Echo and NEXT are sampled at the same instant, from tables built per
code, so a code step moves them too and tap 0 (our current word) is no longer
zero once the instant passes the AFE latency. ``adc(T)`` then needs our
transmit word ``T`` drawn first.

``ch.far_step(word, fraction)`` makes the partner's symbols arrive
``fraction`` UI later (earlier when negative) from ADC word ``word`` on, as
after a jump of its transmit phase, in either role.
``ch.far_ramp(first, last, fraction)`` spreads such a delay evenly over ADC
words ``first`` to ``last``, as a cable warming up would, so a master-role
loop that cannot follow a step can still be led across a symbol boundary.

Plant
-----

Pairs differ in length by up to ``skew_percent`` (1.5 % unless given), which
gives a skew of up to about 3 symbols at 100 m. The fraction of a symbol
between pairs matters more than the whole symbols, because the timing loop
sets the sampling phase on the reference pair only. Echo is a hybrid leakage of 0.45 to 0.7 with a rising part,
plus connector reflections (a patch panel 2 m in and 2 m before the far end),
a far-end termination reflection of 0.08 to 0.12 and structural reflections
every half metre. NEXT couples at our jack, at the patch panel and, on long
cables, along the first 15 m, with a coupling that rises with frequency and a
NEXT loss of 35 to 45 dB per pair combination. FEXT is ignored. The response
to our own current word is zero (the AFE latency is 5 symbols), so
``adc(T)`` depends on transmit words up to ``T - 1`` only.

``pair_delay`` adds a far-end delay in symbols to each pair, for example
``(0, 2.5, 0, 0)`` for pair 1 arriving two and a half symbols late, and
``reflections`` places extra connectors as ``(metres, coefficient)`` on every
pair. ``ch.plant.placed`` holds the echo part of each placed connector alone,
so a test can tell where its reflection shows in the echo canceller.

The full-size plant keeps 1024 echo and 64 NEXT taps, far beyond the
cancellers' 224 and 48, because a real cable has them. The echo of the far-end
reflection at 100 m carries a skin-effect tail that decays only as t^-1.5.
With 1024 taps the echo and NEXT that the plant leaves out stay at least 60 dB
under the far-end signal at 1, 30 and 100 m. With ``reduced=True`` the cable
is at most 10 m long and the responses are cut to exactly 32 echo and 12 NEXT
taps, so the reduced cancellers can match them.

Link partner
------------

The partner sends silence until our transmitter leaves silence, then PAM-2
training at +/-8 levels (+/-512 soft units), then Tomlinson-Harashima
precoded PAM-16 with the taps given to ``announce``::

    x(k) = mod2048(64 a(k) - rnd(sum_{j=1..24} b_j x(k-j), 11))

with integer taps (``RefModel.export_dfe()``, 14-bit taps in quarter soft
units). Floating-point taps are in soft units, so their sum is divided by
2^9 without rounding. The precoder history at the switch holds
the training symbols. ``announce(taps, skew)`` picks the earliest window
``T_a`` for which the switch can still be honoured and returns it, and the
PCS must pulse ``pcs_data_start_i`` so that it is sampled with word ``T_a``.
Physical pair ``p`` then slices data from index ``n = T_a + 21 - skew[p]``,
whose decision is taken on ADC word ``n - 4`` (the FFE main tap), and the
partner starts precoding pair ``p`` at the symbol whose largest pulse sample
lands in that word. ``ch.deskew()`` gives the SKEW depths that put the same
partner symbol on all four lanes. The partner's levels and launched values
are in ``ch.partner.levels`` and ``ch.partner.sent``, indexed by partner
symbol, and ``ch.cursor_symbol(word, pair)`` maps an ADC word to its symbol.

Quiet and forced levels
-----------------------

``ch.quiet(start, stop, echo_gain)`` models a low-power quiet period over ADC
words ``start`` to ``stop - 1``. The partner is silent for the symbols that
land there, and our echo drifts linearly to ``echo_gain`` times its response
and keeps the new response afterwards. ``ch.partner.force_levels(pair, first,
levels)`` sends the given PAM-16 levels from partner symbol ``first`` on
instead of random ones. Both must be set before the symbols are launched.
"""

from .channel import (ADC_SCALE, DEFAULT_NOISE_DB, TX_DATA, TX_SILENCE, TX_TRAINING, Channel,
                      pga_gain)
from .partner import Partner

__all__ = ["ADC_SCALE", "Channel", "DEFAULT_NOISE_DB", "Partner", "TX_DATA", "TX_SILENCE",
           "TX_TRAINING", "pga_gain"]
