// FFE checker binding
bind lor_ffe_pair lor_ffe_chk u_ffe_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .tb_i(tb_i),
    .cfg_ffe_ref_pair_i(cfg_ffe_ref_pair_i),
    .gap_close_i(gap_close_q[0]),
    .align_ffe_apply_i(align_ffe_apply_i),
    .align_ffe_later_i(align_ffe_later_i),
    .align_ffe_undo_i(align_ffe_undo_i),
    .coef_wen(coef_wen),
    .coef_wdata(coef_wdata),
    .ffe_lms_xline_s6_o(ffe_lms_xline_s6_o),
    .coef(coef),
    .y_q(y_q),
    .ffe_all_soft_s8_o(ffe_all_soft_s8_o)
);
