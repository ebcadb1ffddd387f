// Checker binding for the coefficient window of lor_lms
bind lor_lms lor_lms_coef_chk u_lms_coef_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .tb_i(tb_i),
    .cfg_i(cfg_i),
    .ted_lms_realign_i(ted_lms_realign_i),
    .align_lms_move_i(align_lms_move_i),
    .csr_lms_coef_req_i(csr_lms_coef_req_i),
    .lms_csr_coef_rsp_o(lms_csr_coef_rsp_o),
    .ec_lms_coef_i(ec_lms_coef_i),
    .lms_ec_coef_o(lms_ec_coef_o),
    .lms_ec_wen_o(lms_ec_wen_o),
    .nx_lms_coef_i(nx_lms_coef_i),
    .lms_nx_coef_o(lms_nx_coef_o),
    .lms_nx_wen_o(lms_nx_wen_o),
    .ffe_lms_coef_i(ffe_lms_coef_i),
    .lms_ffe_coef_o(lms_ffe_coef_o),
    .lms_ffe_wen_o(lms_ffe_wen_o),
    .slc_lms_coef_i(slc_lms_coef_i),
    .lms_slc_coef_o(lms_slc_coef_o),
    .lms_slc_wen_o(lms_slc_wen_o)
);

bind lor_lms_window lor_lms_window_chk u_window_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .busy_q(busy_q),
    .raw_valid_q(raw_valid_q),
    .decoded_q(decoded_q),
    .pending_q(pending_q),
    .read_s1_q(read_s1_q),
    .write_s1_q(write_s1_q),
    .write_s2_q(write_s2_q),
    .done_q(done_q),
    .round_q(round_q)
);
