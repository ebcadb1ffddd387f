"""Functional coverage of the top-level test plan."""

import json
import os

from cocotb_coverage.coverage import CoverCross, CoverPoint, coverage_db
from pyuvm import uvm_component, uvm_subscriber

from . import regmap

STATES = list(range(10))
STATE_NAMES = ("idle", "agc", "echo", "ffe", "next", "dfe", "export", "data", "quiet", "refresh")
IDLE, AGC, ECHO, EXPORT, DATA, QUIET, REFRESH = 0, 1, 2, 6, 7, 8, 9
MODES = [0, 1, 2]
DATA_MODE = 2
PAIRS = range(4)
RAIL = (-1024, 1023)

# Start-up order, restarts into AGC, retrains into states 1 to 5 and the low-power round
TRANSITIONS = (
    [(state, state + 1) for state in range(IDLE, EXPORT + 1)]
    + [(state, AGC) for state in (ECHO, 3, 4, 5, EXPORT)]
    + [(DATA, state) for state in range(AGC, EXPORT)]
    + [(DATA, QUIET), (QUIET, REFRESH), (REFRESH, DATA)])
TRANSITION_BINS = [f"{STATE_NAMES[a]}>{STATE_NAMES[b]}" for a, b in TRANSITIONS]

PAM16_LEVELS = list(range(-15, 16, 2))
OUTER = (-15, 15)
IRQ_NAMES = ("export_ready", "data_mode", "clip", "state", "mse_alarm", "retrain", "restart",
             "impulse", "diag_done", "line_block")
ROLE_PHASES = ["idle", "startup", "data", "low_power"]

# Line offset, block and alignment fields of the status registers
STATUS = regmap.addr_of("STATUS")
PHASE = regmap.addr_of("PHASE")
ALIGN = regmap.addr_of("ALIGN")
STATUS_LINE_BLOCK = regmap.STATUS_LINE_BLOCK
LINE_OFFSET_SHIFT = 16
# Qualify block of a realignment held in window C, in windows after C: S - 2 to S + 36 + M
SHIFT_DELAY = 4
FFE_MAIN = 4
BLOCK_FIRST = SHIFT_DELAY - 2
BLOCK_LAST = SHIFT_DELAY + 36 + FFE_MAIN
GROUP_NUMBERS = {"ec_head": 0, "ec_tail": 1, "next": 2, "ffe": 3, "dfe": 4}
WINDOW_ACCESSES = ["write/update", "write/held", "write/carried", "write/realign",
                   "read/update", "read/realign"]


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def role_phase(state):
    if state == IDLE:
        return "idle"
    if state <= EXPORT:
        return "startup"
    return "data" if state == DATA else "low_power"


# Sequencer
@CoverPoint("lor.seq.state", vname="state", bins=STATES)
def sample_state(state):
    pass


@CoverPoint("lor.seq.transition", vname="transition", bins=TRANSITION_BINS)
def sample_transition(transition):
    pass


@CoverPoint("lor.seq.restart_from", vname="state", bins=list(range(AGC, EXPORT + 1)))
def sample_restart(state):
    pass


# Slicer and decisions
@CoverPoint("lor.slicer.mode", xf=lambda pair, mode: mode, bins=MODES)
@CoverPoint("lor.slicer.pair", xf=lambda pair, mode: pair, bins=list(PAIRS))
@CoverCross("lor.slicer.pair_x_mode", items=["lor.slicer.pair", "lor.slicer.mode"])
def sample_mode(pair, mode):
    pass


@CoverPoint("lor.pam16.level", vname="level", bins=PAM16_LEVELS)
def sample_level(level):
    pass


@CoverPoint("lor.pam16.outer_level", xf=lambda lane, level: level, bins=list(OUTER))
@CoverPoint("lor.pam16.outer_lane", xf=lambda lane, level: lane, bins=list(PAIRS))
@CoverCross("lor.pam16.lane_x_outer", items=["lor.pam16.outer_lane", "lor.pam16.outer_level"])
def sample_outer(lane, level):
    pass


@CoverPoint("lor.pam16.wrap", vname="side", bins=["above", "below"])
def sample_wrap(side):
    pass


@CoverPoint("lor.pam16.jump", vname="jump", bins=["+15>-15", "-15>+15"])
def sample_jump(jump):
    pass


