"""A second move by -1 whose follow write-back of DFE tap 1 would land after the move edge."""

import cocotb
from lortb import ChannelSource, LorTest, regmap, run_uvm_test
from lortb.pins import BenchError
from top_common import FFE_PRECURSOR, check, program, wait_state

FFE = 3
PAIR = 1
MOVE_DELAY = 3
BLOCK_LAST = 29
ROUND = 4
# DFE tap 1 of every pair is read in round phase 0, slot 0
TAP_ONE_PHASE = 0
READ_CYCLES = 2
FOLLOW_WINDOWS = 4095
GUARD = 8
DFE_WIDTH = 12 + 2 + GUARD
CURSOR_REGISTER = 2048 << GUARD
SIXTEENTH = 256
PLUS_PRECURSOR = 24 * SIXTEENTH
MINUS_PRECURSOR = -2000
# Gain loop off until the moves by +1 and -1 have landed, then on at GAIN_SHIFT 8
LOOP_START_NO_GAIN = 0x000F_030F
LOOP_START_GAIN = 0x000F_0303
LOOP_GAIN_FAST = 0x0A03_0608
# Windows of gain loop before the third move may be planned
GAIN_RUN = 4
PLAN_LIMIT = 400
MOVE_LIMIT = 400
READS_AFTER_BLOCK = 3

# The 3 m channel wants a gain near 50 (2^-8), so the gain held at GAIN_INIT (128)
# falls fast once its loop starts and the follow reference lags by more than an eighth
STARTUP = {"DURATION_AGC": 256, "DURATION_ECHO": 300, "DURATION_FFE": 3000,
           "DURATION_NEXT": 2000, "DURATION_DFE": 2000,
           "LOOP_START": LOOP_START_NO_GAIN, "TED_FREQ": 0, "TED_GEAR": 0, "TED_HOLD": 0}


def align_ctrl(enable=1, dwell=0, minus=6, plus=20, level=0, settle=0):
    return enable | dwell << 4 | minus << 8 | level << 12 | plus << 16 | settle << 24


def signed(word, width=32):
    word &= (1 << width) - 1
    return word - (1 << width) if word >> (width - 1) else word


def follow_direction(gain, reference):
    eighth = reference >> 3
    if eighth and gain >= reference + eighth:
        return 1
    if eighth and gain <= reference - eighth:
        return -1
    return 0


def follow_scaled(register, direction):
    value = register + direction * (register >> 3)
    low, high = -(1 << (DFE_WIDTH - 1)), (1 << (DFE_WIDTH - 1)) - 1
    return min(max(value, low), high)


class FollowTrace:
    """Gain of the moved pair held in every window, and the follow reference r_p and
    counter h_p rebuilt from it by the rule of the specification. The state stays at
    FFE and GROUP_DFE is never frozen, so the rule applies in every phase-0 window."""

    def __init__(self, env):
        self.gain = {}
        self.model_reference = {}
        self.model_follow = {}
        self.restarts = ()
        env.scoreboard.window_hooks.append(self.hook)

    def hook(self, run, window, out):
        aligner = run.model.aligner
        self.gain[window + 1] = run.model.gain_acc[PAIR] >> 8
        # The model's r_p and h_p after its step of the window
        self.model_reference[window] = aligner.reference[PAIR]
        self.model_follow[window] = aligner.follow[PAIR]

    def rebuild(self, moved, last):
        """r_p and h_p held in windows `moved` to `last`, from the move by -1 whose
        lanes read the moved registers from window `moved`. `restarts` holds the
        first windows of later moves by -1."""
        reference = {moved: self.gain[moved - 1]}
        follow = {moved: FOLLOW_WINDOWS}
        for T in range(moved, last):
            if T + 1 in self.restarts:
                reference[T + 1], follow[T + 1] = self.gain[T], FOLLOW_WINDOWS
                continue
            r, h = reference[T], follow[T]
            if h and T % ROUND == TAP_ONE_PHASE:
                r += follow_direction(self.gain[T], r) * (r >> 3)
            reference[T + 1] = r
            follow[T + 1] = max(h - 1, 0)
        return reference, follow


