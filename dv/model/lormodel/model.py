"""Bit-exact transaction model of the Lorient-EC datapath, one window per step."""

from collections import deque
from dataclasses import dataclass, field

import numpy as np

from .config import IRQ_CLIP, IRQ_DATA_MODE, IRQ_EXPORT_READY
from .fixed import rnd_array, sat, sat_array, wrap
from .history import Line, Ring
from .lms import GROUPS, Bank, build_plans, enable_table, update
from .slicer import slice_data, slice_residual, slice_training
from .slots import DFE_TAPS, FFE_MAIN, FFE_TAPS, PAIRS, Sizes

# Sequencer states
IDLE, AGC, ECHO, FFE, NEXT, DFE, EXPORT, DATA, QUIET, REFRESH = range(10)
STATE_NAMES = ("idle", "agc", "echo", "ffe", "next", "dfe", "export", "data", "quiet", "refresh")

# Slicer modes
RESIDUAL, TRAINING, DATAMODE = range(3)

# Group number of the DFE, in GROUP_* register order
G_DFE = 4

GUARD = 8
EST_W = 27
TAIL_SHIFT = 4
NEXT_SHIFT = 2
FFE_MAIN_VALUE = 4096

LAT_ERR = 9
ANNOUNCE_LEAD = 32
LAT_OUT = 11
SWITCH_WINDOW = 24
CLIP_WINDOW = 24
AGC_BLOCK = 256

ADC_MIN = -1024
ADC_MAX = 1023
GAIN_RESET = 128 << 8
GAIN_ACC_MAX = (1 << 24) - 1
MSE_ACC_MAX = (1 << 40) - 1
COUNT_MAX = 0xFFFF
PHI_MASK = (1 << 28) - 1

RING = 512
SLICER_STREAMS = ("e", "v", "x", "a", "soft", "dec", "qualify", "impulse", "mode")
DFE_AGES = np.arange(1, DFE_TAPS + 1, dtype=np.int64)

# Aggressors of NEXT canceller 3p+i: the other pairs in ascending order
AGGRESSOR = np.array([a for p in range(PAIRS) for a in range(PAIRS) if a != p], dtype=np.int64)


@dataclass
class StepOut:
    """Port values held in one window."""
    pga: list
    phase_code: int
    role_master: int
    seq_state: int
    tx_mode: int
    rx_valid: bool
    rx_soft: list
    rx_dec: list
    rx_erasure: list
    irq: int
    debug: dict = field(default_factory=dict, repr=False)

    def __getitem__(self, name):
        return getattr(self, name)


def _tx_mode(state):
    if state == IDLE:
        return 0
    return 1 if state <= EXPORT else 2


