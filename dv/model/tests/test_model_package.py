import re
from pathlib import Path

import pytest

from lormodel import lms, model
from lormodel.slots import FFE_MAIN, FFE_PRECURSOR, Sizes
from lormodel.slicer import DFE_FRACTION, REBUILD_SHIFT

PACKAGE = Path(__file__).resolve().parents[3] / "rtl" / "lor_pkg.sv"

# Values the model uses, by package parameter name
EXPECTED = {
    "FfeTaps": 16, "DfeTaps": 24, "NumPairs": 4, "SlotsPerSym": 3, "SymsPerRound": 4,
    "AdcW": 11, "TxW": 10, "GuardW": lms.GUARD, "EcHeadW": 18, "EcTailW": 12, "NextW": 14,
    "FfeW": 14, "DfeW": 12 + DFE_FRACTION, "DfeFracW": DFE_FRACTION, "EstFracW": 15, "EcTailShift": model.TAIL_SHIFT,
    "NextShift": model.NEXT_SHIFT, "EstW": model.EST_W, "ResidDropW": 11, "GainW": 16,
    "GainFracW": 8, "GainAccW": 24, "GainShift": model.INPUT_SHIFT, "FfeInW": model.INPUT_W,
    "JuncGainW": 24 - model.GAIN_DROP, "FfeMainTap": FFE_MAIN,
    "FfeMainValue": model.FFE_MAIN_VALUE, "SoftShift": model.SOFT_SHIFT, "SoftW": 14,
    "ErrW": 14, "DfeSumW": 17 + DFE_FRACTION, "Pam2Level": 512, "Pam16Step": 64, "ModW": 11,
    "RebuildShift": REBUILD_SHIFT, "TedW": 28, "TedIntW": 32, "TedFreqShift": 8, "PhaseAccW": 28,
    "PhaseCodeW": 10, "PhaseCodeLsb": 14, "PgaW": 6, "AgcBlockSyms": model.AGC_BLOCK,
    "BlwAccW": 32, "BlwDropW": 4, "ClipCountW": 16, "ClipWindow": model.CLIP_WINDOW,
    "ClipHoldW": 8, "MseAccW": 40, "MuW": 5, "LeakW": 5, "SkewMax": 12, "SkewW": 4,
    "LatEst": 4, "LatFfeIn": 6, "LatSoft": 8, "LatDfeRead": 7, "LatErr": model.LAT_ERR,
    "LatOut": model.LAT_OUT, "LatVisible": 2, "LatAfeCode": 4,
    "AnnounceLead": model.ANNOUNCE_LEAD, "SwitchWindow": model.SWITCH_WINDOW,
    "FfeClass0Taps": 5, "FfeClass1Taps": 5, "FfeClass2Taps": 6,
}


def literal_parameters(text):
    values = {}
    for name, value in re.findall(r"localparam\s+int\s+(?:unsigned\s+|signed\s+)?(\w+)\s*=\s*(\d+)\s*;", text):
        values.setdefault(name, []).append(int(value))
    return values


@pytest.fixture(scope="module")
def package():
    assert PACKAGE.exists(), PACKAGE
    return PACKAGE.read_text()


def test_scalar_parameters_match(package):
    values = literal_parameters(package)
    for name, expected in EXPECTED.items():
        assert values.get(name) == [expected], name


def test_precursor_sits_before_the_main_tap(package):
    assert re.search(r"localparam\s+int\s+unsigned\s+FfePreTap\s*=\s*FfeMainTap\s*-\s*1\s*;", package)
    assert FFE_PRECURSOR == FFE_MAIN - 1


@pytest.mark.parametrize("reduced", [True, False])
def test_size_sets_match(package, reduced):
    reduced_text, full_text = re.search(r"`ifdef LOR_REDUCED(.*?)`else(.*?)`endif", package, re.S).groups()
    values = literal_parameters(reduced_text if reduced else full_text)
    sizes = Sizes.build(reduced)
    assert values["EcTaps"] == [sizes.ec_taps]
    assert values["EcHeadTaps"] == [sizes.ec_head]
    assert values["NextTaps"] == [sizes.next_taps]
