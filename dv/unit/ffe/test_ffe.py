"""FFE and alignment unit benches on Verilator, reduced size."""

import lorsim

HERE = lorsim.DV / "unit" / "ffe"
RTL = lorsim.SRC_ROOT / "rtl"
SOURCES = [RTL / "lor_pkg.sv", RTL / "lor_booth_mul.sv", RTL / "lor_ffe_csa.sv",
           RTL / "lor_booth_lanes.sv", RTL / "lor_ffe_pair.sv", RTL / "lor_ffe.sv",
           RTL / "chk" / "lor_chk_reset_seen.sv", RTL / "chk" / "lor_ffe_chk.sv",
           RTL / "chk" / "lor_ffe_bind.sv", HERE / "tb_ffe.sv"]


def test_ffe():
    lorsim.run("ffe_reduced", "tb_ffe", "ffe_tests", sources=SOURCES,
               defines={"LOR_REDUCED": 1}, checkers=False,
               extra_env={"PYTHONPATH": f"{HERE}:{lorsim.DV}"})


ALIGN_SOURCES = [RTL / "lor_pkg.sv", RTL / "lor_align.sv", RTL / "chk" / "lor_chk_reset_seen.sv",
                 RTL / "chk" / "lor_align_chk.sv", RTL / "chk" / "lor_align_bind.sv",
                 HERE / "tb_align.sv"]


def test_align():
    lorsim.run("align_reduced", "tb_align", "align_tests", sources=ALIGN_SOURCES,
               defines={"LOR_REDUCED": 1}, checkers=False,
               extra_env={"PYTHONPATH": f"{HERE}:{lorsim.DV}"})
