"""Cable diagnostics on placed connector reflections."""

import cocotb
import numpy as np
from lortb import ChannelSource, LorTest, regmap, run_uvm_test
from lorchan import ADC_SCALE, pga_gain
from top_common import check, program, wait_state

ECHO = 2
# Centimetres per echo tap, one symbol of round trip at 0.66 c
TAP_LENGTH = 49
# Head-tap LSB is 2^-15 ADC LSB per TX LSB, and a TX LSB is 1/512 of the launch amplitude
HEAD_LSB_PER_UNIT = ADC_SCALE / 512 * 2 ** 15
# In the echo phase the far-end signal is gradient noise on every echo tap, so we
# accept a reading within a factor of two of the placed reflection
AMPLITUDE_FACTOR = 2.0
# Echo steps that let the canceller reach the reflections within the echo
# phase. The tail shifts are two above the head, because a tail register LSB
# is 2^2 head LSB, so both banks move at one rate per EST
ECHO_STEPS = {"GROUP_EC_HEAD": 0x0200_0D06, "GROUP_EC_TAIL": 0x0200_0F08}
SEARCH_LIMIT = 200
# Echo tap j meets the transmit word of delay j + 2 at line offset 0, so a
# channel tap (a delay) is two above the echo tap that cancels it
LINE_AHEAD = 2


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


class DiagReflections(LorTest):
    reduced = True
    length = 10
    seed = 21
    # The nearer connector is the stronger one, so that on pair 2 its peak stands
    # clear of the farther one's in the adapted taps
    reflections = ((2.5, 0.35), (7.0, 0.25))
    # (pair, FIRST_TAP, reflection expected to be the largest from there), in
    # echo taps. The hybrid's own echo ends below tap 7 and the first
    # reflection at tap 8
    searches = ((2, 7, 0), (0, 12, 1))
    durations = {"DURATION_AGC": 512, "DURATION_ECHO": 8000}
    settle = 5000

    def configure(self, env):
        env.make_source = lambda run: ChannelSource(self.length, self.seed, self.reduced,
                                                    reflections=self.reflections)

    async def search(self, env, pair, first_tap):
        await env.write("IRQ_STATUS", regmap.IRQ_DIAG_DONE)
        await env.write("DIAG_CTRL", regmap.DIAG_START | pair << 4 | first_tap << 8
                        | TAP_LENGTH << 16)
        started = env.run.model.window
        while True:
            await env.pins.cycles(3 * 4)
            pending = (await env.read("IRQ_STATUS")).data
            if pending & regmap.IRQ_DIAG_DONE:
                break
            check(env.run.model.window - started < SEARCH_LIMIT,
                  f"no DIAG_DONE within {SEARCH_LIMIT} windows of the start")
        status = (await env.read("STATUS")).data
        check(not status & regmap.STATUS_DIAG_BUSY, f"STATUS 0x{status:08X} busy after DIAG_DONE")
        tap = (await env.read("DIAG_TAP")).data
        amplitude = signed((await env.read("DIAG_AMPLITUDE")).data, 32)
        distance = (await env.read("DIAG_DISTANCE")).data
        return tap, amplitude, distance

    async def body(self):
        env = self.env
        await env.start_bench()
        await program(env, {**self.durations, **ECHO_STEPS, "IRQ_ENABLE": regmap.IRQ_DIAG_DONE})
        await env.write("CTRL", regmap.CTRL_START)
        entry = await wait_state(env, ECHO)
        await env.pins.until_window(entry + self.settle)

        channel = env.run.source.channel
        for pair, first_tap, number in self.searches:
            tap, amplitude, distance = await self.search(env, pair, first_tap)
            placed = channel.plant.placed[number, pair]
            echo = channel.echo(env.run.model.window)[pair]
            peak = int(np.argmax(np.abs(placed)))
            first_delay = first_tap + LINE_AHEAD
            check(first_delay + int(np.argmax(np.abs(echo[first_delay:]))) == peak,
                  f"the reflection at {self.reflections[number][0]} m is not the largest from "
                  f"tap {first_tap}, the case is set up wrong")
            expected_tap = peak - LINE_AHEAD
            code = env.scoreboard.last_out.pga[pair]
            expected = echo[peak] * HEAD_LSB_PER_UNIT * float(pga_gain(code))
            self.results[f"pair {pair} from tap {first_tap}"] = (
                f"tap {tap} (channel {expected_tap}), amplitude {amplitude} "
                f"(channel {expected:.0f} at PGA {code}), distance {distance}")
            check(tap == expected_tap, f"pair {pair}: DIAG_TAP {tap}, the reflection at "
                  f"{self.reflections[number][0]} m peaks at tap {expected_tap}")
            low, high = sorted((expected / AMPLITUDE_FACTOR, expected * AMPLITUDE_FACTOR))
            check(low <= amplitude <= high,
                  f"pair {pair}: DIAG_AMPLITUDE {amplitude}, the channel gives {expected:.0f}")
            check(distance == tap * TAP_LENGTH, f"DIAG_DISTANCE {distance} for tap {tap}")


class DiagReflectionsFull(DiagReflections):
    """Connectors at 10 m and 60 m of a 100 m link, as the full-size banks see them."""

    reduced = False
    length = 100
    seed = 21
    reflections = ((10.0, 0.25), (60.0, 0.3))
    searches = ((1, 12, 0), (3, 40, 1))
    durations = {"DURATION_AGC": 1024, "DURATION_ECHO": 16000}
    settle = 10000


@cocotb.test()
async def diag_reflections(dut):
    await run_uvm_test(DiagReflections)


@cocotb.test()
async def diag_reflections_full(dut):
    await run_uvm_test(DiagReflectionsFull)