class FollowDrop(LorTest):
    """Pair 1 moves by +1, then by -1, then by -1 again while h_p runs, decided in a
    window T_d whose T_d + 2 is a read window of DFE tap 1 with the gain an eighth
    off the follow reference. Tap 1 must hold 2048 << 8 from T_d + 3 on."""

    def configure(self, env):
        env.make_source = lambda run: ChannelSource(3, 14, True)

    async def body(self):
        env = self.env
        await env.start_bench()
        trace = FollowTrace(env)
        model = env.run.model
        await program(env, {**STARTUP, "ALIGN_CTRL": align_ctrl()})
        await env.write("CTRL", regmap.CTRL_START)
        ffe = await wait_state(env, FFE)
        self.results["FFE from window"] = ffe

        # Move by +1
        precursor = regmap.coef_address("ffe", PAIR, FFE_PRECURSOR)
        await env.write(precursor, PLUS_PRECURSOR << GUARD)
        first = await self.next_move(env, 1)

        # Move by -1 once the block ends, then the check off and the precursor asking again
        await env.pins.until_window(first + MOVE_DELAY)
        await env.write(precursor, (MINUS_PRECURSOR << GUARD) & 0xFFFF_FFFF)
        second = await self.next_move(env, -1)
        await env.write("ALIGN_CTRL", align_ctrl(enable=0))
        await env.pins.until_window(second + MOVE_DELAY)
        await env.write(precursor, (MINUS_PRECURSOR << GUARD) & 0xFFFF_FFFF)
        await env.write("LOOP_GAIN", LOOP_GAIN_FAST)
        await env.write("LOOP_START", LOOP_START_GAIN)
        await env.pins.until_window(second + BLOCK_LAST + 1)
        align = regmap.align_of((await env.read("ALIGN")).data)
        check(align[PAIR] == 0, f"ALIGN reads {align} after the moves by +1 and -1")

        # Third move planned in a window w in phase 0, decided in T_d = w + 2, when the
        # gain held in w + 1 is two eighths off r_p[w + 1] (= r_p[T_d + 2])
        moved = second + MOVE_DELAY
        gain_start = second + BLOCK_LAST + 1
        while True:
            await env.pins.cycles(1)
            w = model.window - 1
            if w < gain_start + GAIN_RUN or w % ROUND != TAP_ONE_PHASE:
                continue
            if w > gain_start + PLAN_LIMIT:
                raise BenchError(f"gain of pair {PAIR} never two eighths off its follow "
                                 f"reference in a phase-0 window up to {w}")
            reference, _ = trace.rebuild(moved, w + 1)
            if abs(trace.gain[w + 1] - reference[w + 1]) >= 2 * (reference[w + 1] >> 3) > 0:
                break
        count = len(model.aligner.decisions)
        record = await env.write("ALIGN_CTRL", align_ctrl(), finish_slot=1)
        planned = env.pins.timebase.effective_window(record.window, record.slot)
        check(planned == w + 2, f"ALIGN_CTRL write takes effect in window {planned}, "
              f"{w + 2} planned")

        # DFE tap 1 in T_d + 2, the read of the write-back that the move drops
        tap_one = regmap.coef_address("dfe", PAIR, 1)
        before = await self.read_tap(env, tap_one, planned + 2)
        third = await self.next_move(env, -1, count=count)
        check(third == planned, f"third move decided in window {third}, {planned} expected")
        trace.restarts = (third + MOVE_DELAY,)
        reference, follow = trace.rebuild(moved, third + 2)
        gain = trace.gain[third + 2]
        direction = follow_direction(gain, reference[third + 2])
        check(follow[third + 2] > 0, f"h_p is 0 in window {third + 2}")
        check(direction != 0, f"window {third + 2}: gain {gain} within an eighth of r_p "
              f"{reference[third + 2]}, so the follow rule would not act")
        scaled = follow_scaled(signed(before), direction)
        check(scaled != CURSOR_REGISTER, f"tap 1 read {before:#x} would scale to 2048 << 8")

        # From T_d + 3 on tap 1 is the start, unscaled, in every read window of the block
        reads = {}
        for window in range(third + 2 + ROUND, third + BLOCK_LAST + 1, ROUND):
            reads[window] = await self.read_tap(env, tap_one, window)
            if window == third + 2 + ROUND:
                gain_read = (await env.read(f"GAIN_{PAIR}")).data
                align = regmap.align_of((await env.read("ALIGN")).data)
        wrong = {window: hex(word) for window, word in reads.items() if word != CURSOR_REGISTER}
        check(not wrong, f"DFE tap 1 of pair {PAIR} reads {wrong} after the move, "
              f"{CURSOR_REGISTER:#x} expected (the dropped write-back carries {scaled:#x})")
        check(align[PAIR] == -1, f"ALIGN reads {align} after the third move")

        # Tap 2 takes the old tap 1, before the first update after the block lands
        tap_two = await self.read_tap(env, regmap.coef_address("dfe", PAIR, 2),
                                      third + BLOCK_LAST + 1)
        check(tap_two == before, f"DFE tap 2 reads {tap_two:#x} after the move, tap 1 read "
              f"{before:#x} before it")

        # r_p and h_p restart at the move edge, r_p at the gain held in window X - 1
        edge = third + MOVE_DELAY
        rebuilt, counted = trace.rebuild(moved, edge + 1)
        check(gain_read == trace.gain[edge - 1] == rebuilt[edge],
              f"GAIN_{PAIR} reads {gain_read} in the block, gain {trace.gain[edge - 1]} held "
              f"in window {edge - 1}, r_p {rebuilt[edge]} rebuilt")
        check(trace.model_reference[edge] == rebuilt[edge + 1] == gain_read,
              f"model r_p {trace.model_reference[edge]} after window {edge}, {gain_read} expected")
        check(trace.model_follow[edge] == counted[edge + 1] == FOLLOW_WINDOWS - 1,
              f"model h_p {trace.model_follow[edge]} after window {edge}, "
              f"{FOLLOW_WINDOWS - 1} expected")

        # The follow rule runs on from the new reference, compared with the model
        for index in range(READS_AFTER_BLOCK):
            await self.read_tap(env, tap_one, third + BLOCK_LAST + 1 + ROUND * (index + 1))

        moves = [(move.decided, move.pair, move.step) for move in model.aligner.decisions]
        check(moves == [(first, PAIR, 1), (second, PAIR, -1), (third, PAIR, -1)],
              f"alignment moves {moves}")
        self.results["moves (T_d, pair, step)"] = moves
        self.results["gain, r_p in T_d + 2"] = (gain, reference[third + 2])
        self.results["tap 1 read in T_d + 2, its dropped write-back"] = (hex(before), hex(scaled))
        self.results["tap 1 reads from T_d + 6"] = [hex(word) for word in reads.values()]
        self.results["GAIN read in the block"] = gain_read

    async def next_move(self, env, step, count=None):
        """Waits for the model's decision after the first `count` (by default those
        made so far). Returns its window T_d."""
        aligner = env.run.model.aligner
        count = len(aligner.decisions) if count is None else count
        start = env.run.model.window
        while len(aligner.decisions) == count:
            if env.run.model.window - start > MOVE_LIMIT:
                raise BenchError(f"no alignment move within {MOVE_LIMIT} windows of {start}")
            await env.pins.cycles(1)
        move = aligner.decisions[count]
        check(len(aligner.decisions) == count + 1 and move.pair == PAIR and move.step == step,
              f"moves {aligner.decisions[count:]}, pair {PAIR} by {step:+d} expected")
        return move.decided

    async def read_tap(self, env, addr, window):
        """Reads a DFE tap served in its slot of `window`. Returns the word."""
        await env.pins.until_window(window - 3)
        record = await env.read(addr)
        served = (3 * record.window + record.slot - READ_CYCLES) // 3
        check(served == window, f"read of 0x{addr:04X} served in window {served}, "
              f"{window} planned")
        return record.data


@cocotb.test()
async def follow_drop(dut):
    await run_uvm_test(FollowDrop)