# Front end events
@CoverPoint("lor.clip.pair", vname="pair", bins=list(PAIRS))
def sample_clip(pair):
    pass


@CoverPoint("lor.clip.state", vname="state", bins=STATES)
def sample_clip_state(state):
    pass


@CoverPoint("lor.impulse.pair", vname="pair", bins=list(PAIRS))
def sample_impulse(pair):
    pass


@CoverPoint("lor.switch.pair", vname="pair", bins=list(PAIRS))
def sample_switch(pair):
    pass


# Low power
@CoverPoint("lor.lpi.state", vname="phase", bins=["startup", "data", "quiet", "refresh"])
def sample_lpi(phase):
    pass


@CoverPoint("lor.lpi.refresh_end", vname="kind", bins=["released", "held"])
def sample_refresh_end(kind):
    pass


# Deskew, pair map and alignment
@CoverPoint("lor.skew.depth", vname="depth", bins=list(range(13)))
def sample_skew(depth):
    pass


@CoverPoint("lor.map.lane", xf=lambda lane, pair, polarity: lane, bins=list(PAIRS))
@CoverPoint("lor.map.pair", xf=lambda lane, pair, polarity: pair, bins=list(PAIRS))
@CoverPoint("lor.map.polarity", xf=lambda lane, pair, polarity: polarity, bins=[0, 1])
@CoverCross("lor.map.lane_x_pair", items=["lor.map.lane", "lor.map.pair"])
@CoverCross("lor.map.lane_x_polarity", items=["lor.map.lane", "lor.map.polarity"])
def sample_map(lane, pair, polarity):
    pass


@CoverPoint("lor.align.pair", xf=lambda pair, value: pair, bins=list(PAIRS))
@CoverPoint("lor.align.value", xf=lambda pair, value: value, bins=[-1, 0, 1])
@CoverCross("lor.align.pair_x_value", items=["lor.align.pair", "lor.align.value"])
def sample_align(pair, value):
    pass


# Roles and master-role realignment
@CoverPoint("lor.role.role", xf=lambda role, phase: role, bins=["slave", "master"])
@CoverPoint("lor.role.phase", xf=lambda role, phase: phase, bins=ROLE_PHASES)
@CoverCross("lor.role.role_x_phase", items=["lor.role.role", "lor.role.phase"])
def sample_role(role, phase):
    pass


@CoverPoint("lor.realign.direction", xf=lambda direction, phase: direction,
            bins=["forward", "backward"])
@CoverPoint("lor.realign.phase", xf=lambda direction, phase: phase, bins=["startup", "data"])
@CoverCross("lor.realign.direction_x_phase", items=["lor.realign.direction", "lor.realign.phase"])
def sample_realign(direction, phase):
    pass


# Whole-symbol position after each realignment, and each realignment after the one before
def realign_target(direction, offset):
    return f"{direction}>{offset:+d}" if offset else f"{direction}>0"


REALIGN_TARGETS = ([realign_target("forward", offset) for offset in range(-1, 3)]
                   + [realign_target("backward", offset) for offset in range(-2, 2)])
REALIGN_PAIRS = [f"{first}>{second}" for first in ("forward", "backward")
                 for second in ("forward", "backward")]


@CoverPoint("lor.realign.target", vname="target", bins=REALIGN_TARGETS)
def sample_realign_target(target):
    pass


@CoverPoint("lor.realign.sequence", vname="pair", bins=REALIGN_PAIRS)
def sample_realign_sequence(pair):
    pass


@CoverPoint("lor.line.offset", vname="offset", bins=list(range(-2, 3)))
def sample_line_offset(offset):
    pass


@CoverPoint("lor.line.block_edge", xf=lambda edge, phase: edge, bins=["+2", "-2"])
@CoverPoint("lor.line.block_phase", xf=lambda edge, phase: phase, bins=["startup", "data"])
@CoverCross("lor.line.block_edge_x_phase", items=["lor.line.block_edge", "lor.line.block_phase"])
def sample_line_block(edge, phase):
    pass


# Coefficient window
@CoverPoint("lor.window.access", vname="kind", bins=WINDOW_ACCESSES)
def sample_window_access(kind):
    pass


# Interrupts and resets
@CoverPoint("lor.irq.source", vname="name", bins=list(IRQ_NAMES))
def sample_irq(name):
    pass


