// Alignment checker binding
bind lor_align lor_align_chk u_align_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .tb_i(tb_i),
    .cfg_i(cfg_i),
    .seq_align_state_i(seq_align_state_i),
    .seq_align_restart_i(seq_align_restart_i),
    .ffe_align_pre_i(ffe_align_pre_i),
    .ffe_align_post_i(ffe_align_post_i),
    .mon_align_mse_i(mon_align_mse_i),
    .slc_align_tap_i(slc_align_tap_i),
    .decide(decide),
    .later(later),
    .fail(fail),
    .returns_q(returns_q),
    .align_all_status_o(align_all_status_o),
    .align_all_move_o(align_all_move_o),
    .align_slc_follow_o(align_slc_follow_o),
    .align_seq_quiet_o(align_seq_quiet_o)
);
