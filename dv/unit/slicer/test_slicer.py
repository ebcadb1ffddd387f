import lorsim

HERE = lorsim.DV / "unit" / "slicer"
RTL = lorsim.SRC_ROOT / "rtl"
SOURCES = [RTL / "lor_pkg.sv", RTL / "lor_booth_mul.sv", RTL / "lor_ffe_csa.sv", RTL / "lor_booth_lanes.sv",
           RTL / "lor_slc_rebuild.sv", RTL / "lor_slc_pair.sv", RTL / "lor_slicer.sv",
           RTL / "chk" / "lor_slicer_chk.sv", RTL / "chk" / "lor_slicer_bind.sv",
           RTL / "chk" / "lor_chk_reset_seen.sv", RTL / "chk" / "lor_slicer_realign_chk.sv",
           RTL / "chk" / "lor_slicer_realign_bind.sv",
           RTL / "chk" / "lor_slicer_align_chk.sv", RTL / "chk" / "lor_slicer_align_bind.sv",
           HERE / "tb_slicer.sv"]


def test_slicer():
    lorsim.run("slicer", "tb_slicer", "slicer_tests", sources=SOURCES, checkers=False,
               extra_env={"PYTHONPATH": f"{HERE}:{lorsim.DV}"})
