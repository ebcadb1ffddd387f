"""Word sources behind the AFE and PCS transmit drivers."""

import random

ADC_MIN = -1024
ADC_MAX = 1023


class ChannelSource:
    """Closed loop through the cable, AFE and link partner of lorchan."""

    def __init__(self, length_m, seed, reduced, **options):
        from lorchan import Channel
        self.channel = Channel(length_m=length_m, seed=seed, reduced=reduced, **options)
        self.name = f"channel {length_m} m seed {seed}"

    def our_tx(self, index, tx_mode):
        return self.channel.our_tx(index, tx_mode)

    def adc(self, index, pga_codes, phase_code):
        return self.channel.adc(index, list(pga_codes), phase_code)

    def announce(self, taps, skew, earliest):
        return self.channel.partner.announce(taps, skew=tuple(skew), earliest=earliest)

    def deskew(self):
        return self.channel.deskew()


class RandomSource:
    """Bounded random words for tests that do not need a real channel.

    The ADC words follow the PGA code a little, so a stuck code shows up in the
    data as well as at the port.
    """

    def __init__(self, seed, amplitude=300, word0=None):
        self.rng = random.Random(seed)
        self.amplitude = amplitude
        self.word0 = word0
        self.name = f"random seed {seed}"

    def our_tx(self, index, tx_mode):
        if tx_mode == 0:
            return [0] * 4
        if tx_mode == 1:
            return [self.rng.choice((-256, 256)) for _ in range(4)]
        return [self.rng.randrange(-512, 512) for _ in range(4)]

    def adc(self, index, pga_codes, phase_code):
        if index == 0 and self.word0 is not None:
            return list(self.word0)
        words = []
        for code in pga_codes:
            scale = self.amplitude * (code + 32) // 64
            words.append(max(ADC_MIN, min(ADC_MAX, self.rng.randint(-scale, scale))))
        return words

    def announce(self, taps, skew, earliest):
        return earliest

    def deskew(self):
        return [0] * 4


class ClipBursts:
    """Forces ADC words to a rail in short bursts on random pairs, and in bursts
    that a test places on given words."""

    def __init__(self, seed, rate=1 / 400, length=(1, 6)):
        self.rng = random.Random(seed)
        self.rate = rate
        self.length = length
        self.left = [0] * 4
        self.rail = [ADC_MAX] * 4
        self.count = 0
        self.placed = {}

    def place(self, word, pair, length, rail=ADC_MAX):
        for index in range(word, word + length):
            self.placed[(index, pair)] = rail

    def apply(self, words, index=None):
        words = list(words)
        for pair in range(4):
            rail = self.placed.pop((index, pair), None)
            if rail is not None:
                words[pair] = rail
                self.count += 1
                continue
            if self.left[pair] == 0 and self.rng.random() < self.rate:
                self.left[pair] = self.rng.randint(*self.length)
                self.rail[pair] = self.rng.choice((ADC_MIN, ADC_MAX))
            if self.left[pair]:
                words[pair] = self.rail[pair]
                self.left[pair] -= 1
                self.count += 1
        return words
