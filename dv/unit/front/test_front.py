import pytest

import lorsim

RTL = lorsim.SRC_ROOT / "rtl"
SOURCES = [RTL / name for name in [
    "lor_pkg.sv", "lor_booth_mul.sv", "lor_afe_deskew.sv", "lor_afe_if.sv",
    "lor_rxf_junction.sv", "lor_rxf_gain.sv", "lor_rxf_blw.sv", "lor_rxf_agc.sv",
    "lor_rxf_clip.sv", "lor_rxfront.sv",
    "chk/lor_chk_reset_seen.sv", "chk/lor_afe_if_chk.sv", "chk/lor_afe_if_bind.sv",
    "chk/lor_rxfront_chk.sv", "chk/lor_rxfront_bind.sv",
]] + [lorsim.SRC_ROOT / "dv" / "unit" / "front" / "lor_front_tb.sv"]


@pytest.mark.parametrize("size", ["reduced", pytest.param("full", marks=pytest.mark.slow)])
def test_front(size):
    defines = {"LOR_REDUCED": 1} if size == "reduced" else {}
    lorsim.run(f"front_{size}", "lor_front_tb", "front_tests", sources=SOURCES,
               defines=defines, checkers=False,
               extra_env={"PYTHONPATH": str(lorsim.DV / "unit" / "front") + ":" + str(lorsim.DV)})