class RefModel:
    def __init__(self, cfg, reduced=False):
        self.cfg = cfg
        self.size = Sizes.build(reduced)
        cfg.model = self
        self.reset()

    # Datapath reset: every unit but the register file
    def reset(self):
        size = self.size
        self.window = 0

        self.bank = Bank(size)
        self.ec_head = self.bank.view("ec_head")
        self.ec_tail = self.bank.view("ec_tail")
        self.next = self.bank.view("next")
        self.ffe = self.bank.view("ffe")
        self.dfe = self.bank.view("dfe")
        self.ffe[:, FFE_MAIN] = FFE_MAIN_VALUE << GUARD
        self.pending = deque()

        self.tx_line = Line(PAIRS, size.tx_depth)
        self.xf_line = Line(PAIRS, FFE_TAPS + 8)
        self.adc = Ring(PAIRS, RING)
        self.ec = Ring(PAIRS, RING)
        self.nx = Ring(3 * PAIRS, RING)
        self.xf = Ring(PAIRS, RING)
        self.s = Ring(PAIRS, RING)
        # Slicer results share one array so that a window's results are stored at once
        self.slicer = np.zeros((len(SLICER_STREAMS), PAIRS, RING), dtype=np.int64)
        self.slicer[SLICER_STREAMS.index("a")] = 1
        for number, name in enumerate(SLICER_STREAMS):
            setattr(self, name, Ring(PAIRS, RING, data=self.slicer[number]))
        self.erasure = Ring(PAIRS, RING)
        self.plans = build_plans(self.bank, size, self.tx_line.buf.shape[1],
                                 self.xf_line.buf.shape[1], RING, AGGRESSOR)

        # Loop state held in the current window
        self.gain_acc = [GAIN_RESET] * PAIRS
        self.blw_acc = [0] * PAIRS
        self.blw_acc_last = [0] * PAIRS
        self.phi = 0
        self.integ = 0
        self.ted = 0
        self.pga = [32] * PAIRS
        self.agc_peak = [0] * PAIRS
        self.clip_block = [0] * PAIRS
        self.clip_count = [0] * PAIRS
        self.impulse_count = [0] * PAIRS
        self.mse_acc = [0] * PAIRS
        self.q_list = [False] * PAIRS
        self.q_eff = np.zeros(PAIRS, dtype=bool)

        self.state = IDLE
        self.count = 0
        self.state_last = IDLE
        self.announce = None
        self.switch_index = [None] * PAIRS
        self.clip_event = False

        self.out_valid = False
        self.out_soft = [0] * PAIRS
        self.out_dec = [0] * PAIRS
        self.out_erasure = [0] * PAIRS
        self.status = self._snapshot(self.cfg.settings())

    # Coefficient access
    def coefficients(self, landed=False):
        """Full registers as held in the window after the last one stepped.

        With landed=True the updates read in the last window are included too.
        """
        flat = self.bank.flat.copy()
        for land, index, values in self.pending:
            if landed or land <= self.window:
                flat[index] = values
        return {group: self.bank.view(group, flat) for group in GROUPS}

    def export_dfe(self):
        return self.coefficients(landed=True)["dfe"] >> GUARD

    def set_coefficients(self, **groups):
        """Test hook that loads whole registers, as a coefficient preload would."""
        for name, values in groups.items():
            target = getattr(self, name)
            target[...] = np.asarray(values, dtype=np.int64)

    # Status registers
    def _snapshot(self, cfg):
        """Loop state arrays are replaced, never written in place, so references suffice."""
        return _Status(self.state, tuple(self.pga), self.phi, self.mse_acc, cfg.mse_shift,
                       self.clip_count, self.impulse_count, self.gain_acc)

    def next_status(self):
        """Status as it will be held in the window after the last one stepped."""
        return self._snapshot(self.cfg.settings())

    # Group and loop enables for the current window
    def _group(self, cfg, number):
        group = cfg.groups[number]
        state = self.state
        enabled = ECHO <= state <= DATA and state >= group.start and not group.freeze
        if number == G_DFE and state >= EXPORT:
            enabled = False
        shift = group.mu_acquire if state == group.start else group.mu_track
        return enabled, shift, group.leak

    def _loop_on(self, start):
        return ECHO <= self.state <= DATA and self.state >= start

    # One window
    def step(self, adc, tx, lpi=0, data_start=0):
        T = self.window
        cfg = self.cfg.settings()
        state = self.state
        # The gain loads GAIN_INIT at the edge before window 0 too, because the
        # sequencer is already idle there
        if T == 0:
            self.gain_acc = [cfg.gain_init << 8] * PAIRS

        # Ports held in window T
        self.status = self._snapshot(cfg)
        irq_bits = IRQ_CLIP if self.clip_event else 0
        if state == EXPORT and self.state_last != EXPORT:
            irq_bits |= IRQ_EXPORT_READY
        if state == DATA and self.state_last == EXPORT:
            irq_bits |= IRQ_DATA_MODE
        if irq_bits:
            self.cfg.raise_irq(irq_bits)
        out = StepOut(
            pga=list(self.pga),
            phase_code=(self.phi >> 14) & 0x3FF,
            role_master=cfg.role_master,
            seq_state=state,
            tx_mode=_tx_mode(state),
            rx_valid=self.out_valid,
            rx_soft=list(self.out_soft),
            rx_dec=list(self.out_dec),
            rx_erasure=list(self.out_erasure),
            irq=self.cfg.irq,
        )

        # Updates read in window T-2 land now
        dfe_taps_last = self.dfe >> GUARD
        while self.pending and self.pending[0][0] <= T:
            _, index, values = self.pending.popleft()
            self.bank.flat[index] = values

        # Inputs of word T
        adc = [wrap(int(word), 11) for word in adc]
        tx = [wrap(int(word), 10) for word in tx]
        self.tx_line.push(tx)
        self.adc[T] = adc

        self._cancel(T)
        self._equalize(T)
        self._junction(T, cfg)
        self._slice(T, cfg, dfe_taps_last)
        self.q_eff = self._qualify(T)
        out.debug = self._debug(T)
        self._adapt(T, cfg)
        self._loops(T, cfg, adc)
        out.debug["ted"] = self.ted
        self._sequence(T, cfg, bool(lpi), bool(data_start))
        self._output(T, cfg)

        self.window = T + 1
        return out

    # Echo and NEXT estimates of index T, held in window T+4
    def _cancel(self, T):
        size = self.size
        line = self.tx_line.recent(size.ec_taps)
        head = np.einsum("ij,ij->i", (self.ec_head >> GUARD)[:, ::-1], line[:, size.ec_tail:])
        tail = np.einsum("ij,ij->i", (self.ec_tail >> GUARD)[:, ::-1], line[:, :size.ec_tail])
        self.ec[T] = sat_array(head + (tail << TAIL_SHIFT), EST_W)
        near = self.tx_line.recent(size.next_taps)[AGGRESSOR]
        nx = np.einsum("ij,ij->i", (self.next >> GUARD)[:, ::-1], near) << NEXT_SHIFT
        self.nx[T] = sat_array(nx, EST_W)

    # FFE output of index T-6, held in window T+2
    def _equalize(self, T):
        taps = (self.ffe >> GUARD)[:, ::-1]
        y = np.einsum("ij,ij->i", taps, self.xf_line.recent(FFE_TAPS))
        self.s[T - 6] = sat_array(rnd_array(y, 9), 14)

    # Summing junction and gain for index T-5, held in window T+1
    def _junction(self, T, cfg):
        n = T - 5
        if n < 0:
            xf = [0] * PAIRS
        else:
            adc = self.adc[n].tolist()
            ec = self.ec[n].tolist()
            nx = self.nx[n].tolist()
            xf = []
            for p in range(PAIRS):
                w = sat(self.blw_acc_last[p] >> 4, EST_W)
                r = (adc[p] << 15) - ec[p] - nx[3 * p] - nx[3 * p + 1] - nx[3 * p + 2] - w
                r4 = (r + (1 << 10)) >> 11
                xf.append(sat((r4 * (self.gain_acc[p] >> 8) + (1 << 11)) >> 12, 10))
        self.xf[n] = xf
        self.xf_line.push(xf)

    def _mode(self, pair, n):
        state = self.state
        if state <= ECHO:
            return RESIDUAL
        if state <= EXPORT:
            return TRAINING
        start = self.switch_index[pair]
        if start is not None and n >= start:
            return DATAMODE
        return TRAINING

    # Slicer for index T-8, held in window T+1. It also runs on the indices
    # before 0 (with s = 0), so a very short start-up trains on them, but
    # they are never qualified and never count as impulses.
    def _slice(self, T, cfg, dfe_taps):
        n = T - 8
        modes = [self._mode(p, n) for p in range(PAIRS)]
        past = n - DFE_AGES
        if TRAINING in modes:
            dfe_sum = np.einsum("ij,ij->i", dfe_taps, self.a.gather(past)).tolist()
        if DATAMODE in modes:
            rebuild_sum = np.einsum("ij,ij->i", dfe_taps, self.x.gather(past)).tolist()
        s_all = self.s[n].tolist() if n >= 0 else [0] * PAIRS
        a_last = self.a[n - 1].tolist()
        threshold = cfg.impulse_threshold
        rows = [[0] * PAIRS for _ in SLICER_STREAMS]
        for p in range(PAIRS):
            s = s_all[p]
            mode = modes[p]
            # The decision history holds in data mode and stays +1 before training
            a = a_last[p] if mode == DATAMODE else 1
            if mode == RESIDUAL:
                e, v, x, soft, dec = slice_residual(s)
            elif mode == TRAINING:
                e, v, x, soft, dec, a = slice_training(s, dfe_sum[p])
            else:
                e, v, x, soft, dec = slice_data(s, rebuild_sum[p])
            # The impulse test only applies where the error is small by design
            impulse = n >= 0 and mode != RESIDUAL and threshold != 0 and abs(e) >= threshold
            qualify = n >= 0 and not impulse and (mode != RESIDUAL or self.state == ECHO)
            start = self.switch_index[p]
            if start is not None and start <= n < start + SWITCH_WINDOW:
                qualify = False
            for row, value in zip(rows, (e, v, x, a, soft, dec, qualify, impulse, mode)):
                row[p] = value
        self.slicer[:, :, n & (RING - 1)] = rows

    # Effective qualify Q[T] for the error of index T-9
    def _qualify(self, T):
        if self.state in (QUIET, REFRESH):
            self.q_list = [False] * PAIRS
        else:
            own = self.qualify[T - LAT_ERR].tolist()
            self.q_list = [bool(o) and b == 0 for o, b in zip(own, self.clip_block)]
        return np.array(self.q_list)

    # LMS engine, window T: taps of round phase T mod 4
    def _adapt(self, T, cfg):
        q = self.q_eff
        if not q.any():
            return
        settings = [self._group(cfg, number) for number in range(5)]
        enabled = np.array([entry[0] for entry in settings])
        if not enabled.any():
            return
        shift = np.array([entry[1] for entry in settings], dtype=np.int64)
        leak = np.array([entry[2] for entry in settings], dtype=np.int64)

        plan = self.plans[T & 3]
        n = T - LAT_ERR
        regressor = np.concatenate((
            self.tx_line.buf.ravel()[plan.tx_offset + self.tx_line.head],
            self.xf_line.buf.ravel()[plan.xf_offset + self.xf_line.head],
            self.a.data.ravel()[plan.dfe_rows + ((n - plan.dfe_ages) & (RING - 1))],
        ))
        table = enable_table(enabled, q, cfg.ref_pair)
        values = update(plan, self.bank.flat, self.e[n], table, shift, leak, regressor)
        if values is not None:
            self.pending.append((T + 2, plan.index, values))

    # Gain, BLW, timing loop, monitor, AGC and clip counters
    def _loops(self, T, cfg, adc):
        n = T - LAT_ERR
        q = self.q_list
        e = self.e[n].tolist()
        v = self.v[n].tolist()

        self.blw_acc_last = self.blw_acc
        if self.state == IDLE:
            self.gain_acc = [cfg.gain_init << 8] * PAIRS
        elif self._loop_on(cfg.start_gain):
            shift = cfg.gain_shift
            self.gain_acc = [min(max(g - ((e[p] * v[p]) >> shift), 0), GAIN_ACC_MAX) if q[p] else g
                             for p, g in enumerate(self.gain_acc)]
        if self._loop_on(cfg.start_blw):
            shift = cfg.blw_shift
            self.blw_acc = [sat(w + (e[p] << shift), 32) if q[p] else w
                            for p, w in enumerate(self.blw_acc)]

        # Timing detector on the reference pair
        r = cfg.ref_pair
        s_now, s_last = int(self.s.data[r, n & (RING - 1)]), int(self.s.data[r, (n - 1) & (RING - 1)])
        x_now, x_last = int(self.x.data[r, n & (RING - 1)]), int(self.x.data[r, (n - 1) & (RING - 1)])
        self.ted = s_now * x_last - s_last * x_now
        if self._loop_on(cfg.start_ted) and q[r]:
            integ = self.integ
            self.integ = sat(integ + (self.ted >> cfg.ted_ki), 32)
            self.phi = (self.phi + (self.ted >> cfg.ted_kp) + (integ >> 8)) & PHI_MASK

        # Monitor
        if AGC <= self.state <= DATA and n >= 0:
            shift = cfg.mse_shift
            self.mse_acc = [min(a - (a >> shift) + e[p] * e[p], MSE_ACC_MAX)
                            for p, a in enumerate(self.mse_acc)]
            impulse = self.impulse[n].tolist()
            if any(impulse):
                self.impulse_count = [min(c + i, COUNT_MAX)
                                      for c, i in zip(self.impulse_count, impulse)]

        # AGC, one decision per block of 256 windows in the state
        if self.state == AGC:
            block_end = self.count % AGC_BLOCK == AGC_BLOCK - 1
            for p in range(PAIRS):
                peak = max(self.agc_peak[p], abs(adc[p]))
                if block_end:
                    if peak >= cfg.agc_high:
                        self.pga[p] = max(self.pga[p] - 1, 0)
                    elif peak < cfg.agc_low:
                        self.pga[p] = min(self.pga[p] + 1, 63)
                    peak = 0
                self.agc_peak[p] = peak

        # Clip block and count
        clipped = [word == ADC_MIN or word == ADC_MAX for word in adc]
        self.clip_event = any(clipped)
        hold = CLIP_WINDOW + cfg.clip_hold
        self.clip_block = [hold if c else max(b - 1, 0) for c, b in zip(clipped, self.clip_block)]
        if self.clip_event:
            self.clip_count = [min(n + c, COUNT_MAX) for n, c in zip(self.clip_count, clipped)]

    # Sequencer: state held in window T+1
    def _sequence(self, T, cfg, lpi, data_start):
        state = self.state
        following = state
        if state == IDLE:
            if cfg.start:
                following = AGC
        elif AGC <= state <= DFE:
            duration = (cfg.dur_agc, cfg.dur_echo, cfg.dur_ffe, cfg.dur_next, cfg.dur_dfe)[state - AGC]
            if self.count + 1 >= max(duration, 1):
                following = state + 1
        elif state == EXPORT:
            if data_start:
                following = DATA
                self.announce = T
                self.switch_index = [T + ANNOUNCE_LEAD - LAT_OUT - cfg.skew[p] for p in range(PAIRS)]
        elif state == DATA:
            if lpi:
                following = QUIET
        elif state == QUIET:
            if not lpi:
                following = REFRESH
        elif state == REFRESH:
            if self.count + 1 >= max(cfg.dur_refresh, 1):
                following = DATA
        self.state_last = state
        self.count = 0 if following != state else self.count + 1
        self.state = following

    # Deskew, pair map and polarity for the output held in window T+1
    def _output(self, T, cfg):
        window = T + 1
        skew = cfg.skew
        self.out_valid = window >= LAT_OUT + max(skew)
        if not self.out_valid:
            self.out_soft = [0] * PAIRS
            self.out_dec = [0] * PAIRS
            self.out_erasure = [0] * PAIRS
            return
        for lane in range(PAIRS):
            p = cfg.pair_map[lane]
            n = window - LAT_OUT - skew[p]
            soft = int(self.soft.data[p, n & (RING - 1)])
            dec = int(self.dec.data[p, n & (RING - 1)])
            if cfg.polarity[lane]:
                soft = min(-soft, 8191)
                dec = -dec
            self.out_soft[lane] = soft
            self.out_dec[lane] = dec
            self.out_erasure[lane] = int(self.erasure.data[p, n & (RING - 1)])

    def _debug(self, T):
        loops = {
            "state": self.state,
            "gain": [acc >> 8 for acc in self.gain_acc],
            "gain_acc": self.gain_acc,
            "w": [sat(acc >> 4, EST_W) for acc in self.blw_acc],
            "blw_acc": self.blw_acc,
            "phi": self.phi,
            "integ": self.integ,
            "clip_block": self.clip_block,
            "mse_acc": self.mse_acc,
            "q": self.q_eff,
        }
        return Debug(self, T, loops)


