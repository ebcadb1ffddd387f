// Echo canceller checker binding
bind lor_ec lor_ec_chk u_ec_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .tb_i(tb_i),
    .afe_ec_txline_s0_i(afe_ec_txline_s0_i),
    .ec_rxf_est_s4_o(ec_rxf_est_s4_o),
    .ec_lms_coef_o(ec_lms_coef_o),
    .lms_ec_coef_i(lms_ec_coef_i),
    .lms_ec_wen_i(lms_ec_wen_i)
);
