"""Closed loop of a DSP model, the channel and the PCS, shared by the target scripts."""

import copy
import sys
import time
from dataclasses import dataclass, field
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from lorchan import TX_DATA, Channel, Partner  # noqa: E402
from lorfloat import FloatModel  # noqa: E402
from lormodel import Config, RefModel  # noqa: E402
from lormodel import config as regs  # noqa: E402
from lormodel.slots import FFE_MAIN  # noqa: E402

PAIRS = 4
AFE_LATENCY = 4
STATE_NAMES = ("idle", "AGC", "echo", "FFE and timing", "NEXT", "DFE", "export", "data",
               "quiet", "refresh")
EXPORT = 6
DATA = 7
QUIET = 8
REFRESH = 9
DATA_MODE = 2

# PAM-16 power at the slicer: 64^2 (15^2 + 13^2 + ... + 1^2) / 8
PAM16_POWER = 64.0 ** 2 * 85.0


@dataclass
class Link:
    """What one closed-loop run saw, indexed by window or by symbol index."""
    entered: dict = field(default_factory=dict)
    announce: int = None
    phase: np.ndarray = None
    pga: list = None
    error: np.ndarray = None
    qualify: np.ndarray = None
    mode: np.ndarray = None
    decision: np.ndarray = None
    windows: int = 0
    seconds: float = 0.0


def parse_writes(text):
    """Register writes given as ADDR=VALUE,ADDR=VALUE (hex or decimal)."""
    writes = []
    for item in filter(None, (text or "").split(",")):
        addr, value = item.split("=")
        writes.append((int(addr, 0), int(value, 0)))
    return writes


def make_config(writes=()):
    cfg = Config()
    for addr, value in writes:
        cfg.write(addr, value)
    cfg.write(regs.CTRL, cfg.read(regs.CTRL) | 1)
    return cfg


def make_model(kind, cfg, reduced=False):
    if kind == "fixed":
        return RefModel(cfg, reduced=reduced)
    return FloatModel(cfg, reduced=reduced)


def _streams(model, out, kind, T):
    """Error, qualify, slicer mode and decision of index T - 9."""
    if kind == "fixed":
        debug = out.debug
        return debug["e"], debug["qualify"], debug["mode"], debug["dec"]
    n = T - 9
    return model.e[n], model.qualify[n], model.mode[n], model.dec[n]


def _field(out, name, kind):
    return getattr(out, name) if kind == "fixed" else out[name]


class LinkRun:
    """Closed loop of one model and one channel that can be stepped in stages.

    lpi(T) gives pcs_lpi_i for window T and hook(T, run) is called before
    window T is stepped, so a script can write registers or plan a quiet
    period on the way. The partner retrains with us: when our transmitter
    leaves data for training, it sends PAM-2 training again until the next
    data announcement.
    """

    def __init__(self, model, kind, channel, windows):
        self.model, self.kind, self.channel = model, kind, channel
        self.link = Link(phase=np.zeros(windows, dtype=np.int64),
                         error=np.zeros((PAIRS, windows)),
                         qualify=np.zeros((PAIRS, windows), dtype=bool),
                         mode=np.zeros((PAIRS, windows), dtype=np.int64),
                         decision=np.zeros((PAIRS, windows), dtype=np.int64))
        self.link.states = np.zeros(windows, dtype=np.int64)
        self.link.announces = []
        self.codes = {}
        self.tx_mode = 0
        self.announce = None
        self.T = 0
        self.seconds = 0.0

    def run(self, windows=None, data_windows=None, lpi=None, hook=None, progress=None):
        """Steps up to window `windows` (exclusive), or until `data_windows` after the switch."""
        link, model, kind, channel = self.link, self.model, self.kind, self.channel
        stop = link.phase.size if windows is None else min(windows, link.phase.size)
        start = time.time()
        while self.T < stop:
            T = self.T
            if hook:
                hook(T, self)
            tx = channel.our_tx(T, self.tx_mode)
            pga, phase = self.codes.pop(T, ([32] * PAIRS, 0))
            adc = channel.adc(T, pga, phase)
            if kind == "fixed":
                out = model.step(adc, tx, lpi=lpi(T) if lpi else 0, data_start=int(T == self.announce))
            else:
                out = model.step(adc, tx, data_start=int(T == self.announce))

            state = _field(out, "seq_state", kind)
            link.entered.setdefault(state, T)
            link.states[T] = state
            self.codes[T + AFE_LATENCY] = (_field(out, "pga", kind), _field(out, "phase_code", kind))
            tx_mode = _field(out, "tx_mode", kind)
            if self.tx_mode == TX_DATA and tx_mode != TX_DATA:
                _retrain_partner(channel)
                self.announce = None
            self.tx_mode = tx_mode
            link.phase[T] = _field(out, "phase_code", kind)
            link.pga = _field(out, "pga", kind)
            if T >= 9:
                error, qualify, mode, decision = _streams(model, out, kind, T)
                link.error[:, T - 9] = error
                link.qualify[:, T - 9] = qualify
                link.mode[:, T - 9] = mode
                link.decision[:, T - 9] = decision

            # The PCS answers export ready with the partner's data announcement
            if state == EXPORT and self.announce is None:
                # The partner counts the deskew depth from index n + 11, so it takes
                # SKEW + 1 - a_p to meet the model's switch index at every alignment
                depth = [d + 1 - a for d, a in zip(model.cfg.settings().skew,
                                                   model.aligner.align)]
                self.announce = channel.partner.announce(model.export_dfe(), depth,
                                                         main_tap=FFE_MAIN)
                link.announce = self.announce
                link.announces.append(self.announce)
            self.T = T + 1
            if progress and T % progress == progress - 1:
                print(f"  window {T + 1}: state {STATE_NAMES[min(state, len(STATE_NAMES) - 1)]}, "
                      f"{self.seconds + time.time() - start:.0f} s", flush=True)
            if data_windows is not None and DATA in link.entered \
                    and T >= link.entered[DATA] + data_windows:
                break
        self.seconds += time.time() - start
        link.windows = self.T
        link.seconds = self.seconds
        return link

    def trimmed(self):
        """The Link with every array cut to the windows stepped."""
        link = self.link
        for name in ("phase", "states", "error", "qualify", "mode", "decision"):
            setattr(link, name, getattr(link, name)[..., :self.T])
        return link


