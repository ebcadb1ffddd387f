import pytest

import lorsim


@pytest.mark.parametrize("aw,bw", [(18, 10), (12, 10), (14, 10), (14, 14)])
def test_booth(aw, bw):
    lorsim.run(f"booth_{aw}x{bw}", "lor_booth_mul", "booth_tests",
               sources=[lorsim.SRC_ROOT / "rtl" / "lor_booth_mul.sv"],
               parameters={"AW": aw, "BW": bw}, checkers=False,
               extra_env={"PYTHONPATH": str(lorsim.DV / "unit" / "booth") + ":" + str(lorsim.DV)})
