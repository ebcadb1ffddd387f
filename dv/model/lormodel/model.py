"""Bit-exact transaction model of the Lorient-EC datapath, one window per step."""

from collections import deque
from dataclasses import dataclass, field

import numpy as np

from .align import SETTLE_UNIT, Aligner, follow_scale
from .config import (IRQ_CLIP, IRQ_DATA_MODE, IRQ_DIAG_DONE, IRQ_EXPORT_READY, IRQ_IMPULSE,
                     IRQ_LINE_BLOCK, IRQ_MSE_ALARM, IRQ_RESTART, IRQ_RETRAIN, IRQ_STATE)
from .fixed import rnd_array, rs, sat, sat_array, wrap
from .follower import FFE_DELAY, OUTPUT_DELAY, Follower
from .history import Line, Ring
from .lms import GROUPS, Bank, build_plans, enable_table, gain_exponents, update
from .monitor import SNR_RESET, Search, snr
from .output import PLACEHOLDER, OutputSide, map_lanes
from .realign import TransmitLines, close_gap
from .slicer import DFE_FRACTION, slice_data, slice_residual, slice_training
from .timing import TimingLoop, acquisition_detector, detector
from .slots import DFE_TAPS, FFE_MAIN, FFE_PRECURSOR, FFE_TAPS, PAIRS, TAPS_PER_LANE, Sizes
from .window import carried_by, plan_access, register_word

# Sequencer states
IDLE, AGC, ECHO, FFE, NEXT, DFE, EXPORT, DATA, QUIET, REFRESH = range(10)
STATE_NAMES = ("idle", "agc", "echo", "ffe", "next", "dfe", "export", "data", "quiet", "refresh")

# Slicer modes
RESIDUAL, TRAINING, DATAMODE = range(3)

# Group numbers, in GROUP_* register order
CANCELLER_GROUPS = (0, 1, 2)
G_DFE = 4

GUARD = 8
EST_W = 27
TAIL_SHIFT = 2
NEXT_SHIFT = 2
FFE_MAIN_VALUE = 4096
# PAM-2 training level in stated DFE units, a quarter soft unit each
DFE_CURSOR_VALUE = 512 << 2

LAT_ERR = 9
ANNOUNCE_LEAD = 32
# Index to PCS output at a FIFO depth of 0; the nominal depth is SKEW + 1
LAT_OUT = 11
SWITCH_WINDOW = 24
# Data windows after the announcement in which the follower takes no crossing
CROSS_SETTLE = 64
CLIP_WINDOW = 24
AGC_BLOCK = 256
# Shortest AGC state after a start-up restart, so the walk back of the line is
# done before the first echo update reads it
RESTART_AGC_WINDOWS = 19

ADC_MIN = -1024
ADC_MAX = 1023
GAIN_RESET = 128 << 8
GAIN_ACC_MAX = (1 << 24) - 1
MSE_ACC_MAX = (1 << 40) - 1
COUNT_MAX = 0xFFFF
STATE_COUNT_MAX = (1 << 20) - 1
TIMER_MAX = 0xFFFF

# FFE input with three fraction bits and a gain of 20 bits (12 fraction bits)
INPUT_W = 13
GAIN_DROP = 4
INPUT_SHIFT = 13
SOFT_SHIFT = 12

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
    rx_second_valid: bool = False
    rx_second_soft: list = None
    rx_second_dec: list = None
    rx_second_erasure: list = None
    phase_acquired: int = 0
    realign: object = None
    debug: dict = field(default_factory=dict, repr=False)

    def __getitem__(self, name):
        return getattr(self, name)

    @property
    def rx_symbols(self):
        """Symbols read in this window, one per valid pulse, as (soft, dec, erasure) per lane."""
        symbols = []
        if self.rx_valid:
            symbols.append((self.rx_soft, self.rx_dec, self.rx_erasure))
        if self.rx_second_valid:
            symbols.append((self.rx_second_soft, self.rx_second_dec, self.rx_second_erasure))
        return symbols


def _depths(skew, align):
    """Deskew FIFO depth of every pair, SKEW + 1 - a_p."""
    return [d + 1 - a for d, a in zip(skew, align)]


