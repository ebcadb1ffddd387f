import lorsim

RTL = lorsim.SRC_ROOT / "rtl"


def test_mon():
    lorsim.run("mon", "lor_mon", "mon_tests",
               sources=[RTL / "lor_pkg.sv", RTL / "lor_booth_mul.sv", RTL / "lor_mon.sv",
                        RTL / "chk" / "lor_mon_chk.sv", RTL / "chk" / "lor_mon_bind.sv"],
               checkers=False,
               extra_env={"PYTHONPATH": str(lorsim.DV / "unit" / "csr") + ":" + str(lorsim.DV)})
