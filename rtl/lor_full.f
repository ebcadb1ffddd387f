rtl/lor_pkg.sv
rtl/lor_lms_slot_pkg.sv
rtl/lor_mon_log_pkg.sv
rtl/lor_rst_sync.sv
rtl/lor_rst_done.sv
rtl/lor_booth_mul.sv
rtl/lor_booth_lanes.sv
rtl/lor_afe_deskew.sv
rtl/lor_align.sv
rtl/lor_afe_if.sv
rtl/lor_canc_acc.sv
rtl/lor_canc_core.sv
rtl/lor_canc_lane.sv
rtl/lor_canc_tree.sv
rtl/lor_csr_window.sv
rtl/lor_csr.sv
rtl/lor_ec.sv
rtl/lor_ffe.sv
rtl/lor_ffe_csa.sv
rtl/lor_ffe_pair.sv
rtl/lor_lms.sv
rtl/lor_lms_dfe_lane.sv
rtl/lor_lms_lane.sv
rtl/lor_lms_mul.sv
rtl/lor_lms_update.sv
rtl/lor_lms_window.sv
rtl/lor_mon.sv
rtl/lor_mon_diag.sv
rtl/lor_next.sv
rtl/lor_rxf_agc.sv
rtl/lor_rxf_blw.sv
rtl/lor_rxf_clip.sv
rtl/lor_rxf_gain.sv
rtl/lor_rxf_junction.sv
rtl/lor_rxfront.sv
rtl/lor_seq.sv
rtl/lor_slc_pair.sv
rtl/lor_slc_rebuild.sv
rtl/lor_slicer.sv
rtl/lor_ted.sv
rtl/lor_top.sv
