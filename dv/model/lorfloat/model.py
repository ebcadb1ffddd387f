"""Double-precision model of the Lorient-EC filters and adaptation."""

from collections import deque

import numpy as np

from lormodel.align import FOLLOW_PHASE, Aligner

PAIRS = 4
FFE_TAPS = 16
DFE_TAPS = 24
FFE_MAIN = 4
FFE_PRECURSOR = 3

IDLE, AGC, ECHO, FFE, NEXT, DFE, EXPORT, DATA = range(8)
RESIDUAL, TRAINING, DATAMODE = range(3)
G_EC_HEAD, G_EC_TAIL, G_NEXT, G_FFE, G_DFE = range(5)

LAT_ERR = 9
TX_AGE = LAT_ERR + FFE_MAIN
# Line look-ahead R. There is no follower here, so the line offset stays at 0.
LINE_AHEAD = 2
TED_TARGET_SCALE = 2.0 ** 7
TED_ERROR_SCALE = 2.0 ** 9
DATA_TED_WEIGHT = 0.75
HOLD_STEP_MARGIN = 1
GEAR_MAX = 15
ANNOUNCE_LEAD = 32
LAT_OUT = 12
SWITCH_WINDOW = 24
CLIP_WINDOW = 24
AGC_BLOCK = 256
# Shortest AGC state after a start-up restart, so the walk back of the line is
# done before the first echo update reads it
RESTART_AGC_WINDOWS = 19
ADC_MIN = -1024
ADC_MAX = 1023
RING = 1024

# Register LSBs of the fixed-point design, in the units used here: ADC LSB
# per TX LSB for the cancellers, real gain for the FFE, soft units for the DFE
EC_HEAD_LSB = 2.0 ** -23
EC_TAIL_LSB = 2.0 ** -21
NEXT_LSB = 2.0 ** -21
FFE_LSB = 2.0 ** -20
# The fixed-point FFE regressor carries three fraction bits of the ADC LSB
FFE_INPUT_SCALE = 8.0
DFE_LSB = 2.0 ** -8

# FFE output in soft units per FFE input LSB at a real tap weight of 1
SOFT_PER_INPUT = 8.0
TRAIN_LEVEL = 512.0
MODULUS = 2048.0

AGGRESSOR = np.array([a for p in range(PAIRS) for a in range(PAIRS) if a != p])
VICTIM = np.repeat(np.arange(PAIRS), PAIRS - 1)


class Sizes:
    def __init__(self, reduced):
        self.ec_taps = 32 if reduced else 224
        self.ec_head = 8 if reduced else 32
        self.next_taps = 12 if reduced else 48


