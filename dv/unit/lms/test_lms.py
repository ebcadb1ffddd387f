import pytest

import lorsim

RTL = lorsim.SRC_ROOT / "rtl"
SOURCES = [RTL / name for name in (
    "lor_pkg.sv", "lor_lms_slot_pkg.sv", "lor_lms_mul.sv", "lor_lms_update.sv",
    "lor_lms_lane.sv", "lor_lms_dfe_lane.sv", "lor_lms_window.sv", "lor_lms.sv",
    "chk/lor_chk_reset_seen.sv", "chk/lor_lms_chk.sv", "chk/lor_lms_coef_chk.sv",
    "chk/lor_lms_window_chk.sv", "chk/lor_lms_bind.sv", "chk/lor_lms_coef_bind.sv")]

TESTS = ["random_updates", "saturation_and_halves", "leak_toward_zero", "skip_unqualified",
         "every_tap_once_per_round", "gain_normalization", "window_collisions",
         "window_frozen_groups", "window_unqualified", "restart_clear", "window_realign",
         "window_align", "window_moves_four_apart", "window_ref_pair_ahead"]


def run(size, testcase):
    lorsim.run(f"lms_{size}", "lor_lms", "lms_tests", sources=SOURCES,
               defines={"LOR_REDUCED": 1} if size == "reduced" else {}, testcase=testcase,
               checkers=False, extra_env={"LOR_LMS_SIZE": size})


@pytest.mark.parametrize("testcase", TESTS)
def test_lms(testcase):
    run("reduced", testcase)


# The full size checks the wider slot table and the mixed echo and FFE lane.
# Its build takes several minutes, so it runs with the full-size top tests.
@pytest.mark.slow
@pytest.mark.parametrize("testcase", ["random_updates", "every_tap_once_per_round"])
def test_lms_full(testcase):
    run("full", testcase)


# The update stage alone: every product of a 10-bit lane, and products near
# exact halves at the multiply lanes' width
@pytest.mark.parametrize("prod_width", [10, 27])
def test_lms_update(prod_width):
    lorsim.run(f"lms_update_{prod_width}", "lor_lms_update", "update_tests",
               sources=[RTL / "lor_pkg.sv", RTL / "lor_lms_update.sv"],
               parameters={"ProdW": prod_width}, checkers=False,
               extra_env={"LOR_UPDATE_PROD_W": str(prod_width)})
