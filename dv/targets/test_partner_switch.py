"""The partner's first precoded symbol against the lane's switch index."""

import pytest

import closedloop as loop
import two_sample
from lormodel import config as regs
from lormodel.slots import FFE_MAIN

# Seed 3 of the two-sample case: pair 1 holds its move by -1 and the other pairs
# stay at 0, the reference pair among them
SEED = 3
DATA_WINDOWS = 100


# The benches' partner takes the depth SKEW + 1 - a_p and so precodes one symbol early
# on a lane at -1 (README known issues)
@pytest.mark.xfail(reason="the link partner of the benches precodes from the symbol before the "
                   "first data index of a lane at -1", strict=True)
def test_first_precoded_symbol_is_the_first_data_index_at_every_alignment():
    channel, ref_pair, named = two_sample.stimulus(SEED)
    cfg = loop.Config()
    for name, value in named.items():
        cfg.write(two_sample.ADDRESSES.get(name, regs.SKEW), value)
    model = loop.make_model("fixed", cfg, reduced=True)
    phases = sum(named[f"DURATION_{phase}"] for phase in ("AGC", "ECHO", "FFE", "NEXT", "DFE"))
    runner = loop.LinkRun(model, "fixed", channel, phases + 10_000)

    def start(T, run):
        if T == two_sample.BENCH_AGC["reset"] - 1:
            cfg.write(regs.CTRL, cfg.read(regs.CTRL) | 1 | ref_pair << 4)

    runner.run(data_windows=DATA_WINDOWS, hook=start)
    link = runner.trimmed()
    align = model.aligner.align
    assert sorted(set(align)) == [-1, 0], f"the case needs pairs at -1 and 0, ALIGN {align}"
    for pair in range(4):
        first = model.switch_index[pair]
        # The lane decides the partner symbol whose cursor word is n - M, one later at -1
        sent = channel.cursor_symbol(first - FFE_MAIN, pair) - align[pair]
        assert sent == channel.partner.data_start[pair], (
            f"pair {pair} at ALIGN {align[pair]:+d} slices data from index {first}, which "
            f"carries partner symbol {sent}, but the partner precodes from symbol "
            f"{channel.partner.data_start[pair]}")
        assert link.mode[pair][first] == loop.DATA_MODE
        assert link.mode[pair][first - 1] != loop.DATA_MODE
