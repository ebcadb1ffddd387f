import lorsim

RTL = lorsim.SRC_ROOT / "rtl"


def test_ted():
    lorsim.run("ted", "lor_ted", "ted_tests",
               sources=[RTL / "lor_pkg.sv", RTL / "lor_booth_mul.sv", RTL / "lor_ted.sv",
                        RTL / "chk" / "lor_ted_chk.sv", RTL / "chk" / "lor_ted_bind.sv"],
               checkers=False,
               extra_env={"PYTHONPATH": str(lorsim.DV / "unit" / "csr") + ":" + str(lorsim.DV)})
