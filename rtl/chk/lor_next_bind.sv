// NEXT canceller checker binding
bind lor_next lor_next_chk u_next_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .tb_i(tb_i),
    .afe_nx_txline_s0_i(afe_nx_txline_s0_i),
    .nx_rxf_est_s4_o(nx_rxf_est_s4_o),
    .nx_lms_coef_o(nx_lms_coef_o),
    .lms_nx_coef_i(lms_nx_coef_i),
    .lms_nx_wen_i(lms_nx_wen_i)
);