class Debug(dict):
    """Internal streams held in one window.

    Stream values are looked up on first use, so they must be read within a
    few hundred windows of the step that returned them.
    """

    STREAMS = {
        "ec": ("ec", 4), "nx": ("nx", 4), "xf": ("xf", 6), "s": ("s", 8),
        "e": ("e", 9), "v": ("v", 9), "x": ("x", 9), "a": ("a", 9), "mode": ("mode", 9),
        "qualify": ("qualify", 9), "impulse": ("impulse", 9), "soft": ("soft", 9),
        "dec": ("dec", 9),
    }

    def __init__(self, model, window, loops):
        super().__init__(loops)
        self["window"] = window
        self._model = model

    def __missing__(self, key):
        if key == "est":
            value = self["ec"] + self["nx"].reshape(PAIRS, 3).sum(axis=1)
            self[key] = value
            return value
        ring, age = self.STREAMS[key]
        value = getattr(self._model, ring)[self["window"] - age].copy()
        self[key] = value
        return value


class _Status(dict):
    def __init__(self, state, pga, phi, mse_acc, mse_shift, clip_count, impulse_count, gain_acc):
        super().__init__()
        self.raw = (mse_acc, mse_shift, clip_count, impulse_count, gain_acc)
        self["state"] = state
        self["export_ready"] = int(state == EXPORT)
        self["dp_ready"] = 1
        self["data_mode"] = int(state >= DATA)
        self["pga"] = pga
        self["phase_code"] = (phi >> 14) & 0x3FF

    def __missing__(self, key):
        mse_acc, mse_shift, clip_count, impulse_count, gain_acc = self.raw
        if key == "mse":
            return tuple(min(int(a) >> mse_shift, 0xFFFF_FFFF) for a in mse_acc)
        if key == "clip_count":
            return tuple(int(c) for c in clip_count)
        if key == "impulse_count":
            return tuple(int(c) for c in impulse_count)
        if key == "gain":
            return tuple(int(g) >> 8 for g in gain_acc)
        raise KeyError(key)
