import lorsim

RTL = lorsim.SRC_ROOT / "rtl"


def test_seq():
    lorsim.run("seq", "lor_seq", "seq_tests",
               sources=[RTL / "lor_pkg.sv", RTL / "lor_seq.sv",
                        RTL / "chk" / "lor_seq_chk.sv", RTL / "chk" / "lor_seq_bind.sv"],
               checkers=False,
               extra_env={"PYTHONPATH": str(lorsim.DV / "unit" / "csr") + ":" + str(lorsim.DV)})