def _below(mse, threshold):
    """Every pair below the threshold, where a threshold of 0 always passes."""
    return threshold == 0 or all(m < threshold for m in mse)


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
        # First windows of the clear rounds still due, one per restart
        self.clear_rounds = set()
        self.pinned_pair = self.cfg.settings().ref_pair
        self.window_writes = {}
        self.window_reads = {}

        self.lines = TransmitLines(size.tx_depth)
        self.xf_line = Line(PAIRS, FFE_TAPS + 8)
        self.adc = Ring(PAIRS, RING)
        self.ec = Ring(PAIRS, RING)
        self.nx = Ring(3 * PAIRS, RING)
        self.xf = Ring(PAIRS, RING)
        self.s = Ring(PAIRS, RING)
        # Slicer results share one array so that a window's results are stored at once
        self.slicer = np.zeros((len(SLICER_STREAMS), PAIRS, RING), dtype=np.int64)
        self.slicer[SLICER_STREAMS.index("a")] = 1
        # Decision history register a(n-1) .. a(n-24), and its value as read for each index
        self.history = np.ones((PAIRS, DFE_TAPS), dtype=np.int64)
        self.history_read = np.ones((PAIRS, RING, DFE_TAPS), dtype=np.int64)
        for number, name in enumerate(SLICER_STREAMS):
            setattr(self, name, Ring(PAIRS, RING, data=self.slicer[number]))
        self.erasure = Ring(PAIRS, RING)
        self.plans = build_plans(self.bank, size, self.lines.words.buf.shape[1],
                                 self.xf_line.buf.shape[1], RING, AGGRESSOR)

        # Loop state held in the current window
        self.gain_acc = [GAIN_RESET] * PAIRS
        self.follow_copy()
        self.blw_acc = [0] * PAIRS
        self.blw_acc_last = [0] * PAIRS
        self.timing = TimingLoop()
        self.pga = [32] * PAIRS
        self.agc_peak = [0] * PAIRS
        self.clip_block = [0] * PAIRS
        self.clip_count = [0] * PAIRS
        self.impulse_count = [0] * PAIRS
        self.mse_acc = [0] * PAIRS
        self.q_list = [False] * PAIRS
        self.q_eff = np.zeros(PAIRS, dtype=bool)
        self.realign_block = False
        self.align_block = [False] * PAIRS

        self.agc_count = 0

        self.state = IDLE
        self.count = 0
        self.restart_agc = False
        self.state_last = IDLE
        self.announce = None
        self.switch_index = [None] * PAIRS
        self.clip_event = False
        self.events = 0
        self.restart_window = None
        self.alarm_timer = [0] * PAIRS
        self.mse_alarm = (0,) * PAIRS
        self.restart_count = 0
        self.retrain_count = 0
        self.snr = (SNR_RESET,) * PAIRS
        self.search = None
        self.diag = (0, 0, 0)

        self.follower = Follower()
        # b[T-1] and b[T-2], the range block of the last two windows
        self.line_block = False
        self.line_block_last = False
        self.aligner = Aligner()
        self.realignments = []
        self.output_side = OutputSide()
        self.out_valid = False
        self.out_soft = [0] * PAIRS
        self.out_dec = [0] * PAIRS
        self.out_erasure = [0] * PAIRS
        self.status = self._snapshot(self.cfg.settings())

    def follow_copy(self):
        """Takes the registers into the copy that the edge before window 0 loads
        the gain from. The datapath does so in every cycle while STATUS.DP_READY
        is low, and reset() does so once, so a caller that writes a register in
        datapath reset calls this after the write."""
        self.gain_init_start = self.cfg.settings().gain_init

    # Timing loop state, as tests and scripts name it
    @property
    def phi(self):
        return self.timing.phi

    @phi.setter
    def phi(self, value):
        self.timing.phi = value

    @property
    def integ(self):
        return self.timing.integ

    @integ.setter
    def integ(self, value):
        self.timing.integ = value

    @property
    def ted_released(self):
        return self.timing.released

    # Coefficient access
    def coefficients(self, landed=False):
        """Full registers as held in the window after the last one stepped.

        With landed=True the updates read in the last window are included too.
        """
        flat = self.bank.flat.copy()
        for land, index, values in self.pending:
            if land <= self.window:
                flat[index] = values
        views = {group: self.bank.view(group, flat) for group in GROUPS}
        # A moving pair skips its write-backs after the move edge
        moves = [move for move in self.aligner.due(self.window) if move.step]
        moved = [(move.pair, *self.aligner.moved(move, views["ffe"][move.pair],
                                                 views["dfe"][move.pair],
                                                 FFE_MAIN_VALUE << GUARD, DFE_CURSOR_VALUE << GUARD))
                 for move in moves]
        for land, index, values in self.pending:
            if landed and land > self.window:
                flat[index] = values
        for pair, ffe, dfe in moved:
            views["ffe"][pair] = ffe
            views["dfe"][pair] = dfe
        ref_pair = self.cfg.settings().ref_pair
        if ref_pair != self.pinned_pair:
            views["ffe"][ref_pair, FFE_PRECURSOR] = 0
        return views

    def coef_request(self, addr, write, wdata=0, window=None, slot=0, strobe=0xF,
                     pair_map=None, ref_pair=None):
        """Serves one coefficient window access as lor_csr and lor_lms do.

        Cycle A is the first access cycle of the APB transfer, slot `slot` of
        window `window` (the window to be stepped next when omitted). ref_pair
        is CTRL.REF_PAIR of the register in cycle A, and pair_map gives the
        PAIR_MAP lanes of the configuration copy held in the window of cycle A.
        Both default to the model's register copy. Returns a CoefAccess:
        done_window and done_slot give the cycle in which PREADY completes the
        transfer, err the PSLVERR answer. An unmapped address or a
        partial-strobe write completes in A, a write to a fixed or pinned FFE
        tap in A + 2.

        The tap is served in cycle M, the first cycle from A + 3 on whose round
        cycle is the tap's, and a read completes in M + 2, a write in M + 3.
        A read returns the register held in the window of
        M, which is in access.rdata once the model has stepped that window.
        A write replaces the tap's write-back of that slot whatever the group
        enable, freeze, qualify or restart clear, so the value is visible to
        the datapath two windows after the window of M and the tap's next
        update starts from it. The request may be made up to the step of the
        window of M, or right after it. reset() drops every access still
        waiting, which lor_csr answers with PSLVERR.
        """
        settings = self.cfg.settings()
        window = self.window if window is None else window
        access = plan_access(addr, write, wdata, window, slot, self.size,
                             settings.pair_map if pair_map is None else pair_map,
                             settings.ref_pair if ref_pair is None else ref_pair, strobe)
        if access.err:
            return access
        target_window = access.slot_window
        if target_window < self.window - 1:
            raise ValueError(f"window {target_window} of the access has already passed")
        if target_window == self.window - 1:
            self._serve_late(access)
        elif write:
            self.window_writes.setdefault(target_window, []).append(access)
        else:
            self.window_reads.setdefault(target_window, []).append(access)
        return access

    def _flat_index(self, target):
        return self.bank.index(target.group, target.row, target.column)

    def _read_word(self, target):
        if target.pinned and target.column != FFE_MAIN:
            return 0
        return register_word(self.bank.flat[self._flat_index(target)])

    # An access whose window was stepped already: the bank still holds that
    # window's registers and its write-back is still pending
    def _serve_late(self, access):
        if not access.write:
            access.rdata = self._read_word(access.target)
            return
        if self._carried(access):
            return
        index = self._flat_index(access.target)
        plan = self.plans[access.slot_window & 3]
        land = access.slot_window + 2
        for entry_land, entry_index, values in self.pending:
            if entry_land == land and entry_index is plan.index:
                values[plan.position[index]] = access.value
                return
        self.pending.append((land, np.array([index]), np.array([access.value])))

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
        status = _Status(self.state, tuple(self.pga), self._phase_code(cfg), self.mse_acc,
                         cfg.mse_shift, self.clip_count, self.impulse_count, self.gain_acc)
        search = self.search
        status.update(
            phase_acquired=int(self.follower.acquired),
            line_block=int(self.line_block),
            line_offset=self.lines.offset,
            freq_locked=int(self.timing.freq_locked(cfg)),
            gear=self.timing.gear,
            align=self.aligner.align,
            align_done=int(self.aligner.done),
            diag_busy=int(bool(search and search.busy(self.window))),
            mse_alarm=self.mse_alarm,
            restart_count=self.restart_count,
            retrain_count=self.retrain_count,
            snr=self.snr,
            diag_tap=self.diag[0],
            diag_amplitude=self.diag[1],
            diag_distance=self.diag[2],
        )
        return status

    def _phase_code(self, cfg):
        if cfg.role_master:
            return self.follower.code
        return (self.phi >> 14) & 0x3FF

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
        # sequencer is already idle there. That edge still sees the copy from
        # before STATUS.DP_READY rose, not the copy of window 0.
        if T == 0:
            self.gain_acc = [self.gain_init_start << 8] * PAIRS

        # Ports held in window T
        self.status = self._snapshot(cfg)
        irq_bits = self.events | (IRQ_CLIP if self.clip_event else 0)
        self.events = 0
        if state == EXPORT and self.state_last != EXPORT:
            irq_bits |= IRQ_EXPORT_READY
        if state == DATA and self.state_last == EXPORT:
            irq_bits |= IRQ_DATA_MODE
        if state != self.state_last:
            irq_bits |= IRQ_STATE
        if T == self.restart_window:
            irq_bits |= IRQ_RESTART
        if self.search and T == self.search.last_window + 1:
            irq_bits |= IRQ_DIAG_DONE
        if self.line_block and not self.line_block_last:
            irq_bits |= IRQ_LINE_BLOCK
        if irq_bits:
            self.cfg.raise_irq(irq_bits)

        # Diagnostics start, ignored while a search is busy
        if self.cfg.take_diag_start() and not (self.search and self.search.busy(T)):
            self.search = Search(self.size, T, cfg.diag_pair, cfg.diag_first_tap,
                                 cfg.diag_tap_length, TAIL_SHIFT, self.lines.offset)
        out = StepOut(
            pga=list(self.pga),
            phase_code=self._phase_code(cfg),
            role_master=cfg.role_master,
            seq_state=state,
            tx_mode=_tx_mode(state),
            rx_valid=self.out_valid,
            rx_soft=list(self.out_soft),
            rx_dec=list(self.out_dec),
            rx_erasure=list(self.out_erasure),
            irq=self.cfg.irq,
            phase_acquired=int(self.follower.acquired),
            realign=self._realignment_held(T),
        )
        self._second_read(out, cfg)

        # Updates read in window T-2 land now
        dfe_taps_last = self.dfe >> GUARD
        # No write-back may land at the edge that moves the lines
        if any(r.shift_window == T for r in self.realignments):
            if any(land == T for land, _, _ in self.pending):
                raise RuntimeError(f"write-back at the line move edge into window {T}")
        while self.pending and self.pending[0][0] <= T:
            _, index, values = self.pending.popleft()
            self.bank.flat[index] = values
        if cfg.ref_pair != self.pinned_pair:
            self._pin_precursor(cfg.ref_pair)
        # Keep what the Q block and the output side still need
        self.realignments = [r for r in self.realignments if not r.done(T)]
        self._move_ffe(T)
        align = self.aligner.align
        align_done = int(self.aligner.done)
        for access in self.window_reads.pop(T, ()):
            access.rdata = self._read_word(access.target)
        if self.search:
            self.search.visit(T, self.ec_head, self.ec_tail)
            if T == self.search.last_window:
                self.diag = self.search.results()

        # Inputs of word T
        adc = [wrap(int(word), 11) for word in adc]
        tx = [wrap(int(word), 10) for word in tx]
        self.lines.take(self.follower.whole, tx)
        self.adc[T] = adc

        self._cancel(T)
        self._equalize(T)
        self._junction(T, cfg)
        self._slice(T, cfg, dfe_taps_last)
        self.q_eff = self._qualify(T)
        self._align(T, cfg)
        out.debug = self._debug(T)
        out.debug["align"] = align
        out.debug["align_done"] = align_done
        self._adapt(T, cfg)
        self._loops(T, cfg, adc)
        out.debug["ted"] = self.timing.ted
        self._sequence(T, cfg, bool(lpi), bool(data_start), align)
        self._output(T, cfg, align)
        self.lines.advance()

        self.window = T + 1
        return out

    # Echo and NEXT estimates of index T, held in window T+4
    def _cancel(self, T):
        size = self.size
        line = self.lines.recent(size.ec_taps)
        head = np.einsum("ij,ij->i", (self.ec_head >> GUARD)[:, ::-1], line[:, size.ec_tail:])
        tail = np.einsum("ij,ij->i", (self.ec_tail >> GUARD)[:, ::-1], line[:, :size.ec_tail])
        self.ec[T] = sat_array(head + (tail << TAIL_SHIFT), EST_W)
        near = self.lines.recent(size.next_taps)[AGGRESSOR]
        nx = np.einsum("ij,ij->i", (self.next >> GUARD)[:, ::-1], near) << NEXT_SHIFT
        self.nx[T] = sat_array(nx, EST_W)

    # FFE output of index T-6, held in window T+2
    def _equalize(self, T):
        taps = (self.ffe >> GUARD)[:, ::-1]
        y = np.einsum("ij,ij->i", taps, self.xf_line.recent(FFE_TAPS))
        self.s[T - 6] = sat_array(rnd_array(y, SOFT_SHIFT), 14)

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
                g = self.gain_acc[p] >> GAIN_DROP
                xf.append(sat((r4 * g + (1 << (INPUT_SHIFT - 1))) >> INPUT_SHIFT, INPUT_W))
        self.xf[n] = xf
        self.xf_line.push(xf)
        if any(not r.forward and T + 1 == r.window + FFE_DELAY for r in self.realignments):
            close_gap(self.xf_line)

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
        history = self.history
        self.history_read[:, n & (RING - 1)] = history
        if TRAINING in modes:
            dfe_sum = np.einsum("ij,ij->i", dfe_taps, history).tolist()
        if DATAMODE in modes:
            rebuild_sum = np.einsum("ij,ij->i", dfe_taps, self.x.gather(past)).tolist()
        s_all = self.s[n].tolist() if n >= 0 else [0] * PAIRS
        threshold = cfg.impulse_threshold
        rows = [[0] * PAIRS for _ in SLICER_STREAMS]
        for p in range(PAIRS):
            s = s_all[p]
            mode = modes[p]
            # History shifts in training, holds in data mode and is all +1 in residual mode
            if mode == RESIDUAL:
                e, v, x, soft, dec = slice_residual(s)
                history[p] = 1
                self.history_read[p, n & (RING - 1)] = 1
            elif mode == TRAINING:
                e, v, x, soft, dec, a = slice_training(s, dfe_sum[p])
                history[p, 1:] = history[p, :-1].copy()
                history[p, 0] = a
            else:
                e, v, x, soft, dec = slice_data(s, rebuild_sum[p])
            a = int(history[p, 0])
            # The impulse test only applies where the error is small by design
            impulse = n >= 0 and mode != RESIDUAL and threshold != 0 and abs(e) >= threshold
            qualify = n >= 0 and not impulse and (mode != RESIDUAL or self.state == ECHO)
            start = self.switch_index[p]
            if start is not None and start <= n < start + SWITCH_WINDOW:
                qualify = False
            for row, value in zip(rows, (e, v, x, a, soft, dec, qualify, impulse, mode)):
                row[p] = value
        self.slicer[:, :, n & (RING - 1)] = rows

        # A retrain keeps the switch window, and the first export window after the
        # announcement is its last one
        if self.state == EXPORT and self.announce is not None and T > self.announce:
            self.switch_index = [None] * PAIRS

    # Effective qualify Q[T] for the error of index T-9
    def _qualify(self, T):
        if self.state in (QUIET, REFRESH):
            self.q_list = [False] * PAIRS
        else:
            own = self.qualify[T - LAT_ERR].tolist()
            self.q_list = [bool(o) and b == 0 for o, b in zip(own, self.clip_block)]
        self.realign_block = any(r.blocks(T) for r in self.realignments)
        if self.realign_block:
            self.q_list = [False] * PAIRS
        self.align_block = [self.aligner.blocks(p, T) for p in range(PAIRS)]
        self.q_list = [q and not moving for q, moving in zip(self.q_list, self.align_block)]
        return np.array(self.q_list)

    # Alignment check on the values held in window T, ahead of the loop updates
    def _align(self, T, cfg):
        aligner = self.aligner
        settings = cfg.align
        # A loop without a hold level is never held
        released = cfg.ted_hold_level == 0 or self.ted_released
        locked = bool(self.status["freq_locked"])
        if cfg.role_master:
            settled = bool(self.follower.acquired)
        else:
            settled = released and locked and aligner.settle >= settings.settle * SETTLE_UNIT
        precursor = (self.ffe[:, FFE_PRECURSOR] >> GUARD).tolist()
        postcursor = (self.ffe[:, FFE_MAIN + 1] >> GUARD).tolist()
        tap_one = (self.dfe[:, 0] >> GUARD).tolist()
        aligner.check(T, settings, self.state, cfg.ref_pair, settled, precursor, postcursor,
                      self.status["mse"], tap_one, DFE_CURSOR_VALUE)
        aligner.advance(T, self.state, self._loop_on(cfg.start_ted) and released and locked)
        aligner.land(T)

    # A new reference pair loses its stored precursor in the first window that
    # holds it. Pending write-backs of the phase still carry the old value, so
    # they are cleared as well.
    def _pin_precursor(self, pair):
        self.pinned_pair = pair
        index = self.bank.index("ffe", pair, FFE_PRECURSOR)
        self.bank.flat[index] = 0
        for _, indices, values in self.pending:
            values[indices == index] = 0

    # FFE and DFE move or return of the pairs whose moved set the lanes read from window T
    def _move_ffe(self, T):
        for move in self.aligner.due(T):
            if not move.step:
                continue
            p = move.pair
            if move.step < 0:
                self.aligner.save(p, self.ffe[p], self.dfe[p])
            self.ffe[p], self.dfe[p] = self.aligner.moved(move, self.ffe[p], self.dfe[p],
                                                          FFE_MAIN_VALUE << GUARD,
                                                          DFE_CURSOR_VALUE << GUARD)
            # DFE tap 1 follows the gain from here, which the block keeps at its value
            # of window T_d + 1
            if move.step < 0:
                self.aligner.start_follow(p, self.gain_acc[p] >> 8)
            # Write-backs still pending for the pair are skipped updates that hold
            # the registers from before the move
            taps = {self.bank.index("ffe", p, k) for k in range(FFE_TAPS)}
            taps |= {self.bank.index("dfe", p, k) for k in range(DFE_TAPS)}
            for land, index, values in self.pending:
                if land > T:
                    for position, flat in enumerate(index.tolist()):
                        if flat in taps:
                            values[position] = self.bank.flat[flat]

    # LMS engine, window T: taps of round phase T mod 4
    def _adapt(self, T, cfg):
        plan = self.plans[T & 3]
        values = self._update(T, cfg, plan)

        # After a move by -1, DFE tap 1 follows the gain in eighths at its write-back
        active = self.state <= DFE and not cfg.groups[G_DFE].freeze
        directions = self.aligner.follow_gain(T, [acc >> 8 for acc in self.gain_acc], active)
        if any(directions):
            if values is None:
                values = self.bank.flat[plan.index].copy()
            for p, direction in enumerate(directions):
                if direction:
                    position = plan.position[self.bank.index("dfe", p, 0)]
                    scaled = follow_scale(int(values[position]), direction)
                    values[position] = min(max(scaled, plan.low[position]), plan.high[position])

        # Restart clear, keeping the reference pair's pinned precursor
        if any(first <= T < first + 4 for first in self.clear_rounds):
            old = self.bank.flat[plan.index]
            pinned = plan.precursor & (plan.pair == cfg.ref_pair)
            values = np.where(pinned, old if values is None else values, 0)

        # Window writes own their slot's write-back
        writes = [access for access in self.window_writes.pop(T, ()) if not self._carried(access)]
        if writes:
            if values is None:
                values = self.bank.flat[plan.index].copy()
            for access in writes:
                values[plan.position[self._flat_index(access.target)]] = access.value

        if values is not None:
            self.pending.append((T + 2, plan.index, values))

    def _update(self, T, cfg, plan):
        q = self.q_eff
        if not q.any():
            return None
        settings = [self._group(cfg, number) for number in range(5)]
        enabled = np.array([entry[0] for entry in settings])
        if not enabled.any():
            return None
        shift = np.array([entry[1] for entry in settings], dtype=np.int64)
        leak = np.array([entry[2] for entry in settings], dtype=np.int64)

        n = T - LAT_ERR
        history_index = (plan.dfe_rows + (n & (RING - 1))) * DFE_TAPS + plan.dfe_columns
        regressor = np.concatenate((
            self.lines.gather(plan.tx_offset),
            self.xf_line.buf.ravel()[plan.xf_offset + self.xf_line.head],
            self.history_read.ravel()[history_index] << DFE_FRACTION,
        ))
        table = enable_table(enabled, q, cfg.ref_pair)
        exponent = gain_exponents([acc >> 8 for acc in self.gain_acc])
        return update(plan, self.bank.flat, self.e[n], table, shift, leak, regressor, exponent)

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
            self.gain_acc = [min(max(g - rs(e[p] * v[p], shift), 0), GAIN_ACC_MAX) if q[p] else g
                             for p, g in enumerate(self.gain_acc)]
        if self._loop_on(cfg.start_blw):
            shift = cfg.blw_shift
            self.blw_acc = [sat(w + (e[p] << shift), 32) if q[p] else w
                            for p, w in enumerate(self.blw_acc)]

        # First-precursor detector on the reference pair
        r = cfg.ref_pair
        slot = n & (RING - 1)
        e_last = int(self.e.data[r, (n - 1) & (RING - 1)])
        # The rebuilt x runs away after one decision error when the precoder taps
        # are not minimum phase, so data mode correlates with the unreduced decision
        data_mode = int(self.mode.data[r, slot]) == DATAMODE
        symbol = int((self.v if data_mode else self.x).data[r, slot])
        enabled = self._loop_on(cfg.start_ted)
        # Slave-role frequency acquisition on the echo state's residual, before the release
        acquiring = (not cfg.role_master and self.state == ECHO and cfg.ted_freq_start != 0
                     and self.count >= cfg.ted_freq_start and not self.timing.released)
        if acquiring:
            e_before = int(self.e.data[r, (n - 2) & (RING - 1)])
            ted = acquisition_detector(int(self.e.data[r, slot]), e_last, e_before)
        else:
            ted = detector(cfg.ted_target, data_mode, symbol, e_last)
        # A crossing out of the line-offset range is blocked, with the integrator held
        self.line_block_last = self.line_block
        self.line_block = self.follower.blocked(self.timing.phi, cfg.ted_slew, cfg.ted_deadband,
                                                enabled, cfg.role_master)
        phi = self.timing.step(cfg, ted, enabled, q[r], self.status["mse"][r], self.follower,
                               self.line_block, acquiring)
        # The follower tracks phi whenever the loop is enabled, held or not
        realignment = self.follower.step(T, phi, cfg.ted_slew, cfg.ted_deadband, cfg.ted_acquire,
                                         enabled, cfg.role_master,
                                         self._crossing_inhibited(T, cfg),
                                         self.timing.running, self.timing.searched)
        if realignment:
            self.realignments.append(realignment)

        # Monitor, skipping the errors that a realignment keeps from the loops
        if AGC <= self.state <= DATA and n >= 0 and not self.realign_block:
            shift = cfg.mse_shift
            moving = self.align_block
            self.mse_acc = [a if moving[p] else min(a - (a >> shift) + e[p] * e[p], MSE_ACC_MAX)
                            for p, a in enumerate(self.mse_acc)]
            impulse = [0 if block else i for block, i in zip(moving, self.impulse[n].tolist())]
            if any(impulse):
                self.impulse_count = [min(c + i, COUNT_MAX)
                                      for c, i in zip(self.impulse_count, impulse)]
                self.events |= IRQ_IMPULSE

        # AGC, one decision per block of 256 windows in the state
        if self.state == AGC:
            block_end = self.agc_count == AGC_BLOCK - 1
            self.agc_count = (self.agc_count + 1) % AGC_BLOCK
            for p in range(PAIRS):
                peak = max(self.agc_peak[p], abs(adc[p]))
                if block_end:
                    if peak >= cfg.agc_high:
                        self.pga[p] = max(self.pga[p] - 1, 0)
                    elif peak < cfg.agc_low:
                        self.pga[p] = min(self.pga[p] + 1, 63)
                    peak = 0
                self.agc_peak[p] = peak
        else:
            self.agc_count = 0
            self.agc_peak = [0] * PAIRS

        # Restart clear of the front end and timing loop at the end of the restart window
        if T == self.restart_window:
            self.gain_acc = [cfg.gain_init << 8] * PAIRS
            self.blw_acc = [0] * PAIRS
            self.pga = [32] * PAIRS
            self.agc_count = 0
            self.agc_peak = [0] * PAIRS
            self.timing.clear()
            self.follower.restart()
            self.aligner.restart(T)

        # Clip block and count
        clipped = [word == ADC_MIN or word == ADC_MAX for word in adc]
        self.clip_event = any(clipped)
        hold = CLIP_WINDOW + cfg.clip_hold
        self.clip_block = [hold if c else max(b - 1, 0) for c, b in zip(clipped, self.clip_block)]
        if self.clip_event:
            self.clip_count = [min(n + c, COUNT_MAX) for n, c in zip(self.clip_count, clipped)]

    # Sequencer: state held in window T+1
    def _sequence(self, T, cfg, lpi, data_start, align):
        state = self.state
        following = state
        mse = self.status["mse"]
        trusted = self.count + 1 >= 1 << (cfg.mse_shift + 2)
        fired = self._alarm(cfg, mse, cfg.alarm_enable and state == DATA and trusted)

        # A blocked crossing before data starts again from a nominal line, whatever
        # else this edge would do
        if self.line_block and AGC <= state <= EXPORT:
            following = AGC
            self._restart(T)
        elif state == IDLE:
            if cfg.start:
                following = AGC
        elif state == AGC:
            floor = RESTART_AGC_WINDOWS if self.restart_agc else 1
            if self.count + 1 >= max(cfg.dur_agc, floor):
                following = ECHO
        elif ECHO <= state <= DFE:
            duration = (cfg.dur_echo, cfg.dur_ffe, cfg.dur_next, cfg.dur_dfe)[state - ECHO]
            threshold = cfg.mse_threshold[state - ECHO]
            converged = threshold != 0 and trusted and _below(mse, threshold)
            ends = self.count + 1 >= max(duration, 1) or converged
            # The DFE state waits for every move and return to land and for the
            # gain following to end, with its counter running on
            if state == DFE and not self.aligner.quiet:
                ends = False
            if ends:
                following = state + 1
                # An average that has not run for S windows in this phase still
                # holds the residual-mode error of the earlier ones, so it is not checked
                if state == DFE and trusted and not _below(mse, cfg.mse_threshold[-1]):
                    following = AGC
                    self._restart(T)
        elif state == EXPORT:
            if data_start:
                following = DATA
                self.announce = T
                self.switch_index = [T + ANNOUNCE_LEAD - LAT_OUT - depth
                                     for depth in _depths(cfg.skew, align)]
        elif state == DATA:
            if lpi:
                following = QUIET
            elif any(fired):
                following = cfg.retrain_state if AGC <= cfg.retrain_state <= DFE else ECHO
                self.retrain_count = min(self.retrain_count + 1, COUNT_MAX)
                self.mse_alarm = tuple(int(bit) for bit in fired)
                self.events |= IRQ_MSE_ALARM | IRQ_RETRAIN
        elif state == QUIET:
            if not lpi:
                following = REFRESH
        elif state == REFRESH:
            if self.count + 1 >= max(cfg.dur_refresh, 1):
                following = DATA
        self.state_last = state
        # A restart window begins a new AGC state, also from AGC
        restarted = self.restart_window == T + 1
        self.restart_agc = restarted or (self.restart_agc and following == AGC)
        self.count = 0 if following != state or restarted else min(self.count + 1, STATE_COUNT_MAX)
        self.state = following
        self.snr = tuple(snr(m) for m in mse)

    def _restart(self, T):
        """Makes window T + 1 a start-up restart window."""
        self.restart_window = T + 1
        self.clear_rounds = {first for first in self.clear_rounds if first + 4 > T}
        self.clear_rounds.add((T + 4) // 4 * 4 + 4)
        self.restart_count = min(self.restart_count + 1, COUNT_MAX)

    # MSE alarm timers. Returns the pairs that fire in this window.
    def _alarm(self, cfg, mse, armed):
        above = [armed and m > cfg.alarm_threshold for m in mse]
        holdoff = max(cfg.alarm_holdoff, 1)
        fired = [high and timer + 1 >= holdoff for high, timer in zip(above, self.alarm_timer)]
        self.alarm_timer = [min(timer + 1, TIMER_MAX) if high else 0
                            for high, timer in zip(above, self.alarm_timer)]
        return fired

    # Deskew, pair map and polarity for the output held in window T+1
    def _output(self, T, cfg, align):
        n = T - LAT_ERR
        entries = []
        if n >= 0:
            entry = np.array([self.soft[n], self.dec[n], self.erasure[n]])
            entries = [entry]
            for realignment in self.realignments:
                if T == realignment.window + OUTPUT_DELAY:
                    placeholder = np.array([[value] * PAIRS for value in PLACEHOLDER])
                    entries = [] if realignment.forward else [placeholder, entry]
        side = self.output_side
        side.edge(entries, _depths(cfg.skew, align))
        self.out_valid = side.first is not None
        if self.out_valid:
            self.out_soft, self.out_dec, self.out_erasure = map_lanes(side.first, cfg.pair_map,
                                                                       cfg.polarity)

    # Second read at the edge that ends slot 0, with the pair map held in its own window
    def _second_read(self, out, cfg):
        second = self.output_side.second
        self.output_side.second = None
        if second is None:
            out.rx_second_soft = list(out.rx_soft)
            out.rx_second_dec = list(out.rx_dec)
            out.rx_second_erasure = list(out.rx_erasure)
            return
        out.rx_second_valid = True
        lanes = map_lanes(second, cfg.pair_map, cfg.polarity)
        self.out_soft, self.out_dec, self.out_erasure = lanes
        out.rx_second_soft = list(self.out_soft)
        out.rx_second_dec = list(self.out_dec)
        out.rx_second_erasure = list(self.out_erasure)

    # Realignments
    def _realignment_held(self, T):
        for realignment in reversed(self.realignments):
            if realignment.window == T:
                return realignment
        return None

    def _crossing_inhibited(self, T, cfg):
        """The follower waits at the boundary around the data switch, during a search or a freeze."""
        switching = self.state == EXPORT or (
            self.announce is not None and self.announce < T <= self.announce + CROSS_SETTLE)
        searching = self.search is not None and self.search.busy(T)
        frozen = any(cfg.groups[number].freeze for number in CANCELLER_GROUPS)
        return switching or searching or frozen

    def _carried(self, access):
        """Carries a window write to the next round when its slot lies next to an event of its tap."""
        window = access.slot_window
        line_move = any(r.carries(window) for r in self.realignments)
        moving = {move.pair for move in self.aligner.moves if move.carries(window)}
        if not carried_by(access.target, line_move, moving):
            return False
        access.slot_cycle += TAPS_PER_LANE
        access.done += TAPS_PER_LANE
        self.window_writes.setdefault(access.slot_window, []).append(access)
        return True

    def _debug(self, T):
        loops = {
            "state": self.state,
            "gain": [acc >> 8 for acc in self.gain_acc],
            "gain_acc": self.gain_acc,
            "w": [sat(acc >> 4, EST_W) for acc in self.blw_acc],
            "blw_acc": self.blw_acc,
            "phi": self.phi,
            "integ": self.integ,
            "gear": self.timing.gear,
            "released": self.timing.released,
            "clip_block": self.clip_block,
            "mse_acc": self.mse_acc,
            "q": self.q_eff,
            "restart": int(T == self.restart_window),
            "line_offset": self.lines.offset,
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
    def __init__(self, state, pga, phase_code, mse_acc, mse_shift, clip_count, impulse_count,
                 gain_acc):
        super().__init__()
        self.raw = (mse_acc, mse_shift, clip_count, impulse_count, gain_acc)
        self["state"] = state
        self["export_ready"] = int(state == EXPORT)
        self["dp_ready"] = 1
        self["data_mode"] = int(state >= DATA)
        self["pga"] = pga
        self["phase_code"] = phase_code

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
