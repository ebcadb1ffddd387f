"""Functional coverage of the top-level test plan."""

import json

from cocotb_coverage.coverage import CoverCross, CoverPoint, coverage_db
from pyuvm import uvm_subscriber

STATES = list(range(10))
MODES = [0, 1, 2]
PAIRS = range(4)


@CoverPoint("lor.seq.state", vname="state", bins=STATES)
def sample_state(state):
    pass


@CoverPoint("lor.slicer.mode", xf=lambda pair, mode: mode, bins=MODES)
@CoverPoint("lor.slicer.pair", xf=lambda pair, mode: pair, bins=list(PAIRS))
@CoverCross("lor.slicer.pair_x_mode", items=["lor.slicer.pair", "lor.slicer.mode"])
def sample_mode(pair, mode):
    pass


@CoverPoint("lor.clip.pair", vname="pair", bins=list(PAIRS))
def sample_clip(pair):
    pass


@CoverPoint("lor.impulse.pair", vname="pair", bins=list(PAIRS))
def sample_impulse(pair):
    pass


@CoverPoint("lor.switch.pair", vname="pair", bins=list(PAIRS))
def sample_switch(pair):
    pass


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


@CoverPoint("lor.reset.kind", xf=lambda kind, state: kind, bins=["hard", "soft"])
@CoverPoint("lor.reset.state", xf=lambda kind, state: state, bins=STATES)
@CoverCross("lor.reset.kind_x_state", items=["lor.reset.kind", "lor.reset.state"])
def sample_reset(kind, state):
    pass


class LorCoverage(uvm_subscriber):
    """Samples the model's view of every compared window."""

    def build_phase(self):
        self.switched = set()
        self.config_seen = None

    def write(self, item):
        run, record, word, out = item
        debug = out.debug
        sample_state(out.seq_state)
        settings = run.model.cfg.settings()
        threshold = settings.impulse_threshold
        for pair in PAIRS:
            mode = int(debug["mode"][pair])
            sample_mode(pair, mode)
            if word.adc[pair] in (-1024, 1023):
                sample_clip(pair)
            if mode and threshold and abs(int(debug["e"][pair])) >= threshold:
                sample_impulse(pair)
            if mode == 2 and (id(run), pair) not in self.switched:
                self.switched.add((id(run), pair))
                sample_switch(pair)
        config = (settings.skew, settings.pair_map, settings.polarity)
        if config != self.config_seen:
            self.config_seen = config
            for depth in set(settings.skew):
                sample_skew(depth)
            for lane in PAIRS:
                sample_map(lane, settings.pair_map[lane], settings.polarity[lane])


def export(path):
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
    return summary
