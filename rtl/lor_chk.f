// Bound checkers, simulation and lint only
rtl/chk/lor_chk_reset_seen.sv
rtl/chk/lor_afe_if_chk.sv
rtl/chk/lor_align_chk.sv
rtl/chk/lor_csr_chk.sv
rtl/chk/lor_canc_chk.sv
rtl/chk/lor_ffe_chk.sv
rtl/chk/lor_lms_chk.sv
rtl/chk/lor_lms_coef_chk.sv
rtl/chk/lor_lms_window_chk.sv
rtl/chk/lor_mon_chk.sv
rtl/chk/lor_mon_diag_chk.sv
rtl/chk/lor_rxfront_chk.sv
rtl/chk/lor_seq_chk.sv
rtl/chk/lor_slicer_chk.sv
rtl/chk/lor_slicer_realign_chk.sv
rtl/chk/lor_slicer_align_chk.sv
rtl/chk/lor_ted_chk.sv
rtl/chk/lor_afe_if_bind.sv
rtl/chk/lor_align_bind.sv
rtl/chk/lor_csr_bind.sv
rtl/chk/lor_canc_bind.sv
rtl/chk/lor_ffe_bind.sv
rtl/chk/lor_lms_bind.sv
rtl/chk/lor_lms_coef_bind.sv
rtl/chk/lor_mon_bind.sv
rtl/chk/lor_mon_diag_bind.sv
rtl/chk/lor_rxfront_bind.sv
rtl/chk/lor_seq_bind.sv
rtl/chk/lor_slicer_bind.sv
rtl/chk/lor_slicer_realign_bind.sv
rtl/chk/lor_slicer_align_bind.sv
rtl/chk/lor_ted_bind.sv
