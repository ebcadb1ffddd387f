import pytest

import lorsim

RTL = lorsim.SRC_ROOT / "rtl"


@pytest.mark.parametrize("size", ["full", "reduced"])
def test_csr(size):
    reduced = size == "reduced"
    lorsim.run(f"csr_{size}", "lor_csr", "csr_tests",
               sources=[RTL / "lor_pkg.sv", RTL / "lor_csr_window.sv", RTL / "lor_csr.sv",
                        RTL / "chk" / "lor_csr_chk.sv", RTL / "chk" / "lor_csr_bind.sv"],
               defines={"LOR_REDUCED": 1} if reduced else None,
               checkers=False,
               extra_env={"PYTHONPATH": str(lorsim.DV / "unit" / "csr") + ":" + str(lorsim.DV),
                          "LOR_CSR_REDUCED": "1" if reduced else "0"})