def round_phases(size):
    """Round phase of every tap, from the slot table."""
    echo = (np.arange(size.ec_taps) // 3) % 4
    classes = [(size.ec_taps + 2 - slot) // 3 for slot in range(3)]
    ffe = np.zeros(FFE_TAPS, dtype=np.int64)
    for k in range(FFE_TAPS):
        cls = min(k // 5, 2)
        ffe[k] = (classes[cls] + k - 5 * cls) % 4
    nxt = (np.arange(size.next_taps) // 3) % 4
    dfe = np.zeros((PAIRS, DFE_TAPS), dtype=np.int64)
    for p in range(PAIRS):
        for k in range(1, DFE_TAPS + 1):
            dfe[p, k - 1] = ((24 * p + k - 1) % 12) // 3
    return echo, ffe, nxt, dfe


def gear_gains(cfg, gear):
    """Timing loop shifts of gear `gear`. STEP 0 runs at the tracking gains."""
    if cfg.ted_gear_step == 0:
        return cfg.ted_kp, cfg.ted_ki
    return min(cfg.ted_kp_acq + gear, cfg.ted_kp), min(cfg.ted_ki_acq + 2 * gear, cfg.ted_ki)


def last_gear(cfg, gear):
    return gear == GEAR_MAX or gear_gains(cfg, gear) == (cfg.ted_kp, cfg.ted_ki)


class Ring:
    def __init__(self, rows, fill=0.0):
        self.data = np.full((rows, RING), fill)

    def __setitem__(self, index, values):
        self.data[:, index % RING] = values

    def __getitem__(self, index):
        return self.data[:, index % RING]

    def gather(self, indices):
        return self.data[:, np.asarray(indices) % RING]


class FloatModel:
    """Steps the four pairs one window per call, like RefModel, in float64."""

    def __init__(self, cfg, reduced=False):
        self.cfg = cfg
        self.size = Sizes(reduced)
        echo, ffe, nxt, dfe = round_phases(self.size)
        self.echo_phase = [np.flatnonzero(echo == q) for q in range(4)]
        self.ffe_phase = [np.flatnonzero((ffe == q) & (np.arange(FFE_TAPS) != FFE_MAIN))
                          for q in range(4)]
        self.next_phase = [np.flatnonzero(nxt == q) for q in range(4)]
        self.dfe_phase = [dfe == q for q in range(4)]
        head = self.size.ec_head
        self.echo_lsb = np.where(np.arange(self.size.ec_taps) < head, EC_HEAD_LSB, EC_TAIL_LSB)
        self.reset()

    def reset(self):
        size = self.size
        self.window = 0
        self.echo = np.zeros((PAIRS, size.ec_taps))
        self.next = np.zeros((3 * PAIRS, size.next_taps))
        self.ffe = np.zeros((PAIRS, FFE_TAPS))
        self.ffe[:, FFE_MAIN] = 1.0
        self.dfe = np.zeros((PAIRS, DFE_TAPS))
        self.pending = deque()

        self.depth = size.ec_taps + TX_AGE + LINE_AHEAD
        self.tx_line = np.zeros((PAIRS, 4 * self.depth))
        self.tx_fill = self.depth
        self.xf_line = np.zeros((PAIRS, FFE_TAPS + 8))
        self.adc = Ring(PAIRS)
        self.est = Ring(PAIRS)
        self.s = Ring(PAIRS)
        self.e = Ring(PAIRS)
        self.v = Ring(PAIRS)
        self.x = Ring(PAIRS)
        self.a = Ring(PAIRS, fill=1.0)
        self.mode = Ring(PAIRS)
        self.dec = Ring(PAIRS)
        self.qualify = Ring(PAIRS)

        self.gain = np.full(PAIRS, 0.5)
        self.blw = np.zeros(PAIRS)
        self.blw_last = np.zeros(PAIRS)
        self.phi = 0.0
        self.integ = 0.0
        self.ted_released = False
        self.hold_count = 0
        self.gear = 0
        self.gear_count = 0
        self.pga = [32] * PAIRS
        self.agc_peak = [0] * PAIRS
        self.clip_block = np.zeros(PAIRS, dtype=np.int64)
        self.q_eff = np.zeros(PAIRS, dtype=bool)

        self.mse_acc = np.zeros(PAIRS)
        self.restarts = 0

        self.state = IDLE
        self.count = 0
        self.restart_agc = False
        self.switch_index = [None] * PAIRS
        self.aligner = Aligner()

    def export_dfe(self):
        taps = self.dfe.copy()
        for _, group, index, delta in self.pending:
            if group == "dfe":
                taps[:, index] += delta
        return taps

    def phase_code(self):
        return int(np.floor(self.phi / 2 ** 14)) % 1024

    # One window
    def step(self, adc, tx, data_start=0):
        T = self.window
        cfg = self.cfg.settings()
        out = {"pga": list(self.pga), "phase_code": self.phase_code(), "seq_state": self.state,
               "tx_mode": 0 if self.state == IDLE else (2 if self.state == DATA else 1)}

        dfe_last = self.dfe.copy()
        while self.pending and self.pending[0][0] <= T:
            _, group, taps, delta = self.pending.popleft()
            getattr(self, group)[:, taps] += delta
        self.align_held = self.aligner.align
        for move in self.aligner.due(T):
            if move.step:
                p = move.pair
                if move.step < 0:
                    self.aligner.save(p, self.ffe[p], self.dfe[p])
                self.ffe[p], self.dfe[p] = self.aligner.moved(move, self.ffe[p], self.dfe[p],
                                                              1.0, TRAIN_LEVEL)
                if move.step < 0:
                    self.aligner.start_follow(move.pair, float(self.gain[move.pair]))

        self._push_tx(tx)
        self.adc[T] = adc

        self._cancel(T)
        self._equalize(T)
        self._junction(T)
        self._slice(T, cfg, dfe_last)
        self.q_eff = self._qualify(T)
        released = cfg.ted_hold_level == 0 or self.ted_released
        self._align(T, cfg, released, self.mse_acc / 2.0 ** cfg.mse_shift)
        self._adapt(T, cfg)
        self._follow(T, cfg)
        mse = self.mse_acc / 2.0 ** cfg.mse_shift
        self._loops(T, cfg, adc, mse)
        self._sequence(T, cfg, bool(data_start), mse)

        self.window = T + 1
        return out

    def _push_tx(self, tx):
        if self.tx_fill == self.tx_line.shape[1]:
            self.tx_line[:, :self.depth] = self.tx_line[:, -self.depth:]
            self.tx_fill = self.depth
        self.tx_line[:, self.tx_fill] = tx
        self.tx_fill += 1

    def _tx_ages(self, count):
        """Transmit line ages 0 .. count - 1, newest first, behind the look-ahead."""
        end = self.tx_fill - LINE_AHEAD
        return self.tx_line[:, end - count:end][:, ::-1]

    def _cancel(self, T):
        line = self._tx_ages(self.size.ec_taps)
        echo = np.einsum("ij,ij->i", self.echo, line)
        near = line[AGGRESSOR, :self.size.next_taps]
        crosstalk = np.einsum("ij,ij->i", self.next, near).reshape(PAIRS, 3).sum(axis=1)
        self.est[T] = echo + crosstalk

    def _equalize(self, T):
        # Line age 0 still holds xf(T - 6) here, the junction pushes later
        y = np.einsum("ij,ij->i", self.ffe, self.xf_line[:, :FFE_TAPS])
        self.s[T - 6] = SOFT_PER_INPUT * y

    def _junction(self, T):
        n = T - 5
        xf = np.zeros(PAIRS) if n < 0 else (self.adc[n] - self.est[n] - self.blw_last) * self.gain
        self.xf_line[:, 1:] = self.xf_line[:, :-1].copy()
        self.xf_line[:, 0] = xf

    def _mode(self, pair, n):
        if self.state <= ECHO:
            return RESIDUAL
        if self.state <= EXPORT:
            return TRAINING
        start = self.switch_index[pair]
        return DATAMODE if start is not None and n >= start else TRAINING

    def _slice(self, T, cfg, dfe_taps):
        n = T - 8
        past = n - np.arange(1, DFE_TAPS + 1)
        dfe_sum = np.einsum("ij,ij->i", dfe_taps, self.a.gather(past))
        rebuild_sum = np.einsum("ij,ij->i", dfe_taps, self.x.gather(past)) / TRAIN_LEVEL
        s_all = self.s[n] if n >= 0 else np.zeros(PAIRS)
        a_last = self.a[n - 1]
        threshold = cfg.impulse_threshold
        e, v, x, a, mode, qualify, dec = (np.zeros(PAIRS) for _ in range(7))
        for p in range(PAIRS):
            s = s_all[p]
            mode[p] = self._mode(p, n)
            a[p] = 1.0
            if mode[p] == RESIDUAL:
                e[p] = s
            elif mode[p] == TRAINING:
                z = s - dfe_sum[p]
                a[p] = 1.0 if z >= 0 else -1.0
                e[p] = z - TRAIN_LEVEL * a[p]
                v[p] = x[p] = TRAIN_LEVEL * a[p]
                dec[p] = 8 * a[p]
            else:
                reduced = (s + MODULUS / 2) % MODULUS - MODULUS / 2
                decision = 128 * np.floor(reduced / 128) + 64
                e[p] = reduced - decision
                v[p] = s - reduced + decision
                x[p] = v[p] - rebuild_sum[p]
                dec[p] = decision / 64
                a[p] = a_last[p]
            large = threshold != 0 and abs(e[p]) >= threshold
            ok = n >= 0 and not large and (mode[p] != RESIDUAL or self.state == ECHO)
            start = self.switch_index[p]
            if start is not None and start <= n < start + SWITCH_WINDOW:
                ok = False
            qualify[p] = ok
        for ring, row in ((self.e, e), (self.v, v), (self.x, x), (self.a, a),
                          (self.mode, mode), (self.qualify, qualify), (self.dec, dec)):
            ring[n] = row

    def _qualify(self, T):
        moving = np.array([self.aligner.blocks(p, T) for p in range(PAIRS)])
        return (self.qualify[T - LAT_ERR] != 0) & (self.clip_block == 0) & ~moving

    # Symbol alignment check on the taps held in window T
    def _align(self, T, cfg, released, mse):
        settings = cfg.align
        aligner = self.aligner
        loop_on = self._loop_on(cfg.start_ted)
        locked = released and last_gear(cfg, self.gear)
        settled = locked and aligner.settle >= settings.settle * 256
        precursor = self.ffe[:, FFE_PRECURSOR] * 4096.0
        postcursor = self.ffe[:, FFE_MAIN + 1] * 4096.0
        aligner.check(T, settings, self.state, cfg.ref_pair, settled, precursor, postcursor, mse,
                      self.dfe[:, 0], TRAIN_LEVEL)
        aligner.advance(T, self.state, loop_on and locked)
        aligner.land(T)

    def _group(self, cfg, number):
        """Step and leak of a group in the current window, zero when it is off."""
        group = cfg.groups[number]
        state = self.state
        enabled = ECHO <= state <= DATA and state >= group.start and not group.freeze
        if number == G_DFE and state >= EXPORT:
            enabled = False
        if not enabled:
            return 0.0, 0.0
        shift = group.mu_acquire if state == group.start else group.mu_track
        return 2.0 ** -shift, (2.0 ** -group.leak if group.leak else 0.0)

    def _queue(self, land, group, taps, weight, regressor, step, leak):
        """Queue c += step e t - leak c for the taps of this phase, on qualified pairs."""
        old = getattr(self, group)[:, taps]
        delta = weight[:, None] * regressor * step
        if np.any(leak):
            delta = delta - (weight != 0)[:, None] * leak * old
        self.pending.append((land, group, taps, delta))

    def _adapt(self, T, cfg):
        phase = T & 3
        q = self.q_eff
        if not q.any():
            return
        weight = np.where(q, self.e[T - LAT_ERR], 0.0)
        # Canceller steps scale by 2^-(msb(g) - 8), as the fixed-point engine does
        codes = np.floor(self.gain * 256.0).astype(np.int64)
        exponent = np.array([int(g).bit_length() - 9 if g > 0 else -8 for g in codes])

        def normal(mu):
            """Per-pair factor on a group step, with the shift clamped to [0, 31]."""
            if not mu:
                return np.zeros(PAIRS)
            shift = -np.log2(mu)
            return 2.0 ** (shift - np.clip(shift + exponent, 0, 31))

        land = T + 2
        ages = self._tx_ages(self.depth - LINE_AHEAD)

        # Echo head and tail share one array, each tap with its own group's step
        taps = self.echo_phase[phase]
        head_mu, head_leak = self._group(cfg, G_EC_HEAD)
        tail_mu, tail_leak = self._group(cfg, G_EC_TAIL)
        is_head = taps < self.size.ec_head
        step = np.where(is_head, head_mu, tail_mu) * self.echo_lsb[taps]
        if step.any():
            leak = np.where(is_head, head_leak, tail_leak)
            factor = np.where(is_head[None, :], normal(head_mu)[:, None], normal(tail_mu)[:, None])
            self._queue(land, "echo", taps, weight, ages[:, taps + TX_AGE] * factor, step, leak)

        mu, leak = self._group(cfg, G_NEXT)
        if mu:
            taps = self.next_phase[phase]
            regressor = ages[AGGRESSOR][:, taps + TX_AGE]
            self._queue(land, "next", taps, (weight * normal(mu))[VICTIM], regressor, mu * NEXT_LSB, leak)

        mu, leak = self._group(cfg, G_FFE)
        if mu:
            taps = self.ffe_phase[phase]
            step = np.full((PAIRS, taps.size), -mu * FFE_LSB * FFE_INPUT_SCALE)
            step[cfg.ref_pair, taps == FFE_PRECURSOR] = 0.0
            self._queue(land, "ffe", taps, weight, self.xf_line[:, taps + 4], step, leak)

        mu, leak = self._group(cfg, G_DFE)
        if mu:
            select = self.dfe_phase[phase]
            past = self.a.gather(T - LAT_ERR - np.arange(1, DFE_TAPS + 1))
            delta = np.where(select, weight[:, None] * past * mu * DFE_LSB, 0.0)
            if leak:
                delta -= np.where(select & (weight != 0)[:, None], leak * self.dfe, 0.0)
            self.pending.append((land, "dfe", slice(None), delta))

    def _follow(self, T, cfg):
        """After a move by -1, DFE tap 1 follows the gain in eighths at its write-back,
        as in the bit-exact model but with exact eighths."""
        aligner = self.aligner
        active = self.state <= DFE and not cfg.groups[G_DFE].freeze
        for p in range(PAIRS):
            if not aligner.follow[p]:
                continue
            reference = aligner.reference[p]
            if T % 4 == FOLLOW_PHASE and active and reference > 0:
                gain = self.gain[p]
                factor = 1.125 if gain >= 1.125 * reference else \
                    0.875 if gain <= 0.875 * reference else 1.0
                if factor != 1.0:
                    aligner.reference[p] = reference * factor
                    # Tap 1 as this window's write-back carries it
                    tap = self.dfe[p, 0] + sum(delta[p, 0] for land, group, _, delta in self.pending
                                               if group == "dfe" and land == T + 2)
                    extra = np.zeros((PAIRS, DFE_TAPS))
                    extra[p, 0] = tap * (factor - 1.0)
                    self.pending.append((T + 2, "dfe", slice(None), extra))
            aligner.follow[p] -= 1
        aligner.close_returns()

    def _loop_on(self, start):
        return ECHO <= self.state <= DATA and self.state >= start

    def _loops(self, T, cfg, adc, mse):
        n = T - LAT_ERR
        q = self.q_eff
        e = self.e[n]
        v = self.v[n]

        # Gain in real units, G / 2^16 of the fixed-point accumulator
        self.blw_last = self.blw.copy()
        if self.state == IDLE:
            self.gain = np.full(PAIRS, cfg.gain_init / 256.0)
        elif self._loop_on(cfg.start_gain):
            gain = np.clip(self.gain - e * v * 2.0 ** (-cfg.gain_shift - 16), 0.0, 256.0)
            self.gain = np.where(q, gain, self.gain)
        if self._loop_on(cfg.start_blw):
            self.blw = np.where(q, self.blw + e * 2.0 ** (cfg.blw_shift - 19), self.blw)

        r = cfg.ref_pair
        loop_on = self._loop_on(cfg.start_ted)
        # Frequency acquisition on the echo state's residual, slave role, before the release
        acquiring = (not cfg.role_master and self.state == ECHO and cfg.ted_freq_start != 0
                     and self.count >= cfg.ted_freq_start and not self.ted_released)
        if acquiring:
            z = self.e[n][r] - 0.5 * self.e[n - 1][r]
            z_last = self.e[n - 1][r] - 0.5 * self.e[n - 2][r]
            ted = ((1.0 if z >= 0 else -1.0) * z_last - (1.0 if z_last >= 0 else -1.0) * z) \
                * TED_ERROR_SCALE
        elif self.mode[n][r] == DATAMODE:
            product = DATA_TED_WEIGHT * self.v[n][r] * self.e[n - 1][r]
            ted = cfg.ted_target * TED_TARGET_SCALE - product
        else:
            sign = 1.0 if self.x[n][r] >= 0 else -1.0
            ted = cfg.ted_target * TED_TARGET_SCALE - sign * self.e[n - 1][r] * TED_ERROR_SCALE
        held = cfg.ted_hold_level != 0 and not self.ted_released
        # The master role never shifts gears
        slave = not cfg.role_master
        kp, ki = gear_gains(cfg, self.gear) if slave else (cfg.ted_kp, cfg.ted_ki)
        integ = self.integ
        if (loop_on and not held or acquiring) and q[r]:
            self.integ = integ + ted * 2.0 ** -ki
            self.phi = (self.phi + ted * 2.0 ** -kp + integ / 256.0) % 2.0 ** 28
            if slave and cfg.ted_gear_step and not last_gear(cfg, self.gear):
                self.gear_count += 1
                if self.gear_count >= cfg.ted_gear_step:
                    self.gear += 1
                    self.gear_count = 0
        else:
            # Flywheel: the phase keeps turning at the acquired frequency
            self.phi = (self.phi + integ / 256.0) % 2.0 ** 28
        if loop_on and held:
            if mse[r] < 2.0 ** (cfg.ted_hold_level + HOLD_STEP_MARGIN):
                self.hold_count = 0
            elif cfg.ted_hold_step and self.hold_count + 1 >= cfg.ted_hold_step:
                # Flip bit 23, so the whole-symbol part never changes
                half = 2.0 ** 23
                self.phi += -half if int(self.phi // half) & 1 else half
                self.hold_count = 0
            else:
                self.hold_count = min(self.hold_count + 1, 0xFFFF)
        if loop_on and mse[r] < 2.0 ** cfg.ted_hold_level:
            self.ted_released = True

        if AGC <= self.state <= DATA and n >= 0:
            decay = 1.0 - 2.0 ** -cfg.mse_shift
            moving = np.array([self.aligner.blocks(p, T) for p in range(PAIRS)])
            self.mse_acc = np.where(moving, self.mse_acc, self.mse_acc * decay + e ** 2)

        if self.state == AGC:
            block_end = self.count % AGC_BLOCK == AGC_BLOCK - 1
            for p in range(PAIRS):
                peak = max(self.agc_peak[p], abs(int(adc[p])))
                if block_end:
                    if peak >= cfg.agc_high:
                        self.pga[p] = max(self.pga[p] - 1, 0)
                    elif peak < cfg.agc_low:
                        self.pga[p] = min(self.pga[p] + 1, 63)
                    peak = 0
                self.agc_peak[p] = peak

        clipped = np.array([int(word) in (ADC_MIN, ADC_MAX) for word in adc])
        self.clip_block = np.where(clipped, CLIP_WINDOW + cfg.clip_hold,
                                   np.maximum(self.clip_block - 1, 0))

    def _restart(self, cfg):
        """Start-up restart: coefficients and front-end loops back to their reset values."""
        self.echo[:] = 0.0
        self.next[:] = 0.0
        self.ffe[:] = 0.0
        self.ffe[:, FFE_MAIN] = 1.0
        self.dfe[:] = 0.0
        self.pending.clear()
        self.gain = np.full(PAIRS, cfg.gain_init / 256.0)
        self.blw[:] = 0.0
        self.pga = [32] * PAIRS
        self.agc_peak = [0] * PAIRS
        self.phi = 0.0
        self.integ = 0.0
        self.restarts += 1
        self.ted_released = False
        self.aligner.restart(self.window + 1)
        self.hold_count = 0
        self.gear = 0
        self.gear_count = 0

    def _sequence(self, T, cfg, data_start, mse):
        state = self.state
        following = state
        trusted = self.count + 1 >= 2 ** (cfg.mse_shift + 2)
        restarted = False

        def below(threshold):
            return threshold == 0 or bool(np.all(mse < threshold))

        if state == IDLE:
            if cfg.start:
                following = AGC
        elif AGC <= state <= DFE:
            duration = (cfg.dur_agc, cfg.dur_echo, cfg.dur_ffe, cfg.dur_next, cfg.dur_dfe)[state - AGC]
            floor = RESTART_AGC_WINDOWS if state == AGC and self.restart_agc else 1
            threshold = 0 if state == AGC else cfg.mse_threshold[state - ECHO]
            converged = threshold != 0 and trusted and below(threshold)
            ends = self.count + 1 >= max(duration, floor) or converged
            # The DFE state waits until the alignment is quiet
            if state == DFE and not self.aligner.quiet:
                ends = False
            if ends:
                following = state + 1
                if state == DFE and trusted and not below(cfg.mse_threshold[-1]):
                    following = AGC
                    restarted = True
                    self._restart(cfg)
        elif state == EXPORT and data_start:
            following = DATA
            align = self.align_held
            self.switch_index = [T + ANNOUNCE_LEAD - LAT_OUT - cfg.skew[p] + align[p]
                                 for p in range(PAIRS)]
        # The AGC state that a restart window begins lasts at least RESTART_AGC_WINDOWS
        self.restart_agc = restarted or (self.restart_agc and following == AGC)
        self.count = 0 if following != state else self.count + 1
        self.state = following
