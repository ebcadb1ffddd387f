import lorsim

RTL = lorsim.SRC_ROOT / "rtl"
SOURCES = [RTL / "lor_pkg.sv", RTL / "lor_mon_log_pkg.sv", RTL / "lor_booth_mul.sv",
           RTL / "lor_mon_diag.sv", RTL / "lor_mon.sv",
           RTL / "chk" / "lor_mon_chk.sv", RTL / "chk" / "lor_mon_bind.sv",
           RTL / "chk" / "lor_mon_diag_chk.sv", RTL / "chk" / "lor_mon_diag_bind.sv"]
PYTHONPATH = str(lorsim.DV / "unit" / "csr") + ":" + str(lorsim.DV)


def test_mon():
    lorsim.run("mon", "lor_mon", "mon_tests", sources=SOURCES, checkers=False,
               extra_env={"PYTHONPATH": PYTHONPATH})


def test_mon_diag_reduced():
    lorsim.run("mon_reduced", "lor_mon", "mon_tests", sources=SOURCES, checkers=False,
               defines={"LOR_REDUCED": 1}, testcase="diag_random",
               extra_env={"PYTHONPATH": PYTHONPATH, "LOR_REDUCED": "1"})
