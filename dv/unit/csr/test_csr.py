import lorsim

RTL = lorsim.SRC_ROOT / "rtl"


def test_csr():
    lorsim.run("csr", "lor_csr", "csr_tests",
               sources=[RTL / "lor_pkg.sv", RTL / "lor_csr.sv",
                        RTL / "chk" / "lor_csr_chk.sv", RTL / "chk" / "lor_csr_bind.sv"],
               checkers=False,
               extra_env={"PYTHONPATH": str(lorsim.DV / "unit" / "csr") + ":" + str(lorsim.DV)})
