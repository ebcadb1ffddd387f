"""Canceller unit benches on Verilator, reduced and full size."""

import pytest

import lorsim

RTL = lorsim.SRC_ROOT / "rtl"
SOURCES = [RTL / "lor_pkg.sv", RTL / "lor_booth_mul.sv", RTL / "lor_canc_lane.sv",
           RTL / "lor_canc_tree.sv", RTL / "lor_canc_acc.sv", RTL / "lor_canc_core.sv"]
UNIT_ENV = {"PYTHONPATH": str(lorsim.DV / "unit" / "ec") + ":" + str(lorsim.DV)}


def run_unit(unit, size, test_module):
    defines = {"LOR_REDUCED": 1} if size == "reduced" else {}
    sources = SOURCES + [RTL / f"{unit}.sv", RTL / "chk" / "lor_chk_reset_seen.sv",
                         RTL / "chk" / "lor_canc_chk.sv",
                         RTL / "chk" / "lor_canc_bind.sv"]
    # Only the canceller checker is compiled, because the shared checker list
    # also binds into units that this bench does not build.
    lorsim.run(f"{unit}_{size}", unit, test_module, sources=sources, defines=defines,
               checkers=False, extra_env=UNIT_ENV)


# Full-size builds take minutes, so they run with the slow tests
SIZES = ["reduced", pytest.param("full", marks=pytest.mark.slow)]


@pytest.mark.parametrize("size", SIZES)
def test_ec(size):
    run_unit("lor_ec", size, "ec_tests")


@pytest.mark.parametrize("size", SIZES)
def test_next(size):
    run_unit("lor_next", size, "next_tests")
