// Cable diagnostics checker binding
bind lor_mon_diag lor_mon_diag_chk u_lor_mon_diag_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .tb_i(tb_i),
    .cfg_i(cfg_i),
    .afe_mon_line_offset_i(afe_mon_line_offset_i),
    .mon_csr_diag_busy_o(mon_csr_diag_busy_o),
    .mon_csr_diag_tap_o(mon_csr_diag_tap_o),
    .mon_csr_diag_amplitude_o(mon_csr_diag_amplitude_o),
    .mon_csr_diag_distance_o(mon_csr_diag_distance_o),
    .mon_csr_diag_done_o(mon_csr_diag_done_o)
);
