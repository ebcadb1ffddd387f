"""Canceller unit benches on Verilator, reduced and full size, behind the transmit lines."""

import pytest

import lorsim

RTL = lorsim.SRC_ROOT / "rtl"
BENCH = lorsim.SRC_ROOT / "dv" / "unit" / "ec"
SOURCES = [RTL / "lor_pkg.sv", RTL / "lor_booth_mul.sv", RTL / "lor_canc_lane.sv",
           RTL / "lor_canc_tree.sv", RTL / "lor_canc_acc.sv", RTL / "lor_canc_core.sv",
           RTL / "lor_afe_deskew.sv", RTL / "lor_afe_if.sv"]
CHECKERS = ["lor_chk_reset_seen.sv", "lor_canc_chk.sv", "lor_canc_bind.sv", "lor_afe_if_chk.sv",
            "lor_afe_if_bind.sv"]
UNIT_ENV = {"PYTHONPATH": str(lorsim.DV / "unit" / "ec") + ":" + str(lorsim.DV)}


def run_unit(unit, size, test_module):
    defines = {"LOR_REDUCED": 1} if size == "reduced" else {}
    sources = SOURCES + [RTL / f"{unit}.sv", BENCH / "lor_txline_unit_front.sv",
                         BENCH / f"{unit}_unit_top.sv"]
    sources += [RTL / "chk" / name for name in CHECKERS]
    # Only the canceller and line checkers are compiled, because the shared
    # checker list also binds into units that this bench does not build.
    lorsim.run(f"{unit}_{size}", f"{unit}_unit_top", test_module, sources=sources,
               defines=defines, checkers=False, extra_env=UNIT_ENV)


# Full-size builds take minutes, so they run with the slow tests
SIZES = ["reduced", pytest.param("full", marks=pytest.mark.slow)]


@pytest.mark.parametrize("size", SIZES)
def test_ec(size):
    run_unit("lor_ec", size, "ec_tests")


@pytest.mark.parametrize("size", SIZES)
def test_next(size):
    run_unit("lor_next", size, "next_tests")