def _retrain_partner(channel):
    """The partner goes back to PAM-2 training from its next symbol on."""
    old = channel.partner
    partner = Partner(channel, old._seed)
    for name in ("sent", "levels", "generated", "_silent", "_forced"):
        setattr(partner, name, copy.deepcopy(getattr(old, name)))
    partner.train_start = old.generated + 1
    channel.partner = partner


def run_link(model, kind, channel, windows, data_windows=None, progress=None):
    """Step from reset for `windows` windows, or until `data_windows` after the switch."""
    runner = LinkRun(model, kind, channel, windows)
    runner.run(data_windows=data_windows, progress=progress)
    return runner.trimmed()


def phase_mse(link, span=2_000):
    """Mean squared error per pair, in dB of soft units squared, over the last
    `span` indices of every state the run passed through."""
    report = []
    entered = sorted(link.entered.items(), key=lambda item: item[1])
    for (state, first), following in zip(entered, entered[1:] + [(None, link.windows)]):
        last = following[1] - 9
        if last - first < 16:
            continue
        error = link.error[:, max(first, last - span):last]
        report.append((state, 10 * np.log10(np.mean(error ** 2, axis=1) + 1e-12)))
    return report


def slicer_snr(link, settle, span):
    """Data-mode slicer SNR per pair over `span` indices after `settle` data windows."""
    first = link.entered[DATA] + settle
    last = min(first + span, link.windows - 9)
    snr = []
    for pair in range(PAIRS):
        index = np.arange(first, last)
        keep = index[(link.mode[pair, index] == DATA_MODE) & link.qualify[pair, index]]
        if keep.size < span // 2:
            snr.append(float("nan"))
            continue
        power = np.mean(link.error[pair, keep] ** 2)
        snr.append(10 * np.log10(PAM16_POWER / power))
    return np.array(snr)


def partner_instant(channel, words):
    """Our sampling instant of ADC word(s) `words` against the partner's symbol grid, in UI
    and unwrapped, less the word index."""
    return (words + channel.theta[words] + channel.start_phase) * channel._rate - words


def symbol_errors(link, channel, count, skip=24, after=0):
    """Data-mode symbol error rate per pair against the partner's levels.

    Index n is compared with the partner symbol whose main cursor fell in ADC
    word n - FFE_MAIN. The best of the offsets -2 .. 2 is taken, so a receiver that
    settled one symbol off is still scored, and the offset is returned too. Only
    indices from `after` on are counted.
    """
    rates, offsets = [], []
    for pair in range(PAIRS):
        data = np.flatnonzero(link.mode[pair] == DATA_MODE)
        data = data[data >= after]
        index = data[skip:skip + count]
        if index.size < count:
            rates.append(1.0)
            offsets.append(None)
            continue
        symbols = np.array([channel.cursor_symbol(n - FFE_MAIN, pair) for n in index])
        best = (2.0, None)
        for offset in range(-2, 3):
            sent = channel.partner.levels[pair, symbols + offset]
            rate = float(np.mean(link.decision[pair, index] != sent))
            best = min(best, (rate, offset), key=lambda item: item[0])
        rates.append(best[0])
        offsets.append(best[1])
    return np.array(rates), offsets


HALF_SKEW = (0.0, 0.5, 0.5, 0.5)


def new_channel(length_m, seed, ppm=0.0, skew_percent=1.5, half_skew=False):
    """Channel with the given pair spread, or with the other pairs exactly half
    a symbol behind pair 0 (no spread) when `half_skew` is set."""
    if half_skew:
        return Channel(length_m=length_m, seed=seed, ppm=ppm, skew_percent=0.0,
                       pair_delay=HALF_SKEW)
    return Channel(length_m=length_m, seed=seed, ppm=ppm, skew_percent=skew_percent)
