import pytest

import lorsim

from booth_tests import booth_bias


def biased_width(aw, bw):
    return (booth_bias(aw, bw) + (1 << (aw + bw - 2))).bit_length()


# aw, bw, keep bias, output width, exhaustive
CASES = [
    (18, 10, 0, 28, 0),
    (12, 10, 0, 22, 0),
    (14, 10, 0, 24, 0),
    (14, 14, 0, 28, 0),
    (6, 5, 0, 11, 1),
    (14, 13, 1, biased_width(14, 13), 0),
    (14, 14, 1, biased_width(14, 14), 0),
    (6, 5, 1, biased_width(6, 5), 1),
    (5, 6, 1, biased_width(5, 6), 1),
    (6, 6, 1, biased_width(6, 6), 1),
    (6, 6, 1, 16, 1),
]


@pytest.mark.parametrize("aw,bw,keep_bias,outw,exhaustive", CASES)
def test_booth(aw, bw, keep_bias, outw, exhaustive):
    name = f"booth_{aw}x{bw}_b{keep_bias}_o{outw}"
    lorsim.run(name, "lor_booth_mul", "booth_tests",
               sources=[lorsim.SRC_ROOT / "rtl" / "lor_booth_mul.sv"],
               parameters={"AW": aw, "BW": bw, "KeepBias": keep_bias, "OutW": outw},
               checkers=False,
               extra_env={"PYTHONPATH": str(lorsim.DV / "unit" / "booth") + ":" + str(lorsim.DV),
                          "BOOTH_KEEP_BIAS": str(keep_bias),
                          "BOOTH_EXHAUSTIVE": str(exhaustive)})