@CoverPoint("lor.reset.kind", xf=lambda kind, state: kind, bins=["hard", "soft"])
@CoverPoint("lor.reset.state", xf=lambda kind, state: state, bins=STATES)
@CoverCross("lor.reset.kind_x_state", items=["lor.reset.kind", "lor.reset.state"])
def sample_reset(kind, state):
    pass


class RunTrace:
    """What the coverage needs to remember of one run."""

    def __init__(self, run):
        self.run = run
        self.state = None
        self.entered = None
        self.decisions = [None] * 4
        self.switched = set()
        self.config = None
        self.role = None
        self.offset = None
        self.align = None
        self.blocked = False
        self.realignments = []
        self.direction = None
        self.windows = {}
        self.refresh_exit = None


class LorCoverage(uvm_component):
    """Samples the ports, the register reads and the model of every compared window.

    The model's values stand for the ports here, because the scoreboard has
    compared every port with them before this component sees the window.
    """

    def build_phase(self):
        self.window_export = uvm_subscriber.uvm_AnalysisImp("window_export", self, self.write)
        self.coef_export = uvm_subscriber.uvm_AnalysisImp("coef_export", self, self.write_coef)
        self.trace = None

    # Windows
    def _trace(self, run):
        if self.trace is None or self.trace.run is not run:
            self.trace = RunTrace(run)
        return self.trace

    def write(self, item):
        run, record, word, out, pulses = item
        trace = self._trace(run)
        window = record.window
        state = int(out.seq_state)
        settings = run.model.cfg.settings()
        self._sequencer(trace, window, state, word, out.debug.get("restart"))
        self._decisions(trace, run, window, out)
        self._front(trace, run, state, word, out, settings)
        self._config(trace, run, settings)
        self._master(trace, run, window, state, out)
        for bit, name in enumerate(IRQ_NAMES):
            if pulses >> bit & 1:
                sample_irq(name)

        # Group enables and qualify of the window, for window accesses served in it
        trace.windows[window] = (state, tuple(bool(q) for q in out.debug["q"]), settings.groups)
        trace.windows.pop(window - 64, None)

    def _sequencer(self, trace, window, state, word, restart):
        sample_state(state)
        last = trace.state
        if last is not None and last != state:
            if (last, state) in TRANSITIONS:
                sample_transition(f"{STATE_NAMES[last]}>{STATE_NAMES[state]}")
            if last == REFRESH and state == DATA:
                trace.refresh_exit = window
            elif last == DATA and trace.refresh_exit is not None:
                sample_refresh_end("held" if state == QUIET and window == trace.refresh_exit + 1
                                   else "released")
                trace.refresh_exit = None
        if restart and last is not None:
            sample_restart(last)
        trace.state = state
        if word.lpi and state != IDLE:
            sample_lpi(role_phase(state) if state <= DATA else STATE_NAMES[state])

    def _decisions(self, trace, run, window, out):
        for valid, decisions in ((out.rx_valid, out.rx_dec), (out.rx_second_valid, out.rx_second_dec)):
            if not valid:
                continue
            for lane in PAIRS:
                level = int(decisions[lane])
                # Training decides +/-8 and a placeholder 0, so odd values are data decisions
                if not level & 1:
                    continue
                sample_level(level)
                if level in OUTER:
                    sample_outer(lane, level)
                    if trace.decisions[lane] == -level:
                        sample_jump("+15>-15" if level < 0 else "-15>+15")
                trace.decisions[lane] = level

        # Soft values beyond the modulo boundary, at the slicer of index window - 9
        index = window - 9
        if index >= 0:
            for pair in PAIRS:
                if int(run.model.mode[index][pair]) != DATA_MODE:
                    continue
                soft = int(run.model.s[index][pair])
                if soft >= 1024:
                    sample_wrap("above")
                elif soft < -1024:
                    sample_wrap("below")

    def _front(self, trace, run, state, word, out, settings):
        debug = out.debug
        threshold = settings.impulse_threshold
        clipped = False
        for pair in PAIRS:
            mode = int(debug["mode"][pair])
            sample_mode(pair, mode)
            if word.adc[pair] in RAIL:
                sample_clip(pair)
                clipped = True
            if mode and threshold and abs(int(debug["e"][pair])) >= threshold:
                sample_impulse(pair)
            if mode == DATA_MODE and pair not in trace.switched:
                trace.switched.add(pair)
                sample_switch(pair)
        if clipped:
            sample_clip_state(state)

    def _config(self, trace, run, settings):
        config = (settings.skew, settings.pair_map, settings.polarity)
        if config != trace.config:
            trace.config = config
            for depth in set(settings.skew):
                sample_skew(depth)
            for lane in PAIRS:
                sample_map(lane, settings.pair_map[lane], settings.polarity[lane])

        cfg = run.model.cfg
        if cfg.is_mapped(ALIGN):
            align = cfg.read(ALIGN)
            if align != trace.align:
                trace.align = align
                for pair in PAIRS:
                    sample_align(pair, signed(align >> (2 * pair), 2))

    def _master(self, trace, run, window, state, out):
        role = "master" if out.role_master else "slave"
        phase = role_phase(state)
        if (role, phase) != trace.role:
            trace.role = (role, phase)
            sample_role(role, phase)

        realign = out.realign
        if realign is not None:
            trace.realignments.append(window)
            direction = "forward" if realign.forward else "backward"
            sample_realign(direction, "data" if state >= DATA else "startup")
            # The follower holds the new position for 18 windows, so the model's is the port's
            sample_realign_target(realign_target(direction, run.model.follower.whole))
            if trace.direction is not None:
                sample_realign_sequence(f"{trace.direction}>{direction}")
            trace.direction = direction

        status = run.status_history.get(window, {})
        offset = signed(status.get(PHASE, 0) >> LINE_OFFSET_SHIFT, 3)
        if offset != trace.offset:
            trace.offset = offset
            sample_line_offset(offset)
        blocked = bool(status.get(STATUS, 0) & STATUS_LINE_BLOCK)
        if blocked and not trace.blocked and offset:
            sample_line_block("+2" if offset > 0 else "-2", "data" if state >= DATA else "startup")
        trace.blocked = blocked

    # Coefficient window accesses, once the scoreboard has checked them
    def write_coef(self, item):
        run, access, slot_window = item
        if access.err or self.trace is None or self.trace.run is not run:
            return
        trace = self.trace
        kind = "write" if access.write else "read"
        if access.write and access.slot_window != slot_window:
            sample_window_access("write/carried")
            return
        if any(first + BLOCK_FIRST <= slot_window <= first + BLOCK_LAST
               for first in trace.realignments):
            sample_window_access(f"{kind}/realign")
            return
        seen = trace.windows.get(slot_window)
        if seen is None:
            return
        state, qualify, groups = seen
        target = access.target
        group = groups[GROUP_NUMBERS[target.group]]
        pair = target.row // 3 if target.group == "next" else target.row
        # A group adapts in echo to data from its start state, the DFE only before export
        enabled = ECHO <= state <= DATA and state >= group.start and not group.freeze
        if target.group == "dfe" and state >= EXPORT:
            enabled = False
        if enabled and qualify[pair] and not target.pinned:
            sample_window_access(f"{kind}/update")
        elif access.write:
            sample_window_access("write/held")


def export(path):
    """Writes every cover point with its bins as JSON and a plain list next to it."""
    summary = {}
    for name in sorted(coverage_db):
        item = coverage_db[name]
        entry = {"coverage": item.coverage, "size": item.size,
                 "percent": round(item.cover_percentage, 1)}
        if isinstance(item, (CoverPoint, CoverCross)):
            entry["bins"] = {str(key): int(value) for key, value in item.detailed_coverage.items()}
        summary[name] = entry
    with open(path, "w") as handle:
        json.dump(summary, handle, indent=1)
    with open(os.path.splitext(path)[0] + ".txt", "w") as handle:
        handle.write(format_bins(summary))
    return summary


def format_bins(summary):
    """Bins hit and missed per cover point, one line each."""
    lines = []
    for name, entry in sorted(summary.items()):
        bins = entry.get("bins")
        if bins is None:
            continue
        hit = [key for key, count in bins.items() if count]
        missed = [key for key, count in bins.items() if not count]
        lines.append(f"{name}: {len(hit)}/{len(bins)} bins hit")
        lines.append(f"  hit: {', '.join(hit) if hit else '-'}")
        lines.append(f"  missed: {', '.join(missed) if missed else '-'}")
    return "\n".join(lines) + "\n"
